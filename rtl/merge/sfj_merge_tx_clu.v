// Merged cluster frame
`include "sfj_merge_defs.vh"

module sfj_merge_tx_clu (
    input wire clk,
    input wire rst_n,
    input wire s_beat_valid,
    input wire [`SFM_BEAT_IDX_W-1:0] s_beat_index,
    // Only the lane flags of cluster beat 0 are read
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`SFM_IN_W-1:0] s_clu_beat_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire s_status_valid,
    input wire [`SFM_XNUM_W-1:0] s_status_xnum,
    input wire [`SFM_PORTS-1:0] s_status_clu_present,
    input wire [`SFM_PORTS-1:0] s_status_clu_excluded,
    input wire [`SFM_PORTS-1:0] s_status_clu_bad,
    input wire [`SFM_BEATS-1:0] s_beat_enable,
    input wire [`SFM_LIST_W-1:0] s_clu_list,
    input wire [`SFM_CLU_COUNT_W-1:0] s_clu_count,
    output wire [`SFM_BEAT_W-1:0] m_clu_data,
    output wire m_clu_valid,
    output wire m_clu_first
);

  localparam integer NP = `SFM_PORTS;
  localparam integer OW = `SFM_BEAT_W;
  localparam integer LANE_W = `SFM_LANE_W;
  localparam integer IDX_W = `SFM_BEAT_IDX_W;
  localparam integer XW = `SFM_XNUM_W;
  localparam integer CRC_W = `SFM_CRC_W;
  localparam integer COUNTS_W = `SFM_CLU_COUNT_W;
  localparam integer LIST_W = `SFM_LIST_W;
  localparam [CRC_W-1:0] CRC_SEED = `SFM_CRC_SEED;
  localparam [IDX_W-1:0] BEAT_HEADER_IDX = `SFM_BEAT_HEADER;

  // Beats of the frame
  localparam integer BEAT_HEADER = `SFM_BEAT_HEADER;
  localparam integer BEAT_COUNTS = `SFM_BEAT_SUMS;
  localparam integer BEAT_LIST0 = `SFM_CLU_BEAT_LIST0;
  localparam integer BEAT_HAD = `SFM_CLU_BEAT_HAD;
  localparam integer BEAT_CRC = `SFM_BEAT_CRC;

  // Lane flags of cluster beat 0, bits 6 to 21 of lanes 1 to 3 of each port
  // for the EM layer and the same columns 32 bits higher for the hadronic
  localparam integer FLAG_LOW = 6;
  localparam integer HAD_BIT = 32;
  localparam integer FLAG_COLS = 16;
  localparam integer FLAG_LANES = 3;
  localparam integer LAYER_FLAGS_W = FLAG_LANES * NP * FLAG_COLS;
  localparam integer FLAGS_W = 2 * LAYER_FLAGS_W;

  // Status fields of lane 0
  localparam integer PRESENT_LOW = 16;
  localparam integer EXCLUDED_LOW = 20;
  localparam integer BAD_LOW = 24;

  // A list fills one beat with its first eight words and the next with the rest
  localparam integer TAIL_W = LIST_W - OW;

  // Lane flags, EM in the low half and hadronic in the high half
  wire               beat_header;
  wire [FLAGS_W-1:0] flags;
  reg  [FLAGS_W-1:0] beat_flags_reg;
  reg  [FLAGS_W-1:0] frame_flags_reg;

  // Content of each beat
  wire               head_enable;
  wire               tail_enable;
  reg  [     OW-1:0] header_beat;
  wire [     OW-1:0] counts_beat;
  wire [     OW-1:0] had_beat;
  wire [     OW-1:0] crc_beat;

  // Output registers and CRC
  reg  [     OW-1:0] clu_data_reg;
  reg  [     OW-1:0] clu_data_next;
  reg                clu_valid_reg;
  reg                clu_first_reg;
  wire [  CRC_W-1:0] crc_state;
  wire [  CRC_W-1:0] crc_next;
  reg  [  CRC_W-1:0] crc_reg;
  wire [  CRC_W-1:0] crc_final;

  // Keep the lane flags of cluster beat 0
  // The next slot's beat 0 arrives with this slot's status pulse, so the
  // flags are copied once more at the pulse for beats 0 and 6.
  assign beat_header = s_beat_valid & (s_beat_index == BEAT_HEADER_IDX);

  genvar p;
  genvar f;
  generate
    for (f = 0; f < FLAG_LANES; f = f + 1) begin : g_flag_lane
      for (p = 0; p < NP; p = p + 1) begin : g_port
        assign flags[(f*NP+p)*FLAG_COLS+:FLAG_COLS] =
            s_clu_beat_data[p*OW+(f+1)*LANE_W+FLAG_LOW+:FLAG_COLS];
        assign flags[LAYER_FLAGS_W+(f*NP+p)*FLAG_COLS+:FLAG_COLS] =
            s_clu_beat_data[p*OW+(f+1)*LANE_W+HAD_BIT+FLAG_LOW+:FLAG_COLS];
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

  // Update the CRC with the beat on the pins
  assign crc_state = clu_first_reg ? CRC_SEED : crc_reg;

  sfj_merge_crc u_crc (
      .s_state(crc_state),
      .s_data (clu_data_reg),
      .m_state(crc_next)
  );

  always @(posedge clk) begin
    crc_reg <= crc_next;
  end

  // Step the CRC over the zero beat 10 a clock ahead
  // Beats 7 to 9 are zero on the pins and stepped as usual. Beat 10 is on
  // the pins while beat 11 is assembled, so its step is taken from the state
  // after beat 9, as in the jet frame.
  sfj_merge_crc u_crc_zero (
      .s_state(crc_reg),
      .s_data ({OW{1'b0}}),
      .m_state(crc_final)
  );

  assign crc_beat = {{(OW - CRC_W) {1'b0}}, ~crc_final};

  // Lay out the header and the hadronic flags
  always @* begin : lay_out_header
    integer f_index;
    header_beat = {OW{1'b0}};
    header_beat[0+:XW] = s_status_xnum;
    header_beat[PRESENT_LOW+:NP] = s_status_clu_present;
    header_beat[EXCLUDED_LOW+:NP] = s_status_clu_excluded;
    header_beat[BAD_LOW+:NP] = s_status_clu_bad;
    for (f_index = 0; f_index < FLAG_LANES; f_index = f_index + 1) begin
      header_beat[(f_index+1)*LANE_W+:NP*FLAG_COLS] =
          frame_flags_reg[f_index*NP*FLAG_COLS+:NP*FLAG_COLS];
    end
  end

  assign had_beat = {frame_flags_reg[LAYER_FLAGS_W+:LAYER_FLAGS_W], {LANE_W{1'b0}}};
  assign counts_beat = {{(OW - COUNTS_W) {1'b0}}, s_clu_count};

  // Take each list from the sort unit while it holds it
  assign head_enable = s_beat_enable[BEAT_LIST0] | s_beat_enable[BEAT_LIST0+2];
  assign tail_enable = s_beat_enable[BEAT_LIST0+1] | s_beat_enable[BEAT_LIST0+3];

  // Assemble the next beat
  always @* begin
    clu_data_next = ({OW{s_beat_enable[BEAT_HEADER]}} & header_beat) |
        ({OW{s_beat_enable[BEAT_COUNTS]}} & counts_beat) |
        ({OW{head_enable}} & s_clu_list[0+:OW]) |
        ({OW{tail_enable}} & {{(OW - TAIL_W) {1'b0}}, s_clu_list[OW+:TAIL_W]}) |
        ({OW{s_beat_enable[BEAT_HAD]}} & had_beat) |
        ({OW{s_beat_enable[BEAT_CRC]}} & crc_beat);
  end

  // Register the outputs
  always @(posedge clk) begin
    if (!rst_n) begin
      clu_data_reg  <= {OW{1'b0}};
      clu_valid_reg <= 1'b0;
      clu_first_reg <= 1'b0;
    end else begin
      clu_data_reg  <= clu_data_next;
      clu_valid_reg <= |s_beat_enable;
      clu_first_reg <= s_beat_enable[BEAT_HEADER];
    end
  end

  assign m_clu_data  = clu_data_reg;
  assign m_clu_valid = clu_valid_reg;
  assign m_clu_first = clu_first_reg;

endmodule
