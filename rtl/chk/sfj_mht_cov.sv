// Missing-HT cover points
`include "sfj_defs.vh"

// SIZE only keeps the three instances apart, because Verilator merges the
// cover points of instances with equal parameters
module sfj_mht_cov_size #(
    parameter int SIZE = 0
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic [                      `SFJ_TOK_W-1:0] select_tok_reg,
    input logic [       `SFJ_CORE_COLS*`SFJ_SLOTS-1:0] match_reg,
    input logic                                        operand_valid_reg,
    input logic [             2*`SFJ_MHT_COLSUM_W-1:0] operand_colsum_reg,
    input logic [               4*`SFJ_MHT_COEF_W-1:0] operand_coef_reg,
    input logic                                        copy_new,
    input logic [`SFJ_CORE_COLS*`SFJ_MHT_COLSUM_W-1:0] copy_colsum_reg,
    input logic                                        vector_last,
    input logic                                        copy_sat_reg
);

  if ((SIZE < 0) || (SIZE >= `SFJ_SIZES)) begin : g_size_check
    $error("SIZE %0d is not a window size", SIZE);
  end

  localparam int COLS = `SFJ_CORE_COLS;
  localparam int SLOTS = `SFJ_SLOTS;
  localparam int COLSUM_W = `SFJ_MHT_COLSUM_W;
  localparam int COEF_W = `SFJ_MHT_COEF_W;
  localparam logic [COEF_W-1:0] COEF_MIN = 12'h800;
  localparam logic [COEF_W-1:0] COEF_MAX = 12'h7FF;

  // Collect the columns with a counted jet over the crossing
  logic [COLS-1:0] column_hit;
  logic [COLS-1:0] column_hit_now;
  logic group_valid;
  logic crossing_start;
  logic crossing_end;

  assign group_valid = select_tok_reg[`SFJ_TOK_VALID] && select_tok_reg[`SFJ_TOK_GVALID];
  assign crossing_start = group_valid && (select_tok_reg[`SFJ_TOK_GROUP] == 4'd0);
  assign crossing_end = group_valid && (select_tok_reg[`SFJ_TOK_GROUP] == 4'd9);

  always_comb begin
    column_hit_now = crossing_start ? '0 : column_hit;
    for (int c = 0; c < COLS; c++) begin
      if (group_valid && (match_reg[c*SLOTS+:SLOTS] != '0)) column_hit_now[c] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) column_hit <= '0;
    else if (group_valid) column_hit <= column_hit_now;
  end

  c_all_columns :
  cover property (@(posedge clk) disable iff (!rst_n) crossing_end && (&column_hit_now));

  // Find a nonzero column sum on each coefficient extreme
  logic coef_min;
  logic coef_max;

  always_comb begin
    logic [COLSUM_W-1:0] colsum;
    logic [  COEF_W-1:0] coef;
    coef_min = 1'b0;
    coef_max = 1'b0;
    for (int m = 0; m < 4; m++) begin
      colsum = operand_colsum_reg[(m%2)*COLSUM_W+:COLSUM_W];
      coef   = operand_coef_reg[m*COEF_W+:COEF_W];
      if (operand_valid_reg && (colsum != '0) && (coef == COEF_MIN)) coef_min = 1'b1;
      if (operand_valid_reg && (colsum != '0) && (coef == COEF_MAX)) coef_max = 1'b1;
    end
  end

  c_coef_min :
  cover property (@(posedge clk) disable iff (!rst_n) coef_min);

  c_coef_max :
  cover property (@(posedge clk) disable iff (!rst_n) coef_max);

  // Find a column sum above 2^17 in a new copy
  logic colsum_high;

  always_comb begin
    colsum_high = 1'b0;
    for (int c = 0; c < COLS; c++) begin
      if (copy_colsum_reg[c*COLSUM_W+:COLSUM_W] > COLSUM_W'(1 << (COLSUM_W - 1)))
        colsum_high = 1'b1;
    end
  end

  c_colsum_high :
  cover property (@(posedge clk) disable iff (!rst_n) copy_new && colsum_high);

  // Store a result with the saturated flag
  c_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) vector_last && copy_sat_reg);

endmodule

module sfj_mht_cov (
    input logic                                                   clk,
    input logic                                                   rst_n,
    input logic [                                 `SFJ_TOK_W-1:0] select_tok_reg,
    input logic [       `SFJ_SIZES*`SFJ_CORE_COLS*`SFJ_SLOTS-1:0] match_reg,
    input logic                                                   copy_load,
    input logic [`SFJ_SIZES*`SFJ_CORE_COLS*`SFJ_MHT_COLSUM_W-1:0] copy_colsum_reg,
    input logic [                                 `SFJ_SIZES-1:0] copy_sat_reg,
    input logic                                                   table_load,
    input logic [                           `SFJ_MHT_TABLE_W-1:0] cos_reg,
    input logic [                           `SFJ_MHT_TABLE_W-1:0] sin_reg,
    input logic [                           `SFJ_MHT_TABLE_W-1:0] s_cfg_mht_cos,
    input logic [                           `SFJ_MHT_TABLE_W-1:0] s_cfg_mht_sin,
    input logic                                                   operand_valid_reg,
    input logic [             `SFJ_SIZES*2*`SFJ_MHT_COLSUM_W-1:0] operand_colsum_reg,
    input logic [                          4*`SFJ_MHT_COEF_W-1:0] operand_coef_reg,
    input logic                                                   vector_last
);

  localparam int COLS = `SFJ_CORE_COLS;
  localparam int SLOTS = `SFJ_SLOTS;
  localparam int COLSUM_W = `SFJ_MHT_COLSUM_W;
  localparam int MATCH = COLS * SLOTS;
  localparam int OPERANDS = 2 * COLSUM_W;
  localparam int COPY = COLS * COLSUM_W;

  // Mark the clock after a copy
  logic copy_new;
  always_ff @(posedge clk) begin
    if (!rst_n) copy_new <= 1'b0;
    else copy_new <= copy_load;
  end

  // Load new tables at a swapping crossing
  c_table_swap :
  cover property (@(posedge clk) disable iff (!rst_n)
    table_load && ((s_cfg_mht_cos != cos_reg) || (s_cfg_mht_sin != sin_reg)));

  sfj_mht_cov_size #(
      .SIZE(0)
  ) u_5x5 (
      .clk               (clk),
      .rst_n             (rst_n),
      .select_tok_reg    (select_tok_reg),
      .match_reg         (match_reg[0*MATCH+:MATCH]),
      .operand_valid_reg (operand_valid_reg),
      .operand_colsum_reg(operand_colsum_reg[0*OPERANDS+:OPERANDS]),
      .operand_coef_reg  (operand_coef_reg),
      .copy_new          (copy_new),
      .copy_colsum_reg   (copy_colsum_reg[0*COPY+:COPY]),
      .vector_last       (vector_last),
      .copy_sat_reg      (copy_sat_reg[0])
  );

  sfj_mht_cov_size #(
      .SIZE(1)
  ) u_7x7 (
      .clk               (clk),
      .rst_n             (rst_n),
      .select_tok_reg    (select_tok_reg),
      .match_reg         (match_reg[1*MATCH+:MATCH]),
      .operand_valid_reg (operand_valid_reg),
      .operand_colsum_reg(operand_colsum_reg[1*OPERANDS+:OPERANDS]),
      .operand_coef_reg  (operand_coef_reg),
      .copy_new          (copy_new),
      .copy_colsum_reg   (copy_colsum_reg[1*COPY+:COPY]),
      .vector_last       (vector_last),
      .copy_sat_reg      (copy_sat_reg[1])
  );

  sfj_mht_cov_size #(
      .SIZE(2)
  ) u_9x9 (
      .clk               (clk),
      .rst_n             (rst_n),
      .select_tok_reg    (select_tok_reg),
      .match_reg         (match_reg[2*MATCH+:MATCH]),
      .operand_valid_reg (operand_valid_reg),
      .operand_colsum_reg(operand_colsum_reg[2*OPERANDS+:OPERANDS]),
      .operand_coef_reg  (operand_coef_reg),
      .copy_new          (copy_new),
      .copy_colsum_reg   (copy_colsum_reg[2*COPY+:COPY]),
      .vector_last       (vector_last),
      .copy_sat_reg      (copy_sat_reg[2])
  );

endmodule

bind sfj_mht sfj_mht_cov u_sfj_mht_cov (
    .clk               (clk),
    .rst_n             (rst_n),
    .select_tok_reg    (select_tok_reg),
    .match_reg         (match_reg),
    .copy_load         (copy_load),
    .copy_colsum_reg   (copy_colsum_reg),
    .copy_sat_reg      (copy_sat_reg),
    .table_load        (table_load),
    .cos_reg           (cos_reg),
    .sin_reg           (sin_reg),
    .s_cfg_mht_cos     (s_cfg_mht_cos),
    .s_cfg_mht_sin     (s_cfg_mht_sin),
    .operand_valid_reg (operand_valid_reg),
    .operand_colsum_reg(operand_colsum_reg),
    .operand_coef_reg  (operand_coef_reg),
    .vector_last       (vector_last)
);
