=====================================================
Maybole-ATCM tube-current modulation controller
=====================================================

.. ===========================================================================
.. interface.rst : block specification, ports, formats and rules
.. ===========================================================================

1 Function
==========

Maybole-ATCM (``mbt_top``) reads a preview of every CT projection from the
DAS, predicts the attenuation of the view that lies d views ahead
(1 <= d <= 256), and sends the X-ray generator a tube-current setpoint for
that view over a byte-wide command link. Every setpoint is held inside the
current, power, anode-heat and per-rotation dose limits of the active
configuration, and an independent checker recomputes those limits before a
frame leaves the block. Any fault of the checks, the view stream or the
generator link puts the block in safe state, in which only the fallback
current is commanded until software clears it.

The block has one clock and one reset. It handles one preview sample per
cycle and one view record per accepted view. Views may follow each other as
closely as 21 cycles, the length of the shortest accepted packet.

The following diagram shows the units and the main data flow::

   preview ─► ing ─► log ─► red ──────────────► join ─► fit ─► mod ─► lim ─► chk ─► glk ─► command
               │                                 ▲                    ▲ │     ▲       ▲
               └─ record ─► ang ─► zrf ──────────┘                    └─┴─────┘       │
   readback ─────────────────────────────────────────────────────────────────────────┘
   APB ◄──► reg ─► configuration, tables, events, irq       safe_state ◄── chk
   ecg_trigger ─► ecg ◄── record from ang, weight to mod

2 Ports
=======

The following table lists every port of ``mbt_top``. Directions are seen from
the block. All inputs are sampled and all outputs change on the rising edge
of ``mbt_clk``, except ``mbt_ecg_trigger``, which is asynchronous and enters
through a synchronizer (section 10.11.2). Every output is driven from a
register, except ``mbt_prdata``, ``mbt_pready`` and ``mbt_pslverr``, which
follow the APB4 rules.

=====================  ====  =====  ===========================================
Port                   Dir   Width  Description
=====================  ====  =====  ===========================================
``mbt_clk``            in    1      clock, 333 MHz
``mbt_rst_n``          in    1      asynchronous reset, active low
``mbt_das_tvalid``     in    1      preview stream, AXI4-Stream
``mbt_das_tready``     out   1      high at all times outside reset
``mbt_das_tdata``      in    32     header, sample or CRC word
``mbt_das_tlast``      in    1      last beat of a packet
``mbt_rb_tvalid``      in    1      readback stream, AXI4-Stream
``mbt_rb_tready``      out   1      high at all times outside reset
``mbt_rb_tdata``       in    16     measured tube current, Q12.4 mA
``mbt_rb_tuser``       in    16     sequence number acknowledged
``mbt_psel``           in    1      APB4 completer
``mbt_penable``        in    1
``mbt_pwrite``         in    1
``mbt_paddr``          in    16     byte address
``mbt_pwdata``         in    32
``mbt_pstrb``          in    4
``mbt_pprot``          in    3      ignored
``mbt_prdata``         out   32
``mbt_pready``         out   1      low in reset and in wait states
``mbt_pslverr``        out   1      refused access
``mbt_cmd_tvalid``     out   1      command stream, AXI4-Stream, one byte a beat
``mbt_cmd_tready``     in    1      serializer ready, may stall
``mbt_cmd_tdata``      out   8
``mbt_cmd_tlast``      out   1      last byte of a frame
``mbt_irq``            out   1      interrupt, registered level, active high
``mbt_safe_state``     out   1      to the generator interlock, active high
``mbt_ecg_trigger``    in    1      R-wave trigger, asynchronous, active high
=====================  ====  =====  ===========================================

The following table lists the build parameters. Each is 1 in the default build
and 0 in the minimum build. A feature left out generates no logic and no RAM,
its registers read as zero and ignore writes, and the feature register says
so.

========================  ======================================================
Parameter                 Feature
========================  ======================================================
``ORGAN_WINDOW_ON``       angular organ-dose window, factor 1.0 when left out
``ZREF_ON``               scout z reference, factor 1.0 when left out
``OPPOSITE_ON``           opposite-view predictor, fit alone when left out
``BEAM_HARDENING_ON``     cubic water correction, p' = p when left out
``READBACK_ON``           readback monitor, acks and resends stay
``ECG_ON``                ECG gating, weight 1.0 when left out
========================  ======================================================

3 Clock and reset
=================

There is one clock domain. ``mbt_rst_n`` asserts asynchronously and is
released inside the block through a two-flop synchronizer, so the logic leaves
reset on the second rising edge after ``mbt_rst_n`` goes high.

While the logic is in reset, no port accepts a transfer: ``mbt_das_tready``,
``mbt_rb_tready`` and ``mbt_pready`` are low, ``mbt_cmd_tvalid`` is low and
``mbt_safe_state`` is high. Reset clears every control register and counter,
disables the block, empties every queue and the event FIFO, and sets the safe
state with cause RESET. RAM contents are not reset. The tables and rings are
never trusted without a write since the latest enable, and the counters of each
unit decide which entries are valid. The limiter and checker history and the
modelled anode heat are cleared, and the heat is loaded from the initial-heat
register at the first enable after reset.

In the first cycle after reset ends, both stream inputs are ready, an APB
access is served normally, and the command stream is idle. A packet whose
start was cut by reset is not accepted, because the block is disabled after
reset. The remainder of a packet that was in progress when reset asserted is
seen as a packet of its own after reset.

The block is timed at 333 MHz (3,000 ps) with the port budgets below, given
against a clock edge that reaches the registers around the block at the
same time as the block's own registers, within 60 ps. Every input is
driven as if by a ``BUFx2_ASAP7_75t_R`` cell and every output drives 4 fF.
``mbt_rst_n`` and ``mbt_ecg_trigger`` are asynchronous and carry no budget.

A value launched at one edge must be valid at the port by the time in the
first column and must not change before the time in the second, both after
that edge.

==================  ====================  ====================
Ports               Valid at the latest   Held at least
==================  ====================  ====================
inputs              900 ps                60 ps
outputs             840 ps                60 ps
==================  ====================  ====================

4 Preview stream
================

4.1 Packet format
-----------------

The DAS sends one packet per view, ended by TLAST. The following table gives
the beats of a packet with NCH channels and NRG row groups.

=================  =========================  ======================================
Beat               Word                        Bits used
=================  =========================  ======================================
0                  view number                 31:0
1                  gantry angle                19:0, 2^20 counts per revolution
2                  couch position              31:0, signed micrometres
3                  reference detector I0       23:0
4 to 3+NCH*NRG     samples                     23:0, row group outer, channel inner
4+NCH*NRG          CRC-32                      31:0
=================  =========================  ======================================

The CRC is zlib's crc32 over every byte of the header and sample words, each
word taken least-significant byte first. Unused upper bits are part of the
words and enter the CRC. NCH (16 to 1,024) and NRG (1 to 8) are static
registers.

4.2 Acceptance
--------------

Ingest tracks packet boundaries at all times outside reset. A packet is a
candidate when its first beat arrives while the block is enabled. At its last
beat a candidate is handled as follows:

* A packet shorter than 21 beats is a runt. It is dropped, counted and
  logged, takes no sequence number and yields no frame.
* Any other candidate is an accepted view. It takes the next sequence number
  and yields exactly one frame, unless its record is dropped on a full link
  queue (section 10.10.3).
* An accepted view whose length differs from 4 + NCH*NRG + 1 has a framing
  error. An accepted view of the right length whose CRC does not match has a
  CRC failure. Both are flagged ``PRED_ONLY``, their header is not trusted,
  and their setpoint is computed from prediction alone. Angle, view number
  and couch position of such a view are predicted from the previous views.
* Beats past the expected trailer are dropped up to TLAST.

A packet that started while the block was disabled is never accepted, even
if the block is enabled before it ends. The view watchdog can end an
unfinished candidate early, also after the block has been disabled, as
described in the ingest and checker sections.

5 Command link
==============

5.1 Frame format
----------------

The link sends one 16-byte frame per accepted view whose record is not
dropped (section 4.2), in view order. Bytes go out least-significant byte of
word 0 first, and TLAST marks byte 15. The following table gives the frame
layout.

=======  ======  =================================================
Bytes    Word    Content
=======  ======  =================================================
0-1      0       sequence number, 16 bits
2-3      0       flags, 16 bits
4-7      1       target view number, 32 bits
8-9      2       setpoint, Q12.4 mA
10-11    2       reserved, zero
12-15    3       zlib crc32 of bytes 0 to 11
=======  ======  =================================================

The sequence number counts accepted views from reset and wraps at 2^16. It
has no gap and no duplicate among new frames, except where a record is
dropped on a full queue (section 10.10.3), which puts the block in safe
state. The target view number is the view number of the accepted view plus
d, where the view number of a bad view is predicted.

5.2 Flags
---------

The following table gives the flag bits. Reserved bits are zero.

=====  ==================  ========================================================
Bit    Name                Set when
=====  ==================  ========================================================
0      ``PRED_ONLY``       the view failed its CRC or had a framing error
1      ``REF_ONLY``        neither the fit nor the opposite view was usable
2      ``SAFE``            the frame started while the block was in safe state, its
                           record was in the link queue when safe state began, or
                           its record saw safe state in limiter or checker
3      ``CAP_CUT``         a cap cut the command by more than the down slew allows
4      ``SAFE_REDUCED``    the safe setpoint is below the fallback current
5      ``RESEND``          the frame is a resend
6      ``CRC_BAD``         the view failed its CRC
7      ``FRAME_ERR``       the view had a framing error
8      ``ROT_START``       first view of a rotation
9      ``COMMIT``          the view carries a newly committed register set
10     ``OPP_USED``        the opposite view entered the prediction
11     ``FIT_USED``        the harmonic fit entered the prediction
15     ``ECG_REDUCED``     the ECG weight of the view was below 1.0 (section 10.11.9)
=====  ==================  ========================================================

5.3 Resend and ack
------------------

Each readback word acknowledges the frame whose sequence number is in TUSER.
A frame that is not acknowledged within the ack deadline after its last byte
is sent once more. The resend repeats the frame as it was first sent, with
``RESEND`` set and its CRC formed again. If safe state began in between, the
resend carries the lower of its setpoint and the fallback with ``SAFE`` set.
A resend whose ack does not arrive within the deadline after its own last
byte puts the block in safe state. New frames go before resends, and a frame
that has started is never cut. The link section gives the exact deadline
rules and the readback monitor.

6 Safe state
============

The checker holds the safe state. It is set by reset and by any cause in the
following table, and only a software clear resets it. Each cause sets
``mbt_safe_state`` within 8 cycles of its detection cycle.

====================================  ========  ===========================================
Cause                                 Unit      Detection cycle
====================================  ========  ===========================================
command above a recomputed cap        chk       the limiter's record valid
no accepted view for 1.5 periods      chk       the enabled watchdog passing 1.5 periods
backward angle                        chk       the record valid of the CRC-good view
readback out of tolerance             glk       the readback beat completing the count
ack missing after one resend          glk       the resend's deadline expiring
frame queue or ack table overflow     glk       the record that does not fit
reset                                 chk       leaving reset
====================================  ========  ===========================================

In safe state each record leaves the checker with the safe setpoint, which is
the fallback current reduced where needed so that the slew, heat and budget
limits still hold, and never below min. The link lowers every frame that
starts in safe state, and every record that was queued when safe state began,
to the lower of its setpoint and the fallback, with ``SAFE`` set.

Safe state is permanent for every setpoint that it touches. A record for
which safe state is high in any cycle from its slew reference read in the
limiter to the cycle in which it leaves the checker leaves with the safe
setpoint and ``SAFE`` set, even when a clear comes before it leaves. The slew
reference read by limiter and checker in a safe cycle is already the lower of
the reference and the fallback in that cycle, and the slew term of the safe
setpoint comes from the checker's reference as it stands when the setpoint is
formed. Limiter, checker and link switch to a new fallback in the same cycle.

A clear in the same cycle as a new cause leaves the block in safe state with
the new cause recorded. After a clear, setpoints follow the normal path again
from the slew reference, which is at or below the fallback. The setpoints of
consecutive new frames on the command link therefore obey the upward slew
limit across every safe entry, clear and commit, whatever cycle the clear
falls in.

Other errors are logged and counted without safe state: CRC failure, framing
error, runt, an ack for no outstanding frame, a late ack, a refused commit or
enable, and a refused APB access. A DAS or generator that repeats such an
error in every cycle can raise events faster than the event log takes them.
Those events are then dropped, and every drop is counted in ``EVT_DROPS``
and sets ``INT_STATUS.EVT_OVERFLOW``.

7 Configuration and commit
==========================

Registers are static or dynamic. Static registers and both tables can be
written only while the block is disabled and has drained, which means that
the record of every accepted view has reached the link, and limiter and
checker have finished the history update of the last one. Dynamic
registers are written to a shadow set. Enabling validates the static and
shadow sets together and, if they pass, loads them at once. A commit while
enabled validates the shadow set, is attached by angle to the first view of
the next rotation, and every unit switches to the new set at that view. While
the commit waits for that view, the register unit compares the present anode
heat, plus a margin for the views still ahead of it, with the new heat limit
in every cycle, and refuses the commit as soon as the limit is exceeded. Min
therefore meets the new heat limit at the view where it takes effect. The
comparison is made only when the new limit is below the limit in force,
because limiter and checker already hold the heat at or below that limit. The
register section gives the map, the validation rules, the heat check and the
outcome of every refused access.

8 Latency
=========

From the last sample beat of view k at the preview port to the first byte of
its frame at the command port, with ``mbt_cmd_tready`` held high, the latency
is at most 192 cycles in every build. For a view whose TLAST comes after its
trailer position, the latency counts from its TLAST beat. It includes waiting
for at most one frame or resend already on the link. The units' fixed
latencies are given in their sections and summed in the microarchitecture
document.

9 Concurrent requests
=====================

The following table gives the outcome wherever two requests meet on one
address or resource in the same cycle.

===============================================  ==============================================
Requests                                         Outcome
===============================================  ==============================================
APB table access while the block is enabled      refused with PSLVERR, the stream is not
or has not drained                               disturbed
shadow write while a commit is armed or          refused with PSLVERR and logged
attached
event push and pop in one cycle                  given in the register section
events of the checker and of other units in      a full checker queue moves a second event
one cycle                                        into the FIFO, none is dropped before it
ingest and link events in every cycle            each unit queue served every other cycle,
                                                 drops counted in ``EVT_DROPS``, given in
                                                 the register section
ack in the exact deadline cycle                  given in the link section
safe-state entry while a frame is on the link    the frame completes as formed when it
                                                 started; the next frame to start is lowered
software clear and a new cause in one cycle      the block stays in safe state, cause recorded
readback and frame write on the history RAM      given in the link section
commit and disable in one cycle                  given in the register section
heat check failing while a commit is armed,      given in the register section
with an attach, cancel or disable
ECG event and events of other sources in one     the ECG queue waits in the own place of the
cycle                                            round robin, none is dropped before the FIFO
R wave and a timer crossing in one cycle         the R-wave rules decide (section 10.11.5)
commit record and ``mbt_reg_cfg_load`` at the    the record takes the copies of its sample
ECG unit                                         cycle, the commit's own copies if it carries it
===============================================  ==============================================

10 Units
========

The sections below specify the function of each unit, bit for bit, with its
latency and initiation interval.

.. include:: spec/ingest.rst
.. include:: spec/log.rst
.. include:: spec/reduce.rst
.. include:: spec/angle.rst
.. include:: spec/zref.rst
.. include:: spec/fit.rst
.. include:: spec/modulation.rst
.. include:: spec/limiter.rst
.. include:: spec/checker.rst
.. include:: spec/link.rst
.. include:: spec/ecg.rst

11 Registers
============

.. include:: spec/registers.rst
.. include:: spec/statistics.rst
