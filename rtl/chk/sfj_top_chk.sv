// Top-level checker
`include "sfj_defs.vh"

module sfj_top_chk (
    input logic clk,
    input logic rst_n,
    input logic swap_busy,
    input logic mht_table_load
);

  // Hold off checks in the last clock of a reset
  // disable iff reads rst_n after the clock edge, so an attempt that starts
  // in the last reset clock would see state that the reset has just cleared.
  logic rst_n_past;
  always_ff @(posedge clk) rst_n_past <= rst_n;

  // Keep the missing-HT table load inside the swap busy window
  // sfj_mht takes its active tables with the copy of the last group, some
  // 42 clocks after the swapping marker and later than any other unit. The
  // shadow tables are safe from APB writes only while the window refuses them.
  a_mht_load_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) mht_table_load |-> swap_busy);

endmodule

bind sfj_top sfj_top_chk u_sfj_top_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .swap_busy     (ttc_swap_busy),
    .mht_table_load(u_mht.table_load)
);
