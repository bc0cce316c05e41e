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
waits. At grant the segment must lie in [SND.UNA, SND.NXT). If it does,
``txsched_rtx_grant`` pulses with the grant, and the staging buffer stays
unchanged until the frame's commit. If it does not, ``txsched_rtx_discard``
pulses, the buffer is freed and ``gy_rtx`` restages from the current
SND.UNA if data is still outstanding.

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
