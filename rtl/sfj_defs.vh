// sandflat-jf shared definitions
`ifndef SFJ_DEFS_VH
`define SFJ_DEFS_VH

// Sector geometry
`define SFJ_COLS 28
`define SFJ_ROWS 40
`define SFJ_GROUPS 10
`define SFJ_GROUP_ROWS 4
`define SFJ_GROUP_TOWERS 112
`define SFJ_CORE_FIRST 6
`define SFJ_CORE_LAST 21
`define SFJ_CORE_COLS 16
`define SFJ_WIN_FIRST 4
`define SFJ_WIN_COLS 20
`define SFJ_GROUP_WINDOWS 80
`define SFJ_GROUP_CORE 64
`define SFJ_SIZES 3
`define SFJ_ROW_W 6
`define SFJ_COL_W 5

// Window half widths per size index (0: 5x5, 1: 7x7, 2: 9x9)
`define SFJ_HALF(s) ((s) + 2)

// Window half heights, H[s] at bits 3s+2:3s of a height set, from the half
// width up to SFJ_HEIGHT_MAX; the reset set is square
`define SFJ_HEIGHT_W 3
`define SFJ_HEIGHT_MAX 6
`define SFJ_HEIGHTS_W 9
`define SFJ_HEIGHTS_RESET 9'o432

// Lane frame
// Lane i (0 to 27) carries the EM towers of sector column i and lane 28+i
// the hadronic towers of the same column.
`define SFJ_LANES 56
`define SFJ_LAYER_LANES 28
`define SFJ_HAD_LANE0 28
`define SFJ_LANE_W 48
`define SFJ_BEAT_W 2688
`define SFJ_LAYER_BEAT_W 1344
`define SFJ_BEATS 12
`define SFJ_MAX_SKEW 6
`define SFJ_MARKER_W 8
`define SFJ_HEADER_MARKER 8'hA5
`define SFJ_TRAILER_MARKER 8'h5A
`define SFJ_XNUM_W 12
`define SFJ_TOWER_W 12
`define SFJ_ET_W 10
`define SFJ_ET_SATURATED 10'h3FF
`define SFJ_TOWER_BAD 10
`define SFJ_CRC_W 32

// Tables
`define SFJ_SUM_W 17
`define SFJ_CNT_W 7

// Pileup fixed point
`define SFJ_RECIP_W 27
`define SFJ_RECIP_FRAC 26
`define SFJ_RHO_W 24
`define SFJ_PU_FRAC 14
`define SFJ_PREFIX_W 30
`define SFJ_ETSUB_W 31

// Calibration
`define SFJ_COEF_W 12
`define SFJ_COEF_FRAC 10
`define SFJ_ETA_BINS 10
`define SFJ_ET_BINS 8
`define SFJ_ET_EDGES 7
`define SFJ_JET_ET_W 14
`define SFJ_JET_ET_MAX 14'h3FFF

// Sorting and output
`define SFJ_SLOTS 16
`define SFJ_SLOT_IDX_W 4
`define SFJ_LIST 12
`define SFJ_OUT_LANES 4
`define SFJ_OUT_W 256
`define SFJ_ETSUM_W 21
`define SFJ_COUNT_W 8
`define SFJ_THRESHOLDS 4

// Timing frame
`define SFJ_PHASE_W 4
`define SFJ_LATENCY 39
`define SFJ_SWAP_BUSY 48
`define SFJ_ORBIT_LEN_DEFAULT 12'd3564

// Token
`define SFJ_TOK_VALID 0
`define SFJ_TOK_FIRST 1
`define SFJ_TOK_SWAP 2
`define SFJ_TOK_GVALID 3
`define SFJ_TOK_SLOT 7:4
`define SFJ_TOK_GROUP 11:8
`define SFJ_TOK_XNUM 23:12
`define SFJ_TOK_SPY_REC 24
`define SFJ_TOK_SPY_SLOT 27:25
`define SFJ_TOK_W 28

// Compacted slot (lmax to pu)
`define SFJ_CS_VALID 0
`define SFJ_CS_SAT 1
`define SFJ_CS_BAD 2
`define SFJ_CS_COL 7:3
`define SFJ_CS_ROW 13:8
`define SFJ_CS_SUM 30:14
`define SFJ_CS_W 31

// Subtracted slot (pu to cal)
`define SFJ_PS_ETSUB 61:31
`define SFJ_PS_W 62

// Jet record (cal, sort and tx)
`define SFJ_JET_VALID 0
`define SFJ_JET_SAT 1
`define SFJ_JET_BAD 2
`define SFJ_JET_COL 7:3
`define SFJ_JET_ROW 13:8
`define SFJ_JET_ETF 27:14
`define SFJ_JET_W 28

// Output jet word
`define SFJ_OJ_ET 13:0
`define SFJ_OJ_ETA 19:14
`define SFJ_OJ_PHI 24:20
`define SFJ_OJ_SAT 25
`define SFJ_OJ_SUSPECT 26
`define SFJ_OJ_VALID 27

// Configuration widths
`define SFJ_MASK_BITS 1120
`define SFJ_COEFS 240
`define SFJ_EDGES 21
`define SFJ_CNT_THRS 12

// Stage latencies in clocks
`define SFJ_LAT_RX 3
`define SFJ_LAT_COND 1
`define SFJ_LAT_SAT 4
`define SFJ_LAT_LBUF 1
`define SFJ_LAT_WIN 2
`define SFJ_LAT_LMAX 2
`define SFJ_LAT_COMPACT 3
`define SFJ_LAT_PU 2
`define SFJ_LAT_CAL 4
`define SFJ_LAT_BITONIC 9
`define SFJ_LAT_MERGE 2
`define SFJ_LAT_CLU_WIN 3
`define SFJ_LAT_CLU_MAX 2
// The cluster sort is the compactor, sorter and merge of the jet lists
`define SFJ_LAT_CLU_SORT (`SFJ_LAT_COMPACT + `SFJ_LAT_BITONIC + `SFJ_LAT_MERGE)

// Missing HT
`define SFJ_MHT_COEF_W 12
`define SFJ_MHT_COEF_FRAC 10
`define SFJ_MHT_TABLE_W 192
`define SFJ_MHT_COLSUM_W 18
`define SFJ_MHT_W 33

// Lane flags in beat 0 of both frames: EM lane i in bit i, hadronic lane i
// in bit 32+i of lanes 1 to 3
`define SFJ_FLAGS_HAD_BIT 32

// Cluster path
`define SFJ_CLU_SUM_W 14
`define SFJ_CLU_CORE_W 12
`define SFJ_CLU_ROI_W 13
`define SFJ_CLU_RING_W 14
`define SFJ_CLU_EC_W 11
`define SFJ_CLU_TC_W 13
`define SFJ_CLU_ET_W 13
`define SFJ_CLU_LISTS 2
`define SFJ_CLU_EG 0
`define SFJ_CLU_TAU 1
`define SFJ_CLU_BOUND 16
`define SFJ_JET_BOUND 12
`define SFJ_CLU_COUNT_W 8

// Cluster thresholds, widths and reset values
`define SFJ_EG_THR_W 11
`define SFJ_EG_HAD_VETO_W 12
`define SFJ_ISO_W 14
`define SFJ_NOISE_EM_RESET 10'd0
`define SFJ_NOISE_HAD_RESET 10'd0
`define SFJ_ROI_THR_RESET 13'd10
`define SFJ_EG_THR_RESET 11'd10
`define SFJ_EG_HAD_VETO_RESET 12'hFFF
`define SFJ_EG_EM_ISO_RESET 14'd0
`define SFJ_EG_HAD_ISO_RESET 14'd0
`define SFJ_TAU_THR_RESET 13'd10
`define SFJ_TAU_EM_ISO_RESET 14'd0

// Cluster record (clu_max, compactor, sort and clu_tx)
`define SFJ_CR_VALID 0
`define SFJ_CR_SAT 1
`define SFJ_CR_BAD 2
`define SFJ_CR_ISO 3
`define SFJ_CR_COL 8:4
`define SFJ_CR_ROW 14:9
`define SFJ_CR_ET 27:15
`define SFJ_CR_ET_LSB 15
`define SFJ_CR_W 28

// Output cluster word
`define SFJ_OC_ET 12:0
`define SFJ_OC_ETA 18:13
`define SFJ_OC_PHI 23:19
`define SFJ_OC_ISO 24
`define SFJ_OC_SAT 25
`define SFJ_OC_SUSPECT 26
`define SFJ_OC_VALID 27

// APB
`define SFJ_APB_ADDR_W 16

`endif
