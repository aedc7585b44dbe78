// Cycle watchdog
`timescale 1ns / 1ps
module tb_watchdog (
    input logic        clk,
    input int unsigned frames_matched,
    input int unsigned cluster_frames_matched,
    input int unsigned responses_matched,
    input bit          frame_missed,
    input bit          cluster_frame_missed,
    input bit          response_missed
);

  int unsigned limit;
  int unsigned max_clocks;
  int unsigned clock;
  int unsigned frame_clock;
  int unsigned frame_count;
  int unsigned cluster_clock;
  int unsigned cluster_count;
  int unsigned response_clock;
  int unsigned response_count;
  bit fired;

  initial begin
    if (!$value$plusargs("watchdog=%d", limit))
      limit = 240;
    if (!$value$plusargs("max_clocks=%d", max_clocks))
      max_clocks = 4_000_000;
    clock = 0;
    frame_clock = 0;
    frame_count = 0;
    cluster_clock = 0;
    cluster_count = 0;
    response_clock = 0;
    response_count = 0;
    fired = 0;
  end

  // Sample between edges, after the monitor has handled the clock
  always @(negedge clk) begin
    if (frames_matched != frame_count) begin
      frame_count = frames_matched;
      frame_clock = clock;
    end
    if (cluster_frames_matched != cluster_count) begin
      cluster_count = cluster_frames_matched;
      cluster_clock = clock;
    end
    if (responses_matched != response_count) begin
      response_count = responses_matched;
      response_clock = clock;
    end
    if (!fired && frame_missed && clock - frame_clock > limit) begin
      $display("ERROR: tb: clock %0d: watchdog: listed frames are missing and none matched for %0d clocks",
               clock, clock - frame_clock);
      fired = 1;
    end
    if (!fired && cluster_frame_missed && clock - cluster_clock > limit) begin
      $display("ERROR: tb: clock %0d: watchdog: listed cluster frames are missing and none matched for %0d clocks",
               clock, clock - cluster_clock);
      fired = 1;
    end
    if (!fired && response_missed && clock - response_clock > limit) begin
      $display("ERROR: tb: clock %0d: watchdog: listed responses are missing and none matched for %0d clocks",
               clock, clock - response_clock);
      fired = 1;
    end
    if (!fired && clock >= max_clocks) begin
      $display("ERROR: tb: clock %0d: watchdog: the run passed %0d clocks", clock, max_clocks);
      fired = 1;
    end
    clock++;
  end

endmodule
