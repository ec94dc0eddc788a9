.. ===========================================================================
.. modulation.rst : modulation unit, exp2 and organ-dose window
.. ===========================================================================

10.7 Modulation
---------------

Modulation (``mbt_mod``) forms the requested setpoint of the target view

mA = mA_ref · ZFAC · 2^x · w(PANGLE) · e_ECG, with x = γ · (p_pred − p_ref) · log2 e,

and writes it to the MAREQ field in unsigned Q12.4, saturated to 16 bits.
The power of two is split into an integer part, applied by a shift, and a
fraction, taken from a 64-segment table with a quadratic correction. The
organ-dose window w lowers the current over an angular sector, and the ECG
weight e_ECG of section 10.11 lowers it outside a phase window of the heart
cycle.

The unit takes the record from fit and is a fixed-latency pipeline without
backpressure. Every record that enters leaves exactly ``MBT_MOD_LAT`` cycles
later, in both builds.

10.7.1 Ports
~~~~~~~~~~~~

The following table lists the ports of ``mbt_mod`` beyond ``clk`` and
``rst_n``. Every output is driven from a register.

============================  ====  =====  ========================================
Port                          Dir   Width  Description
============================  ====  =====  ========================================
``mbt_reg_cfg_load``          in    1      load of the active configuration
``mbt_reg_shd_ma_ref``        in    16     reference current, Q12.4 mA
``mbt_reg_shd_gamma``         in    16     γ, unsigned Q1.15
``mbt_reg_shd_p_ref``         in    16     reference line integral, Q4.12
``mbt_reg_shd_organ_start``   in    20     first angle of the sector
``mbt_reg_shd_organ_width``   in    20     width of the sector in counts
``mbt_reg_shd_organ_ramp``    in    20     width of each ramp in counts
``mbt_reg_shd_organ_floor``   in    16     weight inside the sector, Q1.15
``mbt_fit_rec_valid``         in    1      input record, one-cycle pulse
``mbt_fit_rec``               in    296    input record
``mbt_ecg_weight``            in    16     ECG weight of the input record, Q1.15
``mbt_mod_rec_valid``         out   1      output record, one-cycle pulse
``mbt_mod_rec``               out   296    output record
============================  ====  =====  ========================================

The unit writes MAREQ and ``FLAGS.ECG_REDUCED`` (bit 15) and passes every
other field unchanged. It reads PPRED, ZFAC, PANGLE and ``FLAGS.COMMIT``.

The ECG weight is sampled in the input cycle of its record and kept for that
record. A weight above 0x8000 acts as 0x8000. ``FLAGS.ECG_REDUCED`` of the
output record is 1 when the sampled weight is below 0x8000 and 0 otherwise,
whatever the bit was in the input record. Without ECG gating the weight
input is 0x8000, so the flag is clear and the output equals that of the
unit without the weight.

10.7.2 Configuration
~~~~~~~~~~~~~~~~~~~~

The unit keeps active copies of the shadow fields below. They are loaded at
``mbt_reg_cfg_load`` and in the input cycle of a record with ``FLAGS.COMMIT``
set, and that record is already processed with the new copies. Reset clears
them. Two copies are limited as they are loaded, so that values above 1.0
act as 1.0.

=========  ==================================  ==========================
Copy       Loaded from                         Limit
=========  ==================================  ==========================
MAREF      ``mbt_reg_shd_ma_ref``              none
G          ``mbt_reg_shd_gamma``               min(value, 0x8000)
PREF       ``mbt_reg_shd_p_ref``               none
WS         ``mbt_reg_shd_organ_start``         none
WW         ``mbt_reg_shd_organ_width``         none
WR         ``mbt_reg_shd_organ_ramp``          none
WF         ``mbt_reg_shd_organ_floor``         min(value, 0x8000)
=========  ==================================  ==========================

With ``ORGAN_WINDOW_ON`` = 0 the window copies do not exist.

10.7.3 Exponent
~~~~~~~~~~~~~~~

The exponent is formed in the following steps. All values are signed two's
complement integers, products are exact, and floor rounds toward minus
infinity.

=====  ===================================================  ===========  =====
Step   Operation                                            LSB weight   Width
=====  ===================================================  ===========  =====
1      e = PPRED − PREF                                     2^-12        17
2      u = e · L, with L = 189,097                          2^-29        36
3      v = floor((u + 2^10) / 2^11)                         2^-18        24
4      y = G · v                                            2^-33        40
5      x = floor((y + 2^16) / 2^17)                         2^-16        22
6      i = floor(x / 2^16), f = x mod 2^16                  1, 2^-16     6, 16
=====  ===================================================  ===========  =====

L is round(log2 e · 2^17). Step 4 is formed as G · v_h · 2^12 + G · v_l with
v_h = floor(v / 2^12) and v_l = v mod 2^12. The integer part i lies in
−24 to 23 and the fraction f in 0 to 65,535.

10.7.4 Power of two
~~~~~~~~~~~~~~~~~~~

The fraction is split into the segment s = f[15:10] and the offset
r = f[9:0]. The mantissa M ≈ 2^(f / 2^16) in unsigned Q2.15 is

=====  ===================================================  ===========  =====
Step   Operation                                            LSB weight   Width
=====  ===================================================  ===========  =====
7      a = r · C1, with C1 = 90,852                         2^-33        27
8      b = floor(floor(r² / 4) · C2 / 2^13), C2 = 15,743    2^-33        19
9      P = 2^17 + floor((a + b + 2^15) / 2^16)              2^-17        18
10     K = T[s] · P                                         2^-33        35
11     M = floor((K + 2^17) / 2^18)                         2^-15        16
=====  ===================================================  ===========  =====

C1 is round(ln 2 · 2^17) and C2 is round((ln 2)² / 2 · 2^16). P is
2^(r / 2^16) to second order. The table has 64 entries, generated by
``rtl/mod/gen_exp2_rom.py`` into ``rtl/mod/mbt_mod_exp2_rom.v``:

T[s] = floor(2^(s/64) · 2^16 + 0.5), for s = 0 to 63 (65,536 to 129,660).

M lies in 32,768 to 65,535. For every x the value M · 2^(i − 15) is within
2^-15 relative of 2^(x / 2^16) in float64.

10.7.5 Organ-dose window
~~~~~~~~~~~~~~~~~~~~~~~~

The sector begins at WS and covers WW counts, so it may wrap through zero.
The position of the target angle in the sector is a = (PANGLE − WS) mod 2^20,
and the view is inside when a < WW. A width of 0 gives no sector. Inside, the
distance to the nearer edge is

c = min(a, WW − a),

so the first angle of the sector (a = 0) has c = 0 and the last one
(a = WW − 1) has c = 1 when WW > 1. The weight falls linearly from 1.0 at the edge to the
floor at a distance of WR counts and stays at the floor beyond. In Q1.15:

* t = 2^15 when c >= WR (including WR = 0), otherwise t = floor(c · 2^15 / WR),
* w = 2^15 − floor((D · t + 2^14) / 2^15), with D = 2^15 − WF.

Outside the sector w = 2^15. At both edges the window is therefore continuous
with the outside, with w = 1.0 at the first angle of the sector and one step
below 1.0 at its last angle. When WW < 2·WR the two ramps meet before the
floor is reached. With WR = 0 the whole sector is at the floor. The quotient
is formed by a pipelined restoring divider, two bits per stage.

With ``ORGAN_WINDOW_ON`` = 0, w = 2^15 and no window logic is generated.

10.7.6 Product
~~~~~~~~~~~~~~

The setpoint is formed in the following steps, all unsigned.

=====  ===================================================  ===========  =====
Step   Operation                                            LSB weight   Width
=====  ===================================================  ===========  =====
12     Q1 = MAREF · ZFAC                                    2^-18        32
12a    M_e = floor(M · min(e_ECG, 2^15) / 2^15)             2^-15        16
13     Q2 = floor((M_e · w + 2^12) / 2^13)                  2^-17        18
14     Q3 = Q1 · Q2                                         2^-35        50
15     h = 31 − i (8 to 55)                                 1            6
16     MAREQ = min(floor((Q3 + 2^(h−1)) / 2^h), 65,535)     2^-4         16
=====  ===================================================  ===========  =====

M_e lies in 0 to M, and with e_ECG = 2^15 it equals M, so the result is
bit-identical to that of the unit without the weight. Step 14 is formed as
two partial products of Q2 with the halves of Q1. Step 16 rounds half up and
saturates at 0xFFFF. With h of 51 or more the result is 0, because
Q3 < 2^50.

Steps 4, 12, 12a, 13 and 14 share two unsigned 16 × 18 multipliers, which a
record uses in stages s1 (Q1), s4 (both products of step 4), s12 (M · e_ECG),
s13 (M_e · w) and s14 (both products of step 14). Records are at least
``MBT_MOD_II`` cycles apart, so two uses never fall in one cycle, the weight
is held in one register from s1 to s12, and Q1 in one register from s2 to
s14. The signed product G · v_h is formed as G · (v_h + 2^11), an unsigned
product, from which G · 2^23 is subtracted in the sum of step 4.

10.7.7 Pipeline and latency
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The records in flight are held in a FIFO of depth 2 and the pipeline carries
only the computed values. The following table lists the stages. Stage sk
holds a record that entered k cycles earlier.

=======  ===============================================  ========================
Stage    Exponent and product                             Window
=======  ===============================================  ========================
s1       record into FIFO, PPRED, PANGLE, ZFAC, e_ECG
s2       e, Q1                                            a
s3       u                                                inside, c
s4       v                                                ramp test
s5       partial products of step 4                       quotient bits 14, 13
s6       x                                                quotient bits 12, 11
s7       T[s], a, r²                                      quotient bits 10, 9
s8       b                                                quotient bits 8, 7
s9       P                                                quotient bits 6, 5
s10      K                                                quotient bits 4, 3
s11      M                                                quotient bits 2, 1
s12                                                       quotient bit 0, t
s13      M_e                                              w
s14      Q2
s15      partial products of step 14, h
s16      Q3 + 2^(h−1)
s17      shift and saturation, output register
=======  ===============================================  ========================

The unit keeps D = 2^15 − WF as its window copy, so the floor never enters the
last window stage.

The following table lists the constants of the unit, defined in
``mbt_mod_defs.vh``.

=======================  =====  =============================================
Constant                 Value  Meaning
=======================  =====  =============================================
``MBT_MOD_LAT``          17     input record to output record, both builds
``MBT_MOD_II``           16     minimum spacing of input records
=======================  =====  =============================================

The copies are read no later than stage s13, so a commit record entering 16
cycles after the previous record does not change the values used for that
record.

10.7.8 Reset and configuration
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Reset clears the copies, the pipeline, the FIFO pointers and the output
record. ``mbt_reg_cfg_load`` loads the copies. The unit keeps no other state
between records, so a history clear, a safe-state clear, disable and enable do
not affect it. Bad views need no special case, because fit already provides
their PPRED.
