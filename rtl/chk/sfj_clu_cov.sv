// Cluster cover points
`include "sfj_defs.vh"

module sfj_clu_win_cov (
    input logic                                                             clk,
    input logic                                                             rst_n,
    input logic [                                           `SFJ_TOK_W-1:0] s_tok,
    input logic [                                    `SFJ_GROUP_TOWERS-1:0] s_em_sat,
    input logic [                                    `SFJ_GROUP_TOWERS-1:0] s_had_sat,
    input logic [                                    `SFJ_GROUP_TOWERS-1:0] s_em_bad,
    input logic [                                    `SFJ_GROUP_TOWERS-1:0] s_had_bad,
    input logic [                                           `SFJ_TOK_W-1:0] m_tok,
    input logic [(`SFJ_GROUP_ROWS+2)*(`SFJ_CORE_COLS+2)*`SFJ_CLU_ROI_W-1:0] m_roi_sum,
    input logic [                                      `SFJ_GROUP_CORE-1:0] m_core_sat,
    input logic [                                      `SFJ_GROUP_CORE-1:0] m_window_bad
);

  localparam int LAG = `SFJ_LAT_CLU_WIN;
  localparam int ROWS = `SFJ_ROWS;
  localparam int COLS = `SFJ_COLS;
  localparam int GROUPS = `SFJ_GROUPS;
  localparam int GROUP_ROWS = `SFJ_GROUP_ROWS;
  localparam int TOWERS = `SFJ_GROUP_TOWERS;
  localparam int CORE_FIRST = `SFJ_CORE_FIRST;
  localparam int CORE_COLS = `SFJ_CORE_COLS;
  localparam int SPAN_COLS = CORE_COLS + 2;
  localparam int ROI_W = `SFJ_CLU_ROI_W;

  // Keep the flags of every table group with the crossing's serial number
  logic [TOWERS-1:0] sat_flag[GROUPS];
  logic [TOWERS-1:0] bad_flag[GROUPS];
  logic [GROUPS-1:0] held;
  int unsigned held_serial[GROUPS];
  int unsigned serial_reg;
  int unsigned serial_line[LAG];

  wire [3:0] in_group = s_tok[`SFJ_TOK_GROUP];
  wire in_first = s_tok[`SFJ_TOK_VALID] && s_tok[`SFJ_TOK_FIRST];
  wire [31:0] serial_now = in_first ? serial_reg + 1 : serial_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
      serial_reg <= 0;
    end else begin
      serial_reg <= serial_now;
      if (s_tok[`SFJ_TOK_VALID] && s_tok[`SFJ_TOK_GVALID] && int'(in_group) < GROUPS) begin
        held[in_group] <= 1'b1;
        held_serial[in_group] <= serial_now;
        sat_flag[in_group] <= s_em_sat | s_had_sat;
        bad_flag[in_group] <= s_em_bad | s_had_bad;
      end
    end
    serial_line[0] <= serial_now;
    for (int i = 1; i < LAG; i++) serial_line[i] <= serial_line[i-1];
  end

  function automatic logic flags(input logic bad, input int row_first, input int row_last,
                                 input int col_first, input int col_last);
    logic found = 1'b0;
    for (int r = row_first; r <= row_last; r++) begin
      if (r < 0 || r >= ROWS) continue;
      for (int c = col_first; c <= col_last; c++) begin
        found |= bad ? bad_flag[r/GROUP_ROWS][(r%GROUP_ROWS)*COLS+c] :
            sat_flag[r/GROUP_ROWS][(r%GROUP_ROWS)*COLS+c];
      end
    end
    return found;
  endfunction

  function automatic int span_sum(input int row, input int col);
    return int'(m_roi_sum[(row*SPAN_COLS+col)*ROI_W+:ROI_W]);
  endfunction

  // Mark the local maxima whose flags come from the ring alone
  // A local maximum here is an RoI without its threshold, found from the
  // sums that the unit sent.
  function automatic logic [2:0] group_hits(input int group);
    logic [2:0] result = '0;
    for (int k = 0; k < GROUP_ROWS; k++) begin
      for (int p = 0; p < CORE_COLS; p++) begin
        int   sum = span_sum(k + 1, p + 1);
        int   r = GROUP_ROWS * group + k;
        int   x = CORE_FIRST + p;
        logic peak = sum > 0;
        for (int dr = -1; dr <= 1; dr++) begin
          for (int dc = -1; dc <= 1; dc++) begin
            if ((dr == 0 && dc == 0) || r + dr < 0 || r + dr >= ROWS) continue;
            if (dr < 0 || (dr == 0 && dc < 0)) begin
              if (!(sum > span_sum(k + 1 + dr, p + 1 + dc))) peak = 1'b0;
            end else if (!(sum >= span_sum(k + 1 + dr, p + 1 + dc))) begin
              peak = 1'b0;
            end
          end
        end
        if (peak && m_core_sat[k*CORE_COLS+p]) result[0] = 1'b1;
        if (peak && !m_core_sat[k*CORE_COLS+p] && flags(1'b0, r - 1, r + 2, x - 1, x + 2))
          result[1] = 1'b1;
        if (peak && m_window_bad[k*CORE_COLS+p] && !flags(1'b1, r, r + 1, x, x + 1))
          result[2] = 1'b1;
      end
    end
    return result;
  endfunction

  function automatic logic groups_held(input int group);
    logic found = group < GROUPS;
    for (int g = group - 1; g <= group + 1; g++) begin
      if (g >= 0 && g < GROUPS && (!held[g] || held_serial[g] != serial_line[LAG-1])) begin
        found = 1'b0;
      end
    end
    return found;
  endfunction

  // Mark the local maxima whose flags come from the ring alone
  // A local maximum here is an RoI without its threshold, found from the
  // sums that the unit sent.
  wire decided = m_tok[`SFJ_TOK_GVALID];
  logic [2:0] hits;
  always_comb begin
    hits = '0;
    if (decided && groups_held(int'(m_tok[`SFJ_TOK_GROUP]))) begin
      hits = group_hits(int'(m_tok[`SFJ_TOK_GROUP]));
    end
  end

  c_sat_core :
  cover property (@(posedge clk) disable iff (!rst_n) hits[0]);

  c_sat_ring_only :
  cover property (@(posedge clk) disable iff (!rst_n) hits[1]);

  c_bad_ring_only :
  cover property (@(posedge clk) disable iff (!rst_n) hits[2]);

endmodule

module sfj_clu_max_cov #(
    parameter int CORE_COLS = `SFJ_CORE_COLS
) (
    input logic                                                        clk,
    input logic                                                        rst_n,
    input logic [(`SFJ_GROUP_ROWS+2)*(CORE_COLS+2)*`SFJ_CLU_ROI_W-1:0] s_roi_sum,
    input logic [       `SFJ_GROUP_ROWS*CORE_COLS*`SFJ_CLU_CORE_W-1:0] s_had_core,
    input logic [       `SFJ_GROUP_ROWS*CORE_COLS*`SFJ_CLU_RING_W-1:0] s_em_ring,
    input logic [       `SFJ_GROUP_ROWS*CORE_COLS*`SFJ_CLU_RING_W-1:0] s_had_ring,
    input logic [         `SFJ_GROUP_ROWS*CORE_COLS*`SFJ_CLU_EC_W-1:0] s_em_cluster,
    input logic [                                  `SFJ_CLU_ROI_W-1:0] roi_thr,
    input logic [                                   `SFJ_EG_THR_W-1:0] eg_thr,
    input logic [                              `SFJ_EG_HAD_VETO_W-1:0] eg_had_veto,
    input logic [                                      `SFJ_ISO_W-1:0] eg_em_iso,
    input logic [                                      `SFJ_ISO_W-1:0] eg_had_iso,
    input logic [                                      `SFJ_ISO_W-1:0] tau_em_iso,
    input logic [                                   `SFJ_CLU_TC_W-1:0] tau_thr,
    input logic [                       `SFJ_GROUP_ROWS*CORE_COLS-1:0] roi,
    input logic [                                      `SFJ_TOK_W-1:0] m_tok,
    input logic [        `SFJ_CLU_LISTS*`SFJ_GROUP_ROWS*CORE_COLS-1:0] m_cand,
    input logic [        `SFJ_CLU_LISTS*`SFJ_GROUP_ROWS*CORE_COLS-1:0] m_iso
);

  localparam int GROUPS = `SFJ_GROUPS;
  localparam int ROWS = `SFJ_GROUP_ROWS;
  localparam int CORE = ROWS * CORE_COLS;
  localparam int SPAN_ROWS = ROWS + 2;
  localparam int SPAN_COLS = CORE_COLS + 2;
  localparam int SPAN = SPAN_ROWS * SPAN_COLS;
  localparam int ROI_W = `SFJ_CLU_ROI_W;
  localparam int CORE_W = `SFJ_CLU_CORE_W;
  localparam int RING_W = `SFJ_CLU_RING_W;
  localparam int EC_W = `SFJ_CLU_EC_W;
  localparam int EG = `SFJ_CLU_EG * CORE;
  localparam int TAU = `SFJ_CLU_TAU * CORE;

  // Line the input quantities up with the outputs
  logic [SPAN*ROI_W-1:0] roi_sum_line[2];
  logic [CORE*CORE_W-1:0] had_core_line[2];
  logic [CORE*RING_W-1:0] em_ring_line[2];
  logic [CORE*RING_W-1:0] had_ring_line[2];
  logic [CORE*EC_W-1:0] em_cluster_line[2];
  logic [CORE-1:0] roi_out;
  logic [2*CORE_COLS-1:0] tail_reg;
  logic tail_valid_reg;
  logic [3:0] tail_group_reg;
  logic [`SFJ_XNUM_W-1:0] tail_xnum_reg;

  always_ff @(posedge clk) begin
    roi_sum_line[0]    <= s_roi_sum;
    had_core_line[0]   <= s_had_core;
    em_ring_line[0]    <= s_em_ring;
    had_ring_line[0]   <= s_had_ring;
    em_cluster_line[0] <= s_em_cluster;
    roi_sum_line[1]    <= roi_sum_line[0];
    had_core_line[1]   <= had_core_line[0];
    em_ring_line[1]    <= em_ring_line[0];
    had_ring_line[1]   <= had_ring_line[0];
    em_cluster_line[1] <= em_cluster_line[0];
    roi_out            <= roi;
    tail_reg           <= roi_out[(ROWS-2)*CORE_COLS+:2*CORE_COLS];
    tail_group_reg     <= m_tok[`SFJ_TOK_GROUP];
    tail_xnum_reg      <= m_tok[`SFJ_TOK_XNUM];
    if (!rst_n) tail_valid_reg <= 1'b0;
    else tail_valid_reg <= m_tok[`SFJ_TOK_GVALID];
  end

  function automatic int span_sum(input int row, input int col);
    return int'(roi_sum_line[1][(row*SPAN_COLS+col)*ROI_W+:ROI_W]);
  endfunction

  wire decided = m_tok[`SFJ_TOK_GVALID] && int'(m_tok[`SFJ_TOK_GROUP]) < GROUPS;
  wire follows = decided && tail_valid_reg &&
      (m_tok[`SFJ_TOK_GROUP] == tail_group_reg + 4'd1) && (m_tok[`SFJ_TOK_XNUM] == tail_xnum_reg);

  // Hits of the decided group
  // Lone towers are found from their footprint: an RoI with an empty ring
  // whose diagonal neighbour below holds its whole sum has a single tower
  // at that neighbour's anchor, indexed here by row and column parity.
  localparam int LONE = 0;
  localparam int PLATEAU = 4;
  localparam int PLATEAU_ACROSS = 5;
  localparam int TWO_ROWS = 6;
  localparam int TWO_COLS = 7;
  localparam int THRESHOLD = 8;
  localparam int EG_VETOED = 22;
  localparam int COL_FIRST = 23;
  localparam int COL_LAST = 24;
  localparam int ROW_FIRST = 25;
  localparam int ROW_LAST = 26;
  localparam int HALO_LEFT = 27;
  localparam int HALO_RIGHT = 28;
  localparam int BOTH = 29;
  localparam int HITS = 30;

  function automatic logic [HITS-1:0] group_hits(input int group);
    logic [HITS-1:0] result = '0;
    for (int k = 0; k < ROWS; k++) begin
      for (int p = 0; p < CORE_COLS; p++) begin
        int   pos;
        int   sum;
        int   had_core;
        int   em_ring;
        int   had_ring;
        int   em_cluster;
        int   tau_cluster;
        logic is_roi;
        logic eg;
        logic tau;
        logic beaten_inside;
        logic beaten_halo;
        pos = k * CORE_COLS + p;
        sum = span_sum(k + 1, p + 1);
        had_core = int'(had_core_line[1][pos*CORE_W+:CORE_W]);
        em_ring = int'(em_ring_line[1][pos*RING_W+:RING_W]);
        had_ring = int'(had_ring_line[1][pos*RING_W+:RING_W]);
        em_cluster = int'(em_cluster_line[1][pos*EC_W+:EC_W]);
        tau_cluster = em_cluster + had_core;
        is_roi = roi_out[pos];
        eg = m_cand[EG+pos];
        tau = m_cand[TAU+pos];

        // Neighbours that beat the anchor, inside the core and in the halo columns
        beaten_inside = 1'b0;
        beaten_halo = 1'b0;
        for (int dr = -1; dr <= 1; dr++) begin
          for (int dc = -1; dc <= 1; dc++) begin
            logic beaten;
            int   other;
            if (dr == 0 && dc == 0) continue;
            if (k + dr < 0 && group == 0) continue;
            if (k + dr >= ROWS && group == GROUPS - 1) continue;
            other  = span_sum(k + 1 + dr, p + 1 + dc);
            beaten = (dr < 0 || (dr == 0 && dc < 0)) ? !(sum > other) : !(sum >= other);
            if (beaten && (p + dc < 0 || p + dc >= CORE_COLS)) beaten_halo = 1'b1;
            else if (beaten) beaten_inside = 1'b1;
            if (is_roi && sum > 0 && !(dr < 0 || (dr == 0 && dc < 0)) && other == sum) begin
              if (k + dr >= ROWS) result[PLATEAU_ACROSS] = 1'b1;
              else result[PLATEAU] = 1'b1;
            end
          end
        end

        if (is_roi && em_ring == 0 && had_ring == 0 && sum > 0 && span_sum(k + 2, p + 2) == sum)
          result[LONE+((k+1)%2)*2+(p+1)%2] = 1'b1;
        if (is_roi && k + 2 < ROWS && roi_out[pos+2*CORE_COLS]) result[TWO_ROWS] = 1'b1;
        if (is_roi && k < 2 && follows && tail_reg[k*CORE_COLS+p]) result[TWO_ROWS] = 1'b1;
        if (is_roi && p + 2 < CORE_COLS && roi_out[pos+2]) result[TWO_COLS] = 1'b1;

        // Each threshold met at its value and missed one past it
        if (is_roi && sum == int'(roi_thr)) result[THRESHOLD+0] = 1'b1;
        if (!beaten_inside && !beaten_halo && sum + 1 == int'(roi_thr)) result[THRESHOLD+1] = 1'b1;
        if (eg && em_cluster == int'(eg_thr)) result[THRESHOLD+2] = 1'b1;
        if (is_roi && had_core <= int'(eg_had_veto) && em_cluster + 1 == int'(eg_thr))
          result[THRESHOLD+3] = 1'b1;
        if (eg && had_core == int'(eg_had_veto)) result[THRESHOLD+4] = 1'b1;
        if (is_roi && em_cluster >= int'(eg_thr) && had_core == int'(eg_had_veto) + 1)
          result[THRESHOLD+5] = 1'b1;
        if (eg && m_iso[EG+pos] && em_ring == int'(eg_em_iso)) result[THRESHOLD+6] = 1'b1;
        if (eg && em_ring == int'(eg_em_iso) + 1 && had_ring <= int'(eg_had_iso))
          result[THRESHOLD+7] = 1'b1;
        if (eg && m_iso[EG+pos] && had_ring == int'(eg_had_iso)) result[THRESHOLD+8] = 1'b1;
        if (eg && had_ring == int'(eg_had_iso) + 1 && em_ring <= int'(eg_em_iso))
          result[THRESHOLD+9] = 1'b1;
        if (tau && tau_cluster == int'(tau_thr)) result[THRESHOLD+10] = 1'b1;
        if (is_roi && tau_cluster + 1 == int'(tau_thr)) result[THRESHOLD+11] = 1'b1;
        if (tau && m_iso[TAU+pos] && em_ring == int'(tau_em_iso)) result[THRESHOLD+12] = 1'b1;
        if (tau && em_ring == int'(tau_em_iso) + 1) result[THRESHOLD+13] = 1'b1;
        if (is_roi && em_cluster >= int'(eg_thr) && had_core > int'(eg_had_veto))
          result[EG_VETOED] = 1'b1;

        // RoIs on the edges of the core and of the crossing
        if (is_roi && p == 0) result[COL_FIRST] = 1'b1;
        if (is_roi && p == CORE_COLS - 1) result[COL_LAST] = 1'b1;
        if (is_roi && group == 0 && k == 0) result[ROW_FIRST] = 1'b1;
        if (is_roi && group == GROUPS - 1 && k == ROWS - 2 && span_sum(k + 2, p + 1) > 0)
          result[ROW_LAST] = 1'b1;
        if (p == 0 && sum >= int'(roi_thr) && !beaten_inside && beaten_halo)
          result[HALO_LEFT] = 1'b1;
        if (p == CORE_COLS - 1 && sum >= int'(roi_thr) && !beaten_inside && beaten_halo)
          result[HALO_RIGHT] = 1'b1;
        if (eg && tau) result[BOTH] = 1'b1;
      end
    end
    return result;
  endfunction

  logic [HITS-1:0] hits;
  always_comb hits = decided ? group_hits(int'(m_tok[`SFJ_TOK_GROUP])) : '0;

  c_lone_tower_row_even_col_even :
  cover property (@(posedge clk) disable iff (!rst_n) hits[LONE+0]);

  c_lone_tower_row_even_col_odd :
  cover property (@(posedge clk) disable iff (!rst_n) hits[LONE+1]);

  c_lone_tower_row_odd_col_even :
  cover property (@(posedge clk) disable iff (!rst_n) hits[LONE+2]);

  c_lone_tower_row_odd_col_odd :
  cover property (@(posedge clk) disable iff (!rst_n) hits[LONE+3]);

  c_plateau :
  cover property (@(posedge clk) disable iff (!rst_n) hits[PLATEAU]);

  c_plateau_across :
  cover property (@(posedge clk) disable iff (!rst_n) hits[PLATEAU_ACROSS]);

  c_roi_two_rows :
  cover property (@(posedge clk) disable iff (!rst_n) hits[TWO_ROWS]);

  c_roi_two_cols :
  cover property (@(posedge clk) disable iff (!rst_n) hits[TWO_COLS]);

  c_roi_16 :
  cover property (@(posedge clk) disable iff (!rst_n) decided && $countones(
      roi_out
  ) == `SFJ_CLU_BOUND);

  c_roi_thr_met :
  cover property (@(posedge clk) disable iff (!rst_n) hits[THRESHOLD+0]);

  c_roi_thr_missed :
  cover property (@(posedge clk) disable iff (!rst_n) hits[THRESHOLD+1]);

  c_eg_thr_met :
  cover property (@(posedge clk) disable iff (!rst_n) hits[THRESHOLD+2]);

  c_eg_thr_missed :
  cover property (@(posedge clk) disable iff (!rst_n) hits[THRESHOLD+3]);

  c_eg_had_veto_met :
  cover property (@(posedge clk) disable iff (!rst_n) hits[THRESHOLD+4]);

  c_eg_had_veto_missed :
  cover property (@(posedge clk) disable iff (!rst_n) hits[THRESHOLD+5]);

  c_eg_em_iso_met :
  cover property (@(posedge clk) disable iff (!rst_n) hits[THRESHOLD+6]);

  c_eg_em_iso_missed :
  cover property (@(posedge clk) disable iff (!rst_n) hits[THRESHOLD+7]);

  c_eg_had_iso_met :
  cover property (@(posedge clk) disable iff (!rst_n) hits[THRESHOLD+8]);

  c_eg_had_iso_missed :
  cover property (@(posedge clk) disable iff (!rst_n) hits[THRESHOLD+9]);

  c_tau_thr_met :
  cover property (@(posedge clk) disable iff (!rst_n) hits[THRESHOLD+10]);

  c_tau_thr_missed :
  cover property (@(posedge clk) disable iff (!rst_n) hits[THRESHOLD+11]);

  c_tau_em_iso_met :
  cover property (@(posedge clk) disable iff (!rst_n) hits[THRESHOLD+12]);

  c_tau_em_iso_missed :
  cover property (@(posedge clk) disable iff (!rst_n) hits[THRESHOLD+13]);

  c_eg_vetoed :
  cover property (@(posedge clk) disable iff (!rst_n) hits[EG_VETOED]);

  c_roi_col_6 :
  cover property (@(posedge clk) disable iff (!rst_n) hits[COL_FIRST]);

  c_roi_col_21 :
  cover property (@(posedge clk) disable iff (!rst_n) hits[COL_LAST]);

  c_roi_row_0 :
  cover property (@(posedge clk) disable iff (!rst_n) hits[ROW_FIRST]);

  // An anchor of row 39 never beats its earlier neighbour of row 38, whose
  // core holds its own, so the last row of RoIs is row 38 with its core
  // reaching into row 39
  c_roi_row_38_edge :
  cover property (@(posedge clk) disable iff (!rst_n) hits[ROW_LAST]);

  c_halo_col_5_wins :
  cover property (@(posedge clk) disable iff (!rst_n) hits[HALO_LEFT]);

  c_halo_col_22_wins :
  cover property (@(posedge clk) disable iff (!rst_n) hits[HALO_RIGHT]);

  c_eg_and_tau :
  cover property (@(posedge clk) disable iff (!rst_n) hits[BOTH]);

endmodule

bind sfj_clu_win sfj_clu_win_cov u_sfj_clu_win_cov (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_tok       (s_tok),
    .s_em_sat    (s_em_sat),
    .s_had_sat   (s_had_sat),
    .s_em_bad    (s_em_bad),
    .s_had_bad   (s_had_bad),
    .m_tok       (m_tok),
    .m_roi_sum   (m_roi_sum),
    .m_core_sat  (m_core_sat),
    .m_window_bad(m_window_bad)
);

bind sfj_clu_max sfj_clu_max_cov #(
    .CORE_COLS(CORE_COLS)
) u_sfj_clu_max_cov (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_roi_sum   (s_roi_sum),
    .s_had_core  (s_had_core),
    .s_em_ring   (s_em_ring),
    .s_had_ring  (s_had_ring),
    .s_em_cluster(s_em_cluster),
    .roi_thr     (roi_thr_reg),
    .eg_thr      (eg_thr_reg),
    .eg_had_veto (eg_had_veto_reg),
    .eg_em_iso   (eg_em_iso_reg),
    .eg_had_iso  (eg_had_iso_reg),
    .tau_em_iso  (tau_em_iso_reg),
    .tau_thr     (tau_thr_reg),
    .roi         (roi_reg),
    .m_tok       (m_tok),
    .m_cand      (m_cand),
    .m_iso       (m_iso)
);
