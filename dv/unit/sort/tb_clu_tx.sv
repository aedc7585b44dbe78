// Cluster frame unit testbench
`include "sfj_defs.vh"

module tb_clu_tx;

  localparam int LISTS = `SFJ_CLU_LISTS;
  localparam int CORE = `SFJ_GROUP_CORE;
  localparam int CORE_FIRST = `SFJ_CORE_FIRST;
  localparam int CORE_COLS = `SFJ_CORE_COLS;
  localparam int GROUPS = `SFJ_GROUPS;
  localparam int LIST = `SFJ_LIST;
  localparam int BOUND = `SFJ_CLU_BOUND;
  localparam int CR_W = `SFJ_CR_W;
  localparam int ET_W = `SFJ_CLU_ET_W;
  localparam int TOK_W = `SFJ_TOK_W;
  localparam int LANES = `SFJ_LANES;
  localparam int LAYER_LANES = `SFJ_LAYER_LANES;
  localparam int OW = `SFJ_OUT_W;
  localparam int LANE_W = OW / `SFJ_OUT_LANES;
  localparam int MAX_CLUSTERS = BOUND * GROUPS;
  localparam int ET_MAX = (1 << ET_W) - 1;
  localparam int MIN_FRAMES = 1000;
  localparam int MIN_CUT_FRAMES = 20;
  localparam int MAX_REPORTS = 10;

  // Clocks of each input after the crossing's token leaves the TTC
  // The TTC issues slot s at P+9+s and rx passes its token a clock later.
  // rx flags a crossing at P+21, eleven clocks after the rx token of its
  // slot 0.
  localparam int RX_TAP = 1;
  localparam int SAT_TAP = RX_TAP + `SFJ_LAT_COND + `SFJ_LAT_SAT;
  localparam int FLAGS_TAP = RX_TAP + 11;
  localparam int CAND_TAP = SAT_TAP + `SFJ_LAT_CLU_WIN + `SFJ_LAT_CLU_MAX;
  localparam int LIST_TAP = CAND_TAP + `SFJ_LAT_CLU_SORT;
  localparam int LMAX_TAP = SAT_TAP + `SFJ_LAT_LBUF + `SFJ_LAT_WIN + `SFJ_LAT_LMAX;
  localparam int CAL_TAP = LMAX_TAP + `SFJ_LAT_COMPACT + `SFJ_LAT_PU + `SFJ_LAT_CAL;
  localparam int JET_TAP = CAL_TAP + `SFJ_LAT_BITONIC + `SFJ_LAT_MERGE;
  localparam int TAPS = JET_TAP + 3;
  localparam int RING = 64;

  // Slot of group 0 in the cluster and jet paths after their look-ahead
  localparam int CLUSTER_FIRST_SLOT = 1;
  localparam int JET_FIRST_SLOT = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;

  // Token line, cleared in reset like every token stage of the pipeline
  logic [TOK_W-1:0] ttc_tok;
  logic [TOK_W-1:0] tok_line[TAPS+1];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 1; i <= TAPS; i++) tok_line[i] <= '0;
    end else begin
      for (int i = 1; i <= TAPS; i++) tok_line[i] <= tok_line[i-1];
    end
  end

  always_comb tok_line[0] = ttc_tok;

  // Label the groups of a tap as its path does
  function automatic logic [TOK_W-1:0] label(input logic [TOK_W-1:0] tok, input int first_slot);
    int group;
    group = int'(tok[`SFJ_TOK_SLOT]) - first_slot;
    label = tok;
    label[`SFJ_TOK_GVALID] = tok[`SFJ_TOK_VALID] && group >= 0 && group < GROUPS;
    label[`SFJ_TOK_GROUP] = label[`SFJ_TOK_GVALID] ? 4'(group) : 4'd0;
  endfunction

  wire [TOK_W-1:0] cand_tok = label(tok_line[CAND_TAP], CLUSTER_FIRST_SLOT);
  wire [TOK_W-1:0] flags_tok = tok_line[FLAGS_TAP];
  wire [TOK_W-1:0] list_tok = label(tok_line[LIST_TAP], CLUSTER_FIRST_SLOT);
  wire [TOK_W-1:0] cal_tok = label(tok_line[CAL_TAP], JET_FIRST_SLOT);
  wire [TOK_W-1:0] jet_tok = label(tok_line[JET_TAP], JET_FIRST_SLOT);

  // Inputs of the unit
  logic [LISTS*CORE-1:0] s_cand;
  logic [LISTS*CORE-1:0] s_iso;
  logic [LISTS*LIST*CR_W-1:0] s_list;
  logic s_flags_valid;
  logic [`SFJ_XNUM_W-1:0] s_flags_xnum;
  logic [LANES-1:0] s_flags_miss;
  logic [LANES-1:0] s_flags_mism;
  logic [LANES-1:0] s_flags_crc;
  wire [OW-1:0] m_clu_data;
  wire m_clu_valid;
  wire m_clu_first;
  wire [3:0] m_clu_beat;
  wire [OW-1:0] m_out_data;
  wire m_out_valid;
  wire m_out_first;
  wire [3:0] m_out_beat;
  wire m_out_spy_rec;
  wire [2:0] m_out_spy_slot;

  sfj_clu_tx u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_cand_tok   (cand_tok),
      .s_cand       (s_cand),
      .s_iso        (s_iso),
      .s_tok        (list_tok),
      .s_list       (s_list),
      .s_flags_valid(s_flags_valid),
      .s_flags_xnum (s_flags_xnum),
      .s_flags_miss (s_flags_miss),
      .s_flags_mism (s_flags_mism),
      .s_flags_crc  (s_flags_crc),
      .m_clu_data   (m_clu_data),
      .m_clu_valid  (m_clu_valid),
      .m_clu_first  (m_clu_first),
      .m_clu_beat   (m_clu_beat)
  );

  // The jet frame sender, for the clocks of its frame only
  sfj_tx u_jet_tx (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_cal_tok     (cal_tok),
      .s_cal_jet     ('0),
      .s_tok         (jet_tok),
      .s_list        ('0),
      .s_flags_valid (s_flags_valid),
      .s_flags_xnum  (s_flags_xnum),
      .s_flags_miss  (s_flags_miss),
      .s_flags_mism  (s_flags_mism),
      .s_flags_crc   (s_flags_crc),
      .s_cfg_sum_thr ('0),
      .s_cfg_cnt_thr ('0),
      .s_mht_xnum    ('0),
      .s_mht_x       ('0),
      .s_mht_y       ('0),
      .s_mht_sat     ('0),
      .m_out_data    (m_out_data),
      .m_out_valid   (m_out_valid),
      .m_out_first   (m_out_first),
      .m_out_beat    (m_out_beat),
      .m_out_spy_rec (m_out_spy_rec),
      .m_out_spy_slot(m_out_spy_slot)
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
  localparam int CHECK_KINDS = 3;
  int unsigned kind_errors[CHECK_KINDS];
  string kind_name[CHECK_KINDS] = '{"frame clock", "frame beat", "frame crossing"};
  int unsigned errors = 0;
  int unsigned failures;
  int unsigned beats_checked = 0;
  int unsigned frames_whole = 0;
  int unsigned frames_cut = 0;
  int unsigned resets = 0;
  int unsigned listed = 0;
  int unsigned suspects = 0;
  string test_name;

  task automatic fail(input int kind, input string text);
    errors++;
    kind_errors[kind]++;
    if (kind_errors[kind] <= MAX_REPORTS) $display("ERROR: tb_clu_tx: clock %0d: %s", cycle, text);
  endtask

  // Crossing contents, by crossing number modulo the ring
  logic [LISTS*CORE-1:0] cand_of[RING][GROUPS];
  logic [LISTS*CORE-1:0] iso_of[RING][GROUPS];
  logic [LISTS*LIST*CR_W-1:0] list_of[RING];
  logic [LANES-1:0] miss_of[RING];
  logic [LANES-1:0] mism_of[RING];
  logic [LANES-1:0] crc_of[RING];
  logic [OW-1:0] frame_of[RING][12];

  // Order two clusters: higher ET, then lower row, then lower column
  function automatic logic better(input logic [CR_W-1:0] a, input logic [CR_W-1:0] b);
    if (a[`SFJ_CR_ET] != b[`SFJ_CR_ET]) return a[`SFJ_CR_ET] > b[`SFJ_CR_ET];
    if (a[`SFJ_CR_ROW] != b[`SFJ_CR_ROW]) return a[`SFJ_CR_ROW] < b[`SFJ_CR_ROW];
    return a[`SFJ_CR_COL] < b[`SFJ_CR_COL];
  endfunction

  // zlib CRC-32 of beats 0 to 10, one byte at a time, low byte first
  function automatic logic [31:0] frame_crc(input int index);
    logic [31:0] crc;
    logic [ 7:0] data;
    crc = 32'hFFFFFFFF;
    for (int beat = 0; beat < 11; beat++) begin
      for (int byte_index = 0; byte_index < OW / 8; byte_index++) begin
        data = frame_of[index][beat][byte_index*8+:8];
        crc  = crc ^ {24'd0, data};
        for (int k = 0; k < 8; k++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB88320 : crc >> 1;
      end
    end
    return ~crc;
  endfunction

  // Lane flags of a crossing
  // Most crossings are clean, some flag one lane of one layer, a few flag
  // lanes at random.
  function automatic logic [LANES-1:0] pick_flags(input int style);
    logic [LANES-1:0] flags;
    flags = '0;
    case (style)
      1: flags[rnd(LAYER_LANES)] = 1'b1;
      2: flags[`SFJ_HAD_LANE0+rnd(LAYER_LANES)] = 1'b1;
      3: for (int i = 0; i < LANES; i++) flags[i] = rnd(8) == 0;
      default: flags = '0;
    endcase
    return flags;
  endfunction

  // Draw a crossing and build its expected frame
  task automatic make_crossing(input logic [11:0] xnum);
    int index = xnum % RING;
    logic [CR_W-1:0] clusters[LISTS][MAX_CLUSTERS];
    int cluster_count[LISTS];
    int count[2*LISTS];
    int style;
    int density;
    logic [LAYER_LANES-1:0] column_error;
    logic [OW-1:0] beat;
    int unsigned level;

    // Lane flags
    style = rnd(8);
    miss_of[index] = pick_flags(style % 4 == 1 ? rnd(3) + 1 : 0);
    mism_of[index] = pick_flags(style % 4 == 2 ? rnd(3) + 1 : 0);
    crc_of[index] = pick_flags(style % 4 == 3 ? rnd(3) + 1 : 0);
    for (int c = 0; c < LAYER_LANES; c++) begin
      column_error[c] = miss_of[index][c] | mism_of[index][c] | crc_of[index][c] |
          miss_of[index][`SFJ_HAD_LANE0+c] | mism_of[index][`SFJ_HAD_LANE0+c] |
          crc_of[index][`SFJ_HAD_LANE0+c];
    end

    // Candidates of every group, with ET, flags and position
    density = rnd(4);
    level   = rnd(ET_MAX + 1);
    for (int l = 0; l < 2 * LISTS; l++) count[l] = 0;
    for (int l = 0; l < LISTS; l++) cluster_count[l] = 0;
    for (int group = 0; group < GROUPS; group++) begin
      cand_of[index][group] = '0;
      iso_of[index][group]  = '0;
      for (int l = 0; l < LISTS; l++) begin
        int want;
        case (density)
          0: want = 0;
          1: want = rnd(3);
          2: want = rnd(BOUND + 1);
          default: want = (rnd(4) == 0) ? BOUND : rnd(6);
        endcase
        while ($countones(
            cand_of[index][group][l*CORE+:CORE]
        ) < want)
        cand_of[index][group][l*CORE+rnd(CORE)] = 1'b1;
        for (int p = 0; p < CORE; p++) begin
          logic [CR_W-1:0] record;
          int row = 4 * group + p / CORE_COLS;
          int column = CORE_FIRST + p % CORE_COLS;
          iso_of[index][group][l*CORE+p] = rbit();
          if (!cand_of[index][group][l*CORE+p]) continue;
          record = '0;
          record[`SFJ_CR_VALID] = 1'b1;
          record[`SFJ_CR_SAT] = rnd(4) == 0;
          record[`SFJ_CR_BAD] = rnd(6) == 0;
          record[`SFJ_CR_ISO] = iso_of[index][group][l*CORE+p];
          record[`SFJ_CR_COL] = column[4:0];
          record[`SFJ_CR_ROW] = row[5:0];
          record[`SFJ_CR_ET] = ET_W'((rnd(3) == 0) ? level + rnd(2) : rnd(ET_MAX + 1));
          clusters[l][cluster_count[l]] = record;
          cluster_count[l]++;
          count[2*l]++;
          if (record[`SFJ_CR_ISO]) count[2*l+1]++;
        end
      end
    end

    // The final lists, best 12 of each
    list_of[index] = '0;
    for (int l = 0; l < LISTS; l++) begin
      logic used[MAX_CLUSTERS];
      for (int i = 0; i < cluster_count[l]; i++) used[i] = 1'b0;
      for (int place = 0; place < LIST && place < cluster_count[l]; place++) begin
        int best = -1;
        for (int i = 0; i < cluster_count[l]; i++) begin
          if (used[i]) continue;
          if (best < 0 || better(clusters[l][i], clusters[l][best])) best = i;
        end
        used[best] = 1'b1;
        list_of[index][(l*LIST+place)*CR_W+:CR_W] = clusters[l][best];
      end
    end

    // Header and counts
    beat = '0;
    beat[0+:12] = xnum;
    beat[LANE_W+:LAYER_LANES] = miss_of[index][0+:LAYER_LANES];
    beat[LANE_W+32+:LAYER_LANES] = miss_of[index][LAYER_LANES+:LAYER_LANES];
    beat[2*LANE_W+:LAYER_LANES] = mism_of[index][0+:LAYER_LANES];
    beat[2*LANE_W+32+:LAYER_LANES] = mism_of[index][LAYER_LANES+:LAYER_LANES];
    beat[3*LANE_W+:LAYER_LANES] = crc_of[index][0+:LAYER_LANES];
    beat[3*LANE_W+32+:LAYER_LANES] = crc_of[index][LAYER_LANES+:LAYER_LANES];
    frame_of[index][0] = beat;
    beat = '0;
    for (int k = 0; k < 2 * LISTS; k++) beat[k*8+:8] = 8'(count[k]);
    frame_of[index][1] = beat;

    // List words
    for (int b = 2; b < 12; b++) frame_of[index][b] = '0;
    for (int l = 0; l < LISTS; l++) begin
      for (int i = 0; i < LIST; i++) begin
        logic [CR_W-1:0] record;
        logic [31:0] word;
        logic reach;
        int column;
        record = list_of[index][(l*LIST+i)*CR_W+:CR_W];
        column = int'(record[`SFJ_CR_COL]);
        word   = '0;
        if (record[`SFJ_CR_VALID]) begin
          reach = 1'b0;
          for (int c = column - 1; c <= column + 2; c++) reach |= column_error[c];
          word[`SFJ_OC_ET] = record[`SFJ_CR_ET];
          word[`SFJ_OC_ETA] = record[`SFJ_CR_ROW];
          word[`SFJ_OC_PHI] = record[`SFJ_CR_COL];
          word[`SFJ_OC_ISO] = record[`SFJ_CR_ISO];
          word[`SFJ_OC_SAT] = record[`SFJ_CR_SAT];
          word[`SFJ_OC_SUSPECT] = record[`SFJ_CR_BAD] | reach;
          word[`SFJ_OC_VALID] = 1'b1;
        end
        frame_of[index][2+2*l+i/8][(i%8)*32+:32] = word;
      end
    end

    frame_of[index][11] = {224'd0, frame_crc(index)};
  endtask

  // Drive the inputs from the token line
  // Each input shows its crossing's data in the clocks that the pipeline
  // would, and random values elsewhere, so that a read in a wrong clock
  // shows. Candidates stay clear without a group.
  always @(negedge clk) begin
    logic [LISTS*LIST*CR_W-1:0] noise;
    int index;
    for (int i = 0; i < LISTS * LIST * CR_W; i += 16) noise[i+:16] = 16'(rnd32());
    s_cand <= '0;
    s_iso  <= {(LISTS * CORE / 16) {16'(rnd32())}};
    if (cand_tok[`SFJ_TOK_GVALID]) begin
      index = cand_tok[`SFJ_TOK_XNUM] % RING;
      s_cand <= cand_of[index][cand_tok[`SFJ_TOK_GROUP]];
      s_iso  <= iso_of[index][cand_tok[`SFJ_TOK_GROUP]];
    end
    s_list <= noise;
    if (list_tok[`SFJ_TOK_VALID] && list_tok[`SFJ_TOK_SLOT] == 4'd11)
      s_list <= list_of[list_tok[`SFJ_TOK_XNUM]%RING];
    s_flags_valid <= 1'b0;
    s_flags_xnum  <= 12'(rnd32());
    s_flags_miss  <= {LANES{rbit()}};
    s_flags_mism  <= {LANES{rbit()}};
    s_flags_crc   <= {LANES{rbit()}};
    if (flags_tok[`SFJ_TOK_VALID] && flags_tok[`SFJ_TOK_SLOT] == 4'd0) begin
      index = flags_tok[`SFJ_TOK_XNUM] % RING;
      s_flags_valid <= 1'b1;
      s_flags_xnum  <= flags_tok[`SFJ_TOK_XNUM];
      s_flags_miss  <= miss_of[index];
      s_flags_mism  <= mism_of[index];
      s_flags_crc   <= crc_of[index];
    end
  end

  // Compare every clock with the jet frame and every beat with its crossing
  // The crossing of a frame is the one whose jet token armed the frame two
  // clocks before its first beat.
  int frame_index = -1;
  int frame_beats = 0;

  always @(posedge clk) begin
    logic [TOK_W-1:0] armed;
    logic [OW-1:0] want;
    #1;
    if ((m_clu_valid !== m_out_valid) || (m_clu_first !== m_out_first) ||
        (m_clu_beat !== m_out_beat))
      fail(0, $sformatf(
           "cluster frame valid %b first %b beat %0d, jet frame %b %b %0d",
           m_clu_valid,
           m_clu_first,
           m_clu_beat,
           m_out_valid,
           m_out_first,
           m_out_beat
           ));

    // Close a frame that a reset cut
    if (frame_index >= 0 && !m_clu_valid) begin
      frames_cut++;
      frame_index = -1;
    end

    // Find the crossing of a new frame
    if (m_clu_first) begin
      armed = tok_line[JET_TAP+2];
      if (frame_index >= 0) frames_cut++;
      frame_index = -1;
      frame_beats = 0;
      if (!armed[`SFJ_TOK_VALID] || armed[`SFJ_TOK_SLOT] != 4'd8)
        fail(2, "frame starts without a crossing armed two clocks before");
      else frame_index = armed[`SFJ_TOK_XNUM] % RING;
    end

    // Compare the beat
    if (m_clu_valid && frame_index < 0) begin
      fail(2, $sformatf("beat %0d outside a frame", m_clu_beat));
    end else if (m_clu_valid) begin
      want = frame_of[frame_index][m_clu_beat];
      beats_checked++;
      frame_beats++;
      if (m_clu_beat >= 4'd2 && m_clu_beat <= 4'd5) begin
        for (int w = 0; w < 8; w++) begin
          listed += int'(want[w*32+`SFJ_OC_VALID]);
          suspects += int'(want[w*32+`SFJ_OC_SUSPECT]);
        end
      end
      if (m_clu_data !== want)
        fail(1, $sformatf("beat %0d: %h, expected %h", m_clu_beat, m_clu_data, want));
      if (m_clu_beat == 4'd11) begin
        if (frame_beats == 12) frames_whole++;
        frame_index = -1;
      end
    end
  end

  initial begin
    int unsigned seed;
    int total;
    logic [11:0] xnum;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "unit_clu_tx";
    if (!$value$plusargs("crossings=%d", total)) total = 2000;
    rng_state = 64'hC2B2_AE3D_27D4_EB4F ^ {32'd0, seed};
    repeat (4) void'(rnd32());
    for (int i = 0; i < CHECK_KINDS; i++) kind_errors[i] = 0;
    $display("tb_clu_tx: seed %0d, %0d crossings, taps %0d %0d %0d %0d", seed, total, CAND_TAP,
             LIST_TAP, CAL_TAP, JET_TAP);
    ttc_tok = '0;
    xnum = 12'(rnd(4096));

    // Reset
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Crossings, back to back with an occasional pause and reset
    // A reset hits any clock of a crossing, so that frames are cut at every
    // beat, and the next crossing starts at slot 0 as after a lock.
    for (int n = 0; n < total; n++) begin
      int reset_at;
      int pause;
      make_crossing(xnum);
      reset_at = (rnd(12) == 0) ? rnd(12) : -1;
      pause = (rnd(10) == 0) ? rnd(5) : 0;
      for (int slot = 0; slot < 12; slot++) begin
        logic [TOK_W-1:0] tok;
        tok = '0;
        tok[`SFJ_TOK_VALID] = 1'b1;
        tok[`SFJ_TOK_FIRST] = slot == 0;
        tok[`SFJ_TOK_GVALID] = slot < GROUPS;
        tok[`SFJ_TOK_SLOT] = 4'(slot);
        tok[`SFJ_TOK_GROUP] = slot < GROUPS ? 4'(slot) : 4'd0;
        tok[`SFJ_TOK_XNUM] = xnum;
        ttc_tok = tok;
        if (slot == reset_at) begin
          int length;
          length  = 1 + rnd(4);
          ttc_tok = '0;
          rst_n   = 1'b0;
          resets++;
          repeat (length) @(negedge clk);
          rst_n = 1'b1;
          break;
        end
        @(negedge clk);
      end
      ttc_tok = '0;
      repeat (pause) @(negedge clk);
      xnum = xnum + 12'd1;
      if (n % 500 == 499)
        $display(
            "tb_clu_tx: %0d crossings, %0d beats checked, %0d errors", n + 1, beats_checked, errors
        );
    end

    // Drain
    repeat (TAPS + 16) @(negedge clk);

    for (int i = 0; i < CHECK_KINDS; i++)
    if (kind_errors[i] != 0) $display("tb_clu_tx: %0d %s errors", kind_errors[i], kind_name[i]);
    $display(
        "tb_clu_tx: %0d whole frames, %0d cut by %0d resets, %0d beats, %0d listed, %0d suspect",
        frames_whole, frames_cut, resets, beats_checked, listed, suspects);
    failures = sfj_chk_pkg::failures;
    if (errors == 0 && failures == 0 && frames_whole >= MIN_FRAMES &&
        frames_cut >= MIN_CUT_FRAMES) begin
      $display("TEST PASSED %s", test_name);
    end else begin
      $error(
          "TEST FAILED %s: %0d errors, %0d assertion failures, %0d whole and %0d cut frames (at least %0d and %0d needed)",
          test_name, errors, failures, frames_whole, frames_cut, MIN_FRAMES, MIN_CUT_FRAMES);
    end
    $finish;
  end

  // Watchdog
  initial begin
    int unsigned limit;
    if (!$value$plusargs("max_clocks=%d", limit)) limit = 100000;
    wait (cycle >= limit);
    $error("tb_clu_tx: watchdog, no end after %0d clocks", limit);
    $finish;
  end

endmodule
