// Table row buffer
`include "sfj_defs.vh"

module sfj_lbuf (
    input  wire                                                       clk,
    input  wire                                                       rst_n,
    input  wire [                                     `SFJ_TOK_W-1:0] s_tok,
    input  wire [                   `SFJ_GROUP_TOWERS*`SFJ_SUM_W-1:0] s_sum,
    input  wire [                   `SFJ_GROUP_TOWERS*`SFJ_CNT_W-1:0] s_nsat,
    input  wire [                   `SFJ_GROUP_TOWERS*`SFJ_CNT_W-1:0] s_nbad,
    input  wire [                   `SFJ_GROUP_WINDOWS*`SFJ_ET_W-1:0] s_center_et,
    input  wire [                  `SFJ_SIZES*`SFJ_GROUP_WINDOWS-1:0] s_seed,
    input  wire [                                  `SFJ_HEIGHTS_W-1:0] s_cfg_height,
    output wire [                                     `SFJ_TOK_W-1:0] m_tok,
    output wire [`SFJ_SIZES*`SFJ_GROUP_ROWS*`SFJ_COLS*`SFJ_SUM_W-1:0] m_bot_sum,
    output wire [`SFJ_SIZES*`SFJ_GROUP_ROWS*`SFJ_COLS*`SFJ_SUM_W-1:0] m_top_sum,
    output wire [`SFJ_SIZES*`SFJ_GROUP_ROWS*`SFJ_COLS*`SFJ_CNT_W-1:0] m_bot_nsat,
    output wire [`SFJ_SIZES*`SFJ_GROUP_ROWS*`SFJ_COLS*`SFJ_CNT_W-1:0] m_top_nsat,
    output wire [`SFJ_SIZES*`SFJ_GROUP_ROWS*`SFJ_COLS*`SFJ_CNT_W-1:0] m_bot_nbad,
    output wire [`SFJ_SIZES*`SFJ_GROUP_ROWS*`SFJ_COLS*`SFJ_CNT_W-1:0] m_top_nbad,
    output wire [                   `SFJ_GROUP_WINDOWS*`SFJ_ET_W-1:0] m_center_et,
    output wire [                  `SFJ_SIZES*`SFJ_GROUP_WINDOWS-1:0] m_seed
);

  localparam integer TOK_W = `SFJ_TOK_W;
  localparam integer SLOT_W = 4;
  localparam integer GROUP_W = 4;
  localparam integer CENTER_W = `SFJ_GROUP_WINDOWS * `SFJ_ET_W;
  localparam integer SEED_W = `SFJ_SIZES * `SFJ_GROUP_WINDOWS;
  localparam [SLOT_W-1:0] SLOT_GROUP0 = 4'd1;
  localparam [SLOT_W-1:0] SLOT_GROUP1 = 4'd2;
  localparam [SLOT_W-1:0] SLOT_GROUP9 = 4'd10;

  reg [TOK_W-1:0] tok_reg;
  reg [CENTER_W-1:0] center_et_held_reg;
  reg [SEED_W-1:0] seed_held_reg;
  reg [CENTER_W-1:0] center_et_reg;
  reg [SEED_W-1:0] seed_reg;

  // Find the group that completes in this slot
  wire [SLOT_W-1:0] slot = s_tok[`SFJ_TOK_SLOT];
  wire [SLOT_W-1:0] slot_group = slot - SLOT_GROUP0;
  wire group_live = s_tok[`SFJ_TOK_VALID] & (slot >= SLOT_GROUP0) & (slot <= SLOT_GROUP9);
  wire group_first = slot == SLOT_GROUP0;
  wire group_second = slot == SLOT_GROUP1;
  wire group_last = slot == SLOT_GROUP9;
  wire [GROUP_W-1:0] group = group_live ? slot_group : {GROUP_W{1'b0}};

  // Rewrite the group field
  reg [TOK_W-1:0] tok_next;
  always @* begin
    tok_next = s_tok;
    tok_next[`SFJ_TOK_GVALID] = group_live;
    tok_next[`SFJ_TOK_GROUP] = group;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tok_reg <= {TOK_W{1'b0}};
    end else begin
      tok_reg <= tok_next;
    end
  end

  // Delay central towers to their group
  always @(posedge clk) begin
    center_et_held_reg <= s_center_et;
    seed_held_reg      <= s_seed;
    center_et_reg      <= center_et_held_reg;
    seed_reg           <= seed_held_reg;
  end

  sfj_lbuf_select #(
      .WIDTH(`SFJ_SUM_W)
  ) u_sum (
      .clk           (clk),
      .s_rows        (s_sum),
      .s_group_first (group_first),
      .s_group_second(group_second),
      .s_group_last  (group_last),
      .m_bot         (m_bot_sum),
      .m_top         (m_top_sum)
  );

  sfj_lbuf_select #(
      .WIDTH(`SFJ_CNT_W)
  ) u_nsat (
      .clk           (clk),
      .s_rows        (s_nsat),
      .s_group_first (group_first),
      .s_group_second(group_second),
      .s_group_last  (group_last),
      .m_bot         (m_bot_nsat),
      .m_top         (m_top_nsat)
  );

  sfj_lbuf_select #(
      .WIDTH(`SFJ_CNT_W)
  ) u_nbad (
      .clk           (clk),
      .s_rows        (s_nbad),
      .s_group_first (group_first),
      .s_group_second(group_second),
      .s_group_last  (group_last),
      .m_bot         (m_bot_nbad),
      .m_top         (m_top_nbad)
  );

  assign m_tok       = tok_reg;
  assign m_center_et = center_et_reg;
  assign m_seed      = seed_reg;

endmodule
