// Compactor and merge cover points
`include "sfj_defs.vh"

// SIZE only keeps the three instances apart, because Verilator merges the
// cover points of instances with equal parameters. COUNTED is clear where
// the checker is bound to a cluster sort, whose points are those of the
// cluster frame.
module sfj_sort_compact_cov_size #(
    parameter int SIZE    = 0,
    parameter bit COUNTED = 1'b1
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic [     `SFJ_TOK_W-1:0] s_tok,
    input logic [`SFJ_GROUP_CORE-1:0] s_cand
);

  if ((SIZE < 0) || (SIZE >= `SFJ_SIZES)) begin : g_size_check
    $error("SIZE %0d is not a window size", SIZE);
  end

  localparam int LIST = `SFJ_LIST;
  localparam int GROUPS = `SFJ_GROUPS;

  int   group_count;
  int   crossing_count;
  logic last_group;

  assign group_count = $countones(s_cand);
  assign last_group  = s_tok[`SFJ_TOK_GVALID] && (int'(s_tok[`SFJ_TOK_GROUP]) == GROUPS - 1);

  // Count the candidates of the earlier groups of the crossing
  always_ff @(posedge clk) begin
    if (!rst_n) crossing_count <= 0;
    else if (s_tok[`SFJ_TOK_GVALID])
      crossing_count <= (s_tok[`SFJ_TOK_GROUP] == 4'd0) ? group_count : crossing_count + group_count;
  end

  c_group_full :
  cover property (@(posedge clk) disable iff (!rst_n || !COUNTED)
      s_tok[`SFJ_TOK_GVALID] && (group_count == LIST));

  c_crossing_over :
  cover property (@(posedge clk) disable iff (!rst_n || !COUNTED)
      last_group && (crossing_count + group_count > LIST));

endmodule

module sfj_sort_compact_cov #(
    parameter int LISTS     = `SFJ_SIZES,
    parameter int POSITIONS = `SFJ_GROUP_CORE,
    parameter int BOUND     = `SFJ_JET_BOUND
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic [     `SFJ_TOK_W-1:0] s_tok,
    input logic [LISTS*POSITIONS-1:0] s_cand
);

  localparam int CORE = `SFJ_GROUP_CORE;
  localparam bit COUNTED = (LISTS == `SFJ_SIZES) && (POSITIONS == CORE) && (BOUND == `SFJ_JET_BOUND);

  // Give the size instances the jet vector, empty for a cluster sort
  logic [`SFJ_SIZES*CORE-1:0] jet_cand;
  assign jet_cand = COUNTED ? (`SFJ_SIZES * CORE)'(s_cand) : '0;

  sfj_sort_compact_cov_size #(
      .SIZE   (0),
      .COUNTED(COUNTED)
  ) u_5x5 (
      .clk   (clk),
      .rst_n (rst_n),
      .s_tok (s_tok),
      .s_cand(jet_cand[0*CORE+:CORE])
  );

  sfj_sort_compact_cov_size #(
      .SIZE   (1),
      .COUNTED(COUNTED)
  ) u_7x7 (
      .clk   (clk),
      .rst_n (rst_n),
      .s_tok (s_tok),
      .s_cand(jet_cand[1*CORE+:CORE])
  );

  sfj_sort_compact_cov_size #(
      .SIZE   (2),
      .COUNTED(COUNTED)
  ) u_9x9 (
      .clk   (clk),
      .rst_n (rst_n),
      .s_tok (s_tok),
      .s_cand(jet_cand[2*CORE+:CORE])
  );

endmodule

// SIZE only keeps the three instances apart, because Verilator merges the
// cover points of instances with equal parameters
module sfj_sort_merge_cov_size #(
    parameter int SIZE    = 0,
    parameter bit COUNTED = 1'b1,
    parameter int REC_W   = `SFJ_JET_W,
    parameter int ET_LSB  = `SFJ_JET_W - `SFJ_JET_ET_W,
    parameter int ET_W    = `SFJ_JET_ET_W
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic [      `SFJ_TOK_W-1:0] s_tok,
    input logic [`SFJ_SLOTS*REC_W-1:0] s_jet,
    input logic [      `SFJ_TOK_W-1:0] m_tok,
    input logic [ `SFJ_LIST*REC_W-1:0] m_list
);

  if ((SIZE < 0) || (SIZE >= `SFJ_SIZES)) begin : g_size_check
    $error("SIZE %0d is not a window size", SIZE);
  end

  localparam int SLOTS = `SFJ_SLOTS;
  localparam int LIST = `SFJ_LIST;
  localparam int JET_W = REC_W;
  localparam int LAG = `SFJ_LAT_BITONIC + `SFJ_LAT_MERGE;
  localparam int ROW_LSB = ET_LSB - `SFJ_ROW_W;
  localparam int COL_LSB = ROW_LSB - `SFJ_COL_W;
  localparam int PLACE_W = `SFJ_ROW_W + `SFJ_COL_W;

  // Tell whether one valid jet goes ahead of another
  function automatic logic ahead(input logic [JET_W-1:0] jet, input logic [JET_W-1:0] other);
    if (jet[ET_LSB+:ET_W] != other[ET_LSB+:ET_W]) return jet[ET_LSB+:ET_W] > other[ET_LSB+:ET_W];
    return jet[COL_LSB+:PLACE_W] < other[COL_LSB+:PLACE_W];
  endfunction

  function automatic logic tied(input logic [JET_W-1:0] jet, input logic [JET_W-1:0] other);
    return jet[0] && other[0] && (jet[ET_LSB+:ET_W] == other[ET_LSB+:ET_W]);
  endfunction

  // Find the jets of the entering group that the sorter passes on
  // A group holds up to 16 slots and the sorter keeps its best 12.
  logic [SLOTS-1:0] entering;
  logic tie_in_group_row;
  logic tie_in_group_column;

  // Keep the loops rolled, because unrolled they ran the Verilator build out of memory
  always_comb begin
    logic [JET_W-1:0] jet;
    logic [JET_W-1:0] other;
    int place;
    entering = '0;
    tie_in_group_row = 1'b0;
    tie_in_group_column = 1'b0;
    /*verilator unroll_disable*/
    for (int i = 0; i < SLOTS; i++) begin
      jet   = s_jet[i*JET_W+:JET_W];
      place = 0;
      /*verilator unroll_disable*/
      for (int j = 0; j < SLOTS; j++) begin
        other = s_jet[j*JET_W+:JET_W];
        if ((j != i) && other[0] && ahead(other, jet)) place++;
      end
      entering[i] = s_tok[`SFJ_TOK_GVALID] && jet[0] && (place < LIST);
    end

    // Count a tie of one group where the sorter keeps at least the first
    /*verilator unroll_disable*/
    for (int i = 0; i < SLOTS; i++) begin
      jet = s_jet[i*JET_W+:JET_W];
      /*verilator unroll_disable*/
      for (int j = 0; j < SLOTS; j++) begin
        other = s_jet[j*JET_W+:JET_W];
        if ((j != i) && entering[i] && tied(jet, other) && ahead(jet, other)) begin
          if (other[ROW_LSB+:`SFJ_ROW_W] == jet[ROW_LSB+:`SFJ_ROW_W]) tie_in_group_column = 1'b1;
          else tie_in_group_row = 1'b1;
        end
      end
    end
  end

  // Delay the entering jets to the clock that the group leaves the merge
  // The token is asserted to keep this lag in sfj_sort_merge_chk.
  logic [SLOTS*JET_W-1:0] jet_line[LAG];
  logic [SLOTS-1:0] entering_line[LAG];
  logic [`SFJ_TOK_W-1:0] tok_line[LAG];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < LAG; k++) tok_line[k] <= '0;
    end else begin
      tok_line[0] <= s_tok;
      for (int k = 1; k < LAG; k++) tok_line[k] <= tok_line[k-1];
    end
    jet_line[0] <= s_jet;
    entering_line[0] <= entering;
    for (int k = 1; k < LAG; k++) begin
      jet_line[k] <= jet_line[k-1];
      entering_line[k] <= entering_line[k-1];
    end
  end

  // Keep the list and the group of the previous clock
  logic [LIST*JET_W-1:0] list_before;
  logic [SLOTS*JET_W-1:0] group_before;
  logic [SLOTS-1:0] entering_before;
  logic [`SFJ_TOK_W-1:0] tok_before;

  always_ff @(posedge clk) begin
    if (!rst_n) tok_before <= '0;
    else tok_before <= tok_line[LAG-1];
    list_before <= m_list;
    group_before <= jet_line[LAG-1];
    entering_before <= entering_line[LAG-1];
  end

  // Find a jet of the group that ties with a jet it meets in the merge
  // A group meets the list of the previous clock, which is the list after
  // group 2k-1 for both groups of the pair (2k, 2k+1), and the odd group
  // also meets the even one. Group 0 meets no list, because the merge drops
  // it there.
  logic [SLOTS*JET_W-1:0] group_now;
  logic [SLOTS-1:0] entering_now;
  logic [3:0] group_number;
  logic group_out;
  logic pair_out;
  logic tie_with_list;

  assign group_now = jet_line[LAG-1];
  assign entering_now = entering_line[LAG-1];
  assign group_number = tok_line[LAG-1][`SFJ_TOK_GROUP];
  assign group_out = tok_line[LAG-1][`SFJ_TOK_GVALID] && (m_tok == tok_line[LAG-1]);
  assign pair_out = group_out && group_number[0] && tok_before[`SFJ_TOK_GVALID] &&
      (tok_before[`SFJ_TOK_GROUP] == group_number - 4'd1) &&
      (tok_before[`SFJ_TOK_XNUM] == tok_line[LAG-1][`SFJ_TOK_XNUM]);

  always_comb begin
    logic [JET_W-1:0] jet;
    logic [JET_W-1:0] other;
    tie_with_list = 1'b0;
    /*verilator unroll_disable*/
    for (int i = 0; i < SLOTS; i++) begin
      jet = group_now[i*JET_W+:JET_W];
      /*verilator unroll_disable*/
      for (int j = 0; j < LIST; j++) begin
        other = list_before[j*JET_W+:JET_W];
        if (entering_now[i] && (group_number != 4'd0) && tied(jet, other)) tie_with_list = 1'b1;
      end
      /*verilator unroll_disable*/
      for (int j = 0; j < SLOTS; j++) begin
        other = group_before[j*JET_W+:JET_W];
        if (entering_now[i] && entering_before[j] && pair_out && tied(jet, other))
          tie_with_list = 1'b1;
      end
    end
  end

  // Check the order of every tie that the pair's merge decides
  // The jets of the list before the pair and of both groups are the whole
  // choice of the merge. Where the later jet of a tie is listed after the
  // merge, the earlier one must be listed too, and a_list_sorted of
  // sfj_sort_merge_chk then checks that it comes first. This catches a tie
  // lost at place 12, which the order of the list alone cannot show.
  localparam int CHOICES = LIST + 2 * SLOTS;

  logic tie_order_kept;

  always_comb begin
    logic [  JET_W-1:0] choice  [CHOICES];
    logic [CHOICES-1:0] offered;
    logic [CHOICES-1:0] listed;
    for (int k = 0; k < LIST; k++) begin
      choice[k]  = list_before[k*JET_W+:JET_W];
      offered[k] = choice[k][0];
    end
    for (int k = 0; k < SLOTS; k++) begin
      choice[LIST+k] = group_before[k*JET_W+:JET_W];
      offered[LIST+k] = entering_before[k];
      choice[LIST+SLOTS+k] = group_now[k*JET_W+:JET_W];
      offered[LIST+SLOTS+k] = entering_now[k];
    end
    listed = '0;
    /*verilator unroll_disable*/
    for (int k = 0; k < CHOICES; k++) begin
      /*verilator unroll_disable*/
      for (int place = 0; place < LIST; place++) begin
        if (offered[k] && (m_list[place*JET_W+:JET_W] == choice[k])) listed[k] = 1'b1;
      end
    end
    tie_order_kept = 1'b1;
    /*verilator unroll_disable*/
    for (int first = 0; first < CHOICES; first++) begin
      /*verilator unroll_disable*/
      for (int second = 0; second < CHOICES; second++) begin
        if (offered[first] && offered[second] && (first != second) && tied(
                choice[first], choice[second]
            ) && ahead(
                choice[first], choice[second]
            ) && listed[second] && !listed[first]) begin
          tie_order_kept = 1'b0;
        end
      end
    end
  end

  logic rst_n_past;
  always_ff @(posedge clk) rst_n_past <= rst_n;

  a_tie_order :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) pair_out |-> tie_order_kept)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  c_tie_list :
  cover property (@(posedge clk) disable iff (!rst_n || !COUNTED) group_out && tie_with_list);

  c_tie_group_row :
  cover property (@(posedge clk) disable iff (!rst_n || !COUNTED)
      s_tok[`SFJ_TOK_GVALID] && tie_in_group_row);

  c_tie_group_column :
  cover property (@(posedge clk) disable iff (!rst_n || !COUNTED)
      s_tok[`SFJ_TOK_GVALID] && tie_in_group_column);

endmodule

module sfj_sort_merge_cov #(
    parameter int LISTS  = `SFJ_SIZES,
    parameter int REC_W  = `SFJ_JET_W,
    parameter int ET_LSB = `SFJ_JET_W - `SFJ_JET_ET_W,
    parameter int ET_W   = `SFJ_JET_ET_W
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic [            `SFJ_TOK_W-1:0] s_tok,
    input logic [LISTS*`SFJ_SLOTS*REC_W-1:0] s_jet,
    input logic [            `SFJ_TOK_W-1:0] m_tok,
    input logic [ LISTS*`SFJ_LIST*REC_W-1:0] m_list
);

  localparam int JETS = `SFJ_SLOTS * REC_W;
  localparam int LIST = `SFJ_LIST * REC_W;
  localparam bit COUNTED = (LISTS == `SFJ_SIZES) && (REC_W == `SFJ_JET_W) &&
      (ET_LSB == `SFJ_JET_W - `SFJ_JET_ET_W);

  // Give a cluster sort's lists to the first two instances, the third none
  // Their tie order is still asserted, and their cover points stay clear.
  logic [`SFJ_SIZES*JETS-1:0] all_jet;
  logic [`SFJ_SIZES*LIST-1:0] all_list;
  assign all_jet  = (`SFJ_SIZES * JETS)'(s_jet);
  assign all_list = (`SFJ_SIZES * LIST)'(m_list);

  sfj_sort_merge_cov_size #(
      .SIZE   (0),
      .COUNTED(COUNTED),
      .REC_W  (REC_W),
      .ET_LSB (ET_LSB),
      .ET_W   (ET_W)
  ) u_5x5 (
      .clk   (clk),
      .rst_n (rst_n),
      .s_tok (s_tok),
      .s_jet (all_jet[0*JETS+:JETS]),
      .m_tok (m_tok),
      .m_list(all_list[0*LIST+:LIST])
  );

  sfj_sort_merge_cov_size #(
      .SIZE   (1),
      .COUNTED(COUNTED),
      .REC_W  (REC_W),
      .ET_LSB (ET_LSB),
      .ET_W   (ET_W)
  ) u_7x7 (
      .clk   (clk),
      .rst_n (rst_n),
      .s_tok (s_tok),
      .s_jet (all_jet[1*JETS+:JETS]),
      .m_tok (m_tok),
      .m_list(all_list[1*LIST+:LIST])
  );

  sfj_sort_merge_cov_size #(
      .SIZE   (2),
      .COUNTED(COUNTED),
      .REC_W  (REC_W),
      .ET_LSB (ET_LSB),
      .ET_W   (ET_W)
  ) u_9x9 (
      .clk   (clk),
      .rst_n (rst_n),
      .s_tok (s_tok),
      .s_jet (all_jet[2*JETS+:JETS]),
      .m_tok (m_tok),
      .m_list(all_list[2*LIST+:LIST])
  );

endmodule

bind sfj_sort_compact sfj_sort_compact_cov #(
    .LISTS    (LISTS),
    .POSITIONS(POSITIONS),
    .BOUND    (BOUND)
) u_sfj_sort_compact_cov (
    .clk   (clk),
    .rst_n (rst_n),
    .s_tok (s_tok),
    .s_cand(s_cand)
);

bind sfj_sort_merge sfj_sort_merge_cov #(
    .LISTS (LISTS),
    .REC_W (REC_W),
    .ET_LSB(ET_LSB),
    .ET_W  (ET_W)
) u_sfj_sort_merge_cov (
    .clk   (clk),
    .rst_n (rst_n),
    .s_tok (s_tok),
    .s_jet (s_jet),
    .m_tok (m_tok),
    .m_list(m_list)
);
