==========================
Gauley-TOE Formal Proofs
==========================

1 Deframer
==========

1.1 Model
---------

The deframer gy_frame is proved with SymbiYosys at two sessions. The
harness ``fv_frame`` drives the unit's inputs freely within the rules of
section 1.2 and compares every output with a reference written from the interface
specification (sections 4.2 to 4.5, 4.7 and 5). The reference keeps, for
each session, the position of the committed byte stream inside its current
message, with the length, type, the field bytes from offset 3 and the count
of sequenced messages. A segment is decoded from a working copy that replaces
the committed one only when the segment commits, so every killed segment
leaves the reference where it was. Retransmitted bytes may differ from the
killed ones, which covers more than the venue can send.

The venue stream holds HEARTBEAT and LOGOUT (3 bytes), LOGIN_REJECT
(4 bytes), LOGIN_ACCEPT (7 bytes) and REJECT (12 bytes). REJECT is the
shortest application message, so the stream covers application records,
sequenced messages and messages that span three beats. Every byte from
offset 3 is free.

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
  cycles, and holds at most 4 session records. The record backstop kill is
  taken as unused, which the bound checker asserts in every simulation.
* The record ready inputs are free.

A verdict that comes with a live first beat in the cycle in which a drained
run closes is left out of every proof but ``formal_frame_drain_verdict``,
because the unit drops it (section 1.5).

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
     - Every accepted byte is on the stream two cycles after it is taken,
       once, in its lane, with its session, first-transfer flag, drained
       flag, timestamp, message start and end marks and end types as the
       reference decodes them.
     - ``formal_frame``
   * - ``f_no_extra_transfer``, ``f_no_error``, ``f_mark*``, ``f_close``
     - No other transfer is made and no framing error is flagged. The
       segment closes when the reference closes it, and the commit or kill
       mark follows one cycle later with the reference outcome: commit for
       a good verdict or a drained run, kill for a bad verdict or a clear
       no later than the verdict.
     - ``formal_frame``
   * - ``f_summary*``
     - The commit summary is posted for committed segments only, with the
       session, the activity flag and the count of sequenced messages.
     - ``formal_frame``
   * - ``f_state_write``, ``f_state_session``, ``f_state_write_commit`` (checker)
     - After the start-up sweep the state RAMs are written only by the
       write-back of a committed segment, two cycles after its close and not
       after a clear of its session in those cycles, so a killed segment
       leaves its session's state as it was.
     - ``formal_frame``
   * - ``f_kill_rollback`` (checker)
     - A kill returns the session FIFO write pointer to the segment's mark.
     - ``formal_frame``
   * - ``f_no_forward`` (checker)
     - No first beat reads a session whose write-back is still pending.
     - ``formal_frame``
   * - ``f_lemma_*``
     - The design state matches the reference: segment tracking, carried
       state, state and field RAM words, field buffer, close pipeline,
       write-back data and the records built in the record stage.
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
k-induction at depth 4 (smtbmc with bitwuzla). The lemmas make the
properties inductive, so the result holds for any number of segments,
any interleaving of the two sessions and any kills. The record runs take those properties as
proved and check the record properties by bounded model checking.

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

The runs below were measured with ``make formal`` and ``make formal-regress``
on an 8-core machine shared with other builds. CPU time is the process time
that sby reports, and wall time is the time the make target took.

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
     - smtbmc bitwuzla
     - pass
     - 165 s
     - 208 s
   * - ``formal_frame_records``
     - bounded
     - 9
     - smtbmc bitwuzla
     - pass
     - 52 s
     - 78 s
   * - ``formal_frame_drain_verdict``
     - bounded
     - 8
     - smtbmc bitwuzla
     - fails at step 6
     - 36 s
     - 70 s
   * - ``formal_frame_records_deep``
     - bounded
     - 12
     - smtbmc bitwuzla
     - pass
     - 398 s
     - 728 s

``formal_frame``, ``formal_frame_records`` and
``formal_frame_drain_verdict`` run in ``make formal``, about 4.2 minutes of
CPU together. ``formal_frame_records_deep`` runs in ``make formal-regress``.

Two faults planted in copies of the unit show that the properties can fail.
A write-back of killed segments fails ``f_state_write`` and
``f_state_write_commit`` at step 7, and a REJECT reason taken from offset 10
instead of 11 fails ``f_lemma_rec_app`` at step 7, each in a bounded run of
the ``formal_frame`` properties.

1.5 Known fault
---------------

``formal_frame_drain_verdict`` lets a live segment's verdict come with its
first beat in the cycle in which a drained run closes. The unit clears its
verdict register on the close and drops the verdict, so the live segment
stays open with no close and no mark. The interface specification lets a
live frame's first payload transfer follow the last transfer of the drained
run it stopped by one cycle (section 4.9.3), and a segment of one beat that
holds the terminate character has its verdict in the cycle of that beat.
Whether gy_tcprx can present both in one cycle has not been checked. The run
stays in the suite and is listed as a known issue.

1.6 Limits
----------

The stream is always well formed, so framing errors, the fifth session
record of a segment and dead sessions are not covered by the proofs. Message
types of 16 bytes and more (ACK, FILL, CANCEL_ACK, BULLETIN) are not
offered, although the harness can offer ACK (``MSG_MAX`` of 16), which was
not run. The application FIFO never comes near full within the depth of the
record runs, and the record properties are bounded.
