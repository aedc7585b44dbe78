// Window sums of one size
`include "sfj_defs.vh"

module sfj_win_size #(
    parameter integer HALF      = 2,
    // Columns read by some window; column -1 reads zero and is not passed
    parameter integer COL_FIRST = (`SFJ_WIN_FIRST > HALF + 1) ? `SFJ_WIN_FIRST - HALF - 1 : 0,
    parameter integer SPAN      = `SFJ_WIN_FIRST + `SFJ_WIN_COLS + HALF - COL_FIRST
) (
    input  wire                                       clk,
    input  wire [`SFJ_GROUP_ROWS*SPAN*`SFJ_SUM_W-1:0] s_bot_sum,
    input  wire [`SFJ_GROUP_ROWS*SPAN*`SFJ_SUM_W-1:0] s_top_sum,
    input  wire [`SFJ_GROUP_ROWS*SPAN*`SFJ_CNT_W-1:0] s_bot_nsat,
    input  wire [`SFJ_GROUP_ROWS*SPAN*`SFJ_CNT_W-1:0] s_top_nsat,
    input  wire [`SFJ_GROUP_ROWS*SPAN*`SFJ_CNT_W-1:0] s_bot_nbad,
    input  wire [`SFJ_GROUP_ROWS*SPAN*`SFJ_CNT_W-1:0] s_top_nbad,
    output wire [  `SFJ_GROUP_WINDOWS*`SFJ_SUM_W-1:0] m_sum,
    output wire [             `SFJ_GROUP_WINDOWS-1:0] m_hsat,
    output wire [             `SFJ_GROUP_WINDOWS-1:0] m_hbad
);

  localparam integer GROUP_ROWS = `SFJ_GROUP_ROWS;
  localparam integer WINDOWS = `SFJ_GROUP_WINDOWS;
  localparam integer WIN_FIRST = `SFJ_WIN_FIRST;
  localparam integer WIN_COLS = `SFJ_WIN_COLS;
  localparam integer SUM_W = `SFJ_SUM_W;
  localparam integer CNT_W = `SFJ_CNT_W;
  localparam [CNT_W-1:0] CNT_ZERO = {CNT_W{1'b0}};

  localparam integer SPANS = GROUP_ROWS * SPAN;

  reg  [  SPANS*SUM_W-1:0] column_sum_reg;
  reg  [  SPANS*CNT_W-1:0] column_nsat_reg;
  reg  [  SPANS*CNT_W-1:0] column_nbad_reg;
  reg  [WINDOWS*SUM_W-1:0] sum_reg;
  reg  [      WINDOWS-1:0] hsat_reg;
  reg  [      WINDOWS-1:0] hbad_reg;

  wire [  SPANS*SUM_W-1:0] column_sum_next;
  wire [  SPANS*CNT_W-1:0] column_nsat_next;
  wire [  SPANS*CNT_W-1:0] column_nbad_next;
  wire [WINDOWS*SUM_W-1:0] sum_next;
  wire [      WINDOWS-1:0] hsat_next;
  wire [      WINDOWS-1:0] hbad_next;

  genvar row, col, x;
  generate
    for (row = 0; row < GROUP_ROWS; row = row + 1) begin : g_row

      // Subtract top rows from bottom rows
      for (col = 0; col < SPAN; col = col + 1) begin : g_col
        localparam integer AT = row * SPAN + col;

        assign column_sum_next[AT*SUM_W+:SUM_W] = s_bot_sum[AT*SUM_W+:SUM_W] -
            s_top_sum[AT*SUM_W+:SUM_W];
        assign column_nsat_next[AT*CNT_W+:CNT_W] = s_bot_nsat[AT*CNT_W+:CNT_W] -
            s_top_nsat[AT*CNT_W+:CNT_W];
        assign column_nbad_next[AT*CNT_W+:CNT_W] = s_bot_nbad[AT*CNT_W+:CNT_W] -
            s_top_nbad[AT*CNT_W+:CNT_W];
      end

      // Subtract left edges from right edges
      for (x = WIN_FIRST; x < WIN_FIRST + WIN_COLS; x = x + 1) begin : g_window
        localparam integer WINDOW = row * WIN_COLS + x - WIN_FIRST;
        localparam integer RIGHT = row * SPAN + x + HALF - COL_FIRST;
        localparam integer LEFT = row * SPAN + x - HALF - 1 - COL_FIRST;

        wire [SUM_W-1:0] right_sum = column_sum_reg[RIGHT*SUM_W+:SUM_W];
        wire [CNT_W-1:0] right_nsat = column_nsat_reg[RIGHT*CNT_W+:CNT_W];
        wire [CNT_W-1:0] right_nbad = column_nbad_reg[RIGHT*CNT_W+:CNT_W];
        wire [CNT_W-1:0] window_nsat;
        wire [CNT_W-1:0] window_nbad;

        if (x - HALF - 1 >= 0) begin : g_inside
          assign sum_next[WINDOW*SUM_W+:SUM_W] = right_sum - column_sum_reg[LEFT*SUM_W+:SUM_W];
          assign window_nsat = right_nsat - column_nsat_reg[LEFT*CNT_W+:CNT_W];
          assign window_nbad = right_nbad - column_nbad_reg[LEFT*CNT_W+:CNT_W];
        end else begin : g_edge
          assign sum_next[WINDOW*SUM_W+:SUM_W] = right_sum;
          assign window_nsat = right_nsat;
          assign window_nbad = right_nbad;
        end

        assign hsat_next[WINDOW] = window_nsat != CNT_ZERO;
        assign hbad_next[WINDOW] = window_nbad != CNT_ZERO;
      end
    end
  endgenerate

  always @(posedge clk) begin
    column_sum_reg  <= column_sum_next;
    column_nsat_reg <= column_nsat_next;
    column_nbad_reg <= column_nbad_next;
    sum_reg         <= sum_next;
    hsat_reg        <= hsat_next;
    hbad_reg        <= hbad_next;
  end

  assign m_sum  = sum_reg;
  assign m_hsat = hsat_reg;
  assign m_hbad = hbad_reg;

endmodule
