// Local maxima spacing proof harness
`include "sfj_defs.vh"

module lmax_spacing_fv #(
    parameter int SUM_BITS = `SFJ_SUM_W,
    parameter int ET_BITS  = `SFJ_ET_W
) (
    input logic                                                clk,
    input logic                                                rst_n,
    input logic [                              `SFJ_TOK_W-1:0] s_tok,
    input logic [`SFJ_SIZES*`SFJ_GROUP_WINDOWS*`SFJ_SUM_W-1:0] s_sum,
    input logic [           `SFJ_SIZES*`SFJ_GROUP_WINDOWS-1:0] s_hsat,
    input logic [           `SFJ_SIZES*`SFJ_GROUP_WINDOWS-1:0] s_hbad,
    input logic [            `SFJ_GROUP_WINDOWS*`SFJ_ET_W-1:0] s_center_et,
    input logic [           `SFJ_SIZES*`SFJ_GROUP_WINDOWS-1:0] s_seed
);

  localparam int XNUM_W = `SFJ_XNUM_W;
  localparam int TAG_W = 1 + 4 + XNUM_W;
  localparam int SIZES = `SFJ_SIZES;
  localparam int SUM_W = `SFJ_SUM_W;
  localparam int ET_W = `SFJ_ET_W;
  localparam int WINDOWS = `SFJ_GROUP_WINDOWS;
  localparam int CORE = `SFJ_GROUP_CORE;
  localparam int COLS = `SFJ_CORE_COLS;
  localparam int ROWS = `SFJ_GROUP_ROWS;
  localparam int REACH = 2;
  localparam int TAIL = REACH * COLS;
  localparam int LAG = `SFJ_LAT_LMAX + 1;
  localparam int LINE = 2 * LAG;

  wire [SIZES*CORE-1:0] m_cand;

  sfj_lmax dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_tok      (s_tok),
      .s_sum      (s_sum),
      .s_hsat     (s_hsat),
      .s_hbad     (s_hbad),
      .s_center_et(s_center_et),
      .s_seed     (s_seed),
      .m_tok      (),
      .m_cand     (m_cand),
      .m_sum      (),
      .m_hsat     (),
      .m_hbad     ()
  );

  // Narrow the keys of size 0
  // The three sizes are instances of one module, and the decisions of
  // sizes 1 and 2 are left unobserved, so Yosys drops them.
  always_comb begin
    for (int w = 0; w < WINDOWS; w++) begin
      assume (32'(s_sum[w*SUM_W+:SUM_W]) < (32'd1 << SUM_BITS));
      assume (32'(s_center_et[w*ET_W+:ET_W]) < (32'd1 << ET_BITS));
    end
  end

  // Follow the timing frame at the unit input
  // A crossing is 12 tokens in consecutive clocks with slots 0 to 11 and
  // one crossing number, and slots 1 to 11 carry window groups -1 to 9
  // (window group -1 as 4'hF). Between
  // crossings any number of clocks carry no valid token. After a reset the
  // next valid token starts a crossing. The crossing number of a new
  // crossing is free, so crossings may repeat or skip numbers.
  wire valid = s_tok[`SFJ_TOK_VALID];
  wire first = s_tok[`SFJ_TOK_FIRST];
  wire gvalid = s_tok[`SFJ_TOK_GVALID];
  wire [3:0] slot = s_tok[`SFJ_TOK_SLOT];
  wire [3:0] group = s_tok[`SFJ_TOK_GROUP];
  wire [XNUM_W-1:0] xnum = s_tok[`SFJ_TOK_XNUM];

  logic in_crossing = 1'b0;
  logic [3:0] next_slot = 4'd0;
  logic [XNUM_W-1:0] crossing_xnum = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_crossing <= 1'b0;
    end else if (valid) begin
      in_crossing   <= slot != 4'd11;
      next_slot     <= slot + 4'd1;
      crossing_xnum <= xnum;
    end
  end

  always_comb begin
    if (rst_n) begin
      if (in_crossing) begin
        assume (valid && !first && (slot == next_slot) && (xnum == crossing_xnum));
      end else if (valid) begin
        assume (first && (slot == 4'd0));
      end
      if (valid) begin
        assume (gvalid == ((slot >= 4'd1) && (slot <= 4'd11)));
        if (gvalid) assume (group == slot - 4'd2);
      end else begin
        assume (!gvalid);
      end
    end
  end

  // Delay gvalid, group and crossing number of the input tokens
  // Row group j leaves two clocks after window group j entered, so the
  // output of clock t belongs to the tokens at the input in t-2 and t-3.
  // Reset clears the line.
  wire [TAG_W-1:0] tag = {gvalid, group, xnum};
  logic [TAG_W-1:0] tag_line[LINE];
  logic [CORE-1:0] cand_line[LAG];

  always_ff @(posedge clk) begin
    tag_line[0]  <= rst_n ? tag : '0;
    for (int i = 1; i < LINE; i++) tag_line[i] <= rst_n ? tag_line[i-1] : '0;
    cand_line[0] <= m_cand[0+:CORE];
    for (int i = 1; i < LAG; i++) cand_line[i] <= cand_line[i-1];
  end

  // Find the row group decided from the window groups of entries i and i+1
  // Window group -1 is 4'hF, so the 4-bit sum links it to window group 0.
  function automatic logic decided_at(input int i);
    return tag_line[i][TAG_W-1] && tag_line[i+1][TAG_W-1] &&
        (tag_line[i][XNUM_W-1:0] == tag_line[i+1][XNUM_W-1:0]) &&
        (tag_line[i][XNUM_W+:4] == tag_line[i+1][XNUM_W+:4] + 4'd1) &&
        (tag_line[i][XNUM_W+:4] <= 4'(`SFJ_GROUPS - 1));
  endfunction

  wire [CORE-1:0] cand = m_cand[0+:CORE];
  wire [CORE-1:0] cand_last = cand_line[0];
  wire linked = decided_at(LAG - 2) && decided_at(LAG - 1);

  // Find candidates of one group within 2 rows and 2 columns
  logic [CORE-1:0] crowded;

  for (genvar a = 0; a < CORE; a++) begin : g_within
    logic [CORE-1:0] near;
    for (genvar b = 0; b < CORE; b++) begin : g_other
      localparam int ROW_STEP = b / COLS - a / COLS;
      localparam int COL_STEP = b % COLS - a % COLS;
      if ((b > a) && (ROW_STEP <= REACH) && (COL_STEP <= REACH) && (COL_STEP >= -REACH)) begin : g_near
        assign near[b] = cand[b];
      end else begin : g_far
        assign near[b] = 1'b0;
      end
    end
    assign crowded[a] = cand[a] && (near != '0);
  end

  // Find candidates within 2 rows and 2 columns across a group boundary
  // Rows 2 and 3 of the earlier group lie 2 and 1 rows above row 0 of the
  // later one.
  logic [TAIL-1:0] crowded_across;

  for (genvar a = 0; a < TAIL; a++) begin : g_across
    logic [TAIL-1:0] near;
    for (genvar b = 0; b < TAIL; b++) begin : g_other
      localparam int ROW_STEP = b / COLS + ROWS - (a / COLS + ROWS - REACH);
      localparam int COL_STEP = b % COLS - a % COLS;
      if ((ROW_STEP <= REACH) && (COL_STEP <= REACH) && (COL_STEP >= -REACH)) begin : g_near
        assign near[b] = cand[b];
      end else begin : g_far
        assign near[b] = 1'b0;
      end
    end
    assign crowded_across[a] = cand_last[(ROWS-REACH)*COLS+a] && (near != '0);
  end

  // Start checking after the first reset
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) started <= 1'b1;
  end

  always_comb begin
    if (started) begin
      assert (crowded == '0);
      if (linked) assert (crowded_across == '0);
    end
  end

  // Reach the boundary cases
  // The first cover puts candidates on both sides of a group boundary. The
  // second puts one in the last row of group 9 and one in the same column
  // of row 0 of group 0 of a crossing that follows at once, which only the
  // restart at a new crossing allows.
  wire [COLS-1:0] row_first = cand[0+:COLS];
  wire [COLS-1:0] row_last_before = cand_line[LAG-1][(ROWS-1)*COLS+:COLS];
  wire [TAG_W-1:0] tag_now = tag_line[LAG-2];
  wire [TAG_W-1:0] tag_before = tag_line[LAG+1];
  wire back_to_back = decided_at(LAG - 2) && (tag_now[XNUM_W+:4] == 4'd0) && decided_at(LAG + 1) &&
      (tag_before[XNUM_W+:4] == 4'd9);

  always_comb begin
    if (started) begin
      cover (linked && (cand_last[(ROWS-1)*COLS+:COLS] != '0) && (row_first != '0));
      cover (back_to_back && ((row_first & row_last_before) != '0));
    end
  end

endmodule
