// Lane receiver proof harness
`include "sfj_defs.vh"

module rx_lane_fv (
    input logic                   clk,
    input logic                   rst_n,
    input logic [`SFJ_XNUM_W-1:0] orbit_len,
    input logic                   orbit_marker,
    input logic                   s_resync,
    input logic [`SFJ_LANE_W-1:0] s_em_word,
    input logic [`SFJ_LANE_W-1:0] s_had_word
);

  localparam int LANES = `SFJ_LANES;
  localparam int DW = `SFJ_LANE_W;
  localparam int XW = `SFJ_XNUM_W;
  localparam int TW = `SFJ_TOK_W;
  localparam int HISTORY = 8;
  localparam int HAD_LANE = `SFJ_HAD_LANE0;
  localparam int FREE_LANES = 2;
  localparam logic [3:0] WINDOW_LAST = `SFJ_MAX_SKEW;

  // Hold the orbit length for the whole run
  logic [XW-1:0] orbit_len_first;
  logic first_clock = 1'b1;

  always_ff @(posedge clk) begin
    first_clock     <= 1'b0;
    orbit_len_first <= first_clock ? orbit_len : orbit_len_first;
  end

  always_comb begin
    assume (orbit_len != '0);
    if (!first_clock) assume (orbit_len == orbit_len_first);
  end

  // Drive the receivers from the timing unit, as in the block
  logic [`SFJ_PHASE_W-1:0] phase;
  logic [XW-1:0] xnum;
  logic search;
  logic flush;
  logic drain_end;
  logic [TW-1:0] tok;
  logic [TW-1:0] m_tok;
  logic [`SFJ_BEAT_W-1:0] m_data;
  logic m_flags_valid;
  logic [LANES-1:0] m_flags_miss;
  logic [LANES-1:0] m_flags_mism;

  sfj_ttc u_ttc (
      .clk           (clk),
      .rst_n         (rst_n),
      .orbit_marker  (orbit_marker),
      .swap_enable   (1'b0),
      .m_rx_phase    (phase),
      .m_rx_xnum     (xnum),
      .m_rx_search   (search),
      .m_rx_flush    (flush),
      .m_rx_drain_end(drain_end),
      .m_tok         (tok),
      .s_swap_req    (1'b0),
      .s_resync      (s_resync),
      .s_lat_clear   (1'b0),
      .s_orbit_len   (orbit_len),
      .s_spy_rec     (1'b0),
      .s_spy_slot    (3'd0),
      .s_out_first   (1'b0),
      .s_out_data    ('0),
      .m_locked      (),
      .m_resyncing   (),
      .m_swap_pending(),
      .m_swap_busy   (),
      .m_xnum        (),
      .m_phase       (),
      .m_orbit_count (),
      .m_lat_last    (),
      .m_lat_min     (),
      .m_lat_max     (),
      .m_lat_valid   (),
      .m_marker_error()
  );

  // The EM and hadronic lanes of column 0 are free, the other lanes and
  // playback stay quiet
  logic [`SFJ_BEAT_W-1:0] lane_data;

  always_comb begin
    lane_data = '0;
    lane_data[0+:DW] = s_em_word;
    lane_data[HAD_LANE*DW+:DW] = s_had_word;
  end

  sfj_rx dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_lane_data  (lane_data),
      .s_phase      (phase),
      .s_xnum       (xnum),
      .s_search     (search),
      .s_flush      (flush),
      .s_drain_end  (drain_end),
      .s_tok        (tok),
      .s_play_data  ('0),
      .s_play_valid (1'b0),
      .m_tok        (m_tok),
      .m_data       (m_data),
      .m_flags_valid(m_flags_valid),
      .m_flags_xnum (),
      .m_flags_miss (m_flags_miss),
      .m_flags_mism (m_flags_mism),
      .m_flags_crc  (),
      .m_spy_data   (),
      .m_spy_valid  (),
      .m_spy_beat   ()
  );

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) started <= 1'b1;
  end

  wire window = search & (phase <= WINDOW_LAST);
  wire data_slot = m_tok[`SFJ_TOK_VALID] & m_tok[`SFJ_TOK_GVALID];

  // Receiver model in receiver time, one for each free lane
  // The word of a clock is the pin word of the clock before, which is what
  // the phase and crossing number inputs describe.
  for (genvar free = 0; free < FREE_LANES; free++) begin : g_free
    localparam int LANE = (free == 0) ? 0 : HAD_LANE;

    logic [DW-1:0] history[HISTORY+1];
    logic [3:0] frame_left;
    logic entered;
    logic [2:0] entry_phase;
    logic seen;
    logic crossing_entered;
    logic [2:0] crossing_phase;
    logic crossing_seen;
    logic flag_entered;
    logic flag_seen;

    wire [DW-1:0] word = history[0];
    wire header = word[DW-1-:`SFJ_MARKER_W] == `SFJ_HEADER_MARKER;
    wire free_now = flush | (frame_left == 4'd0);
    wire enter = window & free_now & header & (word[XW-1:0] == xnum);

    always_ff @(posedge clk) begin
      history[0] <= lane_data[LANE*DW+:DW];
      for (int i = 1; i <= HISTORY; i++) history[i] <= history[i-1];
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        frame_left       <= 4'd0;
        entered          <= 1'b0;
        entry_phase      <= 3'd0;
        seen             <= 1'b0;
        crossing_entered <= 1'b0;
        crossing_phase   <= 3'd0;
        crossing_seen    <= 1'b0;
        flag_entered     <= 1'b0;
        flag_seen        <= 1'b0;
      end else begin
        // Count the words of an entered frame
        if (enter) frame_left <= 4'd11;
        else if (!free_now) frame_left <= frame_left - 4'd1;
        else frame_left <= 4'd0;

        // Note entry and markers in the window
        if (enter) begin
          entered     <= 1'b1;
          entry_phase <= phase[2:0];
        end
        if (window & header) seen <= 1'b1;

        // Close the crossing at the end of the window
        if (phase == WINDOW_LAST) begin
          crossing_entered <= entered | enter;
          crossing_phase   <= enter ? phase[2:0] : entry_phase;
          crossing_seen    <= seen | (window & header);
          entered          <= 1'b0;
          seen             <= 1'b0;
        end

        // Keep the result for the flags of the crossing
        if (m_tok[`SFJ_TOK_VALID] & m_tok[`SFJ_TOK_FIRST]) begin
          flag_entered <= crossing_entered;
          flag_seen    <= crossing_seen;
        end
      end
    end

    // Expected data word
    // Group s of a crossing leaves in receiver clock 9+s and was the word at
    // entry phase + 1 + s, so it is 8 - entry phase clocks old.
    wire [DW-1:0] expected = (data_slot & crossing_entered) ? history[HISTORY-crossing_phase] : '0;

    always_comb begin
      if (started) begin
        assert (m_data[LANE*DW+:DW] == expected);
        if (m_flags_valid) begin
          assert (m_flags_miss[LANE] == (!flag_entered && !flag_seen));
          assert (m_flags_mism[LANE] == (!flag_entered && flag_seen));
        end
      end
    end
  end

endmodule
