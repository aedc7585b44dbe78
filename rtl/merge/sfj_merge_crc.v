// Merger beat CRC-32
`include "sfj_merge_defs.vh"

module sfj_merge_crc (
    input  wire [ `SFM_CRC_W-1:0] s_state,
    input  wire [`SFM_BEAT_W-1:0] s_data,
    output wire [ `SFM_CRC_W-1:0] m_state
);

  localparam integer CW = `SFM_CRC_W;
  localparam integer DW = `SFM_BEAT_W;
  localparam [CW-1:0] POLY = `SFM_CRC_POLY;

  // Derive the row of every state bit from the polynomial
  // The reflected register meets data bit i and state bit i in the same
  // shift, so the state folds into the first 32 data bits. A lone one in data
  // bit i leaves the column of bit i, and row j picks the inputs of state bit
  // j for one balanced parity tree each.
  function [CW*DW-1:0] crc_rows;
    input [CW-1:0] poly;
    integer column_index;
    integer row_index;
    reg [CW-1:0] column;
    begin
      column   = poly;
      crc_rows = {(CW * DW) {1'b0}};
      for (column_index = DW - 1; column_index >= 0; column_index = column_index - 1) begin
        for (row_index = 0; row_index < CW; row_index = row_index + 1) begin
          crc_rows[row_index*DW+column_index] = column[row_index];
        end
        column = {1'b0, column[CW-1:1]} ^ (column[0] ? poly : {CW{1'b0}});
      end
    end
  endfunction

  localparam [CW*DW-1:0] CRC_ROWS = crc_rows(POLY);

  wire [DW-1:0] crc_input;

  // Fold the state into the beat
  assign crc_input = s_data ^ {{(DW - CW) {1'b0}}, s_state};

  genvar row;
  generate
    for (row = 0; row < CW; row = row + 1) begin : g_row
      assign m_state[row] = ^(crc_input & CRC_ROWS[row*DW+:DW]);
    end
  endgenerate

endmodule
