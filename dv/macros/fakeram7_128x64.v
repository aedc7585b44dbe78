// Simulation model of the 128x64 single-port macro
module fakeram7_128x64 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 6:0] addr_in,
    input  wire [63:0] wd_in,
    output reg  [63:0] rd_out
);

  localparam integer DEPTH = 128;

  reg [63:0] mem[0:DEPTH-1];

  // Read or write on the rising edge
  // A write leaves the read port unknown, so a design that reads the port
  // after a write shows X in a four-state simulation.
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out <= 64'bx;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
