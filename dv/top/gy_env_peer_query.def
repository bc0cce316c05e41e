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
