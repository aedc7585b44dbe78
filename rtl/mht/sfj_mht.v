// Missing HT
`include "sfj_defs.vh"

module sfj_mht (
    input  wire                                        clk,
    input  wire                                        rst_n,
    input  wire [                      `SFJ_TOK_W-1:0] s_cal_tok,
    input  wire [`SFJ_SIZES*`SFJ_SLOTS*`SFJ_JET_W-1:0] s_cal_jet,
    input  wire [        `SFJ_SIZES*`SFJ_JET_ET_W-1:0] s_cfg_sum_thr,
    input  wire [                `SFJ_MHT_TABLE_W-1:0] s_cfg_mht_cos,
    input  wire [                `SFJ_MHT_TABLE_W-1:0] s_cfg_mht_sin,
    output wire [                     `SFJ_XNUM_W-1:0] m_mht_xnum,
    output wire [           `SFJ_SIZES*`SFJ_MHT_W-1:0] m_mht_x,
    output wire [           `SFJ_SIZES*`SFJ_MHT_W-1:0] m_mht_y,
    output wire [                      `SFJ_SIZES-1:0] m_mht_sat
);

  localparam integer TW = `SFJ_TOK_W;
  localparam integer NS = `SFJ_SIZES;
  localparam integer NSLOT = `SFJ_SLOTS;
  localparam integer JW = `SFJ_JET_W;
  localparam integer ETW = `SFJ_JET_ET_W;
  localparam integer XW = `SFJ_XNUM_W;
  localparam integer COL_W = `SFJ_COL_W;
  localparam integer COLS = `SFJ_CORE_COLS;
  localparam integer CORE_FIRST = `SFJ_CORE_FIRST;
  localparam integer CSW = `SFJ_MHT_COLSUM_W;
  localparam integer CW = `SFJ_MHT_COEF_W;
  localparam integer VW = `SFJ_MHT_W;
  localparam integer GROUP_W = 4;
  localparam [GROUP_W-1:0] FIRST_GROUP = 4'd0;
  localparam [GROUP_W-1:0] LAST_GROUP = 4'd9;

  // Two columns a clock through four multipliers per size
  localparam integer PAIRS = COLS / 2;
  localparam integer PAIR_W = 3;
  localparam [PAIR_W-1:0] LAST_PAIR = 3'd7;
  localparam integer MULTS = 4;
  localparam integer ROWS = CW;
  localparam integer STEPS = ROWS - 2;
  localparam integer POOL = ROWS + 2 * STEPS;

  // Active configuration
  // The thresholds are held in copies, each read by a quarter of the jets,
  // and marked keep, because synthesis merges them with the copy of the tx
  // sums, and the merged register drove every comparison of both units.
  localparam integer THR_COPIES = 4;
  localparam integer COPY_JETS = NSLOT / THR_COPIES;
  (* keep *)reg  [THR_COPIES*NS*ETW-1:0] sum_thr_reg;
  wire                         thr_load;
  reg  [ `SFJ_MHT_TABLE_W-1:0] cos_reg;
  reg  [ `SFJ_MHT_TABLE_W-1:0] sin_reg;
  wire                         table_load;

  // Column sums
  reg  [               TW-1:0] select_tok_reg;
  reg  [    NS*COLS*NSLOT-1:0] match_reg;
  reg  [    NS*COLS*NSLOT-1:0] low_reg;
  reg  [     NS*NSLOT*ETW-1:0] et_reg;
  reg  [               NS-1:0] select_sat_reg;
  reg  [               TW-1:0] pick_tok_reg;
  reg  [      NS*COLS*ETW-1:0] first_et_reg;
  reg  [      NS*COLS*ETW-1:0] second_et_reg;
  reg  [               NS-1:0] pick_sat_reg;
  reg                          group_first_reg;
  reg                          group_last_reg;
  reg  [      NS*COLS*CSW-1:0] colsum_reg;
  reg  [      NS*COLS*CSW-1:0] colsum_next;
  reg  [               NS-1:0] sat_reg;
  wire [               NS-1:0] sat_next;

  // Copy of the finished crossing
  wire                         copy_load;
  reg  [      NS*COLS*CSW-1:0] copy_colsum_reg;
  reg  [               NS-1:0] copy_sat_reg;
  reg  [               TW-1:0] copy_tok_reg;

  // Read control
  reg                          read_reg;
  reg  [           PAIR_W-1:0] read_index_reg;
  reg                          operand_valid_reg;
  reg  [           PAIR_W-1:0] operand_index_reg;
  reg                          row_valid_reg;
  reg  [           PAIR_W-1:0] row_index_reg;
  reg                          product_valid_reg;
  reg  [           PAIR_W-1:0] product_index_reg;
  wire                         vector_first;
  wire                         vector_last;

  // Products and vector sums
  reg  [         NS*2*CSW-1:0] operand_colsum;
  reg  [         NS*2*CSW-1:0] operand_colsum_reg;
  reg  [         MULTS*CW-1:0] operand_coef;
  reg  [         MULTS*CW-1:0] operand_coef_reg;
  reg  [      NS*MULTS*VW-1:0] row_sum_reg;
  reg  [      NS*MULTS*VW-1:0] row_carry_reg;
  reg  [      NS*MULTS*VW-1:0] product_reg;
  reg  [          NS*2*VW-1:0] vector_reg;
  wire [          NS*2*VW-1:0] vector_next;

  // Result
  reg  [               XW-1:0] result_xnum_reg;
  reg  [            NS*VW-1:0] result_x_reg;
  reg  [            NS*VW-1:0] result_y_reg;
  reg  [               NS-1:0] result_sat_reg;

  // Add with a parallel prefix carry
  // The synthesis maps a plain addition to a ripple chain, which is too slow
  // for the column, product and vector sums.
  function automatic [VW-1:0] prefix_add;
    input [VW-1:0] first;
    input [VW-1:0] second;
    input carry_in;
    integer distance;
    integer bit_index;
    reg [VW-1:0] half_sum;
    reg [VW-1:0] carry_generate;
    reg [VW-1:0] carry_propagate;
    begin
      half_sum = first ^ second;
      carry_generate = first & second;
      carry_propagate = half_sum;
      carry_generate[0] = carry_generate[0] | (carry_propagate[0] & carry_in);
      for (distance = 1; distance < VW; distance = distance * 2) begin
        for (bit_index = VW - 1; bit_index >= distance; bit_index = bit_index - 1) begin
          carry_generate[bit_index] = carry_generate[bit_index] |
              (carry_propagate[bit_index] & carry_generate[bit_index-distance]);
          carry_propagate[bit_index] = carry_propagate[bit_index] &
              carry_propagate[bit_index-distance];
        end
      end
      prefix_add = half_sum ^ {carry_generate[VW-2:0], carry_in};
    end
  endfunction

  // Compare with a parallel prefix carry
  // The carry out of first + ~second + 1 is set when first is at least
  // second. A plain comparison maps to a ripple chain as an addition does.
  function automatic at_least;
    input [ETW-1:0] first;
    input [ETW-1:0] second;
    integer distance;
    integer bit_index;
    reg [ETW-1:0] carry_generate;
    reg [ETW-1:0] carry_propagate;
    begin
      carry_generate = first & ~second;
      carry_propagate = ~(first ^ second);
      carry_generate[0] = carry_generate[0] | carry_propagate[0];
      for (distance = 1; distance < ETW; distance = distance * 2) begin
        for (bit_index = ETW - 1; bit_index >= distance; bit_index = bit_index - 1) begin
          carry_generate[bit_index] = carry_generate[bit_index] |
              (carry_propagate[bit_index] & carry_generate[bit_index-distance]);
          carry_propagate[bit_index] = carry_propagate[bit_index] &
              carry_propagate[bit_index-distance];
        end
      end
      at_least = carry_generate[ETW-1];
    end
  endfunction

  // Find the lowest set bit with a parallel prefix OR
  function automatic [NSLOT-1:0] lowest_one;
    input [NSLOT-1:0] bits;
    integer distance;
    integer bit_index;
    reg [NSLOT-1:0] below;
    begin
      below = {bits[NSLOT-2:0], 1'b0};
      for (distance = 1; distance < NSLOT; distance = distance * 2) begin
        for (bit_index = NSLOT - 1; bit_index >= distance; bit_index = bit_index - 1) begin
          below[bit_index] = below[bit_index] | below[bit_index-distance];
        end
      end
      lowest_one = bits & ~below;
    end
  endfunction

  // Load the sum thresholds with the swapping crossing
  // This is the load of the tx sums, so that both count the same jets.
  assign thr_load = s_cal_tok[`SFJ_TOK_VALID] & s_cal_tok[`SFJ_TOK_FIRST] &
      s_cal_tok[`SFJ_TOK_SWAP];

  always @(posedge clk) begin
    if (!rst_n) begin
      sum_thr_reg <= {(THR_COPIES * NS * ETW) {1'b0}};
    end else if (thr_load) begin
      sum_thr_reg <= {THR_COPIES{s_cfg_sum_thr}};
    end
  end

  // Mark the counted jets of each column and the lowest of them
  // A jet counts only beside a group token, so that the jets of slots
  // without a group, unknown after a reset, never reach the sums. The
  // lowest match is found here, because the pick behind it fans each one-hot
  // line out to a whole ET and missed the clock with the search in front.
  genvar s;
  genvar i;
  genvar c;
  generate
    for (s = 0; s < NS; s = s + 1) begin : g_select
      wire [     NSLOT-1:0] counted;
      wire [     NSLOT-1:0] sat;
      wire [COLS*NSLOT-1:0] match;

      for (i = 0; i < NSLOT; i = i + 1) begin : g_jet
        wire [ JW-1:0] jet;
        wire [ETW-1:0] et;
        wire           passed;
        assign jet = s_cal_jet[(s*NSLOT+i)*JW+:JW];
        assign et = jet[`SFJ_JET_ETF];
        assign passed = at_least(et, sum_thr_reg[((i/COPY_JETS)*NS+s)*ETW+:ETW]);

        assign counted[i] = s_cal_tok[`SFJ_TOK_GVALID] & jet[`SFJ_JET_VALID] & passed;
        assign sat[i] = counted[i] & jet[`SFJ_JET_SAT];

        for (c = 0; c < COLS; c = c + 1) begin : g_col
          localparam integer COLUMN = CORE_FIRST + c;
          assign match[c*NSLOT+i] = counted[i] & (jet[`SFJ_JET_COL] == COLUMN[COL_W-1:0]);
        end

        always @(posedge clk) begin
          et_reg[(s*NSLOT+i)*ETW+:ETW] <= et;
        end
      end

      for (c = 0; c < COLS; c = c + 1) begin : g_mark
        always @(posedge clk) begin
          match_reg[(s*COLS+c)*NSLOT+:NSLOT] <= match[c*NSLOT+:NSLOT];
          low_reg[(s*COLS+c)*NSLOT+:NSLOT]   <= lowest_one(match[c*NSLOT+:NSLOT]);
        end
      end

      // Flag a counted saturated jet
      always @(posedge clk) begin
        select_sat_reg[s] <= |sat;
      end
    end
  endgenerate

  // Pick the two jets of each column
  // A group holds at most two counted jets of a size in one column, so the
  // lowest match and the rest are each a single jet.
  generate
    for (s = 0; s < NS; s = s + 1) begin : g_pick
      for (c = 0; c < COLS; c = c + 1) begin : g_col
        wire [NSLOT-1:0] match;
        wire [NSLOT-1:0] low;
        wire [NSLOT-1:0] rest;
        reg  [  ETW-1:0] first_et;
        reg  [  ETW-1:0] second_et;
        assign match = match_reg[(s*COLS+c)*NSLOT+:NSLOT];
        assign low   = low_reg[(s*COLS+c)*NSLOT+:NSLOT];
        assign rest  = match & ~low;

        always @* begin : pick
          integer k;
          first_et  = {ETW{1'b0}};
          second_et = {ETW{1'b0}};
          for (k = 0; k < NSLOT; k = k + 1) begin
            first_et  = first_et | ({ETW{low[k]}} & et_reg[(s*NSLOT+k)*ETW+:ETW]);
            second_et = second_et | ({ETW{rest[k]}} & et_reg[(s*NSLOT+k)*ETW+:ETW]);
          end
        end

        always @(posedge clk) begin
          first_et_reg[(s*COLS+c)*ETW+:ETW]  <= first_et;
          second_et_reg[(s*COLS+c)*ETW+:ETW] <= second_et;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    pick_sat_reg <= select_sat_reg;
  end

  // Add the group to the column sums
  // The group flags are decoded a clock ahead, because the clear fans out to
  // every column sum.
  always @(posedge clk) begin
    if (!rst_n) begin
      group_first_reg <= 1'b0;
      group_last_reg  <= 1'b0;
    end else begin
      group_first_reg <= select_tok_reg[`SFJ_TOK_VALID] & select_tok_reg[`SFJ_TOK_GVALID] &
          (select_tok_reg[`SFJ_TOK_GROUP] == FIRST_GROUP);
      group_last_reg <= select_tok_reg[`SFJ_TOK_VALID] & select_tok_reg[`SFJ_TOK_GVALID] &
          (select_tok_reg[`SFJ_TOK_GROUP] == LAST_GROUP);
    end
  end

  always @* begin : accumulate
    integer k;
    reg [CSW-1:0] base;
    reg [CSW-1:0] first;
    reg [CSW-1:0] second;
    reg [VW-1:0] sum_row;
    reg [VW-1:0] carry_row;
    reg [VW-1:0] total;
    for (k = 0; k < NS * COLS; k = k + 1) begin
      base = group_first_reg ? {CSW{1'b0}} : colsum_reg[k*CSW+:CSW];
      first = {{(CSW - ETW) {1'b0}}, first_et_reg[k*ETW+:ETW]};
      second = {{(CSW - ETW) {1'b0}}, second_et_reg[k*ETW+:ETW]};
      sum_row = {{(VW - CSW) {1'b0}}, base ^ first ^ second};
      carry_row = {
        {(VW - CSW) {1'b0}},
        (base[CSW-2:0] & first[CSW-2:0]) |
          (base[CSW-2:0] & second[CSW-2:0]) | (first[CSW-2:0] & second[CSW-2:0]),
        1'b0
      };
      total = prefix_add(sum_row, carry_row, 1'b0);
      colsum_next[k*CSW+:CSW] = total[CSW-1:0];
    end
  end

  assign sat_next = (group_first_reg ? {NS{1'b0}} : sat_reg) | pick_sat_reg;

  always @(posedge clk) begin
    if (pick_tok_reg[`SFJ_TOK_GVALID]) begin
      colsum_reg <= colsum_next;
      sat_reg    <= sat_next;
    end
  end

  // Copy the crossing and load its tables
  // The tables load with the copy, so the products of the crossing before
  // still use the old tables and every crossing uses one table set.
  assign copy_load  = group_last_reg;
  assign table_load = copy_load & pick_tok_reg[`SFJ_TOK_SWAP];

  always @(posedge clk) begin
    if (copy_load) begin
      copy_colsum_reg <= colsum_next;
      copy_sat_reg    <= sat_next;
      copy_tok_reg    <= pick_tok_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cos_reg <= {`SFJ_MHT_TABLE_W{1'b0}};
      sin_reg <= {`SFJ_MHT_TABLE_W{1'b0}};
    end else if (table_load) begin
      cos_reg <= s_cfg_mht_cos;
      sin_reg <= s_cfg_mht_sin;
    end
  end

  // Step through the column pairs of the copy
  always @(posedge clk) begin
    if (!rst_n) begin
      read_reg          <= 1'b0;
      read_index_reg    <= {PAIR_W{1'b0}};
      operand_valid_reg <= 1'b0;
      operand_index_reg <= {PAIR_W{1'b0}};
      row_valid_reg     <= 1'b0;
      row_index_reg     <= {PAIR_W{1'b0}};
      product_valid_reg <= 1'b0;
      product_index_reg <= {PAIR_W{1'b0}};
    end else begin
      if (copy_load) begin
        read_reg       <= 1'b1;
        read_index_reg <= {PAIR_W{1'b0}};
      end else if (read_reg) begin
        read_reg       <= read_index_reg != LAST_PAIR;
        read_index_reg <= read_index_reg + 1'b1;
      end
      operand_valid_reg <= read_reg;
      operand_index_reg <= read_index_reg;
      row_valid_reg     <= operand_valid_reg;
      row_index_reg     <= operand_index_reg;
      product_valid_reg <= row_valid_reg;
      product_index_reg <= row_index_reg;
    end
  end

  // Read two columns of every size and their coefficients
  always @* begin : read_pair
    integer pair;
    integer k;
    integer size;
    operand_colsum = {(NS * 2 * CSW) {1'b0}};
    operand_coef   = {(MULTS * CW) {1'b0}};
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin
      if (read_index_reg == pair[PAIR_W-1:0]) begin
        for (k = 0; k < 2; k = k + 1) begin
          for (size = 0; size < NS; size = size + 1) begin
            operand_colsum[(2*size+k)*CSW+:CSW] = copy_colsum_reg[(size*COLS+2*pair+k)*CSW+:CSW];
          end
          operand_coef[k*CW+:CW]     = cos_reg[(2*pair+k)*CW+:CW];
          operand_coef[(2+k)*CW+:CW] = sin_reg[(2*pair+k)*CW+:CW];
        end
      end
    end
  end

  always @(posedge clk) begin
    operand_colsum_reg <= operand_colsum;
    operand_coef_reg   <= operand_coef;
  end

  // Multiply each column sum by its coefficient
  // The column sum is unsigned and the coefficient signed, so the row of the
  // coefficient's sign bit is subtracted. It is inverted here, and its +1
  // goes into the free lowest bit of the carry row. The rows are as wide as
  // the vector sums, so the product needs no sign extension.
  genvar m;
  generate
    for (s = 0; s < NS; s = s + 1) begin : g_mult
      for (m = 0; m < MULTS; m = m + 1) begin : g_product
        wire [CSW-1:0] colsum;
        wire [ CW-1:0] coef;
        wire [ VW-1:0] wide_colsum;
        reg  [ VW-1:0] sum_row;
        reg  [ VW-1:0] carry_row;
        assign colsum = operand_colsum_reg[(2*s+m%2)*CSW+:CSW];
        assign coef = operand_coef_reg[m*CW+:CW];
        assign wide_colsum = {{(VW - CSW) {1'b0}}, colsum};

        // Reduce the partial products to two rows
        always @* begin : reduce
          integer k;
          reg [POOL*VW-1:0] pool;
          reg [VW-1:0] first;
          reg [VW-1:0] second;
          reg [VW-1:0] third;
          pool = {(POOL * VW) {1'b0}};
          for (k = 0; k < ROWS - 1; k = k + 1) begin
            pool[k*VW+:VW] = coef[k] ? (wide_colsum << k) : {VW{1'b0}};
          end
          pool[(ROWS-1)*VW+:VW] = coef[CW-1] ? ~(wide_colsum << (CW - 1)) : {VW{1'b0}};
          for (k = 0; k < STEPS; k = k + 1) begin
            first = pool[(3*k)*VW+:VW];
            second = pool[(3*k+1)*VW+:VW];
            third = pool[(3*k+2)*VW+:VW];
            pool[(ROWS+2*k)*VW+:VW] = first ^ second ^ third;
            pool[(ROWS+2*k+1)*VW+:VW] = {
              (first[VW-2:0] & second[VW-2:0]) | (first[VW-2:0] & third[VW-2:0]) |
                  (second[VW-2:0] & third[VW-2:0]),
              1'b0
            };
          end
          sum_row   = pool[(POOL-2)*VW+:VW];
          carry_row = pool[(POOL-1)*VW+:VW] | {{(VW - 1) {1'b0}}, coef[CW-1]};
        end

        always @(posedge clk) begin
          row_sum_reg[(s*MULTS+m)*VW+:VW]   <= sum_row;
          row_carry_reg[(s*MULTS+m)*VW+:VW] <= carry_row;
        end

        // Add the two rows
        always @(posedge clk) begin
          product_reg[(s*MULTS+m)*VW+:VW] <=
              prefix_add(row_sum_reg[(s*MULTS+m)*VW+:VW], row_carry_reg[(s*MULTS+m)*VW+:VW], 1'b0);
        end
      end
    end
  endgenerate

  // Subtract the products of a pair from the vector sums
  // The three rows meet in carry-save form, and the two +1 of the negations
  // go into the free lowest bit of the carry row and the carry input.
  assign vector_first = product_index_reg == {PAIR_W{1'b0}};
  assign vector_last  = product_valid_reg & (product_index_reg == LAST_PAIR);

  genvar a;
  generate
    for (s = 0; s < NS; s = s + 1) begin : g_vector
      for (a = 0; a < 2; a = a + 1) begin : g_axis
        wire [VW-1:0] base;
        wire [VW-1:0] first;
        wire [VW-1:0] second;
        wire [VW-1:0] sum_row;
        wire [VW-1:0] carry_row;
        assign base = vector_first ? {VW{1'b0}} : vector_reg[(2*s+a)*VW+:VW];
        assign first = ~product_reg[(s*MULTS+2*a)*VW+:VW];
        assign second = ~product_reg[(s*MULTS+2*a+1)*VW+:VW];
        assign sum_row = base ^ first ^ second;
        assign carry_row = {
          (base[VW-2:0] & first[VW-2:0]) | (base[VW-2:0] & second[VW-2:0]) |
              (first[VW-2:0] & second[VW-2:0]),
          1'b1
        };
        assign vector_next[(2*s+a)*VW+:VW] = prefix_add(sum_row, carry_row, 1'b1);
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (product_valid_reg) begin
      vector_reg <= vector_next;
    end
  end

  // Hold the result until the next crossing's
  always @(posedge clk) begin : store_result
    integer size;
    if (!rst_n) begin
      result_xnum_reg <= {XW{1'b0}};
      result_x_reg    <= {(NS * VW) {1'b0}};
      result_y_reg    <= {(NS * VW) {1'b0}};
      result_sat_reg  <= {NS{1'b0}};
    end else if (vector_last) begin
      result_xnum_reg <= copy_tok_reg[`SFJ_TOK_XNUM];
      for (size = 0; size < NS; size = size + 1) begin
        result_x_reg[size*VW+:VW] <= vector_next[(2*size)*VW+:VW];
        result_y_reg[size*VW+:VW] <= vector_next[(2*size+1)*VW+:VW];
      end
      result_sat_reg <= copy_sat_reg;
    end
  end

  // Register the tokens
  always @(posedge clk) begin
    if (!rst_n) begin
      select_tok_reg <= {TW{1'b0}};
      pick_tok_reg   <= {TW{1'b0}};
    end else begin
      select_tok_reg <= s_cal_tok;
      pick_tok_reg   <= select_tok_reg;
    end
  end

  assign m_mht_xnum = result_xnum_reg;
  assign m_mht_x = result_x_reg;
  assign m_mht_y = result_y_reg;
  assign m_mht_sat = result_sat_reg;

endmodule
