// Configuration swap cover points
`include "sfj_defs.vh"

module sfj_ttc_cov (
    input logic clk,
    input logic rst_n,
    input logic orbit_marker,
    input logic swap_enable,
    input logic s_swap_req,
    input logic m_swap_pending,
    input logic m_rx_search,
    input logic m_rx_drain_end
);

  c_swap_req_disabled :
  cover property (@(posedge clk) disable iff (!rst_n) s_swap_req && !swap_enable);

  c_swap_held :
  cover property (@(posedge clk) disable iff (!rst_n) m_swap_pending && orbit_marker && !swap_enable);

  // A locking marker in the first clock after a resync drain, where the
  // receivers search in the clock after the phase dropped to rest
  logic drain_end_q;
  always_ff @(posedge clk) drain_end_q <= m_rx_drain_end;

  c_drain_end_search :
  cover property (@(posedge clk) disable iff (!rst_n) drain_end_q && m_rx_search);

endmodule

bind sfj_ttc sfj_ttc_cov u_sfj_ttc_cov (
    .clk           (clk),
    .rst_n         (rst_n),
    .orbit_marker  (orbit_marker),
    .swap_enable   (swap_enable),
    .s_swap_req    (s_swap_req),
    .m_swap_pending(m_swap_pending),
    .m_rx_search   (m_rx_search),
    .m_rx_drain_end(m_rx_drain_end)
);
