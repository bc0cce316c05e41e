==========================
Gauley-TOE Formal Proofs
==========================


SymbiYosys proves three parts of the block at small sizes: the deframer
gy_frame at two sessions, the retransmit rings of gy_rtx with the append
buffer of gy_txspec, and the arm-to-wire bound of gy_txsched with the MAC
transmitter. Each proof has a harness in
``dv/formal/<name>/`` that instantiates the units, drives their inputs under
the assumptions listed below and adds the properties that need signals from
more than one unit. The other properties sit in the bound checkers of the
units. The front end (Yosys ``read_slang``) takes only immediate assertions
and clocked assertions of one expression, so each property that a proof
takes is written in that form under an ``f_`` label. The concurrent form of
the same property sits beside it under an ``a_`` label, outside ``FORMAL``,
and both forms run in Verilator in every test that binds the checker.

``make formal`` runs the proofs of CI and ``make formal-regress`` the longer
ones. A proof passes only when sby reports PASS. A failed, undecided or
timed-out run fails the target.

1 Deframer
==========

1.1 Model
---------

The deframer gy_frame is proved with SymbiYosys at two sessions. The
harness ``fv_frame`` drives the unit's inputs freely within the rules of
section 1.2 and compares every output with a reference written from the interface
specification (sections 4.2 to 4.5, 4.7, 5 and 5.2). The reference keeps, for
each session, the position of the committed byte stream inside its current
message, with the length, type, the field bytes from offset 3, the last
three bytes, the count of sequenced messages since reset, which a clear
keeps, the count of session records since the session's clear and whether
a cut mark is owed. For replay it also keeps the count of duplicates still
to drop, whether the open message is one of them, whether its first byte
ended a transfer and waits for its length, and whether a framing error was
found. A segment is decoded from a working copy that replaces the committed
one only when the segment commits, so every killed segment leaves the
reference where it was. Retransmitted bytes may differ from the
killed ones, which covers more than the venue can send.

The venue stream holds HEARTBEAT and LOGOUT (3 bytes), LOGIN_REJECT
(4 bytes), LOGIN_ACCEPT (11 bytes) and REJECT (12 bytes). REJECT is the
shortest application message, so the stream covers application records,
sequenced messages and messages that span three beats. Every byte from
offset 3 is free, so a LOGIN_ACCEPT can name any replay number R against the
next expected number N (SESSION_IN_VSEQ + 1 as the deframer counts it).
R < N makes the next N - R sequenced messages duplicates, and R > N is a
framing error at the LOGIN_ACCEPT's last byte, after which the session is
dead until it is cleared.

The reference applies the replay rules as follows.

* A message is judged from its length field and dropped from its first
  byte on. While duplicates remain, a message of a sequenced length is
  dropped. A message whose first byte is the last byte of its transfer is
  judged when the segment's next transfer, holding its second byte,
  follows in the next cycle. Otherwise (segment end, a gap, or an empty
  last beat) it is dropped while duplicates remain, whatever it proves to
  be.
* A dropped message has TKEEP, ``msg_start`` and ``msg_end`` clear in its
  lanes and a zero ``end_type`` element in its place. A dropped sequenced
  message makes no record, is not counted and takes one from the count. A
  dropped session message makes its record and takes nothing. A dropped
  message is never open, so a clear that finds one owes no cut mark.
* A transfer whose lanes are all dropped is still delivered, with TKEEP
  zero.
* From a framing error on, no byte of the segment is delivered and the
  LOGIN_ACCEPT makes no record. ``frame_err`` is set on every transfer from
  the one covering the error lane, the mark included, and in the commit
  summary. When every lane of the segment is lost, the mark is a null
  transfer that is also the segment's first, with ``seg_first`` and any owed
  cut mark.
* A dead session's segments deliver no transfer and no mark, make no
  record and leave the session's state as it was. Their commit summary is
  not checked.
* A dropped message's end counts as a message end in the activity flag of
  the commit summary.

At two sessions every array of the unit elaborates as it does in the
product. The state and field RAMs are flops, the session commit FIFO is a
flop array, and the application commit FIFO of 256 records maps to 128 x 64
fakeregfile tiles, whose behavioural model is read as it is. No RTL is
changed for the proofs.

1.2 Input rules
---------------

The inputs follow the rules of the acceptance lane that feeds the unit:

* A segment is a first beat, any number of beats with gaps between them,
  and a last beat. The first beat may start on any lane, later beats start
  on lane 0 and every beat but the last fills lane 7. Only a last beat may
  be empty.
* One segment is open at a time. The next first beat may come in the cycle
  in which the previous segment closes, and a session's next first beat
  comes at least 3 cycles after the close of its previous segment.
* A live segment gets one verdict, good or bad, for its own session, in the
  cycle of its last beat or later. Verdicts of frames that deliver nothing
  come only while no live segment is open. A drained segment has no verdict.
* A clear names any session at any time except in the cycle of that
  session's first beat.
* A segment starts only when the session commit FIFO has room for the
  session records it will make plus 3 for each beat of the previous 4
  cycles. It makes at most 4 session records. The record backstop kill is
  taken as unused, which the bound checker asserts in every simulation.
* A connection makes at most 4 session records (LOGIN_ACCEPT,
  LOGIN_REJECT, LOGOUT), counted from the clear of its session over
  committed segments. A killed segment's records do not count.
* A LOGIN_ACCEPT names any R, except in ``formal_frame``, which sets
  ``REPLAY`` to 0 and keeps R = N. ``REPLAY_AHEAD`` set to 0 leaves out
  R > N alone.
* The record ready inputs are free.

A live segment's verdict may come with its first beat in the cycle in which
a drained run closes. ``formal_frame`` and ``formal_frame_drain_verdict``
offer this case and the record runs leave it out.

1.3 Properties
--------------

The properties below are immediate assertions in the harness or in the bound
checker. The checker keeps the concurrent form of each of its own properties
beside the formal form, and those run in Verilator in every test that binds
it.

.. list-table:: Deframer properties
   :header-rows: 1
   :widths: 26 52 22

   * - Property
     - Statement
     - Run
   * - ``f_data_*``
     - Every accepted byte before a framing error is on the stream two
       cycles after it is taken, once, in its lane, with its session,
       first-transfer flag, cut mark, drained flag, timestamp, framing error
       flag, message start and end marks and end types as the reference
       decodes them. The lanes of dropped duplicates are delivered with
       TKEEP and marks clear.
     - ``formal_frame``
   * - ``f_data_dup_lanes``, ``f_data_dup_empty``
     - No lane of a dropped duplicate has TKEEP, ``msg_start`` or
       ``msg_end`` set, and a transfer whose lanes are all dropped is
       delivered with TKEEP zero.
     - ``formal_frame``
   * - ``f_no_extra_transfer``, ``f_mark*``, ``f_close``
     - No other transfer is made. The segment closes when the reference
       closes it, and the commit or kill mark follows one cycle later with
       the reference outcome: commit for a good verdict or a drained run,
       kill for a bad verdict or a clear no later than the verdict. The mark
       carries the segment's framing error flag. A null mark has
       ``seg_first`` and the owed cut mark only when no lane of the segment
       was delivered. A dead session's segment has no mark.
     - ``formal_frame``
   * - ``f_summary*``
     - The commit summary is posted for committed segments only, with the
       session, the activity flag, the count of sequenced messages, which
       leaves out duplicates, and the framing error flag.
     - ``formal_frame``
   * - ``f_state_write``, ``f_state_release``, ``f_state_session``,
       ``f_state_write_commit`` (checker)
     - After the start-up sweep the state RAMs are written only by the
       write-back of a committed segment, two cycles after its close, so a
       killed segment leaves its session's state as it was. A clear of the
       session in those cycles leaves it cleared.
     - ``formal_frame``
   * - ``f_kill_rollback`` (checker)
     - A kill returns the session FIFO write pointer to the segment's mark.
     - ``formal_frame``
   * - ``f_no_forward`` (checker)
     - No first beat reads a session whose write-back is still pending.
     - ``formal_frame``
   * - ``f_lemma_*``
     - The design state matches the reference: segment tracking, carried
       state with its session record count, duplicate count and framing
       error, state and field RAM words, field buffer, close pipeline,
       write-back data, the dead-session and error flags of the segment
       and the records built in the record stage, so no duplicate reaches
       a commit FIFO.
     - ``formal_frame``
   * - ``f_ses_after_commit``, ``f_app_after_commit``
     - No record is popped before its segment commits (harness), and no
       more records are popped than the commit marks on the stream have
       released (checker).
     - record runs
   * - ``f_ses_watched``, ``f_ses_record``, ``f_app_watched``,
       ``f_app_record``
     - The record popped with number n is the n-th committed record of its
       FIFO, with every field intact. The number n is free and fixed for the
       run.
     - record runs
   * - ``f_ses_offered``, ``f_app_offered``
     - A committed record is offered no later than 3 cycles (session FIFO)
       or 5 cycles (application FIFO) after its segment closes, until it is
       popped.
     - record runs

1.4 Runs
--------

``formal_frame`` proves every property except the record properties by
k-induction at depth 4 (smtbmc with bitwuzla, state kept as bit-vectors
with ``--stbv``), with every LOGIN_ACCEPT naming R = N.
``formal_frame_replay`` proves the same properties by the same induction
with any R, so with dropped duplicates, messages judged at a transfer end,
the framing error of R > N and dead sessions. The lemmas
make the properties inductive, so the result holds for any number of
segments, any interleaving of the two sessions and any kills. The record
runs take those properties as proved and check the record properties by
bounded model checking, with any R. ``formal_frame_drain_verdict`` checks
every property, the record properties included, to depth 8 with a verdict
allowed at the close of a drained run and any R.

Reset takes step 0 and the state sweep steps 1 and 2, so the first beat is
in step 3. A session record can be popped 3 cycles after its segment closes
and an application record 4 cycles after it. Depth 9 (steps 0 to 8) covers
two segments of two sessions back to back, the first closing in step 4 and
the second, killed or committed, in step 5, with the session records of
both and the application records of the first popped. Depth 12 (steps 0 to 11) covers the case of two sessions in which
session 0 sends a message in two segments with a killed segment of session 1
between them: the first part in step 3, the killed segment in step 4, the
second part in step 7, its close in step 8 and the pop of its record in
step 11.

A LOGIN_ACCEPT with R < N makes the next REJECT a duplicate, whose first
lanes reach the stream in step 7 at the earliest, and a LOGIN_ACCEPT with
R > N sets ``frame_err`` on the stream in step 7. Two bounded runs of a
copy of the harness, each with an added assertion that no dropped lane, or
no framing error, reaches the stream, failed in step 7, so both cases lie
within the depth of ``formal_frame_drain_verdict``. A record popped after a
dropped duplicate needs a LOGIN_ACCEPT and two REJECTs, 35 bytes, and
cannot be popped before step 12.

The runs below were measured on this tree on an 8-core machine shared with
synthesis and layout runs (load about 13), ``make formal`` with one job and
``make formal-regress`` with two. CPU time is the process time that sby
reports, and wall time is the time the make target took.

.. list-table:: Deframer runs
   :header-rows: 1
   :widths: 30 14 8 16 12 10 10

   * - Target
     - Method
     - Depth
     - Engine
     - Result
     - CPU
     - Wall
   * - ``formal_frame``
     - k-induction
     - 4
     - smtbmc --stbv bitwuzla
     - pass
     - 149 s
     - 181 s
   * - ``formal_frame_records``
     - bounded
     - 9
     - smtbmc bitwuzla
     - pass
     - 49 s
     - 52 s
   * - ``formal_frame_drain_verdict``
     - bounded
     - 8
     - smtbmc bitwuzla
     - pass
     - 133 s
     - 168 s
   * - ``formal_frame_replay``
     - k-induction
     - 4
     - smtbmc --stbv bitwuzla
     - pass
     - 320 s
     - 338 s
   * - ``formal_frame_records_deep``
     - bounded
     - 12
     - smtbmc bitwuzla
     - pass
     - 439 s
     - 470 s

``formal_frame``, ``formal_frame_records`` and
``formal_frame_drain_verdict`` run in ``make formal``, about 5.5 minutes of
CPU together. ``formal_frame_records_deep`` and ``formal_frame_replay`` run
in ``make formal-regress``. The figures given here before replay was
offered were 112 s, 36 s and 65 s of CPU. Run side by side with the harness before
the change, ``formal_frame`` took 132 s against 117 s, and 161 s without
``--stbv``. ``formal_frame_drain_verdict`` doubled, because its bounded run
now carries the duplicate count, framing errors and dead sessions.

Two faults planted in copies of the unit show that the properties can fail.
A write-back of killed segments fails ``f_state_write`` and
``f_state_write_commit`` at step 7, and a REJECT reason taken from offset 10
instead of 11 fails ``f_lemma_rec_app`` at step 7, each in a bounded run of
the ``formal_frame`` properties. Two more were planted for the replay rules,
each in a copy of gy_frame_chain. With the framing error of R > N removed,
the ``drain_verdict`` task fails ``f_data_keep``, ``f_data_starts``,
``f_data_ends`` and ``f_data_types`` at step 7. With the end type of a
dropped duplicate left in place of zero, the ``drain_verdict`` task passes,
because the duplicate's end reaches the stream in step 8 at the earliest,
and the induction of the ``replay`` task fails ``f_data_types``.

1.5 Limits
----------

The only framing error offered is the LOGIN_ACCEPT with R > N. Length and
type errors and the fifth session record of a connection are not covered
by the proofs, and neither is a framing error in the middle of a message
other than at a LOGIN_ACCEPT's last byte. The unit testbench covers them.
The harness lets a live segment pause between beats, which the receive
path does not do, and judges a message whose first byte ends the transfer
before such a pause as it judges one in a drained segment, without its
length. The harness takes a dead session's segments to deliver no mark, which
section 4.4 of the specification implies by "delivers nothing" but does not
state for the mark, and leaves their commit summary free. Message types of
16 bytes and more (ACK, FILL, CANCEL_ACK, BULLETIN) are not offered, so
every duplicate is a REJECT, although the harness can offer ACK
(``MSG_MAX`` of 16), which was not run. The application FIFO never comes
near full within the depth of the record runs, and the record properties
are bounded. A record popped after a dropped duplicate needs more than
depth 12 (section 1.4), so the record runs do not reach one, and the
absence of duplicate records rests on the record-stage lemmas of
``formal_frame_replay``, which runs in ``make formal-regress`` only. In
``make formal`` the replay rules on the stream are checked by
``formal_frame_drain_verdict`` to depth 8 alone, which reaches the first
dropped lanes and the framing error of R > N but not the end of a dropped
duplicate.

2 Retransmit rings
==================

2.1 Design under proof
----------------------

gy_rtx keeps no ring pointers of its own. The byte at sequence number SEQ of
a session sits at ring offset SEQ mod 4096, the head of the ring is SND.UNA
and its tail is SND.NXT, both from gy_session. Appends are the payload of
committed new-data frames, sent by gy_txspec_append from its payload buffer
after the commit. An abort moves the buffer's write pointer back to the mark
of the frame. The merge unit of gy_rtx writes whole 32-byte words, reading a
partial word back first, and the staging sequencer reads the ring for a
retransmission.

The harness instantiates gy_txspec_append and gy_rtx with one port and two
sessions. The CI proof uses a copy of the package whose rings are 64 bytes
(two words per session), made by the sby script, so that a ring fills and
wraps within the depth. Nothing else changes, and the ring of that size
maps to flops in the RAM wrapper. Every task uses this copy, and no proof
runs at the shipped ring size of 4,096 bytes.

2.2 Environment
---------------

The harness follows the transmit timing and the send limit of the
specification.

.. table:: Assumptions of the ring proof

   ========================== ===================================================
   Input                      Assumption
   ========================== ===================================================
   Frames of the port         One at a time. A new-data frame marks the buffer at
                              its grant, pushes one payload word per cycle at
                              most, and commits or aborts from step 8 once all
                              its words are pushed. A granted retransmission
                              commits from step 8 and pushes nothing.
   Message length             1 to 230 bytes
   Commit                     Sequence number SND.NXT of the session. A commit
                              passes only when its end lies within SND.UNA plus
                              the ring limit (the go-deadline check).
   SND.UNA                    Moves only by a cumulative ACK, forward and never
                              past the SND.NXT that the session shows
   ``session_hot``            Shows SND.NXT after any delay
   Sequence numbers           Start at any value in each session
   Retransmit command         Held until taken, spans at most the ring limit
                              and starts in [SND.UNA, SND.NXT] as the session
                              shows them when first offered (``stage64`` only,
                              none in the other tasks)
   Header template writes     Any (``stage64`` only)
   Preloaded rings            ``stage64`` only: each session starts with up to
                              the ring limit of bytes committed and appended
                              before reset (SND.NXT above SND.UNA), the ring
                              flops hold any bytes, and no new-data frame is
                              sent
   ========================== ===================================================

The start of a retransmit command is bounded because gy_rtx_stage clips
the command to the window with comparisons modulo 2^32, which order two
sequence numbers only when they lie within 2^31 of each other. Without the
bound a command starting 2^31 away from SND.UNA is staged outside the
window and reads bytes that were never appended. gy_session issues commands
from its own SND.UNA, so the bound is the environment's and not a design
fault.

2.3 Properties
--------------

The checker watches one byte, of a session and sequence number that the
solver picks, so each property below covers every byte. The harness gives
every payload byte the value zero except the watched one, which is 1 in a
frame that will commit and 2 in a frame that will abort. The rings only move
bytes, so a byte put in the wrong place or a byte of an aborted frame shows
as a wrong value at the watched byte. Simulation shadows every ring byte
instead.

.. table:: Properties of the retransmit rings

   ============================== ==============================================
   Label                          Property
   ============================== ==============================================
   f_append_committed             Appends only on go: every append run starts
                                  at the session and sequence number of the
                                  oldest committed new-data frame
   f_append_length                Every append run has that frame's length
   f_owed_room                    No committed frame waits for its append
                                  beyond eight frames
   f_aborted_byte_not_appended    No byte pushed by an aborted frame reaches
                                  the append stream (harness)
   f_append_bytes                 Well-formed append beats, with
                                  f_append_full_beat, f_append_first and
                                  f_append_no_gap
   f_no_lost_append               The merge queue always has room
   f_refill_granted               A read-back word is written in the cycle it
                                  returns
   f_ring_holds_byte              Once the queued words are written, the ring
                                  byte at a sequence number holds the byte last
                                  appended there until SND.UNA passes it: no
                                  overwrite of an unacknowledged byte, the wrap
                                  of the ring and of the sequence space, and
                                  the read-back merge (harness)
   f_ring_read                    Every byte that the assembler reads from a
                                  granted staged segment at or above SND.UNA is
                                  the byte last appended at its sequence number
   f_stage_len                    Staged segment length and hold, with
                                  f_rtx_commit_held and f_held_stage_low
   f_stage_read_back              As f_ring_read, against a shadow that also
                                  holds the watched byte's preloaded value
                                  (harness, ``stage64`` in place of
                                  f_ring_read)
   ============================== ==============================================

2.4 Runs
--------

Every run is a bounded proof from reset. The CI proof leaves the staging
sequencer without commands and holds the properties of the appends, and the
regression proofs add the ring contents and the read-back through staging.
The runs are listed below. CPU time is the process time that sby reports,
measured on a shared machine, and it is the figure that counts against the
budget of CI. The figures of this tree are in Gauley-TOE Verification,
section 1.8.

.. table:: Retransmit ring runs

   ================= ======== ================== ========== ===== ==========
   Make target       Task     Properties         Engine     Depth Result
   ================= ======== ================== ========== ===== ==========
   formal_rtx        append64 Appends, merge     abc bmc3   24    pass
                              queue, aborts
   formal_rtx_ring   ring64   Also               abc bmc3   15    pass
                              f_ring_holds_byte
   formal_rtx_stage  stage64  Also               smtbmc     19    pass
                              f_stage_read_back  bitwuzla
                              from preloaded
                              rings
   ================= ======== ================== ========== ===== ==========

A frame commits 8 cycles after its grant at the earliest, and the next
frame is granted one cycle later. Depth 24 therefore holds two frames with
their appends, granted in cycles 1 and 10 and committed in cycles 9 and 18,
together
with any cumulative ACKs between them, every start sequence number and
every alignment of the append to the ring word. In the 64-byte ring the
ring limit is 32 bytes, so a frame longer than that always aborts. The
abort of a long frame is therefore covered, and the append of a committed
frame is at most 4 beats long. The ring contents become observable in cycle
13, after the first append has been written, and depth 15 holds one frame
and its append. The solver time grows steeply past that depth, and a run of
``ring64`` to depth 16 had not finished after 20 minutes.

``stage64`` ran from empty rings to depth 28 with smtbmc yices until this
tree and never finished. A byte appended by a frame reaches the ring in
step 13 at the earliest, and staging it for a retransmission takes about
ten more cycles, hence the depth. The solver time grows steeply from the
step in which the first append reaches the ring, as in ``ring64``. yices
took 2 minutes for step 14 alone and was still in step 15 when it was
stopped after 7 minutes. abc bmc3 took 209 s of solver time to finish
step 15 and had not finished step 16 when it was stopped 3 minutes later.
The cost comes from the appends and the merge, not from staging. ``stage64``
therefore starts from preloaded rings: each session has up to the ring
limit of bytes committed and appended before reset, the ring flops hold any
bytes, and no new-data frame is sent. The harness checks every staged read
of the watched byte against its preloaded value (``f_stage_read_back``).
Retransmitted frames, their commits and aborts, cumulative ACKs and
template writes stay free. With preloaded rings but new data still
allowed, abc bmc3 needed 263 s to finish step 15, no faster than from
empty rings, so the preload alone does not help. The first staged read of
the watched byte is in step 17 (cover ``c_stage_read_back``), and depth 19
checks the reads of steps 17 and 18. In a run to depth 22, step 19 had not
finished 9 minutes after step 18 when the run was stopped.

The first preloaded run failed ``f_stage_read_back`` in step 17 on a
retransmit command whose start lay 2^31 bytes from SND.UNA. The sequencer
ordered it after SND.UNA and staged bytes outside the window. The harness
now starts each command inside the window, as gy_session issues it
(section 2.2). Appends during staging, the wait of the sequencer for
pending appends, appends of more than two frames, committed frames longer
than 32 bytes and rings of the shipped size are covered by simulation only,
where the checker shadows every ring byte and ``f_ring_read`` compares
every byte that the assembler reads back.

Planted faults, each applied to a copy of the design, show that the
properties can fail. With the rollback of the payload buffer removed from
gy_txspec_append, the ``append64`` task fails at depth 20. With the
read-back merge of a partial word removed from gy_rtx_merge,
``rtx_random_small`` fails on ``f_ring_read`` in simulation.

3 Arm wait
==========

3.1 Design under proof
----------------------

The cone of the bound is gy_txsched, which holds the arm pipeline, the port
reservation and the port arbiter, together with gy_mac_tx, which decides
when the port can start again after the frame ahead. The assembler is
replaced by a model that sends the body beats of each granted frame from
the cycle after the grant without a gap, and takes no new grant until it has
passed the last beat and committed. The proof runs at one port and two
sessions.

3.2 Environment
---------------

Every other input of gy_txsched is free in every cycle: arms, late fields,
go and abort, the order-table answer, the session hot fields, pure ACK and
session message requests, staged retransmissions, host frames, the cycle
count of the throttle and all configuration writes. The assumptions are
listed below.

.. table:: Assumptions of the arm-wait proof

   ============================ =================================================
   Input                        Assumption
   ============================ =================================================
   Frame length                 At most 256 bytes with the FCS for a frame that is
                                not an order, and at most 292 bytes for an order
                                (a 230-byte message in a tagged frame). At least
                                14 body bytes, padded by the MAC.
   Assembler                    Body beats from cycle g + 1 without a gap. Commit
                                from step 8 and no later than the last beat.
   Sessions                     All on the one port
   Staged retransmission        Held until granted or discarded
   Session message requests     Session-message kinds only
   ============================ =================================================

A port is idle when no frame is granted or on the wire and at least 12 idle
bytes have followed the last terminate on ``xgmii_tx``. The harness counts
control lanes on ``xgmii_tx`` since the last data lane, so the terminate or
error character and 12 idle characters make 13.

3.3 Properties
--------------

The properties are listed below. Cycle 0 is the arm handshake, and an arm is
accepted when the order table takes it in cycle 2.

.. table:: Properties of the arm wait

   ======================== =====================================================
   Label                    Property
   ======================== =====================================================
   f_idle_start_cycle_4     An accepted arm on an idle port has its start
                            character on ``xgmii_tx`` in cycle 4, in lane 0
                            (harness)
   f_idle_no_early_start    No start character in cycles 1 to 3 (harness)
   f_order_prompt           A waiting order is granted in the first cycle from
                            cycle 3 in which the assembler is ready
   f_order_from_wait        Only the waiting order is granted as an order
   f_order_reserved         No frame of a lower class is granted on the port
                            from cycle 0 until the order is granted
   f_order_start            The start character follows the order's grant by
                            one cycle
   f_order_bound            The start character of an accepted order is on
                            the wire by cycle 40
   ======================== =====================================================

3.4 Runs
--------

The runs are listed below. Both are bounded proofs from reset. An induction
run (abc pdr) did not close within 25 minutes.

.. table:: Arm-wait runs

   ================= ====== ======== ===== ========= ======
   Make target       Task   Engine   Depth CPU time  Result
   ================= ====== ======== ===== ========= ======
   formal_arm        bmc    abc bmc3 64    61 s      pass
   formal_arm_deep   deep   abc bmc3 96    130 s     pass
   ================= ====== ======== ===== ========= ======

The depth covers the worst case that the cone allows. A template becomes
usable after five configuration writes, so the first arm can be accepted
in cycle 6. The gap deficit of the MAC reaches its largest value, 3 bytes,
after a single frame sent with the shortest gap, and a frame of 64 bytes
takes about ten cycles. The longest frame ahead of an arm is an order of 292 bytes
granted two cycles before it, the latest grant that PORT_BUSY lets
through, and the arm then waits at most 40 cycles. The last cycle of that
case is before cycle 64. The state of gy_mac_tx at an arm depends only on
the frame on the wire, its position and the deficit, so a longer history
reaches no other state. ``formal_arm_deep`` adds a margin of 32 cycles.

With the port reservation removed from the arbiter in a copy of gy_txsched_port,
``f_order_reserved`` fails at depth 3.

4 Store ownership
=================

No proof of the out-of-order store has been written. The bound checker of
gy_tcprx_ooo holds its block ownership rules in simulation only
(``a_one_block_per_window``, ``a_blocks_conserved``).
