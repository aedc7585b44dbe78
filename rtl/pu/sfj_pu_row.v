// Pileup row density
`include "sfj_defs.vh"

module sfj_pu_row (
    input  wire                           clk,
    input  wire [`SFJ_COLS*`SFJ_ET_W-1:0] s_et,
    input  wire [          `SFJ_ET_W-1:0] s_cap,
    output wire [         `SFJ_RHO_W-1:0] m_rho
);

  localparam integer ETW = `SFJ_ET_W;
  localparam integer TOWERS = `SFJ_COLS;
  localparam integer HALF_TOWERS = TOWERS / 2;
  localparam integer COUNT_W = 5;
  localparam integer HALF_COUNT_W = 4;
  localparam integer HALF_SUM_W = ETW + 4;
  localparam integer SUM_W = ETW + 5;
  localparam integer RECIP_W = `SFJ_RECIP_W;
  localparam integer RHO_W = `SFJ_RHO_W;
  localparam integer DROP = `SFJ_RECIP_FRAC - `SFJ_PU_FRAC;
  localparam integer PRODUCT_W = RHO_W + DROP;
  localparam integer POOL = 3 * SUM_W - 4;

  reg  [    TOWERS*ETW-1:0] kept_reg;
  reg  [    TOWERS*ETW-1:0] kept_next;
  reg  [        TOWERS-1:0] below_reg;
  reg  [        TOWERS-1:0] below_next;
  reg  [  2*HALF_SUM_W-1:0] half_sum_reg;
  reg  [  2*HALF_SUM_W-1:0] half_sum_next;
  reg  [2*HALF_COUNT_W-1:0] half_count_reg;
  reg  [2*HALF_COUNT_W-1:0] half_count_next;
  reg  [         SUM_W-1:0] sum_reg;
  wire [         SUM_W-1:0] sum_next;
  wire [       COUNT_W-1:0] count_next;
  reg  [       RECIP_W-1:0] recip_reg;
  wire [       RECIP_W-1:0] recip;
  reg  [     PRODUCT_W-1:0] sum_row;
  reg  [     PRODUCT_W-1:0] carry_row;
  reg  [     PRODUCT_W-1:0] sum_row_reg;
  reg  [     PRODUCT_W-1:0] carry_row_reg;
  wire [     PRODUCT_W-1:0] product;
  reg  [         RHO_W-1:0] rho_reg;

  // Add with a parallel prefix carry
  // The synthesis maps a plain addition to a ripple chain, which is too slow
  // at this width.
  function automatic [PRODUCT_W-1:0] prefix_add;
    input [PRODUCT_W-1:0] first;
    input [PRODUCT_W-1:0] second;
    input carry_in;
    integer distance;
    integer bit_index;
    reg [PRODUCT_W-1:0] half_sum;
    reg [PRODUCT_W-1:0] carry_generate;
    reg [PRODUCT_W-1:0] carry_propagate;
    begin
      half_sum = first ^ second;
      carry_generate = first & second;
      carry_propagate = half_sum;
      carry_generate[0] = carry_generate[0] | (carry_propagate[0] & carry_in);
      for (distance = 1; distance < PRODUCT_W; distance = distance * 2) begin
        for (bit_index = PRODUCT_W - 1; bit_index >= distance; bit_index = bit_index - 1) begin
          carry_generate[bit_index] = carry_generate[bit_index] |
              (carry_propagate[bit_index] & carry_generate[bit_index-distance]);
          carry_propagate[bit_index] = carry_propagate[bit_index] &
              carry_propagate[bit_index-distance];
        end
      end
      prefix_add = half_sum ^ {carry_generate[PRODUCT_W-2:0], carry_in};
    end
  endfunction

  // Keep towers below the cap
  // The compare has a clock of its own, because the cap fans out to every
  // tower of the group.
  always @* begin : keep_step
    integer i;
    reg [ETW:0] diff;
    for (i = 0; i < TOWERS; i = i + 1) begin
      diff = {1'b0, s_et[i*ETW+:ETW]} - {1'b0, s_cap};
      kept_next[i*ETW+:ETW] = diff[ETW] ? s_et[i*ETW+:ETW] : {ETW{1'b0}};
      below_next[i] = diff[ETW];
    end
  end

  // Add each half row
  always @* begin : half_step
    integer h;
    integer i;
    reg [HALF_SUM_W-1:0] sum;
    reg [HALF_COUNT_W-1:0] count;
    for (h = 0; h < 2; h = h + 1) begin
      sum   = {HALF_SUM_W{1'b0}};
      count = {HALF_COUNT_W{1'b0}};
      for (i = 0; i < HALF_TOWERS; i = i + 1) begin
        sum   = sum + {{(HALF_SUM_W - ETW) {1'b0}}, kept_reg[(h*HALF_TOWERS+i)*ETW+:ETW]};
        count = count + {{(HALF_COUNT_W - 1) {1'b0}}, below_reg[h*HALF_TOWERS+i]};
      end
      half_sum_next[h*HALF_SUM_W+:HALF_SUM_W] = sum;
      half_count_next[h*HALF_COUNT_W+:HALF_COUNT_W] = count;
    end
  end

  // Add the halves into the row sum and count
  assign sum_next = {1'b0, half_sum_reg[0+:HALF_SUM_W]} +
      {1'b0, half_sum_reg[HALF_SUM_W+:HALF_SUM_W]};
  assign count_next = {1'b0, half_count_reg[0+:HALF_COUNT_W]} +
      {1'b0, half_count_reg[HALF_COUNT_W+:HALF_COUNT_W]};

  // Look up the reciprocal
  sfj_pu_recip u_recip (
      .s_count(count_next),
      .m_recip(recip)
  );

  // Reduce the partial products to two rows
  // Carry-save adders take three rows into two with no carry chain, and the
  // one full addition waits for the next clock. Rows are cut to the product
  // width, which holds every density because a tower below the cap is at
  // most 1022.
  always @* begin : reduce
    integer k;
    reg [POOL*PRODUCT_W-1:0] pool;
    reg [PRODUCT_W-1:0] first;
    reg [PRODUCT_W-1:0] second;
    reg [PRODUCT_W-1:0] third;
    pool = {(POOL * PRODUCT_W) {1'b0}};
    for (k = 0; k < SUM_W; k = k + 1) begin
      pool[k*PRODUCT_W+:PRODUCT_W] = sum_reg[k] ?
          ({{(PRODUCT_W - RECIP_W) {1'b0}}, recip_reg} << k) : {PRODUCT_W{1'b0}};
    end
    for (k = 0; k < SUM_W - 2; k = k + 1) begin
      first = pool[(3*k)*PRODUCT_W+:PRODUCT_W];
      second = pool[(3*k+1)*PRODUCT_W+:PRODUCT_W];
      third = pool[(3*k+2)*PRODUCT_W+:PRODUCT_W];
      pool[(SUM_W+2*k)*PRODUCT_W+:PRODUCT_W] = first ^ second ^ third;
      pool[(SUM_W+2*k+1)*PRODUCT_W+:PRODUCT_W] = {
        (first[PRODUCT_W-2:0] & second[PRODUCT_W-2:0]) |
            (first[PRODUCT_W-2:0] & third[PRODUCT_W-2:0]) |
            (second[PRODUCT_W-2:0] & third[PRODUCT_W-2:0]),
        1'b0
      };
    end
    sum_row   = pool[(POOL-2)*PRODUCT_W+:PRODUCT_W];
    carry_row = pool[(POOL-1)*PRODUCT_W+:PRODUCT_W];
  end

  // Add the two rows and drop the extra fraction bits
  assign product = prefix_add(sum_row_reg, carry_row_reg, 1'b0);

  always @(posedge clk) begin
    kept_reg <= kept_next;
    below_reg <= below_next;
    half_sum_reg <= half_sum_next;
    half_count_reg <= half_count_next;
    sum_reg <= sum_next;
    recip_reg <= recip;
    sum_row_reg <= sum_row;
    carry_row_reg <= carry_row;
    rho_reg <= product[PRODUCT_W-1:DROP];
  end

  assign m_rho = rho_reg;

endmodule
