// Lane receivers
`include "sfj_defs.vh"

module sfj_rx (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire [ `SFJ_BEAT_W-1:0] s_lane_data,
    input  wire [`SFJ_PHASE_W-1:0] s_phase,
    input  wire [ `SFJ_XNUM_W-1:0] s_xnum,
    input  wire                    s_search,
    input  wire                    s_flush,
    input  wire                    s_drain_end,
    input  wire [  `SFJ_TOK_W-1:0] s_tok,
    input  wire [ `SFJ_BEAT_W-1:0] s_play_data,
    input  wire                    s_play_valid,
    output wire [  `SFJ_TOK_W-1:0] m_tok,
    output wire [ `SFJ_BEAT_W-1:0] m_data,
    output wire                    m_flags_valid,
    output wire [ `SFJ_XNUM_W-1:0] m_flags_xnum,
    output wire [  `SFJ_LANES-1:0] m_flags_miss,
    output wire [  `SFJ_LANES-1:0] m_flags_mism,
    output wire [  `SFJ_LANES-1:0] m_flags_crc,
    output wire [ `SFJ_BEAT_W-1:0] m_spy_data,
    output wire                    m_spy_valid,
    output wire [             3:0] m_spy_beat
);

  localparam integer LANES = `SFJ_LANES;
  localparam integer DW = `SFJ_LANE_W;
  localparam integer PW = `SFJ_PHASE_W;
  localparam integer XW = `SFJ_XNUM_W;
  localparam integer TW = `SFJ_TOK_W;
  localparam [PW-1:0] PHASE_LAST = 4'd11;
  localparam [PW-1:0] WINDOW_LAST = `SFJ_MAX_SKEW;
  localparam [2:0] SKEW_MAX = `SFJ_MAX_SKEW;
  localparam [3:0] BEAT_LAST = `SFJ_BEATS - 1;

  // Decode the phase a clock ahead
  // The phase steps by one, rests at zero, or drops to zero after the last
  // clock of a resync drain, which the drain-end input flags. Each decode
  // is taken from the previous clock's phase and leaves a register. The
  // predicted phase is exact whenever the search input is high, the only
  // time the skew is used.
  reg [2:0] skew_sel_reg;
  reg window_phase_reg;
  reg switch_reg;
  reg header_reg;
  wire [  PW-1:0] phase_ahead = ((s_phase == PHASE_LAST) | ((s_phase == {PW{1'b0}}) & ~s_search) |
                                s_drain_end) ? {PW{1'b0}} : s_phase + 4'd1;

  always @(posedge clk) begin
    if (!rst_n) begin
      skew_sel_reg     <= SKEW_MAX;
      window_phase_reg <= 1'b1;
      switch_reg       <= 1'b0;
      header_reg       <= 1'b0;
    end else begin
      skew_sel_reg     <= SKEW_MAX - phase_ahead[2:0];
      window_phase_reg <= phase_ahead <= WINDOW_LAST;
      switch_reg       <= phase_ahead == WINDOW_LAST;
      header_reg       <= phase_ahead == WINDOW_LAST + 4'd1;
    end
  end

  // Follow the aligned stream
  // Aligned beat k of a crossing leaves the delay lines in phase k+7, so the
  // header beat is phase 7 and the trailer beat phase 6.
  reg           beat_issued_reg;
  reg  [XW-1:0] beat_xnum_reg;
  reg  [   3:0] beat_count_reg;
  wire          window = s_search & window_phase_reg;
  wire          beat_header = header_reg;
  wire          beat_data = ~header_reg & ~switch_reg;
  wire          beat_issued = beat_header ? s_search : beat_issued_reg;
  wire [XW-1:0] beat_xnum = beat_header ? s_xnum : beat_xnum_reg;
  wire [   3:0] beat = beat_header ? 4'd0 : beat_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_issued_reg <= 1'b0;
      beat_xnum_reg   <= {XW{1'b0}};
      beat_count_reg  <= BEAT_LAST;
    end else begin
      beat_issued_reg <= beat_issued;
      beat_xnum_reg   <= beat_xnum;
      beat_count_reg  <= (beat == BEAT_LAST) ? BEAT_LAST : beat + 4'd1;
    end
  end

  // Tag the spy beat
  reg       spy_valid_reg;
  reg [3:0] spy_beat_reg;
  reg       crc_first_reg;
  reg       crc_valid_reg;
  reg       crc_check_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      spy_valid_reg <= 1'b0;
      spy_beat_reg  <= 4'd0;
      crc_first_reg <= 1'b0;
      crc_valid_reg <= 1'b0;
      crc_check_reg <= 1'b0;
    end else begin
      spy_valid_reg <= beat_issued;
      spy_beat_reg  <= beat_issued ? beat : 4'd0;
      crc_first_reg <= beat_issued & beat_header;
      crc_valid_reg <= beat_issued & (beat != BEAT_LAST);
      crc_check_reg <= beat_issued & (beat == BEAT_LAST);
    end
  end

  // Receive every lane
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      sfj_rx_lane u_lane (
          .clk          (clk),
          .rst_n        (rst_n),
          .s_word       (s_lane_data[DW*lane+:DW]),
          .s_window     (window),
          .s_switch     (switch_reg),
          .s_skew_sel   (skew_sel_reg),
          .s_xnum       (s_xnum),
          .s_flush      (s_flush),
          .s_beat_header(beat_header),
          .s_beat_data  (beat_data),
          .s_beat_issued(beat_issued),
          .s_play_valid (s_play_valid),
          .s_play_word  (s_play_data[DW*lane+:DW]),
          .s_crc_first  (crc_first_reg),
          .s_crc_valid  (crc_valid_reg),
          .s_crc_check  (crc_check_reg),
          .m_spy_word   (m_spy_data[DW*lane+:DW]),
          .m_data_word  (m_data[DW*lane+:DW]),
          .m_miss       (m_flags_miss[lane]),
          .m_mism       (m_flags_mism[lane]),
          .m_crc        (m_flags_crc[lane])
      );
    end
  endgenerate

  // Pass the token beside the data
  reg [TW-1:0] tok_reg;

  always @(posedge clk) begin
    if (!rst_n) tok_reg <= {TW{1'b0}};
    else tok_reg <= s_tok;
  end

  // Report flags after the trailer check
  reg          flags_valid_reg;
  reg [XW-1:0] flags_xnum_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      flags_valid_reg <= 1'b0;
      flags_xnum_reg  <= {XW{1'b0}};
    end else begin
      flags_valid_reg <= crc_check_reg;
      flags_xnum_reg  <= crc_check_reg ? beat_xnum_reg : {XW{1'b0}};
    end
  end

  assign m_tok         = tok_reg;
  assign m_flags_valid = flags_valid_reg;
  assign m_flags_xnum  = flags_xnum_reg;
  assign m_spy_valid   = spy_valid_reg;
  assign m_spy_beat    = spy_beat_reg;

endmodule
