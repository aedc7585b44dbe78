// Cycle watchdog
`timescale 1ns / 1ps
module tb_merge_watchdog (
    input logic clk
);

  int unsigned clock = 0;
  int unsigned limit = 0;
  string test_name;

  initial begin
    if (!$value$plusargs("test_name=%s", test_name))
      test_name = "unnamed";
  end

  // End the run with a failure once clock n is reached
  task automatic arm(input int unsigned clocks);
    limit = clocks;
  endtask

  always @(posedge clk) begin
    if (limit != 0 && clock >= limit) begin
      $display("ERROR: tb: clock %0d: watchdog: the run did not end within %0d clocks", clock,
               limit);
      $error("TEST FAILED %s: watchdog", test_name);
      $finish;
    end
    clock++;
  end

endmodule
