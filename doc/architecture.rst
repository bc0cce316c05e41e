===========================
Gauley-TOE Architecture
===========================

1 Design
========

Gauley-TOE runs on one clock at 390.625 MHz with a 64-bit datapath per port,
so every unit moves one beat per cycle per port and none of the receive or
transmit datapaths can stall. Connection state is held on chip. The engine
talks to the strategy through the order-request port and one decoded-message
stream per port, and to host software through AXI4-Lite and two
AXI4-Stream exception queues.

All shared widths, enumerations and interface structures are defined in the
package ``gy_pkg``. The top level ``gy_toe`` connects the units by name and
contains no logic beyond the reset synchronizer and the start-up gate.

.. table:: Units

   ============ ========= ========================================================
   Unit         Instances Function
   ============ ========= ========================================================
   gy_mac       per port  XGMII receive and transmit, CRC-32, deficit idle
   gy_rxparse   shared    Header parse, checksums, 4-tuple CAM, host class
   gy_tcprx     shared    Sequence acceptance, trimming, ACK policy, RCV.NXT
   gy_frame     per port  Carry-over deframer, decoded stream, venue records
   gy_session   shared    TCP and venue session state, timers, hot fields
   gy_txsched   shared    Port arbiters, arm checks, throttle, order port
   gy_txspec    per port  Frame assembly, checksums, go or abort, commit
   gy_rtx       shared    Retransmit rings and staging buffers
   gy_time      shared    Timestamps and time bases
   gy_ordtab    shared    Own-order table and order events
   gy_csr       shared    Registers, shadow configuration, counters, host queues
   ============ ========= ========================================================

2 Unit interfaces
=================

Signals between units are named ``source_destination_meaning``. A structure
with a ``valid`` field is a one-cycle pulse unless stated otherwise. Every
interface below is registered at its source unless the table says
combinational.

2.1 Reset and start-up
----------------------

``rst_n`` passes through ``gy_rst_sync``. Each unit that clears a RAM after
reset drives an ``*_init_done`` flag, and ``top_ready`` rises one cycle after
all of them are high. Until then ``gy_mac`` discards received frames and
sends idles, ``gy_txsched`` holds ``ord_arm_ready`` low and ``gy_csr`` holds
every AXI ready low.

2.2 Receive timing
------------------

Cycle ``c`` is the cycle in which a beat is on ``xgmii_rx`` and ``t`` the
cycle of the terminate character.

.. table:: Receive interfaces

   ======================== ============ =================================================
   Signal                   Cycle        Content
   ======================== ============ =================================================
   mac_rxparse_beat         c + 1        Lanes unshifted. ``sof`` on the beat after the
                                         start character (Ethernet byte 0 in lane 0 or
                                         lane 4), ``eof`` on the beat of the terminate,
                                         ``keep`` marks frame bytes including the FCS
   mac_time_rx_start        c + 1        Start character seen in cycle c, with lane
   mac_rxparse_end          t + 2        FCS, runt, oversize and error-character result
   rxparse_tcprx_beat       c + 2        ``pay_keep`` marks TCP payload lanes
   rxparse_tcprx_hdr        before       Pulse at least one cycle before the first
                                         payload beat on ``rxparse_tcprx_beat``, fields
                                         held until the next pulse
   rxparse_verdict          t + 3        Exactly one per frame that produced ``sof``
   tcprx_frame_beat         c + 3        Accepted in-order payload lanes only
   dec_t*                   c + 5        Decoded stream
   tcprx_session_seg        <= t + 5     One per committed frame that hit a session
   frame_session_commit     <= t + 5     One per committed segment with payload
   ======================== ============ =================================================

``gy_frame`` reads a session's deframer state on the ``first`` beat of a
segment and writes it back on a good verdict. ``tcprx_frame_clear`` clears a
session's deframer state when a SYN-ACK opens the connection.

2.3 Transmit timing
-------------------

``gy_txsched`` grants a port only when ``txspec_txsched_ready`` is high.
A grant in cycle ``g`` is passed combinationally to ``txspec_mac_start``,
and the start character is on ``xgmii_tx`` in cycle ``s = g + 1``, in the
lane that ``mac_txspec_lane4`` showed in cycle ``g``. Frame beats follow on
``txspec_mac_beat`` from cycle ``g + 1`` without a gap, lane-0 aligned from
the destination address, and ``gy_mac`` shifts them for a lane-4 start.
``gy_mac`` samples ``txspec_mac_beat.kill`` in every cycle from the ``eof``
beat up to the cycle in which it forms the first FCS byte, independent of
``valid``, and ends a killed frame with an error character.

.. table:: Order timing

   ============================ ========= ==========================================
   Signal                       Cycle     Content
   ============================ ========= ==========================================
   ord_arm handshake            0
   txsched_ordtab_arm_req       1         Registered arm, both lookups
   ordtab_txsched_arm_rsp       2         Combinational from the set read
   txsched_ordtab_arm_take      2         Combinational, reserve only if accepted
   ord_refuse or grant          3         Grant only on an idle port
   start character              4         Idle port, lane 0
   mac_time_tx_start            s         Start character on the wire
   ord_start                    s + 1     With the transmit timestamp
   txsched_txspec_late / go     x + 1     Registered copy of the top input of cycle x
   txspec_commit                <= F      Commit or abort, once per granted frame
   txspec_rtx_append            after     Consecutive beats from the cycle after the
                                          commit, new-data frames only
   ord_status                   commit+1
   ============================ ========= ==========================================

2.4 Requests to the scheduler
-----------------------------

``session_txsched_req_*`` and ``tcprx_txsched_ack_req`` are levels per
session. A session message request is held until a frame of that kind
commits for the session. An ACK request is cleared by ``gy_tcprx`` when a
committed frame of the session carried the current RCV.NXT. ``gy_txsched``
never grants a session that has a frame granted and not yet committed or
aborted.

``rtx_txsched_stage`` is a level per port while a staged retransmission
waits. At grant the segment must lie in [SND.UNA, SND.NXT) and end at or
below the send limit. If it does, ``txsched_rtx_grant`` pulses with the
grant, and the staging buffer stays unchanged until the frame's commit. If it
does not, ``txsched_rtx_discard`` pulses, the buffer is freed and ``gy_rtx``
cuts the rest of the command again within the current SND.UNA, SND.NXT and
send limit, or ends the command when nothing fits.

2.5 Reads with fixed latency
----------------------------

``txspec_tcprx_rcv_session`` returns RCV.NXT and the window field on
``tcprx_txspec_rcv`` one cycle later. ``txspec_rtx_rd_addr`` returns one
staging-buffer beat (payload bytes 8k to 8k+7) on ``rtx_txspec_rd_data`` one
cycle later. ``session_hot`` is a registered array read directly, and a
dynamic field is taken from it at the start character or later.

2.6 Configuration writes
------------------------

Configuration reaches the units as one-cycle write pulses from ``gy_csr``.
Each header template write is copied into every port's template RAM.

.. table:: Header template words (``csr_tpl_wr.word``)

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

A message template holds a whole message as sent, length prefix and type
included, with byte ``4k`` in bits [31:24] of word ``k``. The engine
overwrites the client order ID, the original ID and the late fields at the
offsets of the template's type.

3 Receive path
==============

Each port has a gy_mac receiver, a parse lane in gy_rxparse, an acceptance lane
in gy_tcprx and a gy_frame deframer. A beat moves through them one register
stage per cycle. Nothing in the path stalls or shifts lanes, so every payload
byte keeps its wire lane from ``xgmii_rx`` to ``dec_tdata``. The session CAM,
RCV.NXT and the ACK requests are shared by the ports.

3.1 MAC receive
---------------

gy_mac_rx takes a start character in lane 0 or lane 4, also in the beat that
holds the terminate of the frame before, and registers every beat of the frame
unshifted on ``mac_rxparse_beat``. In the ``sof`` beat of a lane-4 frame the
lower four lanes hold preamble and SFD and are not kept. Any control character
other than error ends the frame. The CRC-32 is updated over the kept lanes,
eight bytes per cycle. A lane-4 frame folds the preset into its first four
bytes and the last beat is zero-padded, so a good frame leaves one of eight
residues selected by the terminate lane. At the ``eof`` beat one drop cause is
chosen in the order error character (also a bad preamble or an end without
terminate), runt, oversize and bad FCS. A frame whose start character arrives
while ``top_ready`` is low is discarded whole.

3.2 Header parse and session lookup
-----------------------------------

A parse lane numbers the beats from ``sof`` and keeps beats 1 to 5 in a header
store. Each field is taken at a fixed beat through a three-way select on the
shift, which counts one step of four bytes for a lane-4 start and one for a
VLAN tag. The Ethertype and IP header fields are taken in beat 3. The IP
addresses and TCP ports are taken in beat 4 and the sequence, acknowledgment
and flags in beat 5, each one beat later when the shift is not zero.

The CAM holds one entry per session in flops (enable, receiving port, both
addresses, both TCP ports). In the key beat every entry is compared and the
match vector is registered. In the header beat a priority tree picks the lowest
matching session and the host class is decided, in the order non-IPv4 (ARP or
other), bad version or IHL, fragment, IP options, ICMP, other protocol and no
match. A frame too short for the TCP flags is classed as other.

The IP and TCP checksums are accumulated in carry-save form with the carry out
of bit 15 wrapped into bit 0, so no carry ripples through the loop and the
final test is a compare. The IP sum is complete in the header beat, and a frame
with a bad IP checksum, a host class or a bad TCP length marks no payload lane.
The TCP sum is known at the frame end. gy_rxparse_opt walks the TCP options one
beat late with the next beat as lookahead, following per-lane option links, and
captures MSS and window scale (clamped to 14).

The header pulse on ``rxparse_tcprx_hdr`` is registered as the header beat
leaves, one cycle before the first payload beat of an untagged lane-0 frame.
The verdict at t + 3 is good when the MAC found no fault, the IP total length
fits the frame, the frame has no host class, the CAM hit and both checksums are
good.

3.3 Acceptance lanes
--------------------

On the header pulse an acceptance lane reads RCV.NXT, SND.UNA, SND.NXT, the
TCP state and the receive window scale of the session from flops, and the
record room of its deframer, and registers the distances of SEG.SEQ and of
the segment end from RCV.NXT, whether SEG.ACK lies above SND.NXT and whether
it equals SND.NXT with the SYN outstanding. ``session_hot`` shows a commit 9
to 8 + 3 x PORTS cycles after its broadcast, so each lane also reads a table
of its port's recent commits (gy_txspec_recent, section 4.2) with the
header's session, and a hit gives SND.NXT instead. SND.NXT then counts every
frame that committed on the port up to the cycle before the pulse, which is
every frame the venue can have received. Both distances of SEG.ACK are formed
in parallel and the hit selects between the results. The class is
combinational from these registers, so it is ready for a payload beat in the
cycle after the pulse. Comparisons use the sign of a 32-bit difference and
hold across wraparound. A segment passes the ACK check when it has the ACK
flag and SEG.ACK is not above SND.NXT, and only such a segment can be In
order, FIN or Stored. The classes are given below.

.. table:: Acceptance classes

   ========== ====================================== ============================
   Class      Condition                              Action
   ========== ====================================== ============================
   In order   SEG.SEQ <= RCV.NXT < segment end in    Delivered, RCV.NXT - SEG.SEQ
              ESTABLISHED, FIN-WAIT-1 or FIN-WAIT-2, leading bytes masked
              no SYN or RST, room for its records
   SYN-ACK    SYN and ACK without RST in SYN-SENT,   RCV.NXT = SEG.SEQ + 1,
              SEG.ACK = SND.NXT with the SYN         deframer cleared, immediate
              outstanding                            ACK
   FIN        FIN with SEG.SEQ <= RCV.NXT <= segment RCV.NXT past the FIN,
              end in a data state                    immediate ACK
   FIN again  FIN at RCV.NXT - 1 in TIME-WAIT, no    Passed to gy_session as a
              SYN or RST                             FIN, immediate ACK
   Stored     Data above RCV.NXT in the window, or   Written to the out-of-order
              any data of a session whose drain is   store, immediate ACK when
              under way                              above RCV.NXT, otherwise
                                                     the ACK of the run end
   Dropped    Duplicate, outside the window, no      Immediate ACK
              room, SYN after the open, data in
              another state
   ACK high   Acceptable, SEG.ACK above SND.NXT, in  Dropped, immediate ACK
              a synchronized state
   Ignored    Acceptable without the ACK flag in a   Dropped, nothing sent
              synchronized state, or any other
              SYN-ACK in SYN-SENT
   ========== ====================================== ============================

New data is taken only when every record its payload can make fits the
deframer's commit FIFOs, counting ceil(len / 12) application and up to four
session records, and when no deframer clear of the session is still pending.
The room that gy_frame reports is reduced by one application and three session
records for each beat sent in the last four cycles, whose records may not be
written yet. Data refused for room is dropped and acknowledged, so the venue
sends it again. The trim counter carries across beats, so an overlap can span
several beats. Accepted lanes go to ``tcprx_frame_beat`` with the session and
the ``first`` and ``last`` flags. A good verdict commits the frame in cycle
t + 3, where RCV.NXT is loaded and the ACK policy sees the event, and the
segment descriptor follows on ``tcprx_session_seg`` in t + 4. Undelivered
payload is counted as a drop, and a kill changes nothing. A session reset from
gy_session clears RCV.NXT and the ACK request, cancels an open frame of that
session and clears its deframer state in the next cycle.

A stored segment goes to the out-of-order store (section 3.7) instead of
the deframer, and the store counts it as a drop only if it does not keep it.

gy_tcprx keeps each session's port from the configuration commit that also
gives the MSS and scale, and the lane compares it with its own port at the
header pulse. A segment of a session that belongs to the other port has its
whole class suppressed. It sends no beat, no store write, no event and no
segment descriptor, and it is counted as one drop at its verdict. The drain
therefore always runs on the port whose deframer holds the session's state.

3.4 ACK policy and receive window
---------------------------------

Each session has one ACK request level toward gy_txsched. It is set by an
immediate-ACK event, by a second full-size segment (payload of at least the
configured MSS, 536 until configured) while one is pending, and by the
delayed-ACK timer, which in-order data arms for two epochs of a shared 20 us
counter, so the ACK comes 20 to 40 us after the data. It is cleared one cycle
after the commit broadcast of a sent frame of the session, other than a host
frame or a SYN, that carried the current RCV.NXT, and a set in the same cycle
wins. The window field is always 65,535, so the right edge moves with
RCV.NXT and never moves left. Held bytes lie inside the window, and a segment
that finds no free block is dropped and retransmitted by the venue, so the
store needs no room in the window. The in-window test uses 65,535 shifted
by the receive window scale, which is taken from a configuration commit in
CLOSED, held to 14, and applied once the SYN-ACK has carried the window-scale
option.

3.5 Deframer
------------

gy_frame has a precompute stage, a deframe stage that closes the carry loop and
a record stage. The per-session state is a 132-bit word in a 1R1W state RAM.
It holds the header phase, first length byte, length, type, remaining count,
session record count and error flag, the inbound sequence count, the count of
duplicates still to drop, the duplicate and open flags of the current message
and the last three bytes taken. Message bytes 3 to 26, which hold every record
field, are kept in a 192-bit field RAM. The state RAM is read with the first
accepted beat of a segment and the field RAM one cycle later. Inside a segment
the state circulates in a register. A clear from gy_tcprx (SYN-ACK or session
reset) marks the session idle in a flag, so a clear never waits for the RAM. A
cleared session reads as idle except for its inbound sequence count. A clear
that meets the session's open segment before its verdict kills the segment. A
later one leaves the session cleared, but the committed segment's state is
still written, so the RAM holds the count that its commit summary reported. A
clear that arrives with the first beat of a segment of its session kills that
segment as well, and the segment decodes from the state that the clear found,
as a segment open at its clear does. Only a drained
beat selected in the cycle before a session reset meets the clear this way,
because the lane holds back a live beat of a session being reset.

The stamp of a live segment is taken from gy_time's port stamp at the frame's
header, one cycle after the last header byte, and held in ``hdr_ts_q``.
gy_time rewrites the port stamp one cycle after each start pulse, so a segment
whose first delivered byte comes late in its frame would otherwise see the
next frame's stamp. The segment closes no later than 4 cycles after the
frame's terminate and the next header of the port comes at least 9 cycles
after it, so the register holds the frame's own stamp for every transfer of
the segment. A drained segment carries a zero stamp.

For every lane i the precompute stage takes the message whose length bytes are
in lanes i and i + 1 and whose type is in lane i + 2. It gives the lane of the
next start, whether that start lies in the beat, the remaining count at the
beat end, and whether the length is invalid or does not match the type. It does
the same for a carried first length byte, for both of its values. The deframe
stage takes the first start from the carried message and follows the
precomputed links to the second and third start, which is the most a beat can
hold with 3-byte messages. It sets the start and end marks, lists the ending
types in lane order and forms the next carried state in one cycle.

A length field of zero or over 510 is a framing error at its second byte, and a
type that is unknown or does not match the length is one at the type byte. The
first fault on the chain counts, and nothing is delivered from its lane on. The
error flag stays in the state, and the session's later segments produce no
transfers, records or marks until a clear.

Application messages are at least 12 bytes long, so each ends as the carried
message and at most one ends per beat. Session messages (LOGIN_ACCEPT,
LOGIN_REJECT, LOGOUT) can end three to a beat, and a connection may make four
session records, a fifth being a framing error at its last byte. The count is
a 3-bit field of the carried state, cleared with it at the SYN-ACK, so a drained
run that joins stored segments is limited exactly as the same bytes live, and
no segment can make more than four. Heartbeats and
BULLETIN make no record. Every sequenced message that is not a duplicate
advances the inbound count, and each record carries its inbound sequence
number. The application commit
FIFO holds 256 records for gy_ordtab, two 1460-byte segments of 12-byte
messages, because a segment's records wait there from its commit until after
the next segment's header. The session FIFO holds eight records for
gy_session. Both mark their write pointer at the first beat of a segment. Their free entries, counting
every record written, are registered on ``frame_tcprx_room``. A record that
still finds no room marks the segment unfit, and an unfit segment is killed at
its close.

The commit or kill mark rides the last data transfer when the segment closes in
the cycle that deframes its last beat, and otherwise follows on a null transfer
(TKEEP zero, TLAST high). ``ts`` of a live segment is the stamp held at its
frame's header. A drained
segment (``drained`` set on its beats) has no frame verdict. It closes with
its last beat as a good segment, and port verdicts that arrive meanwhile
belong to frames that delivered nothing to the deframer. One segment per port is in flight. It closes once its last beat
is deframed and the verdict is known, and a committed segment of a live session
sends ``frame_session_commit`` with its count of sequenced messages, an
activity flag and the framing error.

3.5.1 Replayed duplicates and the cut mark
''''''''''''''''''''''''''''''''''''''''''

The deframer knows N, the number the engine's LOGIN asked for, from its own
inbound sequence count. The count is held in the state word, advanced by every
committed sequenced message that is not a duplicate and kept across a clear,
so it equals SESSION_IN_VSEQ without a port from gy_session. At a LOGIN_ACCEPT
it also counts sequenced messages ahead of it in its own segment, which a
venue does not send before it accepts the login. The write-through of a
segment whose write-back meets a clear keeps the count equal to
SESSION_IN_VSEQ in that race.

The 11-byte LOGIN_ACCEPT and every sequenced message are longer than a beat,
so each ends as the carried message of its last beat, from the body phase, and
at most one of them ends in a beat. R, at offsets 7 to 10, ends at the last
byte. It is taken from the last three bytes of the state and the beat's bytes
from lane lo, which the precompute stage shifts down so that the deframe stage
selects R with the remaining count alone. R is compared with N and, for R < N,
N - R is the new duplicate count. R > N is a framing error at the last byte,
next to the session record limit. A duplicate that ends in a beat takes one
from the count.

Every message that starts in the beat sees the count left after the carried
message, because no message that could change it also starts and ends there. A
start is a duplicate when that count is not zero and its length field is one of
a sequenced type, which the precompute stage gives per lane. No session type
shares a length with a sequenced type, so the decision is made at the first
byte and covers every lane of the message. A start in lane hi has only its
first length byte in the beat. Beats of a segment arrive in consecutive cycles,
so the second byte is read from lane 0 of the beat at the stage input. At the
end of a segment it is not yet known, and the message is taken as a
duplicate. The duplicate flag of the current message is carried to later
beats. A duplicate's lanes have TKEEP, ``msg_start`` and ``msg_end`` clear, its
``end_type`` element is zero, it makes no record and it is not counted. A beat
whose lanes are all duplicates is still sent, with TKEEP zero.

The open flag is set when a message is in progress whose first byte was
delivered, or when a framing error stopped a message that was. The cut mark is
not stored. A segment whose first read finds the session cleared carries
``cut`` on its first transfer when the RAM word, which a clear leaves in place,
has the open flag. A committed segment writes a new word and removes the clear
flag, so a killed segment leaves the mark owed and a committed one pays it.

3.6 Receive timing
------------------

The register stages of the receive path are listed below. Cycle c is the cycle
in which a beat is on ``xgmii_rx``, and each row gives the work of that cycle
and the register loaded at its end.

.. table:: Receive stages

   ====== ========== ========================================== ==================
   Cycle  Unit       Work                                       Register loaded
   ====== ========== ========================================== ==================
   c      gy_mac_rx  Lane decode, start and end search, kept    mac_rxparse_beat
                     lanes
   c + 1  gy_mac_rx  CRC, length and tag of the beat            CRC state
   c + 1  gy_rxparse Field select, CAM compare, checksums,      rxparse_tcprx_beat
                     payload lanes
   c + 2  gy_tcprx   Class from the header stage, trim mask     tcprx_frame_beat
   c + 3  gy_frame   Message ends and remaining count of every  precompute
                     lane
   c + 4  gy_frame   Boundary chain, carried state, marks,      dec_t*, carry
                     types
   c + 5  gy_frame   Record fields from field buffer and beat   commit FIFOs
   ====== ========== ========================================== ==================

Commit and kill follow the terminate as listed below, with t the cycle in which
the terminate character is on ``xgmii_rx``. The close of gy_frame falls in
t + 3, or in t + 4 when the terminate beat itself holds payload.

.. table:: Commit and kill

   ============== ========== ===================================================
   Cycle          Unit       Event
   ============== ========== ===================================================
   t + 1          gy_mac_rx  FCS residue, length and error of the eof beat
   t + 2          gy_rxparse mac_rxparse_end, IP length and checksums final
   t + 3          gy_tcprx   Verdict, commit or kill, RCV.NXT, ACK policy
   t + 3 or t + 4 gy_frame   Close of the segment
   t + 4          gy_tcprx   tcprx_session_seg, drop count, ACK request
   close + 1      gy_frame   Mark on dec_t*, frame_session_commit
   close + 2      gy_frame   FIFOs committed or rolled back, state written
   ============== ========== ===================================================

The next frame of a session reads its deframer state no earlier than t + 11,
with its first payload beat, well after the write-back. Its header pulse reads
RCV.NXT no earlier than t + 9. Neither read needs a forwarding path. Drains
keep the same property, as section 3.7 shows, and the frame checker asserts
that no first beat reads a session whose committed segment closed in the
same cycle or the two before. Because a live first beat may follow a drained
run's last beat in its close cycle, the write-back takes the session and the
carried state from registers loaded at the close.

3.7 Out-of-order store
----------------------

The store (gy_tcprx_ooo) is shared by every port and session. It is one 1R1W
RAM of 32-byte words behind gy_ram_1r1w, 512 words (16 fakeregfile tiles of
128 x 64) in the large build and 128 words (4 tiles) in the small build. A
256-byte block of 8 words holds one 256-byte window of one session's
sequence space, and each byte sits at lane SEQ[4:0] of word SEQ[7:5]. Every
block has a tag in flops (valid, session, window, pending, port). The block
of a window is found by comparing all tags in parallel, and a free block is
taken by a priority encoder over the valid bits, lowest first for port 0 and
highest first for port 1. No search walks a RAM.

Each session holds at most four runs of contiguous bytes, as sequence and
end, in order and with a gap between neighbours. Because bytes sit at their
sequence position, merging runs needs no data movement: a new range and every
run it overlaps or touches become one run, so overlap alone never uses a
descriptor.

The store is split into the submodules below, which synthesis keeps apart.

.. table:: Store submodules

   ===================== ========= =================================================
   Module                Instances Function
   ===================== ========= =================================================
   gy_tcprx_ooo_wr       per port  Word assembly and four-entry write queue
   gy_tcprx_ooo_tags     one       Block tags, word and drain lookups, free search
   gy_tcprx_ooo_merge    per port  Merge pipeline, read-port schedule, first-run
                                   checks and drain-end decision
   gy_tcprx_ooo_runs     one       Held-run table, its read ports and row writes
   gy_tcprx_ooo_row      per       Runs, ready flag and port of one session
                         session
   gy_tcprx_ooo_release  one       Release requests and the three-stage check
   gy_tcprx_ooo_drain    per port  Drain engine
   ===================== ========= =================================================

3.7.1 Write path
''''''''''''''''

The acceptance lane reads the session's runs and RCV.NXT at the header and
registers, for each run, its start and end as 12-bit offsets from SEG.SEQ.
Each offset is formed from the 32-bit distance and clamped to [0, 4095], so a
run far above or below the segment never aliases into it (a segment is at most
1,460 bytes). In each payload beat a byte is new when its offset is at or
above RCV.NXT and outside every run, a 12-bit compare per lane and run. New bytes go to
the port's writer (gy_tcprx_ooo_wr) in their wire lanes with the sequence
number of lane 0. The writer rotates them into the 32 lanes of a word,
merges them into a tail word held in flops, and passes on a word when a beat
reaches its last lane or the segment ends. One word per cycle at most leaves
the writer, because a last beat that spills into the next word hands that
word over one cycle later. The word then finds its block or takes a free one
and waits in a four-entry queue. A word that finds no block sets a failure
flag that the merge reads. The first beat of a frame loads the flag from its
own word, since a frame of one beat pushes its only word in that cycle.

The RAM has no write mask, so each word is written by a read-modify-write
that keeps the lanes not marked new. A killed frame therefore changes no
held byte, and its blocks are released. The read port serves the drains
first and then the write queues, and a queue never reads in two cycles
running, so its write lands before its next read of the same word. A write
checks the block tag again and is dropped if the block was released in the
meantime, which happens only after a session reset.

The arithmetic of the read and write ports is given below. A port delivers
at most 8 bytes a cycle, so one 32-byte word every 4 cycles, plus one extra
word at each segment end. A segment of L bytes takes at least (L + 78) / 8
cycles on the wire and makes at most (L + 38) / 32 words, so a port needs at
most 0.26 words a cycle and each write costs one read and one write.

.. table:: Store RAM ports at line rate

   ======================== ============== =============== ================
   User                     Reads a cycle  Writes a cycle  Priority
   ======================== ============== =============== ================
   Drain, per port          0.25           0               first
   Write queue, per port    0.26           0.26            after the drains
   Two ports                0.52 at most   0.52 at most    one each a cycle
   ======================== ============== =============== ================

A drain runs only while its port has no live segment, so a port never
drains and writes at once, and the two ports together need at most 0.52
reads and 0.52 writes a cycle.

3.7.2 Merge
'''''''''''

At the verdict of a stored frame each lane runs a three-stage merge. S1
reads the session's runs and RCV.NXT and forms 32-bit distances from
RCV.NXT. S2 compares them in parallel (touch, inside, below, which end wins).
S3 counts the runs kept below, builds the new list and writes it, with the
drop decided in the order: killed or cancelled, a word that found no free
block, duplicate, more than four runs. The next frame of the session reaches
its header no earlier than the fifth cycle after the verdict, so it always
reads the merged runs. S3 also clears the pending marks of the port's blocks
and asks for a release check of the session. A dropped frame's count is sent
one cycle after S3, three cycles after the lane's own count of that frame.

3.7.3 Release
'''''''''''''

Sessions whose runs or pending blocks changed set a bit in a request vector.
One session a cycle goes through a three-stage check that releases every
block of the session that is neither pending nor inside one of its runs. A
check is dropped when the runs of its session are written in the cycle it
is taken or in the two cycles after, and the writer has then asked again.
A surviving check therefore sees the same runs in all three stages, so F1
and F2 carry only the session, F2 reads the first and last window of each
run through the release read port of the run table, and F3 compares every
block tag with them. A session reset clears the runs at once, so the check
releases all of the session's blocks that no frame in flight holds pending.

3.7.4 Drain
'''''''''''

Each port has a drain engine (gy_tcprx_ooo_drain). A registered ready flag
per session marks the sessions whose first run starts at or below RCV.NXT
(section 3.7.5). A rotating priority picks one ready session of the port,
the first after the session whose run ended last on the port, and offers
the engine that session alone. The engine's three-stage candidate pipeline
registers it, takes its run length and the records that a drained segment
of that length can make (at most 1,464 bytes). A run starts in a quiet
cycle of the port, which the lane reports when no header is parsed, no
frame holds the port and the last verdict is at least 3 cycles old
(GY_OOO_QUIET of 3). The port's write queue and read-modify-write must also
be empty and the deframer must have room. The candidate reads RCV.NXT two
cycles before the start, and a live commit at verdict V has loaded RCV.NXT
by V + 1, so the candidate of a start in V + 3 already sees it. A merge of
the same verdict lands in V + 3 and can only lengthen the first run, which
the next run then delivers. The session counts as draining from the cycle
after the start, so a frame of it whose header follows the start is stored,
not delivered.

A run keeps the engine until it ends. Between live frames it is cut into
drained segments, each a segment of its own for the deframer. The lane
reports a free cycle when no header is parsed and no frame holds the port,
and the engine selects at most one transfer in each free cycle. Its counter
of cycles since the last segment end F of the port adds the waits below.

.. table:: Drain engine waits

   ======================= ====================================================
   Transfer                Earliest selection
   ======================= ====================================================
   First of a segment      F + 3 after a segment ended at a header, F + 9 after
                           any other end, and with room for a segment of the
                           run (the need registered at the start)
   Last of the run         A quiet cycle, F + 8 at the earliest
   183rd of a segment      A quiet cycle, F + 8 at the earliest
   ======================= ====================================================

A last transfer waits for F + 8 and not F + 9. Runts with a complete TCP
header bring headers 9 cycles apart, so F + 9 would be the next header
cycle and the run would not end while they arrive. F + 8 still keeps the
engine's ends 9 cycles apart on ``dec_tdata``.

The header pulse marks the transfer that the lane takes in its cycle as the
last of the segment, as before. The engine may hold a transfer for these
waits while a segment is open, so the lane must also close a segment that
has no transfer in the header cycle. It then loads a drained transfer with
TKEEP zero, TLAST and the session of the open segment, which the engine
reports with a segment-open flag. The read-ahead buffer of two words keeps
up with 5 transfers in 10 cycles, and a header no longer stops the run, so
the words read ahead stay valid across the frame. The record room that the
header reads must count the drained transfer that the lane takes in the
header cycle, which the four-cycle history of sent beats does not yet hold.
Headers now meet drained transfers in most frames, so this beat can no
longer be left to the unfit backstop.

The run's stop is set at the start to the end of the first run or the end
of the transfer that holds the run's 1,460th byte, whichever comes first,
so a run has at most 184 transfers. The limit holds whether or not another
session is ready, because the session's own frames are stored while it
drains and RCV.NXT only moves at a run end. The end updates RCV.NXT and the
first run two cycles after the lane takes the last transfer, when the
deframer has closed the final segment, and sets the ``ack`` bit of the end,
which makes gy_tcprx_ack request an immediate ACK. A discard clears the
bit. A frame of the draining session that the lane stores and that starts
at or below the end of the first run asks for no ACK of its own, so the
venue sees one advancing ACK per run instead of a duplicate ACK per frame.

The end's session and new RCV.NXT are set one cycle before the end is
applied. In that cycle the port's read port of the run table reads the
session, and the merge module decides whether the end drops the first run
(it ends at or below the new RCV.NXT) or only moves its start up to the new
RCV.NXT. The decision is registered in every row, so that no single flop
drives the write select of all sessions, and the row applies it to its own
runs when the end is valid. The end therefore needs no copy of the runs and
no 260-bit write bus. The last transfer is selected in a quiet cycle e, so
the merge of any verdict up to e - 3 has written the runs before the end
reads them. The next verdict on the port comes at least 3 cycles after the
next header, which is at e + 1 or later, so no merge of the session falls
in the cycle before the end. A session reset of the end's session in
e + 1, e + 2 or e + 3 cancels the end: the engine clears the pending end in
the first two cycles and masks its valid in the third. A discard is decided
in a quiet start cycle d in which no merge of the port lands, and written in
d + 2. The merge of any verdict up to d - 4 is then in the runs it reads,
the check after that merge comes no later than d, and the next merge of the
port is at d + 7 or later. The bound checker asserts that a merge and an
end or discard never write one session in the same cycle, and that no end
writes a session reset since e + 1.

A merge and a drain end of one port write the run table through separate
inputs of the rows. The timing above keeps them in different cycles, but if
they met on two sessions both writes would land. On one session the merge
would overwrite the end, and the bound checker asserts that this never
happens.

The deframer sees one segment at a time, live or drained, and the timing
below keeps its hazards closed. The table follows one minimum frame of
another session, untagged on lane 0 with its start character in cycle s,
while a run is under way on the port. The next frame starts in s + 10.

.. table:: Drain between minimum frames

   ====== =====================================================================
   Cycle  Event
   ====== =====================================================================
   s + 8  Header pulse. The lane takes the transfer selected in s + 7 as the
          last of the drained segment (F = s + 8)
   s + 9  Last drained transfer on ``tcprx_frame_beat``
   s + 10 Drained segment closes. First live beat on ``tcprx_frame_beat``
   s + 11 Drained commit on ``dec_tdata`` and ``frame_session_commit``
   s + 12 Verdict, live segment closes. Drained FIFO commit and state
          write-back. Live FIFO mark in the same cycle, after the drained
          records
   s + 13 First free cycle. First transfer of the next segment selected.
          Live commit on ``dec_tdata``
   s + 14 Live FIFO commit, or rollback to its mark on a kill
   s + 15 First drained transfer on ``tcprx_frame_beat`` reads the state
          written in s + 12. First quiet cycle
   s + 17 Last free cycle. Drained FIFO mark, after the live commit or
          rollback
   s + 18 Header of the next frame, which ends the segment
   ====== =====================================================================

A drained first beat therefore reaches the deframer no earlier than 3 cycles
after the close of the session's previous segment, and its FIFO mark comes
after the commit or rollback of the live segment before it, so the records
of a killed live frame roll back alone. Drained commits of a port are at
least 9 cycles apart. Header cuts are spaced by the headers, which runts
with a complete TCP header can bring 9 cycles apart, and the F + 8 waits
space the ends that the engine chooses by 9 cycles. The bound checker of
gy_frame asserts this spacing in simulation.

A session reset of the draining session ends the run. With a segment open
and no last transfer selected, the engine sends a transfer with TKEEP zero
and TLAST, which the deframer kills because the session's clear follows
it. A first transfer selected in the cycle before the reset reaches gy_frame
together with the clear, and the deframer kills that segment too. A segment
whose last transfer is already selected is killed when the
clear reaches gy_frame no later than its close (a reset up to 2 cycles
before the transfer is on ``dec_tdata``) and otherwise commits with its
write-back dropped, as a live frame after its verdict. The segments already
closed stay committed. With no segment open the run ends without a
transfer. Because the run ends only at its stop or at a reset, the DR_HOLD wait of 5 cycles after
the end still keeps the next start 7 cycles or more after the lane took the
last transfer, as the quiet rule for a start needs.

A drain never reads the store while its port has a live segment, so the
store RAM arithmetic of section 3.7.1 still holds. The store write of a
frame of the draining session proceeds while the run waits, and the run
only reads bytes that were held at its start, which the write path never
changes.

3.7.5 Held-run table
''''''''''''''''''''

The run table (gy_tcprx_ooo_runs) holds one row (gy_tcprx_ooo_row) per
session of 260 bits in flops: four runs of a valid bit, a sequence and an
end. Every read port of a whole row is a 260-bit multiplexer over all
sessions, and every write source a multiplexer in every row, so the ports
are kept few and narrow. The lanes still read the runs of a header's
session straight from the rows, because that read falls in the header
cycle, and each drain engine reads the first run's end of its candidate
the same way. The ports of the table are listed below.

.. table:: Ports of the run table

   ===================== ======== ==================================================
   Port                  Per      Users
   ===================== ======== ==================================================
   Merge write           port     S3 of the merge, the whole row
   Drain end             port     Drop of the first run or a new first-run start
   Session reset         one      Clears the valid bits of the row
   Session read          port     S1 of every verdict, the check after a merge,
                                  the drain end one cycle early
   Release read          one      F2 of the release check
   ===================== ======== ==================================================

The three users of a port's session read come in different cycles. S1 reads
one cycle after a verdict of the port, the check after a merge one cycle
after S3, and the drain end one cycle before the end. Verdicts of one port
are at least a minimum frame apart. A run stopped by a header reads in the
cycle after that header, and the frame's own S1 comes at least one cycle
later, because its verdict follows its header. A discard reads one cycle
after its start, and it does not start in the first quiet cycle after a
verdict when that is the cycle of the verdict's merge, because the check
after the merge reads in the next cycle. None of them meet, therefore, and
a checker bound to the merge module asserts it. Each read port is an AND-OR
over the rows with a decoded select, which maps to about half the cells of a
binary multiplexer tree of the same 292 bits (the runs and RCV.NXT).

A row has three write inputs. A merge writes the whole row from its port's
bus, and a drain end drops the first run or moves its start, so a merge and
a drain end of one port can land in one cycle on two sessions. The two
ports' merges can meet in one cycle as well, and a fixed-priority single
write port would move one of them a cycle later and with it the release
request of section 4.9.1 of the specification. A session reset clears the
valid bits alone, and only the valid bits have a reset, because no reader
looks at the sequence numbers of a run that is not valid.

The ready flag of a row is not a compare of every first run with RCV.NXT in
every cycle. It is cleared in the cycle after each write of the row, and it
is set from a check of that one session in the cycle after each change of
the row or of its RCV.NXT. RCV.NXT changes only by a verdict of the port,
which S1 reads in the next cycle, by a drain end and by a session reset. A
merge is followed by a check through the session read port, a drain end by
the outcome registered with its decision (the new first run against the new
RCV.NXT) and a reset needs none, because the row is then empty. The flags
therefore equal, in every cycle, the compare of each first run with RCV.NXT
one cycle earlier, cleared after a write, and the bound checker asserts
that equality for every session.

The release check keeps a read port of its own. Requests wait in a vector
and are served lowest session first, so a check can come many cycles after
the write that asked for it, and it must see the runs as they then stand.
Its compare tests every block window against the first and last window of
each run by the signs of two 24-bit differences, which equals the
modulo-2^24 interval test because a run spans fewer than 2^23 windows.

4 Transmit path
===============

gy_txsched holds the order front end, the throttle and one arbiter per port.
Each port has one gy_txspec assembler, which builds every frame of the port
from templates and session state, decides orders and broadcasts the commit, and
one gy_mac transmitter. A grant in cycle g puts the start character on
``xgmii_tx`` in cycle s = g + 1.

4.1 Port arbiters
-----------------

An arbiter grants one frame at a time while its assembler is idle and gy_mac
offers a start, and a granted frame runs to its end. A session with a frame
granted and not yet committed or aborted is skipped by every class. The classes
are taken in the order below. Every class but the order also needs the port
unreserved, and the port is reserved from an arm handshake for it until its
order is granted or refused.

.. table:: Grant priority

   ================ ==========================================================
   Class            Eligible when
   ================ ==========================================================
   Order            The port's waiting order is present
   Retransmission   The staged segment passed its range check and SND.UNA is
                    unchanged
   Pure ACK         The round-robin candidate still has its ACK request
   Session message  The candidate's request is unchanged and passed its check
   Host frame       A whole host frame waits for the port
   ================ ==========================================================

ACK and message candidates are picked one cycle ahead, round robin among the
sessions of the port. A message candidate is checked in the cycle after its
pick. Login, logout and heartbeat must fit SND.NXT plus their length under the
send limit, a keepalive needs SND.UNA equal to SND.NXT, and SYN, FIN, RST and
zero-window probe are exempt. New data and keepalives also wait while a commit
of the session that moved SND.NXT is not yet shown on ``session_hot``, which a
four-entry table of recent commits tracks. A failing candidate gives up its
turn, and a granted kind is not granted again for the session until its
request drops or changes kind. A staged
retransmission is checked over three cycles (capture, offsets from SND.UNA,
compare) against the span SND.NXT - SND.UNA and the room below the send limit.
A segment inside [SND.UNA, SND.NXT] with a nonzero length that ends at or below
the send limit is granted (``txsched_rtx_grant``) and any other is discarded
(``txsched_rtx_discard``). A segment longer than 194 bytes is also discarded
when the session's tag is on in the grant cycle. The tag is the snooped copy
of header template word 3 with a write of that cycle taken in, which is the
tag the assembler will put in the frame, so a segment cut untagged never
leaves as a 260-byte tagged frame. The result is used only while SND.UNA and the send
limit of the session are still the values it was computed from.

4.2 Arm pipeline
----------------

An arm passes the stages below. Cycle 0 is the cycle of the handshake, and
``ord_arm_ready`` equals ``top_ready``.

.. table:: Arm pipeline

   ====== ====================================================================
   Cycle  Work
   ====== ====================================================================
   0      Handshake, port of the session looked up and reserved, order-table
          set addresses hashed and registered
   1      Arm registered, template checks, order-table key reads issued,
          throttle state read, session_hot and own commits read, both
          send-limit fits formed
   2      Order-table answer, throttle compare, cause chosen. An accepted arm
          takes its way and throttle slot, fills the port's wait slot and sets
          the session's undecided flag
   3      ord_refuse, or the grant of the waiting order on an idle port
   4      Start character in lane 0 on an idle port
   s + 1  ord_start with the transmit timestamp
   ====== ====================================================================

The causes are checked in the order SESSION (``arm_ok`` clear), TEMPLATE,
PORT_BUSY, UNDECIDED, SEND_LIMIT, THROTTLE and the order-table cause.
gy_txsched follows the template writes and takes a template as usable when its
type is new order, cancel or replace, its length lies between that of its type
and 230 bytes, and its words up to that length were written in ascending order
after word 0. PORT_BUSY is raised by a waiting order or an order granted on the
port in the previous cycle. SEND_LIMIT compares SND.NXT plus the template
length with the send limit of cycle 1. session_hot shows a commit about
eight cycles after its broadcast, so SND.NXT is taken from a four-entry
table of recent commits per port (gy_txspec_recent) that holds the end
sequence of each commit that moves SND.NXT until session_hot has caught up. A port commits at most
one frame in eight cycles, so the table covers a session latency of up to 32
cycles, and an entry dropped earlier can only let an arm pass to an abort at
its go deadline. The same unit keeps the
frame in flight on its port from grant to commit, and a login, logout,
heartbeat or FIN of the arm's session adds its length, because it always
commits. An order of the session in flight in cycle 1 may still abort, so
cycle 1 forms the fit without it and the fit with its template length, and
cycle 2 takes the second when that order's commit has been broadcast in
cycle 1 or 2. An order still undecided in cycle 2 refuses the arm
UNDECIDED. A commit broadcast in cycle 2 already clears the undecided
flag. The way and the throttle slot are taken only by an accepted
arm, and the port reservation of a refused arm ends after cycle 2.

Late fields and go or abort are registered for one cycle and sent to the port
of the session's undecided order, and the assembler holds an arrival for an
order not yet granted. ``ord_start`` follows the start pulse of gy_mac by one
cycle and ``ord_status`` the commit broadcast by one cycle. The
``lane4`` field of ``ord_start`` is the lane that gy_mac reports with the
start pulse, and ``vlan`` is the session's VLAN enable snooped from header
template word 3.

gy_txsched_report merges the reports of the ports. Starts and statuses are
merged separately, each with one waiting register per port. A report that
loses the output waits in its port's register and leaves in the next cycle
ahead of every fresh report, and reports that meet go out in port order.
A port starts or decides at most once in eight cycles, so a waiting register
is always empty before its port has a new report. The bound checker
(``gy_txsched_report_chk``) models the same rule from the ports alone and
asserts that every start and every decision is reported exactly once, in the
cycle after it or one cycle later, and that a slipped report leaves in the
next cycle.

4.3 Throttle
------------

The throttle admits at most N arms of a session in any W cycles of ``clk``. N
(up to 16, zero disables) and W (32 bits) come with a configuration commit, and
a change of N clears the session's ring. Each session keeps its admission
count, next ring slot and oldest admission time in flops, with times from the
48-bit cycle counter. Cycle 1 registers the age of the oldest admission, and
cycle 2 refuses the arm when the count equals N and that age is under W. An
accepted arm is admitted with its cycle-1 time, so exactly N arms pass in any W
cycles. The time is written to the ring RAM one cycle later, and a full ring
reads the next-oldest slot into the flops a cycle after that. An abort restores
the slot pointer and the count or the previous oldest time, carried with the
order, and writes no RAM.

4.4 Frame assembly
------------------

The assembler counts steps from the grant. The header template of a session is
read as rows of two 32-bit words, one row per cycle, and the tag, TCI, TOS and
TTL are also copied into flops, because beat 1 needs them before a row read
could return. Beats 0 and 1 are driven straight from the rows read in steps 0
and 1, and every later beat k is formed in step k and registered. Beat k is on
the wire in cycle s + 1 + k for a lane-0 start. The steps are listed below,
with N the frame length without the FCS.

.. table:: Assembly steps

   ============== ============== ===============================================
   Step           Cycle          Work
   ============== ============== ===============================================
   0              g              Grant, start to gy_mac, header row 0 read
   1              s              Beat 0 out, frame shape and decision step
   2              s + 1          Beat 1 out, timestamp taken, sums started
   3              s + 2          Beat 3 formed with the IP checksum, session
                                 state read
   4              s + 3          Sequence number formed, RCV.NXT requested
   5              s + 4          RCV.NXT taken, last late-field step
   6              s + 5          Beat 6 formed with the TCP checksum
   6 + m          s + 5 + m      Payload word m used, read one step earlier
   1 + floor(N/8) s + floor(N/8) Decision of an order, kill to gy_mac
   8              s + 7          Commit of a frame other than an order or host
                                 frame
   ============== ============== ===============================================

SND.UNA, SND.NXT and the venue sequences are read in step 3, after the start
character and after any earlier frame of the session has been decided. A commit
of the port that ``session_hot`` does not show yet is taken from the port's
table of recent commits in gy_txspec, which keeps the end sequence and next
venue sequence of each commit until ``session_hot`` catches up. Every table of
recent commits takes only commits that move SND.NXT (new data with a length,
SYN and FIN). A retransmission, keepalive or probe ends at or below SND.NXT,
and if one that commits before ``session_hot`` shows an earlier order were taken in, the next
new-data frame would reuse the order's sequence space. The sequence number is SND.NXT
for new data, the staged sequence for a retransmission, SND.UNA for a SYN,
SND.NXT - 1 for a repeated FIN or a keepalive, and SND.UNA - 1 for a
zero-window probe. A SYN carries MSS and window scale from header template word
10, and a login carries the user from words 8 and 9 and the inbound count plus
one. The IP identification counts the frames of the port. Host frames pass
through unchanged and commit with their last beat.

A header template write to the row read in the same cycle is forwarded from a
register in gy_txspec_tpl (write-first), because the fakeregfile macros do not
define a read of the word being written. Every row is read once per frame and
the checksums are summed from the words read, so a frame built across a
template write stays consistent.

4.5 Checksums
-------------

Sums are kept modulo 65,535 in carry-save trees, and only the last add of a
tree propagates its end-around carry. The TCP sum starts in step 2 from the TCP
length, protocol, flags word, the template's message sum and the sum of the
client order IDs. Steps 3 to 5 add the addresses, ports, sequence,
acknowledgment and window. The late fields, the login message or the SYN
options are summed apart in step 5 and folded in step 6 as the checksum beat is
formed, and fields at odd payload offsets enter byte-rotated. The message sum
of a template is formed at write time over the bytes the engine does not
overwrite. A retransmission uses the payload sum of its staging buffer. The TCP
checksum is in beat 6 and the IP checksum in beat 3 of both tagged and untagged
frames.

4.6 Late fields, go and decision
--------------------------------

Late fields for the order on the wire are taken up to step 5, and go or abort
up to the decision step 1 + floor(N/8), which is the cycle in which gy_mac
forms the first FCS byte. For a lane-4 start with N mod 8 of 4 or more that
byte waits one more cycle in the lane shifter, so the decision falls two cycles
before F, the cycle of the first FCS byte on ``xgmii_tx`` as the specification
defines it. Late fields and go reach the assembler one cycle after the order
port, which gives the deadlines below.

.. table:: Order deadlines

   ========== ======= ======== =============== ================
   Start lane N mod 8 Decision Last late field Last go or abort
   ========== ======= ======== =============== ================
   0          any     F - 1    s + 3           F - 2
   4          0 to 3  F - 1    s + 3           F - 2
   4          4 to 7  F - 2    s + 3           F - 3
   ========== ======= ======== =============== ================

The status is chosen in the order strategy abort, late fields missing (not for
a cancel), go missing, session no longer ESTABLISHED and LIVE, and send limit
failed, with the session state and send limit sampled in the cycle before the
decision. The send-limit check uses the frame's own sequence number. The kill
is combinational in the decision cycle, because gy_mac samples it in that
cycle, and is held until the next grant.

4.7 Commit broadcast and append
-------------------------------

Every granted frame ends with one ``txspec_commit`` pulse, taken by gy_session,
gy_rtx, gy_ordtab, gy_txsched, gy_tcprx and gy_csr. An order commits in the
cycle after its decision, other frames in step 8 and host frames with their
last beat. The payload words of an order, login, logout or heartbeat are
written to a 64-word buffer as they are used. An abort moves the write pointer
back to the mark set at the grant, so an aborted frame never reaches the
retransmit store. A commit starts the append stream on ``txspec_rtx_append`` in
the next cycle, one 8-byte beat per cycle, and a commit that finds the stream
busy waits in a four-entry job queue.

A close of a session resets its RCV.NXT and frees its ring while a granted
frame may still be reading its fields in steps 3 to 5. gy_txspec therefore
takes the receive-side reset pulse of gy_session, and a frame whose session
closes from its grant cycle to its commit step (step 7) is ended with an
error terminate and commits with the commit bit clear, so it is neither
appended nor counted as sent. Orders are left out, because the go check
samples the session state after every field read, and so is the session's
RST, which is requested by the close itself.

4.8 MAC transmit
----------------

gy_mac_tx offers a start and its lane one cycle ahead. A start needs a gap of 9
bytes plus the deficit since the last terminate, and the deficit becomes the
nominal 12 bytes plus the old deficit less the gap used, held between 0 and 3,
so the average gap is 12 bytes. Lane 0 is used when its gap suffices and lane 4
otherwise, so an idle port always starts in lane 0. The frame is built lane-0
aligned and moved through a four-lane hold register for a lane-4 start. The CRC
advances by the body bytes of the beat, and frames are padded so that the FCS
starts at byte 60 or later. The kill is sampled from the ``eof`` beat up to the
cycle that loads the first FCS byte into the output register. A killed frame
gets the complemented FCS and an error character for the terminate, and an
underrun kills the frame the same way.

5 Session
=========

gy_session holds the state of every session. Fields that other units read in
one cycle are flops published on ``session_hot``. Everything else is in a 1R1W
context RAM updated by an eight-stage pipeline that retires one event per
cycle, and the timers are deadlines in separate RAMs visited by a background
sweep.

5.1 Hot fields
--------------

The hot fields and their readers are listed below. gy_csr reads all of them for
the status registers. They are written in stage 7 of the pipeline.

.. table:: Hot fields

   ========== =================================== ==============================
   Field      Content                             Readers
   ========== =================================== ==============================
   tcp_state  TCP state                           gy_txspec, gy_tcprx, gy_rtx
   ven_state  Venue state                         gy_txspec
   port       Port of the session                 gy_txsched, gy_rtx
   arm_ok     ESTABLISHED, LIVE, no RTO recovery  gy_txsched
   snd_una    SND.UNA                             gy_txsched, gy_txspec, gy_rtx,
                                                  gy_tcprx
   snd_nxt    SND.NXT                             gy_txsched, gy_txspec, gy_rtx,
                                                  gy_tcprx
   send_limit SND.UNA + min(cwnd, SND.WND, 4064)  gy_txsched, gy_txspec, gy_rtx
   out_vseq   Next outbound venue sequence        gy_txspec
   in_vseq    Inbound sequenced messages          gy_txspec
   ========== =================================== ==============================

The pending frame requests of a session are flops beside them, and the highest
one that can be sent is offered to gy_txsched in the order RST, SYN, FIN,
logout, login, heartbeat, zero-window probe and keepalive. A login, logout or
heartbeat that does not fit the send limit written with it is passed over, so
a probe or keepalive below it still goes out while the window is zero. A
request is cleared by the commit of a frame of its kind. Stage 2 also
withdraws a keepalive request when data is outstanding, when the session
leaves ESTABLISHED or when a received segment restarts the keepalive time, and
a probe request when the window opens. The undecided-order flag is kept in
gy_txsched.

5.2 Events
----------

Events enter from the queues below. The fast queues of both ports are served
round robin in every cycle in which one of them holds an event, and venue
records and the flag candidate share the free cycles round robin. A full fast
queue drops a new entry, which the bound checker reports. The fast queues have
no backpressure, because their sources cannot stall. Their depth rests on the
rate bound of the specification (section "Session event rate"): each fast
source posts at most one event in any 9 cycles, so the six sources of the
large build give at most 6 events in any 9 cycles, and round robin service
keeps every queue at one entry or less. The frame commit queue can hold a
second entry when a drained run stopped by a live frame commits shortly
before that frame. The fill levels are checked by ``a_seg_fill``,
``a_commit_fill`` and ``a_frame_fill``, and overflow by ``a_seg_queue``,
``a_commit_queue`` and ``a_frame_queue``. The spacing itself is checked at
the queue inputs: ``a_seg_spacing`` holds received segments 10 cycles apart,
``a_commit_spacing`` holds transmit commits 9 cycles apart with no two 9-cycle
gaps in a row, and ``a_frame_spacing`` allows a gap under 9 cycles between
delivered-segment commits only when the gap before it was not also short.
The overflow assertions stay armed in every test, and the fill and spacing
assertions in every test that keeps to the specified rate.

A transmit commit made before a received segment's header is parsed is
posted at least 5 cycles ahead of the segment's event, and round robin
serves it before the segment queue can be served twice, so the session takes
every frame that the acceptance lane counted for the segment's ACK before it
takes the segment. No ordering between the two queues is needed, and
``a_commit_before_seg`` checks the order at the specified rate.

.. table:: Event sources

   ===================== =========== ===========================================
   Source                Queue       Event
   ===================== =========== ===========================================
   tcprx_session_seg     4 per port  Segment descriptor
   txspec_commit         4 per port  Commit of an order, session message or
                                     retransmission
   frame_session_commit  8 per port  Inbound count, activity, error
   frame_session_rec     2 per port  Login accept or reject, logout
   Flags                 1           Command, framing error, configuration,
                                     sweep done, timer, retry
   ===================== =========== ===========================================

A flagged session is picked round robin through a log-depth search, and its
highest flag is loaded into the candidate register in the next cycle.

A committed framing error is not acted on at its frame commit event. That
event posts a framing-error flag from stage 7, and the candidate register
holds the resulting event while any committed venue record of either port
has not been taken. The records of the erroring segment are committed before
its frame commit event reaches stage 7, so they always reach stage 2 first.
A close of the session withdraws a framing-error flag not yet loaded.

5.3 Context pipeline
--------------------

The context word holds four groups, each computed in its home stage, as listed
below.

.. table:: Session pipeline

   ====== ========== ===========================================================
   Stage  Group      Work
   ====== ========== ===========================================================
   Issue             Event granted, context RAM read address
   1                 RAM data, hot and request flops read, forwarding
   2      Control    Compares on both context copies, TCP and venue states,
                     SND.UNA, SND.NXT, window, requests
   3      SRTT       SRTT, loss threshold, millisecond deadlines
   4      Congestion cwnd, ssthresh, byte count, RTTVAR
   5                 Raw RTO, send limit, retransmit limit
   6      Timeout    RTO clamp and backoff, retransmit range, arm_ok
   7                 Context RAM, hot flops and deadlines written, pulses out
   8                 Copy of the stage-7 write, for forwarding only
   ====== ========== ===========================================================

A group is final in every stage after its home stage. In stage 1 each group
comes from the youngest older event of the same session that has passed the
group's home stage, or else from the RAM and the flops. The stage 8 copy
replaces a RAM read that meets the write of the same word, because the
fakeregfile macros of the large build return an undefined word for such a
read. An event directly behind another of the same session takes each group
from the stage ahead in the group's home stage, and while events advance, a
group not yet final takes the copy of an older event of the session that has
just passed its home stage. The pipeline never stalls.

Stage 2 is combinational and is built as two modules. gy_session_ctl decodes
the event against the control group and produces the state step and a record
of actions (``gy_ss_act_t``). gy_session_apply carries out the open, logout
and close actions, derives the retransmission and state timer operations and
advances the timer epochs.

5.4 TCP layer
-------------

The open command sends a SYN from the ISS with MSS and window scale. A SYN-ACK
in SYN-SENT that acknowledges SND.NXT moves the session to ESTABLISHED, sets
the SMSS to the peer MSS (536 when absent) capped at 230 bytes, takes the peer
window scale (at most 14), sets cwnd to four SMSS and requests the login.
SND.WND is taken from an acceptable ACK in [SND.UNA, SND.NXT] that is newer by
the WL1 and WL2 rule, scaled and capped at 65,535 bytes. A cumulative ACK
advances SND.UNA, frees the ring to it and restarts the retransmission timer.

Slow start adds at most one SMSS per ACK and congestion avoidance one SMSS per
window acknowledged, counted in bytes, so no divider is needed. Three duplicate
ACKs set ssthresh to max(flight / 2, 2 SMSS), inflate cwnd by 3 SMSS and one
SMSS per further duplicate, and retransmit one SMSS from SND.UNA. A new ACK
deflates cwnd to ssthresh. SRTT and RTTVAR are kept scaled by 8 and 4 with
shift gains, and the RTO is SRTT + 4 RTTVAR clamped between the configured
minimum (at least 1 ms) and 60 s. A timeout doubles the RTO, sets cwnd to one
SMSS, sets the recovery point to SND.NXT and retransmits from SND.UNA, and arms
are refused until SND.UNA passes the recovery point. A timeout in a FIN-sent
state requests the FIN at once only when nothing but the FIN is outstanding.
Otherwise ``fin_rtx`` is set, and the FIN is requested by the retransmission
commit that ends at SND.NXT - 1 or by an ACK of SND.NXT - 1, so the first
segment sent again starts at SND.UNA. One segment at a time is
timed, none after a retransmission, and at the retry limit a timeout closes the
session.

A retransmission range runs from the larger of SND.UNA and the resume point to
the smaller of the data end and SND.UNA + min(cwnd, SND.WND, 4064), or SND.UNA
plus one SMSS in fast retransmit when that is smaller. It goes to gy_rtx on
``session_rtx_cmd``, and a command that finds gy_rtx busy sets a retry flag
that recomputes it from SND.UNA. With nothing outstanding and a zero window in
ESTABLISHED or CLOSE-WAIT, the retransmission timer runs as a persist timer
that requests zero-window probes and backs off.

Close follows RFC 793, with TIME-WAIT and FIN-WAIT-2 held for the configured
times (1 s after reset), and an RST inside the window closes the session.
The venue's FIN sent again in TIME-WAIT fails the window check, so gy_tcprx
acknowledges it and passes it on with the FIN bit set, and stage 2 restarts
the state timer. Any close requests an RST where one is
due, sets SND.UNA to SND.NXT, frees the ring, resets the receive state and
leaves the order-table entries. The CSR reset command closes with an RST. A
frame of the session that meets the close between its grant and its commit
step is killed by gy_txspec (section 4.7). A frame that committed before the
close but whose commit event retires after it still has its sequence space
passed over. A keepalive is sent in ESTABLISHED after the keepalive interval
without a received segment, or after twice the heartbeat interval when the keepalive
interval is zero, and the retry limit of keepalives resets the session.

5.5 Venue layer
---------------

The venue state runs inside ESTABLISHED through IDLE, LOGIN_SENT, SWEEP, LIVE
and LOGOUT_SENT. The login is requested on entry to ESTABLISHED and its commit
moves to LOGIN_SENT. LOGIN_ACCEPT loads the next outbound venue sequence with
the venue's figure, moves to SWEEP and starts the lost-order sweep in
gy_ordtab, whose done pulse moves the session to LIVE. LOGIN_REJECT resets the
session. A venue LOGOUT returns to IDLE and requests a FIN.

The heartbeat timer is armed by every new-data commit and by the login accept,
and it requests a heartbeat in SWEEP or LIVE. The silence timer is armed by the
login commit, by every committed segment with a message end and by a logout,
and it logs out and then sends a FIN. A framing error logs out and then resets
with RST. The CSR close logs out and then sends a FIN, or sends the FIN at once
when not logged in. A logout still unsent when the silence timer expires again
is given up. A zero interval disables its timer.

Automatic reconnect keeps four bits and a wait length in the cold group. The
open command arms the session, and close, reset, LOGIN_REJECT, a venue
LOGOUT and a framing error disarm it. An RST from the venue, the retry
limit and the keepalive limit are losses that close at once. A silence
timeout or a venue FIN while logged in marks the connection lost, and the
loss takes effect at the close that follows. The close of an armed, lost
connection with a nonzero first wait adds 0x0100_0000 to the ISS, sets the
wait length to the first wait or to twice the last one capped at the larger
of the first and the maximum, and arms the state timer with it. The expiry
opens the session as the open command does, or rearms the timer for 1 ms
while the RST of the old connection is still requested. An open command or
a configuration commit that finds a pending RST in CLOSED is retried from
stage 7, so the RST leaves with the old SND.NXT before the open loads the
new ISS. A retried command is marked in the flags, and a held open sets
``open_held`` in the cold group, which every command in stage 2 clears. A
retried open acts only while ``open_held`` is set, so a close or reset
written at any time after the open replaces it. The wait length
returns to zero at the open command and on entry to LIVE. The inbound and
outbound venue sequences are hot fields that no close or open touches, so
the login of the new connection asks for replay from the inbound count
plus one. Open and close commands and a commit with a zero first wait end
a wait in progress. The wait bit is published to gy_csr for SESSION_STATE.

5.6 Timers
----------

The four timers of a session are listed below. A deadline is written with its
arm or disarm in stage 7 and carries a 4-bit epoch kept in the context.

.. table:: Session timers

   ========== =========== ============================== ========================
   Timer      Unit        Armed by                       Expiry
   ========== =========== ============================== ========================
   Retransmit us, 27 bit  Data outstanding, new ACK,     Retransmit, probe, reset
                          persist
   Heartbeat  ms, 18 bit  New-data commit, login accept  Heartbeat request
   Silence    ms, 18 bit  Login, message end, logout     Logout, FIN or RST
   State      ms, 18 bit  Keepalive, TIME-WAIT,          Keepalive, close or
                          FIN-WAIT-2, reconnect wait     reconnect
   ========== =========== ============================== ========================

The sweep reads the deadlines of one session per cycle, so each session is
visited every 64 cycles (8 in the small build). An expired, armed deadline sets
the session's timer flag with its epoch, and stage 2 drops an expiry whose
epoch no longer matches. Deadlines compare by the sign of the difference, so a
deadline must lie within half the wrap of its counter.

The latency of an expiry has three parts: the sweep, which finds it within
SESSIONS + 2 cycles of the tick, the wait of its flag, and about 16 cycles
of pick register and context pipeline. The flag search gives every other
session at most one pick before the flag's own session comes round again,
and a session's own flags go in the fixed order of the flag search, each
taking a round. A pick needs a slow grant, and the slow arbiter serves the
record queue of each port and the flag candidate round robin in the cycles
that no fast queue holds an event. The fast queues take at most 6 of any 9
cycles in the large build and 3 in the small build, so with every source
busy a pick needs 3 slow grants in the large build, which take 9 cycles, and
2 in the small build, which take 3 cycles on average. With SESSIONS picks
in a round, a flag with nothing of its own session ahead waits about
10 x SESSIONS cycles in the large build and 4 x SESSIONS in the small
build, sweep included. A framing-error event held in the candidate register
for the venue records (section 5.2) holds every flag behind it, and that
wait comes on top. Serving timers ahead of the fast queues would not shorten
this, because the fast queues must be served within 9 cycles to hold one
entry each.

6 Retransmit store and order table
==================================

6.1 Rings and merge
-------------------

gy_rtx keeps each session's sent byte stream at ring offset SEQ mod 4096 in one
single-port RAM of 256-bit words, addressed by the session and SEQ[11:5]. The
ring is written only by appends, which follow commits, and it is never cleared,
because a retransmission reads only bytes in [SND.UNA, SND.NXT), all of them
appended since the open. The send limit keeps SND.NXT - SND.UNA at or below
4,064 bytes, so the tail word of an append never shares a RAM word with
SND.UNA.

Each port has a merge unit with one open word in flops. Append beats fill the
open word, and a word is queued for writing when it is full and at the last
beat of an append, so the tail word is written whole with stale lanes above
SND.NXT. A queued word that lacks its low bytes, because its append did not
continue the open word, is read back and merged before it is written. Each
merge unit queues eight words. The RAM takes one access per cycle. The write of
a read-back merge, which follows its read in the next cycle, goes first, then
the merge queue holding more words, ties round robin, and staging reads take
the remaining cycles.

6.2 Staging and discard
-----------------------

A command from gy_session names a session and a range [start, stop). It is
queued four deep at the session's port and served by the port's staging
sequencer one segment at a time. The sequencer waits while its port has words
queued or streams an append, or the session has an append or commit in
progress. A commit that finds the port's append stream busy waits in the
assembler's job queue, out of the sequencer's sight, and the stream runs
without a gap until that queue is empty, so waiting for the stream covers
it. The sequencer then samples SND.UNA, SND.NXT, the send limit and the tag
of the session, clips the range to [max(resume point, SND.UNA), min(stop,
SND.NXT, send limit)), cuts a segment of at most 198 bytes untagged or 194
bytes tagged, reads its ring words, aligns them into a 25-beat staging buffer
of flops and forms the ones-complement payload sum. The segment is offered on
``rtx_txsched_stage``.

A grant holds the buffer while the assembler reads it one beat per cycle. The
frame commits in step 8, before its last beats are read, so the buffer is
held until the commit has arrived and the read address has passed the
segment's last beat. The commit moves the resume point to the segment end,
and the next segment is cut once the buffer is free. A discard frees the
buffer, and the sequencer samples the session again and cuts from the larger
of the segment start and the current SND.UNA. A segment is therefore
discarded again only when SND.UNA, the send limit or the tag changed after
the sequencer sampled them. A cumulative ACK moves the resume point up. An
empty range, a range over 4,064 bytes or a session in a state that sends no
data ends the command. A send limit at or below the resume point gives an
empty range, so a command never waits for the window and never holds the
port's later commands. The session retransmits again at its next new ACK in
RTO recovery or at its next timeout (section 5.4).

6.3 Order table
---------------

gy_ordtab is four-way set associative with ORDERS / 4 sets, 1,024 in the large
build and 128 in the small build, indexed by the XOR fold of the 64-bit client
order ID. An entry has a key (valid, session, client order ID) and data (live
flag, leaves, outbound venue sequence and a link to the original of a replace).
The sets are split into BANKS = PORTS banks by bit 0 of the set index, so the
large build has two banks of 512 sets and the small build one bank. A bank
has its own update pipeline (gy_ordtab_pipe), its own event port and, for
each way, four 1R1W RAMs addressed by the set index less its bank bit: key
copy A for new-ID lookups, key copy B for original-ID lookups, key copy C for
the update pipeline and the data. Every write of a bank goes to all four of
its RAMs. Arm lookups and the pipelines never share a read port, so an arm
takes no table cycle.

The sets of the new ID and of the original are hashed from ``ord_arm`` in the
handshake cycle and registered once per way, and both key copies are read in
cycle 1 for every accepted arm, because the template kind is not known before
cycle 1. Both banks are read at the bank-local set, and in cycle 2 each ID
takes the four ways of its own bank. These are combined with the
reservations, the reservation being taken and a four-entry commit buffer. A present new ID is DUP_ID, a set with no free way is
SET_FULL, and an original not found for the same session is UNKNOWN_ORIG. An
accepted new order or replace reserves the lowest free way, a replace also
records where its original is, and a cancel reserves nothing. A session holds
at most one reservation, in flops. The commit broadcast of a sent order moves
its reservation into the commit buffer and an abort drops it. A buffer entry
stays visible to lookups until one cycle after its table write. An arm read
that meets a pipeline write of the same set in cycle 1 takes the written key
in place of key copy A or B, because the macros leave a read of the word
being written undefined.

Each bank pipeline issues one operation per cycle, in the priority start-up
clear, commit insert, replace retire, lost-order sweep and venue record, with
records of both ports taken round robin. Its stages are listed below.

.. table:: Order-table pipeline

   ====== ====================================================================
   Stage  Work
   ====== ====================================================================
   Issue  Operation chosen, set computed (the ID hash for a record)
   P0     Set registered once per way, key copy C and data read, set
          compared with the writes that will be in P2 and P3 a cycle later
   P1     RAM data with the writes of P2 and P3 forwarded per way, hit,
          overfill and lost tests, new way contents
   P2     Changed ways written to all four RAMs from one address register per
          way and RAM, ord_evt registered
   P3     Write kept for forwarding, commit buffer entry released
   ====== ====================================================================

P0 is there for timing. The record hash and the issue select cannot also
drive the address pins of every tile of a RAM kind in the same cycle, and a
single write-address register cannot load every tile and the forwarding
compare. The per-way address registers carry the keep attribute, because
synthesis would otherwise merge them. A read in
P0 misses the writes of the operations one and two ahead of it, which are in
P2 and P3 when it reaches P1, so the forwarding distance is unchanged.

The clear writes every set from reset, and ``ordtab_init_done`` is raised from
P1 of the last clear, one cycle before its write, so that the start-up figures
below hold. An arm reads later than that write, and a record that meets the
clear is forwarded. Each bank counts through all SETS clear cycles and
writes every one of its sets twice, so that the start-up figure does not
depend on the number of banks.

6.3.1 Banks
'''''''''''

In the large build the records of each port enter gy_ordtab_disp, which
holds one queue of four records per port and bank. The bank of a record is
bit 0 of its ID hash. A record is taken from the application FIFO only when
the queue of its bank has room, and each bank pipeline takes the heads of
its two queues round robin. A queue adds one cycle to the record path. A
record waiting for a busy bank therefore stops the next record of its port
for the other bank only when its own queue is full, and the room count of
the application FIFO stays exact. The small build connects the FIFOs to its
one pipeline directly, as before the split.

The commit buffer is shared. Its head is issued by the bank of its set, one
commit per cycle in buffer order. Every pipeline has the same depth, so
releases return in order.

An ACK of a replace is handled in the bank of the new ID, and the original
can sit in the other bank. The retire entry carries the full set of the
original, and the ACK pushes it into the retire queue of that bank, which
can take one push from each bank in a cycle. Records of both banks stop
issuing while either retire queue holds an entry. The ACKs issued in the
two cycles before the first push shows can still push, three from each
bank, so a queue of eight never overflows (assertion ``a_retire_room``
holds it to six).

A lost-order sweep request starts in every bank, and each bank sweeps its
own 512 sets, so a session's sweep takes half the cycles of one bank. Each
bank reports its own done, and gy_ordtab reports the session done once all
banks have, at most one session per cycle. A new request for the session
clears the banks' reports, because every bank sweeps it again.

The venue records change the table as listed below.

.. table:: Record effects

   =========== ============================================ ===================
   Record      Entry                                        Event
   =========== ============================================ ===================
   ACK         Set live with leaves, the original of a      ACK
               replace retired
   FILL        Leaves updated, freed at zero leaves         FILL or OVERFILL
   REJECT      Freed, unless the reason is 0x80 or above    REJECT
   CANCEL_ACK  Freed                                        CANCEL_ACK
   No match    None                                         UNKNOWN_ID
   =========== ============================================ ===================

An overfill is a fill above the leaves of a live entry. A retire makes a second
pass and frees the linked way, with a REPLACED event, only if it still holds an
older order of the same session. Records wait while a retire is queued, and
up to three retires can be queued because the ACKs issued in the two cycles
before the first one reaches P1 are already on their way. A
lost-order sweep visits every set for one session, one set every three cycles,
and frees with a LOST event each entry of the session whose outbound sequence
is at or above the venue's figure. A new request for the session under way
restarts the sweep.

The record rate of the wire is highest with 1,460-byte segments of the
shortest message at the minimum receive gap of 5 bytes. Such a frame takes
8 + 1,518 + 5 bytes, rounded up to a lane-4 start, which is 1,532 bytes or
191.5 cycles, and carries 1,460 / 12 = 121.7 REJECT records, 0.635 per
cycle. ACK records give 91.3 per frame (0.477 per cycle) and FILL records
41.7 (0.218). A replace order frame is at least 54 + 31 + 4 = 89 bytes, and
with the preamble and the 12-byte average gap it takes 109 bytes or 13.6
cycles, so one port sends at most 0.073 replace orders per cycle. Each
costs the records two cycles, the commit insert and the retire that follows
the venue's ACK, which is 0.147 cycles per cycle per port. Two ports then need
1.27 + 0.29 = 1.56 operations per cycle with REJECT records and
0.95 + 0.29 = 1.25 with ACK records. The application FIFO of a port holds 256
records, and a 1,460-byte segment is accepted only with 122 of them free at
its header, so the previous segment's 122 records, which become readable at
its commit, leave room for the next one when the backlog of older records is
at most 12.

7 Time, configuration and host
==============================

7.1 Time
--------

gy_time takes ``time_in`` every cycle. A receive stamp is the time of the cycle
of the start character, plus 1.28 ns for a lane-4 start and the port's receive
offset, with the nanoseconds wrapped into seconds. It is ready one cycle after
the start pulse of gy_mac. A transmit stamp is formed the same way from the
cycle in which the start character is on ``xgmii_tx``. Each offset is held in
registers together with its lane-4 sum and its value less one second, so a
stamp is one add per candidate and a select on the sign. The microsecond tick
comes from an accumulator that gains ``TIME_TICK_STEP`` per cycle and wraps at
3,125. At the reset step of 8 the ticks are 390 or 391 cycles apart and exactly
1 MHz on average. The step is a 12-bit register in gy_csr that refuses 0 and
values above 3,125, so the sum needs 13 bits and at most one tick falls in a
cycle. The millisecond tick counts 1,000 microsecond ticks, and the 48-bit
cycle counter feeds the throttle.

No consumer of the ticks relies on a minimum spacing. The session counts
``now_us`` and ``now_ms`` by one per tick, the timer sweep compares deadlines
by the sign of the difference, gy_tcprx_ack counts 20 ticks per delayed-ACK
epoch, and gy_time counts 1,000 microsecond ticks per millisecond. Each of
these handles a tick in every cycle. A timer is acted on before the next
tick while the tick spacing is above the timer latency of the Gauley-TOE
Interface Specification, section 5.3, and up to that latency after its
deadline otherwise.

7.2 Registers and shadow set
----------------------------

gy_csr takes the AXI4-Lite write address and data in either order and answers
once both are held. The registers are specified in the Gauley-TOE Interface
Specification, section 6. Per-session configuration is written into one shadow
set. A write to ``SHADOW_COMMIT`` sends the whole set in one pulse on
``csr_session_cfg`` and sets the pending bit, which holds AWREADY low for the
shadow range until gy_session reports the commit done. The throttle takes N and
W in the cycle of the pulse. gy_session applies the rest as a configuration
event in its pipeline. Port and ISS change only in CLOSED, and a commit to a
CLOSED session with a frame request still pending is retried. The timer and
reconnect registers travel beside the commit on ``csr_session_tmr`` to
gy_session only. gy_csr keeps the last header template word 10 of every
session in flops and sends its MSS and window scale with the commit, and
gy_tcprx takes them from a commit to a CLOSED session. The SYN carries the
same word, so the template is the only source of both. The login user comes
from template words 8 and 9, and the shadow set holds no copy. Template and
CAM writes are forwarded as single pulses, and a header template write reaches
the template RAMs of every port.

7.3 Counters
------------

The four counters of a session are one 128-bit word in a 1R1W RAM. Each port
queues transmit outcomes, receive drops and checksum errors four deep. One
event per cycle, or a register read in a free cycle, passes a three-stage read,
increment and write pipeline that forwards its own writes. Port counters are
flops.

7.4 Host queues
---------------

Each port writes every received frame raw into a 2 KiB store with a 16-entry
descriptor queue, three cycles late so that the verdict is known at the ``eof``
beat, and rolls it back unless it has a host class and a good FCS. A frame that
does not fit is dropped whole and counted. The output takes whole frames from
the ports in turn, moves a lane-4 frame to lane 0 and leaves out the FCS.
Store words are released as their reads are issued, so a full-size frame can
be written while the one before it is still being read. The host transmit
queue holds four frames of up to 256 bytes per port and requests the port
only when a whole frame is stored.

8 Reset
=======

``rst_n`` resets every control flop asynchronously through gy_rst_sync, which
releases on the second rising edge of ``clk`` after ``rst_n`` rises. Datapath
registers are loaded with valid data and are not reset, and RAM contents are
not reset. After release the units that need clean RAM contents run the sweeps
below, and ``top_ready`` rises one cycle after all of them are done.

.. table:: Start-up sweeps

   =========== ============================================== ================
   Unit        Sweep                                          Cycles
   =========== ============================================== ================
   gy_frame    State and field RAMs of every session to idle  SESSIONS
   gy_session  Context RAM to defaults, deadline RAMs         SESSIONS
               disarmed
   gy_ordtab   Every way of every set invalid, through the    SETS + 2
               pipeline
   gy_csr      Session counter RAM to zero                    SESSIONS + 1
   gy_tcprx    None, RCV.NXT and ACK state are flops          1
   gy_rtx      None, see section 6.1                          1
   =========== ============================================== ================

The order-table sweep is the longest, so ``top_ready`` is first high in cycle
SETS + 3, counting from 0 in the first cycle after the synchronized reset
releases. That is cycle 1,027 in the large build and cycle 131 in the small
build. The ports behave as listed below until then and from that cycle on.

.. table:: Ports around start-up

   ============== ============================== =============================
   Port           Before top_ready               First acceptance
   ============== ============================== =============================
   ord_arm        ord_arm_ready low              First cycle of top_ready
   AXI4-Lite      AWREADY, WREADY and ARREADY    First cycle of top_ready
                  low
   host_tx        TREADY low                     First cycle of top_ready
   xgmii_rx       Frames discarded whole, no     A start character in a cycle
                  timestamps                     of top_ready
   xgmii_tx       Idles, no grants               Grant in the second cycle of
                                                 top_ready
   ============== ============================== =============================

A session reset through ``SESSION_CMD`` acts on that session alone, as section
5.4 describes.

9 Memories
==========

Every array sits behind ``gy_ram_1r1w`` or ``gy_ram_1p``, except the session
CAM, whose entries are compared in every cycle and are therefore flops in both
builds. An array of up to 4,096 bits is built from flops. A larger one is tiled from the ASAP7
fakeregfile (1R1W) or fakeram (single-port) macros, choosing the tiling with
the least outline including the placement halo, with at most 128 tiles and at
least half of their bits used. Macros are written in whole words. A FIFO over
4,096 bits uses a 1R1W RAM with a two-word output buffer. The arrays of both
builds are listed below with their depth and mapping, where RF is a fakeregfile
tile and SP a fakeram7 macro. The count gives the instances in a build, and
port means one per port.

.. table:: RAM instances

   ========== ================== ===== ==== ===================== ===================== ======
   Unit       Array              Type  Bits Large build           Small build           Count
   ========== ================== ===== ==== ===================== ===================== ======
   gy_frame   Deframer state     1R1W  71   64, 2 x RF 64x64      8, flops              port
   gy_frame   Field buffer       1R1W  192  64, 3 x RF 64x64      8, flops              port
   gy_frame   Application FIFO   1R1W  241  256, 8 x RF 128x64    256, 8 x RF 128x64    port
   gy_frame   Session FIFO       flops 49   8, flops              8, flops              port
   gy_session Context            1R1W  512  64, 8 x RF 64x64      8, flops              1
   gy_session Context extension  1R1W  61   64, 1 x RF 64x64      8, flops              1
   gy_session RTO deadlines      1R1W  32   64, flops             8, flops              1
   gy_session ms deadlines       1R1W  23   64, flops             8, flops              3
   gy_txsched Throttle ring      1R1W  48   1024, 8 x RF 128x64   128, 1 x RF 128x64    1
   gy_txspec  Header template    1R1W  32   512, 4 x RF 128x64    64, flops             2/port
   gy_txspec  Message template   1R1W  32   512, 4 x RF 128x64    512, 4 x RF 128x64    2/port
   gy_txspec  Append buffer      1R1W  64   64, flops             64, flops             port
   gy_rtx     Ring               1P    256  8192, 32 x SP 256x256 1024, 4 x SP 256x256  1
   gy_rtx     Staging buffer     flops 64   25, flops             25, flops             port
   gy_ordtab  Key copies A, B, C 1R1W  71   512, 8 x RF 128x64    128, 2 x RF 128x64    12/bank
   gy_ordtab  Entry data         1R1W  78   512, 8 x RF 128x64    128, 2 x RF 128x64    4/bank
   gy_csr     Session counters   1R1W  128  64, 2 x RF 64x64      8, flops              1
   gy_csr     Host receive store 1R1W  64   256, 2 x RF 128x64    256, 2 x RF 128x64    port
   gy_csr     Host transmit      1R1W  64   128, 1 x RF 128x64    128, 1 x RF 128x64    port
   gy_tcprx   Out-of-order store 1R1W  256  512, 16 x RF 128x64   128, 4 x RF 128x64    1
   gy_rxcam   CAM entries        flops 98   64, flops             8, flops              1
   ========== ================== ===== ==== ===================== ===================== ======

The large build uses 347 fakeregfile tiles and 32 fakeram macros, 256 of the
tiles in the order table. The context word of 573 bits is split at bit 512,
so that the small build keeps it in flops. The small build uses 52 fakeregfile tiles and 4
fakeram macros. RCV.NXT, the throttle state, the reservations, the template
word 10 copies in gy_csr and the small queues are flops.

10 Protocol models
==================

Two Murphi models, described in the Gauley-TOE Protocol Models document, check
the rules that the RTL of the send side and of the session pipeline relies on.
Each is run at the smallest size at which requests collide, and each has switch
variants that must reproduce a known counterexample on every run. ``make
model`` runs them outside CI.

The sequence model holds one session with orders of one or two bytes, a 4-byte
ring of 2-byte words, sequence numbers modulo 16 starting at 13 so that every
run wraps, and a lossy, reordering and duplicating channel in each direction.
It checks that the ring holds every unacknowledged byte, that no segment leaves
outside [SND.UNA, SND.UNA + min(cwnd, SND.WND)), that the venue gets committed
bytes only and in order, and that the stream is delivered. Fast retransmit,
congestion avoidance, the RTT estimate, the throttle, the order table and the
close are left out. The pipeline model holds two sessions, four sources and a
three-stage read-modify-write pipeline over a 1R1W RAM, and checks that no
update is lost or doubled. It does not model the eight-stage pipeline of
gy_session.

The runs, their results and the rule each counterexample led to are listed
below.

.. table:: Model runs

   ========================= ========= ============ ============================
   Run                       States    Result       Rule
   ========================= ========= ============ ============================
   tcp_seq                   4,619,878 Pass
   tcp_seq_ring_full         2,511     Ring fault   Ring term of the send limit
                                                    4,064 bytes (6.1)
   tcp_seq_grant_range       90,063    Window fault Window checked at the grant
                                                    of a retransmission (4.1)
   tcp_seq_probe_outstanding 9,448     Deadlock     Probe also with nothing
                                                    outstanding (5.4)
   session_pipe              104,976   Pass
   session_pipe_back_to_back 6,753     Lost update  Forward the write of the
                                                    previous cycle (5.3)
   ========================= ========= ============ ============================

The largest run takes about 135 s. The window of the second rule is applied
when gy_session computes a retransmission range (section 5.4). The scheduler
checks only the range of a staged segment at its grant (section 4.1).
