// =============================================================================
// gy_env_model_query.def : Reference model queries of gy_env_model_query
// =============================================================================
// Included inside an enum by gy_env.c and tb_dpi.svh, so it holds enumerators
// only. Queries from 20 on count frames per port and ignore the session.

MODEL_COMMITTED         = 0,
MODEL_VENUE_LEN         = 1,
MODEL_IN_VSEQ           = 2,
MODEL_OUT_VSEQ          = 3,
MODEL_SND_UNA           = 4,
MODEL_SND_NXT           = 5,
MODEL_SEND_LIMIT        = 6,
MODEL_EVT_PENDING       = 7,
MODEL_FRAME_ERR         = 8,
MODEL_UNDECIDED         = 9,
MODEL_RX_GOOD_SENT_0    = 20,
MODEL_RX_GOOD_SENT_1    = 21,
MODEL_RX_FCS_SENT_0     = 22,
MODEL_RX_FCS_SENT_1     = 23,
MODEL_RX_ERR_SENT_0     = 24,
MODEL_RX_ERR_SENT_1     = 25,
MODEL_TX_GOOD_0         = 26,
MODEL_TX_GOOD_1         = 27,
MODEL_TX_KILLED_0       = 28,
MODEL_TX_KILLED_1       = 29,
MODEL_DRAINED_BYTES     = 30,
MODEL_CSUM_ERR          = 40,
MODEL_RX_DROPS          = 41,
MODEL_RX_HELD           = 42,
MODEL_RX_RUNS           = 43,
MODEL_RX_WINDOW         = 44,
MODEL_RX_BLOCKS         = 45,
MODEL_RX_STORED         = 46,
MODEL_DRAINED_RUNS      = 47,
MODEL_RX_DRAIN_DUE      = 48,
MODEL_SEG_TERM_AT       = 49,   // terminate cycle of the session's last received frame
MODEL_TX_CWND           = 60,
MODEL_TX_SSTHRESH       = 61,
MODEL_TX_SRTT_US        = 62,
MODEL_TX_RTTVAR_US      = 63,
MODEL_TX_RTO_US         = 64,
MODEL_TX_TIMEOUTS       = 65,
MODEL_TX_FAST_RTX       = 66,
MODEL_TX_SAMPLES        = 67,
MODEL_TX_LAST_TIMEOUT   = 68,
MODEL_TX_TIMEOUT_WANT   = 69,
MODEL_TX_RETRANSMITS    = 70,
MODEL_TX_NEW_SEGS       = 71,
MODEL_TX_IN_FLIGHT      = 72,
MODEL_TX_SMSS           = 73,
MODEL_TX_MAX_IN_FLIGHT  = 74,
MODEL_TX_TIMER_DUE      = 75,
MODEL_TX_FR_END         = 76,
MODEL_RECON_ISS         = 80,
MODEL_SEQ_LOG_COUNT     = 81,
MODEL_RECON_ARMED       = 82,
MODEL_LOST_PENDING      = 83,
MODEL_RST_ACCEPTED      = 84,
MODEL_RST_IGNORED       = 85,
MODEL_RCV_NXT           = 86,
MODEL_EVT_REORDERED     = 100,  // events matched ahead of an older event
MODEL_CUTS_SEEN         = 140,  // committed segments whose first transfer carried cut
MODEL_DUPS_DROPPED      = 141,  // replayed duplicates dropped in committed segments
MODEL_CUT_DUE           = 142,  // the next delivered segment must carry cut
MODEL_STRATEGY_PARTIALS = 143,  // open messages the strategy dropped at cut
MODEL_STRATEGY_SEQUENCED = 144, // sequenced messages the strategy received
MODEL_STRATEGY_CUT_MARKS = 145, // first transfers with cut, of killed segments too
MODEL_DRAIN_PLACED_BY_KEPT = 146, // drained segments among duplicates placed by a kept byte
