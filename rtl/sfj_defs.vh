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
`define SFJ_LANES 28
`define SFJ_LANE_W 48
`define SFJ_BEAT_W 1344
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

// Missing HT
`define SFJ_MHT_COEF_W 12
`define SFJ_MHT_COEF_FRAC 10
`define SFJ_MHT_TABLE_W 192
`define SFJ_MHT_COLSUM_W 18
`define SFJ_MHT_W 33

// APB
`define SFJ_APB_ADDR_W 16

`endif
