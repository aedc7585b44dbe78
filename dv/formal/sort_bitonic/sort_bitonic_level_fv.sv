// Bitonic level proof harness
`include "sfj_defs.vh"

module sort_bitonic_level_fv #(
    parameter int BLOCK       = 2,
    parameter int DISTANCE    = 1,
    parameter int IN_COUNT    = 16,
    parameter int OUT_COUNT   = 16,
    parameter int KEEP_SLOT   = 1,
    parameter int CLEAR_EMPTY = 0
) (
    input logic                                                      clk,
    input logic [IN_COUNT*(`SFJ_JET_W+`SFJ_SLOT_IDX_W)-1:0] s_entry
);

  localparam int JET_W = `SFJ_JET_W;
  localparam int SLOT_W = `SFJ_SLOT_IDX_W;
  localparam int ENTRY_W = JET_W + SLOT_W;
  localparam int OUT_W = JET_W + KEEP_SLOT * SLOT_W;

  logic [OUT_COUNT*OUT_W-1:0] m_entry;

  sfj_sort_bitonic_level #(
      .BLOCK      (BLOCK),
      .DISTANCE   (DISTANCE),
      .IN_COUNT   (IN_COUNT),
      .OUT_COUNT  (OUT_COUNT),
      .KEEP_SLOT  (KEEP_SLOT),
      .CLEAR_EMPTY(CLEAR_EMPTY)
  ) dut (
      .clk    (clk),
      .s_entry(s_entry),
      .m_entry(m_entry)
  );

  // Order of two entries on valid, ET and slot index
  function automatic logic beats(input logic [ENTRY_W-1:0] first, input logic [ENTRY_W-1:0] second);
    logic [JET_W-1:0] first_jet;
    logic [JET_W-1:0] second_jet;
    first_jet  = first[SLOT_W+:JET_W];
    second_jet = second[SLOT_W+:JET_W];
    return {first_jet[`SFJ_JET_VALID], first_jet[`SFJ_JET_ETF], first[SLOT_W-1:0]} >=
        {second_jet[`SFJ_JET_VALID], second_jet[`SFJ_JET_ETF], second[SLOT_W-1:0]};
  endfunction

  function automatic logic [OUT_W-1:0] leave(input logic [ENTRY_W-1:0] entry);
    logic [JET_W-1:0] jet;
    jet = entry[SLOT_W+:JET_W];
    if ((CLEAR_EMPTY != 0) && !jet[`SFJ_JET_VALID]) jet = '0;
    return (KEEP_SLOT != 0) ? OUT_W'({jet, entry[SLOT_W-1:0]}) : OUT_W'(jet);
  endfunction

  // Build the expected level output
  // Each pair is put in the order of its block, the better entry first in a
  // descending block, and outputs past OUT_COUNT are dropped.
  logic [OUT_COUNT*OUT_W-1:0] expected;

  always_comb begin
    expected = '0;
    for (int i = 0; i < IN_COUNT; i++) begin
      int partner;
      logic [ENTRY_W-1:0] low;
      logic [ENTRY_W-1:0] high;
      logic descending;
      partner = i ^ DISTANCE;
      if (i < partner) begin
        low = s_entry[i*ENTRY_W+:ENTRY_W];
        high = s_entry[partner*ENTRY_W+:ENTRY_W];
        descending = (i & BLOCK) == 0;
        if (beats(low, high) != descending) begin
          low = s_entry[partner*ENTRY_W+:ENTRY_W];
          high = s_entry[i*ENTRY_W+:ENTRY_W];
        end
        if (i < OUT_COUNT) expected[i*OUT_W+:OUT_W] = leave(low);
        if (partner < OUT_COUNT) expected[partner*OUT_W+:OUT_W] = leave(high);
      end
    end
  end

  logic [OUT_COUNT*OUT_W-1:0] expected_q;
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    expected_q <= expected;
    started    <= 1'b1;
  end

  always_comb begin
    if (started) assert (m_entry == expected_q);
  end

endmodule
