// Compactor and merge cover points
`include "sfj_defs.vh"

// SIZE only keeps the three instances apart, because Verilator merges the
// cover points of instances with equal parameters
module sfj_sort_compact_cov_size #(
    parameter int SIZE = 0
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic [   `SFJ_TOK_W-1:0]   s_tok,
    input logic [`SFJ_GROUP_CORE-1:0] s_cand
);

  if ((SIZE < 0) || (SIZE >= `SFJ_SIZES)) begin : g_size_check
    $error("SIZE %0d is not a window size", SIZE);
  end

  localparam int LIST = `SFJ_LIST;
  localparam int GROUPS = `SFJ_GROUPS;

  int group_count;
  int crossing_count;
  logic last_group;

  assign group_count = $countones(s_cand);
  assign last_group = s_tok[`SFJ_TOK_GVALID] && (int'(s_tok[`SFJ_TOK_GROUP]) == GROUPS - 1);

  // Count the candidates of the earlier groups of the crossing
  always_ff @(posedge clk) begin
    if (!rst_n) crossing_count <= 0;
    else if (s_tok[`SFJ_TOK_GVALID])
      crossing_count <= (s_tok[`SFJ_TOK_GROUP] == 4'd0) ? group_count : crossing_count + group_count;
  end

  c_group_full :
  cover property (@(posedge clk) disable iff (!rst_n) s_tok[`SFJ_TOK_GVALID] && (group_count == LIST));

  c_crossing_over :
  cover property (@(posedge clk) disable iff (!rst_n) last_group && (crossing_count + group_count > LIST));

endmodule

module sfj_sort_compact_cov (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [                `SFJ_TOK_W-1:0] s_tok,
    input logic [`SFJ_SIZES*`SFJ_GROUP_CORE-1:0] s_cand
);

  localparam int CORE = `SFJ_GROUP_CORE;

  sfj_sort_compact_cov_size #(
      .SIZE(0)
  ) u_5x5 (
      .clk   (clk),
      .rst_n (rst_n),
      .s_tok (s_tok),
      .s_cand(s_cand[0*CORE+:CORE])
  );

  sfj_sort_compact_cov_size #(
      .SIZE(1)
  ) u_7x7 (
      .clk   (clk),
      .rst_n (rst_n),
      .s_tok (s_tok),
      .s_cand(s_cand[1*CORE+:CORE])
  );

  sfj_sort_compact_cov_size #(
      .SIZE(2)
  ) u_9x9 (
      .clk   (clk),
      .rst_n (rst_n),
      .s_tok (s_tok),
      .s_cand(s_cand[2*CORE+:CORE])
  );

endmodule

// SIZE only keeps the three instances apart, because Verilator merges the
// cover points of instances with equal parameters
module sfj_sort_merge_cov_size #(
    parameter int SIZE = 0
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic [ `SFJ_SLOTS*`SFJ_JET_W-1:0]     s_jet,
    input logic [                `SFJ_TOK_W-1:0] m_tok,
    input logic [  `SFJ_LIST*`SFJ_JET_W-1:0]     m_list
);

  if ((SIZE < 0) || (SIZE >= `SFJ_SIZES)) begin : g_size_check
    $error("SIZE %0d is not a window size", SIZE);
  end

  localparam int LIST = `SFJ_LIST;
  localparam int JET_W = `SFJ_JET_W;

  // Find the ties in the list of a finished crossing
  // The list is read when the token of group 9 leaves, where it holds the
  // whole crossing whatever the merge's own cadence. A jet in that list
  // has stayed listed from its own group on, so two tied jets of different
  // groups there are a later jet meeting a listed one.
  logic tie_with_list;
  logic tie_in_group_row;
  logic tie_in_group_column;
  logic merged_group;

  assign merged_group = m_tok[`SFJ_TOK_GVALID] && (m_tok[`SFJ_TOK_GROUP] == 4'd9);

  always_comb begin
    logic [JET_W-1:0] jet;
    logic [JET_W-1:0] other;
    tie_with_list = 1'b0;
    tie_in_group_row = 1'b0;
    tie_in_group_column = 1'b0;
    /*verilator unroll_disable*/
    for (int i = 0; i < LIST; i++) begin
      jet = m_list[i*JET_W+:JET_W];
      /*verilator unroll_disable*/
      for (int j = i + 1; j < LIST; j++) begin
        other = m_list[j*JET_W+:JET_W];
        if (jet[`SFJ_JET_VALID] && other[`SFJ_JET_VALID] &&
            (other[`SFJ_JET_ETF] == jet[`SFJ_JET_ETF])) begin
          if (other[`SFJ_JET_ROW] == jet[`SFJ_JET_ROW]) tie_in_group_column = 1'b1;
          else if (other[`SFJ_JET_ROW] / 4 == jet[`SFJ_JET_ROW] / 4) tie_in_group_row = 1'b1;
          else tie_with_list = 1'b1;
        end
      end
    end
  end

  c_tie_list :
  cover property (@(posedge clk) disable iff (!rst_n) merged_group && tie_with_list);

  c_tie_group_row :
  cover property (@(posedge clk) disable iff (!rst_n) merged_group && tie_in_group_row);

  c_tie_group_column :
  cover property (@(posedge clk) disable iff (!rst_n) merged_group && tie_in_group_column);

endmodule

module sfj_sort_merge_cov (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic [`SFJ_SIZES*`SFJ_SLOTS*`SFJ_JET_W-1:0] s_jet,
    input logic [                      `SFJ_TOK_W-1:0] m_tok,
    input logic [ `SFJ_SIZES*`SFJ_LIST*`SFJ_JET_W-1:0] m_list
);

  localparam int JETS = `SFJ_SLOTS * `SFJ_JET_W;
  localparam int LIST = `SFJ_LIST * `SFJ_JET_W;

  sfj_sort_merge_cov_size #(
      .SIZE(0)
  ) u_5x5 (
      .clk   (clk),
      .rst_n (rst_n),
      .s_jet (s_jet[0*JETS+:JETS]),
      .m_tok (m_tok),
      .m_list(m_list[0*LIST+:LIST])
  );

  sfj_sort_merge_cov_size #(
      .SIZE(1)
  ) u_7x7 (
      .clk   (clk),
      .rst_n (rst_n),
      .s_jet (s_jet[1*JETS+:JETS]),
      .m_tok (m_tok),
      .m_list(m_list[1*LIST+:LIST])
  );

  sfj_sort_merge_cov_size #(
      .SIZE(2)
  ) u_9x9 (
      .clk   (clk),
      .rst_n (rst_n),
      .s_jet (s_jet[2*JETS+:JETS]),
      .m_tok (m_tok),
      .m_list(m_list[2*LIST+:LIST])
  );

endmodule

bind sfj_sort_compact sfj_sort_compact_cov u_sfj_sort_compact_cov (
    .clk   (clk),
    .rst_n (rst_n),
    .s_tok (s_tok),
    .s_cand(s_cand)
);

bind sfj_sort_merge sfj_sort_merge_cov u_sfj_sort_merge_cov (
    .clk   (clk),
    .rst_n (rst_n),
    .s_jet (s_jet),
    .m_tok (m_tok),
    .m_list(m_list)
);
