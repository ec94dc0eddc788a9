.. ===========================================================================
.. log.rst : log unit, line integral and beam-hardening correction
.. ===========================================================================

10.2 Log
--------

Log (``mbt_log``) turns every corrected sample I into the line integral
p = ln(I0/I) in unsigned Q4.12 and applies the cubic water beam-hardening
correction to it. The logarithm is formed from the leading one of the
24-bit input and a 1,024-entry table of ln(1 + f) with linear interpolation.
The I0 beat of a view passes through the same logarithm, and its result is
held as the ln(I0) of the view for every SAMPLE beat that follows.

The unit is a fixed pipeline without backpressure. It accepts one beat in
every cycle and delivers every beat exactly ``MBT_LOG_LAT`` cycles later with
its kind, channel and row group unchanged. It has no enable input, so it
processes whatever ingest sends.

10.2.1 Ports
~~~~~~~~~~~~

The following table lists the ports of ``mbt_log`` beyond ``clk`` and
``rst_n``. Every output is driven from a register.

==========================  ====  =====  ==========================================
Port                        Dir   Width  Description
==========================  ====  =====  ==========================================
``mbt_reg_cfg_bhc_c1``      in    16     linear coefficient c1, static
``mbt_reg_cfg_bhc_c2``      in    16     square coefficient c2, static
``mbt_reg_cfg_bhc_c3``      in    16     cube coefficient c3, static
``mbt_ing_smp_valid``       in    1      input beat
``mbt_ing_smp_kind``        in    2      ``MBT_KIND_I0``, ``SAMPLE`` or ``CLOSE``
``mbt_ing_smp_data``        in    24     I0 or corrected sample
``mbt_ing_smp_ch``          in    10     channel
``mbt_ing_smp_rg``          in    3      row group
``mbt_log_smp_valid``       out   1      output beat
``mbt_log_smp_kind``        out   2      kind of the input beat
``mbt_log_smp_p``           out   16     p' of a SAMPLE beat, Q4.12, else zero
``mbt_log_smp_ch``          out   10     channel of the input beat
``mbt_log_smp_rg``          out   3      row group of the input beat
==========================  ====  =====  ==========================================

The build parameter ``BEAM_HARDENING_ON`` selects the correction. With the
parameter at 0 the coefficient inputs are not used and no multiplier of the
correction is generated.

10.2.2 Logarithm
~~~~~~~~~~~~~~~~

The logarithm L(x) of a 24-bit input x is formed in unsigned Q5.20 (25 bits).
An input of 0 is processed as 1, which gives L = 0. Ingest clamps samples to
at least 1, but the I0 of a header is passed unclamped.

The input is normalized first. The exponent e (0 to 23) is the position of the
leading one of x, and the mantissa m = x << (23 - e) is a 24-bit value with
bit 23 set. Its lower bits form the table index and the interpolation
fraction:

* index i = m[22:13], 10 bits,
* fraction t = m[12:0], 13 bits.

The table holds 1,024 words, one per index i. Each word carries the value
T[i] and the step D[i] = T[i+1] - T[i] to the next entry, with

  T[k] = floor(ln(1 + k/1024) * 2^20 + 1/2),  k = 0 .. 1024,

evaluated in float64 (``math.log1p``). T[1024] is the value 726,817, which
is also the ln 2 constant below. The following table lists the fields of a
table word.

=========  ======  ==========================================================
Bits       Field   Content
=========  ======  ==========================================================
30:11      T[i]    ln(1 + i/1024), unsigned Q0.20, at most 726,305
10:0       D[i]    T[i+1] - T[i], unsigned, 512 to 1,024
=========  ======  ==========================================================

The table is the constant ROM ``mbt_log_lntab``. It is produced from the
formula above by the generator ``rtl/log/mbt_log_lntab_gen.py``, run as
``python3 rtl/log/mbt_log_lntab_gen.py -o rtl/log/mbt_log_lntab.v``, and the
generated file must not be edited by hand. The ROM is written as eight banks
of 128 words, because synthesis would otherwise take the whole table for a
memory above its 4,096-bit limit.

The logarithm is then

  L(x) = e * LN2_Q20 + T[i] + floor((D[i] * t + 2^12) / 2^13),

with LN2_Q20 = 726,817, the value of ln 2 in Q0.20 rounded to nearest. Every
term is exact in the widths used, so L(x) has no overflow and no further
rounding. The largest value is L(2^24 - 1) = 17,443,608, below 2^25.

10.2.3 Line integral
~~~~~~~~~~~~~~~~~~~~

The unit keeps one register, L0, the logarithm of the I0 of the current view.
An I0 beat loads L0 with L(data) when it reaches the output stage of the
logarithm, so the SAMPLE beat that follows it in the next cycle already uses
the new value. L0 is 0 after reset.

For a SAMPLE beat with data x the line integral is formed from the signed
difference d = L0 - L(x) in Q5.20 as

  p = floor((d + 2^7) / 2^8),

which rounds half up to Q4.12. A negative p becomes 0 (a sample brighter than
I0), and a p above 65,535 becomes 65,535 (ln(I0/I) of 16 or more). Every beat
other than SAMPLE carries p = 0 through the rest of the pipeline, so its
output p' is 0 as well.

10.2.4 Beam-hardening correction
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The correction is the cubic p' = c1*p + c2*p^2 + c3*p^3, evaluated by
Horner's rule as p' = p*(c1 + p*(c2 + p*c3)). The following table lists the
coefficient formats. The coefficients are static registers. The unit reads
them directly in every cycle, because they change only while the block is
disabled and drained.

===========  ===================  ====================  =======================
Coefficient  Format               Weight of the LSB     Range
===========  ===================  ====================  =======================
c1           unsigned Q2.14       2^-14                 0 to 3.99994
c2           signed, two's compl  2^-18                 -0.125 to 0.124996
c3           signed, two's compl  2^-22                 -0.0078125 to 0.0078123
===========  ===================  ====================  =======================

The coefficients c1 = 0x4000, c2 = 0 and c3 = 0 give p' = p exactly. The
steps below use integers scaled by the weight given. All products are exact
and every shift is arithmetic, so floor() rounds towards minus infinity.

=====  ===================================================  ==========  ======
Step   Operation                                            LSB weight  Width
=====  ===================================================  ==========  ======
1      a = p * c3                                           2^-34       33
2      h1 = c2 + floor((a + 2^15) / 2^16)                   2^-18       18
3      b = p * h1                                           2^-30       35
4      h2 = c1 + floor((b + 2^15) / 2^16)                   2^-14       18
5      c = p * h2                                           2^-26       35
6      p' = floor((c + 2^13) / 2^14), limited to 0..65535   2^-12       16
=====  ===================================================  ==========  ======

Widths are signed widths. With p at most 65,535 none of h1 and h2 can leave
its width, so only the last step saturates. Each product is at most 17 by 18
bits, p being taken as a signed 17-bit operand.

With ``BEAM_HARDENING_ON`` = 0 the result is p' = p, and the six steps are
replaced by a plain delay of the same length, so that the latency does not
depend on the build.

10.2.5 Pipeline and latency
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A beat presented on ``mbt_ing_smp_*`` in cycle c leaves on ``mbt_log_smp_*``
in cycle c + ``MBT_LOG_LAT``. The initiation interval is one beat per cycle in
both builds. The following table lists the stages.

=======  ==================================================================
Stage    Work
=======  ==================================================================
s1       input registered, leading-one position e
s2       normalization shift, mantissa m
s3       table read, e * LN2_Q20
s4       interpolation product D[i] * t, base e * LN2_Q20 + T[i]
s5       L(x)
s6       L0 load on I0, p on SAMPLE
s7-s12   beam-hardening steps 1 to 6, or the delay
=======  ==================================================================

The following table lists the constants of the unit, defined in
``mbt_log_defs.vh``.

=======================  =======  ===========================================
Constant                 Value    Meaning
=======================  =======  ===========================================
``MBT_LOG_LAT``          12       input beat to output beat, both builds
``MBT_LOG_LN_LAT``       6        input beat to p, and to the L0 load
``MBT_LOG_BHC_LAT``      6        p to p'
``MBT_LOG_LN2_Q20``      726817   ln 2 in Q0.20
=======================  =======  ===========================================

10.2.6 Reset and special cases
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Reset empties the pipeline, so no beat that was in flight leaves the unit, and
clears L0 to 0. A beat presented in the first cycle after reset is processed
normally. Log does not see enable, disable, the history clear or the CRC
verdict. A view with a bad CRC or a wrong length is processed like any other,
and a runt leaves its I0 in L0 until the next I0 replaces it. A SAMPLE beat
that arrives after reset and before any I0 beat uses L0 = 0, so its p is 0.
A beat of kind 3, which ingest never sends, passes with p' = 0 and leaves L0
unchanged. The unit raises no events.

10.2.7 Accuracy
~~~~~~~~~~~~~~~

Before the output rounding, the error of d against the exact ln(I0/I) is below
2^-16. It comes mostly from the rounding of LN2_Q20, and the table rounding,
the interpolation rounding and the curvature between table entries add at
most 2^-21 each. The result p is therefore within 2^-12 of ln(I0/I) wherever
it is neither clamped nor saturated, which is well inside the required 2^-10.
The correction adds at most p * 2^-14 + 2^-13 (2^-10 + 2^-13 at p = 16)
against a float64 evaluation of the same cubic on the same p, limited to the
same range, because h1 and h2 are rounded before they are multiplied by p.
