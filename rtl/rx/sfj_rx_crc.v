// Lane frame CRC-32
`include "sfj_defs.vh"

module sfj_rx_crc (
    input  wire                   clk,
    input  wire                   s_first,
    input  wire                   s_valid,
    input  wire [`SFJ_LANE_W-1:0] s_data,
    output wire [ `SFJ_CRC_W-1:0] m_crc
);

  localparam integer CW = `SFJ_CRC_W;
  localparam integer DW = `SFJ_LANE_W;
  localparam [CW-1:0] POLY = 32'hEDB88320;
  localparam [CW-1:0] SEED = 32'hFFFFFFFF;

  // Shift one word in, least significant bit first
  // The word goes out least significant byte first and every byte least
  // significant bit first, so the bit order is plain 0 to 47.
  function [CW-1:0] crc_word;
    input [CW-1:0] crc_in;
    input [DW-1:0] data;
    integer i;
    reg [CW-1:0] state;
    begin
      state = crc_in;
      for (i = 0; i < DW; i = i + 1) begin
        state = {1'b0, state[CW-1:1]} ^ (POLY & {CW{state[0] ^ data[i]}});
      end
      crc_word = state;
    end
  endfunction

  // Find the inputs of one result bit
  // The update is linear, so each result bit is the parity of a fixed set of
  // state and data bits. Taking the sets apart keeps every parity tree
  // balanced and moves the seed behind the state term.
  function [DW-1:0] data_taps;
    input [4:0] result_bit;
    integer j;
    reg [CW-1:0] column;
    reg [DW-1:0] taps;
    begin
      for (j = 0; j < DW; j = j + 1) begin
        column  = crc_word({CW{1'b0}}, {{(DW - 1) {1'b0}}, 1'b1} << j);
        taps[j] = column[result_bit];
      end
      data_taps = taps;
    end
  endfunction

  function [CW-1:0] state_taps;
    input [4:0] result_bit;
    integer j;
    reg [CW-1:0] column;
    reg [CW-1:0] taps;
    begin
      for (j = 0; j < CW; j = j + 1) begin
        column  = crc_word({{(CW - 1) {1'b0}}, 1'b1} << j, {DW{1'b0}});
        taps[j] = column[result_bit];
      end
      state_taps = taps;
    end
  endfunction

  localparam [CW-1:0] SEED_STEP = crc_word(SEED, {DW{1'b0}});

  reg  [CW-1:0] crc_reg;
  wire [CW-1:0] state_part;
  wire [CW-1:0] data_part;

  genvar b;
  generate
    for (b = 0; b < CW; b = b + 1) begin : g_bit
      localparam [4:0] RESULT_BIT = b;
      localparam [DW-1:0] DATA_TAPS = data_taps(RESULT_BIT);
      localparam [CW-1:0] STATE_TAPS = state_taps(RESULT_BIT);
      assign data_part[b]  = ^(s_data & DATA_TAPS);
      assign state_part[b] = ^(crc_reg & STATE_TAPS);
    end
  endgenerate

  always @(posedge clk) begin
    if (s_valid) crc_reg <= (s_first ? SEED_STEP : state_part) ^ data_part;
  end

  assign m_crc = crc_reg;

endmodule
