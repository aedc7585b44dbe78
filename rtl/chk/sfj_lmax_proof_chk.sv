// Local maxima proof properties
`include "sfj_defs.vh"

module sfj_lmax_proof_chk (
    input logic                                                clk,
    input logic                                                rst_n,
    input logic [                              `SFJ_TOK_W-1:0] s_tok,
    input logic [`SFJ_SIZES*`SFJ_GROUP_WINDOWS*`SFJ_SUM_W-1:0] s_sum,
    input logic [            `SFJ_GROUP_WINDOWS*`SFJ_ET_W-1:0] s_center_et,
    input logic [           `SFJ_SIZES*`SFJ_GROUP_WINDOWS-1:0] s_seed,
    input logic [              `SFJ_SIZES*`SFJ_GROUP_CORE-1:0] m_cand
);

  // Hold off checks in the last clock of a reset
  // disable iff reads rst_n after the clock edge, so an attempt that starts
  // in the last reset clock would see state that the reset has just cleared.
  logic rst_n_past;
  always_ff @(posedge clk) rst_n_past <= rst_n;

  localparam int XNUM_W = `SFJ_XNUM_W;
  localparam int TAG_W = 1 + 4 + XNUM_W;
  localparam int SIZES = `SFJ_SIZES;
  localparam int CORE = `SFJ_GROUP_CORE;
  localparam int COLS = `SFJ_CORE_COLS;
  localparam int ROWS = `SFJ_GROUP_ROWS;
  localparam int REACH = 2;
  localparam int TAIL = REACH * COLS;
  localparam int LAG = `SFJ_LAT_LMAX + 1;
  localparam int SUM_W = `SFJ_SUM_W;
  localparam int ET_W = `SFJ_ET_W;
  localparam int KEY_W = SUM_W + ET_W;
  localparam int WINDOWS = `SFJ_GROUP_WINDOWS;
  localparam int WIN_COLS = `SFJ_WIN_COLS;
  localparam int WIN_FIRST = `SFJ_WIN_FIRST;
  localparam int CORE_FIRST = `SFJ_CORE_FIRST;
  localparam int CORE_LAST = `SFJ_CORE_LAST;
  localparam logic [3:0] LAST_GROUP = 4'(`SFJ_GROUPS - 1);
  localparam int SIDE = 2 * REACH + 1;
  localparam int EARLY = LAG - 1;
  localparam int LATE = LAG - 2;

  // Delay valid, gvalid, group and crossing number of the input tokens
  // Row group j leaves two clocks after window group j entered, so at the
  // output entry LATE holds the token of window group j and entry EARLY
  // that of window group j-1. Reset clears the line.
  wire [TAG_W-1:0] tag = {s_tok[`SFJ_TOK_GVALID], s_tok[`SFJ_TOK_GROUP], s_tok[`SFJ_TOK_XNUM]};
  logic [TAG_W-1:0] tag_line[LAG];
  logic [LAG-1:0] valid_line;

  always_ff @(posedge clk) begin
    tag_line[0]   <= rst_n ? tag : '0;
    valid_line[0] <= rst_n & s_tok[`SFJ_TOK_VALID];
    for (int i = 1; i < LAG; i++) begin
      tag_line[i]   <= rst_n ? tag_line[i-1] : '0;
      valid_line[i] <= rst_n & valid_line[i-1];
    end
  end

  // Link window group j to window group j-1 of the same crossing
  // Window group -1 is 4'hF, so the 4-bit sum links it to window group 0.
  function automatic logic follows(input logic [TAG_W-1:0] later, input logic [TAG_W-1:0] earlier);
    return later[TAG_W-1] && earlier[TAG_W-1] && (later[XNUM_W-1:0] == earlier[XNUM_W-1:0]) &&
        (later[XNUM_W+:4] == earlier[XNUM_W+:4] + 4'd1);
  endfunction

  // Find whether a row group is decided
  // Row group j is decided when window groups j-1 and j arrived in
  // consecutive clocks of one crossing and j is 0 to 9. Rows outside rows 0
  // to 39 do not exist, so group 0 has no rows above and group 9 none below.
  wire [3:0] group_now = tag_line[LATE][XNUM_W+:4];
  wire decided = valid_line[LATE] && follows(
      tag_line[LATE], tag_line[EARLY]
  ) && (group_now <= LAST_GROUP);
  wire has_above = group_now != 4'd0;
  wire has_below = group_now != LAST_GROUP;
  logic decided_last;

  always_ff @(posedge clk) decided_last <= rst_n & decided;

  wire linked = decided && decided_last;

  // Delay window sums, central ET and seeds
  logic [LAG-1:0][SIZES*WINDOWS*SUM_W-1:0] sum_line;
  logic [LAG-1:0][WINDOWS*ET_W-1:0] et_line;
  logic [LAG-1:0][SIZES*WINDOWS-1:0] seed_line;

  always_ff @(posedge clk) begin
    sum_line[0]  <= s_sum;
    et_line[0]   <= s_center_et;
    seed_line[0] <= s_seed;
    for (int i = 1; i < LAG; i++) begin
      sum_line[i]  <= sum_line[i-1];
      et_line[i]   <= et_line[i-1];
      seed_line[i] <= seed_line[i-1];
    end
  end

  // Check each size
  for (genvar s = 0; s < SIZES; s++) begin : g_size
    wire  [CORE-1:0] cand = m_cand[s*CORE+:CORE];
    logic [CORE-1:0] cand_last;
    logic [CORE-1:0] crowded;
    logic [TAIL-1:0] crowded_across;

    always_ff @(posedge clk) cand_last <= cand;

    // Find candidates of one group within 2 rows and 2 columns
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

    a_proof_spaced :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) crowded == '0)
    else sfj_chk_pkg::assertion_failed($sformatf("%m"));

    a_proof_spaced_across :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) linked |-> (crowded_across == '0))
    else sfj_chk_pkg::assertion_failed($sformatf("%m"));

    // Apply the rule of the local maximum with plain key comparisons
    // Rows 0 to 3 of the decided group and their neighbours two rows away
    // are span rows 2 to 5 and 0 to 7 of the two window groups.
    logic [CORE-1:0] expected;

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = CORE_FIRST; col <= CORE_LAST; col++) begin : g_col
        localparam int POS = row * COLS + col - CORE_FIRST;
        localparam int SPAN = row + REACH;
        localparam int WIN = (SPAN % ROWS) * WIN_COLS + col - WIN_FIRST;
        localparam int LINE = SPAN < ROWS ? EARLY : LATE;
        wire [KEY_W-1:0] centre = {
          sum_line[LINE][(s*WINDOWS+WIN)*SUM_W+:SUM_W], et_line[LINE][WIN*ET_W+:ET_W]
        };
        wire [SIDE*SIDE-1:0] allowed;

        for (genvar row_step = -REACH; row_step <= REACH; row_step++) begin : g_dr
          for (genvar col_step = -REACH; col_step <= REACH; col_step++) begin : g_dc
            localparam int BIT = (row_step + REACH) * SIDE + col_step + REACH;
            localparam int NROW = row + row_step;
            localparam int NSPAN = NROW + REACH;
            localparam int NWIN = (NSPAN % ROWS) * WIN_COLS + col + col_step - WIN_FIRST;
            localparam int NLINE = NSPAN < ROWS ? EARLY : LATE;
            wire [KEY_W-1:0] other = {
              sum_line[NLINE][(s*WINDOWS+NWIN)*SUM_W+:SUM_W], et_line[NLINE][NWIN*ET_W+:ET_W]
            };
            wire other_seed = seed_line[NLINE][s*WINDOWS+NWIN];
            wire other_exists = NROW < 0 ? has_above : NROW >= ROWS ? has_below : 1'b1;

            if ((row_step == 0) && (col_step == 0)) begin : g_centre
              assign allowed[BIT] = seed_line[LINE][s*WINDOWS+WIN];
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

    a_proof_order :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) cand == expected)
    else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  end

endmodule

bind sfj_lmax sfj_lmax_proof_chk u_sfj_lmax_proof_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .s_tok      (s_tok),
    .s_sum      (s_sum),
    .s_center_et(s_center_et),
    .s_seed     (s_seed),
    .m_cand     (m_cand)
);
