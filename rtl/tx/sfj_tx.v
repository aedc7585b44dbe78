// Output frame
`include "sfj_defs.vh"

// Waive the unused crossing number of the missing HT
// The formatter cannot parse a pragma inside the port list, so the waiver
// spans the module.
// verilog_format: off
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-port"
// verilog_format: on

module sfj_tx (
    input  wire                                        clk,
    input  wire                                        rst_n,
    input  wire [                      `SFJ_TOK_W-1:0] s_cal_tok,
    input  wire [`SFJ_SIZES*`SFJ_SLOTS*`SFJ_JET_W-1:0] s_cal_jet,
    input  wire [                      `SFJ_TOK_W-1:0] s_tok,
    input  wire [ `SFJ_SIZES*`SFJ_LIST*`SFJ_JET_W-1:0] s_list,
    input  wire                                        s_flags_valid,
    input  wire [                     `SFJ_XNUM_W-1:0] s_flags_xnum,
    input  wire [                      `SFJ_LANES-1:0] s_flags_miss,
    input  wire [                      `SFJ_LANES-1:0] s_flags_mism,
    input  wire [                      `SFJ_LANES-1:0] s_flags_crc,
    input  wire [        `SFJ_SIZES*`SFJ_JET_ET_W-1:0] s_cfg_sum_thr,
    input  wire [     `SFJ_CNT_THRS*`SFJ_JET_ET_W-1:0] s_cfg_cnt_thr,
    // The crossing number of the missing HT is read only by the bound checker
    input  wire [                     `SFJ_XNUM_W-1:0] s_mht_xnum,
    input  wire [           `SFJ_SIZES*`SFJ_MHT_W-1:0] s_mht_x,
    input  wire [           `SFJ_SIZES*`SFJ_MHT_W-1:0] s_mht_y,
    input  wire [                      `SFJ_SIZES-1:0] s_mht_sat,
    output wire [                      `SFJ_OUT_W-1:0] m_out_data,
    output wire                                        m_out_valid,
    output wire                                        m_out_first,
    output wire [                                 3:0] m_out_beat,
    output wire                                        m_out_spy_rec,
    output wire [                                 2:0] m_out_spy_slot
);

  localparam integer TW = `SFJ_TOK_W;
  localparam integer NS = `SFJ_SIZES;
  localparam integer NLIST = `SFJ_LIST;
  localparam integer NTHR = `SFJ_THRESHOLDS;
  localparam integer JW = `SFJ_JET_W;
  localparam integer OW = `SFJ_OUT_W;
  localparam integer LANES = `SFJ_LANES;
  localparam integer LAYER_LANES = `SFJ_LAYER_LANES;
  localparam integer HAD_LANE0 = `SFJ_HAD_LANE0;
  localparam integer HAD_BIT = `SFJ_FLAGS_HAD_BIT;
  localparam integer XW = `SFJ_XNUM_W;
  localparam integer LANE_W = OW / `SFJ_OUT_LANES;
  localparam integer WORD_W = 32;
  localparam integer WORDS = NS * NLIST;
  localparam integer BEAT_W = 4;
  localparam integer SUM_W = `SFJ_ETSUM_W;
  localparam integer COUNT_W = `SFJ_COUNT_W;
  localparam integer COL_W = `SFJ_COL_W;
  localparam integer CORE_FIRST = `SFJ_CORE_FIRST;
  localparam integer CORE_COLS = `SFJ_CORE_COLS;
  localparam integer CRC_W = `SFJ_CRC_W;
  localparam integer MHT_W = `SFJ_MHT_W;
  localparam [CRC_W-1:0] CRC_POLY = 32'hEDB88320;
  localparam [CRC_W-1:0] CRC_INIT = 32'hFFFFFFFF;
  localparam [BEAT_W-1:0] ARM_SLOT = 4'd8;
  localparam [BEAT_W-1:0] LAST_SLOT = 4'd11;
  localparam [BEAT_W-1:0] LAST_BEAT = 4'd11;
  localparam integer BEATS = 12;

  // Beats of the frame
  localparam [BEAT_W-1:0] BEAT_HEADER = 4'd0;
  localparam [BEAT_W-1:0] BEAT_SUMS = 4'd1;
  localparam [BEAT_W-1:0] BEAT_LIST0 = 4'd2;
  localparam [BEAT_W-1:0] BEAT_LIST0_TAIL = 4'd3;
  localparam [BEAT_W-1:0] BEAT_LIST1 = 4'd4;
  localparam [BEAT_W-1:0] BEAT_LIST1_TAIL = 4'd5;
  localparam [BEAT_W-1:0] BEAT_LIST2 = 4'd6;
  localparam [BEAT_W-1:0] BEAT_LIST2_TAIL = 4'd7;
  localparam [BEAT_W-1:0] BEAT_MHT_X = 4'd8;
  localparam [BEAT_W-1:0] BEAT_MHT_Y = 4'd9;
  localparam [BEAT_W-1:0] BEAT_CRC = 4'd11;

  // A list fills one beat with its first eight words and the next with the rest
  localparam integer HEAD_WORDS = OW / WORD_W;
  localparam integer TAIL_W = (NLIST - HEAD_WORDS) * WORD_W;
  localparam integer HOLD_WORDS = WORDS - HEAD_WORDS;

  // Lane flag ring, oldest issued crossing first
  localparam integer RING = 4;
  localparam integer PTR_W = 2;
  localparam integer ENTRY_W = XW + 3 * LANES;

  reg  [          ENTRY_W-1:0] ring_reg        [0:RING-1];
  reg  [            PTR_W-1:0] write_ptr_reg;
  reg  [            PTR_W-1:0] read_ptr_reg;
  wire [          ENTRY_W-1:0] entry;
  wire [            LANES-1:0] lane_error;
  wire [      LAYER_LANES-1:0] column_error;

  // Frame sequencing
  wire                         arm;
  reg  [            BEATS-1:0] beat_enable_reg;
  wire                         start;
  wire                         more;
  wire                         valid_next;
  wire [           BEAT_W-1:0] beat_next;
  reg  [               TW-1:0] frame_tok_reg;
  reg  [               TW-1:0] frame_tok_next;

  // Suspect reach per size and core column
  reg  [     NS*CORE_COLS-1:0] reach_reg;
  reg  [     NS*CORE_COLS-1:0] reach_next;

  // Sums and counts of the crossing
  wire [         NS*SUM_W-1:0] total_sum;
  wire [  NS*NTHR*COUNT_W-1:0] total_count;

  // Jet words
  wire [     WORDS*WORD_W-1:0] word;
  reg  [HOLD_WORDS*WORD_W-1:0] word_reg;

  // Content of each beat
  reg  [               OW-1:0] header_beat;
  reg  [               OW-1:0] sums_beat;
  reg  [               OW-1:0] mht_x_beat;
  reg  [               OW-1:0] mht_y_beat;

  // Output registers and CRC
  reg  [               OW-1:0] out_data_reg;
  reg  [               OW-1:0] out_data_next;
  reg                          out_valid_reg;
  reg                          out_first_reg;
  reg  [           BEAT_W-1:0] out_beat_reg;
  reg  [            CRC_W-1:0] crc_reg;
  wire [            CRC_W-1:0] crc_state;
  wire [               OW-1:0] crc_input;
  wire [            CRC_W-1:0] crc_next;

  // Derive the CRC update from the polynomial
  // A reflected CRC over a beat is linear in the beat with the state folded
  // into its first 32 bits. A lone one in bit i leaves the state that column
  // i holds, so output bit j is the XOR of the beat bits picked by row j, a
  // balanced tree instead of a chain of 256 steps.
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

  // Sum and count the calibrated jets
  sfj_tx_sums u_sums (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_valid      (s_cal_tok[`SFJ_TOK_VALID]),
      .s_first      (s_cal_tok[`SFJ_TOK_FIRST]),
      .s_last       (s_cal_tok[`SFJ_TOK_SLOT] == LAST_SLOT),
      .s_swap       (s_cal_tok[`SFJ_TOK_SWAP]),
      .s_jet        (s_cal_jet),
      .s_cfg_sum_thr(s_cfg_sum_thr),
      .s_cfg_cnt_thr(s_cfg_cnt_thr),
      .m_sum        (total_sum),
      .m_count      (total_count)
  );

  // Start a frame two slots before the list is final
  // The start is taken from slot 8 a clock ahead, so that no input of this
  // clock steers the whole beat.
  assign arm = s_tok[`SFJ_TOK_VALID] & (s_tok[`SFJ_TOK_SLOT] == ARM_SLOT);
  assign start = beat_enable_reg[BEAT_HEADER];
  assign more = out_valid_reg & (out_beat_reg != LAST_BEAT);
  assign valid_next = start | more;
  assign beat_next = start ? BEAT_HEADER : (more ? out_beat_reg + 1'b1 : BEAT_HEADER);

  always @* begin
    if (start) begin
      frame_tok_next = s_tok;
    end else if (more) begin
      frame_tok_next = frame_tok_reg;
    end else begin
      frame_tok_next = {TW{1'b0}};
    end
  end

  // Write lane flags into the ring and read them at the frame start
  assign entry = ring_reg[read_ptr_reg];
  assign lane_error = entry[0+:LANES] | entry[LANES+:LANES] | entry[2*LANES+:LANES];

  // Flag a column when either of its layers was zeroed or failed its CRC
  assign column_error = lane_error[0+:LAYER_LANES] | lane_error[HAD_LANE0+:LAYER_LANES];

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

  // Widen each flagged column to the reach of every jet that it can move
  genvar s;
  genvar x;
  generate
    for (s = 0; s < NS; s = s + 1) begin : g_reach
      for (x = 0; x < CORE_COLS; x = x + 1) begin : g_col
        localparam integer REACH = `SFJ_HALF(s) + 2;
        localparam integer LOW = CORE_FIRST + x - REACH;
        always @* begin
          reach_next[s*CORE_COLS+x] = |column_error[LOW+:2*REACH+1];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (start) begin
      reach_reg <= reach_next;
    end
  end

  // Format the jet words of the final lists
  genvar i;
  generate
    for (i = 0; i < WORDS; i = i + 1) begin : g_word
      localparam integer SIZE = i / NLIST;
      wire [   JW-1:0] jet;
      wire [COL_W-1:0] col;
      reg              reach;
      wire             suspect;
      assign jet = s_list[i*JW+:JW];
      assign col = jet[`SFJ_JET_COL];

      always @* begin : pick_reach
        integer c;
        reg [COL_W-1:0] core_col;
        reach = 1'b0;
        for (c = 0; c < CORE_COLS; c = c + 1) begin
          core_col = c[COL_W-1:0] + CORE_FIRST[COL_W-1:0];
          if (col == core_col) begin
            reach = reach_reg[SIZE*CORE_COLS+c];
          end
        end
      end

      assign suspect = jet[`SFJ_JET_BAD] | reach;
      assign word[i*WORD_W+:WORD_W] = jet[`SFJ_JET_VALID] ?
          {4'b0, 1'b1, suspect, jet[`SFJ_JET_SAT], col, jet[`SFJ_JET_ROW], jet[`SFJ_JET_ETF]} :
          {WORD_W{1'b0}};
    end
  endgenerate

  // Step the beat enables a clock ahead
  // Bit k is set in the clock that assembles beat k, the same as valid_next
  // with beat_next equal to k, so the beat select below is an AND-OR of
  // registers instead of a decode of out_beat_reg.
  always @(posedge clk) begin
    if (!rst_n) begin
      beat_enable_reg <= {BEATS{1'b0}};
    end else begin
      beat_enable_reg <= {beat_enable_reg[BEATS-2:0] & {(BEATS - 1) {~arm}}, arm};
    end
  end

  always @(posedge clk) begin
    if (beat_enable_reg[BEAT_LIST0]) begin
      word_reg <= word[HEAD_WORDS*WORD_W+:HOLD_WORDS*WORD_W];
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

  // Lay out the header and the sums
  always @* begin : lay_out
    integer size;
    integer kind;
    header_beat = {OW{1'b0}};
    header_beat[0+:XW] = entry[3*LANES+:XW];
    for (kind = 0; kind < 3; kind = kind + 1) begin
      header_beat[(kind+1)*LANE_W+:LAYER_LANES] = entry[kind*LANES+:LAYER_LANES];
      header_beat[(kind+1)*LANE_W+HAD_BIT+:LAYER_LANES] = entry[kind*LANES+HAD_LANE0+:LAYER_LANES];
    end
    sums_beat = {OW{1'b0}};
    for (size = 0; size < NS; size = size + 1) begin
      sums_beat[size*LANE_W+:SUM_W] = total_sum[size*SUM_W+:SUM_W];
      sums_beat[size*LANE_W+WORD_W+:NTHR*COUNT_W] = total_count[size*NTHR*COUNT_W+:NTHR*COUNT_W];
    end
  end

  // Lay out the missing HT
  // The result register of sfj_mht holds the frame's crossing through both
  // beats, so its outputs are read here without a copy.
  always @* begin : lay_out_mht
    integer size;
    mht_x_beat = {OW{1'b0}};
    mht_y_beat = {OW{1'b0}};
    for (size = 0; size < NS; size = size + 1) begin
      mht_x_beat[size*LANE_W+:MHT_W]   = s_mht_x[size*MHT_W+:MHT_W];
      mht_x_beat[size*LANE_W+LANE_W-1] = s_mht_sat[size];
      mht_y_beat[size*LANE_W+:MHT_W]   = s_mht_y[size*MHT_W+:MHT_W];
    end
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
        BEAT_SUMS: content = sums_beat;
        BEAT_LIST0: content = word[0+:OW];
        BEAT_LIST0_TAIL: content[0+:TAIL_W] = word_reg[0+:TAIL_W];
        BEAT_LIST1: content = word_reg[(NLIST-HEAD_WORDS)*WORD_W+:OW];
        BEAT_LIST1_TAIL: content[0+:TAIL_W] = word_reg[NLIST*WORD_W+:TAIL_W];
        BEAT_LIST2: content = word_reg[(2*NLIST-HEAD_WORDS)*WORD_W+:OW];
        BEAT_LIST2_TAIL: content[0+:TAIL_W] = word_reg[2*NLIST*WORD_W+:TAIL_W];
        BEAT_MHT_X: content = mht_x_beat;
        BEAT_MHT_Y: content = mht_y_beat;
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
      frame_tok_reg <= {TW{1'b0}};
    end else begin
      out_data_reg  <= out_data_next;
      out_valid_reg <= valid_next;
      out_first_reg <= start;
      out_beat_reg  <= beat_next;
      frame_tok_reg <= frame_tok_next;
    end
  end

  always @(posedge clk) begin
    crc_reg <= crc_next;
  end

  assign m_out_data = out_data_reg;
  assign m_out_valid = out_valid_reg;
  assign m_out_first = out_first_reg;
  assign m_out_beat = out_beat_reg;
  assign m_out_spy_rec = frame_tok_reg[`SFJ_TOK_SPY_REC];
  assign m_out_spy_slot = frame_tok_reg[`SFJ_TOK_SPY_SLOT];

endmodule

// verilog_format: off
`pragma diagnostic pop
// verilog_format: on
