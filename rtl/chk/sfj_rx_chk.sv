// Receiver assertions
`include "sfj_defs.vh"

module sfj_rx_chk (
    input logic                    clk,
    input logic                    rst_n,
    input logic [`SFJ_PHASE_W-1:0] s_phase,
    input logic                    s_search,
    input logic [  `SFJ_TOK_W-1:0] s_tok,
    input logic [  `SFJ_TOK_W-1:0] m_tok,
    input logic [ `SFJ_BEAT_W-1:0] m_data,
    input logic                    m_flags_valid,
    input logic [ `SFJ_XNUM_W-1:0] m_flags_xnum,
    input logic [  `SFJ_LANES-1:0] m_flags_miss,
    input logic [  `SFJ_LANES-1:0] m_flags_mism,
    input logic [  `SFJ_LANES-1:0] m_flags_crc,
    input logic                    m_spy_valid,
    input logic [             3:0] m_spy_beat,
    input logic [  `SFJ_LANES-1:0] lane_enter,
    input logic [  `SFJ_LANES-1:0] lane_entered,
    input logic [`SFJ_PHASE_W-1:0] phase_ahead
);

  // Hold off checks in the last clock of a reset
  // disable iff reads rst_n after the clock edge, so an attempt that starts
  // in the last reset clock would see state that the reset has just cleared.
  logic rst_n_past;
  always_ff @(posedge clk) rst_n_past <= rst_n;

  localparam int FLAGS_DELAY = 12;
  localparam logic [3:0] SLOT_LAST = 4'd11;
  localparam logic [3:0] WINDOW_LAST = `SFJ_MAX_SKEW;

  logic                    after_reset;
  logic                    tok_valid;
  logic [             3:0] tok_slot;
  logic [  `SFJ_TOK_W-1:0] s_tok_q;
  logic                    flags_valid_q;
  logic                    spy_valid_q;
  logic [             3:0] spy_beat_q;
  logic [ FLAGS_DELAY-1:0] first_line;
  logic [ `SFJ_XNUM_W-1:0] xnum_line     [FLAGS_DELAY];
  logic [`SFJ_PHASE_W-1:0] phase_ahead_q;

  assign tok_valid = m_tok[`SFJ_TOK_VALID];
  assign tok_slot  = m_tok[`SFJ_TOK_SLOT];

  // Keep earlier clocks
  // The first token of every crossing is delayed to the clock in which its
  // flags are due. Properties on these start a clock after reset.
  always_ff @(posedge clk) begin
    s_tok_q       <= s_tok;
    flags_valid_q <= m_flags_valid;
    spy_valid_q   <= m_spy_valid;
    spy_beat_q    <= m_spy_beat;
    first_line    <= {first_line[FLAGS_DELAY-2:0], s_tok[`SFJ_TOK_VALID] & s_tok[`SFJ_TOK_FIRST]};
    xnum_line[0]  <= s_tok[`SFJ_TOK_XNUM];
    for (int i = 1; i < FLAGS_DELAY; i++) xnum_line[i] <= xnum_line[i-1];
    if (!rst_n) begin
      after_reset <= 1'b0;
      first_line  <= '0;
    end else begin
      after_reset <= 1'b1;
    end
  end

  // Token passes beside the data
  a_tok_delay :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) after_reset |-> m_tok == s_tok_q)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_data_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      !(tok_valid && m_tok[`SFJ_TOK_GVALID]) |-> m_data == '0)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // One flag set per issued crossing
  a_flags_per_crossing :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) m_flags_valid == first_line[FLAGS_DELAY-1])
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_flags_xnum :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      m_flags_valid |-> m_flags_xnum == xnum_line[FLAGS_DELAY-1])
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_flags_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      after_reset && flags_valid_q |-> !m_flags_valid)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_flags_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      !m_flags_valid |-> m_flags_miss == '0 && m_flags_mism == '0 && m_flags_crc == '0)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_flags_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      (m_flags_miss & m_flags_mism) == '0 && (m_flags_crc & (m_flags_miss | m_flags_mism)) == '0)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Spy beats run beside the tokens
  a_spy_beat_range :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) m_spy_valid |-> m_spy_beat <= SLOT_LAST)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_spy_next_beat :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      after_reset && spy_valid_q && spy_beat_q != SLOT_LAST |->
      m_spy_valid && m_spy_beat == spy_beat_q + 4'd1)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_spy_matches_token :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      tok_valid && tok_slot != SLOT_LAST |-> m_spy_valid && m_spy_beat == tok_slot + 4'd1)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Predicted phase
  // The skew select, window, switch and header of a clock are decoded from
  // the phase predicted in the clock before. The prediction must be the
  // TTC's phase whenever the search input is high, through every jump of
  // the phase: the lock, the end of a resync drain and the crossing wrap.
  // The reset value is phase 0, which the decode registers reset to.
  always_ff @(posedge clk) begin
    if (!rst_n) phase_ahead_q <= '0;
    else phase_ahead_q <= phase_ahead;
  end

  a_phase_ahead :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      s_search |-> s_phase == phase_ahead_q)
  else
    sfj_chk_pkg::assertion_failed(
        $sformatf("%m"), $sformatf(
        "phase %0d, predicted %0d", $sampled(s_phase), $sampled(phase_ahead_q)));

  // Frame entry only in the search window
  a_entry_window :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      lane_enter != '0 |-> s_search && s_phase <= WINDOW_LAST)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_entry_once :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      s_phase != '0 |-> (lane_enter & lane_entered) == '0)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

endmodule

bind sfj_rx sfj_rx_chk u_sfj_rx_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_phase(s_phase),
    .s_search(s_search),
    .s_tok(s_tok),
    .m_tok(m_tok),
    .m_data(m_data),
    .m_flags_valid(m_flags_valid),
    .m_flags_xnum(m_flags_xnum),
    .m_flags_miss(m_flags_miss),
    .m_flags_mism(m_flags_mism),
    .m_flags_crc(m_flags_crc),
    .m_spy_valid(m_spy_valid),
    .m_spy_beat(m_spy_beat),
    .lane_enter({
      g_lane[55].u_lane.enter,
      g_lane[54].u_lane.enter,
      g_lane[53].u_lane.enter,
      g_lane[52].u_lane.enter,
      g_lane[51].u_lane.enter,
      g_lane[50].u_lane.enter,
      g_lane[49].u_lane.enter,
      g_lane[48].u_lane.enter,
      g_lane[47].u_lane.enter,
      g_lane[46].u_lane.enter,
      g_lane[45].u_lane.enter,
      g_lane[44].u_lane.enter,
      g_lane[43].u_lane.enter,
      g_lane[42].u_lane.enter,
      g_lane[41].u_lane.enter,
      g_lane[40].u_lane.enter,
      g_lane[39].u_lane.enter,
      g_lane[38].u_lane.enter,
      g_lane[37].u_lane.enter,
      g_lane[36].u_lane.enter,
      g_lane[35].u_lane.enter,
      g_lane[34].u_lane.enter,
      g_lane[33].u_lane.enter,
      g_lane[32].u_lane.enter,
      g_lane[31].u_lane.enter,
      g_lane[30].u_lane.enter,
      g_lane[29].u_lane.enter,
      g_lane[28].u_lane.enter,
      g_lane[27].u_lane.enter,
      g_lane[26].u_lane.enter,
      g_lane[25].u_lane.enter,
      g_lane[24].u_lane.enter,
      g_lane[23].u_lane.enter,
      g_lane[22].u_lane.enter,
      g_lane[21].u_lane.enter,
      g_lane[20].u_lane.enter,
      g_lane[19].u_lane.enter,
      g_lane[18].u_lane.enter,
      g_lane[17].u_lane.enter,
      g_lane[16].u_lane.enter,
      g_lane[15].u_lane.enter,
      g_lane[14].u_lane.enter,
      g_lane[13].u_lane.enter,
      g_lane[12].u_lane.enter,
      g_lane[11].u_lane.enter,
      g_lane[10].u_lane.enter,
      g_lane[9].u_lane.enter,
      g_lane[8].u_lane.enter,
      g_lane[7].u_lane.enter,
      g_lane[6].u_lane.enter,
      g_lane[5].u_lane.enter,
      g_lane[4].u_lane.enter,
      g_lane[3].u_lane.enter,
      g_lane[2].u_lane.enter,
      g_lane[1].u_lane.enter,
      g_lane[0].u_lane.enter
    }),
    .lane_entered({
      g_lane[55].u_lane.entered_reg,
      g_lane[54].u_lane.entered_reg,
      g_lane[53].u_lane.entered_reg,
      g_lane[52].u_lane.entered_reg,
      g_lane[51].u_lane.entered_reg,
      g_lane[50].u_lane.entered_reg,
      g_lane[49].u_lane.entered_reg,
      g_lane[48].u_lane.entered_reg,
      g_lane[47].u_lane.entered_reg,
      g_lane[46].u_lane.entered_reg,
      g_lane[45].u_lane.entered_reg,
      g_lane[44].u_lane.entered_reg,
      g_lane[43].u_lane.entered_reg,
      g_lane[42].u_lane.entered_reg,
      g_lane[41].u_lane.entered_reg,
      g_lane[40].u_lane.entered_reg,
      g_lane[39].u_lane.entered_reg,
      g_lane[38].u_lane.entered_reg,
      g_lane[37].u_lane.entered_reg,
      g_lane[36].u_lane.entered_reg,
      g_lane[35].u_lane.entered_reg,
      g_lane[34].u_lane.entered_reg,
      g_lane[33].u_lane.entered_reg,
      g_lane[32].u_lane.entered_reg,
      g_lane[31].u_lane.entered_reg,
      g_lane[30].u_lane.entered_reg,
      g_lane[29].u_lane.entered_reg,
      g_lane[28].u_lane.entered_reg,
      g_lane[27].u_lane.entered_reg,
      g_lane[26].u_lane.entered_reg,
      g_lane[25].u_lane.entered_reg,
      g_lane[24].u_lane.entered_reg,
      g_lane[23].u_lane.entered_reg,
      g_lane[22].u_lane.entered_reg,
      g_lane[21].u_lane.entered_reg,
      g_lane[20].u_lane.entered_reg,
      g_lane[19].u_lane.entered_reg,
      g_lane[18].u_lane.entered_reg,
      g_lane[17].u_lane.entered_reg,
      g_lane[16].u_lane.entered_reg,
      g_lane[15].u_lane.entered_reg,
      g_lane[14].u_lane.entered_reg,
      g_lane[13].u_lane.entered_reg,
      g_lane[12].u_lane.entered_reg,
      g_lane[11].u_lane.entered_reg,
      g_lane[10].u_lane.entered_reg,
      g_lane[9].u_lane.entered_reg,
      g_lane[8].u_lane.entered_reg,
      g_lane[7].u_lane.entered_reg,
      g_lane[6].u_lane.entered_reg,
      g_lane[5].u_lane.entered_reg,
      g_lane[4].u_lane.entered_reg,
      g_lane[3].u_lane.entered_reg,
      g_lane[2].u_lane.entered_reg,
      g_lane[1].u_lane.entered_reg,
      g_lane[0].u_lane.entered_reg
    }),
    .phase_ahead(phase_ahead)
);
