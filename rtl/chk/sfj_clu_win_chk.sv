// Cluster sums checker
`include "sfj_defs.vh"

module sfj_clu_win_chk (
    input logic                                                             clk,
    input logic                                                             rst_n,
    input logic [                                           `SFJ_TOK_W-1:0] s_tok,
    input logic [                     `SFJ_GROUP_TOWERS*`SFJ_CLU_SUM_W-1:0] s_em_sum,
    input logic [                     `SFJ_GROUP_TOWERS*`SFJ_CLU_SUM_W-1:0] s_had_sum,
    input logic [                                    `SFJ_GROUP_TOWERS-1:0] s_em_sat,
    input logic [                                    `SFJ_GROUP_TOWERS-1:0] s_had_sat,
    input logic [                                    `SFJ_GROUP_TOWERS-1:0] s_em_bad,
    input logic [                                    `SFJ_GROUP_TOWERS-1:0] s_had_bad,
    input logic [                                           `SFJ_TOK_W-1:0] m_tok,
    input logic [(`SFJ_GROUP_ROWS+2)*(`SFJ_CORE_COLS+2)*`SFJ_CLU_ROI_W-1:0] m_roi_sum,
    input logic [                      `SFJ_GROUP_CORE*`SFJ_CLU_CORE_W-1:0] m_had_core,
    input logic [                      `SFJ_GROUP_CORE*`SFJ_CLU_RING_W-1:0] m_em_ring,
    input logic [                      `SFJ_GROUP_CORE*`SFJ_CLU_RING_W-1:0] m_had_ring,
    input logic [                        `SFJ_GROUP_CORE*`SFJ_CLU_EC_W-1:0] m_em_cluster,
    input logic [                                      `SFJ_GROUP_CORE-1:0] m_core_em_sat,
    input logic [                                      `SFJ_GROUP_CORE-1:0] m_core_sat,
    input logic [                                      `SFJ_GROUP_CORE-1:0] m_window_bad
);

  // Hold off checks in the last clock of a reset
  // disable iff reads rst_n after the clock edge, so an attempt that starts
  // in the last reset clock would see state that the reset has just cleared.
  logic rst_n_past;
  always_ff @(posedge clk) rst_n_past <= rst_n;

  localparam int TOK_W = `SFJ_TOK_W;
  localparam int LAG = `SFJ_LAT_CLU_WIN;
  localparam int ROWS = `SFJ_ROWS;
  localparam int COLS = `SFJ_COLS;
  localparam int GROUPS = `SFJ_GROUPS;
  localparam int GROUP_ROWS = `SFJ_GROUP_ROWS;
  localparam int TOWERS = `SFJ_GROUP_TOWERS;
  localparam int TAB_W = `SFJ_CLU_SUM_W;
  localparam int CORE_FIRST = `SFJ_CORE_FIRST;
  localparam int CORE_COLS = `SFJ_CORE_COLS;
  localparam int SPAN_COLS = CORE_COLS + 2;
  localparam int SPAN_ROWS = GROUP_ROWS + 2;
  localparam int ROI_W = `SFJ_CLU_ROI_W;
  localparam int CORE_W = `SFJ_CLU_CORE_W;
  localparam int RING_W = `SFJ_CLU_RING_W;
  localparam int EC_W = `SFJ_CLU_EC_W;

  // Token bits that the unit passes on unchanged
  function automatic logic [TOK_W-1:0] kept_bits();
    kept_bits = '1;
    kept_bits[`SFJ_TOK_GVALID] = 1'b0;
    kept_bits[`SFJ_TOK_GROUP] = '0;
  endfunction

  localparam logic [TOK_W-1:0] KEPT = kept_bits();

  // Keep every table group of the crossing with the crossing's serial number
  // The serial number counts first slots, so a group of a cut crossing never
  // stands in for a group of the next one.
  logic [TAB_W-1:0] em_table[GROUPS][TOWERS];
  logic [TAB_W-1:0] had_table[GROUPS][TOWERS];
  logic [TOWERS-1:0] em_sat_flag[GROUPS];
  logic [TOWERS-1:0] had_sat_flag[GROUPS];
  logic [TOWERS-1:0] bad_flag[GROUPS];
  logic [GROUPS-1:0] held;
  int unsigned held_serial[GROUPS];
  int unsigned serial_reg;
  int unsigned serial_line[LAG];
  logic [LAG:0] warm_reg;

  wire [3:0] in_group = s_tok[`SFJ_TOK_GROUP];
  wire in_first = s_tok[`SFJ_TOK_VALID] && s_tok[`SFJ_TOK_FIRST];
  wire [31:0] serial_now = in_first ? serial_reg + 1 : serial_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
      serial_reg <= 0;
      warm_reg <= '0;
    end else begin
      serial_reg <= serial_now;
      warm_reg   <= {warm_reg[LAG-1:0], 1'b1};
      if (s_tok[`SFJ_TOK_VALID] && s_tok[`SFJ_TOK_GVALID] && int'(in_group) < GROUPS) begin
        held[in_group] <= 1'b1;
        held_serial[in_group] <= serial_now;
        em_sat_flag[in_group] <= s_em_sat;
        had_sat_flag[in_group] <= s_had_sat;
        bad_flag[in_group] <= s_em_bad | s_had_bad;
        for (int i = 0; i < TOWERS; i++) begin
          em_table[in_group][i]  <= s_em_sum[i*TAB_W+:TAB_W];
          had_table[in_group][i] <= s_had_sum[i*TAB_W+:TAB_W];
        end
      end
    end
    serial_line[0] <= serial_now;
    for (int i = 1; i < LAG; i++) serial_line[i] <= serial_line[i-1];
  end

  // Read a table entry, with rows and columns before the first as zero
  function automatic int table_at(input int layer, input int row, input int col);
    if (row < 0 || col < 0) return 0;
    return layer == 0 ? int'(em_table[row/GROUP_ROWS][(row%GROUP_ROWS)*COLS+col]) :
        int'(had_table[row/GROUP_ROWS][(row%GROUP_ROWS)*COLS+col]);
  endfunction

  // Recover a tower from four table entries
  // Rows outside 0 to 39 hold nothing.
  function automatic int tower(input int layer, input int row, input int col);
    int value;
    if (row < 0 || row >= ROWS) return 0;
    value = table_at(layer, row, col) - table_at(layer, row - 1, col) -
        table_at(layer, row, col - 1) + table_at(layer, row - 1, col - 1);
    return value & ((1 << TAB_W) - 1);
  endfunction

  function automatic int towers(input int layer, input int row_first, input int row_last,
                                input int col_first, input int col_last);
    int sum = 0;
    for (int r = row_first; r <= row_last; r++) begin
      for (int c = col_first; c <= col_last; c++) sum += tower(layer, r, c);
    end
    return sum;
  endfunction

  function automatic logic flag_at(input int kind, input int row, input int col);
    if (row < 0 || row >= ROWS) return 1'b0;
    case (kind)
      0: return em_sat_flag[row/GROUP_ROWS][(row%GROUP_ROWS)*COLS+col];
      1:
      return em_sat_flag[row/GROUP_ROWS][(row%GROUP_ROWS)*COLS+col] |
          had_sat_flag[row/GROUP_ROWS][(row%GROUP_ROWS)*COLS+col];
      default: return bad_flag[row/GROUP_ROWS][(row%GROUP_ROWS)*COLS+col];
    endcase
  endfunction

  function automatic logic flags(input int kind, input int row_first, input int row_last,
                                 input int col_first, input int col_last);
    logic found = 1'b0;
    for (int r = row_first; r <= row_last; r++) begin
      for (int c = col_first; c <= col_last; c++) found |= flag_at(kind, r, c);
    end
    return found;
  endfunction

  // Find whether the tables of the decided group are all held
  wire out_decided = m_tok[`SFJ_TOK_GVALID];
  wire [3:0] out_group = m_tok[`SFJ_TOK_GROUP];
  function automatic logic groups_held(input int group);
    logic found = group < GROUPS;
    for (int g = group - 1; g <= group + 1; g++) begin
      if (g >= 0 && g < GROUPS && (!held[g] || held_serial[g] != serial_line[LAG-1])) begin
        found = 1'b0;
      end
    end
    return found;
  endfunction

  logic tables_held;
  always_comb tables_held = groups_held(int'(out_group));

  // Form every output quantity from the towers of the held tables
  // Bits: R, H2, rings, Ec, core saturated, window bad.
  function automatic logic [5:0] quantities_ok(input int group);
    logic [5:0] result = '1;
    int first_row = GROUP_ROWS * group;
    for (int k = 0; k < SPAN_ROWS; k++) begin
      for (int b = 0; b < SPAN_COLS; b++) begin
        int r = first_row - 1 + k;
        int x = CORE_FIRST - 1 + b;
        int roi = towers(0, r, r + 1, x, x + 1) + towers(1, r, r + 1, x, x + 1);
        if (int'(m_roi_sum[(k*SPAN_COLS+b)*ROI_W+:ROI_W]) != roi) result[0] = 1'b0;
      end
    end
    for (int k = 0; k < GROUP_ROWS; k++) begin
      for (int p = 0; p < CORE_COLS; p++) begin
        int r = first_row + k;
        int x = CORE_FIRST + p;
        int pos = k * CORE_COLS + p;
        int cluster = towers(0, r, r, x, x + 1);
        int pair = towers(0, r + 1, r + 1, x, x + 1);
        if (pair > cluster) cluster = pair;
        pair = towers(0, r, r + 1, x, x);
        if (pair > cluster) cluster = pair;
        pair = towers(0, r, r + 1, x + 1, x + 1);
        if (pair > cluster) cluster = pair;
        if (int'(m_had_core[pos*CORE_W+:CORE_W]) != towers(1, r, r + 1, x, x + 1)) result[1] = 1'b0;
        if (int'(m_em_ring[pos*RING_W+:RING_W]) != towers(
                0, r - 1, r + 2, x - 1, x + 2
            ) - towers(
                0, r, r + 1, x, x + 1
            ))
          result[2] = 1'b0;
        if (int'(m_had_ring[pos*RING_W+:RING_W]) != towers(
                1, r - 1, r + 2, x - 1, x + 2
            ) - towers(
                1, r, r + 1, x, x + 1
            ))
          result[2] = 1'b0;
        if (int'(m_em_cluster[pos*EC_W+:EC_W]) != cluster) result[3] = 1'b0;
        if (m_core_em_sat[pos] != flags(0, r, r + 1, x, x + 1)) result[4] = 1'b0;
        if (m_core_sat[pos] != flags(1, r, r + 1, x, x + 1)) result[4] = 1'b0;
        if (m_window_bad[pos] != flags(2, r - 1, r + 2, x - 1, x + 2)) result[5] = 1'b0;
      end
    end
    return result;
  endfunction

  logic [5:0] ok;
  always_comb ok = (out_decided && tables_held) ? quantities_ok(int'(out_group)) : '1;

  wire roi_ok = ok[0];
  wire had_core_ok = ok[1];
  wire ring_ok = ok[2];
  wire cluster_ok = ok[3];
  wire sat_ok = ok[4];
  wire bad_ok = ok[5];

  // Link the decided group to the table groups at the input
  logic [TOK_W-1:0] in_tok_line[LAG+1];

  always_ff @(posedge clk) begin
    in_tok_line[0] <= s_tok;
    for (int i = 1; i <= LAG; i++) in_tok_line[i] <= in_tok_line[i-1];
  end

  wire [TOK_W-1:0] decided_tok = in_tok_line[LAG-1];
  wire [TOK_W-1:0] held_tok = in_tok_line[LAG];
  wire [3:0] held_group = held_tok[`SFJ_TOK_GROUP];
  wire next_group = (int'(held_group) == GROUPS - 1) || (decided_tok[`SFJ_TOK_GVALID] &&
      (decided_tok[`SFJ_TOK_GROUP] == held_group + 4'd1));
  wire follows = decided_tok[`SFJ_TOK_VALID] && held_tok[`SFJ_TOK_GVALID] &&
      (decided_tok[`SFJ_TOK_SLOT] == held_tok[`SFJ_TOK_SLOT] + 4'd1) &&
      (decided_tok[`SFJ_TOK_XNUM] == held_tok[`SFJ_TOK_XNUM]) && next_group &&
      (int'(held_group) < GROUPS);

  // Pass the token on with only the group rewritten
  a_token_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      warm_reg[LAG-1] |-> ((m_tok & KEPT) == (in_tok_line[LAG-1] & KEPT)))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Label slot j+1 with anchor group j
  a_group_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      out_decided |-> (m_tok[`SFJ_TOK_VALID] && (m_tok[`SFJ_TOK_SLOT] >= 4'd1) &&
      (out_group == m_tok[`SFJ_TOK_SLOT] - 4'd1) && (int'(out_group) < GROUPS)))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Decide exactly when table group j+1, or the flush slot after group 9,
  // follows group j in the next clock of its crossing
  a_group_follows :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      warm_reg[LAG] |-> (out_decided == follows))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Every table group that the decision reads belongs to the crossing
  a_tables_held :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) out_decided |-> tables_held)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Each quantity equals its definition over the towers
  a_roi_sum :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) out_decided |-> roi_ok)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_had_core :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) out_decided |-> had_core_ok)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_ring :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) out_decided |-> ring_ok)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_em_cluster :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) out_decided |-> cluster_ok)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_core_sat :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) out_decided |-> sat_ok)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_window_bad :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) out_decided |-> bad_ok)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

endmodule

bind sfj_clu_win sfj_clu_win_chk u_sfj_clu_win_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_tok        (s_tok),
    .s_em_sum     (s_em_sum),
    .s_had_sum    (s_had_sum),
    .s_em_sat     (s_em_sat),
    .s_had_sat    (s_had_sat),
    .s_em_bad     (s_em_bad),
    .s_had_bad    (s_had_bad),
    .m_tok        (m_tok),
    .m_roi_sum    (m_roi_sum),
    .m_had_core   (m_had_core),
    .m_em_ring    (m_em_ring),
    .m_had_ring   (m_had_ring),
    .m_em_cluster (m_em_cluster),
    .m_core_em_sat(m_core_em_sat),
    .m_core_sat   (m_core_sat),
    .m_window_bad (m_window_bad)
);
