// Pileup cover points
`include "sfj_defs.vh"

// SIZE only keeps the three instances apart, because Verilator merges the
// cover points of instances with equal parameters
module sfj_pu_cov_size #(
    parameter int SIZE = 0
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic [             `SFJ_TOK_W-1:0] m_tok,
    input logic [`SFJ_SLOTS*`SFJ_PS_W-1:0]    m_slot
);

  if ((SIZE < 0) || (SIZE >= `SFJ_SIZES)) begin : g_size_check
    $error("SIZE %0d is not a window size", SIZE);
  end

  localparam int SLOTS = `SFJ_SLOTS;
  localparam int PS_W = `SFJ_PS_W;

  // Find a window with a sum whose subtracted ET is zero
  // The port shows only the clamped result, so this also counts a pileup
  // exactly equal to the sum.
  logic clamped;

  // Keep the loops rolled, because unrolled they ran the Verilator build out of memory
  always_comb begin
    logic [PS_W-1:0] slot;
    clamped = 1'b0;
    /*verilator unroll_disable*/
    for (int i = 0; i < SLOTS; i++) begin
      slot = m_slot[i*PS_W+:PS_W];
      if (slot[`SFJ_CS_VALID] && (slot[`SFJ_CS_SUM] != '0) && (slot[`SFJ_PS_ETSUB] == '0)) clamped = 1'b1;
    end
  end

  c_clamp_zero :
  cover property (@(posedge clk) disable iff (!rst_n) m_tok[`SFJ_TOK_GVALID] && clamped);

endmodule

module sfj_pu_cov (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic [                     `SFJ_TOK_W-1:0] m_tok,
    input logic [`SFJ_SIZES*`SFJ_SLOTS*`SFJ_PS_W-1:0] m_slot
);

  localparam int SLOTS = `SFJ_SLOTS * `SFJ_PS_W;

  sfj_pu_cov_size #(
      .SIZE(0)
  ) u_5x5 (
      .clk   (clk),
      .rst_n (rst_n),
      .m_tok (m_tok),
      .m_slot(m_slot[0*SLOTS+:SLOTS])
  );

  sfj_pu_cov_size #(
      .SIZE(1)
  ) u_7x7 (
      .clk   (clk),
      .rst_n (rst_n),
      .m_tok (m_tok),
      .m_slot(m_slot[1*SLOTS+:SLOTS])
  );

  sfj_pu_cov_size #(
      .SIZE(2)
  ) u_9x9 (
      .clk   (clk),
      .rst_n (rst_n),
      .m_tok (m_tok),
      .m_slot(m_slot[2*SLOTS+:SLOTS])
  );

endmodule

bind sfj_pu sfj_pu_cov u_sfj_pu_cov (
    .clk   (clk),
    .rst_n (rst_n),
    .m_tok (m_tok),
    .m_slot(m_slot)
);
