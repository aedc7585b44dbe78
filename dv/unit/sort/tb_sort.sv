// Compactor and merge unit testbench
`include "sfj_defs.vh"

module tb_sort;

  localparam int SIZES = `SFJ_SIZES;
  localparam int CORE_FIRST = `SFJ_CORE_FIRST;
  localparam int CORE_COLS = `SFJ_CORE_COLS;
  localparam int CORE = `SFJ_GROUP_CORE;
  localparam int SLOTS = `SFJ_SLOTS;
  localparam int LIST = `SFJ_LIST;
  localparam int SUM_W = `SFJ_SUM_W;
  localparam int CS_W = `SFJ_CS_W;
  localparam int JET_W = `SFJ_JET_W;
  localparam int TOK_W = `SFJ_TOK_W;
  localparam int COMPACT_LATENCY = `SFJ_LAT_COMPACT;
  localparam int MERGE_LATENCY = `SFJ_LAT_BITONIC + `SFJ_LAT_MERGE;
  localparam int MAX_JETS = 12 * `SFJ_GROUPS;
  localparam int MIN_CROSSINGS = 400;
  localparam int MIN_CHECKS = 200000;
  localparam int MAX_REPORTS = 10;
  localparam int RING = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;

  logic [TOK_W-1:0] s_tok;
  logic [SIZES*CORE-1:0] s_cand;
  logic [SIZES*CORE*SUM_W-1:0] s_sum;
  logic [SIZES*CORE-1:0] s_hsat;
  logic [SIZES*CORE-1:0] s_hbad;
  logic [SIZES*SLOTS*JET_W-1:0] s_jet;
  wire [TOK_W-1:0] compact_tok;
  wire [SIZES*SLOTS*CS_W-1:0] compact_slot;
  wire [TOK_W-1:0] merge_tok;
  wire [SIZES*LIST*JET_W-1:0] merge_list;

  sfj_sort_compact u_compact (
      .clk   (clk),
      .rst_n (rst_n),
      .s_tok (s_tok),
      .s_cand(s_cand),
      .s_sum (s_sum),
      .s_hsat(s_hsat),
      .s_hbad(s_hbad),
      .m_tok (compact_tok),
      .m_slot(compact_slot)
  );

  sfj_sort_merge u_merge (
      .clk   (clk),
      .rst_n (rst_n),
      .s_tok (s_tok),
      .s_jet (s_jet),
      .m_tok (merge_tok),
      .m_list(merge_list)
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

  // Error counts by check, a few printed of each
  localparam int CHECK_KINDS = 4;
  int unsigned kind_errors[CHECK_KINDS];
  string kind_name[CHECK_KINDS] = '{"compactor token", "compactor slot", "merge token",
                                    "merge list"};
  int unsigned checks = 0;
  int unsigned errors = 0;
  int unsigned failures;
  int unsigned crossings = 0;
  int unsigned compact_records = 0;
  int unsigned merge_entries = 0;
  int unsigned ties = 0;
  int unsigned group_ties = 0;
  string test_name;

  task automatic fail(input int kind, input string text);
    errors++;
    kind_errors[kind]++;
    if (kind_errors[kind] <= MAX_REPORTS) $display("ERROR: tb_sort: clock %0d: %s", cycle, text);
  endtask

  // Expected outputs by clock
  logic compact_due[RING];
  logic [TOK_W-1:0] compact_tok_expected[RING];
  logic [SIZES*SLOTS*CS_W-1:0] compact_expected[RING];
  logic merge_due[RING];
  logic [TOK_W-1:0] merge_tok_expected[RING];
  logic [SIZES*LIST*JET_W-1:0] merge_expected[RING];

  // Compactor stimulus and reference
  // Candidates are packed in raster order, which is the element order of
  // the candidate vector, into slot records. Unused slots are zero.
  task automatic compact_group(input int group, input int pattern,
                               output logic [SIZES*SLOTS*CS_W-1:0] expected);
    logic [SIZES*CORE-1:0] cand;
    logic [SIZES*CORE*SUM_W-1:0] sum;
    logic [SIZES*CORE-1:0] hsat;
    logic [SIZES*CORE-1:0] hbad;
    cand = '0;
    for (int s = 0; s < SIZES; s++) begin
      int want;
      case (pattern)
        0: want = rnd(13);
        1: want = 0;
        2: want = 12;
        default: want = 1 + rnd(3);
      endcase
      if (pattern == 2) begin
        // Rows 0 and 3 of the group, columns 6 to 21 in steps of 3
        for (int k = 0; k < 4; k += 3)
        for (int c = 0; c < CORE_COLS; c += 3) cand[s*CORE+k*CORE_COLS+c] = 1'b1;
      end else if (pattern == 3) begin
        // Ends of the vector
        cand[s*CORE] = rbit();
        cand[s*CORE+CORE-1] = rbit();
        for (int i = 0; i < want; i++) cand[s*CORE+rnd(CORE)] = 1'b1;
      end else begin
        for (int i = 0; i < want; i++) cand[s*CORE+rnd(CORE)] = 1'b1;
      end
    end
    for (int i = 0; i < SIZES * CORE; i++) begin
      sum[i*SUM_W+:SUM_W] = (rnd(8) == 0) ? 17'h1FFFF : 17'(rnd32());
      hsat[i] = rbit();
      hbad[i] = rbit();
    end
    s_cand <= cand;
    s_sum <= sum;
    s_hsat <= hsat;
    s_hbad <= hbad;
    expected = '0;
    for (int s = 0; s < SIZES; s++) begin
      int used = 0;
      for (int i = 0; i < CORE; i++) begin
        logic [CS_W-1:0] record;
        int k = i / CORE_COLS;
        int column = CORE_FIRST + i % CORE_COLS;
        int row = 4 * group + k;
        if (!cand[s*CORE+i]) continue;
        record = '0;
        record[`SFJ_CS_VALID] = 1'b1;
        record[`SFJ_CS_SAT] = hsat[s*CORE+i];
        record[`SFJ_CS_BAD] = hbad[s*CORE+i];
        record[`SFJ_CS_COL] = column[4:0];
        record[`SFJ_CS_ROW] = row[5:0];
        record[`SFJ_CS_SUM] = sum[(s*CORE+i)*SUM_W+:SUM_W];
        if (used < SLOTS) expected[(s*SLOTS+used)*CS_W+:CS_W] = record;
        used++;
      end
    end
  endtask

  // Merge stimulus and reference
  // Every jet of the crossing so far is kept, and the list is the first 12
  // of a full sort by ET descending, then lower row, then lower column.
  // The unit merges groups in pairs, so the list it shows is the one after
  // the last odd group: empty while group 0 passes, and the list after
  // group 2k-1 while group 2k passes. crossing_level is one ET for the
  // whole crossing, which many jets of different groups share.
  logic [JET_W-1:0] jets[SIZES][MAX_JETS];
  int jet_count[SIZES];
  logic [SIZES*LIST*JET_W-1:0] merge_shown;
  int unsigned crossing_level;

  function automatic logic better(input logic [JET_W-1:0] a, input logic [JET_W-1:0] b);
    if (a[`SFJ_JET_ETF] != b[`SFJ_JET_ETF]) return a[`SFJ_JET_ETF] > b[`SFJ_JET_ETF];
    if (a[`SFJ_JET_ROW] != b[`SFJ_JET_ROW]) return a[`SFJ_JET_ROW] < b[`SFJ_JET_ROW];
    return a[`SFJ_JET_COL] < b[`SFJ_JET_COL];
  endfunction

  task automatic merge_group(input int group, input int pattern,
                             output logic [SIZES*LIST*JET_W-1:0] expected);
    logic [SIZES*SLOTS*JET_W-1:0] input_jets;
    input_jets = '0;
    for (int s = 0; s < SIZES; s++) begin
      logic taken[4][CORE_COLS];
      int want;
      int slot;
      int unsigned level;
      case (pattern)
        1: want = 0;
        2: want = 12;
        6: want = 4 + rnd(9);
        default: want = rnd(13);
      endcase
      for (int k = 0; k < 4; k++)
      for (int c = 0; c < CORE_COLS; c++) taken[k][c] = 1'b0;
      for (int i = 0; i < want; i++) taken[rnd(4)][rnd(CORE_COLS)] = 1'b1;
      level = rnd(16384);
      slot = 0;
      for (int k = 0; k < 4; k++)
      for (int c = 0; c < CORE_COLS; c++) begin
        logic [JET_W-1:0] jet;
        int unsigned et;
        int row = 4 * group + k;
        int column = CORE_FIRST + c;
        if (!taken[k][c]) continue;
        case (pattern)
          3: et = level;
          4: et = rnd(3);
          5: et = (rnd(2) == 0) ? 16383 : 0;
          6: et = crossing_level;
          7: et = (crossing_level + rnd(3)) % 16384;
          default: et = (rnd(4) == 0) ? rnd(4) : rnd(16384);
        endcase
        jet = '0;
        jet[`SFJ_JET_VALID] = 1'b1;
        jet[`SFJ_JET_SAT] = rbit();
        jet[`SFJ_JET_BAD] = rbit();
        jet[`SFJ_JET_COL] = column[4:0];
        jet[`SFJ_JET_ROW] = row[5:0];
        jet[`SFJ_JET_ETF] = et[13:0];
        input_jets[(s*SLOTS+slot)*JET_W+:JET_W] = jet;
        jets[s][jet_count[s]] = jet;
        jet_count[s]++;
        slot++;
      end
    end
    s_jet <= input_jets;

    // Select the best 12 by repeated search
    expected = '0;
    for (int s = 0; s < SIZES; s++) begin
      logic used[MAX_JETS];
      logic [JET_W-1:0] previous;
      for (int i = 0; i < jet_count[s]; i++) used[i] = 1'b0;
      for (int place = 0; place < LIST && place < jet_count[s]; place++) begin
        int best = -1;
        for (int i = 0; i < jet_count[s]; i++) begin
          if (used[i]) continue;
          if (best < 0 || better(jets[s][i], jets[s][best])) best = i;
        end
        used[best] = 1'b1;
        expected[(s*LIST+place)*JET_W+:JET_W] = jets[s][best];
        if (place > 0 && jets[s][best][`SFJ_JET_ETF] == previous[`SFJ_JET_ETF]) begin
          ties++;
          if (jets[s][best][`SFJ_JET_ROW] / 4 != previous[`SFJ_JET_ROW] / 4) group_ties++;
        end
        previous = jets[s][best];
      end
    end
  endtask

  // Drive one slot
  // Both units take the token of the stage after lmax, with groups in slots
  // 2 to 11. Data beside a token without gvalid is random, except that
  // the compactor's bound checker requires no candidate bit there. Vectors
  // are built whole and assigned once, because Verilator loses some
  // nonblocking writes to indexed parts of a vector inside a loop.
  task automatic drive_slot(input logic valid, input int slot, input logic [11:0] xnum,
                            input logic [3:0] extra, input int compact_pattern,
                            input int merge_pattern);
    logic [TOK_W-1:0] tok;
    logic gvalid;
    logic [SIZES*SLOTS*CS_W-1:0] compact_next;
    logic [SIZES*LIST*JET_W-1:0] merge_next;
    tok = '0;
    gvalid = valid && slot >= 2;
    tok[`SFJ_TOK_VALID] = valid;
    tok[`SFJ_TOK_FIRST] = valid && slot == 0;
    tok[`SFJ_TOK_SWAP] = valid && extra[0];
    tok[`SFJ_TOK_GVALID] = gvalid;
    tok[`SFJ_TOK_SLOT] = valid ? 4'(slot) : 4'd0;
    tok[`SFJ_TOK_GROUP] = gvalid ? 4'(slot - 2) : 4'd0;
    tok[`SFJ_TOK_XNUM] = valid ? xnum : 12'd0;
    tok[`SFJ_TOK_SPY_REC] = valid && extra[1];
    tok[`SFJ_TOK_SPY_SLOT] = valid ? {extra[3:2], extra[0]} : 3'd0;
    s_tok <= tok;
    if (gvalid) begin
      compact_group(slot - 2, compact_pattern, compact_next);
      merge_group(slot - 2, merge_pattern, merge_next);
      if (slot % 2 == 1) merge_shown = merge_next;
      else if (slot == 2) merge_shown = '0;
      compact_expected[(cycle+COMPACT_LATENCY)%RING] = compact_next;
      merge_expected[(cycle+MERGE_LATENCY)%RING] = merge_shown;
    end else begin
      logic [SIZES*CORE*SUM_W-1:0] sum;
      logic [SIZES*CORE-1:0] hsat;
      logic [SIZES*CORE-1:0] hbad;
      logic [SIZES*SLOTS*JET_W-1:0] jet;
      for (int i = 0; i < SIZES * CORE; i++) begin
        sum[i*SUM_W+:SUM_W] = SUM_W'(rnd32());
        hsat[i] = rbit();
        hbad[i] = rbit();
      end
      for (int i = 0; i < SIZES * SLOTS; i++) jet[i*JET_W+:JET_W] = JET_W'(rnd32());
      s_cand <= '0;
      s_sum <= sum;
      s_hsat <= hsat;
      s_hbad <= hbad;
      s_jet <= jet;
    end
    compact_due[(cycle+COMPACT_LATENCY)%RING] = 1'b1;
    compact_tok_expected[(cycle+COMPACT_LATENCY)%RING] = tok;
    merge_due[(cycle+MERGE_LATENCY)%RING] = 1'b1;
    merge_tok_expected[(cycle+MERGE_LATENCY)%RING] = tok;
  endtask

  // Compare the outputs of this clock
  task automatic check_outputs();
    int index = cycle % RING;
    if (compact_due[index]) begin
      logic [TOK_W-1:0] tok = compact_tok_expected[index];
      compact_due[index] = 1'b0;
      checks++;
      if (compact_tok !== tok) fail(0, $sformatf("compactor token %h, expected %h", compact_tok, tok));
      if (tok[`SFJ_TOK_GVALID]) begin
        for (int s = 0; s < SIZES; s++)
        for (int i = 0; i < SLOTS; i++) begin
          logic [CS_W-1:0] seen = compact_slot[(s*SLOTS+i)*CS_W+:CS_W];
          logic [CS_W-1:0] want = compact_expected[index][(s*SLOTS+i)*CS_W+:CS_W];
          checks++;
          if (want[`SFJ_CS_VALID]) compact_records++;
          if (seen !== want)
            fail(1, $sformatf("compactor group %0d size %0d slot %0d: %h, expected %h",
                              tok[`SFJ_TOK_GROUP], s, i, seen, want));
        end
      end
    end
    if (merge_due[index]) begin
      logic [TOK_W-1:0] tok = merge_tok_expected[index];
      merge_due[index] = 1'b0;
      checks++;
      if (merge_tok !== tok) fail(2, $sformatf("merge token %h, expected %h", merge_tok, tok));
      if (tok[`SFJ_TOK_GVALID]) begin
        for (int s = 0; s < SIZES; s++)
        for (int i = 0; i < LIST; i++) begin
          logic [JET_W-1:0] seen = merge_list[(s*LIST+i)*JET_W+:JET_W];
          logic [JET_W-1:0] want = merge_expected[index][(s*LIST+i)*JET_W+:JET_W];
          checks++;
          if (want[`SFJ_JET_VALID]) merge_entries++;
          if (seen !== want)
            fail(3, $sformatf("merge crossing %h group %0d size %0d entry %0d: %h, expected %h",
                              tok[`SFJ_TOK_XNUM], tok[`SFJ_TOK_GROUP], s, i, seen, want));
        end
      end
    end else begin
      checks++;
      if (merge_tok[`SFJ_TOK_VALID] !== 1'b0)
        fail(2, $sformatf("merge token valid %b without a crossing", merge_tok[`SFJ_TOK_VALID]));
    end
  endtask

  initial begin
    int unsigned seed;
    int total;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "unit_sort";
    if (!$value$plusargs("crossings=%d", total)) total = 800;
    rng_state = 64'hD1B5_4A32_D192_ED03 ^ {32'd0, seed};
    repeat (4) void'(rnd32());
    for (int i = 0; i < RING; i++) begin
      compact_due[i] = 1'b0;
      merge_due[i] = 1'b0;
    end
    for (int i = 0; i < CHECK_KINDS; i++) kind_errors[i] = 0;
    $display("tb_sort: seed %0d, %0d crossings", seed, total);

    s_tok = '0;
    s_cand = '0;
    s_sum = '0;
    s_hsat = '0;
    s_hbad = '0;
    s_jet = '0;

    // Reset
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Crossings, mostly back to back
    // Patterns: compactor 0 random, 1 empty, 2 full grid of 12, 3 vector
    // ends; merge 0 random, 1 empty, 2 full of 12, 3 all equal, 4 ET 0 to 2,
    // 5 only 0 and 16383, 6 every jet at the crossing's level, 7 the
    // crossing's level or the next two values.
    for (int n = 0; n < total; n++) begin
      logic [11:0] xnum;
      logic [3:0] extra;
      int gap;
      int crossing_style;
      xnum = 12'(rnd(4096));
      extra = 4'(rnd(16));
      gap = (rnd(5) == 0) ? 1 + rnd(4) : 0;
      crossing_style = rnd(6);
      crossing_level = rnd(16384);
      for (int s = 0; s < SIZES; s++) jet_count[s] = 0;

      // Idle clocks
      for (int i = 0; i < gap; i++) begin
        check_outputs();
        drive_slot(1'b0, 0, 12'd0, 4'd0, 0, 0);
        @(negedge clk);
      end

      // Twelve slots
      for (int slot = 0; slot < 12; slot++) begin
        int compact_pattern;
        int merge_pattern;
        compact_pattern = (n < 4) ? n : rnd(4);
        case (crossing_style)
          0: merge_pattern = rnd(6);
          1: merge_pattern = (n % 6);
          2: merge_pattern = (rnd(3) == 0) ? 1 : 2;
          4: merge_pattern = 6;
          5: merge_pattern = 6 + rnd(2);
          default: merge_pattern = 0;
        endcase
        check_outputs();
        drive_slot(1'b1, slot, xnum, extra, compact_pattern, merge_pattern);
        @(negedge clk);
      end
      crossings++;
      if (n % 100 == 99)
        $display("tb_sort: %0d crossings, %0d checks, %0d errors", n + 1, checks, errors);
    end

    // Drain
    for (int i = 0; i < MERGE_LATENCY + 4; i++) begin
      check_outputs();
      drive_slot(1'b0, 0, 12'd0, 4'd0, 0, 0);
      @(negedge clk);
    end

    for (int i = 0; i < CHECK_KINDS; i++)
      if (kind_errors[i] != 0) $display("tb_sort: %0d %s errors", kind_errors[i], kind_name[i]);
    $display("tb_sort: %0d crossings, %0d compacted records, %0d list entries, %0d checks",
             crossings, compact_records, merge_entries, checks);
    $display("tb_sort: %0d list neighbours with equal ET, %0d of them from different groups", ties,
             group_ties);
    failures = sfj_chk_pkg::failures;
    if (errors == 0 && failures == 0 && crossings >= MIN_CROSSINGS && checks >= MIN_CHECKS) begin
      $display("TEST PASSED %s", test_name);
    end else begin
      $error("TEST FAILED %s: %0d errors, %0d assertion failures, %0d crossings, %0d checks (at least %0d and %0d needed)",
             test_name, errors, failures, crossings, checks, MIN_CROSSINGS, MIN_CHECKS);
    end
    $finish;
  end

  // Watchdog
  initial begin
    int unsigned limit;
    if (!$value$plusargs("max_clocks=%d", limit)) limit = 200000;
    wait (cycle >= limit);
    $error("tb_sort: watchdog, no end after %0d clocks", limit);
    $finish;
  end

endmodule
