// Bitonic sorter of one group's jets
`include "sfj_defs.vh"

module sfj_sort_bitonic (
    input  wire                             clk,
    input  wire [`SFJ_SLOTS*`SFJ_JET_W-1:0] s_jet,
    output wire [ `SFJ_LIST*`SFJ_JET_W-1:0] m_jet
);

  localparam integer JET_W = `SFJ_JET_W;
  localparam integer SLOT_W = `SFJ_SLOT_IDX_W;
  localparam integer ENTRY_W = JET_W + SLOT_W;
  localparam integer SLOTS = `SFJ_SLOTS;
  localparam integer LIST = `SFJ_LIST;

  wire [SLOTS*ENTRY_W-1:0] entry;
  wire [SLOTS*ENTRY_W-1:0] level_1;
  wire [SLOTS*ENTRY_W-1:0] level_2;
  wire [SLOTS*ENTRY_W-1:0] level_3;
  wire [SLOTS*ENTRY_W-1:0] level_4;
  wire [SLOTS*ENTRY_W-1:0] level_5;
  wire [SLOTS*ENTRY_W-1:0] level_6;
  wire [SLOTS*ENTRY_W-1:0] level_7;
  wire [ LIST*ENTRY_W-1:0] level_8;
  wire [ LIST*ENTRY_W-1:0] level_9;

  // Append the inverted slot index, so a lower slot wins a tie in ET
  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_entry
      localparam integer INVERTED = SLOTS - 1 - slot;
      assign entry[slot*ENTRY_W+:ENTRY_W] = {s_jet[slot*JET_W+:JET_W], INVERTED[SLOT_W-1:0]};
    end
  endgenerate

  // Sort runs of 2, 4 and 8
  sfj_sort_bitonic_level #(
      .BLOCK      (2),
      .DISTANCE   (1),
      .CLEAR_EMPTY(1)
  ) u_level_1 (
      .clk    (clk),
      .s_entry(entry),
      .m_entry(level_1)
  );

  sfj_sort_bitonic_level #(
      .BLOCK   (4),
      .DISTANCE(2)
  ) u_level_2 (
      .clk    (clk),
      .s_entry(level_1),
      .m_entry(level_2)
  );

  sfj_sort_bitonic_level #(
      .BLOCK   (4),
      .DISTANCE(1)
  ) u_level_3 (
      .clk    (clk),
      .s_entry(level_2),
      .m_entry(level_3)
  );

  sfj_sort_bitonic_level #(
      .BLOCK   (8),
      .DISTANCE(4)
  ) u_level_4 (
      .clk    (clk),
      .s_entry(level_3),
      .m_entry(level_4)
  );

  sfj_sort_bitonic_level #(
      .BLOCK   (8),
      .DISTANCE(2)
  ) u_level_5 (
      .clk    (clk),
      .s_entry(level_4),
      .m_entry(level_5)
  );

  sfj_sort_bitonic_level #(
      .BLOCK   (8),
      .DISTANCE(1)
  ) u_level_6 (
      .clk    (clk),
      .s_entry(level_5),
      .m_entry(level_6)
  );

  // Merge the two sorted halves of 8
  sfj_sort_bitonic_level #(
      .BLOCK   (16),
      .DISTANCE(8)
  ) u_level_7 (
      .clk    (clk),
      .s_entry(level_6),
      .m_entry(level_7)
  );

  // Keep the best 12 from here on
  // After the distance-4 level the last four entries are the four lowest
  // of the group, and none of them can reach the list of 12.
  sfj_sort_bitonic_level #(
      .BLOCK    (16),
      .DISTANCE (4),
      .OUT_COUNT(LIST)
  ) u_level_8 (
      .clk    (clk),
      .s_entry(level_7),
      .m_entry(level_8)
  );

  sfj_sort_bitonic_level #(
      .BLOCK    (16),
      .DISTANCE (2),
      .IN_COUNT (LIST),
      .OUT_COUNT(LIST)
  ) u_level_9 (
      .clk    (clk),
      .s_entry(level_8),
      .m_entry(level_9)
  );

  sfj_sort_bitonic_level #(
      .BLOCK    (16),
      .DISTANCE (1),
      .IN_COUNT (LIST),
      .OUT_COUNT(LIST),
      .KEEP_SLOT(0)
  ) u_level_10 (
      .clk    (clk),
      .s_entry(level_9),
      .m_entry(m_jet)
  );

endmodule
