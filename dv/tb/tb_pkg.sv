// Testbench constants and CRC
`timescale 1ns / 1ps
package tb_pkg;

  localparam int LANES = 56;
  localparam int COLUMNS = 28;
  localparam int HAD_LANE0 = 28;
  localparam int ROWS = 40;
  localparam int LANE_W = 48;
  localparam int BEATS = 12;
  localparam int OUT_W = 256;
  localparam int LATENCY = 39;
  localparam int ORBIT_LEN_RESET = 3564;
  localparam int WAIT_STATES = 1;
  localparam int SPY_WAIT_STATES = 3;

  localparam bit [15:0] ADDR_CTRL = 16'h0004;
  localparam bit [15:0] ADDR_ORBIT_LEN = 16'h000C;
  localparam bit [15:0] ADDR_SPY_FIRST = 16'h2000;
  localparam bit [15:0] ADDR_SPY_OUT_FIRST = 16'hE000;
  localparam bit [15:0] ADDR_SPY_OUT_END = 16'hF800;
  localparam int SPY_IN_WORDS = 84;
  localparam int COUNTER_KINDS = 3;
  localparam int COUNT_W = 16;

  localparam int CTRL_RESYNC = 1;

  // Output frames: the jet frame and the cluster frame
  localparam int FRAME_KINDS = 2;
  localparam int JET_FRAME = 0;
  localparam int CLUSTER_FRAME = 1;
  localparam int FLAGS_HAD_BIT = 32;
  localparam int CLU_COUNT_MAX = 160;

  bit [31:0] crc_table[256];
  bit crc_ready = 0;

  // Fill the reflected table for polynomial 0xEDB88320
  function automatic void crc_fill();
    bit [31:0] value;
    if (crc_ready) return;
    for (int index = 0; index < 256; index++) begin
      value = index;
      for (int bit_index = 0; bit_index < 8; bit_index++)
        value = value[0] ? (value >> 1) ^ 32'hEDB88320 : value >> 1;
      crc_table[index] = value;
    end
    crc_ready = 1;
  endfunction

  // Feed one byte into a running CRC register (pre-inverted)
  function automatic bit [31:0] crc_byte(bit [31:0] state, bit [7:0] data);
    return (state >> 8) ^ crc_table[state[7:0] ^ data];
  endfunction

  // Feed the bytes of a word, least significant first
  function automatic bit [31:0] crc_word48(bit [31:0] state, bit [47:0] word);
    for (int index = 0; index < 6; index++)
      state = crc_byte(state, word[8*index+:8]);
    return state;
  endfunction

  function automatic bit [31:0] crc_word64(bit [31:0] state, bit [63:0] word);
    for (int index = 0; index < 8; index++)
      state = crc_byte(state, word[8*index+:8]);
    return state;
  endfunction

endpackage
