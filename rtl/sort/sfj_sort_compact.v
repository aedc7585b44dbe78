// Candidate compactor
`include "sfj_defs.vh"

module sfj_sort_compact (
    input  wire                                             clk,
    input  wire                                             rst_n,
    input  wire [                           `SFJ_TOK_W-1:0] s_tok,
    input  wire [           `SFJ_SIZES*`SFJ_GROUP_CORE-1:0] s_cand,
    input  wire [`SFJ_SIZES*`SFJ_GROUP_CORE*`SFJ_SUM_W-1:0] s_sum,
    input  wire [           `SFJ_SIZES*`SFJ_GROUP_CORE-1:0] s_hsat,
    input  wire [           `SFJ_SIZES*`SFJ_GROUP_CORE-1:0] s_hbad,
    output wire [                           `SFJ_TOK_W-1:0] m_tok,
    output wire [      `SFJ_SIZES*`SFJ_SLOTS*`SFJ_CS_W-1:0] m_slot
);

  localparam integer TOK_W = `SFJ_TOK_W;
  localparam integer SIZES = `SFJ_SIZES;
  localparam integer SUM_W = `SFJ_SUM_W;
  localparam integer CORE_FIRST = `SFJ_CORE_FIRST;
  localparam integer CORE_COLS = `SFJ_CORE_COLS;
  localparam integer CORE = `SFJ_GROUP_CORE;
  localparam integer SLOTS = `SFJ_SLOTS;
  localparam integer CS_W = `SFJ_CS_W;
  localparam integer COL_W = `SFJ_COL_W;
  localparam integer RANK_W = 7;
  localparam integer LEVELS = 6;
  localparam integer FIRST_LEVELS = 4;
  localparam integer RUN_COUNT_W = 5;
  localparam integer ROW_W = `SFJ_ROW_W;
  localparam integer CAND_INFO_W = SUM_W + 2;

  reg [TOK_W-1:0] tok_reg;
  reg [TOK_W-1:0] out_tok_reg;
  reg [      3:0] group_reg;

  // Delay the token
  always @(posedge clk) begin
    if (!rst_n) begin
      tok_reg     <= {TOK_W{1'b0}};
      out_tok_reg <= {TOK_W{1'b0}};
    end else begin
      tok_reg     <= s_tok;
      out_tok_reg <= tok_reg;
    end
  end

  always @(posedge clk) begin
    group_reg <= s_tok[`SFJ_TOK_GROUP];
  end

  genvar size, level, pos;
  generate
    for (size = 0; size < SIZES; size = size + 1) begin : g_size
      wire    [                             CORE-1:0] cand = s_cand[size*CORE+:CORE];
      reg     [                             CORE-1:0] cand_reg;
      reg     [                 CORE*RUN_COUNT_W-1:0] count_reg;
      reg     [                 CORE*CAND_INFO_W-1:0] info_reg;
      reg     [                       SLOTS*CS_W-1:0] slot_reg;
      reg     [                       SLOTS*CS_W-1:0] slot_next;
      integer                                         index;
      integer                                         slot_index;

      // Count candidates over the last 16 positions, inclusive
      // The count is a Kogge-Stone prefix over the 64 positions, split after
      // its fourth level to balance the two clocks. Its fan-out of two keeps
      // the wide selection below within the second clock.
      wire    [(FIRST_LEVELS+1)*CORE*RUN_COUNT_W-1:0] run_span;
      for (pos = 0; pos < CORE; pos = pos + 1) begin : g_run_start
        assign run_span[pos*RUN_COUNT_W+:RUN_COUNT_W] = {{(RUN_COUNT_W - 1) {1'b0}}, cand[pos]};
      end
      for (level = 1; level <= FIRST_LEVELS; level = level + 1) begin : g_run_level
        for (pos = 0; pos < CORE; pos = pos + 1) begin : g_run
          localparam integer HALF = 1 << (level - 1);
          wire [RUN_COUNT_W-1:0] own = run_span[((level-1)*CORE+pos)*RUN_COUNT_W+:RUN_COUNT_W];
          if (pos >= HALF) begin : g_add
            assign run_span[(level*CORE+pos)*RUN_COUNT_W+:RUN_COUNT_W] =
                own + run_span[((level-1)*CORE+pos-HALF)*RUN_COUNT_W+:RUN_COUNT_W];
          end else begin : g_first
            assign run_span[(level*CORE+pos)*RUN_COUNT_W+:RUN_COUNT_W] = own;
          end
        end
      end

      // Register the counts, candidates and records
      localparam integer LAST = FIRST_LEVELS * CORE;
      for (pos = 0; pos < CORE; pos = pos + 1) begin : g_count
        always @(posedge clk) begin
          count_reg[pos*RUN_COUNT_W+:RUN_COUNT_W] <= run_span[(LAST+pos)*RUN_COUNT_W+:RUN_COUNT_W];
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          cand_reg <= {CORE{1'b0}};
        end else begin
          cand_reg <= cand;
        end
      end

      for (pos = 0; pos < CORE; pos = pos + 1) begin : g_info
        always @(posedge clk) begin
          info_reg[pos*CAND_INFO_W+:CAND_INFO_W] <= {
            s_sum[(size*CORE+pos)*SUM_W+:SUM_W], s_hbad[size*CORE+pos], s_hsat[size*CORE+pos]
          };
        end
      end

      // Finish the prefix over 32 and 64 positions
      // The result numbers each candidate from 1 in raster order.
      wire [(LEVELS-FIRST_LEVELS+1)*CORE*RANK_W-1:0] span;
      for (pos = 0; pos < CORE; pos = pos + 1) begin : g_span_start
        assign span[pos*RANK_W+:RANK_W] = {
          {(RANK_W - RUN_COUNT_W) {1'b0}}, count_reg[pos*RUN_COUNT_W+:RUN_COUNT_W]
        };
      end
      for (level = FIRST_LEVELS + 1; level <= LEVELS; level = level + 1) begin : g_span_level
        for (pos = 0; pos < CORE; pos = pos + 1) begin : g_span
          localparam integer STEP = level - FIRST_LEVELS;
          localparam integer HALF = 1 << (level - 1);
          wire [RANK_W-1:0] own = span[((STEP-1)*CORE+pos)*RANK_W+:RANK_W];
          if (pos >= HALF) begin : g_add
            assign span[(STEP*CORE+pos)*RANK_W+:RANK_W] =
                own + span[((STEP-1)*CORE+pos-HALF)*RANK_W+:RANK_W];
          end else begin : g_first
            assign span[(STEP*CORE+pos)*RANK_W+:RANK_W] = own;
          end
        end
      end

      localparam integer RANKED = (LEVELS - FIRST_LEVELS) * CORE;
      wire [CORE*RANK_W-1:0] rank = span[RANKED*RANK_W+:CORE*RANK_W];

      // Build the slot record of each position
      wire [  CORE*CS_W-1:0] record;
      for (pos = 0; pos < CORE; pos = pos + 1) begin : g_record
        localparam integer ROW_IN_GROUP = pos / CORE_COLS;
        localparam integer COL = CORE_FIRST + pos % CORE_COLS;
        wire [ROW_W-1:0] row_number = {group_reg, ROW_IN_GROUP[1:0]};
        assign record[pos*CS_W+:CS_W] = {
          info_reg[pos*CAND_INFO_W+2+:SUM_W],
          row_number,
          COL[COL_W-1:0],
          info_reg[pos*CAND_INFO_W+1],
          info_reg[pos*CAND_INFO_W],
          1'b1
        };
      end

      // Move the candidate of each rank into its slot
      always @* begin
        slot_next = {SLOTS * CS_W{1'b0}};
        for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin
          for (index = 0; index < CORE; index = index + 1) begin
            if (cand_reg[index] && (rank[index*RANK_W+:RANK_W] == slot_index[RANK_W-1:0] + 1'b1)) begin
              slot_next[slot_index*CS_W+:CS_W] = slot_next[slot_index*CS_W+:CS_W] |
                  record[index*CS_W+:CS_W];
            end
          end
        end
      end

      always @(posedge clk) begin
        slot_reg <= slot_next;
      end

      assign m_slot[size*SLOTS*CS_W+:SLOTS*CS_W] = slot_reg;
    end
  endgenerate

  assign m_tok = out_tok_reg;

endmodule
