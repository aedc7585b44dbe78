/* sandflat-jf merger register map */
#ifndef SFJ_MERGE_REGS_H
#define SFJ_MERGE_REGS_H

#define SFM_PORTS                       4u

/* Identification and control */
#define SFM_ID_OFFSET                   0x0000u
#define SFM_ID_RESET                    0x53464D02u
#define SFM_ID_REVISION_SHIFT           0u
#define SFM_ID_REVISION_MASK            0x000000FFu
#define SFM_ID_NAME_SHIFT               8u
#define SFM_ID_NAME_MASK                0xFFFFFF00u

#define SFM_CTRL_OFFSET                 0x0004u
#define SFM_CTRL_RESET                  0x00000000u
#define SFM_CTRL_CNT_CLEAR_SHIFT        0u
#define SFM_CTRL_CNT_CLEAR_MASK         0x00000001u

/* Bit 4 g + p of the port groups is port p */
#define SFM_STATUS_OFFSET               0x0008u
#define SFM_STATUS_RESET                0x00000000u
#define SFM_STATUS_PRESENT_SHIFT        0u
#define SFM_STATUS_PRESENT_MASK         0x0000000Fu
#define SFM_STATUS_EXCLUDED_SHIFT       4u
#define SFM_STATUS_EXCLUDED_MASK        0x000000F0u
#define SFM_STATUS_BAD_SHIFT            8u
#define SFM_STATUS_BAD_MASK             0x00000F00u
#define SFM_STATUS_HALO_SHIFT           12u
#define SFM_STATUS_HALO_MASK            0x0000F000u
#define SFM_STATUS_XNUM_SHIFT           16u
#define SFM_STATUS_XNUM_MASK            0x0FFF0000u
#define SFM_STATUS_RAN_SHIFT            31u
#define SFM_STATUS_RAN_MASK             0x80000000u
#define SFM_STATUS_PORT_BIT(g, p)       (4u * (g) + (p))

/* Cluster frames of the last slot, bit 4 g + p as in STATUS */
#define SFM_CLU_STATUS_OFFSET           0x000Cu
#define SFM_CLU_STATUS_RESET            0x00000000u
#define SFM_CLU_STATUS_PRESENT_SHIFT    0u
#define SFM_CLU_STATUS_PRESENT_MASK     0x0000000Fu
#define SFM_CLU_STATUS_EXCLUDED_SHIFT   4u
#define SFM_CLU_STATUS_EXCLUDED_MASK    0x000000F0u
#define SFM_CLU_STATUS_BAD_SHIFT        8u
#define SFM_CLU_STATUS_BAD_MASK         0x00000F00u
#define SFM_CLU_STATUS_RAN_SHIFT        31u
#define SFM_CLU_STATUS_RAN_MASK         0x80000000u

/* Per-port registers */
#define SFM_DELAY_OFFSET(p)             (0x0010u + 4u * (p))
#define SFM_DELAY_RESET                 0x00000000u
#define SFM_DELAY_DELAY_SHIFT           0u
#define SFM_DELAY_DELAY_MASK            0x00000007u

#define SFM_OFFSET_OFFSET(p)            (0x0020u + 4u * (p))
#define SFM_OFFSET_RESET                0x00000000u
#define SFM_OFFSET_OFFSET_SHIFT         0u
#define SFM_OFFSET_OFFSET_MASK          0x0000000Fu

/* Slot counters, saturating at the count mask */
#define SFM_ABSENT_CNT_OFFSET(p)        (0x0040u + 4u * (p))
#define SFM_EXCL_CNT_OFFSET(p)          (0x0050u + 4u * (p))
#define SFM_BAD_CNT_OFFSET(p)           (0x0060u + 4u * (p))
#define SFM_CLU_ABSENT_CNT_OFFSET(p)    (0x0070u + 4u * (p))
#define SFM_CLU_EXCL_CNT_OFFSET(p)      (0x0080u + 4u * (p))
#define SFM_CLU_BAD_CNT_OFFSET(p)       (0x0090u + 4u * (p))
#define SFM_CNT_RESET                   0x00000000u
#define SFM_CNT_COUNT_SHIFT             0u
#define SFM_CNT_COUNT_MASK              0x0000FFFFu

#endif
