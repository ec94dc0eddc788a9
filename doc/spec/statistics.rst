.. ===========================================================================
.. statistics.rst : per-rotation statistics of the register unit
.. ===========================================================================

11.13 Per-rotation statistics
-----------------------------

11.13.1 Rotations
~~~~~~~~~~~~~~~~~

The register unit counts what happens in each rotation of a scan. It keeps a
live set, which accumulates, and a snapshot set, which APB reads. A rotation
runs from one record with ``FLAGS.ROT_START`` to the next one. Records are
counted where they reach the link, so that a statistics set and a register
set always cover the same views.

A record reaches the link in the cycle r in which ``mbt_chk_rec_valid`` is
high. This includes a record that is then dropped because the link queue is
full, which still counts for ``mbt_glk_seq_next`` and for the commit rules.
The record is counted at the edge that ends cycle r + 1, the edge at which a
commit carried by the same record completes.

A rotation closes at the edge that ends cycle r + 1 of a record with
``ROT_START`` when the live set holds at least one record. At that edge, and
at no other:

* the snapshot set takes the live set as it was before the edge;
* the live set is cleared and then holds the closing record alone, together
  with any per-cycle fact of that cycle (section 11.13.2);
* ``STAT_ROTATIONS`` is incremented;
* ``INT_STATUS.ROT_CLOSE`` is set;
* ``MBT_EVT_ROT_CLOSE`` is raised with the new ``STAT_ROTATIONS`` in data bits
  29:0, ``STAT_INFO.HEAD`` of the new snapshot in bit 30 and
  ``STAT_INFO.TAIL`` in bit 31.

A record with ``ROT_START`` that reaches the link while the live set holds no
record does not close anything. It is counted as the first record of the live
set.

The close can be located at the ports. When the link is idle and
``mbt_cmd_tready`` is high, the first byte of the closing record's frame is
offered in cycle r + 2 (section 10.10.3), so the close takes place at the
edge at which ``mbt_cmd_tvalid`` rises for that frame. A read decided in the
last cycle before that frame's first byte is offered returns the old
snapshot, and a read decided in the cycle in which it is first offered
returns the new one. When the record waits behind another frame, the close
still takes place at the edge that ends cycle r + 1, earlier than the frame.

A scan that ends inside a rotation closes it as a partial rotation. This
partial close takes place at the edge that ends the first cycle in which all
of the following hold: ``mbt_reg_enable`` is low, the drain condition of
section 11.2.3 holds, and the live set holds at least one record. It has the
same effects as a close, with ``STAT_INFO.TAIL`` set in the new snapshot. The
drain condition holds from cycle r + 16 for the last record in cycle r, so
the heat update of that record has finished (section 11.13.2).

Seen at the ports with the link idle and ``mbt_cmd_tready`` high, the first
byte of the last record's frame is offered in cycle r + 2. A ``DISABLE``
decided earlier than cycle r + 15 therefore brings the partial close at the
edge that ends cycle r + 16, 14 cycles after the first byte is offered,
provided ingest holds no further view. A ``DISABLE`` decided in cycle d >=
r + 15 on a drained block brings it at the edge that ends cycle d + 1, the
first cycle in which ``mbt_reg_enable`` is low.

At the edge that raises ``mbt_reg_enable`` after a passing enable
validation, the live set is cleared, including every per-cycle fact counted
since the last close. A per-cycle fact of the cycle that ends with this edge
is cleared too, so the live set holds exactly the cleared values after it.
The snapshot set and ``STAT_ROTATIONS`` are kept. Two scans therefore never
share a snapshot. A history clear, a commit, a refused
validation and a safe-state clear do not change the statistics.

A snapshot has ``STAT_INFO.HEAD`` set when the first record of its rotation
did not carry ``ROT_START``, which is the case for the views of a scan before
its first rotation start. It has ``STAT_INFO.TAIL`` set when it was closed by
a partial close. A rotation with neither bit set is complete.

11.13.2 Counted facts
~~~~~~~~~~~~~~~~~~~~~

Every fact is counted into the live set. Counters are 16 bits wide and stop
at 0xFFFF. Sums are 32 bits wide and stop at 0xFFFF_FFFF. A cleared live set
holds zero in every counter, sum and maximum, and 0xFFFF in the minimum of
the final setpoint.

The following facts are taken from every record that reaches the link, at
the edge given in section 11.13.1. MAFIN, METRIC and FLAGS are the fields of
the record as it leaves the checker. The bound code is FLAGS bits 14:12,
formed by the limiter (section 10.8.5).

=====================  ============================================================
Field                  Counted per record
=====================  ============================================================
``VIEWS``              every record
``CRC_BAD``            ``FLAGS.CRC_BAD`` set
``FRAME_ERR``          ``FLAGS.FRAME_ERR`` set
``PRED_ONLY``          ``FLAGS.PRED_ONLY`` set
``REF_ONLY``           ``FLAGS.REF_ONLY`` set
``OPP_USED``           ``FLAGS.OPP_USED`` set
``FIT_USED``           ``FLAGS.FIT_USED`` set
``CAP_CUTS``           ``FLAGS.CAP_CUT`` set
``BOUND_MAX``          bound code ``MBT_BOUND_MAX``
``BOUND_POWER``        bound code ``MBT_BOUND_POWER``
``BOUND_HEAT``         bound code ``MBT_BOUND_HEAT``
``BOUND_BUDGET``       bound code ``MBT_BOUND_BUDGET``
``BOUND_FLOOR``        bound code ``MBT_BOUND_FLOOR``
``MA_MIN``             smallest MAFIN
``MA_MAX``             largest MAFIN
``MA_SUM``             sum of MAFIN, the dose of the rotation in setpoint codes
``METRIC_MAX``         largest METRIC of a record with neither ``CRC_BAD`` nor
                       ``FRAME_ERR``
``METRIC_SUM``         sum of METRIC over the same records
``HEAT_LIM``           largest limiter heat after the update by the final
                       setpoint of a counted record
``HEAT_CHK``           the same for the checker heat
``ECG_REDUCED``        ``FLAGS.ECG_REDUCED`` (bit 15) set
=====================  ============================================================

The heat after the update by a final setpoint is the value that ``mbt_lim_heat``
(``mbt_chk_heat``) takes when the unit applies that final setpoint to its
heat state (section 10.8.4, step 1). The final setpoint of a record is
returned in cycle r, the cycle in which the record reaches the link, and H
takes its new value at the edge that ends cycle r + 3 (section 10.8.7). The
register unit therefore takes ``mbt_lim_heat`` and ``mbt_chk_heat`` as they
are in cycle r + 4 into the maxima, at the edge that ends that cycle. The
update of a record is done before the next record reaches the link and before
a partial close, so the heat of every record is counted in the live set that
holds its record. Cooling steps while disabled and the heat load at the first
enable are not counted.

The following facts are counted in the cycle in which they occur, at the
edge that ends that cycle, into the live set as it is in that cycle. They are
not tied to a record. An ack, a
resend or a readback mismatch that belongs to a frame of a rotation that has
already closed is therefore counted in the rotation that is open when it
occurs. A fact that occurs in the cycle of a close is counted in the new live
set. A fact that occurs between a partial close and the next enable is
counted into the live set and then cleared by the enable, so it appears in no
snapshot, although its event remains in the event FIFO.

=====================  ============================================================
Field                  Counted per cycle
=====================  ============================================================
``RUNTS``              a runt dropped by ingest (the cycle ingest raises
                       ``MBT_EVT_RUNT``)
``FRAMES_NEW``         a frame that is not a resend starts on the link (the cycle
                       its first byte is transferred)
``RESENDS``            a resend starts on the link (the cycle its first byte is
                       transferred)
``ACKS_LATE``          a readback word is accepted as a late ack (the link raises
                       ``MBT_EVT_ACK_LATE``, cycle t_A + 2 for a word taken in
                       cycle t_A)
``ACKS_UNKNOWN``       a readback word acknowledges no outstanding frame (the link
                       raises ``MBT_EVT_ACK_UNKNOWN``, cycle t_A + 2)
``RB_MISMATCH``        a readback word is compared and found out of tolerance
                       (cycle t_A + 4, or up to t_A + 6 when the history read
                       waits, the cycle in which ``MBT_CAUSE_READBACK`` is high
                       when the word completes the count, section 10.10.6;
                       always zero when ``READBACK_ON`` is 0)
``SAFE_ENTRIES``       ``mbt_chk_safe`` rises, counted like
                       ``INT_STATUS.SAFE_ENTRY`` (the first cycle in which
                       ``mbt_chk_safe`` is high, not the safe state of reset)
``ECG_R_WAVES``        an R wave is accepted (the cycle ``mbt_ecg_r_accepted`` is
                       high)
``ECG_IGNORED``        an edge falls in the refractory time (the cycle
                       ``mbt_ecg_edge_ignored`` is high)
``ECG_SUSPENDS``       SUSPENDED is entered (the cycle ``mbt_ecg_suspend`` is
                       high, one cycle after the decision cycle)
=====================  ============================================================

The three ECG facts and ``ECG_REDUCED`` are counted only when ``ECG_ON`` is 1
and read zero otherwise. The ECG unit measures R waves whether or not the
block is enabled, so R waves and ignored edges between a partial close and
the next enable are cleared by that enable like every other per-cycle fact.

These facts are counted from the units' own signals, not from the event FIFO,
so a full FIFO loses no count.

11.13.3 Registers
~~~~~~~~~~~~~~~~~

The following table gives the snapshot registers. Every register is read
only, resets to zero and refuses writes with code 1 (read-only). Each 32-bit
register holds two 16-bit fields, low field in bits 15:0 and high field in
bits 31:16, unless a single field is given.

==========  ======================  ====================================  ===================
Address     Name                    Bits 15:0                             Bits 31:16
==========  ======================  ====================================  ===================
0x0400      ``STAT_ROTATIONS``      closes since reset, 32 bits, wraps
0x0404      ``STAT_INFO``           bit 0 HEAD, bit 1 TAIL
0x0408      ``STAT_VIEWS``          ``VIEWS``                             ``CRC_BAD``
0x040C      ``STAT_ERRORS``         ``FRAME_ERR``                         ``RUNTS``
0x0410      ``STAT_FRAMES``         ``FRAMES_NEW``                        ``RESENDS``
0x0414      ``STAT_ACKS``           ``ACKS_LATE``                         ``ACKS_UNKNOWN``
0x0418      ``STAT_MONITOR``        ``RB_MISMATCH``                       ``SAFE_ENTRIES``
0x041C      ``STAT_PRED``           ``PRED_ONLY``                         ``REF_ONLY``
0x0420      ``STAT_USED``           ``OPP_USED``                          ``FIT_USED``
0x0424      ``STAT_CUTS``           ``CAP_CUTS``                          ``BOUND_MAX``
0x0428      ``STAT_BOUND_PH``       ``BOUND_POWER``                       ``BOUND_HEAT``
0x042C      ``STAT_BOUND_BF``       ``BOUND_BUDGET``                      ``BOUND_FLOOR``
0x0430      ``STAT_MA_RANGE``       ``MA_MIN``                            ``MA_MAX``
0x0434      ``STAT_MA_SUM``         ``MA_SUM``, 32 bits
0x0438      ``STAT_HEAT_LIM``       ``HEAT_LIM``, 32 bits
0x043C      ``STAT_HEAT_CHK``       ``HEAT_CHK``, 32 bits
0x0440      ``STAT_METRIC_MAX``     ``METRIC_MAX``                        zero
0x0444      ``STAT_METRIC_SUM``     ``METRIC_SUM``, 32 bits
0x0448      ``STAT_ECG_BEATS``      ``ECG_R_WAVES``                       ``ECG_IGNORED``
0x044C      ``STAT_ECG_GATE``       ``ECG_SUSPENDS``                      ``ECG_REDUCED``
==========  ======================  ====================================  ===================

Addresses 0x0450 to 0x04FF are unmapped. The live set cannot be read. Before
the first close every snapshot register reads zero, including ``MA_MIN``.

11.13.4 Consistent reads
~~~~~~~~~~~~~~~~~~~~~~~~

A read returns the snapshot as it is in its decision cycle (section 11.2.1).
A read whose decision cycle is the cycle that ends with a close returns the
old snapshot and the old ``STAT_ROTATIONS``. A read decided in the next
cycle returns the new ones. The first read after reset ends returns zero.

The snapshot of one rotation takes several reads. To read it consistently,
software reads ``STAT_ROTATIONS``, then the snapshot registers it needs, then
``STAT_ROTATIONS`` again. When the two values are equal, every read in
between returned the same snapshot, because every close increments
``STAT_ROTATIONS`` at the same edge as it replaces the snapshot. When they
differ, software repeats the sequence.

Two closes are at least 15 cycles apart. The shortest spacing occurs at the
end of a scan whose last record carries ``ROT_START``: that record closes the
full rotation at the edge that ends cycle r + 1, and the partial close of the
one-record rotation it opened follows at the edge that ends cycle r + 16. Two
closes by records with ``ROT_START`` are at least two views apart (42 cycles
with views of 21 beats), because the unwrapped angle advances by less than
half a revolution per view (section 10.4.4), and in a scan they are N views
apart. After a partial close no close can come before the next enable. A
register read takes 3 cycles back to back, so a sequence of k snapshot
reads between the two reads of ``STAT_ROTATIONS`` spans 3(k + 2) cycles and
can meet both closes at the end of a scan. A sequence started after the
partial close then succeeds. In a running scan the second attempt succeeds
unless software is held up for a rotation.

11.13.5 Interrupt and event
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``INT_STATUS`` bit 6 (``ROT_CLOSE``) is a sticky cause set by every close,
including a partial close, and enabled by ``INT_ENABLE`` bit 6. The event
``MBT_EVT_ROT_CLOSE`` is an own event of the register unit. It waits in a
two-entry queue of its own and is served by the own place of the event round
robin in the order commit done, rotation close, validation refusal, APB
refusal, ECG (section 11.8). When no other own event waits, the own place
starts at commit done, so a commit that completes at the edge of a close
enters the event FIFO before the close. A close leaves its queue at the
latest in the 25th cycle after it entered (20th with ``ECG_ON`` at 0),
whatever the unit sources raise. A partial close can follow a close by 15
cycles, so the queue holds two events. The
next close after a partial close needs an enable, whose validation alone
takes 151 cycles, and closes by records are at least 42 cycles apart, so the
queue never holds three events. This holds under runts or acks in every
cycle as well. A close that finds both entries occupied and neither leaving
drops its event and increments ``EVT_DROPS``, which the spacing above rules
out. Its counts, the snapshot and ``INT_STATUS.ROT_CLOSE`` are not affected.
