.. ===========================================================================
.. checker.rst : checker unit, diverse cap check and safe state
.. ===========================================================================

10.9 Checker
------------

The checker (``mbt_chk``) tests the limited setpoint of every record against
every hard cap again, with its own copy of every limit, its own heat state
and its own budget ring, and in a different arithmetic order from the
limiter. A command that fails is replaced in the same record by the safe
setpoint and puts the block in safe state, so it never leaves the block. The
checker writes the final setpoint to MAFIN, returns it to the limiter on
``mbt_chk_fin_valid`` and ``mbt_chk_fin_ma``, and updates its own history
from it by the rules of section 10.8.4.

The checker also owns the safe state. It runs the view watchdog, compares the
header angles of consecutive good views, and collects the safe-state causes of
the link.

The unit is a fixed-latency pipeline without backpressure. Every record that
enters leaves exactly ``MBT_CHK_LAT`` cycles later.

10.9.1 Ports
~~~~~~~~~~~~

The following table lists the ports of ``mbt_chk`` beyond ``clk`` and
``rst_n`` and beyond the configuration inputs, which are those of the limiter
(section 10.8.1) with ``mbt_reg_shd_power_cap`` in place of
``mbt_reg_drv_pcap_ma``. Every output is driven from a register.

============================  ====  =====  ===========================================
Port                          Dir   Width  Description
============================  ====  =====  ===========================================
``mbt_reg_safe_clear``        in    1      safe-state clear, one cycle
``mbt_reg_shd_power_cap``     in    32     power cap in kV times setpoint code
``mbt_ing_rec_valid``         in    1      record tap of ingest, one cycle
``mbt_ing_rec``               in    296    record tap of ingest
``mbt_ing_skip_end``          in    1      end of a packet in progress at enable
``mbt_ing_busy``              in    1      ingest holds a candidate packet
``mbt_glk_cause``             in    8      safe-state causes of the link, pulses
``mbt_mod_rec_valid``         in    1      record tap of the limiter input, one cycle
``mbt_lim_rec_valid``         in    1      input record, one cycle
``mbt_lim_rec``               in    296    input record
``mbt_chk_rec_valid``         out   1      output record, one cycle
``mbt_chk_rec``               out   296    output record
``mbt_chk_fin_valid``         out   1      final setpoint valid, same cycle as the record
``mbt_chk_fin_ma``            out   16     final setpoint, equal to MAFIN
``mbt_chk_safe``              out   1      safe state, the ``mbt_safe_state`` output
``mbt_chk_fallback``          out   16     active fallback F, read by the link
``mbt_chk_cause``             out   8      causes since the last clear, ``MBT_CAUSE_*``
``mbt_chk_view_timeout``      out   1      watchdog expiry, one cycle
``mbt_chk_heat``              out   32     anode heat H of the checker
``mbt_chk_evt_valid``         out   1      event valid, one cycle
``mbt_chk_evt_code``          out   8      event code
``mbt_chk_evt_seq``           out   16     sequence number
``mbt_chk_evt_data``          out   32     event data
============================  ====  =====  ===========================================

The active copies (up, down, power cap P_c, L, B, F, R) are loaded like
those of the limiter, on ``mbt_reg_cfg_load`` and when a record with
``FLAGS.COMMIT`` enters the checker, and that record is checked with the new
values. The limiter loads its F and the link takes the checker's F
(``mbt_chk_fallback``) in the same cycle, so all three units switch to a new
fallback together.

10.9.2 Checks
~~~~~~~~~~~~~

For a record with m = MALIM, the checker evaluates the following tests on its
own history after the final setpoint of the previous view. r is the slew
reference that the checker reads in the cycle in which the record is in the
limiter's loop stage s5, three cycles before it enters the checker
(``MBT_CHK_REF_DELAY``). In a cycle in which ``mbt_chk_safe`` is high this
read is min(ref, F) of that cycle, as in the limiter (section 10.8.4), so
both units test slew against the same reference also when s5 falls in the
first cycle of safe state. Each test that holds sets its bit in the
failed-check vector, defined in ``mbt_chk_defs.vh``.

=====  ==============  ======================================================
Bit    Name            Fails when
=====  ==============  ======================================================
0      MIN             m < min
1      MAX             m > max
2      POWER           kV·m > P_c, a 24-bit product against the 32-bit cap
3      SLEW_UP         m − r > up, as a signed 17-bit difference
4      SLEW_DOWN       r − m > down and ``FLAGS.CAP_CUT`` is clear
5      HEAT            δ(H) + a(m) > L, exact, with the checker's H
6      BUDGET          S + m > B, with the checker's S
=====  ==============  ======================================================

A downward step beyond the slew limit is allowed when the limiter has marked
it as a cap cut, because the requirements let a hard cap cut current faster
than the slew limit and only ask that the event is logged. A wrong cut can
only lower the current, so the checker does not recompute it.

The heat test is exact. The checker forms δ(H) from the heat of the last view
while the record passes the limiter, and adds a(m) of the record itself. It
forms a(m) as ((kV·m)·kh) >> s in the pipeline that forms the heat of its
final setpoints, which takes the command in the cycle it enters and the
final setpoint in every other cycle, and takes kV·m for the power test from
the first stage of that pipeline.

The checker keeps its history with logic of its own, so that a fault in the
limiter's history cannot hide a cap violation. It forms the heat of a final
setpoint as ((kV·f)·kh) >> s rather than (K·f) >> s, groups the partial
products of the cooling differently, writes its ring downwards from slot
N − 2, fetches the leaving value after each write and applies it together
with the next final setpoint, and sets S = N·min − min on a clear. It holds
a cooling step on its own record of the decay pipeline's progress and its
own copy of k_cool. The results are those of section 10.8.4 bit for bit.

10.9.3 Safe setpoint
~~~~~~~~~~~~~~~~~~~~

The safe setpoint is formed for every record as

    sp = max(min, min(F, min(ref_c3 + up, 0xFFFF), min(B ⊖ S, 0xFFFF), h_c))

with h_c = min(C(Psnap) ⊖ fsnap, 0xFFFF) computed by the formulas of section
10.8.3 on the checker's own heat state. ref_c3 is the checker's slew
reference register in stage c3, not r. It has dropped with every safe cycle
since the record's loop stage, possibly with an older F than the record's
own, and no final setpoint can change it in between. F itself does not
change after c0 while the record is in the checker, because a COMMIT record
loads it as it enters and ``mbt_reg_cfg_load`` comes with nothing in flight.
A lowering after c3 therefore uses the F that sp takes, and
min(F, min(ref, F) + up) = min(F, ref + up), so reading ref in c3 gives the
same sp as reading it when the record leaves. The fallback is validated against max and the power cap,
so sp meets every cap and the upward slew limit from r and from the previous
final setpoint. It can lie below r − down, because safe state cuts the
current without regard to the downward slew.

The slew term must come from the present reference rather than from r
because a commit can raise F while a record is in flight. With up = 640, a
reference of 4,000 read in s5 just before safe state, F lowered to 1,600 by
the safe entry and a COMMIT record raising F to 3,000, a slew term taken
from r would let the record leave at 3,000 after frames at 1,600, a step of
1,400. From the present reference (1,600) it leaves at 2,240.

The checker forms C(Psnap) with arithmetic of its own (``mbt_chk_bound``),
which shares no module and no function with the limiter's caps, so that a
fault in the limiter's bound cannot also raise the safe setpoint. It splits
L ⊖ Psnap into two and R into three limbs of 18 bits from the least
significant end, adds the six limb products by rows of L ⊖ Psnap, and
scales the 80-bit product up by 2^s before it keeps the bits from 2^40 and
saturates, where the limiter uses 16-bit limbs, adds by columns and shifts
down by 40 − s. The result equals C(Psnap) bit for bit, so sp has the heat
guarantee of section 10.8.5. The shift s is read in stage c4 and must not
change while a record is in the checker, which holds because it is a static
field.

A record is a safe record when ``mbt_chk_safe`` is high in any cycle from
the cycle in which it is in the limiter's loop stage s5 to the cycle in which
it leaves the checker, both included. That window is ten cycles
(``MBT_CHK_REF_DELAY`` + ``MBT_CHK_LAT`` + 1). A safe record leaves with
MAFIN = sp and ``FLAGS.SAFE`` set, also when a clear comes before it leaves.
Every other record leaves with MAFIN = m. ``FLAGS.SAFE_REDUCED`` is set in
addition when sp < F. A record that fails a check always leaves with the safe
setpoint, because its failure puts the block in safe state in that cycle.
The final setpoint of a safe record feeds both histories like any other, so
the histories of limiter and checker stay equal in every cycle.

The window starts at s5 because the limiter has formed its slew window from
the reference it read there. A record whose s5 fell before a safe entry and
that left after a quick clear would otherwise leave at its own command, above
F and up to one up slew above a reference that the safe entry had already
lowered. Safe state is therefore permanent for every setpoint it touches, as
in the link.

10.9.4 Safe state
~~~~~~~~~~~~~~~~~

The safe state is a register that is high during reset and after it, with
cause ``MBT_CAUSE_RESET``, until ``mbt_reg_safe_clear``. The following table
lists the causes, the cycle in which each is detected, and the cycle in which
``mbt_chk_safe`` is high at the latest, counted from the detection cycle t.

==================  ==============================================  ========
Cause               Detection cycle                                 Safe in
==================  ==============================================  ========
``CAP``             ``mbt_lim_rec_valid`` of the failing record     t + 6
``WATCHDOG``        ``mbt_chk_view_timeout`` of an enabled block    t
``BACKWARD``        ``mbt_ing_rec_valid`` of the backward view      t + 1
``READBACK``        the ``mbt_glk_cause`` pulse                     t + 1
``ACK``             the ``mbt_glk_cause`` pulse                     t + 1
``OVERFLOW``        the ``mbt_glk_cause`` pulse                     t + 1
==================  ==============================================  ========

``mbt_chk_cause`` holds every cause seen since the last clear. A clear in
cycle t empties it and lowers ``mbt_chk_safe`` from cycle t + 1. A cause
detected in the same cycle t as a clear wins: the safe state stays high and
``mbt_chk_cause`` holds only the causes of cycle t.

A clear ends safe state for records that reach the loop stage s5 after it,
not for records in flight. Every record that saw safe state from s5 on leaves
as a safe record (section 10.9.3), and the slew reference that limiter and
checker read in any safe cycle is already min(ref, F) of that cycle. The
first final setpoint after a clear is therefore at most the previous final
setpoint plus up.

10.9.5 View watchdog
~~~~~~~~~~~~~~~~~~~~

The watchdog runs in every cycle in which ``mbt_reg_enable`` or
``mbt_ing_busy`` is high, and is held at zero in every other cycle. It
restarts in any cycle in which ``mbt_ing_rec_valid``, ``mbt_reg_cfg_load``,
``mbt_ing_skip_end`` or ``mbt_reg_safe_clear`` is high. With
T = T_v + floor(T_v / 2), a restart in cycle t0 and no further restart,
``mbt_chk_view_timeout`` is high in cycle t0 + T. The timeout is itself a
restart, so it repeats every T cycles while views stay away. The restart at
the end of a packet already in progress at enable, and at every clear, keeps
a dead stream from going unnoticed after a clear.

A timeout is a safe-state cause when ``mbt_reg_enable`` is high in cycle
t0 + T − 1, and ``mbt_chk_safe`` is then high in cycle t0 + T. The
``MBT_EVT_SAFE_ENTRY`` of a timeout is raised in cycle t0 + T − 1. Any
restart in cycle t0 + T, a view record included, leaves the timeout of that
cycle in place. A clear in cycle t0 + T then leaves the block in safe state
with ``WATCHDOG`` among its causes, and raises ``MBT_EVT_SAFE_CLEAR``
followed by ``MBT_EVT_SAFE_ENTRY`` with the ``WATCHDOG`` bit. A clear in
cycle t0 + T − 1 is a restart, so no timeout follows in cycle t0 + T. A
timeout that follows a disabled cycle ends the candidate that ingest still
holds as a framing error (section 10.1.3) and sets no cause. The count keeps
running across a disable for that reason. Without it, a DAS that stops in
mid-packet before a disable would leave the candidate open, and the block
would never drain until the next TLAST or reset.

10.9.6 Backward angle
~~~~~~~~~~~~~~~~~~~~~

A record on the ingest tap is good when none of ``FLAGS.PRED_ONLY``,
``FLAGS.CRC_BAD`` and ``FLAGS.FRAME_ERR`` is set. For each good record the
checker forms (ANGLE − A_P) modulo 2^20, where A_P is the header angle of
the last good record, and detects a backward angle when bit 19 of the
difference is set and a previous good record exists. A_P then takes the new
angle. ``mbt_reg_cfg_load`` forgets the previous good record, because the
gantry may have moved while the block was disabled.

10.9.7 Events
~~~~~~~~~~~~~

The following table lists the events of the checker. Each takes effect in
the cycle in which it is raised, which is the cycle of the clear, the verdict
or the detection, or for a watchdog timeout the cycle given in section
10.9.5.

======================  ===========================================  ==================
Event                   Raised when                                  Data
======================  ===========================================  ==================
``MBT_EVT_SAFE_CLEAR``  a clear empties a non-empty cause set         cleared cause bits
``MBT_EVT_CHK_FAIL``    a record fails a check                        {failed checks, m}
``MBT_EVT_SAFE_ENTRY``  a cause bit is set that was not set before    new cause bits
======================  ===========================================  ==================

The failed-check vector of ``MBT_EVT_CHK_FAIL`` occupies bits 31:16 and m
bits 15:0. The reset cause raises no event.

Events wait in a queue in the order in which they take effect and leave one
per cycle, the oldest first. An event raised in cycle t is on
``mbt_chk_evt_*`` in cycle t + 2 at the earliest. Events raised in one cycle
join the queue in the order of the table, so a clear goes ahead of a cause
of the same cycle, which survives it (section 10.9.4), and a check failure
goes ahead of the safe entry it causes. A new ``MBT_EVT_SAFE_CLEAR`` or
``MBT_EVT_SAFE_ENTRY`` merges its bits into the newest waiting event when
that event has the same code and does not leave in that cycle. Otherwise it
joins the queue behind it. An event never merges into an older event of its
code past an event of another code, and ``MBT_EVT_CHK_FAIL`` never merges.

With these rules a ``MBT_EVT_SAFE_CLEAR`` is never logged ahead of the
``MBT_EVT_SAFE_ENTRY`` of a cause it clears, and every ``MBT_EVT_SAFE_ENTRY``
carries only bits that the log does not show as set. Whenever the queue is
empty, the cause bits entered and not cleared in the log (with
``MBT_CAUSE_RESET`` set from reset) equal ``mbt_chk_cause``, so the last
safe event in the log agrees with ``mbt_chk_safe``.

The following table gives an example. A check failure is decided in cycle t,
and a clear and a link ``ACK`` cause coincide in cycle t + 1.

=====  ==================================  =============================
Cycle  Raised                              Leaves on ``mbt_chk_evt_*``
=====  ==================================  =============================
t      ``CHK_FAIL``, ``SAFE_ENTRY`` CAP
t + 1  ``SAFE_CLEAR`` CAP,
       ``SAFE_ENTRY`` ACK
t + 2                                      ``CHK_FAIL``
t + 3                                      ``SAFE_ENTRY`` CAP
t + 4                                      ``SAFE_CLEAR`` CAP
t + 5                                      ``SAFE_ENTRY`` ACK
=====  ==================================  =============================

The log ends with ``ACK`` entered, as the safe state, which stays high.

The sequence field carries SEQ of the failing record for a check failure.
For the other events it carries SEQ of the last record that has left the
checker (``mbt_chk_rec_valid``) by the cycle before the event is on
``mbt_chk_evt_*``. A safe entry caused by a check failure follows its failure
event in the next cycle, long before the next record, so it carries SEQ of
the failing record.

The queue holds three events. More than one event joins in a cycle only with a
clear (``SAFE_CLEAR`` and ``SAFE_ENTRY``) or a check failure (``CHK_FAIL`` and
``SAFE_ENTRY``), while one leaves in every cycle in which events wait. A clear
needs a ``CMD`` write and APB register writes are at least three cycles apart
(section 11.2.1), records are at least ``MBT_CHK_II`` (16) cycles apart, and
an entry raised while an entry waits at the end of the queue merges into it.
The longest queue is therefore three events, reached for example by a clear
with a new cause followed in the next cycle by a check failure. ``make
formal-safe.safe_entry.events`` proves that every raised event finds room,
with free records, clears and causes that keep these spacings and link causes
on the three link bits. No event of the checker is lost or merged in any other
way. The register unit takes one event per cycle into its checker queue
and, once that queue is full, moves one on in every cycle (section 11.8), so
none is dropped there either.

10.9.8 Pipeline and latency
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The following table lists the stages of ``mbt_chk``. Stage ck holds a record
that entered k cycles earlier.

=======  ===================================================================
Stage    Work
=======  ===================================================================
c0       active copies loaded on COMMIT, kV·m, m − r, L ⊖ Psnap, safe seen
         in s5 to c0
c1       partial products of (kV·m)·kh, S + m, cap and slew tests, limb
         products of (L ⊖ Psnap)·R
c2       a(m), budget test, row sums of the limb products
c3       δ(H) + a(m), 80-bit product, min(F, ref_c3 + up, B ⊖ S)
c4       heat test, C(Psnap) scaled up by 2^s
c5       failed-check vector, h_c, sp, safe state of the next cycle, safe
         record
c6       output register, history update starts
=======  ===================================================================

The following table lists the constants of the unit, defined in
``mbt_chk_defs.vh``.

======================  =====  ==================================================
Constant                Value  Meaning
======================  =====  ==================================================
``MBT_CHK_LAT``         6      input record to output record
``MBT_CHK_II``          16     minimum spacing of input records
``MBT_CHK_CAP_SAFE``    6      cap failure detection to safe state
``MBT_CHK_REF_DELAY``   3      limiter loop stage s5 to checker input
======================  =====  ==================================================

r is carried from s5 to c0 on a three-register delay line. Its input is
min(ref, F) when ``mbt_chk_safe`` is high, formed from registers, and a
parallel line of three single-bit registers records whether safe state was
high in those cycles. A sticky bit carries that through c1 to c4. The record
is a safe record in c5 when that bit, ``mbt_chk_safe`` or the safe state of
the next cycle is set, one three-input OR ahead of the MAFIN select. The slew
term of sp reads the reference register in c3 in place of r, which adds no
logic.

Limiter and checker together take 14 cycles from the limiter input to the
final setpoint, within the 24 cycles budgeted for them.

10.9.9 Reset, enable and clear
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Reset sets the safe state and the reset cause, and clears the pipeline, the
active copies, the watchdog, the backward-angle history, the events waiting
and the history of section 10.8.4. The flags that mark safe state in the
window of a record in flight (section 10.9.3) are set, because safe state is
high in reset. A history clear and a heat load act as in the limiter. Enable
loads the active copies, restarts the watchdog and forgets the previous good
angle. A safe-state clear restarts the watchdog and has no effect on the
history.
