// Local maxima unit testbench
`include "sfj_defs.vh"

module tb_lmax;

  localparam int SIZES = `SFJ_SIZES;
  localparam int ROWS = `SFJ_ROWS;
  localparam int COLS = `SFJ_COLS;
  localparam int WIN_FIRST = `SFJ_WIN_FIRST;
  localparam int WIN_COLS = `SFJ_WIN_COLS;
  localparam int CORE_FIRST = `SFJ_CORE_FIRST;
  localparam int CORE_COLS = `SFJ_CORE_COLS;
  localparam int SUM_W = `SFJ_SUM_W;
  localparam int ET_W = `SFJ_ET_W;
  localparam int TOK_W = `SFJ_TOK_W;
  localparam int WINDOWS = `SFJ_GROUP_WINDOWS;
  localparam int CORE = `SFJ_GROUP_CORE;
  localparam int LATENCY = `SFJ_LAT_LMAX;
  localparam int MIN_CROSSINGS = 400;
  localparam int MIN_CHECKS = 1000000;
  localparam int MAX_REPORTS = 30;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;

  logic [TOK_W-1:0] s_tok;
  logic [SIZES*WINDOWS*SUM_W-1:0] s_sum;
  logic [SIZES*WINDOWS-1:0] s_hsat;
  logic [SIZES*WINDOWS-1:0] s_hbad;
  logic [WINDOWS*ET_W-1:0] s_center_et;
  logic [SIZES*WINDOWS-1:0] s_seed;
  wire [TOK_W-1:0] m_tok;
  wire [SIZES*CORE-1:0] m_cand;
  wire [SIZES*CORE*SUM_W-1:0] m_sum;
  wire [SIZES*CORE-1:0] m_hsat;
  wire [SIZES*CORE-1:0] m_hbad;

  sfj_lmax dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_tok      (s_tok),
      .s_sum      (s_sum),
      .s_hsat     (s_hsat),
      .s_hbad     (s_hbad),
      .s_center_et(s_center_et),
      .s_seed     (s_seed),
      .m_tok      (m_tok),
      .m_cand     (m_cand),
      .m_sum      (m_sum),
      .m_hsat     (m_hsat),
      .m_hbad     (m_hbad)
  );

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Random numbers
  // A bench-local generator gives the same stimulus in every simulator.
  logic [63:0] rng_state;

  function automatic int unsigned rnd32();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state[47:16];
  endfunction

  function automatic int unsigned rnd(input int unsigned range);
    return rnd32() % range;
  endfunction

  function automatic logic rbit();
    return rnd32() % 2 == 1;
  endfunction

  // Crossing under test
  logic [SUM_W-1:0] win_sum[SIZES][ROWS][COLS];
  logic [ET_W-1:0] center_et[ROWS][COLS];
  logic seed_pass[SIZES][ROWS][COLS];
  logic has_sat[SIZES][ROWS][COLS];
  logic has_bad[SIZES][ROWS][COLS];
  logic expect_cand[SIZES][ROWS][COLS];
  logic seen_cand[SIZES][ROWS][COLS];

  int unsigned tower[ROWS][COLS];
  logic tower_bad[ROWS][COLS];

  // Check counters
  int unsigned checks = 0;
  int unsigned errors = 0;
  int unsigned failures;
  int unsigned crossings = 0;
  int unsigned candidates = 0;
  int unsigned full_groups = 0;
  localparam int MIN_CUTS = 60;
  localparam int MIN_RESETS = 20;
  localparam int MIN_UNLINKED = 10;
  localparam int CUT_FORMS = 3;
  int unsigned cut_count[CUT_FORMS];
  int unsigned reset_clocks = 0;
  int unsigned unlinked = 0;
  localparam int KINDS_STIMULUS = 9;
  int unsigned kind_count[KINDS_STIMULUS];
  string test_name;

  // Errors by kind and size, a few printed of each
  localparam int KINDS = 5;
  int unsigned kind_errors[KINDS][SIZES + 1];
  string kind_name[KINDS] = '{"token", "candidate", "sum", "flags", "invariant"};

  task automatic fail(input int kind, input int size, input string text);
    errors++;
    kind_errors[kind][size]++;
    if (kind_errors[kind][size] <= MAX_REPORTS / 6)
      $display("ERROR: tb_lmax: clock %0d: %s", cycle, text);
  endtask

  // Build windows from a tower map
  // Rows clip at the η edges, and the columns of a window around 4 to 23
  // always lie inside the sector.
  task automatic windows_from_towers(input int unsigned seed_thr[SIZES]);
    for (int s = 0; s < SIZES; s++) begin
      int h = s + 2;
      for (int r = 0; r < ROWS; r++) begin
        for (int c = WIN_FIRST; c < WIN_FIRST + WIN_COLS; c++) begin
          int unsigned sum = 0;
          logic sat = 1'b0;
          logic bad = 1'b0;
          for (int rr = r - h; rr <= r + h; rr++) begin
            if (rr < 0 || rr >= ROWS) continue;
            for (int cc = c - h; cc <= c + h; cc++) begin
              sum += tower[rr][cc];
              if (tower[rr][cc] == 1023) sat = 1'b1;
              if (tower_bad[rr][cc]) bad = 1'b1;
            end
          end
          win_sum[s][r][c] = sum[SUM_W-1:0];
          has_sat[s][r][c] = sat;
          has_bad[s][r][c] = bad;
          seed_pass[s][r][c] = (tower[r][c] >= seed_thr[s]);
        end
      end
    end
    for (int r = 0; r < ROWS; r++)
    for (int c = WIN_FIRST; c < WIN_FIRST + WIN_COLS; c++) center_et[r][c] = tower[r][c][ET_W-1:0];
  endtask

  task automatic clear_towers();
    for (int r = 0; r < ROWS; r++)
    for (int c = 0; c < COLS; c++) begin
      tower[r][c] = 0;
      tower_bad[r][c] = 1'b0;
    end
  endtask

  task automatic add_jet(input int row, input int col, input int unsigned peak, input int spread);
    for (int dr = -spread; dr <= spread; dr++)
    for (int dc = -spread; dc <= spread; dc++) begin
      int r = row + dr;
      int c = col + dc;
      int unsigned et;
      if (r < 0 || r >= ROWS || c < 0 || c >= COLS) continue;
      et = peak >> (2 * ((dr < 0 ? -dr : dr) + (dc < 0 ? -dc : dc)));
      et = et + tower[r][c];
      tower[r][c] = (et > 1023) ? 1023 : et;
    end
  endtask

  // Fill one crossing
  // Kinds: 0 jets over noise, 1 lone towers, 2 narrow key range with many
  // ties, 3 one flat plateau, 4 full-scale keys, 5 seed-failing neighbours,
  // 6 jets at the η edges over pileup, 7 random bits everywhere, 8 a grid
  // of lone towers 3 apart that fills groups 0, 3, 6 and 9 with 12 each.
  task automatic make_crossing(input int kind);
    int unsigned seed_thr[SIZES];
    clear_towers();
    for (int s = 0; s < SIZES; s++) seed_thr[s] = 1 + rnd(20);
    case (kind)
      0: begin
        for (int r = 0; r < ROWS; r++)
        for (int c = 0; c < COLS; c++) begin
          tower[r][c] = (rnd(4) == 0) ? rnd(6) : 0;
          tower_bad[r][c] = (rnd(200) == 0);
        end
        repeat (1 + rnd(12)) add_jet(rnd(ROWS), rnd(COLS), 20 + rnd(1004), rnd(3));
        if (rnd(4) == 0) tower[rnd(ROWS)][rnd(COLS)] = 1023;
      end
      1: begin
        repeat (1 + rnd(6)) begin
          int r = rnd(5) == 0 ? (rnd(2) == 0 ? rnd(2) : ROWS - 1 - rnd(2)) : rnd(ROWS);
          tower[r][rnd(COLS)] = (rnd(3) == 0) ? 1023 : 1 + rnd(1023);
        end
        tower[20][12] = 1023;
      end
      3: begin
        int unsigned level = 1 + rnd(40);
        int r0 = rnd(ROWS - 6);
        int c0 = rnd(COLS - 6);
        int height = 3 + rnd(8);
        int width = 3 + rnd(8);
        for (int r = r0; r < r0 + height && r < ROWS; r++)
        for (int c = c0; c < c0 + width && c < COLS; c++) tower[r][c] = level;
        for (int s = 0; s < SIZES; s++) seed_thr[s] = rnd(2) == 0 ? level : 0;
      end
      5: begin
        for (int r = 0; r < ROWS; r++)
        for (int c = 0; c < COLS; c++) tower[r][c] = rnd(3) == 0 ? rnd(8) : 0;
        repeat (2 + rnd(8)) add_jet(rnd(ROWS), rnd(COLS), 30 + rnd(200), 1 + rnd(2));
        for (int s = 0; s < SIZES; s++) seed_thr[s] = 20 + rnd(60);
      end
      6: begin
        int unsigned pileup = 1 + rnd(10);
        for (int r = 0; r < ROWS; r++)
        for (int c = 0; c < COLS; c++) tower[r][c] = pileup + rnd(3);
        repeat (2 + rnd(6)) begin
          int r;
          case (rnd(4))
            0: r = 0;
            1: r = 1;
            2: r = ROWS - 2;
            default: r = ROWS - 1;
          endcase
          add_jet(r, rnd(COLS), 50 + rnd(974), rnd(2));
        end
        for (int s = 0; s < SIZES; s++) seed_thr[s] = pileup + 3 + rnd(30);
      end
      8: begin
        for (int r = 0; r < ROWS; r += 3)
        for (int c = CORE_FIRST; c <= CORE_FIRST + CORE_COLS - 1; c += 3) tower[r][c] = 1 + rnd(1023);
        for (int s = 0; s < SIZES; s++) seed_thr[s] = 1;
      end
      default: ;
    endcase
    windows_from_towers(seed_thr);

    // Overwrite the keys of the kinds that are not built from towers
    if (kind == 2 || kind == 4 || kind == 7) begin
      for (int s = 0; s < SIZES; s++)
      for (int r = 0; r < ROWS; r++)
      for (int c = WIN_FIRST; c < WIN_FIRST + WIN_COLS; c++) begin
        case (kind)
          2: begin
            win_sum[s][r][c] = rnd(3);
            seed_pass[s][r][c] = (rnd(10) < 7);
          end
          4: begin
            win_sum[s][r][c] = (rnd(2) == 0) ? 17'h1FFFF : 17'h1FFFF - rnd(2);
            seed_pass[s][r][c] = (rnd(10) < 8);
          end
          default: begin
            win_sum[s][r][c] = rnd32();
            seed_pass[s][r][c] = rbit();
          end
        endcase
        has_sat[s][r][c] = rbit();
        has_bad[s][r][c] = rbit();
      end
      for (int r = 0; r < ROWS; r++)
      for (int c = WIN_FIRST; c < WIN_FIRST + WIN_COLS; c++)
        case (kind)
          2: center_et[r][c] = rbit();
          4: center_et[r][c] = (rnd(2) == 0) ? 10'h3FF : 10'h3FE;
          default: center_et[r][c] = rnd32();
        endcase
    end
  endtask

  // Reference local maxima
  // Brute force over the whole crossing: every core position against its
  // 24 neighbours, with the asymmetric raster order on {W, central ET}.
  task automatic reference_maxima();
    for (int s = 0; s < SIZES; s++)
    for (int r = 0; r < ROWS; r++)
    for (int c = 0; c < COLS; c++) begin
      logic is_max;
      expect_cand[s][r][c] = 1'b0;
      if (c < CORE_FIRST || c >= CORE_FIRST + CORE_COLS) continue;
      if (!seed_pass[s][r][c]) continue;
      is_max = 1'b1;
      for (int dr = -2; dr <= 2; dr++)
      for (int dc = -2; dc <= 2; dc++) begin
        int nr = r + dr;
        int nc = c + dc;
        logic [SUM_W+ET_W-1:0] key;
        logic [SUM_W+ET_W-1:0] neighbour_key;
        logic earlier;
        if (dr == 0 && dc == 0) continue;
        if (nr < 0 || nr >= ROWS) continue;
        if (!seed_pass[s][nr][nc]) continue;
        key = {win_sum[s][r][c], center_et[r][c]};
        neighbour_key = {win_sum[s][nr][nc], center_et[nr][nc]};
        earlier = (nr < r) || (nr == r && nc < c);
        if (earlier && !(key > neighbour_key)) is_max = 1'b0;
        if (!earlier && !(key >= neighbour_key)) is_max = 1'b0;
      end
      expect_cand[s][r][c] = is_max;
    end
  endtask

  // Drive one input slot
  // Slots 1 to 11 carry window groups -1 to 9, window group g holding
  // centre rows 4g+2 to 4g+5. Rows outside 0 to 39 carry seed and central
  // ET zero with random sums and flags, and in a crossing with garbage
  // random seeds and ET too, so that a unit reading them as rows is caught.
  // Each vector is built whole and assigned once, because Verilator loses
  // some nonblocking writes to indexed parts of a vector inside a loop.
  task automatic drive_slot(input logic valid, input int slot, input logic [11:0] xnum,
                            input logic swap, input logic [3:0] spy, input logic garbage);
    logic [TOK_W-1:0] tok;
    logic [SIZES*WINDOWS*SUM_W-1:0] sum;
    logic [SIZES*WINDOWS-1:0] hsat;
    logic [SIZES*WINDOWS-1:0] hbad;
    logic [SIZES*WINDOWS-1:0] seed;
    logic [WINDOWS*ET_W-1:0] et;
    logic gvalid;
    int group;
    tok = '0;
    gvalid = valid && slot >= 1 && slot <= 11;
    group = slot - 2;
    tok[`SFJ_TOK_VALID] = valid;
    tok[`SFJ_TOK_FIRST] = valid && slot == 0;
    tok[`SFJ_TOK_SWAP] = valid && swap;
    tok[`SFJ_TOK_GVALID] = gvalid;
    tok[`SFJ_TOK_SLOT] = valid ? slot[3:0] : 4'd0;
    tok[`SFJ_TOK_GROUP] = gvalid ? group[3:0] : 4'd0;
    tok[`SFJ_TOK_XNUM] = valid ? xnum : 12'd0;
    tok[`SFJ_TOK_SPY_REC] = valid && spy[3];
    tok[`SFJ_TOK_SPY_SLOT] = valid ? spy[2:0] : 3'd0;
    sum = '0;
    hsat = '0;
    hbad = '0;
    seed = '0;
    et = '0;
    if (gvalid) begin
      for (int s = 0; s < SIZES; s++)
      for (int k = 0; k < 4; k++)
      for (int c = WIN_FIRST; c < WIN_FIRST + WIN_COLS; c++) begin
        int index = s * WINDOWS + k * WIN_COLS + (c - WIN_FIRST);
        int window = k * WIN_COLS + (c - WIN_FIRST);
        int r = 4 * group + 2 + k;
        if (r >= 0 && r < ROWS) begin
          sum[index*SUM_W+:SUM_W] = win_sum[s][r][c];
          hsat[index] = has_sat[s][r][c];
          hbad[index] = has_bad[s][r][c];
          seed[index] = seed_pass[s][r][c];
          if (s == 0) et[window*ET_W+:ET_W] = center_et[r][c];
        end else begin
          sum[index*SUM_W+:SUM_W] = SUM_W'(rnd32());
          hsat[index] = rbit();
          hbad[index] = rbit();
          seed[index] = garbage && rbit();
          if (s == 0 && garbage) et[window*ET_W+:ET_W] = ET_W'(rnd32());
        end
      end
    end else if (garbage) begin
      // Data beside a token without gvalid is not a window group, so it is
      // random here to catch a unit that reads it as rows.
      for (int i = 0; i < SIZES * WINDOWS; i++) begin
        sum[i*SUM_W+:SUM_W] = SUM_W'(rnd32());
        hsat[i] = rbit();
        hbad[i] = rbit();
        seed[i] = rbit();
      end
      for (int i = 0; i < WINDOWS; i++) et[i*ET_W+:ET_W] = ET_W'(rnd32());
    end
    s_tok <= tok;
    s_sum <= sum;
    s_hsat <= hsat;
    s_hbad <= hbad;
    s_seed <= seed;
    s_center_et <= et;
  endtask

  // Expected tokens and groups at the output
  // Each output clock has an entry in a small ring indexed by clock.
  localparam int RING = 64;
  logic ring_valid[RING];
  logic [TOK_W-1:0] ring_tok[RING];
  int ring_crossing[RING];

  task automatic expect_token(input int unsigned at_clock, input logic [TOK_W-1:0] tok,
                              input int crossing_index);
    ring_valid[at_clock%RING] = 1'b1;
    ring_tok[at_clock%RING] = tok;
    ring_crossing[at_clock%RING] = crossing_index;
  endtask

  // Crossing data kept for the output side
  // The output of a crossing ends 2 clocks after its input, and the next
  // crossing starts no earlier, so two copies are enough.
  logic [SUM_W-1:0] keep_sum[2][SIZES][ROWS][COLS];
  logic keep_sat[2][SIZES][ROWS][COLS];
  logic keep_bad[2][SIZES][ROWS][COLS];
  logic keep_cand[2][SIZES][ROWS][COLS];

  task automatic keep_crossing(input int copy);
    for (int s = 0; s < SIZES; s++)
    for (int r = 0; r < ROWS; r++)
    for (int c = CORE_FIRST; c < CORE_FIRST + CORE_COLS; c++) begin
      keep_sum[copy][s][r][c] = win_sum[s][r][c];
      keep_sat[copy][s][r][c] = has_sat[s][r][c];
      keep_bad[copy][s][r][c] = has_bad[s][r][c];
      keep_cand[copy][s][r][c] = expect_cand[s][r][c];
    end
  endtask

  // Last output clock with a decided group
  logic last_out_decided = 1'b0;
  int last_out_crossing;
  int last_out_group;

  // Compare one output clock
  task automatic check_output(input int unsigned now);
    logic [TOK_W-1:0] tok;
    int copy;
    int slot;
    int group;
    logic linked;
    linked = last_out_decided;
    last_out_decided = 1'b0;
    if (!ring_valid[now%RING]) begin
      checks += 2;
      if (m_tok[`SFJ_TOK_VALID] !== 1'b0) fail(0, SIZES, $sformatf("token valid %b without a crossing",
                                                         m_tok[`SFJ_TOK_VALID]));
      if (m_cand !== '0) fail(1, SIZES, "candidates without a crossing");
      return;
    end
    ring_valid[now%RING] = 1'b0;
    tok = ring_tok[now%RING];
    copy = ring_crossing[now%RING] % 2;
    slot = tok[`SFJ_TOK_SLOT];
    checks++;
    if (m_tok !== tok) fail(0, SIZES, $sformatf("slot %0d token %h, expected %h", slot, m_tok, tok));

    // Expect no candidate beside a slot without a decided group
    if (!tok[`SFJ_TOK_GVALID]) begin
      checks++;
      if (m_cand !== '0) fail(1, SIZES, $sformatf("slot %0d holds candidates without a decided group", slot));
      return;
    end
    for (int s = 0; s < SIZES; s++)
    for (int k = 0; k < 4; k++)
    for (int c = CORE_FIRST; c < CORE_FIRST + CORE_COLS; c++) begin
      int index = s * CORE + k * CORE_COLS + (c - CORE_FIRST);
      int r = 4 * (slot - 2) + k;
      checks += 4;
      if (m_cand[index] !== keep_cand[copy][s][r][c])
        fail(1, s, $sformatf("size %0d row %0d column %0d candidate %b, expected %b (W %0d)",
                       s, r, c, m_cand[index], keep_cand[copy][s][r][c],
                       keep_sum[copy][s][r][c]));
      if (m_sum[index*SUM_W+:SUM_W] !== keep_sum[copy][s][r][c])
        fail(2, s, $sformatf("size %0d row %0d column %0d sum %h, expected %h", s, r, c,
                       m_sum[index*SUM_W+:SUM_W], keep_sum[copy][s][r][c]));
      if (m_hsat[index] !== keep_sat[copy][s][r][c] || m_hbad[index] !== keep_bad[copy][s][r][c])
        fail(3, s, $sformatf("size %0d row %0d column %0d flags sat %b bad %b, expected %b %b", s, r,
                       c, m_hsat[index], m_hbad[index], keep_sat[copy][s][r][c],
                       keep_bad[copy][s][r][c]));
      seen_cand[s][r][c] = (m_cand[index] === 1'b1);
    end

    // Link to the group of the clock before when it was group j-1 of this crossing
    group = slot - 2;
    linked = linked && last_out_crossing == ring_crossing[now%RING] && last_out_group == group - 1;
    check_invariants(group, linked);
    last_out_decided = 1'b1;
    last_out_crossing = ring_crossing[now%RING];
    last_out_group = group;
  endtask

  // Check the design's own candidates
  // These hold for any input, so they are checked on what the unit sent,
  // one group at a time and across to the group of the clock before when
  // that was group j-1 of the same crossing.
  task automatic check_invariants(input int group, input logic linked);
    int first_row;
    first_row = linked ? 4 * group - 2 : 4 * group;
    for (int s = 0; s < SIZES; s++) begin
      int count = 0;
      for (int r = 4 * group; r < 4 * group + 4; r++)
      for (int c = CORE_FIRST; c < CORE_FIRST + CORE_COLS; c++) if (seen_cand[s][r][c]) count++;
      checks++;
      if (count > 12) fail(4, s, $sformatf("size %0d group %0d has %0d candidates", s, group, count));
      if (count == 12) full_groups++;
      candidates += count;
      for (int r = first_row; r < 4 * group + 4; r++)
      for (int c = CORE_FIRST; c < CORE_FIRST + CORE_COLS; c++) begin
        if (!seen_cand[s][r][c]) continue;
        for (int r2 = (r < 4 * group ? 4 * group : r); r2 <= r + 2 && r2 < 4 * group + 4; r2++)
        for (int c2 = c - 2; c2 <= c + 2; c2++) begin
          if (c2 < CORE_FIRST || c2 >= CORE_FIRST + CORE_COLS) continue;
          if (r2 == r && c2 <= c) continue;
          checks++;
          if (seen_cand[s][r2][c2])
            fail(4, s, $sformatf("size %0d candidates (%0d,%0d) and (%0d,%0d) are too close", s, r, c,
                           r2, c2));
        end
      end
    end
  endtask

  // Drive one clock and note what it should give two clocks later
  // A window group arrives when it is sampled with rst_n high. Row group j
  // is decided when window group j-1 of the same crossing arrived in the
  // clock before, and then leaves in the slot with gvalid and group j. A
  // reset clears the tokens of its own clock and of the clock before.
  logic last_arrived = 1'b0;
  int last_index;
  int last_group;

  task automatic clock_step(input logic valid, input int slot, input int index, input logic [11:0] xnum,
                            input logic swap, input logic [3:0] spy, input logic garbage,
                            input logic reset);
    logic [TOK_W-1:0] tok;
    logic arrived;
    logic decided;
    int group;
    check_output(cycle);
    rst_n = !reset;
    if (reset) begin
      ring_valid[(cycle+1)%RING] = 1'b0;
      reset_clocks++;
    end

    // Decide from the window group of the clock before
    group = slot - 2;
    arrived = valid && !reset && slot >= 1 && slot <= 11;
    decided = arrived && group >= 0 && last_arrived && last_index == index && last_group == group - 1;
    if (arrived && group >= 0 && !decided) unlinked++;
    last_arrived = arrived;
    last_index = index;
    last_group = group;

    drive_slot(valid, slot, xnum, swap, spy, garbage);
    if (valid && !reset) begin
      tok = '0;
      tok[`SFJ_TOK_VALID] = 1'b1;
      tok[`SFJ_TOK_FIRST] = slot == 0;
      tok[`SFJ_TOK_SWAP] = swap;
      tok[`SFJ_TOK_GVALID] = decided;
      tok[`SFJ_TOK_SLOT] = slot[3:0];
      tok[`SFJ_TOK_GROUP] = decided ? 4'(group) : 4'd0;
      tok[`SFJ_TOK_XNUM] = xnum;
      tok[`SFJ_TOK_SPY_REC] = spy[3];
      tok[`SFJ_TOK_SPY_SLOT] = spy[2:0];
      expect_token(cycle + LATENCY, tok, index);
    end
    @(negedge clk);
  endtask

  // Directed crossings
  // A few fixed patterns first, then kinds drawn at random.
  function automatic int pick_kind(input int index);
    if (index < KINDS_STIMULUS) return index;
    return rnd(KINDS_STIMULUS);
  endfunction

  initial begin
    int unsigned seed;
    int unsigned max_clocks;
    int total;
    int unsigned cuts;
    int unsigned resets;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "unit_lmax";
    if (!$value$plusargs("crossings=%d", total)) total = 600;
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ {32'd0, seed};
    repeat (4) void'(rnd32());
    for (int i = 0; i < RING; i++) ring_valid[i] = 1'b0;
    for (int i = 0; i < KINDS_STIMULUS; i++) kind_count[i] = 0;
    for (int i = 0; i < CUT_FORMS; i++) cut_count[i] = 0;
    for (int kind = 0; kind < KINDS; kind++)
    for (int size = 0; size <= SIZES; size++) kind_errors[kind][size] = 0;
    $display("tb_lmax: seed %0d, %0d crossings", seed, total);

    s_tok = '0;
    s_sum = '0;
    s_hsat = '0;
    s_hbad = '0;
    s_center_et = '0;
    s_seed = '0;

    // Reset
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Run crossings, back to back or with idle clocks between them
    // After the directed crossings one in six is cut after a random window
    // group (-1 to 8): its groups stop and the next crossing starts, or a
    // reset of 1 to 3 clocks comes with the inputs idle and the next
    // crossing after it, or the reset comes while the crossing's groups go
    // on through it and after it, as from a source that was not reset.
    for (int n = 0; n < total; n++) begin
      int kind;
      logic [11:0] xnum;
      logic swap;
      logic [3:0] spy;
      int gap;
      logic garbage;
      int cut_slot;
      int form;
      int reset_length;
      kind = pick_kind(n);
      xnum = 12'(rnd(4096));
      swap = rnd(8) == 0;
      spy = 4'(rnd(16));
      gap = (rnd(4) == 0) ? rnd(5) : 0;
      garbage = rnd(2) == 1;
      cut_slot = 12;
      form = 0;
      reset_length = 0;
      if (n >= KINDS_STIMULUS && rnd(6) == 0) begin
        cut_slot = 2 + rnd(10);
        form = 1 + rnd(CUT_FORMS);
        reset_length = form == 1 ? 0 : 1 + rnd(3);
        cut_count[form-1]++;
      end
      make_crossing(kind);
      reference_maxima();
      kind_count[kind]++;

      // Idle clocks
      for (int i = 0; i < gap; i++) clock_step(1'b0, 0, n, 12'd0, 1'b0, 4'd0, garbage, 1'b0);

      // Twelve slots, or fewer when cut
      keep_crossing(n % 2);
      for (int slot = 0; slot < 12; slot++) begin
        logic reset;
        reset = slot >= cut_slot && slot < cut_slot + reset_length;
        if (slot >= cut_slot && form != 3) break;
        clock_step(1'b1, slot, n, xnum, swap, spy, garbage, reset);
      end

      // Reset clocks with idle inputs
      for (int i = 0; i < reset_length; i++)
        if (form == 2 || cut_slot + i >= 12) clock_step(1'b0, 0, n, 12'd0, 1'b0, 4'd0, garbage, 1'b1);
      crossings++;
      if (n % 100 == 99)
        $display("tb_lmax: %0d crossings, %0d checks, %0d errors", n + 1, checks, errors);
    end

    // Drain
    for (int i = 0; i < LATENCY + 4; i++) clock_step(1'b0, 0, total, 12'd0, 1'b0, 4'd0, 1'b0, 1'b0);

    $display("tb_lmax: kinds: jets %0d, lone %0d, ties %0d, plateau %0d, full scale %0d",
             kind_count[0], kind_count[1], kind_count[2], kind_count[3], kind_count[4]);
    $display("tb_lmax: kinds: seed-failing %0d, η edge %0d, random %0d, grid %0d",
             kind_count[5], kind_count[6], kind_count[7], kind_count[8]);
    $display("tb_lmax: cut crossings: groups stopped %0d, reset with idle inputs %0d, reset with groups going on %0d",
             cut_count[0], cut_count[1], cut_count[2]);
    $display("tb_lmax: %0d reset clocks, %0d window groups after a cut left undecided", reset_clocks, unlinked);
    $display("tb_lmax: %0d crossings, %0d candidates seen, %0d full groups, %0d checks",
             crossings, candidates, full_groups, checks);
    for (int kind = 0; kind < KINDS; kind++)
    for (int size = 0; size <= SIZES; size++)
      if (kind_errors[kind][size] != 0)
        $display("tb_lmax: %0d %s errors%s", kind_errors[kind][size], kind_name[kind],
                 size < SIZES ? $sformatf(" at size %0d", size) : "");
    cuts = cut_count[0] + cut_count[1] + cut_count[2];
    resets = cut_count[1] + cut_count[2];
    failures = sfj_chk_pkg::failures;
    if (errors == 0 && failures == 0 && crossings >= MIN_CROSSINGS && checks >= MIN_CHECKS &&
        cuts >= MIN_CUTS && resets >= MIN_RESETS && unlinked >= MIN_UNLINKED) begin
      $display("TEST PASSED %s", test_name);
    end else begin
      $error("TEST FAILED %s: %0d errors, %0d assertion failures, %0d crossings, %0d checks, %0d cut, %0d reset, %0d groups left undecided (at least %0d, %0d, %0d, %0d and %0d needed)",
             test_name, errors, failures, crossings, checks, cuts, resets, unlinked, MIN_CROSSINGS,
             MIN_CHECKS, MIN_CUTS, MIN_RESETS, MIN_UNLINKED);
    end
    $finish;
  end

  // Watchdog
  initial begin
    int unsigned limit;
    if (!$value$plusargs("max_clocks=%d", limit)) limit = 200000;
    wait (cycle >= limit);
    $error("tb_lmax: watchdog, no end after %0d clocks", limit);
    $finish;
  end

endmodule
