// Local maxima order proof harness
`include "sfj_defs.vh"

module lmax_order_fv #(
    parameter logic [`SFJ_SUM_W+`SFJ_ET_W-1:0] KEY_FREE = '1,
    parameter int                             ROW_FIRST = 0,
    parameter int                             ROW_LAST = `SFJ_GROUP_ROWS - 1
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
  localparam int KEY_W = SUM_W + ET_W;
  localparam int WINDOWS = `SFJ_GROUP_WINDOWS;
  localparam int CORE = `SFJ_GROUP_CORE;
  localparam int ROWS = `SFJ_GROUP_ROWS;
  localparam int WIN_COLS = `SFJ_WIN_COLS;
  localparam int WIN_FIRST = `SFJ_WIN_FIRST;
  localparam int CORE_COLS = `SFJ_CORE_COLS;
  localparam int CORE_FIRST = `SFJ_CORE_FIRST;
  localparam int CORE_LAST = `SFJ_CORE_LAST;
  localparam logic [3:0] LAST_GROUP = 4'(`SFJ_GROUPS - 1);
  localparam int REACH = 2;
  localparam int SIDE = 2 * REACH + 1;
  localparam int LAG = `SFJ_LAT_LMAX + 1;

  localparam logic [SUM_W-1:0] SUM_FREE = KEY_FREE[KEY_W-1:ET_W];
  localparam logic [ET_W-1:0] ET_FREE = KEY_FREE[ET_W-1:0];

  // Hold the key bits outside KEY_FREE at zero
  // The bits are cleared on the way into the unit rather than assumed zero,
  // so that Yosys removes them from the comparisons. Only size 0 is
  // observed, and the three sizes are instances of one module, so Yosys
  // drops the decisions of sizes 1 and 2.
  wire [SIZES*WINDOWS*SUM_W-1:0] sum_held;
  wire [WINDOWS*ET_W-1:0] et_held;
  wire [WINDOWS*KEY_W-1:0] keys;

  assign sum_held[SIZES*WINDOWS*SUM_W-1:WINDOWS*SUM_W] = s_sum[SIZES*WINDOWS*SUM_W-1:WINDOWS*SUM_W];

  for (genvar w = 0; w < WINDOWS; w++) begin : g_key
    assign sum_held[w*SUM_W+:SUM_W] = s_sum[w*SUM_W+:SUM_W] & SUM_FREE;
    assign et_held[w*ET_W+:ET_W] = s_center_et[w*ET_W+:ET_W] & ET_FREE;
    assign keys[w*KEY_W+:KEY_W] = {sum_held[w*SUM_W+:SUM_W], et_held[w*ET_W+:ET_W]};
  end

  wire [SIZES*CORE-1:0] m_cand;

  sfj_lmax dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_tok      (s_tok),
      .s_sum      (sum_held),
      .s_hsat     (s_hsat),
      .s_hbad     (s_hbad),
      .s_center_et(et_held),
      .s_seed     (s_seed),
      .m_tok      (),
      .m_cand     (m_cand),
      .m_sum      (),
      .m_hsat     (),
      .m_hbad     ()
  );

  // Follow the timing frame at the unit input
  // A crossing is 12 tokens in consecutive clocks with slots 0 to 11 and
  // one crossing number, and slots 1 to 11 carry window groups -1 to 9
  // (window group -1 as 4'hF). Between
  // crossings any number of clocks carry no valid token. After a reset the
  // next valid token starts a crossing.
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

  // Delay tags, keys and seeds of size 0
  // Entry i holds the input of i+1 clocks ago, so at the output entry LATE
  // holds window group j and entry EARLY window group j-1 of the decided
  // row group j. Reset clears the tags. The lines are packed so that Yosys
  // keeps them as registers, not as memories with thousands of read ports.
  localparam int EARLY = LAG - 1;
  localparam int LATE = LAG - 2;

  wire [TAG_W-1:0] tag = {gvalid, group, xnum};
  logic [LAG-1:0][TAG_W-1:0] tag_line;
  logic [LAG-1:0][WINDOWS*KEY_W-1:0] key_line;
  logic [LAG-1:0][WINDOWS-1:0] seed_line;

  always_ff @(posedge clk) begin
    tag_line[0]  <= rst_n ? tag : '0;
    key_line[0]  <= keys;
    seed_line[0] <= s_seed[0+:WINDOWS];
    for (int i = 1; i < LAG; i++) begin
      tag_line[i]  <= rst_n ? tag_line[i-1] : '0;
      key_line[i]  <= key_line[i-1];
      seed_line[i] <= seed_line[i-1];
    end
  end

  // Apply the rule of the local maximum
  // Row group j is decided when window groups j-1 and j of one crossing
  // arrived in consecutive clocks. Its rows 0 to 3 are span rows 2 to 5 of
  // the two window groups, and its neighbours lie in span rows 0 to 7. Rows
  // above group 0 and below group 9 do not exist, whatever their inputs.
  wire [TAG_W-1:0] tag_now = tag_line[LATE];
  wire [TAG_W-1:0] tag_held = tag_line[EARLY];
  wire [3:0] group_now = tag_now[XNUM_W+:4];
  wire decided = tag_now[TAG_W-1] && tag_held[TAG_W-1] &&
      (tag_now[XNUM_W-1:0] == tag_held[XNUM_W-1:0]) &&
      (group_now == tag_held[XNUM_W+:4] + 4'd1) && (group_now <= LAST_GROUP);
  wire has_above = group_now != 4'd0;
  wire has_below = group_now != LAST_GROUP;

  logic [CORE-1:0] expected;

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    for (genvar col = CORE_FIRST; col <= CORE_LAST; col++) begin : g_col
      localparam int POS = row * CORE_COLS + col - CORE_FIRST;
      localparam int SPAN = row + REACH;
      localparam int WIN = (SPAN % ROWS) * WIN_COLS + col - WIN_FIRST;
      localparam int LINE = SPAN < ROWS ? EARLY : LATE;
      wire [KEY_W-1:0] centre = key_line[LINE][WIN*KEY_W+:KEY_W];
      wire [SIDE*SIDE-1:0] allowed;

      for (genvar row_step = -REACH; row_step <= REACH; row_step++) begin : g_dr
        for (genvar col_step = -REACH; col_step <= REACH; col_step++) begin : g_dc
          localparam int BIT = (row_step + REACH) * SIDE + col_step + REACH;
          localparam int NROW = row + row_step;
          localparam int NSPAN = NROW + REACH;
          localparam int NWIN = (NSPAN % ROWS) * WIN_COLS + col + col_step - WIN_FIRST;
          localparam int NLINE = NSPAN < ROWS ? EARLY : LATE;
          wire [KEY_W-1:0] other = key_line[NLINE][NWIN*KEY_W+:KEY_W];
          wire other_seed = seed_line[NLINE][NWIN];
          wire other_exists = NROW < 0 ? has_above : NROW >= ROWS ? has_below : 1'b1;

          if ((row_step == 0) && (col_step == 0)) begin : g_centre
            assign allowed[BIT] = seed_line[LINE][WIN];
          end else if ((row_step < 0) || ((row_step == 0) && (col_step < 0))) begin : g_earlier
            assign allowed[BIT] = !other_exists || !other_seed || (centre > other);
          end else begin : g_later
            assign allowed[BIT] = !other_exists || !other_seed || (centre >= other);
          end
        end
      end

      assign expected[POS] = decided && (&allowed);
    end
  end

  // Start checking after the first reset
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) started <= 1'b1;
  end

  // Compare the rows of the task
  // A task can take some rows only, so that Yosys drops the positions it
  // does not observe and the proof can be split.
  localparam int FIRST_POS = ROW_FIRST * CORE_COLS;
  localparam int CHECKED = (ROW_LAST - ROW_FIRST + 1) * CORE_COLS;

  always_comb begin
    if (started) assert (m_cand[FIRST_POS+:CHECKED] == expected[FIRST_POS+:CHECKED]);
  end

  // Reach a tie decided in each part of the key
  // Part 0 holds ET bits 0 to 6, part 1 ET bits 7 to 9 and sum bits 0 to
  // 3, part 2 sum bits 4 to 10 and part 3 sum bits 11 to 16. The covers
  // put a candidate beside a seed-passing neighbour whose key equals the
  // centre's above the named part and differs inside it.
  localparam int PART_W = 7;
  localparam int CENTRE = (1 + REACH) * WIN_COLS + 8 - WIN_FIRST;
  localparam int BESIDE = CENTRE - 1;
  wire [KEY_W-1:0] centre_key = key_line[EARLY][CENTRE*KEY_W+:KEY_W];
  wire [KEY_W-1:0] beside_key = key_line[EARLY][BESIDE*KEY_W+:KEY_W];
  wire beside_seed = seed_line[EARLY][BESIDE];
  wire centre_cand = m_cand[1*CORE_COLS+8-CORE_FIRST];

  for (genvar part = 0; part < 4; part++) begin : g_part
    localparam int LOW = part * PART_W;
    localparam int HIGH = part == 3 ? KEY_W - 1 : LOW + PART_W - 1;
    wire above_equal = (part == 3) || ((centre_key >> (HIGH + 1)) == (beside_key >> (HIGH + 1)));
    wire inside_differs = centre_key[HIGH:LOW] != beside_key[HIGH:LOW];

    always_comb begin
      if (started) cover (centre_cand && beside_seed && above_equal && inside_differs);
    end
  end

endmodule
