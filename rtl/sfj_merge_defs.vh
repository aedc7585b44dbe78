// sandflat-jf merger definitions
`ifndef SFJ_MERGE_DEFS_VH
`define SFJ_MERGE_DEFS_VH

// Ports and beats
`define SFM_PORTS 4
`define SFM_PORT_IDX_W 2
`define SFM_BEAT_W 256
`define SFM_IN_W 1024
`define SFM_LANE_W 64
`define SFM_BEATS 12
`define SFM_BEAT_IDX_W 4
`define SFM_DELAY_W 3
`define SFM_DELAYS_W 12
`define SFM_XNUM_W 12
`define SFM_CRC_W 32
`define SFM_CRC_POLY 32'hEDB88320
`define SFM_CRC_SEED 32'hFFFFFFFF

// Constant latency, delayed beat 0 to merged beat 0 on the pins
`define SFM_LATENCY 16

// Lists
`define SFM_SIZES 3
`define SFM_LIST 12
`define SFM_LIST_W 384
`define SFM_CORE_FIRST 6
`define SFM_CORE_COLS 16
`define SFM_HALO_MASK 28'hFC0003F

// Instance jet word
`define SFM_IN_ET 13:0
`define SFM_IN_ETA 19:14
`define SFM_IN_PHI 24:20
`define SFM_IN_SAT 25
`define SFM_IN_SUSPECT 26
`define SFM_IN_VALID 27

// Merged jet word and its key {valid, ET, 63 - eta, 63 - phig}
`define SFM_JET_W 32
`define SFM_JET_ET 13:0
`define SFM_JET_ETA 19:14
`define SFM_JET_PHI 25:20
`define SFM_JET_SAT 26
`define SFM_JET_SUSPECT 27
`define SFM_JET_VALID 28
`define SFM_ET_W 14
`define SFM_ETA_W 6
`define SFM_PHI_W 6
`define SFM_KEY_W 27

// Sums, counts and vectors
`define SFM_THRESHOLDS 4
`define SFM_IN_ETSUM_W 21
`define SFM_IN_COUNT_W 8
`define SFM_ETSUM_W 23
`define SFM_COUNT_W 10
`define SFM_IN_MHT_W 33
`define SFM_MHT_SUM_W 35
`define SFM_MHT_FRAC 10
`define SFM_MHT_W 26

// Frame beats
`define SFM_BEAT_HEADER 0
`define SFM_BEAT_SUMS 1
`define SFM_BEAT_LIST0 2
`define SFM_BEAT_MHT_X 8
`define SFM_BEAT_MHT_Y 9
`define SFM_BEAT_CRC 11

// Instance cluster word
`define SFM_IN_CLU_ET 12:0
`define SFM_IN_CLU_ETA 18:13
`define SFM_IN_CLU_PHI 23:19
`define SFM_IN_CLU_ISO 24
`define SFM_IN_CLU_SAT 25
`define SFM_IN_CLU_SUSPECT 26
`define SFM_IN_CLU_VALID 27
`define SFM_IN_CLU_COUNT_W 8

// Merged cluster word
`define SFM_CLU_ET 12:0
`define SFM_CLU_ETA 18:13
`define SFM_CLU_PHI 24:19
`define SFM_CLU_ISO 25
`define SFM_CLU_SAT 26
`define SFM_CLU_SUSPECT 27
`define SFM_CLU_VALID 28
`define SFM_CLU_ET_W 13

// Cluster lists, counts and frame beats
`define SFM_CLU_LISTS 2
`define SFM_CLU_COUNTS 4
`define SFM_CLU_COUNT_W 40
`define SFM_CLU_BEAT_LIST0 2
`define SFM_CLU_BEAT_HAD 6

// Registers
`define SFM_APB_ADDR_W 16
`define SFM_ID 32'h53464D02
`define SFM_CNT_W 16
`define SFM_OFFSET_W 4

`endif
