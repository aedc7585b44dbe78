// Bitonic sorter proof harness
`include "sfj_defs.vh"

module sort_bitonic_fv #(
    parameter int ET_BITS = `SFJ_JET_ET_W
) (
    input logic                             clk,
    input logic [`SFJ_SLOTS*`SFJ_JET_W-1:0] s_jet
);

  localparam int SLOTS = `SFJ_SLOTS;
  localparam int LIST = `SFJ_LIST;
  localparam int JET_W = `SFJ_JET_W;
  localparam int KEY_W = 1 + `SFJ_JET_ET_W;
  localparam int LAG = `SFJ_LAT_BITONIC;

  logic [LIST*JET_W-1:0] m_jet;

  sfj_sort_bitonic dut (
      .clk  (clk),
      .s_jet(s_jet),
      .m_jet(m_jet)
  );

  function automatic logic [KEY_W-1:0] key_of(input logic [JET_W-1:0] jet);
    return {jet[`SFJ_JET_VALID], jet[`SFJ_JET_ETF]};
  endfunction

  // Limit the ET of the group
  // A narrow ET gives many ties, which exercise the slot order of equal keys.
  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      logic [JET_W-1:0] jet;
      jet = s_jet[i*JET_W+:JET_W];
      assume ((jet[`SFJ_JET_ETF] >> ET_BITS) == '0);
    end
  end

  // Rank every slot
  // Empty jets become zero. The rank counts the slots with a greater key and
  // the earlier slots with an equal one.
  logic [SLOTS*JET_W-1:0] entry;
  logic [SLOTS*4-1:0] rank;
  logic [LIST*JET_W-1:0] expected;

  for (genvar i = 0; i < SLOTS; i++) begin : g_rank
    wire [JET_W-1:0] jet = s_jet[i*JET_W+:JET_W];
    assign entry[i*JET_W+:JET_W] = jet[`SFJ_JET_VALID] ? jet : '0;
    wire [KEY_W-1:0] own = key_of(entry[i*JET_W+:JET_W]);
    wire [SLOTS-1:0] ahead;
    for (genvar j = 0; j < SLOTS; j++) begin : g_other
      wire [KEY_W-1:0] other = key_of(entry[j*JET_W+:JET_W]);
      if (j < i) begin : g_earlier
        assign ahead[j] = other >= own;
      end else begin : g_later
        assign ahead[j] = other > own;
      end
    end
    always_comb begin
      rank[i*4+:4] = 4'd0;
      for (int j = 0; j < SLOTS; j++) rank[i*4+:4] = rank[i*4+:4] + 4'(ahead[j]);
    end
  end

  // Take the best twelve in rank order
  always_comb begin
    expected = '0;
    for (int i = 0; i < SLOTS; i++) begin
      for (int p = 0; p < LIST; p++) begin
        if (rank[i*4+:4] == 4'(p)) expected[p*JET_W+:JET_W] |= entry[i*JET_W+:JET_W];
      end
    end
  end

  // Delay the expected list by the sorter depth
  logic [LIST*JET_W-1:0] expected_line[LAG];
  logic [3:0] warm = 4'd0;

  always_ff @(posedge clk) begin
    expected_line[0] <= expected;
    for (int i = 1; i < LAG; i++) expected_line[i] <= expected_line[i-1];
    if (warm != 4'(LAG)) warm <= warm + 4'd1;
  end

  always_comb begin
    if (warm == 4'(LAG)) assert (m_jet == expected_line[LAG-1]);
  end

endmodule
