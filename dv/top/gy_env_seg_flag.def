// =============================================================================
// gy_env_seg_flag.def : Fault flags of gy_env_peer_segment
// =============================================================================
// Included inside an enum by gy_env.c and tb_dpi.svh, so it holds enumerators
// only. Flags are ORed.

SEG_GOOD                = 0,
SEG_BAD_FCS             = 1,
SEG_BAD_TCP_CSUM        = 2,
SEG_ERROR_CHAR          = 4,
