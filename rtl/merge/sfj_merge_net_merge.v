// Merge of two lists in the merger network
module sfj_merge_net_merge #(
    parameter integer LIST = 12,
    parameter integer KEY_W = 27,
    parameter integer DATA_W = 2,
    parameter integer CLEAR_EMPTY = 0
) (
    input  wire                           clk,
    input  wire [LIST*(KEY_W+DATA_W)-1:0] s_first,
    input  wire [LIST*(KEY_W+DATA_W)-1:0] s_second,
    output wire [LIST*(KEY_W+DATA_W)-1:0] m_entry
);

  // Round the list up to a power of two
  function integer pad_of;
    input integer list;
    integer size;
    begin
      size = 1;
      while (size < list) size = size * 2;
      pad_of = size;
    end
  endfunction

  function integer steps_of;
    input integer pad;
    integer size;
    begin
      steps_of = 0;
      for (size = 1; size < pad; size = size * 2) steps_of = steps_of + 1;
    end
  endfunction

  // Count the positions that a level must pass on
  // Only the first LIST positions leave the merge, so a level keeps the
  // positions that the later levels read and drops the rest.
  function integer kept_after;
    input integer list;
    input integer distance;
    integer later;
    integer position;
    integer count;
    integer needed;
    begin
      count = list;
      for (later = 1; later < distance; later = later * 2) begin
        needed = count;
        for (position = 0; position < count; position = position + 1) begin
          if ((position ^ later) >= needed) needed = (position ^ later) + 1;
        end
        count = needed;
      end
      kept_after = count;
    end
  endfunction

  localparam integer ENTRY_W = KEY_W + DATA_W;
  localparam integer PAD = pad_of(LIST);
  localparam integer STEPS = steps_of(PAD);
  localparam integer FIRST_COUNT = kept_after(LIST, PAD);

  reg [FIRST_COUNT*ENTRY_W-1:0] first_reg;

  // Clear an empty entry when asked
  // The key leads with the valid bit, and an entry with that bit low enters
  // as all zero whatever its other bits hold.
  function [ENTRY_W-1:0] clean;
    input [ENTRY_W-1:0] entry;
    begin
      if ((CLEAR_EMPTY != 0) && !entry[KEY_W-1]) clean = {ENTRY_W{1'b0}};
      else clean = entry;
    end
  endfunction

  // Pick c[k] from a[k] and b[PAD-1-k]
  // Where one of the two is padding the other is taken without a compare.
  // Padding is an empty entry, so an entry of a always stays, and an entry
  // of b only loses to it when it is empty and cleared as well.
  //
  // The compare reads the keys before clearing, so that the clearing is not
  // in series with it. A cleared b loses to every a, so the valid bit of b
  // gates the compare, and a cleared a loses to every valid b, which the
  // valid bit at the top of the key decides by itself.
  genvar place;
  generate
    for (place = 0; place < FIRST_COUNT; place = place + 1) begin : g_first
      localparam integer OPPOSITE = PAD - 1 - place;
      if ((place < LIST) && (OPPOSITE < LIST)) begin : g_compare
        wire [ENTRY_W-1:0] first = s_first[place*ENTRY_W+:ENTRY_W];
        wire [ENTRY_W-1:0] second = s_second[OPPOSITE*ENTRY_W+:ENTRY_W];
        wire               below;
        wire               second_kept = (CLEAR_EMPTY == 0) | second[KEY_W-1];

        sfj_merge_net_below #(
            .KEY_W(KEY_W)
        ) u_below (
            .s_first (first[KEY_W-1:0]),
            .s_second(second[KEY_W-1:0]),
            .m_below (below)
        );

        always @(posedge clk) begin
          first_reg[place*ENTRY_W+:ENTRY_W] <= (below & second_kept) ? second : clean(first);
        end
      end else if (place < LIST) begin : g_take_first
        always @(posedge clk) begin
          first_reg[place*ENTRY_W+:ENTRY_W] <= clean(s_first[place*ENTRY_W+:ENTRY_W]);
        end
      end else begin : g_take_second
        always @(posedge clk) begin
          first_reg[place*ENTRY_W+:ENTRY_W] <= clean(s_second[OPPOSITE*ENTRY_W+:ENTRY_W]);
        end
      end
    end
  endgenerate

  // Clean the bitonic sequence at halving distances
  genvar step;
  generate
    for (step = 0; step < STEPS; step = step + 1) begin : g_step
      localparam integer DISTANCE = PAD >> (step + 1);
      localparam integer IN_COUNT = kept_after(LIST, 2 * DISTANCE);
      localparam integer OUT_COUNT = kept_after(LIST, DISTANCE);
      wire [ IN_COUNT*ENTRY_W-1:0] level_in;
      wire [OUT_COUNT*ENTRY_W-1:0] level_out;

      if (step == 0) begin : g_from_first
        assign level_in = first_reg;
      end else begin : g_from_step
        assign level_in = g_step[step-1].level_out;
      end

      sfj_merge_net_level #(
          .DISTANCE (DISTANCE),
          .KEY_W    (KEY_W),
          .DATA_W   (DATA_W),
          .IN_COUNT (IN_COUNT),
          .OUT_COUNT(OUT_COUNT)
      ) u_level (
          .clk    (clk),
          .s_entry(level_in),
          .m_entry(level_out)
      );
    end
  endgenerate

  assign m_entry = g_step[STEPS-1].level_out;

endmodule
