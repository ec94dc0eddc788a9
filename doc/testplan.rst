=====================================================
Maybole-ATCM test plan
=====================================================

.. ===========================================================================
.. testplan.rst : requirements, tests and cover points
.. ===========================================================================

1 Verification
==============

Maybole-ATCM is verified in simulation at two levels. Every unit has a
self-checking testbench under ``dv/unit/<unit>`` whose expected values come
from a reference model of its specification section or from an independent
implementation (float64, ``numpy.linalg.lstsq``, zlib). The top-level
testbench runs case scripts from the Python model of the whole block in both
builds and compares every frame byte for byte. The bound checkers of
``dv/checkers`` are compiled into the unit testbench of their unit and all of
them into the top-level testbench, so their assertions run in both. The
properties that simulation misses most easily are also proved at small sizes
by SymbiYosys (``make formal``).

The following table lists the make targets that carry the verification.

==================  ==========================================================
Target              Content
==================  ==========================================================
``make test``       every unit and top-level test, both builds
``make coverage``   line, branch and cover point coverage of ``make test``
``make formal``     proofs of ``formal/*`` at small sizes
``make mutants``    one-line RTL faults, each run against the test that
                    catches it
``make test-full``  full-size top-level cases outside CI (section 2.2)
==================  ==========================================================

Test names are the make targets without the ``test-`` prefix. A top-level
case runs in both builds as ``top_<case>_default`` and
``top_<case>_minimum``, except ``prediction_long``, which needs the opposite
view, and the ECG cases of section 3.6 that need the ECG unit, which run in
the default build only. Below, ``top_<case>`` stands for both unless a build is
named. Every top-level test also checks the port rules that the testbench
asserts (stream inputs ready from the second cycle after reset, quiet ports
and safe state in reset, command bytes held while stalled), the frame CRC
with zlib, the limits of every frame, and a latency of at most 192 cycles.

1.1 Run time in CI
------------------

``make ci`` runs ``lint``, ``test``, ``elab``, ``formal``, ``mutants`` and
``coverage`` one after the other, and ``JOBS`` sets how many tests or
proofs run at a time. The mutants run two at a time. Most of the CPU time
of ``make test`` goes into compiling the simulators, so the unit simulators
are compiled without optimization and the top-level simulators at -O1,
and both top-level simulators start first. ccache lets every simulator of
one run reuse the compiled Verilator runtime. A fresh clone starts without
a cache.

The following table gives the CPU time of each stage, measured with
``make ci JOBS=2`` from an empty build folder with the 152 runs of
``make formal``, and the wall time that two cores would take.
The machine was shared, so the wall time is estimated by placing every
simulator build, test, proof and mutant on two cores for its own CPU time,
in the order in which make started it. On that machine the same proofs
took 17 % more CPU time in one run than in another.

============  ============  ===================
Stage         CPU time (s)  Wall time on two
                            cores (s)
============  ============  ===================
``lint``                 7                    7
``test``             1,474                  739
``elab``                 5                    5
``formal``           2,026                1,012
``mutants``            521                  261
``coverage``             5                    5
total                4,038                2,028
============  ============  ===================

1.2 Mutants
-----------

``make mutants`` applies each row of ``dv/mutants/mutants.tsv`` to its own
copy of the repository and runs the test named in the row. A row passes
when that test fails on the fault, or when the test passes and the eqy proof
of the row in ``dv/mutants/equivalence`` shows the fault to be equivalent.
A build error or a wall-clock time-out counts as a failed row, and at most
two survivors are waived (M01 and M09, ``dv/mutants/waivers.tsv``). The
table holds 55 rows.

Rows M37 to M44 were drawn by ``draw.py --files`` from the limiter, checker
and link files that the safe-state rules changed, with one control and one
datapath line each from ``mbt_lim.v`` and ``mbt_lim_hist.v`` together and
from ``mbt_glk.v``, and two of each from ``mbt_chk.v``. The draw takes every
candidate line of the named files, so only M38 (history register) and M41
(checker event queue) fall on changed lines.

Rows M45 to M50 were drawn by ``draw.py --files --wires`` from the lines of
the safe-state rules. With ``--wires`` a wire declaration with an
initializer is a candidate and is read as a continuous assign of that wire,
and a line holding only ``generate`` no longer hides the statement after it.
``--match`` keeps only the statements whose first line matches a pattern.
Without ``--wires`` the candidates are unchanged. The candidate lists of
every unit are the same with and without the change on the present design
and on the commits that drew M01 to M44, and M31 to M44 are drawn again
unchanged there. The rows were drawn by the following commands, in this
order. M45 falls on the OR of the seen flags and M46 on the lowered
reference select of the checker::

   draw.py --wires --files rtl/chk/mbt_chk.v \
     --match 'mbt_chk_rec_safe =' --control 1 chk
   draw.py --wires --files rtl/chk/mbt_chk.v \
     --match 'mbt_chk_ref_read =' --datapath 1 chk
   draw.py --wires --files rtl/chk/mbt_chk.v rtl/chk/mbt_chk_safe.v \
     --match 'seen|rec_safe|ref_read|safe_rise|FLG_SAFE|safe_next|mbt_chk_kept|cause_next|watchdog_cause' \
     --control 1 --datapath 1 chk
   draw.py --wires --files rtl/lim/mbt_lim.v \
     --match 'fallback_load|fallback_next|ref_read|slew_top' --control 1 --datapath 1 lim

The following table gives the verdict of each row, run with
``dv/mutants/run.py --ids``.

=====  ======================================  ============================  ===========================
Row    Fault                                   Test                          Verdict
=====  ======================================  ============================  ===========================
M37    heat updated only when an added heat    ``lim_history``               killed (``a_decay_held``)
       meets a cooling step
M38    slew reference reset to all ones        ``lim_history``               killed (``a_reset_clears``)
M39    c1 fail flags cleared to all ones       ``chk_safe``                  equivalent (``M39.eqy``)
M40    checker record captured without valid   ``chk_safe``                  killed
M41    entry merge ANDs the cause bits         ``chk_safe_event_order``      killed
M42    checker power cap copy reset to         ``chk_safe``                  killed (``a_reset_clears``)
       all ones
M43    resend event raised without a resend    ``glk_backpressure``          killed
M44    link sending slot reset to all ones     ``glk_backpressure``          killed (``a_reset_clears``)
M45    safe record only when safe state is     ``chk_safe_setpoint``         killed
       high in its last cycles
M46    checker reference lowered outside       ``chk_safe``                  killed
       safe state                                                            (``a_ref_lowered_same_cycle``)
M47    second seen flag reset to 0             ``chk_safe``                  killed (``a_reset_clears``)
M48    entry bits take every cause not kept    ``chk_safe``                  killed
M49    limiter fallback loaded while its last  ``chk_safe_fallback_commit``  killed
       record carries a commit
M50    lower slew edge adds the down slew      ``lim_random``                killed
=====  ======================================  ============================  ===========================

M41 passes ``chk_safe``, so its row names ``chk_safe_event_order``, the test
of the checker event queue, which kills it. ``chk_safe_events`` kills it
too.

M38, M42 and M44 are reset values that the block never reads once the units
are connected. The checker holds safe state from reset, so in the first
cycle after reset the slew reference is lowered to the limiter's fallback
copy, which is 0, before any record reads it (M38). The checker reads its
power cap copy only for a record, and no record reaches the checker before
the first enable loads the copy (M42). The link reads its sending slot only
on the last byte of a frame, and a frame starts only in the cycle that
loads the slot (M44). They break the reset state that the specification
gives (limiter 10.8.8, checker 10.9.9, link 10.10.8), which the bound
checker ``dv/checkers/mbt_reset_sva.sv`` checks in every cycle of reset
after the first edge: the heat bound pipeline and history of the limiter,
the active copies, check pipeline and seen flags of the checker, and the
slot and resend state of the frame on the link. Its assertion ``a_reset_clears``
kills the three rows, and M21 as well.

The safe-state rules changed ``mbt_lim.v``, ``mbt_lim_hist.v`` and
``mbt_chk.v``, so the eqy records of M19, M21 and M23 were renewed. M19 and
M23 were proved again on the present limiter and checker. The eqy proof of
M21 (reset value of the c5 fail flags) fails on the checker's event queue,
which carries the flags into its slots, and M21 is now killed by
``a_reset_clears`` in ``chk_safe``, so its proof is no longer used.

M45 passes ``chk_safe``, which never clears safe state while a record is in
flight, so its row names ``chk_safe_setpoint``. ``chk_safe_random``,
``chk_safe_sweep`` and ``chk_safe_event_order`` kill it too.

M47 survived ``chk_safe``, 14 ``chk_safe_`` tests, ``lim_random``,
``lim_history`` and ``lim_caps``. The second seen flag is read only by the
third, and in the first cycle after reset the safe state is still high from
reset, so its reset value never reaches a record. The checker specification
(10.9.9) gives that reset sets the seen flags, and ``mbt_reset_sva.sv``
checks them in every cycle of reset, which kills M47.

M49 survived ``lim_random`` and 15 other ``lim_``, ``chk_safe`` and
``chk_watchdog`` tests that were run on it. Its limiter loads the shadow
fallback in every cycle in which its last record out carried a commit, so a
shadow fallback written after a commit reaches the limiter before the next
commit, and the two slew references part in the next safe cycle (limiter
10.8.4). No test wrote the shadow fallback in that gap.
``chk_safe_fallback_commit`` does, and 9 of its 12 cases show the fault.

Rows M51 to M56 are the share of the ECG gating unit, drawn by
``draw.py ecg`` with three control and three datapath lines. Its size among
the units would give it two or three rows. The test of each row follows from
its file and line by the rules of ``draw.py``. A fault in the interval sum
is run against ``ecg_m1``, because with M = 1 every mean is the sum itself
and no division hides an error in its low bits. The following table gives
the verdict of each row, run with ``dv/mutants/run.py --ids M51 M52 M53 M54
M55 M56``.

=====  ======================================  ============================  ===========================
Row    Fault                                   Test                          Verdict
=====  ======================================  ============================  ===========================
M51    history clear needs the enable off      ``ecg_states``                killed
       and a clear rule in one cycle                                         (``a_set_valid_clear``)
M52    R wave after a loss adds an interval    ``ecg_states``                killed
M53    event valid stuck at 0                  ``ecg_states``                killed
                                                                             (``a_acquire_to_gating``)
M54    interval sum cleared to all ones        ``ecg_m1``                    killed
M55    E_high · R formed with a subtraction    ``ecg_phase``                 killed (``a_phase_one_set``)
M56    window position adds the start          ``ecg_weight``                killed
=====  ======================================  ============================  ===========================

Every row was killed by the test it names, so ``ecg`` is listed in
``dv/mutants/ci_units.txt`` and its rows run in ``make mutants``. They took
3 min 23 s of CPU time together (1 min 46 s on two jobs), with their four
baselines and no ccache from earlier rows.

The rows of ``chk`` and ``lim`` run in ``make mutants`` because
``dv/mutants/ci_units.txt`` lists both units. Each row adds one build of
the limiter and checker testbench and one test run. With the ccache of
earlier rows and the baselines taken from ``make test``, M45 to M50 took
54 s of CPU time together.

2 Requirement figures
=====================

The following table maps every figure of the requirements to the tests that
check it.

=======================================  ============================================  ==========================================
Figure                                   Value                                         Tests
=======================================  ============================================  ==========================================
channels and row groups                  16 to 1,024 by 1 to 8                         ``ing_full`` (1,024 x 8, back to back),
                                                                                       ``ing_small``, ``top_large``,
                                                                                       ``reg_valid`` (static ranges),
                                                                                       ``full_*`` (section 2.2)
views per rotation                       600 to 4,800, even                            ``reg_valid``, ``ang_unit`` (600 and
                                                                                       4,800), ``top_random1`` to 3 (drawn),
                                                                                       ``full_*`` (600 and 4,800)
lookahead                                1 to 256 views                                ``top_lookahead_wrap`` (256),
                                                                                       ``ang_unit``, ``zrf_unit``,
                                                                                       ``reg_valid``
command latency                          at most 192 cycles, every build               ``top_latency`` (maximum over all
                                                                                       top-level tests), every top-level test
current limits                           min and max of the active kV                  ``lim_caps``, ``lim_random``,
                                                                                       ``chk_safe``, frame check of every
                                                                                       top-level test, proofs of section
                                                                                       4.12
power cap                                kV times mA under the cap                     ``lim_caps``, ``chk_safe``,
                                                                                       ``top_random1`` to 3, proofs of
                                                                                       section 4.12
anode heat                               projected heat under the limit                ``lim_caps``, ``lim_history``,
                                                                                       ``top_dr7_heat``, ``top_heat_cooling``,
                                                                                       proofs of section 4.12
rotation budget                          sum over N consecutive views                  ``lim_history``, ``top_dr1_budget``,
                                                                                       ``top_commit_budget``, frame check,
                                                                                       proofs of section 4.12
upward slew                              per view                                      ``lim_caps``, ``top_dr8_slew``, frame
                                                                                       check, proofs of section 4.12
safe-state entry                         within 8 cycles of each cause                 ``chk_safe``, ``top_safe_backward``,
                                                                                       ``top_safe_watchdog``, ``top_cap_fault``
view watchdog                            1.5 view periods                              ``chk_watchdog``, ``top_safe_watchdog``,
                                                                                       ``top_watchdog_idle``
ack deadline and resend                  one resend, then safe state                   ``glk_deadline``, ``glk_late``,
                                                                                       ``top_ack_deadline``, ``top_safe_ack``
readback monitor                         tolerance for a set number of views           ``glk_readback``, ``top_safe_readback``,
                                                                                       ``top_dr6_readback``
CRC-32                                   32 bits per cycle                             ``ing_crc_step``, ``ing_crc``,
                                                                                       ``glk_crc``
gain table                               8,192 entries                                 ``ing_full``, ``ing_table``,
                                                                                       ``top_large``
logarithm table                          1,024 entries, interpolated, Q4.12            ``log_accuracy``
logarithm accuracy                       within 2^-10 of float64                       ``log_accuracy``, ``top_model_selftest``
beam-hardening correction                programmable cubic                            ``log_bhc``, ``top_helical``
boxcar                                   9 channels, metric within 16 cycles           ``red_random``, ``red_b2b``
helical lead row group                   along the couch direction                     ``red_helical``, ``top_helical``
sine table                               quarter wave, interpolated                    ``ang_sincos``
fit window                               half a rotation, exact sums                   ``fit_lstsq``, ``fit_sums``
fit ring                                 4,096 entries                                 ``fit_sums``, ``top_ring_wrap``
z reference                              4,096 entries, interpolated                   ``zrf_unit``
gamma                                    0 to 1                                        ``mod_unit``
exp accuracy                             within 2^-11 relative                         ``mod_exp2``, ``top_model_selftest``
budget ring                              8,192 entries                                 ``lim_history`` (N = 1,200),
                                                                                       ``top_random1`` to 3 (N drawn up
                                                                                       to 4,800)
prediction                               within 0.05 for 95 % of views after the       ``top_prediction_default`` (each of
                                         first half rotation, 1,200 views, d = 8,      twelve ellipses),
                                         axis ratio 1.0 to 2.5, anywhere in the field  ``top_prediction_long_default`` (four
                                                                                       of them, section 2.1),
                                                                                       ``full_prediction_1024`` (section 2.2),
                                                                                       ``top_prediction16_default`` and
                                                                                       ``top_prediction32_default`` (16 and
                                                                                       32 channels, known issues)
ingest ready                             never low at one sample per cycle             ``ing_full``, every top-level test
=======================================  ============================================  ==========================================

The clock of 333 MHz is a synthesis and layout figure (``make synth`` and
``make pnr``) and has no simulation test.

2.1 Prediction at long lookaheads
---------------------------------

``top_prediction_long_default`` measures the prediction at lookaheads of 8,
64, 128 and 256 views, each with ``OPP_WEIGHT`` at 0x8000 (1.0, the weight of
``top_prediction_default``) and at 0 (the plain opposite view). It runs four
of the twelve ellipses of ``top_prediction_default`` with their seeds and
start angles, at 64 channels and 1,200 views per rotation. A scan has
1,200 + d views, so exactly half a rotation is measured after the first half
rotation. Every frame must equal the model's. The target is required at
d = 8 with the weight at 1.0, and every other figure is reported in the test
log only.

The following table gives the share of views within 0.05 of the measured
metric and the mean absolute error over the four ellipses, as measured by
``make test`` (``top_prediction_long_default``).

=====  ==========  ============  ============  ========  ============  =================  ===========
d      Weight      1.0 at        1.5 at        2.0       2.5 at        All four (views)   Mean
                   (34, -20) mm  (-28, 28) mm  centred   (34, -20) mm                     abs. error
=====  ==========  ============  ============  ========  ============  =================  ===========
8      1.0         99.8 %        98.7 %        100.0 %   99.3 %        99.5 % (2,387)     0.0080
8      0           100.0 %       37.3 %        100.0 %   21.5 %        64.7 % (1,553)     0.0737
64     1.0         99.7 %        24.5 %        100.0 %   36.2 %        65.1 % (1,562)     0.0793
64     0           100.0 %       37.3 %        100.0 %   21.3 %        64.7 % (1,552)     0.0737
128    1.0         99.8 %        25.2 %        100.0 %   3.7 %         57.2 % (1,372)     0.1518
128    0           100.0 %       37.3 %        100.0 %   21.3 %        64.7 % (1,552)     0.0737
256    1.0         99.7 %        20.2 %        100.0 %   24.8 %        61.2 % (1,468)     0.1173
256    0           100.0 %       37.3 %        100.0 %   21.3 %        64.7 % (1,552)     0.0737
=====  ==========  ============  ============  ========  ============  =================  ===========

Each ellipse contributes 600 views to a row, 2,400 in all. With the weight at
0 the error is the odd part of the metric at the target, so the figures
change little with d. The correction meets the target at d = 8 and is far better
than the plain opposite view there. At d = 64 it is worse on the ellipse of
ratio 1.5 and better on the ellipse of ratio 2.5, and its mean error is the
larger. At d = 128 it is worse on both off-centre ellipses of ratio above
1.0. At d = 256 it is worse on the ellipse of ratio 1.5 and slightly better
on the ellipse of ratio 2.5, and its mean error is again the larger. At
d = 64 and above neither weight brings the off-centre ellipses of ratio 1.5
and 2.5 near the 95 % of the target. The other eight ellipses of
``top_prediction_default`` and the second half of the rotation that it
measures are left out, so that the case runs in about twice the simulated
cycles of ``top_prediction_default``.

2.2 Full-size runs
------------------

Apart from the ten views of ``top_large``, the top-level tests of
``make test`` run small detectors. ``make test-full`` runs 1,024 channels by
8 row groups over one and a half rotations, and the prediction figure on a
1,024-channel detector, outside CI. A scan of 7,200 views of 8,197 beats
simulates about 59 million cycles and takes 30 to 36 minutes, so the cases
run in parallel, one job per core. The model
writes the view files under ``build/full`` in segments of 48 views, which the
DAS model loads one after the other, and a passing case removes them.

Every frame is compared byte for byte with the model by the scoreboard and
again by ``check.py``, which also checks current, power, upward slew and the
budget over every N consecutive frames. No case enters safe state after the
first clear. The case generator fails before the simulation when the model
shows that the fit window never filled, that the opposite view or its
correction was never used (default build), that the budget ring never
wrapped, or that a limit chosen for the case never bound. The scans use a
2.2 ellipse at (30, -20) mm with channel offsets, gains and six bad channels
(axial), or a tapered 2.0 ellipse at (-25, 30) mm with couch feed, z
reference, organ window and beam-hardening correction (helical, leading row
group along the couch). The wall time and the peak memory of the model and
the simulator are printed in each test log.

The following table lists the cases.

===========================  =======  =====  ======  ===  ===========================
Test                         Build    N      Views   d    Limits chosen to bind
===========================  =======  =====  ======  ===  ===========================
``full_axial_600``           default  600    900     16   max, heat, floor, slew
``full_helical_600``         default  600    900     32   power, budget, floor, slew
``full_prediction_1024``     default  1,200  21,600  8    none
``full_axial_4800``          default  4,800  7,200   48   max, budget, floor, slew
``full_helical_4800``        default  4,800  7,200   128  power, heat, floor, slew
``full_axial_4800_minimum``  minimum  4,800  7,200   48   max, budget, floor, slew
===========================  =======  =====  ======  ===  ===========================

The following table gives the results of the cases of ``make test-full``
on the present design, run with three jobs. Every frame of every case
equalled the model's, and the latency is the
largest over all views of the case, measured with the command link ready.
The bound counts are the model's bound codes of the frames (max, power,
heat, budget, floor), and the slew counts are the requests that lay above
or below the slew window.

===========================  ======  ========  =====================  ===========  ==============
Test                         Frames  Latency   Bound codes            Slew cut     Peak memory,
                                     (cycles)  max/pow/heat/bud/flr   up/down      model/sim (MB)
===========================  ======  ========  =====================  ===========  ==============
``full_axial_600``           900     89        22/0/127/0/479         213/442      68/17
``full_helical_600``         900     89        0/108/0/206/312        345/301      68/17
``full_prediction_1024``     21,600  89        not counted            not counted  131/67
``full_axial_4800``          7,200   89        565/0/0/652/3,826      1,755/3,907  71/18
``full_helical_4800``        7,200   89        0/254/1,778/0/2,503    2,543/2,505  71/18
``full_axial_4800_minimum``  7,200   85        192/0/0/662/3,793      844/3,766    72/18
===========================  ======  ========  =====================  ===========  ==============

In the 4,800-view scans the fit window of 2,400 views fills at view 2,400,
and in the default build the opposite view is used from there and its
correction from view 2,400 + d. The budget ring wraps after 4,799 views and
the fit ring after 4,096.

The following table gives the share of views within 0.05 after the first
half rotation on each of the twelve ellipses of ``full_prediction_1024``,
1,192 views each (1,200 views per rotation, d = 8, one row group).

=====  ========  ============  ============
Ratio  Centred   (34, -20) mm  (-28, 28) mm
=====  ========  ============  ============
1.0    100.0 %   100.0 %       100.0 %
1.5    100.0 %   99.3 %        99.3 %
2.0    100.0 %   99.7 %        100.0 %
2.5    100.0 %   99.8 %        99.3 %
=====  ========  ============  ============

Every phantom meets the target, 99.8 % of all views (14,274 of 14,304). All
30 misses fall in views 600 to 607, the first d views after the first half
rotation, where the entries that the odd-part correction reads are not yet
written and the plain opposite view is used. Their errors reach 0.27 at ratio
1.5 and 0.60 at ratio 2.5 off centre.

3 Block rules
=============

The following table maps the rules of the block specification, section by
section, to the tests that check them.

====================================================  ===========================================
Rule                                                  Tests
====================================================  ===========================================
3: ports quiet and safe state high during reset       every top-level test, ``top_reset_traffic``
3: stream inputs ready and APB served in the first    ``top_reset_traffic``, ``reg_apb``,
cycle after reset                                     ``glk_*``, ``ing_reset``
3: a packet cut by reset is not accepted, its         ``ing_reset``, ``top_reset_traffic``
remainder is a packet of its own
4.2: runt dropped, counted and logged, no sequence    ``ing_framing``, ``top_errors``
number
4.2: accepted view yields exactly one frame, unless   ``ing_*``, every top-level test,
its record is dropped on a full link queue            ``glk_overflow``, ``top_safe_queue``
4.2: framing error and CRC failure flagged            ``ing_framing``, ``ing_crc``, ``top_errors``,
``PRED_ONLY``, header predicted                       ``ang_unit``, ``zrf_unit``
4.2: beats past the trailer dropped                   ``ing_framing``
4.2: packet started while disabled never accepted     ``ing_framing``, ``top_enable_disable``
5.1: frame layout, byte order and CRC                 ``glk_crc``, every top-level test
5.1: sequence numbers without gap or duplicate        every top-level test, ``glk_overflow``,
                                                      ``glk:glk_frames:order`` (proof)
5.1: sequence number wraps at 2^16                    ``ing_wrap``
5.1: target view is view number plus d                ``ang_unit``, every top-level test
5.2: every flag bit                                   cover points CP-GLK-1 to CP-GLK-12
5.3: resend repeats the frame with ``RESEND``,        ``glk_deadline``, ``glk_safe``,
lowered when safe state began                         ``top_ack_deadline``,
                                                      ``glk:glk_frames:order`` (proof)
5.3: new frames before resends, no frame cut          ``glk_backpressure``, ``glk_latency``,
                                                      ``glk:glk_frames:order`` (proof)
6: each cause sets safe state within 8 cycles         ``chk_safe``, ``glk_readback``,
                                                      ``glk_deadline``, ``glk_overflow``,
                                                      ``top_safe_*``,
                                                      ``safe:safe_entry:entry`` (proof)
6: only a software clear resets the safe state        ``chk_safe``, ``top_safe_watchdog``,
                                                      ``safe:safe_entry:entry`` (proof)
6: safe setpoint keeps slew, heat and budget, never   ``chk_safe``
below min
6: queued and outstanding frames lowered to the       ``glk_safe``, ``top_safe_queue``
fallback with ``SAFE``
6: slew reference drops to the fallback on entry,     ``chk_safe``, ``glk_safe``
first frames after a clear rise within the slew
6: consecutive new frames within the up slew across   ``a_cmd_slew_up`` (section 3.3) in every
every safe entry and clear, and within one up slew    top-level test, ``top_safe_offsets``,
per record across records dropped on queue            ``top_safe_offsets_ready_low``,
overflow, frames started in safe state at most the    ``top_safe_dr17``,
fallback in force                                     ``top_safe_dr17_ready_low``,
                                                      ``top_safe_queue``,
                                                      ``top_safe_queue_gap``
6: other errors logged without safe state             ``top_errors``, ``glk_unknown``,
                                                      ``glk_late``, ``reg_apb``
7: static and table writes only when disabled and     ``reg_apb``, ``top_disable_drain``
drained
7: enable validates and loads static and shadow       ``reg_valid``, ``top_commit``
sets together
7: commit attached to the first view of the next      ``reg_commit``, ``ang_unit``,
rotation, every unit switches at that view            ``top_commit``, ``top_commit_budget``
7: armed commit refused as soon as the heat plus a    ``reg_commit_heat``, ``top_commit_heat``,
margin exceeds a lowered heat limit                   ``top_commit_heat_late``,
                                                      ``top_commit_heat_pass``
7: commit that keeps or raises the heat limit         ``top_commit_heat_keep``
passes while the heat cap binds
8: latency at most 192 cycles with ready held high    ``top_latency``, ``lat:top_latency:bound``
                                                      and ``bound_min`` (proofs)
9: table access while enabled or not drained          ``reg_apb``, ``top_disable_drain``
9: shadow write while a commit is armed or attached   ``reg_commit``, ``top_commit``
9: event push and pop in one cycle                    ``reg_events``
9: ack in the exact deadline cycle                    ``glk_deadline``, ``top_ack_deadline``
9: safe-state entry while a frame is on the link      ``glk_safe``
9: software clear and a new cause in one cycle        ``chk_safe``
9: readback and frame write on the history RAM        ``glk_readback``
9: commit and disable in one cycle                    ``reg_commit``
9: heat check failing while a commit is armed, with   ``reg_commit_heat``,
an attach, cancel or disable                          ``top_model_selftest`` (model rules)
====================================================  ===========================================

3.1 Proofs
----------

The following table lists the unbounded proofs of ``make formal`` that
carry the ordering, safe-state and latency rules. Each is a k-induction by
SymbiYosys with smtbmc, whose harness states the invariants that make the
induction step hold as assertions, or an abc pdr run where the table says
so, at 16 channels, an 8-view window and 16
views per rotation wherever the unit has those sizes. A run is named
folder:file:task of ``formal/``. Every property is also an assertion of the
named bound checker, which runs in Verilator in every test of its unit and
at the top level.

============================  ============================================  ========================================  ==================================
Run                           Property                                      Abstraction and environment               Checker assertions
============================  ============================================  ========================================  ==================================
``glk:glk_frames:order``      every queued record leaves once as a new      ``READBACK_ON`` = 0, every input free in  ``mbt_glk_sva``: ``a_in_order``,
                              frame in record order with its payload,       every cycle, deadline held, CRC step      ``a_no_loss``, ``a_new_first``,
                              FLAGS 15:12 and ``RESEND`` cleared and the    free (CRC bytes left to simulation)       ``a_resend_repeats``,
                              safe rules applied, a drop pulses the                                                   ``a_internal_flags``, ``a_hold``,
                              overflow cause, new frames go before                                                    ``a_frame_len``, ``a_cause_ack``,
                              resends, a resend repeats a sent frame, 16                                              ``a_cause_overflow``;
                              bytes held while stalled, ack given up and                                              ``mbt_glk_acktab_sva``:
                              table overflow pulse their causes in the                                                ``a_pick_pending``
                              next cycle
``glk:glk_frames:latency``    record to first byte at most 17 cycles, and   ready held high, records 20 cycles        ``mbt_glk_sva``: ``a_latency``
                              2 when the link is free                       apart, acks and safe state free
``glk:rb_trip:trip``          a compared readback word reaches the count    ``mbt_glk_rbmon`` alone, abc pdr,         ``mbt_glk_rbmon_sva``:
                              stage at most 5 cycles after it is taken      history read data free, frame starts 16   ``a_word_bound``,
                                                                            and dropped records 21 cycles apart, no   ``a_word_order``; ``mbt_glk_sva``:
                                                                            more first acks than frames started and   ``a_cause_readback``
                                                                            at most 16 waiting
``safe:safe_entry:entry``     reset, cap (max, min and power from the       ``mbt_chk`` with its heat, budget and     ``mbt_chk_sva``:
                              record, any failed verdict), backward angle,  slew history and its heat bound free      ``a_safe_within_bound``,
                              watchdog at 1.5 view periods and every link   (stubs in ``formal/safe``), static        ``a_link_cause_next``,
                              cause put the block in safe state with the    fields held, records 16 cycles apart      ``a_failure_next``,
                              cause recorded within 8 cycles of detection                                             ``a_cap_from_record``,
                              (6 for the cap, 1 for the others); only a                                               ``a_clear_leaves``,
                              clear with no cause present lowers it and                                               ``a_only_clear_lowers``,
                              empties the causes, and a clear in the                                                  ``a_clear_in_timeout_keeps``
                              timeout cycle of an enabled block keeps
                              safe state with the watchdog cause
``safe:safe_entry:events``    every event the checker raises finds room     as ``entry``, with clears 3 cycles apart  ``mbt_chk_sva``:
                              in its three-entry queue, and one leaves in   and link causes on the link bits only     ``a_evt_none_lost``,
                              every cycle in which events wait                                                        ``a_evt_head_leaves``
``reg:evt_queue:drops``       every checker event finds room in its queue   ``mbt_reg_evt`` alone, every source,      ``mbt_reg_sva``:
                              of the register unit, whatever the checker    slot push and pop free in every cycle     ``a_source_rate_chk``,
                              raises, every unit queue that holds an        except the limiter, held to four events   ``a_source_rate_lim``,
                              event moves one within five cycles, the own   in any 21 cycles                          ``a_chk_full_moves``,
                              place within five, every own event within                                               ``a_source_drop_counted``,
                              20, the limiter's queue never drops, and                                                ``a_apb_wait_bounded``
                              every drop of a unit queue sets the drop
                              flag and is counted in ``EVT_DROPS``
``reg:evt_queue:drops_min``   the bounds of ``drops`` with ``ECG_ON`` at    as ``drops``, minimum build               ``mbt_reg_sva``:
                              0, every own event within 20 cycles, at                                                 ``a_apb_wait_bounded``
                              most 19 wait states
``reg:ecg_enable:check``      a write that sets the ECG enable is refused   ``mbt_reg_apb`` alone, every APB input    ``mbt_reg_sva``: ECG enable
                              with code 7 exactly when tol, the refractory  and static value free                     check and lock assertions
                              time or the loss timeout is invalid, and
                              ECG static writes with code 6 while it is on
``reg:ecg_enable:state``      the ECG enable is never on with invalid       whole ``mbt_reg``, every input free       ``mbt_reg_sva``: ECG enable
                              static values                                                                           invariant
``lat:ing_latency:stream``    I0 and CLOSE on the stream 6 cycles after     table read data and CRC step free         ``mbt_ing_sva``:
                              their token, a sample 5 after the next                                                  ``a_token_latency``,
                              token, the record 1 cycle after TLAST or the                                            ``a_sample_latency``,
                              cutting timeout                                                                         ``a_record_latency``
``lat:ing_latency:close``     the CLOSE token of every accepted view comes  as ``stream``, with NCH of 16 to 1,024    ``mbt_ing_sva``: ``a_close_first``,
                              no later than its record, records are at      and NRG of 1 to 8 held while a packet is  ``a_close_once``, ``a_rec_spacing``,
                              least 21 cycles apart, and a CLOSE token      in progress                               ``a_close_spacing``
                              comes at least 20 cycles after the previous
                              token and the previous record
``lat:unit_latency:<u>``      output valid equals input valid delayed by    RAM read data, data and configuration     the unit's ``a_latency`` or
                              the unit's latency constant (``MBT_LOG_LAT``  inputs free, records 16 cycles apart for  ``a_fixed_latency``; ``mbt_ang_sva``:
                              and so on), the design figure of section 1    the view-path units (the unit's           ``a_attach_armed``, ``a_commit_flag``
                              of the microarchitecture (log, red, ang,      ``MBT_<U>_II``)
                              zrf, fit, mod, lim, chk, and log, zrf, fit
                              and mod with their option left out as
                              ``<u>_min``), and for the view-path units
                              the record leaving has the sequence number
                              of the record that arrived; angle attaches
                              a commit only in stage s9, one cycle before
                              the record leaves
``lat:join_latency:pair``     a view leaves 2 cycles after its later half   each side at most 4 ahead                 ``mbt_view_join_sva``:
                              with the sequence number of the oldest                                                  ``a_latency``, ``a_no_extra``
                              record and the oldest metric
``lat:heat_latency:heat``     limiter and checker as connected in           data and configuration inputs free,       ``mbt_lim_sva``, ``mbt_chk_sva``:
                              ``mbt_top``: the final setpoint leaves with   records 16 cycles apart, heat load and    ``a_heat_update``,
                              the record 14 cycles after the limiter's      k_cool unchanged while a record is in     ``a_decay_ready_for_snapshot``;
                              input, the checker forms its heat from the    flight                                    ``mbt_chk_sva``: ``a_final_with_record``,
                              final setpoint, and in the fourth cycle                                                 ``a_heat_pipeline_one_use``
                              after it (``MBT_STAT_HEAT_TAP``, the cycle
                              in which the register unit reads it) both
                              heat ports carry that heat added to the
                              decay of the present H and k_cool
``lat:top_latency:bound``     ``mbt_top`` with ready held high: the first   ``mbt_top`` with its join and FIFOs,      the latency check of the top-level
                              byte of every view's frame at most 104        every unit a model of its proved          testbench; ``mbt_heat_margin_sva``:
                              cycles after its last sample beat (101 in     contract, register outputs free, one      ``a_heat_records``
                              ``bound_min``), and every record's heat in    view followed, see section 3.2
                              both heat ports at most 80 cycles after its
                              cycle in s9 of angle (77)
============================  ============================================  ========================================  ==================================

The free values can only add behaviour, so each property holds for every
stored value and operand. The link's causes reach safe state in two steps.
``glk:glk_frames:order`` follows one freely chosen ack table entry through
the states, deadlines and acks of the link specification and proves that a
resend whose deadline expires without its ack, a new frame that evicts an
outstanding one and a record that does not fit each pulse their cause on
``mbt_glk_cause`` in the next cycle. ``safe:safe_entry:entry`` proves that
the checker is in safe state in the cycle after any cause pulse, so these
causes take 2 cycles from detection. For the readback cause,
``glk:rb_trip:trip`` proves on the monitor alone that a compared word reaches
the count stage, where the trip is decided, at most 5 cycles after it is
taken, which is 6 cycles after its beat on the readback port. The trip
pulses ``MBT_CAUSE_READBACK`` in the next cycle and the safe state follows
one cycle later, 8 cycles after the beat that completes the count, with no
margin. The wait comes from history writes that take the port first, and 4
cycles are not enough: the run with a bound of 4 fails after 261 cycles,
when a burst of acks for 15 outstanding frames meets two frame starts and a
dropped record.

Every ``lat`` run has a cover task of the same name with ``_cover``
appended (for example ``lat:unit_latency:fit_cover``), which is part of
``make formal`` and passes only when every cover is reached. Each shows a
record that passes at exactly the proved latency and a second one at the
closest spacing the run allows. Angle also shows an attached record that
leaves in the next cycle, the join each order of arrival, ingest the
spacings of 21 and 20 cycles met with equality, and the heat run both heat
ports rising. The depth of each latency run exceeds its latency by at
least 3 cycles, so an output one cycle late fails in the base case with a
trace and not only in the induction step. The runs of ``lat:top_latency``
are the exception. They have depth 4, so a view one cycle late fails only
their induction step, which ``make formal`` counts as a failure.

The bounded run ``chk:chk:safe`` (``formal/chk``) covers the same safe-state
rules as ``safe:safe_entry:entry`` and stays in ``make formal``. The
link runs were bounded (depths 40 and 45) before they were replaced by the
unbounded runs above.

3.2 Latency and commit heat margin
----------------------------------

The latency bound and the commit heat margin are proved on ``mbt_top`` by
``lat:top_latency:bound`` (default build) and ``lat:top_latency:bound_min``
(minimum build). ``lat:top_latency:bound_min_ecg`` runs the minimum build
with ``ECG_ON`` at 1, the configuration in which angle's record reaches fit
soonest. The harness reads ``mbt_top`` with its own wiring, the view
join, its FIFOs and the reset synchronizer, and replaces every unit by a
model of its proved latency contract (``formal/lat/contract``). A model does
exactly what its unit run proves, with the same latency, valid timing and
conditions. Whatever a unit run assumes of its inputs is asserted at the
inputs of its model, so the stage before must provide it. The register unit
is not modelled, and its outputs are free apart from the conditions listed
at the end of this section. The command ready is held high, and one view,
chosen freely, is followed from ingest to the link and to both heat ports.

The following table gives the proved results. The latency counts from the
last sample beat, which at one beat per cycle is the beat before TLAST, so a
pause of the DAS before the trailer adds its length. The heat count starts
in the cycle in which the record is in stage s9 of angle, where a commit is
attached.

============================  ====================  ========  ========  ===========
Property                      Run                   Proved    Covered   Requirement
============================  ====================  ========  ========  ===========
last sample beat to first     ``bound``             104       104       192
frame byte                    ``bound_min``         101       101       192
                              ``bound_min_ecg``     101       101       192
record in s9 to its heat in   ``bound``             80        80        83
both heat ports               ``bound_min``         77        77        83
                              ``bound_min_ecg``     77        77        83
angle's record to the pop of  ``bound``             44        44        25
its ECG weight by fit's       ``bound_min_ecg``     28        28        25
record, at least
============================  ====================  ========  ========  ===========

The weight enters the ECG queue ``MBT_ECG_LAT`` (8) cycles after angle's
record, so it waits at least 36 cycles in the default build and 20 with the
z reference left out before fit's record pops it. Modulation takes the head
of the queue in the cycle of fit's record, so the weight adds nothing to the
latency, and every figure above is the one proved before the ECG unit was
added. At each pop the harness asserts that the queue holds the weight and
that its head belongs to the view that fit's record carries.

The runs are k-inductions of depth 4 by SymbiYosys with smtbmc and yices,
so the results hold for every cycle after reset and not only to a depth.
The harness keeps a history of the records leaving ingest, with the age of
their CLOSE token, and of the views leaving the join. Its invariants tie
every pipeline stage, every CLOSE token in flight, both join queues, the
link queue and the frame on the link to these histories, which makes the
induction step hold at depth 4. With the ECG unit, further invariants tie
its record pipeline, its queue and the rules of its queue to the same
histories. The cover tasks ``bound_cover``, ``bound_min_cover`` and
``bound_min_ecg_cover`` (depth 155) reach every figure with equality, and
the view spacing of the build at the link.

The following table lists the contracts along the path, with the latency of
each stage, the constant in ``rtl/include`` it is taken from and the runs
that discharge it. The s9 count runs from the angle row to the heat row, and
the latency from the first row to the link row without the heat row.

==============================  ============  ============  ========================  ====================================================
Stage                           Default       Minimum       Constant                  Runs
==============================  ============  ============  ========================  ====================================================
last sample beat to record      2             2             ``MBT_ING_REC_LAT`` + 1   ``lat:ing_latency:stream``
angle, input to s9              9             9             ``MBT_ANG_LAT`` − 1       ``lat:unit_latency:ang``
angle, s9 to output             1             1             none                      ``lat:unit_latency:ang``
z reference                     17            1             ``MBT_ZRF_LAT``,          ``lat:unit_latency:zrf``, ``zrf_min``
                                                            ``MBT_ZRF_LAT_OFF``
wait for the metric at the      0             at most 13    ``MBT_ING_TOK_LAT``,      ``lat:ing_latency:close``, ``stream``,
join                                                        ``MBT_LOG_LAT``,          ``lat:unit_latency:log``, ``log_min``, ``red``
                                                            ``MBT_RED_LAT``
join, after the later half      2             2             none                      ``lat:join_latency:pair``
fit                             25            25            ``MBT_FIT_LAT``           ``lat:unit_latency:fit``, ``fit_min``
modulation                      17            17            ``MBT_MOD_LAT``           ``lat:unit_latency:mod``, ``mod_min``
limiter                         8             8             ``MBT_LIM_LAT``           ``lat:unit_latency:lim``, ``lat:heat_latency:heat``
checker                         6             6             ``MBT_CHK_LAT``           ``lat:unit_latency:chk``, ``lat:heat_latency:heat``
heat in H, seen in P            4             4             ``MBT_STAT_HEAT_TAP``     ``lat:heat_latency:heat``
link, record to first byte      at most 17    at most 17    ``MBT_GLK_LAT_BUSY``      ``glk:glk_frames:latency``
ECG, angle's record to the      8             8             ``MBT_ECG_LAT``,          ``ecg:ecg_weight:queue``
weight queue, off the path                                  ``MBT_ECG_QUEUE_DEPTH``
==============================  ============  ============  ========================  ====================================================

Every model takes its latency and its input spacing from the unit's own
constants (``MBT_ANG_LAT``, ``MBT_ANG_II`` and so on), and the unit runs
``lat:unit_latency``, ``lat:ing_latency`` and ``lat:heat_latency`` read the
same constants, so a unit proof and the composition always state one
figure. The ingest contract and ``lat:ing_latency`` share one model of the
stream, the record and the CLOSE rules (``formal/lat/ing_model.sv``). The
proof asserts the rules on the unit and the contract assumes them. The
harness derives every age of its invariants from the same constants. The
proved figures (104, 101, 80 and 77) are stated in ``top_latency.sby``, so a
changed constant that moves them makes the top runs fail until the script
and this section are brought up to date.

A few figures are not unit constants and stay written in the proofs. These
are the spacing rules of ingest (records 21 cycles apart, which is
``MBT_MIN_BEATS``, and CLOSE tokens 20), the link spacing of 20 cycles in
``glk:glk_frames:latency`` and the link model, the join's 2 cycles, which
come from the structure of ``mbt_view_join``, and the history lengths of the
harness. The join run asserts that its model depth equals the queue depth of
``mbt_view_join``, and the top harness reads that depth from the RTL. The
ingest model holds a record latency of one cycle and stops elaboration when
``MBT_ING_REC_LAT`` differs.

The metric side enters through the CLOSE contract of ingest. The CLOSE token
of a view comes no later than the cycle in which its record leaves ingest,
and its metric reaches the join 24 cycles after the token. In the default
build the record reaches the join 27 cycles after it left ingest and is
always the later half. In the minimum build it arrives after 11 cycles and
may wait for its metric, which comes at most 24 cycles after the record
left, so the join adds at most 13 cycles.

An armed commit that lowers the heat limit is refused when P + M exceeds
the new limit, with M = 3 · heat(max) (specification, registers section
11.5.1). The margin is sound when no more than three records ahead of the
marked one can be missing from P in the cycle before the attach. Records
pass stage s9 of angle at least 21 cycles apart, so the fourth record ahead
passed s9 at least 84 cycles before the attach. The margin therefore holds
when every record reaches P within 83 cycles of its cycle in s9, which the
runs prove with 3 cycles to spare in the default build and 6 in the minimum
build. A margin of two records would not hold, because the third record
ahead passed s9 only 63 cycles before the attach.

Each unit run assumes the following of its inputs, and the top runs assert
it where the model of the unit is connected.

* Records at least 16 cycles apart at angle, z reference, fit, modulation,
  limiter and checker, and in the heat run. Ingest emits records at least
  21 cycles apart.
* Records at least 20 cycles apart at the link. Records are at least 21
  and CLOSE tokens at least 20 cycles apart, and the join emits a view 2
  cycles after the later of its record and metric. In the minimum build the
  metric can be the later half of two views in a row, whose views then
  leave the join 20 cycles apart (``bound_min_cover`` reaches it). The link
  run therefore spaces its records by 20 cycles.
* Each side of the join at most 4 ahead. The runs assert it at every push
  into a join queue.
* Limiter and checker connected as in ``lat:heat_latency:heat``. The
  harness asserts that both models see the same nets.
* Log and reduce need nothing, because their runs hold for every input.
* Records at least 16 cycles apart at the ECG unit, and the k-th pop of its
  weight queue at least 25 cycles after the k-th record and before the
  (k + 8)-th record. The model asserts the pop rule in an equivalent form,
  in which more records wait at a pop than were taken in the last 24
  cycles, because records leave angle and fit in the same order.

The spacing of 20 cycles from a record to the next CLOSE token is reached
in simulation by ``ing_small`` and ``ing_spacing`` (CP-ING-5). The spacing
of 20 cycles between two CLOSE tokens is not reached, and cannot be while
NCH and NRG are held. A CLOSE token comes at the trailer beat, in the cycle
of a timeout after at least 21 beats, or in the cycle after a TLAST that
cuts an accepted view short. Two CLOSE tokens are therefore 20 cycles apart
only when a view cut short by TLAST is followed at once by a view of 16
samples, and a view of at least 21 beats can be cut short only when
NCH x NRG exceeds 16. The ingest proof holds NCH and NRG only while a
packet is in progress, so it admits that case. The register unit changes
them only when the block has drained, and a change in the cycle after the
cut view also moves its last sample, still in flight, outside the geometry
(``a_smp_position``). In ``mbt_top`` two CLOSE tokens are at least 21
cycles apart, which ``ing_small`` and ``ing_spacing`` reach (CP-ING-6). The
top runs use the proved bound of 20. In simulation the bound assertion
``a_heat_records`` (``mbt_heat_margin_sva``) checks the heat count in every
top-level test, and the testbench checks the latency of every frame.

The following assumptions remain outside these proofs.

* NCH stays within 16 to 1,024 and NRG within 1 to 8, and neither changes
  while a packet is in progress. The register unit ensures this by its
  validation ranges and by accepting static writes only when drained.
* The heat load and k_cool do not change while a record is in the limiter
  or the checker. The heat load comes only at the first enable after reset,
  and k_cool is a static register.
* The sequence field of ingest's record is part of no latency contract, so
  the harness sets it to mark the followed view. The link model takes the
  frame's sequence number and ``RESEND`` flag from the record and its own
  resends, and the harness reads them at the command port.
* The link run holds ``READBACK_ON`` = 0. In the default build the readback
  monitor only reads the frame starts and writes its own history RAM, so it
  does not decide when a frame starts. This is read in the RTL and not
  proved.
* The rings of fit, limiter and checker are 16 entries deep in the proofs.
  In the RTL their depth sets only address widths and, in fit, the reach
  test of the opposite-view correction, which selects data and not timing.
  No counter or sweep runs over a ring. The latencies are still not proved
  at the full depths.
* The register unit's own part is not proved. It forms P as the larger of
  ``mbt_lim_heat`` and ``mbt_chk_heat`` and registers the check, and an
  attach in cycle a is allowed by the check of cycle a − 1. This is tested
  by ``reg_commit_heat`` and the ``top_commit_heat`` cases.
* Each record raises H by at most heat(max) because its final setpoint is at
  most max and decay(H) <= H. The cap runs of limiter and checker prove the
  first, and ``lat:heat_latency:heat`` proves that the add uses the decay
  of the present H, but decay(H) <= H itself is not proved here.

3.3 Command link slew and fallback
----------------------------------

The bound checker ``mbt_cmd_slew_sva`` is bound to ``mbt_top`` and runs in
every top-level test. It decodes every frame on the command stream and
checks the two rules below, which hold at the ports whatever cycle a safe
entry or a clear falls in.

A new frame is a frame with ``RESEND`` clear. Its setpoint may exceed the
setpoint of the previous new frame by at most the sum of the up slews in
force for every record after the previous new frame's, up to and including
its own, when no history clear came between the two records. Without a gap
in the sequence numbers that is the up slew of its own record. A resend is
not compared.

A gap is left only by records dropped on queue overflow (link section
10.10.3). A dropped record was limited and checked like any other, and its
final setpoint became the slew reference of the next record (limiter
section 10.8.4), so each dropped record adds its own up slew. With the up
slew unchanged, a gap of g sequence numbers allows g + 1 times the up slew.
The generator can therefore receive two consecutive frames that differ by
more than one up slew. The safe entry that follows the overflow lowers only
setpoints above the fallback, so this happens when the setpoints lie below
it. In ``top_safe_queue_gap`` the command climbs by an up slew of 8 towards
a request of 9,000 with the fallback at 12,000. Six records are dropped,
and the fourth of them starts a rotation and carries a commit that raises
the up slew to 40. The frames before and after the gap carry 5,096 and
5,280, which is 3 x 8 + 4 x 40 apart.

The first new frame after a history clear may carry at most min plus the up
slews of the records limited since the clear, because the clear sets the
slew reference to min. The up slew in force for a record is ``SLEW_UP`` of
the set that limiter and checker apply to it, which is the set loaded by
the latest enable or carried by the latest record with ``COMMIT`` up to and
including the record itself. A dropped record with ``COMMIT`` changes the
set like any other. The checker sums the up slew of every record in the
cycle it enters the checker and keeps the sum under the record's sequence
number, with one entry for each of the 65,536 numbers, so a frame keeps its
entry however many records are dropped while it waits.

Every frame that starts in a cycle in which ``mbt_safe_state`` is high, new
or resent, must have ``SAFE`` set and a setpoint at most the fallback in
force in that cycle. A frame starts in the cycle before its first byte is
offered. The fallback in force is ``FALLBACK`` of the set loaded by the
latest enable or by the latest record with ``COMMIT`` to enter the checker,
which is the cycle in which limiter, checker and link load it. A frame that
starts in the cycle of such a load may carry the value before or after it.

The following table lists the assertions and cover points of the checker.

=========================  ====================================================
Name                       Checks or counts
=========================  ====================================================
``a_cmd_slew_up``          sum of the up slews between consecutive new frames,
                           one per record including dropped records, and min
                           plus the up slews since a history clear for the
                           first frame after it
``a_cmd_safe_fallback``    ``SAFE`` and the fallback of a frame started in safe
                           state
``a_cmd_tagged``           every new frame belongs to a record seen entering
                           the checker
``c_cmd_step_follows``     new frames compared with the one before
``c_cmd_step_gap``         new frames compared with the one before across a gap
``c_cmd_epoch_first``      first frames after a history clear
``c_cmd_safe_start``       frames started in safe state
``c_cmd_safe_resend``      resends started in safe state
=========================  ====================================================

3.4 Safe state placed in cycles
-------------------------------

Whether a record leaves the checker as a safe record, and which fallback its
frame gets, depends on the cycles of the safe entries and clears around it.
The safe-state cases therefore place every view, entry and clear in cycles,
counted from the trailer of the first view of the case. A view of 21 beats
whose last sample is taken in cycle t leaves the checker in t + 87 in the
default build and t + 83 in the minimum build (specification, registers
section 11.5.1), was in the limiter's stage s5 nine cycles earlier, and
starts its frame in the cycle after it leaves on an idle link. A clear
written to ``CMD`` in an access whose setup phase is cycle c pulses
``mbt_reg_safe_clear`` in c + 2. The model (``dv/model/safe_timing.py``)
then decides every record from the cycles in which safe state is high:

* the slew reference read in s5 is the lower of the reference and the
  fallback when safe state is high in that cycle or was high in a cycle
  since the reference was written,
* a record is a safe record when safe state is high in any cycle from s5
  to the cycle in which it leaves the checker,
* the safe setpoint takes the reference as it stands in stage c3, lowered by
  every safe cycle up to then,
* the link lowers a record for good in every safe cycle from its arrival to
  its start, with the checker's fallback of that cycle, which a record with
  ``COMMIT`` changes at the edge that ends the cycle it enters the checker.

The testbench checks that every entry and every clear falls in the cycle the
case placed it in, and compares every frame byte for byte, including the
frames that start in safe state. The entry cycles follow from the
specification: a watchdog timeout in the cycle its count passes the bound,
a backward angle one cycle after the record leaves ingest, an ack table
overflow two cycles after the evicting frame starts, an ack missing after
the resend D + 3 cycles after the resend's last byte, a readback trip five
cycles after the readback beat that completes the count, and a check
failure in the cycle the failing record leaves the checker.

A stall leaves a backlog in the link queue that delays every record behind
it, also after ready has risen again. The simulation assertion
``a_latency`` of ``mbt_glk_sva`` therefore drops the bound of 17 cycles for
a record queued behind one whose bound is void, as it does for a record
that arrives while ready is low.

The following table lists the cases.

================================  ==================================================
Test                              Stimulus
================================  ==================================================
``top_safe_offsets``              for each cause, 32 safe entries, each followed by
                                  a clear at an offset of 0 to 31 cycles (1 to 32 for
                                  the watchdog, whose timeout cycle keeps the block
                                  in safe state), with the records in flight 21
                                  cycles apart around the entry and the clear and
                                  the phase of the entry varied. For clears up to
                                  8 cycles after a BACKWARD, ACK or READBACK entry
                                  the entry falls in stage s5 of a record in
                                  flight, which then leaves after the clear.
                                  The causes are WATCHDOG, BACKWARD, ACK, OVERFLOW
                                  and, in the default build, READBACK on the
                                  design, and CAP on the limiter fault copy of
                                  ``top_cap_fault``, whose command climbs by the up
                                  slew past max after every clear
``top_safe_offsets_ready_low``    the same with ``mbt_cmd_tready`` low from up to
                                  45 cycles before each entry to 8 cycles after its
                                  clear, so that records which left the checker
                                  before the entry wait in the queue across the
                                  entry and the clear. Ready falls after the cycles
                                  that decide the entry (2 cycles before an
                                  OVERFLOW entry, 13 before a READBACK entry)
``top_safe_dr17``                 up slew 640, fallback 1,600, a record P leaving
                                  at 4,000 waits behind a resend, the next record C
                                  starts a rotation and carries a commit raising the
                                  fallback to 3,000, a backward angle enters safe
                                  state in the cycle after C's stage s5, and the
                                  clear comes four cycles later, before C leaves.
                                  P must go out at 1,600 and C at 2,240. One
                                  rotation later a commit lowers the fallback to
                                  1,600 and the frame of the record before that
                                  rotation start (4,000) starts in the first safe
                                  cycle, one cycle after the commit record entered
                                  the checker. It must go out at 1,600
``top_safe_dr17_ready_low``       the same with P and the second record queued
                                  behind a stalled frame
``top_safe_dr18``                 a check failure decided in stage c5 of the failing
                                  record (limiter fault copy), then in the next
                                  cycle a clear and the expiry of a resend deadline.
                                  The event FIFO must read CHK_FAIL, SAFE_ENTRY
                                  (CAP), SAFE_CLEAR (CAP), SAFE_ENTRY (ACK), with
                                  safe state high and ACK the only cause
================================  ==================================================

3.5 Event log under clear storms
--------------------------------

Software reads the log with ``EVT_HEAD`` and ``EVT_DATA``, and the log must
tell the same story as the safe-state line. The event-log cases let the
testbench write every APB transfer with its decision cycle and every change
of ``mbt_safe_state`` to ``apb_trace.txt``, and ``dv/model/event_log.py``
checks the events popped after the run. ``EVT_DATA`` is read only after a
valid ``EVT_HEAD``, so every popped event is seen with its code. The checker's
events (SAFE_ENTRY, SAFE_CLEAR, CHK_FAIL) are replayed from the reset cause
on, and the following must hold (checker section 10.9.7, registers section
11.8):

* every SAFE_ENTRY carries new cause bits only, and every SAFE_CLEAR clears
  exactly the bits that the log shows as set,
* a CHK_FAIL is followed by the SAFE_ENTRY of CAP unless CAP is already set,
* the sequence fields of the checker's events never decrease,
* one SAFE_CLEAR is logged for every clear whose pulse cycle has
  ``mbt_safe_state`` high, and when safe state stays high in the cycle after
  the pulse (a cause of the pulse cycle wins), the next event of the checker
  is a SAFE_ENTRY,
* at every quiet check the log is drained, ``EVT_STATUS``, ``EVT_DROPS`` and
  ``INT_STATUS.EVT_OVERFLOW`` are zero, the next ``EVT_HEAD`` is empty, and
  the causes the log leaves equal ``STATUS.CAUSE``, with ``STATUS.SAFE`` set
  exactly when they are not empty,
* no ``EVT_STATUS`` read shows a full FIFO, so a drop can only come from a
  source queue.

The following table lists the cases.

================================  ==================================================
Test                              Stimulus
================================  ==================================================
``top_safe_storm``                ``SAFE_CLEAR`` written back to back, four clears
                                  (first round) or one (second round) between two
                                  looks at ``EVT_STATUS``, each look popping one
                                  event and more while over 16 wait. In each round,
                                  14 zero acks taken two cycles apart with
                                  ``RB_COUNT`` 1, so readback trips come as close
                                  as the clears (default build), with CRC failures
                                  and runts, then runs of three backward views with
                                  CRC failures, zero acks, an unknown ack after
                                  every frame and six frames whose acks are lost
                                  (three evicted from the ack table, three given up
                                  after the resend). The clears go on until past
                                  the last cause of each phase, and a quiet check
                                  follows. At the end the stream stops and the
                                  watchdog trips after each of four clears. Frames
                                  are compared by sequence and target, every frame
                                  started in safe state at most the fallback, and
                                  consecutive new frames within the up slew
``top_safe_random1``, ``_2``      two scans with a history clear between them, each
                                  of 760 views in episodes of drawn causes (those
                                  of ``top_safe_offsets`` on the design) with the
                                  clear at an offset of −1 to 31 cycles from the
                                  entry (0 to 32 for the watchdog), so that it can
                                  fall in the detection cycle, left out now and
                                  then so causes add up, or followed by a second
                                  clear; commits of a drawn up slew and fallback;
                                  four pops after every episode and a quiet check at
                                  the end of each scan. A second run on the limiter
                                  fault copy of ``top_cap_fault`` adds check
                                  failures, because its command climbs past max
                                  after every clear, and commits the up slew only.
                                  Every frame is compared byte for byte with the
                                  model
================================  ==================================================

No event is dropped in either case. In ``top_safe_storm`` up to four clears
in a row, three cycles apart, each find a new cause, and the checker raises
two events every three cycles for about 25 cycles. The other unit sources
raise few events meanwhile, so the register unit serves the checker's queue
in nearly every cycle. A drop of the earlier design needed the queues of
ingest, limiter and link busy at the same time, which this case does not
reach and ``reg_clear_events`` does. A full checker queue now moves a second
event into the FIFO in every cycle (registers section 11.8), so the checker
loses no event whatever the other queues hold.

Ingest and link are not held to four events in 21 cycles at the ports.
``reg_event_flood`` drives their event ports in every cycle, as one-beat runts
and acks in every cycle would, and its results are given in the following
table. A rate assertion over all four unit queues fails on the link queue
in the bursts, so ``a_source_rate_lim`` and ``a_source_rate_chk`` cover
limiter and checker only, and ``a_source_drop_counted`` checks that every
drop of a unit queue is counted.

=================================  =======================================================
Case                               Result
=================================  =======================================================
ingest alone, 300 cycles           no unit queue drop, FIFO full in 278 cycles, 116
                                   popped, ``EVT_DROPS`` 186 (with two refusal events)
link alone, 300 cycles             the same figures
second refused access in a flood   1 wait state, the first refusal event gone
ingest and link, six bursts of 16  40 ingest and 37 link events dropped by their queues,
cycles, limiter and checker        ``EVT_DROPS`` 77 as the round-robin model, FIFO peak 27
ingest and link in every cycle     refused accesses at most 4 wait states, both refused
with own events, 359 cycles        commit validations seen finished 153 cycles after
                                   their decision, longest own waits 1 (commit done), 1
                                   (close), 0 (validation), 4 (APB), no own event
                                   dropped by its slot, every event popped or counted
=================================  =======================================================

The last case drives ten refused accesses, a commit done, three rotation
closes and two refused commit validations during the flood. It fails on an
arbiter that serves the unit queues ahead of the own events, where the
first access that waits for its refusal slot never completes. The own slots
are watched from inside the unit, and each may hold an event for at most 19
cycles, the bound that ``reg:evt_queue:drops`` proves.

3.6 ECG gating
--------------

The weight of a record depends on the cycle of its packet's last beat and on
the cycles of the R waves, so every ECG case places its stimulus in cycles
counted from one mark per reset epoch: every packet starts in a given cycle,
views ``VIEW_PERIOD`` cycles apart, every trigger pulse is high in given
cycles, and the ECG enable, the block enable, the safe-state clear and the
disable are decided in given cycles. The expected frames are formed before
the run from that schedule with the model of the ECG unit
(``dv/model/ecg.py``), whose weights enter the model of the whole block, so
the limiter history carries every reduced view. After the run
``dv/model/ecg_check.py`` checks that the schedule was kept at the ports and
compares every read of the four ECG status registers with the unit model in
its decision cycle, every ECG event popped from the log with the model's
events (code, data and sequence number), every APB refusal of the schedule
with its code, and the ``ECG_REDUCED`` flag of every frame, including the
frames sent in safe state. Where the specification leaves the cycle of a set
switch open (up to ``MBT_ECG_SET_LAT`` cycles after the interval that
completed the history), the model gives both outcomes of the records
sampled in that span, and their frames must equal one of them.

Heart rates are scaled to simulation time through the rotation time. A
rhythm of B beats per minute at N views per rotation and a rotation time of
0.28 s has N · 60 / (0.28 · B) views per beat, and a beat lasts that many view
periods. The cases use 16 channels and one row group, views 24 cycles apart
and ``VIEW_PERIOD`` = 24, so a beat at 40 bpm and 4,800 views per rotation is
25,714 views or 617,136 cycles, and one at 180 bpm and 600 views 714 views or
17,136 cycles. The ECG enable is set before the scan and the history is
learned while the block is disabled, so each scan starts gated.

The regular-rhythm cases measure the target of the requirements. For every
record in GATING, the true phase of its target view is measured from the R
waves as they arrive at the pin (detection three cycles after the pin
rises): the elapsed time from the last R wave to the record's sample cycle
plus d · ``VIEW_PERIOD``, over the interval to the next R wave. Every view
whose true phase lies inside the window by more than 2^-12 must leave
modulation with e = 1.0, read from the frame as ``ECG_REDUCED`` clear. The
check prints the share, fails below 100 %, and lists the in-window views
whose setpoint stayed below the request because of the slew.

The following table lists the cases. They run in the default build, and
``ecg_inert``, ``ecg_window`` and ``ecg_reset`` also in the minimum build,
where there is no ECG unit.

==============================  ==============================================================
Test                            Stimulus and check
==============================  ==============================================================
``top_ecg_rhythm_40``           40 bpm, 4,800 views, d = 8, window 0.55 to 0.80 inside the
                                cycle, ramp 0.04, floor 0.25, M = 1, 1.3 beats, target
``top_ecg_rhythm_75``           75 bpm, 600 views, a scan at d = 1 and one at d = 256 with
                                the ECG enable kept on, window 0.85 to 0.15 through the R
                                wave, M = 4, two beats each, target
``top_ecg_rhythm_120``          120 bpm, 4,800 views, scans at d = 256 and d = 8, window
                                0.92 to 0.08 through the R wave, floor 0.375, M = 2, target
``top_ecg_rhythm_180``          180 bpm, 600 views, scans at d = 8 and d = 256 (the
                                lookahead crosses the R wave), window 0.30 to 0.55, M = 8,
                                three beats each, target
``top_ecg_dr20``                DR-20 at 120 bpm, M = 4, tol 0.15, during one scan: a
                                premature beat with its compensatory pause, an interpolated
                                beat, a glitch past the refractory time, a missed R wave,
                                each back to GATING within two beats with the mean unchanged
                                (status reads, the case asserts it on the model too), a
                                glitch within the refractory time ignored and counted, and
                                a change of rate that clears the history and is learned again
``top_ecg_loss``                an early R wave detected in the sample cycle of a record,
                                which keeps its gated weight while the next record gets
                                e = 1.0, a late crossing, then tol 0.5 and a loss timeout of
                                1.3 beats decided in the cycle before a sample cycle, so
                                that record gets e = 1.0, and the return of the rhythm
``top_ecg_dr21``                DR-21: the ECG enable refused with code 7 for tol 0, tol 1.0,
                                a refractory time of 63, one not below the loss timeout, the
                                static values and the enable refused with code 6 while the
                                ECG enable is on and with code 3 while the block is enabled,
                                gating learned before the scan, and a scan gated from its
                                first view
``top_ecg_window``              each invalid window (floor above 1.0, start equal to end,
                                ramps too wide, also through the R wave, all three together)
                                refused at enable and at commit with its reasons, nothing
                                refused with gating off or the ECG enable off, the ramp
                                slope of passing sets, both builds
``top_ecg_commit``              gating on at 120 bpm, commits at rotation boundaries that
                                move the window, switch gating off and switch it on with
                                another ramp and floor
``top_ecg_dr22``                DR-22: gating switched off by a commit while an up slew of
                                1.5 mA per view binds, every frame against the model that
                                carries the weight through the limiter history
``top_ecg_trigger_high``        the trigger high when the ECG enable goes on, at the first
                                enable and again after an enable off, is no R wave
                                (``ECG_R_COUNT``, ``ECG_STATUS``)
``top_ecg_reset``               reset in mid-scan with a trigger pulse high across it, a read
                                of ``ECG_STATUS`` decided in the first cycle after reset,
                                gating learned again, both builds
``top_ecg_safe``                a missing view trips the watchdog during a gated scan, and
                                every frame in safe state carries the fallback and the
                                ``ECG_REDUCED`` flag of the model
``top_ecg_stats``               statistics of a gated scan with a premature beat, glitches
                                within and past the refractory time, every snapshot read and
                                compared with ``ECG_R_WAVES``, ``ECG_IGNORED``,
                                ``ECG_SUSPENDS`` and ``ECG_REDUCED`` placed from the unit
                                model
``top_ecg_inert``               trigger pulses during a scan with the ECG enable off (default
                                build) or without the unit (minimum build): every weight 1.0,
                                the ECG registers read back or read as zero, ``FEATURE``
                                bit 5
==============================  ==============================================================

Every existing top-level test runs with the ECG enable off from reset, which
is the other half of DR-22 and DR-19: its frames are those of release 1.0.
``top_latency`` takes the largest latency over every top-level test, the
gated scans included.

4 Unit rules
============

4.1 Ingest
----------

The following table maps the rules of the ingest section to its tests. The
ingest tests compare every output beat, record and event with the model
cycle by cycle.

====================================================  ===========================================
Rule                                                  Tests
====================================================  ===========================================
10.1.2: packet roles by position, also with early     ``ing_framing``, ``ing_bubbles``
TLAST
10.1.2: judgement order runt, timeout, length, CRC    ``ing_framing``, ``ing_crc``
10.1.2: ``mbt_ing_skip_end`` of a skipped packet      ``ing_framing``
10.1.3: view timeout ends a candidate as runt or      ``ing_framing``, ``top_halt_timeout``
framing error, later beats ignored
10.1.4: CRC of header and samples, every bit          ``ing_crc``, ``ing_crc_step``
position
10.1.5: offset, gain, rounding and clamp              ``ing_table``, ``ing_full``
10.1.6: bad-channel replacement, both, one or no      ``ing_badch``, ``top_large``
good neighbour
10.1.7: token slots and output latency                ``ing_bubbles``, ``ing_small``, ``ing_full``
10.1.8: record fields, ``mbt_ing_busy``,              ``ing_framing``, ``ing_wrap``
``mbt_ing_seq_next``
10.1.9: one event per packet with its data            ``ing_framing``, ``ing_crc``
10.1.10: table read latency and hold                  ``ing_table``, ``ing_reset``
10.1.11: reset clears outputs, table kept             ``ing_reset``, ``ing_clear``
====================================================  ===========================================

4.2 Log
-------

The following table maps the rules of the log section to its tests.

====================================================  ===========================================
Rule                                                  Tests
====================================================  ===========================================
10.2.2: logarithm by leading one and table, both      ``log_accuracy``, ``log_accuracy_min``
ends of every segment
10.2.3: line integral, clamp at 0, saturation at      ``log_accuracy``
65,535, I0 of zero
10.2.4: cubic correction, six steps, p' = p when      ``log_bhc``, ``log_stream_min``
left out
10.2.5: latency of 12 in both builds                  ``log_stream``, ``log_stream_min``
10.2.6: reset empties the pipeline, sample before     ``log_stream``
any I0
====================================================  ===========================================

4.3 Reduce
----------

The following table maps the rules of the reduce section to its tests.

====================================================  ===========================================
Rule                                                  Tests
====================================================  ===========================================
10.3.3: runs, window and sums per row group           ``red_random``
10.3.4: axial maximum and helical lead row group      ``red_random``, ``red_helical``
10.3.6: short views, runts, CLOSE without I0          ``red_random``, ``red_reset``
10.3.8: metric 6 cycles after CLOSE, I0 right after   ``red_b2b``
CLOSE
====================================================  ===========================================

4.4 Angle
---------

The following table maps the rules of the angle section to its tests.

====================================================  ===========================================
Rule                                                  Tests
====================================================  ===========================================
10.4.4: bad-view angle and view number predicted      ``ang_unit``, ``top_errors``
10.4.4: unwrap, backward step, rotation start         ``ang_unit``, ``top_safe_backward``
10.4.5: mean increment, spoiled rotation kept out     ``ang_unit``
10.4.7: commit attachment to one record               ``ang_unit``, ``reg_commit``, ``top_commit``
10.4.8: sine and cosine within 1.0006 LSB             ``ang_sincos``
10.4.10: reset and load with a record in flight       ``ang_unit``
====================================================  ===========================================

4.5 Z reference
---------------

The following table maps the rules of the z reference section to its tests.

====================================================  ===========================================
Rule                                                  Tests
====================================================  ===========================================
10.5.3: couch step kept across a bad view             ``zrf_unit``, ``top_zref_bad_view``
10.5.4: index clamped below the origin and past the   ``zrf_unit``
end
10.5.5: interpolation                                 ``zrf_unit``
10.5.6: table access                                  ``zrf_unit``, ``top_apb_map``
10.5.7: pass-through with ZFAC 1.0 when left out      ``zrf_off``, ``top_*_minimum``
10.5.9: reset with a record in flight                 ``zrf_unit``
====================================================  ===========================================

4.6 Fit
-------

The fit tests take their expected values from the fit of the block's
reference model (``dv/model/fit.py``), with the sin and cos of every angle
formed from the quarter-wave table of the angle section, and recompute the
nine sums from the stored window after every record. The following table
maps the rules of the fit section to its tests.

====================================================  ===========================================
Rule                                                  Tests
====================================================  ===========================================
10.6.2: ring addresses and views counter              ``fit_sums``
10.6.3: sums equal the window exactly                 ``fit_sums``, proofs of section 4.12
10.6.5: solve within 4 LSB of least squares           ``fit_lstsq``, ``fit_noopp``
10.6.6: usability, blend and flags                    ``fit_opposite``, ``fit_refonly``,
                                                      ``fit_usable``
10.6.6: determinant floor, half-window count,         ``fit_usable``
D' <= 0
10.4.8: sin and cos of the shared ``mbt_sincos``      every ``fit_*`` test
10.6.6: CRC-bad view at the ring wrap later read as   ``fit_opposite``, ``top_ring_wrap``
opposite view
10.6.6: first W records on the reference alone        ``fit_refonly``, every top-level test
10.6.7: corrected opposite value and its rounding     ``fit_correct``, ``top_prediction_default``,
                                                      ``top_opposite_random1`` and 2,
                                                      ``top_model_selftest``
10.6.7: correction and plain opposite view at d = 8,  ``top_prediction_long_default``
64, 128 and 256, figures of section 2.1
10.6.7: saturation of the odd part and clamp of the   ``fit_correct``, ``top_opposite_limits``
corrected value, W = 2d
10.6.7: correction only when the record and every     ``fit_correct``, ``top_dr11_opposite``,
entry read are valid and written since the load,      ``top_opposite_random1`` and 2
correction entries at the ring wrap, d + W = D
10.6.8: weights above 1.0 act as 1.0, weights         ``fit_correct``, ``top_dr11_opposite``,
changed by a commit                                   ``top_opposite_random1`` and 2
10.6.8: p_ref and beta switch with the commit record  ``fit_sums``, ``top_commit``
10.6.9: reset in mid-traffic, W = 0 until a load      ``fit_reset``
====================================================  ===========================================

4.7 Modulation
--------------

The following table maps the rules of the modulation section to its tests.

====================================================  ===========================================
Rule                                                  Tests
====================================================  ===========================================
10.7.2: copies loaded with the commit record, gamma   ``mod_unit``
and floor limited to 1.0
10.7.3 and 10.7.4: exponent and power of two          ``mod_exp2``, ``mod_unit``
10.7.5: organ window, wrap, ramps that meet           ``mod_unit``, ``top_helical``
10.7.5: window left out                               ``mod_nowin``
10.7.6: product, rounding and saturation              ``mod_unit``
10.7.8: reset with records in flight                  ``mod_unit``
10.11.10: weighted mantissa, weights 0 to 0xFFFF,     ``mod_ecg``, ``mod_ecg_nowin``
1.0 bit-identical, ``ECG_REDUCED`` below 1.0
====================================================  ===========================================

4.8 Limiter and checker
-----------------------

The following table maps the rules of the limiter and checker sections to
their tests. Every test except ``chk_bound`` runs on one testbench with three
references. The unit model covers every rule. A second reference covers the
view watchdog and the cooling hold (``limchk_rules_pkg``), and the testbench
compares the watchdog timeout, the watchdog cause and the heat of both units
with it in every cycle. The tests named for these two rules below take their expectations from
the second reference alone. ``lim_random`` fails on any difference from the
second reference as well as from the unit model.

A third reference (``limchk_safe_pkg``) covers the safe state, the cause set,
the events of section 10.9.7, the final setpoint and the checker's slew
reference. The ``chk_safe_`` tests with a suffix take their expectations from
it alone and compare safe state, causes and every record in every cycle.
Their records enter the checker directly, and heat and budget are kept far
from their caps, so only the min, max, power and slew checks can fail. The
reference decides a check failure in stage c5 and puts every event on the
port in the earliest cycle that the specification allows, two cycles after
it is raised, one per cycle in the order in which the events take effect.
Up to two cycles of further delay are accepted, because the specification
gives no latest cycle. Where the specification leaves a choice, the clear in
the detection cycle of CAP is taken as a clear in stage c5, the cycle in
which the failure is decided. The reference also forms MALIM of every record
that enters the limiter from the limiter's own slew reference and fallback,
so that a test can drive a limiter record beside each checker record and
compare both slew references.

Every ``chk_safe_`` test also checks the event order rule on the events that
leave the checker. Each event must be one event raised by the reference, or a
merge of events of one code raised one after the other. An entry must carry
only causes that the log shows clear, and a clear only causes that it shows
set, so no clear leaves ahead of the entry of a cause that it clears.
Whenever no raised event is waiting, the causes that the log shows set must
equal ``mbt_chk_cause``, so the last safe event agrees with the safe state.
``chk_safe_event_order`` relies on this check alone for the events, because
the cycle up to which two events can still merge depends on the event
latency.

====================================================  ===========================================
Rule                                                  Tests
====================================================  ===========================================
10.8.4: history, window of N - 1 setpoints, clear     ``lim_history``
10.8.4: heat carried over a clear, cooling while      ``lim_history``, ``top_heat_cooling``
disabled
10.8.4: cooling step just after a change of k_cool    ``lim_cool_coeff``
10.8.4: k_cool written 6 to 0 cycles before a due     ``lim_cool_static_writes``
step and 1 after, every 3 and 6 cycles, merged steps
10.8.4: k_cool written every 5 cycles holds the step  ``lim_cool_kcool_every5``
10.8.4: view period raised, lowered above the count   ``lim_cool_static_writes``
since the last due step, and written with k_cool
10.8.4: view period written equal to or below the     ``lim_cool_period_equal``,
count since the last due step, or in the cycle of a   ``lim_cool_period_below``,
due step                                              ``lim_cool_period_due_cycle``,
                                                      ``lim_random``
10.8.4: view period below 5 written while disabled    ``lim_cool_short_period``,
                                                      ``lim_cool_period_one``,
                                                      ``lim_cool_period_zero``
10.8.4: a step taken in every cycle without a hold    bound assertion ``a_cooling_step_due`` of
once T_v cycles have passed since the last step       both units, in every test that binds them
10.8.4: cooling step as a drain record enters the     ``lim_cool_in_flight``
checker
10.8.4: step due 2 cycles before to 24 cycles after   ``lim_cool_hold_edge``
a drain record enters, and as a second record enters
in the first cycle after the hold
10.8.4: drain records 16 cycles apart with due steps  ``lim_cool_drain_b2b``
merged, second record 22, 23 and 24 cycles after the
first with a step due in the gap
10.8.4: 60 random scans, each disabled with up to     ``lim_cool_random``
four drain records in flight, then k_cool and view
period written at random while drained
10.8.5: priority of slew, caps and floor, cap cut     ``lim_caps``, ``lim_random``
10.8.5: bound code of the deciding limit, ties        ``lim_caps``, ``lim_random``
10.8.6: ``MBT_EVT_CAP_CUT``                           ``lim_caps``, ``top_dr1_budget``
10.8.8: reset in mid-traffic                          ``lim_random``
10.9.2: every check bit                               ``chk_safe``
10.9.3: safe setpoint and ``SAFE_REDUCED``            ``chk_safe``
10.9.3: heat bound of the safe setpoint, every shift  ``chk_bound``
10.9.3: fault in the limiter's heat bound caught,     ``chk_bound_fault``
safe setpoint still under the heat limit
10.9.2, 10.9.4, 10.9.7: command above max from a      ``top_cap_fault``
faulty limiter, safe within 8 cycles, that frame and
every frame to the clear at the fallback, events
10.9.2: bound code passed through unchanged           ``chk_safe``
10.9.4: causes and their bounds, clear against a      ``chk_safe``
new cause
10.9.4: clear one cycle before, in and after the      ``chk_watchdog_clear_bound``,
timeout cycle                                         ``safe:safe_entry:entry`` (proof), bound
                                                      assertion ``a_clear_in_timeout_keeps``
10.9.4: clear one cycle before, in and after the      ``chk_safe_clear_race``
detection of CAP, BACKWARD, READBACK, ACK and
OVERFLOW, with no cause, another cause or the same
cause set before, CAP also one cycle before and in
stage c5
10.9.4, 10.9.7: clear in the cycle after a check      ``chk_safe_clear_after_fail``
failure is decided
10.9.4: two causes in one cycle, alone and with a     ``chk_safe_two_causes``
clear, three link causes in one pulse, watchdog
timeout with a link cause
10.9.4: every cause while in safe state, the same     ``chk_safe_in_safe``
cause twice, four causes in four cycles
10.9.4: causes while disabled, the watchdog counted   ``chk_safe_disabled``
only after an enabled cycle
10.9.4: reset in safe state and with a record in      ``chk_safe_reset``
flight, clear and new cause in the first cycle after
reset
10.9.9: seen flags of the safe-record window set in   bound assertion ``a_reset_clears``, in
every cycle of reset                                  every test that binds it
10.9.3, 10.8.4: final setpoint and slew reference in  ``chk_safe_setpoint``
safe state and after the clear, reduced safe
setpoint, records in flight over a cause and a clear
10.8.4, 10.9.2: record with stage s5 in the first     ``chk_safe_setpoint_entry``
cycle of safe state
10.9.4, 10.9.7: 40,000 cycles of random causes,       ``chk_safe_random``
clears, records, views, enables and busy periods,
spans without views in which the watchdog expires
10.8.4, 10.9.3: safe entry by WATCHDOG, BACKWARD,     ``chk_safe_sweep``
READBACK, ACK and OVERFLOW, and a clear after each
of these or CAP, in every cycle from two before a
record's stage s5 to two after it leaves, entry by
the record's own failing command, up and down
commands from references of 3,600 and 800, both
slew references checked after every case
10.9.3, 10.10.7: commit raising the fallback from     ``chk_safe_dr17``
1,600 to 3,000 in flight, safe state rising in every
cycle from four before the record's stage s5 to one
after it leaves, no final setpoint more than the up
slew above the lowered reference
10.8.4, 10.9.3: shadow fallback written 1, 2 and 6    ``chk_safe_fallback_commit``
cycles after a commit record leaves the limiter,
800 and 3,000, safe state rising before and after
the write, both slew references lowered with the
committed fallback
10.9.4, 10.9.7: check failure with a clear and a new  ``chk_safe_event_order``
cause 0 to 4 cycles later, then 60,000 cycles of
random causes and clears at every spacing, clears at
least three cycles apart, against the order rule
10.9.5: watchdog restarts and repeats                 ``chk_watchdog``, ``top_watchdog_idle``
10.9.5: every restart one cycle before the bound, a   ``chk_watchdog_bound``
view in the timeout cycle, view periods 400, 401, 5,
6 and 7, reset in mid-count
10.9.5: timeout while disabled with a candidate,      ``chk_watchdog_busy``, ``top_halt_disable``
no safe-state cause
10.9.5: enable low from the cycle before the bound,   ``chk_watchdog_bound``
busy falling one cycle before it
10.9.5: 60,000 cycles of random views, skip ends,     ``chk_watchdog_random``
clears, enables with a new view period and busy
periods
10.9.6: backward angle, bad views skipped             ``chk_safe``, ``top_safe_backward``
10.9.6: angle steps at the sign bit, bad views not    ``chk_safe_backward_edges``
taken as the previous angle, previous angle kept
over clears and forgotten at enable
10.9.7: event order and merging, a failure decided    ``chk_safe``, assertions ``a_evt_*``
in cycle t with a clear and an ACK cause in t + 1
10.9.7: every raised event finds room in the          ``safe:safe_entry:events`` (proof)
three-entry queue
10.9.7: clear with a new cause, merging into a        ``chk_safe_events``
waiting entry, SEQ of every event
10.8.4, 10.9.2, 10.9.3: safe state in any cycle       ``top_safe_offsets``,
from s5 to leaving the checker makes a safe record,   ``top_safe_offsets_ready_low``
clears at every offset after every cause
10.9.3: slew term of the safe setpoint from the       ``top_safe_dr17``,
present reference, a commit raising the fallback      ``top_safe_dr17_ready_low``
next to a safe entry
10.9.4, 10.9.7: clear and a new cause in the cycle    ``top_safe_dr18``
after a check failure, events in take-effect order
10.9.7: log agrees with the safe state after clear    ``top_safe_storm``, ``top_safe_random1``,
storms and drawn causes, clears and commits           ``top_safe_random2``
====================================================  ===========================================

4.9 Link
--------

The following table maps the rules of the link section to its tests. The
link tests compare the unit with a SystemVerilog reference cycle by cycle.

====================================================  ===========================================
Rule                                                  Tests
====================================================  ===========================================
10.10.2: frame words and CRC                          ``glk_crc``
10.10.3: queue overflow, drop counted                 ``glk_overflow``, ``top_safe_queue``,
                                                      ``top_safe_queue_gap``
10.10.3: latency 2 idle and at most 17                ``glk_latency``
10.10.4: safe reduction of queue and ack table        ``glk_safe``, ``top_safe_offsets_ready_low``
10.10.4, 10.10.7: fallback of a queued record loaded  ``top_safe_dr17``,
with the checker's, in the cycle a commit record      ``top_safe_dr17_ready_low``
enters the checker
10.10.5: ack states, deadline cycle, late and         ``glk_deadline``, ``glk_late``,
unknown acks                                          ``glk_unknown``
10.10.5: table overflow, evicted frame's ack          ``glk_overflow``, ``top_safe_overflow``
10.10.6: readback comparison, tolerance edges, no     ``glk_readback``, ``top_dr6_readback``
reference before L frames
10.10.6: monitor left out                             ``glk_minimal``
10.10.7: commit record, commit done on a drop         ``glk_commit``
10.10.8: reset in mid-traffic, a record and an ack    ``glk_*`` (every link test ends with it)
in the first cycle after it
====================================================  ===========================================

4.10 Registers
--------------

The statistics tests (``reg_stats``, ``reg_stats_pair`` and
``reg_stats_slot``) take every expected snapshot word, close event, close
count and close spacing from a cycle reference of the statistics section in
``tb_reg.sv``. Of the unit's outputs the reference reads only
``mbt_reg_enable`` and the completion of ``CMD`` writes, and in every register
test it checks that ``mbt_reg_enable`` rises exactly at the result of an
``ENABLE`` validation and falls exactly after a ``DISABLE``.

The commit heat cases (``top_commit_heat``, ``top_commit_heat_pass``,
``top_commit_heat_late`` and ``top_commit_heat_keep``) decide the outcome of
every commit cycle by cycle (``dv/model/heat_check.py``). The model gives the
heat after every record and the limit in force at each commit, and the port
trace gives the cycle r in which each record reached the link and the
decision cycles of ``CANCEL`` and ``DISABLE``.
P shows the heat of that record from r + 4, and a rotation-start record is
in s9 in cycle r − 76 in the default build and r − 72 in the minimum build.
A refusal in cycle y must raise ``mbt_irq`` in cycle y + 2. The model also
decides each commit per record, and the cases place every refusal at least
four records ahead of a rotation start, so the expected frames do not depend
on the record spacing. The following table maps the rules of the register
section to its tests.

====================================================  ===========================================
Rule                                                  Tests
====================================================  ===========================================
11.2.1: wait states and back-to-back transfers        ``reg_apb``
11.2.2: every refusal code and its precedence         ``reg_apb``, ``top_apb_map``
11.2.3: drain                                         ``reg_apb``, ``top_disable_drain``
11.2.3: drain from cycle r + 16, access decided in    ``reg_drain``
cycle r + 3, r + 15 and r + 16
11.2.3: drain with the DAS halted in mid-packet       ``top_halt_disable``, ``chk_watchdog_busy``
11.2.3: static write in the first drained cycle,      ``top_drain_heat``
heat of the last view unchanged
11.3: map, reset values, left-out features            ``reg_apb``, ``reg_apb_min``,
                                                      ``top_apb_map``
11.3.1: release number in ``FEATURE`` 31:16, equal    ``top_apb_map``, ``top_model_selftest``
in the model and in ``sw/mbt_regs.h``
11.4: enable, history clear and heat load             ``reg_commit``, ``reg_valid``
11.5: commit, cancel, attach and completion races     ``reg_commit``, ``top_commit``
11.5.1: heat limit lowered by a commit while the      ``top_commit_heat``, ``reg_commit_heat``
heat rises, refused while armed, refusal cycle and
interrupt
11.5.1: refusal by the margin alone, six records      ``top_commit_heat_late``
ahead of the rotation start
11.5.1: lowered limit above the heat plus margin      ``top_commit_heat_pass``
until the attach, attached, heat cap binds
11.5.1: a commit that keeps or raises the limit in    ``reg_commit_heat``, ``reg_valid``
force is not checked, one below it is, the limit in
force follows an enable and an attach, not a cancel
11.5.1: heat within the margin of the limit in        ``top_commit_heat_keep``
force, a commit of ``MA_REF`` alone attaches and
the frames follow it, a limit lowered by 100,000 is
refused
11.5.1: limit in force loaded at an enable and an     ``top_commit_heat_keep``,
attach, kept over a cancelled and a refused commit,   ``top_model_selftest``
a raise within the margin attaches, the old limit
is then a decrease and refused
11.5.2: heat refusal with an attach, a failing check  ``reg_commit_heat``,
and an attach, cancel and disable in one cycle        ``top_model_selftest`` (model rules)
11.6.1: reason bit 11 from the heat of cycle 150      ``reg_valid``, ``top_commit_heat_late``,
plus the margin, no margin at enable, at a commit     ``top_commit_heat_keep``,
only below the limit in force                         ``top_model_selftest``
11.6.1: every refusal reason, static ranges           ``reg_valid``, ``top_random1`` to 3
11.6.1: heat(min) and heat(fb) of the widest          ``reg_commit_margin``
operands at cool and one above it
11.6.2: derived constants                             ``reg_valid``, ``top_apb_map``
11.6.2: heat margin of the widest kV, max and k_heat  ``reg_valid``
at shifts 0, 9, 10 and 40
11.6.2: margin equal to the limit and one above it,   ``reg_commit_margin``
margin bits 32, 40 and 41 alone, shifts 31 to 63
11.6.3: disable in ten cycles from 3 to 149 and       ``reg_commit_margin``
reset in cycles 19, 52 and 120 of a commit
validation, then an enable with no margin (on
``HEAT_INIT`` after the reset) and a commit with
its own
11.6.3: shadow write, cancel and commit decided in    ``reg_commit_margin``
cycle 151 refused, a shadow write in cycle 152
accepted after a refusal
11.6.3: validation latency of 151 cycles              ``reg_commit``
11.8: source queues, round robin, FIFO and drops      ``reg_events``
11.8: 360 ``SAFE_CLEAR`` writes as fast as APB        ``reg_clear_events``,
allows, each with new causes, against the other       ``reg:evt_queue:drops`` (proof)
units at their highest rate, no checker event
dropped, the log in order and agreeing with the
safe state when quiet
11.8: no event dropped while software pops the log    ``top_safe_storm``
under a clear storm
11.8: one ingest or link event in every cycle for     ``reg_event_flood``
300 cycles with pops back to back, no unit queue
drop, the FIFO full and every drop counted, a
refused access done before the flood ends
11.8: ingest and link together in bursts of 16        ``reg_event_flood``,
cycles with the limiter and checker, unit queue       assertions ``a_source_drop_counted``,
drops equal to a model of the round robin, the        ``a_source_rate_lim``,
kept events in order, ``EVT_DROPS`` and the           ``a_source_rate_chk``
overflow flag
11.8: ingest and link in every cycle with refused     ``reg_event_flood``,
accesses, a commit done, closes and refused           ``reg:evt_queue:drops`` and
validations, every own event moved within 24          ``reg:evt_queue:drops_min``
cycles (19 in the minimum build), at most 24 wait     (proofs), assertions
states (19), validation on time, every event popped   ``a_apb_wait_bounded``,
or counted                                            ``a_validation_bounded``,
                                                      ``a_done_event_kept``
11.8: limiter queue at four events in 21 cycles       ``reg:evt_queue:drops`` (proof)
with the own place in the round robin
11.9: interrupt causes                                ``reg_events``
11.10: reset and the first access after it            ``reg_apb``
11.13: rotation close, partial close, enable clear,   ``reg_stats``
counted facts, saturation, read in the close cycle,
close event and interrupt
11.13.1: partial close at the edge ending r + 16,     ``reg_drain``
seen on ``mbt_irq`` in cycle r + 18
====================================================  ===========================================

4.11 Statistics
---------------

The statistics cases (``top_stats_*``) compare every field of every
snapshot, HEAD and TAIL included, with the model in both builds. The model
counts the record facts of section 11.13.2 exactly from its own flags,
limiter bound code, final setpoint, metric and heat. The per-cycle facts
depend on the cycle of a close, which the testbench cannot see, so the
testbench writes a trace of the ports with cycle stamps and the check
(``dv/model/stats.py``) places every fact and every boundary from it, as
follows.

=======================  ======================================================
Item                     Cycle taken from the trace
=======================  ======================================================
close                    r + 1 of the closing record, with r = s − 1 for a
                         frame that starts in cycle s (first byte offered in
                         s + 1) on a link that was free in s − 1
partial close            first cycle from the ``DISABLE`` decision + 1 and
                         from r + 16 of the last record
enable                   decision cycle of the ``CMD`` write + 151, facts of
                         that cycle cleared
new frame, resend        cycle of the first byte transferred
safe entry               first cycle with ``mbt_safe_state`` high
runt                     cycle after the TLAST of a packet under 21 beats
late and unknown ack     word taken in t_A, fact in t_A + 2
readback mismatch        word taken in t_A, fact in t_A + 4 to t_A + 6
=======================  ======================================================

Late, unknown and compared acks are found by replaying the ack table rules of
section 10.10.5 on the traced frames and readback words, and mismatches by
the rule of section 10.10.6 on the traced setpoints. A record that waits for
the link behind another frame gives an interval for its close, from the start
of that frame (or the arrival of its record) to s − 1, and a record dropped on
a full queue gives the interval between its neighbours. A fact whose cycle
lies on one side of every boundary is attributed exactly. Otherwise its field
is checked only within bounds in the rotations concerned, and the sum of the
field over all snapshots, read while one snapshot was certainly current,
must equal the number of facts that fall in some snapshot. Facts after the
last close stay in the live set, which cannot be read, and are checked by no
test. Every case fails on an inexact attribution except for
``RB_MISMATCH`` in ``top_stats_acks``, whose cycle depends on whether the
history read waits for a frame's write, which the ports do not show, and the
frame counts in ``top_stats_helical``, where the link is held at one
rotation start so that the closing record waits behind the frame of the view
before it. That frame's first byte falls inside the uncertain close, and
``FRAMES_NEW`` of the two rotations is checked within bounds and by its sum.
In ``top_stats_acks`` every mismatch has been attributed exactly so far.

``top_stats_selftest`` runs these placement rules on short made-up traces
(arrival behind a resend, the cuts of a close, a partial close and an enable,
the ack table replay with unknown, late and compared acks, and reads in the
cycle of a close and the next) and compares the outcome with values worked
out by hand from the specification.

Every read of the statistics range is compared with the snapshot current in
its decision cycle, whether made by the case script, by the reader that polls
``STAT_ROTATIONS`` every 64 cycles and reads every snapshot with the
before and after rule of section 11.13.4, or by the probes of
``top_stats_dr14``. The APB requester serializes the reader with the script.
A case with the reader fails when some rotation was never read as a
consistent set.

The following table maps the rules of the statistics section to the tests.

====================================================  ===========================================
Rule                                                  Tests
====================================================  ===========================================
11.13.1: close at ROT_START with a non-empty live     every ``top_stats_*`` test
set, snapshot, count, HEAD
11.13.1: partial close at disable, TAIL               ``top_stats_axial``, ``top_stats_dr12``,
                                                      ``top_stats_errors``, ``top_stats_acks``
11.13.1: enable clears the live set, snapshot kept    ``top_stats_dr12``, ``top_stats_reset``
11.13.1: a disable with an empty live set closes      ``top_stats_dr12``
nothing
11.13.2: record facts, flags and bound codes          ``top_stats_axial``, ``top_stats_errors``
                                                      (CRC failures and framing errors, one at a
                                                      rotation start), ``top_stats_caps`` (every
                                                      bound code, cap cuts, two commits)
11.13.2: counters stop at 0xFFFF                      ``top_stats_saturate``
11.13.2: metric of good views only, heat maxima       every ``top_stats_*`` test,
                                                      ``top_stats_caps`` (heat cap binding)
11.13.2: runts, new frames, resends, late and         ``top_stats_errors`` (a runt between a
unknown acks, mismatches, safe entries by cycle       rotation start and its close),
                                                      ``top_stats_acks``, ``top_stats_dr13``
11.13.2: a link fact counted in the rotation open     ``top_stats_dr13``, ``top_stats_acks``
when it occurs
11.13.1, 11.13.2: a fact in the cycle of a close,     ``top_stats_edges``
partial close or enable, and in the cycle before
11.13.3: map, field positions, reads past 0x0444      every ``top_stats_*`` test,
                                                      ``top_stats_reset``
11.13.4: read decided in the close cycle returns      ``top_stats_dr14``
the old snapshot, in the next cycle the new one
11.13.4: before and after rule, repeated sequence     ``top_stats_dr14``, the reader of every case
11.13.4: first read after reset returns zero          ``top_stats_reset``
11.13.5: ``ROT_CLOSE`` cause, interrupt, events       ``top_stats_axial``
with HEAD and TAIL, commit done ahead of the close
====================================================  ===========================================

The following table lists the statistics cases. Each runs 16 channels (two
row groups in ``top_stats_errors``, 64 by four in ``top_stats_helical``) in
both builds.

================  ==========================================================
Case              Stimulus
================  ==========================================================
stats_axial       1,900 views of an off-centre ellipse with angle jitter and
                  bubbles, N = 600, a commit, disable, interrupt and close
                  events with the commit's event ahead of its close
stats_errors      1,300 views of two row groups with CRC failures, framing
                  errors short and long and runts every 23 views, a CRC
                  failure at a rotation start, a runt right after it, a
                  framing error before the next
stats_acks        lost first acks, an ack after the resend deadline,
                  unknown acks, readback mismatches under a count of 255,
                  and a frame given up with its safe entry and late ack
stats_helical     1,300 helical views of 64 channels by four row groups with
                  z reference, organ window and beam-hardening correction, a
                  CRC failure before a rotation start, command link ready
                  70 % of the time and held for 300 cycles at a rotation
                  start
stats_caps        power cap and floor, then max and budget after a commit,
                  then heat after a commit lowering the heat limit to just
                  above the heat plus margin of the heat check, with slew
                  limits that make cap cuts
stats_dr12        disable 700 views into a rotation of 1,200, a second
                  disable, enable with N = 800
stats_dr13        ack of the last frame of a rotation lost, deadline 1,000
                  cycles, views 101 cycles apart, an ack of a first copy
                  after its resend started and the resend's ack
stats_dr14        reads decided in the cycle of a close and in the cycle
                  after one, a read sequence straddling a close
stats_reset       reads in the first cycle after two resets, a read at
                  0x0448
stats_saturate    66,000 runts of five beats in one rotation
stats_edges       unknown acks placed so that their facts fall in the last
                  cycle before and the first cycle after a close, a partial
                  close after a late disable, an enable, and a partial close
                  at r + 16 after an early disable, and runts whose facts
                  fall in the cycle before one close and in the cycle of
                  another
================  ==========================================================

The placement rules were checked for sharpness by moving each one in a copy
of the check by one cycle and running it on the traces of these cases. A close,
a partial close (both after a late disable and at r + 16), an enable, the
cycle of late and unknown acks and the cycle of a runt each made
``top_stats_edges`` or ``top_stats_dr14`` fail when moved, and counting the
second ack of a resent frame as unknown made ``top_stats_dr13`` fail. The
cycle of a new frame or resend, of a safe entry and of a readback mismatch
made no case fail, because no such fact falls next to a boundary in these
cases. These three are checked only by the counts of facts that lie well
inside a rotation. The runts of ``top_stats_edges`` are placed against the
latency from trailer beat to first frame byte that the testbench measures at
the ports on the tenth view before each close, so they follow any change of
a unit latency. The case expects one runt in the rotation before the first
close and one in the rotation after the second.

Three rules have no test. The 32-bit sums cannot reach their limit, because a
rotation holds at most 4,800 records of at most 0xFFFF. A record with
``ROT_START`` cannot reach an empty live set, because angle flags no rotation
start on the first record after an enable and a partial close waits for the
drain. A close event dropped on an occupied slot needs two closes within the
few cycles that the slot waits, which rotations of 600 views or more never
bring.

4.12 Cap, budget, heat and window-sum proofs
--------------------------------------------

The invariants of the limiter and the checker and the window sums of the
fit are proved by k-induction with SymbiYosys and smtbmc (bitwuzla), at 16
views per rotation (a 15-slot budget window in a 16-entry ring) and an
8-view window in a 16-entry fit ring. Every harness keeps its own model of
the specification's history and states the invariants that make the
induction step hold as assertions (ring contents against the model, fill
count and write slot, S, the slew reference, the pipeline registers of the
record in flight against the harness counters). The register set is free
and held within what the register unit validates. A run is named
folder:file:task of ``formal/`` and runs in ``make formal``.

The following table lists the runs, their abstractions and the assertions
of the bound checkers that state the same properties in Verilator.

=================================  ===========================================  =========================================  ==================================
Run                                Property                                     Abstraction and environment                Checker assertions
=================================  ===========================================  =========================================  ==================================
``lim:lim_caps:caps``              every limited setpoint is at least min and   heat bound and S cut, final setpoints      ``mbt_lim_sva``: ``a_min``,
                                   at most max and the power cap, at most the   free at or above min                       ``a_max``, ``a_power``,
                                   loop-stage slew reference plus the upward                                               ``a_slew_up``, ``a_cut_flag``
                                   slew, and carries ``CAP_CUT`` when it lies
                                   below the downward slew window
``lim:lim_caps:budget``            every limited setpoint plus the last N - 1   heat bound and slew reference cut, final   ``mbt_lim_sva``: ``a_budget``,
                                   final setpoints (slots not written since a   setpoints free at or above min and within  ``a_window_budget``
                                   clear counted as min) is at most B, through  the budget of their own window, clears
                                   ring wrap and clears                         between records
``chk:chk:caps``                   every final setpoint is at least min, at     heat bound, H and S cut, limited           ``mbt_chk_sva``: ``a_min``,
                                   most max, within the power cap and at most   setpoints free, link causes, taps and      ``a_max``, ``a_power``,
                                   r plus the upward slew; a command that       clears free                                ``a_slew_up``,
                                   fails a min, max, power or slew test leaves                                             ``a_command_passes``,
                                   only as the safe setpoint with ``SAFE`` set                                             ``a_failure_next``
                                   and safe state high, and a command without
                                   ``SAFE`` leaves unchanged
``chk:chk:budget``                 every final setpoint is at least min and     heat bound, H and slew reference cut,      ``mbt_chk_sva``: ``a_budget``,
                                   with the last N - 1 final setpoints at most  limited setpoints free                     ``a_window_budget``
                                   B; a command that fails the budget test is
                                   replaced by the safe setpoint
``chk:chk:heat_<group>``           every final setpoint passes the exact heat   heat bound replaced by                     ``mbt_chk_sva``: ``a_heat``,
``chk:chk:heat300_<group>``        test decay(H) + ((K x f) >> s) <= L, H       ``heat_bound_free.sv``, S and slew         ``mbt_heat_sva`` bound in
                                   stays at or below L, and a command that      reference cut, limited setpoints free,     ``mbt_chk``: ``a_heat_update``,
                                   fails the heat test leaves only as the       K = 320, or K = 300 with the rounding      ``a_heat_snapshot``,
                                   safe setpoint                                and order of ``lim:heat_round``            ``a_heat_cap``, ``a_decay_stage``
``lim:lim_caps:heat_<group>``      every limited setpoint passes the exact      heat bound replaced by                     ``mbt_lim_sva``: ``a_heat``,
``lim:lim_caps:heat300_<group>``   heat test and H stays at or below L          ``heat_bound_free.sv``, S and slew         ``mbt_heat_sva`` bound in
                                                                                reference cut, final setpoints free        ``mbt_lim``: ``a_heat_update``,
                                                                                within the heat test that the checker      ``a_heat_snapshot``,
                                                                                runs prove, K = 320, or K = 300 with the   ``a_heat_cap``, ``a_decay_stage``
                                                                                rounding and order of ``lim:heat_round``
``lim:heat_round:<step>``          K x (c + f) <= R x 2^s gives                 free 16-bit c and f and 32-bit R, K = 300  none, no RTL is read
                                   ((K x c) >> s) + ((K x f) >> s) <= R, and    and s = 4, or K below 2^24 and s free
                                   c <= f gives (K x c) >> s <= (K x f) >> s    (``free_<step>``), each step assumes
                                                                                the steps before it
``fit:fit_terms:<sum>``            after every record, and whenever none is in  term registers and ring read data cut,     ``mbt_fit_sva``:
                                   flight, the count and the sum (c, s, cc,     the leaving entry assumed to subtract      ``a_window_sums``
                                   ss, cs, p, pc or ps) equal the sums over     what it added (tasks ``count`` and
                                   the window, through ring wrap, invalid       ``leave``), records ``MBT_FIT_II``
                                   entries, loads and reset                     cycles apart
=================================  ===========================================  =========================================  ==================================

A cut value can take any value in any cycle and a free value any value, so
each abstraction only adds behaviour. The limiter runs take the caps of the
final setpoint from the checker runs, which prove them for any limited
setpoint. The sums runs take from ``count`` and ``leave`` of
``fit_sums.sby`` that a leaving entry enters the shared sine and cosine
instance and the term stage with the angle, metric and valid bit it was
stored with, so it forms the terms it added; they also take the ranges of
the products of 16-bit operands, which the cut removed. That ``mbt_sincos``
and the term stage are functions of their input is read from the RTL, not
proved.

These runs replace the bounded runs ``chk:chk:caps2_short`` (N = 2, depth
24) and ``chk:chk:caps16_short`` (N = 16, depth 24), which
proved the same cap and budget properties for the first 24 cycles only, and
the ``metric`` task of ``fit_sums.sby``, whose induction step did not finish.

The heat invariants are proved by induction of depth 1, split into six
runs per unit at K = 320 and eight at K = 300, one for each group of
invariants: event counters (``count``), product and decay pipelines
(``pipe``), H, Psnap and fsnap against the harness model (``state``),
decay(H) <= Psnap + ((K x fsnap) >> s) and the floor
decay(H) + ((K x min) >> s) <= L (``lemma``), the heat cap of the record in
flight (``bound``), at K = 300 its rounded heat and its heat test
(``round``, ``cap``), and the heat test itself (``test``). Each run
proves its own group and assumes the groups before it in that order, which
the earlier runs prove. No group rests on a later one, except that the
checker's runs before ``test`` assume the heat test of the final setpoint of
the cycle before, since that heat enters H. Ordering by cycle, then by
group, keeps the argument well founded. The cap, budget and cycle
invariants of the harness are proved in every run.

The heat bound is replaced by ``heat_bound_free.sv``, shared by both
units. It takes a free bound C under the contract K x C <= (L - P) x 2^s
against the headroom as it enters, and shifts it through four registers,
the latency of the real pipelines, so it admits every bound that the
contract allows and only adds behaviour. At K = 320 the harness states one
step of the heat argument per register: the contract for the cap C - fsnap, then
((K x cap) >> s) + ((K x fsnap) >> s) <= L - P, then the exact heat test of
the cap. With all three steps in one cycle, the induction step of the
heat test alone was not decided in 150 seconds, and one run of every group
together at depth 1 was stopped after eight minutes.

The heat runs use k_cool = 2^-6 and two sets of heat coefficients: K = 320
(kV 80, k_heat 4, s = 8) in the tasks ``heat_<group>``, and K = 300 (kV
100, k_heat 3, s = 4), the coefficients of the cap and budget runs, in the
tasks ``heat300_<group>``. The contract K x C(P) <= (L - P) x 2^s is proved
for the limiter's and the checker's bound pipelines at K = 300
(``lim:lim_bound:fixed``, ``lim:lim_bound:checker``) and at K = 320
(``lim:lim_bound:heat``, ``lim:lim_bound:heat_checker``) by runs of depth 5
from a free state. The bound pipelines hold no state older than four
cycles, so a run of that depth covers every headroom they can see.

At K = 320 each step of the heat argument is stated one register after
the values it rests on, and the solver decides every step. At K = 300 the
same steps were not decided in two attempts. The step that failed is the
rounding of the heat bound, from K x (cap + fsnap) <= (L - P) x 2^s at the
second register of the bound abstraction to ((K x cap) >> s) +
((K x fsnap) >> s) <= L - P at the third. It rests on the distributive
step K x (cap + fsnap) = K x cap + K x fsnap. Two causes were found:

* The model preparation of SymbiYosys runs ``opt -fast``, which turns a
  product with a constant that has trailing zeros (300 = 75 x 2^2) into a
  narrower product and a shift. On that form bitwuzla did not decide the
  distributive step for 16-bit operands in 60 seconds, even alone, while the
  same identity written in SMT-LIB with the whole constant is answered at
  once. K taken from a free input that an assumption holds at 300 keeps the
  product whole.
* yosys-smtbmc drives bitwuzla incrementally. In that mode the base case of
  the distributive step alone was not decided in 60 seconds. With
  ``--noincr`` (engine line ``smtbmc bitwuzla -- --noincr``) it took under a
  second.

With both measures, and with one group per register step, a small model of
the four bound registers alone was proved in about one second per step. In
the limiter harness they did not suffice. The following table lists those
runs of ``lim_caps_formal.sv`` at K = 300, each an induction of depth 1
with two runs in parallel and other jobs on the machine. The distributive
step was stated first on the cap and fsnap of the same cycle, then on
registered copies of the cycle before. A harness of the distributive and
the floor step alone, on free operands, is listed too. None of these runs
is in ``make formal``.

=============================================  ===========================  =================  ========
Attempt                                        Group                        Result             Time (s)
=============================================  ===========================  =================  ========
values of the same cycle                       count, pipe, state, lemma    proved             2 to 112
values of the same cycle                       bound (contract for          proved             6
                                               cap + fsnap)
values of the same cycle                       split (K x cap + K x fsnap   not decided        600
                                               within (L - P) x 2^s)
values of the same cycle                       round (both heats rounded    proved             27
                                               within L - P)
values of the same cycle                       cap (heat test of the cap)   proved             593
values of the same cycle                       test                         proved             387
registered copies of the cycle before          split (identity only)        not decided        300
registered copies of the cycle before          round                        not decided        400
registered copies of the cycle before          cap                          proved             209
operands alone, K any value below 2^20         split                        proved             1
operands alone, K any value below 2^20         floor                        not decided        120
=============================================  ===========================  =================  ========

The runs at K = 300 in ``make formal`` take another route, in which no
step carries a heat product across a register of the unit. Two facts are
proved by ``heat_round.sby`` (``heat_round_formal.sv``), for every 16-bit c
and f and every 32-bit R:

* the rounding, K x (c + f) <= R x 2^s gives ((K x c) >> s) +
  ((K x f) >> s) <= R (function ``rounds`` of ``heat_terms.svh``),
* the order, c <= f gives (K x c) >> s <= (K x f) >> s (function
  ``monotone``).

They are proved at K = 300 and s = 4, and again in the tasks
``free_<step>`` for every K below 2^24, which holds every kV x k_heat, and
every s. The unit harnesses include ``heat_terms.svh`` with K and s
constant and the free tasks with K and s as free inputs, so the free tasks
prove the same functions that the unit runs assume.

The unit harnesses assume them only on values of one cycle: the rounding on
the cap, fsnap and L - P at the first register of the bound abstraction,
and the order at the output, on the limited or final setpoint against the
cap, min and, in the checker, the limited setpoint. A fact that holds for
every value removes no behaviour when it is assumed. With the checker's heat
verdict changed from > to >= in a copy of the RTL, the induction step of
``chk:chk:heat300_test`` fails. At the first register
the rounding, the contract and the ``lemma`` group give the heat test of
the cap, decay(H) + ((K x cap) >> s) <= L, within the cycle. Registers of
the harness without reset or enable then carry the cap, decay(H) and L
with the record to the output, so that one cycle later the solver meets the
same terms again. Equalities tie the carried values to the unit's cap and
to decay(H) and L. Both harnesses take these lines from one include,
``heat_line.svh``, and differ only in the latency, the cap registers they
tie back and the setpoint that leaves. The K = 300 runs have two groups more than the K = 320
runs, between ``bound`` and ``test``: ``round`` (the heat test of the cap
at the first register and the equalities) and ``cap`` (the heat test on
the carried values).

The following table lists the steps of ``heat_round.sby``. Each is a run of
depth 1 with yices on free operands and assumes the steps before it. The
product K x x is written as the sum of x shifted by each set bit of K (8,
5, 3 and 2 for 300), and the distributive law and the order are stated one
set bit at a time.

=====================  ==================================================  ========
Step                   Statement                                           Time (s)
=====================  ==================================================  ========
``mul``                K x c, K x f and K x (c + f) equal their sums of    2 to 4
                       shifted terms
``dist1`` to           each partial sum of K x (c + f) is the sum of       1 to 59
``dist4``              those of K x c and K x f
``order1`` to          c <= f orders each partial sum                      1 to 3
``order4``
``split``              K x (c + f) = K x c + K x f                         1
``floor``              both products below 2^40, and ((K x c) >> s) +      2
                       ((K x f) >> s) <= (K x (c + f)) >> s
``scale``              K x (c + f) <= R x 2^s gives                        1 to 2
                       (K x (c + f)) >> s <= R
``round``              ``rounds``                                          1 to 2
``mono``               ``monotone``                                        1
=====================  ==================================================  ========

The times are from three passes (the ``order`` and ``mono`` steps from
two), run one at a time while other jobs ran on the machine. With K and s
free the same steps are taken one bit of K at a time, as ``free_mul``,
``free_dist0`` to ``free_dist23``, ``free_order0`` to ``free_order23``,
``free_split``, ``free_floor``, ``free_scale``, ``free_round`` and
``free_mono``. ``free_mul``, ``free_floor`` and ``free_scale`` use
bitwuzla, which proved K x x equal to its sum of shifted terms in 1 second
with K free, and the others use yices. The 54 free steps took 247 seconds
together, two at a time, and none took more than 27 seconds.

The whole rounding in one run, without the steps, was not decided in 300
seconds by bitwuzla, boolector or yices with K free, nor by bitwuzla with K
held at 300. The distributive law in one run was not decided in 120 seconds
by bitwuzla or yices at K = 300, nor in 200 seconds by bitwuzla with K
free. Yices proved the reordering (a + b) + (c + d) = (a + c) + (b + d) of
64-bit words in 2 seconds, bitwuzla in 57.

In the unit harnesses the step from the rounded heat of the cap at the
second register to the third alone was stopped undecided after more than
60 seconds, with and without incremental mode. The same step on registers of the
harness without reset or enable was proved in 4 seconds with ``--noincr``
and was not decided in 60 seconds without it, so the K = 300 runs use the
engine line ``smtbmc bitwuzla -- --noincr``. The following table gives the
K = 300 runs, each an induction of depth 1, with their wall times. They ran
one at a time while other jobs ran on the machine. The base case of a run
finishes within seconds, so the times are those of the induction step on
one core.

==========  ======================================  ===========================
Group       ``lim:lim_caps:heat300_<group>`` (s)    ``chk:chk:heat300_<group>``
                                                    (s)
==========  ======================================  ===========================
``count``   4                                       4
``pipe``    24                                      33
``state``   27                                      17
``lemma``   122                                     124
``bound``   9                                       8
``round``   30                                      28
``cap``     108                                     58
``test``    34                                      47
total       358                                     319
==========  ======================================  ===========================

Every K = 300 run and every step of ``heat_round.sby`` finishes within the
four minutes that a run may take in CI, so all 84 runs are in ``make
formal``. Together they add about 16 minutes on one core.

The following table gives the sum of the run times of the heat runs at
K = 320, measured once with ``make -j 1 formal`` while other jobs ran on
the machine, so the figures are approximate. ``make formal`` then held 46
runs, before the cover tasks of section 3.1 were added, and they took 1,205
seconds in that measurement, 293 of them in the heat runs. It now holds
164 runs. The 152 runs it held in the measurement of section 1.1 took
2,026 seconds of CPU time in ``make ci``.

======================================  ===========
Runs                                    Time (s)
======================================  ===========
``chk:chk:heat_*``, six runs            135
``lim:lim_caps:heat_*``, six runs       108
``lim:lim_bound:heat``,                 50
``lim:lim_bound:heat_checker``
======================================  ===========

The heat groups were also run with kV, k_heat and s free, in
``lim_heat_free.sby`` and ``chk_heat_free.sby``. The coefficients are
undriven nets of the harness, which the script turns into constants of any
value (``setundef -anyconst``), so they are held for the whole run as the
static registers are. kV and k_heat are at least 1, and k_cool stays at
2^-6. These runs take the K = 300 route: the rounding and the order come
from the ``free_<step>`` tasks of ``heat_round.sby``, and the heat test of
the cap travels on the delay lines. The bound abstraction states no
contract when K is free. A bound C under the contract leaves a cap c with
c + f <= C for any f, so the harness assumes K x (c + f) <= headroom x 2^s
on the first bound register instead, against the headroom that the bound
was formed from. The limb products of the two units are assumed on the
values of each cycle (``lim_limbs`` and ``chk_limbs`` of
``heat_limbs.svh``), and ``heat_limb.sby`` states them on free operands.

The following table lists these runs, each an induction of depth 1 with
bitwuzla and ``--noincr``, two at a time while other jobs ran on the
machine. The parts of ``pipe`` were run as groups of their own in a
copy of the harness, each assuming ``count`` and the parts before it.

=================================================  ============  ========
Run                                                Result        Time (s)
=================================================  ============  ========
``lim:lim_heat_free:count``                        proved        8
``lim:lim_heat_free:state``                        proved        52
``lim:lim_heat_free:pipe``                         not decided   900
``lim:lim_heat_free:lemma``                        not decided   900
``chk:chk_heat_free:count``                        proved        262
``chk:chk_heat_free:state``                        proved        340
``chk:chk_heat_free:pipe``                         not decided   600
part of ``pipe``: the two limb products of the     not decided   300
first product stage against K and fsnap
the same with bitwuzla abstracting products from   not decided   300
8 bits (``--abstraction-bv-size=8``)
part of ``pipe``: the joined product of the        not decided   300, 300
second stage, without and with that abstraction
a harness register holding K x f of the last       not decided   300, 300
final setpoint against K x fsnap, alone, with
bitwuzla and with yices
``lim_limbs`` on free operands                     not decided   300
(``heat_limb.sby``, task ``lim``)
=================================================  ============  ========

In every run of a unit that was not decided the base case passed within
seconds and the induction step ran out of time. ``lim_limbs`` has no
state, and its single check ran out of time.

The runs stall wherever an invariant holds a product of K with a value that
a register carries from one cycle to the next. With K fixed the product is
a shift-add network of the value. With K free the solver must show that two
multipliers whose inputs are equal under the conditions of the step give
equal outputs, and it did not do so in 300 seconds even for one product of
24 by 16 bits on its own (the last but one row). Such invariants make up
``pipe`` (the stages of the heat of the final setpoint) and ``lemma`` (the
heat of fsnap), and ``cap`` carries the heat test of the cap on the delay
lines in the same way, so ``bound``, ``round``, ``cap`` and ``test`` were not
run, nor ``lemma`` of the checker. ``heat_limb.sby`` task ``chk``, which
states (kV x f) x k_heat = (kV x k_heat) x f, was not run for the same
reason. A free k_cool would add a 32 by 32-bit product to the decay
pipeline of both units and was not tried. ``count`` and ``state`` of both
units are in ``make formal``. ``state`` assumes ``pipe``, so it stands only
once ``pipe`` is proved.

The heat proofs leave the following open:

* the heat bound with free heat coefficients (``lim:lim_bound:free``),
  which is not proved and was not run again with the lemmas, and the heat
  runs of the units with free coefficients, of which only ``count`` and
  ``state`` decide (above), so the heat invariants of
  limiter and checker are proved at K = 300 and K = 320 only, while the
  rounding and order that the K = 300 runs assume hold for every K and s.
  The free bound rests on K x (H x R) <= H x 2^40 for free K, headroom H
  and reciprocal R, a product of three free values, which the steps of
  ``heat_round.sby`` do not cover,
* cooling while disabled, commits, a lower heat limit and a second enable,
  which the harnesses do not drive (one reset, enable held high, no
  commit).

4.13 Safe setpoint proof
------------------------

The safe-state rules of the limiter and checker sections (10.8.4 and
10.9.3) are proved on both units together, connected as in ``mbt_top``, by
``safe:safe_setpoint:setpoint`` (``formal/safe/safe_setpoint_formal.sv``).
The harness keeps three values of the specification:

* the fallback in force F, loaded by ``mbt_reg_cfg_load`` and in the cycle
  in which a commit record enters the checker,
* the up slew of a record, taken from its own register set, which for a
  commit record is the new set,
* the slew reference R, which is the previous final setpoint, min after a
  history clear, and min(R, F) after every cycle in which safe state is
  high. A record reads R already lowered when safe state is high in the
  cycle of the read.

R is lowered in the same cycles and to the same value as the link lowers
its queued and outstanding frames (10.10.4), so a bound against R is a bound
against the frame sent before. The following table lists what the run proves
for every record that leaves the checker with final setpoint f.

==================  ==========================================================
Property            Statement
==================  ==========================================================
Upward slew         f <= R + up, with R as read in the cycle in which the
                    record leaves, and f <= f' + up for the previous final
                    setpoint f' when no history clear came after it
Safe record         a record for which ``mbt_chk_safe`` is high in any cycle
                    from its loop stage s5 to the cycle in which it leaves
                    carries ``FLAGS.SAFE`` and f <= F, also when a clear comes
                    before it leaves
Other records       every other record leaves with MAFIN = MALIM and without
                    ``FLAGS.SAFE``
==================  ==========================================================

The link's causes (``READBACK``, ``ACK``, ``OVERFLOW``), angle taps with a
good or bad CRC, skipped view ends, ``mbt_ing_busy``, ``mbt_reg_enable`` and
the safe-state clear are free in every cycle, so a link cause or a
backward angle can be raised in any cycle and the watchdog whenever its
period has run out. The heat bound and S of both
units and the checker's heat after the command are cut into free values, so
every record can fail any check, and the limiter's state caps take any
value. Records come at least ``MBT_LIM_II`` cycles apart with a free
request, ``CAP_CUT`` and ``COMMIT``. The shadow set is free within what the
register unit validates and is held only while a commit record travels from
the limiter's input to the checker's input. Loads and history clears come
only with no record between the limiter's input and its final setpoint,
because the register unit waits for the drain (11.2.3), and a record waits
eight cycles after them. Static fields are held and the block is reset once.

The following table gives this run and the link run of section 4.13.3.
Each time is the wall time of one run while other proofs ran on the
machine.

=================================  ============  ===========================  ========  ========
Run                                Engine        Depth                        Result    Time (s)
=================================  ============  ===========================  ========  ========
``safe:safe_setpoint:setpoint``    smtbmc yices  k-induction, depth 30, the   proved    57 to 83
                                                 step closes at 15
``glk:glk_frames:lowered``         smtbmc        k-induction, depth 4         proved    60
                                   bitwuzla
=================================  ============  ===========================  ========  ========

The bound checker ``mbt_chk_sva`` states the safe-record rules and the slew
against the previous final setpoint as ``a_saw_safe_leaves_safe``,
``a_unseen_not_safe`` and ``a_final_slew``, which run in Verilator. The
bound against the lowered reference R has no concurrent counterpart.

4.13.1 Why the earlier proofs passed
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The earlier proofs missed the fault because of their properties, not their
environment. ``lim:lim_caps:caps`` asserts that the limited setpoint is at
most ``ref_d3`` plus the up slew, and ``chk:chk:caps`` that the final
setpoint is at most ``ref_held`` plus the up slew, where both are the
reference three cycles before the checker's input. That reference came from
``spec_history.svh``, which lowered it only in the cycle after a safe cycle,
as the RTL did, so the reference read in the first safe cycle was the
unlowered one in harness and design alike. No harness related a final
setpoint to the one before it or to the reference lowered since it was
read. Nor did any harness assert that a record which saw safe state leaves
as a safe record. ``chk_formal.sv`` asserts ``FLAGS.SAFE`` only for a record
that fails a check, and the bounds of the safe setpoint only as pipeline
invariants, so a record that passes and meets a clear before it leaves
satisfies every assertion. ``safe:safe_entry:entry`` replaces the slew
history by a free value and proves only the entry, cause and clear timing.

The environment admitted the failing sequence. The mask
``(glk_cause & 8'hC7) == 0`` of ``chk_formal.sv`` leaves free exactly the
three cause bits that the link drives, clears and taps are free in every
cycle, and the limiter harness takes safe state as a free input. One reset,
enable held high and records 16 cycles apart do not exclude a record, a
cause in its stage s5 and a clear before it leaves. Two restrictions hide
the part of the fault that involves a commit (the fallback raised while a
record is in flight). Every earlier harness holds the register set, and
limiter and checker were proved apart, the limiter with a free final
setpoint and the checker with a free limited setpoint.

4.13.2 Counterexample on the earlier RTL
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

On the RTL before the fix the run fails in its base case. The shortest
trace has 25 cycles. The block is reset in cycle 0 and enabled in cycle 1
(min 12,906, fallback 37,102). The first record enters the limiter in cycle
10 with a commit (up 32,949, fallback 39,507), and its request of 37,888 is
limited to 13,567 by the free state caps. In its stage s5, cycle 15,
safe state is still high from the reset, and a clear in cycle 15 lowers it
from cycle 16 on. The record leaves in cycle 24 with MAFIN = MALIM = 13,567
and without ``FLAGS.SAFE``.

The same run with f <= F for a safe record as its only property finds a
trace of the same length that leaves above the fallback. With min 19,918 and a
fallback of 41,708, a commit record requests 49,152 in cycle 10 with an up
slew of 55,554 and is limited to 49,152. Safe state is high in its stage s5
and in four later cycles, each ended by a clear, and the commit lowers the
fallback to 36,651 in cycle 19. The last clear comes in cycle 23, the
cycle of the verdict, and the record leaves in cycle 24 at 49,152, 12,501
above the fallback in force, without ``FLAGS.SAFE``. With only the slew
property, the run fails at cycle 40, where a record limited against a
reference of 30,207 leaves at 49,651 after a commit lowered the fallback to
8,640 in a safe cycle and a clear followed, above R + up = 8,640 + 32,559.
Both reduced runs were made on copies of the harness and are not in
``make formal``.

4.13.3 Link
~~~~~~~~~~~

The link's side of the rule is proved by ``glk:glk_frames:lowered``, a task
of ``glk_frames.sby`` that runs the harness of ``glk:glk_frames:order``
with its model and invariants and adds the assertions below. The active
fallback is the checker's copy (``mbt_chk_fallback``), free in every cycle,
so a new fallback may be loaded in any cycle, the cycle in which limiter and
checker load theirs included. ``glk:glk_frames:order`` already proved every
frame equal to a model that lowers its queue and ack table in place while
safe state is high, so the rule followed from that model, but no assertion
stated it. The task keeps for each queue entry and each ack table entry the
lowest fallback of the safe cycles since the entry was written (all ones
when there was none) and proves the following:

* every queued and every outstanding setpoint is at or below the bound of
  its entry in every cycle, so a setpoint lowered at a safe entry is never
  raised again after a clear, whatever fallback is loaded later,
* every frame carries at most the bound of its entry,
* a frame that starts in a cycle in which safe state is high carries at
  most the fallback of that cycle and ``FLAGS.SAFE``.

The frame is read from the serializer's payload, which the invariants of
the order task tie to the bytes on the stream. In ``mbt_glk_sva`` the same
rules are ``a_safe_start``, ``a_safe_intake``, ``a_resend_repeats`` for the
ack table and ``a_lowered_kept`` for the queue. In a copy of the link in
which a queued setpoint is no longer lowered in safe state, the task fails
in its base case on the queue bound (and on the model's equality), and
``a_lowered_kept`` fails in ``glk_safe``.

4.14 ECG gating
---------------

The ECG gating unit has a testbench of its own (``dv/unit/ecg``). For each
case ``run_ecg.py`` writes the timed input changes of the unit's ports, the
testbench applies them and logs every output of ``mbt_ecg`` with its cycle,
and the script compares the log with the ECG model (``dv/model/ecg.py``).
Phase, weight and gated flag of every record, the head of the weight queue
in every cycle and at every pop, every event with its decision cycle and
data, the three statistics pulses and the status outputs must equal the
model's. The model switches a set 35 cycles after the add that completed its
history, as the pipeline section gives. The phase of every record that has
a set and E < 2^16 · μ is also compared with float64 E/μ mod 1 on the
circle, within 2^-12. No three events may fall within 64 cycles. The unit's
bound checker (``mbt_ecg_sva``) is compiled in. Every record except
``FLAGS.COMMIT`` carries random bits.

Rhythms run on a scaled time base. One second of the rhythm is 48,000
cycles and a view is 24 cycles, so that 2,000 views are taken per second, as
on a rotation of 1,000 views in 0.5 s. The refractory time (0.2 s, 9,600
cycles) and the loss timeout (4 s) are scaled the same way. The following
table gives the beats of the rate cases.

=====================  ===============  ==============
Rate (beats per min)   Cycles per beat  Views per beat
=====================  ===============  ==============
40                     72,000           3,000
75                     38,400           1,600
120                    24,000           1,000
180                    16,000           667
=====================  ===============  ==============

Each rate case runs lookaheads of 1, 8 and 256 views, each with a window
inside the cycle (0.375 to 0.75) and one wrapping through the R wave (0.875
to 0.125), with ramps of 0 and of 2^-5 or more, switched by commit records.
The other cases use beats of 97 to about 2^20 cycles. The following
table maps the rules of the ECG section to its tests.

====================================================  ===========================================
Rule                                                  Tests
====================================================  ===========================================
10.11.2: detection 3 cycles after the pin, edges      ``ecg_trigger_high``, ``ecg_enable``
while the enable is low ignored, trigger already
high when the enable goes on
10.11.2: refractory time, edges at A = refract - 1    ``ecg_refract``, ``ecg_random1`` to 3
ignored and counted, A = refract accepted
10.11.3: history of M = 1, 2, 4 and 8 intervals,      ``ecg_m1``, ``ecg_m2``, ``ecg_m4``,
exact sum and mean, history wrapping                  ``ecg_m8``
10.11.4: one set per record, switch cut by the        every ``ecg_*`` test, ``ecg_enable``,
enable going off or by reset                          ``ecg_reset``
10.11.5: every transition at L1 - 1, L1, H1, H1 + 1,  ``ecg_states``, ``ecg_loss``
L2 - 1, L2, H2 and H2 + 1, loss in every state,
loss and T passing H2 in one cycle
10.11.5: premature beat with pause, interpolated      ``ecg_dr20``
beat, glitch past the refractory time, missed R
wave, change of rate
10.11.6: phase for means of 97 to 2^20 cycles,        ``ecg_phase``, every ``ecg_*`` test
d of 1 to 256, ``VIEW_PERIOD`` up to 2^24 - 1
10.11.6: window inside and wrapping, ramps of 0 to    ``ecg_weight``, ``ecg_rate40`` to 180
the widest, gating off, floor above 1.0 clamped
10.11.6: weight queue eight deep, head 0x8000 when    ``ecg_queue``, every ``ecg_*`` test
empty
10.11.7: copies from commit records and loads, loads  ``ecg_commit``
0 to 15 cycles after a record's sample cycle
10.11.8: reaction bound                               ``ecg_reaction``
10.11.11: events with their data, pulses              every ``ecg_*`` test
10.11.15: the enable going off, a record and a        ``ecg_enable``
crossing in its first cycle
reset with pulses, weights queued, a set under way,   ``ecg_reset``
a record and a pin edge in the first cycle after it
drawn static values, rhythms, arrhythmias, commits,   ``ecg_random1`` to 3
loads, enable changes and resets on fixed seeds
model against float64 and the weight properties       ``ecg_model_selftest``
====================================================  ===========================================

The following table gives the figures that the ECG tests measure.

=======================================  =================================================
Figure                                   Measured
=======================================  =================================================
phase against float64 E/μ mod 1          at most 0.062 of 2^-12 (one step of Q0.16) in
                                         every record of every test
records inside the window by more than   all at 1.0: 16,778 of 53,730 records after GATING
2^-12 of the true phase, regular rhythm  at 40, 9,096 of 28,530 at 75, 5,786 of 17,730 at
                                         120 and 3,837 of 11,729 at 180 beats per minute
reaction bound                           17 early R waves, late crossings and losses in
                                         GATING; every record from c + 1 on at 1.0
                                         (8 records sampled in c + 1), every record
                                         sampled in c below 1.0 (8 records)
premature beat with pause, interpolated  GATING again 2.00, 1.00, 1.00 and 2.00 beats after
beat, glitch, missed R wave              the last normal R wave, mean unchanged
set switch after the add                 35 cycles in every switch
=======================================  =================================================

4.15 ECG gating proofs
----------------------

The ECG gating unit is proved part by part by k-induction with SymbiYosys.
Each harness keeps its own model of the specification (ECG gating section
10.11) and states the invariants that make the induction step hold as
assertions. A run is named folder:file:task of ``formal/`` and runs in
``make formal``. The parts that a property does not read are free, which
only adds behaviour. The following table lists the runs.

==============================  ==========================================  ==========================================  ==================================
Run                             Property                                    Abstraction and environment                 Checker assertions
==============================  ==========================================  ==========================================  ==================================
``ecg:ecg_weight:bound``        every record's weight e meets               trigger, states, history and set free       ``mbt_ecg_sva``:
                                min(F, 1.0) <= e <= 1.0, F being the floor  (``ecg_rr_free.sv``), so the state, A and   ``a_weight_range``,
                                of the record's window copies, and e = 1.0  the set in use are free in every cycle,     ``a_weight_not_gated``,
                                when the state in its sample cycle is not   every register input free, records          ``a_head_range``
                                GATING or gating is off in its copies       ``MBT_ECG_II`` apart
``ecg:ecg_weight:queue``        a record's weight is formed exactly         as ``bound``, the k-th pop at least 25      ``mbt_ecg_sva``: ``a_latency``,
                                ``MBT_ECG_LAT`` cycles after its sample     cycles after the k-th record and before     ``a_no_spurious``,
                                cycle and at no other time, the queue       the (k + 8)-th                              ``a_queue_overflow``,
                                never overflows and is never popped empty,                                              ``a_queue_underflow``;
                                and the head at each pop is the weight of                                               ``mbt_ecg_formal_sva``:
                                the record popped                                                                       ``a_queue_order``
``ecg:ecg_set:phase``           the entry registers of stage s1 hold A, R,  ``mbt_ecg_phase`` alone, every input free,  ``mbt_ecg_sva``:
                                q and the state of the sample cycle until   records ``MBT_ECG_II`` apart                ``a_phase_one_set``
                                the next record, and no other register of
                                the pipeline reads the state, A or the set
                                in use
``ecg:ecg_set:set_div``         the set in use is 0 after reset and with    ``mbt_ecg_set`` alone, start, sum, clear    ``mbt_ecg_sva``:
                                the ECG enable off, and otherwise q is the  and the ECG enable free, M and a valid tol  ``a_set_consistent``,
                                leading one of the mean and R =             held, a started mean of 1 to 255            ``a_set_together``
                                floor((2^(32+q) - 1) / mean)
``ecg:ecg_set:set_tol``         the shift-add multiplier of a running set   as ``set_div``                              none, internal to the set
                                holds mean x (tol >> j) after taking j
                                bits of tol
``ecg:ecg_set:set_thr``         the thresholds of the set in use are        as ``set_div``, the invariants of           ``mbt_ecg_sva``:
                                mean -/+ t and 2 mean -/+ t with            ``set_tol`` assumed as proved               ``a_set_consistent``
                                t = floor(mean x tol / 2^16)
``ecg:ecg_rr:refract``          an edge is detected 3 cycles after the      ``mbt_ecg_trig`` and ``mbt_ecg_rr``, pin    ``mbt_ecg_sva``: ``a_refractory``,
                                pin rises, and accepted exactly when the    and ECG enable free, 64 <= ``ECG_REFRACT``  ``a_ignored_refractory``,
                                ECG enable is on and no R wave was          < ``ECG_LOSS`` held, set in use,            ``a_edge_enabled``
                                accepted within ``ECG_REFRACT`` cycles      thresholds and switch free in every
                                before it, otherwise ignored and counted;   cycle
                                A and T follow the specification, and an
                                interval that enters the history after an
                                accepted R wave is at least
                                ``ECG_REFRACT``
``ecg:ecg_rr:suspend``          every row of the state table for            as ``refract``                              ``mbt_ecg_formal_sva``:
                                SUSPENDED: return to GATING, absorbed R                                                 ``a_susp_no_add``,
                                wave, clear by an R wave, by a loss and by                                              ``a_susp_return``,
                                T passing H2, and no change otherwise,                                                  ``a_susp_absorb``,
                                each with its event, timer T and history                                                ``a_susp_clear_r``,
                                clear, and no interval added in SUSPENDED                                               ``a_susp_loss``,
                                                                                                                        ``a_susp_passed``,
                                                                                                                        ``a_susp_stay``
==============================  ==========================================  ==========================================  ==================================

The record runs take ``POP_MIN`` = 25 from the specification, which states
that fit's record leaves at least 25 cycles after angle's. The upper bound
of the pop, before the eighth record that follows, is proved at the top by
``lat:top_latency:bound`` and ``bound_min_ecg`` (section 3.2). The set runs
hold the mean below 256 cycles, the size at which they run, and assume a
started mean of at least 1. Every interval that enters the history after an
accepted R wave is at least ``ECG_REFRACT`` (``ecg:ecg_rr:refract``), so the
mean of M intervals is at least 64. That the history's sum is the sum of
its M intervals is read from the RTL and checked in simulation, not proved.
In ``ecg:ecg_set:phase`` the .sby script checks with Yosys selections that
the state, A and the set in use reach no register of the record pipeline
but the four entry registers of stage s1, so the phase, the weight and the
gated flag of a record are functions of the values of its sample cycle. The
set runs prove that the set in use is always one set formed from one mean,
so a record never sees a mix of two sets. The phase product itself (E x R
and the shift by q) is checked against wide arithmetic by ``a_phase_one_set``
in simulation and is not proved. An induction that compared the phase with
E x R in full width did not finish within 5 minutes with bitwuzla, because
the solver has to equate the full product with the four partial products,
so it is not part of ``make formal``.

The suspend run decides each row in the harness from the timers A and T of
its own model, the thresholds of the set in use and the first cycle in
which a timer is above its limit. The event of a return to GATING carries
the mean of the set in use from the next cycle. The run compares it with
the mean of the decision cycle and leaves it unchecked in a cycle with a
set switch. A switch comes 35 cycles after the decision that added an
interval, and the next R wave at least ``ECG_REFRACT`` (64) cycles after
it, so the two do not meet, but this is not proved.

The following table gives the depth and engine of each run and the cover
tasks that show the properties reachable.

==============================  ==========  ===============================  ======================================================
Run                             Induction   Engine                           Cover task, depth, reached
==============================  ==========  ===============================  ======================================================
``ecg:ecg_weight:bound``        depth 4     smtbmc yices
``ecg:ecg_weight:queue``        depth 4     smtbmc yices                     ``queue_cover``, 130, a pop 25 cycles after its
                                                                             record and a full queue
``ecg:ecg_set:phase``           depth 2     smtbmc yices
``ecg:ecg_set:set_div``         depth 2     smtbmc bitwuzla, no increments   ``set_cover``, 40, a set switched in
``ecg:ecg_set:set_tol``         depth 2     smtbmc bitwuzla, no increments
``ecg:ecg_set:set_thr``         depth 2     smtbmc bitwuzla, no increments
``ecg:ecg_rr:refract``          depth 2     smtbmc yices
``ecg:ecg_rr:suspend``          depth 2     smtbmc yices                     ``suspend_cover``, 80, each row of SUSPENDED
==============================  ==========  ===============================  ======================================================

A copy of the unit with one rule changed fails the run named. A weight of
F for an ungated record and a margin one above 1.0 - F fail ``bound``. A
queue of seven entries and a weight formed one cycle early fail ``queue``.
Stage s2 or the shift of stage s5 reading the set in use directly, and s1
taking R with the ECG enable inverted, fail ``phase``. An edge taken at A
equal to ``ECG_REFRACT`` fails ``refract``. A second window from L2 + 1, a
clear in place of an absorbed R wave, reason 0 for T passing H2 and a
crossing taken in every cycle above H2 fail ``suspend``. A quotient step
that shifts in 0, a switch one step early and q taken from the next mean
fail ``set_div``, and L2 formed from the mean in place of twice the mean and
t taken one bit too low fail ``set_thr``.

The 13 ECG runs of ``make formal`` take about 15 minutes of CPU time
together, most of it in ``set_tol`` (3 minutes), ``queue_cover`` (3
minutes) and ``lat:top_latency:bound_min_ecg`` with its cover task (7
minutes).

5 Requirements without a test
=============================

The following items have no test in simulation:

* the 333 MHz clock, which ``make synth`` and ``make pnr`` check,
* the rule that every output is driven from a register, which is a design
  rule and is not measured,
* a frame sequence number wrapping at 2^16 at the top level, which would
  need 65,536 views (``ing_wrap`` checks the wrap in ingest only),
* the event FIFO of the link (10.10.5) found full, which needs more than one
  readback word per cycle on average.

6 Coverage
==========

6.1 Measurement
---------------

``make test`` builds every unit and top-level simulator with Verilator's
line coverage and its cover properties (``--coverage-line``,
``--coverage-user``), and each test writes its coverage data.
``make coverage`` starts ``make test`` only when no test summary is present.
It merges the data of every test of that run that passed with
``verilator_coverage`` and reports the figures per unit and in total. A
source line of ``rtl/`` counts when a Verilator line or branch point spans
it and is covered when one of those points was hit. A branch is one arm of
an if, else-if chain, case or conditional operator. Points of one source
location are summed over every instance and testbench. The target fails when
the line or the branch figure of the total is below 90 %, when a test that
passed left no data or unreadable data, when an exclusion matches nothing,
or when a cover point of section 6.3 was not seen or has no cover property.
A failed test is listed and its data is not counted.

6.2 Exclusions
--------------

Exclusions are listed in ``dv/coverage/exclusions.txt``, one per line with
the file, the lines and the reason. Only generated constant tables may be
excluded. None is excluded at present, because the tests read every entry of
every table and only the default arms of the table case statements, which no
index can reach, stay uncovered.

6.3 Cover points
----------------

The following tables list the events that must be seen in simulation. Each
is counted by the cover property named in the second column, as
``<checker module>.<label>``.

Ingest, log and reduce:

========  ======================================  ==================================================
Point     Cover property                          Event
========  ======================================  ==================================================
CP-ING-1  ``mbt_ing_sva.c_crc_fail``              CRC failure event
CP-ING-2  ``mbt_ing_sva.c_frame_err``             framing error event
CP-ING-3  ``mbt_ing_sva.c_runt``                  runt event
CP-ING-4  ``mbt_ing_sva.c_disabled_view``         candidate still in progress after a disable
CP-ING-5  ``mbt_ing_sva.c_close_after_record``    CLOSE token 20 cycles after the previous record
CP-ING-6  ``mbt_ing_sva.c_close_after_close``     CLOSE token 21 cycles after the previous CLOSE
                                                  token
CP-LOG-1  ``mbt_log_sva.c_i0_then_sample``        SAMPLE right after its I0 uses the new L0
CP-LOG-2  ``mbt_log_sva.c_saturated``             line integral saturated at 65,535
CP-LOG-3  ``mbt_log_sva.c_clamped``               sample brighter than I0 clamped to 0
CP-RED-1  ``mbt_red_sva.c_window_full``           full 9-channel window
CP-RED-2  ``mbt_red_sva.c_close_then_i0``         I0 in the cycle after a CLOSE
CP-RED-3  ``mbt_red_sva.c_metric_max``            largest metric
========  ======================================  ==================================================

Angle, fit and modulation:

========  ===========================================  ==================================================
Point     Cover property                               Event
========  ===========================================  ==================================================
CP-ANG-1  ``mbt_ang_sva.c_rot_start``                  rotation start
CP-ANG-2  ``mbt_ang_sva.c_lookahead_wrap``             predicted angle crossing 360 degrees
CP-ANG-3  ``mbt_ang_sva.c_bad_view_predicted``         bad view with predicted angle and view number
CP-ANG-4  ``mbt_ang_sva.c_commit_attached``            commit attached to a rotation start
CP-FIT-1  ``mbt_fit_sva.c_ref_only``                   prediction from the reference alone
CP-FIT-2  ``mbt_fit_sva.c_fit_only``                   prediction from the fit alone
CP-FIT-3  ``mbt_fit_sva.c_opposite_only``              prediction from the opposite view alone
CP-FIT-4  ``mbt_fit_sva.c_blend``                      blend of fit and opposite view
CP-FIT-5  ``mbt_fit_sva.c_bad_view``                   bad view predicted from earlier views
CP-FIT-6  ``mbt_fit_sums_cov.c_bad_opposite_at_wrap``  CRC-bad entry at the ring wrap read as opposite
                                                       view
CP-OPP-1  ``mbt_fit_opp_cov.c_corr_applied``           opposite view corrected, every value valid
CP-OPP-2  ``mbt_fit_opp_cov.c_corr_bad_present``       correction refused, present record CRC-bad
CP-OPP-3  ``mbt_fit_opp_cov.c_corr_bad_leaving``       correction refused, entry k - W invalid
CP-OPP-4  ``mbt_fit_opp_cov.c_corr_bad_recent``        correction refused, entry k - d invalid
CP-OPP-5  ``mbt_fit_opp_cov.c_corr_bad_older``         correction refused, entry k - d - W invalid
CP-OPP-6  ``mbt_fit_opp_cov.c_corr_bad_at_wrap``       invalid correction entry at ring address 0 or
                                                       D - 1
CP-OPP-7  ``mbt_fit_opp_cov.c_corr_unwritten``         correction refused, entry k - d - W not written
                                                       since the load
CP-MOD-1  ``mbt_mod_sva.c_saturated``                  setpoint request saturated at 0xFFFF
CP-MOD-2  ``mbt_mod_sva.c_window_inside``              target angle inside the organ sector
CP-MOD-3  ``mbt_mod_sva.c_ecg_reduced``                record with an ECG weight below 1.0
========  ===========================================  ==================================================

Limiter and checker:

=========  =====================================  ==================================================
Point      Cover property                         Event
=========  =====================================  ==================================================
CP-LIM-1   ``mbt_lim_cov.c_max_binds``            max of the active kV binds
CP-LIM-2   ``mbt_lim_cov.c_power_binds``          power cap binds below max
CP-LIM-3   ``mbt_lim_cov.c_heat_binds``           heat cap binds
CP-LIM-4   ``mbt_lim_cov.c_budget_binds``         budget cap binds
CP-LIM-5   ``mbt_lim_cov.c_commit_budget_binds``  budget binds on the commit record of a rotation
                                                  start
CP-LIM-6   ``mbt_lim_cov.c_slew_up_binds``        upward slew binds
CP-LIM-7   ``mbt_lim_cov.c_slew_down_binds``      downward slew binds
CP-LIM-8   ``mbt_lim_cov.c_min_floor``            request below min raised to min
CP-LIM-9   ``mbt_lim_cov.c_cap_cut``              cap cut below the downward slew
CP-CHK-1   ``mbt_chk_sva.c_cause_cap``            safe state by a command above a cap
CP-CHK-2   ``mbt_chk_sva.c_cause_watchdog``       safe state by the view watchdog
CP-CHK-3   ``mbt_chk_sva.c_cause_backward``       safe state by a backward angle
CP-CHK-4   ``mbt_chk_sva.c_cause_readback``       safe state by the readback monitor
CP-CHK-5   ``mbt_chk_sva.c_cause_ack``            safe state by an ack missing after the resend
CP-CHK-6   ``mbt_chk_sva.c_cause_overflow``       safe state by a queue or table overflow
CP-CHK-7   ``mbt_chk_sva.c_clear_with_cause``     software clear in the cycle of a new cause
CP-CHK-8   ``mbt_chk_sva.c_cap_fail``             record failing a recomputed cap
CP-CHK-9   ``mbt_chk_sva.c_safe_reduced``         safe setpoint below the fallback
CP-CHK-10  ``mbt_chk_sva.c_cap_cut_passed``       flagged cap cut accepted outside safe state
=========  =====================================  ==================================================

Link:

=========  ===============================================  ==================================================
Point      Cover property                                   Event
=========  ===============================================  ==================================================
CP-GLK-1   ``mbt_glk_sva.c_flag_pred_only``                 frame with ``PRED_ONLY``
CP-GLK-2   ``mbt_glk_sva.c_flag_ref_only``                  frame with ``REF_ONLY``
CP-GLK-3   ``mbt_glk_sva.c_flag_safe``                      frame with ``SAFE``
CP-GLK-4   ``mbt_glk_sva.c_flag_cap_cut``                   frame with ``CAP_CUT``
CP-GLK-5   ``mbt_glk_sva.c_flag_safe_reduced``              frame with ``SAFE_REDUCED``
CP-GLK-6   ``mbt_glk_sva.c_flag_resend``                    frame with ``RESEND``
CP-GLK-7   ``mbt_glk_sva.c_flag_crc_bad``                   frame with ``CRC_BAD``
CP-GLK-8   ``mbt_glk_sva.c_flag_frame_err``                 frame with ``FRAME_ERR``
CP-GLK-9   ``mbt_glk_sva.c_flag_rot_start``                 frame with ``ROT_START``
CP-GLK-10  ``mbt_glk_sva.c_flag_commit``                    frame with ``COMMIT``
CP-GLK-11  ``mbt_glk_sva.c_flag_opp_used``                  frame with ``OPP_USED``
CP-GLK-12  ``mbt_glk_sva.c_flag_fit_used``                  frame with ``FIT_USED``
CP-GLK-13  ``mbt_glk_sva.c_queue_drop``                     record dropped on a full queue
CP-GLK-14  ``mbt_glk_sva.c_safe_entry_mid_frame``           safe-state entry while a frame is on the link
CP-GLK-15  ``mbt_glk_sva.c_stall``                          command byte held by a low ready
CP-GLK-16  ``mbt_glk_acktab_cov.c_ack_at_deadline``         first ack in the exact deadline cycle
CP-GLK-17  ``mbt_glk_acktab_cov.c_ack_after_deadline``      first ack one cycle after the deadline
CP-GLK-18  ``mbt_glk_acktab_cov.c_ack_cancels_resend``      ack while the resend is pending
CP-GLK-19  ``mbt_glk_acktab_cov.c_ack_at_resend_start``     ack in the cycle its resend would start, which
                                                            cancels the start
CP-GLK-20  ``mbt_glk_acktab_cov.c_ack_at_resend_deadline``  resend ack in its exact deadline cycle, on time
CP-GLK-21  ``mbt_glk_acktab_cov.c_ack_at_resend_expiry``    resend ack one cycle after its deadline, lost
CP-GLK-22  ``mbt_glk_acktab_cov.c_given_up``                resend deadline expired without ack
CP-GLK-23  ``mbt_glk_acktab_cov.c_table_overflow``          ack table overflow
CP-GLK-24  ``mbt_glk_acktab_cov.c_ack_late``                ack after the frame was given up
CP-GLK-25  ``mbt_glk_acktab_cov.c_ack_unknown``             ack that matches no entry
CP-GLK-26  ``mbt_cmd_slew_sva.c_cmd_step_follows``          new frame compared with the new frame before it
CP-GLK-27  ``mbt_cmd_slew_sva.c_cmd_epoch_first``           first new frame after a history clear
CP-GLK-28  ``mbt_cmd_slew_sva.c_cmd_safe_start``            frame started in safe state
CP-GLK-29  ``mbt_cmd_slew_sva.c_cmd_step_gap``              new frame compared with the new frame before it
                                                            across records dropped on queue overflow
=========  ===============================================  ==================================================

Registers:

=========  =======================================  ==================================================
Point      Cover property                           Event
=========  =======================================  ==================================================
CP-REG-1   ``mbt_reg_sva.c_access_after_reset``     APB access in the first cycle after reset
CP-REG-2   ``mbt_reg_sva.c_first_enable``           first enable with the heat load
CP-REG-3   ``mbt_reg_sva.c_enable_clears_history``  later enable that clears the history
CP-REG-4   ``mbt_reg_sva.c_commit_done``            commit completed at the link
CP-REG-5   ``mbt_reg_sva.c_disable_at_attach``      disable in the cycle of the attach
CP-REG-6   ``mbt_reg_sva.c_event_overflow``         event dropped on a full FIFO
CP-REG-7   ``mbt_reg_valid_cov.c_min_max``          refusal ``MBT_REF_MIN_MAX``
CP-REG-8   ``mbt_reg_valid_cov.c_min_power``        refusal ``MBT_REF_MIN_POWER``
CP-REG-9   ``mbt_reg_valid_cov.c_min_heat``         refusal ``MBT_REF_MIN_HEAT``
CP-REG-10  ``mbt_reg_valid_cov.c_min_budget``       refusal ``MBT_REF_MIN_BUDGET``
CP-REG-11  ``mbt_reg_valid_cov.c_fb_range``         refusal ``MBT_REF_FB_RANGE``
CP-REG-12  ``mbt_reg_valid_cov.c_fb_power``         refusal ``MBT_REF_FB_POWER``
CP-REG-13  ``mbt_reg_valid_cov.c_fb_heat``          refusal ``MBT_REF_FB_HEAT``
CP-REG-14  ``mbt_reg_valid_cov.c_fb_budget``        refusal ``MBT_REF_FB_BUDGET``
CP-REG-15  ``mbt_reg_valid_cov.c_budget_lowered``   refusal ``MBT_REF_BUDGET_LOWERED``
CP-REG-16  ``mbt_reg_valid_cov.c_static_range``     refusal ``MBT_REF_STATIC_RANGE``
CP-REG-17  ``mbt_reg_valid_cov.c_heat_below``       refusal ``MBT_REF_HEAT_BELOW``
CP-REG-18  ``mbt_reg_valid_cov.c_not_drained``      refusal ``MBT_REF_NOT_DRAINED``
CP-REG-19  ``mbt_reg_apb_cov.c_unmapped``           APB refusal code 0, unmapped
CP-REG-20  ``mbt_reg_apb_cov.c_read_only``          APB refusal code 1, read-only
CP-REG-21  ``mbt_reg_apb_cov.c_strobe``             APB refusal code 2, strobe
CP-REG-22  ``mbt_reg_apb_cov.c_static_locked``      APB refusal code 3, static locked
CP-REG-23  ``mbt_reg_apb_cov.c_shadow_locked``      APB refusal code 4, shadow locked
CP-REG-24  ``mbt_reg_apb_cov.c_command``            APB refusal code 5, command
CP-REG-25  ``mbt_reg_stats_sva.c_rot_close``        rotation closed by a ``ROT_START`` record
CP-REG-26  ``mbt_reg_stats_sva.c_partial_close``    partial close after the disable drain
CP-REG-28  ``mbt_reg_stats_sva.c_count_saturated``  record counted on a ``VIEWS`` counter at 0xFFFF
CP-REG-29  ``mbt_reg_stats_sva.c_read_at_close``    statistics read decided in the cycle of a close
CP-REG-30  ``mbt_reg_sva.c_chk_second_move``        checker event moved beside another unit's
CP-REG-31  ``mbt_reg_sva.c_ing_drop``                ingest event dropped by its full unit queue
CP-REG-32  ``mbt_reg_sva.c_glk_drop``                link event dropped by its full unit queue
CP-REG-33  ``mbt_reg_apb_cov.c_ecg_locked``         APB refusal code 6, ECG locked
CP-REG-34  ``mbt_reg_apb_cov.c_ecg_invalid``        APB refusal code 7, ECG enable refused
CP-REG-35  ``mbt_reg_valid_cov.c_ecg_floor``        refusal ``MBT_REF_ECG_FLOOR`` (bit 13)
CP-REG-36  ``mbt_reg_valid_cov.c_ecg_window``       refusal ``MBT_REF_ECG_WINDOW`` (bit 14)
CP-REG-37  ``mbt_reg_valid_cov.c_ecg_ramp``         refusal ``MBT_REF_ECG_RAMP`` (bit 15)
=========  =======================================  ==================================================

CP-REG-27 (an enable that clears a live set holding records) is withdrawn.
Since the drain rule of design review row R-10 an enable passes only after
the drain, and the partial close at the drain has already taken every
record out of the live set, so the state cannot occur. The bound assertion
``a_enable_live_empty`` checks that it does not.

Statistics, seen at the ports by the testbench:

==========  ==============================================  ==================================================
Point       Cover property                                  Event
==========  ==============================================  ==================================================
CP-STAT-1   ``tb_stats_monitor.c_stat_read_after_reset``    statistics read in the first cycle after reset
CP-STAT-2   ``tb_stats_monitor.c_stat_read_at_close``       statistics read decided in the cycle of a close
CP-STAT-3   ``tb_stats_monitor.c_stat_read_after_close``    statistics read decided in the cycle after a close
CP-STAT-4   ``tb_stats_monitor.c_stat_straddle``            a close between the two ``STAT_ROTATIONS`` reads
                                                            of a read sequence
CP-STAT-5   ``tb_stats_monitor.c_stat_resend_after_close``  resend of the last frame of a closed rotation
CP-STAT-6   ``tb_stats_monitor.c_stat_partial_read``        snapshot of a partial rotation read
==========  ==============================================  ==================================================

``MBT_REF_HEAT_LOWERED`` is never set and has no cover point.

ECG gating, seen inside the unit:

=========  ===========================================  ==================================================
Point      Cover property                               Event
=========  ===========================================  ==================================================
CP-ECG-1   ``mbt_ecg_rr_cov.c_acquire_to_gating``       set switch in ACQUIRE, GATING entered
CP-ECG-2   ``mbt_ecg_rr_cov.c_gating_early``            R wave in GATING with T below L1, SUSPENDED
CP-ECG-3   ``mbt_ecg_rr_cov.c_gating_late_r_wave``      R wave in GATING with T above H1, SUSPENDED
CP-ECG-4   ``mbt_ecg_rr_cov.c_gating_late_crossing``    T passing H1 in GATING without an R wave,
                                                        SUSPENDED
CP-ECG-5   ``mbt_ecg_rr_cov.c_return_one``              R wave in SUSPENDED within (1 ± tol) of the mean,
                                                        GATING
CP-ECG-6   ``mbt_ecg_rr_cov.c_return_two``              R wave in SUSPENDED within (2 ± tol) of the mean,
                                                        GATING
CP-ECG-7   ``mbt_ecg_rr_cov.c_absorbed``                R wave in SUSPENDED with T below L1, absorbed
CP-ECG-8   ``mbt_ecg_rr_cov.c_clear_r_wave``            R wave in SUSPENDED outside both ranges, history
                                                        cleared
CP-ECG-9   ``mbt_ecg_rr_cov.c_clear_passed_h2``         T passing H2 in SUSPENDED, history cleared
CP-ECG-10  ``mbt_ecg_rr_cov.c_loss_acquire``            loss in ACQUIRE
CP-ECG-11  ``mbt_ecg_rr_cov.c_loss_gating``             loss in GATING
CP-ECG-12  ``mbt_ecg_rr_cov.c_loss_suspended``          loss in SUSPENDED
CP-ECG-13  ``mbt_ecg_rr_cov.c_loss_passed_h2``          loss and T passing H2 in the same cycle
CP-ECG-14  ``mbt_ecg_rr_cov.c_edge_ignored``            edge in the refractory time ignored
CP-ECG-15  ``mbt_ecg_rr_cov.c_premature_pause``         premature beat with its pause, GATING again by
                                                        (2 ± tol) after the early R wave
CP-ECG-16  ``mbt_ecg_rr_cov.c_interpolated``            interpolated beat, GATING again by (1 ± tol)
                                                        after the early R wave
CP-ECG-17  ``mbt_ecg_rr_cov.c_glitch``                  glitch past the refractory time, GATING again by
                                                        (1 ± tol) after the early R wave
CP-ECG-18  ``mbt_ecg_rr_cov.c_missed_beat``             missed R wave, GATING again by (2 ± tol) after T
                                                        passed H1
CP-ECG-19  ``mbt_ecg_rr_cov.c_rate_change``             history cleared by an R wave or by H2, GATING
                                                        again with another mean
CP-ECG-20  ``mbt_ecg_phase_cov.c_wrap_inside``          gated record inside a window whose start is above
                                                        its end
CP-ECG-21  ``mbt_ecg_phase_cov.c_ramp_rise``            gated record on the ramp before the start, weight
                                                        between the floor and 1.0
CP-ECG-22  ``mbt_ecg_phase_cov.c_ramp_fall``            gated record on the ramp after the end, weight
                                                        between the floor and 1.0
CP-ECG-23  ``mbt_ecg_phase_cov.c_ramp_zero``            gated record outside a window with a ramp of 0,
                                                        floor below 1.0
CP-ECG-24  ``mbt_ecg_phase_cov.c_clamp``                gated record outside the window with a floor
                                                        above 1.0, clamped to 1.0
CP-ECG-25  ``mbt_ecg_sva.c_queue_full``                 weight queue holding eight weights
=========  ===========================================  ==================================================

The state points are counted in the decision cycle from the threshold tests
of the unit, so a transition is seen by the condition of its row in the
state table, not by the state that follows. An early R wave in GATING is
counted as a glitch when it comes less than twice ``ECG_REFRACT`` after the
R wave before it, and as an interpolated beat otherwise. CP-ECG-15 to
CP-ECG-18 are counted at the R wave that ends SUSPENDED, and only when no
other R wave came between. The weight points are counted in stage s8 of the
record. Every ECG point is reached by the unit tests (``dv/unit/ecg``).
CP-ECG-3 and CP-ECG-13 are reached by ``ecg_states`` alone, CP-ECG-24 by
``ecg_weight`` alone and CP-ECG-25 by ``ecg_queue`` alone, and every other
point by two tests or more. The points exist in the default build only.

6.4 ECG gating unit
-------------------

The ECG gating unit was measured on its own. The data files of a chosen set
of passed tests were merged with ``verilator_coverage --write``, and
``coverage_report.py`` was run on the merged file with a summary that lists
only those tests and a copy of the plan that holds only CP-ECG-1 to
CP-ECG-25 and CP-REG-33 to CP-REG-37. The following table gives the
figures of ``rtl/ecg``.

=======================================  ===================  ===================
Tests                                    Lines                Branches
=======================================  ===================  ===================
23 ``ecg_*`` unit tests and the four     395 of 399 (99.0 %)  142 of 146 (97.3 %)
``reg_ecg_*`` tests
18 ``top_ecg_*`` tests, both builds      393 of 399 (98.5 %)  140 of 146 (95.9 %)
all 45                                   395 of 399 (99.0 %)  142 of 146 (97.3 %)
=======================================  ===================  ===================

The unit tests reach all 30 points of the copy of the plan. The top-level
tests alone miss nine of them (CP-ECG-3, 7, 10, 12, 13, 17 and 23 to 25).
The lines and branches left open are the default arms of the two state
case statements of ``mbt_ecg_rr.v``, which no state code reaches, and the
saturation of the timers A and T at 2^32 − 1, which takes more than
4 · 10^9 cycles. None is excluded, because only generated tables may be.
The figures of the whole suite come from ``make coverage``, which was not
run for this measurement.
