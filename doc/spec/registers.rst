.. ===========================================================================
.. registers.rst : register unit, APB map, validation, commit and events
.. ===========================================================================

11.1 Design
-----------

The register unit (``mbt_reg``) is the APB4 completer of the block. It holds
the static and shadow register sets, validates them at enable and commit,
prepares the derived constants, distributes a commit with the boundary view,
gives APB access to the gain table and the z reference table, and collects
the events of every unit in a 32-entry FIFO that drives the interrupt.

The following table lists the modules of the unit.

==================  ==========================================================
Module              Function
==================  ==========================================================
``mbt_reg``         register file, read multiplexer, unit wiring
``mbt_reg_apb``     APB4 completer, decode, refusal rules, table requests
``mbt_reg_ctl``     enable, commit, history tracking, interrupt
``mbt_reg_valid``   validation sequencer, checks, derived constants
``mbt_reg_mul``     32-step shift-add multiplier
``mbt_reg_div``     shift-subtract divider, one step per cycle
``mbt_reg_evt``     source queues, arbiter, event FIFO, drop count
``mbt_reg_stats``   per-rotation live set, snapshot and rotation close
==================  ==========================================================

APB4 is 32 bits wide with a 16-bit byte address. The following table gives
the address windows.

=================  =========  ===================================================
Window             Access     Content
=================  =========  ===================================================
0x0000 to 0x0FFF   registers  register map of section 11.3
0x1000 to 0x3FFF   none       unmapped
0x4000 to 0x7FFF   table      z reference, 4,096 entries, entry i at 0x4000 + 4i
0x8000 to 0xFFFF   table      gain table, 8,192 entries, entry i at 0x8000 + 4i
=================  =========  ===================================================

11.2 APB transfers
------------------

11.2.1 Timing
~~~~~~~~~~~~~

``PPROT`` is ignored and ``PADDR[1:0]`` is ignored. An access is decided in
its decision cycle, which is the first cycle of the access phase (``PSEL`` and
``PENABLE`` high) unless a refusal event of an earlier access is still waiting
to enter the event buffer (section 11.8), in which case the decision waits
for it. That event leaves its slot at the latest in the 25th cycle after the
decision cycle of the earlier access, so an access that waits for it has at
most 24 wait states (``make formal-reg.evt_queue.drops``, ``reg_event_flood``).
With ``ECG_ON`` at 0 the bounds are the 20th cycle and 19 wait states
(``make formal-reg.evt_queue.drops_min``).
Every state change caused by the access, and the capture of its read
data, happens at the clock edge that ends the decision cycle. All decisions
use the state as it was during the decision cycle.

The following table gives the number of wait states (access cycles with
``PREADY`` low) when the decision cycle is the first access cycle. The
decision cycle itself is always a wait state.

==================================  ===========  ===============================
Access                              Wait states  Completion
==================================  ===========  ===============================
register read or write              1            ``PREADY`` in the next cycle
refused access of any kind          1            ``PREADY`` and ``PSLVERR``
table write                         1            request in the completing cycle
table read                          4            ``MBT_TAB_RD_LAT`` + 2
==================================  ===========  ===============================

A table request is a one-cycle pulse on ``mbt_reg_gtab_req`` or
``mbt_reg_ztab_req`` in the cycle after the decision cycle, with ``_we``,
``_addr`` and ``_wdata``. For a read, the table's data is valid
``MBT_TAB_RD_LAT`` (2) cycles after the request. The unit captures it at the
end of that cycle and completes the transfer in the next one. A write to a
table stores bits 31:0 in the gain table and bits 15:0 in the z reference
table. A z reference read returns the entry in bits 15:0 and zero in bits
31:16.

``PRDATA`` is driven only in the completing cycle of a read and is zero
otherwise. ``PSLVERR`` is high only in the completing cycle of a refused
access. ``PREADY`` is low during reset and in every cycle that is not a
completing cycle. Back-to-back transfers are served without extra cycles, so
a register transfer occupies three cycles (setup, decision, completion).

11.2.2 Refused accesses
~~~~~~~~~~~~~~~~~~~~~~~

A refused access completes with ``PSLVERR``, changes nothing (a refused read
does not pop the event FIFO and a refused table access sends no request),
returns zero read data, and logs ``MBT_EVT_APB_REF``. The following table
lists every refusal in order of precedence. The first that applies is
reported as the refusal code in the event data.

====  ======================  ====================================================
Code  Name                    Access refused
====  ======================  ====================================================
0     unmapped                an address outside the map of section 11.3, the
                              statistics range past 0x044C, 0x1000 to 0x3FFF, or the
                              z reference window when ``ZREF_ON`` is 0
1     read-only               a write to a read-only register
2     strobe                  a write with ``PSTRB`` other than 4'b1111
3     static locked           a static register write or a table read or write
                              while enabled, while validation runs, while not
                              drained, or while a commit is attached
4     shadow locked           a shadow register write while a commit is armed or
                              attached, or while validation runs
5     command                 a ``CMD`` write that does not set exactly one of
                              bits 5:0, or a command not allowed in the present
                              state
6     ECG locked              a write of ``ECG_TOL``, ``ECG_REFRACT`` or
                              ``ECG_LOSS``, or of ``ECG_CTRL`` with bit 0 set, while
                              the ECG enable is on
7     ECG invalid             a write of ``ECG_CTRL`` with bit 0 set while the ECG
                              enable is off, when the present ``ECG_TOL``,
                              ``ECG_REFRACT`` or ``ECG_LOSS`` is invalid (section
                              10.11.12)
====  ======================  ====================================================

Registers of a feature that is left out (``*_ON`` = 0) read as zero and
ignore every write, read-only or not, locked or not and whatever its
``PSTRB``, without ``PSLVERR``. Reads are refused only for codes 0 and 3.
``PSTRB`` is not looked at on reads.

11.2.3 Drain
~~~~~~~~~~~~

The block has drained in every cycle in which all of the following hold:

* ``mbt_ing_busy`` is low,
* ``mbt_ing_seq_next`` equals ``mbt_glk_seq_next``, so the record of every
  accepted view has reached the link,
* the cycle is r + 16 or later, where r is the cycle in which the last
  record reached the link (``mbt_chk_rec_valid``).

``STATUS.DRAINED`` shows this condition as sampled in the decision cycle of
the read. The architecture allowed static and table writes as soon as the
block was disabled. A view accepted before the disable would then finish
under a new geometry, kV entry or gain table, and the table writes would
collide with ingest's reads of the single-port RAM. Static and table writes,
the history clear and the enable therefore wait for the drain.

The 16 cycles cover the history update of the last record. Limiter and
checker read N, min, kV, k_heat and the heat shift for it up to cycle r + 2,
and form the decay of its heat up to cycle r + 10. Without them a
``HEAT_SHIFT`` write decided in cycle r + 1 changed the heat of the last view
in both units at once.

11.3 Register map
-----------------

Every register is 32 bits wide at a word address. Bits not listed read as
zero and ignore writes. Every RW register resets to zero. The access types are
RO (read only, writes refused), RW, W1C (write one to clear), WO (reads as
zero) and RP (read pops the event FIFO, a write is refused as to a read-only
register). Class S marks static registers, D shadow registers. The feature
column names the build parameter that removes the register.

==========  ======================  ======  =====  ==================  ==================================
Address     Name                    Access  Class  Feature             Fields
==========  ======================  ======  =====  ==================  ==================================
0x0000      ``FEATURE``             RO                                 5:0 features, 31:16 release
0x0004      ``CMD``                 WO                                 5:0 commands
0x0008      ``STATUS``              RO                                 state, section 11.3.2
0x000C      ``VAL_RESULT``          RO                                 last validation result
0x0010      ``INT_STATUS``          W1C                                interrupt causes
0x0014      ``INT_ENABLE``          RW                                 interrupt enables
0x0018      ``SEQ``                 RO                                 15:0 ingest, 31:16 link
0x001C      ``HEAT_LIM``            RO                                 limiter heat
0x0020      ``HEAT_CHK``            RO                                 checker heat
0x0024      ``COMMIT_COUNT``        RO                                 completed commits
0x0030      ``ECG_STATUS``          RO             ECG_ON              state, section 10.11.12
0x0034      ``ECG_LAST_RR``         RO             ECG_ON              31:0 last interval
0x0038      ``ECG_MEAN``            RO             ECG_ON              31:0 mean R-R interval
0x003C      ``ECG_R_COUNT``         RO             ECG_ON              31:0 accepted R waves
0x0040      ``EVT_STATUS``          RO                                 5:0 count, 8 overflow
0x0044      ``EVT_HEAD``            RO                                 head code and sequence
0x0048      ``EVT_DATA``            RP                                 head data, pops
0x004C      ``EVT_DROPS``           RO                                 dropped events
0x0100      ``GEOMETRY``            RW      S                          10:0 NCH, 19:16 NRG
0x0104      ``NVIEWS``              RW      S                          12:0 N
0x0108      ``LOOKAHEAD``           RW      S                          8:0 d
0x010C      ``SCAN_MODE``           RW      S                          0 helical, 1 lead_last
0x0110      ``KV_SEL``              RW      S                          1:0 active kV entry
0x0120      ``KV0``                 RW      S                          7:0 kV
0x0124      ``KV0_LIMITS``          RW      S                          15:0 min, 31:16 max (Q12.4)
0x0128      ``KV1``                 RW      S                          as ``KV0``
0x012C      ``KV1_LIMITS``          RW      S                          as ``KV0_LIMITS``
0x0130      ``KV2``                 RW      S                          as ``KV0``
0x0134      ``KV2_LIMITS``          RW      S                          as ``KV0_LIMITS``
0x0138      ``KV3``                 RW      S                          as ``KV0``
0x013C      ``KV3_LIMITS``          RW      S                          as ``KV0_LIMITS``
0x0140      ``BHC_C1``              RW      S      BEAM_HARDENING_ON   15:0 c1
0x0144      ``BHC_C2``              RW      S      BEAM_HARDENING_ON   15:0 c2
0x0148      ``BHC_C3``              RW      S      BEAM_HARDENING_ON   15:0 c3
0x0150      ``HEAT_KCOOL``          RW      S                          31:0 k_cool, fraction of 2^32
0x0154      ``HEAT_KHEAT``          RW      S                          15:0 k_heat
0x0158      ``HEAT_SHIFT``          RW      S                          5:0 s
0x015C      ``HEAT_INIT``           RW      S                          31:0 initial heat
0x0160      ``ACK_DEADLINE``        RW      S                          15:0 cycles
0x0164      ``LOOP_LATENCY``        RW      S      READBACK_ON         8:0 L, frames
0x0168      ``VIEW_PERIOD``         RW      S                          23:0 cycles
0x016C      ``FIT_DET_FLOOR``       RW      S                          31:0 determinant floor
0x0180      ``ECG_CTRL``            RW      S      ECG_ON              0 ECG enable, 5:4 MCODE
0x0184      ``ECG_TOL``             RW      S      ECG_ON              16:0 tol, Q0.16
0x0188      ``ECG_REFRACT``         RW      S      ECG_ON              31:0 cycles
0x018C      ``ECG_LOSS``            RW      S      ECG_ON              31:0 cycles
0x0200      ``MA_REF``              RW      D                          15:0 Q12.4
0x0204      ``GAMMA``               RW      D                          15:0 Q1.15
0x0208      ``P_REF``               RW      D                          15:0 Q4.12
0x020C      ``BLEND``               RW      D      OPPOSITE_ON         15:0 Q1.15
0x0210      ``ORGAN_START``         RW      D      ORGAN_WINDOW_ON     19:0 angle
0x0214      ``ORGAN_WIDTH``         RW      D      ORGAN_WINDOW_ON     19:0 angle
0x0218      ``ORGAN_RAMP``          RW      D      ORGAN_WINDOW_ON     19:0 angle
0x021C      ``ORGAN_FLOOR``         RW      D      ORGAN_WINDOW_ON     15:0 Q1.15
0x0220      ``Z_ORIGIN``            RW      D      ZREF_ON             31:0 signed micrometres
0x0224      ``Z_SCALE``             RW      D      ZREF_ON             31:0 scale
0x0228      ``SLEW_UP``             RW      D                          15:0 Q12.4 per view
0x022C      ``SLEW_DOWN``           RW      D                          15:0 Q12.4 per view
0x0230      ``POWER_CAP``           RW      D                          31:0 kV x setpoint
0x0234      ``HEAT_LIMIT``          RW      D                          31:0 heat
0x0238      ``BUDGET``              RW      D                          31:0 sum of setpoints
0x023C      ``FALLBACK``            RW      D                          15:0 Q12.4
0x0240      ``RB_TOL``              RW      D      READBACK_ON         15:0 Q12.4
0x0244      ``RB_COUNT``            RW      D      READBACK_ON         7:0 views
0x0248      ``OPP_WEIGHT``          RW      D      OPPOSITE_ON         15:0 Q1.15
0x0250      ``ECG_GATE``            RW      D      ECG_ON              0 gating on
0x0254      ``ECG_WINDOW``          RW      D      ECG_ON              15:0 start, 31:16 end, Q0.16
0x0258      ``ECG_RAMP``            RW      D      ECG_ON              15:0 Q0.16
0x025C      ``ECG_FLOOR``           RW      D      ECG_ON              15:0 Q1.15
0x0300      ``DRV_PCAP_MA``         RO                                 15:0 power cap in setpoint units
0x0304      ``DRV_HEAT_RECIP_LO``   RO                                 31:0 heat reciprocal, low
0x0308      ``DRV_HEAT_RECIP_HI``   RO                                 15:0 heat reciprocal, bits 47:32
0x030C      ``DRV_NOM_INCR``        RO                                 31:0 nominal increment
0x0310      ``DRV_WINDOW``          RO                                 11:0 window length
0x0314      ``DRV_ECG_SLOPE``       RO             ECG_ON              31:0 ECG ramp slope K
0x0400      ``STAT_*``              RO                                 statistics snapshot, section 11.13
==========  ======================  ======  =====  ==================  ==================================

The beam-hardening coefficient formats are those of the log section. The
register unit only stores them. ``BLEND`` is the opposite-view weight beta
and ``OPP_WEIGHT`` the weight omega of the opposite-view correction (fit
section 10.6.7). Both hold any 16-bit value, and the fit unit limits each to
0x8000 as it loads it, so a value above 1.0 acts as 1.0. Each static field
drives ``mbt_reg_cfg_*`` and each shadow field drives ``mbt_reg_shd_*`` directly from its register. The
active kV entry, selected by ``KV_SEL``, drives ``mbt_reg_cfg_kv``,
``mbt_reg_cfg_ma_min`` and ``mbt_reg_cfg_ma_max``. A field of a left-out
feature drives zero. The ECG registers, their fields and the rules of
``ECG_CTRL`` are given in section 10.11.12. The four RO registers of
``ECG_ON`` show the unit's outputs of section 10.11.1 as they are in the
decision cycle of the read, and ``ECG_STATUS`` bit 2 is the ECG enable of
``ECG_CTRL``. A write of ``ECG_CTRL`` with bit 0 clear is refused only by
codes 2 and 3.

11.3.1 Feature and command registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``FEATURE`` holds one bit per build parameter: bit 0 ``ORGAN_WINDOW_ON``, bit
1 ``ZREF_ON``, bit 2 ``OPPOSITE_ON``, bit 3 ``BEAM_HARDENING_ON``, bit 4
``READBACK_ON`` and bit 5 ``ECG_ON``.
Bits 31:24 hold the major and bits 23:16 the minor release number, so
software can tell this release, 1.0 (0x0100 in bits 31:16), from later ones.

A ``CMD`` write must set exactly one of bits 5:0. Bits 31:6 are ignored. The
following table lists the commands and the state in which each is allowed. A
command written in any other state is refused with code 5 and has no effect.

===  ==============  ==================================  ===================================
Bit  Command         Allowed when                        Effect
===  ==============  ==================================  ===================================
0    ``ENABLE``      disabled, validation idle           starts an enable validation
1    ``DISABLE``     always                              disables, cancels an unattached
                                                         commit, aborts a validation
2    ``COMMIT``      enabled, validation idle, no        starts a commit validation
                     commit armed or attached
3    ``CANCEL``      commit armed, and no attach in      drops the armed commit
                     the decision cycle
4    ``HIST_CLEAR``  disabled, validation idle,          pulses ``mbt_reg_hist_clear``
                     drained, no commit attached
5    ``SAFE_CLEAR``  always                              pulses ``mbt_reg_safe_clear``
===  ==============  ==================================  ===================================

An enable that is not drained is not refused on APB. Its validation runs and
reports ``MBT_REF_NOT_DRAINED``.

11.3.2 Status registers
~~~~~~~~~~~~~~~~~~~~~~~

The following table gives the fields of ``STATUS``.

======  ============  ==========================================================
Bits    Field         Meaning
======  ============  ==========================================================
0       ENABLED       ``mbt_reg_enable``
1       ARMED         ``mbt_reg_commit_armed``
2       ATTACHED      commit attached to a view, waiting for the link queue
3       DRAINED       drain condition of section 11.2.3
4       VBUSY         a validation runs
5       SAFE          ``mbt_chk_safe``
6       HIST_KEPT     the history is kept, a lower budget is refused
7       FIRST         no enable has passed since reset
15:8    CAUSE         ``mbt_chk_cause``
======  ============  ==========================================================

``VAL_RESULT`` is written at the end of every validation that is not aborted.
Bits 15:0 hold the refusal reasons (``MBT_REF_*`` bit positions), zero when it
passed. Bit 16 is 1 for a commit validation and 0 for an enable. Bit 17 is 1
once any validation has ended since reset.

``SEQ`` holds ``mbt_ing_seq_next`` in bits 15:0 and ``mbt_glk_seq_next`` in
bits 31:16. ``HEAT_LIM`` and ``HEAT_CHK`` hold ``mbt_lim_heat`` and
``mbt_chk_heat``. ``COMMIT_COUNT`` counts completed commits and wraps.

11.4 Enable
-----------

An ``ENABLE`` command starts a validation of the static and shadow sets
(section 11.6). When it passes, the unit does the following at one clock
edge, so that in the next cycle:

* ``mbt_reg_enable`` is high and ``mbt_reg_cfg_load`` is high for exactly
  this cycle;
* every ``mbt_reg_drv_*`` output holds the newly computed constants and every
  ``mbt_reg_shd_*`` and ``mbt_reg_cfg_*`` output holds the validated value;
* ``mbt_reg_hist_clear`` is high for this cycle when this is the first enable
  since reset, or when N, the active kV, min or max differ from the values
  loaded at the previous successful enable;
* ``mbt_reg_heat_init`` is high for this cycle only at the first enable since
  reset.

The anode heat is never initialized again after the first enable, because
the real anode keeps its heat across scans whatever kV or N is chosen. A
history clear resets only the budget and slew history of limiter and
checker.

When the enable validation refuses, the block stays disabled, ``VAL_RESULT``
holds the reasons, ``INT_STATUS.ENABLE_REF`` is set and ``MBT_EVT_ENABLE_REF``
is logged with the reasons in its data.

A ``DISABLE`` command clears ``mbt_reg_enable`` at the edge that ends its
decision cycle. It also drops an armed commit that is not attached in that
cycle, and aborts a running validation, which then ends without any result,
event or change of ``VAL_RESULT``.

11.5 Commit
-----------

A ``COMMIT`` command while enabled starts a validation of the shadow set
against the active static set. When it passes, ``mbt_reg_drv_*`` take the new
constants and ``mbt_reg_commit_armed`` rises at the same edge. When it
refuses, nothing is armed, ``INT_STATUS.COMMIT_REF`` is set and
``MBT_EVT_COMMIT_REF`` is logged with the reasons.

Angle offers the first view of each rotation on ``mbt_ang_commit_slot``
(section 10.4.7). The armed commit is attached to it in a cycle in which
``mbt_ang_commit_slot`` and ``mbt_reg_commit_armed`` are both high, called
the attach below. The register unit forms this AND itself, and angle marks
the record from the same AND in the same cycle, not from an earlier one, so
that no record is marked after a cancel or disable has dropped the commit.
At the edge that ends the attach cycle ``mbt_reg_commit_armed`` falls and the
commit becomes attached. The link
pulses ``mbt_glk_commit_done`` when the marked record enters its queue. At the
edge that ends that cycle the commit completes: ``STATUS.ATTACHED`` falls, the
shadow set and the derived constants are unlocked, ``COMMIT_COUNT`` advances,
``INT_STATUS.COMMIT_DONE`` is set and ``MBT_EVT_COMMIT_DONE`` is logged.

From the passing validation until the commit completes, is cancelled or is
refused by the heat check of section 11.5.1,
``mbt_reg_shd_*`` and ``mbt_reg_drv_*`` do not change, because shadow writes
are refused and no other validation can start. An attached commit cannot be
cancelled. It stays attached, and the shadow set stays locked, until
``mbt_glk_commit_done``, also when the block is disabled in between, so every
unit runs the same set from the marked view on. The architecture let a cancel
or a disable drop the commit at any time before completion. Between the
attach and the completion that left angle on the new set while limiter and
checker could load an unvalidated one, because the shadow set was writable
again.

11.5.1 Heat check while armed
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A new heat limit must hold where the new set first applies, which is the heat
test of the marked record in limiter and checker. When the anode heat H before
that test is at most the new limit L, min meets the exact heat test, because
validation has checked heat(min) <= cool (section 11.6.1) and δ is
non-decreasing (limiter section 10.8.3). The records ahead of the marked one
keep adding heat after the commit has been validated, so a limit that passed
the validation can be too low by the time the commit is attached. The unit
therefore checks the heat in every cycle while the commit is armed.

The check applies only to a commit that lowers the limit, where L is below
the limit in force. The limit in force is ``HEAT_LIMIT`` of the latest
passing enable or of the latest attached commit, whichever came last, and
the unit keeps a copy of it, loaded at the edge that ends the cycle in which
an enable passes or the attach takes place. A commit whose L is
at or above the limit in force needs no check, because limiter and checker
keep H at or below the limit in force on every record ahead of the marked
one, so H <= L holds at the marked record. Without this rule no commit could
pass while the heat cap binds, whatever it changed.

In every cycle y the unit forms the heat check

    P(y) + M > L

where P(y) is the larger of ``mbt_lim_heat`` and ``mbt_chk_heat`` in cycle y,
L is ``HEAT_LIMIT`` of the shadow set and M is the heat margin formed by the
latest validation (section 11.6.2). The check is false in every cycle in
which L is at or above the limit in force. The result is registered, so the
check formed in cycle y − 1 acts in cycle y. When that check holds and a commit
that passed its validation was neither attached nor dropped before cycle y,
the commit is refused as follows:

* ``mbt_reg_commit_armed`` and ``STATUS.ARMED`` are low in cycle y, so the
  commit cannot be attached in that cycle, and every APB decision of cycle y
  sees no armed commit.
* At the edge that ends cycle y nothing stays armed, ``VAL_RESULT`` becomes
  0x0003_0800 (reason bit 11 alone, commit, ended),
  ``INT_STATUS.COMMIT_REF`` is set and ``MBT_EVT_COMMIT_REF`` is logged with
  data 0x0000_0800.

The shadow set is unlocked from cycle y on. ``mbt_reg_drv_*`` keep the values
of the refused commit, as after a cancel, and no unit loads them before the
next passing validation. The validation itself forms the check of cycle 150
for its result (section 11.6.1), and from cycle 152, the first armed cycle,
the check of the previous cycle decides, so no cycle between the checks of
the validation and the attach goes unchecked. The event slot of the
validation refusal is always free at such a refusal, because it was last
filled before the passing validation started, at least 152 cycles earlier.

The margin counts the records ahead of the marked one whose heat can still be
missing from P when the check that allows the attach is formed, and each adds
at most heat(max). It is M = ``MBT_REG_HEAT_RECORDS`` · heat(max) with
heat(max) = (kV * max * k_heat) >> s for the active kV entry. The count
follows from the design latencies, with the last sample beat of a view in
cycle t (microarchitecture section 1):

* the attach takes place in stage s9 of the record, in cycle t + 11;
* the record leaves the checker in t + 87 in the default build and in t + 83
  in the minimum build, where the z reference takes 1 cycle and the join
  waits for the metric;
* H of limiter and checker takes the heat of that record at the edge ending
  three cycles later, so P shows it from t + 91 (default) or t + 87 (minimum).

A record therefore reaches P 80 cycles (default) or 76 cycles (minimum) after
it passed s9. In the minimum build a view cut short by TLAST takes 77 cycles,
because its CLOSE leaves ingest one cycle later. An attach in cycle a is
allowed by the check of cycle a − 1. A record k places ahead of the marked one
passed s9 at least 21 · k cycles before a, because the shortest accepted view
is 21 beats, so its heat can be missing from P(a − 1) only when 21 · k is at
most that distance. This holds for k = 1, 2 and 3 and not for k = 4 (84
cycles), so ``MBT_REG_HEAT_RECORDS`` is 3 in both builds. The count stays
valid while every record reaches P within 83 cycles of s9, which leaves 3
cycles for a view whose join waits for a late metric. The bound checker of the
top level (``a_heat_records``) checks the count at every record in s9, and the
test plan composes the bound from the proved unit latencies. A final setpoint
is at most max, and δ(H) <= H, so each of these records raises H by at most
heat(max). Cooling is left out of the margin, which only makes it larger than
needed.

11.5.2 Requests in one cycle
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The following table gives the outcome when requests meet in one cycle. A
request in the decision cycle of an access meets the other request when the
other is present in that same cycle. A heat refusal in cycle y is the
refusal of section 11.5.1, decided from the check of cycle y − 1.

===============================================  ===============================================
Requests in one cycle                            Outcome
===============================================  ===============================================
``CANCEL`` and the attach                        the attach wins, the cancel is refused (code 5)
``DISABLE`` and the attach                       the block is disabled and the commit stays
                                                 attached
``DISABLE`` and a commit validation passing      the disable wins, nothing is armed, no event
``DISABLE`` and an enable validation passing     the disable wins, the block stays disabled
shadow write or ``COMMIT`` and                   refused, the unlock takes effect in the next
``mbt_glk_commit_done``                          cycle
``HIST_CLEAR`` or static write and               decided on the state before the edge
a drain condition change
heat refusal and the attach                      cannot meet, no commit is armed in
                                                 cycle y
failing check of cycle y and                     the attach wins, the commit is attached and
the attach in cycle y                            the check has no effect
heat refusal and ``CANCEL``                      the heat refusal stands, the cancel is
                                                 refused (code 5)
heat refusal and ``DISABLE``                     the disable wins, the block is disabled and
                                                 the commit dropped, no event, ``VAL_RESULT``
                                                 unchanged
heat refusal and ``COMMIT`` or a shadow write    both take effect, the command starts a new
                                                 validation and the write is accepted
===============================================  ===============================================

11.6 Validation
---------------

11.6.1 Checks
~~~~~~~~~~~~~

Validation checks a register set and computes the derived constants. An
enable validation uses the static and shadow registers. A commit validation
uses the shadow registers and the static set that is active. In the formulas
below, kV, min and max are the active kV entry, N is ``NVIEWS``, fb is
``FALLBACK`` and all arithmetic is exact on unsigned integers. The heat terms
are:

* heat(m) = (kV * m * k_heat) >> s, a 40-bit product shifted right by s;
* cool = (heat_limit * k_cool) >> 32, a 64-bit product shifted right by 32.

The following table gives every refusal reason. All checks are evaluated
and every failing reason is reported. A set passes when no bit is set.

===  ============================  =======  =====================================================
Bit  Reason                        Applies  Refused when
===  ============================  =======  =====================================================
0    ``MBT_REF_MIN_MAX``           both     min > max
1    ``MBT_REF_MIN_POWER``         both     kV * min > power_cap
2    ``MBT_REF_MIN_HEAT``          both     heat(min) > cool
3    ``MBT_REF_MIN_BUDGET``        both     N * min > budget
4    ``MBT_REF_FB_RANGE``          both     fb < min or fb > max
5    ``MBT_REF_FB_POWER``          both     kV * fb > power_cap
6    ``MBT_REF_FB_HEAT``           both     heat(fb) > cool
7    ``MBT_REF_FB_BUDGET``         both     N * fb > budget
8    ``MBT_REF_HEAT_LOWERED``      none     never set, replaced by bit 11
9    ``MBT_REF_BUDGET_LOWERED``    both     the history is kept and budget < history budget
10   ``MBT_REF_STATIC_RANGE``      enable   a static field outside the range below
11   ``MBT_REF_HEAT_BELOW``        both     present heat + M > heat_limit
12   ``MBT_REF_NOT_DRAINED``       enable   not drained, or a commit attached
13   ``MBT_REF_ECG_FLOOR``         both     ECG floor above 0x8000
14   ``MBT_REF_ECG_WINDOW``        both     ECG window start equal to its end
15   ``MBT_REF_ECG_RAMP``          both     2 · ramp above 2^16 − ((end − start) mod 2^16)
===  ============================  =======  =====================================================

Bits 13 to 15 are checked only when ``ECG_ON`` is 1, the ECG enable is on and
``ECG_GATE`` bit 0 is set in the set being validated (section 10.11.12).
Otherwise they are never set, whatever the ECG window registers hold.

The static ranges are: 16 <= NCH <= 1,024, 1 <= NRG <= 8, NCH * NRG <= 8,192,
600 <= N <= 4,800 with N even, 1 <= d <= 256, kV >= 1, k_heat >= 1,
ack deadline >= 1 and view period >= 21. kV = 0 and k_heat = 0 are refused
because the derived constants divide by them.

The present heat is the larger of ``mbt_lim_heat`` and ``mbt_chk_heat`` in
cycle 150 of the validation, the cycle in which the checks are evaluated
(section 11.6.3). At the first enable after reset it is ``HEAT_INIT``
instead, because that is the heat the limiter and checker will load. M is the
heat margin of section 11.6.2, 0 at an enable. At a commit whose
heat_limit is at or above the limit in force (section 11.5.1) bit 11 is
never set. The drain condition for
``MBT_REF_NOT_DRAINED`` is sampled at the edge that starts the validation.
The architecture refused a heat limit that was lowered over a kept history.
That rule is replaced by the comparison with the present heat, because the
heat now carries over every history clear and the present heat is what makes
min infeasible.

An enable needs no margin. It passes only when the block had drained at its
start, so every accepted view has reached the link and its heat is added
long before cycle 150, and no view is accepted while the block is disabled.
From cycle 150 to the first record of the scan the heat can only cool. The
present heat was sampled at the start of the validation before, which let an
enable decided before the heat of the last view was added pass against a
heat that was too low. A commit runs while records are in flight, so its
check carries the margin and is repeated in every cycle while the commit is
armed (section 11.5.1).

The history is kept (``STATUS.HIST_KEPT``) from a successful enable until a
``HIST_CLEAR`` command or reset. The history budget is the budget loaded at
the latest successful enable, raised to the budget of each commit when that
commit attaches. ``MBT_REF_BUDGET_LOWERED`` is checked at enable only when the
history is kept and this enable will not pulse ``mbt_reg_hist_clear``. At a
commit the history is always kept, so a commit can never lower the budget.

11.6.2 Derived constants
~~~~~~~~~~~~~~~~~~~~~~~~

The following table gives the derived constants. Division is by restoring
shift-subtract, so every quotient is the floor.

==========================  =====  ==========================================
Output                      Width  Value
==========================  =====  ==========================================
``mbt_reg_drv_pcap_ma``     16     min(floor(power_cap / kV), 0xFFFF)
``mbt_reg_drv_heat_recip``  48     floor(2^40 / (kV * k_heat))
``mbt_reg_drv_nom_incr``    32     floor(2^32 / N), counts with 12 fraction bits
``mbt_reg_drv_window``      12     N / 2
``mbt_reg_drv_ecg_slope``   32     floor((2^15 − F) · 2^16 / W), F the ECG
                                   floor and W the ECG ramp
==========================  =====  ==========================================

The slope K is 0 when W is 0, and also when F is 2^15 or more, which only a
set with gating off can hold. It is 0 at every validation when ``ECG_ON`` is 0.

The derived registers are written only by a passing validation, at the edge
that raises ``mbt_reg_enable`` or ``mbt_reg_commit_armed``. They reset to zero.

The heat margin M is formed by every validation from the active kV entry and
the static heat coefficients, and is held until the next validation forms it
again. Its inputs cannot change from the start of the validation until an
armed commit is attached or dropped, which covers every use of M. It is
internal and cannot be read. The following table gives its value.

==========================  =====  ==========================================
Value                       Width  Formed as
==========================  =====  ==========================================
heat(max)                   40     (kV * max * k_heat) >> s
M, commit validation        42     ``MBT_REG_HEAT_RECORDS`` * heat(max)
M, enable validation        42     0
==========================  =====  ==========================================

The count of 3 records and its derivation are given in section 11.5.1.

11.6.3 Sequencer
~~~~~~~~~~~~~~~~

The sequencer starts at the edge that ends the decision cycle of the command.
It forms the small products (kV * min, kV * fb, N * min, N * fb, NCH * NRG,
kV * k_heat) in one cycle, then runs three rounds. Each round loads the
multiplier and the divider together, runs 48 divider steps and collects both
results. A product whose multiplier operand is k_heat or max takes 16
multiplier steps, and heat_limit * k_cool takes 32. The rounds compute
kV * min * k_heat and then kV * k_heat * max with power_cap / kV,
kV * fb * k_heat with 2^40 / (kV * k_heat), and heat_limit * k_cool with
2^32 / N. The first round loads the multiplier again when its first product
is complete, so heat(max) is ready from cycle 52 and adds no cycle to the
validation. Two more cycles collect the last results and evaluate the checks
in cycle 150. The ECG slope K has a 32-step divider of its own, loaded with
the first round and stepped in its first 32 cycles, so it adds no cycle and
``MBT_REG_VAL_LAT`` and the heat check of section 11.5.1 are unchanged. The register set cannot change while the sequencer runs,
because every write that it reads is refused. ``STATUS.VBUSY`` is high from
the cycle after the decision cycle. The result takes effect at the edge that
ends cycle ``MBT_REG_VAL_LAT`` (151) counted from the decision cycle as cycle
0. A refusal would wait while its event slot is occupied, but the slot is
always free by then (section 11.8). ``STATUS.VBUSY`` is low from the next
cycle.

11.7 History clear and safe-state clear
---------------------------------------

``HIST_CLEAR`` pulses ``mbt_reg_hist_clear`` for one cycle in the cycle after
its decision cycle. Limiter and checker clear their budget and slew history
with the static set present then. The history is no longer kept, so the
next enable may lower the budget.

``SAFE_CLEAR`` pulses ``mbt_reg_safe_clear`` for one cycle in the cycle after
its decision cycle. The checker owns the safe state and decides the outcome.

11.8 Events
-----------

Each event has a code (8 bits), a sequence number (16 bits) and data (32
bits). Ingest, limiter, checker and link each raise at most one event per
cycle. The limiter raises at most one per record and therefore at most four
in any 21 consecutive cycles. Ingest and link keep that rate only while the
DAS and the generator follow their protocols. A DAS that ends a packet on
every beat makes ingest raise ``MBT_EVT_RUNT`` in every cycle (section
10.1), and a generator that returns an ack in every cycle makes the link
raise ``MBT_EVT_ACK_UNKNOWN`` or ``MBT_EVT_ACK_LATE`` in every cycle
(section 10.10.5). The ECG unit raises at most one event per cycle and at
most two in any 64 consecutive cycles (section 10.11.11). Its events carry
no sequence number, and the register unit gives each the
``mbt_ing_seq_next`` of the cycle in which ``mbt_ecg_evt_valid`` is high.
The register unit raises its own events, listed below. Their sequence number
is ``mbt_ing_seq_next`` in the cycle the event is raised.

==========================  ============================================================
Own event                   Data
==========================  ============================================================
``MBT_EVT_APB_REF``         15:0 ``PADDR``, 16 ``PWRITE``, 19:17 refusal code
``MBT_EVT_ENABLE_REF``      15:0 refusal reasons
``MBT_EVT_COMMIT_REF``      15:0 refusal reasons
``MBT_EVT_COMMIT_DONE``     ``COMMIT_COUNT`` after the increment
``MBT_EVT_ROT_CLOSE``       ``STAT_ROTATIONS`` after the increment, section 11.13.5
==========================  ============================================================

The following table gives the event codes and the section that defines when
each event is raised and what its data holds. Code 0x00 marks an empty
entry. Code 0x0E is reserved and never raised, because a reduced safe
setpoint is reported in the record's ``FLAGS.SAFE_REDUCED`` only.

====  ==========================  ======  ==================
Code  Event                       Source  Section
====  ==========================  ======  ==================
0x01  ``MBT_EVT_CRC_FAIL``        ing     10.1
0x02  ``MBT_EVT_FRAME_ERR``       ing     10.1
0x03  ``MBT_EVT_RUNT``            ing     10.1
0x04  ``MBT_EVT_CAP_CUT``         lim     10.8
0x05  ``MBT_EVT_SAFE_ENTRY``      chk     10.9.7
0x06  ``MBT_EVT_ACK_UNKNOWN``     glk     10.10
0x07  ``MBT_EVT_ACK_LATE``        glk     10.10
0x08  ``MBT_EVT_RESEND``          glk     10.10
0x09  ``MBT_EVT_COMMIT_REF``      reg     11.5
0x0A  ``MBT_EVT_APB_REF``         reg     11.2
0x0B  ``MBT_EVT_COMMIT_DONE``     reg     11.5
0x0C  ``MBT_EVT_ENABLE_REF``      reg     11.4
0x0D  ``MBT_EVT_SAFE_CLEAR``      chk     10.9.7
0x0F  ``MBT_EVT_CHK_FAIL``        chk     10.9.7
0x10  ``MBT_EVT_ROT_CLOSE``       reg     11.13.5
0x11  ``MBT_EVT_ECG_SUSPEND``     ecg     10.11.11
0x12  ``MBT_EVT_ECG_CLEAR``       ecg     10.11.11
0x13  ``MBT_EVT_ECG_GATING``      ecg     10.11.11
====  ==========================  ======  ==================

Each of the four unit sources has its own 4-entry queue. The own events wait
in three one-entry slots (APB refusal, validation refusal, commit done) and
a two-entry rotation-close queue (section 11.13.5). The ECG events wait in a
two-entry queue that the own place serves as its fifth slot. One event per
cycle moves from a queue or slot into the 32-entry event FIFO, and a second
one from a full checker queue as given below. The mover is a round robin of
five places: the queues of ingest, limiter, checker and link, and the own
events. A place with nothing waiting is passed over, so an event moves in
every cycle in which one waits. The own place serves its slots in the order
commit done, rotation close, validation refusal, APB refusal, ECG. When it
serves a slot while another own event waits, its next turn starts at the
slot after that one, and once no own event waits it starts again at commit
done. A slot that refills in every turn therefore cannot hold the slots
behind it.

The ECG events share the own place rather than take a sixth place, so the
bounds of the four unit queues, the limiter's rate argument and the second
move of the checker's queue are those of a round robin of five places, as
without ECG gating. Only the own events wait one turn more.

The following table gives the longest wait, in cycles in which the event
waits without moving, whatever the sources raise and whatever software pops.
The ECG queue counts as an own slot.

==================================  =============  ===================
Waiting                             Longest wait   ``ECG_ON`` = 0
==================================  =============  ===================
a unit queue holding an event       4              4
the own place, any own event        4              4
an own event in its slot or queue   24             19
==================================  =============  ===================

An own event is served within five turns of the own place (four with
``ECG_ON`` at 0), and each turn comes within five cycles, so it moves at the
latest in the 25th cycle (20th) after it entered its slot. ``make
formal-reg.evt_queue.drops`` proves the three bounds, and ``make
formal-reg.evt_queue.drops_min`` the bounds with ``ECG_ON`` at 0. The
refusal event of an APB access therefore leaves its slot by the 25th cycle
(20th) after the decision cycle, and the next access has at most 24 wait
states (19) (section 11.2.1). Two validation results that refuse, counting
a heat refusal of an armed commit as one, are at least 151 cycles apart,
because each needs a validation of its own, so a validation result always
finds its slot free. An APB access and a validation result still wait while
their slot is occupied, so no refusal event is lost.

The limiter's queue moves at least four events in any 20 consecutive cycles
in which it holds one. At four events in any 21 cycles it never holds more
than three when an event arrives. If it was empty within the 20 cycles
before the arrival, at most three events arrived since then. Otherwise it
received at most three and moved at least four in those 20 cycles, so it
holds fewer events than 20 cycles earlier, when it held at most four. The
proof above checks the limiter's queue under this rate with every other
source free. Commit done events are at least a validation apart, and
rotation closes are spaced as section 11.13.5 gives, so neither is dropped
by its slot or queue.

An ECG event waits at most 24 cycles at the head of the ECG queue and at
most 25 behind the event ahead of it, so both events the queue holds arrived
within the last 50 cycles. A third arriving then would be the third in 64
cycles, so at the ECG unit's rate the ECG queue never overflows. The proof
above checks this with the ECG source free within its rate and every other
source free.

Under malformed input the queues of ingest and link can overflow. A source
that raises an event in every cycle while no other unit queue holds one is
granted in every cycle, so its queue does not overflow, but the FIFO fills
unless software pops in every cycle. Software pops at most once in three
cycles (section 11.2.1). When ingest and link raise an event in every cycle
together, each queue is served every other cycle, or every third while an
own event waits, and drops about every second event once it is full. The
following table lists the events that can be dropped before the FIFO and
the input that causes it.

=========================  ======  =====================================================
Event                      Source  Dropped by its unit queue when
=========================  ======  =====================================================
``MBT_EVT_RUNT``           ing     runts of 1 to 3 beats follow each other faster than
                                   the round robin serves the ingest queue
``MBT_EVT_FRAME_ERR``      ing     raised while such runts keep the queue full
``MBT_EVT_CRC_FAIL``       ing     raised while such runts keep the queue full
``MBT_EVT_ACK_UNKNOWN``    glk     acks follow each other faster than the round robin
                                   serves the link queue
``MBT_EVT_ACK_LATE``       glk     as ``MBT_EVT_ACK_UNKNOWN``
``MBT_EVT_RESEND``         glk     raised while such acks keep the queue full
=========================  ======  =====================================================

A queue is served in every cycle when it alone holds events, every other
cycle when two places wait, and every fifth cycle when all five do. Every
drop of a unit queue is counted in ``EVT_DROPS`` and sets
``INT_STATUS.EVT_OVERFLOW``, like a drop at the FIFO. Events of the limiter
and of the checker are never dropped before the FIFO, whatever the input,
and neither are the events of the ECG unit.
Note that a ``MBT_EVT_RESEND`` that the link overwrites in its own one-entry
buffer under acks in every cycle (section 10.10.5) never reaches the
register unit and is not counted.

A flood from ingest or link delays the own events by the bounds above and
no more. An access after a refused one then has at most 24 wait states (19
with ``ECG_ON`` at 0), and commit done, rotation close and ECG events still
find room in their slot or queue. In a full FIFO they are dropped and counted like every other event.

The checker is not bound by four events in 21 cycles either. Between two clears it raises at most
one ``MBT_EVT_SAFE_ENTRY`` for each of its six cause bits and one
``MBT_EVT_CHK_FAIL`` for each failing record, but every clear empties the
cause set and raises a ``MBT_EVT_SAFE_CLEAR`` of its own. Clears can be
written every three cycles, so with new causes between them the checker
raises an event in every cycle for as long as the clears go on. Six causes
in consecutive cycles and a check failure raise seven events in seven cycles
without any clear. While the other places are busy, its round-robin turn
drains one event in five cycles. A full checker queue therefore moves its
head in every cycle. In a cycle that the round robin grants to another
place, the head enters the FIFO as a second event, behind the first. The
checker raises at most one event per cycle, so its queue never overflows,
whatever the pattern of causes and clears and whatever the APB traffic. The
second move takes no turn from another place. ``make
formal-reg.evt_queue.drops`` proves both with every source free in every
cycle.

Events of one source keep their order in the FIFO. Events of different
sources can enter it in another order than they were raised. An event raised
in cycle t is counted in ``EVT_STATUS`` from cycle t + 2 at the earliest.

An event that moves while the FIFO is full is dropped, ``EVT_DROPS`` is
incremented (saturating at 0xFFFFFFFF) and ``INT_STATUS.EVT_OVERFLOW`` is set.
When two events move and the FIFO has room for one, the first is stored and
the checker's second is dropped. A unit queue that is full when its source
raises an event drops it the same way, which only the ingest and link queues
can do. A drop of the ECG queue would be counted the same way, but the rate
of the ECG unit rules it out. ``EVT_STATUS`` holds the fill count in
bits 5:0 and a copy of the overflow flag in bit 8.

Software reads ``EVT_HEAD`` and then ``EVT_DATA``. ``EVT_HEAD`` holds the
head's code in bits 7:0, its sequence number in bits 23:8 and in bit 31 a
valid bit that is 1 when the FIFO is not empty. Reading ``EVT_DATA`` returns
the head's data and pops the head at the edge that ends the decision cycle.
Reading it while the FIFO is empty returns zero and pops nothing. Only
``EVT_DATA`` reads pop. The following table gives the outcome of a push and a
pop at the same edge.

=================  ============================================================
FIFO before        Push and pop at one edge
=================  ============================================================
empty              the read returns zero, the event is stored, count 1
1 to 31 entries    the head is returned and removed, the event is stored
full (32)          the head is returned and removed, the event is stored, no drop
=================  ============================================================

With two events at one edge, the entry that the pop frees counts as room for
either of them, so a full FIFO stores the first event and drops the second.

Writing 1 to ``INT_STATUS.EVT_OVERFLOW`` clears the flag and ``EVT_DROPS``.
Reset empties the FIFO and every queue and slot.

11.9 Interrupt
--------------

``mbt_irq`` is registered and is high in the cycle after any bit of
``INT_STATUS`` is high together with its bit in ``INT_ENABLE``. The following
table gives the causes. Sticky bits are set by their cause and cleared by
writing 1. A cause and a clear of the same bit at one edge leave it set.

===  =================  ======  =========================================================
Bit  Cause              Kind    Set by
===  =================  ======  =========================================================
0    ``EVT_PENDING``    level   event FIFO not empty, writes ignored
1    ``EVT_OVERFLOW``   sticky  an event dropped
2    ``SAFE_ENTRY``     sticky  ``mbt_chk_safe`` rising (not the reset value)
3    ``COMMIT_DONE``    sticky  a commit completed
4    ``COMMIT_REF``     sticky  a commit validation refused
5    ``ENABLE_REF``     sticky  an enable validation refused
6    ``ROT_CLOSE``      sticky  a rotation of the statistics closed, section 11.13
===  =================  ======  =========================================================

11.10 Reset
-----------

During reset ``PREADY`` is low, the block is disabled, nothing is armed or
attached, every register and counter of the unit is zero, ``STATUS.FIRST`` is
1, and every pulse output is low. The safe-state edge detector starts as if
``mbt_chk_safe`` were high, so the safe state of reset raises no
``SAFE_ENTRY``. An APB transfer whose access phase is present in the first
cycle after reset is decided in that cycle.

11.11 Constants
---------------

The following table gives the timing constants of the unit. Cycle counts are
taken from the decision cycle as cycle 0 unless stated.

===========================  =====  ==============================================
Constant                     Value  Meaning
===========================  =====  ==============================================
register access wait states  1      decision cycle only
table read wait states       4      ``MBT_TAB_RD_LAT`` + 2
``MBT_REG_VAL_LAT``          151    validation result at the end of this cycle
``MBT_REG_HEAT_RECORDS``     3      records covered by the heat margin
``MBT_EVT_FIFO_DEPTH``       32     event FIFO entries
``MBT_EVT_SRC_DEPTH``        4      queue entries per unit source
``MBT_EVT_ECG_DEPTH``        2      ECG queue entries
event moves per cycle        1      2 while the checker's queue is full
event entry latency          2      raised in cycle t, counted from cycle t + 2
interrupt latency            1      ``mbt_irq`` follows ``INT_STATUS`` one cycle later
===========================  =====  ==============================================

11.12 Example scan
------------------

The following sequence configures and runs a scan at 120 kV, NCH = 64,
NRG = 4, N = 1,200 and d = 8. Every write must complete without
``PSLVERR``.

=====  ==============  ==============  ================================================
Step   Register        Value           Note
=====  ==============  ==============  ================================================
1      ``STATUS``      read            wait for DRAINED = 1, ENABLED = 0
2      0x8000 + 4i     table words     gain table, i = rg * 1024 + ch
3      0x4000 + 4i     table words     z reference, when ``ZREF_ON``
4      ``GEOMETRY``    0x0004_0040     NRG = 4, NCH = 64
5      ``NVIEWS``      1200
6      ``LOOKAHEAD``   8
7      ``KV_SEL``      0
8      ``KV0``         120
9      ``KV0_LIMITS``  0x3200_0140     min 20 mA, max 800 mA
10     heat, link      static values   ``HEAT_*``, ``ACK_DEADLINE``, ``VIEW_PERIOD``
11     shadow set      dynamic values  ``MA_REF`` to ``RB_COUNT``
12     ``INT_ENABLE``  0x3E            every sticky cause
13     ``CMD``         0x01            ENABLE
14     ``STATUS``      read            wait for VBUSY = 0, then ENABLED = 1
15     shadow set      new values      while ARMED = 0 and ATTACHED = 0
16     ``CMD``         0x04            COMMIT, then wait for COMMIT_DONE
17     ``CMD``         0x02            DISABLE at the end of the scan
=====  ==============  ==============  ================================================

A refused enable or commit leaves ``VAL_RESULT`` with the reasons. Events are
read by ``EVT_HEAD`` and ``EVT_DATA`` until the valid bit of ``EVT_HEAD`` is 0.
