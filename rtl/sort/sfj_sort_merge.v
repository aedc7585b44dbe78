// Group sort and running top-12 merge
`include "sfj_defs.vh"

module sfj_sort_merge #(
    parameter integer LISTS  = `SFJ_SIZES,
    parameter integer REC_W  = `SFJ_JET_W,
    parameter integer ET_LSB = `SFJ_JET_W - `SFJ_JET_ET_W,
    parameter integer ET_W   = `SFJ_JET_ET_W
) (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire [            `SFJ_TOK_W-1:0] s_tok,
    input  wire [LISTS*`SFJ_SLOTS*REC_W-1:0] s_jet,
    output wire [            `SFJ_TOK_W-1:0] m_tok,
    output wire [ LISTS*`SFJ_LIST*REC_W-1:0] m_list
);

  localparam integer TOK_W = `SFJ_TOK_W;
  localparam integer SIZES = LISTS;
  localparam integer SLOTS = `SFJ_SLOTS;
  localparam integer LIST = `SFJ_LIST;
  localparam integer JET_W = REC_W;
  localparam integer KEY_W = 1 + ET_W;
  localparam integer LEVELS = `SFJ_LAT_BITONIC;
  localparam integer CHOICES = 3 * LIST;
  localparam integer COPIES = SIZES * LIST;

  // Sources of a merge: the held list, the even group and the odd group
  localparam integer FROM_LIST = 0;
  localparam integer FROM_EVEN = 1;
  localparam integer FROM_ODD = 2;

  reg [LEVELS*TOK_W-1:0] tok_pipe_reg;
  reg [TOK_W-1:0] merge_tok_reg;
  reg [TOK_W-1:0] out_tok_reg;
  (* keep *) reg [COPIES-1:0] restart_reg;
  (* keep *) reg [COPIES-1:0] merge_reg;

  wire [SIZES*LIST*JET_W-1:0] sorted_jet;
  wire [SIZES*LIST*CHOICES-1:0] select;

  wire [TOK_W-1:0] compare_tok = tok_pipe_reg[(LEVELS-1)*TOK_W+:TOK_W];
  wire [3:0] compare_group = compare_tok[`SFJ_TOK_GROUP];
  wire compare_first = compare_tok[`SFJ_TOK_GVALID] & (compare_group == 4'd0);
  wire compare_odd = compare_tok[`SFJ_TOK_GVALID] & compare_group[0];

  // Carry the token beside the sorter levels
  // Groups are merged in pairs (2k, 2k+1). Group 2k leaves the sorter and
  // is held for a clock. In the clock that group 2k+1 leaves the sorter,
  // the list is compared with both groups and the two groups with each
  // other (the compare clock), and in the next clock the results place
  // every entry and the list takes the best LIST (the merge clock). The
  // list thus changes once every two clocks, with the list after group
  // 2k+1 in the clock after its merge clock, and holds the list after group
  // 2k-1 while group 2k passes. Group 0 clears the list in the compare clock
  // of its pair, so the list reads empty while group 0 passes.
  //
  // restart_reg marks the compare clock of the pair of group 0 and
  // merge_reg the merge clock of every pair. Both are decoded a clock
  // ahead and kept once per size and place, because a single register
  // cannot drive the whole matrix within the clock. A reset clears the
  // list through restart_reg.
  always @(posedge clk) begin
    if (!rst_n) begin
      tok_pipe_reg  <= {LEVELS * TOK_W{1'b0}};
      merge_tok_reg <= {TOK_W{1'b0}};
      out_tok_reg   <= {TOK_W{1'b0}};
      restart_reg   <= {COPIES{1'b1}};
      merge_reg     <= {COPIES{1'b0}};
    end else begin
      tok_pipe_reg  <= {tok_pipe_reg[0+:(LEVELS-1)*TOK_W], s_tok};
      merge_tok_reg <= compare_tok;
      out_tok_reg   <= merge_tok_reg;
      restart_reg   <= {COPIES{compare_first}};
      merge_reg     <= {COPIES{compare_odd}};
    end
  end

  // Compare two keys with a parallel prefix borrow
  // The synthesis maps a plain comparison to a ripple chain.
  function automatic is_below;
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
      is_below = borrow_generate[KEY_W-1];
    end
  endfunction

  // Take the sort key of a jet, whose valid bit is bit 0
  function automatic [KEY_W-1:0] key_of;
    input [JET_W-1:0] jet;
    begin
      key_of = {jet[0], jet[ET_LSB+:ET_W]};
    end
  endfunction

  // Tell whether a count held as a run of ones from bit 0 equals a value
  function automatic count_is;
    input [LIST-1:0] run;
    input integer value;
    begin
      if (value == 0) count_is = ~run[0];
      else count_is = run[value-1] & ~run[value];
    end
  endfunction

  genvar size, listed, incoming, place, source, part;
  generate
    for (size = 0; size < SIZES; size = size + 1) begin : g_size
      wire [   LIST*JET_W-1:0] bitonic_out;
      wire [   LIST*KEY_W-1:0] list_key;
      wire [   LIST*KEY_W-1:0] even_key;
      wire [   LIST*KEY_W-1:0] odd_key;
      wire [CHOICES*JET_W-1:0] entry;
      wire [    LIST*LIST-1:0] list_even_next;
      wire [    LIST*LIST-1:0] list_odd_next;
      wire [    LIST*LIST-1:0] even_odd_next;
      wire [   LIST*JET_W-1:0] list_next;
      reg  [   LIST*JET_W-1:0] even_reg;
      reg  [   LIST*JET_W-1:0] even_hold_reg;
      reg  [   LIST*JET_W-1:0] list_reg;

      sfj_sort_bitonic #(
          .REC_W (REC_W),
          .ET_LSB(ET_LSB),
          .ET_W  (ET_W)
      ) u_bitonic (
          .clk  (clk),
          .s_jet(s_jet[size*SLOTS*JET_W+:SLOTS*JET_W]),
          .m_jet(bitonic_out)
      );

      // Hold each group a clock, and the even group of a pair a clock more
      // In the compare clock even_reg holds group 2k and the sorter group
      // 2k+1. In the merge clock even_hold_reg holds group 2k and even_reg
      // group 2k+1.
      always @(posedge clk) begin
        even_reg      <= bitonic_out;
        even_hold_reg <= even_reg;
      end

      assign sorted_jet[size*LIST*JET_W+:LIST*JET_W] = even_reg;

      // Take the keys of the compare clock
      for (listed = 0; listed < LIST; listed = listed + 1) begin : g_key
        assign list_key[listed*KEY_W+:KEY_W] = key_of(list_reg[listed*JET_W+:JET_W]);
        assign even_key[listed*KEY_W+:KEY_W] = key_of(even_reg[listed*JET_W+:JET_W]);
        assign odd_key[listed*KEY_W+:KEY_W]  = key_of(bitonic_out[listed*JET_W+:JET_W]);
      end

      // Compare the list with both groups and the groups with each other
      // An entry stays ahead of a later group's jet on equal keys, because
      // it comes from a lower row. At group 0 the list is dropped: every
      // listed jet falls behind every jet of the pair.
      for (listed = 0; listed < LIST; listed = listed + 1) begin : g_row
        for (incoming = 0; incoming < LIST; incoming = incoming + 1) begin : g_col
          assign list_even_next[listed*LIST+incoming] = ~restart_reg[size*LIST+listed] & ~is_below(
              list_key[listed*KEY_W+:KEY_W], even_key[incoming*KEY_W+:KEY_W]
          );
          assign list_odd_next[listed*LIST+incoming] = ~restart_reg[size*LIST+listed] & ~is_below(
              list_key[listed*KEY_W+:KEY_W], odd_key[incoming*KEY_W+:KEY_W]
          );
          assign even_odd_next[listed*LIST+incoming] = ~is_below(
              even_key[listed*KEY_W+:KEY_W], odd_key[incoming*KEY_W+:KEY_W]
          );
        end
      end

      // Line up the entries of the merge clock
      for (source = 0; source < CHOICES; source = source + 1) begin : g_entry
        localparam integer FROM = source / LIST;
        localparam integer INDEX = source % LIST;
        if (FROM == FROM_LIST) begin : g_listed
          assign entry[source*JET_W+:JET_W] = list_reg[INDEX*JET_W+:JET_W];
        end else if (FROM == FROM_EVEN) begin : g_even
          assign entry[source*JET_W+:JET_W] = even_hold_reg[INDEX*JET_W+:JET_W];
        end else if (FROM == FROM_ODD) begin : g_odd
          assign entry[source*JET_W+:JET_W] = sorted_jet[(size*LIST+INDEX)*JET_W+:JET_W];
        end
      end

      // Count the jets of the other lists that stay ahead of every entry
      // Each of the three lists is sorted, so the jets of another list that
      // stay ahead of an entry form a run from that list's first place, and
      // the comparisons with that list read as a count in a run of ones
      // (behind_first and behind_second). An entry lands on its index in
      // its own list plus the two counts. The counts are decoded one-hot in
      // the compare clock, up to the largest that still lands on the list,
      // and registered for the merge clock.
      for (source = 0; source < CHOICES; source = source + 1) begin : g_source
        localparam integer FROM = source / LIST;
        localparam integer INDEX = source % LIST;
        localparam integer REACH = LIST - 1 - INDEX;
        wire [LIST-1:0] behind_first;
        wire [LIST-1:0] behind_second;
        wire [ REACH:0] first_count;
        wire [ REACH:0] second_count;
        reg  [ REACH:0] first_count_reg;
        reg  [ REACH:0] second_count_reg;

        for (part = 0; part < LIST; part = part + 1) begin : g_run
          if (FROM == FROM_LIST) begin : g_listed
            // Even and odd jets that beat listed jet INDEX
            assign behind_first[part]  = ~list_even_next[INDEX*LIST+part];
            assign behind_second[part] = ~list_odd_next[INDEX*LIST+part];
          end else if (FROM == FROM_EVEN) begin : g_even
            // Listed jets that stay ahead, odd jets that beat
            assign behind_first[part]  = list_even_next[part*LIST+INDEX];
            assign behind_second[part] = ~even_odd_next[INDEX*LIST+part];
          end else if (FROM == FROM_ODD) begin : g_odd
            // Listed and even jets that stay ahead
            assign behind_first[part]  = list_odd_next[part*LIST+INDEX];
            assign behind_second[part] = even_odd_next[part*LIST+INDEX];
          end
        end

        for (part = 0; part <= REACH; part = part + 1) begin : g_count
          assign first_count[part]  = count_is(behind_first, part);
          assign second_count[part] = count_is(behind_second, part);
        end

        always @(posedge clk) begin
          first_count_reg  <= first_count;
          second_count_reg <= second_count;
        end

        // Place the entry
        // Entry i lands on place p when its two counts add up to p-i. Places
        // are unique, so each place selects at most one entry.
        for (place = 0; place < LIST; place = place + 1) begin : g_place
          localparam integer BASE = (size * LIST + place) * CHOICES;
          if (place < INDEX) begin : g_none
            assign select[BASE+source] = 1'b0;
          end else begin : g_land
            localparam integer AHEAD = place - INDEX;
            wire [AHEAD:0] split;
            for (part = 0; part <= AHEAD; part = part + 1) begin : g_split
              assign split[part] = first_count_reg[part] & second_count_reg[AHEAD-part];
            end
            assign select[BASE+source] = |split;
          end
        end
      end

      // Write the list
      // In a merge clock each place takes the entry that lands on it, in
      // the compare clock of group 0 (and in reset) it clears, and in every
      // other clock it keeps its jet. The merge clock is applied after the
      // selection, so that its register drives one multiplexer per bit.
      for (place = 0; place < LIST; place = place + 1) begin : g_write
        localparam integer BASE = (size * LIST + place) * CHOICES;
        wire [CHOICES-1:0] chosen = select[BASE+:CHOICES];
        wire [JET_W-1:0] kept = list_reg[place*JET_W+:JET_W] &
            {JET_W{~restart_reg[size*LIST+place]}};
        reg [JET_W-1:0] winner;
        integer index;

        always @* begin
          winner = {JET_W{1'b0}};
          for (index = 0; index < CHOICES; index = index + 1) begin
            winner = winner | (entry[index*JET_W+:JET_W] & {JET_W{chosen[index]}});
          end
        end

        assign list_next[place*JET_W+:JET_W] = merge_reg[size*LIST+place] ? winner : kept;
      end

      always @(posedge clk) begin
        list_reg <= list_next;
      end

      assign m_list[size*LIST*JET_W+:LIST*JET_W] = list_reg;
    end
  endgenerate

  assign m_tok = out_tok_reg;

endmodule
