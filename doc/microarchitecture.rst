==========================================
Maybole-ATCM microarchitecture
==========================================

.. ===========================================================================
.. microarchitecture.rst : unit partition and internal interfaces
.. ===========================================================================

1 Structure
===========

The block runs on one clock. The external reset is released through
``mbt_rst_sync`` and every unit receives the synchronized ``rst_n``. Control
registers are reset asynchronously. RAM contents and data held in FIFOs are
not reset. The one asynchronous input, ``mbt_ecg_trigger``, enters the ECG
gating unit through the two-flop synchronizer wrapper ``mbt_sync``.

The sample path (``mbt_ing``, ``mbt_log``, ``mbt_red``) carries one sample per
cycle. The view path carries one view record per accepted view. Records leave
ingest with the last beat of the packet. Angle (``mbt_ang``) and the z
reference (``mbt_zrf``) work on that record while log and reduce still process
the samples, and ``mbt_view_join`` pairs each record with its metric. Fit,
modulation, limiter, checker and link then follow in series.

The ECG gating unit (``mbt_ecg``, present with ``ECG_ON``) sits beside the
view path. It samples angle's output record, forms the cardiac phase and the
ECG weight of the target view, and pushes the weight into a queue of
``MBT_ECG_QUEUE_DEPTH`` entries. The weight is not a field of the record. It
joins the record at the input of modulation, where fit's output valid pops
the queue and modulation samples its head in the same cycle. Records leave
angle and fit in the same order, so the head always belongs to the record
that fit emits. Without the unit the weight is the constant 0x8000 (1.0).

The following table lists the units, the latency that each may use from the
budget of the last sample beat to the first byte of the frame, and the fixed
latency of the design. Each unit's section of the specification defines the
point its latency is counted from. The last column names the ``make formal``
run that proves the design figure.

=============  ==================  ======  =================================  ===========================
Unit           Module              Budget  Design                             Proof
=============  ==================  ======  =================================  ===========================
ingest         ``mbt_ing``         8       6, sample beat to log input when   ``lat:ing_latency:stream``
                                           the next beat follows, 1 from
                                           TLAST to the record
log            ``mbt_log``         16      12                                 ``lat:unit_latency:log``
reduce         ``mbt_red``         16      6 after CLOSE                      ``lat:unit_latency:red``
angle          ``mbt_ang``         --      10, parallel to log and reduce     ``lat:unit_latency:ang``
ECG gating     ``mbt_ecg``         --      8 from angle's record to the       none
                                           weight queue, parallel to z
                                           reference, join and fit
z reference    ``mbt_zrf``         --      17, parallel to log and reduce,    ``lat:unit_latency:zrf``,
                                           1 without the z reference          ``lat:unit_latency:zrf_min``
join           ``mbt_view_join``   --      2 after the later of record and    ``lat:join_latency:pair``
                                           metric
fit            ``mbt_fit``         56      25                                 ``lat:unit_latency:fit``
modulation     ``mbt_mod``         24      17                                 ``lat:unit_latency:mod``
limiter        ``mbt_lim``         12      8                                  ``lat:unit_latency:lim``
checker        ``mbt_chk``         12      6                                  ``lat:unit_latency:chk``
link           ``mbt_glk``         8       2 with the link idle               ``glk:glk_frames:latency``
frame on link  ``mbt_glk``         16      15 more while a frame is on the    ``glk:glk_frames:latency``
                                           link, 17 in all from the record
margin                             24
total                              192
=============  ==================  ======  =================================  ===========================

Each proof is an unbounded k-induction at 16 channels, an 8-view window and
16 views per rotation where the unit has those sizes. It shows that the
unit's output valid equals its input valid delayed by the design figure in
every cycle, from any input sequence, so no record is early, late, doubled
or lost. For the view-path units it also shows that the record leaving
carries the sequence number of the record that arrived that many cycles
earlier. Log, z reference, fit and modulation are proved once more with
their build option left out (tasks ``log_min``, ``zrf_min``, ``fit_min``
and ``mod_min``), which gives the same figures except for the z reference.
Stored values and operands are left free in these proofs, and only
the valid pipelines decide the result. The link proof holds the command
ready high, spaces records by 20 cycles and leaves acks, resends and the
safe state free.

From the last sample beat of a view in cycle t, with its trailer in cycle
t+1, the two halves of the view reach the join as follows. The record leaves
ingest in t+2, angle in t+12 and the z reference in t+29. The last corrected
sample reaches log in t+6, CLOSE in t+7, and the metric leaves reduce in
t+25. The record is therefore the later half, and the join emits the view in
t+31. Fit, modulation, limiter and checker add 56 cycles, so the record
reaches the link in t+87 and its first byte is offered by t+104 at the
latest (t+89 with the link idle). The run ``lat:top_latency:bound`` proves
the figure of 104 cycles on ``mbt_top``, with every unit replaced by a model
of its proved latency, and ``bound_min`` proves 101 cycles for the minimum
build, against the bound of 192. The top-level tests measure the largest
latency seen over every test (``make test``, test ``top_latency``).

The ECG weight adds nothing to this figure. The record of view k leaves
angle in t+12, its weight enters the queue ``MBT_ECG_LAT`` (8) cycles later
in t+20, and fit pops it in t+56, so the weight waits 36 cycles for its
record. The top proof replaces ``mbt_ecg`` by a model of its weight queue
and proves that the weight is queued before fit pops it, in both builds
and in the minimum build with ``ECG_ON`` at 1 (``bound_min_ecg``), and
``ecg:ecg_weight:queue`` proves the 8 cycles of the unit.

Angle runs on the record that ingest emits with the last beat, not on the
header words as they arrive. The CRC verdict that decides whether the header
can be trusted is known only then. Angle and z reference take 27 cycles,
within the 32 cycles that the budget gives log and reduce, although with the
design figures the record arrives at the join 4 cycles after the metric.

2 Conventions
=============

Each module sits in its own file under ``rtl/<unit>/``. Modules used by more
than one unit sit in ``rtl/common/``: the RAM wrapper, the reset
synchronizer, the trigger synchronizer, the FIFO, the record join, the CRC-32 step, and the multiply of
a view count and of the lookahead by a step modulo 2^32 (``mbt_step_mul``),
of which angle and z reference each have their own instance. Limiter and
checker share no arithmetic module, because the checker must recompute the
caps by arithmetic of its own.

A module whose ports need the shared widths uses a non-ANSI header, with
``mbt_defs.vh`` included before the port declarations, because Verilog-2005
has no package scope. Port names match the nets of ``mbt_top`` so that every
instance connects by name without renaming.

Signals carry the unit prefix (``mbt_fit_``) and a stage suffix (``_s1``,
``_s2``) where they belong to a pipeline stage. Every valid is a one-cycle
pulse. No interface between units has backpressure, except the command link.

No unit output depends on a data input of the same unit in the same cycle,
because the units are laid out one by one with port budgets that leave no
time for a path through a unit (Maybole-ATCM implementation, section 3).
The synchronized reset is the one exception. It leaves ``mbt_ing`` and
``mbt_glk`` as ``mbt_das_tready`` and ``mbt_rb_tready`` and has a budget of
its own. Where a decision needs signals of two units in one cycle, each
unit sends what follows from its own registers and the register unit forms
the AND. The following table lists these strobes.

=========================  =================================================  =============================
Strobe in ``mbt_reg``      AND of                                             Used for
=========================  =================================================  =============================
``mbt_reg_commit_attach``  ``mbt_ang_commit_slot``, ``mbt_reg_commit_armed``  commit state, ``CANCEL`` rule
``mbt_reg_frame_new``      ``mbt_glk_frame_new_offer``, ``mbt_cmd_tready``    ``STAT_FRAMES.FRAMES_NEW``
``mbt_reg_frame_resend``   ``mbt_glk_resend_offer``, ``mbt_cmd_tready``       ``STAT_FRAMES.RESENDS``
=========================  =================================================  =============================

3 View record
=============

The record is one bus of ``MBT_REC_W`` bits with a one-cycle valid. Field
positions are the ``MBT_REC_*_LSB`` localparams. Each unit fills its own
fields and passes the rest unchanged. A unit that needs more than one cycle
holds the records in flight in a small FIFO, pushed at its input and popped at
its output, and carries only the values it computes through its pipeline.

The following table lists the fields and the unit that writes each.

==========  =====  ==========  ================================================
Field       Bits   Writer      Content
==========  =====  ==========  ================================================
SEQ         16     ing         sequence number of the accepted view
VIEW        32     ing, ang    view number (ang replaces it for a bad view)
TARGET      32     ang         target view number, VIEW + d
ANGLE       20     ing, ang    angle of the view (ang replaces it for a bad view)
PANGLE      20     ang         predicted angle of the target view
PSIN        16     ang         sin 2 theta of PANGLE, Q1.14
PCOS        16     ang         cos 2 theta of PANGLE, Q1.14
COUCH       32     ing, zrf    couch position (zrf replaces it for a bad view)
ZFAC        16     zrf         z reference factor, Q2.14, 1.0 when left out
METRIC      16     join        metric from reduce, Q4.12
PPRED       16     fit         predicted line integral of the target, Q4.12
MAREQ       16     mod         requested setpoint, Q12.4
MALIM       16     lim         limited setpoint, Q12.4
MAFIN       16     chk         final setpoint, Q12.4
FLAGS       16     all         frame flags, ``MBT_FLG_*``
==========  =====  ==========  ================================================

Records arrive at least 21 cycles apart, the shortest accepted packet. Every
unit accepts a record at least every 16 cycles.

4 Sample stream
===============

Ingest sends one beat per cycle at most on ``mbt_ing_smp_*``. The kind field
says what the beat is:

* ``MBT_KIND_I0`` starts a view and carries I0. It is sent for every packet
  that starts while the block is enabled and reaches its fourth beat, before
  its first sample. Whether the packet is a runt is known only at its end.
* ``MBT_KIND_SAMPLE`` carries a corrected sample with its channel and row
  group.
* ``MBT_KIND_CLOSE`` ends an accepted view and carries no data. It is sent
  exactly once per accepted view, in the cycle after the packet's last sample
  has been sent, whatever the packet length was.

A packet that turns out to be a runt sends no CLOSE, so reduce discards what it
gathered at the next I0. Log keeps kind, channel and row group aligned with
its result. Reduce emits one metric for every CLOSE.

5 Configuration
===============

Static registers (``mbt_reg_cfg_*``) can change only while the block is
disabled and no accepted view is in flight, so units read them directly.

The shadow set (``mbt_reg_shd_*``) and the derived constants
(``mbt_reg_drv_*``) hold the validated values while a commit is pending and
are free to change otherwise. A unit that uses them keeps its own active copy,
loaded on ``mbt_reg_cfg_load`` (the cycle an enable succeeds, with nothing in
flight) and when a record with ``MBT_FLG_COMMIT`` set enters the unit. The
record that carries the flag is processed with the new values. The limiter
loads its copy of the fallback when that record leaves it instead, and the
link keeps no copy but reads the checker's (``mbt_chk_fallback``). Limiter,
checker and link therefore switch to a new fallback in the same cycle, which
keeps the safe setpoints of the checker and the frames lowered in the link
on one fallback.

Angle offers the first view of each rotation on ``mbt_ang_commit_slot`` and
sets the commit flag on it while ``mbt_reg_commit_armed`` is high. The
register unit forms the same AND as ``mbt_reg_commit_attach`` (section 2).
The link pulses ``mbt_glk_commit_done`` when that record enters its queue.

6 Tables
========

The gain table in ingest and the z reference table are reached from APB only
while the block is disabled and no view is in flight. A request is a one-cycle
pulse on ``*_req`` with ``*_we``, address and write data. Read data is valid
``MBT_TAB_RD_LAT`` cycles after the request and holds until the next request.

7 Events
========

Ingest, limiter, checker and link each have one event port: a one-cycle
valid with a code, the sequence number concerned and 32 bits of data. A
source raises at most one event per cycle. The limiter raises at most four in
any 21 consecutive cycles. The checker raises more while clears and causes
follow each other closely, and its queue in the register unit moves a second
event into the FIFO in every cycle in which it is full, so no event of
limiter or checker is lost before the event FIFO. Ingest and link keep four
in 21 cycles only under well-formed input. Runts of one beat each or an ack
in every cycle raise an event in every cycle, and their queues in the
register unit then drop events, each counted in ``EVT_DROPS`` with
``INT_STATUS.EVT_OVERFLOW`` set (registers, section 11.8). The register
unit's own events take a fifth place in the round robin that fills the
event FIFO, so a flood delays them by at most 19 cycles.

8 Safe state
============

The checker holds the safe state and drives ``mbt_chk_safe``, which is the
``mbt_safe_state`` output. The link reports its causes as one-cycle pulses on
``mbt_glk_cause`` with the ``MBT_CAUSE_*`` bit positions. The checker pulses
``mbt_chk_view_timeout`` when the view watchdog expires, and ingest then ends
an unfinished accepted packet as a framing error.

9 Drain
=======

Ingest reports ``mbt_ing_busy`` while an accepted packet is in progress and
the next sequence number it will assign. The link reports the sequence
number of the next record it expects. The block has drained when ingest is not
busy, the two numbers are equal and 16 cycles have passed since the last
record reached the link, so that the history update of that record no longer
reads static fields. The register unit refuses static and table writes,
history clear and enable until then.

10 ECG gating
=============

``mbt_ecg`` sits beside the view path. It takes angle's output record
(``mbt_ang_rec_valid``) as the sample of each view and forms that view's
weight ``MBT_ECG_LAT`` cycles later, long before fit's record for the same
view leaves fit. Modulation takes the weight from the head of the unit's
weight queue when fit's record arrives, so the unit adds nothing to the
latency of the view path.

The following table lists the submodules.

==================  ============================================================
Module              Content
==================  ============================================================
``mbt_ecg_trig``    ``mbt_sync`` on the trigger pin, registered rising-edge
                    detector
``mbt_ecg_rr``      timers A and T, refractory test, threshold crossings, state
                    rules, R-wave count, pulses and events
``mbt_ecg_hist``    ring of eight 32-bit intervals, count and exact 35-bit sum
``mbt_ecg_set``     mean and leading one, reciprocal by a shift-subtract divider
                    with one quotient bit per cycle, t by a shift-add
                    multiplier, thresholds, set in use
``mbt_ecg_phase``   active window copies, record pipeline of phase and weight
``mbt_fifo``        weight queue of ``MBT_ECG_QUEUE_DEPTH`` entries
==================  ============================================================

The state machine sends an interval and a clear of the history in the cycle
of its decision, so the history changes with the state. The history starts
the set computation when a full history has a new sum, and a clear also
stops a set computation that is under way. The set in use is held
in ``mbt_ecg_set`` and read by the state machine and, in each sample cycle,
by the record pipeline. The register unit reads the status outputs and the
pulses and takes the events into its event FIFO.

The synchronizer wrapper ``mbt_sync`` is the one place where an
asynchronous input is sampled. A library synchronizer cell can replace its
two flops.
