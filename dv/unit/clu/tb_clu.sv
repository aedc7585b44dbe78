// Cluster units testbench
`include "sfj_defs.vh"

module tb_clu;

  localparam int ROWS = `SFJ_ROWS;
  localparam int COLS = `SFJ_COLS;
  localparam int GROUP_ROWS = `SFJ_GROUP_ROWS;
  localparam int GROUP_TOWERS = `SFJ_GROUP_TOWERS;
  localparam int CORE_FIRST = `SFJ_CORE_FIRST;
  localparam int CORE_COLS = `SFJ_CORE_COLS;
  localparam int CORE = `SFJ_GROUP_CORE;
  localparam int TOK_W = `SFJ_TOK_W;
  localparam int TAB_W = `SFJ_CLU_SUM_W;
  localparam int ET_W = `SFJ_CLU_ET_W;
  localparam int SPAN = (GROUP_ROWS + 2) * (CORE_COLS + 2);
  localparam int LATENCY = `SFJ_LAT_CLU_WIN + `SFJ_LAT_CLU_MAX;
  localparam int ANCHOR_FIRST = CORE_FIRST - 1;
  localparam int ANCHOR_LAST = CORE_FIRST + CORE_COLS;
  localparam int ET_MAX = 1023;
  localparam int MIN_CROSSINGS = 400;
  localparam int MIN_CHECKS = 1000000;
  localparam int MAX_REPORTS = 12;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;

  logic [TOK_W-1:0] s_tok;
  logic [GROUP_TOWERS*TAB_W-1:0] s_em_sum;
  logic [GROUP_TOWERS*TAB_W-1:0] s_had_sum;
  logic [GROUP_TOWERS-1:0] s_em_sat;
  logic [GROUP_TOWERS-1:0] s_had_sat;
  logic [GROUP_TOWERS-1:0] s_em_bad;
  logic [GROUP_TOWERS-1:0] s_had_bad;
  logic [`SFJ_CLU_ROI_W-1:0] cfg_roi_thr;
  logic [`SFJ_EG_THR_W-1:0] cfg_eg_thr;
  logic [`SFJ_EG_HAD_VETO_W-1:0] cfg_eg_had_veto;
  logic [`SFJ_ISO_W-1:0] cfg_eg_em_iso;
  logic [`SFJ_ISO_W-1:0] cfg_eg_had_iso;
  logic [`SFJ_ISO_W-1:0] cfg_tau_em_iso;
  logic [`SFJ_CLU_TC_W-1:0] cfg_tau_thr;

  wire [TOK_W-1:0] win_tok;
  wire [SPAN*`SFJ_CLU_ROI_W-1:0] win_roi_sum;
  wire [CORE*`SFJ_CLU_CORE_W-1:0] win_had_core;
  wire [CORE*`SFJ_CLU_RING_W-1:0] win_em_ring;
  wire [CORE*`SFJ_CLU_RING_W-1:0] win_had_ring;
  wire [CORE*`SFJ_CLU_EC_W-1:0] win_em_cluster;
  wire [CORE-1:0] win_core_em_sat;
  wire [CORE-1:0] win_core_sat;
  wire [CORE-1:0] win_window_bad;
  wire [TOK_W-1:0] m_tok;
  wire [2*CORE-1:0] m_cand;
  wire [2*CORE*ET_W-1:0] m_et;
  wire [2*CORE-1:0] m_iso;
  wire [2*CORE-1:0] m_sat;
  wire [CORE-1:0] m_bad;

  sfj_clu_win u_win (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_tok        (s_tok),
      .s_em_sum     (s_em_sum),
      .s_had_sum    (s_had_sum),
      .s_em_sat     (s_em_sat),
      .s_had_sat    (s_had_sat),
      .s_em_bad     (s_em_bad),
      .s_had_bad    (s_had_bad),
      .m_tok        (win_tok),
      .m_roi_sum    (win_roi_sum),
      .m_had_core   (win_had_core),
      .m_em_ring    (win_em_ring),
      .m_had_ring   (win_had_ring),
      .m_em_cluster (win_em_cluster),
      .m_core_em_sat(win_core_em_sat),
      .m_core_sat   (win_core_sat),
      .m_window_bad (win_window_bad)
  );

  sfj_clu_max u_max (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_tok            (win_tok),
      .s_roi_sum        (win_roi_sum),
      .s_had_core       (win_had_core),
      .s_em_ring        (win_em_ring),
      .s_had_ring       (win_had_ring),
      .s_em_cluster     (win_em_cluster),
      .s_core_em_sat    (win_core_em_sat),
      .s_core_sat       (win_core_sat),
      .s_window_bad     (win_window_bad),
      .s_cfg_roi_thr    (cfg_roi_thr),
      .s_cfg_eg_thr     (cfg_eg_thr),
      .s_cfg_eg_had_veto(cfg_eg_had_veto),
      .s_cfg_eg_em_iso  (cfg_eg_em_iso),
      .s_cfg_eg_had_iso (cfg_eg_had_iso),
      .s_cfg_tau_em_iso (cfg_tau_em_iso),
      .s_cfg_tau_thr    (cfg_tau_thr),
      .m_tok            (m_tok),
      .m_cand           (m_cand),
      .m_et             (m_et),
      .m_iso            (m_iso),
      .m_sat            (m_sat),
      .m_bad            (m_bad)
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

  // Thresholds, in the order of the registers
  localparam int THRESHOLDS = 7;
  localparam int ROI_THR = 0;
  localparam int EG_THR = 1;
  localparam int EG_HAD_VETO = 2;
  localparam int EG_EM_ISO = 3;
  localparam int EG_HAD_ISO = 4;
  localparam int TAU_THR = 5;
  localparam int TAU_EM_ISO = 6;
  int unsigned thr_width[THRESHOLDS] = '{13, 11, 12, 14, 14, 13, 14};
  int unsigned thr_reset[THRESHOLDS] = '{10, 10, 4095, 0, 0, 10, 0};
  int unsigned active[THRESHOLDS];
  int unsigned loaded[THRESHOLDS];

  // Crossing under test
  int unsigned em[ROWS][COLS];
  int unsigned had[ROWS][COLS];
  logic em_sat[ROWS][COLS];
  logic had_sat[ROWS][COLS];
  logic em_bad[ROWS][COLS];
  logic had_bad[ROWS][COLS];
  logic [TAB_W-1:0] em_table[ROWS][COLS];
  logic [TAB_W-1:0] had_table[ROWS][COLS];

  // Reference quantities per anchor, columns 5 to 22
  int unsigned ref_e2[ROWS][COLS];
  int unsigned ref_h2[ROWS][COLS];
  int unsigned ref_r[ROWS][COLS];
  int unsigned ref_ei[ROWS][COLS];
  int unsigned ref_hi[ROWS][COLS];
  int unsigned ref_ec[ROWS][COLS];
  int unsigned ref_tc[ROWS][COLS];
  logic ref_roi[ROWS][COLS];
  logic ref_cand[2][ROWS][COLS];
  logic ref_iso[2][ROWS][COLS];
  logic ref_sat[2][ROWS][COLS];
  logic ref_bad[ROWS][COLS];

  // Expected outputs kept for the output side
  // The output of a crossing ends LATENCY clocks after its input, which is
  // before the crossing after the next one starts, so two copies are enough.
  logic keep_cand[2][2][ROWS][CORE_COLS];
  int unsigned keep_et[2][2][ROWS][CORE_COLS];
  logic keep_iso[2][2][ROWS][CORE_COLS];
  logic keep_sat[2][2][ROWS][CORE_COLS];
  logic keep_bad[2][ROWS][CORE_COLS];
  int unsigned keep_r[2][ROWS][CORE_COLS];

  // Check counters
  int unsigned checks = 0;
  int unsigned errors = 0;
  int unsigned failures;
  int unsigned crossings = 0;
  int unsigned rois = 0;
  int unsigned eg_count = 0;
  int unsigned tau_count = 0;
  int unsigned both_count = 0;
  int unsigned full_groups = 0;
  int unsigned resets = 0;
  localparam int KINDS_STIMULUS = 10;
  int unsigned kind_count[KINDS_STIMULUS];
  string test_name;

  localparam int KINDS = 7;
  int unsigned kind_errors[KINDS];
  string kind_name[KINDS] = '{
      "token", "candidate", "ET", "isolation", "saturated", "bad", "invariant"
  };

  task automatic fail(input int kind, input string text);
    errors++;
    kind_errors[kind]++;
    if (kind_errors[kind] <= MAX_REPORTS) $display("ERROR: tb_clu: clock %0d: %s", cycle, text);
  endtask

  // Tower sums with rows outside 0 to 39 read as zero
  function automatic int unsigned box(input int layer, input int row_first, input int row_last,
                                      input int col_first, input int col_last);
    int unsigned sum = 0;
    for (int r = row_first; r <= row_last; r++) begin
      if (r < 0 || r >= ROWS) continue;
      for (int c = col_first; c <= col_last; c++) sum += (layer == 0) ? em[r][c] : had[r][c];
    end
    return sum;
  endfunction

  function automatic logic box_flag(input int kind, input int row_first, input int row_last,
                                    input int col_first, input int col_last);
    logic found = 1'b0;
    for (int r = row_first; r <= row_last; r++) begin
      if (r < 0 || r >= ROWS) continue;
      for (int c = col_first; c <= col_last; c++) begin
        case (kind)
          0: found |= em_sat[r][c];
          1: found |= em_sat[r][c] | had_sat[r][c];
          default: found |= em_bad[r][c] | had_bad[r][c];
        endcase
      end
    end
    return found;
  endfunction

  // Reference clustering, straight from the towers
  task automatic reference_clusters();
    for (int r = 0; r < ROWS; r++) begin
      for (int x = ANCHOR_FIRST; x <= ANCHOR_LAST; x++) begin
        int unsigned pairs[4];
        ref_e2[r][x] = box(0, r, r + 1, x, x + 1);
        ref_h2[r][x] = box(1, r, r + 1, x, x + 1);
        ref_r[r][x]  = ref_e2[r][x] + ref_h2[r][x];
        ref_ei[r][x] = box(0, r - 1, r + 2, x - 1, x + 2) - ref_e2[r][x];
        ref_hi[r][x] = box(1, r - 1, r + 2, x - 1, x + 2) - ref_h2[r][x];
        pairs[0] = box(0, r, r, x, x + 1);
        pairs[1] = box(0, r + 1, r + 1, x, x + 1);
        pairs[2] = box(0, r, r + 1, x, x);
        pairs[3] = box(0, r, r + 1, x + 1, x + 1);
        ref_ec[r][x] = pairs[0];
        for (int i = 1; i < 4; i++) if (pairs[i] > ref_ec[r][x]) ref_ec[r][x] = pairs[i];
        ref_tc[r][x] = ref_ec[r][x] + ref_h2[r][x];
        ref_sat[0][r][x] = box_flag(0, r, r + 1, x, x + 1);
        ref_sat[1][r][x] = box_flag(1, r, r + 1, x, x + 1);
        ref_bad[r][x] = box_flag(2, r - 1, r + 2, x - 1, x + 2);
      end
    end
    for (int r = 0; r < ROWS; r++) begin
      for (int x = CORE_FIRST; x < CORE_FIRST + CORE_COLS; x++) begin
        logic is_roi;
        is_roi = ref_r[r][x] >= active[ROI_THR];
        for (int dr = -1; dr <= 1; dr++) begin
          for (int dx = -1; dx <= 1; dx++) begin
            int nr = r + dr;
            int nx = x + dx;
            if (dr == 0 && dx == 0) continue;
            if (nr < 0 || nr >= ROWS) continue;
            if (dr < 0 || (dr == 0 && dx < 0)) begin
              if (!(ref_r[r][x] > ref_r[nr][nx])) is_roi = 1'b0;
            end else begin
              if (!(ref_r[r][x] >= ref_r[nr][nx])) is_roi = 1'b0;
            end
          end
        end
        ref_roi[r][x] = is_roi;
        ref_cand[0][r][x] = is_roi && ref_ec[r][x] >= active[EG_THR] &&
            ref_h2[r][x] <= active[EG_HAD_VETO];
        ref_iso[0][r][x] = ref_ei[r][x] <= active[EG_EM_ISO] && ref_hi[r][x] <= active[EG_HAD_ISO];
        ref_cand[1][r][x] = is_roi && ref_tc[r][x] >= active[TAU_THR];
        ref_iso[1][r][x] = ref_ei[r][x] <= active[TAU_EM_ISO];
      end
    end
  endtask

  // Summed-area tables of the two layers, modulo 2^14
  task automatic build_tables();
    for (int r = 0; r < ROWS; r++) begin
      for (int c = 0; c < COLS; c++) begin
        int unsigned em_sum = 0;
        int unsigned had_sum = 0;
        for (int rr = 0; rr <= r; rr++) begin
          for (int cc = 0; cc <= c; cc++) begin
            em_sum += em[rr][cc];
            had_sum += had[rr][cc];
          end
        end
        em_table[r][c]  = TAB_W'(em_sum);
        had_table[r][c] = TAB_W'(had_sum);
      end
    end
  endtask

  task automatic clear_towers();
    for (int r = 0; r < ROWS; r++) begin
      for (int c = 0; c < COLS; c++) begin
        em[r][c] = 0;
        had[r][c] = 0;
        em_sat[r][c] = 1'b0;
        had_sat[r][c] = 1'b0;
        em_bad[r][c] = 1'b0;
        had_bad[r][c] = 1'b0;
      end
    end
  endtask

  // Set a tower, with the saturated flag of a full-scale layer
  task automatic put(input int layer, input int row, input int col, input int unsigned et);
    if (row < 0 || row >= ROWS || col < 0 || col >= COLS) return;
    if (et > ET_MAX) et = ET_MAX;
    if (layer == 0) begin
      em[row][col] = et;
      em_sat[row][col] = et == ET_MAX;
    end else begin
      had[row][col] = et;
      had_sat[row][col] = et == ET_MAX;
    end
  endtask

  task automatic mark_bad(input int layer, input int row, input int col);
    if (row < 0 || row >= ROWS || col < 0 || col >= COLS) return;
    if (layer == 0) em_bad[row][col] = 1'b1;
    else had_bad[row][col] = 1'b1;
  endtask

  // Add a shower around a tower, halving outwards
  task automatic add_shower(input int layer, input int row, input int col, input int unsigned peak,
                            input int spread);
    for (int dr = -spread; dr <= spread; dr++) begin
      for (int dc = -spread; dc <= spread; dc++) begin
        int r = row + dr;
        int c = col + dc;
        int unsigned old;
        if (r < 0 || r >= ROWS || c < 0 || c >= COLS) continue;
        old = (layer == 0) ? em[r][c] : had[r][c];
        put(layer, r, c, old + (peak >> ((dr < 0 ? -dr : dr) + (dc < 0 ? -dc : dc))));
      end
    end
  endtask

  // Draw thresholds that let clusters through
  task automatic draw_thresholds();
    loaded[ROI_THR] = rnd(8) == 0 ? rnd(8192) : rnd(120);
    loaded[EG_THR] = rnd(8) == 0 ? rnd(2048) : rnd(200);
    loaded[EG_HAD_VETO] = rnd(4) == 0 ? 4095 : rnd(600);
    loaded[EG_EM_ISO] = rnd(8) == 0 ? rnd(16384) : rnd(400);
    loaded[EG_HAD_ISO] = rnd(8) == 0 ? rnd(16384) : rnd(400);
    loaded[TAU_THR] = rnd(8) == 0 ? rnd(8192) : rnd(300);
    loaded[TAU_EM_ISO] = rnd(8) == 0 ? rnd(16384) : rnd(400);
  endtask

  // Move thresholds onto the quantities of one RoI
  // Every threshold meets its quantity exactly, except one drawn at random
  // that misses it by one. The RoI is found with the active thresholds,
  // which the crossing then replaces, so the reference is formed again
  // afterwards.
  task automatic thresholds_at_edge();
    int count = 0;
    int pick;
    int missed;
    for (int r = 0; r < ROWS; r++)
    for (int x = CORE_FIRST; x < CORE_FIRST + CORE_COLS; x++) if (ref_roi[r][x]) count++;
    if (count == 0) return;
    pick = rnd(count);
    missed = rnd(THRESHOLDS + 1);
    for (int r = 0; r < ROWS; r++) begin
      for (int x = CORE_FIRST; x < CORE_FIRST + CORE_COLS; x++) begin
        if (!ref_roi[r][x]) continue;
        if (pick-- != 0) continue;
        loaded[ROI_THR] = ref_r[r][x] + (missed == ROI_THR);
        loaded[EG_THR] = ref_ec[r][x] + (missed == EG_THR);
        loaded[EG_HAD_VETO] = ref_h2[r][x] - (missed == EG_HAD_VETO && ref_h2[r][x] > 0);
        loaded[EG_EM_ISO] = ref_ei[r][x] - (missed == EG_EM_ISO && ref_ei[r][x] > 0);
        loaded[EG_HAD_ISO] = ref_hi[r][x] - (missed == EG_HAD_ISO && ref_hi[r][x] > 0);
        loaded[TAU_THR] = ref_tc[r][x] + (missed == TAU_THR);
        loaded[TAU_EM_ISO] = ref_ei[r][x] - (missed == TAU_EM_ISO && ref_ei[r][x] > 0);
      end
    end
  endtask

  // Fill one crossing
  // Kinds: 0 showers over noise, 1 lone towers, 2 plateau, 3 the densest
  // RoI pattern, 4 clusters at the core edges and the η edges, 5 thresholds
  // on the quantities of an RoI, 6 saturated and bad towers, 7 random
  // towers and flags, 8 full-scale towers, 9 the four positions of a 2x2.
  task automatic make_crossing(input int kind, input int index, output logic edge_thresholds);
    edge_thresholds = 1'b0;
    clear_towers();
    case (kind)
      0: begin
        for (int r = 0; r < ROWS; r++) begin
          for (int c = 0; c < COLS; c++) begin
            if (rnd(4) == 0) put(0, r, c, rnd(8));
            if (rnd(4) == 0) put(1, r, c, rnd(8));
          end
        end
        repeat (1 + rnd(10)) begin
          int layer = rnd(3) == 0 ? 1 : 0;
          add_shower(layer, rnd(ROWS), rnd(COLS), 20 + rnd(1004), rnd(3));
          if (rnd(2) == 0) add_shower(1 - layer, rnd(ROWS), rnd(COLS), 10 + rnd(300), rnd(2));
        end
        for (int r = 0; r < ROWS; r++) begin
          for (int c = 0; c < COLS; c++) begin
            if (rnd(300) == 0) em_bad[r][c] = 1'b1;
            if (rnd(300) == 0) had_bad[r][c] = 1'b1;
          end
        end
      end
      1: begin
        repeat (1 + rnd(5)) begin
          int r = rnd(4) == 0 ? (rnd(2) == 0 ? rnd(2) : ROWS - 1 - rnd(2)) : rnd(ROWS);
          put(rnd(2), r, rnd(COLS), rnd(3) == 0 ? ET_MAX : 1 + rnd(ET_MAX));
        end
      end
      2: begin
        int unsigned level = 1 + rnd(60);
        int r0 = rnd(ROWS - 4);
        int c0 = rnd(COLS - 4);
        int height = 2 + rnd(9);
        int width = 2 + rnd(9);
        int layer = rnd(2);
        for (int r = r0; r < r0 + height && r < ROWS; r++)
        for (int c = c0; c < c0 + width && c < COLS; c++) put(layer, r, c, level);
      end
      3: begin
        int row_phase = rnd(2);
        int col_phase = rnd(2);
        int unsigned value = 1 + rnd(4);
        for (int r = row_phase; r < ROWS; r += 2) begin
          for (int c = col_phase + 1; c < COLS; c += 2) begin
            put(rnd(2), r, c, value);
            value += 3;
          end
        end
      end
      4: begin
        repeat (2 + rnd(5)) begin
          int r;
          int c;
          case (rnd(4))
            0: r = rnd(3);
            1: r = ROWS - 1 - rnd(3);
            default: r = rnd(ROWS);
          endcase
          case (rnd(6))
            0: c = 5;
            1: c = 6;
            2: c = 7;
            3: c = 21;
            4: c = 22;
            default: c = 23;
          endcase
          add_shower(rnd(2), r, c, 30 + rnd(990), rnd(2));
        end
      end
      5: begin
        repeat (1 + rnd(8)) begin
          add_shower(0, rnd(ROWS), CORE_FIRST + rnd(CORE_COLS), 20 + rnd(600), rnd(2));
          add_shower(1, rnd(ROWS), CORE_FIRST + rnd(CORE_COLS), 5 + rnd(300), rnd(2));
        end
        edge_thresholds = 1'b1;
      end
      6: begin
        repeat (2 + rnd(6)) begin
          int r = rnd(ROWS);
          int c = CORE_FIRST + rnd(CORE_COLS);
          add_shower(rnd(2), r, c, 200 + rnd(500), 1);
          case (rnd(4))
            0: put(rnd(2), r, c, ET_MAX);
            1: put(rnd(2), r + (rnd(2) == 0 ? -2 : 2), c + rnd(3) - 1, ET_MAX);
            2: begin
              if (rnd(2) == 0) mark_bad(rnd(2), r + (rnd(2) == 0 ? -2 : 2), c);
              else mark_bad(rnd(2), r, c + (rnd(2) == 0 ? -2 : 2));
            end
            default: mark_bad(rnd(2), r, c);
          endcase
        end
      end
      7: begin
        for (int r = 0; r < ROWS; r++) begin
          for (int c = 0; c < COLS; c++) begin
            em[r][c] = rnd(ET_MAX + 1);
            had[r][c] = rnd(ET_MAX + 1);
            em_sat[r][c] = rbit();
            had_sat[r][c] = rbit();
            em_bad[r][c] = rnd(8) == 0;
            had_bad[r][c] = rnd(8) == 0;
          end
        end
      end
      8: begin
        for (int r = 0; r < ROWS; r++) begin
          for (int c = 0; c < COLS; c++) begin
            put(0, r, c, ET_MAX - rnd(2));
            put(1, r, c, ET_MAX - rnd(2));
          end
        end
      end
      default: begin
        int r0 = 1 + 4 * rnd(9) + rnd(3);
        int c0 = CORE_FIRST + 1 + rnd(CORE_COLS - 1);
        put(rnd(2), r0 + (index % 4) / 2, c0 + index % 2, 1 + rnd(ET_MAX));
      end
    endcase
  endtask

  // Drive one input slot
  // Slots 0 to 9 carry table groups 0 to 9. The flush slots and the idle
  // clocks carry random data in a crossing with garbage, so that a unit
  // reading it as rows is caught. The configuration inputs hold the loaded
  // thresholds through a swapping crossing, as the shadow registers hold
  // still while a swap is busy, and are random elsewhere.
  task automatic drive_slot(input logic valid, input int slot, input logic [11:0] xnum,
                            input logic swap, input logic [3:0] spy, input logic garbage);
    logic [TOK_W-1:0] tok;
    logic [GROUP_TOWERS*TAB_W-1:0] em_sum;
    logic [GROUP_TOWERS*TAB_W-1:0] had_sum;
    logic [GROUP_TOWERS-1:0] em_sat_bits;
    logic [GROUP_TOWERS-1:0] had_sat_bits;
    logic [GROUP_TOWERS-1:0] em_bad_bits;
    logic [GROUP_TOWERS-1:0] had_bad_bits;
    logic gvalid;
    tok = '0;
    gvalid = valid && slot <= 9;
    tok[`SFJ_TOK_VALID] = valid;
    tok[`SFJ_TOK_FIRST] = valid && slot == 0;
    tok[`SFJ_TOK_SWAP] = valid && swap;
    tok[`SFJ_TOK_GVALID] = gvalid;
    tok[`SFJ_TOK_SLOT] = valid ? slot[3:0] : 4'd0;
    tok[`SFJ_TOK_GROUP] = gvalid ? slot[3:0] : 4'd0;
    tok[`SFJ_TOK_XNUM] = valid ? xnum : 12'd0;
    tok[`SFJ_TOK_SPY_REC] = valid && spy[3];
    tok[`SFJ_TOK_SPY_SLOT] = valid ? spy[2:0] : 3'd0;
    em_sum = '0;
    had_sum = '0;
    em_sat_bits = '0;
    had_sat_bits = '0;
    em_bad_bits = '0;
    had_bad_bits = '0;
    for (int k = 0; k < GROUP_ROWS; k++) begin
      for (int c = 0; c < COLS; c++) begin
        int i = k * COLS + c;
        int r = GROUP_ROWS * slot + k;
        if (gvalid) begin
          em_sum[i*TAB_W+:TAB_W] = em_table[r][c];
          had_sum[i*TAB_W+:TAB_W] = had_table[r][c];
          em_sat_bits[i] = em_sat[r][c];
          had_sat_bits[i] = had_sat[r][c];
          em_bad_bits[i] = em_bad[r][c];
          had_bad_bits[i] = had_bad[r][c];
        end else if (garbage) begin
          em_sum[i*TAB_W+:TAB_W] = TAB_W'(rnd32());
          had_sum[i*TAB_W+:TAB_W] = TAB_W'(rnd32());
          em_sat_bits[i] = rbit();
          had_sat_bits[i] = rbit();
          em_bad_bits[i] = rbit();
          had_bad_bits[i] = rbit();
        end
      end
    end
    s_tok <= tok;
    s_em_sum <= em_sum;
    s_had_sum <= had_sum;
    s_em_sat <= em_sat_bits;
    s_had_sat <= had_sat_bits;
    s_em_bad <= em_bad_bits;
    s_had_bad <= had_bad_bits;
    if (valid && swap) begin
      cfg_roi_thr <= 13'(loaded[ROI_THR]);
      cfg_eg_thr <= 11'(loaded[EG_THR]);
      cfg_eg_had_veto <= 12'(loaded[EG_HAD_VETO]);
      cfg_eg_em_iso <= 14'(loaded[EG_EM_ISO]);
      cfg_eg_had_iso <= 14'(loaded[EG_HAD_ISO]);
      cfg_tau_thr <= 13'(loaded[TAU_THR]);
      cfg_tau_em_iso <= 14'(loaded[TAU_EM_ISO]);
    end else begin
      cfg_roi_thr <= 13'(rnd32());
      cfg_eg_thr <= 11'(rnd32());
      cfg_eg_had_veto <= 12'(rnd32());
      cfg_eg_em_iso <= 14'(rnd32());
      cfg_eg_had_iso <= 14'(rnd32());
      cfg_tau_thr <= 13'(rnd32());
      cfg_tau_em_iso <= 14'(rnd32());
    end
  endtask

  // Expected tokens at the output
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

  task automatic keep_crossing(input int copy);
    for (int r = 0; r < ROWS; r++) begin
      for (int p = 0; p < CORE_COLS; p++) begin
        int x = CORE_FIRST + p;
        for (int l = 0; l < 2; l++) begin
          keep_cand[copy][l][r][p] = ref_cand[l][r][x];
          keep_et[copy][l][r][p] = (l == 0) ? ref_ec[r][x] : ref_tc[r][x];
          keep_iso[copy][l][r][p] = ref_iso[l][r][x];
          keep_sat[copy][l][r][p] = ref_sat[l][r][x];
        end
        keep_bad[copy][r][p] = ref_bad[r][x];
        keep_r[copy][r][p]   = ref_r[r][x];
      end
    end
  endtask

  // Candidates seen in the crossing, for the spacing check
  logic seen_cand[ROWS][CORE_COLS];

  // Compare one output clock
  task automatic check_output(input int unsigned now);
    logic [TOK_W-1:0] tok;
    int copy;
    int group;
    if (!ring_valid[now%RING]) begin
      checks += 2;
      if (m_tok !== '0) fail(0, $sformatf("token %h without a crossing", m_tok));
      if (m_cand !== '0) fail(1, $sformatf("candidates %h without a crossing", m_cand));
      return;
    end
    ring_valid[now%RING] = 1'b0;
    tok = ring_tok[now%RING];
    copy = ring_crossing[now%RING] % 2;
    group = int'(tok[`SFJ_TOK_GROUP]);
    checks++;
    if (m_tok !== tok) fail(0, $sformatf("slot %0d token %h, expected %h", tok[`SFJ_TOK_SLOT],
                                         m_tok, tok));
    if (!tok[`SFJ_TOK_GVALID]) begin
      checks++;
      if (m_cand !== '0) fail(1, $sformatf("slot %0d candidates %h without a group",
                                           tok[`SFJ_TOK_SLOT], m_cand));
      return;
    end
    for (int k = 0; k < GROUP_ROWS; k++) begin
      for (int p = 0; p < CORE_COLS; p++) begin
        int r = GROUP_ROWS * group + k;
        int pos = k * CORE_COLS + p;
        logic cand_seen = 1'b0;
        for (int l = 0; l < 2; l++) begin
          int at = l * CORE + pos;
          string where = $sformatf("%s at row %0d column %0d", l == 0 ? "e/γ" : "τ", r,
                                   CORE_FIRST + p);
          checks += 4;
          if (m_cand[at] !== keep_cand[copy][l][r][p])
            fail(1, $sformatf("%s candidate %b, expected %b (R %0d)", where, m_cand[at],
                              keep_cand[copy][l][r][p], keep_r[copy][r][p]));
          if (m_et[at*ET_W+:ET_W] !== ET_W'(keep_et[copy][l][r][p]))
            fail(2, $sformatf("%s ET %0d, expected %0d", where, m_et[at*ET_W+:ET_W],
                              keep_et[copy][l][r][p]));
          if (m_iso[at] !== keep_iso[copy][l][r][p])
            fail(3, $sformatf("%s isolated %b, expected %b", where, m_iso[at],
                              keep_iso[copy][l][r][p]));
          if (m_sat[at] !== keep_sat[copy][l][r][p])
            fail(4, $sformatf("%s saturated %b, expected %b", where, m_sat[at],
                              keep_sat[copy][l][r][p]));
          if (m_cand[at] === 1'b1) cand_seen = 1'b1;
        end
        checks++;
        if (m_bad[pos] !== keep_bad[copy][r][p])
          fail(5, $sformatf("row %0d column %0d bad %b, expected %b", r, CORE_FIRST + p,
                            m_bad[pos], keep_bad[copy][r][p]));
        seen_cand[r][p] = cand_seen;
        if (keep_cand[copy][0][r][p]) eg_count++;
        if (keep_cand[copy][1][r][p]) tau_count++;
        if (keep_cand[copy][0][r][p] && keep_cand[copy][1][r][p]) both_count++;
      end
    end
    if (group == `SFJ_GROUPS - 1) check_invariants();
  endtask

  // Check the spacing and the count of what the units sent
  // These hold for any input, so they are checked on the candidates seen.
  task automatic check_invariants();
    for (int group = 0; group < `SFJ_GROUPS; group++) begin
      int count = 0;
      for (int r = GROUP_ROWS * group; r < GROUP_ROWS * group + GROUP_ROWS; r++)
      for (int p = 0; p < CORE_COLS; p++) if (seen_cand[r][p]) count++;
      checks++;
      if (count > `SFJ_CLU_BOUND) fail(6, $sformatf("group %0d has %0d candidates", group, count));
      if (count == `SFJ_CLU_BOUND) full_groups++;
    end
    for (int r = 0; r < ROWS; r++) begin
      for (int p = 0; p < CORE_COLS; p++) begin
        if (!seen_cand[r][p]) continue;
        for (int r2 = r; r2 <= r + 1 && r2 < ROWS; r2++) begin
          for (int p2 = p - 1; p2 <= p + 1; p2++) begin
            if (p2 < 0 || p2 >= CORE_COLS || (r2 == r && p2 <= p)) continue;
            checks++;
            if (seen_cand[r2][p2])
              fail(6, $sformatf("candidates at (%0d,%0d) and (%0d,%0d) are adjacent", r,
                                CORE_FIRST + p, r2, CORE_FIRST + p2));
          end
        end
      end
    end
  endtask

  // Count the reference RoIs of a crossing
  task automatic count_rois();
    for (int r = 0; r < ROWS; r++)
    for (int x = CORE_FIRST; x < CORE_FIRST + CORE_COLS; x++) if (ref_roi[r][x]) rois++;
  endtask

  // Directed crossings first, then kinds drawn at random
  function automatic int pick_kind(input int index);
    if (index < KINDS_STIMULUS) return index;
    if (index < KINDS_STIMULUS + 4) return 9;
    return rnd(KINDS_STIMULUS);
  endfunction

  initial begin
    int unsigned seed;
    int total;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "unit_clu";
    if (!$value$plusargs("crossings=%d", total)) total = 700;
    rng_state = 64'hC2B2_AE3D_27D4_EB4F ^ {32'd0, seed};
    repeat (4) void'(rnd32());
    for (int i = 0; i < RING; i++) ring_valid[i] = 1'b0;
    for (int i = 0; i < KINDS_STIMULUS; i++) kind_count[i] = 0;
    for (int i = 0; i < KINDS; i++) kind_errors[i] = 0;
    for (int i = 0; i < THRESHOLDS; i++) active[i] = thr_reset[i];
    $display("tb_clu: seed %0d, %0d crossings", seed, total);

    s_tok = '0;
    s_em_sum = '0;
    s_had_sum = '0;
    s_em_sat = '0;
    s_had_sat = '0;
    s_em_bad = '0;
    s_had_bad = '0;
    cfg_roi_thr = '0;
    cfg_eg_thr = '0;
    cfg_eg_had_veto = '0;
    cfg_eg_em_iso = '0;
    cfg_eg_had_iso = '0;
    cfg_tau_thr = '0;
    cfg_tau_em_iso = '0;

    // Reset
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Run crossings, back to back or with idle clocks between them
    for (int n = 0; n < total; n++) begin
      int kind;
      logic [11:0] xnum;
      logic swap;
      logic [3:0] spy;
      int gap;
      logic garbage;
      logic edge_thresholds;
      int cut_slot;
      kind = pick_kind(n);
      xnum = 12'(rnd(4096));
      spy = 4'(rnd(16));
      gap = (rnd(4) == 0) ? rnd(5) : 0;
      garbage = rnd(2) == 1;
      cut_slot = (n > 20 && rnd(60) == 0) ? rnd(12) : -1;
      make_crossing(kind, n, edge_thresholds);
      build_tables();

      // Thresholds of the crossing
      // A swap loads new ones, and a crossing without one keeps the active set.
      swap = rnd(3) == 0 || edge_thresholds;
      if (swap) begin
        if (edge_thresholds) begin
          reference_clusters();
          thresholds_at_edge();
        end else begin
          draw_thresholds();
        end
        for (int i = 0; i < THRESHOLDS; i++) begin
          loaded[i] = loaded[i] % (1 << thr_width[i]);
          active[i] = loaded[i];
        end
      end
      reference_clusters();
      kind_count[kind]++;

      // Idle clocks
      for (int i = 0; i < gap; i++) begin
        check_output(cycle);
        drive_slot(1'b0, 0, 12'd0, 1'b0, 4'd0, garbage);
        @(negedge clk);
      end

      // Twelve slots, or a reset in the middle of the crossing
      for (int slot = 0; slot < 12; slot++) begin
        logic [TOK_W-1:0] tok;
        if (slot == cut_slot) begin
          rst_n = 1'b0;
          drive_slot(1'b0, 0, 12'd0, 1'b0, 4'd0, garbage);
          repeat (3) @(negedge clk);
          rst_n = 1'b1;
          for (int i = 0; i < RING; i++) ring_valid[i] = 1'b0;
          for (int i = 0; i < THRESHOLDS; i++) active[i] = thr_reset[i];
          resets++;
          break;
        end
        check_output(cycle);
        if (slot == 0) keep_crossing(n % 2);
        drive_slot(1'b1, slot, xnum, swap, spy, garbage);
        tok = '0;
        tok[`SFJ_TOK_VALID] = 1'b1;
        tok[`SFJ_TOK_FIRST] = slot == 0;
        tok[`SFJ_TOK_SWAP] = swap;
        tok[`SFJ_TOK_GVALID] = slot >= 1 && slot <= 10;
        tok[`SFJ_TOK_SLOT] = slot[3:0];
        tok[`SFJ_TOK_GROUP] = (slot >= 1 && slot <= 10) ? 4'(slot - 1) : 4'd0;
        tok[`SFJ_TOK_XNUM] = xnum;
        tok[`SFJ_TOK_SPY_REC] = spy[3];
        tok[`SFJ_TOK_SPY_SLOT] = spy[2:0];
        expect_token(cycle + LATENCY, tok, n);
        @(negedge clk);
      end
      if (cut_slot < 0) begin
        crossings++;
        count_rois();
      end
      if (n % 100 == 99)
        $display("tb_clu: %0d crossings, %0d checks, %0d errors", n + 1, checks, errors);
    end

    // Drain
    for (int i = 0; i < LATENCY + 4; i++) begin
      check_output(cycle);
      drive_slot(1'b0, 0, 12'd0, 1'b0, 4'd0, 1'b0);
      @(negedge clk);
    end

    $display("tb_clu: kinds: showers %0d, lone %0d, plateau %0d, densest %0d, edges %0d",
             kind_count[0], kind_count[1], kind_count[2], kind_count[3], kind_count[4]);
    $display("tb_clu: kinds: threshold edges %0d, saturated and bad %0d, random %0d",
             kind_count[5], kind_count[6], kind_count[7]);
    $display("tb_clu: kinds: full scale %0d, 2x2 positions %0d", kind_count[8], kind_count[9]);
    $display("tb_clu: %0d crossings, %0d resets, %0d RoIs, %0d e/γ, %0d τ, %0d both", crossings,
             resets, rois, eg_count, tau_count, both_count);
    $display("tb_clu: %0d groups with %0d candidates, %0d checks", full_groups,
             `SFJ_CLU_BOUND, checks);
    for (int kind = 0; kind < KINDS; kind++)
      if (kind_errors[kind] != 0) $display("tb_clu: %0d %s errors", kind_errors[kind],
                                           kind_name[kind]);
    failures = sfj_chk_pkg::failures;
    if (errors == 0 && failures == 0 && crossings >= MIN_CROSSINGS && checks >= MIN_CHECKS &&
        full_groups > 0) begin
      $display("TEST PASSED %s", test_name);
    end else begin
      $error("TEST FAILED %s: %0d errors, %0d assertion failures, %0d crossings, %0d checks, %0d full groups",
             test_name, errors, failures, crossings, checks, full_groups);
    end
    $finish;
  end

  // Watchdog
  initial begin
    int unsigned limit;
    if (!$value$plusargs("max_clocks=%d", limit)) limit = 200000;
    wait (cycle >= limit);
    $error("tb_clu: watchdog, no end after %0d clocks", limit);
    $finish;
  end

endmodule
