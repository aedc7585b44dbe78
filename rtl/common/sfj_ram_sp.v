// Single-port spy RAM
module sfj_ram_sp #(
    parameter integer WIDTH  = 64,
    parameter integer ADDR_W = 7
) (
    input  wire              clk,
    input  wire              s_ce,
    input  wire              s_we,
    input  wire [ADDR_W-1:0] s_addr,
    input  wire [ WIDTH-1:0] s_wdata,
    output wire [ WIDTH-1:0] m_rdata
);

  // WIDTH must be a multiple of the macro width and the array at most 128
  // rows deep, because the macro has no write mask and one bank is placed.
  localparam integer MACRO_W = 64;
  localparam integer MACROS = WIDTH / MACRO_W;

  // Place one macro per 64-bit column
  genvar column;
  generate
    for (column = 0; column < MACROS; column = column + 1) begin : g_column
      fakeram7_128x64 u_macro (
          .clk    (clk),
          .ce_in  (s_ce),
          .we_in  (s_we),
          .addr_in(s_addr),
          .wd_in  (s_wdata[MACRO_W*column+:MACRO_W]),
          .rd_out (m_rdata[MACRO_W*column+:MACRO_W])
      );
    end
  endgenerate

endmodule
