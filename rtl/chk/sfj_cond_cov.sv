// Conditioning cover points
`include "sfj_defs.vh"

module sfj_cond_cov (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         group_valid,
    input logic [      `SFJ_BEAT_W-1:0] s_data,
    input logic [        `SFJ_ET_W-1:0] s_cfg_noise_em,
    input logic [        `SFJ_ET_W-1:0] s_cfg_noise_had,
    input logic [        `SFJ_ET_W-1:0] noise_em,
    input logic [        `SFJ_ET_W-1:0] noise_had,
    input logic                         cfg_load,
    input logic [`SFJ_GROUP_TOWERS-1:0] keep
);

  localparam int ET_W = `SFJ_ET_W;
  localparam int ET_MAX = 1023;
  localparam int COLS = `SFJ_COLS;
  localparam int TOWERS = `SFJ_GROUP_TOWERS;
  localparam int LANE_W = `SFJ_LANE_W;
  localparam int TOWER_W = `SFJ_TOWER_W;

  wire [ET_W-1:0] noise_em_used = cfg_load ? s_cfg_noise_em : noise_em;
  wire [ET_W-1:0] noise_had_used = cfg_load ? s_cfg_noise_had : noise_had;

  // Find each case in any tower of the group
  logic sum_1022;
  logic sum_1023;
  logic sum_above_1023;
  logic sat_em_only;
  logic sat_had_only;
  logic bad_em_only;
  logic bad_had_only;
  logic masked_both_layers;
  logic noise_em_at;
  logic noise_em_below;
  logic noise_had_at;
  logic noise_had_below;

  always_comb begin
    sum_1022 = 1'b0;
    sum_1023 = 1'b0;
    sum_above_1023 = 1'b0;
    sat_em_only = 1'b0;
    sat_had_only = 1'b0;
    bad_em_only = 1'b0;
    bad_had_only = 1'b0;
    masked_both_layers = 1'b0;
    noise_em_at = 1'b0;
    noise_em_below = 1'b0;
    noise_had_at = 1'b0;
    noise_had_below = 1'b0;
    for (int tower = 0; tower < TOWERS; tower++) begin
      int   em_lsb;
      int   had_lsb;
      int   em;
      int   had;
      logic em_bad;
      logic had_bad;
      em_lsb = (tower % COLS) * LANE_W + (tower / COLS) * TOWER_W;
      had_lsb = em_lsb + `SFJ_HAD_LANE0 * LANE_W;
      em = int'(s_data[em_lsb+:ET_W]);
      had = int'(s_data[had_lsb+:ET_W]);
      em_bad = s_data[em_lsb+`SFJ_TOWER_BAD];
      had_bad = s_data[had_lsb+`SFJ_TOWER_BAD];
      if (group_valid && keep[tower]) begin
        if (em + had == ET_MAX - 1) sum_1022 = 1'b1;
        if (em + had == ET_MAX) sum_1023 = 1'b1;
        if (em + had > ET_MAX) sum_above_1023 = 1'b1;
        if (em == ET_MAX && had != ET_MAX) sat_em_only = 1'b1;
        if (had == ET_MAX && em != ET_MAX) sat_had_only = 1'b1;
        if (em_bad && !had_bad) bad_em_only = 1'b1;
        if (had_bad && !em_bad) bad_had_only = 1'b1;
        if (noise_em_used != '0 && em == int'(noise_em_used)) noise_em_at = 1'b1;
        if (noise_em_used != '0 && em == int'(noise_em_used) - 1) noise_em_below = 1'b1;
        if (noise_had_used != '0 && had == int'(noise_had_used)) noise_had_at = 1'b1;
        if (noise_had_used != '0 && had == int'(noise_had_used) - 1) noise_had_below = 1'b1;
      end else if (group_valid && em != 0 && had != 0) begin
        masked_both_layers = 1'b1;
      end
    end
  end

  // Cover the sum of the layers around the clamp
  c_sum_1022 :
  cover property (@(posedge clk) disable iff (!rst_n) sum_1022);
  c_sum_1023 :
  cover property (@(posedge clk) disable iff (!rst_n) sum_1023);
  c_sum_above_1023 :
  cover property (@(posedge clk) disable iff (!rst_n) sum_above_1023);

  // Cover flags of one layer only
  c_sat_em_only :
  cover property (@(posedge clk) disable iff (!rst_n) sat_em_only);
  c_sat_had_only :
  cover property (@(posedge clk) disable iff (!rst_n) sat_had_only);
  c_bad_em_only :
  cover property (@(posedge clk) disable iff (!rst_n) bad_em_only);
  c_bad_had_only :
  cover property (@(posedge clk) disable iff (!rst_n) bad_had_only);

  // Cover a masked tower with energy in both layers
  c_masked_both_layers :
  cover property (@(posedge clk) disable iff (!rst_n) masked_both_layers);

  // Cover each layer's noise cut at its threshold and one below
  c_noise_em_at :
  cover property (@(posedge clk) disable iff (!rst_n) noise_em_at);
  c_noise_em_below :
  cover property (@(posedge clk) disable iff (!rst_n) noise_em_below);
  c_noise_had_at :
  cover property (@(posedge clk) disable iff (!rst_n) noise_had_at);
  c_noise_had_below :
  cover property (@(posedge clk) disable iff (!rst_n) noise_had_below);

endmodule

bind sfj_cond sfj_cond_cov u_sfj_cond_cov (
    .clk            (clk),
    .rst_n          (rst_n),
    .group_valid    (group_valid),
    .s_data         (s_data),
    .s_cfg_noise_em (s_cfg_noise_em),
    .s_cfg_noise_had(s_cfg_noise_had),
    .noise_em       (noise_em_reg),
    .noise_had      (noise_had_reg),
    .cfg_load       (cfg_load),
    .keep           (keep)
);
