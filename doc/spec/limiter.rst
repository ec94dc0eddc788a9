.. ===========================================================================
.. limiter.rst : limiter unit, caps and shared history rules
.. ===========================================================================

10.8 Limiter
------------

The limiter (``mbt_lim``) turns the modulation request of every view record
into a limited setpoint. It applies the upward and downward slew limit around
the previous final setpoint, then the upper caps (max of the active kV, power,
anode heat and rotation budget), then the min of the active kV as a floor. It
writes the result to MALIM and passes the record to the checker, which
decides the final setpoint (MAFIN) and returns it on ``mbt_chk_fin_valid``
and ``mbt_chk_fin_ma``. Limiter and checker keep separate copies of the same
history and update them from that final setpoint only.

The unit is a fixed-latency pipeline without backpressure. Every record that
enters leaves exactly ``MBT_LIM_LAT`` cycles later. All quantities are
unsigned integers. Setpoints are Q12.4 codes and are compared as codes.

10.8.1 Ports
~~~~~~~~~~~~

The following table lists the ports of ``mbt_lim`` beyond ``clk`` and
``rst_n``. Every output is driven from a register.

============================  ====  =====  ===========================================
Port                          Dir   Width  Description
============================  ====  =====  ===========================================
``mbt_reg_enable``            in    1      block enabled
``mbt_reg_cfg_load``          in    1      load of the active copies at enable
``mbt_reg_hist_clear``        in    1      history clear, one cycle
``mbt_reg_heat_init``         in    1      heat load, one cycle
``mbt_reg_cfg_nviews``        in    13     N, views per rotation, static
``mbt_reg_cfg_view_period``   in    24     view period in cycles, static
``mbt_reg_cfg_kv``            in    8      active kV, static
``mbt_reg_cfg_ma_min``        in    16     min of the active kV, static
``mbt_reg_cfg_ma_max``        in    16     max of the active kV, static
``mbt_reg_cfg_heat_kcool``    in    32     k_cool, fraction of 2^32, static
``mbt_reg_cfg_heat_kheat``    in    16     k_heat, static
``mbt_reg_cfg_heat_shift``    in    6      heat shift s, static
``mbt_reg_cfg_heat_init``     in    32     initial heat, static
``mbt_reg_shd_slew_up``       in    16     upward slew limit per view
``mbt_reg_shd_slew_down``     in    16     downward slew limit per view
``mbt_reg_shd_heat_limit``    in    32     heat limit
``mbt_reg_shd_budget``        in    32     rotation budget B
``mbt_reg_shd_fallback``      in    16     fallback setpoint
``mbt_reg_drv_pcap_ma``       in    16     power cap in setpoint codes
``mbt_reg_drv_heat_recip``    in    48     floor(2^40 / (kV * k_heat))
``mbt_chk_safe``              in    1      safe state
``mbt_chk_fin_valid``         in    1      final setpoint valid, one cycle
``mbt_chk_fin_ma``            in    16     final setpoint
``mbt_mod_rec_valid``         in    1      input record, one cycle
``mbt_mod_rec``               in    296    input record
``mbt_lim_rec_valid``         out   1      output record, one cycle
``mbt_lim_rec``               out   296    output record
``mbt_lim_heat``              out   32     anode heat H of the limiter
``mbt_lim_evt_valid``         out   1      event valid, one cycle
``mbt_lim_evt_code``          out   8      event code
``mbt_lim_evt_seq``           out   16     sequence number of the record
``mbt_lim_evt_data``          out   32     event data
============================  ====  =====  ===========================================

10.8.2 Configuration
~~~~~~~~~~~~~~~~~~~~

Static fields are read directly. The fields of the shadow set and the derived
constants are used through active copies. The copies are loaded when
``mbt_reg_cfg_load`` is high and when a record with ``FLAGS.COMMIT`` enters
the unit, and that record is processed with the new values. The following
names are used below.

==========  ==============================  ==========  =========================
Symbol      Source                          Kind        Width
==========  ==============================  ==========  =========================
kV          ``mbt_reg_cfg_kv``              static      8
min, max    ``mbt_reg_cfg_ma_min``, max     static      16
N           ``mbt_reg_cfg_nviews``          static      13
kc, kh, s   ``mbt_reg_cfg_heat_*``          static      32, 16, 6
T_v         ``mbt_reg_cfg_view_period``     static      24
up, down    slew limits                     active      16
L           heat limit                      active      32
B           budget                          active      32
F           fallback                        active      16
P_m         ``mbt_reg_drv_pcap_ma``         active      16
R           ``mbt_reg_drv_heat_recip``      active      48
==========  ==============================  ==========  =========================

The register unit guarantees min <= max, min <= P_m, heat and budget
feasibility of min and F, and min <= F <= max (section 11.6). The history
rules below rely on this and on 2 <= N <= 4,800.

10.8.3 Arithmetic
~~~~~~~~~~~~~~~~~

The following functions are used by both limiter and checker. All divisions
are floor divisions of non-negative integers, realised as shifts, and x ⊖ y
is max(x − y, 0).

* Heat of a setpoint: a(m) = floor(K·m / 2^s) with K = kV·kh, a product of
  up to 40 bits.
* Cooling: c(h) = floor(h·kc / 2^32). Decay: δ(h) = h − c(h). δ is
  non-decreasing in h, and δ(h + x) <= δ(h) + x.
* Heat bound: C(P) = min(floor((L ⊖ P)·R·2^s / 2^40), 2^17 − 1), formed
  from an 80-bit product.

10.8.4 History
~~~~~~~~~~~~~~

The history of each unit consists of the slew reference ``ref``, the window
sum ``S``, the ring of the last N − 1 final setpoints with its write slot
``p`` and fill count ``fill``, and the heat state ``H``, ``Psnap`` and
``fsnap``. ``ring`` is an 8,192 × 16 ``mbt_ram_sp``, of which slots 0 to
N − 2 are used. Limiter and checker update their history in the same cycles
from the same signals, so the two copies hold the same values in every
cycle, although the checker arranges its ring in its own way (section
10.9.2).

When the final setpoint f of a view is returned, both units do the following,
all computed from the values before the update:

1. Heat. Psnap = δ(δ(H)), fsnap = f, then H = min(δ(H) + a(f), 2^32 − 1).
2. Budget. The leaving value is ring[p] when fill = N − 1 and min otherwise.
   S = S − leaving + f, ring[p] = f, p = p + 1 or 0 after N − 2, and fill =
   min(fill + 1, N − 1).
3. Slew. ref = f, or min(f, F) while ``mbt_chk_safe`` is high.

S is then the sum of the last N − 1 final setpoints, counting each slot not
written since the last clear as min. In every cycle in which ``mbt_chk_safe``
is high, the reference that either unit reads is min(ref, F) of that same
cycle, and the register takes that value at the edge ending the cycle. On
entry to safe state the slew reference therefore drops to the lower of its
value and the fallback in the first safe cycle, and a record whose loop stage
falls in that cycle already sees the lowered value.

A history clear (``mbt_reg_hist_clear``) sets S = (N − 1)·min, p = 0,
fill = 0 and ref = min, with the static values present in that cycle. It does
not change the heat state, because the anode keeps its heat whatever kV or N
the next scan uses. The register unit pulses it at the first enable after
reset and at every enable at which N or the kV, min or max of the active
entry differ from those of the previous successful enable (section 11.4), so
the budget cap is at least min from the first view on.

The heat state is loaded only by ``mbt_reg_heat_init``, which sets
H = Psnap = ``mbt_reg_cfg_heat_init`` and fsnap = 0. Every
``mbt_reg_cfg_load`` without a heat load sets Psnap = H and fsnap = 0,
because the heat coefficients may have changed while the block was disabled
and H itself bounds δ(H).

While the block is disabled, one cooling step H = δ(H) is due every T_v
cycles. The first is due T_v cycles after the cycle in which
``mbt_reg_enable`` is first low. A step is due in every disabled cycle in
which the number of cycles since the last due step, or since the first
disabled cycle, is at least T_v. The T_v present in a cycle decides whether a
step is due in that cycle. A T_v at or below that count, or 0, written while
disabled therefore makes a step due in the first cycle in which it is
present, and the count starts again from there. A due step is applied in the
first cycle in which all of the following hold:

* ``mbt_reg_enable`` is low,
* no record is between the cycle of ``mbt_mod_rec_valid`` (the limiter's
  input) and eight cycles after its final setpoint,
* δ(H) has been formed from the present H with the present k_cool.

δ(H) is formed again after every update of H (a heat load, the heat of a
final setpoint or a cooling step) and every change of k_cool. It is ready in
the fourth cycle after the first cycle with the updated H, and in the fifth
cycle after the first cycle with the new k_cool (section 10.8.7). A step taken
earlier would apply the decay of the previous k_cool in both units at once,
where the checker could not see it. A step that falls due while an earlier
one still waits is merged with it, which leaves the modelled heat above the
anode's. This can happen only while a record is in flight, while k_cool
changes more often than every five cycles, or when T_v is below 5.
Validation refuses such a T_v at enable, but a static write while disabled
can set it, and steps are then five cycles apart.

Both units see the same signals, so they apply a step in the same cycle, and
the checker's heat is settled for its check. Psnap and fsnap are not changed
by a cooling step, which keeps the heat bound of the next view valid but
conservative. ``mbt_lim_heat`` is H.

The limiter uses F only to lower its slew reference. It loads its copy of F
on ``mbt_reg_cfg_load`` and when a COMMIT record leaves the unit, which is
the cycle in which the checker loads its own and the link, which reads the
checker's copy, changes too. The two slew references are therefore equal in
every cycle, and no frame on the link is lowered with a fallback other than
the one that the safe setpoints of the checker use.

The history survives disable and enable. Reset sets every history register to
0, and the first enable after reset always brings a history clear and a heat
load.

10.8.5 Per-record steps
~~~~~~~~~~~~~~~~~~~~~~~

For a record with request q = MAREQ, using the history after the final
setpoint of the previous view has been applied:

1. Heat cap. h = min(C(Psnap) ⊖ fsnap, 0xFFFF).
2. Budget cap. b = min(B ⊖ S, 0xFFFF).
3. Slew window. hi = min(r + up, 0xFFFF) and lo = r ⊖ down, where r is the
   reference read in s5, min(ref, F) when ``mbt_chk_safe`` is high in that
   cycle and ref otherwise.
4. Slew. v = min(max(q, lo), hi).
5. Upper caps. u = min(max, P_m, h, b).
6. Floor. MALIM = max(min, min(v, u)).
7. Cap cut. ``FLAGS.CAP_CUT`` is set when MALIM < lo, which happens only when
   an upper cap cuts below the downward slew limit. The flag is never cleared
   by the limiter.
8. Bound code. FLAGS bits 14:12 are overwritten with the code of the limit
   that decided MALIM. It is ``MBT_BOUND_FLOOR`` (5) when min(v, u) < min.
   Otherwise, when u < v, it is the code of the first of max
   (``MBT_BOUND_MAX``, 1), P_m (``MBT_BOUND_POWER``, 2), h
   (``MBT_BOUND_HEAT``, 3) and b (``MBT_BOUND_BUDGET``, 4) that equals u.
   Otherwise it is ``MBT_BOUND_NONE`` (0). The code is used by the
   per-rotation statistics (section 11.13) and is cleared by the link, so it
   never appears in a frame.

The heat cap needs no division. The anode heat after the view would be
δ(H) + a(m), and H = δ(H') + a(fsnap) where H' is the heat before the last
final setpoint. Because δ is non-decreasing and δ(x + y) <= δ(x) + y,
δ(H) <= Psnap + a(fsnap). With R·K <= 2^40, every m <= h satisfies
(m + fsnap)·K <= (L − Psnap)·2^s, so Psnap + a(fsnap) + a(m) <= L. The cap is
therefore never too high. It is lower than the exact cap by the cooling of the
last addition and by the rounding of R and of the two floors. The floor min
can exceed h only in that margin, where min still meets the exact heat test,
so the checker does not trip.

Every term except the subtraction of fsnap, the subtraction of S and the slew
window is formed before the previous final setpoint is needed, so each cap is
affine in that setpoint.

10.8.6 Events
~~~~~~~~~~~~~

The unit raises ``MBT_EVT_CAP_CUT`` in the cycle a record leaves with
``CAP_CUT`` set by this unit. The sequence field carries SEQ of the record
and the data field {MAREQ, MALIM} with MAREQ in bits 31:16. No other event is
raised.

10.8.7 Pipeline, latency and loop
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The following table lists the stages of ``mbt_lim``. Stage sk holds a record
that entered k cycles earlier.

=======  ===================================================================
Stage    Work
=======  ===================================================================
s0       active copies loaded on COMMIT, L ⊖ Psnap
s1       partial products of (L ⊖ Psnap)·R
s2       partial sums
s3       80-bit product
s4       shift by 40 − s and saturation, C(Psnap)
s5       h, b, hi and lo from fsnap, S and r (loop stage)
s6       v, u and the cap equal to u
s7       MALIM, CAP_CUT and the bound code
s8       output register
=======  ===================================================================

Psnap is read in s0. When the final setpoint of the previous view has not yet
returned by then, the unit reads δ(δ(H)) directly, which is the value that
Psnap will take. fsnap, S and r are read in s5.

r must be lowered in the cycle it is read, and s5 is on the loop path. The
history therefore keeps a second register beside ref that holds min(ref, F)
for the present cycle, formed from the next values of ref and F at the
write-back. s5 only selects between the two on ``mbt_chk_safe``, a register
output, which adds one 16-bit 2:1 multiplexer ahead of the slew adder and
subtractor. The comparison with F sits on the write-back path of ref, in
series with the existing lowering of the final setpoint, and adds no cycle.

The following table lists the constants of the unit, defined in
``mbt_lim_defs.vh``.

======================  =====  ==================================================
Constant                Value  Meaning
======================  =====  ==================================================
``MBT_LIM_LAT``         8      input record to output record
``MBT_LIM_II``          16     minimum spacing of input records
``MBT_LIM_LOOP_STAGE``  5      stage that reads fsnap, S and ref
``MBT_LIM_LOOP``        11     final setpoint to the next final setpoint
``MBT_LIM_RING_DEPTH``  8192   budget ring entries (parameter ``RING_DEPTH``)
======================  =====  ==================================================

The checker latency is ``MBT_CHK_LAT`` (6). A final setpoint returned in
cycle t is written to fsnap, S and ref at the edge ending cycle t, and H
takes its new value at the edge ending cycle t + 3. The decayed heat δ(H)
follows four cycles later and δ(δ(H)) seven cycles later, because one decay
pipeline forms both in turn after every change of H or k_cool and holds
them. The limiter can use
the final setpoint for a record that is in s5 in cycle t + 1, and the
checker's exact heat test can use it for a record that enters the checker in
cycle t + 8. The tighter of the two makes the loop from one final setpoint
to the next, write-back included, 11 cycles (``MBT_LIM_LOOP``). The budget
read of the next leaving value (cycles t + 1 to t + 3) and the heat update
finish before the next record needs them for any record spacing of 16 cycles
or more.

10.8.8 Reset, enable and bad views
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Reset clears the pipeline, the output record, the active copies, the
cooling timer and the history. A record is limited the same way whether its view was good or bad;
a bad view carries the request that modulation formed from prediction alone.
Enable loads the active copies and does not touch the history beyond the
heat snapshot. The history clear and heat load at enable act in the same
cycle as the load. A record must not enter the unit within eight cycles after
``mbt_reg_cfg_load`` or ``mbt_reg_hist_clear``, so that the heat and budget
state has settled. The register unit allows neither while a view is in
flight, and no record reaches the limiter that soon after an enable.
