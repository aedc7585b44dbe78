// Window sum checker
`include "sfj_defs.vh"

module sfj_win_chk (
    input logic                                                clk,
    input logic                                                rst_n,
    input logic [                              `SFJ_TOK_W-1:0] s_tok,
    input logic [                              `SFJ_TOK_W-1:0] m_tok,
    input logic [`SFJ_SIZES*`SFJ_GROUP_WINDOWS*`SFJ_SUM_W-1:0] m_sum,
    input logic [           `SFJ_SIZES*`SFJ_GROUP_WINDOWS-1:0] m_hsat
);

  // Hold off checks in the last clock of a reset
  // disable iff reads rst_n after the clock edge, so an attempt that starts
  // in the last reset clock would see state that the reset has just cleared.
  logic rst_n_past;
  always_ff @(posedge clk) rst_n_past <= rst_n;

  localparam int STAGES = `SFJ_LAT_WIN;
  localparam int WINDOWS = `SFJ_GROUP_WINDOWS;
  localparam int SUM_W = `SFJ_SUM_W;
  localparam int ET_MAX = 1023;
  localparam logic [3:0] LAST_SLOT = 4'(`SFJ_BEATS - 1);
  localparam int TALLEST = 2 * `SFJ_HEIGHT_MAX + 1;

  wire                   valid = m_tok[`SFJ_TOK_VALID];
  wire                   group_valid = m_tok[`SFJ_TOK_GVALID];
  wire  [           3:0] slot = m_tok[`SFJ_TOK_SLOT];
  wire  [           3:0] group = m_tok[`SFJ_TOK_GROUP];

  // Remember earlier clocks
  logic [    STAGES-1:0] settled_reg;
  logic [`SFJ_TOK_W-1:0] s_tok_reg                            [STAGES];
  logic                  valid_reg;
  logic                  group_valid_reg;
  logic [           3:0] slot_reg;
  logic [           3:0] group_reg;
  always_ff @(posedge clk) begin
    settled_reg  <= rst_n ? {settled_reg[STAGES-2:0], 1'b1} : '0;
    s_tok_reg[0] <= s_tok;
    for (int stage = 1; stage < STAGES; stage++) s_tok_reg[stage] <= s_tok_reg[stage-1];
    valid_reg       <= valid;
    group_valid_reg <= group_valid;
    slot_reg        <= slot;
    group_reg       <= group;
  end

  // Name the slot rules
  wire token_same = m_tok == s_tok_reg[STAGES-1];
  wire slot_step = valid && slot == slot_reg + 4'd1;
  wire slot_restart = !valid || slot == 4'd0;
  wire slot_bounded = !valid || slot <= LAST_SLOT;
  wire first_at_zero = !valid || m_tok[`SFJ_TOK_FIRST] == (slot == 4'd0);
  wire group_behind_slot = group_valid == (valid && slot >= 4'd1) &&
      (!group_valid || group + 4'd2 == slot);
  wire group_step = group_valid && group == group_reg + 4'd1;

  // Find sums above the exact range
  // The window is at most 2H+1 rows tall for the largest H of any height
  // set, because this unit does not see the active heights.
  logic sums_bounded;
  logic saturated_bounded;
  always_comb begin
    sums_bounded = 1'b1;
    saturated_bounded = 1'b1;
    for (int size = 0; size < `SFJ_SIZES; size++) begin
      for (int window = 0; window < WINDOWS; window++) begin
        if (int'(m_sum[(size*WINDOWS+window)*SUM_W+:SUM_W]) > (2 *
            `SFJ_HALF(size)
            + 1) * TALLEST * ET_MAX) begin
          sums_bounded = 1'b0;
        end
        if (m_hsat[size*WINDOWS+window] &&
            int'(m_sum[(size*WINDOWS+window)*SUM_W+:SUM_W]) < ET_MAX) begin
          saturated_bounded = 1'b0;
        end
      end
    end
  end

  // Token passes unchanged
  token_registered :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) settled_reg[STAGES-1] |-> token_same)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Slots follow each other
  slot_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) slot_bounded)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  slot_first :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) first_at_zero)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  slot_next :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      settled_reg[0] && valid_reg && slot_reg != LAST_SLOT |-> slot_step)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  slot_after_last :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      settled_reg[0] && valid_reg && slot_reg == LAST_SLOT |-> slot_restart)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Window group j rides slot j+2
  group_field :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) group_behind_slot)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Window groups follow -1 to 9 within a crossing
  group_next :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      settled_reg[0] && group_valid_reg && slot_reg != LAST_SLOT |-> group_step)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Window sums stay in the exact range
  sum_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) group_valid |-> sums_bounded)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // A saturated tower holds 1023 by itself
  saturated_sum :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) group_valid |-> saturated_bounded)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

endmodule

bind sfj_win sfj_win_chk u_sfj_win_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .s_tok (s_tok),
    .m_tok (m_tok),
    .m_sum (m_sum),
    .m_hsat(m_hsat)
);
