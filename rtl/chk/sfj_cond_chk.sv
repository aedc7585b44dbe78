// Conditioning checker
`include "sfj_defs.vh"

module sfj_cond_chk (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic [                   `SFJ_TOK_W-1:0] s_tok,
    input logic [                   `SFJ_TOK_W-1:0] m_tok,
    input logic [  `SFJ_GROUP_TOWERS*`SFJ_ET_W-1:0] m_et,
    input logic [            `SFJ_GROUP_TOWERS-1:0] m_sat,
    input logic [            `SFJ_GROUP_TOWERS-1:0] m_bad,
    input logic [ `SFJ_GROUP_WINDOWS*`SFJ_ET_W-1:0] m_center_et,
    input logic [`SFJ_SIZES*`SFJ_GROUP_WINDOWS-1:0] m_seed
);

  // Hold off checks in the last clock of a reset
  // disable iff reads rst_n after the clock edge, so an attempt that starts
  // in the last reset clock would see state that the reset has just cleared.
  logic rst_n_past;
  always_ff @(posedge clk) rst_n_past <= rst_n;

  localparam int ET_W = `SFJ_ET_W;
  localparam int COLS = `SFJ_COLS;
  localparam int WIN_FIRST = `SFJ_WIN_FIRST;
  localparam int WIN_COLS = `SFJ_WIN_COLS;
  localparam logic [3:0] LAST_SLOT = 4'(`SFJ_BEATS - 1);
  localparam logic [3:0] GROUPS = 4'(`SFJ_GROUPS);

  wire                   valid = m_tok[`SFJ_TOK_VALID];
  wire                   group_valid = m_tok[`SFJ_TOK_GVALID];
  wire  [           3:0] slot = m_tok[`SFJ_TOK_SLOT];
  wire  [           3:0] group = m_tok[`SFJ_TOK_GROUP];

  // Remember the previous clock
  logic                  settled_reg;
  logic [`SFJ_TOK_W-1:0] s_tok_reg;
  logic                  valid_reg;
  logic [           3:0] slot_reg;
  always_ff @(posedge clk) begin
    settled_reg <= rst_n;
    s_tok_reg   <= s_tok;
    valid_reg   <= valid;
    slot_reg    <= slot;
  end

  // Name the slot rules
  wire token_same = m_tok == s_tok_reg;
  wire slot_step = valid && slot == slot_reg + 4'd1;
  wire slot_restart = !valid || slot == 4'd0;
  wire slot_bounded = !valid || slot <= LAST_SLOT;
  wire first_at_zero = !valid || m_tok[`SFJ_TOK_FIRST] == (slot == 4'd0);
  wire group_is_slot = !valid || (group_valid == (slot < GROUPS) && (!group_valid || group == slot));

  // Compare saturated towers and central copies
  logic data_consistent;
  logic data_zero;
  always_comb begin
    data_consistent = 1'b1;
    for (int tower = 0; tower < `SFJ_GROUP_TOWERS; tower++) begin
      if (m_sat[tower] && m_et[tower*ET_W+:ET_W] != `SFJ_ET_SATURATED) data_consistent = 1'b0;
    end
    for (int window = 0; window < `SFJ_GROUP_WINDOWS; window++) begin
      if (m_center_et[window*ET_W+:ET_W] !=
          m_et[((window / WIN_COLS) * COLS + window % WIN_COLS + WIN_FIRST)*ET_W+:ET_W]) begin
        data_consistent = 1'b0;
      end
    end
    data_zero = m_et == '0 && m_sat == '0 && m_bad == '0 && m_center_et == '0 && m_seed == '0;
  end

  // Token passes unchanged
  token_registered :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) settled_reg |-> token_same);

  // Slots follow each other
  slot_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) slot_bounded);
  slot_first :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) first_at_zero);
  slot_next :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      settled_reg && valid_reg && slot_reg != LAST_SLOT |-> slot_step);
  slot_after_last :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      settled_reg && valid_reg && slot_reg == LAST_SLOT |-> slot_restart);

  // Group is the slot
  group_field :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) group_is_slot);

  // Flush slots carry zero data
  flush_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) settled_reg && !group_valid |-> data_zero);

  // Saturated towers keep 1023 and centres copy their towers
  data_check :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) settled_reg |-> data_consistent);

endmodule

bind sfj_cond sfj_cond_chk u_sfj_cond_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .s_tok      (s_tok),
    .m_tok      (m_tok),
    .m_et       (m_et),
    .m_sat      (m_sat),
    .m_bad      (m_bad),
    .m_center_et(m_center_et),
    .m_seed     (m_seed)
);
