// Local maxima checker
`include "sfj_defs.vh"

module sfj_lmax_chk (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [                `SFJ_TOK_W-1:0] s_tok,
    input logic [                `SFJ_TOK_W-1:0] m_tok,
    input logic [`SFJ_SIZES*`SFJ_GROUP_CORE-1:0] m_cand
);

  // Hold off checks in the last clock of a reset
  // disable iff reads rst_n after the clock edge, so an attempt that starts
  // in the last reset clock would see state that the reset has just cleared.
  logic rst_n_past;
  always_ff @(posedge clk) rst_n_past <= rst_n;

  localparam int TOK_W = `SFJ_TOK_W;
  localparam int SIZES = `SFJ_SIZES;
  localparam int CORE = `SFJ_GROUP_CORE;
  localparam int COLS = `SFJ_CORE_COLS;
  localparam int MAX_CAND = `SFJ_LIST;
  localparam int LAG = `SFJ_LAT_LMAX;
  localparam int GROUP_SLOT_LAG = 2;

  // Token bits that lmax passes on unchanged
  function automatic logic [TOK_W-1:0] kept_bits();
    kept_bits = '1;
    kept_bits[`SFJ_TOK_GVALID] = 1'b0;
    kept_bits[`SFJ_TOK_GROUP] = '0;
  endfunction

  localparam logic [TOK_W-1:0] KEPT = kept_bits();

  logic [1:0] warm_reg;
  logic [2*COLS*SIZES-1:0] tail_reg;
  logic tail_valid_reg;
  logic [3:0] tail_group_reg;
  logic [`SFJ_XNUM_W-1:0] tail_xnum_reg;

  // Two candidates of one size closer than 3 rows and 3 columns
  function automatic logic crowded(input logic [CORE-1:0] cand);
    crowded = 1'b0;
    for (int a = 0; a < CORE; a++) begin
      for (int b = a + 1; b < CORE; b++) begin
        if (cand[a] && cand[b] && (b / COLS - a / COLS <= 2) &&
            ((b % COLS - a % COLS <= 2) && (a % COLS - b % COLS <= 2))) begin
          crowded = 1'b1;
        end
      end
    end
  endfunction

  // The same across a group boundary, rows 2 and 3 above rows 0 and 1
  function automatic logic crowded_across(input logic [2*COLS-1:0] above,
                                          input logic [2*COLS-1:0] below);
    crowded_across = 1'b0;
    for (int a = 0; a < 2 * COLS; a++) begin
      for (int b = 0; b < 2 * COLS; b++) begin
        if (above[a] && below[b] && (b / COLS + 2 - a / COLS <= 2) &&
            ((b % COLS - a % COLS <= 2) && (a % COLS - b % COLS <= 2))) begin
          crowded_across = 1'b1;
        end
      end
    end
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      warm_reg <= 2'd0;
      tail_valid_reg <= 1'b0;
    end else begin
      if (warm_reg != 2'd3) warm_reg <= warm_reg + 2'd1;
      tail_valid_reg <= m_tok[`SFJ_TOK_GVALID];
    end
    tail_group_reg <= m_tok[`SFJ_TOK_GROUP];
    tail_xnum_reg  <= m_tok[`SFJ_TOK_XNUM];
    for (int s = 0; s < SIZES; s++) begin
      tail_reg[s*2*COLS+:2*COLS] <= m_cand[s*CORE+2*COLS+:2*COLS];
    end
  end

  wire follows = tail_valid_reg && m_tok[`SFJ_TOK_GVALID] &&
      (m_tok[`SFJ_TOK_GROUP] == tail_group_reg + 4'd1) && (m_tok[`SFJ_TOK_XNUM] == tail_xnum_reg);

  // Check the window groups at the input
  // Slots 1 to 11 carry window groups -1 to 9, group -1 as 4'hF, and each
  // window group after -1 follows the one before it in the same crossing.
  wire [3:0] in_slot = s_tok[`SFJ_TOK_SLOT];
  wire [3:0] in_group = s_tok[`SFJ_TOK_GROUP];
  wire in_windowed = s_tok[`SFJ_TOK_VALID] && (in_slot >= 4'd1) && (in_slot <= 4'd11);

  a_window_group_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      s_tok[`SFJ_TOK_GVALID] |-> (in_windowed && (in_group == in_slot - 4'd2)))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_window_group_every_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      in_windowed |-> s_tok[`SFJ_TOK_GVALID])
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_window_group_follows :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      (s_tok[`SFJ_TOK_GVALID] && (in_group != 4'hF)) |-> ($past(
      s_tok[`SFJ_TOK_GVALID]
  ) && (in_group == $past(
      in_group
  ) + 4'd1) && (s_tok[`SFJ_TOK_XNUM] == $past(
      s_tok[`SFJ_TOK_XNUM]
  ))))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Pass the token on with only the group rewritten
  a_token_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      (warm_reg >= LAG) |-> ((m_tok & KEPT) == ($past(
      s_tok, LAG
  ) & KEPT)))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Label slot j+2 with group j
  a_group_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      m_tok[`SFJ_TOK_GVALID] |-> (m_tok[`SFJ_TOK_VALID] &&
      (m_tok[`SFJ_TOK_SLOT] >= GROUP_SLOT_LAG) &&
      (m_tok[`SFJ_TOK_GROUP] == m_tok[`SFJ_TOK_SLOT] - GROUP_SLOT_LAG)))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Decide row group j only from window groups j-1 and j of one crossing
  a_group_from_windows :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      (m_tok[`SFJ_TOK_GVALID] && (warm_reg == 2'd3)) |-> ($past(
      s_tok[`SFJ_TOK_GVALID], LAG
  ) && ($past(
      in_group, LAG
  ) == m_tok[`SFJ_TOK_GROUP]) && $past(
      s_tok[`SFJ_TOK_GVALID], LAG + 1
  ) && ($past(
      in_group, LAG + 1
  ) == m_tok[`SFJ_TOK_GROUP] - 4'd1) && ($past(
      s_tok[`SFJ_TOK_XNUM], LAG + 1
  ) == m_tok[`SFJ_TOK_XNUM])))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_no_group_no_cand :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) !m_tok[`SFJ_TOK_GVALID] |-> (m_cand == '0))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  generate
    for (genvar s = 0; s < SIZES; s++) begin : g_size
      a_at_most_12 :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) $countones(
          m_cand[s*CORE+:CORE]
      ) <= MAX_CAND)
      else sfj_chk_pkg::assertion_failed($sformatf("%m"));

      a_spaced :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) !crowded(
          m_cand[s*CORE+:CORE]
      ))
      else sfj_chk_pkg::assertion_failed($sformatf("%m"));

      a_spaced_across :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) follows |-> !crowded_across(
          tail_reg[s*2*COLS+:2*COLS], m_cand[s*CORE+:2*COLS]
      ))
      else sfj_chk_pkg::assertion_failed($sformatf("%m"));
    end
  endgenerate

endmodule

bind sfj_lmax sfj_lmax_chk u_sfj_lmax_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .s_tok (s_tok),
    .m_tok (m_tok),
    .m_cand(m_cand)
);
