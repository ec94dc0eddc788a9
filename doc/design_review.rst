=====================================
Maybole-ATCM design review findings
=====================================

.. ===========================================================================
.. design_review.rst : review findings, fixes and covering tests
.. ===========================================================================

1 Findings
==========

The plan of the block was reviewed against the requirements before any RTL
was written, by working concrete cases through it. The following table keeps
each fault that was shown with a failing case, its severity, the fix now in
the design, and the tests that cover it. Test names are those of
``make test``. Top-level tests run in both builds, and the name is given
without the build suffix.

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 30 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - Budget in the first rotation. N = 1,200, min 20 mA, B = 120,000 mA
       views, reference 200 mA. At view 600 the cap B − S reaches 0, the min
       floor forces 20 mA and the window sum exceeds B, so the checker trips
       in an ordinary scan.
     - Invariant broken
     - A history clear sets S = (N − 1)·min in limiter and checker and counts
       every slot not written since the clear as min when it leaves the
       window, so min is feasible from the first view.
     - ``top_dr1_budget``, limiter and checker unit tests
   * - DR-2
     - Disable and enable in mid-scan with the budget binding and the last
       setpoint at 50 mA. Empty rings and an unslewed first command let the
       next window sum to nearly 2B.
     - Slew and budget broken
     - Limiter and checker history survives disable and enable and is
       cleared only by reset, a clear command, or an enable that changes N
       or the active kV entry. A clear sets the slew reference to min. No
       command is exempt from slew. Lowering the budget over a kept history
       is refused.
     - ``top_enable_disable``, ``reg_valid``
   * - DR-3
     - Safe state entered with frames outstanding or queued. Resends went out
       byte for byte and queued frames kept their normal setpoints.
     - Fallback rule broken
     - Each frame is formed as it starts. Frames that start in safe state,
       and records queued at entry, carry the lower of their setpoint and
       the fallback with SAFE set. The slew reference drops to the lower of
       its value and the fallback on entry.
     - ``top_safe_queue``, ``top_safe_backward``, link unit tests
   * - DR-4
     - A commit armed late in a rotation, then disable. The carrying record
       never reached the link, the shadow set stayed locked and a changed
       kV made the old fallback invalid.
     - Deadlock until reset
     - Disable cancels an armed commit, software can cancel it before it is
       attached, and a commit completes when its record enters the link
       queue.
     - ``top_commit``, ``top_commit_budget``, ``reg_commit``
   * - DR-5
     - A view ends one beat early. The watchdog restarted only on accepted
       views and tripped although framing errors must not cause safe state.
     - False safe state
     - Packets of 21 beats or more are accepted, a wrong length is flagged
       like a CRC failure, runts are dropped and logged, and the watchdog
       restarts at the end of every accepted view.
     - ``top_errors``, ``ing_framing``
   * - DR-6
     - Readback monitor with d = 64 or 256 and a loop latency of at most 31
       frames compared the current with a setpoint far from the one in the
       tube and tripped every quarter rotation.
     - False safe state
     - L ranges from 0 to 511 frames, set to d − 1 plus the generator lag,
       with a 1,024-entry history of final setpoints in one RAM macro, so every L
       up to 511 is compared.
     - ``top_dr6_readback``, ``top_safe_readback``, link unit tests
   * - DR-7
     - Cooling as (H·k_cool) >> 16 cannot express anode time constants of
       minutes at 19,200 views per second.
     - Heat limit on paper only
     - k_cool is a 32-bit fraction applied as (H·k_cool) >> 32 in limiter,
       checker and validation.
     - ``top_dr7_heat``, ``top_heat_cooling``
   * - DR-8
     - 21-beat views back to back. With 12 + 12 cycles of latency the final
       setpoint of one view was not back before the next view needed it.
     - False safe state
     - Every term that does not depend on the previous final setpoint is
       precomputed, and the loop from one final setpoint to the next is at
       most 14 cycles.
     - ``top_dr8_slew``, limiter and checker unit tests
   * - DR-9
     - Cramer's rule on sums scaled by one common shift turns the count to 0
       or needs 40-bit operands.
     - Fit never usable
     - The sums are brought to one binary point, then scaled by one power of
       two chosen from the count, so 18-bit operands suffice.
     - ``top_axial``, ``top_prediction``, fit unit tests
   * - DR-10
     - Opposite view taken as the fan-beam conjugate of the target's peak
       ray. Centred 300 × 120 mm ellipse, N = 1,200, d = 8. At view 95 the
       target's peak is 3.892 at a fan angle of −1.28°, the conjugate view's
       own maximum is 4.070 at −1.23°, and the ring holds only that maximum.
       37 % of views fall within 0.05, against 100 % for the plain opposite
       view, and at 40 mm off centre the held channel gives the correction
       the wrong sign.
     - Prediction target broken
     - The plain opposite entry k + d − W is kept and corrected by the odd
       part of the metric, measured on the newest entries and extrapolated
       linearly over the lookahead (fit section 10.6.7). A weight of 0 gives
       the plain opposite view.
     - ``top_prediction`` (centred and off-centre ellipses)
   * - DR-11
     - An entry read for the opposite-view correction is CRC-bad, so its
       metric was formed from corrupted samples, or was not written since
       enable (first half rotation, an earlier scan, power-up contents).
     - Prediction wrong by several line-integral units, current up to 18
       times too high before the limiter
     - The correction is applied only when the present record and every
       entry it reads are valid and written since the load, otherwise the
       plain opposite entry is used. The first W records after enable run
       on the reference alone in any case.
     - ``top_dr11_opposite`` (CRC-bad views at each entry read, one at the
       ring wrap, the first records after the reference-only period)
   * - R-1
     - A history clear after a kV change reloaded the initial heat, so a hot
       anode was modelled as cold in both limiter and checker.
     - Heat limit broken
     - Heat is loaded from the initial-heat register only at the first
       enable after reset and carries over every clear. While disabled it
       keeps cooling once per view period. A heat limit below the present
       heat is refused.
     - ``top_dr7_heat``, ``top_heat_cooling``, ``reg_valid``, ``reg_commit``
   * - R-2
     - A commit cancelled after angle had attached it let limiter and
       checker load an unvalidated budget, or split the units between two
       sets.
     - Commit rule broken
     - A cancel is accepted only before attachment. After it the shadow set
       and derived constants stay locked until the record enters the link
       queue, also while disabled.
     - ``top_commit_budget``, ``reg_commit``, ``ang_unit``
   * - R-3
     - Disable in the middle of an accepted view, then a quick reconfigure
       and enable. The view finished under the new settings and gain-table
       writes met ingest's reads.
     - Wrong frame, RAM collision
     - Static and table writes, history clear and enable wait until the
       block has drained. The watchdog ends an unfinished view as a framing
       error.
     - ``top_disable_drain``, ``reg_apb``, ``ing_framing``
   * - R-4
     - After a safe-state clear with the DAS still stopped, the watchdog was
       past its threshold and never fired again.
     - Silent loss of a safety cause
     - The watchdog runs whenever enabled and restarts at enable, at the end
       of a packet already in progress at enable, and at every clear.
     - ``top_safe_watchdog``, ``top_watchdog_idle``, ``top_halt_timeout``
   * - R-5
     - Safe state entered with three 800 mA records queued, then cleared
       while the first lowered frame was sent. The next frame jumped back to
       800 mA.
     - Slew broken
     - On entry every queued record is lowered for good to the lower of its
       setpoint and the fallback, with SAFE set.
     - ``top_safe_queue``, link unit tests
   * - R-6
     - One CRC-bad view between two good ones doubled the couch step, so the
       z reference was read 12.8 mm too far along the patient.
     - Wrong current, no flag
     - The couch step is updated only from two good views that are
       consecutive accepted views.
     - ``top_zref_bad_view``, ``zrf_unit``
   * - R-7
     - The DAS stops in mid-packet and the block is disabled before the
       watchdog ends the packet. The watchdog was held while disabled, so
       the packet stayed a candidate, no frame was sent and the block never
       drained. Enable, static writes and the history clear were refused
       until the next TLAST or reset.
     - Deadlock until TLAST or reset
     - The watchdog keeps running while disabled for as long as ingest holds
       a candidate, and its timeout ends the candidate as a framing error.
       A timeout while disabled is not a safe-state cause.
     - ``top_halt_disable``, ``chk_watchdog_busy``
   * - R-8
     - k_cool changed from 1/8 to 1/64 while disabled, two cycles before a
       due cooling step. The step took the decay still held from the old
       k_cool while the pipeline formed it again, in limiter and checker
       alike (74,270 fell to 64,987 instead of 73,110), so the checker could
       not see it and the heat stayed low.
     - Heat limit broken, common mode
     - A due step waits until the decay has been formed from the present heat
       with the present k_cool. The limiter and the checker hold it with
       logic of their own.
     - ``lim_cool_coeff``, ``lim_cool_short_period``
   * - R-9
     - Disable with records of the drain still in the pipeline. A cooling
       step fell one cycle before a record left the limiter, because the
       hold started only at the checker input. The checker's heat test read
       the decay while it formed again, and the snapshot at that record's
       final setpoint was stale, so the next record was capped at 3,049
       instead of 3,793.
     - Heat cap too low, on the safe side
     - Cooling steps are held from the cycle a record enters the limiter to
       eight cycles after its final setpoint. The checker sees the limiter
       input on a tap of its own.
     - ``lim_cool_in_flight``
   * - R-10
     - Disable while the last view is in flight, then a ``HEAT_SHIFT`` write
       repeated until it is accepted. The block counted as drained one cycle
       after the last record reached the link, one cycle before limiter and
       checker read the shift for its heat update, so both added the last
       view's heat with the new shift.
     - Heat limit broken, common mode
     - The drain also waits 16 cycles after the last record reaches the link,
       which covers the history update of that record. A bound assertion
       checks that static fields hold over those cycles.
     - ``top_drain_heat``, bound assertion ``a_static_after_record``
   * - R-11
     - N = 600, k_cool 0.001, heat 2,927,688 after 50 views. Software lowers
       the heat limit to 13,000,000 and commits. Validation compared the
       limit with the heat once, at its start, and passed. The heat rose to
       about 27,000,000 before the commit was attached at view 600, so min
       broke the new limit on every view from there and the checker put the
       block in safe state in an ordinary scan. An enable decided before the
       heat of the last view was added had the same gap.
     - Heat limit broken, false safe state
     - While a commit is armed, the present heat plus a margin of three
       records at heat(max) is compared with the new limit in every cycle,
       and the commit is refused when it exceeds the limit, so angle never
       attaches it. The margin covers the views between the attach and the
       heat update. An enable takes the heat in its last check cycle. The
       check applies only to a commit that lowers the limit below the limit
       in force, so a commit that keeps or raises it passes while the heat
       cap binds.
     - ``top_commit_heat``, ``top_commit_heat_late``, ``top_commit_heat_pass``,
       ``top_commit_heat_keep``, ``reg_commit_heat``, ``reg_valid``

2 Per-rotation statistics
=========================

The per-rotation statistics were reviewed in the same way before their RTL
was written. The following table keeps the findings.

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 30 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-12
     - A scan disabled 700 views into a rotation of 1,200. The rotation
       closed only at the next record with ROT_START, which never came, so
       its views reached no snapshot and after the next enable were mixed
       with the next scan under another register set.
     - Statistics wrong in every scan that ends inside a rotation
     - The open rotation is closed as a partial one (``STAT_INFO.TAIL``)
       once the disable has drained and 16 cycles have passed since the
       last record reached the link. Enable clears the live set, per-cycle
       facts included, so two scans never share a snapshot.
     - ``top_stats_dr12`` (N = 1,200, then enable with N = 800, every
       snapshot compared), ``top_stats_axial``
   * - DR-13
     - Ack deadline of 1,000 cycles and the ack of the last frame of
       rotation R lost. R closes when its last record enters the link
       queue, and the resend starts about 1,000 cycles later.
     - Counts attributed to the wrong rotation
     - Link facts (new frames, resends, late and unknown acks, readback
       mismatches, safe entries) and runts are counted in the rotation open
       in the cycle they occur, and the specification gives that cycle for
       each. The resend is counted in R + 1.
     - ``top_stats_dr13`` (the resend found in R + 1 and not in R),
       ``top_stats_acks``, ``top_stats_edges`` (facts in the cycle before
       and the cycle of a close, a partial close and an enable)
   * - DR-14
     - A multiword APB read of the snapshot straddles the copy at a close
       and returns fields of two rotations.
     - Inconsistent statistics
     - ``STAT_ROTATIONS`` is incremented at the edge that replaces the
       snapshot, so a sequence that reads it before and after the snapshot
       registers and finds it unchanged read one snapshot. A read decided
       in the cycle of the close returns the old snapshot.
     - ``top_stats_dr14`` (a sequence straddling a close and its repeat,
       reads decided in the close cycle and the cycle after it)
   * - DR-15
     - A rotation start is the last record of a scan, so a close is followed
       by a partial close 15 cycles later, while the four unit sources raise
       one event each cycle (four per source in 21 cycles). The unit queues
       win every move into the event FIFO, and the one-entry slot of the
       close event was still full at the partial close.
     - One close event lost with the FIFO far from full
     - Close events wait in a two-entry queue. Two closes come within one
       rotation only at the end of a scan, and the next close needs an
       enable, which takes the 151 cycles of validation.
     - ``reg_stats_slot``, ``reg_stats_pair``
   * - DR-16
     - The ack of the last frame of a scan is lost with an ack deadline of
       1,000 cycles. The partial close comes about 16 cycles after that
       frame's record, the resend about 1,000 cycles later and the safe
       entry after a second deadline.
     - Link facts of the last frames of a scan appear in no snapshot
     - None. Facts after the partial close are counted into the live set
       and cleared by the next enable, so that two scans never share a
       snapshot. They remain in the event FIFO (``MBT_EVT_RESEND``,
       ``MBT_EVT_SAFE_ENTRY``). The specification states this in section
       11.13.2.
     - ``top_stats_edges`` (facts between a partial close and the next
       enable)

3 Safe state
============

The safe-state rules were reviewed again after the project's own reference
of the safe-state rules (``limchk_safe_pkg``) found records in limiter and
checker that left above the fallback around a safe entry. The case was worked
with a slew reference of 4,000, a fallback F of 1,600 and an up slew of 640.
The following table keeps the findings. Safe state is now permanent for every
record that it touches in limiter and checker, as it already was in the
link (sections 10.8.4, 10.9.3 and 10.10.7).

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 30 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SAFE-1
     - A record whose limiter loop stage s5 falls in the first cycle of safe
       state. The reference register was lowered only at the end of that
       cycle, so limiter and checker read 4,000. A command of 4,000 passed
       and, after a clear four cycles before it left, left at 4,000, 2,400
       above the fallback. With a reference of 2,400 a command of 1,400
       failed SLEW_DOWN and raised CAP although it is within the down slew
       of the fallback.
     - Upward slew broken on the link after a clear, false safe entry
     - The reference read in a cycle in which ``mbt_chk_safe`` is high is
       min(ref, F) of that cycle in both units. The limiter keeps that value
       in a register beside ref, so s5 only selects it, and the checker
       lowers its copy r as it enters the delay line.
     - ``chk_safe_setpoint_entry``, ``chk_safe_random``,
       ``chk_safe_sweep``, assertions ``a_ref_lowered_same_cycle`` of both
       units
   * - SAFE-2
     - A record checked just before a safe entry (s5 one or two cycles
       before it) and cleared within about six cycles. Its command of 4,000
       passed against the old reference and, with safe state low again when
       it left, left at 4,000 above the fallback of the frames before it.
     - Upward slew broken on the link after a clear
     - A record for which safe state is high in any cycle from its s5 to
       the cycle in which it leaves the checker leaves as a safe record
       (safe setpoint, ``SAFE``, ``SAFE_REDUCED`` where below F), also
       after a clear. Its final setpoint feeds both histories as any other.
     - ``chk_safe_random``, ``chk_safe_sweep``, assertions
       ``a_saw_safe_leaves_safe`` and ``a_final_slew``
   * - DR-17
     - Record P leaves the checker at 4,000 in cycle p and waits behind a
       resend. Record C, the first view of a rotation, carries a commit
       raising F to 3,000, reads its reference (4,000) at p + 12, and safe
       state rises at p + 13. P went out at p + 16 as min(4,000, 1,600) =
       1,600 because the link still held the old fallback, and C left as a
       safe record at min(3,000, 4,000 + 640) = 3,000, a step of 1,400 on
       the link.
     - Upward slew broken on the link
     - The slew term of the safe setpoint is the checker's reference in
       stage c3, which has dropped with every safe cycle, so P goes out at
       1,600 and C at 2,240. The link takes the checker's active fallback,
       so limiter, checker and link switch to a new fallback in the same
       cycle. Without that, a safe entry after C entered the checker would
       lower P with 1,600 in the link while the checker lowered its
       reference with 3,000.
     - ``top_safe_dr17``, ``top_safe_dr17_ready_low``, ``glk_commit``,
       ``chk_safe_dr17``

4 Safe-state events
===================

The event log of the safe state was reviewed against the safe-state line
after the checker's unit test of a clear next to a check failure failed. The
following table keeps the findings. Events of the checker now wait in a
three-entry queue in the order in which they take effect (section 10.9.7),
and a full checker queue in the register unit moves an event in every cycle
(section 11.8). The register unit's own events take a place of their own in
the round robin that fills the event FIFO.

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 30 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - EVT-1
     - A clear in the cycle after a check failure is decided (record entry
       + 6), while the safe entry of that failure still waits behind
       ``MBT_EVT_CHK_FAIL``. The clear had a waiting slot of its own that
       was sent first, so the log read ``CHK_FAIL``, ``SAFE_CLEAR`` (CAP),
       ``SAFE_ENTRY`` (CAP) and ended with CAP entered while safe state was
       low.
     - Event log contradicts the safe-state line
     - One queue holds every waiting event in take-effect order, so the
       clear leaves after the entry it clears.
     - ``chk_safe_clear_after_fail``, ``chk_safe_event_order``,
       ``top_safe_dr18``, assertions ``a_evt_clear_after_entry`` and
       ``a_evt_quiet_log_agrees``
   * - DR-18
     - A check failure raises ``CHK_FAIL`` and ``SAFE_ENTRY`` (CAP) in cycle
       t. In t + 1 a clear and an ``ACK`` cause coincide. ``SAFE_ENTRY``
       (ACK) merged into the still waiting ``SAFE_ENTRY`` (CAP), and the log
       ended ``CHK_FAIL``, ``SAFE_ENTRY`` (CAP, ACK), ``SAFE_CLEAR`` (CAP)
       while safe state stayed high.
     - Event log contradicts the safe-state line
     - Events raised in one cycle join the queue as clear, check failure,
       safe entry, and an event merges only into the newest waiting event of
       its own code. The log now reads ``CHK_FAIL``, ``SAFE_ENTRY`` (CAP),
       ``SAFE_CLEAR`` (CAP), ``SAFE_ENTRY`` (ACK). The queue never overflows
       while clears are three cycles apart (``safe:safe_entry:events``).
     - ``top_safe_dr18``, ``chk_safe_event_order``,
       ``chk_safe_clear_after_fail``, assertions ``a_evt_entry_new_bits``,
       ``a_evt_cap_entry_after_fail`` and ``a_evt_none_lost``
   * - EVT-2
     - Three ``SAFE_CLEAR`` writes back to back, three cycles apart, each
       with a new cause in the cycle of its clear and in the two after it,
       while ingest, limiter and link raise four events each in four
       cycles. The checker raised about one event per cycle, its queue of
       four in the register unit was served every fourth cycle, and three
       events were dropped (``EVT_DROPS`` 3). The log ended with no cause
       while safe state stayed high with causes 0x0C. A clear is not even
       needed: six causes in consecutive cycles and a check failure raise
       seven events in seven cycles, which overflow the same queue.
     - Event log contradicts the safe-state line, events lost with the
       FIFO far from full
     - A full checker queue moves its head into the FIFO in every cycle, as
       a second event of the cycle when the round robin grants another
       unit, so it never overflows at one event per cycle. Holding back
       the ``CMD`` write of a clear until the queue is empty would also
       keep the events, with a queue of eight, but it delays a clear
       written a few cycles after a cause (those of ``top_safe_offsets`` by
       one or two cycles).
     - ``reg_clear_events``, ``reg:evt_queue:drops``, assertions
       ``a_source_rate_chk`` and ``a_chk_full_moves``
   * - EVT-3
     - A DAS ends a packet on every beat, so every beat is a runt, while the
       generator returns an ack for no frame in every cycle. Ingest and link
       each raise an event in every cycle, against the four in 21 cycles
       that the queue sizing assumed. Each queue is served every other
       cycle, and in six bursts of 16 cycles 77 events were dropped by the
       two queues with the FIFO never above 27 entries. Alone, either
       source is served in every cycle and only the FIFO drops, because
       software pops at most once in three cycles.
     - Events lost under malformed input
     - The drops are kept and specified. Every drop of a unit queue is
       counted in ``EVT_DROPS`` and sets ``INT_STATUS.EVT_OVERFLOW``, and
       events of limiter and checker are never dropped. Merging repeated
       runts in ingest would need a change to its finished layout.
     - ``reg_event_flood``, ``reg:evt_queue:drops``, assertions
       ``a_source_drop_counted`` and ``a_source_rate_lim``
   * - EVT-4
     - Ingest raises ``MBT_EVT_RUNT`` and the link ``MBT_EVT_ACK_UNKNOWN``
       in every cycle while software makes refused accesses back to back.
       The unit queues took every move of the event FIFO, so the own events
       never moved. The second refused access waited 44 cycles with ingest
       alone, until the flood ended, and with both sources an access stayed
       in its access phase for more than 64 cycles. A refused validation
       result would wait the same way.
     - APB bus held by malformed input on another port
     - The own events take a fifth place in the round robin, used only when
       one waits, and the own place rotates past a served slot while others
       wait. An own event moves within 20 cycles, a refused access has at
       most 19 wait states, and a unit queue is served within five cycles,
       which still keeps the limiter's queue at four events in 21 cycles.
     - ``reg_event_flood``, ``reg:evt_queue:drops``, assertions
       ``a_apb_wait_bounded``, ``a_validation_bounded`` and
       ``a_done_event_kept``

5 ECG gating
============

ECG-gated modulation was reviewed once before its RTL was written, against
the requirements and the whole plan. The following table keeps the five
faults that were shown with a failing case. Lesser points fixed in the
plan at the same time are listed after it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 30 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-19
     - Software of release 1.0 never writes the ECG registers, which reset
       to 0. A validation that refused a tol of 0 and a refractory time of
       0 at every enable refused every enable, and in the minimum build,
       where the registers read as zero, it refused every enable for good.
     - No scan starts
     - The ECG enable check runs only with ``ECG_ON`` at 1 on a write that
       sets the ECG enable, and the window checks only with the ECG enable
       on and gating on in the set (section 10.11.12).
     - every top-level test with the ECG enable off, both builds;
       ``reg_ecg_valid``, ``top_ecg_inert``
   * - DR-20
     - Mean 1.000 s, tol 0.15, M = 8. A premature beat at 5.60 s and its
       compensatory pause to 7.00 s made two arrhythmic intervals in a row,
       which cleared the history, so gating came back only after eight
       more beats, 9.4 s at full current. An interpolated beat or a
       T-wave double trigger past the refractory time did the same.
     - One extra beat ends gating for the scan
     - In SUSPENDED the time since the last normal R wave decides: within
       (1 ± tol) or (2 ± tol) of the mean returns to GATING with the mean
       unchanged, below (1 − tol) is absorbed, anything else or passing
       (2 + tol) clears the history (section 10.11.5).
     - ``ecg_dr20``, ``ecg_states``, ``ecg_refract``, ``top_ecg_dr20``
   * - DR-21
     - tol was a shadow register, loaded only at enable or commit, while
       the R-R machine runs with the block disabled. Before the first
       enable tol was 0, both thresholds equalled the mean, every interval
       was arrhythmic and the first gated scan started at full current.
     - Gating not ready at scan start
     - tol, M, the refractory time and the loss timeout are static and
       locked while the ECG enable is on, and a write that sets the ECG
       enable is refused with ``PSLVERR`` when any is invalid.
     - ``reg_ecg_apb``, ``reg:ecg_enable:check``, ``reg:ecg_enable:state``,
       ``top_ecg_dr21``
   * - DR-22
     - The plan said frames equal release 1.0 in any state other than
       GATING. With a full current of 400 mA, a floor of 0.25 and an up
       slew of 8 mA, an early R wave after a view at 100 mA gives e = 1.0,
       but the limiter sends 108 mA where release 1.0 sends 400, and the
       budget sum and the heat stay lower for a rotation and for minutes.
     - False claim
     - Only the output of modulation is identical with e = 1.0. Frames
       equal those of release 1.0 while e has been 1.0 on every view since
       reset, and the model carries e through the limiter history.
     - every top-level test with the ECG enable off, both builds;
       ``top_ecg_dr22``
   * - DR-23
     - Window start 0.700 and a reciprocal with a relative error of 2^-17
       at E/mean = 1.7. A view 0.5 LSB inside the window was computed 1 LSB
       outside it, and with the permitted phase error of 2^-12 about seven
       views failed at every window edge in every beat.
     - Target unmeetable at the window edges
     - The target holds for views inside the window by more than 2^-12, and
       the phase is compared with float64 on the circle.
     - ``ecg_phase``, ``ecg_rate40`` to ``ecg_rate180``,
       ``top_ecg_rhythm_40`` to ``top_ecg_rhythm_180``

The lesser points are these. The first interval after a clear is not
measured, because ACQUIRE counts from the first R wave after it. GATING is
entered in the cycle in which the new set is ready. The edge detector's
history runs whenever the unit is out of reset, so a trigger that is
already high when the ECG enable goes on is no edge (``ecg_trigger_high``,
``top_ecg_trigger_high``). The refractory time has a minimum of 64 cycles,
which covers the set computation and bounds the event rate. The interval
sum holds eight intervals at the largest loss timeout. The weight is
clamped at 1.0, a ramp of 0 is a step, and a start equal to the end is
refused. ECG facts are counted in the rotation open when they occur
(``reg_ecg_stats``, ``top_ecg_stats``). The ``ECG_REDUCED`` flag keeps its
value in safe state (``top_ecg_safe``). The trigger is the one asynchronous
input, behind the synchronizer wrapper ``mbt_sync``. The ramp is a phase
fraction, so a ramp sized at one heart rate spans fewer views at a faster
one, and section 10.11.13 gives the sizing rule.
