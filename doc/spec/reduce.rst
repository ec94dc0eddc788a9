.. ===========================================================================
.. reduce.rst : reduce unit, row-group sums, boxcar maximum and metric
.. ===========================================================================

10.3 Reduce
-----------

Reduce (``mbt_red``) condenses the line integrals of a view into its metric.
Per row group it accumulates the sum of the line integrals and finds the
largest 9-channel boxcar over windows that lie wholly inside the row group.
At the end of the view it emits one metric, which is the largest boxcar mean
of all row groups in an axial scan and the boxcar mean of the leading row
group in a helical scan.

The unit works on the beats of ``mbt_log_smp_*`` as they come, one per cycle
at most, and needs no gap between views. It has no enable input and emits
exactly one metric for every CLOSE beat, ``MBT_RED_LAT`` cycles after it.

10.3.1 Ports
~~~~~~~~~~~~

The following table lists the ports of ``mbt_red`` beyond ``clk`` and
``rst_n``. Every output is driven from a register.

===========================  ====  =====  ==========================================
Port                         Dir   Width  Description
===========================  ====  =====  ==========================================
``mbt_reg_cfg_nch``          in    11     channels per row group, static
``mbt_reg_cfg_nrg``          in    4      row groups, static
``mbt_reg_cfg_helical``      in    1      helical scan, static
``mbt_reg_cfg_lead_last``    in    1      row group NRG-1 leads, static
``mbt_log_smp_valid``        in    1      input beat
``mbt_log_smp_kind``         in    2      ``MBT_KIND_I0``, ``SAMPLE`` or ``CLOSE``
``mbt_log_smp_p``            in    16     line integral, Q4.12
``mbt_log_smp_ch``           in    10     channel, not used
``mbt_log_smp_rg``           in    3      row group
``mbt_red_valid``            out   1      metric valid, one-cycle pulse
``mbt_red_metric``           out   16     metric, Q4.12
===========================  ====  =====  ==========================================

Row-group boundaries are taken from the row group of each beat, so the
channel number and NCH are not used by the logic. The bound checker uses them
to check that ingest keeps every sample inside the configured geometry.

10.3.2 View state
~~~~~~~~~~~~~~~~~

The unit holds the following state for the current view. Reset and every I0
beat set it to the values in the last column. A CLOSE beat does not change
it, and a beat of kind 3 or a cycle without a beat is ignored.

=============  ======  ========================================  ==========
State          Width   Content                                   Cleared to
=============  ======  ========================================  ==========
run            4       length of the present run, 0 to 9         0
prev_rg        3       row group of the last SAMPLE beat         0
window         9 x 16  the last nine p values of the run         zero
S              20      sum of the last min(run, 9) p values      0
maxsum[g]      20      largest full window sum of row group g    0
rgsum[g]       29      sum of every p of row group g             0
=============  ======  ========================================  ==========

10.3.3 Samples
~~~~~~~~~~~~~~

A SAMPLE beat with row group g and line integral p updates the state in this
order:

#. When run is 0 or g differs from prev_rg, a new run starts: run = 1 and
   S = p. Otherwise S = S + p - (oldest p of the window, if run was 9) and
   run = min(run + 1, 9). The window shifts p in. prev_rg = g.
#. rgsum[g] = rgsum[g] + p, modulo 2^29. A view holds at most 8,192 samples,
   so the sum never wraps in a view of the right length.
#. When run is now 9, the window is full and wholly inside row group g, and
   maxsum[g] = max(maxsum[g], S).

A run is a sequence of consecutive SAMPLE beats of one row group, with no I0
among them. In a view of the right length every row group is one run of NCH
samples, and it has NCH - 8 windows, at least 8 because NCH is at least 16.

10.3.4 Metric
~~~~~~~~~~~~~

A CLOSE beat forms the metric from the maxima of the view so far:

* axial (``mbt_reg_cfg_helical`` = 0): Smax = the largest maxsum[g] of the
  eight row groups,
* helical, ``mbt_reg_cfg_lead_last`` = 0: Smax = maxsum[0],
* helical, ``mbt_reg_cfg_lead_last`` = 1: Smax = maxsum[g] with g the low
  three bits of NRG - 1.

The metric is the boxcar mean of that sum, multiplied by a constant
reciprocal of 9 instead of divided:

  metric = floor((Smax + 4) * 932068 / 2^23).

The constant 932,068 is ceil(2^23 / 9). For every Smax up to 9 * 65,535
this equals round(Smax / 9), which is floor((Smax + 4) / 9), exactly. The
mean is a nondecreasing function of the sum, so the metric is also the
largest boxcar mean of the row groups considered. It always fits 16 bits.

Row groups that received no full window hold maxsum = 0. They do not raise the
axial maximum, and a helical lead row group without a window gives metric 0.

10.3.5 Row-group sums
~~~~~~~~~~~~~~~~~~~~~

The row-group sums rgsum[g] are kept for the per-rotation statistics and do
not leave the unit. After a CLOSE they hold the sums of the closed view until
the next I0 clears them.

10.3.6 Bad views, runts and reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A view with a bad CRC is reduced like any other. Its metric goes with its
flagged record, and the later units ignore it. A view of the wrong length
still gets one metric at its CLOSE, computed by the rules above from the
samples that arrived. A short view whose runs are all shorter than 9 samples
therefore gets the metric 0. A runt sends no CLOSE and gets no metric, and its
state is cleared by the next I0. A CLOSE that is not preceded by an I0 since
reset uses the state cleared by reset and gives 0. Two CLOSE beats without an
I0 between them give two metrics from the same state.

Reset clears the view state, empties the pipeline and drops any metric still
in flight. A beat presented in the first cycle after reset is processed
normally. The unit does not see enable, disable or the history clear, and it
raises no events.

10.3.7 Configuration
~~~~~~~~~~~~~~~~~~~~

NRG, ``mbt_reg_cfg_helical`` and ``mbt_reg_cfg_lead_last`` are read directly
in cycle c + 2 for a CLOSE beat presented in cycle c. They are static registers,
which change only while the block is disabled and drained.

10.3.8 Pipeline and latency
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A CLOSE beat presented on ``mbt_log_smp_*`` in cycle c gives
``mbt_red_valid`` high for the single cycle c + ``MBT_RED_LAT``, with the
metric on ``mbt_red_metric`` in that cycle. The metric output holds its value
until the next metric. The initiation interval is one beat per cycle, and a
CLOSE may be followed by an I0 in the next cycle. In a view of the right
length the CLOSE follows the last SAMPLE in the next cycle, so the metric is
ready ``MBT_RED_LAT`` + 1 = 7 cycles after the last line integral reaches the
unit. The following table lists the stages.

=======  ==================================================================
Stage    Work
=======  ==================================================================
s1       input registered
s2       run, window and S updated
s3       maxsum and rgsum updated, on CLOSE the first level of the maximum
s4       maximum of the row groups, or the lead row group
s5       partial products of (Smax + 4) * 932068
s6       sum of the partial products, metric and valid registered
=======  ==================================================================

The following table lists the constants of the unit, defined in
``mbt_red_defs.vh``.

=======================  =======  ===========================================
Constant                 Value    Meaning
=======================  =======  ===========================================
``MBT_RED_LAT``          6        CLOSE beat to metric
``MBT_RED_WIN``          9        boxcar length in channels
``MBT_RED_RECIP``        932068   ceil(2^23 / 9)
``MBT_RED_RECIP_SHIFT``  23       shift after the reciprocal multiply
=======================  =======  ===========================================
