.. ===========================================================================
.. ecg.rst : ECG gating unit, trigger, R-R state and weight
.. ===========================================================================

10.11 ECG gating
----------------

In a cardiac scan the image is reconstructed from views taken in one phase
of the heart cycle. The ECG gating unit (``mbt_ecg``) measures the R-R
interval from an R-wave trigger, predicts the cardiac phase at which the
target view k+d will be taken, and gives modulation one more factor, the ECG
weight e. Inside a phase window e is 1.0, and outside it e falls to a floor
weight, so most of the dose outside the window is saved. The modulated
request becomes

mA = mA_ref · ZFAC · 2^x · w(PANGLE) · e.

Every cap, the slew limit, the budget, the checker and safe state are
unchanged, because e never exceeds 1.0. With e = 1.0 the output of
modulation is bit-identical to that of release 1.0. A reduced view leaves
its mark in the slew reference, the budget sum and the heat state of
limiter and checker, so frames equal those of release 1.0 only while e has
been 1.0 on every view since reset. The unit exists when ``ECG_ON`` is 1.

All cycle numbers count clock cycles. An input is high in cycle c when it is
sampled high at the clock edge that ends cycle c.

10.11.1 Ports
~~~~~~~~~~~~~

The following table lists the ports of ``mbt_ecg`` beyond ``clk`` and
``rst_n``. Every output is driven from a register except
``mbt_ecg_weight``, which is the head of the weight queue.

=============================  ====  =====  ==============================================
Port                           Dir   Width  Description
=============================  ====  =====  ==============================================
``mbt_ecg_trigger``            in    1      R-wave trigger, asynchronous, active high
``mbt_reg_cfg_ecg_enable``     in    1      ECG enable, static
``mbt_reg_cfg_ecg_mcode``      in    2      M = 2^MCODE intervals in the history
``mbt_reg_cfg_ecg_tol``        in    17     tol, Q0.16
``mbt_reg_cfg_ecg_refract``    in    32     refractory time, cycles
``mbt_reg_cfg_ecg_loss``       in    32     loss timeout, cycles
``mbt_reg_cfg_lookahead``      in    9      d
``mbt_reg_cfg_view_period``    in    24     ``VIEW_PERIOD``, cycles per view
``mbt_reg_cfg_load``           in    1      load of the active copies
``mbt_reg_shd_ecg_gate``       in    1      gating on
``mbt_reg_shd_ecg_start``      in    16     window start phase, Q0.16
``mbt_reg_shd_ecg_end``        in    16     window end phase, Q0.16
``mbt_reg_shd_ecg_ramp``       in    16     ramp width, Q0.16
``mbt_reg_shd_ecg_floor``      in    16     floor weight, Q1.15
``mbt_reg_drv_ecg_slope``      in    32     ramp slope K of section 10.11.6
``mbt_ang_rec_valid``          in    1      angle's output record, one-cycle pulse
``mbt_ang_rec``                in    296    angle's output record, ``FLAGS.COMMIT`` read
``mbt_fit_rec_valid``          in    1      fit's output record, pops the weight queue
``mbt_ecg_weight``             out   16     weight of the record in fit's output, Q1.15
``mbt_ecg_rec_valid``          out   1      weight of a record formed, one-cycle pulse
``mbt_ecg_rec_phase``          out   16     phase of that record, Q0.16
``mbt_ecg_rec_weight``         out   16     weight of that record, Q1.15
``mbt_ecg_rec_gated``          out   1      that record was weighted by the window
``mbt_ecg_state``              out   2      ``MBT_ECG_ST_*``
``mbt_ecg_set_valid``          out   1      a set has been formed since the last clear
``mbt_ecg_hist_count``         out   4      intervals in the history, 0 to M
``mbt_ecg_last_rr``            out   32     interval before the last accepted R wave
``mbt_ecg_mean``               out   32     mean of the set in use
``mbt_ecg_r_count``            out   32     accepted R waves since reset, wraps
``mbt_ecg_r_accepted``         out   1      an R wave was accepted, one-cycle pulse
``mbt_ecg_edge_ignored``       out   1      an edge fell in the refractory time, pulse
``mbt_ecg_suspend``            out   1      SUSPENDED was entered, one-cycle pulse
``mbt_ecg_evt_valid``          out   1      event, one-cycle pulse
``mbt_ecg_evt_code``           out   8      ``MBT_EVT_ECG_*``
``mbt_ecg_evt_data``           out   32     event data
=============================  ====  =====  ==============================================

With ``ECG_ON`` = 0 the unit is not generated, ``mbt_ecg_weight`` is 0x8000,
every other output is zero and the trigger is not used.

10.11.2 Trigger
~~~~~~~~~~~~~~~

``mbt_ecg_trigger`` is the one asynchronous input. It passes a two-flop
synchronizer wrapper (``mbt_sync``) and a registered rising-edge detector.
When the pin is high in cycle P after being low in cycle P − 1, the edge is
detected in cycle r = P + ``MBT_ECG_TRIG_LAT``, with ``MBT_ECG_TRIG_LAT`` = 3.
For an edge that is not aligned to the clock, r is P + 3 or P + 4, where P
is the cycle in which the edge occurs. The pulse must be high for at least 3
cycles and low for at least 3 cycles. Narrower pulses can be missed.

The detector compares the synchronized level with its value one cycle
earlier. That history runs whenever the unit is out of reset, so a trigger
that is already high when the ECG enable goes on is no edge. An edge is
ignored in every cycle in which the ECG enable is off, and during reset.

An edge detected in cycle r while the ECG enable is on is an accepted R wave
unless it falls in the refractory time, which is the case when an R wave was
accepted since the ECG enable went on and the time since it, A(r), is below
``ECG_REFRACT``. Such an edge is ignored and counted (``mbt_ecg_edge_ignored``
in cycle r + 1). The time of an R wave is its detection cycle r.

10.11.3 Timers and history
~~~~~~~~~~~~~~~~~~~~~~~~~~

The unit keeps two 32-bit timers that saturate at 2^32 − 1. A(c) is the
number of cycles from the last accepted R wave to cycle c, and T(c) the
number of cycles from the last normal R wave to cycle c. Both read 1 in the
cycle after their R wave. When the ECG enable goes on in cycle w (the write
takes effect at the edge ending w), both read 0 in cycle w + 1, the history
is empty and the state is ACQUIRE. Every rule below uses the timers as they
are in the cycle of the decision.

The history holds the last M normal intervals, M = 2^MCODE (1, 2, 4 or 8),
and their exact sum of 35 bits, which holds M intervals at the largest loss
timeout. A new interval is added and, once M are held, the oldest is removed
in the same cycle. The mean is μ = floor(sum / M). A clear of the history
empties it, sets its count to 0 and aborts a running set computation, but
does not change the set in use, the timers or the last accepted R wave.

10.11.4 Set
~~~~~~~~~~~

Whenever the history holds M intervals after a change, a set is computed
from its mean in the background and replaces the set in use in one cycle.
A set holds

* μ and q, the position of its leading one (0 to 31),
* the reciprocal R = floor((2^(32+q) − 1) / μ), so 2^31 <= R < 2^32,
* t = floor(μ · tol / 2^16) and the thresholds L1 = μ − t, H1 = μ + t,
  L2 = 2μ − t and H2 = 2μ + t, each 34 bits.

The set is formed by a shift-subtract divider and a shift-add multiplier, at
most ``MBT_ECG_SET_LAT`` (40) cycles after the interval that completed the
history was added. ``ECG_REFRACT`` is at least ``MBT_ECG_REFRACT_MIN`` (64),
so no accepted R wave can change the history while a set is computed. The
state machine and every record use the set in use as a whole, never a mix of
an old and a new set. ``mbt_ecg_set_valid`` is 1 from the first switch after
a clear of the history to the next clear.

10.11.5 States
~~~~~~~~~~~~~~

The unit has three states. The following table gives each state and the
weight a record gets in it.

==============  =====  ==================================================
State           Code   Weight
==============  =====  ==================================================
ACQUIRE         0      1.0
GATING          1      window of the predicted phase, section 10.11.6
SUSPENDED       2      1.0
==============  =====  ==================================================

The state changes at the edge that ends the decision cycle. In a cycle with
an accepted R wave only the R-wave rules apply. Otherwise the crossing rules
apply, each only in the first cycle in which its timer is above its limit.
The following table gives every transition, decided in cycle c.

==========  ==============================================  ==========  ===================
State       Condition in cycle c                            Next        Event
==========  ==============================================  ==========  ===================
any         A(c) > ``ECG_LOSS``, no R wave                  ACQUIRE     CLEAR, reason 0
                                                            (clear)
ACQUIRE     R wave, history empty and no R wave since       ACQUIRE     none
            the clear                                       
ACQUIRE     R wave otherwise                                ACQUIRE     none
            (A(c) is added to the history)
ACQUIRE     set switch from a full history                  GATING      GATING
GATING      R wave, T(c) < L1                               SUSPENDED   SUSPEND, early
GATING      R wave, L1 <= T(c) <= H1                        GATING      none
            (T(c) is added to the history)
GATING      R wave, T(c) > H1                               SUSPENDED   SUSPEND, late
GATING      T(c) > H1, no R wave                            SUSPENDED   SUSPEND, late
SUSPENDED   R wave, L1 <= T(c) <= H1 or L2 <= T(c) <= H2    GATING      GATING
SUSPENDED   R wave, T(c) < L1                               SUSPENDED   none (absorbed)
SUSPENDED   R wave otherwise                                ACQUIRE     CLEAR, reason 1
                                                            (clear)
SUSPENDED   T(c) > H2, no R wave                            ACQUIRE     CLEAR, reason 2
                                                            (clear)
==========  ==============================================  ==========  ===================

The following rules complete the table.

* Every accepted R wave restarts A. The R waves that restart T are the
  normal ones: every R wave in ACQUIRE, a GATING R wave with
  L1 <= T(c) <= H1, and a SUSPENDED R wave that returns to GATING. An early,
  late or absorbed R wave leaves T running, so T measures from the last
  normal R wave.
* In ACQUIRE the first R wave after a clear starts the measurement and adds
  nothing. An R wave that clears the history in SUSPENDED is that first R
  wave of the new history. After a clear by loss or by T passing H2 the next
  R wave is.
* The set switch that completes ACQUIRE moves to GATING in the same cycle as
  the new set. A later switch in GATING or SUSPENDED, after a normal
  interval was added in GATING, leaves the state as it is.
* The loss rule is checked before the rules of the state. In SUSPENDED a
  loss and T passing H2 in one cycle raise one CLEAR event with reason 0.
* An interval that ends in SUSPENDED never enters the history.

A premature beat with its compensatory pause, an interpolated beat, a
glitch past the refractory time and one missed R wave therefore cost one or
two beats at full current and leave the mean as it was. A real change of
rate clears the history, and the mean is learned again from M new
intervals.

Reset clears the history, the set, both timers, the state (ACQUIRE), the
counters and the active copies. The ECG enable going on or off clears the
history, the set and both timers and sets ACQUIRE, without an event. Nothing
of the unit depends on the block's enable, so the R-R measurement runs while
the block is disabled and a scan can start gated.

10.11.6 Phase and weight
~~~~~~~~~~~~~~~~~~~~~~~~

The reference time of view k is the cycle of the last beat of its packet at
the preview port, or the cycle in which the view watchdog ended it. The
record of view k leaves angle in its sample cycle s, which is
``MBT_ECG_REC_OFS`` (11) cycles after the reference time. The record takes
the state, A(s), the set in use and the active copies as they are in cycle
s, once. An R wave detected in cycle s or later, or a crossing decided in
cycle s or later, never changes it.

View k+d is expected d view periods later. The elapsed time at the target is

E = A(s) + d · ``VIEW_PERIOD``,

a 33-bit count of cycles from the last accepted R wave to the cycle s + d ·
``VIEW_PERIOD``. The target time is thus taken ``MBT_ECG_REC_OFS`` cycles
after the reference time of view k plus d view periods. The phase is

φ = floor(E · R / 2^(16+q)) mod 2^16,

a Q0.16 fraction of the R-R interval, with R and q of the set in use. The
integer part, the number of beats ahead, is dropped. φ is within 2^-12 of
float64 E/μ mod 1, compared on the circle, whenever E < 2^16 · μ, because R
is within 2^-31 relative of 1/μ.

The weight uses the active copies of the window: gating on G, start S, end
N, ramp W, floor F (Q1.15) and slope K. With Lw = (N − S) mod 2^16 and
u = (φ − S) mod 2^16, the view is inside the window when u < Lw, so the
window may wrap through the R wave (S > N). Outside, the distance to the
window in phase steps is

c = min(u − Lw + 1, 2^16 − u),

which is 1 for the phase just after the last phase inside (N) and for the
phase just before the start (S − 1). The weight is

* e = 2^15 when the state in cycle s is not GATING, or G is 0;
* e = 2^15 inside the window;
* e = max(F, 2^15 − floor(K · c / 2^16)) outside, when c <= W;
* e = F outside, when c > W (also for W = 0, a step);

and e is then clamped to at most 2^15. The register unit prepares
K = floor((2^15 − F) · 2^16 / W) at validation, and K = 0 when W = 0 or
F >= 2^15 (a floor above 1.0 passes validation only with gating off). Over W
phase steps before the start e therefore rises linearly from the floor to
1.0, and over W steps after the end it falls back.

Every accepted view has a record, and every record gets a weight,
``mbt_ecg_rec_valid`` being high ``MBT_ECG_LAT`` (8) cycles after its sample
cycle with its phase, weight and ``mbt_ecg_rec_gated`` (state GATING and G
set in cycle s). The weight enters a queue of ``MBT_ECG_QUEUE_DEPTH`` (8)
entries, and its head is ``mbt_ecg_weight``. Fit's output record pops the
queue in the cycle of ``mbt_fit_rec_valid``, and modulation takes the head
in that cycle as the weight of that record. Records leave angle and fit in
the same order, and fit's record leaves at least 25 cycles after angle's
and before angle's record of the eighth view after it, so the weight is
always in the queue before its record needs it, the queue never overflows,
and the weight adds nothing to the latency. The phase is not used when e does not depend on it,
but it is formed and shown for every record.

10.11.7 Active copies
~~~~~~~~~~~~~~~~~~~~~

The unit keeps active copies of G, S, N, W, F and K. They are loaded at
``mbt_reg_cfg_load`` and in the sample cycle of a record with
``FLAGS.COMMIT`` set, and that record already takes its weight from the new
copies, like every other unit of the commit. A load at
``mbt_reg_cfg_load`` in the sample cycle of a record without
``FLAGS.COMMIT`` takes effect from the next cycle, so that record keeps the
copies it found. The static fields (enable,
MCODE, tol, ``ECG_REFRACT``, ``ECG_LOSS``, d and ``VIEW_PERIOD``) are used
directly, because the register unit changes them only while the ECG enable
is off or the block is disabled and drained.

10.11.8 Reaction bound
~~~~~~~~~~~~~~~~~~~~~~

An early R wave detected in cycle r moves to SUSPENDED at the edge ending r,
so every record whose sample cycle is r + 1 or later gets e = 1.0. In terms
of reference times, every view whose reference time is at or after cycle
r − 10 gets e = 1.0. The same holds with r the decision cycle of a late
crossing (T above H1) and of a loss. From the trigger pin, an early R wave
high in cycle P reaches every view whose reference time is P − 7 or later.
The reaction bound is therefore 0 cycles after the detection cycle.

10.11.9 Frame flag
~~~~~~~~~~~~~~~~~~

Modulation sets ``FLAGS.ECG_REDUCED`` (bit 15) of a record whose weight is
below 2^15. The flag is carried by limiter, checker and link like every other
flag, and the frame carries it in bit 15. It keeps its value when the
checker or the link sends the safe setpoint or the fallback in safe state,
where the ``SAFE`` flag tells the generator what was sent.

10.11.10 Modulation with the weight
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Modulation forms the mantissa with the weight in stage s12, on one of its
shared multipliers, which no other step uses in that stage:

M_e = floor(M · e / 2^15),

and step 13 takes M_e in place of M. With e = 2^15, M_e = M, so the output
is bit-identical to release 1.0. The latency stays ``MBT_MOD_LAT`` and the
initiation interval ``MBT_MOD_II``.

10.11.11 Events and statistics
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The following table gives the events of the unit. Each is raised at the edge
ending its decision cycle, and the register unit gives it the sequence number
``mbt_ing_seq_next`` of the cycle in which it receives it.

====  ========================  ======================================================
Code  Event                     Data
====  ========================  ======================================================
0x11  ``MBT_EVT_ECG_SUSPEND``   31 late (1) or early (0), 30:0 min(T(c), 2^31 − 1)
0x12  ``MBT_EVT_ECG_CLEAR``     31:30 reason (0 loss, 1 R wave outside the windows,
                                2 T passed H2), 29:0 min(A(c) for reason 0, else
                                T(c), 2^30 − 1)
0x13  ``MBT_EVT_ECG_GATING``    μ of the set in use from the next cycle
====  ========================  ======================================================

The unit raises at most one event per cycle and at most two in any
``MBT_ECG_REFRACT_MIN`` consecutive cycles. Two events come close together
only as a late crossing followed by an R wave that clears the history, or as
T passing H2 followed by a loss. The events enter the event FIFO through the
register unit like the events of the other units (section 11.8), and none is
dropped before the FIFO.

The statistics of section 11.13 count, in the rotation that is open when
each occurs, the accepted R waves (``mbt_ecg_r_accepted``), the ignored edges
(``mbt_ecg_edge_ignored``), the entries to SUSPENDED (``mbt_ecg_suspend``,
high in the cycle after the decision cycle, like the other two pulses) and
the records that enter the link queue with ``FLAGS.ECG_REDUCED`` set.

10.11.12 Registers
~~~~~~~~~~~~~~~~~~

The following table gives the registers of ECG gating. Each belongs to the
feature ``ECG_ON`` and reads as zero and ignores writes without it.

==========  ====================  ======  =====  ===========================================
Address     Name                  Access  Class  Fields
==========  ====================  ======  =====  ===========================================
0x0030      ``ECG_STATUS``        RO             1:0 state, 2 ECG enable, 3 set valid,
                                                 7:4 intervals in the history
0x0034      ``ECG_LAST_RR``       RO             31:0 interval before the last R wave
0x0038      ``ECG_MEAN``          RO             31:0 mean of the set in use
0x003C      ``ECG_R_COUNT``       RO             31:0 accepted R waves since reset
0x0180      ``ECG_CTRL``          RW      S      0 ECG enable, 5:4 MCODE
0x0184      ``ECG_TOL``           RW      S      16:0 tol, Q0.16
0x0188      ``ECG_REFRACT``       RW      S      31:0 refractory time, cycles
0x018C      ``ECG_LOSS``          RW      S      31:0 loss timeout, cycles
0x0250      ``ECG_GATE``          RW      D      0 gating on
0x0254      ``ECG_WINDOW``        RW      D      15:0 start, 31:16 end, Q0.16
0x0258      ``ECG_RAMP``          RW      D      15:0 ramp width, Q0.16
0x025C      ``ECG_FLOOR``         RW      D      15:0 floor weight, Q1.15
0x0314      ``DRV_ECG_SLOPE``     RO             31:0 K
==========  ====================  ======  =====  ===========================================

``ECG_LAST_RR`` holds A(r) of the last accepted R wave, and 0 before any.
``ECG_MEAN`` holds μ of the set in use, and 0 before any set. ``FEATURE``
bit 5 is ``ECG_ON``.

The four static ECG registers follow the rules of every static register
(refusal code 3). In addition, a write is refused with code 6 (ECG locked)
when it writes ``ECG_TOL``, ``ECG_REFRACT`` or ``ECG_LOSS`` while the ECG
enable is on, or writes ``ECG_CTRL`` with bit 0 set while the ECG enable is
on. A write of ``ECG_CTRL`` with bit 0 set while the ECG enable is off checks
the present static values and is refused with code 7 (ECG invalid) when

* tol is 0 or at least 1.0 (0x10000),
* ``ECG_REFRACT`` is below ``MBT_ECG_REFRACT_MIN`` (64), or
* ``ECG_REFRACT`` is not below ``ECG_LOSS``.

A write of ``ECG_CTRL`` with bit 0 clear always takes effect when the static
rules allow it, and turns the ECG enable off. The R-R machine therefore
never runs on reset or unchecked values. Software of release 1.0 never
writes these registers, and the ECG enable stays off.

The dynamic ECG registers are shadow registers and are committed with the
rest of the shadow set. Validation, at enable and at commit, checks them
only when ``ECG_ON`` is 1, the ECG enable is on and ``ECG_GATE`` bit 0 is
set, and refuses with the following reasons.

===  ==========================  ==============================================
Bit  Reason                      Refused when
===  ==========================  ==============================================
13   ``MBT_REF_ECG_FLOOR``       floor above 1.0 (0x8000)
14   ``MBT_REF_ECG_WINDOW``      start equal to end
15   ``MBT_REF_ECG_RAMP``        2 · ramp above 2^16 − ((end − start) mod 2^16)
===  ==========================  ==============================================

Validation prepares K for every passing set. No ECG check refuses anything
with ``ECG_ON`` at 0 or the ECG enable off.

10.11.13 Sizing the ramp
~~~~~~~~~~~~~~~~~~~~~~~~

The ramp is a phase fraction, so it spans fewer views at a faster heart
rate. The limiter raises the command by at most ``SLEW_UP`` per view, so a
rise from the floor to the full request m takes (1 − F) · m / ``SLEW_UP``
views. At the fastest expected R-R interval μ_min (cycles) the ramp spans
W · μ_min / (2^16 · ``VIEW_PERIOD``) views. Software should choose

W >= 2^16 · (1 − F) · m_max · ``VIEW_PERIOD`` / (``SLEW_UP`` · μ_min),

with m_max the largest request expected, so that every view inside the
window leaves the limiter at full current. With a shorter ramp, views at
the start of the window can be held below full current by the slew limit.
Modulation still gives them e = 1.0, and ``FLAGS.ECG_REDUCED`` is clear.

10.11.14 Constants
~~~~~~~~~~~~~~~~~~

The following table gives the constants of the unit, defined in
``mbt_ecg_defs.vh``.

=========================  =====  =============================================
Constant                   Value  Meaning
=========================  =====  =============================================
``MBT_ECG_TRIG_LAT``       3      pin high in cycle P to detection in P + 3
``MBT_ECG_REC_OFS``        11     reference time to sample cycle
``MBT_ECG_LAT``            8      sample cycle to ``mbt_ecg_rec_valid``
``MBT_ECG_SET_LAT``        40     history change to set switch, at most
``MBT_ECG_REFRACT_MIN``    64     smallest valid refractory time
``MBT_ECG_QUEUE_DEPTH``    8      weight queue entries
``MBT_ECG_II``             16     minimum spacing of records
=========================  =====  =============================================

10.11.15 Pipeline and latency
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The unit is built from five parts: the trigger synchronizer and edge
detector (``mbt_ecg_trig``), the timers and states (``mbt_ecg_rr``), the
interval history (``mbt_ecg_hist``), the set computation (``mbt_ecg_set``)
and the record pipeline (``mbt_ecg_phase``), followed by the weight queue, an
``mbt_fifo`` of ``MBT_ECG_QUEUE_DEPTH`` entries.

An R wave is decided in its detection cycle r, with the refractory test, the
state rules, the timers, the pulses and the event all formed from the
registers of that cycle. An interval that enters the history then passes the
following steps.

=============  ================================================================
Cycle          Step
=============  ================================================================
r              decision, with the new state, timers and interval in the ring
               and its count at the edge ending r
r + 1          35-bit sum updated
r + 2          μ = sum / M, q and the first remainder 2^q − 1 loaded, and tol
               loaded into the multiplier
r + 3 to r+34  one quotient bit of R per cycle, t ready from r + 20
r + 35         switch cycle, the set in use and the state (ACQUIRE to GATING)
               change at the edge ending it
=============  ================================================================

The switch therefore comes 35 cycles after the decision cycle, within
``MBT_ECG_SET_LAT``. ``mbt_ecg_hist_count`` includes the new interval from
cycle r + 1. A clear of the history in any of these cycles stops the
computation, and the set in use stays as it was.

The record pipeline holds one record at a time, because records are at
least ``MBT_ECG_II`` cycles apart and the pipeline is ``MBT_ECG_LAT`` cycles
long. The values taken in the sample cycle s are held until the next
record. The following table lists the stages. Stage sk holds a record k
cycles after its sample cycle.

=======  =======================================================================
Stage    Content
=======  =======================================================================
s1       E = A(s) + d · ``VIEW_PERIOD``, R and q of the set in use, state
         GATING and G, and the window copies of the record
s2       E_low · R_low, E_low · R_high, E_high · R_low and E_high · R_high, with
         E_low the 17 low bits of E and each factor at most 17 × 16 bits
s3       E_low · R and E_high · R from bit 16 up
s4       bits 62 to 16 of E · R
s5       φ, bits 16 + q to 31 + q of E · R
s6       inside test u < Lw and the distance c
s7       c <= W, and K · c as two 16 × 16 products
s8       e, output register with ``mbt_ecg_rec_valid``, pushed into the queue
=======  =======================================================================

The product d · ``VIEW_PERIOD`` is formed continuously in two stages from
the static registers. Stage s1 also holds the window copies of the record,
the new ones for a record with ``FLAGS.COMMIT``, so a later load of the
copies does not change a record in flight. The weight is the head of the
queue from cycle s + 9.

The unit clears its history, set, timers and state at the edge ending every
cycle in which ``mbt_reg_cfg_ecg_enable`` is low, and takes no R wave, pulse
or event in such a cycle. When the enable goes off, the status outputs
therefore show the old values for one more cycle. A record whose sample
cycle has the enable low takes A = 0 and the cleared set, so it gets φ = 0
and e = 1.0, also in that first cycle. While the queue is empty ``mbt_ecg_weight`` reads 0x8000.
