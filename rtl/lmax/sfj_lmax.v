// Asymmetric local maxima
`include "sfj_defs.vh"

module sfj_lmax (
    input  wire                                                clk,
    input  wire                                                rst_n,
    input  wire [                              `SFJ_TOK_W-1:0] s_tok,
    input  wire [`SFJ_SIZES*`SFJ_GROUP_WINDOWS*`SFJ_SUM_W-1:0] s_sum,
    input  wire [           `SFJ_SIZES*`SFJ_GROUP_WINDOWS-1:0] s_hsat,
    input  wire [           `SFJ_SIZES*`SFJ_GROUP_WINDOWS-1:0] s_hbad,
    input  wire [            `SFJ_GROUP_WINDOWS*`SFJ_ET_W-1:0] s_center_et,
    input  wire [           `SFJ_SIZES*`SFJ_GROUP_WINDOWS-1:0] s_seed,
    output wire [                              `SFJ_TOK_W-1:0] m_tok,
    output wire [              `SFJ_SIZES*`SFJ_GROUP_CORE-1:0] m_cand,
    output wire [   `SFJ_SIZES*`SFJ_GROUP_CORE*`SFJ_SUM_W-1:0] m_sum,
    output wire [              `SFJ_SIZES*`SFJ_GROUP_CORE-1:0] m_hsat,
    output wire [              `SFJ_SIZES*`SFJ_GROUP_CORE-1:0] m_hbad
);

  localparam integer TOK_W = `SFJ_TOK_W;
  localparam integer SIZES = `SFJ_SIZES;
  localparam integer SUM_W = `SFJ_SUM_W;
  localparam integer WINDOWS = `SFJ_GROUP_WINDOWS;
  localparam integer CORE = `SFJ_GROUP_CORE;
  localparam [3:0] GROUP_STEP = 4'd1;
  localparam [3:0] LAST_GROUP = `SFJ_GROUPS - 1;

  reg last_gvalid_reg;
  reg [3:0] last_group_reg;
  reg [`SFJ_XNUM_W-1:0] last_xnum_reg;
  reg [TOK_W-1:0] tok_reg;
  reg above_reg;
  reg below_reg;
  reg [TOK_W-1:0] out_tok_reg;
  reg [TOK_W-1:0] tok_next;

  wire [3:0] group = s_tok[`SFJ_TOK_GROUP];
  wire same_crossing = s_tok[`SFJ_TOK_XNUM] == last_xnum_reg;

  // Decide row group j when window group j follows window group j-1
  // Window group -1 arrives as 4'hF, so it links to window group 0 by the
  // 4-bit wrap, and is itself never decided.
  wire decide = last_gvalid_reg & s_tok[`SFJ_TOK_VALID] & s_tok[`SFJ_TOK_GVALID] & same_crossing &
      (group == last_group_reg + GROUP_STEP) & (group <= LAST_GROUP);

  // Hold the previous window group's token
  always @(posedge clk) begin
    if (!rst_n) begin
      last_gvalid_reg <= 1'b0;
      last_group_reg  <= 4'd0;
      last_xnum_reg   <= {`SFJ_XNUM_W{1'b0}};
    end else begin
      last_gvalid_reg <= s_tok[`SFJ_TOK_GVALID];
      last_group_reg  <= group;
      last_xnum_reg   <= s_tok[`SFJ_TOK_XNUM];
    end
  end

  // Label the slot with the decided row group
  always @* begin
    tok_next = s_tok;
    tok_next[`SFJ_TOK_GVALID] = decide;
    tok_next[`SFJ_TOK_GROUP] = decide ? group : 4'd0;
  end

  // Find which neighbouring rows lie inside rows 0 to 39
  always @(posedge clk) begin
    if (!rst_n) begin
      tok_reg     <= {TOK_W{1'b0}};
      above_reg   <= 1'b0;
      below_reg   <= 1'b0;
      out_tok_reg <= {TOK_W{1'b0}};
    end else begin
      tok_reg     <= tok_next;
      above_reg   <= group != 4'd0;
      below_reg   <= group != LAST_GROUP;
      out_tok_reg <= tok_reg;
    end
  end

  genvar size;
  generate
    for (size = 0; size < SIZES; size = size + 1) begin : g_size
      sfj_lmax_size u_size (
          .clk        (clk),
          .rst_n      (rst_n),
          .s_sum      (s_sum[size*WINDOWS*SUM_W+:WINDOWS*SUM_W]),
          .s_hsat     (s_hsat[size*WINDOWS+:WINDOWS]),
          .s_hbad     (s_hbad[size*WINDOWS+:WINDOWS]),
          .s_seed     (s_seed[size*WINDOWS+:WINDOWS]),
          .s_center_et(s_center_et),
          .s_decide   (tok_reg[`SFJ_TOK_GVALID]),
          .s_above    (above_reg),
          .s_below    (below_reg),
          .m_cand     (m_cand[size*CORE+:CORE]),
          .m_sum      (m_sum[size*CORE*SUM_W+:CORE*SUM_W]),
          .m_hsat     (m_hsat[size*CORE+:CORE]),
          .m_hbad     (m_hbad[size*CORE+:CORE])
      );
    end
  endgenerate

  assign m_tok = out_tok_reg;

endmodule
