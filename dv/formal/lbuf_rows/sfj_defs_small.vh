// Block definitions with a narrow sector
`include "sfj_defs_block.vh"
`undef SFJ_COLS
`define SFJ_COLS 2
`undef SFJ_GROUP_TOWERS
`define SFJ_GROUP_TOWERS 8
`undef SFJ_WIN_COLS
`define SFJ_WIN_COLS 1
`undef SFJ_GROUP_WINDOWS
`define SFJ_GROUP_WINDOWS 4
`undef SFJ_SUM_W
`define SFJ_SUM_W 2
`undef SFJ_CNT_W
`define SFJ_CNT_W 1
`undef SFJ_ET_W
`define SFJ_ET_W 1
