// Missing-HT unit checker
`include "sfj_defs.vh"

module sfj_mht_chk (
    input wire                                                   clk,
    input wire                                                   rst_n,
    input wire [                                 `SFJ_TOK_W-1:0] pick_tok_reg,
    input wire [       `SFJ_SIZES*`SFJ_CORE_COLS*`SFJ_SLOTS-1:0] match_reg,
    input wire [    `SFJ_SIZES*`SFJ_CORE_COLS*`SFJ_JET_ET_W-1:0] first_et_reg,
    input wire [    `SFJ_SIZES*`SFJ_CORE_COLS*`SFJ_JET_ET_W-1:0] second_et_reg,
    input wire [                                 `SFJ_SIZES-1:0] pick_sat_reg,
    input wire                                                   group_first_reg,
    input wire [`SFJ_SIZES*`SFJ_CORE_COLS*`SFJ_MHT_COLSUM_W-1:0] colsum_reg,
    input wire [                                 `SFJ_SIZES-1:0] sat_reg,
    input wire                                                   copy_load,
    input wire                                                   read_reg,
    input wire                                                   vector_last,
    input wire [                           `SFJ_MHT_TABLE_W-1:0] cos_reg,
    input wire [                           `SFJ_MHT_TABLE_W-1:0] sin_reg,
    input wire [                                `SFJ_XNUM_W-1:0] m_mht_xnum,
    input wire [                      `SFJ_SIZES*`SFJ_MHT_W-1:0] m_mht_x,
    input wire [                      `SFJ_SIZES*`SFJ_MHT_W-1:0] m_mht_y,
    input wire [                                 `SFJ_SIZES-1:0] m_mht_sat
);

  // Hold off checks in the last clock of a reset
  // disable iff reads rst_n after the clock edge, so an attempt that starts
  // in the last reset clock would see state that the reset has just cleared.
  logic rst_n_past;
  always_ff @(posedge clk) rst_n_past <= rst_n;

  localparam int NS = `SFJ_SIZES;
  localparam int COLS = `SFJ_CORE_COLS;
  localparam int SLOTS = `SFJ_SLOTS;
  localparam int ET_W = `SFJ_JET_ET_W;
  localparam int COLSUM_W = `SFJ_MHT_COLSUM_W;
  localparam int CROSSING_CLOCKS = 12;
  localparam int WAIT_W = 4;

  // Form the sums of each column one bit wider
  logic [NS*COLS*(COLSUM_W+1)-1:0] group_sum;
  logic [NS*COLS*(COLSUM_W+1)-1:0] running_sum;
  logic [NS*COLS-1:0] column_full;

  always_comb begin
    logic [COLSUM_W:0] group;
    for (int k = 0; k < NS * COLS; k++) begin
      group = (COLSUM_W + 1)'(first_et_reg[k*ET_W+:ET_W]) +
          (COLSUM_W + 1)'(second_et_reg[k*ET_W+:ET_W]);
      group_sum[k*(COLSUM_W+1)+:COLSUM_W+1] = group;
      running_sum[k*(COLSUM_W+1)+:COLSUM_W+1] = group + (COLSUM_W + 1)'(colsum_reg[k*COLSUM_W+:COLSUM_W]);
      column_full[k] = $countones(match_reg[k*SLOTS+:SLOTS]) <= 2;
    end
  end

  // Track a copy until its result is stored
  logic pending;
  always_ff @(posedge clk) begin
    if (!rst_n) pending <= 1'b0;
    else if (copy_load) pending <= 1'b1;
    else if (vector_last) pending <= 1'b0;
  end

  // Count the clocks since the last result
  logic [WAIT_W-1:0] since_result;
  always_ff @(posedge clk) begin
    if (!rst_n) since_result <= WAIT_W'(CROSSING_CLOCKS);
    else if (vector_last) since_result <= '0;
    else if (since_result < WAIT_W'(CROSSING_CLOCKS)) since_result <= since_result + 1'b1;
  end

  wire swap_copy = copy_load && pick_tok_reg[`SFJ_TOK_VALID] && pick_tok_reg[`SFJ_TOK_SWAP];
  wire group_valid = pick_tok_reg[`SFJ_TOK_VALID] && pick_tok_reg[`SFJ_TOK_GVALID];

  // Check the invariant of the column pick
  a_two_per_column :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) &column_full)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Check that the column sums clear at group 0 and never overflow
  a_clear_from_token :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
    group_first_reg == (group_valid && pick_tok_reg[`SFJ_TOK_GROUP] == 4'd0))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_clear_at_first_group :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
    group_first_reg |=> colsum_reg == $past(
      group_sum_low(group_sum)
  ) && sat_reg == $past(
      pick_sat_reg
  ))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_column_add :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
    group_valid && !group_first_reg |=> colsum_reg == $past(
      group_sum_low(running_sum)
  ))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_column_fits :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
    group_valid |-> group_sum_high(
      group_first_reg ? group_sum : running_sum
  ) == '0)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Check that every copy is read out before the next one
  a_copy_read_out :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
    copy_load |-> !pending || vector_last)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_copy_at_last_group :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
    copy_load |-> group_valid && pick_tok_reg[`SFJ_TOK_GROUP] == 4'd9)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_read_of_copy :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) read_reg |-> pending)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_result_of_copy :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) vector_last |-> pending)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Check that the tables change only with the copy of a swapping crossing
  a_tables_at_swap :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) !swap_copy |=> $stable(
      cos_reg
  ) && $stable(
      sin_reg
  ))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_tables_steady_in_read :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) read_reg |=> $stable(
      cos_reg
  ) && $stable(
      sin_reg
  ))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Check that the result changes once per crossing
  a_result_held :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) !vector_last |=> $stable(
      {m_mht_xnum, m_mht_x, m_mht_y, m_mht_sat}
  ))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_result_once_per_crossing :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
    vector_last |-> since_result >= WAIT_W'(CROSSING_CLOCKS - 1))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  function automatic logic [NS*COLS*COLSUM_W-1:0] group_sum_low(
      input logic [NS*COLS*(COLSUM_W+1)-1:0] sums);
    for (int k = 0; k < NS * COLS; k++)
    group_sum_low[k*COLSUM_W+:COLSUM_W] = sums[k*(COLSUM_W+1)+:COLSUM_W];
  endfunction

  function automatic logic [NS*COLS-1:0] group_sum_high(
      input logic [NS*COLS*(COLSUM_W+1)-1:0] sums);
    for (int k = 0; k < NS * COLS; k++) group_sum_high[k] = sums[k*(COLSUM_W+1)+COLSUM_W];
  endfunction

endmodule

bind sfj_mht sfj_mht_chk u_sfj_mht_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .pick_tok_reg   (pick_tok_reg),
    .match_reg      (match_reg),
    .first_et_reg   (first_et_reg),
    .second_et_reg  (second_et_reg),
    .pick_sat_reg   (pick_sat_reg),
    .group_first_reg(group_first_reg),
    .colsum_reg     (colsum_reg),
    .sat_reg        (sat_reg),
    .copy_load      (copy_load),
    .read_reg       (read_reg),
    .vector_last    (vector_last),
    .cos_reg        (cos_reg),
    .sin_reg        (sin_reg),
    .m_mht_xnum     (m_mht_xnum),
    .m_mht_x        (m_mht_x),
    .m_mht_y        (m_mht_y),
    .m_mht_sat      (m_mht_sat)
);
