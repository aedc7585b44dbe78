// Cluster sums
`include "sfj_defs.vh"

module sfj_clu_win (
    input  wire                                                             clk,
    input  wire                                                             rst_n,
    input  wire [                                           `SFJ_TOK_W-1:0] s_tok,
    input  wire [                     `SFJ_GROUP_TOWERS*`SFJ_CLU_SUM_W-1:0] s_em_sum,
    input  wire [                     `SFJ_GROUP_TOWERS*`SFJ_CLU_SUM_W-1:0] s_had_sum,
    input  wire [                                    `SFJ_GROUP_TOWERS-1:0] s_em_sat,
    input  wire [                                    `SFJ_GROUP_TOWERS-1:0] s_had_sat,
    input  wire [                                    `SFJ_GROUP_TOWERS-1:0] s_em_bad,
    input  wire [                                    `SFJ_GROUP_TOWERS-1:0] s_had_bad,
    output wire [                                           `SFJ_TOK_W-1:0] m_tok,
    output wire [(`SFJ_GROUP_ROWS+2)*(`SFJ_CORE_COLS+2)*`SFJ_CLU_ROI_W-1:0] m_roi_sum,
    output wire [                      `SFJ_GROUP_CORE*`SFJ_CLU_CORE_W-1:0] m_had_core,
    output wire [                      `SFJ_GROUP_CORE*`SFJ_CLU_RING_W-1:0] m_em_ring,
    output wire [                      `SFJ_GROUP_CORE*`SFJ_CLU_RING_W-1:0] m_had_ring,
    output wire [                        `SFJ_GROUP_CORE*`SFJ_CLU_EC_W-1:0] m_em_cluster,
    output wire [                                      `SFJ_GROUP_CORE-1:0] m_core_em_sat,
    output wire [                                      `SFJ_GROUP_CORE-1:0] m_core_sat,
    output wire [                                      `SFJ_GROUP_CORE-1:0] m_window_bad
);

  localparam integer TOK_W = `SFJ_TOK_W;
  localparam integer COLS = `SFJ_COLS;
  localparam integer ROWS = `SFJ_GROUP_ROWS;
  localparam integer SUM_W = `SFJ_CLU_SUM_W;
  localparam integer CORE_W = `SFJ_CLU_CORE_W;
  localparam integer ROI_W = `SFJ_CLU_ROI_W;
  localparam integer RING_W = `SFJ_CLU_RING_W;
  localparam integer EC_W = `SFJ_CLU_EC_W;
  localparam integer CORE_FIRST = `SFJ_CORE_FIRST;
  localparam integer CORE_COLS = `SFJ_CORE_COLS;
  localparam integer CORE = `SFJ_GROUP_CORE;
  localparam [3:0] LAST_GROUP = `SFJ_GROUPS - 1;

  // Table columns 4 to 23 reach every window, flag columns 5 to 23 every
  // window and columns 6 to 22 every core
  localparam integer TAB_FIRST = CORE_FIRST - 2;
  localparam integer TAB_COLS = CORE_COLS + 4;
  localparam integer SAT_FIRST = CORE_FIRST;
  localparam integer SAT_COLS = CORE_COLS + 1;
  localparam integer BAD_FIRST = CORE_FIRST - 1;
  localparam integer BAD_COLS = CORE_COLS + 3;

  // Anchors of rows 4j-1 to 4j+4 and columns 5 to 22 reach every RoI decision
  localparam integer SPAN_ROWS = ROWS + 2;
  localparam integer SPAN_FIRST = CORE_FIRST - 1;
  localparam integer SPAN_COLS = CORE_COLS + 2;
  localparam integer SPAN = SPAN_ROWS * SPAN_COLS;

  // Table rows of a decision: rows 4j-2 and 4j-1, group j, rows 4j+4 and 4j+5
  localparam integer TAB_ROWS = ROWS + 4;
  localparam integer ROW_W = TAB_COLS * SUM_W;
  localparam integer PAIR_ROWS = ROWS + 1;
  localparam integer PAIR_W = EC_W;
  localparam integer STAGES = `SFJ_LAT_CLU_WIN;

  // Find whether a is below b from the borrow of one subtraction
  function automatic below_pair;
    input [PAIR_W-1:0] a;
    input [PAIR_W-1:0] b;
    reg [PAIR_W:0] difference;
    begin
      difference = {1'b0, a} - {1'b0, b};
      below_pair = difference[PAIR_W];
    end
  endfunction

  // Held group and its token
  reg held_gvalid_reg;
  reg [3:0] held_group_reg;
  reg [3:0] held_slot_reg;
  reg [`SFJ_XNUM_W-1:0] held_xnum_reg;
  reg [ROWS*ROW_W-1:0] held_em_reg;
  reg [ROWS*ROW_W-1:0] held_had_reg;
  reg [2*ROW_W-1:0] tail_em_reg;
  reg [2*ROW_W-1:0] tail_had_reg;
  reg [ROWS*SAT_COLS-1:0] held_em_sat_reg;
  reg [ROWS*SAT_COLS-1:0] held_sat_reg;
  reg [ROWS*BAD_COLS-1:0] held_bad_reg;
  reg [BAD_COLS-1:0] tail_bad_reg;

  // Strips, then column differences, then the anchor quantities
  reg [TOK_W-1:0] tok_reg[0:STAGES-1];
  reg [CORE-1:0] em_sat_reg[0:STAGES-1];
  reg [CORE-1:0] sat_reg[0:STAGES-1];
  reg [CORE-1:0] bad_reg[0:STAGES-1];

  reg [PAIR_ROWS*SPAN_COLS*PAIR_W-1:0] row_strip_reg;
  reg [SPAN_ROWS*TAB_COLS*CORE_W-1:0] em_core_strip_reg;
  reg [SPAN_ROWS*TAB_COLS*CORE_W-1:0] had_core_strip_reg;
  reg [ROWS*TAB_COLS*RING_W-1:0] em_window_strip_reg;
  reg [ROWS*TAB_COLS*RING_W-1:0] had_window_strip_reg;

  reg [SPAN*CORE_W-1:0] em_core_reg;
  reg [SPAN*CORE_W-1:0] had_core_reg;
  reg [CORE*RING_W-1:0] em_window_reg;
  reg [CORE*RING_W-1:0] had_window_reg;
  reg [PAIR_ROWS*CORE_COLS*PAIR_W-1:0] row_pair_reg;
  reg [ROWS*SAT_COLS*PAIR_W-1:0] col_pair_reg;

  reg [SPAN*ROI_W-1:0] roi_sum_reg;
  reg [CORE*CORE_W-1:0] anchor_had_core_reg;
  reg [CORE*RING_W-1:0] em_ring_reg;
  reg [CORE*RING_W-1:0] had_ring_reg;
  reg [CORE*EC_W-1:0] em_cluster_reg;

  wire [PAIR_ROWS*SPAN_COLS*PAIR_W-1:0] row_strip_next;
  wire [SPAN_ROWS*TAB_COLS*CORE_W-1:0] em_core_strip_next;
  wire [SPAN_ROWS*TAB_COLS*CORE_W-1:0] had_core_strip_next;
  wire [ROWS*TAB_COLS*RING_W-1:0] em_window_strip_next;
  wire [ROWS*TAB_COLS*RING_W-1:0] had_window_strip_next;
  wire [SPAN*CORE_W-1:0] em_core_next;
  wire [SPAN*CORE_W-1:0] had_core_next;
  wire [CORE*RING_W-1:0] em_window_next;
  wire [CORE*RING_W-1:0] had_window_next;
  wire [PAIR_ROWS*CORE_COLS*PAIR_W-1:0] row_pair_next;
  wire [ROWS*SAT_COLS*PAIR_W-1:0] col_pair_next;
  wire [SPAN*ROI_W-1:0] roi_sum_next;
  wire [CORE*CORE_W-1:0] anchor_had_core_next;
  wire [CORE*RING_W-1:0] em_ring_next;
  wire [CORE*RING_W-1:0] had_ring_next;
  wire [CORE*EC_W-1:0] em_cluster_next;

  // Gather the inputs that no window reaches
  // Table columns 0 to 3 and 24 to 27 and the flags outside the columns
  // above lie beyond every window. Lint skips this net by its name and its
  // attribute.
  wire [ROWS*TAB_COLS*SUM_W-1:0] in_em;
  wire [ROWS*TAB_COLS*SUM_W-1:0] in_had;
  wire [ROWS*SAT_COLS-1:0] in_em_sat;
  wire [ROWS*SAT_COLS-1:0] in_sat;
  wire [ROWS*BAD_COLS-1:0] in_bad;
  wire [ROWS*(COLS-TAB_COLS)*SUM_W*2-1:0] beyond_sum;
  wire [ROWS*(COLS-SAT_COLS)*2-1:0] beyond_sat;
  wire [ROWS*(COLS-BAD_COLS)*2-1:0] beyond_bad;

  genvar row, col, k;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_in_row
      localparam integer AT = row * COLS;
      localparam integer LEFT = SAT_FIRST;
      localparam integer RIGHT = COLS - SAT_FIRST - SAT_COLS;
      localparam integer BAD_RIGHT = COLS - BAD_FIRST - BAD_COLS;
      localparam integer TAB_RIGHT = COLS - TAB_FIRST - TAB_COLS;

      assign in_em[row*ROW_W+:ROW_W] = s_em_sum[(AT+TAB_FIRST)*SUM_W+:ROW_W];
      assign in_had[row*ROW_W+:ROW_W] = s_had_sum[(AT+TAB_FIRST)*SUM_W+:ROW_W];
      assign in_em_sat[row*SAT_COLS+:SAT_COLS] = s_em_sat[AT+SAT_FIRST+:SAT_COLS];
      assign in_sat[row*SAT_COLS+:SAT_COLS] = s_em_sat[AT+SAT_FIRST+:SAT_COLS] |
          s_had_sat[AT+SAT_FIRST+:SAT_COLS];
      assign in_bad[row*BAD_COLS+:BAD_COLS] = s_em_bad[AT+BAD_FIRST+:BAD_COLS] |
          s_had_bad[AT+BAD_FIRST+:BAD_COLS];

      assign beyond_sum[row*(COLS-TAB_COLS)*SUM_W*2+:(COLS-TAB_COLS)*SUM_W*2] = {
        s_em_sum[AT*SUM_W+:TAB_FIRST*SUM_W],
        s_em_sum[(AT+TAB_FIRST+TAB_COLS)*SUM_W+:TAB_RIGHT*SUM_W],
        s_had_sum[AT*SUM_W+:TAB_FIRST*SUM_W],
        s_had_sum[(AT+TAB_FIRST+TAB_COLS)*SUM_W+:TAB_RIGHT*SUM_W]
      };
      assign beyond_sat[row*(COLS-SAT_COLS)*2+:(COLS-SAT_COLS)*2] = {
        s_em_sat[AT+:LEFT],
        s_em_sat[AT+SAT_FIRST+SAT_COLS+:RIGHT],
        s_had_sat[AT+:LEFT],
        s_had_sat[AT+SAT_FIRST+SAT_COLS+:RIGHT]
      };
      assign beyond_bad[row*(COLS-BAD_COLS)*2+:(COLS-BAD_COLS)*2] = {
        s_em_bad[AT+:BAD_FIRST],
        s_em_bad[AT+BAD_FIRST+BAD_COLS+:BAD_RIGHT],
        s_had_bad[AT+:BAD_FIRST],
        s_had_bad[AT+BAD_FIRST+BAD_COLS+:BAD_RIGHT]
      };
    end
  endgenerate

  (* maybe_unused *)
  wire unused_beyond = &{1'b0, beyond_sum, beyond_sat, beyond_bad};

  // Decide anchor group j when table group j+1 follows group j
  // Group 9 needs no table row past row 39, so it is decided in the first
  // flush slot of its crossing.
  wire [3:0] held_group = held_group_reg;
  wire held_last = held_group == LAST_GROUP;
  wire held_first = held_group == 4'd0;
  wire follows = s_tok[`SFJ_TOK_VALID] &
      (s_tok[`SFJ_TOK_SLOT] == held_slot_reg + 4'd1) &
      (s_tok[`SFJ_TOK_XNUM] == held_xnum_reg);
  wire next_group = held_last | (s_tok[`SFJ_TOK_GVALID] &
      (s_tok[`SFJ_TOK_GROUP] == held_group + 4'd1));
  wire decide = held_gvalid_reg & (held_group <= LAST_GROUP) & follows & next_group;

  // Label the slot with the decided anchor group
  reg [TOK_W-1:0] tok_next;
  always @* begin
    tok_next = s_tok;
    tok_next[`SFJ_TOK_GVALID] = decide;
    tok_next[`SFJ_TOK_GROUP] = decide ? held_group : 4'd0;
  end

  integer stage;
  always @(posedge clk) begin
    if (!rst_n) begin
      held_gvalid_reg <= 1'b0;
      held_group_reg  <= 4'd0;
      held_slot_reg   <= 4'd0;
      held_xnum_reg   <= {`SFJ_XNUM_W{1'b0}};
      for (stage = 0; stage < STAGES; stage = stage + 1) begin
        tok_reg[stage] <= {TOK_W{1'b0}};
      end
    end else begin
      held_gvalid_reg <= s_tok[`SFJ_TOK_GVALID];
      held_group_reg <= s_tok[`SFJ_TOK_GROUP];
      held_slot_reg <= s_tok[`SFJ_TOK_SLOT];
      held_xnum_reg <= s_tok[`SFJ_TOK_XNUM];
      tok_reg[0] <= tok_next;
      for (stage = 1; stage < STAGES; stage = stage + 1) begin
        tok_reg[stage] <= tok_reg[stage-1];
      end
    end
  end

  // Hold the arriving group and the last rows of the group before it
  always @(posedge clk) begin
    held_em_reg     <= in_em;
    held_had_reg    <= in_had;
    tail_em_reg     <= held_em_reg[2*ROW_W+:2*ROW_W];
    tail_had_reg    <= held_had_reg[2*ROW_W+:2*ROW_W];
    held_em_sat_reg <= in_em_sat;
    held_sat_reg    <= in_sat;
    held_bad_reg    <= in_bad;
    tail_bad_reg    <= held_bad_reg[3*BAD_COLS+:BAD_COLS];
  end

  // Line up the table rows of the decision
  // Rows above row 0 read zero, and rows below row 39 repeat row 39, so
  // that every strip that reaches past the crossing holds nothing there.
  wire [TAB_ROWS*ROW_W-1:0] em_rows;
  wire [TAB_ROWS*ROW_W-1:0] had_rows;
  wire [ROW_W-1:0] em_last = held_em_reg[3*ROW_W+:ROW_W];
  wire [ROW_W-1:0] had_last = held_had_reg[3*ROW_W+:ROW_W];

  assign em_rows[0+:2*ROW_W] = held_first ? {2 * ROW_W{1'b0}} : tail_em_reg;
  assign had_rows[0+:2*ROW_W] = held_first ? {2 * ROW_W{1'b0}} : tail_had_reg;
  assign em_rows[2*ROW_W+:ROWS*ROW_W] = held_em_reg;
  assign had_rows[2*ROW_W+:ROWS*ROW_W] = held_had_reg;
  assign em_rows[(ROWS+2)*ROW_W+:2*ROW_W] = held_last ? {em_last, em_last} : in_em[0+:2*ROW_W];
  assign had_rows[(ROWS+2)*ROW_W+:2*ROW_W] = held_last ? {had_last, had_last} : in_had[0+:2*ROW_W];

  // Subtract rows into strips of one, two and four rows
  // One-row strips of rows 4j to 4j+4 give the EM pairs across a row, two-row
  // strips of anchor rows 4j-1 to 4j+4 the cores and four-row strips of
  // anchor rows 4j to 4j+3 the windows. Each strip keeps the bits of its
  // largest sum, because the differences that read it are exact there.
  generate
    for (k = 0; k < PAIR_ROWS; k = k + 1) begin : g_row_strip
      for (col = 0; col < SPAN_COLS; col = col + 1) begin : g_col
        localparam integer AT = col + SPAN_FIRST - TAB_FIRST;
        assign row_strip_next[(k*SPAN_COLS+col)*PAIR_W+:PAIR_W] =
            em_rows[(k+2)*ROW_W+AT*SUM_W+:PAIR_W] - em_rows[(k+1)*ROW_W+AT*SUM_W+:PAIR_W];
      end
    end

    for (k = 0; k < SPAN_ROWS; k = k + 1) begin : g_core_strip
      for (col = 0; col < TAB_COLS; col = col + 1) begin : g_col
        assign em_core_strip_next[(k*TAB_COLS+col)*CORE_W+:CORE_W] =
            em_rows[(k+2)*ROW_W+col*SUM_W+:CORE_W] - em_rows[k*ROW_W+col*SUM_W+:CORE_W];
        assign had_core_strip_next[(k*TAB_COLS+col)*CORE_W+:CORE_W] =
            had_rows[(k+2)*ROW_W+col*SUM_W+:CORE_W] - had_rows[k*ROW_W+col*SUM_W+:CORE_W];
      end
    end

    for (k = 0; k < ROWS; k = k + 1) begin : g_window_strip
      for (col = 0; col < TAB_COLS; col = col + 1) begin : g_col
        assign em_window_strip_next[(k*TAB_COLS+col)*RING_W+:RING_W] =
            em_rows[(k+4)*ROW_W+col*SUM_W+:RING_W] - em_rows[k*ROW_W+col*SUM_W+:RING_W];
        assign had_window_strip_next[(k*TAB_COLS+col)*RING_W+:RING_W] =
            had_rows[(k+4)*ROW_W+col*SUM_W+:RING_W] - had_rows[k*ROW_W+col*SUM_W+:RING_W];
      end
    end
  endgenerate

  // Line up the flag rows of the decision
  // Saturated rows 0 to 3 are group j and row 4 is row 4j+4. Bad row 0 is
  // row 4j-1, rows 1 to 4 are group j and rows 5 and 6 are rows 4j+4 and
  // 4j+5. Rows outside the crossing hold no flag.
  localparam integer SAT_ROWS = ROWS + 1;
  localparam integer BAD_ROWS = ROWS + 3;
  wire [SAT_ROWS*SAT_COLS-1:0] em_sat_rows;
  wire [SAT_ROWS*SAT_COLS-1:0] sat_rows;
  wire [BAD_ROWS*BAD_COLS-1:0] bad_rows;

  assign em_sat_rows[0+:ROWS*SAT_COLS] = held_em_sat_reg;
  assign sat_rows[0+:ROWS*SAT_COLS] = held_sat_reg;
  assign em_sat_rows[ROWS*SAT_COLS+:SAT_COLS] = held_last ? {SAT_COLS{1'b0}} :
      in_em_sat[0+:SAT_COLS];
  assign sat_rows[ROWS*SAT_COLS+:SAT_COLS] = held_last ? {SAT_COLS{1'b0}} : in_sat[0+:SAT_COLS];
  assign bad_rows[0+:BAD_COLS] = held_first ? {BAD_COLS{1'b0}} : tail_bad_reg;
  assign bad_rows[BAD_COLS+:ROWS*BAD_COLS] = held_bad_reg;
  assign bad_rows[(ROWS+1)*BAD_COLS+:2*BAD_COLS] = held_last ? {2 * BAD_COLS{1'b0}} :
      in_bad[0+:2*BAD_COLS];

  // Gather the core and window flags of each core anchor
  wire [CORE-1:0] em_sat_next;
  wire [CORE-1:0] sat_next;
  wire [CORE-1:0] bad_next;

  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_flag_row
      for (col = 0; col < CORE_COLS; col = col + 1) begin : g_flag_col
        localparam integer POS = row * CORE_COLS + col;
        localparam integer CORE_TOP = row * SAT_COLS + col;
        localparam integer CORE_BOTTOM = (row + 1) * SAT_COLS + col;
        wire [3:0] window_bad;
        assign em_sat_next[POS] = |{em_sat_rows[CORE_TOP+:2], em_sat_rows[CORE_BOTTOM+:2]};
        assign sat_next[POS] = |{sat_rows[CORE_TOP+:2], sat_rows[CORE_BOTTOM+:2]};
        for (k = 0; k < 4; k = k + 1) begin : g_bad_row
          assign window_bad[k] = |bad_rows[(row+k)*BAD_COLS+col+:4];
        end
        assign bad_next[POS] = |window_bad;
      end
    end
  endgenerate

  always @(posedge clk) begin
    em_sat_reg[0] <= em_sat_next;
    sat_reg[0]    <= sat_next;
    bad_reg[0]    <= bad_next;
    for (stage = 1; stage < STAGES; stage = stage + 1) begin
      em_sat_reg[stage] <= em_sat_reg[stage-1];
      sat_reg[stage]    <= sat_reg[stage-1];
      bad_reg[stage]    <= bad_reg[stage-1];
    end
  end

  // Subtract strips across columns
  // Anchor (r, x) takes its core from columns x+1 and x-1 and its window
  // from columns x+2 and x-2. The EM pairs of a core are the rows of two
  // and the columns of two of its towers.
  generate
    for (k = 0; k < SPAN_ROWS; k = k + 1) begin : g_core_row
      for (col = 0; col < SPAN_COLS; col = col + 1) begin : g_col
        localparam integer AT = k * SPAN_COLS + col;
        localparam integer RIGHT = k * TAB_COLS + col + SPAN_FIRST + 1 - TAB_FIRST;
        localparam integer LEFT = RIGHT - 2;
        assign em_core_next[AT*CORE_W+:CORE_W] = em_core_strip_reg[RIGHT*CORE_W+:CORE_W] -
            em_core_strip_reg[LEFT*CORE_W+:CORE_W];
        assign had_core_next[AT*CORE_W+:CORE_W] = had_core_strip_reg[RIGHT*CORE_W+:CORE_W] -
            had_core_strip_reg[LEFT*CORE_W+:CORE_W];
      end
    end

    for (k = 0; k < ROWS; k = k + 1) begin : g_window_row
      for (col = 0; col < CORE_COLS; col = col + 1) begin : g_col
        localparam integer AT = k * CORE_COLS + col;
        localparam integer RIGHT = k * TAB_COLS + col + CORE_FIRST + 2 - TAB_FIRST;
        localparam integer LEFT = RIGHT - 4;
        assign em_window_next[AT*RING_W+:RING_W] = em_window_strip_reg[RIGHT*RING_W+:RING_W] -
            em_window_strip_reg[LEFT*RING_W+:RING_W];
        assign had_window_next[AT*RING_W+:RING_W] = had_window_strip_reg[RIGHT*RING_W+:RING_W] -
            had_window_strip_reg[LEFT*RING_W+:RING_W];
      end
    end

    for (k = 0; k < PAIR_ROWS; k = k + 1) begin : g_row_pair
      for (col = 0; col < CORE_COLS; col = col + 1) begin : g_col
        localparam integer AT = k * CORE_COLS + col;
        localparam integer RIGHT = k * SPAN_COLS + col + 2;
        localparam integer LEFT = RIGHT - 2;
        assign row_pair_next[AT*PAIR_W+:PAIR_W] = row_strip_reg[RIGHT*PAIR_W+:PAIR_W] -
            row_strip_reg[LEFT*PAIR_W+:PAIR_W];
      end
    end

    for (k = 0; k < ROWS; k = k + 1) begin : g_col_pair
      for (col = 0; col < SAT_COLS; col = col + 1) begin : g_col
        localparam integer AT = k * SAT_COLS + col;
        localparam integer RIGHT = (k + 1) * TAB_COLS + col + SAT_FIRST - TAB_FIRST;
        localparam integer LEFT = RIGHT - 1;
        assign col_pair_next[AT*PAIR_W+:PAIR_W] = em_core_strip_reg[RIGHT*CORE_W+:PAIR_W] -
            em_core_strip_reg[LEFT*CORE_W+:PAIR_W];
      end
    end
  endgenerate

  // Add the layers into R across the whole span
  generate
    for (k = 0; k < SPAN; k = k + 1) begin : g_roi
      assign roi_sum_next[k*ROI_W+:ROI_W] = {1'b0, em_core_reg[k*CORE_W+:CORE_W]} +
          {1'b0, had_core_reg[k*CORE_W+:CORE_W]};
    end
  endgenerate

  // Form the rings and the EM cluster of each core anchor
  // The largest of the four pairs is picked from all six comparisons at
  // once, which keeps one comparison in the clock.
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_anchor_row
      for (col = 0; col < CORE_COLS; col = col + 1) begin : g_anchor_col
        localparam integer POS = row * CORE_COLS + col;
        localparam integer SPAN_AT = (row + 1) * SPAN_COLS + col + 1;
        wire [PAIR_W-1:0] top = row_pair_reg[(row*CORE_COLS+col)*PAIR_W+:PAIR_W];
        wire [PAIR_W-1:0] bottom = row_pair_reg[((row+1)*CORE_COLS+col)*PAIR_W+:PAIR_W];
        wire [PAIR_W-1:0] left = col_pair_reg[(row*SAT_COLS+col)*PAIR_W+:PAIR_W];
        wire [PAIR_W-1:0] right = col_pair_reg[(row*SAT_COLS+col+1)*PAIR_W+:PAIR_W];
        wire top_below_bottom = below_pair(top, bottom);
        wire top_below_left = below_pair(top, left);
        wire top_below_right = below_pair(top, right);
        wire bottom_below_left = below_pair(bottom, left);
        wire bottom_below_right = below_pair(bottom, right);
        wire left_below_right = below_pair(left, right);
        wire pick_top = ~top_below_bottom & ~top_below_left & ~top_below_right;
        wire pick_bottom = top_below_bottom & ~bottom_below_left & ~bottom_below_right;
        wire pick_left = top_below_left & bottom_below_left & ~left_below_right;
        wire pick_right = top_below_right & bottom_below_right & left_below_right;

        assign anchor_had_core_next[POS*CORE_W+:CORE_W] = had_core_reg[SPAN_AT*CORE_W+:CORE_W];
        assign em_ring_next[POS*RING_W+:RING_W] = em_window_reg[POS*RING_W+:RING_W] -
            {{RING_W - CORE_W{1'b0}}, em_core_reg[SPAN_AT*CORE_W+:CORE_W]};
        assign had_ring_next[POS*RING_W+:RING_W] = had_window_reg[POS*RING_W+:RING_W] -
            {{RING_W - CORE_W{1'b0}}, had_core_reg[SPAN_AT*CORE_W+:CORE_W]};
        assign em_cluster_next[POS*EC_W+:EC_W] = ({PAIR_W{pick_top}} & top) |
            ({PAIR_W{pick_bottom}} & bottom) | ({PAIR_W{pick_left}} & left) |
            ({PAIR_W{pick_right}} & right);
      end
    end
  endgenerate

  // Register the stages
  always @(posedge clk) begin
    row_strip_reg        <= row_strip_next;
    em_core_strip_reg    <= em_core_strip_next;
    had_core_strip_reg   <= had_core_strip_next;
    em_window_strip_reg  <= em_window_strip_next;
    had_window_strip_reg <= had_window_strip_next;
    em_core_reg          <= em_core_next;
    had_core_reg         <= had_core_next;
    em_window_reg        <= em_window_next;
    had_window_reg       <= had_window_next;
    row_pair_reg         <= row_pair_next;
    col_pair_reg         <= col_pair_next;
    roi_sum_reg          <= roi_sum_next;
    anchor_had_core_reg  <= anchor_had_core_next;
    em_ring_reg          <= em_ring_next;
    had_ring_reg         <= had_ring_next;
    em_cluster_reg       <= em_cluster_next;
  end

  assign m_tok         = tok_reg[STAGES-1];
  assign m_roi_sum     = roi_sum_reg;
  assign m_had_core    = anchor_had_core_reg;
  assign m_em_ring     = em_ring_reg;
  assign m_had_ring    = had_ring_reg;
  assign m_em_cluster  = em_cluster_reg;
  assign m_core_em_sat = em_sat_reg[STAGES-1];
  assign m_core_sat    = sat_reg[STAGES-1];
  assign m_window_bad  = bad_reg[STAGES-1];

endmodule
