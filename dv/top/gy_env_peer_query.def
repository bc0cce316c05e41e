// =============================================================================
// gy_env_peer_query.def : Venue peer queries of gy_env_peer_query
// =============================================================================
// Included inside an enum by gy_env.c and tb_dpi.svh, so it holds enumerators
// only.

PEER_STATE              = 0,
PEER_LOGINS             = 1,
PEER_ORDERS             = 2,
PEER_HEARTBEATS_RX      = 3,
PEER_UNACKED            = 4,
PEER_UNSENT             = 5,
PEER_RST_RX             = 6,
PEER_SND_UNA            = 7,
PEER_RCV_NXT            = 8,
PEER_ENGINE_ISS         = 9,
PEER_SYNS               = 10,
PEER_LOGIN_NEXT_IN      = 11,
PEER_LOGOUTS_RX         = 12,
PEER_FIN_RCVD           = 13,
PEER_RETRANSMITS        = 14,
PEER_QUEUED             = 15,
PEER_CONNECTIONS        = 16,
PEER_OUT_LEN            = 17,
PEER_HB_GAP_MIN         = 18,
PEER_HB_GAP_MAX         = 19,
PEER_ENG_WINDOW         = 40,
PEER_ENG_ACKS           = 41,
PEER_DUP_ACKS           = 42,
PEER_TX_DROPPED         = 60,
PEER_DUPACKS_SENT       = 61,
PEER_TX_DUPLICATED      = 62,
PEER_TX_REORDERED       = 63,
PEER_SYN_AT             = 80,
PEER_LAST_SYN_SEQ       = 81,
PEER_REFUSALS           = 82,
PEER_CLOSED_AT          = 83,
PEER_CLOSES             = 84,
PEER_KEEPALIVES_RX      = 85,
PEER_KA_GAP_MIN         = 86,
PEER_KA_GAP_MAX         = 87,
PEER_KA_LAST            = 88,
PEER_FIN_RX_AT          = 89,
PEER_FIN_ACK_AT         = 90,
PEER_RTX_SEGS           = 91,
PEER_RTX_LEN_FIRST      = 92,
PEER_RTX_LEN_MAX        = 93,
PEER_TCP_STATE          = 94,
PEER_SEG_START_AT       = 43,
PEER_ENG_ACK_FIELD      = 44, // Ack field of the engine's last segment other than a SYN or RST
PEER_RX_LOST            = 64,
PEER_RX_DUPLICATED      = 65,
PEER_RX_REORDERED       = 66,
PEER_ADV_CHECKED        = 95,
PEER_ADV_SHRINKS        = 96,
PEER_REPLAY_FROM        = 140, // R of the last LOGIN_ACCEPT
PEER_VENUE_SEQUENCED    = 141, // sequenced messages the venue has sent since its first configuration
PEER_ANSWERS            = 160, // answers sent at a fixed distance (PEER_ANSWER_NEXT)
PEER_ANSWER_FROM        = 161, // end cycle of the engine frame that the last such answer follows
PEER_ANSWER_AT          = 162, // first cycle that answer may start in
PEER_ANSWER_SEQ         = 163, // SEQ of that answer
PEER_ANSWER_LEN         = 164, // payload bytes of that answer
PEER_ANSWER_START       = 165, // cycle of that answer's start character on xgmii_rx, -1 before it
PEER_ANSWER_TERM        = 166, // cycle of that answer's terminate character on xgmii_rx, -1 before it
