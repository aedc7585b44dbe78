// Window sums
`include "sfj_defs.vh"

module sfj_win (
    input  wire                                                       clk,
    input  wire                                                       rst_n,
    input  wire [                                     `SFJ_TOK_W-1:0] s_tok,
    input  wire [`SFJ_SIZES*`SFJ_GROUP_ROWS*`SFJ_COLS*`SFJ_SUM_W-1:0] s_bot_sum,
    input  wire [`SFJ_SIZES*`SFJ_GROUP_ROWS*`SFJ_COLS*`SFJ_SUM_W-1:0] s_top_sum,
    input  wire [`SFJ_SIZES*`SFJ_GROUP_ROWS*`SFJ_COLS*`SFJ_CNT_W-1:0] s_bot_nsat,
    input  wire [`SFJ_SIZES*`SFJ_GROUP_ROWS*`SFJ_COLS*`SFJ_CNT_W-1:0] s_top_nsat,
    input  wire [`SFJ_SIZES*`SFJ_GROUP_ROWS*`SFJ_COLS*`SFJ_CNT_W-1:0] s_bot_nbad,
    input  wire [`SFJ_SIZES*`SFJ_GROUP_ROWS*`SFJ_COLS*`SFJ_CNT_W-1:0] s_top_nbad,
    input  wire [                   `SFJ_GROUP_WINDOWS*`SFJ_ET_W-1:0] s_center_et,
    input  wire [                  `SFJ_SIZES*`SFJ_GROUP_WINDOWS-1:0] s_seed,
    output wire [                                     `SFJ_TOK_W-1:0] m_tok,
    output wire [       `SFJ_SIZES*`SFJ_GROUP_WINDOWS*`SFJ_SUM_W-1:0] m_sum,
    output wire [                  `SFJ_SIZES*`SFJ_GROUP_WINDOWS-1:0] m_hsat,
    output wire [                  `SFJ_SIZES*`SFJ_GROUP_WINDOWS-1:0] m_hbad,
    output wire [                   `SFJ_GROUP_WINDOWS*`SFJ_ET_W-1:0] m_center_et,
    output wire [                  `SFJ_SIZES*`SFJ_GROUP_WINDOWS-1:0] m_seed
);

  localparam integer TOK_W = `SFJ_TOK_W;
  localparam integer SIZES = `SFJ_SIZES;
  localparam integer COLS = `SFJ_COLS;
  localparam integer GROUP_ROWS = `SFJ_GROUP_ROWS;
  localparam integer WIN_FIRST = `SFJ_WIN_FIRST;
  localparam integer WIN_COLS = `SFJ_WIN_COLS;
  localparam integer WINDOWS = `SFJ_GROUP_WINDOWS;
  localparam integer SUM_W = `SFJ_SUM_W;
  localparam integer CNT_W = `SFJ_CNT_W;
  localparam integer CENTER_W = `SFJ_GROUP_WINDOWS * `SFJ_ET_W;
  localparam integer SEED_W = `SFJ_SIZES * `SFJ_GROUP_WINDOWS;
  localparam integer STAGES = `SFJ_LAT_WIN;

  // Token and pass-through pipeline
  reg     [   TOK_W-1:0] tok_reg      [0:STAGES-1];
  reg     [CENTER_W-1:0] center_et_reg[0:STAGES-1];
  reg     [  SEED_W-1:0] seed_reg     [0:STAGES-1];

  integer                stage;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (stage = 0; stage < STAGES; stage = stage + 1) begin
        tok_reg[stage] <= {TOK_W{1'b0}};
      end
    end else begin
      tok_reg[0] <= s_tok;
      for (stage = 1; stage < STAGES; stage = stage + 1) begin
        tok_reg[stage] <= tok_reg[stage-1];
      end
    end
  end

  always @(posedge clk) begin
    center_et_reg[0] <= s_center_et;
    seed_reg[0]      <= s_seed;
    for (stage = 1; stage < STAGES; stage = stage + 1) begin
      center_et_reg[stage] <= center_et_reg[stage-1];
      seed_reg[stage]      <= seed_reg[stage-1];
    end
  end

  // One instance per window size
  genvar size, row;
  generate
    for (size = 0; size < SIZES; size = size + 1) begin : g_size
      localparam integer HALF = `SFJ_HALF(size);
      localparam integer COL_FIRST = (WIN_FIRST > HALF + 1) ? WIN_FIRST - HALF - 1 : 0;
      localparam integer SPAN = WIN_FIRST + WIN_COLS + HALF - COL_FIRST;

      wire [GROUP_ROWS*SPAN*SUM_W-1:0] bot_sum;
      wire [GROUP_ROWS*SPAN*SUM_W-1:0] top_sum;
      wire [GROUP_ROWS*SPAN*CNT_W-1:0] bot_nsat;
      wire [GROUP_ROWS*SPAN*CNT_W-1:0] top_nsat;
      wire [GROUP_ROWS*SPAN*CNT_W-1:0] bot_nbad;
      wire [GROUP_ROWS*SPAN*CNT_W-1:0] top_nbad;

      // Pass the columns that this size reads
      for (row = 0; row < GROUP_ROWS; row = row + 1) begin : g_row
        localparam integer IN = (size * GROUP_ROWS + row) * COLS + COL_FIRST;
        localparam integer OUT = row * SPAN;

        assign bot_sum[OUT*SUM_W+:SPAN*SUM_W]  = s_bot_sum[IN*SUM_W+:SPAN*SUM_W];
        assign top_sum[OUT*SUM_W+:SPAN*SUM_W]  = s_top_sum[IN*SUM_W+:SPAN*SUM_W];
        assign bot_nsat[OUT*CNT_W+:SPAN*CNT_W] = s_bot_nsat[IN*CNT_W+:SPAN*CNT_W];
        assign top_nsat[OUT*CNT_W+:SPAN*CNT_W] = s_top_nsat[IN*CNT_W+:SPAN*CNT_W];
        assign bot_nbad[OUT*CNT_W+:SPAN*CNT_W] = s_bot_nbad[IN*CNT_W+:SPAN*CNT_W];
        assign top_nbad[OUT*CNT_W+:SPAN*CNT_W] = s_top_nbad[IN*CNT_W+:SPAN*CNT_W];
      end

      sfj_win_size #(
          .HALF(HALF)
      ) u_size (
          .clk       (clk),
          .s_bot_sum (bot_sum),
          .s_top_sum (top_sum),
          .s_bot_nsat(bot_nsat),
          .s_top_nsat(top_nsat),
          .s_bot_nbad(bot_nbad),
          .s_top_nbad(top_nbad),
          .m_sum     (m_sum[size*WINDOWS*SUM_W+:WINDOWS*SUM_W]),
          .m_hsat    (m_hsat[size*WINDOWS+:WINDOWS]),
          .m_hbad    (m_hbad[size*WINDOWS+:WINDOWS])
      );
    end
  endgenerate

  assign m_tok       = tok_reg[STAGES-1];
  assign m_center_et = center_et_reg[STAGES-1];
  assign m_seed      = seed_reg[STAGES-1];

endmodule
