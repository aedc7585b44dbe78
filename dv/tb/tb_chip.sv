// Two-instance chip testbench
`timescale 1ns / 1ps

module tb_chip;
  import tb_pkg::*;

  // The logic has no delays, so the period is 2 ns as in tb_top
  localparam realtime HALF_PERIOD = 1ns;
  localparam int PROGRESS_SLOTS = 500;

  // Common pins
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic orbit_marker;
  logic swap_enable;

  always #(HALF_PERIOD) clk = ~clk;

  tb_ttc_driver u_ttc (
      .orbit_marker(orbit_marker),
      .swap_enable (swap_enable)
  );

  // Instance A, global columns 0 to 27
  logic [LANES*LANE_W-1:0] a_lane_data;
  logic [OUT_W-1:0] a_out_data;
  logic a_out_valid;
  logic a_out_first;
  logic [OUT_W-1:0] a_clu_data;
  logic a_clu_valid;
  logic a_clu_first;
  logic a_psel;
  logic a_penable;
  logic a_pwrite;
  logic [15:0] a_paddr;
  logic [31:0] a_pwdata;
  logic [3:0] a_pstrb;
  logic [2:0] a_pprot;
  logic a_pready;
  logic [31:0] a_prdata;
  logic a_pslverr;
  int unsigned a_frames_matched;
  int unsigned a_cluster_frames_matched;
  int unsigned a_responses_matched;
  bit a_frame_missed;
  bit a_cluster_frame_missed;
  bit a_response_missed;

  sfj_top u_dut_a (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_lane_data  (a_lane_data),
      .orbit_marker (orbit_marker),
      .swap_enable  (swap_enable),
      .m_out_data   (a_out_data),
      .m_out_valid  (a_out_valid),
      .m_out_first  (a_out_first),
      .m_clu_data   (a_clu_data),
      .m_clu_valid  (a_clu_valid),
      .m_clu_first  (a_clu_first),
      .s_apb_psel   (a_psel),
      .s_apb_penable(a_penable),
      .s_apb_pwrite (a_pwrite),
      .s_apb_paddr  (a_paddr),
      .s_apb_pwdata (a_pwdata),
      .s_apb_pstrb  (a_pstrb),
      .s_apb_pprot  (a_pprot),
      .s_apb_pready (a_pready),
      .s_apb_prdata (a_prdata),
      .s_apb_pslverr(a_pslverr)
  );

  chip_stimulus u_stimulus_a (
      .rst_n    (rst_n),
      .lane_data(a_lane_data),
      .psel     (a_psel),
      .penable  (a_penable),
      .pwrite   (a_pwrite),
      .paddr    (a_paddr),
      .pwdata   (a_pwdata),
      .pstrb    (a_pstrb),
      .pprot    (a_pprot),
      .pready   (a_pready)
  );

  tb_out_monitor u_monitor_a (
      .clk              (clk),
      .rst_n            (rst_n),
      .orbit_marker     (orbit_marker),
      .m_out_data       (a_out_data),
      .m_out_valid      (a_out_valid),
      .m_out_first      (a_out_first),
      .m_clu_data       (a_clu_data),
      .m_clu_valid      (a_clu_valid),
      .m_clu_first      (a_clu_first),
      .psel             (a_psel),
      .penable          (a_penable),
      .pwrite           (a_pwrite),
      .paddr            (a_paddr),
      .pwdata           (a_pwdata),
      .pstrb            (a_pstrb),
      .pready           (a_pready),
      .prdata           (a_prdata),
      .pslverr          (a_pslverr),
      .frames_matched        (a_frames_matched),
      .cluster_frames_matched(a_cluster_frames_matched),
      .responses_matched     (a_responses_matched),
      .frame_missed          (a_frame_missed),
      .cluster_frame_missed  (a_cluster_frame_missed),
      .response_missed       (a_response_missed)
  );

  tb_watchdog u_watchdog_a (
      .clk              (clk),
      .frames_matched        (a_frames_matched),
      .cluster_frames_matched(a_cluster_frames_matched),
      .responses_matched     (a_responses_matched),
      .frame_missed          (a_frame_missed),
      .cluster_frame_missed  (a_cluster_frame_missed),
      .response_missed       (a_response_missed)
  );

  // Instance B, global columns 16 to 43
  logic [LANES*LANE_W-1:0] b_lane_data;
  logic [OUT_W-1:0] b_out_data;
  logic b_out_valid;
  logic b_out_first;
  logic [OUT_W-1:0] b_clu_data;
  logic b_clu_valid;
  logic b_clu_first;
  logic b_psel;
  logic b_penable;
  logic b_pwrite;
  logic [15:0] b_paddr;
  logic [31:0] b_pwdata;
  logic [3:0] b_pstrb;
  logic [2:0] b_pprot;
  logic b_pready;
  logic [31:0] b_prdata;
  logic b_pslverr;
  int unsigned b_frames_matched;
  int unsigned b_cluster_frames_matched;
  int unsigned b_responses_matched;
  bit b_frame_missed;
  bit b_cluster_frame_missed;
  bit b_response_missed;

  sfj_top u_dut_b (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_lane_data  (b_lane_data),
      .orbit_marker (orbit_marker),
      .swap_enable  (swap_enable),
      .m_out_data   (b_out_data),
      .m_out_valid  (b_out_valid),
      .m_out_first  (b_out_first),
      .m_clu_data   (b_clu_data),
      .m_clu_valid  (b_clu_valid),
      .m_clu_first  (b_clu_first),
      .s_apb_psel   (b_psel),
      .s_apb_penable(b_penable),
      .s_apb_pwrite (b_pwrite),
      .s_apb_paddr  (b_paddr),
      .s_apb_pwdata (b_pwdata),
      .s_apb_pstrb  (b_pstrb),
      .s_apb_pprot  (b_pprot),
      .s_apb_pready (b_pready),
      .s_apb_prdata (b_prdata),
      .s_apb_pslverr(b_pslverr)
  );

  chip_stimulus u_stimulus_b (
      .rst_n    (rst_n),
      .lane_data(b_lane_data),
      .psel     (b_psel),
      .penable  (b_penable),
      .pwrite   (b_pwrite),
      .paddr    (b_paddr),
      .pwdata   (b_pwdata),
      .pstrb    (b_pstrb),
      .pprot    (b_pprot),
      .pready   (b_pready)
  );

  tb_out_monitor u_monitor_b (
      .clk              (clk),
      .rst_n            (rst_n),
      .orbit_marker     (orbit_marker),
      .m_out_data       (b_out_data),
      .m_out_valid      (b_out_valid),
      .m_out_first      (b_out_first),
      .m_clu_data       (b_clu_data),
      .m_clu_valid      (b_clu_valid),
      .m_clu_first      (b_clu_first),
      .psel             (b_psel),
      .penable          (b_penable),
      .pwrite           (b_pwrite),
      .paddr            (b_paddr),
      .pwdata           (b_pwdata),
      .pstrb            (b_pstrb),
      .pready           (b_pready),
      .prdata           (b_prdata),
      .pslverr          (b_pslverr),
      .frames_matched        (b_frames_matched),
      .cluster_frames_matched(b_cluster_frames_matched),
      .responses_matched     (b_responses_matched),
      .frame_missed          (b_frame_missed),
      .cluster_frame_missed  (b_cluster_frame_missed),
      .response_missed       (b_response_missed)
  );

  tb_watchdog u_watchdog_b (
      .clk              (clk),
      .frames_matched        (b_frames_matched),
      .cluster_frames_matched(b_cluster_frames_matched),
      .responses_matched     (b_responses_matched),
      .frame_missed          (b_frame_missed),
      .cluster_frame_missed  (b_cluster_frame_missed),
      .response_missed       (b_response_missed)
  );

  // Run settings
  string test_name;
  string test_dir;
  string events_a;
  string events_b;
  string expect_a;
  string expect_b;
  string received_a;
  string received_b;
  int unsigned seed;
  int unsigned max_errors;
  int unsigned errors = 0;
  int unsigned total_errors;
  int unsigned failures;

  // Common pin state and its cover points
  bit swap_previous = 0;
  int unsigned mark_count = 0;
  int unsigned swap_enable_changes = 0;
  int unsigned disagreements = 0;

  function automatic string plusarg_path(input string name, input string fallback);
    string value;
    if (!$value$plusargs({name, "=%s"}, value))
      value = {test_dir, "/", fallback};
    return value;
  endfunction

  // Drive the common pins from A and check that B's file asks for the same
  task automatic prepare_clock(input int unsigned clock);
    bit reset_a;
    bit reset_b;

    u_stimulus_a.prepare_clock(clock);
    u_stimulus_b.prepare_clock(clock);
    reset_a = u_stimulus_a.reset_low(clock);
    reset_b = u_stimulus_b.reset_low(clock);
    if (reset_a != reset_b || u_stimulus_a.marker_next != u_stimulus_b.marker_next
        || u_stimulus_a.swap_level != u_stimulus_b.swap_level) begin
      disagreements++;
      if (disagreements <= 5)
        $display("ERROR: tb: clock %0d: the event files disagree on the common pins: reset %b/%b, marker %b/%b, swap_enable %b/%b",
                 clock, reset_a, reset_b, u_stimulus_a.marker_next, u_stimulus_b.marker_next,
                 u_stimulus_a.swap_level, u_stimulus_b.swap_level);
      errors++;
    end

    if (u_stimulus_a.marker_next)
      mark_count++;
    if (u_stimulus_a.swap_level != swap_previous)
      swap_enable_changes++;
    swap_previous = u_stimulus_a.swap_level;
    rst_n <= !reset_a;
    u_ttc.drive(u_stimulus_a.marker_next, u_stimulus_a.swap_level);
  endtask

  task automatic report_instance(input string name, input int unsigned slots,
                                 input int unsigned frames_built, input int unsigned transfers,
                                 input int unsigned matched, input int unsigned cluster_matched,
                                 input int unsigned cut,
                                 input int unsigned responses, input int latency_min,
                                 input int latency_max, input int unsigned latency_count);
    $display("tb: instance %s: %0d slots, %0d lane frames, %0d register transfers", name, slots,
             frames_built, transfers);
    $display("tb: instance %s: %0d frames and %0d cluster frames matched, %0d cut by reset or the end, %0d responses matched",
             name, matched, cluster_matched, cut, responses);
    if (latency_count != 0)
      $display("tb: instance %s: latency %0d to %0d clocks over %0d frames (specification %0d)",
               name, latency_min, latency_max, latency_count, LATENCY);
  endtask

  task automatic report_cover(input string name, input int unsigned slips,
                              input int unsigned header_markers, input int unsigned crc_bad,
                              input int unsigned trailer_markers, input int unsigned lanes_off,
                              input int unsigned reads, input int unsigned writes,
                              input int unsigned swap_requests);
    $display("tb: cover instance %s: slips %0d, header markers %0d, bad CRCs %0d, trailer markers %0d, lanes off %0d",
             name, slips, header_markers, crc_bad, trailer_markers, lanes_off);
    $display("tb: cover instance %s: APB reads %0d, writes %0d, swap requests %0d", name, reads,
             writes, swap_requests);
  endtask

  // Count the unmatched records of one monitor
  function automatic int unsigned closing_errors(input string name, input int unsigned consumed,
                                                 input int unsigned total,
                                                 input int unsigned matched);
    int unsigned found = 0;
    if (consumed != total) begin
      $display("ERROR: tb: instance %s: %0d of %0d expected records consumed", name, consumed,
               total);
      found++;
    end
    if (matched == 0) begin
      $display("ERROR: tb: instance %s: no expected record was matched, so the run checked nothing",
               name);
      found++;
    end
    return found;
  endfunction

  initial begin
    int unsigned clock;
    int unsigned last_clock;

    if (!$value$plusargs("test_name=%s", test_name))
      test_name = "unnamed";
    if (!$value$plusargs("test_dir=%s", test_dir))
      test_dir = ".";
    if (!$value$plusargs("seed=%d", seed))
      seed = 0;
    if (!$value$plusargs("max_errors=%d", max_errors))
      max_errors = 100;
    events_a = plusarg_path("events_a", "events_a.txt");
    events_b = plusarg_path("events_b", "events_b.txt");
    expect_a = plusarg_path("expect_a", "expected_a.txt");
    expect_b = plusarg_path("expect_b", "expected_b.txt");
    received_a = plusarg_path("received_a", "received_a.txt");
    received_b = plusarg_path("received_b", "received_b.txt");
    $display("tb: test %s, seed %0d, two instances", test_name, seed);

    rst_n = 1'b0;
    u_monitor_a.load_expected(expect_a);
    u_monitor_b.load_expected(expect_b);
    u_monitor_a.open_received(received_a);
    u_monitor_b.open_received(received_b);
    u_stimulus_a.open_events("A", events_a);
    u_stimulus_b.open_events("B", events_b);
    if (u_stimulus_a.base != u_stimulus_b.base
        || u_stimulus_a.reset_clocks != u_stimulus_b.reset_clocks) begin
      $display("ERROR: tb: the event files start their slots in clocks %0d and %0d",
               u_stimulus_a.base, u_stimulus_b.base);
      errors++;
    end

    // Clock 0 is inside the initial reset and carries idle pins
    clock = 0;
    forever begin
      @(posedge clk);
      u_stimulus_a.u_apb.tick(clock);
      u_stimulus_b.u_apb.tick(clock);
      last_clock = u_stimulus_a.last_clock > u_stimulus_b.last_clock ? u_stimulus_a.last_clock
                                                                      : u_stimulus_b.last_clock;
      if (clock >= last_clock && u_stimulus_a.events_ended && u_stimulus_b.events_ended)
        break;
      prepare_clock(clock + 1);
      if ((clock - u_stimulus_a.base) % (BEATS * PROGRESS_SLOTS) == 0 && clock > u_stimulus_a.base)
        $display("tb: clock %0d: A matched %0d frames, B matched %0d frames, %0d errors, %0d assertion failures",
                 clock, u_monitor_a.frames_matched, u_monitor_b.frames_matched,
                 u_monitor_a.errors + u_monitor_b.errors + errors, sfj_chk_pkg::failures);
      if (u_watchdog_a.fired || u_watchdog_b.fired
          || u_monitor_a.errors + u_monitor_b.errors + errors + u_stimulus_a.errors
             + u_stimulus_b.errors + u_stimulus_a.u_apb.errors + u_stimulus_b.u_apb.errors
             + sfj_chk_pkg::failures >= max_errors) begin
        $display("ERROR: tb: clock %0d: run stopped early", clock);
        errors++;
        break;
      end
      clock++;
    end

    // Close after the monitors have sampled the last clock
    @(negedge clk);
    if (u_watchdog_a.fired || u_watchdog_b.fired)
      errors++;
    u_monitor_a.finish();
    u_monitor_b.finish();

    report_instance("A", u_stimulus_a.slot_count, u_stimulus_a.u_lanes.frames_built,
                    u_stimulus_a.u_apb.transfers, u_monitor_a.frames_matched,
                    u_monitor_a.cluster_frames_matched, u_monitor_a.frames_cut[JET_FRAME],
                    u_monitor_a.responses_matched,
                    u_monitor_a.latency_min, u_monitor_a.latency_max, u_monitor_a.latency_count);
    report_instance("B", u_stimulus_b.slot_count, u_stimulus_b.u_lanes.frames_built,
                    u_stimulus_b.u_apb.transfers, u_monitor_b.frames_matched,
                    u_monitor_b.cluster_frames_matched, u_monitor_b.frames_cut[JET_FRAME],
                    u_monitor_b.responses_matched,
                    u_monitor_b.latency_min, u_monitor_b.latency_max, u_monitor_b.latency_count);
    $display("tb: cover common pins: %0d orbit markers, %0d swap_enable changes", mark_count,
             swap_enable_changes);
    report_cover("A", u_stimulus_a.cover_slip, u_stimulus_a.cover_header_marker,
                 u_stimulus_a.cover_crc_bad, u_stimulus_a.cover_trailer_marker,
                 u_stimulus_a.cover_lane_off, u_stimulus_a.cover_apb_read,
                 u_stimulus_a.cover_apb_write, u_stimulus_a.cover_swap_request);
    report_cover("B", u_stimulus_b.cover_slip, u_stimulus_b.cover_header_marker,
                 u_stimulus_b.cover_crc_bad, u_stimulus_b.cover_trailer_marker,
                 u_stimulus_b.cover_lane_off, u_stimulus_b.cover_apb_read,
                 u_stimulus_b.cover_apb_write, u_stimulus_b.cover_swap_request);
    $display("tb: cover frames back to back A %0d B %0d, PSLVERR A %0d B %0d",
             u_monitor_a.cover_back_to_back, u_monitor_b.cover_back_to_back,
             u_monitor_a.cover_slave_error, u_monitor_b.cover_slave_error);

    total_errors = errors + u_stimulus_a.errors + u_stimulus_b.errors + u_stimulus_a.u_apb.errors
                   + u_stimulus_b.u_apb.errors + u_monitor_a.errors + u_monitor_b.errors;
    total_errors += closing_errors("A", u_monitor_a.records_consumed, u_monitor_a.records_total,
                                   u_monitor_a.frames_matched + u_monitor_a.responses_matched);
    total_errors += closing_errors("B", u_monitor_b.records_consumed, u_monitor_b.records_total,
                                   u_monitor_b.frames_matched + u_monitor_b.responses_matched);
    if (u_monitor_a.cluster_frames_matched == 0 || u_monitor_b.cluster_frames_matched == 0) begin
      $display("ERROR: tb: cluster frames matched: A %0d, B %0d; each instance must match some",
               u_monitor_a.cluster_frames_matched, u_monitor_b.cluster_frames_matched);
      total_errors++;
    end

    // Take the failed assertions of the checkers of both instances
    failures = sfj_chk_pkg::failures;

    if (total_errors == 0 && failures == 0)
      $display("TEST PASSED %s", test_name);
    else
      $error("TEST FAILED %s: %0d errors, %0d assertion failures", test_name, total_errors,
             failures);
    $finish;
  end

endmodule
