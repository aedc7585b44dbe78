// Pileup unit checker
`include "sfj_defs.vh"

module sfj_pu_chk (
    input wire                                       clk,
    input wire                                       rst_n,
    input wire [                     `SFJ_TOK_W-1:0] s_cond_tok,
    input wire [                     `SFJ_TOK_W-1:0] s_tok,
    input wire [`SFJ_SIZES*`SFJ_SLOTS*`SFJ_CS_W-1:0] s_slot,
    input wire [                     `SFJ_TOK_W-1:0] pile_tok_reg
);

  // Hold off checks in the last clock of a reset
  // disable iff reads rst_n after the clock edge, so an attempt that starts
  // in the last reset clock would see state that the reset has just cleared.
  logic rst_n_past;
  always_ff @(posedge clk) rst_n_past <= rst_n;

  localparam integer SLOT_W = 4;
  localparam [SLOT_W-1:0] LAST_SLOT = 4'd11;
  localparam [SLOT_W-1:0] FIRST_GROUP_SLOT = 4'd2;
  localparam [SLOT_W-1:0] GROUPS = 4'd10;

  wire              cond_valid = s_cond_tok[`SFJ_TOK_VALID];
  wire [SLOT_W-1:0] cond_slot = s_cond_tok[`SFJ_TOK_SLOT];
  wire              cmp_valid = s_tok[`SFJ_TOK_VALID];
  wire [SLOT_W-1:0] cmp_slot = s_tok[`SFJ_TOK_SLOT];

  // Check the slot sequence on both taps
  a_cond_slot_step :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
    cond_valid && cond_slot != LAST_SLOT |=>
      cond_valid && cond_slot == $past(
      cond_slot
  ) + 1'b1 && s_cond_tok[`SFJ_TOK_XNUM] == $past(
      s_cond_tok[`SFJ_TOK_XNUM]
  ));
  a_cmp_slot_step :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
    cmp_valid && cmp_slot != LAST_SLOT |=>
      cmp_valid && cmp_slot == $past(
      cmp_slot
  ) + 1'b1 && s_tok[`SFJ_TOK_XNUM] == $past(
      s_tok[`SFJ_TOK_XNUM]
  ));

  // Check group fields against the slots
  a_cond_group :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
    cond_valid |-> s_cond_tok[`SFJ_TOK_GVALID] == (cond_slot < GROUPS) &&
      (!s_cond_tok[`SFJ_TOK_GVALID] || s_cond_tok[`SFJ_TOK_GROUP] == cond_slot));
  a_cmp_group :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
    cmp_valid |-> s_tok[`SFJ_TOK_GVALID] == (cmp_slot >= FIRST_GROUP_SLOT) &&
      (!s_tok[`SFJ_TOK_GVALID] || s_tok[`SFJ_TOK_GROUP] == cmp_slot - FIRST_GROUP_SLOT));

  // Check that a slot without a group comes ahead of group 0
  a_cond_gap_before_group0 :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
    s_cond_tok[`SFJ_TOK_GVALID] && s_cond_tok[`SFJ_TOK_GROUP] == 4'd0 |->
      !$past(
      s_cond_tok[`SFJ_TOK_GVALID]
  ));

  // Check that each pileup meets its own group
  a_pile_meets_group :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
    cmp_valid && s_tok[`SFJ_TOK_GVALID] |->
      pile_tok_reg[`SFJ_TOK_VALID] && pile_tok_reg[`SFJ_TOK_GVALID] &&
      pile_tok_reg[`SFJ_TOK_XNUM] == s_tok[`SFJ_TOK_XNUM] &&
      pile_tok_reg[`SFJ_TOK_GROUP] == s_tok[`SFJ_TOK_GROUP]);

  // Check that every candidate lies in its group
  genvar i;
  generate
    for (i = 0; i < `SFJ_SIZES * `SFJ_SLOTS; i = i + 1) begin : g_slot
      wire [ `SFJ_CS_W-1:0] record = s_slot[i*`SFJ_CS_W+:`SFJ_CS_W];
      wire [`SFJ_ROW_W-1:0] row = record[`SFJ_CS_ROW];
      a_row_in_group :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
        cmp_valid && s_tok[`SFJ_TOK_GVALID] && record[`SFJ_CS_VALID] |->
          row[`SFJ_ROW_W-1:2] == s_tok[`SFJ_TOK_GROUP]);
      a_no_candidate_without_group :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
        !(cmp_valid && s_tok[`SFJ_TOK_GVALID]) |-> !record[`SFJ_CS_VALID]);
    end
  endgenerate

endmodule

bind sfj_pu sfj_pu_chk u_sfj_pu_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_cond_tok  (s_cond_tok),
    .s_tok       (s_tok),
    .s_slot      (s_slot),
    .pile_tok_reg(pile_tok_reg)
);
