/* sandflat-jf register map */
#ifndef SFJ_REGS_H
#define SFJ_REGS_H

/* Control and status */
#define SFJ_ID_OFFSET                   0x0000u
#define SFJ_ID_RESET                    0x53464A04u

#define SFJ_CTRL_OFFSET                 0x0004u
#define SFJ_CTRL_RESET                  0x00000000u
#define SFJ_CTRL_SWAP_REQ_SHIFT         0u
#define SFJ_CTRL_SWAP_REQ_MASK          0x00000001u
#define SFJ_CTRL_RESYNC_SHIFT           1u
#define SFJ_CTRL_RESYNC_MASK            0x00000002u
#define SFJ_CTRL_LAT_CLEAR_SHIFT        2u
#define SFJ_CTRL_LAT_CLEAR_MASK         0x00000004u
#define SFJ_CTRL_CNT_CLEAR_SHIFT        3u
#define SFJ_CTRL_CNT_CLEAR_MASK         0x00000008u

#define SFJ_STATUS_OFFSET               0x0008u
#define SFJ_STATUS_RESET                0x00000000u
#define SFJ_STATUS_LOCKED_SHIFT         0u
#define SFJ_STATUS_LOCKED_MASK          0x00000001u
#define SFJ_STATUS_RESYNCING_SHIFT      1u
#define SFJ_STATUS_RESYNCING_MASK       0x00000002u
#define SFJ_STATUS_SWAP_PENDING_SHIFT   2u
#define SFJ_STATUS_SWAP_PENDING_MASK    0x00000004u
#define SFJ_STATUS_SWAP_BUSY_SHIFT      3u
#define SFJ_STATUS_SWAP_BUSY_MASK       0x00000008u

/* 1 to 4095, read in phase 0 of crossing 0 of every orbit */
#define SFJ_ORBIT_LEN_OFFSET            0x000Cu
#define SFJ_ORBIT_LEN_RESET             0x00000DECu
#define SFJ_ORBIT_LEN_LEN_SHIFT         0u
#define SFJ_ORBIT_LEN_LEN_MASK          0x00000FFFu

/* Reads 0 in every clock in which STATUS.LOCKED reads 0 */
#define SFJ_CROSSING_OFFSET             0x0010u
#define SFJ_CROSSING_RESET              0x00000000u
#define SFJ_CROSSING_XNUM_SHIFT         0u
#define SFJ_CROSSING_XNUM_MASK          0x00000FFFu
#define SFJ_CROSSING_PHASE_SHIFT        16u
#define SFJ_CROSSING_PHASE_MASK         0x000F0000u

#define SFJ_ORBIT_COUNT_OFFSET          0x0014u
#define SFJ_ORBIT_COUNT_RESET           0x00000000u

#define SFJ_LATENCY_OFFSET              0x0018u
#define SFJ_LATENCY_RESET               0x0000FF00u
#define SFJ_LATENCY_LAST_SHIFT          0u
#define SFJ_LATENCY_LAST_MASK           0x000000FFu
#define SFJ_LATENCY_MIN_SHIFT           8u
#define SFJ_LATENCY_MIN_MASK            0x0000FF00u
#define SFJ_LATENCY_MAX_SHIFT           16u
#define SFJ_LATENCY_MAX_MASK            0x00FF0000u
#define SFJ_LATENCY_VALID_SHIFT         31u
#define SFJ_LATENCY_VALID_MASK          0x80000000u

#define SFJ_MARKER_ERRORS_OFFSET        0x001Cu
#define SFJ_MARKER_ERRORS_RESET         0x00000000u
#define SFJ_MARKER_ERRORS_COUNT_SHIFT   0u
#define SFJ_MARKER_ERRORS_COUNT_MASK    0x0000FFFFu

/* Shadow configuration */
#define SFJ_SIZES                       3u
#define SFJ_CNT_THRS_PER_SIZE           4u
#define SFJ_ET_EDGES_PER_SIZE           7u
#define SFJ_MASK_WORDS                  35u
#define SFJ_COEFS                       240u
#define SFJ_MHT_COLS                    16u

#define SFJ_NOISE_THR_OFFSET            0x0040u
#define SFJ_NOISE_THR_RESET             0x00000000u
#define SFJ_NOISE_THR_THR_SHIFT         0u
#define SFJ_NOISE_THR_THR_MASK          0x000003FFu

#define SFJ_PU_CAP_OFFSET               0x0044u
#define SFJ_PU_CAP_RESET                0x00000000u
#define SFJ_PU_CAP_CAP_SHIFT            0u
#define SFJ_PU_CAP_CAP_MASK             0x000003FFu

#define SFJ_SEED_THR_OFFSET(s)          (0x0048u + 4u * (s))
#define SFJ_SEED_THR_RESET              0x0000000Au
#define SFJ_SEED_THR_THR_SHIFT          0u
#define SFJ_SEED_THR_THR_MASK           0x000003FFu

#define SFJ_SUM_THR_OFFSET(s)           (0x0058u + 4u * (s))
#define SFJ_SUM_THR_RESET               0x00000000u
#define SFJ_SUM_THR_THR_SHIFT           0u
#define SFJ_SUM_THR_THR_MASK            0x00003FFFu

/* Half height H[s] of size s, from the half width 2 + s up to 6 */
#define SFJ_WIN_HEIGHT_OFFSET           0x0064u
#define SFJ_WIN_HEIGHT_RESET            0x00000432u
#define SFJ_WIN_HEIGHT_H0_SHIFT         0u
#define SFJ_WIN_HEIGHT_H0_MASK          0x0000000Fu
#define SFJ_WIN_HEIGHT_H1_SHIFT         4u
#define SFJ_WIN_HEIGHT_H1_MASK          0x000000F0u
#define SFJ_WIN_HEIGHT_H2_SHIFT         8u
#define SFJ_WIN_HEIGHT_H2_MASK          0x00000F00u
#define SFJ_WIN_HEIGHT_H_SHIFT(s)       (4u * (s))
#define SFJ_WIN_HEIGHT_H_MASK(s)        (0x0000000Fu << (4u * (s)))
#define SFJ_WIN_HEIGHT_H_MIN(s)         (2u + (s))
#define SFJ_WIN_HEIGHT_H_MAX            6u

#define SFJ_CNT_THR_OFFSET(s, k)        (0x0070u + 16u * (s) + 4u * (k))
#define SFJ_CNT_THR_RESET               0x00000000u
#define SFJ_CNT_THR_THR_SHIFT           0u
#define SFJ_CNT_THR_THR_MASK            0x00003FFFu

#define SFJ_ET_EDGE_OFFSET(s, e)        (0x0100u + 32u * (s) + 4u * (e))
#define SFJ_ET_EDGE_RESET               0x0001FFFFu
#define SFJ_ET_EDGE_EDGE_SHIFT          0u
#define SFJ_ET_EDGE_EDGE_MASK           0x0001FFFFu

/* Mask bit b of word w masks tower 32 w + b = 28 row + column */
#define SFJ_MASK_OFFSET(w)              (0x0200u + 4u * (w))
#define SFJ_MASK_RESET                  0x00000000u
#define SFJ_MASK_TOWER(row, column)     (28u * (row) + (column))
#define SFJ_MASK_WORD(tower)            ((tower) / 32u)
#define SFJ_MASK_BIT(tower)             ((tower) % 32u)

#define SFJ_COEF_OFFSET(i)              (0x0400u + 4u * (i))
#define SFJ_COEF_INDEX(s, eta_bin, et_bin) (80u * (s) + 8u * (eta_bin) + (et_bin))
#define SFJ_COEF_RESET                  0x00000400u
#define SFJ_COEF_COEF_SHIFT             0u
#define SFJ_COEF_COEF_MASK              0x00000FFFu

/* Missing-HT tables, entry c for core column 6 + c, 12-bit two's complement */
#define SFJ_MHT_COS_OFFSET(c)           (0x0300u + 4u * (c))
#define SFJ_MHT_SIN_OFFSET(c)           (0x0340u + 4u * (c))
#define SFJ_MHT_RESET                   0x00000000u
#define SFJ_MHT_COEF_SHIFT              0u
#define SFJ_MHT_COEF_MASK               0x00000FFFu
#define SFJ_MHT_COEF_FRAC_BITS          10u

/* Cluster path: layer noise thresholds and cluster thresholds */
#define SFJ_NOISE_EM_OFFSET             0x00A0u
#define SFJ_NOISE_EM_RESET              0x00000000u
#define SFJ_NOISE_EM_THR_SHIFT          0u
#define SFJ_NOISE_EM_THR_MASK           0x000003FFu

#define SFJ_NOISE_HAD_OFFSET            0x00A4u
#define SFJ_NOISE_HAD_RESET             0x00000000u
#define SFJ_NOISE_HAD_THR_SHIFT         0u
#define SFJ_NOISE_HAD_THR_MASK          0x000003FFu

#define SFJ_ROI_THR_OFFSET              0x00A8u
#define SFJ_ROI_THR_RESET               0x0000000Au
#define SFJ_ROI_THR_THR_SHIFT           0u
#define SFJ_ROI_THR_THR_MASK            0x00001FFFu

#define SFJ_EG_THR_OFFSET               0x00ACu
#define SFJ_EG_THR_RESET                0x0000000Au
#define SFJ_EG_THR_THR_SHIFT            0u
#define SFJ_EG_THR_THR_MASK             0x000007FFu

#define SFJ_EG_HAD_VETO_OFFSET          0x00B0u
#define SFJ_EG_HAD_VETO_RESET           0x00000FFFu
#define SFJ_EG_HAD_VETO_THR_SHIFT       0u
#define SFJ_EG_HAD_VETO_THR_MASK        0x00000FFFu

#define SFJ_EG_EM_ISO_OFFSET            0x00B4u
#define SFJ_EG_EM_ISO_RESET             0x00000000u
#define SFJ_EG_EM_ISO_THR_SHIFT         0u
#define SFJ_EG_EM_ISO_THR_MASK          0x00003FFFu

#define SFJ_EG_HAD_ISO_OFFSET           0x00B8u
#define SFJ_EG_HAD_ISO_RESET            0x00000000u
#define SFJ_EG_HAD_ISO_THR_SHIFT        0u
#define SFJ_EG_HAD_ISO_THR_MASK         0x00003FFFu

#define SFJ_TAU_THR_OFFSET              0x00BCu
#define SFJ_TAU_THR_RESET               0x0000000Au
#define SFJ_TAU_THR_THR_SHIFT           0u
#define SFJ_TAU_THR_THR_MASK            0x00001FFFu

#define SFJ_TAU_EM_ISO_OFFSET           0x00C0u
#define SFJ_TAU_EM_ISO_RESET            0x00000000u
#define SFJ_TAU_EM_ISO_THR_SHIFT        0u
#define SFJ_TAU_EM_ISO_THR_MASK         0x00003FFFu

/* Lane counters, EM lane of column c is lane c, hadronic lane 28 + c */
#define SFJ_LANES                       56u
#define SFJ_LAYER_LANES                 28u
#define SFJ_EM_LANE(column)             (column)
#define SFJ_HAD_LANE(column)            (28u + (column))
#define SFJ_MISS_CNT_OFFSET(i)          (0x0800u + 4u * (i))
#define SFJ_MISM_CNT_OFFSET(i)          (0x0900u + 4u * (i))
#define SFJ_CRC_CNT_OFFSET(i)           (0x0A00u + 4u * (i))
#define SFJ_LANE_CNT_RESET              0x00000000u
#define SFJ_LANE_CNT_COUNT_SHIFT        0u
#define SFJ_LANE_CNT_COUNT_MASK         0x0000FFFFu

/* Spy and playback */
#define SFJ_SPY_SLOTS                   8u
#define SFJ_SPY_BEATS                   12u

#define SFJ_SPY_CTRL_OFFSET             0x0C00u
#define SFJ_SPY_CTRL_RESET              0x00000000u
#define SFJ_SPY_CTRL_TRIG_XNUM_EN_SHIFT 0u
#define SFJ_SPY_CTRL_TRIG_XNUM_EN_MASK  0x00000001u
#define SFJ_SPY_CTRL_TRIG_ERR_EN_SHIFT  1u
#define SFJ_SPY_CTRL_TRIG_ERR_EN_MASK   0x00000002u
#define SFJ_SPY_CTRL_COUNT_M1_SHIFT     4u
#define SFJ_SPY_CTRL_COUNT_M1_MASK      0x00000070u
#define SFJ_SPY_CTRL_TRIG_XNUM_SHIFT    16u
#define SFJ_SPY_CTRL_TRIG_XNUM_MASK     0x0FFF0000u

/* One command a write in bits 2:0; bits 31:3 are ignored */
#define SFJ_SPY_CMD_OFFSET              0x0C04u
#define SFJ_SPY_CMD_RESET               0x00000000u
#define SFJ_SPY_CMD_ARM_SHIFT           0u
#define SFJ_SPY_CMD_ARM_MASK            0x00000001u
#define SFJ_SPY_CMD_STOP_SHIFT          1u
#define SFJ_SPY_CMD_STOP_MASK           0x00000002u
#define SFJ_SPY_CMD_PLAY_SHIFT          2u
#define SFJ_SPY_CMD_PLAY_MASK           0x00000004u

#define SFJ_SPY_STATUS_OFFSET           0x0C08u
#define SFJ_SPY_STATUS_RESET            0x00000000u
#define SFJ_SPY_STATUS_STATE_SHIFT      0u
#define SFJ_SPY_STATUS_STATE_MASK       0x00000003u
#define SFJ_SPY_STATE_IDLE              0u
#define SFJ_SPY_STATE_ARMED             1u
#define SFJ_SPY_STATE_TRIGGERED         2u
#define SFJ_SPY_STATE_FROZEN            3u
#define SFJ_SPY_STATUS_PLAYING_SHIFT    2u
#define SFJ_SPY_STATUS_PLAYING_MASK     0x00000004u
#define SFJ_SPY_STATUS_TRIG_SLOT_SHIFT  4u
#define SFJ_SPY_STATUS_TRIG_SLOT_MASK   0x00000070u
#define SFJ_SPY_STATUS_VALID_SLOTS_SHIFT 8u
#define SFJ_SPY_STATUS_VALID_SLOTS_MASK 0x00000F00u
#define SFJ_SPY_STATUS_TRIG_XNUM_SHIFT  16u
#define SFJ_SPY_STATUS_TRIG_XNUM_MASK   0x0FFF0000u

#define SFJ_SPY_PLAY_OFFSET             0x0C0Cu
#define SFJ_SPY_PLAY_RESET              0x00000000u
#define SFJ_SPY_PLAY_FIRST_SLOT_SHIFT   0u
#define SFJ_SPY_PLAY_FIRST_SLOT_MASK    0x00000007u
#define SFJ_SPY_PLAY_COUNT_M1_SHIFT     4u
#define SFJ_SPY_PLAY_COUNT_M1_MASK      0x00000070u
#define SFJ_SPY_PLAY_START_XNUM_SHIFT   16u
#define SFJ_SPY_PLAY_START_XNUM_MASK    0x0FFF0000u

#define SFJ_SPY_TAG_OFFSET(i)           (0x0C10u + 4u * (i))
#define SFJ_SPY_TAG_RESET               0x00000000u
#define SFJ_SPY_TAG_XNUM_SHIFT          0u
#define SFJ_SPY_TAG_XNUM_MASK           0x00000FFFu
#define SFJ_SPY_TAG_IN_VALID_SHIFT      16u
#define SFJ_SPY_TAG_IN_VALID_MASK       0x00010000u
#define SFJ_SPY_TAG_OUT_VALID_SHIFT     17u
#define SFJ_SPY_TAG_OUT_VALID_MASK      0x00020000u

/* Word w of row 12 i + k, for slot i and beat k. An input row holds the
   aligned beat of all 56 lanes, an output row the jet frame beat in words
   0 to 7 and the cluster frame beat in words 8 to 15. */
#define SFJ_SPY_ROW(i, k)               (12u * (i) + (k))
#define SFJ_SPY_IN_WORDS                84u
#define SFJ_SPY_IN_OFFSET(row, w)       (0x2000u + 512u * (row) + 4u * (w))
#define SFJ_SPY_OUT_WORDS               16u
#define SFJ_SPY_OUT_JET_WORD0           0u
#define SFJ_SPY_OUT_CLU_WORD0           8u
#define SFJ_SPY_OUT_OFFSET(row, w)      (0xE000u + 64u * (row) + 4u * (w))

#endif
