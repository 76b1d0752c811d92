/* Ledger-MLI register map */

#ifndef LDG_REGS_H
#define LDG_REGS_H

/* User-domain registers */
#define LDG_ID                        0x000u
#define LDG_BUILD                     0x004u
#define LDG_LINK_CFG                  0x008u
#define LDG_COMMIT                    0x00Cu
#define LDG_COMMIT_STATUS             0x010u
#define LDG_IRQ_STATUS                0x014u
#define LDG_IRQ_ENABLE                0x018u
#define LDG_ERROR_CFG                 0x01Cu
#define LDG_QUIET_CFG                 0x020u
#define LDG_ACK_CFG                   0x024u
#define LDG_NACK_CFG                  0x028u
#define LDG_FCT_CFG                   0x02Cu
#define LDG_SLOT_CFG                  0x030u
#define LDG_BCAST_CFG                 0x034u

/* Per-lane and per-VC shadow registers */
#define LDG_LANE_CFG_BASE             0x040u
#define LDG_LANE_CFG_STRIDE           0x4u
#define LDG_LANE_CFG(l)               (LDG_LANE_CFG_BASE + LDG_LANE_CFG_STRIDE * (l))
#define LDG_VC_CFG_BASE               0x080u
#define LDG_VC_CFG_STRIDE             0x10u
#define LDG_VC_CFG(v)                 (LDG_VC_CFG_BASE + LDG_VC_CFG_STRIDE * (v))
#define LDG_VC_THRESHOLD_BASE         0x084u
#define LDG_VC_THRESHOLD_STRIDE       0x10u
#define LDG_VC_THRESHOLD(v)           (LDG_VC_THRESHOLD_BASE + LDG_VC_THRESHOLD_STRIDE * (v))
#define LDG_VC_SLOTS_LO_BASE          0x088u
#define LDG_VC_SLOTS_LO_STRIDE        0x10u
#define LDG_VC_SLOTS_LO(v)            (LDG_VC_SLOTS_LO_BASE + LDG_VC_SLOTS_LO_STRIDE * (v))
#define LDG_VC_SLOTS_HI_BASE          0x08Cu
#define LDG_VC_SLOTS_HI_STRIDE        0x10u
#define LDG_VC_SLOTS_HI(v)            (LDG_VC_SLOTS_HI_BASE + LDG_VC_SLOTS_HI_STRIDE * (v))

/* Link-domain registers (a few wait states each) */
#define LDG_LINK_STATUS               0x100u
#define LDG_LANE_STATE                0x104u
#define LDG_ISOLATION                 0x108u
#define LDG_LANE_TABLE                0x10Cu
#define LDG_LANE_INTERVAL             0x110u
#define LDG_RX_ERROR_BASE             0x180u
#define LDG_RX_ERROR_STRIDE           0x4u
#define LDG_RX_ERROR(l)               (LDG_RX_ERROR_BASE + LDG_RX_ERROR_STRIDE * (l))
#define LDG_LANE_DISCONNECT_BASE      0x1A0u
#define LDG_LANE_DISCONNECT_STRIDE    0x4u
#define LDG_LANE_DISCONNECT(l)        (LDG_LANE_DISCONNECT_BASE + LDG_LANE_DISCONNECT_STRIDE * (l))
#define LDG_RETRY                     0x1C0u
#define LDG_CRC8_ERR                  0x1C4u
#define LDG_CRC16_ERR                 0x1C8u
#define LDG_EDAC_CORRECT              0x1CCu
#define LDG_EDAC_FAIL                 0x1D0u
#define LDG_DROP_TX_RESET             0x1D4u
#define LDG_DROP_RX_RESET             0x1D8u
#define LDG_DROP_CONTINUATION         0x1DCu
#define LDG_BCAST_DROP                0x1E0u
#define LDG_BABBLE                    0x1E4u

/* Reset values (BUILD depends on the build, statistics reset to zero) */
#define LDG_ID_RESET                  0x4C444701u
#define LDG_LINK_CFG_RESET            0x00004000u
#define LDG_COMMIT_STATUS_RESET       0x00000000u
#define LDG_IRQ_STATUS_RESET          0x00000000u
#define LDG_IRQ_ENABLE_RESET          0x00000000u
#define LDG_ERROR_CFG_RESET           0x00084000u
#define LDG_QUIET_CFG_RESET           0x00000080u
#define LDG_ACK_CFG_RESET             0x02000008u
#define LDG_NACK_CFG_RESET            0x01000020u
#define LDG_FCT_CFG_RESET             0x00000100u
#define LDG_SLOT_CFG_RESET            0x00000040u
#define LDG_BCAST_CFG_RESET           0x00000010u
#define LDG_LANE_CFG_RESET            0x00000000u
#define LDG_LANE_CFG_RESET_ABSENT     0x00000003u
#define LDG_VC_CFG_RESET              0x00004000u
#define LDG_VC_THRESHOLD_RESET        0x00000000u
#define LDG_VC_SLOTS_LO_RESET         0xFFFFFFFFu
#define LDG_VC_SLOTS_HI_RESET         0xFFFFFFFFu
#define LDG_LANE_STATE_RESET          0x00000000u
#define LDG_ISOLATION_RESET           0x00000000u
#define LDG_LANE_INTERVAL_RESET       0x00000040u
#define LDG_RX_ERROR_RESET            0x00000000u
#define LDG_LANE_DISCONNECT_RESET     0x00000000u
#define LDG_RETRY_RESET               0x00000000u
#define LDG_CRC8_ERR_RESET            0x00000000u
#define LDG_CRC16_ERR_RESET           0x00000000u
#define LDG_EDAC_CORRECT_RESET        0x00000000u
#define LDG_EDAC_FAIL_RESET           0x00000000u
#define LDG_DROP_TX_RESET_RESET       0x00000000u
#define LDG_DROP_RX_RESET_RESET       0x00000000u
#define LDG_DROP_CONTINUATION_RESET   0x00000000u
#define LDG_BCAST_DROP_RESET          0x00000000u
#define LDG_BABBLE_RESET              0x00000000u

/* BUILD fields */
#define LDG_BUILD_LANES_SHIFT         0u
#define LDG_BUILD_LANES_MASK          0x0000000Fu
#define LDG_BUILD_VCS_SHIFT           4u
#define LDG_BUILD_VCS_MASK            0x000000F0u
#define LDG_BUILD_RX_FRAMES_SHIFT     8u
#define LDG_BUILD_RX_FRAMES_MASK      0x00001F00u
#define LDG_BUILD_TX_FRAMES_SHIFT     16u
#define LDG_BUILD_TX_FRAMES_MASK      0x000F0000u
#define LDG_BUILD_FRAME_WORDS_SHIFT   24u
#define LDG_BUILD_FRAME_WORDS_MASK    0x7F000000u

/* LINK_CFG fields */
#define LDG_LINK_CFG_MASTER_SHIFT             0u
#define LDG_LINK_CFG_MASTER_MASK              0x00000001u
#define LDG_LINK_CFG_ALIGN_INTERVAL_SHIFT     8u
#define LDG_LINK_CFG_ALIGN_INTERVAL_MASK      0x0000FF00u
#define LDG_LINK_CFG_ALIGN_INTERVAL_MIN       40u

/* COMMIT and COMMIT_STATUS */
#define LDG_COMMIT_GO_SHIFT                   0u
#define LDG_COMMIT_GO_MASK                    0x00000001u
#define LDG_COMMIT_STATUS_STATE_SHIFT         0u
#define LDG_COMMIT_STATUS_STATE_MASK          0x00000003u
#define LDG_COMMIT_STATUS_NONE                0u
#define LDG_COMMIT_STATUS_PENDING             1u
#define LDG_COMMIT_STATUS_DONE                2u
#define LDG_COMMIT_STATUS_REFUSED             3u

/* IRQ_STATUS and IRQ_ENABLE bits */
#define LDG_IRQ_COMMIT_DONE_SHIFT             0u
#define LDG_IRQ_COMMIT_DONE_MASK              0x00000001u
#define LDG_IRQ_COMMIT_REFUSED_SHIFT          1u
#define LDG_IRQ_COMMIT_REFUSED_MASK           0x00000002u
#define LDG_IRQ_LANE_DISCONNECT_SHIFT         2u
#define LDG_IRQ_LANE_DISCONNECT_MASK          0x00000004u
#define LDG_IRQ_LINK_UP_SHIFT                 3u
#define LDG_IRQ_LINK_UP_MASK                  0x00000008u
#define LDG_IRQ_LINK_DOWN_SHIFT               4u
#define LDG_IRQ_LINK_DOWN_MASK                0x00000010u
#define LDG_IRQ_EDAC_FAIL_SHIFT               5u
#define LDG_IRQ_EDAC_FAIL_MASK                0x00000020u
#define LDG_IRQ_BABBLE_SHIFT                  6u
#define LDG_IRQ_BABBLE_MASK                   0x00000040u
#define LDG_IRQ_BCAST_DROP_SHIFT              7u
#define LDG_IRQ_BCAST_DROP_MASK               0x00000080u

/* ERROR_CFG fields */
#define LDG_ERROR_CFG_WINDOW_SHIFT            0u
#define LDG_ERROR_CFG_WINDOW_MASK             0x0000FFFFu
#define LDG_ERROR_CFG_THRESHOLD_SHIFT         16u
#define LDG_ERROR_CFG_THRESHOLD_MASK          0x00FF0000u

/* QUIET_CFG, FCT_CFG and SLOT_CFG fields */
#define LDG_QUIET_CFG_QUIET_TIME_SHIFT        0u
#define LDG_QUIET_CFG_QUIET_TIME_MASK         0x00000FFFu
#define LDG_FCT_CFG_FCT_REFRESH_SHIFT         0u
#define LDG_FCT_CFG_FCT_REFRESH_MASK          0x00000FFFu
#define LDG_SLOT_CFG_SLOT_PERIOD_SHIFT        0u
#define LDG_SLOT_CFG_SLOT_PERIOD_MASK         0x00000FFFu

/* ACK_CFG and NACK_CFG fields */
#define LDG_ACK_CFG_ACK_GAP_SHIFT             0u
#define LDG_ACK_CFG_ACK_GAP_MASK              0x000000FFu
#define LDG_ACK_CFG_ACK_TIMEOUT_SHIFT         16u
#define LDG_ACK_CFG_ACK_TIMEOUT_MASK          0x0FFF0000u
#define LDG_NACK_CFG_NACK_REPEAT_SHIFT        0u
#define LDG_NACK_CFG_NACK_REPEAT_MASK         0x000000FFu
#define LDG_NACK_CFG_RECOVERY_TIMEOUT_SHIFT   16u
#define LDG_NACK_CFG_RECOVERY_TIMEOUT_MASK    0x0FFF0000u

/* BCAST_CFG fields */
#define LDG_BCAST_CFG_RESERVATION_SHIFT       0u
#define LDG_BCAST_CFG_RESERVATION_MASK        0x000000FFu
#define LDG_BCAST_CFG_THRESHOLD_SHIFT         16u
#define LDG_BCAST_CFG_THRESHOLD_MASK          0xFFFF0000u

/* LANE_CFG fields and codes */
#define LDG_LANE_CFG_ROLE_SHIFT               0u
#define LDG_LANE_CFG_ROLE_MASK                0x00000003u
#define LDG_LANE_CFG_DIRECTION_SHIFT          2u
#define LDG_LANE_CFG_DIRECTION_MASK           0x0000000Cu
#define LDG_LANE_CFG_STANDBY_SHIFT            4u
#define LDG_LANE_CFG_STANDBY_MASK             0x00000010u
#define LDG_ROLE_ACTIVE                       0u
#define LDG_ROLE_HOT_SPARE                    1u
#define LDG_ROLE_COLD_SPARE                   2u
#define LDG_ROLE_OFF                          3u
#define LDG_DIRECTION_BOTH                    0u
#define LDG_DIRECTION_OUTBOUND                1u
#define LDG_DIRECTION_INBOUND                 2u

/* VC_CFG and VC_THRESHOLD fields */
#define LDG_VC_CFG_PRIORITY_SHIFT             0u
#define LDG_VC_CFG_PRIORITY_MASK              0x00000007u
#define LDG_VC_CFG_RESERVATION_SHIFT          8u
#define LDG_VC_CFG_RESERVATION_MASK           0x0000FF00u
#define LDG_VC_THRESHOLD_THRESHOLD_SHIFT      0u
#define LDG_VC_THRESHOLD_THRESHOLD_MASK       0x0000FFFFu

/* LINK_STATUS fields */
#define LDG_LINK_STATUS_ACTIVE_SHIFT          0u
#define LDG_LINK_STATUS_ACTIVE_MASK           0x000000FFu
#define LDG_LINK_STATUS_TX_MAP_SHIFT          8u
#define LDG_LINK_STATUS_TX_MAP_MASK           0x0000FF00u
#define LDG_LINK_STATUS_RX_MAP_SHIFT          16u
#define LDG_LINK_STATUS_RX_MAP_MASK           0x00FF0000u
#define LDG_LINK_STATUS_LINK_UP_SHIFT         24u
#define LDG_LINK_STATUS_LINK_UP_MASK          0x01000000u

/* LANE_STATE, three bits per lane */
#define LDG_LANE_STATE_SHIFT(l)               (3u * (l))
#define LDG_LANE_STATE_MASK(l)                (0x7u << LDG_LANE_STATE_SHIFT(l))
#define LDG_LANE_OFF                          0u
#define LDG_LANE_STANDBY                      1u
#define LDG_LANE_INIT1                        2u
#define LDG_LANE_INIT2                        3u
#define LDG_LANE_INIT3                        4u
#define LDG_LANE_ACTIVE                       5u
#define LDG_LANE_QUIET                        6u

/* LANE_TABLE, four bits per lane, coded as in LANE_CFG */
#define LDG_LANE_TABLE_ROLE_SHIFT(l)          (4u * (l))
#define LDG_LANE_TABLE_ROLE_MASK(l)           (0x3u << LDG_LANE_TABLE_ROLE_SHIFT(l))
#define LDG_LANE_TABLE_DIRECTION_SHIFT(l)     (4u * (l) + 2u)
#define LDG_LANE_TABLE_DIRECTION_MASK(l)      (0x3u << LDG_LANE_TABLE_DIRECTION_SHIFT(l))

/* LANE_INTERVAL, ALIGN interval of the table in force */
#define LDG_LANE_INTERVAL_ALIGN_INTERVAL_SHIFT 0u
#define LDG_LANE_INTERVAL_ALIGN_INTERVAL_MASK  0x000000FFu

/* ISOLATION fields */
#define LDG_ISOLATION_VC_SHIFT                0u
#define LDG_ISOLATION_VC_MASK                 0x000000FFu
#define LDG_ISOLATION_BCAST_SHIFT             8u
#define LDG_ISOLATION_BCAST_MASK              0x00000100u

#endif /* LDG_REGS_H */
