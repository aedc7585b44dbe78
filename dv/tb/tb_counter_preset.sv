// Lane counter presets
`timescale 1ns / 1ps

module tb_counter_preset
  import tb_pkg::*;
(
    input  logic                                clk,
    input  bit                                  due,
    input  int unsigned                         clock,
    input  bit [   COUNTER_KINDS*LANES-1:0]     given,
    input  bit [COUNTER_KINDS*LANES*COUNT_W-1:0] value,
    output int unsigned                         written,
    output int unsigned                         errors
);

  localparam int COUNTERS = COUNTER_KINDS * LANES;

  initial begin
    written = 0;
    errors = 0;
  end

  // Write the lane counters halfway through the preset clock
  // The counters have no load port, so the values go straight into the
  // register of the counter block. A counter that counts or clears at the
  // end of this clock would not keep its preset, so that is an error; the
  // model refuses an event file that asks for it.
  always @(negedge clk) begin
    logic [COUNTERS*COUNT_W-1:0] counts;
    logic [COUNTERS*COUNT_W-1:0] mask;
    if (due) begin
      if ((tb_top.u_dut.u_csr.u_cnt.event_reg[COUNTERS-1:0] & given) != '0 ||
          tb_top.u_dut.u_csr.u_cnt.clear_reg !== 1'b0) begin
        $display("ERROR: tb: clock %0d: a lane counter preset meets a count or a clear", clock);
        errors++;
      end
      for (int counter = 0; counter < COUNTERS; counter++)
        mask[COUNT_W*counter+:COUNT_W] = {COUNT_W{given[counter]}};
      counts = tb_top.u_dut.u_csr.u_cnt.count_reg[COUNTERS*COUNT_W-1:0];
      tb_top.u_dut.u_csr.u_cnt.count_reg[COUNTERS*COUNT_W-1:0] = (counts & ~mask) | (value & mask);
      written += $countones(given);
    end
  end

  // Hold the counter checker's copy of each preset counter at the preset
  // Its step assertion compares every counter with its value of the clock
  // before, and a preset is no step. The copy is forced for one clock rather
  // than written, because its own always_ff block must be its only writer.
  for (genvar counter = 0; counter < COUNTERS; counter++) begin : g_checker
    bit held = 0;
    bit [COUNT_W-1:0] held_value;
    always @(negedge clk) begin
      if (held) begin
        release tb_top.u_dut.u_csr.u_sfj_csr_chk.g_counter[counter].count_prev;
        held = 0;
      end
      if (due && given[counter]) begin
        held_value = value[COUNT_W*counter+:COUNT_W];
        force tb_top.u_dut.u_csr.u_sfj_csr_chk.g_counter[counter].count_prev = held_value;
        held = 1;
      end
    end
  end

endmodule

bind tb_top tb_counter_preset u_counter_preset (
    .clk    (clk),
    .due    (preset_due),
    .clock  (preset_clock),
    .given  (preset_given),
    .value  (preset_value),
    .written(preset_written),
    .errors (preset_errors)
);
