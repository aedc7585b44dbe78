// Merger sum unit checker
`include "sfj_merge_defs.vh"

module sfj_merge_sum_chk (
    input wire                                               clk,
    input wire                                               rst_n,
    input wire                                               s_beat_valid,
    input wire [                        `SFM_BEAT_IDX_W-1:0] s_beat_index,
    input wire [                              `SFM_IN_W-1:0] s_beat_data,
    input wire                                               m_sums_valid,
    input wire [                `SFM_SIZES*`SFM_ETSUM_W-1:0] m_etsum,
    input wire [`SFM_SIZES*`SFM_THRESHOLDS*`SFM_COUNT_W-1:0] m_count,
    input wire                                               m_mht_valid,
    input wire [                  `SFM_SIZES*`SFM_MHT_W-1:0] m_mht_x,
    input wire [                  `SFM_SIZES*`SFM_MHT_W-1:0] m_mht_y,
    input wire [                             `SFM_SIZES-1:0] m_mht_sat,
    input wire [                              `SFM_IN_W-1:0] s_clu_beat_data,
    input wire [                       `SFM_CLU_COUNT_W-1:0] m_clu_count
);

  // Hold off checks in reset and in the first clock after it
  // quiet_n changes at the falling edge, so every simulator reads the same
  // value at the rising edge, whichever order it updates the inputs in.
  logic rst_n_past;
  logic quiet_n;
  always_ff @(posedge clk) rst_n_past <= rst_n;
  always_ff @(negedge clk) quiet_n <= rst_n && rst_n_past;

  localparam int NP = `SFM_PORTS;
  localparam int NS = `SFM_SIZES;
  localparam int NTHR = `SFM_THRESHOLDS;
  localparam int BEAT_W = `SFM_BEAT_W;
  localparam int LANE_W = `SFM_LANE_W;
  localparam int IN_ETSUM_W = `SFM_IN_ETSUM_W;
  localparam int IN_COUNT_W = `SFM_IN_COUNT_W;
  localparam int ETSUM_W = `SFM_ETSUM_W;
  localparam int COUNT_W = `SFM_COUNT_W;
  localparam int IN_MHT_W = `SFM_IN_MHT_W;
  localparam int MHT_W = `SFM_MHT_W;
  localparam int FRAC = `SFM_MHT_FRAC;
  localparam int SUMS_DELAY = 4;
  localparam int VECTOR_DELAY = 12;
  localparam longint MHT_LIMIT = 64'sd1 << 24;
  localparam int NCLU = `SFM_CLU_COUNTS;
  localparam int IN_CLU_COUNT_W = `SFM_IN_CLU_COUNT_W;
  localparam longint CLU_COUNT_LIMIT = NP * ((1 << IN_CLU_COUNT_W) - 1);

  wire beat_header = s_beat_valid && s_beat_index == `SFM_BEAT_HEADER;

  // Add the fields of one beat as integers
  function automatic longint lane_field(input logic [`SFM_IN_W-1:0] data, input int port,
                                        input int size, input int low, input int width,
                                        input bit signed_field);
    logic [LANE_W-1:0] lane;
    longint value;
    lane  = data[port*BEAT_W+size*LANE_W+:LANE_W];
    value = 0;
    for (int b = 0; b < width; b++) value[b] = lane[low+b];
    if (signed_field && lane[low+width-1]) value = value - (longint'(1) << width);
    return value;
  endfunction

  function automatic longint port_sum(input logic [`SFM_IN_W-1:0] data, input int size,
                                      input int low, input int width, input bit signed_field);
    longint total = 0;
    for (int p = 0; p < NP; p++) total += lane_field(data, p, size, low, width, signed_field);
    return total;
  endfunction

  // Round to the nearest step with ties to even
  function automatic longint round_even(input longint sum);
    longint quotient;
    longint remainder;
    quotient  = sum >>> FRAC;
    remainder = sum - (quotient <<< FRAC);
    if (remainder > 512 || (remainder == 512 && quotient[0])) quotient++;
    return quotient;
  endfunction

  function automatic longint vector_value(input logic [MHT_W-1:0] field);
    return longint'(signed'(field));
  endfunction

  // Model the results from the beats
  longint etsum_model[NS];
  longint count_model[NS][NTHR];
  longint mht_x_model[NS];
  longint mht_y_model[NS];
  logic [NS-1:0] sat_model;
  longint clu_count_model[NCLU];

  always_ff @(posedge clk) begin
    if (s_beat_valid && s_beat_index == `SFM_BEAT_SUMS) begin
      for (int k = 0; k < NCLU; k++)
      clu_count_model[k] <= port_sum(s_clu_beat_data, 0, k * IN_CLU_COUNT_W, IN_CLU_COUNT_W, 1'b0);
      for (int s = 0; s < NS; s++) begin
        etsum_model[s] <= port_sum(s_beat_data, s, 0, IN_ETSUM_W, 1'b0);
        for (int k = 0; k < NTHR; k++)
        count_model[s][k] <= port_sum(s_beat_data, s, 32 + k * IN_COUNT_W, IN_COUNT_W, 1'b0);
      end
    end
    if (s_beat_valid && s_beat_index == `SFM_BEAT_MHT_X) begin
      for (int s = 0; s < NS; s++) begin
        mht_x_model[s] <= round_even(port_sum(s_beat_data, s, 0, IN_MHT_W, 1'b1));
        sat_model[s] <= |{s_beat_data[3*BEAT_W+s*LANE_W+LANE_W-1],
                          s_beat_data[2*BEAT_W+s*LANE_W+LANE_W-1],
                          s_beat_data[BEAT_W+s*LANE_W+LANE_W-1],
                          s_beat_data[s*LANE_W+LANE_W-1]};
      end
    end
    if (s_beat_valid && s_beat_index == `SFM_BEAT_MHT_Y) begin
      for (int s = 0; s < NS; s++)
      mht_y_model[s] <= round_even(port_sum(s_beat_data, s, 0, IN_MHT_W, 1'b1));
    end
  end

  function automatic bit sums_match(input logic [NS*ETSUM_W-1:0] etsum,
                                    input logic [NS*NTHR*COUNT_W-1:0] count);
    bit match = 1'b1;
    for (int s = 0; s < NS; s++) begin
      match &= longint'(etsum[s*ETSUM_W+:ETSUM_W]) == etsum_model[s];
      for (int k = 0; k < NTHR; k++)
      match &= longint'(count[(s*NTHR+k)*COUNT_W+:COUNT_W]) == count_model[s][k];
    end
    return match;
  endfunction

  function automatic bit clu_counts_match(input logic [NCLU*COUNT_W-1:0] count);
    bit match = 1'b1;
    for (int k = 0; k < NCLU; k++)
    match &= longint'(count[k*COUNT_W+:COUNT_W]) == clu_count_model[k];
    return match;
  endfunction

  function automatic bit clu_counts_in_range(input logic [NCLU*COUNT_W-1:0] count);
    bit in_range = 1'b1;
    for (int k = 0; k < NCLU; k++)
    in_range &= longint'(count[k*COUNT_W+:COUNT_W]) <= CLU_COUNT_LIMIT;
    return in_range;
  endfunction

  function automatic bit vectors_match(input logic [NS*MHT_W-1:0] x, input logic [NS*MHT_W-1:0] y,
                                       input logic [NS-1:0] sat);
    bit match = sat == sat_model;
    for (int s = 0; s < NS; s++) begin
      match &= vector_value(x[s*MHT_W+:MHT_W]) == mht_x_model[s];
      match &= vector_value(y[s*MHT_W+:MHT_W]) == mht_y_model[s];
    end
    return match;
  endfunction

  function automatic bit vectors_in_range(input logic [NS*MHT_W-1:0] x,
                                          input logic [NS*MHT_W-1:0] y);
    bit in_range = 1'b1;
    for (int s = 0; s < NS; s++) begin
      in_range &= vector_value(x[s*MHT_W+:MHT_W]) >= -MHT_LIMIT;
      in_range &= vector_value(x[s*MHT_W+:MHT_W]) <= MHT_LIMIT;
      in_range &= vector_value(y[s*MHT_W+:MHT_W]) >= -MHT_LIMIT;
      in_range &= vector_value(y[s*MHT_W+:MHT_W]) <= MHT_LIMIT;
    end
    return in_range;
  endfunction

  // Check the pulses against the rx beat 0
  a_sums_after_header :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) beat_header |-> ##SUMS_DELAY m_sums_valid)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_sums_from_header :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) m_sums_valid |-> $past(
      beat_header, SUMS_DELAY
  ))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_vectors_after_header :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) beat_header |-> ##VECTOR_DELAY m_mht_valid)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_vectors_from_header :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) m_mht_valid |-> $past(
      beat_header, VECTOR_DELAY
  ))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Check the results against the integer model
  a_sums_exact :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) m_sums_valid |-> sums_match(
      m_etsum, m_count
  ))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_clu_counts_exact :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) m_sums_valid |-> clu_counts_match(
      m_clu_count
  ))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_clu_counts_in_range :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) m_sums_valid |-> clu_counts_in_range(
      m_clu_count
  ))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_vectors_rounded :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) m_mht_valid |-> vectors_match(
      m_mht_x, m_mht_y, m_mht_sat
  ))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_vectors_in_range :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) m_mht_valid |-> vectors_in_range(
      m_mht_x, m_mht_y
  ))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Check that the results hold between pulses
  a_sums_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) !m_sums_valid |-> $stable(
      {m_etsum, m_count, m_clu_count}
  ))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_vectors_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) !m_mht_valid |-> $stable(
      {m_mht_x, m_mht_y, m_mht_sat}
  ))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

endmodule

bind sfj_merge_sum sfj_merge_sum_chk u_sfj_merge_sum_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_beat_valid   (s_beat_valid),
    .s_beat_index   (s_beat_index),
    .s_beat_data    (s_beat_data),
    .m_sums_valid   (m_sums_valid),
    .m_etsum        (m_etsum),
    .m_count        (m_count),
    .m_mht_valid    (m_mht_valid),
    .m_mht_x        (m_mht_x),
    .m_mht_y        (m_mht_y),
    .m_mht_sat      (m_mht_sat),
    .s_clu_beat_data(s_clu_beat_data),
    .m_clu_count    (m_clu_count)
);
