// Cluster sort unit testbench
`include "sfj_defs.vh"

module tb_clu_sort;

  localparam int LISTS = `SFJ_CLU_LISTS;
  localparam int CORE_FIRST = `SFJ_CORE_FIRST;
  localparam int CORE_COLS = `SFJ_CORE_COLS;
  localparam int CORE = `SFJ_GROUP_CORE;
  localparam int SLOTS = `SFJ_SLOTS;
  localparam int LIST = `SFJ_LIST;
  localparam int BOUND = `SFJ_CLU_BOUND;
  localparam int ET_W = `SFJ_CLU_ET_W;
  localparam int CR_W = `SFJ_CR_W;
  localparam int TOK_W = `SFJ_TOK_W;
  localparam int COMPACT_LATENCY = `SFJ_LAT_COMPACT;
  localparam int SORT_LATENCY = `SFJ_LAT_CLU_SORT;
  localparam int MAX_CLUSTERS = BOUND * `SFJ_GROUPS;
  localparam int ET_MAX = (1 << ET_W) - 1;
  localparam int MIN_CROSSINGS = 400;
  localparam int MIN_CHECKS = 100000;
  localparam int MIN_FULL_GROUPS = 200;
  localparam int FIRST_GROUP_SLOT = 1;
  localparam int LIST_COPY_SLOT = 11;
  localparam int MAX_REPORTS = 10;
  localparam int RING = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;

  logic [TOK_W-1:0] s_tok;
  logic [LISTS*CORE-1:0] s_cand;
  logic [LISTS*CORE*ET_W-1:0] s_et;
  logic [LISTS*CORE-1:0] s_iso;
  logic [LISTS*CORE-1:0] s_sat;
  logic [CORE-1:0] s_bad;
  wire [TOK_W-1:0] m_tok;
  wire [LISTS*LIST*CR_W-1:0] m_list;

  sfj_clu_sort u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .s_tok (s_tok),
      .s_cand(s_cand),
      .s_et  (s_et),
      .s_iso (s_iso),
      .s_sat (s_sat),
      .s_bad (s_bad),
      .m_tok (m_tok),
      .m_list(m_list)
  );

  // The compactor's slots are checked on their own as well as through the lists
  wire [TOK_W-1:0] compact_tok = u_dut.u_compact.m_tok;
  wire [LISTS*SLOTS*CR_W-1:0] compact_slot = u_dut.u_compact.m_slot;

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
  localparam int CHECK_KINDS = 3;
  int unsigned kind_errors[CHECK_KINDS];
  string kind_name[CHECK_KINDS] = '{"token", "compactor slot", "list"};
  int unsigned checks = 0;
  int unsigned errors = 0;
  int unsigned failures;
  int unsigned crossings = 0;
  int unsigned compact_records = 0;
  int unsigned list_entries = 0;
  int unsigned full_groups = 0;
  int unsigned copied_lists = 0;
  int unsigned row_ties = 0;
  int unsigned column_ties = 0;
  string test_name;

  task automatic fail(input int kind, input string text);
    errors++;
    kind_errors[kind]++;
    if (kind_errors[kind] <= MAX_REPORTS)
      $display("ERROR: tb_clu_sort: clock %0d: %s", cycle, text);
  endtask

  // Expected outputs by clock
  logic compact_due[RING];
  logic [TOK_W-1:0] compact_tok_expected[RING];
  logic [LISTS*SLOTS*CR_W-1:0] compact_expected[RING];
  logic list_due[RING];
  logic [TOK_W-1:0] list_tok_expected[RING];
  logic [LISTS*LIST*CR_W-1:0] list_expected[RING];

  // Clusters of the crossing so far, and the list the unit shows
  logic [CR_W-1:0] clusters[LISTS][MAX_CLUSTERS];
  int cluster_count[LISTS];
  logic [LISTS*LIST*CR_W-1:0] list_shown;
  int unsigned crossing_level;

  // Order two clusters: higher ET, then lower row, then lower column
  function automatic logic better(input logic [CR_W-1:0] a, input logic [CR_W-1:0] b);
    if (a[`SFJ_CR_ET] != b[`SFJ_CR_ET]) return a[`SFJ_CR_ET] > b[`SFJ_CR_ET];
    if (a[`SFJ_CR_ROW] != b[`SFJ_CR_ROW]) return a[`SFJ_CR_ROW] < b[`SFJ_CR_ROW];
    return a[`SFJ_CR_COL] < b[`SFJ_CR_COL];
  endfunction

  // Pick the candidate positions of one list in one group
  // Patterns: 0 random up to 16, 1 empty, 2 the densest legal pattern of
  // 16 (every second anchor of rows 0 and 2), 3 16 random positions, 4 the
  // ends of the vector and a few more.
  function automatic logic [CORE-1:0] pick_positions(input int pattern);
    logic [CORE-1:0] cand;
    int want;
    cand = '0;
    case (pattern)
      1: want = 0;
      2: begin
        for (int row = 0; row < 4; row += 2)
        for (int col = 0; col < CORE_COLS; col += 2) cand[row*CORE_COLS+col] = 1'b1;
        return cand;
      end
      3: want = BOUND;
      4: begin
        cand[0] = rbit();
        cand[CORE-1] = rbit();
        want = rnd(4);
      end
      default: want = rnd(BOUND + 1);
    endcase
    while ($countones(cand) < want) cand[rnd(CORE)] = 1'b1;
    return cand;
  endfunction

  // Drive one group and build the expected slots and lists
  // ET patterns: 0 random, 1 all equal within the group, 2 values 0 to 2,
  // 3 only 0 and the largest, 4 the crossing's level, 5 the level or the
  // next two values.
  task automatic drive_group(input int group, input int position_pattern, input int et_pattern,
                             output logic [LISTS*SLOTS*CR_W-1:0] slots_next,
                             output logic [LISTS*LIST*CR_W-1:0] list_next);
    logic [LISTS*CORE-1:0] cand;
    logic [LISTS*CORE*ET_W-1:0] et;
    logic [LISTS*CORE-1:0] iso;
    logic [LISTS*CORE-1:0] sat;
    logic [CORE-1:0] bad;
    int unsigned level;

    for (int l = 0; l < LISTS; l++) cand[l*CORE+:CORE] = pick_positions(position_pattern);
    level = rnd(ET_MAX + 1);
    for (int i = 0; i < LISTS * CORE; i++) begin
      int unsigned value;
      case (et_pattern)
        1: value = level;
        2: value = rnd(3);
        3: value = (rnd(2) == 0) ? ET_MAX : 0;
        4: value = crossing_level;
        5: value = (crossing_level + rnd(3)) % (ET_MAX + 1);
        default: value = (rnd(4) == 0) ? rnd(4) : rnd(ET_MAX + 1);
      endcase
      et[i*ET_W+:ET_W] = ET_W'(value);
      iso[i] = rbit();
      sat[i] = rbit();
    end
    for (int i = 0; i < CORE; i++) bad[i] = rbit();
    s_cand <= cand;
    s_et   <= et;
    s_iso  <= iso;
    s_sat  <= sat;
    s_bad  <= bad;

    // Pack the candidates in raster order and keep them for the lists
    slots_next = '0;
    for (int l = 0; l < LISTS; l++) begin
      int used = 0;
      if ($countones(cand[l*CORE+:CORE]) == BOUND) full_groups++;
      for (int i = 0; i < CORE; i++) begin
        logic [CR_W-1:0] record;
        int row = 4 * group + i / CORE_COLS;
        int column = CORE_FIRST + i % CORE_COLS;
        if (!cand[l*CORE+i]) continue;
        record = '0;
        record[`SFJ_CR_VALID] = 1'b1;
        record[`SFJ_CR_SAT] = sat[l*CORE+i];
        record[`SFJ_CR_BAD] = bad[i];
        record[`SFJ_CR_ISO] = iso[l*CORE+i];
        record[`SFJ_CR_COL] = column[4:0];
        record[`SFJ_CR_ROW] = row[5:0];
        record[`SFJ_CR_ET] = et[(l*CORE+i)*ET_W+:ET_W];
        slots_next[(l*SLOTS+used)*CR_W+:CR_W] = record;
        clusters[l][cluster_count[l]] = record;
        cluster_count[l]++;
        used++;
      end
    end

    // Select the best 12 of the crossing so far by repeated search
    list_next = '0;
    for (int l = 0; l < LISTS; l++) begin
      logic used[MAX_CLUSTERS];
      logic [CR_W-1:0] previous;
      for (int i = 0; i < cluster_count[l]; i++) used[i] = 1'b0;
      for (int place = 0; place < LIST && place < cluster_count[l]; place++) begin
        int best = -1;
        for (int i = 0; i < cluster_count[l]; i++) begin
          if (used[i]) continue;
          if (best < 0 || better(clusters[l][i], clusters[l][best])) best = i;
        end
        used[best] = 1'b1;
        list_next[(l*LIST+place)*CR_W+:CR_W] = clusters[l][best];
        if (place > 0 && clusters[l][best][`SFJ_CR_ET] == previous[`SFJ_CR_ET]) begin
          if (clusters[l][best][`SFJ_CR_ROW] != previous[`SFJ_CR_ROW]) row_ties++;
          else column_ties++;
        end
        previous = clusters[l][best];
      end
    end
  endtask

  // Drive one slot
  // The unit takes the token of sfj_clu_max, with anchor group j in slot
  // j+1. Data beside a token without gvalid is random apart from the
  // candidate bits, which the compactor's bound checker requires clear.
  task automatic drive_slot(input logic valid, input int slot, input logic [11:0] xnum,
                            input logic [3:0] extra, input int position_pattern,
                            input int et_pattern);
    logic [TOK_W-1:0] tok;
    logic gvalid;
    int group;
    tok = '0;
    group = slot - FIRST_GROUP_SLOT;
    gvalid = valid && group >= 0 && group < `SFJ_GROUPS;
    tok[`SFJ_TOK_VALID] = valid;
    tok[`SFJ_TOK_FIRST] = valid && slot == 0;
    tok[`SFJ_TOK_SWAP] = valid && extra[0];
    tok[`SFJ_TOK_GVALID] = gvalid;
    tok[`SFJ_TOK_SLOT] = valid ? 4'(slot) : 4'd0;
    tok[`SFJ_TOK_GROUP] = gvalid ? 4'(group) : 4'd0;
    tok[`SFJ_TOK_XNUM] = valid ? xnum : 12'd0;
    tok[`SFJ_TOK_SPY_REC] = valid && extra[1];
    tok[`SFJ_TOK_SPY_SLOT] = valid ? {extra[3:2], extra[0]} : 3'd0;
    s_tok <= tok;
    if (gvalid) begin
      logic [LISTS*SLOTS*CR_W-1:0] slots_next;
      logic [ LISTS*LIST*CR_W-1:0] list_next;
      drive_group(group, position_pattern, et_pattern, slots_next, list_next);
      if (group % 2 == 1) list_shown = list_next;
      else if (group == 0) list_shown = '0;
      compact_expected[(cycle+COMPACT_LATENCY)%RING] = slots_next;
    end else begin
      logic [LISTS*CORE*ET_W-1:0] et;
      logic [LISTS*CORE-1:0] flags;
      for (int i = 0; i < LISTS * CORE; i++) begin
        et[i*ET_W+:ET_W] = ET_W'(rnd32());
        flags[i] = rbit();
      end
      s_cand <= '0;
      s_et   <= et;
      s_iso  <= flags;
      s_sat  <= ~flags;
      s_bad  <= flags[CORE-1:0];
    end
    compact_due[(cycle+COMPACT_LATENCY)%RING] = 1'b1;
    compact_tok_expected[(cycle+COMPACT_LATENCY)%RING] = tok;
    list_due[(cycle+SORT_LATENCY)%RING] = 1'b1;
    list_tok_expected[(cycle+SORT_LATENCY)%RING] = tok;
    list_expected[(cycle+SORT_LATENCY)%RING] = list_shown;
  endtask

  // Compare the outputs of this clock
  task automatic check_outputs();
    int index = cycle % RING;
    if (compact_due[index]) begin
      logic [TOK_W-1:0] tok = compact_tok_expected[index];
      compact_due[index] = 1'b0;
      checks++;
      if (compact_tok !== tok)
        fail(0, $sformatf("compactor token %h, expected %h", compact_tok, tok));
      if (tok[`SFJ_TOK_GVALID]) begin
        for (int l = 0; l < LISTS; l++)
        for (int i = 0; i < SLOTS; i++) begin
          logic [CR_W-1:0] seen = compact_slot[(l*SLOTS+i)*CR_W+:CR_W];
          logic [CR_W-1:0] want = compact_expected[index][(l*SLOTS+i)*CR_W+:CR_W];
          checks++;
          if (want[`SFJ_CR_VALID]) compact_records++;
          if (seen !== want)
            fail(1, $sformatf(
                 "compactor group %0d list %0d slot %0d: %h, expected %h",
                 tok[`SFJ_TOK_GROUP],
                 l,
                 i,
                 seen,
                 want
                 ));
        end
      end
    end
    if (list_due[index]) begin
      logic [TOK_W-1:0] tok = list_tok_expected[index];
      list_due[index] = 1'b0;
      checks++;
      if (m_tok !== tok) fail(0, $sformatf("token %h, expected %h", m_tok, tok));

      // Check the list with every group, and the held list with the token
      // of slot 11, where sfj_clu_tx takes its copy
      if (tok[`SFJ_TOK_GVALID] ||
          (tok[`SFJ_TOK_VALID] && tok[`SFJ_TOK_SLOT] == 4'(LIST_COPY_SLOT))) begin
        if (!tok[`SFJ_TOK_GVALID]) copied_lists++;
        for (int l = 0; l < LISTS; l++)
        for (int i = 0; i < LIST; i++) begin
          logic [CR_W-1:0] seen = m_list[(l*LIST+i)*CR_W+:CR_W];
          logic [CR_W-1:0] want = list_expected[index][(l*LIST+i)*CR_W+:CR_W];
          checks++;
          if (want[`SFJ_CR_VALID]) list_entries++;
          if (seen !== want)
            fail(2, $sformatf(
                 "crossing %h slot %0d group %0d list %0d entry %0d: %h, expected %h",
                 tok[`SFJ_TOK_XNUM],
                 tok[`SFJ_TOK_SLOT],
                 tok[`SFJ_TOK_GROUP],
                 l,
                 i,
                 seen,
                 want
                 ));
        end
      end
    end else begin
      checks++;
      if (m_tok[`SFJ_TOK_VALID] !== 1'b0)
        fail(0, $sformatf("token valid %b without a crossing", m_tok[`SFJ_TOK_VALID]));
    end
  endtask

  initial begin
    int unsigned seed;
    int total;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "unit_clu_sort";
    if (!$value$plusargs("crossings=%d", total)) total = 600;
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ {32'd0, seed};
    repeat (4) void'(rnd32());
    for (int i = 0; i < RING; i++) begin
      compact_due[i] = 1'b0;
      list_due[i] = 1'b0;
    end
    for (int i = 0; i < CHECK_KINDS; i++) kind_errors[i] = 0;
    $display("tb_clu_sort: seed %0d, %0d crossings", seed, total);

    s_tok = '0;
    s_cand = '0;
    s_et = '0;
    s_iso = '0;
    s_sat = '0;
    s_bad = '0;
    list_shown = '0;

    // Reset
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Crossings, mostly back to back
    for (int n = 0; n < total; n++) begin
      logic [11:0] xnum;
      logic [3:0] extra;
      int gap;
      int crossing_style;
      xnum = 12'(rnd(4096));
      extra = 4'(rnd(16));
      gap = (rnd(5) == 0) ? 1 + rnd(4) : 0;
      crossing_style = rnd(6);
      crossing_level = rnd(ET_MAX + 1);
      for (int l = 0; l < LISTS; l++) cluster_count[l] = 0;

      // Idle clocks
      for (int i = 0; i < gap; i++) begin
        check_outputs();
        drive_slot(1'b0, 0, 12'd0, 4'd0, 0, 0);
        @(negedge clk);
      end

      // Twelve slots
      for (int slot = 0; slot < 12; slot++) begin
        int position_pattern;
        int et_pattern;
        position_pattern = (n < 5) ? n : rnd(5);
        case (crossing_style)
          0: et_pattern = rnd(4);
          1: et_pattern = 4;
          2: et_pattern = 5;
          default: et_pattern = 0;
        endcase
        check_outputs();
        drive_slot(1'b1, slot, xnum, extra, position_pattern, et_pattern);
        @(negedge clk);
      end
      crossings++;
      if (n % 100 == 99)
        $display("tb_clu_sort: %0d crossings, %0d checks, %0d errors", n + 1, checks, errors);
    end

    // Drain
    for (int i = 0; i < SORT_LATENCY + 4; i++) begin
      check_outputs();
      drive_slot(1'b0, 0, 12'd0, 4'd0, 0, 0);
      @(negedge clk);
    end

    for (int i = 0; i < CHECK_KINDS; i++)
    if (kind_errors[i] != 0) $display("tb_clu_sort: %0d %s errors", kind_errors[i], kind_name[i]);
    $display(
        "tb_clu_sort: %0d crossings, %0d compacted records, %0d list entries, %0d lists at slot %0d, %0d checks",
        crossings, compact_records, list_entries, copied_lists, LIST_COPY_SLOT, checks);
    $display(
        "tb_clu_sort: %0d list groups of %0d candidates, %0d ties in ET settled by row, %0d by column",
        full_groups, BOUND, row_ties, column_ties);
    failures = sfj_chk_pkg::failures;
    if (errors == 0 && failures == 0 && crossings >= MIN_CROSSINGS && checks >= MIN_CHECKS &&
        copied_lists >= MIN_CROSSINGS && full_groups >= MIN_FULL_GROUPS && row_ties > 0 &&
        column_ties > 0) begin
      $display("TEST PASSED %s", test_name);
    end else begin
      $error(
          "TEST FAILED %s: %0d errors, %0d assertion failures, %0d crossings, %0d checks, %0d lists at slot %0d, %0d full groups, %0d and %0d ties",
          test_name, errors, failures, crossings, checks, copied_lists, LIST_COPY_SLOT,
          full_groups, row_ties, column_ties);
    end
    $finish;
  end

  // Watchdog
  initial begin
    int unsigned limit;
    if (!$value$plusargs("max_clocks=%d", limit)) limit = 200000;
    wait (cycle >= limit);
    $error("tb_clu_sort: watchdog, no end after %0d clocks", limit);
    $finish;
  end

endmodule
