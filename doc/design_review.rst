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
     - ``tx_order_idle_ack`` (an ACK, retransmission or host frame arriving in arm cycles 0 to 2), ``top_small_order_idle`` (arm to wire measured)
   * - DR-02
     - serious
     - A ring with 40 free bytes passes a 40-byte order at arm. A heartbeat
       of the same session commits first and the order overruns the oldest
       unacknowledged bytes.
     - The send limit SND.UNA + min(cwnd, SND.WND, 4064) is checked again at
       the go deadline, and every new-data frame must fit it at grant. The
       arm check counts the session's own commits and frames in flight.
     - ``tx_send_limit_go``, ``tx_arm_send_limit``, ``top_small_tx_rto_spec``,
       ``top_small_tx_window_armed``, assertion
       ``a_new_data_window`` in every test that instantiates gy_txspec,
       ``top_small_arm_send_limit``
   * - DR-03
     - serious
     - Applying the go-deadline window check to every frame blocks the SYN,
       a retransmitted FIN, keepalives and zero-window probes.
     - Checks depend on the kind of frame. Control segments follow their
       state rules and are exempt from the window invariant.
     - ``tx_exempt``, ``top_small_session_open``
   * - DR-04
     - serious
     - A refused arm keeps its order-table way or its throttle slot, so IDs
       are later refused as duplicates and the throttle admits fewer than N.
     - A refusal releases every reservation in its own cycle. The order
       table reserves only when the arm is accepted overall.
     - ``tx_refuse_release``, ``top_small_arm_refusals``
   * - DR-05
     - serious
     - A duplicated or overlapping stored segment drains twice or never, and
       a segment stored during a drain starts no drain.
     - Trim at insert and compare the head descriptor with RCV.NXT after
       every commit, insert and drain end.
     - ``rx_pair_ooo_overlap``, ``rx_pair_ooo_bridge``, ``rx_pair_ooo_drain``,
       ``rx_pair_ooo_fifth``, ``rx_pair_ooo_wrap``, ``rx_pair_room`` (venue
       returning to RCV.NXT over held runs), bound checker
       ``a_runs_sorted``, ``top_small_rx_ooo_overlap_delivered``,
       ``top_small_rx_ooo_overlap_held``, ``top_small_rx_ooo_fifth``,
       ``top_small_rx_reorder``. ``top_large_rx_reorder`` has not run on
       the merged tree
   * - DR-06
     - serious
     - A drain delivered between a live frame's last beat and its kill has
       its committed records rolled back with the live frame.
     - A drain runs only while no live segment is open on the port, and its
       records commit at its own close.
     - ``rx_pair_ooo_writeback`` (a frame of another session stops a run),
       ``rx_pair_ooo_reset``, bound checker ``a_drain_not_live``,
       ``top_small_rx_ooo_drain_kill`` (fill records of a drain survive the
       kill of a bad-FCS frame of another session),
       ``top_small_rx_ooo_reset_drain``
   * - DR-07
     - serious
     - Three message ends in one beat, each depending on the one before,
       cannot be resolved by a two-stage chain in one cycle.
     - A precompute stage gives, for every lane, where a message starting
       there ends. The deframe stage only selects along the chain.
     - ``frame_three_ends``, ``frame_smoke_three_ends``
   * - DR-08
     - serious
     - A segment of heartbeats makes hundreds of records and overflows the
       commit FIFOs.
     - Heartbeats and sequence counting make no records. A frame whose
       records do not fit the commit FIFO is killed.
     - ``frame_heartbeat_flood``, ``frame_fifo_full_kill``, ``tcprx_room_refuse``, ``rx_pair_room``, ``rx_pair_lag``
   * - DR-09
     - serious
     - A single-port RAM retires a read-modify-write only every second cycle,
       below the record and event rates of two ports.
     - The order table and session context use 1R1W RAMs or banks that
       retire one event per cycle.
     - ``session_b2b``, ``session_aba``, ``ordtab_rate_large``,
       ``ordtab_banks_large`` (two records per cycle from two ports with
       keys in both banks, one per cycle with keys in one bank). The large
       build's table has two banks of one operation per cycle each, which
       covers the 1.56 operations per cycle of two ports of 12-byte records
       with back-to-back replace orders when the IDs spread over both banks
       (Gauley-TOE Interface Specification, section 3.5).
       ``top_large_ordtab_mix`` still refuses 2 of its 20 segments for
       record room with the 256-record application FIFO
       (``dv/known_issues.txt``). ``top_large_event_worst`` for the
       session context.
   * - DR-10
     - serious
     - The throttle ring is larger than 4,096 bits, so it maps to a
       single-port macro that cannot serve an arm every cycle.
     - The oldest admission time per session is held in flops. The RAM ring
       is touched on admission and restore only.
     - ``tx_throttle``, ``top_small_throttle``
   * - DR-11
     - serious
     - A replace creates no entry for its new ID, so the venue's ack and
       fills for it are flagged unknown and the original is never freed.
     - A replace reserves a way for the new ID and checks the original. The
       venue's ack of the replace retires the original.
     - ``ordtab_replace_large``, ``ordtab_replace_small``
   * - DR-12
     - serious
     - Orders sent before a reconnect are never freed, and numbering after
       login does not match the venue's.
     - Entries keep their outbound sequence. Login accept carries the
       venue's expected number, entries at or above it are reported lost
       and numbering resumes from it.
     - ``ordtab_sweep_large``, ``session_open``, ``top_small_reconnect_inflight``
   * - DR-13
     - minor
     - The SYN-ACK does not match RCV.NXT in SYN-SENT and is dropped.
     - A SYN-ACK in SYN-SENT bypasses the check and loads RCV.NXT.
     - ``tcprx_synack``, ``top_small_session_open``
   * - DR-14
     - minor
     - A tagged frame that starts in lane 4 carries its TCP checksum one
       wire beat later than the other cases.
     - The deadline table is keyed by tag and start lane.
     - ``tx_late_deadline``, ``tx_go_deadline_lane0``, ``tx_go_deadline_lane4``, ``top_small_deadlines``
   * - DR-15
     - minor
     - A 512-byte order ahead of a waiting order breaks the 40-cycle bound.
     - Order messages are at most 230 bytes.
     - ``tx_order_busy`` (a waiting order behind a 292-byte order)
   * - DR-16
     - minor
     - A stream mark cannot follow the terminate at the XGMII input within
       3 cycles when the last payload byte sits in the terminate beat.
     - The stream figure is measured from the cycle in which the terminate
       beat's lanes reach the stream.
     - ``frame_commit_mark``, ``top_small_rx_deframe``
   * - DR-17
     - minor
     - Shadow writes issued while a commit waits are applied to the waiting
       session.
     - Shadow writes are held off while a commit is pending.
     - ``csr_shadow_large``, ``csr_shadow_small``, ``top_small_config_live``

The second review read the plan and the requirements again and found the
cases below. Each was checked against the design as built.

.. list-table:: Second review
   :header-rows: 1
   :widths: 6 8 40 30 16

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-18
     - serious
     - With 4,096 bytes allowed in flight and SND.UNA not on a 32-byte
       boundary, the whole-word tail write of an append that ends at the
       limit lands in the RAM word that holds SND.UNA and overwrites
       unacknowledged bytes. A retransmission of them then carries wrong
       data under a good checksum.
     - The ring term of the send limit is 4,064 bytes, one RAM word short
       of the ring, for the arm check, the go check and the grant check.
     - Murphi runs ``tcp_seq_ring_full`` (the fault found at 4,096) and
       ``tcp_seq`` (none at 4,064), ``session_ack_window``
   * - DR-19
     - serious
     - After login accept the lost-order sweep takes hundreds of cycles. An
       order committed meanwhile takes the venue's expected number, lands in
       a set not yet swept and is reported lost and freed while live.
     - Arms for the session are refused from login accept until the sweep
       has visited every set.
     - ``ordtab_sweep_large``, ``ordtab_sweep_small``, ``session_open``,
       ``top_small_reconnect_inflight`` (arms probed from the login to the end of the sweep)
   * - DR-20
     - serious
     - A staged retransmission that an ACK covers before its grant fails the
       grant check for ever, so the port's staging buffer never empties and
       no session on the port can retransmit again.
     - A retransmission that fails its grant check is discarded, and the
       ring restages from the current SND.UNA if data is outstanding.
     - ``rtx_stale_large``, ``rtx_stale_small``, ``tx_rtx``, ``top_small_tx_loss_random``,
       ``top_large_tx_loss_random`` (random loss in both directions, one seed each)
   * - DR-21
     - serious
     - A bit error in a length field makes a framing error before the FCS
       result is known. The frame is killed, but the error resets a healthy
       session.
     - The framing error is held with the frame's speculative state,
       reported only at commit and discarded at kill.
     - ``frame_kill_framing_error``, ``frame_smoke_error_kill``
   * - DR-22
     - serious
     - Admission times stored in microsecond ticks let N + 1 messages into
       one window W, and a model using the same ticks agrees.
     - Admission times are cycles of a free-running 48-bit counter and W is
       given in cycles, so the limit is exact.
     - ``tx_throttle`` (an arm W - 1 cycles after the oldest admission is
       refused and one at W passes), ``top_small_throttle``
   * - DR-23
     - serious
     - A staged retransmission passes the grant check on [SND.UNA, SND.NXT)
       after a reordered ACK has closed the peer window, so a segment leaves
       outside the window. Found by the Murphi run
       ``tcp_seq_grant_range``.
     - The grant check also requires the segment to end at or below the send
       limit.
     - ``tx_rtx``, ``top_small_tx_rto_spec`` (retransmissions after a timeout held to one SMSS of cwnd)
   * - DR-24
     - serious
     - A frame killed because its records do not fit the commit FIFO still
       advanced RCV.NXT at the verdict, so its bytes were lost.
     - gy_tcprx refuses, before any byte is delivered, a segment whose
       worst-case record count does not fit the room that gy_frame reports.
     - ``tcprx_room_refuse``, ``rx_pair_room``, ``rx_pair_lag``
   * - DR-25
     - serious
     - RCV.NXT commits 3 cycles after the terminate, but the deframer
       write-back lands 5 to 6 cycles after it. A drain that starts at once
       behind a live frame of its session reads the old state. A live first
       beat that follows a drained run in its close cycle changes the
       session register, and the run's write-back goes to the live session.
     - A drain starts 6 cycles after the port's last verdict, and the
       write-back takes its session and carried state from registers loaded
       at the close. The frame checker asserts that no first beat reads a
       session with a write-back pending.
     - ``rx_pair_ooo_writeback`` (shortest frames of one session at the
       minimum gap, a drain in its first legal cycle, a frame of another
       session right behind the first drained transfer), frame checker
       ``a_no_forward``

The third review read the requirements and the plan for the out-of-order
store, automatic reconnect and the exact arm send-limit check, before any of
them had run at the top level. Findings that the plan stated wrongly but the
RTL already handled were corrected in the documents. The others are open and
stand in the README's known issues.

.. list-table:: Third review
   :header-rows: 1
   :widths: 6 8 40 30 16

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - NR-01
     - serious
     - The architecture described the grant check of a staged
       retransmission as a range check on [SND.UNA, SND.NXT] only, so a
       window closed after staging would let 198 bytes leave outside it.
     - Document fault. The grant stage also compares the segment end with
       the send limit (DR-23). The architecture text now says so.
     - ``tx_rtx``, ``top_small_tx_rto_spec``
   * - NR-02
     - serious
     - Drained runs are not spaced, so short runs of many sessions can post
       delivered-segment commits in consecutive cycles, and a run cut by a
       live header puts two commits of one port 2 cycles apart. The session
       event rate bound assumes one per 10 cycles per port.
     - A drained commit comes at least 10 cycles after the port's previous
       delivered-segment commit, from the 6 quiet cycles after a verdict and
       the hold between runs. A run stopped by a live header is still
       followed within 10 cycles by that frame's commit, and the
       specification states this exception (sections 4.9.2 and 5.3).
     - Bound checker of gy_frame (``a_drain_commit_gap``) in the tests that
       drain, ``rx_pair_ooo_*``, ``top_small_rx_ooo_*`` and
       ``top_large_rx_ooo_random``.
       ``top_large_event_worst`` does not drive drains. The session
       checker holds the frame commit queue at two entries
       (``a_frame_fill``), and ``session_event_burst`` drives the pair
       every 9 cycles.
   * - NR-03
     - serious
     - Run offsets taken as 12 bits from SEG.SEQ would alias for a run more
       than 4 KiB away, so bytes could be taken as held and never written.
     - Document fault. The lane clamps the 32-bit distance to [0, 4095]
       before the compare. The architecture text now says so.
     - ``rx_pair_ooo_wrap``. No test places a run more than 4 KiB away.
   * - NR-04
     - serious
     - A refused replace arm still looks up the order table in its cycle 1
       and takes that cycle from records, retires and the sweep. A strategy
       that retries every cycle during SWEEP stops the sweep, and the
       session never reaches LIVE.
     - Closed. Arm lookups read their own key copies (A and B) and the
       update pipeline reads key copy C, so an arm takes no table cycle.
     - ``ordtab_rate_large``, ``ordtab_rate_small`` (records one per cycle
       beside a refused replace arm in every cycle)
   * - NR-05
     - serious
     - A drain runs on the session's configured port, while live frames are
       deframed on the CAM receiving port. If the two differ, drained bytes
       meet the wrong deframer state.
     - gy_tcprx keeps each session's committed port, and a segment whose CAM
       entry names the other port is dropped whole and counted in CNT_DROP,
       so the deframer state and the drain stay on one port (specification
       section 4.10).
     - ``tcprx_foreign_port``
   * - NR-06
     - minor
     - The architecture gave a constant window of 65,535 while the
       specification subtracted the bytes held, and with the subtraction
       the right edge RCV.NXT + RCV.WND could move left.
     - Fixed. The window field is always 0xFFFF, because held bytes lie
       inside the window and a segment that finds no free block is dropped.
       Both documents say so (specification section 4.6).
     - Venue peer check of every engine ACK in every top-level test,
       assertion ``a_edge_not_left``, ``top_small_rx_ooo_random``
   * - NR-07
     - minor
     - The plan does not say which RCV.NXT a header in the last cycle of a
       drain reads.
     - Specified. A header in the last cycle under way reads RCV.NXT and the
       runs from before the run and its segment is stored. One cycle later
       it reads the end of the run and is delivered live from the state the
       run left.
     - ``rx_pair_ooo_drain_last`` (a header in each of the two cycles)
   * - NR-08
     - minor
     - The timer bound of 2 x SESSIONS + 32 cycles is used up in the stated
       worst case of 0.6 fast events per cycle with every session's timer
       expiring.
     - Specification fault. The bound holds only with no event queued. The
       specification now states the latency at the worst event rate,
       (9h + 10) x SESSIONS + 32 cycles in the large build and
       (3h + 4) x SESSIONS + 32 in the small build for a flag with h flags
       of its session ahead, and the tick-step rule follows it.
     - ``top_large_event_worst`` (618 cycles at most over 62 sessions
       against 672, measured to each heartbeat's start character)
   * - NR-09
     - minor
     - A message half-delivered when a connection closes is replayed in
       full after the reconnect, and nothing marks the partial start.
     - The first transfer after a deframer clear that found a message open
       carries ``cut`` (specification section 5.2), and a venue that replays
       from below the requested number has the duplicates dropped
       (specification section 5).
     - ``frame_cut``, ``frame_replay``, ``frame_replay_bytes``,
       ``frame_replay_ahead``, ``top_small_cut_on_close``,
       ``top_small_cut_none``, ``top_small_replay_gap``
   * - NR-10
     - minor
     - The retransmission cut uses the VLAN tag at the cut. A tag written to
       template word 3 before the grant makes a 260-byte frame.
     - The grant check discards a staged segment over 194 bytes when the tag
       is on in the grant cycle, a write in that cycle included, and the data
       is cut again with the tag.
     - ``tx_rtx_tag_cut`` (tag switched on 0 to 7 cycles after staging)
   * - NR-11
     - minor
     - Fast-recovery deflation also lowers the send limit after an arm, so
       ABORT_SEND_LIMIT has a third cause that the specification does not
       list, and no ACK-to-arm latency is stated.
     - Document fault for the cause, which the specification now lists. The
       latency from the segment's terminate to the send limit of an arm or go
       check is now stated, t + 13 with no event waiting and t + 12 +
       3 x PORTS at most, and the end of fast recovery follows it because it
       is the same event.
     - ``top_small_tx_fr_arm`` (arm at t + 12 accepted and at t + 13
       refused, go check at t + 12 sent and at t + 14 aborted, across the
       end of fast recovery)
   * - NR-12
     - minor
     - The RAM table left out the out-of-order store.
     - Added. With the third order-table key copy the large build has 347
       fakeregfile tiles and the small build 52.
     - ``make synth-small`` counted 44 fakeregfile tiles before the third
       key copy. The counts after it are not measured.
   * - NR-13
     - minor
     - A drained run joining two stored segments can hold five session
       records, each segment valid alone, which is a framing error.
     - The limit of four session records applies to the connection, counted
       in the carried deframer state, so it does not depend on the cut and
       no segment or run can exceed it.
     - ``rx_pair_ooo_join`` (heartbeat segments joined in one run at a split
       length prefix, four and five LOGOUTs, live and drained compared),
       ``frame_smoke_ses_limit``
   * - NR-14
     - minor
     - SESSION_CMD open during a reconnect wait while the old RST is still
       pending sends that RST with the new ISS.
     - Document fault. The RTL already retries an open command or
       configuration commit that finds the RST pending in CLOSED until the
       RST has committed, so the RST leaves with the old SND.NXT. The
       specification (section 5.2) now states that the open is held.
     - ``session_reconnect_cmds`` (open after the retry limit with the RST
       still requested)
   * - NR-15
     - minor
     - An RST with SEG.SEQ below RCV.NXT and payload reaching past it, or an
       RST with a FIN at RCV.NXT - 1, passed the acceptability test of data
       segments and closed the connection, although RFC 9293 takes an RST
       only with its sequence number in the window.
     - Fixed. gy_tcprx marks an RST in the window only when 0 <= SEG.SEQ -
       RCV.NXT < 0xFFFF << S. The specification (section 5.5) states the
       handling of an RST in every state.
     - ``tcprx_out_of_window`` (RSTs out of the window, from below RCV.NXT
       and in the window), ``session_rst_states``
   * - NR-16
     - minor
     - A message template written while an order that uses it is undecided
       could leave with words of both writes and checksums that do not match
       them. The specification only forbade the write.
     - Fixed. A write to the template from cycle 0 of the order to its last
       go cycle aborts it with ABORT_TEMPLATE (specification section 6.3).
     - ``tx_mtpl_write_undecided``
   * - NR-17
     - minor
     - An arm in cycle F - 2 of the order before it on the same session is
       accepted by the specification, but the order-table checker asserted
       that no reservation was held in the cycle of the take, while the
       order before frees its reservation at the end of that cycle.
     - Checker fault. ``a_one_undecided`` allows the reservation of an order
       that decides in the cycle of the take.
     - ``top_small_tx_rto_spec`` (orders chained at F - 2)
   * - NR-18
     - serious
     - A drained segment closes at its last beat, in the cycle in which the
       next live segment's first beat can arrive. A one-beat live segment
       whose verdict came in that cycle lost the verdict to the close and
       never closed.
     - Fixed. A verdict that arrives with the first beat of the next segment
       is kept for it when the closing segment did not need it.
     - ``formal_frame_drain_verdict`` (found by this proof, passes after the
       fix)
   * - NR-19
     - serious
     - A venue retransmission that starts at or below RCV.NXT while its
       session drains is stored, and the lane answered it at once with a
       duplicate ACK of a value inside the segment, which the venue reads
       as a partial acknowledgement.
     - Fixed. Such a segment gets no ACK of its own, and the end of the run
       that delivers it is acknowledged at once (specification section 4.6).
     - ``top_large_rx_ooo_random`` (tshark analysis of the capture)
   * - NR-20
     - serious
     - The staging sequencer of gy_rtx waited for pending appends but not
       for a commit still queued in gy_txspec's append queue behind a long
       order of another session, so a retransmission staged in that window
       read ring words before they were written. Found by reasoning and
       then reproduced at unit level, where the staged segment carried
       stale bytes.
     - Fixed. The stage also waits while its port's append stream runs. A
       commit waits in the queue only while the stream runs, and the stream
       takes the next job without a gap, so every byte below the SND.NXT
       that the stage samples is in the ring. The stream is idle for at
       least the header and gap time of every frame, so the wait is
       bounded.
     - ``rtx_queued_commit_small``, ``rtx_queued_commit_large`` (session B
       commits 4, 12 or 20 cycles into the append of a 230-byte order of
       session A, SND.NXT shows it in the next cycle and a command from
       SND.UNA follows 0 to 30 cycles later). Both failed before the fix.
   * - NR-21
     - serious
     - The venue sends FIN and RST back to back while an order holds the
       port. The RST closes the session, and the ACK of the FIN that waited
       behind the order leaves afterwards with ACK number 0, where an
       accepted RST must drop the session's pending frames.
     - Fixed. The ACK was granted in the cycle before the close and read
       RCV.NXT after the reset. Every entry to CLOSED (venue RST,
       SESSION_CMD reset, retry limit, final ACK, state timers) gives the
       same receive-side reset pulse from gy_session. gy_txspec now ends a
       frame of the closed session that meets the pulse from its grant to
       its commit step with an error terminate and no commit, whatever its
       kind, except an order, which meets the close in its go check, and
       the session's RST. A session message cannot be granted in the cycle
       of the close, because its request is already down (specification
       section 5.2).
     - ``top_small_close_wait_rst`` (venue RST) and
       ``top_small_close_cmd_ack`` (SESSION_CMD reset written at 24 offsets
       behind an order, which met the pure ACK in 8 passes and the engine's
       FIN in 7). On a copy without the fix the second test saw the ACK
       leave with ACK number 0 in 4 passes, and the FIN with ACK number 0
       and SND.NXT - 1 in 3. ``tx_close_pending`` closes the session in
       every cycle from the grant to two cycles past the commit step for a
       pure ACK, retransmission, keepalive, probe, FIN, heartbeat, login,
       logout, SYN and RST, tagged and untagged, and once for another
       session. The bound assertion ``a_close_drops`` checks the rule in
       every unit and top-level test that includes gy_txspec. The retry
       limit is covered through the common pulse at unit level only.

The fourth review read the requirements and the specification and
architecture of the drain that uses the free cycles of live traffic, before
its RTL was written. Its findings are listed in the following table. In it,
e is the cycle in which the last transfer of a run is selected, so the lane
takes that transfer in e + 1, the new runs are formed in e + 2 and written in
e + 3, and the transfer is on ``dec_tdata`` in e + 4.

.. list-table:: Fourth review
   :header-rows: 1
   :widths: 6 8 40 30 16

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - NR-22
     - serious
     - A session reset of the draining session arrives in e + 2 of a run
       cut at 1,460 bytes. The reset discards the runs in e + 2, but only a
       reset in the cycle of the end (e + 3) cancels the end, so it writes
       the runs formed in e + 2 from the runs before the reset, with RCV.NXT
       and an ACK request. The CLOSED session holds runs again, the release
       check keeps their blocks, and after the next open these runs are
       compared with the new RCV.NXT and can be drained as bytes of the old
       connection. The last drained segment is no longer open from e + 1,
       so no null transfer can kill it, and the specification gives no
       outcome for a reset from e + 1 to e + 3, nor between a header cut
       and the close of the segment it ends.
     - Fixed in the specification (sections 4.9.3 and 4.9.4) and the
       drain engine. A reset of the end's session in e + 1 to e + 3
       cancels RCV.NXT, the runs and the ACK request. A drained segment
       whose last transfer is selected is killed by a reset up to 2 cycles
       before that transfer is on ``dec_tdata`` and otherwise commits
       without its write-back. The bound checker asserts that no end
       writes a session reset since e + 1.
     - ``rx_pair_drain_reset_end`` (reset in e + 1, e + 2 and e + 3),
       ``rx_pair_ooo_reset``, and ``a_end_after_reset`` of the drain
       engine's bound checker in every test
   * - NR-23
     - serious
     - The venue streams 1,460-byte segments of one session at line rate
       and one segment arrives behind the next. When the late segment
       commits, a run of 1,460 bytes (183 transfers) starts. The session's
       own frames leave 6 free cycles each, so the run lasts about 31
       frames, and RCV.NXT stays at its start throughout. Each of those
       frames is stored, starts above RCV.NXT and is acknowledged at once
       with the same value, so the third such ACK makes the venue fast
       retransmit bytes the engine already holds and halve its window.
       With no other session ready the run is not limited to 1,460 bytes,
       and the next run of about 10 stored segments holds RCV.NXT for some
       300 frames.
     - Fixed in sections 4.6, 4.9.1 and 4.9.2. A run always ends at the
       end of its first run or with the transfer that brings it to 1,460
       bytes, and every run end requests an immediate ACK. A stored frame
       of the draining session that starts at or below the end of the
       first run, read at its header, asks for no ACK. The store sizes
       table gives the longest run (1,467 bytes).
     - ``rx_pair_drain_ack``
   * - NR-24
     - minor
     - Runts with a complete TCP header (58 bytes) at the minimum gap start
       every 9 cycles, and the MAC drops them only at their end, so their
       headers are parsed 9 cycles apart. Each header cuts the open drained
       segment, and drained commits follow 9 cycles apart, against the
       10 cycles stated in sections 4.9.2 and 5.3 and asserted by
       ``a_drain_commit_gap``.
     - Fixed in sections 4.9.2 and 5.3 and in ``a_drain_commit_gap``,
       which now holds drained commits 9 cycles apart. Under such runts
       the wait of F + 9 for the last transfer of a run (architecture
       section 3.7.4) is never met, so the run would not end while they
       arrive. The last transfer now waits for F + 8, which still spaces
       the engine's own ends 9 cycles apart.
     - ``a_drain_commit_gap`` in ``rx_pair_room`` and
       ``rx_pair_drain_runt_flood``, whose headers come 9 cycles apart
   * - NR-25
     - minor
     - The first row of the table of drain waits (section 4.9.2) compares
       the previous segment's last transfer on ``dec_tdata`` with the
       selection cycle. Read so, after a header in cycle h the first
       transfer is selected in h + 7 at the earliest, and between minimum
       frames a run gets 3 transfers in 10 cycles, not the 5 of the drain
       progress table.
     - Fixed in the table of drain waits (section 4.9.2).
     - ``rx_pair_drain_between`` (5 transfers in every 10 cycles) and
       ``a_drain_wait_first``
   * - NR-26
     - minor
     - Section 4.9.2 says that the last transfer of a drained segment has
       TKEEP zero when the lane ended the segment at a header, or when a
       framing error masks every lane, "and then has ``frame_err`` set".
       Read as written, a valid stream cut by a header carries
       ``frame_err``, and it does not decode the same live and drained.
     - Fixed in section 4.9.2. ``a_drained_mark`` of the deframer's
       bound checker accepts a drained mark on an empty transfer without
       ``frame_err``.
     - ``rx_pair_drain_empty_cut`` and ``a_drained_mark``
   * - NR-27
     - minor
     - A run with another session ready ends with the first transfer that
       brings it to 1,460 bytes or more, so a run from lane 5 is 1,467
       bytes in 184 transfers. The store sizes table gives 1,460 bytes,
       and the run-ahead figure counts 185 transfers.
     - Fixed in the store sizes table and the run-ahead text of section
       4.9.2 (184 transfers, 395 of the 397 cycles).
     - ``rx_pair_drain_ack`` (1,461 bytes from lane 3, and 1,467 bytes
       in 184 transfers from lane 5, cut by the 183rd)
   * - NR-28
     - minor
     - Between minimum frames with the start character of one in cycle s,
       the run of session Z reaches 1,460 bytes and ends with its last
       transfer in s + 17, because
       session X is ready with a first run that a live frame of X has
       already covered. The next frame is a stored segment of X above
       RCV.NXT with its verdict V in s + 22, and its merge writes the runs
       of X in V + 3. The next start is in s + 25 at the earliest (e + 8 and
       quiet), which is V + 3, so the discard of X starts in the cycle of
       the merge, with runs that the candidate read in V + 1. The documents
       give the write cycle of a drain end but not of a discard. A discard
       formed from that read drops the stored segment from the runs, and a
       discard written in V + 3 meets the merge, which the bound checker
       forbids. With 6 quiet cycles every merge landed before a start.
     - Fixed in section 4.9.2. A discard is decided in a quiet start
       cycle d, forms the runs from those of d + 1 and writes them in
       d + 2, after every merge that can land before it. The bound
       checker's merge and end checks take discards, which share the end
       write.
     - ``a_merge_end_apart`` and ``a_end_runs_current``, which see
       discards as ends, in every test with the store. No directed test
       builds the timing of the failing case

The findings below came from tests and tracing after the fourth review,
not from a review of the documents.

.. list-table:: Findings from tests
   :header-rows: 1
   :widths: 6 8 40 30 16

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - NR-29
     - minor
     - One unknown client ID comes in a CANCEL_ACK on session 3 (port 1)
       and on session 2 (port 0). Port 1 commits first, but its record has
       11 records ahead of it in the application FIFO, both records reach
       the two queues of bank 1 in one cycle, and the bank's round robin
       reports port 0's event first. The reference model required commit
       order across ports, which the banked table cannot give without
       stalling.
     - Model and document fault. Section 3.5 states that events of one ID
       keep their record order on each receiving port and come in either
       order between ports. The model matches an event by ID and session.
     - ``top_large_rx_ooo_random`` (seeds 1 to 5 passed on the tree of the
       fix), ``model_orders``
   * - NR-30
     - minor
     - The venue of session 1 reports a fill for an order that session 0
       sent, and session 1 arms a cancel of it. The engine matched records
       and originals within the session while the model matched any
       session, and the specification said neither.
     - Specified in section 3.1. Client order IDs are unique over the
       table, and every other match is made within one session. The model
       follows it.
     - ``top_small_order_other_session``
   * - NR-31
     - serious
     - The deframer's duplicate test of a length split across two beats
       looked one beat ahead and assumed the beats of a segment arrive in
       consecutive cycles. A drained segment of the drain in free cycles
       can pause between transfers, and the consecutive-beat assertion
       stopped ``top_small_rx_ooo_random`` and the replay tests.
     - The look-ahead already took a message as sequenced when the next
       beat was not on the input. Section 5 now allows a session message
       among duplicates to be dropped from the stream at any transfer end,
       and the assertion was removed. The model accepts either outcome at
       such a byte only.
     - ``top_small_replay_split``, ``top_small_replay_random``,
       ``top_small_rx_ooo_drain_kill``
   * - NR-32
     - minor
     - The held-run table of the out-of-order store was restructured into
       row, merge, release and tag modules with a ready bit per session and
       a rotating drain pick. This architecture change has not had a design
       review of its own.
     - Closed by the fifth review, which found no design fault and four
       faults of the specification and the store model (NR-34 to NR-37).
       The ready bit (``a_ready_exact``) and the pick (``a_pick_one``,
       ``a_pick_rotation``) are checked by the bound checker in every
       cycle.
     - The tests named in the fifth review
   * - NR-33
     - serious
     - On the tree that joined the drain in free cycles and the
       restructured store, ``top_large_tx_rto_chain`` stopped on the
       collision assertion of the store RAM: a drain read and the write of
       a stored frame's read-modify-write met on one word. A drained run now
       goes on after a frame of its own session is stored, and the frame's
       write queue can still be writing a word of the run when the drain
       reads it. A RAM macro returns an undefined word in that cycle, so
       drained bytes could be corrupted. Each branch alone passed the test,
       and the cycle that brings the two together was not traced further.
     - The store RAM allows the collision and forwards the written word to
       the read of the same word in that cycle, so the drain reads the
       word as written.
     - ``top_large_tx_rto_chain``
   * - NR-39
     - serious
     - The small-build netlist failed ``order_idle`` and ``rx_deframe`` on
       the FCS of every transmitted frame, while the RTL passed. The Yosys
       slang frontend sign-extends the part-select ``offset[1:0]`` of the
       signed variable ``offset`` in the FCS lane select of gy_mac_tx
       (``fcs_source[8*offset[1:0]+:8]``), so FCS bytes 2 and 3 selected
       no data and synthesis removed ``fcs_q[31:16]``. Every frame of a
       chip built from that netlist would have been dropped by the venue.
     - The index is built by concatenation (``{offset[1:0], 3'b000}``).
       No other part-select of a signed variable is used as an index in
       the RTL.
     - ``make gate-top_small_order_idle``,
       ``make gate-top_small_rx_deframe``

The fifth review read the restructured out-of-order store (NR-32) against
the specification, sections 4.9 and 5.3. It worked the cases below through
the RTL of gy_tcprx_ooo and its submodules (tags, runs, row, merge, release,
drain and wr) and of the acceptance lane gy_tcprx_lane, including the tag
load of free blocks made for timing, and compared the open timings of
section 4.9.1 with the store model (dv/model/gy_store.c). The findings are
listed in the following table. In it, S is the start cycle of a drained run
and V the verdict of a frame.

.. list-table:: Fifth review
   :header-rows: 1
   :widths: 6 8 40 30 16

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - NR-34
     - minor
     - Sessions 3 and 5 of port 0 are ready and the last run of the port
       ended on session 2. A stored segment of session 3 merges into its
       runs in cycle M, and a session reset of session 7 in M holds every
       start until M + 4. Section 4.9.2 chose the session of a run starting
       in S = M + 4 in S - 2 from the sessions ready in S - 3 and not
       written then, which gives session 3. The ready bit of a row
       (gy_tcprx_ooo_row, ``ready_q``) is cleared in the cycle after a
       write, and the drain engine registers the pick (``drain_pick``) in
       ``pick_q``, so the choice in S - 2 is made from readiness in S - 4,
       and session 5 starts.
     - Document fault. Section 4.9.2 now chooses the run that starts in S
       from the sessions ready and not written in S - 4, searching from the
       last run end in S - 4 or earlier. This agrees with its own rule that
       a run starts at least 4 cycles after its session becomes ready.
     - ``a_pick_rotation`` checks the pick against the ready bits in every
       test with the store. No test builds the case
   * - NR-35
     - minor
     - Session A is ready with first run [x, y). A segment of A at
       [y, y + 100) is stored with its verdict in V, and its merge writes
       the first run [x, y + 100) in V + 3. The segment's last store write
       falls in V + 4, so the run of A starts in V + 5. Section 4.9.2 ended
       the run with the first run as it stood at the start, at y + 100.
       The drain engine (gy_tcprx_ooo_drain, ``len_left_q``) reads the
       first run and RCV.NXT 2 cycles before the start, before the merge
       has landed, and stops at y. The bytes from y are delivered by a
       second run with its own end and immediate ACK.
     - Document fault. The architecture describes the early read (section
       3.7.4). Section 4.9.2 now ends a run with the first run as it stood
       2 cycles before the start cycle.
     - No test checks the end of a run against its start cycle. The store
       model accepts either end, because it keeps the first-run ends of
       merges up to 256 cycles before a run
   * - NR-36
     - minor
     - Section 4.9.1 did not state when a byte takes its block, and the
       store model placed the take between the byte's cycle c on
       ``xgmii_rx`` and c + 5, with two ports ordered by c. A store word
       takes its block when the segment's last byte in the word has
       arrived (gy_tcprx_ooo_wr, ``push_cur``, and ``flush_valid_q`` for a
       word spilled by the last beat), from c + 3 to c + 7. With one block
       free, session 1 on port 1 reaches its next window with a byte in
       lane 7 of the beat in cycle c, and session 0 on port 0 with a byte
       in lane 0 in c + 1. Both words take in c + 7 and port 0 gets the
       block, where the model stores session 1's segment and drops session
       0's (reproduced with the model alone). A release that frees a block
       in c + 6 or c + 7 is outside the model's range as well. The header
       cycle was also open, and the model allowed any cycle from the start
       character to the one after the first payload byte.
     - Specified in section 4.9.1: the take cycle of a store word and of a
       byte, the order of two ports by take cycle, and the header cycle
       (s + 8 for an untagged frame from lane 0, s + 9 otherwise). The
       store model now takes each word at its take cycle and orders two
       ports by it, port 0 first on a tie.
     - ``top_large_store_tie`` (the case above), ``model_rx_store_timing``
   * - NR-37
     - minor
     - Session A holds four runs, and a live segment moves RCV.NXT past the
       first while the engine of its port holds a run of another session
       for some hundreds of cycles. Before A's discard, a stored segment of
       A above its runs is merged. The passed run still counts
       (gy_tcprx_ooo_merge, ``n_valid``), so the segment is dropped as a
       fifth run. The store model removes a passed first run at the verdict
       that passes it and stores the segment. With the discard time open,
       the model also freed its blocks from 5 cycles after that verdict
       with no upper bound, and let a header of the session meet a due
       discard as a drain under way, which the design never does
       (``busy_valid`` is clear for a discard).
     - Specified in section 4.9.1: the passed run counts until the discard
       writes the runs, a discard is never under way, and its write falls
       in V + 7 on an idle port and by V + 14 + 397k under the minimum-size
       frames of section 4.9.2 with k runs ahead. The store model now
       keeps the passed run until its discard and frees its blocks within
       that range.
     - ``model_rx_store_discard`` (model alone). No top-level test builds
       the merge against a due discard
   * - NR-38
     - minor
     - Section 4.9.1 checks the lowest-numbered requesting session each
       cycle and bounds every release at SESSIONS + 8 cycles after its
       request E. Timer expiries are served one per pick (section 5.3), so
       FIN-WAIT-2 expiries of 58 lower sessions at one tick can close them
       in E to E + 57, E being the merge of a killed segment of session 63.
       Killed segments of two other lower sessions every 10 cycles on both
       ports add 15 merge requests by E + 70. Session 63 is then checked in
       E + 74 and its blocks are free from E + 78, past E + 72. A segment
       that needs a block in between is dropped and recovered by the
       venue's retransmission.
     - Open. Found by reasoning while the burst test was written. Either
       the bound is restated for request storms or the check serves
       sessions in rotation.
     - ``top_large_release_burst`` holds the bound under the burst it can
       build (SESSION_CMD resets one per 3 cycles), which does not reach
       the case

The cases below were worked through the RTL and hold as the specification
states. Each gives the signals that decide it and the tests read for this
review that exercise it.

.. list-table:: Cases without a finding
   :header-rows: 1
   :widths: 20 50 30

   * - Case
     - Design
     - Covered by
   * - Two ports writing one session
     - Not reachable. A segment that resolves to a session of the other
       port is neither stored nor delivered (gy_tcprx_lane, ``hdr_q.foreign``
       clears ``synced``), so the blocks, write queue, pending marks and runs
       of a session belong to one port.
     - ``tcprx_foreign_port`` sends foreign segments at RCV.NXT only. No
       test sends one above RCV.NXT
   * - A block freed and taken in one cycle
     - Cannot happen. A release in X + 3 (``release_now``) clears the valid
       bit at the end of that cycle, and only a block that is not valid in
       the take cycle is taken, so the first take is in X + 4. The tag
       fields of a free block are loaded in every cycle from the word of the
       port whose pick it is (``load_port1``), and every reader qualifies
       them with the valid bit (the lookups, ``rmw_tag_ok``, the release
       compare and the bound checker), so the timing change of
       gy_tcprx_ooo_tags is safe.
     - ``a_blocks_conserved`` and ``a_one_block_per_window`` in every test
       with the store
   * - The only free block wanted by both ports
     - Port 0 takes the lowest free block and port 1 the highest. With one
       free and both allocating, ``alloc_ok`` of port 1 is cleared and the
       tag fields load port 0's word.
     - ``top_large_rx_ooo_last_block`` (one cycle, port 0 wins),
       ``top_large_store_race`` (unequal lengths, and a race that port 1
       wins because port 0 takes later)
   * - A release meeting a write
     - A word that finds the block in X + 3 keeps it through ``touch``,
       and one that finds it earlier sets ``pend_q``, which the check
       skips until the merge of its port. A queued write whose block was
       released is dropped by ``rmw_tag_ok``. A window that its session
       takes again is written only through the same port's queue, in
       order, so a late write of a dropped frame never lands after a newer
       one.
     - ``a_held_has_block`` in every test with the store. No directed test
   * - A drain read meeting a write (NR-33)
     - A queue writes a word one cycle after reading it, and a drain read
       of that word in the write cycle takes the written word
       (``fwd_valid_q``, ``fwd_data_q``). A queue never reads in a drain's
       cycle nor twice running, so no other read meets a write of its word.
     - No directed test
   * - Session reset in mid-drain
     - The runs are cleared in the reset cycle and the engine stops
       selecting (``reset_here``). A read granted in that cycle returns
       into the held engine, and the release frees the blocks no earlier
       than 5 cycles after the reset. The end is cancelled as NR-22 states.
     - ``top_small_rx_ooo_reset_drain``
   * - Sequence wraparound
     - Run, merge and drain compares use 32-bit differences, the lane
       clamps its offsets, and the release compare uses 24-bit window
       differences.
     - ``top_small_rx_ooo_wrap``
   * - The store full
     - A word that finds no free block is not queued and sets
       ``alloc_fail``, which the merge reads in V + 3. The next frame's
       first word comes in V + 8 at the earliest, so the flag and the
       port's pending marks, cleared by the same merge, never mix two
       frames.
     - ``top_small_rx_ooo_full``, ``top_small_rx_ooo_kill``,
       ``rx_pair_ooo_full_short`` (a one-beat segment that finds no block)

The take and header cycles of section 4.9.1 were checked on a trace of
``top_small_rx_ooo_random`` (seed 1, which passed) with a monitor bound to
the store for the purpose and not kept in the tree. Every header came 8
cycles after a start in lane 0 and 9 after a start in lane 4, and every
store word took its block 3 cycles after the beat of its last byte on
``xgmii_rx``, or 4 for a word spilled by the last beat. The trace held no
tagged frame, so the header cycle of a tagged frame rests on the parser's
RTL alone.

Two points were seen but not settled. The lookup of port 0 still reaches the
data inputs of the tag fields through the port select (``load_port1``
depends on ``word_hit``), and no synthesis ran here to see whether the
-17 ps path is closed. A run or discard starts only in a quiet cycle with
the port's store writes finished, which back-to-back stored frames leave
for one or two cycles per frame, and no figure bounds a start under such
traffic. The release bound of SESSIONS + 8 cycles, which a burst of session
resets could exceed, stands in the README's known issues.

The review did not read gy_tcprx_ack, the deframer's handling of drained
segments, the RAM wrapper, the checker gy_tcprx_chk, the test
``top_large_tx_rto_chain`` of NR-33, or the unit receive-pair tests other
than ``rx_pair_ooo_full_short`` and ``rx_pair_ooo_merge_end``. The spacing
of drained commits in section 5.3 was taken from the fourth review and not
worked again, because the restructure left the drain engine's waits
unchanged.

The faults below were seen at the ports of ``gy_toe`` with inputs that the
specification allows. Each was mended at its cause in the RTL, and each test
named failed on the RTL before the mend.

.. list-table:: Findings at the ports
   :header-rows: 1
   :widths: 6 8 40 30 16

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - NR-40
     - serious
     - A host transmit frame of one transfer is popped and committed in its
       grant cycle. The commit carried the kind and session of the frame
       before, the grant cleared the committed and host-done flags in the
       same cycle, and the port's transmit side stopped for good.
     - gy_txspec_asm takes the kind and session of a commit in the grant
       cycle from the grant, such a commit sets both flags, and ``sof`` is
       cleared after every beat.
     - ``tx_host_short``, ``top_small_host_short_frame``,
       ``top_large_host_short_frame``
   * - NR-41
     - serious
     - With the peer window at zero a heartbeat waits for the send limit,
       and the session offered only its highest request, so the
       zero-window probe and the keepalive below it were never sent and
       the session went silent. Stale keepalive and probe requests left
       after a window update.
     - The session offers the highest request that can be sent. A
       keepalive request is withdrawn when data is outstanding, the state
       changes or a segment restarts its timer, and a probe request when
       the window opens. gy_txsched_port checks a keepalive again at grant.
     - ``session_zwp_held_small``, ``session_zwp_held_large``,
       ``top_small_persist_probe``, ``top_large_persist_probe``,
       ``top_*_zero_window_probe``, ``top_*_zero_window_keepalive``
   * - NR-42
     - serious
     - A segment whose first delivered byte comes after the next frame's
       start character took that frame's receive stamp (a retransmission
       overlapping RCV.NXT with one or two new bytes).
     - gy_frame takes the stamp at the frame's header, which always comes
       before the next start character's stamp is written, and holds it
       for the segment.
     - ``frame_stamp_late``, ``top_*_rx_stamp_late``,
       ``top_*_rx_stamp_overlap``
   * - NR-43
     - serious
     - Arm lookups of the order table read key copies A and B in the cycle
       the update pipeline wrote the same word, and a fakeregfile macro
       returns an undefined word then. Cancels were refused UNKNOWN_ORIG
       and a new order was placed into a full set.
     - gy_ordtab compares each way's write address with the arm read
       address and forwards the written key. The macro model returns an
       unknown word on such a read for every user of the macro.
     - ``ordtab_cancel_small``, ``ordtab_replace_small``,
       ``ordtab_random_small``, ``ordtab_random_large``, ``ram_1r1w_macro``
   * - NR-44
     - serious
     - A close or reset written while an open held behind a pending RST
       was in the session pipeline did not replace it. The held open was
       posted again behind the close and the session logged in again.
     - A reposted command is marked and acts only while the new context
       bit ``open_held`` is set, which every command clears in stage 2.
     - ``session_held_open_cmds_small``, ``session_held_open_cmds_large``,
       ``top_small_cmd_held_open``, ``top_*_close_held_open``,
       ``top_*_reset_held_open``
   * - NR-45
     - minor
     - A cancel whose own client order ID was held by a live order was
       refused UNKNOWN_ORIG, or accepted and sent with that ID.
     - The cancel branch of the refusal cause tests the new ID ahead of
       UNKNOWN_ORIG. The reference model had the same fault and was
       corrected.
     - ``ordtab_cancel_dup_small``, ``ordtab_cancel_dup_large``,
       ``top_*_cancel_dup_id``
   * - NR-46
     - minor
     - A LOGIN_ACCEPT followed by a framing error in the same segment was
       ignored, because the framing error was acted on at the frame-commit
       event, ahead of the segment's records.
     - The frame commit posts a framing-error flag, which gy_session_in
       holds until the committed venue records of both ports are taken.
     - ``top_*_login_frame_err``, ``top_*_login_accept_framing_error``
   * - NR-47
     - minor
     - A SYN-ACK in SYN-SENT that did not acknowledge the SYN was answered
       with a pure ACK.
     - The lane takes a SYN-ACK only when SEG.ACK = SND.NXT with the SYN
       outstanding, and discards any other whole.
     - ``tcprx_synack_unacked``, ``top_*_synack_unacked``,
       ``top_*_synack_bad_ack``
   * - NR-48
     - minor
     - Data of a segment without the ACK bit, or with SEG.ACK above
       SND.NXT, was delivered and committed.
     - SEG.ACK - SND.NXT is registered at the header. Such a segment
       delivers nothing, is not stored and takes no FIN, and the second
       kind is answered with an ACK of RCV.NXT.
     - ``tcprx_ack_check``, ``top_*_rx_no_ack_bit``,
       ``top_*_rx_ack_above_nxt``
   * - NR-49
     - minor
     - At a timeout the FIN above unacknowledged data was sent again before
       the retransmission from SND.UNA.
     - The FIN is requested at once only when it alone is outstanding.
       Otherwise it waits for a retransmission commit that ends at
       SND.NXT - 1 or an ACK of SND.NXT - 1. Retransmission commits are
       session events.
     - ``top_*_fin_after_rtx``, ``top_*_timeout_resend_order``
   * - NR-50
     - serious
     - A session reset that met the first beat of a drained segment let the
       segment commit after the engine's RST had started, and its deframer
       state was written back after the clear (``a_clear_not_first``).
     - A clear that arrives with the first beat of its own session kills
       that segment, which decodes from the state the clear found and
       writes nothing back. The assertion now covers live first beats,
       which the lane holds back, and ``a_clear_kills`` covers the drained
       case, because a one-transfer drained segment must still carry its
       kill mark.
     - ``rx_pair_drain_reset_first``, ``top_small_rx_reset_first``,
       ``top_small_rx_ooo_reset_first_beat``, ``make formal`` (deframer
       proofs offer the meeting)
   * - NR-51
     - minor
     - A discard could start in the cycle that a merge of its port lands,
       so its end and the check after the merge read the run port in one
       cycle, and the check was dropped (``a_one_reader``).
     - A discard does not start in a cycle in which a merge of its port
       lands.
     - ``rx_pair_ooo_discard_merge``, ``top_small_rx_ooo_impair``,
       ``top_small_rx_ooo_merge_drain``
   * - NR-52
     - serious
     - A timeout's retransmission was cut from the command's range without
       the send limit. When the peer shrank its window, or moved SND.UNA
       with a shrunk window, before a cut's grant, the scheduler discarded
       the cut and the stage cut the same segment again for as long as
       the window stayed small, so no later retransmission of the port was
       sent.
     - gy_rtx_stage samples the send limit with SND.UNA and SND.NXT at each
       load and cuts within it. When nothing fits, the command ends and the
       session waits for an ACK or its next timeout.
       ``a_stage_in_plan`` holds every cut inside the sampled plan.
     - ``rtx_shrink_*``, ``rtx_shrink_una_*``,
       ``top_*_rtx_shrink_window``, ``top_*_rtx_shrink_ack``
   * - NR-53
     - minor
     - The acknowledgment check of the receive lanes read the SND.NXT of
       session_hot, which shows a frame's commit only once gy_session has
       taken its event. A venue segment that acknowledged the engine's
       last frame and started right after it was dropped, and a SYN-ACK
       that met a late SYN commit would have been discarded.
     - Each port's receive lane reads that port's recent commits with the
       header's session, so SEG.ACK is checked against every frame
       committed before the header. In SYN-SENT a held end counts only as
       ISS + 1, because an entry can outlive a session reset.
       ``a_commit_before_seg`` holds the session's own order of a commit
       before a later segment.
     - ``tcprx_ack_sent``, ``tcprx_synack_sent``,
       ``tcprx_synack_stale``, ``top_*_ack_race_*``
