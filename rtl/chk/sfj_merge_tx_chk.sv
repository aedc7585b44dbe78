// Merged frame checker
`include "sfj_merge_defs.vh"

module sfj_merge_tx_chk (
    input wire                        clk,
    input wire                        rst_n,
    input wire                        s_beat_valid,
    input wire [ `SFM_BEAT_IDX_W-1:0] s_beat_index,
    input wire [       `SFM_IN_W-1:0] s_beat_data,
    input wire                        s_status_valid,
    input wire                        s_list_valid,
    input wire [                 1:0] s_list_size,
    input wire                        s_sums_valid,
    input wire                        s_mht_valid,
    input wire [      `SFM_BEATS-1:0] beat_enable_reg,
    input wire [     `SFM_BEAT_W-1:0] m_out_data,
    input wire                        m_out_valid,
    input wire                        m_out_first,
    input wire [       `SFM_IN_W-1:0] s_clu_beat_data,
    input wire [      `SFM_PORTS-1:0] s_status_clu_present,
    input wire [      `SFM_PORTS-1:0] s_status_clu_excluded,
    input wire [      `SFM_PORTS-1:0] s_status_clu_bad,
    input wire                        s_clu_list_valid,
    input wire                        s_clu_list_kind,
    input wire [     `SFM_LIST_W-1:0] s_clu_list,
    input wire [`SFM_CLU_COUNT_W-1:0] s_clu_count,
    input wire [     `SFM_BEAT_W-1:0] m_clu_data,
    input wire                        m_clu_valid,
    input wire                        m_clu_first
);

  // Hold off checks in reset and in the first clock after it
  // quiet_n changes at the falling edge, so every simulator reads the same
  // value at the rising edge, whichever order it updates the inputs in.
  logic rst_n_past;
  logic quiet_n;
  always_ff @(posedge clk) rst_n_past <= rst_n;
  always_ff @(negedge clk) quiet_n <= rst_n && rst_n_past;

  localparam int NS = `SFM_SIZES;
  localparam int BEATS = `SFM_BEATS;
  localparam int BEAT_W = `SFM_BEAT_W;
  localparam int CRC_W = `SFM_CRC_W;
  localparam int AGE_W = 5;
  localparam int START_DELAY = 2;
  localparam int HEADER_AGE = 13;
  localparam logic [AGE_W-1:0] SUMS_AGE = 10;
  localparam logic [AGE_W-1:0] MHT_X_AGE = 9;
  localparam logic [AGE_W-1:0] MHT_Y_AGE = 10;
  localparam logic [3:0] LAST_BEAT = 4'(BEATS - 1);
  localparam logic [3:0] ZERO_BEAT = 4'd10;
  localparam logic [3:0] CRC_BEAT = `SFM_BEAT_CRC;
  localparam logic [AGE_W-1:0] AGE_NEVER = '1;
  localparam int PORTS = `SFM_PORTS;
  localparam int LANE_W = `SFM_LANE_W;
  localparam int CORE_FIRST = `SFM_CORE_FIRST;
  localparam int CORE_COLS = `SFM_CORE_COLS;
  localparam int HAD_BIT = 32;
  localparam int FLAGS_AGE = HEADER_AGE + 1;
  localparam int CLU_BEAT_LIST0 = `SFM_CLU_BEAT_LIST0;
  localparam int CLU_BEAT_HAD = `SFM_CLU_BEAT_HAD;
  localparam int CLU_HAD_AGE = FLAGS_AGE + CLU_BEAT_HAD;
  localparam int CLU_COUNT_W = `SFM_CLU_COUNT_W;
  localparam int LIST_W = `SFM_LIST_W;
  localparam int WORD_W = `SFM_JET_W;
  localparam int LIST_WORDS = `SFM_LIST;
  localparam int HEAD_WORDS = BEAT_W / WORD_W;
  localparam int CLU_VALID = `SFM_CLU_VALID;
  localparam int CLU_WORD_USED = CLU_VALID + 1;

  wire beat_header = s_beat_valid && s_beat_index == `SFM_BEAT_HEADER;

  // Count the clocks since the last pulse of each kind
  logic [AGE_W-1:0] sums_age;
  logic [AGE_W-1:0] mht_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sums_age <= AGE_NEVER;
      mht_age  <= AGE_NEVER;
    end else begin
      sums_age <= s_sums_valid ? AGE_W'(1) : (sums_age == AGE_NEVER ? sums_age : sums_age + 1'b1);
      mht_age  <= s_mht_valid ? AGE_W'(1) : (mht_age == AGE_NEVER ? mht_age : mht_age + 1'b1);
    end
  end

  // Number the beat on the pins
  logic [3:0] previous_beat;
  wire  [3:0] out_beat = m_out_first ? 4'd0 : previous_beat + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) previous_beat <= LAST_BEAT;
    else if (m_out_valid) previous_beat <= out_beat;
    else previous_beat <= LAST_BEAT;
  end

  // Model the CRC with a bit-serial register
  function automatic logic [CRC_W-1:0] crc_step(input logic [CRC_W-1:0] state,
                                                input logic [BEAT_W-1:0] data);
    logic [CRC_W-1:0] crc = state;
    for (int b = 0; b < BEAT_W; b++) begin
      crc = (crc[0] ^ data[b]) ? ((crc >> 1) ^ `SFM_CRC_POLY) : (crc >> 1);
    end
    return crc;
  endfunction

  logic [CRC_W-1:0] crc_model;
  always_ff @(posedge clk) begin
    if (m_out_valid) crc_model <= crc_step(m_out_first ? `SFM_CRC_SEED : crc_model, m_out_data);
  end

  // Check the frame shape
  a_first_after_status :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1)
    s_status_valid |-> ##START_DELAY m_out_first)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_first_from_status :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) m_out_first |-> $past(
      s_status_valid, START_DELAY
  ))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_first_in_frame :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) m_out_first |-> m_out_valid)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_twelve_beats :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1)
    m_out_first |=> (m_out_valid && !m_out_first) [* BEATS - 1] ##1 (!m_out_valid || m_out_first))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_no_beat_past_frame :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) m_out_valid && !m_out_first |-> previous_beat < LAST_BEAT)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_zero_when_idle :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) !m_out_valid |-> m_out_data == '0)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_idle_after_reset :
  assert property (@(posedge clk) !rst_n |=> !m_out_valid && !m_out_first && m_out_data == '0)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Merge the column flags of both layers from beat 0 of the ports
  // Bit 16p+c of lanes 1 to 3 is the OR of the EM and hadronic lanes of
  // column 6+c of port p.
  logic [3*LANE_W-1:0] merged_flags;
  always_comb begin
    merged_flags = '0;
    for (int kind = 0; kind < 3; kind++) begin
      for (int p = 0; p < PORTS; p++) begin
        for (int c = 0; c < CORE_COLS; c++) begin
          merged_flags[kind*LANE_W+p*CORE_COLS+c] =
              s_beat_data[p*BEAT_W+(kind+1)*LANE_W+CORE_FIRST+c] |
              s_beat_data[p*BEAT_W+(kind+1)*LANE_W+HAD_BIT+CORE_FIRST+c];
        end
      end
    end
  end

  // Check that beat 0 follows the kept lane flags
  a_flags_of_slot :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) beat_enable_reg[`SFM_BEAT_HEADER] |-> $past(
      beat_header, HEADER_AGE
  ))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_flags_both_layers :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) m_out_first |-> m_out_data[LANE_W+:3*LANE_W] == $past(
      merged_flags, FLAGS_AGE
  ))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Check that each list is on the bus for its beats
  for (genvar s = 0; s < NS; s++) begin : g_list
    a_list_before_head :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) beat_enable_reg[`SFM_BEAT_LIST0+2*s] |-> $past(
        s_list_valid && s_list_size == 2'(unsigned'(s))
    ) && !s_list_valid)
    else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  end

  // Check that the sums and vectors of the slot are held when read
  a_sums_before_read :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1)
    beat_enable_reg[`SFM_BEAT_SUMS] |-> sums_age == SUMS_AGE && !s_sums_valid)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_mht_x_before_read :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1)
    beat_enable_reg[`SFM_BEAT_MHT_X] |-> mht_age == MHT_X_AGE && !s_mht_valid)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_mht_y_before_read :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1)
    beat_enable_reg[`SFM_BEAT_MHT_Y] |-> mht_age == MHT_Y_AGE && !s_mht_valid)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Check beat 10 and the CRC of beat 11
  a_beat_10_zero :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) m_out_valid && out_beat == ZERO_BEAT |-> m_out_data == '0)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_crc :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) m_out_valid && out_beat == CRC_BEAT |->
      m_out_data == {{(BEAT_W - CRC_W) {1'b0}}, ~crc_model})
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Number the cluster beat on the pins and model its CRC
  logic [3:0] clu_previous_beat;
  wire  [3:0] clu_beat = m_clu_first ? 4'd0 : clu_previous_beat + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) clu_previous_beat <= LAST_BEAT;
    else if (m_clu_valid) clu_previous_beat <= clu_beat;
    else clu_previous_beat <= LAST_BEAT;
  end

  logic [CRC_W-1:0] clu_crc_model;
  always_ff @(posedge clk) begin
    if (m_clu_valid)
      clu_crc_model <= crc_step(m_clu_first ? `SFM_CRC_SEED : clu_crc_model, m_clu_data);
  end

  // Take the EM and hadronic flags of cluster beat 0 apart
  logic [3*LANE_W-1:0] clu_em_flags;
  logic [3*LANE_W-1:0] clu_had_flags;
  always_comb begin
    clu_em_flags  = '0;
    clu_had_flags = '0;
    for (int kind = 0; kind < 3; kind++) begin
      for (int p = 0; p < PORTS; p++) begin
        for (int c = 0; c < CORE_COLS; c++) begin
          clu_em_flags[kind*LANE_W+p*CORE_COLS+c] =
              s_clu_beat_data[p*BEAT_W+(kind+1)*LANE_W+CORE_FIRST+c];
          clu_had_flags[kind*LANE_W+p*CORE_COLS+c] =
              s_clu_beat_data[p*BEAT_W+(kind+1)*LANE_W+HAD_BIT+CORE_FIRST+c];
        end
      end
    end
  end

  // Mark the bits that each cluster beat may set
  function automatic logic [BEAT_W-1:0] clu_used_bits(input logic [3:0] beat);
    logic [BEAT_W-1:0] used = '0;
    case (beat)
      4'd0: begin
        used[0+:`SFM_XNUM_W] = '1;
        used[16+:3*PORTS] = '1;
        used[LANE_W+:3*LANE_W] = '1;
      end
      4'd1: used[0+:CLU_COUNT_W] = '1;
      4'd2, 4'd4: begin
        for (int i = 0; i < HEAD_WORDS; i++) used[i*WORD_W+:CLU_WORD_USED] = '1;
      end
      4'd3, 4'd5: begin
        for (int i = 0; i < LIST_WORDS - HEAD_WORDS; i++) used[i*WORD_W+:CLU_WORD_USED] = '1;
      end
      4'd6: used[LANE_W+:3*LANE_W] = '1;
      4'd11: used[0+:CRC_W] = '1;
      default: used = '0;
    endcase
    return used;
  endfunction

  // Find a list word that is empty but not zero
  function automatic bit empty_entry_set(input logic [BEAT_W-1:0] data);
    bit found = 1'b0;
    for (int i = 0; i < HEAD_WORDS; i++) begin
      found |= !data[i*WORD_W+CLU_VALID] && data[i*WORD_W+:WORD_W] != '0;
    end
    return found;
  endfunction

  wire clu_list_beat = clu_beat >= 4'(CLU_BEAT_LIST0) && clu_beat < 4'(CLU_BEAT_HAD);

  // Check that the cluster frame runs in the clocks of the jet frame
  a_clu_valid_with_jet :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) m_clu_valid == m_out_valid)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_clu_first_with_jet :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) m_clu_first == m_out_first)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_clu_zero_when_idle :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) !m_clu_valid |-> m_clu_data == '0)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_clu_idle_after_reset :
  assert property (@(posedge clk) !rst_n |=> !m_clu_valid && !m_clu_first && m_clu_data == '0)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_clu_unused_zero :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) m_clu_valid |->
      (m_clu_data & ~clu_used_bits(
      clu_beat
  )) == '0)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_clu_empty_entry_zero :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) m_clu_valid && clu_list_beat |->
      !empty_entry_set(
      m_clu_data
  ))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Check beat 0 against the slot status and the jet frame
  a_clu_header :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) m_clu_first |->
      m_clu_data[0+:`SFM_XNUM_W] == m_out_data[0+:`SFM_XNUM_W] &&
      m_clu_data[16+:PORTS] == $past(
      s_status_clu_present
  ) && m_clu_data[20+:PORTS] == $past(
      s_status_clu_excluded
  ) && m_clu_data[24+:PORTS] == $past(
      s_status_clu_bad
  ))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Check that a cluster frame is included only with its port's jet frame,
  // and that only an included one is bad
  a_clu_included_with_jet :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) m_clu_first |->
      (m_clu_data[16+:PORTS] & ~m_clu_data[20+:PORTS] & ~(m_out_data[16+:PORTS] & ~m_out_data[20+:PORTS])) == '0 &&
      (m_clu_data[20+:PORTS] & ~m_clu_data[16+:PORTS]) == '0 &&
      (m_clu_data[24+:PORTS] & ~(m_clu_data[16+:PORTS] & ~m_clu_data[20+:PORTS])) == '0)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Check the lane flags of both layers
  a_clu_em_flags :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) m_clu_first |-> m_clu_data[LANE_W+:3*LANE_W] == $past(
      clu_em_flags, FLAGS_AGE
  ))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_clu_had_flags :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) m_clu_valid && clu_beat == 4'(CLU_BEAT_HAD) |->
      m_clu_data[LANE_W+:3*LANE_W] == $past(
      clu_had_flags, CLU_HAD_AGE
  ))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Check the counts and the lists against the unit inputs
  a_clu_counts :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) m_clu_valid && clu_beat == 4'd1 |->
      m_clu_data[0+:CLU_COUNT_W] == $past(
      s_clu_count
  ) && sums_age == SUMS_AGE + 1)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  for (genvar l = 0; l < 2; l++) begin : g_clu_list
    a_clu_list_at_head :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) beat_enable_reg[CLU_BEAT_LIST0+2*l] |->
        s_clu_list_valid && s_clu_list_kind == 1'(l))
    else sfj_chk_pkg::assertion_failed($sformatf("%m"));
    a_clu_list_held :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) beat_enable_reg[CLU_BEAT_LIST0+2*l+1] |->
        !s_clu_list_valid)
    else sfj_chk_pkg::assertion_failed($sformatf("%m"));
    a_clu_list_head :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) m_clu_valid && clu_beat == 4'(CLU_BEAT_LIST0 + 2 * l) |->
        m_clu_data == $past(
        s_clu_list[0+:BEAT_W]
    ))
    else sfj_chk_pkg::assertion_failed($sformatf("%m"));
    a_clu_list_tail :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) m_clu_valid && clu_beat == 4'(CLU_BEAT_LIST0 + 2 * l + 1) |->
        m_clu_data == BEAT_W'($past(
        s_clu_list[BEAT_W+:LIST_W-BEAT_W]
    )))
    else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  end

  a_clu_list_only_for_frame :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) s_clu_list_valid |->
      beat_enable_reg[CLU_BEAT_LIST0] || beat_enable_reg[CLU_BEAT_LIST0+2])
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Check the CRC of beat 11
  a_clu_crc :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) m_clu_valid && clu_beat == CRC_BEAT |->
      m_clu_data == {{(BEAT_W - CRC_W) {1'b0}}, ~clu_crc_model})
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

endmodule

bind sfj_merge_tx sfj_merge_tx_chk u_sfj_merge_tx_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .s_beat_valid         (s_beat_valid),
    .s_beat_index         (s_beat_index),
    .s_beat_data          (s_beat_data),
    .s_status_valid       (s_status_valid),
    .s_list_valid         (s_list_valid),
    .s_list_size          (s_list_size),
    .s_sums_valid         (s_sums_valid),
    .s_mht_valid          (s_mht_valid),
    .beat_enable_reg      (beat_enable_reg),
    .m_out_data           (m_out_data),
    .m_out_valid          (m_out_valid),
    .m_out_first          (m_out_first),
    .s_clu_beat_data      (s_clu_beat_data),
    .s_status_clu_present (s_status_clu_present),
    .s_status_clu_excluded(s_status_clu_excluded),
    .s_status_clu_bad     (s_status_clu_bad),
    .s_clu_list_valid     (s_clu_list_valid),
    .s_clu_list_kind      (s_clu_list_kind),
    .s_clu_list           (s_clu_list),
    .s_clu_count          (s_clu_count),
    .m_clu_data           (m_clu_data),
    .m_clu_valid          (m_clu_valid),
    .m_clu_first          (m_clu_first)
);
