// Calibration unit checker
`include "sfj_defs.vh"

module sfj_cal_chk (
    input wire                                        clk,
    input wire                                        rst_n,
    input wire [                      `SFJ_TOK_W-1:0] s_tok,
    input wire [ `SFJ_SIZES*`SFJ_SLOTS*`SFJ_PS_W-1:0] s_slot,
    input wire [                      `SFJ_TOK_W-1:0] m_tok,
    input wire [`SFJ_SIZES*`SFJ_SLOTS*`SFJ_JET_W-1:0] m_jet
);

  // Hold off checks in the last clock of a reset
  // disable iff reads rst_n after the clock edge, so an attempt that starts
  // in the last reset clock would see state that the reset has just cleared.
  logic rst_n_past;
  always_ff @(posedge clk) rst_n_past <= rst_n;

  localparam integer SLOT_W = 4;
  localparam integer DEPTH = 4;
  localparam [SLOT_W-1:0] LAST_SLOT = 4'd11;
  localparam [SLOT_W-1:0] FIRST_GROUP_SLOT = 4'd2;
  localparam [SLOT_W-1:0] GROUPS = 4'd10;

  wire              valid = s_tok[`SFJ_TOK_VALID];
  wire              gvalid = valid && s_tok[`SFJ_TOK_GVALID];
  wire [SLOT_W-1:0] slot = s_tok[`SFJ_TOK_SLOT];

  // Check the slot sequence
  a_slot_step :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
    valid && slot != LAST_SLOT |=>
      s_tok[`SFJ_TOK_VALID] && s_tok[`SFJ_TOK_SLOT] == $past(
      slot
  ) + 1'b1 && s_tok[`SFJ_TOK_XNUM] == $past(
      s_tok[`SFJ_TOK_XNUM]
  ))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Check the group field, which picks the eta bin
  a_group :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
    valid |-> s_tok[`SFJ_TOK_GVALID] == (slot >= FIRST_GROUP_SLOT) &&
      (!s_tok[`SFJ_TOK_GVALID] ||
       (s_tok[`SFJ_TOK_GROUP] == slot - FIRST_GROUP_SLOT && s_tok[`SFJ_TOK_GROUP] < GROUPS)))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Check that a swap loads ahead of every candidate of its crossing
  a_swap_slot_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
    valid && s_tok[`SFJ_TOK_FIRST] |-> !s_tok[`SFJ_TOK_GVALID])
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Check the token delay
  // Count clocks since reset, so the delay is checked only once every stage
  // has left reset
  reg [2:0] since_reset;
  always @(posedge clk) begin
    if (!rst_n) since_reset <= 3'd0;
    else if (since_reset != 3'd7) since_reset <= since_reset + 3'd1;
  end

  a_token_delay :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
    since_reset >= DEPTH |-> m_tok == $past(
      s_tok, DEPTH
  ))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  genvar i;
  generate
    for (i = 0; i < `SFJ_SIZES * `SFJ_SLOTS; i = i + 1) begin : g_slot
      wire [ `SFJ_PS_W-1:0] record = s_slot[i*`SFJ_PS_W+:`SFJ_PS_W];
      wire [`SFJ_ROW_W-1:0] row = record[`SFJ_CS_ROW];
      wire [`SFJ_JET_W-1:0] jet = m_jet[i*`SFJ_JET_W+:`SFJ_JET_W];

      // Check that the row agrees with the group
      a_row_in_group :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
        valid && record[`SFJ_CS_VALID] |-> gvalid && row[`SFJ_ROW_W-1:2] == s_tok[`SFJ_TOK_GROUP])
      else sfj_chk_pkg::assertion_failed($sformatf("%m"));

      // Check that an empty slot leaves as zero
      a_empty_zero :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
        !jet[`SFJ_JET_VALID] |-> jet == {`SFJ_JET_W{1'b0}})
      else sfj_chk_pkg::assertion_failed($sformatf("%m"));
    end
  endgenerate

endmodule

bind sfj_cal sfj_cal_chk u_sfj_cal_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .s_tok (s_tok),
    .s_slot(s_slot),
    .m_tok (m_tok),
    .m_jet (m_jet)
);
