// Top-level checker
`include "sfj_defs.vh"

module sfj_top_chk (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  swap_busy,
    input logic                  mht_table_load,
    input logic [`SFJ_OUT_W-1:0] m_out_data,
    input logic                  m_out_valid,
    input logic                  m_out_first,
    input logic [           3:0] out_beat,
    input logic [`SFJ_OUT_W-1:0] m_clu_data,
    input logic                  m_clu_valid,
    input logic                  m_clu_first,
    input logic [           3:0] clu_beat
);

  localparam int LANE_W = `SFJ_OUT_W / `SFJ_OUT_LANES;
  localparam int XW = `SFJ_XNUM_W;

  // Hold off checks in the last clock of a reset
  // disable iff reads rst_n after the clock edge, so an attempt that starts
  // in the last reset clock would see state that the reset has just cleared.
  logic rst_n_past;
  always_ff @(posedge clk) rst_n_past <= rst_n;

  // Keep the missing-HT table load inside the swap busy window
  // sfj_mht takes its active tables with the copy of the last group, some
  // 42 clocks after the swapping marker and later than any other unit. The
  // shadow tables are safe from APB writes only while the window refuses them.
  a_mht_load_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) mht_table_load |-> swap_busy)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Send the two frames in the same clocks
  // A random start state may differ between the two transmitters until the
  // first reset, so the checks wait for it like every other one. The
  // testbench monitor checks both outputs in the reset clocks.
  a_clu_valid_with_jet :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) m_clu_valid == m_out_valid)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_clu_first_with_jet :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) m_clu_first == m_out_first)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_clu_beat_with_jet :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) m_clu_valid |-> clu_beat == out_beat)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Give both frames the same crossing number and lane flags
  a_clu_crossing :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
    m_out_first |-> m_clu_data[0+:XW] == m_out_data[0+:XW])
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_clu_lane_flags :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
    m_out_first |-> m_clu_data[LANE_W+:3*LANE_W] == m_out_data[LANE_W+:3*LANE_W])
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

endmodule

bind sfj_top sfj_top_chk u_sfj_top_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .swap_busy     (ttc_swap_busy),
    .mht_table_load(u_mht.table_load),
    .m_out_data    (m_out_data),
    .m_out_valid   (m_out_valid),
    .m_out_first   (m_out_first),
    .out_beat      (tx_beat),
    .m_clu_data    (m_clu_data),
    .m_clu_valid   (m_clu_valid),
    .m_clu_first   (m_clu_first),
    .clu_beat      (clu_beat)
);
