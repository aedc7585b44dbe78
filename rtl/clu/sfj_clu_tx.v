// Cluster frame
`include "sfj_defs.vh"

module sfj_clu_tx (
    input  wire                                          clk,
    input  wire                                          rst_n,
    // Only the group fields of the candidate token and the valid bit and
    // slot of the list token are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                        `SFJ_TOK_W-1:0] s_cand_tok,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [    `SFJ_CLU_LISTS*`SFJ_GROUP_CORE-1:0] s_cand,
    input  wire [    `SFJ_CLU_LISTS*`SFJ_GROUP_CORE-1:0] s_iso,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                        `SFJ_TOK_W-1:0] s_tok,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`SFJ_CLU_LISTS*`SFJ_LIST*`SFJ_CR_W-1:0] s_list,
    input  wire                                          s_flags_valid,
    input  wire [                       `SFJ_XNUM_W-1:0] s_flags_xnum,
    input  wire [                        `SFJ_LANES-1:0] s_flags_miss,
    input  wire [                        `SFJ_LANES-1:0] s_flags_mism,
    input  wire [                        `SFJ_LANES-1:0] s_flags_crc,
    output wire [                        `SFJ_OUT_W-1:0] m_clu_data,
    output wire                                          m_clu_valid,
    output wire                                          m_clu_first,
    output wire [                                   3:0] m_clu_beat
);

  localparam integer LISTS = `SFJ_CLU_LISTS;
  localparam integer NLIST = `SFJ_LIST;
  localparam integer CORE = `SFJ_GROUP_CORE;
  localparam integer CR_W = `SFJ_CR_W;
  localparam integer OW = `SFJ_OUT_W;
  localparam integer LANES = `SFJ_LANES;
  localparam integer LAYER_LANES = `SFJ_LAYER_LANES;
  localparam integer HAD_LANE0 = `SFJ_HAD_LANE0;
  localparam integer HAD_BIT = `SFJ_FLAGS_HAD_BIT;
  localparam integer XW = `SFJ_XNUM_W;
  localparam integer LANE_W = OW / `SFJ_OUT_LANES;
  localparam integer WORD_W = 32;
  localparam integer WORDS = LISTS * NLIST;
  localparam integer BEAT_W = 4;
  localparam integer COUNT_W = `SFJ_CLU_COUNT_W;
  localparam integer GROUP_COUNT_W = $clog2(CORE + 1);
  localparam integer COUNTS = 2 * LISTS;
  localparam integer COL_W = `SFJ_COL_W;
  localparam integer CORE_FIRST = `SFJ_CORE_FIRST;
  localparam integer CORE_COLS = `SFJ_CORE_COLS;
  localparam integer CRC_W = `SFJ_CRC_W;
  localparam [CRC_W-1:0] CRC_POLY = 32'hEDB88320;
  localparam [CRC_W-1:0] CRC_INIT = 32'hFFFFFFFF;
  localparam [3:0] ARM_SLOT = 4'd8;
  localparam [3:0] LAST_SLOT = 4'd11;
  localparam [BEAT_W-1:0] LAST_BEAT = 4'd11;
  localparam [3:0] LAST_GROUP = `SFJ_GROUPS - 1;
  localparam integer BEATS = 12;

  // Token delay to the clock of the jet frame
  // The jet frame is timed from the merge token of the jet lists, which
  // leaves sat after lbuf, win, lmax, the compactor, pu, cal and the merge.
  // The cluster list token leaves sat after the cluster window and maximum
  // stages and the cluster sort, and is delayed here by the difference.
  // Both chains reset every stage, so after a reset the delayed token and
  // the jet token are equal in every clock and the frames match.
  localparam integer JET_DEPTH = `SFJ_LAT_LBUF + `SFJ_LAT_WIN + `SFJ_LAT_LMAX +
      `SFJ_LAT_COMPACT + `SFJ_LAT_PU + `SFJ_LAT_CAL + `SFJ_LAT_BITONIC + `SFJ_LAT_MERGE;
  // Anchor group j leaves sfj_clu_max at P+21+j, in slot j+1.
  localparam integer CLUSTER_DEPTH = `SFJ_LAT_CLU_WIN + `SFJ_LAT_CLU_MAX + `SFJ_LAT_CLU_SORT;
  localparam integer DELAY = JET_DEPTH - CLUSTER_DEPTH;

  // Beats of the frame
  localparam [BEAT_W-1:0] BEAT_HEADER = 4'd0;
  localparam [BEAT_W-1:0] BEAT_COUNTS = 4'd1;
  localparam [BEAT_W-1:0] BEAT_EG = 4'd2;
  localparam [BEAT_W-1:0] BEAT_EG_TAIL = 4'd3;
  localparam [BEAT_W-1:0] BEAT_TAU = 4'd4;
  localparam [BEAT_W-1:0] BEAT_TAU_TAIL = 4'd5;
  localparam [BEAT_W-1:0] BEAT_CRC = 4'd11;

  // A list fills one beat with its first eight words and the next with the rest
  localparam integer HEAD_WORDS = OW / WORD_W;
  localparam integer TAIL_W = (NLIST - HEAD_WORDS) * WORD_W;

  // Lane flag and count rings, oldest issued crossing first
  localparam integer RING = 4;
  localparam integer PTR_W = 2;
  localparam integer ENTRY_W = XW + 3 * LANES;
  localparam integer TOTAL_W = COUNTS * COUNT_W;

  // Columns that a core cluster reads, x-1 to x+2
  localparam integer REACH_FIRST = CORE_FIRST - 1;
  localparam integer REACH_COLS = CORE_COLS + 3;

  // Stop elaboration on a delay that the list register cannot cover
  // The list is taken in its last slot and read for beats 2 to 5, DELAY to
  // DELAY+3 clocks later, before the next crossing's list replaces it.
  generate
    if ((DELAY < 1) || (DELAY > 9)) begin : g_delay_check
      sfj_clu_tx_needs_delay_1_to_9 u_delay_mismatch ();
    end
  endgenerate

  // Valid bit and slot of the delayed token
  localparam integer SLOT_W = 4;
  localparam integer FRAME_TOK_W = 1 + SLOT_W;
  wire                            tok_valid;
  wire [              SLOT_W-1:0] tok_slot;

  // Lane flag ring
  reg  [             ENTRY_W-1:0] ring_reg            [0:RING-1];
  reg  [               PTR_W-1:0] write_ptr_reg;
  reg  [               PTR_W-1:0] read_ptr_reg;
  wire [             ENTRY_W-1:0] entry;
  wire [          REACH_COLS-1:0] column_error;

  // Counts of the crossing
  reg  [COUNTS*GROUP_COUNT_W-1:0] group_count_reg;
  reg  [COUNTS*GROUP_COUNT_W-1:0] group_count_next;
  reg                             count_valid_reg;
  reg                             count_first_reg;
  reg                             count_last_reg;
  reg  [             TOTAL_W-1:0] total_reg;
  reg  [             TOTAL_W-1:0] total_next;
  reg  [             TOTAL_W-1:0] count_ring_reg      [0:RING-1];
  reg  [               PTR_W-1:0] count_write_ptr_reg;
  reg  [             TOTAL_W-1:0] frame_count_reg;

  // Frame sequencing
  wire                            arm;
  reg  [               BEATS-1:0] beat_enable_reg;
  wire                            start;
  wire                            more;
  wire                            valid_next;
  wire [              BEAT_W-1:0] beat_next;

  // Suspect reach per core column and the lists of the crossing
  reg  [           CORE_COLS-1:0] reach_reg;
  reg  [           CORE_COLS-1:0] reach_next;
  reg  [          WORDS*CR_W-1:0] list_reg;

  // Cluster words
  wire [        WORDS*WORD_W-1:0] word;

  // Content of each beat
  reg  [                  OW-1:0] header_beat;
  reg  [                  OW-1:0] counts_beat;

  // Output registers and CRC
  reg  [                  OW-1:0] out_data_reg;
  reg  [                  OW-1:0] out_data_next;
  reg                             out_valid_reg;
  reg                             out_first_reg;
  reg  [              BEAT_W-1:0] out_beat_reg;
  reg  [               CRC_W-1:0] crc_reg;
  wire [               CRC_W-1:0] crc_state;
  wire [                  OW-1:0] crc_input;
  wire [               CRC_W-1:0] crc_next;

  // Derive the CRC update from the polynomial
  // A reflected CRC over a beat is linear in the beat with the state folded
  // into its first 32 bits. A lone one in bit i leaves the state that column
  // i holds, so output bit j is the XOR of the beat bits picked by row j.
  function [CRC_W*OW-1:0] crc_rows;
    input [CRC_W-1:0] poly;
    integer bit_index;
    integer row_index;
    reg [CRC_W-1:0] column;
    begin
      column   = poly;
      crc_rows = {(CRC_W * OW) {1'b0}};
      for (bit_index = OW - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        for (row_index = 0; row_index < CRC_W; row_index = row_index + 1) begin
          crc_rows[row_index*OW+bit_index] = column[row_index];
        end
        column = {1'b0, column[CRC_W-1:1]} ^ (column[0] ? poly : {CRC_W{1'b0}});
      end
    end
  endfunction

  localparam [CRC_W*OW-1:0] CRC_ROWS = crc_rows(CRC_POLY);

  // Count the ones of a group's candidate vector in a tree of adders
  function automatic [GROUP_COUNT_W-1:0] ones;
    input [CORE-1:0] bits;
    reg [CORE*GROUP_COUNT_W-1:0] partial;
    integer width;
    integer index;
    begin
      for (index = 0; index < CORE; index = index + 1) begin
        partial[index*GROUP_COUNT_W+:GROUP_COUNT_W] = {{(GROUP_COUNT_W - 1) {1'b0}}, bits[index]};
      end
      for (width = CORE / 2; width >= 1; width = width / 2) begin
        for (index = 0; index < width; index = index + 1) begin
          partial[index*GROUP_COUNT_W+:GROUP_COUNT_W] =
              partial[2*index*GROUP_COUNT_W+:GROUP_COUNT_W] +
              partial[(2*index+1)*GROUP_COUNT_W+:GROUP_COUNT_W];
        end
      end
      ones = partial[0+:GROUP_COUNT_W];
    end
  endfunction

  // Delay the valid bit and slot of the list token
  reg [DELAY*FRAME_TOK_W-1:0] tok_line_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tok_line_reg <= {(DELAY * FRAME_TOK_W) {1'b0}};
    end else begin
      tok_line_reg <= {
        tok_line_reg[0+:(DELAY-1)*FRAME_TOK_W], s_tok[`SFJ_TOK_SLOT], s_tok[`SFJ_TOK_VALID]
      };
    end
  end

  assign tok_valid = tok_line_reg[(DELAY-1)*FRAME_TOK_W];
  assign tok_slot = tok_line_reg[(DELAY-1)*FRAME_TOK_W+1+:SLOT_W];

  // Start a frame as the jet frame does, two slots before its list is final
  assign arm = tok_valid & (tok_slot == ARM_SLOT);
  assign start = beat_enable_reg[BEAT_HEADER];
  assign more = out_valid_reg & (out_beat_reg != LAST_BEAT);
  assign valid_next = start | more;
  assign beat_next = start ? BEAT_HEADER : (more ? out_beat_reg + 1'b1 : BEAT_HEADER);

  // Write lane flags into the ring and read them at the frame start
  assign entry = ring_reg[read_ptr_reg];

  // Flag a column when either of its lanes has any error
  assign column_error = entry[REACH_FIRST+:REACH_COLS] | entry[LANES+REACH_FIRST+:REACH_COLS] |
      entry[2*LANES+REACH_FIRST+:REACH_COLS] | entry[HAD_LANE0+REACH_FIRST+:REACH_COLS] |
      entry[LANES+HAD_LANE0+REACH_FIRST+:REACH_COLS] |
      entry[2*LANES+HAD_LANE0+REACH_FIRST+:REACH_COLS];

  always @(posedge clk) begin
    if (s_flags_valid) begin
      ring_reg[write_ptr_reg] <= {s_flags_xnum, s_flags_crc, s_flags_mism, s_flags_miss};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_reg <= {PTR_W{1'b0}};
      read_ptr_reg  <= {PTR_W{1'b0}};
    end else begin
      if (s_flags_valid) begin
        write_ptr_reg <= write_ptr_reg + 1'b1;
      end
      if (start) begin
        read_ptr_reg <= read_ptr_reg + 1'b1;
      end
    end
  end

  // Widen each flagged column to the reach of every cluster that it can move
  // A cluster at column x reads columns x-1 to x+2 of either layer.
  genvar x;
  generate
    for (x = 0; x < CORE_COLS; x = x + 1) begin : g_reach
      always @* begin
        reach_next[x] = |column_error[x+:4];
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (start) begin
      reach_reg <= reach_next;
    end
  end

  // Count the candidates of each group, and the isolated ones
  always @* begin : count_group
    integer list;
    for (list = 0; list < LISTS; list = list + 1) begin
      group_count_next[(2*list)*GROUP_COUNT_W+:GROUP_COUNT_W] = ones(s_cand[list*CORE+:CORE]);
      group_count_next[(2*list+1)*GROUP_COUNT_W+:GROUP_COUNT_W] =
          ones(s_cand[list*CORE+:CORE] & s_iso[list*CORE+:CORE]);
    end
  end

  always @(posedge clk) begin
    group_count_reg <= group_count_next;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      count_valid_reg <= 1'b0;
      count_first_reg <= 1'b0;
      count_last_reg  <= 1'b0;
    end else begin
      count_valid_reg <= s_cand_tok[`SFJ_TOK_GVALID];
      count_first_reg <= s_cand_tok[`SFJ_TOK_GROUP] == 4'd0;
      count_last_reg  <= s_cand_tok[`SFJ_TOK_GROUP] == LAST_GROUP;
    end
  end

  // Add each group to the totals of the crossing, restarting at group 0
  always @* begin : add_group
    integer index;
    for (index = 0; index < COUNTS; index = index + 1) begin
      total_next[index*COUNT_W+:COUNT_W] =
          (count_first_reg ? {COUNT_W{1'b0}} : total_reg[index*COUNT_W+:COUNT_W]) +
          {{(COUNT_W - GROUP_COUNT_W) {1'b0}}, group_count_reg[index*GROUP_COUNT_W+:GROUP_COUNT_W]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      total_reg <= {TOTAL_W{1'b0}};
    end else if (count_valid_reg) begin
      total_reg <= total_next;
    end
  end

  // Write the totals after the last group into a ring read at the frame start
  always @(posedge clk) begin
    if (count_valid_reg & count_last_reg) begin
      count_ring_reg[count_write_ptr_reg] <= total_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      count_write_ptr_reg <= {PTR_W{1'b0}};
    end else if (count_valid_reg & count_last_reg) begin
      count_write_ptr_reg <= count_write_ptr_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      frame_count_reg <= count_ring_reg[read_ptr_reg];
    end
  end

  // Take the lists once they hold every group of the crossing
  always @(posedge clk) begin
    if (s_tok[`SFJ_TOK_VALID] & (s_tok[`SFJ_TOK_SLOT] == LAST_SLOT)) begin
      list_reg <= s_list;
    end
  end

  // Format the cluster words
  genvar i;
  generate
    for (i = 0; i < WORDS; i = i + 1) begin : g_word
      wire [ CR_W-1:0] record;
      wire [COL_W-1:0] col;
      reg              reach;
      wire             suspect;
      assign record = list_reg[i*CR_W+:CR_W];
      assign col = record[`SFJ_CR_COL];

      always @* begin : pick_reach
        integer c;
        reg [COL_W-1:0] core_col;
        reach = 1'b0;
        for (c = 0; c < CORE_COLS; c = c + 1) begin
          core_col = c[COL_W-1:0] + CORE_FIRST[COL_W-1:0];
          if (col == core_col) begin
            reach = reach_reg[c];
          end
        end
      end

      assign suspect = record[`SFJ_CR_BAD] | reach;
      assign word[i*WORD_W+:WORD_W] = record[`SFJ_CR_VALID] ? {
        4'b0,
        1'b1,
        suspect,
        record[`SFJ_CR_SAT],
        record[`SFJ_CR_ISO],
        col,
        record[`SFJ_CR_ROW],
        record[`SFJ_CR_ET]
      } : {WORD_W{1'b0}};
    end
  endgenerate

  // Step the beat enables a clock ahead
  // Bit k is set in the clock that assembles beat k, as in the jet frame.
  always @(posedge clk) begin
    if (!rst_n) begin
      beat_enable_reg <= {BEATS{1'b0}};
    end else begin
      beat_enable_reg <= {beat_enable_reg[BEATS-2:0] & {(BEATS - 1) {~arm}}, arm};
    end
  end

  // Update the CRC with the beat on the pins
  assign crc_state = (out_beat_reg == BEAT_HEADER) ? CRC_INIT : crc_reg;
  assign crc_input = out_data_reg ^ {{(OW - CRC_W) {1'b0}}, crc_state};

  genvar j;
  generate
    for (j = 0; j < CRC_W; j = j + 1) begin : g_crc
      assign crc_next[j] = ^(crc_input & CRC_ROWS[j*OW+:OW]);
    end
  endgenerate

  // Lay out the header and the counts
  // EM lane i goes to bit i and hadronic lane i to bit 32+i of lanes 1 to 3.
  always @* begin : lay_out
    integer kind;
    header_beat = {OW{1'b0}};
    header_beat[0+:XW] = entry[3*LANES+:XW];
    for (kind = 0; kind < 3; kind = kind + 1) begin
      header_beat[(kind+1)*LANE_W+:LAYER_LANES] = entry[kind*LANES+:LAYER_LANES];
      header_beat[(kind+1)*LANE_W+HAD_BIT+:LAYER_LANES] = entry[kind*LANES+HAD_LANE0+:LAYER_LANES];
    end
    counts_beat = {OW{1'b0}};
    counts_beat[0+:TOTAL_W] = frame_count_reg;
  end

  // Assemble the next beat
  always @* begin : assemble
    integer beat;
    reg [OW-1:0] content;
    out_data_next = {OW{1'b0}};
    for (beat = 0; beat < BEATS; beat = beat + 1) begin
      content = {OW{1'b0}};
      case (beat[BEAT_W-1:0])
        BEAT_HEADER: content = header_beat;
        BEAT_COUNTS: content = counts_beat;
        BEAT_EG: content = word[0+:OW];
        BEAT_EG_TAIL: content[0+:TAIL_W] = word[HEAD_WORDS*WORD_W+:TAIL_W];
        BEAT_TAU: content = word[NLIST*WORD_W+:OW];
        BEAT_TAU_TAIL: content[0+:TAIL_W] = word[(NLIST+HEAD_WORDS)*WORD_W+:TAIL_W];
        BEAT_CRC: content[0+:CRC_W] = ~crc_next;
        default: content = {OW{1'b0}};
      endcase
      out_data_next = out_data_next | ({OW{beat_enable_reg[beat]}} & content);
    end
  end

  // Register the outputs
  always @(posedge clk) begin
    if (!rst_n) begin
      out_data_reg  <= {OW{1'b0}};
      out_valid_reg <= 1'b0;
      out_first_reg <= 1'b0;
      out_beat_reg  <= {BEAT_W{1'b0}};
    end else begin
      out_data_reg  <= out_data_next;
      out_valid_reg <= valid_next;
      out_first_reg <= start;
      out_beat_reg  <= beat_next;
    end
  end

  always @(posedge clk) begin
    crc_reg <= crc_next;
  end

  assign m_clu_data  = out_data_reg;
  assign m_clu_valid = out_valid_reg;
  assign m_clu_first = out_first_reg;
  assign m_clu_beat  = out_beat_reg;

endmodule
