.. ===========================================================================
.. link.rst : command link, acks, resends and readback monitor
.. ===========================================================================

10.10 Link
----------

The link (``mbt_glk``) turns each view record from the checker into one
16-byte command frame on the byte-wide command stream, unless the record is
dropped on a full queue (10.10.3). Records wait in a 4-entry queue. A frame
is formed in the cycle it starts, so the setpoint and flags it carries
reflect the safe state of that cycle. Every frame sent is kept, as sent, in a
16-entry ack table until the generator acknowledges it on the readback
stream. A frame not acknowledged within the ack deadline is sent once more,
and a frame whose second copy is not acknowledged within the deadline puts
the block in safe state. The readback monitor, present when ``READBACK_ON``
is 1, compares the measured current in each ack with the setpoint commanded L
frames earlier.

All cycle numbers count clock cycles, and cycle c+1 is the cycle after c. A
record arrives in the cycle ``mbt_chk_rec_valid`` is high. A byte is
transferred in a cycle with ``mbt_cmd_tvalid`` and ``mbt_cmd_tready`` both
high. A readback word is taken in a cycle with ``mbt_rb_tvalid`` and
``mbt_rb_tready`` both high. S denotes a 16-bit sequence number, and all
sequence arithmetic is modulo 2^16.

10.10.1 Ports
~~~~~~~~~~~~~

The following table lists the ports of ``mbt_glk`` beyond ``clk`` and
``rst_n``. Every output except the two offers is driven from a register,
``mbt_rb_tready`` by the reset synchronizer. The offers are decoded from
registers of the unit and are high while the first byte of a frame is
offered, whether or not ``mbt_cmd_tready`` is high. The register unit counts
a frame in a cycle in which an offer and ``mbt_cmd_tready`` are both high
(section 11.13.2).

============================  ====  =====  ==============================================
Port                          Dir   Width  Description
============================  ====  =====  ==============================================
``mbt_reg_cfg_load``          in    1      load active copies, one-cycle pulse
``mbt_reg_cfg_ack_deadline``  in    16     ack deadline D in cycles
``mbt_reg_cfg_loop_latency``  in    9      loop latency L in frames, 0 to 511
``mbt_reg_shd_rb_tol``        in    16     readback tolerance, Q12.4
``mbt_reg_shd_rb_count``      in    8      out-of-tolerance words to trip, 0 = off
``mbt_chk_safe``              in    1      safe state
``mbt_chk_fallback``          in    16     active fallback of the checker, Q12.4
``mbt_chk_rec_valid``         in    1      view record, one-cycle pulse
``mbt_chk_rec``               in    296    view record
``mbt_cmd_tvalid``            out   1      command stream
``mbt_cmd_tready``            in    1      command stream
``mbt_cmd_tdata``             out   8      command stream
``mbt_cmd_tlast``             out   1      last byte of a frame
``mbt_rb_tvalid``             in    1      readback stream
``mbt_rb_tready``             out   1      low in reset, high otherwise
``mbt_rb_tdata``              in    16     measured current, Q12.4
``mbt_rb_tuser``              in    16     acknowledged sequence number
``mbt_glk_cause``             out   8      safe-state causes, one-cycle pulses
``mbt_glk_commit_done``       out   1      commit record reached the link
``mbt_glk_seq_next``          out   16     sequence after the last record received
``mbt_glk_frame_new_offer``   out   1      first byte of a new frame offered
``mbt_glk_resend_offer``      out   1      first byte of a resend offered
``mbt_glk_ack_late``          out   1      ``MBT_EVT_ACK_LATE`` raised, one cycle
``mbt_glk_ack_unknown``       out   1      ``MBT_EVT_ACK_UNKNOWN`` raised, one cycle
``mbt_glk_rb_mismatch``       out   1      readback word out of tolerance, one cycle
``mbt_glk_evt_valid``         out   1      event, one-cycle pulse
``mbt_glk_evt_code``          out   8      ``MBT_EVT_*``
``mbt_glk_evt_seq``           out   16     sequence number of the event
``mbt_glk_evt_data``          out   32     event data
============================  ====  =====  ==============================================

The link uses four fields of the record: SEQ, TARGET, FLAGS and MAFIN.

10.10.2 Frame format
~~~~~~~~~~~~~~~~~~~~

A frame is four 32-bit words sent as 16 bytes, least-significant byte of word
0 first, with TLAST on byte 15. Byte i carries bits 8(i mod 4)+7 to
8(i mod 4) of word i/4. The words are given in the following table.

======  =============================  =====================================
Word    Content                        Source
======  =============================  =====================================
0       {flags[15:0], seq[15:0]}       FLAGS and SEQ of the record
1       target view number             TARGET of the record
2       {16'h0000, setpoint[15:0]}     MAFIN of the record, see 10.10.4
3       CRC                            zlib crc32 of bytes 0 to 11
======  =============================  =====================================

The CRC equals ``zlib.crc32`` of the 12 payload bytes. The link forms it with
``mbt_crc32_step`` as the bitwise complement of
step(step(step(32'hFFFFFFFF, word0), word1), word2), one step per cycle in the
three cycles after the frame starts, which is long before byte 12 is due.

The flags of a new frame are the record's FLAGS with ``MBT_FLG_RESEND`` and
bits 14:12 cleared, which is the record's FLAGS masked with
``MBT_FLG_SENT_MASK`` (0x8FFF) and without ``RESEND``. Bits 14:12 of a record
carry the limiter's bound code (section 10.8.5), which is used inside the
block only. Bit 15 (``ECG_REDUCED``) is sent as the record carries it, also
in frames lowered in safe state and in resends. Apart from
``MBT_FLG_COMMIT`` the link acts on no flag, so the record of a CRC-bad view
is sent like any other. A resend carries the words
of the frame as sent, with ``MBT_FLG_RESEND`` set and the CRC formed again.
The safe-state rules of 10.10.4 apply to both.

10.10.3 Queue and frame start
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A record arriving in cycle r enters the queue at the end of r, unless the
queue then holds 4 records and none leaves in r. Such a record does not fit.
It is dropped, and ``MBT_CAUSE_OVERFLOW`` is pulsed in cycle r+1. A dropped
record still counts for ``mbt_glk_seq_next`` and for the commit rules.

A record leaves the queue only when it starts as a frame, so while
``mbt_cmd_tready`` is low the queue fills behind the frame held on the link.
With the queue empty when ready falls, the first four records that arrive
from then on always fit, and the fifth is the first that can be dropped. The
fifth fits when the frame held on the link has sent its last byte in or
before the arrival cycle of the fifth record. At most 16 bytes of that frame
are left at the fall, so 16 cycles with ready high from the fall up to that
cycle are enough. Each record already queued at the fall takes one of the
four places. With q records queued at the fall and records at least s cycles
apart, ready can therefore stay low for (4 − q)·s − 15 cycles without a
drop. For an empty queue that is 65 cycles at the shortest record spacing of
20 cycles, and four view periods less 15 cycles for records one view period
apart. A resend that starts on an idle link holds it like any frame. When
the link is idle at the fall and no resend starts, the first record to
arrive starts as a frame at once, and one more record fits.

A dropped record was limited and checked, so its setpoint took its place in
the slew history. The next new frame can therefore exceed the last one sent
by the up slew of every view between them, which is the slew limit per view
with no command sent for the dropped views. The overflow puts the block in
safe state, so that frame carries at most the fallback unless the safe state
is cleared before it starts.

The link is free in a cycle when no frame is on it, or when the last byte of
the frame on it is transferred in that cycle. A frame starts in a cycle in
which the link is free, chosen in this order:

1. the record at the head of the queue, as a new frame,
2. otherwise the oldest frame whose resend is pending (10.10.5).

The oldest pending frame of cycle t is the first entry found in state PEND
at the start of t, searched from the table entry of the next new sequence
number upward, modulo 16. An entry that turns PEND in cycle c is thus a
candidate from cycle c + 1 on. If the ack that takes effect in t is for the
oldest pending frame, the ack cancels the resend and no frame starts in t
(10.10.5). A frame already on the link is never cut. The first byte of a
frame that starts in cycle t is offered in cycle t+1, and ``mbt_cmd_tvalid``
stays high until its last byte has been transferred. The contents of
``mbt_cmd_tdata`` and ``mbt_cmd_tlast`` hold while ``mbt_cmd_tready`` is low.

The following table gives the latency figures, in cycles from the record's
arrival cycle to the cycle its first byte is offered.

=========================================================  ==========
Condition                                                  Latency
=========================================================  ==========
queue empty and link idle (``MBT_GLK_LAT``)                2
a frame on the link, ``mbt_cmd_tready`` held high          at most 17
=========================================================  ==========

The second figure is 2 plus the 15 remaining bytes of a resend that started
in the record's arrival cycle. With records at least 20 cycles apart and the
ready held high, no record waits behind more than one frame, so 17 bounds
every record. The link sends one frame per 16 cycles (initiation interval
16), which is below the record spacing.

10.10.4 Safe state
~~~~~~~~~~~~~~~~~~

In every cycle in which ``mbt_chk_safe`` is high:

* a frame that starts carries min(setpoint, fallback) and has
  ``MBT_FLG_SAFE`` set,
* every record in the queue, and a record entering it, is reduced
  permanently to min(setpoint, fallback) with ``MBT_FLG_SAFE`` set,
* every frame held in the ack table is reduced in the same way.

The fallback is the checker's active copy (10.10.7). The safe state of a cycle
is the value of ``mbt_chk_safe`` in that cycle, and a frame starts one cycle
before its first byte is offered. Because the reduction is
permanent, a clear of the safe state never releases a setpoint that was
queued or outstanding at the time of the safe entry. Without it, a queued
800 mA record could follow a 100 mA safe frame straight after the clear and
break the upward slew limit. The ack table is reduced for the same reason,
because a resend after a clear would otherwise repeat an old high setpoint.
The model of 10.10.9 finds both cases when the rule is removed. A frame
already on the link when the safe state is entered is finished as it started.

10.10.5 Acks, deadline and resend
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A new frame with sequence number S takes table entry S mod 16 in the cycle it
starts. If that entry still holds an outstanding frame (state WAIT1, PEND or
WAIT2 after the ack and expiry of that cycle), the table overflows. The old
frame is evicted, the new one takes the entry and ``MBT_CAUSE_OVERFLOW`` is
pulsed in the next cycle. An entry in any other state is reused silently.

An ack taken on the readback port in cycle t_A takes effect in cycle t_A + 1.
The deadline of a copy whose last byte is transferred in cycle t_L expires in
cycle t_L + D + 1, the cycle after the exact deadline cycle t_L + D. An ack
taken up to and including cycle t_L + D takes effect at the latest together
with the expiry, is applied first and is on time. An ack taken in cycle
t_L + D + 1 or later arrives after the expiry. A state change made in cycle c
holds from cycle c + 1. Each table entry has one of the states in the
following table.

=========  ==============================================================
State      Meaning
=========  ==============================================================
FREE       no frame, or a frame that is acknowledged
WAIT1      sent once, awaiting the first deadline
PEND       first deadline expired, resend not yet started
WAIT2      resend started, awaiting the second deadline
ACKRS      acknowledged after its resend started, one more ack may follow
GONE       second deadline expired, frame given up
=========  ==============================================================

The first deadline expiring moves WAIT1 to PEND. The second moves WAIT2 to
GONE and pulses ``MBT_CAUSE_ACK`` in the next cycle, t_L + D + 2. The expiry
cycle is the detection cycle of the ack cause. A resend that starts moves PEND
to WAIT2. The timers of the other states do not run.

An ack for sequence number S looks at entry S mod 16. It matches when the
entry is not FREE and holds exactly S. When an ack, an expiry and the start of
a resend meet on one entry in one cycle, they are applied in that order. The
outcome of an ack, given the state at the start of the cycle in which it takes
effect, is shown in the following table.

=================  ===============  ==============  =============================
Entry              Next state       Compared (rb)   Event
=================  ===============  ==============  =============================
WAIT1 or PEND      FREE             yes             none
WAIT2              ACKRS            yes             none
ACKRS              FREE             no              none
GONE               GONE             no              ``MBT_EVT_ACK_LATE``
no match           unchanged        no              ``MBT_EVT_ACK_UNKNOWN``
=================  ===============  ==============  =============================

An ack in PEND cancels the resend. The first copy's deadline expires in
t_L + D + 1, and on an idle link with an empty queue the resend starts in
t_L + D + 2 and offers its first byte in t_L + D + 3. The following table
gives the outcome of the first copy's ack by the cycle in which it is taken.

=======================  =====================================================
Ack taken                Outcome
=======================  =====================================================
up to t_L + D            on time, no resend
t_L + D + 1              PEND, the ack cancels the resend in its start cycle
t_L + D + 2              the resend has started, it is still sent and the
                         entry goes to ACKRS
=======================  =====================================================

An ack for the resend taken up to t_L + D after the resend's last byte is on
time. One taken in t_L + D + 1 is late, ``MBT_CAUSE_ACK`` is high in
t_L + D + 2 and the block is put in safe state.

The events are listed in the following table. ``evt_seq`` is the sequence
number concerned and the data word is {16'h0000, S}.

=========================  ================================
Event                      Raised by
=========================  ================================
``MBT_EVT_ACK_UNKNOWN``    an ack that matches no entry
``MBT_EVT_ACK_LATE``       an ack for a GONE entry
``MBT_EVT_RESEND``         the start of a resend
=========================  ================================

An ack event leaves in cycle t_A + 2. A resend event that starts in cycle t
waits in a one-entry buffer and leaves in the first cycle from t + 2 on in
which no ack event leaves. A resend event still waiting when the next resend
starts is overwritten. That needs ack events in every cycle for the 16 cycles
of a frame, which only a faulty generator can send.

10.10.6 Readback monitor
~~~~~~~~~~~~~~~~~~~~~~~~

The monitor keeps the setpoint of every frame in a 1,024 x 16 history
(``mbt_ram_sp``) at address S mod 1,024. It writes the setpoint that frame S
carries when it starts as a new frame, and for a record dropped on queue
overflow the setpoint it would have carried. It reads the history at address
(S − L) mod 1,024 once for each ack that is compared.

At 16,384 bits the history is above the 4,096-bit limit up to which the RAM
wrapper keeps an array in flops, so it is placed in one ASAP7
``fakeram7_2048x39`` macro, of which it uses 1,024 words and 16 bits. The
architecture describes the history as small enough for flops. That is not
followed, because a 512-entry history cannot hold frame S − L for L above
492 while up to 20 later records are held by the link, and 1,024 entries in
flops would cost far more area than the macro. The depth is a power of two,
so the addresses stay a plain modulo.

The ack of frame S is compared only when all of the following hold:

* the ack is marked compared in 10.10.5,
* ``READBACK_ON`` is 1 and the active count is not 0,
* at least L records arrived between the last ``mbt_reg_cfg_load`` and record
  S (so frame S − L exists and was written since the load),
* fewer than 1,024 − L records arrived after record S by the time its ack is
  taken (so the entry of S − L has not been overwritten).

Before frame S − L exists the word is therefore not compared, and it leaves
the count unchanged. For every L from 0 to 511 the last condition holds
while neither the queue nor the ack table overflows, because at most 16
frames are outstanding and 4 records queued, so every word is compared. Only
records dropped on queue overflow, which puts the block in safe state, can
push an entry out early, and such a word is skipped rather than compared with
the wrong entry. The check uses the 16-bit sequence difference, so it holds
while fewer than 65,536 records arrive during the wait for one ack, which
takes a command link stalled for over a million cycles.

A compared word is out of tolerance when the magnitude of measured minus
reference exceeds the tolerance, with the 17-bit exact difference of the
unsigned 16-bit values. An out-of-tolerance word increments the count of
consecutive bad words, and a compared word within tolerance resets it to 0.
Words not compared leave it unchanged. When the count reaches the active
count, ``MBT_CAUSE_READBACK`` is pulsed and the count restarts at 0. The
count is cleared by reset and by ``mbt_reg_cfg_load``.

The history has one port. When a write and a read fall in the same cycle the
write is done and the read waits. Reads that wait are kept in order in a
4-entry FIFO and done in the next cycles without a write. Writes are at least
16 cycles apart except that a drop write can precede a frame write by one
cycle, and at most 16 frames are outstanding, so no more than two reads ever
wait. The readback beat that completes the count is the detection cycle of
the readback cause. The cause bit is high in cycle t_A + 4, or up to t_A + 6
when the read waits.

With ``READBACK_ON`` at 0 the history, the FIFO and the count are not built,
the readback cause is never raised, and acks, resends and their events work
as above.

10.10.7 Configuration and commit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The link keeps active copies of the tolerance and the count. They are loaded
from the shadow set in the cycle ``mbt_reg_cfg_load`` is high and in the
arrival cycle of a record with ``MBT_FLG_COMMIT`` set, and that record is
already compared with the new values. D and L are static and read directly.
``mbt_reg_cfg_load`` also restarts the readback monitor. The count of
consecutive bad words and the count of records since the load are cleared,
so no record held by the link at that point is compared.

The link keeps no copy of the fallback. It uses the checker's active copy
(``mbt_chk_fallback``), which limiter and checker load at the edge after
``mbt_reg_cfg_load`` and when the COMMIT record enters the checker, six
cycles (``MBT_CHK_LAT``) before it reaches the link. All three units thus
switch to a new fallback in the same cycle, and the COMMIT record is reduced
with the new fallback when it arrives in safe state. A link that loaded its
own copy on arrival would lower the frames queued behind a resend with the
old fallback while the checker already forms safe setpoints with the new
one, so two consecutive frames could differ by more than the up slew when a
commit raises the fallback during safe state.

``mbt_glk_commit_done`` is pulsed in cycle r+1 for a record with
``MBT_FLG_COMMIT`` that arrives in cycle r, also when it is dropped on
overflow, so that a commit can never stay pending. ``mbt_glk_seq_next`` is
SEQ + 1 of the last record that arrived, from cycle r+1. It is 0 after
reset.

10.10.8 Reset
~~~~~~~~~~~~~

Reset empties the queue and the ack table, ends any frame on the link,
holds ``mbt_cmd_tvalid`` and ``mbt_rb_tready`` low, and clears the active
copies, the count and ``mbt_glk_seq_next``. The history contents are not
reset and are never read for a frame not written since the last load.
A record in the first cycle after reset is taken normally.
``mbt_rb_tready`` is the synchronized reset itself, which comes from a flop,
so it is high from the first cycle after reset and a readback word offered
in that cycle is taken in it.

10.10.9 Protocol model
~~~~~~~~~~~~~~~~~~~~~~

The ack, deadline and resend rules were checked with a Murphi model before
the RTL was written (``make model``, rumur). The model has 4 frames, a
2-entry ack table indexed by sequence modulo 2, so frames collide on an
entry, a 2-entry queue, and two messages in flight in each direction. It can
drop up to 3 frames or acks, enter the safe state from elsewhere and clear it
from software. Deadlines expire at any point, which covers both outcomes of
an ack in the deadline cycle. The generator acks every copy it receives, and
a message that a state does not expect is an error. The model checks that
new frames go out in sequence order with gaps only for dropped records, that
no frame without the resend flag reaches the generator twice, that no ack is
taken for a frame the generator has not received, that every frame is
received or reported through a cause, that no frame above the fallback
leaves after a safe entry for a record held at that entry, and that the link
never deadlocks. It explores 4.7 million states in under a minute without
error.

The following decisions came from the model. For each, the model was run with
the rule removed, it reported the failing case given, and the case became a
unit test.

==================================  ==========================================  ========================
Rule                                Failing case without it                     Test
==================================  ==========================================  ========================
Queue reduced at safe entry         record queued high, safe entry, clear,      ``glk_safe``
                                    frame sent high
Ack table reduced at safe entry     frame sent high, deadline, safe entry,      ``glk_safe``
                                    clear, resend sent high
Ack matched on the full sequence    frame 2 evicts frame 0, the ack of 0 is     ``glk_overflow``
                                    taken for 2, which was never received
ACKRS state after a resend          ack of the first copy and of the resend,    ``glk_deadline``
                                    the second is unexpected
==================================  ==========================================  ========================

Further decisions are that an ack in PEND cancels the resend, that an entry
in ACKRS or GONE is reused without overflow, and that the ack of an evicted
frame, or the second ack of a resent frame whose entry was reused, is logged
as unknown. The model leaves out cycle timing, the readback comparison, the
commit and the byte serialization. Safe entries and clears from elsewhere are
limited to two in all.

10.10.10 Verification
~~~~~~~~~~~~~~~~~~~~~

The unit testbench in ``dv/unit/glk`` runs the link next to a cycle
reference written from this section and compares every output in every
cycle, except that events are compared in order and readback trips within
their window. Every frame sent is written to a file and its CRC is checked
with zlib. The bound checker ``mbt_glk_sva`` runs in every test. Each test
ends with a reset in mid-traffic followed by a record and an ack in the first
cycle after it, and checks that the readback word of that cycle is taken.
The tests are listed in the following table.

====================  ==========================================================
Test                  Content
====================  ==========================================================
``glk_deadline``      acks in the exact deadline cycle and one and two cycles
                      after it, for the first copy and the resend, an ack lost
                      at the resend deadline, an ack while the resend waits
                      behind a new frame, the second ack of a resent frame,
                      and the resend start and ack cause cycles
``glk_late``          acks of a given-up frame
``glk_unknown``       acks for no frame, for an acked frame and a free entry
``glk_overflow``      queue overflow under a stalled link, table overflow with
                      no acks, and the ack of the evicted frame
``glk_backpressure``  random ready, ack delays and lost acks and resends
``glk_safe``          safe entry with records queued, the clear during the
                      next frame, a resend after a clear, and records entering
                      in safe state
``glk_readback``      tolerance edges, words before frame S − L exists,
                      d = 64 and 256 on a generator with a first-order lag and
                      2 views of delay, with L = d + 1 (no trip) and L = 31
                      (trips), and every word compared at L = 300 and 511
``glk_crc``           300 frames of random fields
``glk_latency``       record to first byte with ready high, idle and behind
                      resends
``glk_commit``        active copies loaded by a commit record, also one
                      dropped on overflow
``glk_minimal``       ``glk_backpressure`` with ``READBACK_ON`` = 0
====================  ==========================================================

The latency measured in ``glk_latency`` is 2 cycles on an idle link and 17
cycles at most behind a resend.

The proofs in ``formal/glk`` are unbounded. SymbiYosys proves them by
k-induction (smtbmc with bitwuzla, depth 4) on the link with
``READBACK_ON`` = 0, the full 16-entry table and 4-entry queue. Every input
is free in every cycle: records with any field contents and consecutive
sequence numbers from a free start, the command ready, acks, the deadline,
the safe state, loads and the checker's fallback. The CRC step is replaced
by a free value, so the CRC bytes are left to simulation. The harness carries a
reference model of this section (the queue with its safe reduction, the
frames sent by table entry, the active fallback and the frame on the link)
and states as assertions that the link's queue, ack table entries, resend
pick and serializer match it, which makes the induction step hold.

The ``order`` task proves that a frame starts only on a free link, that a
queued record never waits for a resend and a resend starts only with the
queue empty, that every byte 0 to 11 on the stream equals the model's frame,
so every new frame carries the oldest queued record with FLAGS bits 14:12
and ``RESEND`` cleared and the safe reduction applied, each record exactly
once, that a resend carries a frame sent before under its sequence number
with only ``RESEND`` and the safe rules applied, that a frame is 16 bytes
with TLAST on the last, its valid, TLAST and payload bytes held while ready
is low, and that a record that does not fit pulses ``MBT_CAUSE_OVERFLOW``
in the next cycle. Sequence numbers therefore leave in record order with a gap only where a
record was dropped. The task also follows one freely chosen table entry
through the states, deadlines and acks of 10.10.5, with the deadline held,
and proves that a resend starts only for a PEND entry whose ack does not
take effect in that cycle, and that an expired resend deadline pulses
``MBT_CAUSE_ACK`` and a table overflow ``MBT_CAUSE_OVERFLOW`` in the next
cycle. The ``latency`` task holds ready high and spaces records by 20
cycles, and proves that at most one record waits in the queue and that its
first byte is offered at most 17 cycles after it arrives. Neither task
proves that a frame is eventually sent while ready may stay low.

The ``trip`` task of ``rb_trip.sby`` proves with abc pdr, on the monitor
alone, that a compared readback word reaches the stage that decides the trip
at most 5 cycles after it is taken (6 after its beat), so the cause is pulsed
at most 7 cycles after the beat that completes the count. History read data
are free, frame starts come at least 16 and dropped records at least 21
cycles apart, and first acks never outnumber the frames started, with at
most 16 waiting. A bound of 4 fails, because history writes take the port
first while a burst of acks waits.

The same properties are the assertions ``a_in_order``, ``a_no_loss``,
``a_resend_repeats``, ``a_internal_flags``, ``a_hold``, ``a_frame_len``,
``a_cause_ack``, ``a_cause_overflow``, ``a_cause_readback``,
``a_pick_pending``, ``a_word_bound`` and ``a_latency`` of the bound checkers, which run in every unit test. The proofs
are run by ``make formal`` (runs ``glk:glk_frames:order``,
``glk:glk_frames:latency`` and ``glk:rb_trip:trip``).
