// Lane receiver proof properties
`include "sfj_defs.vh"

module sfj_rx_proof_chk (
    input logic                    clk,
    input logic                    rst_n,
    input logic [ `SFJ_BEAT_W-1:0] s_lane_data,
    input logic [`SFJ_PHASE_W-1:0] s_phase,
    input logic [ `SFJ_XNUM_W-1:0] s_xnum,
    input logic                    s_search,
    input logic                    s_flush,
    input logic                    s_play_valid,
    input logic [  `SFJ_TOK_W-1:0] m_tok,
    input logic [ `SFJ_BEAT_W-1:0] m_data,
    input logic                    m_flags_valid,
    input logic [  `SFJ_LANES-1:0] m_flags_miss,
    input logic [  `SFJ_LANES-1:0] m_flags_mism
);

  // Hold off checks in the last clock of a reset
  // disable iff reads rst_n after the clock edge, so an attempt that starts
  // in the last reset clock would see state that the reset has just cleared.
  logic rst_n_past;
  always_ff @(posedge clk) rst_n_past <= rst_n;

  localparam int LANES = `SFJ_LANES;
  localparam int DW = `SFJ_LANE_W;
  localparam int XW = `SFJ_XNUM_W;
  localparam int HISTORY = 8;
  localparam logic [3:0] WINDOW_LAST = `SFJ_MAX_SKEW;
  localparam logic [4:0] LIVE_CLOCKS = 5'd24;

  // Count clocks since playback
  // A played crossing is checked on its own header, so the model holds
  // only after two crossings of live lanes.
  logic [4:0] live_count;

  always_ff @(posedge clk) begin
    if (!rst_n) live_count <= LIVE_CLOCKS;
    else if (s_play_valid) live_count <= 5'd0;
    else if (live_count != LIVE_CLOCKS) live_count <= live_count + 5'd1;
  end

  wire live = live_count == LIVE_CLOCKS;
  wire window = s_search & (s_phase <= WINDOW_LAST);
  wire data_slot = m_tok[`SFJ_TOK_VALID] & m_tok[`SFJ_TOK_GVALID];

  // Receiver model in receiver time
  // The word of a clock is the pin word of the clock before, which is what
  // the phase and crossing number inputs describe.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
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
    wire free = s_flush | (frame_left == 4'd0);
    wire enter = window & free & header & (word[XW-1:0] == s_xnum);

    always_ff @(posedge clk) begin
      history[0] <= s_lane_data[lane*DW+:DW];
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
        else if (!free) frame_left <= frame_left - 4'd1;
        else frame_left <= 4'd0;

        // Note entry and markers in the window
        if (enter) begin
          entered     <= 1'b1;
          entry_phase <= s_phase[2:0];
        end
        if (window & header) seen <= 1'b1;

        // Close the crossing at the end of the window
        if (s_phase == WINDOW_LAST) begin
          crossing_entered <= entered | enter;
          crossing_phase   <= enter ? s_phase[2:0] : entry_phase;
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

    // Expect group s of a crossing 8 - entry phase clocks after its word
    wire [DW-1:0] expected = (data_slot & crossing_entered) ? history[HISTORY-crossing_phase] : '0;

    a_proof_data :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) live |-> (m_data[lane*DW+:DW] == expected))
    else sfj_chk_pkg::assertion_failed($sformatf("%m"));

    a_proof_miss :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
        live && m_flags_valid |-> (m_flags_miss[lane] == (!flag_entered && !flag_seen)))
    else sfj_chk_pkg::assertion_failed($sformatf("%m"));

    a_proof_mismatch :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
        live && m_flags_valid |-> (m_flags_mism[lane] == (!flag_entered && flag_seen)))
    else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  end

endmodule

bind sfj_rx sfj_rx_proof_chk u_sfj_rx_proof_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_lane_data  (s_lane_data),
    .s_phase      (s_phase),
    .s_xnum       (s_xnum),
    .s_search     (s_search),
    .s_flush      (s_flush),
    .s_play_valid (s_play_valid),
    .m_tok        (m_tok),
    .m_data       (m_data),
    .m_flags_valid(m_flags_valid),
    .m_flags_miss (m_flags_miss),
    .m_flags_mism (m_flags_mism)
);
