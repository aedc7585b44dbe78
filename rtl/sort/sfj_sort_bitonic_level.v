// One compare-exchange level of the bitonic sorter
`include "sfj_defs.vh"

module sfj_sort_bitonic_level #(
    parameter integer BLOCK       = 2,
    parameter integer DISTANCE    = 1,
    parameter integer IN_COUNT    = 16,
    parameter integer OUT_COUNT   = 16,
    parameter integer KEEP_SLOT   = 1,
    parameter integer CLEAR_EMPTY = 0,
    parameter integer REC_W       = `SFJ_JET_W,
    parameter integer ET_LSB      = `SFJ_JET_W - `SFJ_JET_ET_W,
    parameter integer ET_W        = `SFJ_JET_ET_W
) (
    input  wire                                                   clk,
    input  wire [           IN_COUNT*(REC_W+`SFJ_SLOT_IDX_W)-1:0] s_entry,
    output wire [OUT_COUNT*(REC_W+KEEP_SLOT*`SFJ_SLOT_IDX_W)-1:0] m_entry
);

  localparam integer JET_W = REC_W;
  localparam integer SLOT_W = `SFJ_SLOT_IDX_W;
  localparam integer ENTRY_W = JET_W + SLOT_W;
  localparam integer OUT_W = JET_W + KEEP_SLOT * SLOT_W;
  localparam integer KEY_W = 1 + ET_W + SLOT_W;

  reg [OUT_COUNT*OUT_W-1:0] entry_reg;

  genvar index;
  generate
    for (index = 0; index < IN_COUNT; index = index + 1) begin : g_pair
      localparam integer PARTNER = index ^ DISTANCE;
      localparam [0:0] DESCENDING = (index & BLOCK) == 0;
      if ((index < PARTNER) && (index < OUT_COUNT)) begin : g_exchange
        wire [JET_W-1:0] first_jet = s_entry[index*ENTRY_W+SLOT_W+:JET_W];
        wire [JET_W-1:0] second_jet = s_entry[PARTNER*ENTRY_W+SLOT_W+:JET_W];
        wire [SLOT_W-1:0] first_slot = s_entry[index*ENTRY_W+:SLOT_W];
        wire [SLOT_W-1:0] second_slot = s_entry[PARTNER*ENTRY_W+:SLOT_W];
        // Records keep their valid bit in bit 0
        wire [KEY_W-1:0] first_key = {first_jet[0], first_jet[ET_LSB+:ET_W], first_slot};
        wire [KEY_W-1:0] second_key = {second_jet[0], second_jet[ET_LSB+:ET_W], second_slot};
        wire [KEY_W:0] difference = {1'b0, first_key} - {1'b0, second_key};
        wire first_wins = ~difference[KEY_W];
        wire low_takes_first = first_wins == DESCENDING;
        wire [JET_W-1:0] first_data;
        wire [JET_W-1:0] second_data;
        wire [OUT_W-1:0] first_out;
        wire [OUT_W-1:0] second_out;

        // Clear empty jets beside the comparison
        // The valid bit leads the key, so an empty jet loses to every valid
        // one whatever its other bits hold.
        if (CLEAR_EMPTY != 0) begin : g_clear
          assign first_data  = first_jet & {JET_W{first_jet[0]}};
          assign second_data = second_jet & {JET_W{second_jet[0]}};
        end else begin : g_keep
          assign first_data  = first_jet;
          assign second_data = second_jet;
        end

        // Drop the slot index after the last level
        if (KEEP_SLOT != 0) begin : g_slot
          assign first_out  = {first_data, first_slot};
          assign second_out = {second_data, second_slot};
        end else begin : g_no_slot
          assign first_out  = first_data;
          assign second_out = second_data;
        end

        always @(posedge clk) begin
          entry_reg[index*OUT_W+:OUT_W] <= low_takes_first ? first_out : second_out;
        end

        if (PARTNER < OUT_COUNT) begin : g_high
          always @(posedge clk) begin
            entry_reg[PARTNER*OUT_W+:OUT_W] <= low_takes_first ? second_out : first_out;
          end
        end
      end
    end
  endgenerate

  assign m_entry = entry_reg;

endmodule
