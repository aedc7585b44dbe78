// Suspect, sum, count and swap cover points
`include "sfj_defs.vh"

module sfj_tx_cov_size #(
    parameter int SIZE = 0
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic [                   `SFJ_TOK_W-1:0] s_cal_tok,
    input logic [        `SFJ_SLOTS*`SFJ_JET_W-1:0] s_cal_jet,
    input logic [                   `SFJ_TOK_W-1:0] s_tok,
    input logic [         `SFJ_LIST*`SFJ_JET_W-1:0] s_list,
    input logic                                     flags_match,
    input logic [                   `SFJ_LANES-1:0] lane_error,
    input logic [                   `SFJ_LANES-1:0] lane_crc,
    input logic [                `SFJ_JET_ET_W-1:0] sum_thr,
    input logic [`SFJ_THRESHOLDS*`SFJ_JET_ET_W-1:0] cnt_thr
);

  localparam int HALF = `SFJ_HALF(SIZE);
  localparam int REACH = HALF + 2;
  localparam int SLOTS = `SFJ_SLOTS;
  localparam int LIST = `SFJ_LIST;
  localparam int JET_W = `SFJ_JET_W;
  localparam int ET_W = `SFJ_JET_ET_W;
  localparam int COLS = `SFJ_LAYER_LANES;
  localparam int HAD_LANE0 = `SFJ_HAD_LANE0;
  localparam int THRESHOLDS = `SFJ_THRESHOLDS;
  localparam int GROUPS = `SFJ_GROUPS;

  // Fold the two layers of each column
  logic [COLS-1:0] em_error;
  logic [COLS-1:0] had_error;
  logic [COLS-1:0] flags_error;
  logic [COLS-1:0] flags_crc;

  assign em_error = lane_error[0+:COLS];
  assign had_error = lane_error[HAD_LANE0+:COLS];
  assign flags_error = em_error | had_error;
  assign flags_crc = lane_crc[0+:COLS] | lane_crc[HAD_LANE0+:COLS];

  // Find listed jets without a bad tower whose reach ends at a bad CRC
  logic reach_low;
  logic reach_high;
  logic outside_low;
  logic outside_high;
  logic had_only;
  logic em_only;
  logic list_final;

  assign list_final = s_tok[`SFJ_TOK_GVALID] && (int'(s_tok[`SFJ_TOK_GROUP]) == GROUPS - 1) && flags_match;

  function automatic logic flagged(input logic [COLS-1:0] flags, input int column);
    flagged = (column >= 0) && (column < COLS) && flags[column];
  endfunction

  // Keep the loops rolled, because unrolled they ran the Verilator build out of memory
  always_comb begin
    logic [JET_W-1:0] jet;
    int column;
    int in_reach;
    int em_in_reach;
    int had_in_reach;
    reach_low = 1'b0;
    reach_high = 1'b0;
    outside_low = 1'b0;
    outside_high = 1'b0;
    had_only = 1'b0;
    em_only = 1'b0;
    /*verilator unroll_disable*/
    for (int i = 0; i < LIST; i++) begin
      jet = s_list[i*JET_W+:JET_W];
      column = int'(jet[`SFJ_JET_COL]);
      in_reach = 0;
      em_in_reach = 0;
      had_in_reach = 0;
      /*verilator unroll_disable*/
      for (int c = column - REACH; c <= column + REACH; c++) begin
        in_reach += int'(flagged(flags_error, c));
        em_in_reach += int'(flagged(em_error, c));
        had_in_reach += int'(flagged(had_error, c));
      end
      if (jet[`SFJ_JET_VALID] && !jet[`SFJ_JET_BAD]) begin
        if (flagged(flags_crc, column - REACH) && (in_reach == 1)) reach_low = 1'b1;
        if (flagged(flags_crc, column + REACH) && (in_reach == 1)) reach_high = 1'b1;
        if (flagged(flags_crc, column - REACH - 1) && (in_reach == 0)) outside_low = 1'b1;
        if (flagged(flags_crc, column + REACH + 1) && (in_reach == 0)) outside_high = 1'b1;
        if ((had_in_reach != 0) && (em_in_reach == 0)) had_only = 1'b1;
        if ((em_in_reach != 0) && (had_in_reach == 0)) em_only = 1'b1;
      end
    end
  end

  c_reach_low :
  cover property (@(posedge clk) disable iff (!rst_n) list_final && reach_low);

  c_reach_high :
  cover property (@(posedge clk) disable iff (!rst_n) list_final && reach_high);

  c_outside_low :
  cover property (@(posedge clk) disable iff (!rst_n) list_final && outside_low);

  c_outside_high :
  cover property (@(posedge clk) disable iff (!rst_n) list_final && outside_high);

  // Suspect jets from one layer's lanes only
  c_suspect_had_lane :
  cover property (@(posedge clk) disable iff (!rst_n) list_final && had_only);

  c_suspect_em_lane :
  cover property (@(posedge clk) disable iff (!rst_n) list_final && em_only);

  // Collect the candidates of the crossing on both sides of each threshold
  logic sum_above;
  logic sum_below;
  logic [THRESHOLDS-1:0] count_above;
  logic [THRESHOLDS-1:0] count_below;
  logic sum_above_now;
  logic sum_below_now;
  logic [THRESHOLDS-1:0] count_above_now;
  logic [THRESHOLDS-1:0] count_below_now;
  logic group_valid;
  logic crossing_start;
  logic crossing_end;

  assign group_valid = s_cal_tok[`SFJ_TOK_GVALID] && (int'(s_cal_tok[`SFJ_TOK_GROUP]) < GROUPS);
  assign crossing_start = group_valid && (s_cal_tok[`SFJ_TOK_GROUP] == 4'd0);
  assign crossing_end = group_valid && (int'(s_cal_tok[`SFJ_TOK_GROUP]) == GROUPS - 1);

  always_comb begin
    logic [JET_W-1:0] jet;
    sum_above_now   = sum_above && !crossing_start;
    sum_below_now   = sum_below && !crossing_start;
    count_above_now = crossing_start ? '0 : count_above;
    count_below_now = crossing_start ? '0 : count_below;
    /*verilator unroll_disable*/
    for (int i = 0; i < SLOTS; i++) begin
      jet = s_cal_jet[i*JET_W+:JET_W];
      if (group_valid && jet[`SFJ_JET_VALID]) begin
        if (jet[`SFJ_JET_ETF] >= sum_thr) sum_above_now = 1'b1;
        else sum_below_now = 1'b1;
        for (int k = 0; k < THRESHOLDS; k++) begin
          if (jet[`SFJ_JET_ETF] >= cnt_thr[k*ET_W+:ET_W]) count_above_now[k] = 1'b1;
          else count_below_now[k] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_above   <= 1'b0;
      sum_below   <= 1'b0;
      count_above <= '0;
      count_below <= '0;
    end else if (group_valid) begin
      sum_above   <= sum_above_now;
      sum_below   <= sum_below_now;
      count_above <= count_above_now;
      count_below <= count_below_now;
    end
  end

  c_sum_split :
  cover property (@(posedge clk) disable iff (!rst_n) crossing_end && sum_above_now && sum_below_now);

  c_count_split0 :
  cover property (@(posedge clk) disable iff (!rst_n) crossing_end && count_above_now[0] && count_below_now[0]);

  c_count_split1 :
  cover property (@(posedge clk) disable iff (!rst_n) crossing_end && count_above_now[1] && count_below_now[1]);

  c_count_split2 :
  cover property (@(posedge clk) disable iff (!rst_n) crossing_end && count_above_now[2] && count_below_now[2]);

  c_count_split3 :
  cover property (@(posedge clk) disable iff (!rst_n) crossing_end && count_above_now[3] && count_below_now[3]);

endmodule

module sfj_tx_cov (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic [                      `SFJ_TOK_W-1:0] s_cal_tok,
    input logic [`SFJ_SIZES*`SFJ_SLOTS*`SFJ_JET_W-1:0] s_cal_jet,
    input logic [                      `SFJ_TOK_W-1:0] s_tok,
    input logic [ `SFJ_SIZES*`SFJ_LIST*`SFJ_JET_W-1:0] s_list,
    input logic                                        s_flags_valid,
    input logic [                     `SFJ_XNUM_W-1:0] s_flags_xnum,
    input logic [                      `SFJ_LANES-1:0] s_flags_miss,
    input logic [                      `SFJ_LANES-1:0] s_flags_mism,
    input logic [                      `SFJ_LANES-1:0] s_flags_crc,
    input logic [        `SFJ_SIZES*`SFJ_JET_ET_W-1:0] s_cfg_sum_thr,
    input logic [     `SFJ_CNT_THRS*`SFJ_JET_ET_W-1:0] s_cfg_cnt_thr
);

  localparam int JETS = `SFJ_SLOTS * `SFJ_JET_W;
  localparam int LIST = `SFJ_LIST * `SFJ_JET_W;
  localparam int ET_W = `SFJ_JET_ET_W;
  localparam int THRESHOLDS = `SFJ_THRESHOLDS;
  localparam int GROUPS = `SFJ_GROUPS;
  localparam int DEPTH = 4;

  // Keep the active thresholds, loaded with the swapping crossing
  logic [`SFJ_SIZES*`SFJ_JET_ET_W-1:0] sum_thr_reg;
  logic [`SFJ_CNT_THRS*`SFJ_JET_ET_W-1:0] cnt_thr_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_thr_reg <= '0;
      cnt_thr_reg <= '0;
    end else if (s_cal_tok[`SFJ_TOK_VALID] && s_cal_tok[`SFJ_TOK_FIRST] && s_cal_tok[`SFJ_TOK_SWAP]) begin
      sum_thr_reg <= s_cfg_sum_thr;
      cnt_thr_reg <= s_cfg_cnt_thr;
    end
  end

  // Queue the lane flags of each crossing until its list leaves
  // Crossings n to n+2 are in flight when the list of n is final.
  logic [`SFJ_XNUM_W-1:0] queue_xnum[DEPTH];
  logic [`SFJ_LANES-1:0] queue_error[DEPTH];
  logic [`SFJ_LANES-1:0] queue_crc[DEPTH];
  logic [1:0] head;
  logic [1:0] tail;
  logic [2:0] fill;
  logic list_final;
  logic list_match;
  logic cal_match;
  logic [`SFJ_LANES-1:0] head_error;
  logic [`SFJ_LANES-1:0] head_crc;

  assign head_error = queue_error[head];
  assign head_crc   = queue_crc[head];
  assign list_final = s_tok[`SFJ_TOK_GVALID] && (int'(s_tok[`SFJ_TOK_GROUP]) == GROUPS - 1);
  assign list_match = list_final && (fill != 3'd0) && (queue_xnum[head] == s_tok[`SFJ_TOK_XNUM]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head <= 2'd0;
      tail <= 2'd0;
      fill <= 3'd0;
    end else begin
      if (s_flags_valid) begin
        queue_xnum[tail] <= s_flags_xnum;
        queue_error[tail] <= s_flags_miss | s_flags_mism | s_flags_crc;
        queue_crc[tail] <= s_flags_crc;
        tail <= tail + 2'd1;
      end
      if (list_final && (fill != 3'd0)) head <= head + 2'd1;
      fill <= fill + 3'(s_flags_valid) - 3'(list_final && (fill != 3'd0));
    end
  end

  // Find a swapping crossing with a bad CRC
  logic swap_crossing;

  always_ff @(posedge clk) begin
    if (!rst_n) swap_crossing <= 1'b0;
    else if (s_cal_tok[`SFJ_TOK_VALID] && s_cal_tok[`SFJ_TOK_FIRST])
      swap_crossing <= s_cal_tok[`SFJ_TOK_SWAP];
  end

  assign cal_match = s_cal_tok[`SFJ_TOK_GVALID] && (int'(s_cal_tok[`SFJ_TOK_GROUP]) == GROUPS - 1) &&
      (fill != 3'd0) && (queue_xnum[head] == s_cal_tok[`SFJ_TOK_XNUM]);

  c_swap_badcrc :
  cover property (@(posedge clk) disable iff (!rst_n) cal_match && swap_crossing && (head_crc != '0));

  sfj_tx_cov_size #(
      .SIZE(0)
  ) u_5x5 (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_cal_tok  (s_cal_tok),
      .s_cal_jet  (s_cal_jet[0*JETS+:JETS]),
      .s_tok      (s_tok),
      .s_list     (s_list[0*LIST+:LIST]),
      .flags_match(list_match),
      .lane_error (head_error),
      .lane_crc   (head_crc),
      .sum_thr    (sum_thr_reg[0*ET_W+:ET_W]),
      .cnt_thr    (cnt_thr_reg[0*THRESHOLDS*ET_W+:THRESHOLDS*ET_W])
  );

  sfj_tx_cov_size #(
      .SIZE(1)
  ) u_7x7 (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_cal_tok  (s_cal_tok),
      .s_cal_jet  (s_cal_jet[1*JETS+:JETS]),
      .s_tok      (s_tok),
      .s_list     (s_list[1*LIST+:LIST]),
      .flags_match(list_match),
      .lane_error (head_error),
      .lane_crc   (head_crc),
      .sum_thr    (sum_thr_reg[1*ET_W+:ET_W]),
      .cnt_thr    (cnt_thr_reg[1*THRESHOLDS*ET_W+:THRESHOLDS*ET_W])
  );

  sfj_tx_cov_size #(
      .SIZE(2)
  ) u_9x9 (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_cal_tok  (s_cal_tok),
      .s_cal_jet  (s_cal_jet[2*JETS+:JETS]),
      .s_tok      (s_tok),
      .s_list     (s_list[2*LIST+:LIST]),
      .flags_match(list_match),
      .lane_error (head_error),
      .lane_crc   (head_crc),
      .sum_thr    (sum_thr_reg[2*ET_W+:ET_W]),
      .cnt_thr    (cnt_thr_reg[2*THRESHOLDS*ET_W+:THRESHOLDS*ET_W])
  );

endmodule

bind sfj_tx sfj_tx_cov u_sfj_tx_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_cal_tok    (s_cal_tok),
    .s_cal_jet    (s_cal_jet),
    .s_tok        (s_tok),
    .s_list       (s_list),
    .s_flags_valid(s_flags_valid),
    .s_flags_xnum (s_flags_xnum),
    .s_flags_miss (s_flags_miss),
    .s_flags_mism (s_flags_mism),
    .s_flags_crc  (s_flags_crc),
    .s_cfg_sum_thr(s_cfg_sum_thr),
    .s_cfg_cnt_thr(s_cfg_cnt_thr)
);
