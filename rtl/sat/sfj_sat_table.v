// Summed-area table of one quantity
`include "sfj_defs.vh"

module sfj_sat_table #(
    parameter integer IN_W  = 10,
    parameter integer SUM_W = 17
) (
    input  wire                               clk,
    input  wire [ `SFJ_GROUP_TOWERS*IN_W-1:0] s_value,
    input  wire                               s_clear,
    input  wire                               s_advance,
    output wire [`SFJ_GROUP_TOWERS*SUM_W-1:0] m_sum
);

  localparam integer COLS = `SFJ_COLS;
  localparam integer GROUP_ROWS = `SFJ_GROUP_ROWS;
  localparam integer TOWERS = `SFJ_GROUP_TOWERS;
  localparam [SUM_W-1:0] SUM_ZERO = {SUM_W{1'b0}};

  // Stage registers
  reg  [TOWERS*SUM_W-1:0] column_reg;
  reg  [TOWERS*SUM_W-1:0] prefix4_reg;
  reg  [TOWERS*SUM_W-1:0] prefix16_reg;
  reg  [  COLS*SUM_W-1:0] carry_reg;
  reg  [TOWERS*SUM_W-1:0] sum_reg;

  wire [TOWERS*SUM_W-1:0] column_next;
  wire [TOWERS*SUM_W-1:0] prefix2;
  wire [TOWERS*SUM_W-1:0] prefix4_next;
  wire [TOWERS*SUM_W-1:0] prefix8;
  wire [TOWERS*SUM_W-1:0] prefix16_next;
  wire [TOWERS*SUM_W-1:0] prefix_full;
  wire [TOWERS*SUM_W-1:0] sum_next;

  genvar row, col;
  generate
    for (col = 0; col < COLS; col = col + 1) begin : g_col
      wire [SUM_W-1:0] value0 = {{(SUM_W - IN_W) {1'b0}}, s_value[(0*COLS+col)*IN_W+:IN_W]};
      wire [SUM_W-1:0] value1 = {{(SUM_W - IN_W) {1'b0}}, s_value[(1*COLS+col)*IN_W+:IN_W]};
      wire [SUM_W-1:0] value2 = {{(SUM_W - IN_W) {1'b0}}, s_value[(2*COLS+col)*IN_W+:IN_W]};
      wire [SUM_W-1:0] value3 = {{(SUM_W - IN_W) {1'b0}}, s_value[(3*COLS+col)*IN_W+:IN_W]};
      wire [SUM_W-1:0] pair01 = value0 + value1;

      // Sum down the four rows
      assign column_next[(0*COLS+col)*SUM_W+:SUM_W] = value0;
      assign column_next[(1*COLS+col)*SUM_W+:SUM_W] = pair01;
      assign column_next[(2*COLS+col)*SUM_W+:SUM_W] = pair01 + value2;
      assign column_next[(3*COLS+col)*SUM_W+:SUM_W] = pair01 + (value2 + value3);

      for (row = 0; row < GROUP_ROWS; row = row + 1) begin : g_row
        localparam integer LSB = (row * COLS + col) * SUM_W;

        // Prefix across columns, two spans a stage
        if (col >= 1) begin : g_add1
          assign prefix2[LSB+:SUM_W] = column_reg[LSB+:SUM_W] + column_reg[LSB-1*SUM_W+:SUM_W];
        end else begin : g_keep1
          assign prefix2[LSB+:SUM_W] = column_reg[LSB+:SUM_W];
        end
        if (col >= 2) begin : g_add2
          assign prefix4_next[LSB+:SUM_W] = prefix2[LSB+:SUM_W] + prefix2[LSB-2*SUM_W+:SUM_W];
        end else begin : g_keep2
          assign prefix4_next[LSB+:SUM_W] = prefix2[LSB+:SUM_W];
        end
        if (col >= 4) begin : g_add4
          assign prefix8[LSB+:SUM_W] = prefix4_reg[LSB+:SUM_W] + prefix4_reg[LSB-4*SUM_W+:SUM_W];
        end else begin : g_keep4
          assign prefix8[LSB+:SUM_W] = prefix4_reg[LSB+:SUM_W];
        end
        if (col >= 8) begin : g_add8
          assign prefix16_next[LSB+:SUM_W] = prefix8[LSB+:SUM_W] + prefix8[LSB-8*SUM_W+:SUM_W];
        end else begin : g_keep8
          assign prefix16_next[LSB+:SUM_W] = prefix8[LSB+:SUM_W];
        end
        if (col >= 16) begin : g_add16
          assign prefix_full[LSB+:SUM_W] = prefix16_reg[LSB+:SUM_W] +
              prefix16_reg[LSB-16*SUM_W+:SUM_W];
        end else begin : g_keep16
          assign prefix_full[LSB+:SUM_W] = prefix16_reg[LSB+:SUM_W];
        end

        // Add rows above the group
        assign sum_next[LSB+:SUM_W] = carry_reg[col*SUM_W+:SUM_W] + prefix_full[LSB+:SUM_W];
      end
    end
  endgenerate

  // Register stages
  always @(posedge clk) begin
    column_reg   <= column_next;
    prefix4_reg  <= prefix4_next;
    prefix16_reg <= prefix16_next;
    sum_reg      <= sum_next;
  end

  // Keep the last row for the next group
  // The row above group 0 is cleared in the clock before group 0 is added,
  // so the clear stays off the adders. A flush slot always comes between
  // group 9 and the next group 0, so the clear never meets an advance.
  always @(posedge clk) begin
    if (s_advance) begin
      carry_reg <= sum_next[(GROUP_ROWS-1)*COLS*SUM_W+:COLS*SUM_W];
    end
    if (s_clear) begin
      carry_reg <= {COLS{SUM_ZERO}};
    end
  end

  assign m_sum = sum_reg;

endmodule
