// Merged frame
`include "sfj_merge_defs.vh"

// Waive unused ports for the list size, the sum and vector pulses and the
// cluster list pulse and kind
// The formatter cannot parse a pragma inside the port list, so the waiver
// spans the module, and its ports are all declared in the header.
// verilog_format: off
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-port"
// verilog_format: on

module sfj_merge_tx (
    input wire clk,
    input wire rst_n,
    input wire s_beat_valid,
    input wire [`SFM_BEAT_IDX_W-1:0] s_beat_index,
    // Only the lane flags of beat 0 are read
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`SFM_IN_W-1:0] s_beat_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire s_status_valid,
    input wire [`SFM_PORTS-1:0] s_status_present,
    input wire [`SFM_PORTS-1:0] s_status_excluded,
    input wire [`SFM_PORTS-1:0] s_status_bad,
    input wire [`SFM_PORTS-1:0] s_status_halo,
    input wire [`SFM_XNUM_W-1:0] s_status_xnum,
    input wire s_list_valid,
    // The list size and the sum and vector pulses are read only by the bound checker
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [1:0] s_list_size,
    input wire s_sums_valid,
    input wire s_mht_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`SFM_LIST_W-1:0] s_list,
    input wire [`SFM_SIZES*`SFM_ETSUM_W-1:0] s_etsum,
    input wire [`SFM_SIZES*`SFM_THRESHOLDS*`SFM_COUNT_W-1:0] s_count,
    input wire [`SFM_SIZES*`SFM_MHT_W-1:0] s_mht_x,
    input wire [`SFM_SIZES*`SFM_MHT_W-1:0] s_mht_y,
    input wire [`SFM_SIZES-1:0] s_mht_sat,
    input wire [`SFM_IN_W-1:0] s_clu_beat_data,
    input wire [`SFM_PORTS-1:0] s_status_clu_present,
    input wire [`SFM_PORTS-1:0] s_status_clu_excluded,
    input wire [`SFM_PORTS-1:0] s_status_clu_bad,
    // The cluster list pulse and kind are read only by the bound checker
    /* verilator lint_off UNUSEDSIGNAL */
    input wire s_clu_list_valid,
    input wire s_clu_list_kind,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`SFM_LIST_W-1:0] s_clu_list,
    input wire [`SFM_CLU_COUNT_W-1:0] s_clu_count,
    output wire [`SFM_BEAT_W-1:0] m_out_data,
    output wire m_out_valid,
    output wire m_out_first,
    output wire [`SFM_BEAT_W-1:0] m_clu_data,
    output wire m_clu_valid,
    output wire m_clu_first
);

  localparam integer NP = `SFM_PORTS;
  localparam integer NS = `SFM_SIZES;
  localparam integer NTHR = `SFM_THRESHOLDS;
  localparam integer OW = `SFM_BEAT_W;
  localparam integer LANE_W = `SFM_LANE_W;
  localparam integer IDX_W = `SFM_BEAT_IDX_W;
  localparam integer BEATS = `SFM_BEATS;
  localparam integer XW = `SFM_XNUM_W;
  localparam integer CRC_W = `SFM_CRC_W;
  localparam integer SUM_W = `SFM_ETSUM_W;
  localparam integer COUNT_W = `SFM_COUNT_W;
  localparam integer MHT_W = `SFM_MHT_W;
  localparam integer LIST_W = `SFM_LIST_W;
  localparam [CRC_W-1:0] CRC_SEED = `SFM_CRC_SEED;
  localparam [IDX_W-1:0] BEAT_HEADER_IDX = `SFM_BEAT_HEADER;

  // Beats of the frame
  localparam integer BEAT_HEADER = `SFM_BEAT_HEADER;
  localparam integer BEAT_SUMS = `SFM_BEAT_SUMS;
  localparam integer BEAT_LIST0 = `SFM_BEAT_LIST0;
  localparam integer BEAT_MHT_X = `SFM_BEAT_MHT_X;
  localparam integer BEAT_MHT_Y = `SFM_BEAT_MHT_Y;
  localparam integer BEAT_CRC = `SFM_BEAT_CRC;

  // Lane flags of beat 0, bits 6 to 21 of lanes 1 to 3 of each port, with
  // the hadronic lane of a column 32 bits above its EM lane
  localparam integer FLAG_LOW = 6;
  localparam integer HAD_BIT = 32;
  localparam integer FLAG_COLS = 16;
  localparam integer FLAG_LANES = 3;
  localparam integer FLAGS_W = FLAG_LANES * NP * FLAG_COLS;

  // Status fields of lane 0
  localparam integer PRESENT_LOW = 16;
  localparam integer EXCLUDED_LOW = 20;
  localparam integer BAD_LOW = 24;
  localparam integer HALO_LOW = 28;
  localparam integer COUNT_LOW = 24;

  // A list fills one beat with its first eight words and the next with the rest
  localparam integer TAIL_W = LIST_W - OW;

  // Lane flags
  wire               beat_header;
  wire [FLAGS_W-1:0] flags;
  reg  [FLAGS_W-1:0] beat_flags_reg;
  reg  [FLAGS_W-1:0] frame_flags_reg;

  // Frame sequencing
  reg  [  BEATS-1:0] beat_enable_reg;
  wire               head_enable;
  wire               tail_enable;

  // Lists
  reg  [ TAIL_W-1:0] tail_reg;

  // Content of each beat
  reg  [     OW-1:0] header_beat;
  reg  [     OW-1:0] sums_beat;
  reg  [     OW-1:0] mht_x_beat;
  reg  [     OW-1:0] mht_y_beat;
  wire [     OW-1:0] crc_beat;

  // Output registers and CRC
  reg  [     OW-1:0] out_data_reg;
  reg  [     OW-1:0] out_data_next;
  reg                out_valid_reg;
  reg                out_first_reg;
  wire [  CRC_W-1:0] crc_state;
  wire [  CRC_W-1:0] crc_next;
  reg  [  CRC_W-1:0] crc_reg;
  wire [  CRC_W-1:0] crc_final;

  // Keep the lane flags of beat 0
  // The next slot's beat 0 arrives with this slot's status pulse, so the
  // flags are copied once more at the pulse for the header beat.
  assign beat_header = s_beat_valid & (s_beat_index == BEAT_HEADER_IDX);

  genvar p;
  genvar f;
  generate
    for (f = 0; f < FLAG_LANES; f = f + 1) begin : g_flag_lane
      for (p = 0; p < NP; p = p + 1) begin : g_port
        assign flags[(f*NP+p)*FLAG_COLS+:FLAG_COLS] =
            s_beat_data[p*OW+(f+1)*LANE_W+FLAG_LOW+:FLAG_COLS] |
            s_beat_data[p*OW+(f+1)*LANE_W+HAD_BIT+FLAG_LOW+:FLAG_COLS];
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (beat_header) begin
      beat_flags_reg <= flags;
    end
    if (s_status_valid) begin
      frame_flags_reg <= beat_flags_reg;
    end
  end

  // Step the beat enables from the status pulse
  // Bit b is set in the clock that assembles beat b, so the beat select below
  // is an AND-OR of registers.
  always @(posedge clk) begin
    if (!rst_n) begin
      beat_enable_reg <= {BEATS{1'b0}};
    end else begin
      beat_enable_reg <= {
        beat_enable_reg[BEATS-2:0] & {(BEATS - 1) {~s_status_valid}}, s_status_valid
      };
    end
  end

  assign head_enable = beat_enable_reg[BEAT_LIST0] | beat_enable_reg[BEAT_LIST0+2] |
      beat_enable_reg[BEAT_LIST0+4];
  assign tail_enable = beat_enable_reg[BEAT_LIST0+1] | beat_enable_reg[BEAT_LIST0+3] |
      beat_enable_reg[BEAT_LIST0+5];

  // Keep the tail of each list for its second beat
  always @(posedge clk) begin
    if (s_list_valid) begin
      tail_reg <= s_list[OW+:TAIL_W];
    end
  end

  // Update the CRC with the beat on the pins
  assign crc_state = out_first_reg ? CRC_SEED : crc_reg;

  sfj_merge_crc u_crc (
      .s_state(crc_state),
      .s_data (out_data_reg),
      .m_state(crc_next)
  );

  always @(posedge clk) begin
    crc_reg <= crc_next;
  end

  // Step the CRC over the zero beat 10 a clock ahead
  // Beat 10 is on the pins while beat 11 is assembled, and the state after
  // beat 9 alone decides its step, which is a small XOR of the state.
  sfj_merge_crc u_crc_zero (
      .s_state(crc_reg),
      .s_data ({OW{1'b0}}),
      .m_state(crc_final)
  );

  assign crc_beat = {{(OW - CRC_W) {1'b0}}, ~crc_final};

  // Lay out the header
  always @* begin : lay_out_header
    integer f_index;
    header_beat = {OW{1'b0}};
    header_beat[0+:XW] = s_status_xnum;
    header_beat[PRESENT_LOW+:NP] = s_status_present;
    header_beat[EXCLUDED_LOW+:NP] = s_status_excluded;
    header_beat[BAD_LOW+:NP] = s_status_bad;
    header_beat[HALO_LOW+:NP] = s_status_halo;
    for (f_index = 0; f_index < FLAG_LANES; f_index = f_index + 1) begin
      header_beat[(f_index+1)*LANE_W+:NP*FLAG_COLS] =
          frame_flags_reg[f_index*NP*FLAG_COLS+:NP*FLAG_COLS];
    end
  end

  // Lay out the sums, counts and vectors
  always @* begin : lay_out_sums
    integer size;
    integer threshold;
    sums_beat  = {OW{1'b0}};
    mht_x_beat = {OW{1'b0}};
    mht_y_beat = {OW{1'b0}};
    for (size = 0; size < NS; size = size + 1) begin
      sums_beat[size*LANE_W+:SUM_W] = s_etsum[size*SUM_W+:SUM_W];
      for (threshold = 0; threshold < NTHR; threshold = threshold + 1) begin
        sums_beat[size*LANE_W+COUNT_LOW+threshold*COUNT_W+:COUNT_W] =
            s_count[(size*NTHR+threshold)*COUNT_W+:COUNT_W];
      end
      mht_x_beat[size*LANE_W+:MHT_W]   = s_mht_x[size*MHT_W+:MHT_W];
      mht_x_beat[size*LANE_W+LANE_W-1] = s_mht_sat[size];
      mht_y_beat[size*LANE_W+:MHT_W]   = s_mht_y[size*MHT_W+:MHT_W];
    end
  end

  // Assemble the next beat
  always @* begin
    out_data_next = ({OW{beat_enable_reg[BEAT_HEADER]}} & header_beat) |
        ({OW{beat_enable_reg[BEAT_SUMS]}} & sums_beat) |
        ({OW{head_enable}} & s_list[0+:OW]) |
        ({OW{tail_enable}} & {{(OW - TAIL_W) {1'b0}}, tail_reg}) |
        ({OW{beat_enable_reg[BEAT_MHT_X]}} & mht_x_beat) |
        ({OW{beat_enable_reg[BEAT_MHT_Y]}} & mht_y_beat) |
        ({OW{beat_enable_reg[BEAT_CRC]}} & crc_beat);
  end

  // Register the outputs
  always @(posedge clk) begin
    if (!rst_n) begin
      out_data_reg  <= {OW{1'b0}};
      out_valid_reg <= 1'b0;
      out_first_reg <= 1'b0;
    end else begin
      out_data_reg  <= out_data_next;
      out_valid_reg <= |beat_enable_reg;
      out_first_reg <= beat_enable_reg[BEAT_HEADER];
    end
  end

  assign m_out_data  = out_data_reg;
  assign m_out_valid = out_valid_reg;
  assign m_out_first = out_first_reg;

  // Send the cluster frame in the clocks of the jet frame
  sfj_merge_tx_clu u_clu (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_beat_valid         (s_beat_valid),
      .s_beat_index         (s_beat_index),
      .s_clu_beat_data      (s_clu_beat_data),
      .s_status_valid       (s_status_valid),
      .s_status_xnum        (s_status_xnum),
      .s_status_clu_present (s_status_clu_present),
      .s_status_clu_excluded(s_status_clu_excluded),
      .s_status_clu_bad     (s_status_clu_bad),
      .s_beat_enable        (beat_enable_reg),
      .s_clu_list           (s_clu_list),
      .s_clu_count          (s_clu_count),
      .m_clu_data           (m_clu_data),
      .m_clu_valid          (m_clu_valid),
      .m_clu_first          (m_clu_first)
  );

endmodule

// verilog_format: off
`pragma diagnostic pop
// verilog_format: on
