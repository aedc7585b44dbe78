// Summed-area table checker
`include "sfj_defs.vh"

module sfj_sat_chk (
    input logic                  clk,
    input logic                  rst_n,
    input logic [`SFJ_TOK_W-1:0] s_tok,
    input logic [`SFJ_TOK_W-1:0] m_tok
);

  // Hold off checks in the last clock of a reset
  // disable iff reads rst_n after the clock edge, so an attempt that starts
  // in the last reset clock would see state that the reset has just cleared.
  logic rst_n_past;
  always_ff @(posedge clk) rst_n_past <= rst_n;

  localparam int STAGES = `SFJ_LAT_SAT;
  localparam logic [3:0] LAST_SLOT = 4'(`SFJ_BEATS - 1);
  localparam logic [3:0] GROUPS = 4'(`SFJ_GROUPS);

  wire                   valid = m_tok[`SFJ_TOK_VALID];
  wire                   group_valid = m_tok[`SFJ_TOK_GVALID];
  wire  [           3:0] slot = m_tok[`SFJ_TOK_SLOT];
  wire  [           3:0] group = m_tok[`SFJ_TOK_GROUP];

  // Remember earlier clocks
  logic [    STAGES-1:0] settled_reg;
  logic [`SFJ_TOK_W-1:0] s_tok_reg                            [STAGES];
  logic                  valid_reg;
  logic [           3:0] slot_reg;
  always_ff @(posedge clk) begin
    settled_reg  <= rst_n ? {settled_reg[STAGES-2:0], 1'b1} : '0;
    s_tok_reg[0] <= s_tok;
    for (int stage = 1; stage < STAGES; stage++) s_tok_reg[stage] <= s_tok_reg[stage-1];
    valid_reg <= valid;
    slot_reg  <= slot;
  end

  // Name the slot rules
  wire token_same = m_tok == s_tok_reg[STAGES-1];
  wire slot_step = valid && slot == slot_reg + 4'd1;
  wire slot_restart = !valid || slot == 4'd0;
  wire slot_bounded = !valid || slot <= LAST_SLOT;
  wire first_at_zero = !valid || m_tok[`SFJ_TOK_FIRST] == (slot == 4'd0);
  wire group_is_slot = !valid || (group_valid == (slot < GROUPS) && (!group_valid || group == slot));

  // Token passes unchanged through every stage
  token_registered :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) settled_reg[STAGES-1] |-> token_same);

  // Slots follow each other
  slot_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) slot_bounded);
  slot_first :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) first_at_zero);
  slot_next :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      settled_reg[0] && valid_reg && slot_reg != LAST_SLOT |-> slot_step);
  slot_after_last :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      settled_reg[0] && valid_reg && slot_reg == LAST_SLOT |-> slot_restart);

  // Group is the slot
  group_field :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) group_is_slot);

endmodule

bind sfj_sat sfj_sat_chk u_sfj_sat_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .s_tok(s_tok),
    .m_tok(m_tok)
);
