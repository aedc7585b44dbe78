// Register block cover points
`include "sfj_defs.vh"

module sfj_csr_cov (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       s_apb_psel,
    input logic                       s_apb_penable,
    input logic                       s_apb_pwrite,
    input logic [`SFJ_APB_ADDR_W-1:2] s_apb_paddr,
    input logic                       s_apb_pready,
    input logic                       s_apb_pslverr,
    input logic                       s_swap_busy
);

  localparam logic [`SFJ_APB_ADDR_W-1:2] ADDR_WIN_HEIGHT = 14'h0019;

  // Note WIN_HEIGHT writes in their decision clock
  logic decision;
  logic height_write_reg;
  logic busy_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) decision <= 1'b0;
    else decision <= s_apb_psel && !s_apb_penable;
    height_write_reg <= decision && s_apb_psel && s_apb_penable && s_apb_pwrite &&
                        s_apb_paddr == ADDR_WIN_HEIGHT;
    busy_reg <= s_swap_busy;
  end

  // A refusal with the swap idle can only come from a field out of range
  c_height_illegal_refused :
  cover property (@(posedge clk) disable iff (!rst_n)
                  height_write_reg && !busy_reg && s_apb_pready && s_apb_pslverr);

  c_height_busy_refused :
  cover property (@(posedge clk) disable iff (!rst_n)
                  height_write_reg && busy_reg && s_apb_pready && s_apb_pslverr);

endmodule

bind sfj_csr sfj_csr_cov u_sfj_csr_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_apb_psel   (s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite (s_apb_pwrite),
    .s_apb_paddr  (s_apb_paddr[`SFJ_APB_ADDR_W-1:2]),
    .s_apb_pready (s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .s_swap_busy  (s_swap_busy)
);
