==========================================
Maybole-ATCM prediction on small detectors
==========================================

.. ===========================================================================
.. prediction.rst : prediction forms measured in the reference model
.. ===========================================================================

1 Prediction path
=================

The fit unit predicts the metric of the target view k+d from the opposite
entry, corrected by the odd part of the metric, and blends it with the 2theta
fit (specification sections 10.6.6 and 10.6.7). With p(j) the metric of ring
entry j and o(j) = p(j) - p(j - W) its odd part, the corrected opposite value
is

    p_opp = p(k + d - W) + omega * (2 o(k) - o(k - d))

The prediction tests run with beta = 1.0 and omega = 1.0, so PPRED is p_opp.
Its error against the metric of view k+d is minus the second difference of
the odd part over the lookahead, o(k + d) - 2 o(k) + o(k - d). The even part of the
metric, which carries most of the angular modulation, cancels exactly, and
the error stays small wherever the odd part bends little over 2d views.

The requirement is met at 64 channels (``top_prediction_default``) and missed
off centre at 16 channels (``top_prediction16_default``, a known issue). At
16 channels the error comes from kinks of the boxcar maximum, and none of the
other forms measured in the reference model reaches the figure there. At 32
channels it is missed on off-centre ellipses of ratio 2.5 with a semi-major
axis of 150 mm, and on one of 170 mm (``top_prediction32_default``, a known
issue, section 6). With the channels spaced evenly in fan angle, more
off-centre ellipses miss at 32 channels, and an off-centre circle of 150 mm
misses at 16 channels on some noise seeds (section 6.4).

2 Method
========

Every figure below comes from ``make prediction-study``, which runs
``dv/model/prediction_study.py`` outside CI in about six minutes. The script
drives the block model with the registers, phantoms, seeds and view counts of
the prediction tests (1,800 views per phantom, N = 1,200, W = 600, d = 8) and
takes the metric, PPRED and setpoint of every record. Other forms are computed
from the same metrics in integer arithmetic and turned into setpoints by the
modulation model. A share is taken as the check of the prediction tests takes
it: the setpoint is converted back to a line integral and compared with the
metric of view k+8 for the 1,192 records from k = W on. The script asserts
that its own design form gives the model's PPRED and setpoint on every record.
Its design figures equal those that the check of both prediction cases reports
on the model's frames.

The two bounds in section 4 are not designs. The least-squares bound fits 41
weights over ring entries k to k-15 and k-W-12 to k-W+20 to each phantom
alone, and the hindsight bound takes, for each view, whichever of two forms
turns out better. The least-squares bound is scored on the metric directly.

Each phantom is written as its axis ratio and the position of its centre in
mm. One Poisson noise seed is used per phantom, as in the tests, except in
part ``angle`` (section 6.4), which runs several.

3 Error sources
===============

3.1 At 16 channels
------------------

At 16 channels the 9-channel boxcar is 281 mm wide in a 500 mm field, so it
covers most of the ellipse at every angle. The metric then changes little
over a rotation (0.3 to 0.8 off centre), and its course is set by kink events,
views where the largest boxcar moves or an ellipse edge crosses a ray inside
it. A ray that an edge has just entered rises with the square root of the
edge's travel, so each event bends the metric within a few views.

Off centre, the events of the present half rotation and those of the opposite
half fall at different angles, so they do not cancel in the second
difference. Between 91 % and 98 % of the misses lie within d views of an
event in the present or the opposite half, against 23 % to 48 % of all views.
The error of the noise-free boxcar maximum equals the measured error, so the
misses are not caused by noise. The fit does not help either, because its
residual (0.066 to 0.081 RMS off centre at ratio 1.5 to 2.5) exceeds the
limit.

The following table gives the error sources of the design form per phantom.
Range, step and events are taken over views 600 to 1,799. Offset is the error
of the plain opposite entry and error that of the corrected one, both as 95th
percentiles. Fit residual is the RMS residual of the float64 least-squares
2theta fit over the window, averaged over every 50th view.

=============  =======  =====  =====  ======  ========  ======  =====  ==========  ==========  ==========
Phantom        Within   Range  Step   Events  Fit       Offset  Error  Error,      Misses      Views
               0.05 %                         residual                 noise-free  near event  near event
                                                                                   %           %
=============  =======  =====  =====  ======  ========  ======  =====  ==========  ==========  ==========
1.0 (0, 0)     100.0    0.02   0.020  0       0.003     0.008   0.022  0.000       none        0.0
1.0 (34, -20)  99.3     0.33   0.014  6       0.037     0.287   0.022  0.007       0.0         13.4
1.0 (-28, 28)  99.3     0.34   0.017  6       0.038     0.288   0.023  0.007       0.0         13.4
1.5 (0, 0)     100.0    0.51   0.032  6       0.047     0.005   0.013  0.000       none        8.1
1.5 (34, -20)  86.2     0.81   0.051  11      0.081     0.594   0.106  0.109       93.3        27.2
1.5 (-28, 28)  89.7     0.77   0.054  10      0.075     0.530   0.085  0.088       95.1        23.3
2.0 (0, 0)     100.0    0.44   0.045  14      0.052     0.004   0.009  0.000       none        17.4
2.0 (34, -20)  76.5     0.60   0.052  19      0.071     0.474   0.136  0.134       93.6        44.3
2.0 (-28, 28)  82.1     0.63   0.054  14      0.067     0.527   0.126  0.122       91.5        32.4
2.5 (0, 0)     100.0    0.32   0.081  22      0.062     0.003   0.007  0.000       none        24.5
2.5 (34, -20)  76.3     0.58   0.051  24      0.066     0.423   0.144  0.143       97.5        47.7
2.5 (-28, 28)  73.7     0.56   0.054  22      0.069     0.424   0.144  0.147       91.4        41.8
=============  =======  =====  =====  ======  ========  ======  =====  ==========  ==========  ==========

The eight misses of each off-centre circle are records of the plain opposite
entry (W <= k < W + d), which no event explains.

3.2 At 64 channels
------------------

At 64 channels the boxcar is 70 mm wide and sits inside the ellipse. The
metric follows the ellipse's modulation (range 2.1 to 3.6 at ratio 1.5 to
2.5), events bend it far less than that range, and the corrected opposite
value stays within 0.03 at the 95th percentile.

The following table gives the same figures for the design form at 64
channels.

=============  =======  =====  ======  ========  ======  =====
Phantom        Within   Range  Events  Fit       Offset  Error
               0.05 %                  residual
=============  =======  =====  ======  ========  ======  =====
1.0 (0, 0)     99.9     0.03   0       0.004     0.011   0.026
1.0 (34, -20)  99.9     0.04   22      0.005     0.020   0.028
1.0 (-28, 28)  99.9     0.04   22      0.004     0.019   0.029
1.5 (0, 0)     100.0    2.08   12      0.099     0.008   0.016
1.5 (34, -20)  99.2     2.10   22      0.104     0.258   0.020
1.5 (-28, 28)  99.3     2.10   20      0.104     0.284   0.020
2.0 (0, 0)     100.0    3.06   20      0.241     0.006   0.016
2.0 (34, -20)  100.0    3.08   22      0.245     0.379   0.019
2.0 (-28, 28)  100.0    3.08   22      0.245     0.443   0.019
2.5 (0, 0)     100.0    3.58   20      0.358     0.005   0.013
2.5 (34, -20)  99.7     3.62   24      0.361     0.459   0.022
2.5 (-28, 28)  99.2     3.61   24      0.361     0.539   0.027
=============  =======  =====  ======  ========  ======  =====

4 Other forms
=============

4.1 Results
-----------

Each form below uses the present record, ring entries and the fit value,
which are the inputs the architecture gives the fit. The row-group sum form
is the exception, because it needs the sum from reduce in the record and in
the ring. Where an entry a form reads was not written since the load, the
plain opposite entry is used, as the specification does for the correction.

The damped form comes from a grid over three weights, the prediction being
p(k) + a (p(k) - p(k-d)) + b (p(k+d-W) - p(k-W)) + c (p(k-W) - p(k-d-W))
with each weight from -1 to 1.5 in steps of 0.125, scored on the metric
directly on the twelve test phantoms at 16 channels (part ``grid`` of the
script). Its best point (a, b, c) = (0.375, 0, -0.125) reaches 88.1 % and the
single weight a = 0.25 reaches 88.0 %. Scored through the setpoint, the
single weight reaches 88.2 % and the best point 87.6 %, so the single weight
is taken. It also needs one multiplier pass and no change of the reads.

The following table gives the smallest share over the twelve test phantoms
for each form.

====================================  ==========================================  ===========  ===========
Form                                  Prediction                                  16 channels  64 channels
                                                                                  %            %
====================================  ==========================================  ===========  ===========
design, second order, omega 1.0       p(k+d-W) + 2 o(k) - o(k-d)                  73.7         99.2
second order, omega 0.75              p(k+d-W) + 0.75 (2 o(k) - o(k-d))           48.7         57.7
first order, omega 1.0                p(k+d-W) + o(k)                             75.2         88.3
plain opposite, omega 0               p(k+d-W)                                    3.4          20.6
opposite entries 4 views earlier      design form on entries shifted by -4        74.6         98.7
opposite entries 4 views later        design form on entries shifted by +4        74.0         99.5
fit blend, beta 0.9                   p_fit + 0.9 (p_opp - p_fit)                 75.8         80.9
row-group sum                         p(k) plus the design form's change of       68.4         34.6
                                      the row-group sum over 9
median of three                       median of design, first order and linear    79.2         97.6
linear extrapolation                  2 p(k) - p(k-d)                             82.6         97.4
damped extrapolation                  p(k) + 0.25 (p(k) - p(k-d))                 88.2         41.0
adaptive switch                       design or damped, whichever has the         85.1         97.3
                                      smaller error on the views that have
                                      arrived (filter 1/16)
bound, least squares                  41 entries, weights fitted per phantom      90.7         100.0
bound, hindsight                      better of design and damped per view        90.8         99.2
====================================  ==========================================  ===========  ===========

No form reaches 95 % at 16 channels, and neither bound does. A weaker
correction (omega 0.75) is worse at both widths, and blending in the fit
(beta 0.9) gains 2 points at 16 channels and loses 18 at 64. Shifting the
opposite entries, which stands for interpolating the opposite view, moves the
events without removing them. The row-group sum
crosses the same ray edges as the boxcar and bends as often. The damped
extrapolation gains most at 16 channels because the metric changes so little
there, and it fails at 64 channels, where the modulation is large.

The kinks repeat exactly one rotation later on a phantom that does not change,
but a prediction from the entry a rotation back is outside the architecture,
whose opposite entry is half a rotation back, and it is not measured here.

4.2 Cost in the fit unit
------------------------

The present correction reads four ring entries per view (k-W, k+d-W, k-d and
k-d-W) besides the record's own metric, with one 17 x 18-bit multiplier in
``mbt_fit_opp``. Its result is registered in cycle 8 of the fit, when the side
FIFO takes it with the window verdict. The FIFO is read when the solve ends in
cycle 23, so the correction path can grow by up to 15 cycles with the push
moved with it, and ``MBT_FIT_LAT`` stays at 25 of the fit's 56-cycle share of
the latency budget.

The following table estimates the change for each form from the RTL of the
fit unit. None was synthesized.

======================  ========================  ===========  ======  ============================================
Form                    Reads per view            Multipliers  Cycles  Registers and other logic
======================  ========================  ===========  ======  ============================================
omega or beta only      4, unchanged              1            0       register values only
first order             3                         1            0       one read and one subtractor fewer
shifted entries         4, other addresses        1            0       address offset, and one more read per
                                                                       entry for a true interpolation
row-group sum           4, wider entries          1            0       sum field in the record, ring entry 53 bits
                                                                       wide (a second column of RAM macros)
median of three         4                         1            1       two adders and three comparators
damped extrapolation    4, unchanged              1            0       mode bit in the shadow and active sets,
                                                                       two 18-bit multiplexers, weight in
                                                                       ``OPP_WEIGHT``
three free weights      4, unchanged              1, 3 passes  2       two 16-bit weights in the shadow, active
                                                                       and slot sets, two more differences and
                                                                       an accumulator, about 170 flops
adaptive switch         6, above the 5 allowed    1, 4 passes  3       both forms again for record k-d, two
                                                                       error filters of about 20 bits, or a store
                                                                       of 256 x 32 bits in place of the two extra
                                                                       reads
======================  ========================  ===========  ======  ============================================

5 Detector width and held-out phantoms
======================================

The grid of section 4.1 was run at 24 channels too. Its best point there is
(a, b, c) = (0.625, 0.125, -0.125), at 88.7 % on the metric directly. The
following table gives the smallest share over the twelve test phantoms at
other detector widths for the design form, the damped form and these weights.

========  ===========  ===========  ========================
Channels  Design       Damped       Weights
          %            %            (0.625, 0.125, -0.125) %
========  ===========  ===========  ========================
16        73.7         88.2         84.7
24        83.2         67.9         88.1
32        96.0         49.2         85.9
48        98.9         42.5         70.2
64        99.2         41.0         66.6
========  ===========  ===========  ========================

On the twelve test phantoms the design form meets the figure from 32 channels
on, but section 6 gives smaller ellipses on which it misses the figure at 32
channels. Below 32 channels, the best
form depends on the width, and none meets the figure. Weights that software
sets from NCH would give 88.2 % at 16 channels, 88.1 % at 24 and the design
figures from 32 on, at the cost of the three-weight form of section 4.2.
Widths between those listed were not run.

The damped weight was chosen on the test phantoms, so sixteen other phantoms
were run with their own seeds to check it: ratio 1.25, 1.75, 2.25 and 2.5,
each centred at (40, 0), (0, -40), (20, 25) and (-10, -15) mm. The following
table gives the smallest share over them.

========  ===========  ===========
Channels  Design       Damped
          %            %
========  ===========  ===========
16        70.6         87.7
64        99.2         40.8
========  ===========  ===========

6 Ellipses of 150 and 170 mm
============================

6.1 Scans
---------

The twelve test phantoms have a semi-major axis of 170 mm along x and I0 of
2^22. Part ``reach`` of the script (``dv/model/prediction_study.py reach``,
also run by ``make prediction-study``) measures the design form on ellipses
of 150 and 170 mm with either axis along x, at I0 of 2^20 and 2^22. Its scans
use the registers of the prediction tests with ``MA_REF`` at 200 mA, start at
gantry angle 0 and have their own seeds. An ellipse is written as its
semi-axes along x and y. One whose y axis is the longer is the ellipse of
the other orientation turned by 90 degrees.

The scanner model spaces the channels evenly in ray distance from the
isocentre, with the source 570 mm from it and a 500 mm field, and the
reference detector sees a Poisson draw of I0, as the other channels do.
Part ``angle`` spaces the channels evenly in fan angle instead and writes I0
itself into every header (section 6.4). Every share is taken over the 1,192
records from k = W on, as in section 2.

6.2 At 32 channels
------------------

At 32 channels the 9-channel boxcar is 141 mm wide. An ellipse of 150 x 60 mm
is 120 mm wide across its minor axis, so the boxcar covers all of it when
the rays run along its major axis, as at 16 channels (section 3.1).

The following table gives the share within 0.05 at 32 channels. The scans at
2^20 are those of ``top_prediction32_default``, whose check reports the same
counts on the frames of the design, and each scan at 2^22 keeps the seed of
the same ellipse at 2^20.

===============  ============  =====  ==============  ======  ======================================
Ellipse          Centre        I0     Within 0.05     Share   Measured by
mm               mm                   (of 1,192)      %
===============  ============  =====  ==============  ======  ======================================
150 x 60         (34, -20)     2^20   1,034           86.7    ``top_prediction32_default``, reach
60 x 150         (34, -20)     2^20   1,112           93.3    ``top_prediction32_default``, reach
150 x 60         (-28, 28)     2^20   1,070           89.8    ``top_prediction32_default``, reach
60 x 150         (-28, 28)     2^20   1,071           89.8    ``top_prediction32_default``, reach
170 x 68         (34, -20)     2^20   1,136           95.3    ``top_prediction32_default``, reach
68 x 170         (34, -20)     2^20   1,114           93.5    ``top_prediction32_default``, reach
170 x 68         (-28, 28)     2^20   1,174           98.5    ``top_prediction32_default``, reach
68 x 170         (-28, 28)     2^20   1,177           98.7    ``top_prediction32_default``, reach
170 x 68         (34, -20)     2^22   1,140           95.6    reach
68 x 170         (34, -20)     2^22   1,116           93.6    reach
170 x 68         (-28, 28)     2^22   1,181           99.1    reach
68 x 170         (-28, 28)     2^22   1,177           98.7    reach
===============  ============  =====  ==============  ======  ======================================

The figure is missed on every ellipse of 150 mm and on the 68 x 170 mm
ellipse at (34, -20) mm, at both values of I0. Raising I0 to 2^22 moves the
share of a 170 mm ellipse by at most 0.6 points. Part ``reach`` also gives
the error sources of section 3.1 for these scans. On the ellipses of 150 mm,
79 % to 89 % of the misses lie within d views of a kink event, against 32 %
to 35 % of all views, and the 95th percentile error of the noise-free boxcar
maximum (0.070 to 0.102) is within 0.003 of the measured one. The misses are
therefore caused by the kinks and not by noise, as at 16 channels.

6.3 At 16 and 64 channels
-------------------------

At 16 channels the circle of 150 x 150 mm at (-28, 28) mm and I0 2^20
reaches 1,163 of 1,192 records (97.6 %).

The following table gives the share within 0.05 at 64 channels for ellipses
with a semi-major axis of 150 mm along x at I0 2^20, as counts of 1,192
records with the share in parentheses.

===============  ==================  ==================  ==================
Ellipse          Centred             (34, -20) mm        (-28, 28) mm
mm
===============  ==================  ==================  ==================
150 x 150        1,174 (98.5 %)      1,183 (99.2 %)      1,175 (98.6 %)
150 x 100        1,192 (100.0 %)     1,189 (99.7 %)      1,189 (99.7 %)
150 x 75         1,192 (100.0 %)     1,192 (100.0 %)     1,190 (99.8 %)
150 x 60         1,192 (100.0 %)     1,190 (99.8 %)      1,190 (99.8 %)
===============  ==================  ==================  ==================

6.4 Channels evenly in fan angle
--------------------------------

Part ``angle`` of the script runs the design form with channel c of n at fan
angle ((c + 0.5) / n - 0.5) * 2 asin(250 / 570), which spaces the channels
evenly in fan angle, and with I0 itself in every header in place of a
Poisson draw. The registers are those of section 6.1. Each phantom is run
with noise seeds of its own, and the following table gives the smallest and
largest count of records within 0.05 of 1,192, and the number of seeds below
95 % (1,133 records).

========  ===============  ============  =====  =====  ==============  ==========
Channels  Ellipse          Centre        I0     Seeds  Within 0.05     Below 95 %
          mm               mm                          (of 1,192)
========  ===============  ============  =====  =====  ==============  ==========
16        150 x 150        (-28, 28)     2^20   40     1,130 - 1,147   8
16        150 x 150        (34, -20)     2^20   10     1,138 - 1,148   0
16        150 x 150        (0, 0)        2^20   10     1,190 - 1,192   0
32        170 x 68         (-28, 28)     2^20   5      1,122 - 1,135   4
32        170 x 68         (-28, 28)     2^22   5      1,131 - 1,134   1
32        170 x 68         (40, 0)       2^20   5      1,083 - 1,090   5
32        170 x 68         (40, 0)       2^22   5      1,090 - 1,096   5
32        170 x 68         (34, -20)     2^20   5      1,128 - 1,139   2
32        170 x 68         (34, -20)     2^22   5      1,137 - 1,146   0
========  ===============  ============  =====  =====  ==============  ==========

The circle at (-28, 28) mm sits at the edge of the figure at 16 channels and
misses it on 8 of its 40 seeds. With the channels evenly in ray distance and
a drawn header I0 it reaches 1,163 (section 6.3). At 32 channels the
170 x 68 mm ellipse misses on every seed at (40, 0) mm, and on some seeds at
(-28, 28) mm at both values of I0 and at (34, -20) mm at 2^20. With the
channels evenly in ray distance it meets the figure at (-28, 28) and
(34, -20) mm (section 6.2). At 64 channels the twelve ellipses of section
6.3 reach 1,174 to 1,192 records (98.5 % to 100 %) on three seeds each, so
the figure holds there with either spacing.

The part then tries other register settings and the forms of section 4.1 on
the worst of these ellipses, 170 x 68 mm at (40, 0) mm, with the same seeds.
``OPP_WEIGHT`` below 1.0 is scored as the form with that weight, and
``BLEND`` below 1.0 by running the block model with it. The following table
gives the share within 0.05 over the five seeds.

==================================  ===============  ===============
Setting or form                     I0 2^20          I0 2^22
                                    %                %
==================================  ===============  ===============
design, as in the table above       90.9 - 91.4      91.4 - 91.9
``OPP_WEIGHT`` 0 to 0.75            18.4 - 82.4      18.5 - 82.1
``BLEND`` 0 to 0.75                 18.0 - 59.5      18.1 - 59.1
first order                         85.7 - 86.7      86.3 - 86.8
opposite entries 4 views earlier    91.1 - 91.6      91.4 - 91.9
opposite entries 4 views later      90.7 - 91.6      91.6 - 92.1
row-group sum                       43.5 - 45.1      44.0 - 44.8
median of three                     93.3 - 93.9      94.0 - 94.5
linear extrapolation                94.7 - 95.2      95.0 - 95.4
damped extrapolation                52.8 - 54.0      53.1 - 53.7
adaptive switch                     90.3 - 91.2      90.4 - 90.9
==================================  ===============  ===============

Every register setting other than the design's does worse than the design.
The linear extrapolation 2 p(k) - p(k - d), which the design does not offer,
comes nearest and still misses the figure on some seeds at 2^20. At 16
channels it reaches 82.6 % on the test phantoms (section 4.1).

7 Conclusion
============

No form of the prediction that stays within the architecture reaches 95 %
at 16 channels off centre. The best one measured, the damped extrapolation,
reaches 88.2 % on the test phantoms and 87.7 % on the held-out ones. It
would need a setting that software selects at 16 channels, because it falls to
about 41 % at 64 channels. At 24 channels the design form reaches 83.2 % and
the best weights measured 88.1 %.
A per-view maximum over half a rotation does not carry the timing of the next
kink, so even a 41-weight least-squares fit to each phantom stops at 90.7 %.
The design form is therefore kept, and ``top_prediction16_default`` stays a
known issue. At 32 channels the design form misses the figure on the
off-centre ellipses of section 6.2, and ``top_prediction32_default`` is a
known issue as well. With the channels evenly in fan angle, the off-centre
circle of 150 mm at (-28, 28) mm misses at 16 channels on some seeds, more
ellipses miss at 32 channels, and no register setting or other form meets
the figure on the worst of them (section 6.4). Every phantom run at 64
channels meets it with either spacing.
