// Calibration cover points
`include "sfj_defs.vh"

// SIZE only keeps the three instances apart, because Verilator merges the
// cover points of instances with equal parameters
module sfj_cal_cov_size #(
    parameter int SIZE = 0
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic [              `SFJ_TOK_W-1:0] s_tok,
    input logic [    `SFJ_SLOTS*`SFJ_PS_W-1:0] s_slot,
    input logic [`SFJ_ET_EDGES*`SFJ_SUM_W-1:0] edge_list,
    input logic [              `SFJ_TOK_W-1:0] m_tok,
    input logic [   `SFJ_SLOTS*`SFJ_JET_W-1:0] m_jet
);

  if ((SIZE < 0) || (SIZE >= `SFJ_SIZES)) begin : g_size_check
    $error("SIZE %0d is not a window size", SIZE);
  end

  localparam int SLOTS = `SFJ_SLOTS;
  localparam int PS_W = `SFJ_PS_W;
  localparam int JET_W = `SFJ_JET_W;
  localparam int SUM_W = `SFJ_SUM_W;
  localparam int ET_EDGES = `SFJ_ET_EDGES;
  localparam int ET_BINS = `SFJ_ET_BINS;
  localparam int ETA_BINS = `SFJ_ETA_BINS;
  localparam int LAG = `SFJ_LAT_CAL;

  // Select the bins of every valid slot from the active edges
  logic [ ET_BINS-1:0] et_bin_hit;
  logic [ETA_BINS-1:0] eta_bin_hit;

  // Keep the loops rolled, because unrolled they ran the Verilator build out of memory
  always_comb begin
    logic [PS_W-1:0] slot;
    logic [`SFJ_ROW_W-1:0] row;
    int et_bin;
    et_bin_hit  = '0;
    eta_bin_hit = '0;
    /*verilator unroll_disable*/
    for (int i = 0; i < SLOTS; i++) begin
      slot = s_slot[i*PS_W+:PS_W];
      row = slot[`SFJ_CS_ROW];
      et_bin = 0;
      for (int e = 0; e < ET_EDGES; e++) begin
        if (edge_list[e*SUM_W+:SUM_W] <= slot[`SFJ_CS_SUM]) et_bin++;
      end
      if (slot[`SFJ_CS_VALID]) begin
        et_bin_hit[et_bin] = 1'b1;
        if (int'(row[`SFJ_ROW_W-1:2]) < ETA_BINS) eta_bin_hit[row[`SFJ_ROW_W-1:2]] = 1'b1;
      end
    end
  end

  c_et_bin0 :
  cover property (@(posedge clk) disable iff (!rst_n) s_tok[`SFJ_TOK_GVALID] && et_bin_hit[0]);

  c_et_bin1 :
  cover property (@(posedge clk) disable iff (!rst_n) s_tok[`SFJ_TOK_GVALID] && et_bin_hit[1]);

  c_et_bin2 :
  cover property (@(posedge clk) disable iff (!rst_n) s_tok[`SFJ_TOK_GVALID] && et_bin_hit[2]);

  c_et_bin3 :
  cover property (@(posedge clk) disable iff (!rst_n) s_tok[`SFJ_TOK_GVALID] && et_bin_hit[3]);

  c_et_bin4 :
  cover property (@(posedge clk) disable iff (!rst_n) s_tok[`SFJ_TOK_GVALID] && et_bin_hit[4]);

  c_et_bin5 :
  cover property (@(posedge clk) disable iff (!rst_n) s_tok[`SFJ_TOK_GVALID] && et_bin_hit[5]);

  c_et_bin6 :
  cover property (@(posedge clk) disable iff (!rst_n) s_tok[`SFJ_TOK_GVALID] && et_bin_hit[6]);

  c_et_bin7 :
  cover property (@(posedge clk) disable iff (!rst_n) s_tok[`SFJ_TOK_GVALID] && et_bin_hit[7]);

  c_eta_bin0 :
  cover property (@(posedge clk) disable iff (!rst_n) s_tok[`SFJ_TOK_GVALID] && eta_bin_hit[0]);

  c_eta_bin1 :
  cover property (@(posedge clk) disable iff (!rst_n) s_tok[`SFJ_TOK_GVALID] && eta_bin_hit[1]);

  c_eta_bin2 :
  cover property (@(posedge clk) disable iff (!rst_n) s_tok[`SFJ_TOK_GVALID] && eta_bin_hit[2]);

  c_eta_bin3 :
  cover property (@(posedge clk) disable iff (!rst_n) s_tok[`SFJ_TOK_GVALID] && eta_bin_hit[3]);

  c_eta_bin4 :
  cover property (@(posedge clk) disable iff (!rst_n) s_tok[`SFJ_TOK_GVALID] && eta_bin_hit[4]);

  c_eta_bin5 :
  cover property (@(posedge clk) disable iff (!rst_n) s_tok[`SFJ_TOK_GVALID] && eta_bin_hit[5]);

  c_eta_bin6 :
  cover property (@(posedge clk) disable iff (!rst_n) s_tok[`SFJ_TOK_GVALID] && eta_bin_hit[6]);

  c_eta_bin7 :
  cover property (@(posedge clk) disable iff (!rst_n) s_tok[`SFJ_TOK_GVALID] && eta_bin_hit[7]);

  c_eta_bin8 :
  cover property (@(posedge clk) disable iff (!rst_n) s_tok[`SFJ_TOK_GVALID] && eta_bin_hit[8]);

  c_eta_bin9 :
  cover property (@(posedge clk) disable iff (!rst_n) s_tok[`SFJ_TOK_GVALID] && eta_bin_hit[9]);

  // Find an overflow of the calibrated ET in a window without a saturated tower
  logic [SLOTS-1:0] window_saturated[LAG];
  logic overflow;

  always_ff @(posedge clk) begin
    for (int i = 0; i < SLOTS; i++) window_saturated[0][i] <= s_slot[i*PS_W+`SFJ_CS_SAT];
    for (int stage = 1; stage < LAG; stage++) window_saturated[stage] <= window_saturated[stage-1];
  end

  always_comb begin
    logic [JET_W-1:0] jet;
    overflow = 1'b0;
    /*verilator unroll_disable*/
    for (int i = 0; i < SLOTS; i++) begin
      jet = m_jet[i*JET_W+:JET_W];
      if (jet[`SFJ_JET_VALID] && jet[`SFJ_JET_SAT] && (jet[`SFJ_JET_ETF] == `SFJ_JET_ET_MAX) &&
          !window_saturated[LAG-1][i]) begin
        overflow = 1'b1;
      end
    end
  end

  c_et_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) m_tok[`SFJ_TOK_GVALID] && overflow);

endmodule

module sfj_cal_cov (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic [                      `SFJ_TOK_W-1:0] s_tok,
    input logic [ `SFJ_SIZES*`SFJ_SLOTS*`SFJ_PS_W-1:0] s_slot,
    input logic [           `SFJ_EDGES*`SFJ_SUM_W-1:0] s_cfg_edge,
    input logic [                      `SFJ_TOK_W-1:0] m_tok,
    input logic [`SFJ_SIZES*`SFJ_SLOTS*`SFJ_JET_W-1:0] m_jet
);

  localparam int SLOTS = `SFJ_SLOTS * `SFJ_PS_W;
  localparam int JETS = `SFJ_SLOTS * `SFJ_JET_W;
  localparam int EDGES = `SFJ_ET_EDGES * `SFJ_SUM_W;

  // Keep the active edges, loaded with the swapping crossing
  // ET_EDGE resets to 17'h1FFFF, which no window sum reaches.
  logic [`SFJ_EDGES*`SFJ_SUM_W-1:0] edge_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) edge_reg <= '1;
    else if (s_tok[`SFJ_TOK_VALID] && s_tok[`SFJ_TOK_FIRST] && s_tok[`SFJ_TOK_SWAP])
      edge_reg <= s_cfg_edge;
  end

  sfj_cal_cov_size #(
      .SIZE(0)
  ) u_5x5 (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_tok    (s_tok),
      .s_slot   (s_slot[0*SLOTS+:SLOTS]),
      .edge_list(edge_reg[0*EDGES+:EDGES]),
      .m_tok    (m_tok),
      .m_jet    (m_jet[0*JETS+:JETS])
  );

  sfj_cal_cov_size #(
      .SIZE(1)
  ) u_7x7 (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_tok    (s_tok),
      .s_slot   (s_slot[1*SLOTS+:SLOTS]),
      .edge_list(edge_reg[1*EDGES+:EDGES]),
      .m_tok    (m_tok),
      .m_jet    (m_jet[1*JETS+:JETS])
  );

  sfj_cal_cov_size #(
      .SIZE(2)
  ) u_9x9 (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_tok    (s_tok),
      .s_slot   (s_slot[2*SLOTS+:SLOTS]),
      .edge_list(edge_reg[2*EDGES+:EDGES]),
      .m_tok    (m_tok),
      .m_jet    (m_jet[2*JETS+:JETS])
  );

endmodule

bind sfj_cal sfj_cal_cov u_sfj_cal_cov (
    .clk       (clk),
    .rst_n     (rst_n),
    .s_tok     (s_tok),
    .s_slot    (s_slot),
    .s_cfg_edge(s_cfg_edge),
    .m_tok     (m_tok),
    .m_jet     (m_jet)
);
