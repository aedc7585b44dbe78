// Jet calibration
`include "sfj_defs.vh"

module sfj_cal (
    input  wire                                        clk,
    input  wire                                        rst_n,
    input  wire [                      `SFJ_TOK_W-1:0] s_tok,
    input  wire [ `SFJ_SIZES*`SFJ_SLOTS*`SFJ_PS_W-1:0] s_slot,
    input  wire [           `SFJ_EDGES*`SFJ_SUM_W-1:0] s_cfg_edge,
    input  wire [          `SFJ_COEFS*`SFJ_COEF_W-1:0] s_cfg_coef,
    output wire [                      `SFJ_TOK_W-1:0] m_tok,
    output wire [`SFJ_SIZES*`SFJ_SLOTS*`SFJ_JET_W-1:0] m_jet
);

  localparam integer TW = `SFJ_TOK_W;
  localparam integer NS = `SFJ_SIZES;
  localparam integer NSLOT = `SFJ_SLOTS;
  localparam integer PSW = `SFJ_PS_W;
  localparam integer JW = `SFJ_JET_W;
  localparam integer CW = `SFJ_COEF_W;
  localparam integer EW = `SFJ_SUM_W;
  localparam integer NEDGE = `SFJ_ET_EDGES;
  localparam integer ETA_BINS = `SFJ_ETA_BINS;
  localparam integer ET_BINS = `SFJ_ET_BINS;
  localparam integer ROW_COEFS = ET_BINS * CW;
  localparam integer SIZE_COEFS = ETA_BINS * ROW_COEFS;
  localparam integer EDGE_BITS = `SFJ_EDGES * EW;
  localparam integer COEF_BITS = `SFJ_COEFS * CW;
  localparam [EW-1:0] EDGE_RESET = 17'h1FFFF;
  localparam [CW-1:0] COEF_RESET = 12'h400;
  localparam integer GROUP_W = 4;
  localparam integer BIN_W = 3;

  // Slot fields that the jet keeps: valid, flags, column and row
  localparam integer TAG_W = `SFJ_JET_W - `SFJ_JET_ET_W;
  localparam integer UW = `SFJ_ETSUB_W;
  localparam integer PRODUCT_W = UW + CW;
  localparam integer ROW_W = PRODUCT_W;
  localparam integer PART_ROWS = 4;
  localparam integer PART_STEPS = CW - PART_ROWS;
  localparam integer POOL = CW + 2 * PART_STEPS;
  localparam integer LAST_POOL = 3 * PART_ROWS - 4;
  localparam integer SHIFT = `SFJ_PU_FRAC + `SFJ_COEF_FRAC - 1;
  localparam integer ETF_W = `SFJ_JET_ET_W;
  localparam integer HIGH_W = PRODUCT_W - SHIFT;
  localparam integer SLOTS = NS * NSLOT;
  localparam integer ADD_W = SHIFT + 1;
  localparam integer CANDIDATES = 3;
  localparam [ADD_W-1:0] TWO = 2;

  // Active configuration
  reg  [             EDGE_BITS-1:0] edge_reg;
  reg  [             COEF_BITS-1:0] coef_reg;
  wire                              cfg_load;

  // Pipeline
  reg  [                    TW-1:0] select_tok_reg;
  reg  [                    TW-1:0] part_tok_reg;
  reg  [                    TW-1:0] product_tok_reg;
  reg  [                    TW-1:0] tok_reg;
  reg  [          NS*ROW_COEFS-1:0] row_coef;
  reg  [          NS*ROW_COEFS-1:0] row_coef_reg;
  reg  [         SLOTS*ET_BINS-1:0] bin_reg;
  reg  [              SLOTS*UW-1:0] etsub_reg;
  reg  [           SLOTS*TAG_W-1:0] select_tag_reg;
  reg  [ SLOTS*PART_ROWS*ROW_W-1:0] part_row_reg;
  reg  [           SLOTS*TAG_W-1:0] part_tag_reg;
  reg  [                 SLOTS-1:0] carry_in_reg;
  reg  [                 SLOTS-1:0] round_up_reg;
  reg  [SLOTS*CANDIDATES*ETF_W-1:0] candidate_low_reg;
  reg  [      SLOTS*CANDIDATES-1:0] candidate_overflow_reg;
  reg  [           SLOTS*TAG_W-1:0] product_tag_reg;
  wire [              SLOTS*JW-1:0] jet_next;
  reg  [              SLOTS*JW-1:0] jet_reg;

  // Compare with a parallel prefix borrow
  // The synthesis maps a plain comparison to a ripple chain, which leaves
  // too little of the clock for the input delay.
  function automatic is_below;
    input [EW-1:0] first;
    input [EW-1:0] second;
    integer distance;
    integer bit_index;
    reg [EW-1:0] borrow_generate;
    reg [EW-1:0] borrow_propagate;
    begin
      borrow_generate  = ~first & second;
      borrow_propagate = ~(first ^ second);
      for (distance = 1; distance < EW; distance = distance * 2) begin
        for (bit_index = EW - 1; bit_index >= distance; bit_index = bit_index - 1) begin
          borrow_generate[bit_index] = borrow_generate[bit_index] |
              (borrow_propagate[bit_index] & borrow_generate[bit_index-distance]);
          borrow_propagate[bit_index] = borrow_propagate[bit_index] &
              borrow_propagate[bit_index-distance];
        end
      end
      is_below = borrow_generate[EW-1];
    end
  endfunction

  // Add with a parallel prefix carry
  function automatic [ADD_W-1:0] prefix_add;
    input [ADD_W-1:0] first;
    input [ADD_W-1:0] second;
    input carry_in;
    integer distance;
    integer bit_index;
    reg [ADD_W-1:0] half_sum;
    reg [ADD_W-1:0] carry_generate;
    reg [ADD_W-1:0] carry_propagate;
    begin
      half_sum = first ^ second;
      carry_generate = first & second;
      carry_propagate = half_sum;
      carry_generate[0] = carry_generate[0] | (carry_propagate[0] & carry_in);
      for (distance = 1; distance < ADD_W; distance = distance * 2) begin
        for (bit_index = ADD_W - 1; bit_index >= distance; bit_index = bit_index - 1) begin
          carry_generate[bit_index] = carry_generate[bit_index] |
              (carry_propagate[bit_index] & carry_generate[bit_index-distance]);
          carry_propagate[bit_index] = carry_propagate[bit_index] &
              carry_propagate[bit_index-distance];
        end
      end
      prefix_add = half_sum ^ {carry_generate[ADD_W-2:0], carry_in};
    end
  endfunction

  // Load the active copy with the swapping crossing
  // Its first slot carries no group, so the new values are in place before
  // the first candidate needs them.
  assign cfg_load = s_tok[`SFJ_TOK_VALID] & s_tok[`SFJ_TOK_FIRST] & s_tok[`SFJ_TOK_SWAP];

  always @(posedge clk) begin : load_config
    integer e;
    if (!rst_n) begin
      for (e = 0; e < `SFJ_EDGES; e = e + 1) begin
        edge_reg[e*EW+:EW] <= EDGE_RESET;
      end
      for (e = 0; e < `SFJ_COEFS; e = e + 1) begin
        coef_reg[e*CW+:CW] <= COEF_RESET;
      end
    end else if (cfg_load) begin
      edge_reg <= s_cfg_edge;
      coef_reg <= s_cfg_coef;
    end
  end

  // Select the coefficient row of the group
  genvar s;
  generate
    for (s = 0; s < NS; s = s + 1) begin : g_row
      always @* begin : pick_row
        integer b;
        reg [GROUP_W-1:0] eta;
        row_coef[s*ROW_COEFS+:ROW_COEFS] = {ROW_COEFS{1'b0}};
        for (b = 0; b < ETA_BINS; b = b + 1) begin
          eta = b[GROUP_W-1:0];
          if (s_tok[`SFJ_TOK_GROUP] == eta) begin
            row_coef[s*ROW_COEFS+:ROW_COEFS] = coef_reg[s*SIZE_COEFS+b*ROW_COEFS+:ROW_COEFS];
          end
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    row_coef_reg <= row_coef;
  end

  // Compare the window sum with the edges of its size
  genvar i;
  generate
    for (i = 0; i < SLOTS; i = i + 1) begin : g_slot
      localparam integer SIZE = i / NSLOT;
      wire [PSW-1:0] record;
      wire [ EW-1:0] sum;
      assign record = s_slot[i*PSW+:PSW];
      assign sum = record[`SFJ_CS_SUM];

      // Count the edges passed and decode the ET bin
      // The bin is decoded ahead of its register, so the next clock has only
      // the coefficient pick in front of the carry-save adders.
      always @(posedge clk) begin : compare_edges
        integer e;
        integer b;
        reg [BIN_W-1:0] et_bin;
        reg [BIN_W-1:0] bin;
        et_bin = {BIN_W{1'b0}};
        for (e = 0; e < NEDGE; e = e + 1) begin
          et_bin = et_bin + {{(BIN_W - 1) {1'b0}}, ~is_below(sum, edge_reg[(SIZE*NEDGE+e)*EW+:EW])};
        end
        for (b = 0; b < ET_BINS; b = b + 1) begin
          bin = b[BIN_W-1:0];
          bin_reg[i*ET_BINS+b] <= et_bin == bin;
        end
        etsub_reg[i*UW+:UW] <= record[`SFJ_PS_ETSUB];
        select_tag_reg[i*TAG_W+:TAG_W] <= record[TAG_W-1:0];
      end

      // Pick the coefficient
      reg [CW-1:0] coef;
      always @* begin : pick_coef
        integer b;
        coef = {CW{1'b0}};
        for (b = 0; b < ET_BINS; b = b + 1) begin
          coef = coef | ({CW{bin_reg[i*ET_BINS+b]}} & row_coef_reg[SIZE*ROW_COEFS+b*CW+:CW]);
        end
      end

      // Reduce the partial products to four rows
      // Carry-save adders take three rows into two with no carry chain. The
      // last two steps wait for the next clock, because the coefficient pick
      // drives every partial product and leaves too little time for them.
      wire [UW-1:0] etsub;
      reg [PART_ROWS*ROW_W-1:0] part_row;
      assign etsub = etsub_reg[i*UW+:UW];

      always @* begin : reduce
        integer k;
        reg [POOL*ROW_W-1:0] pool;
        reg [ROW_W-1:0] first;
        reg [ROW_W-1:0] second;
        reg [ROW_W-1:0] third;
        pool = {(POOL * ROW_W) {1'b0}};
        for (k = 0; k < CW; k = k + 1) begin
          pool[k*ROW_W+:ROW_W] = coef[k] ? ({{CW{1'b0}}, etsub} << k) : {ROW_W{1'b0}};
        end
        for (k = 0; k < PART_STEPS; k = k + 1) begin
          first = pool[(3*k)*ROW_W+:ROW_W];
          second = pool[(3*k+1)*ROW_W+:ROW_W];
          third = pool[(3*k+2)*ROW_W+:ROW_W];
          pool[(CW+2*k)*ROW_W+:ROW_W] = first ^ second ^ third;
          pool[(CW+2*k+1)*ROW_W+:ROW_W] = {
            (first[ROW_W-2:0] & second[ROW_W-2:0]) | (first[ROW_W-2:0] & third[ROW_W-2:0]) |
                (second[ROW_W-2:0] & third[ROW_W-2:0]),
            1'b0
          };
        end
        part_row = pool[(3*PART_STEPS)*ROW_W+:PART_ROWS*ROW_W];
      end

      always @(posedge clk) begin
        part_row_reg[i*PART_ROWS*ROW_W+:PART_ROWS*ROW_W] <= part_row;
      end

      // Finish the reduction to two rows
      reg [ROW_W-1:0] sum_row;
      reg [ROW_W-1:0] carry_row;

      always @* begin : finish
        integer k;
        reg [LAST_POOL*ROW_W-1:0] pool;
        reg [ROW_W-1:0] first;
        reg [ROW_W-1:0] second;
        reg [ROW_W-1:0] third;
        pool = {(LAST_POOL * ROW_W) {1'b0}};
        pool[0+:PART_ROWS*ROW_W] = part_row_reg[i*PART_ROWS*ROW_W+:PART_ROWS*ROW_W];
        for (k = 0; k < PART_ROWS - 2; k = k + 1) begin
          first = pool[(3*k)*ROW_W+:ROW_W];
          second = pool[(3*k+1)*ROW_W+:ROW_W];
          third = pool[(3*k+2)*ROW_W+:ROW_W];
          pool[(PART_ROWS+2*k)*ROW_W+:ROW_W] = first ^ second ^ third;
          pool[(PART_ROWS+2*k+1)*ROW_W+:ROW_W] = {
            (first[ROW_W-2:0] & second[ROW_W-2:0]) | (first[ROW_W-2:0] & third[ROW_W-2:0]) |
                (second[ROW_W-2:0] & third[ROW_W-2:0]),
            1'b0
          };
        end
        sum_row   = pool[(LAST_POOL-2)*ROW_W+:ROW_W];
        carry_row = pool[(LAST_POOL-1)*ROW_W+:ROW_W];
      end

      // Add the fraction bits of the two rows
      wire [ADD_W-1:0] fraction;
      wire             odd;
      assign fraction = prefix_add({1'b0, sum_row[SHIFT-1:0]}, {1'b0, carry_row[SHIFT-1:0]}, 1'b0);

      // Decide the rounding increment
      // The tie case needs the parity of the integer part, which is the XOR
      // of the lowest bits and the carry from the fraction.
      assign odd = sum_row[SHIFT] ^ carry_row[SHIFT] ^ fraction[SHIFT];

      // Add the integer bits for each increment
      // The carry of the fraction and the rounding add 0, 1 or 2 to the
      // integer bits. All three sums and their overflow are formed here,
      // beside the fraction adder, so the next clock only selects and
      // saturates.
      wire [           ADD_W-1:0] high_first;
      wire [           ADD_W-1:0] high_second;
      wire [           ADD_W-1:0] two_first;
      wire [           ADD_W-1:0] two_second;
      wire [CANDIDATES*ADD_W-1:0] candidate;
      reg  [CANDIDATES*ETF_W-1:0] candidate_low;
      reg  [      CANDIDATES-1:0] candidate_overflow;
      assign high_first = {{(ADD_W - HIGH_W) {1'b0}}, sum_row[SHIFT+:HIGH_W]};
      assign high_second = {{(ADD_W - HIGH_W) {1'b0}}, carry_row[SHIFT+:HIGH_W]};
      assign two_first = high_first ^ high_second ^ TWO;
      assign two_second = {
        (high_first[ADD_W-2:0] & high_second[ADD_W-2:0]) |
            ((high_first[ADD_W-2:0] | high_second[ADD_W-2:0]) & TWO[ADD_W-2:0]),
        1'b0
      };
      assign candidate[0+:ADD_W] = prefix_add(high_first, high_second, 1'b0);
      assign candidate[ADD_W+:ADD_W] = prefix_add(high_first, high_second, 1'b1);
      assign candidate[2*ADD_W+:ADD_W] = prefix_add(two_first, two_second, 1'b0);

      // Split each sum at the ET field
      always @* begin : split
        integer k;
        reg [ADD_W-1:0] total;
        for (k = 0; k < CANDIDATES; k = k + 1) begin
          total = candidate[k*ADD_W+:ADD_W];
          candidate_overflow[k] = |total[ADD_W-1:ETF_W];
          candidate_low[k*ETF_W+:ETF_W] = total[ETF_W-1:0];
        end
      end

      always @(posedge clk) begin
        carry_in_reg[i] <= fraction[SHIFT];
        round_up_reg[i] <= fraction[SHIFT-1] & (odd | (|fraction[SHIFT-2:0]));
        candidate_low_reg[i*CANDIDATES*ETF_W+:CANDIDATES*ETF_W] <= candidate_low;
        candidate_overflow_reg[i*CANDIDATES+:CANDIDATES] <= candidate_overflow;
      end

      // Select the sum of the increment and saturate
      wire                  carry_in;
      wire                  round_up;
      wire [CANDIDATES-1:0] pick;
      reg  [     ETF_W-1:0] low;
      reg                   overflow;
      wire [     ETF_W-1:0] etf;
      wire [     TAG_W-1:0] tag;
      assign carry_in = carry_in_reg[i];
      assign round_up = round_up_reg[i];
      assign pick = {carry_in & round_up, carry_in ^ round_up, ~(carry_in | round_up)};

      always @* begin : select
        integer k;
        low = {ETF_W{1'b0}};
        overflow = 1'b0;
        for (k = 0; k < CANDIDATES; k = k + 1) begin
          low = low | ({ETF_W{pick[k]}} & candidate_low_reg[(i*CANDIDATES+k)*ETF_W+:ETF_W]);
          overflow = overflow | (pick[k] & candidate_overflow_reg[i*CANDIDATES+k]);
        end
      end

      assign etf = overflow ? `SFJ_JET_ET_MAX : low;

      assign tag = product_tag_reg[i*TAG_W+:TAG_W];
      assign jet_next[i*JW+:JW] = tag[`SFJ_JET_VALID] ?
          {etf, tag[TAG_W-1:`SFJ_JET_BAD], tag[`SFJ_JET_SAT] | overflow, 1'b1} : {JW{1'b0}};
    end
  endgenerate

  // Register the datapath
  always @(posedge clk) begin
    part_tag_reg <= select_tag_reg;
    product_tag_reg <= part_tag_reg;
    jet_reg <= jet_next;
  end

  // Register tokens
  always @(posedge clk) begin
    if (!rst_n) begin
      select_tok_reg <= {TW{1'b0}};
      part_tok_reg <= {TW{1'b0}};
      product_tok_reg <= {TW{1'b0}};
      tok_reg <= {TW{1'b0}};
    end else begin
      select_tok_reg <= s_tok;
      part_tok_reg <= select_tok_reg;
      product_tok_reg <= part_tok_reg;
      tok_reg <= product_tok_reg;
    end
  end

  assign m_tok = tok_reg;
  assign m_jet = jet_reg;

endmodule
