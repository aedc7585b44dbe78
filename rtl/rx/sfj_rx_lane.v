// Lane receiver and deskew
`include "sfj_defs.vh"

module sfj_rx_lane (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [`SFJ_LANE_W-1:0] s_word,
    input  wire                   s_window,
    input  wire                   s_switch,
    input  wire [            2:0] s_skew_sel,
    input  wire [`SFJ_XNUM_W-1:0] s_xnum,
    input  wire                   s_flush,
    input  wire                   s_beat_header,
    input  wire                   s_beat_data,
    input  wire                   s_beat_issued,
    input  wire                   s_play_valid,
    input  wire [`SFJ_LANE_W-1:0] s_play_word,
    input  wire                   s_crc_first,
    input  wire                   s_crc_valid,
    input  wire                   s_crc_check,
    output wire [`SFJ_LANE_W-1:0] m_spy_word,
    output wire [`SFJ_LANE_W-1:0] m_data_word,
    output wire                   m_miss,
    output wire                   m_mism,
    output wire                   m_crc
);

  localparam integer DW = `SFJ_LANE_W;
  localparam integer XW = `SFJ_XNUM_W;
  localparam integer CW = `SFJ_CRC_W;
  localparam integer DEPTH = `SFJ_MAX_SKEW;
  localparam [3:0] FRAME_REST = `SFJ_BEATS - 1;

  // Marker field
  localparam integer MARKER_HI = DW - 1;
  localparam integer MARKER_LO = DW - `SFJ_MARKER_W;

  // Register the lane on entry
  reg [DW-1:0] word_reg;
  reg [DW-1:0] delay_reg[1:DEPTH];
  integer i;

  always @(posedge clk) begin
    word_reg     <= s_word;
    delay_reg[1] <= word_reg;
    for (i = 2; i <= DEPTH; i = i + 1) delay_reg[i] <= delay_reg[i-1];
  end

  // Search for the header
  // The accumulators clear outside the window, which always separates two
  // crossings.
  reg  [3:0] count_reg;
  reg        entered_reg;
  reg        seen_reg;
  reg  [2:0] pend_sel_reg;

  wire       word_a5 = word_reg[MARKER_HI:MARKER_LO] == `SFJ_HEADER_MARKER;
  wire       word_xnum_ok = word_reg[XW-1:0] == s_xnum;
  wire       searching = s_flush | (count_reg == 4'd0);
  wire       enter = s_window & searching & word_a5 & word_xnum_ok;
  wire       seen_now = (s_window & word_a5) | seen_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg    <= 4'd0;
      entered_reg  <= 1'b0;
      seen_reg     <= 1'b0;
      pend_sel_reg <= 3'd0;
    end else begin
      if (enter) count_reg <= FRAME_REST;
      else if (searching) count_reg <= 4'd0;
      else count_reg <= count_reg - 4'd1;
      entered_reg <= s_window & (enter | entered_reg);
      seen_reg    <= s_window & seen_now;
      if (enter) pend_sel_reg <= s_skew_sel;
    end
  end

  // Switch the delay at the aligned header
  // The last search phase is also the clock in which the aligned header
  // leaves the delay line, so a header found in it bypasses the delay
  // select and goes straight in.
  reg frame_valid_reg;
  reg frame_seen_reg;
  reg [2:0] sel_reg;
  wire [2:0] mux_sel = s_switch ? pend_sel_reg : sel_reg;
  wire mux_valid = s_switch ? entered_reg : frame_valid_reg;
  wire late_header = s_switch & enter;

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_valid_reg <= 1'b0;
      frame_seen_reg  <= 1'b0;
      sel_reg         <= 3'd0;
    end else if (s_switch) begin
      frame_valid_reg <= entered_reg | enter;
      frame_seen_reg  <= seen_now;
      sel_reg         <= enter ? 3'd0 : pend_sel_reg;
    end
  end

  // Deskew
  reg [DW-1:0] tap_word;
  reg [DW-1:0] aligned_reg;

  always @(*) begin
    case (mux_sel)
      3'd0:    tap_word = word_reg;
      3'd1:    tap_word = delay_reg[1];
      3'd2:    tap_word = delay_reg[2];
      3'd3:    tap_word = delay_reg[3];
      3'd4:    tap_word = delay_reg[4];
      3'd5:    tap_word = delay_reg[5];
      default: tap_word = delay_reg[6];
    endcase
  end

  always @(posedge clk) begin
    aligned_reg <= (tap_word & {DW{mux_valid}}) | (word_reg & {DW{late_header}});
  end

  // Substitute playback
  wire [DW-1:0] stream = s_play_valid ? s_play_word : aligned_reg;
  wire          stream_a5 = stream[MARKER_HI:MARKER_LO] == `SFJ_HEADER_MARKER;
  wire          stream_xnum_ok = stream[XW-1:0] == s_xnum;

  // Check the header
  // A live lane passes exactly when it entered a frame. A played lane is
  // checked on the header word itself.
  reg           header_ok_reg;
  reg           miss_reg;
  reg           mism_reg;
  wire          header_ok = s_play_valid ? stream_a5 & stream_xnum_ok : frame_valid_reg;
  wire          marker_seen = s_play_valid ? stream_a5 : frame_seen_reg;
  wire          header_fail = s_beat_issued & ~header_ok;

  always @(posedge clk) begin
    if (!rst_n) begin
      header_ok_reg <= 1'b0;
      miss_reg      <= 1'b0;
      mism_reg      <= 1'b0;
    end else if (s_beat_header) begin
      header_ok_reg <= s_beat_issued & header_ok;
      miss_reg      <= header_fail & ~marker_seen;
      mism_reg      <= header_fail & marker_seen;
    end
  end

  // Register spy and data words
  reg [DW-1:0] spy_reg;
  reg [DW-1:0] data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      spy_reg  <= {DW{1'b0}};
      data_reg <= {DW{1'b0}};
    end else begin
      spy_reg  <= s_beat_issued ? stream : {DW{1'b0}};
      data_reg <= (s_beat_issued & s_beat_data & header_ok_reg) ? stream : {DW{1'b0}};
    end
  end

  // Check the trailer
  // The CRC runs on the registered spy word, a clock behind the stream, and
  // the flags leave from here in the clock after the trailer check.
  wire [CW-1:0] crc;
  reg flag_miss_reg;
  reg flag_mism_reg;
  reg flag_crc_reg;
  wire          trailer_ok = (spy_reg[MARKER_HI:MARKER_LO] == `SFJ_TRAILER_MARKER) &
                             (spy_reg[CW-1:0] == ~crc);

  sfj_rx_crc u_crc (
      .clk    (clk),
      .s_first(s_crc_first),
      .s_valid(s_crc_valid),
      .s_data (spy_reg),
      .m_crc  (crc)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      flag_miss_reg <= 1'b0;
      flag_mism_reg <= 1'b0;
      flag_crc_reg  <= 1'b0;
    end else begin
      flag_miss_reg <= s_crc_check & miss_reg;
      flag_mism_reg <= s_crc_check & mism_reg;
      flag_crc_reg  <= s_crc_check & header_ok_reg & ~trailer_ok;
    end
  end

  assign m_spy_word  = spy_reg;
  assign m_data_word = data_reg;
  assign m_miss      = flag_miss_reg;
  assign m_mism      = flag_mism_reg;
  assign m_crc       = flag_crc_reg;

endmodule
