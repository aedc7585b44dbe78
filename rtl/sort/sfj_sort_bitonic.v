// Bitonic sorter of one group's jets
`include "sfj_defs.vh"

module sfj_sort_bitonic #(
    parameter integer REC_W  = `SFJ_JET_W,
    parameter integer ET_LSB = `SFJ_JET_W - `SFJ_JET_ET_W,
    parameter integer ET_W   = `SFJ_JET_ET_W
) (
    input  wire                        clk,
    input  wire [`SFJ_SLOTS*REC_W-1:0] s_jet,
    output wire [ `SFJ_LIST*REC_W-1:0] m_jet
);

  localparam integer JET_W = REC_W;
  localparam integer SLOT_W = `SFJ_SLOT_IDX_W;
  localparam integer ENTRY_W = JET_W + SLOT_W;
  localparam integer SLOTS = `SFJ_SLOTS;
  localparam integer LIST = `SFJ_LIST;
  localparam integer KEY_W = 1 + ET_W + SLOT_W;
  localparam integer RUN = 4;

  wire [SLOTS*ENTRY_W-1:0] entry;
  wire [SLOTS*ENTRY_W-1:0] level_1;
  wire [SLOTS*ENTRY_W-1:0] level_3;
  wire [SLOTS*ENTRY_W-1:0] level_4;
  wire [SLOTS*ENTRY_W-1:0] level_5;
  wire [SLOTS*ENTRY_W-1:0] level_6;
  wire [SLOTS*ENTRY_W-1:0] level_7;
  wire [ LIST*ENTRY_W-1:0] level_8;
  wire [ LIST*ENTRY_W-1:0] level_9;

  // Compare two keys with one subtraction
  // The slot index makes every key unique, so the first key wins exactly
  // when the subtraction leaves no borrow. The borrow is formed by a
  // parallel prefix, because synthesis maps a plain subtraction to a ripple
  // chain that leaves too little of the clock after the calibration output.
  function automatic first_wins;
    input [KEY_W-1:0] first;
    input [KEY_W-1:0] second;
    integer distance;
    integer bit_index;
    reg [KEY_W-1:0] borrow_generate;
    reg [KEY_W-1:0] borrow_propagate;
    begin
      borrow_generate  = ~first & second;
      borrow_propagate = ~(first ^ second);
      for (distance = 1; distance < KEY_W; distance = distance * 2) begin
        for (bit_index = KEY_W - 1; bit_index >= distance; bit_index = bit_index - 1) begin
          borrow_generate[bit_index] = borrow_generate[bit_index] |
              (borrow_propagate[bit_index] & borrow_generate[bit_index-distance]);
          borrow_propagate[bit_index] = borrow_propagate[bit_index] &
              borrow_propagate[bit_index-distance];
        end
      end
      first_wins = ~borrow_generate[KEY_W-1];
    end
  endfunction

  genvar run, member, other;

  // Sort runs of 2
  sfj_sort_bitonic_level #(
      .BLOCK      (2),
      .DISTANCE   (1),
      .CLEAR_EMPTY(1),
      .REC_W      (REC_W),
      .ET_LSB     (ET_LSB),
      .ET_W       (ET_W)
  ) u_level_1 (
      .clk    (clk),
      .s_entry(entry),
      .m_entry(level_1)
  );

  // Finish the runs of 4 a clock later
  // Levels 2 and 3 share a clock. Every entry of a run is compared with the
  // other three beside level 1, with empty jets cleared as in the later
  // levels, and its place in the run is the number of entries that beat it.
  // The next clock only moves the entries of level 1, so its selects come
  // almost straight from registers.
  reg [SLOTS*RUN-1:0] lands_reg;
  reg [SLOTS*ENTRY_W-1:0] level_3_reg;

  generate
    for (run = 0; run < SLOTS / RUN; run = run + 1) begin : g_run
      localparam integer BASE = run * RUN;
      localparam [0:0] DESCENDING = (BASE & RUN) == 0;
      wire [RUN*KEY_W-1:0] key;
      wire [  RUN*RUN-1:0] wins;
      wire [  RUN*RUN-1:0] beats;
      wire [  RUN*RUN-1:0] lands;
      wire [  RUN*RUN-1:0] lands_after;
      wire [      RUN-1:0] swapped;

      // Append the inverted slot index, so a lower slot wins a tie in ET
      // The run's keys take the ET of an empty jet as it comes, as level 1
      // does. An empty jet loses to every valid one on the valid bit, and
      // level 1 clears it, so its place among the other empty jets moves
      // only zeros and leaves the order of the valid jets as it is. Leaving
      // out the clear keeps the valid bit off the ET comparisons, which
      // start at the unit's ports.
      for (member = 0; member < RUN; member = member + 1) begin : g_entry
        localparam integer INVERTED = SLOTS - 1 - BASE - member;
        wire [JET_W-1:0] jet = s_jet[(BASE+member)*JET_W+:JET_W];
        wire valid = jet[0];
        assign entry[(BASE+member)*ENTRY_W+:ENTRY_W] = {jet, INVERTED[SLOT_W-1:0]};
        assign key[member*KEY_W+:KEY_W] = {valid, jet[ET_LSB+:ET_W], INVERTED[SLOT_W-1:0]};
      end

      // Compare every two entries once
      // beats[i*RUN+j] is set where entry i beats entry j.
      for (member = 0; member < RUN; member = member + 1) begin : g_row
        for (other = 0; other < RUN; other = other + 1) begin : g_col
          if (member < other) begin : g_compare
            assign wins[member*RUN+other] = first_wins(
                key[member*KEY_W+:KEY_W], key[other*KEY_W+:KEY_W]
            );
            assign beats[member*RUN+other] = wins[member*RUN+other];
          end else if (member > other) begin : g_mirror
            assign wins[member*RUN+other]  = 1'b0;
            assign beats[member*RUN+other] = ~wins[other*RUN+member];
          end else begin : g_self
            assign wins[member*RUN+other]  = 1'b0;
            assign beats[member*RUN+other] = 1'b0;
          end
        end
      end

      // Place each entry by the number of entries that beat it
      // lands[k*RUN+i] is set where entry i moves to place k of the run.
      for (member = 0; member < RUN; member = member + 1) begin : g_place
        reg [1:0] beaten;
        integer index;

        always @* begin
          beaten = 2'd0;
          for (index = 0; index < RUN; index = index + 1) begin
            beaten = beaten + {1'b0, beats[index*RUN+member]};
          end
        end

        for (other = 0; other < RUN; other = other + 1) begin : g_lands
          localparam integer PLACE = DESCENDING ? other : RUN - 1 - other;
          assign lands[other*RUN+member] = beaten == PLACE[1:0];
        end
      end

      always @(posedge clk) begin
        lands_reg[BASE*RUN+:RUN*RUN] <= lands;
      end

      // Follow the exchanges of level 1
      // The low bit of the inverted slot index tells whether a place of
      // level 1 took its partner's entry.
      for (member = 0; member < RUN; member = member + 1) begin : g_swapped
        localparam [0:0] OWN_BIT = (member % 2) == 0;
        assign swapped[member] = level_1[(BASE+member)*ENTRY_W] != OWN_BIT;
      end

      for (other = 0; other < RUN; other = other + 1) begin : g_after
        for (member = 0; member < RUN; member = member + 1) begin : g_member
          assign lands_after[other*RUN+member] = swapped[member] ?
              lands_reg[(BASE+other)*RUN+(member^1)] : lands_reg[(BASE+other)*RUN+member];
        end
      end

      // Move each entry of level 1 to its place
      for (member = 0; member < RUN; member = member + 1) begin : g_out
        reg [ENTRY_W-1:0] entry_next;
        integer index;

        always @* begin
          entry_next = {ENTRY_W{1'b0}};
          for (index = 0; index < RUN; index = index + 1) begin
            entry_next = entry_next | (level_1[(BASE+index)*ENTRY_W+:ENTRY_W] &
                {ENTRY_W{lands_after[member*RUN+index]}});
          end
        end

        always @(posedge clk) begin
          level_3_reg[(BASE+member)*ENTRY_W+:ENTRY_W] <= entry_next;
        end
      end
    end
  endgenerate

  assign level_3 = level_3_reg;

  // Sort runs of 8
  sfj_sort_bitonic_level #(
      .BLOCK   (8),
      .DISTANCE(4),
      .REC_W(REC_W),
      .ET_LSB(ET_LSB),
      .ET_W(ET_W)
  ) u_level_4 (
      .clk    (clk),
      .s_entry(level_3),
      .m_entry(level_4)
  );

  sfj_sort_bitonic_level #(
      .BLOCK   (8),
      .DISTANCE(2),
      .REC_W(REC_W),
      .ET_LSB(ET_LSB),
      .ET_W(ET_W)
  ) u_level_5 (
      .clk    (clk),
      .s_entry(level_4),
      .m_entry(level_5)
  );

  sfj_sort_bitonic_level #(
      .BLOCK   (8),
      .DISTANCE(1),
      .REC_W(REC_W),
      .ET_LSB(ET_LSB),
      .ET_W(ET_W)
  ) u_level_6 (
      .clk    (clk),
      .s_entry(level_5),
      .m_entry(level_6)
  );

  // Merge the two sorted halves of 8
  sfj_sort_bitonic_level #(
      .BLOCK   (16),
      .DISTANCE(8),
      .REC_W(REC_W),
      .ET_LSB(ET_LSB),
      .ET_W(ET_W)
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
      .OUT_COUNT(LIST),
      .REC_W    (REC_W),
      .ET_LSB   (ET_LSB),
      .ET_W     (ET_W)
  ) u_level_8 (
      .clk    (clk),
      .s_entry(level_7),
      .m_entry(level_8)
  );

  sfj_sort_bitonic_level #(
      .BLOCK    (16),
      .DISTANCE (2),
      .IN_COUNT (LIST),
      .OUT_COUNT(LIST),
      .REC_W    (REC_W),
      .ET_LSB   (ET_LSB),
      .ET_W     (ET_W)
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
      .KEEP_SLOT(0),
      .REC_W    (REC_W),
      .ET_LSB   (ET_LSB),
      .ET_W     (ET_W)
  ) u_level_10 (
      .clk    (clk),
      .s_entry(level_9),
      .m_entry(m_jet)
  );

endmodule
