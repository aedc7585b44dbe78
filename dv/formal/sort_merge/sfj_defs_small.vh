// Block definitions with a short list
`include "sfj_defs_block.vh"
`undef SFJ_LIST
`define SFJ_LIST 4
