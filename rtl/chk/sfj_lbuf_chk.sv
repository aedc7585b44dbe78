// Table row buffer checker
`include "sfj_defs.vh"

module sfj_lbuf_chk (
    input logic                                                       clk,
    input logic                                                       rst_n,
    input logic [                                     `SFJ_TOK_W-1:0] s_tok,
    input logic [                                     `SFJ_TOK_W-1:0] m_tok,
    input logic [`SFJ_SIZES*`SFJ_GROUP_ROWS*`SFJ_COLS*`SFJ_SUM_W-1:0] m_top_sum,
    input logic [`SFJ_SIZES*`SFJ_GROUP_ROWS*`SFJ_COLS*`SFJ_CNT_W-1:0] m_top_nsat,
    input logic [`SFJ_SIZES*`SFJ_GROUP_ROWS*`SFJ_COLS*`SFJ_CNT_W-1:0] m_top_nbad
);

  // Hold off checks in the last clock of a reset
  // disable iff reads rst_n after the clock edge, so an attempt that starts
  // in the last reset clock would see state that the reset has just cleared.
  logic rst_n_past;
  always_ff @(posedge clk) rst_n_past <= rst_n;

  localparam int COLS = `SFJ_COLS;
  localparam int ROWS = `SFJ_GROUP_ROWS;
  localparam int SUM_W = `SFJ_SUM_W;
  localparam int CNT_W = `SFJ_CNT_W;
  localparam logic [3:0] LAST_SLOT = 4'(`SFJ_BEATS - 1);
  localparam logic [3:0] GROUPS = 4'(`SFJ_GROUPS);
  localparam logic [`SFJ_TOK_W-1:0] REWRITTEN = {{(`SFJ_TOK_W - 12) {1'b0}}, 4'hF, 4'h0, 4'h8};

  wire                   valid = m_tok[`SFJ_TOK_VALID];
  wire                   group_valid = m_tok[`SFJ_TOK_GVALID];
  wire  [           3:0] slot = m_tok[`SFJ_TOK_SLOT];
  wire  [           3:0] group = m_tok[`SFJ_TOK_GROUP];
  wire                   in_valid = s_tok[`SFJ_TOK_VALID];
  wire                   in_group_valid = s_tok[`SFJ_TOK_GVALID];
  wire  [           3:0] in_slot = s_tok[`SFJ_TOK_SLOT];
  wire  [           3:0] in_group = s_tok[`SFJ_TOK_GROUP];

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
  wire token_kept = (m_tok & ~REWRITTEN) == (s_tok_reg & ~REWRITTEN);
  wire slot_step = valid && slot == slot_reg + 4'd1;
  wire slot_restart = !valid || slot == 4'd0;
  wire slot_bounded = !valid || slot <= LAST_SLOT;
  wire first_at_zero = !valid || m_tok[`SFJ_TOK_FIRST] == (slot == 4'd0);
  wire group_behind_slot = group_valid == (valid && slot >= 4'd1 && slot <= GROUPS) &&
      (!group_valid || group + 4'd1 == slot);
  wire in_group_is_slot = !in_valid ||
      (in_group_valid == (in_slot < GROUPS) && (!in_group_valid || in_group == in_slot));

  // Find top rows above the sector that are not zero
  logic top_clear;
  always_comb begin
    top_clear = 1'b1;
    for (int size = 0; size < `SFJ_SIZES; size++) begin
      for (int row = 0; row < ROWS; row++) begin
        if (int'(group) * ROWS + row - `SFJ_HALF(size) <= 0) begin
          for (int col = 0; col < COLS; col++) begin
            if (m_top_sum[((size*ROWS+row)*COLS+col)*SUM_W+:SUM_W] != '0 ||
                m_top_nsat[((size*ROWS+row)*COLS+col)*CNT_W+:CNT_W] != '0 ||
                m_top_nbad[((size*ROWS+row)*COLS+col)*CNT_W+:CNT_W] != '0) begin
              top_clear = 1'b0;
            end
          end
        end
      end
    end
  end

  // Token passes with the group rewritten
  token_fields :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) settled_reg |-> token_kept);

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

  // Group j rides slot j+1
  group_field :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) group_behind_slot);

  // Input group is the slot
  input_group_field :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) in_group_is_slot);

  // Rows above row 0 read zero
  top_rows_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) group_valid |-> top_clear);

endmodule

bind sfj_lbuf sfj_lbuf_chk u_sfj_lbuf_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .s_tok     (s_tok),
    .m_tok     (m_tok),
    .m_top_sum (m_top_sum),
    .m_top_nsat(m_top_nsat),
    .m_top_nbad(m_top_nbad)
);
