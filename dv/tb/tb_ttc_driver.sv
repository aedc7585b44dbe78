// Orbit marker and swap enable driver
`timescale 1ns / 1ps
module tb_ttc_driver (
    output logic orbit_marker,
    output logic swap_enable
);

  int unsigned markers_sent = 0;

  initial begin
    orbit_marker = 1'b0;
    swap_enable = 1'b0;
  end

  // Drive both pins for the next clock
  task automatic drive(input bit marker, input bit enable);
    orbit_marker <= marker;
    swap_enable <= enable;
    if (marker)
      markers_sent++;
  endtask

endmodule
