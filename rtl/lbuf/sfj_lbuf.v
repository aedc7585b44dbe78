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
    input  wire [                                 `SFJ_HEIGHTS_W-1:0] s_cfg_height,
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
  localparam integer SIZES = `SFJ_SIZES;
  localparam integer GROUP_ROWS = `SFJ_GROUP_ROWS;
  localparam integer WIN_COLS = `SFJ_WIN_COLS;
  localparam integer WINDOWS = `SFJ_GROUP_WINDOWS;
  localparam integer HEIGHTS_W = `SFJ_HEIGHTS_W;
  localparam integer CENTER_W = `SFJ_GROUP_WINDOWS * `SFJ_ET_W;
  localparam integer SEED_W = `SFJ_SIZES * `SFJ_GROUP_WINDOWS;
  localparam integer HALF_ROWS = GROUP_ROWS / 2;
  localparam integer CENTER_HALF_W = HALF_ROWS * WIN_COLS * `SFJ_ET_W;
  localparam integer SEED_HALF_W = HALF_ROWS * WIN_COLS;
  localparam [SLOT_W-1:0] SLOT_FIRST_GROUP = 4'd1;
  localparam [SLOT_W-1:0] SLOT_LAST = `SFJ_BEATS - 1;
  localparam [SLOT_W-1:0] SLOT_LAST_SELECT = `SFJ_BEATS - 2;
  localparam [GROUP_W-1:0] GROUP_BEHIND_SLOT = 4'd2;
  localparam [GROUP_W-1:0] SELECT_BEHIND_SLOT = 4'd1;

  reg [TOK_W-1:0] tok_reg;
  reg [HEIGHTS_W-1:0] height_reg;
  reg [CENTER_W-1:0] center_et_ahead_reg;
  reg [SEED_W-1:0] seed_ahead_reg;
  reg [CENTER_HALF_W-1:0] center_et_current_reg;
  reg [SIZES*SEED_HALF_W-1:0] seed_current_reg;
  reg [CENTER_W-1:0] center_et_reg;
  reg [SEED_W-1:0] seed_reg;

  // Find the window group of this slot, two groups behind the input
  wire [SLOT_W-1:0] slot = s_tok[`SFJ_TOK_SLOT];
  wire valid = s_tok[`SFJ_TOK_VALID];
  wire group_live = valid & (slot >= SLOT_FIRST_GROUP) & (slot <= SLOT_LAST);
  wire [GROUP_W-1:0] group = group_live ? slot - GROUP_BEHIND_SLOT : {GROUP_W{1'b0}};
  wire group_above_sector = slot == SLOT_FIRST_GROUP;
  wire group_below_sector = slot == SLOT_LAST;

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

  // Load the active heights with the first slot of a swapping crossing
  wire height_load = valid & s_tok[`SFJ_TOK_FIRST] & s_tok[`SFJ_TOK_SWAP];
  wire [HEIGHTS_W-1:0] height_next = height_load ? s_cfg_height : height_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      height_reg <= `SFJ_HEIGHTS_RESET;
    end else begin
      height_reg <= height_next;
    end
  end

  // Predict the window group of the next clock
  // Slots follow each other within a crossing, so slot s here is slot s+1
  // in the next clock. After the last slot the next token is slot 0 or
  // idle, and both leave without a group.
  wire select_live = valid & (slot <= SLOT_LAST_SELECT);
  wire [GROUP_W-1:0] select_group = slot - SELECT_BEHIND_SLOT;

  // Regroup central towers to the window group
  // Window row r is row r+2 of group j for r = 0, 1 and row r-2 of group
  // j+1 for r = 2, 3. Centre rows -2, -1 and 40, 41 are cleared.
  wire [CENTER_W-1:0] center_et_next;
  wire [SEED_W-1:0] seed_next;

  assign center_et_next[0+:CENTER_HALF_W] = group_above_sector ?
      {CENTER_HALF_W{1'b0}} : center_et_current_reg;
  assign center_et_next[CENTER_HALF_W+:CENTER_HALF_W] = group_below_sector ?
      {CENTER_HALF_W{1'b0}} : center_et_ahead_reg[0+:CENTER_HALF_W];

  genvar size;
  generate
    for (size = 0; size < SIZES; size = size + 1) begin : g_seed
      localparam integer AT = size * WINDOWS;
      localparam integer HALF_AT = size * SEED_HALF_W;

      assign seed_next[AT+:SEED_HALF_W] = group_above_sector ?
          {SEED_HALF_W{1'b0}} : seed_current_reg[HALF_AT+:SEED_HALF_W];
      assign seed_next[AT+SEED_HALF_W+:SEED_HALF_W] = group_below_sector ?
          {SEED_HALF_W{1'b0}} : seed_ahead_reg[AT+:SEED_HALF_W];

      always @(posedge clk) begin
        seed_current_reg[HALF_AT+:SEED_HALF_W] <= seed_ahead_reg[AT+SEED_HALF_W+:SEED_HALF_W];
      end
    end
  endgenerate

  always @(posedge clk) begin
    center_et_ahead_reg   <= s_center_et;
    seed_ahead_reg        <= s_seed;
    center_et_current_reg <= center_et_ahead_reg[CENTER_HALF_W+:CENTER_HALF_W];
    center_et_reg         <= center_et_next;
    seed_reg              <= seed_next;
  end

  sfj_lbuf_select #(
      .WIDTH(`SFJ_SUM_W)
  ) u_sum (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_rows         (s_sum),
      .s_select_live  (select_live),
      .s_select_group (select_group),
      .s_select_height(height_next),
      .m_bot          (m_bot_sum),
      .m_top          (m_top_sum)
  );

  sfj_lbuf_select #(
      .WIDTH(`SFJ_CNT_W)
  ) u_nsat (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_rows         (s_nsat),
      .s_select_live  (select_live),
      .s_select_group (select_group),
      .s_select_height(height_next),
      .m_bot          (m_bot_nsat),
      .m_top          (m_top_nsat)
  );

  sfj_lbuf_select #(
      .WIDTH(`SFJ_CNT_W)
  ) u_nbad (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_rows         (s_nbad),
      .s_select_live  (select_live),
      .s_select_group (select_group),
      .s_select_height(height_next),
      .m_bot          (m_bot_nbad),
      .m_top          (m_top_nbad)
  );

  assign m_tok       = tok_reg;
  assign m_center_et = center_et_reg;
  assign m_seed      = seed_reg;

endmodule
