// Candidate compactor
`include "sfj_defs.vh"

module sfj_sort_compact #(
    parameter integer LISTS     = `SFJ_SIZES,
    parameter integer POSITIONS = `SFJ_GROUP_CORE,
    parameter integer BOUND     = `SFJ_JET_BOUND,
    parameter integer REC_W     = `SFJ_CS_W,
    parameter integer ET_LSB    = `SFJ_CS_W - `SFJ_SUM_W,
    parameter integer ET_W      = `SFJ_SUM_W
) (
    input  wire                                                       clk,
    input  wire                                                       rst_n,
    input  wire [                                     `SFJ_TOK_W-1:0] s_tok,
    input  wire [                                LISTS*POSITIONS-1:0] s_cand,
    input  wire [LISTS*POSITIONS*(REC_W-3-`SFJ_COL_W-`SFJ_ROW_W)-1:0] s_sum,
    input  wire [                                LISTS*POSITIONS-1:0] s_hsat,
    input  wire [                                LISTS*POSITIONS-1:0] s_hbad,
    output wire [                                     `SFJ_TOK_W-1:0] m_tok,
    output wire [                         LISTS*`SFJ_SLOTS*REC_W-1:0] m_slot
);

  localparam integer TOK_W = `SFJ_TOK_W;
  localparam integer SIZES = LISTS;
  localparam integer CORE_FIRST = `SFJ_CORE_FIRST;
  localparam integer CORE_COLS = `SFJ_CORE_COLS;
  localparam integer CORE = POSITIONS;
  localparam integer SLOTS = `SFJ_SLOTS;
  localparam integer CS_W = REC_W;
  localparam integer COL_W = `SFJ_COL_W;
  localparam integer ROWS = POSITIONS / CORE_COLS;
  // Flags between the bad bit and the column, none in a jet record
  localparam integer FLAG_W = ET_LSB - 3 - COL_W - `SFJ_ROW_W;
  // Bits a position on s_sum: the ET over the flags
  localparam integer SUM_W = ET_W + FLAG_W;
  localparam integer LEVELS = $clog2(POSITIONS);
  localparam integer FIRST_LEVELS = LEVELS - 2;
  localparam integer QUARTER = 1 << FIRST_LEVELS;
  localparam integer COUNT_W = FIRST_LEVELS + 1;
  localparam integer RANK_W = LEVELS + 1;
  localparam integer ROW_W = `SFJ_ROW_W;
  localparam integer CAND_INFO_W = SUM_W + 2;

  // Stop elaboration on a layout that the slots cannot hold
  // The ET must be the top field of the record, a group must be whole rows
  // and a power of two for the prefix, and a group of more candidates than
  // slots would lose some. The missing modules name the cause.
  generate
    if (ET_LSB + ET_W != REC_W) begin : g_record_check
      sfj_sort_compact_needs_et_on_top u_record_mismatch ();
    end
    if ((CORE % CORE_COLS != 0) || ((CORE & (CORE - 1)) != 0)) begin : g_group_check
      sfj_sort_compact_needs_whole_rows_power_of_two u_group_mismatch ();
    end
    if (BOUND > SLOTS) begin : g_bound_check
      sfj_sort_compact_needs_bound_within_slots u_bound_mismatch ();
    end
  endgenerate

  reg [TOK_W-1:0] tok_reg;
  reg [TOK_W-1:0] hit_tok_reg;
  reg [TOK_W-1:0] out_tok_reg;
  reg [      3:0] group_reg;
  reg [      3:0] hit_group_reg;

  // Delay the token
  always @(posedge clk) begin
    if (!rst_n) begin
      tok_reg     <= {TOK_W{1'b0}};
      hit_tok_reg <= {TOK_W{1'b0}};
      out_tok_reg <= {TOK_W{1'b0}};
    end else begin
      tok_reg     <= s_tok;
      hit_tok_reg <= tok_reg;
      out_tok_reg <= hit_tok_reg;
    end
  end

  always @(posedge clk) begin
    group_reg     <= s_tok[`SFJ_TOK_GROUP];
    hit_group_reg <= group_reg;
  end

  // Test a sum of four counts against a target without a carry chain
  // Two carry-save steps leave a sum and a carry word. The carry into each
  // bit of their sum then follows from the target, so every bit checks on
  // its own that this carry agrees with the one from the bit below.
  function automatic sum_is;
    input [RANK_W-1:0] first;
    input [RANK_W-1:0] second;
    input [RANK_W-1:0] third;
    input [RANK_W-1:0] fourth;
    input [RANK_W-1:0] target;
    reg [RANK_W-1:0] partial;
    reg [RANK_W-1:0] partial_carry;
    reg [RANK_W-1:0] total;
    reg [RANK_W-1:0] total_carry;
    reg [RANK_W-1:0] carry_in;
    reg [RANK_W-1:0] carry_out;
    begin
      partial = first ^ second ^ third;
      partial_carry = {
        (first[RANK_W-2:0] & second[RANK_W-2:0]) |
          (first[RANK_W-2:0] & third[RANK_W-2:0]) |
          (second[RANK_W-2:0] & third[RANK_W-2:0]),
        1'b0
      };
      total = partial ^ partial_carry ^ fourth;
      total_carry = {
        (partial[RANK_W-2:0] & partial_carry[RANK_W-2:0]) |
          (partial[RANK_W-2:0] & fourth[RANK_W-2:0]) |
          (partial_carry[RANK_W-2:0] & fourth[RANK_W-2:0]),
        1'b0
      };
      carry_in = total ^ total_carry ^ target;
      carry_out = (total & total_carry) | (total & carry_in) | (total_carry & carry_in);
      sum_is = ~carry_in[0] & ~carry_out[RANK_W-1] &
          (carry_out[RANK_W-2:0] == carry_in[RANK_W-1:1]);
    end
  endfunction

  genvar size, level, pos, slot, field_bit, source;
  generate
    for (size = 0; size < SIZES; size = size + 1) begin : g_size
      wire [                         CORE-1:0] cand = s_cand[size*CORE+:CORE];
      reg  [                         CORE-1:0] cand_reg;
      reg  [                 CORE*COUNT_W-1:0] count_reg;
      reg  [             CORE*CAND_INFO_W-1:0] info_reg;
      reg  [             CORE*CAND_INFO_W-1:0] hit_info_reg;
      wire [                   SLOTS*CORE-1:0] hit_all;
      reg  [                   SLOTS*CS_W-1:0] slot_reg;
      wire [                   SLOTS*CS_W-1:0] slot_next;
      wire [                    CORE*CS_W-1:0] record;

      // Count candidates over the last quarter of the positions, inclusive
      // These are the first levels of a Kogge-Stone prefix over the
      // positions (four of six for 64). The last two levels are folded into
      // the rank match of the next clock, where each rank is a sum of four
      // counts, and the matches move the records into their slots in the
      // clock after.
      wire [(FIRST_LEVELS+1)*CORE*COUNT_W-1:0] span;
      for (pos = 0; pos < CORE; pos = pos + 1) begin : g_span_start
        assign span[pos*COUNT_W+:COUNT_W] = {{(COUNT_W - 1) {1'b0}}, cand[pos]};
      end
      for (level = 1; level <= FIRST_LEVELS; level = level + 1) begin : g_span_level
        for (pos = 0; pos < CORE; pos = pos + 1) begin : g_span
          localparam integer HALF = 1 << (level - 1);
          wire [COUNT_W-1:0] own = span[((level-1)*CORE+pos)*COUNT_W+:COUNT_W];
          if (pos >= HALF) begin : g_add
            assign span[(level*CORE+pos)*COUNT_W+:COUNT_W] =
                own + span[((level-1)*CORE+pos-HALF)*COUNT_W+:COUNT_W];
          end else begin : g_first
            assign span[(level*CORE+pos)*COUNT_W+:COUNT_W] = own;
          end
        end
      end

      // Register the ranks, candidates and records
      always @(posedge clk) begin
        count_reg <= span[FIRST_LEVELS*CORE*COUNT_W+:CORE*COUNT_W];
      end

      // Take candidates only with a group, so that none left over from
      // before a reset reaches the slots while the tokens restart
      always @(posedge clk) begin
        if (!rst_n) begin
          cand_reg <= {CORE{1'b0}};
        end else begin
          cand_reg <= cand & {CORE{s_tok[`SFJ_TOK_GVALID]}};
        end
      end

      for (pos = 0; pos < CORE; pos = pos + 1) begin : g_info
        always @(posedge clk) begin
          info_reg[pos*CAND_INFO_W+:CAND_INFO_W] <= {
            s_sum[(size*CORE+pos)*SUM_W+:SUM_W], s_hbad[size*CORE+pos], s_hsat[size*CORE+pos]
          };
        end
      end

      // Hold the records for the slot select
      always @(posedge clk) begin
        hit_info_reg <= info_reg;
      end

      // Build the slot record of each position
      for (pos = 0; pos < CORE; pos = pos + 1) begin : g_record
        localparam integer ROW_IN_GROUP = pos / CORE_COLS;
        localparam integer COL = CORE_FIRST + pos % CORE_COLS;
        wire [ROW_W-1:0] row_number = {{(ROW_W - 4) {1'b0}}, hit_group_reg} * ROWS[ROW_W-1:0] +
            ROW_IN_GROUP[ROW_W-1:0];
        if (FLAG_W > 0) begin : g_flags
          assign record[pos*CS_W+:CS_W] = {
            hit_info_reg[pos*CAND_INFO_W+2+FLAG_W+:ET_W],
            row_number,
            COL[COL_W-1:0],
            hit_info_reg[pos*CAND_INFO_W+2+:FLAG_W],
            hit_info_reg[pos*CAND_INFO_W+1],
            hit_info_reg[pos*CAND_INFO_W],
            1'b1
          };
        end else begin : g_no_flags
          assign record[pos*CS_W+:CS_W] = {
            hit_info_reg[pos*CAND_INFO_W+2+:SUM_W],
            row_number,
            COL[COL_W-1:0],
            hit_info_reg[pos*CAND_INFO_W+1],
            hit_info_reg[pos*CAND_INFO_W],
            1'b1
          };
        end
      end

      // Line up the counts that make up each rank
      // Position i adds the counts that end one, two and three quarters back.
      wire [4*CORE*RANK_W-1:0] term;
      for (pos = 0; pos < CORE; pos = pos + 1) begin : g_term
        for (level = 0; level < 4; level = level + 1) begin : g_quarter
          if (pos >= level * QUARTER) begin : g_count
            assign term[(level*CORE+pos)*RANK_W+:RANK_W] = {
              {(RANK_W - COUNT_W) {1'b0}}, count_reg[(pos-level*QUARTER)*COUNT_W+:COUNT_W]
            };
          end else begin : g_none
            assign term[(level*CORE+pos)*RANK_W+:RANK_W] = {RANK_W{1'b0}};
          end
        end
      end

      // Find the position of each rank and register the match
      // The matches carry the valid bits of the slots, so they are reset
      // like the candidates that feed them.
      // Ranks are unique, so each slot matches at most one position.
      // Position i holds rank i+1 at most, so slot k looks at positions k
      // and up, and the matches below are constant zero.
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_match
        localparam [RANK_W-1:0] RANK = slot + 1;
        for (pos = 0; pos < CORE; pos = pos + 1) begin : g_hit
          if (pos >= slot) begin : g_reach
            reg hit_reg;
            always @(posedge clk) begin
              if (!rst_n) begin
                hit_reg <= 1'b0;
              end else begin
                hit_reg <= cand_reg[pos] & sum_is(
                    term[pos*RANK_W+:RANK_W],
                    term[(CORE+pos)*RANK_W+:RANK_W],
                    term[(2*CORE+pos)*RANK_W+:RANK_W],
                    term[(3*CORE+pos)*RANK_W+:RANK_W],
                    RANK
                );
              end
            end
            assign hit_all[slot*CORE+pos] = hit_reg;
          end else begin : g_short
            assign hit_all[slot*CORE+pos] = 1'b0;
          end
        end
      end

      // Move the candidate of each rank into its slot a clock later
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
        wire [CORE-1:0] hit = hit_all[slot*CORE+:CORE];
        for (field_bit = 0; field_bit < CS_W; field_bit = field_bit + 1) begin : g_bit
          wire [CORE-1:0] column;
          for (source = 0; source < CORE; source = source + 1) begin : g_source
            assign column[source] = record[source*CS_W+field_bit];
          end
          assign slot_next[slot*CS_W+field_bit] = |(hit & column);
        end
      end

      // Register the slots, which are empty after a reset
      always @(posedge clk) begin
        if (!rst_n) begin
          slot_reg <= {(SLOTS * CS_W) {1'b0}};
        end else begin
          slot_reg <= slot_next;
        end
      end

      assign m_slot[size*SLOTS*CS_W+:SLOTS*CS_W] = slot_reg;
    end
  endgenerate

  assign m_tok = out_tok_reg;

endmodule
