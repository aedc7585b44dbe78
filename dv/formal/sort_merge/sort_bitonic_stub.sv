// Bitonic sorter stand-in for the merge proof
`include "sfj_defs.vh"

module sfj_sort_bitonic (
    input  logic                             clk,
    input  logic [`SFJ_SLOTS*`SFJ_JET_W-1:0] s_jet,
    output logic [ `SFJ_LIST*`SFJ_JET_W-1:0] m_jet
);

  localparam int LIST = `SFJ_LIST;
  localparam int JET_W = `SFJ_JET_W;

  // Pass the first twelve slots through the sorter depth
  // The output is any group that the sorter can deliver. It is sorted on
  // valid and ET, best first, and empty jets are zero, as the sorter proof
  // shows for the real unit.
  logic [LIST*JET_W-1:0] jet_line[`SFJ_LAT_BITONIC];

  always_ff @(posedge clk) begin
    jet_line[0] <= s_jet[0+:LIST*JET_W];
    for (int i = 1; i < `SFJ_LAT_BITONIC; i++) jet_line[i] <= jet_line[i-1];
  end

  assign m_jet = jet_line[`SFJ_LAT_BITONIC-1];

  always_comb begin
    for (int p = 0; p < LIST; p++) begin
      logic [JET_W-1:0] jet;
      logic [JET_W-1:0] ahead;
      jet = m_jet[p*JET_W+:JET_W];
      if (!jet[`SFJ_JET_VALID]) assume (jet == '0);
      if (p > 0) begin
        ahead = m_jet[(p-1)*JET_W+:JET_W];
        assume ({ahead[`SFJ_JET_VALID], ahead[`SFJ_JET_ETF]} >= {jet[`SFJ_JET_VALID], jet[`SFJ_JET_ETF]});
      end
    end
  end

endmodule
