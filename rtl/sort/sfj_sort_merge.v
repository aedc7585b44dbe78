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

  reg  [  (LEVELS-1)*TOK_W-1:0] tok_pipe_reg;
  reg  [             TOK_W-1:0] merge_tok_reg;
  reg  [             TOK_W-1:0] out_tok_reg;
  (* keep *)reg  [            COPIES-1:0] restart_reg;
  (* keep *)reg  [            COPIES-1:0] merge_reg;

  wire [  SIZES*LIST*JET_W-1:0] sorted_jet;
  wire [SIZES*LIST*CHOICES-1:0] select;

  wire [             TOK_W-1:0] tok_pipe_tail = tok_pipe_reg[(LEVELS-2)*TOK_W+:TOK_W];

  // Carry the token beside the sorter levels
  // Group 0 is decoded a clock early, because it clears the whole matrix.
  // The restart and merge decodes are kept once per size and place, because
  // a single register cannot drive the whole matrix within the clock.
  always @(posedge clk) begin
    if (!rst_n) begin
      tok_pipe_reg  <= {(LEVELS - 1) * TOK_W{1'b0}};
      merge_tok_reg <= {TOK_W{1'b0}};
      out_tok_reg   <= {TOK_W{1'b0}};
      restart_reg   <= {COPIES{1'b0}};
      merge_reg     <= {COPIES{1'b0}};
    end else begin
      tok_pipe_reg  <= {tok_pipe_reg[0+:(LEVELS-2)*TOK_W], s_tok};
      merge_tok_reg <= tok_pipe_tail;
      out_tok_reg   <= merge_tok_reg;
      restart_reg   <= {COPIES{tok_pipe_tail[`SFJ_TOK_GROUP] == 4'd0}};
      merge_reg     <= {COPIES{tok_pipe_tail[`SFJ_TOK_GVALID]}};
    end
  end

  // Compare two keys with a parallel prefix borrow
  // The synthesis maps a plain comparison to a ripple chain, which is too
  // slow for the loop through the list.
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

  genvar size, listed, incoming, place;
  generate
    for (size = 0; size < SIZES; size = size + 1) begin : g_size
      wire [LIST*JET_W-1:0] bitonic_out;
      wire [LIST*JET_W-1:0] held;
      wire [LIST*KEY_W-1:0] listed_key;
      wire [LIST*KEY_W-1:0] incoming_key;
      wire [LIST*JET_W-1:0] list_next;
      wire [ LIST*LIST-1:0] keep;
      reg  [LIST*JET_W-1:0] list_reg;

      sfj_sort_bitonic u_bitonic (
          .clk  (clk),
          .s_jet(s_jet[size*SLOTS*JET_W+:SLOTS*JET_W]),
          .m_jet(bitonic_out)
      );

      // Extract the merge keys
      for (listed = 0; listed < LIST; listed = listed + 1) begin : g_key
        wire [JET_W-1:0] listed_jet = list_reg[listed*JET_W+:JET_W];
        wire [JET_W-1:0] incoming_jet = bitonic_out[listed*JET_W+:JET_W];
        assign held[listed*JET_W+:JET_W] = listed_jet;
        assign sorted_jet[(size*LIST+listed)*JET_W+:JET_W] = incoming_jet;
        assign listed_key[listed*KEY_W+:KEY_W] = {
          listed_jet[`SFJ_JET_VALID], listed_jet[`SFJ_JET_ETF]
        };
        assign incoming_key[listed*KEY_W+:KEY_W] = {
          incoming_jet[`SFJ_JET_VALID], incoming_jet[`SFJ_JET_ETF]
        };
      end

      // Compare every listed jet with every sorted incoming one
      // keep is set where the listed jet stays ahead, which includes a tie
      // in ET because the listed jet comes from a lower row. Group 0 clears
      // keep, so every incoming jet lands on its own place and the old list
      // is dropped.
      for (listed = 0; listed < LIST; listed = listed + 1) begin : g_row
        for (incoming = 0; incoming < LIST; incoming = incoming + 1) begin : g_col
          assign keep[listed*LIST+incoming] = ~is_below(
              listed_key[listed*KEY_W+:KEY_W], incoming_key[incoming*KEY_W+:KEY_W]
          ) & ~restart_reg[size*LIST+listed];
        end
      end

      // Select the jet that lands on each place of the list
      // Listed jet i lands on place p when exactly p-i incoming jets beat it, and
      // incoming jet m lands on place p when exactly p-m listed jets stay ahead.
      for (place = 0; place < LIST; place = place + 1) begin : g_place
        localparam integer BASE = (size * LIST + place) * CHOICES;
        wire [CHOICES-1:0] choice = select[BASE+:CHOICES];
        reg [JET_W-1:0] winner;
        integer index;

        for (listed = 0; listed < LIST; listed = listed + 1) begin : g_old
          if (listed > place) begin : g_none
            assign select[BASE+listed] = 1'b0;
          end else if (listed == place) begin : g_first
            assign select[BASE+listed] = keep[listed*LIST];
          end else begin : g_later
            assign select[BASE+listed] = keep[listed*LIST+place-listed] & ~keep[listed*LIST+place-listed-1];
          end
        end

        for (incoming = 0; incoming < LIST; incoming = incoming + 1) begin : g_new
          if (incoming > place) begin : g_none
            assign select[BASE+LIST+incoming] = 1'b0;
          end else if (incoming == place) begin : g_first
            assign select[BASE+LIST+incoming] = ~keep[incoming];
          end else begin : g_later
            assign select[BASE+LIST+incoming] = ~keep[(place-incoming)*LIST+incoming] & keep[(place-incoming-1)*LIST+incoming];
          end
        end

        always @* begin
          winner = {JET_W{1'b0}};
          for (index = 0; index < LIST; index = index + 1) begin
            winner = winner | (held[index*JET_W+:JET_W] & {JET_W{choice[index]}}) |
                (sorted_jet[(size*LIST+index)*JET_W+:JET_W] & {JET_W{choice[LIST+index]}});
          end
        end

        assign list_next[place*JET_W+:JET_W] = merge_reg[size*LIST+place] ?
            winner : list_reg[place*JET_W+:JET_W];
      end

      // Hold the list through slots without a group
      always @(posedge clk) begin
        list_reg <= list_next;
      end

      assign m_list[size*LIST*JET_W+:LIST*JET_W] = list_reg;
    end
  endgenerate

  assign m_tok = out_tok_reg;

endmodule
