// Summed-area tables
`include "sfj_defs.vh"

module sfj_sat (
    input  wire                                        clk,
    input  wire                                        rst_n,
    input  wire [                      `SFJ_TOK_W-1:0] s_tok,
    input  wire [     `SFJ_GROUP_TOWERS*`SFJ_ET_W-1:0] s_et,
    input  wire [               `SFJ_GROUP_TOWERS-1:0] s_sat,
    input  wire [               `SFJ_GROUP_TOWERS-1:0] s_bad,
    input  wire [    `SFJ_GROUP_WINDOWS*`SFJ_ET_W-1:0] s_center_et,
    input  wire [   `SFJ_SIZES*`SFJ_GROUP_WINDOWS-1:0] s_seed,
    input  wire [     `SFJ_GROUP_TOWERS*`SFJ_ET_W-1:0] s_em_et,
    input  wire [     `SFJ_GROUP_TOWERS*`SFJ_ET_W-1:0] s_had_et,
    input  wire [               `SFJ_GROUP_TOWERS-1:0] s_em_sat,
    input  wire [               `SFJ_GROUP_TOWERS-1:0] s_had_sat,
    input  wire [               `SFJ_GROUP_TOWERS-1:0] s_em_bad,
    input  wire [               `SFJ_GROUP_TOWERS-1:0] s_had_bad,
    output wire [                      `SFJ_TOK_W-1:0] m_tok,
    output wire [    `SFJ_GROUP_TOWERS*`SFJ_SUM_W-1:0] m_sum,
    output wire [    `SFJ_GROUP_TOWERS*`SFJ_CNT_W-1:0] m_nsat,
    output wire [    `SFJ_GROUP_TOWERS*`SFJ_CNT_W-1:0] m_nbad,
    output wire [    `SFJ_GROUP_WINDOWS*`SFJ_ET_W-1:0] m_center_et,
    output wire [   `SFJ_SIZES*`SFJ_GROUP_WINDOWS-1:0] m_seed,
    output wire [`SFJ_GROUP_TOWERS*`SFJ_CLU_SUM_W-1:0] m_em_sum,
    output wire [`SFJ_GROUP_TOWERS*`SFJ_CLU_SUM_W-1:0] m_had_sum,
    output wire [               `SFJ_GROUP_TOWERS-1:0] m_em_sat,
    output wire [               `SFJ_GROUP_TOWERS-1:0] m_had_sat,
    output wire [               `SFJ_GROUP_TOWERS-1:0] m_em_bad,
    output wire [               `SFJ_GROUP_TOWERS-1:0] m_had_bad
);

  localparam integer TOK_W = `SFJ_TOK_W;
  localparam integer CENTER_W = `SFJ_GROUP_WINDOWS * `SFJ_ET_W;
  localparam integer SEED_W = `SFJ_SIZES * `SFJ_GROUP_WINDOWS;
  localparam integer FLAGS_W = 4 * `SFJ_GROUP_TOWERS;
  localparam integer STAGES = `SFJ_LAT_SAT;
  localparam integer GROUP_W = 4;
  localparam [GROUP_W-1:0] GROUP_FIRST = 4'd0;

  // Token and pass-through pipeline
  reg     [   TOK_W-1:0] tok_reg      [0:STAGES-1];
  reg     [CENTER_W-1:0] center_et_reg[0:STAGES-1];
  reg     [  SEED_W-1:0] seed_reg     [0:STAGES-1];
  reg     [ FLAGS_W-1:0] flags_reg    [0:STAGES-1];

  integer                stage;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (stage = 0; stage < STAGES; stage = stage + 1) begin
        tok_reg[stage] <= {TOK_W{1'b0}};
      end
    end else begin
      tok_reg[0] <= s_tok;
      for (stage = 1; stage < STAGES; stage = stage + 1) begin
        tok_reg[stage] <= tok_reg[stage-1];
      end
    end
  end

  always @(posedge clk) begin
    center_et_reg[0] <= s_center_et;
    seed_reg[0]      <= s_seed;
    flags_reg[0]     <= {s_had_bad, s_em_bad, s_had_sat, s_em_sat};
    for (stage = 1; stage < STAGES; stage = stage + 1) begin
      center_et_reg[stage] <= center_et_reg[stage-1];
      seed_reg[stage]      <= seed_reg[stage-1];
      flags_reg[stage]     <= flags_reg[stage-1];
    end
  end

  // Restart the running sum at group 0
  // The controls are registered ahead of their use, because they fan out to
  // every column of the running sum. The clear acts a clock before the
  // advance of group 0.
  reg clear_reg;
  reg advance_reg;
  wire [GROUP_W-1:0] clear_group = tok_reg[STAGES-4][`SFJ_TOK_GROUP];
  wire clear_valid = tok_reg[STAGES-4][`SFJ_TOK_GVALID];
  wire early_valid = tok_reg[STAGES-3][`SFJ_TOK_GVALID];

  always @(posedge clk) begin
    if (!rst_n) begin
      clear_reg   <= 1'b0;
      advance_reg <= 1'b0;
    end else begin
      clear_reg   <= clear_valid & (clear_group == GROUP_FIRST);
      advance_reg <= early_valid;
    end
  end

  sfj_sat_table #(
      .IN_W (`SFJ_ET_W),
      .SUM_W(`SFJ_SUM_W)
  ) u_et (
      .clk      (clk),
      .s_value  (s_et),
      .s_clear  (clear_reg),
      .s_advance(advance_reg),
      .m_sum    (m_sum)
  );

  sfj_sat_table #(
      .IN_W (1),
      .SUM_W(`SFJ_CNT_W)
  ) u_nsat (
      .clk      (clk),
      .s_value  (s_sat),
      .s_clear  (clear_reg),
      .s_advance(advance_reg),
      .m_sum    (m_nsat)
  );

  sfj_sat_table #(
      .IN_W (1),
      .SUM_W(`SFJ_CNT_W)
  ) u_nbad (
      .clk      (clk),
      .s_value  (s_bad),
      .s_clear  (clear_reg),
      .s_advance(advance_reg),
      .m_sum    (m_nbad)
  );

  // Layer tables for the cluster path
  sfj_sat_table #(
      .IN_W (`SFJ_ET_W),
      .SUM_W(`SFJ_CLU_SUM_W)
  ) u_em (
      .clk      (clk),
      .s_value  (s_em_et),
      .s_clear  (clear_reg),
      .s_advance(advance_reg),
      .m_sum    (m_em_sum)
  );

  sfj_sat_table #(
      .IN_W (`SFJ_ET_W),
      .SUM_W(`SFJ_CLU_SUM_W)
  ) u_had (
      .clk      (clk),
      .s_value  (s_had_et),
      .s_clear  (clear_reg),
      .s_advance(advance_reg),
      .m_sum    (m_had_sum)
  );

  assign m_tok                                      = tok_reg[STAGES-1];
  assign m_center_et                                = center_et_reg[STAGES-1];
  assign m_seed                                     = seed_reg[STAGES-1];
  assign {m_had_bad, m_em_bad, m_had_sat, m_em_sat} = flags_reg[STAGES-1];

endmodule
