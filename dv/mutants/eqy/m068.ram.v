// Abstract spy macro for the proof of m068

// Stand in for the read data of one macro
// The block is left as a black box and turned into a primary input, so both
// copies read the same free word in the same clock whatever the address.
(* blackbox *)
module m068_read_data (
    output wire [63:0] m_data
);
endmodule

module fakeram7_128x64 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 6:0] addr_in,
    input  wire [63:0] wd_in,
    output reg  [63:0] rd_out
);

  wire [63:0] data;

  m068_read_data u_data (.m_data(data));

  // Load the read port as the macro does
  // A write leaves the port at zero here instead of unknown.
  always @(posedge clk) begin
    if (ce_in) begin
      rd_out <= we_in ? 64'd0 : data;
    end
  end

endmodule
