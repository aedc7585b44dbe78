// Merger sums and vectors
`include "sfj_merge_defs.vh"

module sfj_merge_sum (
    input wire clk,
    input wire rst_n,
    input wire s_beat_valid,
    input wire [`SFM_BEAT_IDX_W-1:0] s_beat_index,
    // Only the sum, count and vector fields of beats 1, 8 and 9 are read
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`SFM_IN_W-1:0] s_beat_data,
    /* verilator lint_on UNUSEDSIGNAL */
    // Only the counts of cluster beat 1 are read
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`SFM_IN_W-1:0] s_clu_beat_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire m_sums_valid,
    output wire [`SFM_SIZES*`SFM_ETSUM_W-1:0] m_etsum,
    output wire [`SFM_SIZES*`SFM_THRESHOLDS*`SFM_COUNT_W-1:0] m_count,
    output wire m_mht_valid,
    output wire [`SFM_SIZES*`SFM_MHT_W-1:0] m_mht_x,
    output wire [`SFM_SIZES*`SFM_MHT_W-1:0] m_mht_y,
    output wire [`SFM_SIZES-1:0] m_mht_sat,
    output wire [`SFM_CLU_COUNT_W-1:0] m_clu_count
);

  localparam integer NP = `SFM_PORTS;
  localparam integer NS = `SFM_SIZES;
  localparam integer NTHR = `SFM_THRESHOLDS;
  localparam integer BEAT_W = `SFM_BEAT_W;
  localparam integer LANE_W = `SFM_LANE_W;
  localparam integer IDX_W = `SFM_BEAT_IDX_W;
  localparam integer IN_ETSUM_W = `SFM_IN_ETSUM_W;
  localparam integer IN_COUNT_W = `SFM_IN_COUNT_W;
  localparam integer ETSUM_W = `SFM_ETSUM_W;
  localparam integer COUNT_W = `SFM_COUNT_W;
  localparam integer IN_MHT_W = `SFM_IN_MHT_W;
  localparam integer MHT_SUM_W = `SFM_MHT_SUM_W;
  localparam integer FRAC = `SFM_MHT_FRAC;
  localparam integer MHT_W = `SFM_MHT_W;
  localparam integer NCLU = `SFM_CLU_COUNTS;
  localparam integer IN_CLU_COUNT_W = `SFM_IN_CLU_COUNT_W;

  // Vector sums are kept one bit wider than the exact sum, so that the
  // quotient carries its own sign bit and the rounded 2^24 fits
  localparam integer WIDE_W = MHT_SUM_W + 1;
  localparam integer HIGH_W = WIDE_W - FRAC;
  localparam integer COUNT_LOW = 32;
  localparam integer SAT_BIT = LANE_W - 1;

  // Half sums of ports 0 and 1 and of ports 2 and 3
  localparam integer HALVES = 2;
  localparam integer HALF_ETSUM_W = IN_ETSUM_W + 1;
  localparam integer HALF_COUNT_W = IN_COUNT_W + 1;
  localparam integer HALF_CLU_W = IN_CLU_COUNT_W + 1;

  localparam [IDX_W-1:0] BEAT_SUMS = `SFM_BEAT_SUMS;
  localparam [IDX_W-1:0] BEAT_MHT_X = `SFM_BEAT_MHT_X;
  localparam [IDX_W-1:0] BEAT_MHT_Y = `SFM_BEAT_MHT_Y;

  // Sums and counts
  wire                                   sums_beat;
  wire [     NS*HALVES*HALF_ETSUM_W-1:0] etsum_half;
  wire [NS*NTHR*HALVES*HALF_COUNT_W-1:0] count_half;
  reg  [     NS*HALVES*HALF_ETSUM_W-1:0] etsum_half_reg;
  reg  [NS*NTHR*HALVES*HALF_COUNT_W-1:0] count_half_reg;
  wire [                 NS*ETSUM_W-1:0] etsum_next;
  wire [            NS*NTHR*COUNT_W-1:0] count_next;
  reg  [                            1:0] sums_step_reg;
  reg  [                 NS*ETSUM_W-1:0] etsum_reg;
  reg  [            NS*NTHR*COUNT_W-1:0] count_reg;
  reg                                    sums_valid_reg;

  // Cluster counts
  wire [     NCLU*HALVES*HALF_CLU_W-1:0] clu_count_half;
  reg  [     NCLU*HALVES*HALF_CLU_W-1:0] clu_count_half_reg;
  wire [               NCLU*COUNT_W-1:0] clu_count_next;
  reg  [               NCLU*COUNT_W-1:0] clu_count_reg;

  // Vectors, x a clock ahead of y through shared stages
  wire                                   vector_beat;
  wire [                  NS*WIDE_W-1:0] carry_save_sum;
  wire [                  NS*WIDE_W-1:0] carry_save_carry;
  wire [                         NS-1:0] sat_next;
  reg  [                  NS*WIDE_W-1:0] sum_reg;
  reg  [                  NS*WIDE_W-1:0] carry_reg;
  reg  [                         NS-1:0] sat_reg;
  wire [                  NS*HIGH_W-1:0] round_sum_next;
  wire [                  NS*HIGH_W-1:0] round_carry_next;
  reg  [                  NS*HIGH_W-1:0] round_sum_reg;
  reg  [                  NS*HIGH_W-1:0] round_carry_reg;
  wire [                   NS*MHT_W-1:0] rounded;
  reg  [                   NS*MHT_W-1:0] rounded_x_reg;
  reg  [                            2:0] vector_step_reg;
  reg  [                   NS*MHT_W-1:0] mht_x_reg;
  reg  [                   NS*MHT_W-1:0] mht_y_reg;
  reg  [                         NS-1:0] mht_sat_reg;
  reg                                    mht_valid_reg;

  // Sign-extend a vector field to the wide sum
  function [WIDE_W-1:0] widen;
    input [IN_MHT_W-1:0] field;
    begin
      widen = {{(WIDE_W - IN_MHT_W) {field[IN_MHT_W-1]}}, field};
    end
  endfunction

  assign sums_beat = s_beat_valid & (s_beat_index == BEAT_SUMS);
  assign vector_beat = s_beat_valid & ((s_beat_index == BEAT_MHT_X) | (s_beat_index == BEAT_MHT_Y));

  genvar s;
  genvar h;
  genvar k;
  generate
    for (s = 0; s < NS; s = s + 1) begin : g_size
      wire [NP*LANE_W-1:0] lane;
      genvar p;
      for (p = 0; p < NP; p = p + 1) begin : g_port
        assign lane[p*LANE_W+:LANE_W] = s_beat_data[p*BEAT_W+s*LANE_W+:LANE_W];
      end

      // Add the ports in pairs
      for (h = 0; h < HALVES; h = h + 1) begin : g_half
        localparam integer FIRST = 2 * h * LANE_W;
        localparam integer SECOND = (2 * h + 1) * LANE_W;

        assign etsum_half[(s*HALVES+h)*HALF_ETSUM_W+:HALF_ETSUM_W] =
            {1'b0, lane[FIRST+:IN_ETSUM_W]} + {1'b0, lane[SECOND+:IN_ETSUM_W]};

        for (k = 0; k < NTHR; k = k + 1) begin : g_count
          assign count_half[((s*NTHR+k)*HALVES+h)*HALF_COUNT_W+:HALF_COUNT_W] =
              {1'b0, lane[FIRST+COUNT_LOW+k*IN_COUNT_W+:IN_COUNT_W]} +
              {1'b0, lane[SECOND+COUNT_LOW+k*IN_COUNT_W+:IN_COUNT_W]};
        end
      end

      assign sat_next[s] = lane[SAT_BIT] | lane[LANE_W+SAT_BIT] | lane[2*LANE_W+SAT_BIT] |
          lane[3*LANE_W+SAT_BIT];

      // Add the two halves
      assign etsum_next[s*ETSUM_W+:ETSUM_W] =
          {1'b0, etsum_half_reg[s*HALVES*HALF_ETSUM_W+:HALF_ETSUM_W]} +
          {1'b0, etsum_half_reg[(s*HALVES+1)*HALF_ETSUM_W+:HALF_ETSUM_W]};

      for (k = 0; k < NTHR; k = k + 1) begin : g_count_total
        assign count_next[(s*NTHR+k)*COUNT_W+:COUNT_W] =
            {1'b0, count_half_reg[(s*NTHR+k)*HALVES*HALF_COUNT_W+:HALF_COUNT_W]} +
            {1'b0, count_half_reg[((s*NTHR+k)*HALVES+1)*HALF_COUNT_W+:HALF_COUNT_W]};
      end

      // Compress the four vectors to a sum and a carry word
      wire [WIDE_W-1:0] vector0 = widen(lane[0+:IN_MHT_W]);
      wire [WIDE_W-1:0] vector1 = widen(lane[LANE_W+:IN_MHT_W]);
      wire [WIDE_W-1:0] vector2 = widen(lane[2*LANE_W+:IN_MHT_W]);
      wire [WIDE_W-1:0] vector3 = widen(lane[3*LANE_W+:IN_MHT_W]);
      wire [WIDE_W-1:0] first_sum = vector0 ^ vector1 ^ vector2;
      wire [WIDE_W-1:0] first_carry = {
        (vector0[WIDE_W-2:0] & vector1[WIDE_W-2:0]) |
            (vector0[WIDE_W-2:0] & vector2[WIDE_W-2:0]) |
            (vector1[WIDE_W-2:0] & vector2[WIDE_W-2:0]),
        1'b0
      };

      assign carry_save_sum[s*WIDE_W+:WIDE_W] = first_sum ^ first_carry ^ vector3;
      assign carry_save_carry[s*WIDE_W+:WIDE_W] = {
        (first_sum[WIDE_W-2:0] & first_carry[WIDE_W-2:0]) |
            (first_sum[WIDE_W-2:0] & vector3[WIDE_W-2:0]) |
            (first_carry[WIDE_W-2:0] & vector3[WIDE_W-2:0]),
        1'b0
      };

      // Add the fraction bits and decide the rounding
      wire [WIDE_W-1:0] sum_word = sum_reg[s*WIDE_W+:WIDE_W];
      wire [WIDE_W-1:0] carry_word = carry_reg[s*WIDE_W+:WIDE_W];
      wire [FRAC:0] fraction = {1'b0, sum_word[FRAC-1:0]} + {1'b0, carry_word[FRAC-1:0]};
      wire [HIGH_W-1:0] high_sum = sum_word[WIDE_W-1:FRAC];
      wire [HIGH_W-1:0] high_carry = carry_word[WIDE_W-1:FRAC];
      wire low_carry = fraction[FRAC];
      wire odd = high_sum[0] ^ high_carry[0] ^ low_carry;
      wire up = fraction[FRAC-1] & (odd | (|fraction[FRAC-2:0]));

      // Fold the fraction carry and the round-up bit into the quotient words
      // Both enter at bit 0, so one more carry-save level leaves a single
      // addition for the next clock.
      wire [HIGH_W-1:0] increment = {{(HIGH_W - 2) {1'b0}}, low_carry & up, low_carry ^ up};

      assign round_sum_next[s*HIGH_W+:HIGH_W] = high_sum ^ high_carry ^ increment;
      assign round_carry_next[s*HIGH_W+:HIGH_W] = {
        (high_sum[HIGH_W-2:0] & high_carry[HIGH_W-2:0]) |
            (high_sum[HIGH_W-2:0] & increment[HIGH_W-2:0]) |
            (high_carry[HIGH_W-2:0] & increment[HIGH_W-2:0]),
        1'b0
      };

      // Add the quotient words
      assign rounded[s*MHT_W+:MHT_W] =
          round_sum_reg[s*HIGH_W+:HIGH_W] + round_carry_reg[s*HIGH_W+:HIGH_W];
    end
  endgenerate

  // Add the cluster counts of lane 0 in pairs, then the halves
  generate
    for (k = 0; k < NCLU; k = k + 1) begin : g_clu_count
      for (h = 0; h < HALVES; h = h + 1) begin : g_half
        localparam integer FIRST = 2 * h * BEAT_W + k * IN_CLU_COUNT_W;
        localparam integer SECOND = (2 * h + 1) * BEAT_W + k * IN_CLU_COUNT_W;

        assign clu_count_half[(k*HALVES+h)*HALF_CLU_W+:HALF_CLU_W] =
            {1'b0, s_clu_beat_data[FIRST+:IN_CLU_COUNT_W]} +
            {1'b0, s_clu_beat_data[SECOND+:IN_CLU_COUNT_W]};
      end

      assign clu_count_next[k*COUNT_W+:COUNT_W] =
          {1'b0, clu_count_half_reg[k*HALVES*HALF_CLU_W+:HALF_CLU_W]} +
          {1'b0, clu_count_half_reg[(k*HALVES+1)*HALF_CLU_W+:HALF_CLU_W]};
    end
  endgenerate

  // Step the sums, half sums from beat 1 and totals two clocks later
  always @(posedge clk) begin
    if (sums_beat) begin
      etsum_half_reg     <= etsum_half;
      count_half_reg     <= count_half;
      clu_count_half_reg <= clu_count_half;
    end
  end

  always @(posedge clk) begin
    if (sums_step_reg[1]) begin
      etsum_reg     <= etsum_next;
      count_reg     <= count_next;
      clu_count_reg <= clu_count_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sums_step_reg  <= 2'b00;
      sums_valid_reg <= 1'b0;
    end else begin
      sums_step_reg  <= {sums_step_reg[0], sums_beat};
      sums_valid_reg <= sums_step_reg[1];
    end
  end

  // Step the vectors, x in the steps after beat 8 and y one clock later
  always @(posedge clk) begin
    if (vector_beat) begin
      sum_reg   <= carry_save_sum;
      carry_reg <= carry_save_carry;
    end
    if (s_beat_valid & (s_beat_index == BEAT_MHT_X)) begin
      sat_reg <= sat_next;
    end
    if (vector_step_reg[0] | vector_step_reg[1]) begin
      round_sum_reg   <= round_sum_next;
      round_carry_reg <= round_carry_next;
    end
    if (vector_step_reg[1]) begin
      rounded_x_reg <= rounded;
    end
    if (vector_step_reg[2]) begin
      mht_x_reg   <= rounded_x_reg;
      mht_y_reg   <= rounded;
      mht_sat_reg <= sat_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      vector_step_reg <= 3'b000;
      mht_valid_reg   <= 1'b0;
    end else begin
      vector_step_reg <= {vector_step_reg[1:0], s_beat_valid & (s_beat_index == BEAT_MHT_X)};
      mht_valid_reg   <= vector_step_reg[2];
    end
  end

  assign m_sums_valid = sums_valid_reg;
  assign m_etsum = etsum_reg;
  assign m_count = count_reg;
  assign m_mht_valid = mht_valid_reg;
  assign m_mht_x = mht_x_reg;
  assign m_mht_y = mht_y_reg;
  assign m_mht_sat = mht_sat_reg;
  assign m_clu_count = clu_count_reg;

endmodule
