// RoI decision checker
`include "sfj_defs.vh"

module sfj_clu_max_chk #(
    parameter int CORE_COLS = `SFJ_CORE_COLS
) (
    input logic                                                        clk,
    input logic                                                        rst_n,
    input logic [                                      `SFJ_TOK_W-1:0] s_tok,
    input logic [(`SFJ_GROUP_ROWS+2)*(CORE_COLS+2)*`SFJ_CLU_ROI_W-1:0] s_roi_sum,
    input logic [       `SFJ_GROUP_ROWS*CORE_COLS*`SFJ_CLU_CORE_W-1:0] s_had_core,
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
    input logic [        `SFJ_CLU_LISTS*`SFJ_GROUP_ROWS*CORE_COLS-1:0] m_cand
);

  // Hold off checks in the last clock of a reset
  // disable iff reads rst_n after the clock edge, so an attempt that starts
  // in the last reset clock would see state that the reset has just cleared.
  logic rst_n_past;
  always_ff @(posedge clk) rst_n_past <= rst_n;

  localparam int TOK_W = `SFJ_TOK_W;
  localparam int LAG = `SFJ_LAT_CLU_MAX;
  localparam int GROUPS = `SFJ_GROUPS;
  localparam int ROWS = `SFJ_GROUP_ROWS;
  localparam int CORE = ROWS * CORE_COLS;
  localparam int SPAN_COLS = CORE_COLS + 2;
  localparam int ROI_W = `SFJ_CLU_ROI_W;
  localparam int CORE_W = `SFJ_CLU_CORE_W;
  localparam int EC_W = `SFJ_CLU_EC_W;
  localparam int BOUND = `SFJ_CLU_BOUND;
  localparam int THR_W = `SFJ_CLU_ROI_W + `SFJ_EG_THR_W + `SFJ_EG_HAD_VETO_W + 3 * `SFJ_ISO_W +
      `SFJ_CLU_TC_W;

  // Two RoIs of one group within one anchor
  function automatic logic crowded(input logic [CORE-1:0] found);
    crowded = 1'b0;
    for (int a = 0; a < CORE; a++) begin
      for (int b = a + 1; b < CORE; b++) begin
        if (found[a] && found[b] && (b / CORE_COLS - a / CORE_COLS <= 1) &&
            (b % CORE_COLS - a % CORE_COLS <= 1) && (a % CORE_COLS - b % CORE_COLS <= 1)) begin
          crowded = 1'b1;
        end
      end
    end
  endfunction

  // The same across a group boundary, row 3 above row 0
  function automatic logic crowded_across(input logic [CORE_COLS-1:0] above,
                                          input logic [CORE_COLS-1:0] below);
    crowded_across = 1'b0;
    for (int a = 0; a < CORE_COLS; a++) begin
      for (int b = 0; b < CORE_COLS; b++) begin
        if (above[a] && below[b] && (b - a <= 1) && (a - b <= 1)) crowded_across = 1'b1;
      end
    end
  endfunction

  // Reference RoIs from the sums at the input
  // Rows above row 0 and below row 39 are left out by the group number.
  function automatic int span_sum(input int row, input int col);
    return int'(s_roi_sum[(row*SPAN_COLS+col)*ROI_W+:ROI_W]);
  endfunction

  logic [CORE-1:0] roi_expect;
  logic [CORE-1:0] eg_expect;
  logic [CORE-1:0] tau_expect;

  always_comb begin
    int group;
    group = int'(s_tok[`SFJ_TOK_GROUP]);
    for (int k = 0; k < ROWS; k++) begin
      for (int p = 0; p < CORE_COLS; p++) begin
        int   sum;
        logic is_roi;
        int   tc;
        sum = span_sum(k + 1, p + 1);
        is_roi = s_tok[`SFJ_TOK_GVALID] && sum >= int'(roi_thr);
        for (int dr = -1; dr <= 1; dr++) begin
          for (int dc = -1; dc <= 1; dc++) begin
            if (dr == 0 && dc == 0) continue;
            if (k + dr < 0 && group == 0) continue;
            if (k + dr >= ROWS && group == GROUPS - 1) continue;
            if (dr < 0 || (dr == 0 && dc < 0)) begin
              if (!(sum > span_sum(k + 1 + dr, p + 1 + dc))) is_roi = 1'b0;
            end else if (!(sum >= span_sum(k + 1 + dr, p + 1 + dc))) begin
              is_roi = 1'b0;
            end
          end
        end
        roi_expect[k*CORE_COLS+p] = is_roi;
        eg_expect[k*CORE_COLS+p] = is_roi &&
            int'(s_em_cluster[(k*CORE_COLS+p)*EC_W+:EC_W]) >= int'(eg_thr) &&
            int'(s_had_core[(k*CORE_COLS+p)*CORE_W+:CORE_W]) <= int'(eg_had_veto);
        tc = int'(s_em_cluster[(k*CORE_COLS+p)*EC_W+:EC_W]) +
            int'(s_had_core[(k*CORE_COLS+p)*CORE_W+:CORE_W]);
        tau_expect[k*CORE_COLS+p] = is_roi && tc >= int'(tau_thr);
      end
    end
  end

  // Remember earlier clocks
  logic [LAG:0] warm_reg;
  logic [TOK_W-1:0] tok_line[LAG];
  logic [CORE-1:0] roi_expect_reg;
  logic [CORE-1:0] eg_expect_reg;
  logic [CORE-1:0] eg_expect_out;
  logic [CORE-1:0] tau_expect_reg;
  logic [CORE-1:0] tau_expect_out;
  logic [CORE-1:0] roi_out;
  logic [CORE_COLS-1:0] tail_reg;
  logic tail_valid_reg;
  logic [3:0] tail_group_reg;
  logic [`SFJ_XNUM_W-1:0] tail_xnum_reg;
  logic [TOK_W-1:0] roi_tok_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      warm_reg <= '0;
      tail_valid_reg <= 1'b0;
    end else begin
      warm_reg <= {warm_reg[LAG-1:0], 1'b1};
      tail_valid_reg <= roi_tok_reg[`SFJ_TOK_GVALID];
    end
    tok_line[0] <= s_tok;
    for (int i = 1; i < LAG; i++) tok_line[i] <= tok_line[i-1];
    roi_tok_reg <= s_tok;
    roi_expect_reg <= roi_expect;
    eg_expect_reg <= eg_expect;
    eg_expect_out <= eg_expect_reg;
    tau_expect_reg <= tau_expect;
    tau_expect_out <= tau_expect_reg;
    roi_out <= roi;
    tail_reg <= roi[(ROWS-1)*CORE_COLS+:CORE_COLS];
    tail_group_reg <= roi_tok_reg[`SFJ_TOK_GROUP];
    tail_xnum_reg <= roi_tok_reg[`SFJ_TOK_XNUM];
  end

  wire roi_decided = roi_tok_reg[`SFJ_TOK_GVALID];
  wire follows = tail_valid_reg && roi_decided &&
      (roi_tok_reg[`SFJ_TOK_GROUP] == tail_group_reg + 4'd1) &&
      (roi_tok_reg[`SFJ_TOK_XNUM] == tail_xnum_reg);
  wire [THR_W-1:0] thresholds = {
    roi_thr, eg_thr, eg_had_veto, eg_em_iso, eg_had_iso, tau_em_iso, tau_thr
  };
  wire swap_first = s_tok[`SFJ_TOK_VALID] && s_tok[`SFJ_TOK_FIRST] && s_tok[`SFJ_TOK_SWAP];

  // Pass the token on unchanged
  a_token_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      warm_reg[LAG-1] |-> (m_tok == tok_line[LAG-1]))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_no_group_no_cand :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      !m_tok[`SFJ_TOK_GVALID] |-> (m_cand == '0))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // No two RoIs within one anchor, inside a group and across two groups
  a_spaced :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) !crowded(roi))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_spaced_across :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) follows |-> !crowded_across(
      tail_reg, roi[0+:CORE_COLS]
  ))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // At most 16 RoIs in a group
  a_at_most_16 :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) $countones(roi) <= BOUND)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // No RoI in row 39
  // Its core is part of the core of its earlier neighbour in row 38, so
  // sums formed from the tables never let it win.
  a_no_roi_row_39 :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      (roi_decided && (int'(roi_tok_reg[`SFJ_TOK_GROUP]) == GROUPS - 1)) |->
      (roi[(ROWS-1)*CORE_COLS+:CORE_COLS] == '0))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Candidates of both lists are RoIs
  a_eg_is_roi :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      warm_reg[LAG-1] |-> ((m_cand[`SFJ_CLU_EG*CORE+:CORE] & ~roi_out) == '0))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_tau_is_roi :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      warm_reg[LAG-1] |-> ((m_cand[`SFJ_CLU_TAU*CORE+:CORE] & ~roi_out) == '0))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // RoIs and candidates follow the definitions over the sums at the input
  a_roi_reference :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      warm_reg[0] |-> (roi == roi_expect_reg))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_eg_reference :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      warm_reg[LAG-1] |-> (m_cand[`SFJ_CLU_EG*CORE+:CORE] == eg_expect_out))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_tau_reference :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      warm_reg[LAG-1] |-> (m_cand[`SFJ_CLU_TAU*CORE+:CORE] == tau_expect_out))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // The active thresholds change only in the clock after a swapping first
  // slot, so every slot of a crossing uses one set
  a_thresholds_at_swap :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) !$past(
      swap_first
  ) |-> $stable(
      thresholds
  ))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_thresholds_in_crossing :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      (s_tok[`SFJ_TOK_VALID] && (s_tok[`SFJ_TOK_SLOT] >= 4'd2)) |-> $stable(
      thresholds
  ))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

endmodule

bind sfj_clu_max sfj_clu_max_chk #(
    .CORE_COLS(CORE_COLS)
) u_sfj_clu_max_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_tok       (s_tok),
    .s_roi_sum   (s_roi_sum),
    .s_had_core  (s_had_core),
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
    .m_cand      (m_cand)
);
