// Group sort and running top-12 merge
`include "sfj_defs.vh"

module sfj_sort_merge (
    input  wire                                        clk,
    input  wire                                        rst_n,
    input  wire [                      `SFJ_TOK_W-1:0] s_tok,
    input  wire [`SFJ_SIZES*`SFJ_SLOTS*`SFJ_JET_W-1:0] s_jet,
    output wire [                      `SFJ_TOK_W-1:0] m_tok,
    output wire [ `SFJ_SIZES*`SFJ_LIST*`SFJ_JET_W-1:0] m_list
);

  localparam integer TOK_W = `SFJ_TOK_W;
  localparam integer SIZES = `SFJ_SIZES;
  localparam integer SLOTS = `SFJ_SLOTS;
  localparam integer LIST = `SFJ_LIST;
  localparam integer JET_W = `SFJ_JET_W;
  localparam integer ET_W = `SFJ_JET_ET_W;
  localparam integer KEY_W = 1 + ET_W;
  localparam integer LEVELS = `SFJ_LAT_BITONIC;
  localparam integer CHOICES = 2 * LIST;
  localparam integer COPIES = SIZES * LIST;

  reg  [      LEVELS*TOK_W-1:0] tok_pipe_reg;
  reg  [             TOK_W-1:0] merge_tok_reg;
  reg  [             TOK_W-1:0] out_tok_reg;
  (* keep *)reg  [            COPIES-1:0] restart_reg;
  (* keep *)reg  [            COPIES-1:0] merge_reg;

  wire [  SIZES*LIST*JET_W-1:0] sorted_jet;
  wire [SIZES*LIST*CHOICES-1:0] select;

  wire [             TOK_W-1:0] restart_tok = tok_pipe_reg[(LEVELS-2)*TOK_W+:TOK_W];
  wire [             TOK_W-1:0] compare_tok = tok_pipe_reg[(LEVELS-1)*TOK_W+:TOK_W];

  // Carry the token beside the sorter levels
  // A group is compared with the list in the clock after the sorter and
  // merged in the next one. Its restart is decoded one clock before the
  // comparison and its merge one clock before the merge. Both decodes are
  // kept once per size and place, because a single register cannot drive
  // the whole matrix within the clock.
  always @(posedge clk) begin
    if (!rst_n) begin
      tok_pipe_reg  <= {LEVELS * TOK_W{1'b0}};
      merge_tok_reg <= {TOK_W{1'b0}};
      out_tok_reg   <= {TOK_W{1'b0}};
      restart_reg   <= {COPIES{1'b0}};
      merge_reg     <= {COPIES{1'b0}};
    end else begin
      tok_pipe_reg  <= {tok_pipe_reg[0+:(LEVELS-1)*TOK_W], s_tok};
      merge_tok_reg <= compare_tok;
      out_tok_reg   <= merge_tok_reg;
      restart_reg   <= {COPIES{restart_tok[`SFJ_TOK_GROUP] == 4'd0}};
      merge_reg     <= {COPIES{compare_tok[`SFJ_TOK_GVALID]}};
    end
  end

  // Compare two keys with a parallel prefix borrow
  // The synthesis maps a plain comparison to a ripple chain, which leaves
  // too little of the clock for the selection of the comparisons behind it.
  function is_below;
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

  genvar size, listed, incoming, place, source;
  generate
    for (size = 0; size < SIZES; size = size + 1) begin : g_size
      wire [   LIST*JET_W-1:0] bitonic_out;
      wire [CHOICES*JET_W-1:0] entry;
      wire [CHOICES*KEY_W-1:0] entry_key;
      wire [   LIST*JET_W-1:0] next_jet;
      wire [   LIST*KEY_W-1:0] next_key;
      wire [ CHOICES*LIST-1:0] ahead;
      wire [ LIST*CHOICES-1:0] choice;
      wire [   LIST*JET_W-1:0] list_next;
      wire [    LIST*LIST-1:0] keep_next;
      reg  [   LIST*JET_W-1:0] group_reg;
      reg  [    LIST*LIST-1:0] keep_reg;
      reg  [   LIST*JET_W-1:0] list_reg;

      sfj_sort_bitonic u_bitonic (
          .clk  (clk),
          .s_jet(s_jet[size*SLOTS*JET_W+:SLOTS*JET_W]),
          .m_jet(bitonic_out)
      );

      // Line up the held list ahead of the group in merge and take the keys
      for (source = 0; source < CHOICES; source = source + 1) begin : g_entry
        wire [JET_W-1:0] jet;
        if (source < LIST) begin : g_listed
          assign jet = list_reg[source*JET_W+:JET_W];
        end else begin : g_incoming
          assign jet = sorted_jet[(size*LIST+source-LIST)*JET_W+:JET_W];
        end
        assign entry[source*JET_W+:JET_W] = jet;
        assign entry_key[source*KEY_W+:KEY_W] = {jet[`SFJ_JET_VALID], jet[`SFJ_JET_ETF]};
      end

      assign sorted_jet[size*LIST*JET_W+:LIST*JET_W] = group_reg;

      // Hold the next group for its merge and take its keys
      for (incoming = 0; incoming < LIST; incoming = incoming + 1) begin : g_next
        wire [JET_W-1:0] jet = bitonic_out[incoming*JET_W+:JET_W];
        assign next_jet[incoming*JET_W+:JET_W] = jet;
        assign next_key[incoming*KEY_W+:KEY_W] = {jet[`SFJ_JET_VALID], jet[`SFJ_JET_ETF]};
      end

      always @(posedge clk) begin
        group_reg <= next_jet;
      end

      // Compare the next group with every entry that can reach the list
      // ahead is set where the entry stays ahead of the next group's jet,
      // which includes a tie in ET because the entry comes from a lower row.
      for (source = 0; source < CHOICES; source = source + 1) begin : g_row
        for (incoming = 0; incoming < LIST; incoming = incoming + 1) begin : g_col
          assign ahead[source*LIST+incoming] = ~is_below(
              entry_key[source*KEY_W+:KEY_W], next_key[incoming*KEY_W+:KEY_W]
          );
        end
      end

      // Select the jet that lands on each place of the list
      // keep_reg tells whether listed jet i stays ahead of incoming jet m.
      // Listed jet i lands on place p when exactly p-i incoming jets beat it,
      // and incoming jet m lands on place p when exactly p-m listed jets stay
      // ahead. A slot without a group keeps every jet on its place.
      for (place = 0; place < LIST; place = place + 1) begin : g_place
        localparam integer BASE = (size * LIST + place) * CHOICES;

        for (listed = 0; listed < LIST; listed = listed + 1) begin : g_old
          if (listed > place) begin : g_none
            assign select[BASE+listed] = 1'b0;
          end else if (listed == place) begin : g_first
            assign select[BASE+listed] = keep_reg[listed*LIST];
          end else begin : g_later
            assign select[BASE+listed] = keep_reg[listed*LIST+place-listed] &
                ~keep_reg[listed*LIST+place-listed-1];
          end
        end

        for (incoming = 0; incoming < LIST; incoming = incoming + 1) begin : g_new
          if (incoming > place) begin : g_none
            assign select[BASE+LIST+incoming] = 1'b0;
          end else if (incoming == place) begin : g_first
            assign select[BASE+LIST+incoming] = ~keep_reg[incoming];
          end else begin : g_later
            assign select[BASE+LIST+incoming] = ~keep_reg[(place-incoming)*LIST+incoming] &
                keep_reg[(place-incoming-1)*LIST+incoming];
          end
        end

        for (source = 0; source < CHOICES; source = source + 1) begin : g_choice
          localparam [0:0] STAY = source == place;
          assign choice[place*CHOICES+source] = merge_reg[size*LIST+place] ?
              select[BASE+source] : STAY;
        end

        // Merge the chosen jet and its comparisons with the next group
        // keep_next follows the list after this merge, so the comparison
        // matrix stays out of the loop through the list. Group 0 clears it,
        // so every jet of that group lands on its own place and the old list
        // is dropped.
        wire [CHOICES-1:0] chosen = choice[place*CHOICES+:CHOICES];
        reg  [  JET_W-1:0] winner;
        reg  [   LIST-1:0] winner_ahead;
        integer index;

        always @* begin
          winner = {JET_W{1'b0}};
          winner_ahead = {LIST{1'b0}};
          for (index = 0; index < CHOICES; index = index + 1) begin
            winner = winner | (entry[index*JET_W+:JET_W] & {JET_W{chosen[index]}});
            winner_ahead = winner_ahead | (ahead[index*LIST+:LIST] & {LIST{chosen[index]}});
          end
        end

        assign list_next[place*JET_W+:JET_W] = winner;
        assign keep_next[place*LIST+:LIST]   = winner_ahead & {LIST{~restart_reg[size*LIST+place]}};
      end

      always @(posedge clk) begin
        list_reg <= list_next;
        keep_reg <= keep_next;
      end

      assign m_list[size*LIST*JET_W+:LIST*JET_W] = list_reg;
    end
  endgenerate

  assign m_tok = out_tok_reg;

endmodule
