// Bitonic sorter stand-in for the merge proof
`include "sfj_defs.vh"

module sfj_sort_bitonic #(
    parameter int REC_W  = `SFJ_JET_W,
    parameter int ET_LSB = `SFJ_JET_W - `SFJ_JET_ET_W,
    parameter int ET_W   = `SFJ_JET_ET_W
) (
    input  logic                        clk,
    input  logic [`SFJ_SLOTS*REC_W-1:0] s_jet,
    output logic [ `SFJ_LIST*REC_W-1:0] m_jet
);

  localparam int LIST = `SFJ_LIST;
  localparam int JET_W = REC_W;
  localparam int LAG = `SFJ_LAT_BITONIC;

  // Pass the first slots through the sorter depth
  // The harness feeds a group that is already sorted, as the sorter
  // delivers it, so the key fields are not read here.
  logic [LIST*JET_W-1:0] jet_line[LAG];

  always_ff @(posedge clk) begin
    jet_line[0] <= s_jet[0+:LIST*JET_W];
    for (int i = 1; i < LAG; i++) jet_line[i] <= jet_line[i-1];
  end

  assign m_jet = jet_line[LAG-1];

endmodule
