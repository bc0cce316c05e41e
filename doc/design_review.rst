=============================
Gauley-TOE Design Review
=============================

1 Findings
==========

The architecture was reviewed before design by working concrete cases
through it: operations meeting on one state, full queues, errors and resets
in mid-operation, and the latency budgets. Each finding below gives the
failing case, its severity, the fix taken into the architecture and the test
or run that covers it. A finding whose covering test has not been written
says so.

The findings of the first review are listed in the following table.

.. list-table:: First review
   :header-rows: 1
   :widths: 6 8 40 30 16

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-01
     - serious
     - An ACK request reaches an idle port while an arm is in its check
       cycles. The ACK is granted first and the order starts late, breaking
       the exact 4-cycle arm-to-wire figure.
     - The port is reserved from the arm cycle. No lower class is granted
       until the arm is granted or refused.
     - @DR01@
   * - DR-02
     - serious
     - A ring with 40 free bytes passes a 40-byte order at arm. A heartbeat
       of the same session commits first and the order overruns the oldest
       unacknowledged bytes.
     - The send limit SND.UNA + min(cwnd, SND.WND, 4064) is checked again at
       the go deadline, and every new-data frame must fit it at grant.
     - @DR02@
   * - DR-03
     - serious
     - Applying the go-deadline window check to every frame blocks the SYN,
       a retransmitted FIN, keepalives and zero-window probes.
     - Checks depend on the kind of frame. Control segments follow their
       state rules and are exempt from the window invariant.
     - @DR03@
   * - DR-04
     - serious
     - A refused arm keeps its order-table way or its throttle slot, so IDs
       are later refused as duplicates and the throttle admits fewer than N.
     - A refusal releases every reservation in its own cycle. The order
       table reserves only when the arm is accepted overall.
     - @DR04@
   * - DR-05
     - serious
     - A duplicated or overlapping stored segment drains twice or never, and
       a segment stored during a drain starts no drain.
     - Trim at insert and compare the head descriptor with RCV.NXT after
       every commit, insert and drain end.
     - Not built: the out-of-order store is not built, and out-of-order
       segments are dropped and acknowledged.
   * - DR-06
     - serious
     - A drain delivered between a live frame's last beat and its kill has
       its committed records rolled back with the live frame.
     - A drain runs only while no live segment is open on the port, and its
       records commit at once.
     - Not built, as DR-05.
   * - DR-07
     - serious
     - Three message ends in one beat, each depending on the one before,
       cannot be resolved by a two-stage chain in one cycle.
     - A precompute stage gives, for every lane, where a message starting
       there ends. The deframe stage only selects along the chain.
     - @DR07@
   * - DR-08
     - serious
     - A segment of heartbeats makes hundreds of records and overflows the
       commit FIFOs.
     - Heartbeats and sequence counting make no records. A frame whose
       records do not fit the commit FIFO is killed.
     - @DR08@
   * - DR-09
     - serious
     - A single-port RAM retires a read-modify-write only every second cycle,
       below the record and event rates of two ports.
     - The order table and session context use 1R1W RAMs or banks that
       retire one event per cycle.
     - @DR09@
   * - DR-10
     - serious
     - The throttle ring is larger than 4,096 bits, so it maps to a
       single-port macro that cannot serve an arm every cycle.
     - The oldest admission time per session is held in flops. The RAM ring
       is touched on admission and restore only.
     - @DR10@
   * - DR-11
     - serious
     - A replace creates no entry for its new ID, so the venue's ack and
       fills for it are flagged unknown and the original is never freed.
     - A replace reserves a way for the new ID and checks the original. The
       venue's ack of the replace retires the original.
     - @DR11@
   * - DR-12
     - serious
     - Orders sent before a reconnect are never freed, and numbering after
       login does not match the venue's.
     - Entries keep their outbound sequence. Login accept carries the
       venue's expected number, entries at or above it are reported lost
       and numbering resumes from it.
     - @DR12@
   * - DR-13
     - minor
     - The SYN-ACK does not match RCV.NXT in SYN-SENT and is dropped.
     - A SYN-ACK in SYN-SENT bypasses the check and loads RCV.NXT.
     - @DR13@
   * - DR-14
     - minor
     - A tagged frame that starts in lane 4 carries its TCP checksum one
       wire beat later than the other cases.
     - The deadline table is keyed by tag and start lane.
     - @DR14@
   * - DR-15
     - minor
     - A 512-byte order ahead of a waiting order breaks the 40-cycle bound.
     - Order messages are at most 230 bytes.
     - @DR15@
   * - DR-16
     - minor
     - A stream mark cannot follow the terminate at the XGMII input within
       3 cycles when the last payload byte sits in the terminate beat.
     - The stream figure is measured from the cycle in which the terminate
       beat's lanes reach the stream.
     - @DR16@
   * - DR-17
     - minor
     - Shadow writes issued while a commit waits are applied to the waiting
       session.
     - Shadow writes are held off while a commit is pending.
     - @DR17@
