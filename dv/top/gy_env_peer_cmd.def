// =============================================================================
// gy_env_peer_cmd.def : Venue peer commands of gy_env_peer
// =============================================================================
// Included inside an enum by gy_env.c and tb_dpi.svh, so it holds enumerators
// only. Arguments a, b and c follow each name.

PEER_SEND_HEARTBEAT     = 0,   // none
PEER_SEND_ACK           = 1,   // a client order ID, b leaves
PEER_SEND_FILL          = 2,   // a client order ID, b quantity, c price
PEER_SEND_BULLETIN      = 3,   // a fill byte
PEER_SEND_REJECT        = 4,   // a client order ID, b reason
PEER_SEND_CANCEL_ACK    = 5,   // a client order ID, b leaves, c cancelled
PEER_SET_SEGMENTATION   = 6,   // a automatic, b least length, c greatest length
PEER_SET_IMPAIR         = 7,   // a loss, b duplicate, c reorder, per mille
PEER_SET_RTO            = 8,   // a venue RTO in cycles
PEER_SET_AUTO_REPLY     = 9,   // a on
PEER_SET_WINDOW         = 10,  // a advertised window in bytes
PEER_SET_ACCEPT_FIGURE  = 11,  // a expected sequence sent in the login accept
PEER_SEND_LOGOUT        = 12,  // none
PEER_SEND_RST           = 13,  // none
PEER_SET_DELAY          = 14,  // a reply delay in cycles
PEER_SET_SEG_SCRIPT     = 15,  // a length of every later segment, 0 ends it
PEER_SET_RX_GAP         = 16,  // a least gap, b greatest gap, c lane-4 starts per mille (s is the port)
PEER_SEND_FILL_LEAVES   = 17,  // a client order ID, b quantity, c leaves
PEER_SEND_FOREIGN_FRAME = 18,  // a length of an ARP frame on port s
PEER_SET_DEAF           = 19,  // a on, the peer ignores the engine's frames
PEER_SET_FAST_RTX       = 40,  // a on, the venue's fast retransmit after three duplicate ACKs
PEER_SET_REORDER_DEPTH  = 41,  // a frames the reorder impairment may hold at once
PEER_CORRUPT_NEXT       = 42,  // the next data segment carries wrong payload under its old checksum
PEER_SET_TX_IMPAIR      = 60,  // a loss, b duplicate, c reorder, per mille, of the engine's data and pure ACKs
PEER_DROP_TX_DATA       = 61,  // a data segments of session s lost after b passed
PEER_DROP_TX_ACKS       = 62,  // a pure ACKs of session s lost
PEER_SET_REFUSE_SYN     = 80,  // a 1 the venue answers every SYN with RST and ACK, 2 leaves it unanswered
PEER_SET_IGNORE_KA      = 81,  // a on, keepalives get no ACK
PEER_SET_HOLD_FIN       = 82,  // a on, the venue's FIN waits in CLOSE-WAIT for PEER_SEND_FIN
PEER_SET_LOGOUT_REPLY   = 83,  // a on, the venue answers a logout with its own
PEER_SEND_FIN           = 84,  // none, active close or the held FIN
PEER_RESEND_FIN         = 85,  // none, the last FIN again
PEER_SET_WSCALE         = 86,  // a window scale offered in the next SYN-ACK
PEER_SEND_RST_AT        = 87,  // a SEQ less SND.NXT, b bit 0 ACK flag and bit 1 venue closes, c Ack less RCV.NXT
PEER_DROP_TX_NEW        = 63,  // a on, new data of session s lost while retransmissions pass
PEER_SET_FIN_WITH_ACK   = 88,  // a on, the venue's FIN also acknowledges the engine's, with no ACK before it
PEER_SEND_SYNACK_AT     = 89,  // a Ack less RCV.NXT of a SYN-ACK that answers no SYN
PEER_SET_TICK_STEP      = 120, // a TIME_TICK_STEP written, the model's cycle and microsecond conversions follow it
PEER_SET_REPLAY_OFFSET  = 140, // a R - N of every later LOGIN_ACCEPT, the venue replays from R
PEER_SET_SEG_CYCLE      = 141, // a, b and c the lengths of later segments in turn
PEER_SET_REPLAY_HB      = 142, // a replayed messages after which the venue sends a heartbeat, 0 for none
PEER_PUSH_FLAGS         = 160, // a length of new bytes, b TCP flags, c Ack less RCV.NXT
PEER_SET_HOLD_ACKS      = 161, // a on, the venue takes the engine's data and sends no ACK of its own
PEER_SEND_PURE_ACK      = 162, // none, one pure ACK of RCV.NXT with the window now set
PEER_ANSWER_NEXT        = 163, // a cycles from the end of the engine's next data or SYN frame to the answer, b its Ack less RCV.NXT
