// Compactor proof harness
`include "sfj_defs.vh"

module sort_compact_fv #(
    parameter int SIZE_CHECKED = 0,
    parameter int OFFSET = 0,
    parameter int STRIDE = 5,
    parameter int LISTS = `SFJ_SIZES,
    parameter int BOUND = `SFJ_JET_BOUND,
    parameter int REC_W = `SFJ_CS_W,
    parameter int ET_LSB = `SFJ_CS_W - `SFJ_SUM_W
) (
    input logic                                                             clk,
    input logic                                                             rst_n,
    input logic [                                           `SFJ_TOK_W-1:0] s_tok,
    input logic [                                LISTS*`SFJ_GROUP_CORE-1:0] s_cand,
    input logic [LISTS*`SFJ_GROUP_CORE*(REC_W-3-`SFJ_COL_W-`SFJ_ROW_W)-1:0] s_sum,
    input logic [                                LISTS*`SFJ_GROUP_CORE-1:0] s_hsat,
    input logic [                                LISTS*`SFJ_GROUP_CORE-1:0] s_hbad
);

  localparam int SIZES = LISTS;
  localparam int CORE = `SFJ_GROUP_CORE;
  localparam int CORE_COLS = `SFJ_CORE_COLS;
  localparam int SLOTS = `SFJ_SLOTS;
  localparam int CS_W = REC_W;
  localparam int SUM_W = REC_W - 3 - `SFJ_COL_W - `SFJ_ROW_W;
  localparam int ROW_LSB = ET_LSB - `SFJ_ROW_W;
  localparam int COL_LSB = ROW_LSB - `SFJ_COL_W;
  localparam int FLAG_W = COL_LSB - 3;

  logic [SIZES*SLOTS*CS_W-1:0] m_slot;
  logic [      `SFJ_TOK_W-1:0] m_tok;

  // Leave BOUND positions of one list free
  // Positions OFFSET, OFFSET + STRIDE and so on take any candidate bits, and
  // the other positions and lists are held at zero. This bounds a group at
  // BOUND candidates without a counting assumption, which the solver cannot
  // close over all 64 positions.
  logic [      SIZES*CORE-1:0] free_mask;

  always_comb begin
    free_mask = '0;
    for (int p = OFFSET; p < OFFSET + BOUND * STRIDE; p += STRIDE)
    free_mask[SIZE_CHECKED*CORE+p] = 1'b1;
  end

  wire [SIZES*CORE-1:0] cand_in = s_cand & free_mask;

  sfj_sort_compact #(
      .LISTS    (LISTS),
      .POSITIONS(CORE),
      .BOUND    (BOUND),
      .REC_W    (REC_W),
      .ET_LSB   (ET_LSB),
      .ET_W     (REC_W - ET_LSB)
  ) dut (
      .clk   (clk),
      .rst_n (rst_n),
      .s_tok (s_tok),
      .s_cand(cand_in),
      .s_sum (s_sum),
      .s_hsat(s_hsat),
      .s_hbad(s_hbad),
      .m_tok (m_tok),
      .m_slot(m_slot)
  );

  // Delay the inputs by the unit latency
  localparam int LAG = `SFJ_LAT_COMPACT;
  logic [SIZES*CORE-1:0] cand_line[LAG];
  logic [SIZES*CORE*SUM_W-1:0] sum_line[LAG];
  logic [SIZES*CORE-1:0] hsat_line[LAG];
  logic [SIZES*CORE-1:0] hbad_line[LAG];
  logic [3:0] group_line[LAG];
  logic [1:0] warm = 2'd0;

  always_ff @(posedge clk) begin
    // The unit takes candidates only with a group and clears every stage in reset
    cand_line[0]  <= rst_n && s_tok[`SFJ_TOK_GVALID] ? cand_in : '0;
    sum_line[0]   <= s_sum;
    hsat_line[0]  <= s_hsat;
    hbad_line[0]  <= s_hbad;
    group_line[0] <= s_tok[`SFJ_TOK_GROUP];
    for (int i = 1; i < LAG; i++) begin
      cand_line[i]  <= rst_n ? cand_line[i-1] : '0;
      sum_line[i]   <= sum_line[i-1];
      hsat_line[i]  <= hsat_line[i-1];
      hbad_line[i]  <= hbad_line[i-1];
      group_line[i] <= group_line[i-1];
    end
    if (warm != 2'(LAG)) warm <= warm + 2'd1;
  end

  wire [SIZES*CORE-1:0] cand_qq = cand_line[LAG-1];
  wire [SIZES*CORE*SUM_W-1:0] sum_qq = sum_line[LAG-1];
  wire [SIZES*CORE-1:0] hsat_qq = hsat_line[LAG-1];
  wire [SIZES*CORE-1:0] hbad_qq = hbad_line[LAG-1];
  wire [3:0] group_qq = group_line[LAG-1];
  wire warm_done = warm == 2'(LAG);

  // Build the expected record of a position
  // The value of a position is the ET over the flags that sit between the
  // bad bit and the column.
  function automatic logic [CS_W-1:0] expected_record(input int size, input int position);
    logic [ CS_W-1:0] record;
    logic [SUM_W-1:0] value;
    value = sum_qq[(size*CORE+position)*SUM_W+:SUM_W];
    record = '0;
    record[0] = 1'b1;
    record[1] = hsat_qq[size*CORE+position];
    record[2] = hbad_qq[size*CORE+position];
    for (int i = 0; i < FLAG_W; i++) record[3+i] = value[i];
    record[COL_LSB+:`SFJ_COL_W]  = 5'(`SFJ_CORE_FIRST + position % CORE_COLS);
    record[ROW_LSB+:`SFJ_ROW_W]  = 6'(group_qq * 4 + position / CORE_COLS);
    record[ET_LSB+:SUM_W-FLAG_W] = value[SUM_W-1:FLAG_W];
    return record;
  endfunction

  // Check the size
  // Valid slots come first, in strictly increasing raster order, and each
  // holds the record of a candidate position. Every candidate is in some
  // slot and empty slots are zero. So each candidate appears exactly once.
  for (genvar s = SIZE_CHECKED; s <= SIZE_CHECKED; s++) begin : g_size
    wire [CORE-1:0] cand = cand_qq[s*CORE+:CORE];
    wire [SLOTS*CS_W-1:0] slot = m_slot[s*SLOTS*CS_W+:SLOTS*CS_W];
    logic [SLOTS*6-1:0] slot_position;
    logic [SLOTS-1:0] slot_in_group;

    // Find the position that each slot names
    for (genvar k = 0; k < SLOTS; k++) begin : g_slot
      wire [CS_W-1:0] record = slot[k*CS_W+:CS_W];
      wire [5:0] row = record[ROW_LSB+:`SFJ_ROW_W];
      wire [4:0] col = record[COL_LSB+:`SFJ_COL_W];
      wire [4:0] core_col = col - 5'(`SFJ_CORE_FIRST);
      wire [5:0] position = {row[1:0], core_col[3:0]};
      assign slot_position[k*6+:6] = position;
      assign slot_in_group[k] = (row[5:2] == group_qq) && (col >= 5'(`SFJ_CORE_FIRST)) &&
          (col <= 5'(`SFJ_CORE_LAST));

      always_comb begin
        if (warm_done) begin
          if (record[0]) begin
            assert (slot_in_group[k] && cand[position] && (record == expected_record(s, position)));
          end else begin
            assert (record == '0);
          end
          if (k > 0) begin
            if (record[0]) begin
              assert (slot[(k-1)*CS_W]);
              assert (slot_position[(k-1)*6+:6] < position);
            end
          end
        end
      end
    end

    // Find every candidate in a slot
    for (genvar p = 0; p < CORE; p++) begin : g_position
      logic found;

      always_comb begin
        found = 1'b0;
        for (int k = 0; k < SLOTS; k++) begin
          found |= slot[k*CS_W] && (slot_position[k*6+:6] == 6'(p));
        end
        if (warm_done && cand[p]) assert (found);
      end
    end
  end

endmodule
