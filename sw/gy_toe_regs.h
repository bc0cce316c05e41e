/* =============================================================================
 * gy_toe_regs.h : Gauley-TOE AXI4-Lite register map
 * ============================================================================= */

#ifndef GY_TOE_REGS_H
#define GY_TOE_REGS_H

/* ---- Global registers -------------------------------------------------------- */

#define GY_REG_ID                       0x0000u
#define GY_REG_VERSION                  0x0004u
#define GY_REG_BUILD                    0x0008u
#define GY_REG_STATUS                   0x000Cu
#define GY_REG_IRQ_STATUS               0x0010u
#define GY_REG_IRQ_ENABLE               0x0014u
#define GY_REG_SESSION_EVENT_LO         0x0018u
#define GY_REG_SESSION_EVENT_HI         0x001Cu
#define GY_REG_TIME_RX_NS(port)         (0x0020u + 0x10u * (port))
#define GY_REG_TIME_RX_FRAC(port)       (0x0024u + 0x10u * (port))
#define GY_REG_TIME_TX_NS(port)         (0x0028u + 0x10u * (port))
#define GY_REG_TIME_TX_FRAC(port)       (0x002Cu + 0x10u * (port))
#define GY_REG_TIME_TICK_STEP           0x00F0u

#define GY_REG_ID_VALUE                 0x4759544Fu
#define GY_REG_VERSION_VALUE            0x00010000u

#define GY_REG_BUILD_PORTS_SHIFT        0u
#define GY_REG_BUILD_PORTS_MASK         0x0000000Fu
#define GY_REG_BUILD_SESSIONS_SHIFT     8u
#define GY_REG_BUILD_SESSIONS_MASK      0x00007F00u
#define GY_REG_BUILD_ORDERS_SHIFT       16u
#define GY_REG_BUILD_ORDERS_MASK        0xFFFF0000u

#define GY_REG_STATUS_READY             0x00000001u

#define GY_REG_IRQ_SESSION_EVENT        0x00000001u
#define GY_REG_IRQ_HOST_RX              0x00000002u
#define GY_REG_IRQ_HOST_RX_DROP         0x00000004u

#define GY_REG_TIME_NS_MASK             0x3FFFFFFFu
#define GY_REG_TIME_FRAC_MASK           0x0000FFFFu

/* ---- Session configuration ----------------------------------------------------- */

#define GY_REG_SHADOW_PORT              0x0040u
#define GY_REG_SHADOW_ISS               0x0044u
#define GY_REG_SHADOW_TIMERS            0x0054u
#define GY_REG_SHADOW_THROTTLE_N        0x0058u
#define GY_REG_SHADOW_THROTTLE_W        0x005Cu
#define GY_REG_SHADOW_RTO               0x0060u
#define GY_REG_SHADOW_COMMIT            0x0064u
#define GY_REG_SHADOW_KEEPALIVE         0x0090u
#define GY_REG_SHADOW_CLOSE             0x0094u
#define GY_REG_SHADOW_RECONNECT         0x0098u
#define GY_REG_SESSION_CMD              0x0068u

#define GY_REG_SHADOW_PORT_MASK         0x00000001u
#define GY_REG_SHADOW_TIMERS_HB_SHIFT   0u
#define GY_REG_SHADOW_TIMERS_HB_MASK    0x0000FFFFu
#define GY_REG_SHADOW_TIMERS_SIL_SHIFT  16u
#define GY_REG_SHADOW_TIMERS_SIL_MASK   0xFFFF0000u
#define GY_REG_SHADOW_THROTTLE_N_MASK   0x0000001Fu
#define GY_REG_SHADOW_THROTTLE_N_MAX    16u
#define GY_REG_SHADOW_RTO_MIN_SHIFT     0u
#define GY_REG_SHADOW_RTO_MIN_MASK      0x0000FFFFu
#define GY_REG_SHADOW_RTO_RETRY_SHIFT   16u
#define GY_REG_SHADOW_RTO_RETRY_MASK    0x000F0000u

#define GY_REG_SHADOW_COMMIT_SESSION_MASK 0x0000003Fu
#define GY_REG_SHADOW_COMMIT_GO         0x80000000u
#define GY_REG_SHADOW_COMMIT_PENDING    0x80000000u

#define GY_REG_SHADOW_KEEPALIVE_MASK    0x0000FFFFu
#define GY_REG_SHADOW_CLOSE_FW2_SHIFT   0u
#define GY_REG_SHADOW_CLOSE_FW2_MASK    0x0000FFFFu
#define GY_REG_SHADOW_CLOSE_TW_SHIFT    16u
#define GY_REG_SHADOW_CLOSE_TW_MASK     0xFFFF0000u
#define GY_REG_SHADOW_CLOSE_RESET       0x03E803E8u
#define GY_REG_SHADOW_RECONNECT_FIRST_SHIFT 0u
#define GY_REG_SHADOW_RECONNECT_FIRST_MASK  0x0000FFFFu
#define GY_REG_SHADOW_RECONNECT_MAX_SHIFT   16u
#define GY_REG_SHADOW_RECONNECT_MAX_MASK    0xFFFF0000u
#define GY_RECONNECT_ISS_STEP           0x01000000u

#define GY_REG_SESSION_CMD_SESSION_MASK 0x0000003Fu
#define GY_REG_SESSION_CMD_CMD_SHIFT    8u
#define GY_REG_SESSION_CMD_CMD_MASK     0x00000300u
#define GY_REG_SESSION_CMD_OPEN         1u
#define GY_REG_SESSION_CMD_CLOSE        2u
#define GY_REG_SESSION_CMD_RESET        3u

/* ---- Templates and CAM ------------------------------------------------------------ */

#define GY_REG_TPL_ADDR                 0x0070u
#define GY_REG_TPL_DATA                 0x0074u
#define GY_REG_MTPL_ADDR                0x0078u
#define GY_REG_MTPL_DATA                0x007Cu
#define GY_REG_CAM_REMOTE_IP            0x0080u
#define GY_REG_CAM_LOCAL_IP             0x0084u
#define GY_REG_CAM_PORTS                0x0088u
#define GY_REG_CAM_CTRL                 0x008Cu

#define GY_REG_TPL_ADDR_SESSION_SHIFT   0u
#define GY_REG_TPL_ADDR_SESSION_MASK    0x0000003Fu
#define GY_REG_TPL_ADDR_WORD_SHIFT      8u
#define GY_REG_TPL_ADDR_WORD_MASK       0x00000F00u

#define GY_REG_MTPL_ADDR_TPL_SHIFT      0u
#define GY_REG_MTPL_ADDR_TPL_MASK       0x0000000Fu
#define GY_REG_MTPL_ADDR_WORD_SHIFT     8u
#define GY_REG_MTPL_ADDR_WORD_MASK      0x00003F00u

#define GY_REG_CAM_PORTS_LOCAL_SHIFT    0u
#define GY_REG_CAM_PORTS_LOCAL_MASK     0x0000FFFFu
#define GY_REG_CAM_PORTS_REMOTE_SHIFT   16u
#define GY_REG_CAM_PORTS_REMOTE_MASK    0xFFFF0000u

#define GY_REG_CAM_CTRL_SESSION_SHIFT   0u
#define GY_REG_CAM_CTRL_SESSION_MASK    0x0000003Fu
#define GY_REG_CAM_CTRL_PORT_SHIFT      8u
#define GY_REG_CAM_CTRL_PORT_MASK       0x00000100u
#define GY_REG_CAM_CTRL_ENABLE          0x00010000u

/* Header template words (TPL_ADDR word field) */
#define GY_TPL_WORD_DST_MAC_HI          0u
#define GY_TPL_WORD_DST_SRC_MAC         1u
#define GY_TPL_WORD_SRC_MAC_LO          2u
#define GY_TPL_WORD_VLAN                3u
#define GY_TPL_WORD_LOCAL_IP            4u
#define GY_TPL_WORD_REMOTE_IP           5u
#define GY_TPL_WORD_TCP_PORTS           6u
#define GY_TPL_WORD_TTL_TOS             7u
#define GY_TPL_WORD_USER_HI             8u
#define GY_TPL_WORD_USER_LO             9u
#define GY_TPL_WORD_MSS_WSCALE          10u

/* Word 10 is the only source of the MSS and receive window scale, and words
 * 8 and 9 of the login user. Write word 10 before the configuration commit
 * that precedes an open. */
#define GY_TPL_MSS_SHIFT                0u
#define GY_TPL_MSS_MASK                 0x0000FFFFu
#define GY_TPL_WSCALE_SHIFT             16u
#define GY_TPL_WSCALE_MASK              0x000F0000u

/* ---- Session status and counters -------------------------------------------------- */

#define GY_REG_SESSION_SELECT           0x0100u
#define GY_REG_SESSION_STATE            0x0104u
#define GY_REG_SESSION_SND_UNA          0x0108u
#define GY_REG_SESSION_SND_NXT          0x010Cu
#define GY_REG_SESSION_OUT_VSEQ         0x0110u
#define GY_REG_SESSION_IN_VSEQ          0x0114u
#define GY_REG_CNT_RETRANSMIT           0x0118u
#define GY_REG_CNT_ABORT                0x011Cu
#define GY_REG_CNT_DROP                 0x0120u
#define GY_REG_CNT_CSUM_ERR             0x0124u

#define GY_REG_SESSION_SELECT_MASK      0x0000003Fu
#define GY_REG_SESSION_STATE_TCP_SHIFT  0u
#define GY_REG_SESSION_STATE_TCP_MASK   0x0000000Fu
#define GY_REG_SESSION_STATE_VEN_SHIFT  4u
#define GY_REG_SESSION_STATE_VEN_MASK   0x00000070u
#define GY_REG_SESSION_STATE_ARMS_OK    0x00000100u
#define GY_REG_SESSION_STATE_RC_WAIT   0x00000200u

#define GY_TCP_STATE_CLOSED             0u
#define GY_TCP_STATE_SYN_SENT           1u
#define GY_TCP_STATE_ESTABLISHED        2u
#define GY_TCP_STATE_FIN_WAIT_1         3u
#define GY_TCP_STATE_FIN_WAIT_2         4u
#define GY_TCP_STATE_CLOSING            5u
#define GY_TCP_STATE_TIME_WAIT          6u
#define GY_TCP_STATE_CLOSE_WAIT         7u
#define GY_TCP_STATE_LAST_ACK           8u

#define GY_VEN_STATE_IDLE               0u
#define GY_VEN_STATE_LOGIN_SENT         1u
#define GY_VEN_STATE_SWEEP              2u
#define GY_VEN_STATE_LIVE               3u
#define GY_VEN_STATE_LOGOUT_SENT        4u

/* ---- Port counters ---------------------------------------------------------------- */

#define GY_REG_PORT_BASE(port)          (0x0200u + 0x40u * (port))
#define GY_REG_RX_GOOD(port)            (GY_REG_PORT_BASE(port) + 0x00u)
#define GY_REG_RX_RUNT(port)            (GY_REG_PORT_BASE(port) + 0x04u)
#define GY_REG_RX_OVERSIZE(port)        (GY_REG_PORT_BASE(port) + 0x08u)
#define GY_REG_RX_FCS(port)             (GY_REG_PORT_BASE(port) + 0x0Cu)
#define GY_REG_RX_ERROR(port)           (GY_REG_PORT_BASE(port) + 0x10u)
#define GY_REG_RX_HOST(port)            (GY_REG_PORT_BASE(port) + 0x14u)
#define GY_REG_RX_HOST_DROP(port)       (GY_REG_PORT_BASE(port) + 0x18u)
#define GY_REG_TX_FRAMES(port)          (GY_REG_PORT_BASE(port) + 0x1Cu)
#define GY_REG_TX_KILLED(port)          (GY_REG_PORT_BASE(port) + 0x20u)
#define GY_REG_TX_HOST_DROP(port)       (GY_REG_PORT_BASE(port) + 0x24u)

#endif /* GY_TOE_REGS_H */
