.. ===========================================================================
.. angle.rst : angle unit and shared sine and cosine pipeline
.. ===========================================================================

10.4 Angle
----------

Angle (``mbt_ang``) works on the view record that ingest emits for every
accepted view. It unwraps the 20-bit gantry angle, marks the first view of
each rotation, measures the mean angle increment over every completed
rotation, and predicts the angle of the target view k+d together with its
sin 2θ and cos 2θ. For a view whose header cannot be trusted it predicts the
angle and the view number from the last good view. It also attaches an armed
commit to the first view of a rotation.

The unit is a fixed-latency pipeline without backpressure. Every record that
enters leaves exactly ``MBT_ANG_LAT`` cycles later. All arithmetic on angles
is modulo 2^20 and all arithmetic on view numbers modulo 2^32.

10.4.1 Ports
~~~~~~~~~~~~

The following table lists the ports of ``mbt_ang`` beyond ``clk`` and
``rst_n``. Every output is a function of registers of the unit alone.
``mbt_ang_commit_slot`` is decoded from three of them, and every other output
is driven from a register.

============================  ====  =====  ========================================
Port                          Dir   Width  Description
============================  ====  =====  ========================================
``mbt_reg_cfg_load``          in    1      load of the active configuration
``mbt_reg_cfg_nviews``        in    13     views per rotation N, static, not used
``mbt_reg_cfg_lookahead``     in    9      lookahead d, 1 to 256, static
``mbt_reg_drv_nom_incr``      in    32     nominal increment, 12 fraction bits
``mbt_reg_commit_armed``      in    1      a validated commit is armed
``mbt_ang_commit_slot``       out   1      a rotation start can take the commit
``mbt_ing_rec_valid``         in    1      input record, one-cycle pulse
``mbt_ing_rec``               in    296    input record
``mbt_ang_rec_valid``         out   1      output record, one-cycle pulse
``mbt_ang_rec``               out   296    output record
============================  ====  =====  ========================================

N enters the unit only through the nominal increment, which the register unit
derives from it, so ``mbt_reg_cfg_nviews`` is left unconnected inside.

10.4.2 Record fields
~~~~~~~~~~~~~~~~~~~~

A view is good when ``FLAGS.PRED_ONLY`` is clear and bad otherwise. The
following table lists the fields that angle writes. Every other field passes
unchanged.

===========  ===================================================================
Field        Content
===========  ===================================================================
VIEW         header view number of a good view, V_g + n for a bad view
ANGLE        header angle of a good view, predicted angle for a bad view
TARGET       VIEW + d
PANGLE       predicted angle of the target view
PSIN, PCOS   sin 2θ and cos 2θ of PANGLE from ``mbt_sincos``
FLAGS        bit ``ROT_START`` and bit ``COMMIT`` written, others unchanged
===========  ===================================================================

10.4.3 State
~~~~~~~~~~~~

The unit keeps the state below. Reset and ``mbt_reg_cfg_load`` both set every
register to the value given, except that reset clears INCR and Q. The register
unit raises ``mbt_reg_cfg_load`` only when no view is in flight.

===========  =====  ============================  ======================================
Name         Width  At ``mbt_reg_cfg_load``       Meaning
===========  =====  ============================  ======================================
FIRST        1      1                             no view since the load
HAVE_GOOD    1      0                             a good view since the load
A_G          20     0                             ANGLE of the last good view
V_G          32     0                             VIEW of the last good view
NBAD         32     0                             accepted views since the last good one
A_P          20     0                             ANGLE of the previous view
U_P          32     0                             unwrapped angle of the previous view
REV          12     0                             revolution of the last rotation start
MEAS         1      0                             a rotation measurement is running
SPOIL        1      0                             the running rotation had a backward step
U_R          21     0                             bits 20:0 of U at the last rotation start
CNT          16     0                             views since the last rotation start
INCR         32     ``mbt_reg_drv_nom_incr``      increment in use, 12 fraction bits
PEND         2      0                             views until the new increment applies
Q            32     kept                          quotient of the last rotation
===========  =====  ============================  ======================================

The nominal increment is floor(2^32 / N) counts with 12 fraction bits. It
depends only on the static N, so the unit does not reload it at a commit. Q
is read only through PEND, which the load clears, so its value after a load
does not matter.

10.4.4 Per-view steps
~~~~~~~~~~~~~~~~~~~~~

The steps below are applied to each record in order of arrival. Every value
on the right-hand side is the state before the record, except where a step
uses a result of an earlier step. sext(x) is the 20-bit value x read as a
two's-complement number.

1. Increment update. If PEND = 1, INCR takes the value Q. If PEND is not 0,
   PEND decreases by one.
2. View class. g = 1 for a good view, and 0 for a bad one. For a good view
   n = 0, ANGLE and VIEW are the header fields. For a bad view n = NBAD + 1
   (modulo 2^32) and

   ANGLE = A_G + floor((n·INCR + 2^11) / 2^12)

   VIEW = V_G + n

   where the product n·INCR is taken modulo 2^32 before the rounding, so
   that only its bits 31:0 matter.
3. Prediction. PANGLE = ANGLE + floor((d·INCR + 2^11) / 2^12), with d·INCR
   taken modulo 2^32. TARGET = VIEW + d. PSIN and PCOS are the outputs of
   ``mbt_sincos`` for PANGLE.
4. Unwrap. U = ANGLE if FIRST = 1, else U = U_P + sext(ANGLE − A_P) modulo
   2^32. The revolution of the view is r = U[31:20].
5. Backward step. b = 1 when the view is good, HAVE_GOOD = 1 and
   sext(ANGLE − A_G) < 0. A zero difference is not a backward step.
6. Rotation start. ``ROT_START`` = 1 when FIRST = 0 and (r − REV) modulo 2^12
   lies in 1 to 2,047. The first view after a load is never a rotation start.
7. Rotation measurement, described in section 10.4.5.
8. Commit, described in section 10.4.7.
9. State update. FIRST = 0, A_P = ANGLE, U_P = U. REV = r when the view is the
   first after the load or a rotation start. For a good view A_G = ANGLE,
   V_G = VIEW, HAVE_GOOD = 1 and NBAD = 0. For a bad view NBAD = n.

A bad view's header is never used, whether the view failed its CRC or had a
framing error. Before the first good view after a load the prediction starts
from angle 0 and view number 0. Because a good view is compared with the
previous view, whether good or predicted, the unwrapped angle stays correct
through any run of bad views as long as each step is less than half a
revolution.

The revolution counter r advances by exactly one when the angle wraps past
zero. A rotation start is marked only when r passes the revolution of the
last mark, so a view that falls back below zero (after a backward step, or a
good view just behind an overshooting prediction) cannot mark the same
rotation twice.

10.4.5 Mean increment
~~~~~~~~~~~~~~~~~~~~~

The first rotation start after a load begins the first measurement. Each
later rotation start completes one rotation and starts the next. The steps
for a record are:

1. SPOIL' = SPOIL or b.
2. If the view is a rotation start, MEAS = 1, SPOIL' = 0 and CNT ≠ 65,535,
   the divider starts with dividend D = (U − U_R)[20:0] · 2^12 and divisor
   C = CNT + 1, and PEND = 2. The divider gives Q = floor(D / C) after
   ``MBT_ANG_DIV_LAT`` cycles.
3. If the view is a rotation start, MEAS = 1, U_R = U, CNT = 0 and
   SPOIL = 0. Otherwise CNT = min(CNT + 1, 65,535) and SPOIL = SPOIL'.

The divider is a restoring shift-subtract divider that produces two quotient
bits per cycle. C is the number of views of the completed rotation, counted
from the view after the previous rotation start to this one, so Q is the mean
advance per view in counts with 12 fraction bits. Every rotation has at least 2 views and
advances by less than 2^21 counts, so D < 2^33 and Q < 2^32.

The new increment takes effect at step 1 of the second record after the
rotation start, because the division runs in the background and is not
finished when the next record arrives. Until the second rotation start after a load INCR is the
nominal increment. A rotation that contains a backward step, or that runs for
65,535 views or more, is not used, and the increment in use is kept. The
divider needs ``MBT_ANG_DIV_LAT`` cycles, which is less than twice the
minimum record spacing of 16 cycles, so its result is always ready at that
record. The bound checker asserts this.

10.4.6 Backward steps
~~~~~~~~~~~~~~~~~~~~~

A backward step (step 5 of section 10.4.4) puts the block in safe state
through the checker, which makes its own comparison of header angles. Angle
takes no action beyond keeping the step out of the mean increment: the record
is processed normally with its header angle, the unwrapped angle follows it,
and the rotation in progress is spoiled so that it does not update INCR. No
flag is written for it.

10.4.7 Commit attachment
~~~~~~~~~~~~~~~~~~~~~~~~

The record of a rotation start is in stage s9 in cycle c + 9, where c is its
input cycle. In that cycle ``mbt_ang_commit_slot`` is high unless an attach
has been made since ``mbt_reg_commit_armed`` was last low. The commit is
attached in a cycle in which ``mbt_ang_commit_slot`` and
``mbt_reg_commit_armed`` are both high. Angle and the register unit each form
this AND, angle to mark the record and the register unit for its own state
(section 11.5). The record then leaves in cycle c + ``MBT_ANG_LAT`` with its
``COMMIT`` flag set. The register unit lowers ``mbt_reg_commit_armed`` at the
edge that ends the attach cycle, so each commit is attached to exactly one
record. A rotation start that meets a low ``mbt_reg_commit_armed`` gets no
``COMMIT`` flag, and an armed commit waits for the next rotation start.

``mbt_ang_commit_slot`` does not depend on ``mbt_reg_commit_armed``, so that
no path runs from an input of the unit to an output.

The commit flag of the input record is overwritten. Angle itself uses no
shadow register, so a commit changes nothing inside it.

10.4.8 Sine and cosine
~~~~~~~~~~~~~~~~~~~~~~

``mbt_sincos`` turns a 20-bit angle θ into sin 2θ and cos 2θ in signed Q1.14.
It is shared with fit, which instantiates its own copy. It accepts one angle
in every cycle and delivers the result exactly ``MBT_SINCOS_LAT`` (3) cycles
after the input, with ``out_valid`` following ``in_valid``.

The following table lists its ports.

===============  ====  =====  ==============================================
Port             Dir   Width  Description
===============  ====  =====  ==============================================
``clk``          in    1      clock
``rst_n``        in    1      asynchronous reset, active low
``in_valid``     in    1      input valid
``in_angle``     in    20     binary angle θ, 2^20 per revolution
``out_valid``    out   1      ``in_valid`` delayed by 3 cycles
``out_sin2``     out   16     sin 2θ, signed Q1.14
``out_cos2``     out   16     cos 2θ, signed Q1.14
===============  ====  =====  ==============================================

Doubling the angle drops bit 19, so the quadrant of 2θ is q = θ[18:17] and
the position in it is p = θ[16:0]. The mirrored position is m = 2^17 − p
(1 to 2^17). The quarter-wave function S(x) for 0 <= x <= 2^17 is

S(x) = B[i] + floor((E[i]·f + 2^8) / 2^9), with i = floor(x / 2^9) and
f = x mod 2^9.

The table has 257 entries, generated by ``rtl/ang/gen_sincos_rom.py`` into
``rtl/ang/mbt_sincos_rom.v``:

* B[i] = floor(16384·sin(π/2 · i/256) + 0.5), for i = 0 to 256,
* E[i] = B[i+1] − B[i] for i = 0 to 255, and E[256] = 0.

B fits 15 bits (B[256] = 16,384) and E fits 7 bits (0 to 101). The outputs
follow from the quadrant as the following table gives.

======  ===========  ===========
q       sin 2θ       cos 2θ
======  ===========  ===========
0       S(p)         S(m)
1       S(m)         −S(p)
2       −S(p)        −S(m)
3       −S(m)        S(p)
======  ===========  ===========

Both outputs lie in [−16,384, 16,384]. Over all 2^20 inputs the largest
difference from 16384·sin 2θ and 16384·cos 2θ in float64 is 1.0006 LSB.

The stages are: s1 quadrant, p and m registered; s2 table read and the
products E[i]·f + 2^8; s3 sum and sign. Reset clears every register.

10.4.9 Pipeline and latency
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The following table lists the stages of ``mbt_ang``. Stage sk holds a record
that entered k cycles earlier.

=======  ==================================================================
Stage    Work
=======  ==================================================================
s1       record held, step 1 at entry, n and view class
s2       partial products of n·INCR and d·INCR (``mbt_step_mul``)
s3       partial sums with the rounding constant (``mbt_step_mul``)
s4       rounded offsets
s5       ANGLE and VIEW
s6       PANGLE and TARGET, unwrapped angle U, backward step
s7       rotation start, measurement and state update, divider start
s7-s9    ``mbt_sincos`` on PANGLE
s9       commit attachment
s10      output register
=======  ==================================================================

The following table lists the constants of the unit, defined in
``mbt_ang_defs.vh``.

=======================  =====  =============================================
Constant                 Value  Meaning
=======================  =====  =============================================
``MBT_ANG_LAT``          10     input record to output record
``MBT_ANG_II``           16     minimum spacing of input records
``MBT_ANG_DIV_LAT``      17     divider start to quotient
=======================  =====  =============================================

The state of one record is complete at the end of s6, so records spaced 16
cycles or more apart are processed independently. Ingest spaces them at least
21 cycles apart.

10.4.10 Reset and configuration
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Reset clears the state, the pipeline, the divider and the output record.
``mbt_reg_cfg_load`` sets the state of section 10.4.3 and stops a running
division, and its PEND = 0 drops a quotient not yet applied. A history clear
and a safe-state clear do not affect angle. Disable and enable act only
through the records that arrive and the load at enable.
