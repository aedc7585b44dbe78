// Netlist control output checker
`timescale 1ns / 1ps

module sfj_gate_chk (
    input wire clk,
    input wire rst_n,
    input wire m_out_valid,
    input wire m_out_first,
    input wire m_clu_valid,
    input wire m_clu_first,
    input wire s_apb_pready,
    input wire s_apb_pslverr
);

  bit released;
  int unsigned clocks_checked;
  int unsigned unknown_clocks;
  int unsigned first_checked;
  int unsigned clock;

  wire checking = released || rst_n === 1'b1;
  wire [5:0] controls = {
    m_clu_valid,
    m_clu_first,
    m_out_valid,
    m_out_first,
    s_apb_pready,
    s_apb_pslverr
  };

  // Count the clocks from the first release of reset on
  always @(posedge clk) begin
    if (clock == 0)
      $display("gate: control outputs in clock 0 are %b", $sampled(controls));
    if (checking) begin
      if (!released) begin
        first_checked = clock;
        $display("gate: reset released in clock %0d, control outputs %b", clock,
                 $sampled(controls));
      end
      released <= 1'b1;
      clocks_checked++;
      if ($isunknown($sampled(controls)))
        unknown_clocks++;
    end
    clock++;
  end

  // Check each control output once reset has been released
  a_out_valid_known :
  assert property (@(posedge clk) checking |-> !$isunknown(m_out_valid))
  else $error("gate: m_out_valid is %b after reset", $sampled(m_out_valid));
  a_out_first_known :
  assert property (@(posedge clk) checking |-> !$isunknown(m_out_first))
  else $error("gate: m_out_first is %b after reset", $sampled(m_out_first));
  a_clu_valid_known :
  assert property (@(posedge clk) checking |-> !$isunknown(m_clu_valid))
  else $error("gate: m_clu_valid is %b after reset", $sampled(m_clu_valid));
  a_clu_first_known :
  assert property (@(posedge clk) checking |-> !$isunknown(m_clu_first))
  else $error("gate: m_clu_first is %b after reset", $sampled(m_clu_first));
  a_apb_pready_known :
  assert property (@(posedge clk) checking |-> !$isunknown(s_apb_pready))
  else $error("gate: s_apb_pready is %b after reset", $sampled(s_apb_pready));
  a_apb_pslverr_known :
  assert property (@(posedge clk) checking |-> !$isunknown(s_apb_pslverr))
  else $error("gate: s_apb_pslverr is %b after reset", $sampled(s_apb_pslverr));

  // Report, and fail a run that never left reset
  final begin
    if (clocks_checked == 0)
      $error("gate: reset was never released, so no control output was checked");
    else
      $display("gate: control outputs checked on %0d clocks from clock %0d, %0d with an unknown",
               clocks_checked, first_checked, unknown_clocks);
  end

endmodule
