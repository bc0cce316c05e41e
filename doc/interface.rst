==========================================
Gauley-TOE Interface Specification
==========================================

1 Overview
==========

Gauley-TOE terminates TCP order-entry sessions to one venue over one or two
25GBASE-R ports. Everything runs on one clock, ``clk``, at 390.625 MHz
(2.56 ns). Each port carries 64 bits of XGMII data and 8 control bits per
cycle, so one cycle holds eight byte lanes of 0.32 ns each.

Two builds ship from one source. The top-level parameter ``SMALL`` selects
the build, and every other size follows from it.

.. table:: Build sizes

   =========================== =========== ===========
   Parameter                   Large build Small build
   =========================== =========== ===========
   ``SMALL``                   0           1
   Ports                       2           1
   Sessions                    64          8
   Retransmit store            256 KiB     32 KiB
   Out-of-order store          16 KiB      4 KiB
   Order table entries         4,096       512
   =========================== =========== ===========

In this document a cycle number is counted in rising edges of ``clk``. A
transfer "in cycle n" is sampled at the end of cycle n. The cycle in which
an arm handshake completes is cycle 0 of that order.

2 Ports
=======

2.1 Clock, reset and time
-------------------------

The following table lists the global ports.

============ ===== ====== ================================================
Port         Dir   Width  Description
============ ===== ====== ================================================
clk          in    1      Core clock, 390.625 MHz
rst_n        in    1      Asynchronous reset, active low
time_in      in    94     IEEE 1588 time of the current cycle:
                          ``sec`` [93:46], ``ns`` [45:16], ``frac``
                          [15:0] in units of 2^-16 ns
irq          out   1      Level interrupt, see the register section
============ ===== ====== ================================================

2.2 XGMII
---------

Each port ``p`` has one receive and one transmit XGMII lane set. Lane ``i``
is ``data[8i+7:8i]`` with control bit ``ctrl[i]``. The control characters are
idle (0x07), start (0xFB), terminate (0xFD) and error (0xFE). A start is only
ever placed in lane 0 or lane 4.

================= ===== ========== ==========================================
Port              Dir   Width      Description
================= ===== ========== ==========================================
xgmii_rx_data     in    P x 64     Receive data per port
xgmii_rx_ctrl     in    P x 8      Receive control per port
xgmii_tx_data     out   P x 64     Transmit data per port
xgmii_tx_ctrl     out   P x 8      Transmit control per port
================= ===== ========== ==========================================

2.3 Order-request port
----------------------

The order-request port arms an order, supplies its late fields and decides
it. Structure layouts are given in section 3.

================= ===== ========================================================
Port              Dir   Description
================= ===== ========================================================
ord_arm_valid     in    Arm request
ord_arm_ready     out   Arm accepted when both are high
ord_arm           in    ``session`` [6], ``tpl`` [4], ``clid`` [64],
                        ``orig_clid`` [64]
ord_late_valid    in    Late fields, no ready
ord_late          in    ``session`` [6], ``price`` [64], ``qty`` [32]
ord_go_valid      in    Go or abort, no ready
ord_go            in    ``session`` [6], ``abort`` [1]
ord_refuse_valid  out   Arm refused, one cycle
ord_refuse        out   ``session`` [6], ``cause`` [4]
ord_start_valid   out   Start character of an order is on the wire
ord_start         out   ``session``, ``port``, ``lane4``, ``vlan``, ``ts`` [94]
ord_status_valid  out   Order committed or aborted, one cycle
ord_status        out   ``session``, ``status`` [3], ``clid``, ``vseq`` [32],
                        ``ts`` [94]
ord_evt_valid     out   Order-table event, one per table bank, no ready [P]
ord_evt           out   ``session``, ``kind`` [3], ``clid``, ``leaves`` [32],
                        ``fill_qty`` [32], ``fill_price`` [64], per bank [P]
================= ===== ========================================================

2.4 Decoded-message streams
---------------------------

Each port has one AXI4-Stream master without TREADY, because the wire
cannot be stalled.

============ ===== ======== ====================================================
Port         Dir   Width    Description
============ ===== ======== ====================================================
dec_tvalid   out   P        Transfer valid
dec_tdata    out   P x 64   Payload bytes in their wire lanes
dec_tkeep    out   P x 8    Lanes holding delivered payload bytes
dec_tlast    out   P        Last transfer of a delivered segment
dec_tuser    out   P x 146  See section 4.7
============ ===== ======== ====================================================

2.5 Host queues
---------------

The host receive queue is an AXI4-Stream master and the host transmit queue
an AXI4-Stream slave, both 64 bits wide with TKEEP and TLAST. Host receive
TUSER carries ``port`` [1], ``reason`` [3] and ``ts`` [94] and is valid on
every transfer of a frame. Host transmit TUSER carries the destination
``port`` and is sampled on the first transfer of a frame.

2.6 AXI4-Lite
-------------

The AXI4-Lite slave has a 16-bit byte address and 32-bit data
(``s_axil_*``, without PROT). Unmapped addresses answer SLVERR.

3 Order-request port
====================

3.1 Arm
-------

An arm names the session, a message template and the client order ID, and
for a cancel or replace the original client order ID. The template's type
byte decides the kind: new order (0x4E), cancel (0x58) or replace (0x52).
``ord_arm_ready`` is low while the engine is in reset or clearing its RAMs,
and high otherwise. Arms are never back-pressured for another reason. A
refusal is reported in cycle 3 and an accepted arm reports no event until
its start.

The arm checks are evaluated in cycles 1 and 2. Their causes, in order of
priority:

================= ====== =======================================================
Cause             Code   Condition
================= ====== =======================================================
SESSION           1      Session not ESTABLISHED and logged in, the lost-order
                         sweep after login not finished, or after an RTO
                         SND.UNA has not passed the recovery point
TEMPLATE          2      Template type is not new order, cancel or replace
PORT_BUSY         3      The session's port already has a waiting order
UNDECIDED         4      The session has an undecided order
SEND_LIMIT        5      SND.NXT plus the message length exceeds the send limit
THROTTLE          6      N admissions already inside the last W cycles
DUP_ID            7      The arm's client order ID, of any kind of arm (a
                         cancel's own ID included), is held on any session by
                         an order in the table or an undecided new order or
                         replace
UNKNOWN_ORIG      8      Cancel or replace of an ID that no order of the
                         arm's own session holds
SET_FULL          9      No free way in the new ID's set
================= ====== =======================================================

A refused arm holds no reservation after its refusal cycle.

An accepted order waits on its port until its grant in cycle ``s - 1``, where
``s`` is the cycle of its start character (section 3.2). An arm of any
session on that port is refused PORT_BUSY when its cycle 0 comes after the
waiting order's cycle 0 and no later than ``s - 2``. From cycle ``s - 1`` on,
arms are checked as usual.

An order counts as decided for an arm whose cycle 2 is the order's cycle F
(section 3.3) or later, and as undecided when that cycle 2 is F - 1 or
earlier.

An accepted arm is admitted in its cycle 1, and an aborted order gives its
admission back. The throttle window therefore counts the accepted orders
that were not aborted, each from its own cycle 1.

Client order IDs are unique over the whole order table, so an arm is refused
DUP_ID when an order of another session holds its client order ID. A cancel's
own ID is checked as well, although a cancel never enters the table. Every
other match is made within one session, because each session is its own
connection to the venue. A venue record matches only an order of the session
that received it and reports UNKNOWN_ID otherwise, the original of a cancel or
replace must be an order of the arm's session, and the ACK of a replace
retires the original of the same session.

The arm checks read the order table in cycle 1. A venue record, the retire of
a replaced original and the lost-order sweep write their change to the table
in the cycle in which their event is on ``ord_evt``. An arm sees every change
written in its cycle 1 or earlier and none written later, so an order freed
in the arm's cycle 2 or later still holds its ID and its way for that arm and
can still be found as the arm's original.

SEND_LIMIT compares with the send limit of cycle 1 (section 3.4). The
SND.NXT it uses counts every frame of the session committed up to cycle 2
and every login, logout, heartbeat or FIN of the session granted before
cycle 0, because such a frame always commits. An order of the session still
undecided in cycle 2 refuses the arm UNDECIDED first. An arm is therefore
refused SEND_LIMIT exactly when the session's committed and granted bytes
plus the message length pass the send limit, and an accepted order fails its
go deadline with ABORT_SEND_LIMIT only when the send limit fell after cycle
1. The send limit falls for three reasons: a peer window that closed, an RTO
that collapsed cwnd, and the new ACK that ends fast recovery and deflates
cwnd to ssthresh (section 5.4).

A received segment changes the send limit, SND.UNA and the SESSION cause
through one session event (section 5.3). Let ``t`` be the cycle of the
segment's terminate character on ``xgmii_rx``. The send limit read in
cycle 1 of an arm, or in the go deadline check of cycle F - 2, includes the
segment from cycle ``t + 13`` when no other session event waits, and at the
latest from cycle ``t + 12 + 3 x PORTS`` (``t + 18`` in the large build and
``t + 15`` in the small build) at the event rates of section 5.3, where the
event can wait for every other event queue of the round robin. The new ACK
that ends fast recovery deflates cwnd in the same event, so the end of fast
recovery follows the same figures. Earlier cycles read the limit from before
the segment.

3.2 Arm to wire
---------------

On an idle port the start character of an accepted order is on
``xgmii_tx`` in cycle 4, in lane 0. A port is idle when no frame is granted
or on the wire and at least 12 idle bytes have been sent since the last
terminate. From cycle 0 no lower-priority frame is granted on the session's
port until the order is granted. On a busy port the start character leaves
within 40 cycles of cycle 0.

Let ``s`` be the cycle in which the start character is on ``xgmii_tx``.
``ord_start`` is reported in cycle ``s + 1`` with the transmit timestamp,
the start lane and the VLAN flag. When orders start on both ports in one
cycle, port 1 is reported one cycle later. ``ord_status`` follows the same
rule in cycle ``F + 1`` (section 3.3). Every start and every decision of an
order is reported exactly once.

3.3 Late fields, go and abort
-----------------------------

Late fields, go and abort name a session with an undecided order and can
be presented from cycle 1 of the order. The deadlines are counted from
``s``. Let ``N`` be the frame length in bytes from the destination address
up to the FCS (54 plus 4 if tagged, plus the message length), and let
``F = s + 1 + floor((N + 4*lane4) / 8)``, which is the cycle in which the
first FCS byte is on ``xgmii_tx``.

The deadlines by VLAN tag and start lane are:

======== ========== ======================= =========================
Tagged   Start lane Last late-field cycle   Last go or abort cycle
======== ========== ======================= =========================
no       0          s + 3                   F - 2
yes      0          s + 3                   F - 2
no       4          s + 3                   F - 2
yes      4          s + 3                   F - 2
======== ========== ======================= =========================

On an idle port ``s`` is cycle 4, so late fields are accepted up to cycle 7.
An order whose late fields or go have not arrived by their deadline is
aborted. A cancel carries no late fields and needs only go.

At its go deadline the order is checked once more against the send limit
and the login state. An order that passes ends with a good FCS and is
committed. Otherwise, or on abort, the frame ends with an error character in
place of the terminate, consumes no sequence space and never reaches the
retransmit store. ``ord_status`` reports every outcome in cycle ``F + 1``,
and port 1 one cycle later when both ports report in one cycle (section 3.2).

================== ====== ================================================
Status             Code   Meaning
================== ====== ================================================
SENT               0      Committed with venue sequence ``vseq``
ABORT_STRATEGY     1      Abort received
ABORT_LATE         2      Late fields missed their deadline
ABORT_GO           3      Go missed its deadline
ABORT_SEND_LIMIT   4      Send limit failed at the go deadline
ABORT_SESSION      5      Session no longer logged in at the go deadline
ABORT_TEMPLATE     6      Message template written while the order was
                          undecided (section 6.3)
================== ====== ================================================

When more than one abort applies, the first in the table is reported.

3.4 Send limit
--------------

The send limit of a session is SND.UNA + min(cwnd, SND.WND, 4064). The
4,064-byte term is the 4,096-byte retransmit ring less one 32-byte RAM word,
so the merged tail word of an append never shares a RAM word with SND.UNA.
Every frame that carries new data (orders, login, logout, heartbeat) must
end at or below the send limit. An order is held to it at its arm (section
3.1) and at its go deadline (section 3.3), and a session message at its
grant.

A retransmission resends bytes in [SND.UNA, SND.NXT) and ends at or below
the send limit. Each segment is cut within SND.UNA, SND.NXT and the send
limit as they stand when it is cut, and is checked against them again at its
grant (section 8). When nothing of the retransmission is left below the send
limit, it ends and the session waits for an ACK or its next timeout, so the
port's other retransmissions go ahead. A segment is cut at the largest payload
that keeps the frame within 256 bytes with its FCS, which is 198 bytes
untagged and 194 bytes tagged.
The cut uses the tag of the session's header template (word 3) when the
segment is staged. If the template enables the tag by the cycle of the grant,
a write in that cycle included, a staged segment longer than 194 bytes is
discarded and the data is cut again with the tag, so a retransmitted frame
never exceeds 256 bytes.

3.5 Order-table rates
---------------------

The order table has four ways per set, 1,024 sets in the large build and 128
in the small build. The set index of a client order ID is the XOR of its 64
bits cut into pieces of log2(sets) bits from bit 0 (10 bits in the large
build and 7 in the small build, the last piece filled with zeros). The table
is split into banks by bit 0 of the set index, two in the large build and
one in the small build. Each bank has its own update pipeline and its own
key and data RAMs and takes one operation per cycle. An operation is a venue
record, the insert of a committed order, the retire of the original of an
acknowledged replace or one set of a lost-order sweep. The large build
therefore takes two operations per cycle when they fall in both banks, and
one when they all fall in one bank. Arm lookups read their own copies of the
keys in every bank and take no table cycle, refused or not, so the strategy
can arm in every cycle without delaying records, retires or the sweep. A
replace order takes one cycle in the bank of its new ID (insert) and one in
the bank of its original (retire).

In the large build each port's records pass through one queue per bank,
each holding 4 records. A record leaves the application FIFO only into a
queue with room, so a record that waits for a busy bank holds back the
port's records for the other bank only once its own queue is full. The room
rule of section 4.3 counts the application FIFO alone and stays exact,
because a record never leaves it without a place to go. No record is
dropped between the FIFO and the table.

Every bank reports on its own event port (``ord_evt[b]``). A record's event
and every change it makes come from the bank of its ID, and the REPLACED
event of an original from the bank of the original. The records of one port
reach a bank in the order of their commits, and the bank takes the queues of
the two ports round robin. An ID lives in one bank, so the events of one
client order ID keep the order of its records on each receiving port.
Records of one ID on sessions of different ports wait in separate queues,
and their events can be reported in either order, whichever port committed
first. Events of different IDs can be reported in another order than the
venue sent them, between the two event ports and by any number of cycles.
The REPLACED event of an original is reported at least 3 cycles after the
ACK event of the new ID. A record naming the original that reaches the
original's bank before the queued retire acts on the original as usual, and
its event comes before REPLACED. When such a record frees the original (a
CANCEL_ACK, a REJECT with a reason below 0x80 or a FILL to zero leaves), no
REPLACED event follows. A record taken after the retire reports UNKNOWN_ID.
Any of these outcomes can occur. Each bank sweeps its own sets of a session,
and the sweep of the session is done when every bank has finished.

The wire allows at most the rates below. Records are counted for
1,460-byte segments of one message type at the minimum receive gap, and
orders for back-to-back replace orders, one per order frame per port.

.. table:: Worst-case order-table load

   ============================== ================ ================
   Source                         Per port         Two ports
   ============================== ================ ================
   REJECT records (12 bytes)      0.635 per cycle  1.27 per cycle
   ACK records (16 bytes)         0.477 per cycle  0.95 per cycle
   FILL records (35 bytes)        0.218 per cycle  0.44 per cycle
   Replace orders                 0.073 per cycle  0.147 per cycle
   Table cycles of replace orders 0.147 per cycle  0.29 per cycle
   ============================== ================ ================

With both ports at that mix the table needs 1.56 operations per cycle with
REJECT records and 1.25 with ACK records. A queued retire holds the records
of both banks for one cycle, so a bank whose IDs take half of the mix is
busy in 0.86 of its cycles with REJECT records (0.635 records, 0.073 inserts
and 0.147 retire cycles). Sequential client order IDs alternate between the
banks.

A segment's records can be read from the application FIFO only after its
commit (section 4.2), and the header of a segment that follows at the
minimum gap is checked a few cycles later, while nearly all of the previous
segment's 122 records still wait. The application FIFO therefore holds two
such segments (256 records), so that header still finds room for its own
122 records whenever the table has taken the records of the segment before
the previous one, which at 0.635 records per cycle per port takes 191.5
cycles of a segment.

When every ID of the mix falls in one bank, that bank needs 1.56 operations
per cycle and takes one. The application FIFOs then fill. Because a
1,460-byte segment needs room for 122 of the 256 records at its header
(section 4.3), it is refused whenever more than 134 records of its port
still wait in the FIFO, and its bytes are delivered on the venue's
retransmission, so no record is lost. One port at the same mix needs 0.78
operations per cycle with REJECT records and 0.62 with ACK records, which
one bank takes.

4 Receive path
==============

4.1 Receive latency
-------------------

A payload byte that is on ``xgmii_rx`` in cycle ``c`` is on ``dec_tdata`` in
cycle ``c + 5``, in the same lane, for every frame, start lane and tag. This
holds for bytes delivered in cut-through. Bytes delivered from the
out-of-order store follow section 4.9.

4.2 Commit and kill
-------------------

Let ``t`` be the cycle in which a frame's terminate character is on
``xgmii_rx``. The engine commits or kills the frame internally in cycle
``t + 3``. On the stream, the segment's commit or kill mark appears no later
than cycle ``t + 8``, which is 3 cycles after the terminate beat's lanes
reach the stream. The mark is carried on the segment's last data transfer
when the result is known in time, and otherwise on one null transfer
(TKEEP zero, TLAST high). A segment taken into the out-of-order store
delivers nothing on the stream and has no mark. Each drained segment carries
its commit mark on its last transfer (section 4.9.2), and a drained segment
ended by a session reset carries its kill mark on a null transfer.

4.3 Record room and refusal
---------------------------

The deframer keeps two commit FIFOs per port, one of 256 application
records and one of 8 session records. A segment with payload length L
delivers new data only when, at its header, the application FIFO has room
for ceil(L/12) records and the session FIFO room for min(4, ceil(L/3))
records, counting every record already written and one entry (three session
entries) for each payload beat accepted in the previous four cycles and in
the cycle of the header, which can hold the last transfer of a drained
segment. A
segment that fails this rule delivers no byte, counts as dropped and is
acknowledged at once with the current RCV.NXT, and a FIN in it is not taken.
The venue's retransmission delivers the bytes later. A segment of a session
whose SYN-ACK has not yet cleared the deframer state is refused the same way.
A drained segment has no header and is checked at its first transfer
(section 4.9.2).

4.4 Framing errors
------------------

A length field of 0 or above 510 is a framing error found at its second
byte. An unknown type, or a type whose fixed length differs from the length
field, is a framing error found at the type byte. A LOGIN_ACCEPT,
LOGIN_REJECT or LOGOUT that would be the fifth session message of the
connection, counted from the deframer clear at its SYN-ACK, is a framing
error found at its last byte. The count is carried in the deframer state and
written back only by a committed segment, so a byte stream decodes the same
whether its bytes arrive live or drained and however the venue cut it into
segments. A venue answers a login once and logs out once, so a valid stream
never reaches the limit. Engine message types that arrive from the venue
count as unknown.

No byte from the error lane on is delivered. Messages that end before it
keep their marks, records and sequence count. ``frame_err`` is set on every
transfer of the segment from the one covering the error lane, including the
transfer that carries the mark. The error is reported to the session only
when the segment commits, so a killed segment leaves the session unchanged
and its retransmission is decoded afresh. After a committed framing error
the session delivers nothing more until its deframer state is cleared by a
session reset or by a SYN-ACK in SYN-SENT, and the session resets the
connection. In venue state LOGIN_SENT, SWEEP or LIVE it sends LOGOUT and
then an RST, in LOGOUT_SENT an RST after its LOGOUT, and in any other state
(after a venue LOGOUT, for example) an RST at once. The session acts on the error only once it has taken
every committed session record of both ports, so the records of the messages
that end before the error lane (a LOGIN_ACCEPT, for example) take effect
first.

4.5 Session reset during a frame
--------------------------------

A session reset from a frame's header up to the cycle before its verdict
cancels the frame. RCV.NXT and the ACK state are not updated and the
segment is killed on the stream. A reset in the verdict cycle or later
follows the frame, which commits without writing back its deframer state.

4.6 Receive window and acknowledgments
--------------------------------------

The engine consumes in-order data at line rate, and bytes held in the
out-of-order store lie inside the window and take none of it, so the window
field of every segment the engine sends is 0xFFFF. Let S be the configured
receive window scale once the SYN-ACK carried a window-scale option, and 0
otherwise. The right edge RCV.NXT + 0xFFFF x 2^S moves with RCV.NXT alone and
never moves left within a connection (RFC 9293, section 3.8.6), and the
bound checker asserts it for every read of RCV.NXT and the window. A segment
that finds no free block is dropped and acknowledged (section 4.9.1), so the
store needs no room in the window. A segment is in the window when
0 <= SEG.SEQ - RCV.NXT < 0xFFFF << S.

SEG.ACK is checked against SND.NXT as the bytes sent define it. A frame of the
session counts as sent for a segment when it committed on the session's port
in a cycle before the one in which the segment's header is parsed. The header
is parsed in cycle r + 8 for an untagged segment whose start character is on
``xgmii_rx`` in lane 0 of cycle r, and in r + 9 for a tagged segment or a
start in lane 4 (section 4.9.1). An order commits in cycle F - 1 (section
3.3), and every other frame in cycle s + 6, where s is the cycle of its start
character on ``xgmii_tx``. SND.NXT for the segment is the sequence number
after the last byte, SYN or FIN of the newest frame that counts and carries
new data, a SYN or a FIN, and ISS when there is none since the open. Every
frame commits before its last byte is on ``xgmii_tx``, so a segment whose
start character is on ``xgmii_rx`` after that byte counts the frame.

In SYN-SENT a SYN-ACK is taken only when SEG.ACK = ISS + 1 and the SYN
counts as sent. Any other SYN-ACK, including one that meets the SYN before
it counts, is discarded. Nothing is sent for it, and RCV.NXT, the window
scale and the deframer state are unchanged. RFC 9293 (section 3.10.7.3)
would answer it with an RST, which the engine does not send.

In a synchronized state a segment is checked in the order of RFC 9293, section
3.10.7.4, so an unacceptable segment and a SYN are acknowledged before the ACK
field is looked at. A segment that passes the sequence check without the ACK
flag is dropped and gets no ACK. One whose SEG.ACK is above SND.NXT is
dropped and acknowledged at once with the current RCV.NXT. Neither delivers a
byte, is taken into the store or has its FIN taken.

An ACK is sent at once for a SYN-ACK taken in SYN-SENT, for a segment in a
synchronized state that is unacceptable, a duplicate, a SYN or has SEG.ACK
above SND.NXT, for the end of every drained run (section 4.9.2), and, when
the segment passes the acknowledgment check, for data or a FIN above RCV.NXT
(stored or not), for an accepted FIN and for every second segment of at
least the MSS. A segment taken into the store while its session's drain is
under way (section 4.9.3) that starts at or below the end of the session's
first run, both as read at its header, gets no ACK of its own, whatever its
sequence or the outcome of its merge. Its bytes extend
the run that is draining, so an ACK of it would repeat RCV.NXT, and the
venue would count it as a duplicate of in-order data. A drained run is at
most 1,467 bytes long, so the ACKs of run ends advance at least once every
1,467 drained bytes. Other data is acknowledged by a delayed ACK 20 to 40 us
later. The MSS and scale come from header
template word 10, which the SYN carries, and are taken by each
configuration commit to a CLOSED session (section 6.3). 536 and 0 apply
until the first such commit.

4.7 Decoded-message TUSER
-------------------------

TUSER is the packed structure below, listed from the most significant bit.

============= ======= ==========================================================
Field         Width   Meaning
============= ======= ==========================================================
session       6       Session of the segment
seg_first     1       First transfer of a delivered segment, ``ts`` valid
cut           1       The message left open by the session's last deframer
                      clear is cut (section 5.2), set only with ``seg_first``
msg_start     8       Lane holds the first byte of a message
msg_end       8       Lane holds the last byte of a message
end_type      3 x 8   Types of the messages ending in this transfer, in lane
                      order, element 0 at bits [7:0]
commit        1       Segment committed (on the TLAST transfer)
kill          1       Segment killed (on the TLAST transfer)
drained       1       Bytes come from the out-of-order store, set on every
                      transfer of a drained run
frame_err     1       A framing error was found in this segment
ts            94      Receive timestamp of the segment's frame (section 4.8),
                      zero in a drained run
============= ======= ==========================================================

4.8 Timestamps
--------------

A frame's timestamp is the value of ``time_in`` in the cycle of its start
character, plus the lane offset below, plus the port's offset for that
direction, with the nanosecond field wrapped into seconds at 10^9.

========== ============ ================
Start lane ns           frac (2^-16 ns)
========== ============ ================
0          0            0
4          1            18350
========== ============ ================

A live segment carries the timestamp of its own frame wherever its first
delivered byte lies, for example in a retransmission whose only new bytes are
its last.

4.9 Out-of-order store
----------------------

One store is shared by every session and port. It is divided into blocks of
256 bytes, and each block holds one 256-byte window of one session's
sequence space, that is the bytes whose SEQ[31:8] is equal. A session holds
its stored bytes as at most four runs, each a maximal range of contiguous
sequence numbers, kept in order. Sequence numbers are compared modulo 2^32
throughout.

.. table:: Store sizes

   ============================= =========== ===========
   Parameter                     Large build Small build
   ============================= =========== ===========
   Store                         16 KiB      4 KiB
   Blocks of 256 bytes           64          16
   Runs per session              4           4
   Longest drained run           1,467 bytes 1,467 bytes
   Longest drained segment       1,464 bytes 1,464 bytes
   ============================= =========== ===========

4.9.1 Segments taken into the store
'''''''''''''''''''''''''''''''''''

A segment with payload is taken into the store when its session is in
ESTABLISHED, FIN-WAIT-1 or FIN-WAIT-2, it carries no SYN or RST, it passes
the acknowledgment check (section 4.6), and either it is in the window with
SEG.SEQ above RCV.NXT or the session's drain is under way at its header. A
segment of a draining session is the exception of section 4.9.3. It is
taken whatever its SEG.SEQ, below RCV.NXT included, as long as SEG.SEQ is
below the right edge of the window. The record room rule of section 4.3
does not apply to a segment taken into the store, and a FIN in it is not
taken.

Its new bytes are those at or above RCV.NXT and not held by the session,
both as they stand at the header. Only new bytes are written, so a killed
frame never changes a held byte. Bytes are written in store words, the 32
bytes of a session whose SEQ[31:5] is equal. Each word of the segment that
holds a new byte looks up the block of its window in one cycle, its take
cycle, and takes a free block in that cycle when the window has none. A
block that a word takes or finds counts as written by the word's frame from
the take cycle on.

The cycles of the header and of the takes are listed below. In the table, s
is the cycle in which the frame's start character is on ``xgmii_rx``, w the
cycle in which the last payload byte of the segment that falls in the word
is on ``xgmii_rx``, and c the cycle in which a new byte is on ``xgmii_rx``.

.. table:: Header and block takes of a segment

   ============================== ==========================================
   Event                          Cycle
   ============================== ==========================================
   Header parsed, untagged frame  s + 8
   with its start in lane 0
   Header parsed, tagged frame    s + 9
   or start in lane 4
   Take of a store word           w + 3, or w + 4 for a word that begins in
                                  the segment's last payload beat after
                                  another word ends in that beat
   Take of a new byte             c + 3 to c + 7, by its place in its word
   ============================== ==========================================

RCV.NXT, the runs and the drain state that this section reads at the header
are those of the header cycle. TCP options move the payload but not the
header, so the first payload byte of a segment without options is on
``xgmii_rx`` one cycle before its header is parsed. A free block goes to the
word whose take cycle comes first, whatever the order of the bytes on
``xgmii_rx``. When words of both ports take a block in one cycle and only one
block is free, port 0 gets it.

At a good verdict the range from max(SEG.SEQ, RCV.NXT) to SEG.SEQ + SEG.LEN
is merged into the session's runs, with RCV.NXT as it stands 1 cycle after
the verdict. The range and every run that it overlaps or touches (one ends
where the other starts) become one run. The outcome is decided in this
order:

.. table:: Outcome of a segment taken into the store

   ============================================= ==========================
   Case                                          Outcome
   ============================================= ==========================
   Killed frame, or cancelled by a session reset Nothing held, blocks freed
   (section 4.5)
   A new byte found no free block                Dropped
   Range empty or inside one run                 Dropped as a duplicate
   More than four runs after the merge           Dropped
   Otherwise                                     Stored
   ============================================= ==========================

A dropped segment leaves the runs unchanged, its blocks are freed, and it
counts once in CNT_DROP. A stored segment is not counted. Either way a
segment that starts above RCV.NXT is acknowledged at once with the current
RCV.NXT. A segment taken while its session was draining that starts at or
below the end of the session's first run is the exception. It is
acknowledged by the end of the run that delivers its bytes (section 4.6).

A block is freed when its session holds no byte in its window and no frame
in flight has written it. The release is checked per session. A session asks
for a check in every cycle E in which its runs can change:

* the merge of a segment of the session taken into the store, 3 cycles
  after its verdict, whatever the outcome of the merge,
* the end of a drained run of the session, in the cycle before its last
  transfer is on ``dec_tdata``, and the end of a run that the drain
  discards without delivery (section 4.9.2),
* a session reset.

From cycle E + 1 the request waits. In every cycle the lowest-numbered
session with a request is checked, and its request is cleared unless it asks
again in that cycle. A check taken in cycle X compares the session's blocks
with its runs as they stand in X, and is dropped when a write of the runs
falls in X, X + 1 or X + 2, which itself asks again. A block that the check
finds outside every run of the session, and that no frame whose merge is
still to come has written by cycle X + 3, is free for allocation from cycle
X + 4. A word whose take cycle is X + 4 or later therefore takes a block
afresh. Without a lower-numbered request ahead, X is E + 1 and the block is
free from E + 5. Blocks are freed at most SESSIONS + 8 cycles after E.

A first run that RCV.NXT has passed stays one of the session's four runs,
and counts in the merge of a later segment, until the drain discards it
(section 4.9.2). The discard takes the place of a run start in the rotation
of its port and writes the runs 2 cycles after that start cycle, which is
the cycle E of its release check. It is never under way (section 4.9.3), so
a frame of the session whose header comes while the discard is due is
delivered or stored by its sequence alone. The write falls in the cycles
below, where V is the verdict of the live segment that moved RCV.NXT to or
past the end of the first run.

.. table:: Discard of a passed first run

   =============================================== ========================
   Port after the verdict                          Runs written
   =============================================== ========================
   No frame, no run under way or ahead, no store   V + 7
   write and no session reset
   Minimum-size frames of section 4.9.2, no run    V + 7 to V + 14
   under way or ahead
   As above, with k runs or discards of the port   V + 7 to V + 14 + 397k
   under way or ahead
   =============================================== ========================

4.9.2 Drain
'''''''''''

A session is ready to drain when its first run starts at or below RCV.NXT.
A first run that ends at or below RCV.NXT is discarded without delivery.
Otherwise the session's port delivers the run's bytes from RCV.NXT through
the deframer as one drained run. A drained run uses the cycles in which the
port has no live segment open, so it progresses under any receive traffic.
It reaches the stream as one or more drained segments, each closed by its
own commit mark, and RCV.NXT moves once, at the end of the run.

The drain classes the cycles of its port as below. A frame that the CAM
matched holds its port from the cycle after its header is parsed to the
cycle of its verdict.

.. table:: Port cycles seen by the drain

   ======== ================================================================
   Class    Condition
   ======== ================================================================
   Free     No header is parsed on the port in the cycle, and no frame
            holds the port
   Quiet    Free, and no verdict on the port in the cycle or in the two
            cycles before
   ======== ================================================================

A drained run starts in a quiet cycle in which all of the following hold:

* no drained run of the port is under way, and the last transfer of the
  port's previous drained run was on ``dec_tdata`` at least 4 cycles before,
* every store write of the port has finished,
* no session reset was requested in the cycle or in the three cycles
  before,
* the deframer has room for the records of a drained segment of the run by
  the rule of section 4.3, with L the length of the run capped at 1,464
  bytes.

A first run to be discarded takes the place of a start, in a cycle that
meets the first three conditions and in which no merge of the port lands.
The discard writes the session's runs 2 cycles after that cycle, formed from
the runs as they stand 1 cycle after it. A merge lands 3 cycles after its
verdict and a quiet cycle follows the port's last verdict by at least 3
cycles, so the merge of every earlier verdict lands before the cycle of the
discard, and the discard never removes bytes that a merge has added. The
next merge of the port comes at least 7 cycles after the discard and reads
the runs that it wrote.

Ready sessions of a port are served in rotation. The session of a run that
starts in cycle S is chosen in S - 2, among the sessions that were ready in
S - 4 and whose runs were not written in S - 4. The first such session is
taken, searching in increasing session number from the session after the
one whose run ended last on the port in S - 4 or earlier, and from session
SESSIONS - 1 on to session 0. A run ends for this rule in the cycle in
which RCV.NXT moves to its end, and a discarded first run counts. A run stopped by a session reset does not. After the hardware reset
the search starts at session 0. For example, when sessions 2, 5 and 7 of a
port stay ready and the last run on the port was one of session 5, session
7 is served next, then session 2 and then session 5.

The candidate is formed over 4 cycles from readiness, so a run starts no
earlier than 4 cycles after its session becomes ready. When a verdict in cycle ``t + 3`` makes a session
ready and the port stays idle, the run starts in ``t + 8`` and its first
transfer is on ``dec_tdata`` in ``t + 15``.

A drained run selects at most one transfer per cycle, and only in a free
cycle. A transfer holds the bytes of one 8-byte group of sequence space
(equal SEQ[31:3]) in lane SEQ mod 8, with TKEEP marking them, so only the
first and last transfer of a run can be partial. The drain selects each
transfer from store words it has read ahead, and that selection takes the
place of the parser output of a live byte: the 5-cycle latency of a drained
byte is counted from the cycle before its selection, so the byte is on
``dec_tdata`` 4 cycles after it is selected. The first transfer of a run is
selected 3 cycles after the start cycle at the earliest.

Selection also waits in the cases below.

.. table:: Waits of the drain selection

   =================== ======================================================
   Transfer            Selected only when
   =================== ======================================================
   First of a segment  The deframer has room for the records of min(L, 1,464)
                       bytes by section 4.3, with L the length of the run at
                       its start, and the transfer will be on ``dec_tdata``
                       at least 4 cycles after the last transfer of the
                       port's previous drained segment, or at least 10
                       cycles after it when that segment did not end at a
                       header
   Last of a run       The cycle is quiet, and the transfer will be on
                       ``dec_tdata`` at least 9 cycles after the last
                       transfer of the port's previous drained segment
   183rd of a segment  As the last transfer of a run
   =================== ======================================================

A drained segment ends with the first of these transfers:

* the transfer that the acceptance lane takes in a cycle in which a header
  is parsed on the port, which is on ``dec_tdata`` 3 cycles after the
  header,
* the last transfer of the run,
* its 183rd transfer (1,464 bytes).

When a header is parsed while a drained segment is open and the drain
selected no transfer in the cycle before, the lane ends the segment with a
transfer of TKEEP zero, which is on ``dec_tdata`` 3 cycles after the
header. The next segment of the run starts with the first transfer that the
waits allow.

A drained run ends with the last byte of the first run as it stood 2 cycles
before the start cycle, or earlier with the first transfer that brings the
run to 1,460 bytes or more, whichever comes first. A merge written in the
2 cycles before the start cycle therefore lengthens the first run for a
later run only. A run is at most 1,467 bytes in 184 transfers. RCV.NXT and
the runs of the session are written with the end of the drained run in the
cycle before its last transfer is on ``dec_tdata``, so they read as moved
from the cycle in which it is, and an immediate ACK is requested with the
write. A later run of the session continues from the new RCV.NXT. A discard moves neither RCV.NXT nor the ACK
state.

Each drained segment is one segment for the deframer. Its bytes carry over
the session's deframer state and make records exactly as live bytes do, and
its records are committed at its close. Every transfer has ``drained`` set
and ``ts`` zero, the first has ``seg_first`` set, and the last has TLAST and
``commit`` set, so no null transfer follows a drained segment. The last
transfer has TKEEP zero when the lane ended the segment as above, or when a
framing error masks every lane of it. ``frame_err`` is set only in the
second case (section 4.4). A run can join bytes of several stored segments, and however the run is cut into
drained segments it decodes as the same bytes delivered live.

No drained transfer enters the deframer while a live segment is open, so a
drained segment is never rolled back with a live frame. Headers on a port
are at least 9 cycles apart, because a frame that reaches the parser holds
at least a complete TCP header (58 bytes) and runts are dropped only at
their end. The waits above space the ends that the drain chooses by 9
cycles as well, so the commits of two drained segments of a port are at least 9
cycles apart, and k of them span at least 9(k - 1) cycles. The live commit of a frame follows the
commit of the drained segment that its header ended by at least 1 cycle, so
a port posts at most two delivered-segment commits in any 9 cycles, one
drained and one live (section 5.3).

The figures below hold for a port that receives minimum-size frames of other
sessions back to back, each delivered live and each 64 bytes, untagged, with
its start on lane 0 and the 5-byte receive gap, while both record FIFOs keep
room for a drained segment.

.. table:: Drain progress under minimum-size frames

   ============= ================================================ ============
   Figure        Meaning                                          Bound
   ============= ================================================ ============
   Free cycles   Free cycles of the port in every 10 cycles       5
   Drain rate    Transfers of a run under way in every 10 cycles  5 (40 bytes)
   First wait    Cycles from ready to the first transfer on       25
                 ``dec_tdata``, no other run of the port under
                 way or ahead
   Run ahead     Cycles added by each run of the port under way   397
                 or ahead of the session
   Longest wait  Cycles from ready to the first transfer on       2,804 small,
                 ``dec_tdata``, SESSIONS - 1 runs ahead           25,036 large
   ============= ================================================ ============

The frames start 10 cycles apart. With the start character in cycle ``s``,
the header is parsed in ``s + 8`` and the verdict comes in ``s + 12``, so the
cycles ``s + 13`` to ``s + 17`` are free and ``s + 15`` to ``s + 17`` are
quiet. Transfers fill the free cycles, since the first transfer of each
segment follows the previous segment's last by at least the 4 cycles that
the waits ask for. A session that becomes ready in cycle R has its
candidate in R + 4, waits at most 7 cycles for a quiet cycle, selects its
first transfer 3 cycles after the start, waits at most 5 cycles for a free
cycle, and 2 more when that transfer is also the last of the run and needs a
quiet cycle. The transfer is on ``dec_tdata`` 4 cycles later, which is 25
cycles in all. A run ahead holds at most 184 transfers (1,467 bytes from any
lane), which take at most 368 cycles at 5 in every 10 cycles. Its first
transfer follows its start by at most 8 cycles, its last waits at most 10
cycles for a quiet cycle and the spacing, and the next run starts at most 9
cycles after that, which adds 395 cycles, within the bound of 397. At most
SESSIONS - 1 runs are under way or ahead, 7 in the small build and 63 in the large build. Frames
that start on lane 4 leave 6 free cycles in every 10. Longer frames leave
at least 5 free cycles each, so a drained run advances by at least 5
transfers per frame on its port, whether the frames are delivered, stored
or dropped.

4.9.3 Frames that meet a drain
''''''''''''''''''''''''''''''

A drain is under way for its session from the cycle after its run starts to
the cycle before its last transfer is on ``dec_tdata``. A header parsed in
that last cycle reads RCV.NXT and the held runs as they stood before the
run, and a segment of the draining session is taken into the store (table
below). A header parsed one cycle later, in the cycle in which the last
transfer is on ``dec_tdata``, reads RCV.NXT at the end of the run and the
runs without it, and its segment is handled as any live segment,
continuing from the deframer state that the run left. A header never stops
a drained run. It ends the open drained segment (section 4.9.2), and the
run continues in the free cycles after the frame. Live frames on the port
are handled as below.

.. table:: Live frame during a drained run

   ============================ ==============================================
   Frame                        Outcome
   ============================ ==============================================
   Another session, delivered   Handled as usual. Its commit or kill leaves
                                the drained segments before it committed, and
                                the run continues from the cycle after its
                                verdict
   Another, stored or dropped   Handled as usual, and the run continues from
                                the cycle after its verdict
   The draining session         Taken into the store, whatever its sequence,
                                and delivered by a later run
   ============================ ==============================================

A session reset of the draining session ends the run, and the outcome of
each drained segment depends on the cycle d in which its last transfer is,
or would be, on ``dec_tdata``:

* A segment that has no last transfer yet when the reset arrives ends with
  a kill mark on a null transfer (TKEEP zero, TLAST and ``drained`` set),
  and its records are rolled back. This includes a segment whose first
  transfer was selected in the cycle before the reset. That transfer is
  still on ``dec_tdata``, 3 cycles after the reset, and the null transfer
  follows it.
* A reset in cycle d - 2 or earlier kills a segment whose last transfer is
  already selected, with its mark on that transfer. A segment of one
  transfer selected in the cycle before the reset (d - 3) is killed this
  way.
* A reset in cycle d - 1 or later lets the segment commit without writing
  back its deframer state, as a live frame after its verdict (section 4.5).

No transfer is selected in the cycle of the reset. A killed segment decodes
from the deframer state as it stood before the reset, and the session's next
segment is the first to read the cleared state (section 5.2). The drained
segments that closed before stay committed. The end of the run (RCV.NXT,
the runs and the ACK request) is cancelled by a reset of its session in any
cycle up to d - 1 of its last segment, so a reset session never holds runs
again. A reset while no drained segment is open ends the
run with no transfer. A reset of any other session, the session of an open
live frame included, does not end the run.

4.9.4 Resets
''''''''''''

A session reset (SESSION_CMD reset, a received RST or any other close to
CLOSED) discards the session's runs in the reset cycle, stops its drain and
frees its blocks within the bound of section 4.9.1. A frame of the session
in flight is killed (section 4.5) and its blocks are freed. A drained run
of the session ends as section 4.9.3 states, and its end is cancelled. The hardware
reset frees every block and run.

4.10 Receiving port
-------------------

Each session receives on one port, the SHADOW_PORT taken by its last
configuration commit while it was CLOSED (port 0 after reset, and always
port 0 in the small build). Its deframer state and its drains belong to
that port. A segment that the CAM resolves to the session on the other port
is dropped whole. It delivers no byte, is not stored, is not acknowledged,
changes no TCP state, posts no session event and, when its verdict is
good, counts once in CNT_DROP.
Software must therefore write the receiving port of a session's CAM entry
equal to its SHADOW_PORT.

5 Venue protocol
================

Every message starts with a 2-byte big-endian length that counts the bytes
after it, followed by a 1-byte type and fixed fields. All integers are
big-endian. Application messages are sequenced implicitly: the first
sequenced message a side sends after the connection opens is number 1 unless
login says otherwise, and each later one is the next number. Session
messages are not sequenced.

Messages sent by the engine:

=========== ====== ====== ====== ===================================================
Message     Type   Bytes  Seq'd  Fields (offset: width)
=========== ====== ====== ====== ===================================================
LOGIN       0x4C   15     no     3: user 8, 11: next expected inbound sequence 4
LOGOUT      0x4F   3      no     none
HEARTBEAT   0x48   3      no     none
NEW_ORDER   0x4E   41     yes    3: clid 8, 11: symbol 8, 19: side 1, 20: tif 1,
                                 21: account 8, 29: price 8, 37: qty 4
CANCEL      0x58   19     yes    3: clid 8, 11: orig_clid 8
REPLACE     0x52   31     yes    3: clid 8, 11: orig_clid 8, 19: price 8,
                                 27: qty 4
=========== ====== ====== ====== ===================================================

Messages sent by the venue:

============ ====== ====== ====== ==================================================
Message      Type   Bytes  Seq'd  Fields (offset: width)
============ ====== ====== ====== ==================================================
LOGIN_ACCEPT 0x41   11     no     3: next expected sequence from the engine 4,
                                  7: sequence of the venue's next sequenced
                                  message 4
LOGIN_REJECT 0x4A   4      no     3: reason 1
LOGOUT       0x4F   3      no     none
HEARTBEAT    0x48   3      no     none
ACK          0x4B   16     yes    3: clid 8, 11: leaves 4, 15: flags 1
FILL         0x46   35     yes    3: clid 8, 11: fill qty 4, 15: fill price 8,
                                  23: leaves 4, 27: exec id 8
REJECT       0x55   12     yes    3: clid 8, 11: reason 1
CANCEL_ACK   0x43   19     yes    3: clid 8, 11: leaves 4, 15: cancelled qty 4
BULLETIN     0x42   512    yes    3: text 509
============ ====== ====== ====== ==================================================

A length that does not match its type, or an unknown type, is a framing
error. The venue acknowledges a replace with an ACK of the new ID, which
retires the original order. A CANCEL_ACK names the cancelled order. A REJECT
names the rejected new order or replace; a rejected cancel is reported as a
REJECT of the original order with a reason of 0x80 or above, and the original
stays live.

The login message carries the next inbound sequence number the engine
expects, N = SESSION_IN_VSEQ + 1, and the venue replays from it.
LOGIN_ACCEPT carries the next sequence number the venue expects from the
engine. Every order-table entry whose outbound sequence is at or above that
number is reported lost and freed, and outbound numbering resumes from it.

LOGIN_ACCEPT also carries R, the sequence number of the venue's next
sequenced message. A venue may replay from below N, so the engine numbers
the venue's messages from R and drops those below N. The N - R sequenced
messages that follow a LOGIN_ACCEPT with R < N are duplicates. Each is
delivered with TKEEP, ``msg_start`` and ``msg_end`` clear in its lanes and
zero in its ``end_type`` element, makes no record, and is not counted in
SESSION_IN_VSEQ, so every venue message reaches the decoded stream and the
order table once. A transfer whose lanes are all dropped this way is still
delivered, with TKEEP zero. Session messages between duplicates are
delivered as usual. A message is judged at its first byte from its length
field, because no session type has the length of a sequenced type. The length
can still be unknown when the message's first byte is the last byte of its
transfer, at the end of a segment or in a drained segment whose next
transfer does not follow in the next cycle (section 4.9.2). While
duplicates remain, such a message is dropped from the stream in the same
way. If
it proves to be a session message it still makes its record and takes
nothing from the count. The count of duplicates still to drop is carried in the
deframer state, written back only by a committed segment and cleared with
it, so it decodes the same live, drained and however the venue cut the
stream. A LOGIN_ACCEPT with R > N, which would skip messages the engine has
not received, is a framing error found at its last byte (section 4.4).

5.1 Session timers
------------------

The session timers count the millisecond time base, which ticks once every
390,625 cycles of ``clk`` on average. A timer of T ms started in cycle c
expires between T - 1 and T ms after c, and its expiry is acted on within
the timer latency of section 5.3. The intervals come from the session's last
configuration commit, and a commit does not move a deadline that is already
running. The timers of a session and the registers that set them are listed
below.

.. table:: Session timers

   ============== ================================ ================================= ==================================
   Timer          Interval                         Started by                        Expiry
   ============== ================================ ================================= ==================================
   Heartbeat      SHADOW_TIMERS[15:0]              Every new-data commit in SWEEP    HEARTBEAT sent
                                                   or LIVE, LOGIN_ACCEPT
   Silence        SHADOW_TIMERS[31:16]             LOGIN commit, every committed     LOGOUT, then FIN
                                                   segment with a message end,
                                                   LOGOUT commit
   Keepalive      SHADOW_KEEPALIVE[15:0], or twice Entry to ESTABLISHED, every       Keepalive sent when nothing is
                  SHADOW_TIMERS[15:0] when zero    received segment in ESTABLISHED   outstanding, RST at the retry limit
   FIN-WAIT-2     SHADOW_CLOSE[15:0]               Entry to FIN-WAIT-2               CLOSED
   TIME-WAIT      SHADOW_CLOSE[31:16]              Entry to TIME-WAIT, a FIN         CLOSED
                                                   received in TIME-WAIT
   Reconnect wait SHADOW_RECONNECT (section 5.2)   A lost connection reaching CLOSED SYN of a new connection
   ============== ================================ ================================= ==================================

A heartbeat or silence interval of zero disables that timer. The keepalive
timer is disabled when both SHADOW_KEEPALIVE[15:0] and the heartbeat
interval are zero. Keepalives are counted from the last received segment,
and an expiry that finds the count equal to the retry limit
(SHADOW_RTO[19:16]) resets the connection with RST. A FIN-WAIT-2 or
TIME-WAIT interval of zero closes the session at the first expiry check.
In TIME-WAIT the venue's FIN sent again, a segment whose FIN is at
RCV.NXT - 1, is acknowledged at once and restarts the TIME-WAIT timer with
the full interval (RFC 9293, section 3.10.7.4). Other segments in
TIME-WAIT leave the timer running.
Until its first configuration commit a session uses the reset values of
SHADOW_KEEPALIVE, SHADOW_CLOSE and SHADOW_RECONNECT (section 6.2), which
give a keepalive at twice the heartbeat interval, 1,000 ms in FIN-WAIT-2
and TIME-WAIT, and no automatic reconnect.

5.2 Reconnect
-------------

A session opened by SESSION_CMD open is armed for automatic reconnect. When
an armed session loses its connection and its first reconnect wait F
(SHADOW_RECONNECT[15:0]) is not zero, the session waits in CLOSED and then
opens a new connection by itself, logs in and asks the venue to replay what
it missed. This repeats with a doubling wait until a connection reaches LIVE
or software stops it.

The events below are a lost connection.

* The retransmission timer expires with the retry count at the retry limit,
  in SYN-SENT (no RST is sent) or in a later state (RST sent).
* The keepalive timer expires with the keepalive count at the retry limit.
* An RST from the venue is accepted (section 5.5).
* The silence timer expires in ESTABLISHED with venue state LOGIN_SENT,
  SWEEP or LIVE.
* A FIN from the venue is taken in ESTABLISHED with venue state LOGIN_SENT,
  SWEEP or LIVE.

The first three events close the connection at once. After a silence
timeout the session sends LOGOUT and FIN, and after a venue FIN it sends its
own FIN, as without reconnect. The loss then takes effect when the session
reaches CLOSED, by whichever route it gets there (final ACK, FIN-WAIT-2 or
TIME-WAIT expiry, RST or retry limit).

Every RST that the engine sends is the abort segment of RFC 9293 (section
3.10.4): SEQ is SND.NXT of the connection it closes, the RST flag is set
alone, and the acknowledgment field is zero. The session resets its receive
side (RCV.NXT, ACK state, out-of-order blocks and deframer state) in the
cycle of the close, before the RST is built, so a pending ACK, a live
segment and a drain of that session end there. SND.UNA and SND.NXT keep
their values until the next open.

A frame reads its sequence and acknowledgment fields after its start
character, so a close can meet a frame of the session that has already
started. Every such frame other than an order or the session's own RST is
ended with an error character when the close falls in a cycle from s - 1 to
s + 6, where s is the cycle of its start character on ``xgmii_tx``. It
counts in TX_KILLED, consumes no sequence space and is not stored for
retransmission. A frame that started earlier leaves whole, with the fields
it read before the close. An order meets the close in its go deadline check
(section 3.3).

A LOGIN_REJECT received in venue state LOGIN_SENT closes the connection at
once with an RST and sends no LOGOUT. In other venue states it is ignored.

SESSION_CMD close, SESSION_CMD reset, a LOGIN_REJECT, a LOGOUT from the
venue received in venue state LOGIN_SENT, SWEEP or LIVE, and a committed
framing error disarm the session, and a connection that ends after any of
them is not reopened. A venue LOGOUT received in LOGOUT_SENT, which answers
the engine's own LOGOUT, or in any later state does not disarm. A session
stays armed across its own reconnects.

When an armed session with a lost connection enters CLOSED and F is not
zero, the session does the following in the cycle it closes.

1. Its ISS is increased by 0x0100_0000, modulo 2^32.
2. A reconnect wait of W ms starts. The first wait after the session was
   last opened by SESSION_CMD open, or last reached venue state LIVE, is F.
   Every later wait is twice the one before, but at most the larger of F
   and M, where M is SHADOW_RECONNECT[31:16].
3. SESSION_STATE[9] reads as one until the wait ends.

With F = 10 and M = 50 the waits are 10, 20, 40, 50, 50 ms and so on. F and
M are those of the session's last commit when the wait starts. When the
wait expires the session opens exactly as for
SESSION_CMD open: it sends a SYN from its ISS with the MSS and window scale
of header template word 10, on its configured port. If a frame request of
the old connection (its RST) is still pending at expiry, the wait is
extended by 1 ms. The ISS of an open is thus the ISS of the last
configuration commit to the CLOSED session plus 0x0100_0000 for every wait
started since that commit.

The LOGIN of the new connection carries SESSION_IN_VSEQ + 1 as the next
expected inbound sequence. SESSION_IN_VSEQ counts every sequenced venue
message committed since reset, over all connections. The venue replays from
the number that its LOGIN_ACCEPT states, and messages below the requested
one are dropped as duplicates (section 5), so each message reaches the
decoded stream once.

A message is open in a session's stream when the transfer that holds its
first byte has been delivered in a committed segment and no transfer of a
committed segment has held its last byte. A message dropped as a duplicate is
never open. A close can leave a message open,
and the venue then replays it whole on the next connection. When a deframer
clear (a session reset or the SYN-ACK in SYN-SENT) finds a message open,
the first transfer of the session's next delivered segment, live or
drained, has ``cut`` set. The strategy must then drop the bytes of the open
message that it holds. The mark is carried in the deframer state, so a
killed segment leaves it set and the next segment carries it again. A
segment that commits clears it. The LOGIN_ACCEPT loads the next outbound
sequence and starts the lost-order sweep as for any login (section 5). The
table below gives what a reconnect keeps and what it clears.

.. table:: State across a reconnect

   ====================================== =========================================
   Kept                                   Cleared
   ====================================== =========================================
   SESSION_IN_VSEQ                        Retransmit ring, at the close (SND.UNA is
                                          set to SND.NXT)
   SESSION_OUT_VSEQ, until LOGIN_ACCEPT   RCV.NXT, ACK state and out-of-order
   loads it                               blocks, at the close
   Order-table entries, until the sweep   Deframer state, at the SYN-ACK
   Configuration, templates, CAM entry    cwnd, ssthresh, SRTT, RTTVAR, RTO,
                                          duplicate ACK and retry counts, at the
                                          open
   Throttle state and session counters    Pending frame requests other than the
                                          RST, at the close
   Arming and the length of the last wait
   ====================================== =========================================

Software stops automatic reconnect by committing F = 0, which also ends a
wait in progress, or by SESSION_CMD close. The commands act as follows
during a wait.

.. table:: Commands during a reconnect wait

   ====================== =========================================================
   Request                Effect
   ====================== =========================================================
   SESSION_CMD open       Ends the wait and opens at once with the current ISS.
                          The session stays armed, and its next wait is F.
                          While the RST of the lost connection is still
                          pending, the open is held until that RST has been
                          sent, so the RST carries the sequence numbers of the
                          connection it closes. A close or reset taken at
                          any time before the held open is carried out
                          replaces it, and one taken after it acts on the
                          new connection
   SESSION_CMD close      Ends the wait. The session stays CLOSED and is disarmed
   SESSION_CMD reset      As close. No RST is sent
   Configuration commit   Applies as to any CLOSED session (port, ISS, timers).
                          F = 0 ends the wait and the session stays CLOSED.
                          Otherwise the wait keeps its deadline, and new F and M
                          apply from the next wait
   ====================== =========================================================

SESSION_CMD open of a session that is not CLOSED does nothing, and does not
arm it.

5.3 Session event rate
-----------------------

The session state machine retires one event per cycle. Three kinds of event
arrive without backpressure: a received segment of a session, the commit of
a delivered segment, live or drained, and the commit of a sent order,
session message or retransmission (pure ACKs and host frames make none).
Each kind has its own queue per port, of 4 entries (8 for delivered-segment
commits), and the queues are served round robin in every cycle in which one
of them holds an event.

A received frame with its preamble and the shortest receive gap takes at
least 77 bytes (64 + 8 + 5), a sent frame at least 81 bytes (64 + 8 + 9),
and a start falls only in lane 0 or 4, so the frames of one port end at
least 10 cycles apart. The events do not all follow the frame end at a fixed
distance, and the closest spacing of two events of one source on one port is
given below, with ``t`` the cycle of the frame's terminate character.

.. table:: Event spacing on one port

   ============================ ================================== ==========
   Event                        Posted                             Spacing
   ============================ ================================== ==========
   Received segment             At the frame's verdict, a fixed    10 cycles
                                time after ``t``
   Delivered-segment commit     ``t + 4``, or ``t + 5`` when the   9 cycles
   (live frame)                 last payload byte is in the
                                terminate beat
   Delivered-segment commit     In the cycle in which the          9 cycles
   (drained segment)            segment's last transfer is on
                                ``dec_tdata``
   Transmit commit              Order: the cycle after its go      9 cycles
                                deadline. Other frames: a fixed
                                time after their start
   ============================ ================================== ==========

Two live commits are 9 cycles apart when the first frame ends with payload
in its terminate beat and the second, a minimum frame, does not. Two
transmit commits are 9 cycles apart when an order is followed at the
minimum gap by a session message. Drained commits are spaced by headers and
by the waits of section 4.9.2. A live commit follows the commit of the
drained segment that its header ended by at least 1 cycle (2 cycles for an
untagged minimum frame on lane 0), and the next drained commit comes at
least 5 cycles after the live one. None of the offsets adds up over
frames, so k events of one source span at least 10(k - 1) - 1 cycles,
except k drained commits, which span at least 9(k - 1) cycles.

Each source therefore posts at most once in any 9 consecutive cycles per
port. A port posts at most 4 events in any 9 cycles, a received segment,
a live commit, a drained commit and a transmit commit, and both ports
together at most 8 (0.89 events per cycle). At minimum-size frames in both
directions with a drained run on every port, both ports post 0.8 events per
cycle on average. The queues together never hold more than 7 events, because
no more than 8 arrive in any 9 cycles and one is served in every cycle in
which one waits. Round robin serves a queue that holds an event within
3 x PORTS cycles (6 cycles in the large build), which is sooner than the
next event of a received-segment or transmit-commit queue, so neither holds
more than one entry. A delivered-segment commit queue holds at most two, one
drained commit and one live commit. The bound checker
asserts these fill levels.

A received segment whose start character is on ``xgmii_rx`` in cycle ``r`` has
its header parsed in ``r + 8`` or ``r + 9`` (section 4.9.1), which is no later
than its terminate cycle ``t``, because a frame is at least 64 bytes long. Its
event is posted in ``t + 4``, so a transmit commit made before the header is
posted at least 5 cycles ahead of the segment's event. The commit waits at
most 3 x PORTS cycles. The two can meet only in the large build, in the sixth
cycle of the commit's wait, and a commit still waiting then has seen each of
the five other queues served once, the segment queue included, so round robin
takes the commit first. A segment that passes the acknowledgment check of
section 4.6 therefore finds every byte it acknowledges in SND.NXT, and its new
ACK moves SND.UNA (section 5.4). The bound checker asserts this order.

Timer expiries, commands, framing errors, configuration commits, sweep
completions and venue session records are not counted in the bound. They wait
as per-session flags or behind a ready handshake and take the cycles that the
three kinds leave free, so none is lost. The worst case for verification is
both ports receiving back-to-back 64-byte segments at the 5-byte gap, each
carrying a complete venue message for a session, with a drained run of another
session under way on each port, while both ports send minimum-size orders or
heartbeats, with timers expiring on every session.

The timer latency is the time from the microsecond tick that reaches a
deadline to the cycle in which the session acts on the expiry. A sweep reads
the deadlines of every session once in SESSIONS cycles and sets a flag for
each expired timer. Flags are served one per pick, round robin over the
sessions, and a session with several flags gives the one listed first in the
order command, framing error, configuration commit, sweep completion,
retransmission timer, state timer, silence timer, heartbeat timer. A pick
takes a cycle left free by the three kinds, shared round robin with the venue
session records of each port. At the rates above at least 1 cycle in any 9 is
free in the large build and 5 in any 9 in the small build. With every source
busy a pick therefore gets at least 1 cycle in any 27 in the large build and 2
in any 9 in the small build, and n picks take at most 27n + 26 cycles in the
large build and 9 x ceil(n / 2) + 8 cycles in the small build. An expiry whose
session has h flags ahead of it in that order is acted on within the latency
below, which holds at the worst rate of this section.

.. table:: Timer latency

   ======== ================================= =======================
   Build    Latency, h flags ahead            No flag ahead (h = 0)
   ======== ================================= =======================
   Large    (27h + 28) x SESSIONS + 50        1,842 cycles
   Small    (9h + 11) x SESSIONS / 2 + 32     76 cycles
   ======== ================================= =======================

A picked framing error is acted on only once every venue session record
committed on either port has been taken (section 4.4), and no other flag of
any session is served while it waits. At most ten such records wait per
port, eight in the deframer's session FIFO (section 4.3) and two queued at
the session. The latency above does not include this wait.

When fewer events arrive, the latency is shorter. Without drained runs the
three kinds leave at least 3 cycles in any 9 free in the large build and 6
in the small build, and the latency is (9h + 10) x SESSIONS + 32 cycles
(672 for h = 0) and (3h + 4) x SESSIONS + 32 cycles (64 for h = 0). With no
event queued and one flag on every session, an expiry is acted on within
2 x SESSIONS + 32 cycles in both builds.

5.4 Send side
-------------

The send side follows RFC 5681 and RFC 6298 with the integer rules below.
Times are whole microseconds of the 1 MHz time base. SMSS is the peer's MSS
option of the SYN-ACK (536 when absent), at most 230 bytes, and "flight" is
SND.NXT - SND.UNA.

.. table:: Send-side rules

   ===================== ==========================================================
   Item                  Rule
   ===================== ==========================================================
   Initial window        cwnd = 4 SMSS and ssthresh = 65,535 at the SYN-ACK
   Slow start            While cwnd < ssthresh, every new ACK adds
                         min(bytes acknowledged, SMSS) to cwnd
   Congestion avoidance  A byte count adds the bytes acknowledged by every new ACK.
                         When it reaches cwnd, cwnd grows by SMSS and the count
                         drops by the old cwnd
   Duplicate ACK         ACK = SND.UNA, no data, no SYN or FIN, unchanged window and
                         data outstanding
   Fast retransmit       The third duplicate ACK sets ssthresh = max(flight / 2,
                         2 SMSS) and cwnd = ssthresh + 3 SMSS and resends one SMSS
                         from SND.UNA. Each further duplicate adds SMSS to cwnd, and
                         the next new ACK sets cwnd = ssthresh
   Timed segment         The first commit that advances SND.NXT (SYN, FIN, order,
                         login, logout or heartbeat) while no segment is timed.
                         A timeout or a fast retransmit drops the timed segment,
                         and a retransmission is never timed
   RTT sample            From the commit of the timed segment to the new ACK that
                         covers its end
   Estimator             First sample R: SRTT8 = 8R and RTTVAR4 = 2R. Later
                         samples: RTTVAR4 = RTTVAR4 - floor(RTTVAR4 / 4) +
                         abs(R - floor(SRTT8 / 8)), then SRTT8 = SRTT8 + R -
                         floor(SRTT8 / 8)
   RTO                   floor(SRTT8 / 8) + RTTVAR4, clamped to [minimum, 60 s],
                         where the minimum is SHADOW_RTO[15:0] ms (1 ms when zero).
                         Before the first sample and after every open the RTO is
                         the minimum
   Timer start           When data or a SYN or FIN becomes outstanding, and again
                         at every new ACK that leaves data outstanding
   Timeout               The RTO doubles (at most 60 s) and is kept until the next
                         sample. ssthresh = max(flight / 2, 2 SMSS), cwnd = SMSS,
                         the recovery point is SND.NXT, and the session resends
                         from SND.UNA within the send limit (section 3.4). Arms are
                         refused (SESSION) until SND.UNA passes the recovery point.
                         A FIN with nothing below it outstanding is sent again at
                         once. A FIN above unacknowledged data is sent again only
                         after the retransmission that ends at SND.NXT - 1 or a new
                         ACK of SND.NXT - 1, so the resend starts at SND.UNA
   Retry limit           A timeout that finds SHADOW_RTO[19:16] timeouts since the
                         last new ACK, or since the last ACK that showed a zero
                         window, closes the connection (section 5.2)
   ===================== ==========================================================

The timer expires between RTO - 1 us and RTO after its start, and the
expiry is acted on within the timer latency of section 5.3. When the peer
window opens from zero,
the RTO is recomputed from SRTT8 and RTTVAR4 at once.

5.5 Resets from the venue
-------------------------

An RST from the venue is taken as a received segment (section 5.3). The
session either accepts it and closes, or ignores it. The engine never
answers an RST, with an ACK or with an RST of its own, in any state. The
rule below is RFC 9293, section 3.10.7, with three adaptations: the
blind-reset checks of RFC 5961 are not applied, so an RST anywhere in the
window closes the connection and no challenge ACK is sent, a segment for a
CLOSED session is never answered with an RST, and the SYN-RECEIVED and
LISTEN states do not exist because the engine opens actively only.

The table below gives, for each state, when an RST is accepted. RCV.NXT
and the window are those of section 4.6, so an RST is in the window when
0 <= SEG.SEQ - RCV.NXT < 0xFFFF << S.

.. table:: RST acceptance by state

   =============================== ==================================================
   State                           RST accepted when
   =============================== ==================================================
   SYN-SENT                        The ACK flag is set, the SYN has been sent and
                                   SEG.ACK = ISS + 1. SEG.SEQ is not checked
   ESTABLISHED, FIN-WAIT-1,        SEG.SEQ is in the window. SEG.ACK and the other
   FIN-WAIT-2, CLOSING,            flags are not looked at
   TIME-WAIT, CLOSE-WAIT, LAST-ACK
   CLOSED, in a reconnect wait or  Never
   not
   =============================== ==================================================

An accepted RST closes the connection at once, in every state of the
table, in the cycle in which the session retires the segment's event. The
session enters CLOSED and venue state IDLE and sends nothing, neither an
RST nor a FIN, nor a LOGOUT. It resets its receive side as section 5.2
states for every close, frees its retransmit ring (SND.UNA is set to
SND.NXT), drops its pending frame requests and stops its timers, and keeps
its order-table entries. Payload carried by the RST is not delivered and
counts once in CNT_DROP. Every later arm of the session is refused SESSION,
and an order of the session whose go deadline check comes after the close
is aborted with ABORT_SESSION (section 3.3).

An accepted RST is a lost connection (section 5.2). A session that is armed
for reconnect with F not zero starts a reconnect wait in the cycle of the
close, and a session that is not armed stays CLOSED. The states of the
table meet this rule as follows.

* SYN-SENT. The wait that starts follows the rule of section 5.2, so an RST
  to the SYN of a reconnect starts a wait twice as long as the one before,
  at most the larger of F and M.
* FIN-WAIT-1 and FIN-WAIT-2. The close is not waited for. A session that
  is closing after SESSION_CMD close, a framing error or a venue LOGOUT is
  disarmed and stays CLOSED. A session that is closing after a silence
  timeout is still armed, and its wait starts at the RST.
* TIME-WAIT. The TIME-WAIT timer is stopped and the session is CLOSED at
  once, without waiting for the TIME-WAIT interval. The reconnect wait, if
  any, starts at the RST.
* CLOSING, CLOSE-WAIT and LAST-ACK. As FIN-WAIT-1.

An RST that is not accepted is ignored whole. It sends nothing, counts in
CNT_DROP only when it carries payload, and changes no state: no ACK
processing or window update is done, no timer is started or restarted
(the keepalive idle time and count and the TIME-WAIT timer included), and
no lost connection is taken. This holds for an RST whose sequence number is
outside the window in a synchronized state, for an RST in SYN-SENT without
the ACK flag or with another SEG.ACK, and for every RST of a CLOSED
session. During a reconnect wait the wait keeps its deadline and
SESSION_STATE[9] stays one. A segment without RST for a CLOSED session is
not answered either, and its payload counts in CNT_DROP.

5.6 Lost-order sweep
--------------------

The LOGIN_ACCEPT of a session starts the lost-order sweep of section 5.
Every bank reads its own sets for the session, B sets per bank (128 in the
small build and 512 in each bank of the large build), one set every three
cycles. Each read frees the first entry of the set that is lost, and a set
that holds more lost entries is read again for each of them. The session
refuses arms with SESSION (section 3.1) until every bank has finished.

A bank sweeps one session at a time. A session whose sweep finds the bank
busy waits, and the waiting session with the lowest number is taken next. A
sweep that starts at the end of another ends 3 x B + 1 cycles after it. A
commit or retire that the bank takes in a cycle in which the sweep would
read delays the sweep by one cycle. Venue records wait for the sweep.

Let ``t`` be the cycle of the terminate character, on ``xgmii_rx``, of the
segment that carries the LOGIN_ACCEPT, and let k be the number of sweeps
ahead of the session's own in its bank, counting a sweep under way when the
request arrives as one. An arm of the session passes the SESSION check when
its cycle 0 is at or after the cycle in the table below.

.. table:: End of the lost-order sweep

   ======== ======== ==================== ===============================
   Build    Sets B   No sweep ahead       k sweeps ahead
   ======== ======== ==================== ===============================
   Large    512      t + 1,565            t + 1,565 + 1,537 k
   Small    128      t + 411              t + 411 + 385 k
   ======== ======== ==================== ===============================

The figures hold when no other session event waits, no commit or retire
meets the sweep and no set holds two lost entries of the session. One cycle
is added when the last payload byte of the segment is in the terminate beat,
one for each commit or retire that delays the sweep and 3 for every lost
entry after the first of a set. Under the event rates of section 5.3 the
LOGIN_ACCEPT record and the end of the sweep each wait for a pick of that
section. A session waits for at most one sweep under way and the sweeps of
waiting sessions with lower numbers, so k is at most SESSIONS - 1.

6 Registers
===========

All registers are 32 bits wide at 4-byte aligned byte addresses. A read or
write of an address not listed answers SLVERR and has no effect. Bits not
listed read as zero and are ignored on write. RO registers ignore writes
and answer OKAY. W1C bits clear where a one is written.

6.1 Global registers
--------------------

The following registers identify the block and carry its status.

======= ==================== ==== =============================================
Offset  Name                 Type Fields
======= ==================== ==== =============================================
0x0000  ID                   RO   0x4759_544F
0x0004  VERSION              RO   0x0001_0000
0x0008  BUILD                RO   [3:0] ports, [14:8] sessions, [31:16] order
                                  table entries
0x000C  STATUS               RO   [0] ready: start-up sweeps finished
0x0010  IRQ_STATUS           W1C  [0] session event, [1] host frame received,
                                  [2] host receive drop
0x0014  IRQ_ENABLE           RW   Same bits as IRQ_STATUS. ``irq`` is the OR
                                  of the enabled status bits
0x0018  SESSION_EVENT_LO     W1C  [31:0] sessions 0 to 31 with a state change
0x001C  SESSION_EVENT_HI     W1C  [31:0] sessions 32 to 63
0x0020  TIME_RX_NS_0         RW   [29:0] port 0 receive offset, ns
0x0024  TIME_RX_FRAC_0       RW   [15:0] port 0 receive offset, 2^-16 ns
0x0028  TIME_TX_NS_0         RW   [29:0] port 0 transmit offset, ns
0x002C  TIME_TX_FRAC_0       RW   [15:0] port 0 transmit offset, 2^-16 ns
0x0030  TIME_RX_NS_1         RW   Port 1, as above (large build only)
0x0034  TIME_RX_FRAC_1       RW
0x0038  TIME_TX_NS_1         RW
0x003C  TIME_TX_FRAC_1       RW
0x00F0  TIME_TICK_STEP       RW   [11:0] microsecond tick step, reset value 8
======= ==================== ==== =============================================

Time offsets must be below one second. The small build answers SLVERR at
0x0030 to 0x003C.

Every session timer and the delayed-ACK epoch count the microsecond time
base. It comes from an accumulator that gains TIME_TICK_STEP in every cycle
of ``clk`` and gives one tick each time the sum reaches 3,125, and the
millisecond tick falls on every 1,000th microsecond tick. At the reset value
of 8 the ticks are 390 or 391 cycles apart, which is exactly 1 MHz at
390.625 MHz, and the millisecond ticks are exactly 390,625 cycles apart. A
block clocked at another frequency keeps its timers in microseconds when
software writes 8 x 390.625 MHz / f_clk, rounded. A new step applies from the
cycle after the write, and the accumulator keeps its value, so the tick
interval in progress is made of both steps.

Steps of 1 to 3,125 are accepted. A write of 0 or of a value above 3,125 is
ignored and answers OKAY, and the register keeps its value. An expiry is
acted on before the next microsecond tick only while
the shorter tick spacing, floor(3,125 / TIME_TICK_STEP) cycles, is at or
above the timer latency (section 5.3). With no event queued that latency is
2 x SESSIONS + 32 cycles, which holds up to step 19 in the large build and
65 in the small build. At a larger step, or under the worst event rate of
section 5.3, a timer can be acted on one or more microsecond ticks after its
deadline, and never later than the timer latency. The hardware accepts every
step from 1 to 3,125. Timestamps (section 4.8) and the throttle
window, which counts cycles, do not depend on the step.

6.2 Session configuration
-------------------------

Per-session configuration is written into one shadow set and applied to a
session by a write to SHADOW_COMMIT. The commit takes effect between the
session's frames. While it is pending, SHADOW_COMMIT[31] reads as one and
writes to the shadow set and to SHADOW_COMMIT are held off (AWREADY low)
until it completes. A configuration commit to a session that is not CLOSED
changes only its timers, reconnect waits and throttle. The registers and
their reset values are listed below.

======= ==================== ==== =========== ====================================
Offset  Name                 Type Reset       Fields
======= ==================== ==== =========== ====================================
0x0040  SHADOW_PORT          RW   0x0000_0000 [0] port of the session
0x0044  SHADOW_ISS           RW   0x0000_0000 Initial send sequence number
0x0048  Reserved             RO   0x0000_0000 Reads as zero
0x004C  Reserved             RO   0x0000_0000 Reads as zero
0x0050  Reserved             RO   0x0000_0000 Reads as zero
0x0054  SHADOW_TIMERS        RW   0x0000_0000 [15:0] heartbeat interval in ms,
                                              [31:16] venue silence timeout in ms
0x0058  SHADOW_THROTTLE_N    RW   0x0000_0000 [4:0] N, 0 disables the throttle, at
                                              most 16
0x005C  SHADOW_THROTTLE_W    RW   0x0000_0000 W in cycles of ``clk``
0x0060  SHADOW_RTO           RW   0x0000_0000 [15:0] minimum RTO in ms,
                                              [19:16] retry limit
0x0064  SHADOW_COMMIT        RW   0x0000_0000 Write [5:0] session with [31] set to
                                              commit. Read [31] pending
0x0068  SESSION_CMD          WO   0x0000_0000 [5:0] session, [9:8] command: 1 open,
                                              2 close (logout then FIN),
                                              3 reset (RST)
0x0090  SHADOW_KEEPALIVE     RW   0x0000_0000 [15:0] keepalive interval in ms,
                                              0 for twice the heartbeat interval
0x0094  SHADOW_CLOSE         RW   0x03E8_03E8 [15:0] FIN-WAIT-2 time in ms,
                                              [31:16] TIME-WAIT time in ms
0x0098  SHADOW_RECONNECT     RW   0x0000_0000 [15:0] first reconnect wait F in ms,
                                              0 disables automatic reconnect,
                                              [31:16] maximum wait M in ms
======= ==================== ==== =========== ====================================

In the small build SHADOW_PORT[0] reads 0 and ignores writes.

The MSS and receive window scale sent in the SYN and used by the receive
side come from header template word 10, and the login user from words 8
and 9 (section 6.3). No shadow register holds them.

6.3 Templates and CAM
---------------------

A write to TPL_DATA writes header template word TPL_ADDR[11:8] of session
TPL_ADDR[5:0] into every port's copy. A write to MTPL_DATA writes word
MTPL_ADDR[13:8] of message template MTPL_ADDR[3:0]. A write to CAM_CTRL
writes the CAM entry of the session named in it from CAM_REMOTE_IP,
CAM_LOCAL_IP and CAM_PORTS. An entry matches only frames received on its
receiving port (CAM_CTRL[8]), so a segment with a session's 4-tuple on
another port matches no entry and goes to the host receive queue as
unmatched. The receiving port of a session's CAM entry must equal its
SHADOW_PORT. A segment whose entry names another port is dropped and
counted (section 4.10).

The words of a header template are listed below.

.. table:: Header template words

   ===== ===============================================================
   Word  Content
   ===== ===============================================================
   0     Destination MAC [47:16]
   1     Destination MAC [15:0] in [31:16], source MAC [47:32] in [15:0]
   2     Source MAC [31:0]
   3     VLAN enable in [31], TCI in [15:0]
   4     Local IP address
   5     Remote IP address
   6     Local TCP port in [31:16], remote TCP port in [15:0]
   7     TTL in [7:0], TOS in [15:8]
   8     Login user [63:32]
   9     Login user [31:0]
   10    MSS in [15:0], receive window scale in [19:16]
   ===== ===============================================================

Word 10 is the only source of the MSS and scale. The engine keeps the last
word 10 written for each session, the SYN carries it, and every configuration
commit to the session while it is CLOSED hands it to the receive side
(section 4.6), so word 10 must be written before that commit. The receive
side uses 536 and 0 until the first such commit.

A header template can be written while frames of its session are sent. The
assembler reads row ``r`` (words ``2r`` and ``2r + 1``) in cycle ``g + r``
of a frame granted in cycle ``g``, for rows 0 to 3, and a write takes effect
for every read in or after its own cycle, so a read in the cycle of the
write returns the new word. A frame can therefore carry the old words of
rows read before the write and the new words of later rows, with IP and TCP
checksums that match the words sent. Words 3 and 7 are held in flops and
follow the same rule with cycle ``g`` as their read.

A message template can be written while orders that use it are armed. An
MTPL_DATA write takes effect in cycle ``b``, the first cycle in which BVALID
is high for it. Its outcome for an order that uses the template and was
armed in cycle 0 is given below, with the last go cycle of section 3.3.

.. table:: Message template write and an order that uses it

   ============================== ==============================================
   Write takes effect in          Outcome
   ============================== ==============================================
   Cycle -1 or before             The arm checks and the frame use the new words
   Cycle 0 up to the last go      An accepted order is aborted with
   cycle                          ABORT_TEMPLATE, so no frame ever carries words
                                  of both writes
   After the last go cycle        The order is decided with the old words
   ============================== ==============================================

An arm refused in cycle 3 is not affected by a write, whatever its cause.
A write to another template leaves the order unchanged. Because the words of
a template must be written in ascending order after word 0, an arm that
names a template whose word 0 was rewritten is refused TEMPLATE until every
word up to its length has been written again.

======= ==================== ==== =============================================
Offset  Name                 Type Fields
======= ==================== ==== =============================================
0x0070  TPL_ADDR             RW   [5:0] session, [11:8] word
0x0074  TPL_DATA             WO   Template word
0x0078  MTPL_ADDR            RW   [3:0] template, [13:8] word
0x007C  MTPL_DATA            WO   Message template word
0x0080  CAM_REMOTE_IP        RW   Remote IP address
0x0084  CAM_LOCAL_IP         RW   Local IP address
0x0088  CAM_PORTS            RW   [31:16] remote TCP port, [15:0] local TCP port
0x008C  CAM_CTRL             WO   [5:0] session, [8] receiving port,
                                  [16] entry enable
======= ==================== ==== =============================================

6.4 Session status and counters
-------------------------------

SESSION_SELECT chooses the session that the status and counter registers
show. Counters are 32 bits, wrap, and clear on reset only.

======= ==================== ==== =============================================
Offset  Name                 Type Fields
======= ==================== ==== =============================================
0x0100  SESSION_SELECT       RW   [5:0] session
0x0104  SESSION_STATE        RO   [3:0] TCP state, [6:4] venue state,
                                  [8] arms accepted, [9] reconnect wait
0x0108  SESSION_SND_UNA      RO   SND.UNA
0x010C  SESSION_SND_NXT      RO   SND.NXT
0x0110  SESSION_OUT_VSEQ     RO   Next outbound venue sequence, 0 from reset
                                  until a LOGIN_ACCEPT loads it
0x0114  SESSION_IN_VSEQ      RO   Inbound sequenced messages received
0x0118  CNT_RETRANSMIT       RO   Committed retransmissions of data from the
                                  retransmit ring. A SYN or FIN sent again
                                  alone does not count
0x011C  CNT_ABORT            RO   Aborted orders
0x0120  CNT_DROP             RO   Received segments dropped
0x0124  CNT_CSUM_ERR         RO   Received segments with a bad checksum
======= ==================== ==== =============================================

The TCP state codes are CLOSED 0, SYN_SENT 1, ESTABLISHED 2, FIN_WAIT_1 3,
FIN_WAIT_2 4, CLOSING 5, TIME_WAIT 6, CLOSE_WAIT 7 and LAST_ACK 8. The venue
state codes are IDLE 0, LOGIN_SENT 1, SWEEP 2, LIVE 3 and LOGOUT_SENT 4.

CNT_DROP counts a received segment with a good verdict once when its
payload is neither delivered nor taken into the store. This covers a
segment wholly below RCV.NXT, one at or beyond the right edge of the window,
one refused for record room (section 4.3), one cancelled by a session reset
(section 4.5), one with payload that lacks the ACK flag or has SEG.ACK
above SND.NXT (section 4.6), the payload of an RST and the payload of a
segment of a CLOSED session. A segment taken into the store counts once when
the store drops it (section 4.9.1), and a segment on the other port counts
as section 4.10 states. A segment trimmed at RCV.NXT that delivers new bytes
does not count.

CNT_CSUM_ERR counts a frame of the session that ends with a good FCS and no
error character and fails its IP header or TCP checksum. A frame that the
MAC drops for an error character, a bad FCS or its length counts only in the
port counters of section 6.5, whatever its checksums.

6.5 Port counters and host queues
---------------------------------

Port ``p`` counters start at 0x0200 + 0x40 * ``p``. The small build answers
SLVERR at the port 1 counters (0x0240 to 0x027F).

======= ==================== ==== =============================================
Offset  Name                 Type Fields
======= ==================== ==== =============================================
+0x00   RX_GOOD              RO   Frames received with a good FCS
+0x04   RX_RUNT              RO   Frames under 64 bytes dropped
+0x08   RX_OVERSIZE          RO   Frames over 1518 (1522 tagged) dropped
+0x0C   RX_FCS               RO   Frames with a bad FCS dropped
+0x10   RX_ERROR             RO   Frames with an error character dropped
+0x14   RX_HOST              RO   Frames queued for the host
+0x18   RX_HOST_DROP         RO   Host frames dropped on a full queue
+0x1C   TX_FRAMES            RO   Frames sent with a good FCS
+0x20   TX_KILLED            RO   Frames ended with an error character
+0x24   TX_HOST_DROP         RO   Host transmit frames dropped: over 256 bytes,
                                  TKEEP not all ones before TLAST or not a run
                                  from lane 0 on TLAST, or a port not in the
                                  build (counted on port 0)
======= ==================== ==== =============================================

The host transmit queue holds four frames of up to 256 bytes per port and
raises its request only when a whole frame is stored.

The host receive queue of each port stores every frame as received, FCS
included, in 256 words of 8 bytes. A frame of L bytes without the FCS takes
ceil((L + 4) / 8) words when it starts in lane 0 and ceil((L + 8) / 8) when
it starts in lane 4. Words are freed as they are read out, and 16 frames can
wait besides the one being read out. With TREADY low a port therefore keeps
7 frames of 254 bytes, or 17 frames of 60 bytes. Frames leave without the
FCS, with Ethernet byte 0 in lane 0. A frame that does not fit is dropped
whole and counted in RX_HOST_DROP.

6.6 Access rules
----------------

RW registers take the strobed bytes of a write. W1C and write-only
registers treat unstrobed bytes as zero, and write-only registers read as
zero. While a shadow commit is pending, AWREADY is low for addresses 0x0040
to 0x0067 and 0x0090 to 0x009B and high for the others. Reserved addresses
answer OKAY, read as zero and ignore writes. In the small build, SHADOW_COMMIT and
SESSION_CMD naming a session of 8 or above do nothing and answer OKAY, and
status and counter reads of such a session return zero. SHADOW_COMMIT reads
back the pending bit and the last session written. A session event is a
change of the session's TCP state, venue state, arms-accepted bit or
reconnect-wait bit, and it sets the session's SESSION_EVENT bit.
IRQ_STATUS[0] is set by any session event and stays set until cleared.

7 Reset
=======

``rst_n`` resets the whole engine. It is synchronized inside, asserted
asynchronously and released on the second rising edge of ``clk`` after it
rises. After the release the order table clears its valid bits one set per
cycle, the deframer, session and counter RAMs are cleared in parallel, and
every port stays closed until the longest sweep has finished. Until then:

* ``ord_arm_ready``, ``host_tx_tready`` and every AXI4-Lite ready are low.
* ``xgmii_tx`` carries idles.
* Received frames are discarded without a count.
* ``dec_tvalid``, ``host_rx_tvalid``, ``ord_*_valid`` and ``irq`` are low.

All readies rise in the same cycle. The number of cycles from the first
rising edge of ``clk`` with ``rst_n`` high to the first cycle in which a
transfer is accepted is given below.

======== ======================= ===================================
Build    Cycles to first accept  Set by
======== ======================= ===================================
Large    1,028                   Order-table sweep of 1,024 sets
Small    132                     Order-table sweep of 128 sets
======== ======================= ===================================

A session reset through SESSION_CMD ends that session alone. It sends an
RST, clears the session's receive and deframer state, frees its retransmit
ring and its out-of-order runs and blocks (section 4.9.4) and keeps its
order-table entries. A reset during a received frame of
the session follows section 4.5.

8 Requests that meet
====================

The table below gives the outcome wherever two requests meet on one
session, port, ring, table set or register.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests
     - Outcome
   * - Arm and an ACK, retransmission or host frame on an idle port
     - The port is reserved from cycle 0, so the order goes first and leaves in cycle 4
   * - Second arm for a session with an undecided order
     - Refused UNDECIDED, or PORT_BUSY while the order waits for its grant (section 3.1)
   * - Arm for a port that already has a waiting order
     - Refused PORT_BUSY
   * - Two arms with the same ID in consecutive cycles
     - The second is refused DUP_ID when the first is an accepted new order or replace. A cancel holds no ID
   * - Late fields or go for a session without an undecided order
     - Ignored
   * - Arm and a commit of the same session in flight
     - A commit broadcast by cycle 2 counts in the SEND_LIMIT check. An order whose cycle F comes after the arm's cycle 2 refuses the arm UNDECIDED (section 3.1)
   * - Arm and a login, logout, heartbeat or FIN of the same session granted before it
     - The frame's bytes count in the SEND_LIMIT check, and the order is granted after the frame commits
   * - Orders starting on both ports in one cycle
     - Port 0 reported in s + 1, port 1 in s + 2
   * - Staged retransmission and an ACK or window change before its grant
     - Checked at grant. A segment outside [SND.UNA, SND.NXT) or past the send limit is discarded, and the rest is cut again from the larger of its start and the current SND.UNA within the current send limit. When nothing fits, the retransmission ends (section 3.4)
   * - Appends of both ports and a staging read on the ring RAM
     - Appends first, staging reads in free cycles
   * - Venue record and an arm on one order-table set
     - Both are served. The arm sees the record's change when the record's event is on ord_evt no later than the arm's cycle 1 (section 3.1)
   * - Venue records of one client order ID on sessions of both ports
     - Free order of their events. Records of one port keep their commit order (section 3.5)
   * - Shadow write during a pending commit
     - AWREADY low until the commit completes
   * - CAM write and a search in the same cycle
     - The search sees the old entry
   * - Session reset during a received frame
     - See section 4.5
   * - A live frame and a drain on one port
     - The frame's header ends the open drained segment, and the run continues after the frame, see section 4.9.3
   * - Session reset and a drained run of the session
     - See section 4.9.3
   * - Committed framing error and venue session records of the same segment
     - The records are taken first, see section 4.4
   * - Both ports taking the last free store block in one cycle
     - Port 0 gets it, and the segment on port 1 is dropped
   * - Several session records on one connection
     - All are kept up to four, wherever the segments were cut. A fifth is a framing error (section 4.4)
   * - MTPL_DATA write to the template of an undecided order
     - The order is aborted with ABORT_TEMPLATE, see section 6.3
   * - RST from the venue and an undecided order of the session
     - The order is aborted with ABORT_SESSION when its go deadline check follows the close, see section 5.5
   * - A close of a session and a frame of it already started
     - A frame other than an order or the session's RST is ended with an error character when the close falls from the cycle before its start character to 6 cycles after it, see section 5.2
   * - SESSION_CMD or a configuration commit during a reconnect wait
     - See section 5.2
   * - A lost connection and SESSION_CMD close or reset in the same cycle range
     - Events of a session take effect in arrival order. A close or reset taken before the session reaches CLOSED disarms it, so no wait starts. One taken after the wait started ends the wait
