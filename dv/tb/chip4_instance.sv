// One instance of the four-instance testbench
`timescale 1ns / 1ps
module chip4_instance
  import tb_pkg::*;
#(
    parameter int INDEX = 0
) (
    input  logic             clk,
    input  bit               closing,
    output logic [OUT_W-1:0] m_out_data,
    output logic             m_out_valid,
    output logic             m_out_first,
    output logic [OUT_W-1:0] m_clu_data,
    output logic             m_clu_valid,
    output logic             m_clu_first,
    output bit               opened,
    output bit               events_ended,
    output int unsigned      last_clock,
    output int unsigned      frames_matched,
    output bit               watchdog_fired,
    output int unsigned      running_errors,
    output int unsigned      total_errors,
    output bit               closed
);

  // Pins of the instance
  logic rst_n = 1'b0;
  logic orbit_marker;
  logic swap_enable;
  logic [LANES*LANE_W-1:0] lane_data;
  logic psel;
  logic penable;
  logic pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  int unsigned cluster_frames_matched;
  int unsigned responses_matched;
  bit frame_missed;
  bit cluster_frame_missed;
  bit response_missed;

  sfj_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_lane_data  (lane_data),
      .orbit_marker (orbit_marker),
      .swap_enable  (swap_enable),
      .m_out_data   (m_out_data),
      .m_out_valid  (m_out_valid),
      .m_out_first  (m_out_first),
      .m_clu_data   (m_clu_data),
      .m_clu_valid  (m_clu_valid),
      .m_clu_first  (m_clu_first),
      .s_apb_psel   (psel),
      .s_apb_penable(penable),
      .s_apb_pwrite (pwrite),
      .s_apb_paddr  (paddr),
      .s_apb_pwdata (pwdata),
      .s_apb_pstrb  (pstrb),
      .s_apb_pprot  (pprot),
      .s_apb_pready (pready),
      .s_apb_prdata (prdata),
      .s_apb_pslverr(pslverr)
  );

  tb_ttc_driver u_ttc (
      .orbit_marker(orbit_marker),
      .swap_enable (swap_enable)
  );

  chip_stimulus u_stimulus (
      .rst_n    (rst_n),
      .lane_data(lane_data),
      .psel     (psel),
      .penable  (penable),
      .pwrite   (pwrite),
      .paddr    (paddr),
      .pwdata   (pwdata),
      .pstrb    (pstrb),
      .pprot    (pprot),
      .pready   (pready)
  );

  tb_out_monitor u_monitor (
      .clk              (clk),
      .rst_n            (rst_n),
      .orbit_marker     (orbit_marker),
      .m_out_data       (m_out_data),
      .m_out_valid      (m_out_valid),
      .m_out_first      (m_out_first),
      .m_clu_data       (m_clu_data),
      .m_clu_valid      (m_clu_valid),
      .m_clu_first      (m_clu_first),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pready           (pready),
      .prdata           (prdata),
      .pslverr          (pslverr),
      .frames_matched        (frames_matched),
      .cluster_frames_matched(cluster_frames_matched),
      .responses_matched     (responses_matched),
      .frame_missed          (frame_missed),
      .cluster_frame_missed  (cluster_frame_missed),
      .response_missed       (response_missed)
  );

  tb_watchdog u_watchdog (
      .clk              (clk),
      .frames_matched        (frames_matched),
      .cluster_frames_matched(cluster_frames_matched),
      .responses_matched     (responses_matched),
      .frame_missed          (frame_missed),
      .cluster_frame_missed  (cluster_frame_missed),
      .response_missed       (response_missed)
  );

  string label;
  int unsigned clock = 0;
  int unsigned errors = 0;
  int unsigned marker_count = 0;
  // rst_n starts low, so clock 0 is in reset
  int unsigned reset_clocks = 1;

  always_comb watchdog_fired = u_watchdog.fired;
  always_comb events_ended = u_stimulus.events_ended;
  always_comb last_clock = u_stimulus.last_clock;
  always_comb running_errors = errors + u_stimulus.errors + u_stimulus.u_apb.errors + u_monitor.errors;

  function automatic string path_of(input string test_dir, input string name);
    string value;
    if (!$value$plusargs($sformatf("%s_%0d=%%s", name, INDEX), value))
      value = $sformatf("%s/%s_%0d.txt", test_dir, name, INDEX);
    return value;
  endfunction

  // Open the files, then drive the pins of each next clock after its edge
  initial begin
    string test_dir;
    if (!$value$plusargs("test_dir=%s", test_dir))
      test_dir = ".";
    label = $sformatf("%0d", INDEX);
    u_monitor.load_expected(path_of(test_dir, "expected"));
    u_monitor.open_received(path_of(test_dir, "received"));
    u_stimulus.open_events(label, path_of(test_dir, "events"));
    opened = 1;
    forever begin
      @(posedge clk);
      u_stimulus.u_apb.tick(clock);
      u_stimulus.prepare_clock(clock + 1);
      if (u_stimulus.reset_low(clock + 1))
        reset_clocks++;
      if (u_stimulus.marker_next)
        marker_count++;
      rst_n <= !u_stimulus.reset_low(clock + 1);
      u_ttc.drive(u_stimulus.marker_next, u_stimulus.swap_level);
      clock++;
    end
  end

  // Close the monitor and report once the bench has sampled the last clock
  always @(posedge closing) begin
    if (u_watchdog.fired)
      errors++;
    u_monitor.finish();
    $display("tb: instance %s: %0d slots, %0d lane frames, %0d register transfers, %0d orbit markers, %0d clocks in reset",
             label, u_stimulus.slot_count, u_stimulus.u_lanes.frames_built,
             u_stimulus.u_apb.transfers, marker_count, reset_clocks);
    $display("tb: instance %s: %0d frames and %0d cluster frames matched, %0d cut by reset or the end, %0d responses matched",
             label, u_monitor.frames_matched, u_monitor.cluster_frames_matched,
             u_monitor.frames_cut[JET_FRAME], u_monitor.responses_matched);
    if (u_monitor.latency_count != 0)
      $display("tb: instance %s: latency %0d to %0d clocks over %0d frames (specification %0d)",
               label, u_monitor.latency_min, u_monitor.latency_max, u_monitor.latency_count,
               LATENCY);
    if (u_monitor.records_consumed != u_monitor.records_total) begin
      $display("ERROR: tb: instance %s: %0d of %0d expected records consumed", label,
               u_monitor.records_consumed, u_monitor.records_total);
      errors++;
    end
    if (u_monitor.frames_matched == 0) begin
      $display("ERROR: tb: instance %s: no frame was matched, so the run checked nothing", label);
      errors++;
    end
    if (u_monitor.cluster_frames_matched == 0) begin
      $display("ERROR: tb: instance %s: no cluster frame was matched", label);
      errors++;
    end
    total_errors = errors + u_stimulus.errors + u_stimulus.u_apb.errors + u_monitor.errors;
    closed = 1;
  end

endmodule
