/* Kaifeng-TM register offsets and fields */
#ifndef KF_TM_REGS_H
#define KF_TM_REGS_H

/* Global registers */
#define KF_ID                                0x000u
#define KF_ID_ID_SHIFT                       0
#define KF_ID_ID_WIDTH                       32
#define KF_ID_ID_MASK                        0xFFFFFFFFu
#define KF_ID_ID_RESET                       0x4B46544Du

#define KF_VERSION                           0x004u
#define KF_VERSION_VERSION_SHIFT             0
#define KF_VERSION_VERSION_WIDTH             32
#define KF_VERSION_VERSION_MASK              0xFFFFFFFFu
#define KF_VERSION_VERSION_RESET             0x10000u

#define KF_RED_CTRL                          0x008u
#define KF_RED_CTRL_MODE_SHIFT               0
#define KF_RED_CTRL_MODE_WIDTH               2
#define KF_RED_CTRL_MODE_MASK                0x00000003u
#define KF_RED_CTRL_MODE_RESET               0u

#define KF_STATUS                            0x00Cu
#define KF_STATUS_INIT_DONE_SHIFT            0
#define KF_STATUS_INIT_DONE_WIDTH            1
#define KF_STATUS_INIT_DONE_MASK             0x00000001u
#define KF_STATUS_INIT_DONE_RESET            0u
#define KF_STATUS_FREE_CELLS_SHIFT           16
#define KF_STATUS_FREE_CELLS_WIDTH           12
#define KF_STATUS_FREE_CELLS_MASK            0x0FFF0000u
#define KF_STATUS_FREE_CELLS_RESET           2048u

#define KF_IRQ_STATUS                        0x010u
#define KF_IRQ_STATUS_INIT_DONE_SHIFT        0
#define KF_IRQ_STATUS_INIT_DONE_WIDTH        1
#define KF_IRQ_STATUS_INIT_DONE_MASK         0x00000001u
#define KF_IRQ_STATUS_INIT_DONE_RESET        0u
#define KF_IRQ_STATUS_STASH_OVERFLOW_SHIFT   1
#define KF_IRQ_STATUS_STASH_OVERFLOW_WIDTH   1
#define KF_IRQ_STATUS_STASH_OVERFLOW_MASK    0x00000002u
#define KF_IRQ_STATUS_STASH_OVERFLOW_RESET   0u
#define KF_IRQ_STATUS_DROP_SHIFT             2
#define KF_IRQ_STATUS_DROP_WIDTH             1
#define KF_IRQ_STATUS_DROP_MASK              0x00000004u
#define KF_IRQ_STATUS_DROP_RESET             0u
#define KF_IRQ_STATUS_PAUSE_SHIFT            3
#define KF_IRQ_STATUS_PAUSE_WIDTH            1
#define KF_IRQ_STATUS_PAUSE_MASK             0x00000008u
#define KF_IRQ_STATUS_PAUSE_RESET            0u

#define KF_IRQ_ENABLE                        0x014u
#define KF_IRQ_ENABLE_ENABLE_SHIFT           0
#define KF_IRQ_ENABLE_ENABLE_WIDTH           4
#define KF_IRQ_ENABLE_ENABLE_MASK            0x0000000Fu
#define KF_IRQ_ENABLE_ENABLE_RESET           0u

#define KF_NODE_SEQ                          0x018u
#define KF_NODE_SEQ_SEQ_SHIFT                0
#define KF_NODE_SEQ_SEQ_WIDTH                16
#define KF_NODE_SEQ_SEQ_MASK                 0x0000FFFFu
#define KF_NODE_SEQ_SEQ_RESET                0u

#define KF_DDT_STATUS                        0x01Cu
#define KF_DDT_STATUS_STASH_USED_SHIFT       0
#define KF_DDT_STATUS_STASH_USED_WIDTH       6
#define KF_DDT_STATUS_STASH_USED_MASK        0x0000003Fu
#define KF_DDT_STATUS_STASH_USED_RESET       0u

#define KF_GOOSE_TYPE                        0x020u
#define KF_GOOSE_TYPE_ETYPE_SHIFT            0
#define KF_GOOSE_TYPE_ETYPE_WIDTH            16
#define KF_GOOSE_TYPE_ETYPE_MASK             0x0000FFFFu
#define KF_GOOSE_TYPE_ETYPE_RESET            0x88B8u
#define KF_GOOSE_TYPE_PRIO_SHIFT             16
#define KF_GOOSE_TYPE_PRIO_WIDTH             3
#define KF_GOOSE_TYPE_PRIO_MASK              0x00070000u
#define KF_GOOSE_TYPE_PRIO_RESET             6u
#define KF_GOOSE_TYPE_EN_SHIFT               24
#define KF_GOOSE_TYPE_EN_WIDTH               1
#define KF_GOOSE_TYPE_EN_MASK                0x01000000u
#define KF_GOOSE_TYPE_EN_RESET               1u

#define KF_SV_TYPE                           0x024u
#define KF_SV_TYPE_ETYPE_SHIFT               0
#define KF_SV_TYPE_ETYPE_WIDTH               16
#define KF_SV_TYPE_ETYPE_MASK                0x0000FFFFu
#define KF_SV_TYPE_ETYPE_RESET               0x88BAu
#define KF_SV_TYPE_PRIO_SHIFT                16
#define KF_SV_TYPE_PRIO_WIDTH                3
#define KF_SV_TYPE_PRIO_MASK                 0x00070000u
#define KF_SV_TYPE_PRIO_RESET                5u
#define KF_SV_TYPE_EN_SHIFT                  24
#define KF_SV_TYPE_EN_WIDTH                  1
#define KF_SV_TYPE_EN_MASK                   0x01000000u
#define KF_SV_TYPE_EN_RESET                  1u

#define KF_PTP_TYPE                          0x028u
#define KF_PTP_TYPE_ETYPE_SHIFT              0
#define KF_PTP_TYPE_ETYPE_WIDTH              16
#define KF_PTP_TYPE_ETYPE_MASK               0x0000FFFFu
#define KF_PTP_TYPE_ETYPE_RESET              0x88F7u
#define KF_PTP_TYPE_PRIO_SHIFT               16
#define KF_PTP_TYPE_PRIO_WIDTH               3
#define KF_PTP_TYPE_PRIO_MASK                0x00070000u
#define KF_PTP_TYPE_PRIO_RESET               7u
#define KF_PTP_TYPE_EN_SHIFT                 24
#define KF_PTP_TYPE_EN_WIDTH                 1
#define KF_PTP_TYPE_EN_MASK                  0x01000000u
#define KF_PTP_TYPE_EN_RESET                 1u

#define KF_PRIO_CLASS                        0x030u
#define KF_PRIO_CLASS_MAP_SHIFT              0
#define KF_PRIO_CLASS_MAP_WIDTH              24
#define KF_PRIO_CLASS_MAP_MASK               0x00FFFFFFu
#define KF_PRIO_CLASS_MAP_RESET              0xFAC688u

#define KF_LOSSLESS                          0x034u
#define KF_LOSSLESS_MASK_SHIFT               0
#define KF_LOSSLESS_MASK_WIDTH               8
#define KF_LOSSLESS_MASK_MASK                0x000000FFu
#define KF_LOSSLESS_MASK_RESET               0x60u

#define KF_MAX_LEN                           0x038u
#define KF_MAX_LEN_LEN_SHIFT                 0
#define KF_MAX_LEN_LEN_WIDTH                 11
#define KF_MAX_LEN_LEN_MASK                  0x000007FFu
#define KF_MAX_LEN_LEN_RESET                 1524u

#define KF_DDT_TICK                          0x040u
#define KF_DDT_TICK_CYCLES_SHIFT             0
#define KF_DDT_TICK_CYCLES_WIDTH             24
#define KF_DDT_TICK_CYCLES_MASK              0x00FFFFFFu
#define KF_DDT_TICK_CYCLES_RESET             160000u

#define KF_DDT_FORGET                        0x044u
#define KF_DDT_FORGET_TICKS_SHIFT            0
#define KF_DDT_FORGET_TICKS_WIDTH            8
#define KF_DDT_FORGET_TICKS_MASK             0x000000FFu
#define KF_DDT_FORGET_TICKS_RESET            200u

#define KF_HOLDOFF                           0x048u
#define KF_HOLDOFF_TICKS_SHIFT               0
#define KF_HOLDOFF_TICKS_WIDTH               16
#define KF_HOLDOFF_TICKS_MASK                0x0000FFFFu
#define KF_HOLDOFF_TICKS_RESET               254u

#define KF_GUAR_SIZE_COUNT                   8
#define KF_GUAR_SIZE(c)                      (0x080u + 0x4u * (c))
#define KF_GUAR_SIZE_CELLS_SHIFT             0
#define KF_GUAR_SIZE_CELLS_WIDTH             12
#define KF_GUAR_SIZE_CELLS_MASK              0x00000FFFu
#define KF_GUAR_SIZE_CELLS_RESET             32u

#define KF_SHARED_SIZE                       0x0A0u
#define KF_SHARED_SIZE_CELLS_SHIFT           0
#define KF_SHARED_SIZE_CELLS_WIDTH           12
#define KF_SHARED_SIZE_CELLS_MASK            0x00000FFFu
#define KF_SHARED_SIZE_CELLS_RESET           704u

#define KF_HEAD_SIZE                         0x0A4u
#define KF_HEAD_SIZE_CELLS_SHIFT             0
#define KF_HEAD_SIZE_CELLS_WIDTH             12
#define KF_HEAD_SIZE_CELLS_MASK              0x00000FFFu
#define KF_HEAD_SIZE_CELLS_RESET             1088u

#define KF_HEAD_PAIR                         0x0A8u
#define KF_HEAD_PAIR_CELLS_SHIFT             0
#define KF_HEAD_PAIR_CELLS_WIDTH             12
#define KF_HEAD_PAIR_CELLS_MASK              0x00000FFFu
#define KF_HEAD_PAIR_CELLS_RESET             68u

#define KF_ALPHA                             0x0ACu
#define KF_ALPHA_SHIFT_SHIFT                 0
#define KF_ALPHA_SHIFT_WIDTH                 3
#define KF_ALPHA_SHIFT_MASK                  0x00000007u
#define KF_ALPHA_SHIFT_RESET                 3u

#define KF_XOFF                              0x0B0u
#define KF_XOFF_CELLS_SHIFT                  0
#define KF_XOFF_CELLS_WIDTH                  12
#define KF_XOFF_CELLS_MASK                   0x00000FFFu
#define KF_XOFF_CELLS_RESET                  24u

#define KF_XON                               0x0B4u
#define KF_XON_CELLS_SHIFT                   0
#define KF_XON_CELLS_WIDTH                   12
#define KF_XON_CELLS_MASK                    0x00000FFFu
#define KF_XON_CELLS_RESET                   16u

/* Port registers, port p from 0 to KF_PORT_COUNT - 1 */
#define KF_PORT_COUNT                        10
#define KF_PORT_BASE(p)                      (0x400u + 0x40u * (p))

#define KF_PORT_CTRL(p)                      (KF_PORT_BASE(p) + 0x00u)
#define KF_PORT_CTRL_RX_EN_SHIFT             0
#define KF_PORT_CTRL_RX_EN_WIDTH             1
#define KF_PORT_CTRL_RX_EN_MASK              0x00000001u
#define KF_PORT_CTRL_RX_EN_RESET             1u
#define KF_PORT_CTRL_TX_EN_SHIFT             1
#define KF_PORT_CTRL_TX_EN_WIDTH             1
#define KF_PORT_CTRL_TX_EN_MASK              0x00000002u
#define KF_PORT_CTRL_TX_EN_RESET             1u
#define KF_PORT_CTRL_TRUST_SHIFT             2
#define KF_PORT_CTRL_TRUST_WIDTH             1
#define KF_PORT_CTRL_TRUST_MASK              0x00000004u
#define KF_PORT_CTRL_TRUST_RESET             1u
#define KF_PORT_CTRL_PAUSE_EN_SHIFT          3
#define KF_PORT_CTRL_PAUSE_EN_WIDTH          1
#define KF_PORT_CTRL_PAUSE_EN_MASK           0x00000008u
#define KF_PORT_CTRL_PAUSE_EN_RESET          0u
#define KF_PORT_CTRL_VLAN_MODE_SHIFT         4
#define KF_PORT_CTRL_VLAN_MODE_WIDTH         2
#define KF_PORT_CTRL_VLAN_MODE_MASK          0x00000030u
#define KF_PORT_CTRL_VLAN_MODE_RESET         0u
#define KF_PORT_CTRL_PCP_REMARK_SHIFT        6
#define KF_PORT_CTRL_PCP_REMARK_WIDTH        1
#define KF_PORT_CTRL_PCP_REMARK_MASK         0x00000040u
#define KF_PORT_CTRL_PCP_REMARK_RESET        0u

#define KF_FWD_MASK(p)                       (KF_PORT_BASE(p) + 0x04u)
#define KF_FWD_MASK_MASK_SHIFT               0
#define KF_FWD_MASK_MASK_WIDTH               10
#define KF_FWD_MASK_MASK_MASK                0x000003FFu
#define KF_FWD_MASK_MASK_RESET               0x3FFu

#define KF_DEFAULT(p)                        (KF_PORT_BASE(p) + 0x08u)
#define KF_DEFAULT_VID_SHIFT                 0
#define KF_DEFAULT_VID_WIDTH                 12
#define KF_DEFAULT_VID_MASK                  0x00000FFFu
#define KF_DEFAULT_VID_RESET                 1u
#define KF_DEFAULT_PRIO_SHIFT                12
#define KF_DEFAULT_PRIO_WIDTH                3
#define KF_DEFAULT_PRIO_MASK                 0x00007000u
#define KF_DEFAULT_PRIO_RESET                0u

#define KF_PFC_MAP_LO(p)                     (KF_PORT_BASE(p) + 0x0Cu)
#define KF_PFC_MAP_LO_MAP_SHIFT              0
#define KF_PFC_MAP_LO_MAP_WIDTH              32
#define KF_PFC_MAP_LO_MAP_MASK               0xFFFFFFFFu
#define KF_PFC_MAP_LO_MAP_RESET              0x8040201u

#define KF_PFC_MAP_HI(p)                     (KF_PORT_BASE(p) + 0x10u)
#define KF_PFC_MAP_HI_MAP_SHIFT              0
#define KF_PFC_MAP_HI_MAP_WIDTH              32
#define KF_PFC_MAP_HI_MAP_MASK               0xFFFFFFFFu
#define KF_PFC_MAP_HI_MAP_RESET              0x80402010u

/* A write that leaves any quantum below 1024 (QUANTUM_MIN) gets pslverr and changes nothing */
#define KF_QUANTUM01(p)                      (KF_PORT_BASE(p) + 0x14u)
#define KF_QUANTUM01_Q0_SHIFT                0
#define KF_QUANTUM01_Q0_WIDTH                16
#define KF_QUANTUM01_Q0_MASK                 0x0000FFFFu
#define KF_QUANTUM01_Q0_RESET                1536u
#define KF_QUANTUM01_Q1_SHIFT                16
#define KF_QUANTUM01_Q1_WIDTH                16
#define KF_QUANTUM01_Q1_MASK                 0xFFFF0000u
#define KF_QUANTUM01_Q1_RESET                1536u

#define KF_QUANTUM23(p)                      (KF_PORT_BASE(p) + 0x18u)
#define KF_QUANTUM23_Q2_SHIFT                0
#define KF_QUANTUM23_Q2_WIDTH                16
#define KF_QUANTUM23_Q2_MASK                 0x0000FFFFu
#define KF_QUANTUM23_Q2_RESET                1536u
#define KF_QUANTUM23_Q3_SHIFT                16
#define KF_QUANTUM23_Q3_WIDTH                16
#define KF_QUANTUM23_Q3_MASK                 0xFFFF0000u
#define KF_QUANTUM23_Q3_RESET                1536u

#define KF_QUANTUM45(p)                      (KF_PORT_BASE(p) + 0x1Cu)
#define KF_QUANTUM45_Q4_SHIFT                0
#define KF_QUANTUM45_Q4_WIDTH                16
#define KF_QUANTUM45_Q4_MASK                 0x0000FFFFu
#define KF_QUANTUM45_Q4_RESET                1536u
#define KF_QUANTUM45_Q5_SHIFT                16
#define KF_QUANTUM45_Q5_WIDTH                16
#define KF_QUANTUM45_Q5_MASK                 0xFFFF0000u
#define KF_QUANTUM45_Q5_RESET                1536u

#define KF_QUANTUM67(p)                      (KF_PORT_BASE(p) + 0x20u)
#define KF_QUANTUM67_Q6_SHIFT                0
#define KF_QUANTUM67_Q6_WIDTH                16
#define KF_QUANTUM67_Q6_MASK                 0x0000FFFFu
#define KF_QUANTUM67_Q6_RESET                1536u
#define KF_QUANTUM67_Q7_SHIFT                16
#define KF_QUANTUM67_Q7_WIDTH                16
#define KF_QUANTUM67_Q7_MASK                 0xFFFF0000u
#define KF_QUANTUM67_Q7_RESET                1536u

#define KF_RED_ID(p)                         (KF_PORT_BASE(p) + 0x24u)
#define KF_RED_ID_ID_SHIFT                   0
#define KF_RED_ID_ID_WIDTH                   4
#define KF_RED_ID_ID_MASK                    0x0000000Fu
#define KF_RED_ID_ID_RESET                   0x0u
#define KF_RED_ID_ID_RESET_PORT8             0xAu
#define KF_RED_ID_ID_RESET_PORT9             0xBu

#define KF_PAUSE_REQ(p)                      (KF_PORT_BASE(p) + 0x28u)
#define KF_PAUSE_REQ_PRIO_SHIFT              0
#define KF_PAUSE_REQ_PRIO_WIDTH              8
#define KF_PAUSE_REQ_PRIO_MASK               0x000000FFu
#define KF_PAUSE_REQ_PRIO_RESET              0x0u

/* Port counters, cleared by any write */
#define KF_STATS_BASE(p)                     (0x800u + 0x40u * (p))
#define KF_RX_FRAMES(p)                      (KF_STATS_BASE(p) + 0x00u)
#define KF_RX_BYTES(p)                       (KF_STATS_BASE(p) + 0x04u)
#define KF_TX_FRAMES(p)                      (KF_STATS_BASE(p) + 0x08u)
#define KF_TX_BYTES(p)                       (KF_STATS_BASE(p) + 0x0Cu)
#define KF_DROP_ERROR(p)                     (KF_STATS_BASE(p) + 0x10u)
#define KF_DROP_FRAMING(p)                   (KF_STATS_BASE(p) + 0x14u)
#define KF_DROP_LONG(p)                      (KF_STATS_BASE(p) + 0x18u)
#define KF_DROP_NODEST(p)                    (KF_STATS_BASE(p) + 0x1Cu)
#define KF_DROP_ADMIT(p)                     (KF_STATS_BASE(p) + 0x20u)
#define KF_DROP_DUP(p)                       (KF_STATS_BASE(p) + 0x24u)
#define KF_TX_DROP(p)                        (KF_STATS_BASE(p) + 0x28u)
#define KF_TX_FLUSH(p)                       (KF_STATS_BASE(p) + 0x2Cu)
#define KF_PAUSE_EVENTS(p)                   (KF_STATS_BASE(p) + 0x30u)

/* Block counters, cleared by any write */
#define KF_DROP_CLASS_COUNT                  8
#define KF_DROP_CLASS(c)                     (0xC00u + 0x4u * (c))
#define KF_DUP_DISCARD                       0xC20u
#define KF_OWN_REMOVED                       0xC24u
#define KF_DDT_OVERFLOW                      0xC28u

#endif
