// Cluster frame cover points
`include "sfj_defs.vh"

module sfj_clu_tx_cov (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic [                        `SFJ_TOK_W-1:0] s_cand_tok,
    input logic [    `SFJ_CLU_LISTS*`SFJ_GROUP_CORE-1:0] s_cand,
    input logic [                        `SFJ_OUT_W-1:0] m_clu_data,
    input logic                                          m_clu_valid,
    input logic [                                   3:0] m_clu_beat,
    input logic [`SFJ_CLU_LISTS*`SFJ_LIST*`SFJ_CR_W-1:0] list
);

  localparam int LANE_W = `SFJ_OUT_W / `SFJ_OUT_LANES;
  localparam int WORD_W = 32;
  localparam int LIST = `SFJ_LIST;
  localparam int LISTS = `SFJ_CLU_LISTS;
  localparam int CORE = `SFJ_GROUP_CORE;
  localparam int CR_W = `SFJ_CR_W;
  localparam int COUNT_W = `SFJ_CLU_COUNT_W;
  localparam int LAYER_LANES = `SFJ_LAYER_LANES;

  // Keep the lane flags of the frame's crossing, by layer
  logic [LAYER_LANES-1:0] em_flags_reg;
  logic [LAYER_LANES-1:0] had_flags_reg;

  always_ff @(posedge clk) begin
    if (m_clu_valid && (m_clu_beat == 4'd0)) begin
      em_flags_reg <= m_clu_data[LANE_W+:LAYER_LANES] | m_clu_data[2*LANE_W+:LAYER_LANES] |
          m_clu_data[3*LANE_W+:LAYER_LANES];
      had_flags_reg <= m_clu_data[LANE_W+`SFJ_FLAGS_HAD_BIT+:LAYER_LANES] |
          m_clu_data[2*LANE_W+`SFJ_FLAGS_HAD_BIT+:LAYER_LANES] |
          m_clu_data[3*LANE_W+`SFJ_FLAGS_HAD_BIT+:LAYER_LANES];
    end
  end

  // Candidates of one group
  logic group_full;

  always_comb begin
    group_full = 1'b0;
    for (int l = 0; l < LISTS; l++) begin
      if (s_cand_tok[`SFJ_TOK_GVALID] && ($countones(s_cand[l*CORE+:CORE]) == `SFJ_CLU_BOUND))
        group_full = 1'b1;
    end
  end

  // Ties in ET between neighbours of a list, read in beat 2 of the frame
  logic tie_eta;
  logic tie_phi;

  always_comb begin
    logic [CR_W-1:0] first;
    logic [CR_W-1:0] second;
    tie_eta = 1'b0;
    tie_phi = 1'b0;
    for (int l = 0; l < LISTS; l++) begin
      for (int i = 1; i < LIST; i++) begin
        first  = list[(l*LIST+i-1)*CR_W+:CR_W];
        second = list[(l*LIST+i)*CR_W+:CR_W];
        if (first[`SFJ_CR_VALID] && second[`SFJ_CR_VALID] &&
            (first[`SFJ_CR_ET] == second[`SFJ_CR_ET])) begin
          if (first[`SFJ_CR_ROW] != second[`SFJ_CR_ROW]) tie_eta = 1'b1;
          else tie_phi = 1'b1;
        end
      end
    end
  end

  // Causes of the suspect words of a list beat
  // The record's bad bit comes from the list register, which holds the
  // frame's lists through beats 2 to 5.
  logic suspect_had;
  logic suspect_em;
  logic suspect_bad;

  always_comb begin
    logic [WORD_W-1:0] word;
    logic [CR_W-1:0] record;
    logic [4:0] column;
    logic em_reach;
    logic had_reach;
    int entry;
    int l;
    suspect_had = 1'b0;
    suspect_em  = 1'b0;
    suspect_bad = 1'b0;
    if (m_clu_valid && (m_clu_beat >= 4'd2) && (m_clu_beat <= 4'd5)) begin
      l = (int'(m_clu_beat) - 2) / 2;
      for (int w = 0; w < 8; w++) begin
        entry = 8 * ((int'(m_clu_beat) - 2) % 2) + w;
        if (entry < LIST) begin
          word = m_clu_data[w*WORD_W+:WORD_W];
          record = list[(l*LIST+entry)*CR_W+:CR_W];
          column = word[`SFJ_OC_PHI];
          em_reach = |em_flags_reg[column-5'd1+:4];
          had_reach = |had_flags_reg[column-5'd1+:4];
          if (word[`SFJ_OC_VALID] && word[`SFJ_OC_SUSPECT]) begin
            if (!record[`SFJ_CR_BAD] && !em_reach && had_reach) suspect_had = 1'b1;
            if (!record[`SFJ_CR_BAD] && em_reach && !had_reach) suspect_em = 1'b1;
            if (record[`SFJ_CR_BAD] && !em_reach && !had_reach) suspect_bad = 1'b1;
          end
        end
      end
    end
  end

  wire counts_beat = m_clu_valid && (m_clu_beat == 4'd1);
  wire list_head_beat = m_clu_valid && ((m_clu_beat == 4'd2) || (m_clu_beat == 4'd4));

  c_eg_over_12 :
  cover property (@(posedge clk) disable iff (!rst_n)
      counts_beat && (m_clu_data[2*`SFJ_CLU_EG*COUNT_W+:COUNT_W] > LIST));

  c_tau_over_12 :
  cover property (@(posedge clk) disable iff (!rst_n)
      counts_beat && (m_clu_data[2*`SFJ_CLU_TAU*COUNT_W+:COUNT_W] > LIST));

  c_group_full :
  cover property (@(posedge clk) disable iff (!rst_n) group_full);

  c_tie_eta :
  cover property (@(posedge clk) disable iff (!rst_n) m_clu_valid && (m_clu_beat == 4'd2) && tie_eta);

  c_tie_phi :
  cover property (@(posedge clk) disable iff (!rst_n) m_clu_valid && (m_clu_beat == 4'd2) && tie_phi);

  c_list_empty :
  cover property (@(posedge clk) disable iff (!rst_n) list_head_beat && !m_clu_data[`SFJ_OC_VALID]);

  c_suspect_had_lane :
  cover property (@(posedge clk) disable iff (!rst_n) suspect_had);

  c_suspect_em_lane :
  cover property (@(posedge clk) disable iff (!rst_n) suspect_em);

  c_suspect_bad_tower :
  cover property (@(posedge clk) disable iff (!rst_n) suspect_bad);

endmodule

bind sfj_clu_tx sfj_clu_tx_cov u_sfj_clu_tx_cov (
    .clk        (clk),
    .rst_n      (rst_n),
    .s_cand_tok (s_cand_tok),
    .s_cand     (s_cand),
    .m_clu_data (m_clu_data),
    .m_clu_valid(m_clu_valid),
    .m_clu_beat (m_clu_beat),
    .list       (list_reg)
);
