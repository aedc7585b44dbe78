// Four instances and their merger
`timescale 1ns / 1ps

module tb_chip4;
  import tb_pkg::*;

  localparam realtime HALF_PERIOD = 1ns;
  localparam int INSTANCES = 4;
  localparam int WATCHDOG_MARGIN = 100;
  localparam int PROGRESS_CLOCKS = 2000;

  logic clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  // Instances, port p of the merger
  logic [INSTANCES*OUT_W-1:0] s_in_data;
  logic [INSTANCES-1:0] s_in_valid;
  logic [INSTANCES-1:0] s_in_first;
  logic [INSTANCES*OUT_W-1:0] s_clu_data;
  logic [INSTANCES-1:0] s_clu_valid;
  logic [INSTANCES-1:0] s_clu_first;
  bit closing = 0;
  bit opened[INSTANCES];
  bit events_ended[INSTANCES];
  int unsigned last_clock[INSTANCES];
  int unsigned frames_matched[INSTANCES];
  bit watchdog_fired[INSTANCES];
  int unsigned running_errors[INSTANCES];
  int unsigned instance_errors[INSTANCES];
  bit closed[INSTANCES];

  for (genvar p = 0; p < INSTANCES; p++) begin : g_instance
    chip4_instance #(
        .INDEX(p)
    ) u_instance (
        .clk           (clk),
        .closing       (closing),
        .m_out_data    (s_in_data[OUT_W*p+:OUT_W]),
        .m_out_valid   (s_in_valid[p]),
        .m_out_first   (s_in_first[p]),
        .m_clu_data    (s_clu_data[OUT_W*p+:OUT_W]),
        .m_clu_valid   (s_clu_valid[p]),
        .m_clu_first   (s_clu_first[p]),
        .opened        (opened[p]),
        .events_ended  (events_ended[p]),
        .last_clock    (last_clock[p]),
        .frames_matched(frames_matched[p]),
        .watchdog_fired(watchdog_fired[p]),
        .running_errors(running_errors[p]),
        .total_errors  (instance_errors[p]),
        .closed        (closed[p])
    );
  end

  // Merger
  logic merge_rst_n = 1'b0;
  logic [255:0] m_out_data;
  logic m_out_valid;
  logic m_out_first;
  logic [255:0] m_clu_data;
  logic m_clu_valid;
  logic m_clu_first;
  logic s_apb_psel;
  logic s_apb_penable;
  logic s_apb_pwrite;
  logic [15:0] s_apb_paddr;
  logic [31:0] s_apb_pwdata;
  logic [3:0] s_apb_pstrb;
  logic [2:0] s_apb_pprot;
  logic s_apb_pready;
  logic [31:0] s_apb_prdata;
  logic s_apb_pslverr;

  sfj_merge u_merge (
      .clk          (clk),
      .rst_n        (merge_rst_n),
      .s_in_data    (s_in_data),
      .s_in_valid   (s_in_valid),
      .s_in_first   (s_in_first),
      .s_clu_data   (s_clu_data),
      .s_clu_valid  (s_clu_valid),
      .s_clu_first  (s_clu_first),
      .m_out_data   (m_out_data),
      .m_out_valid  (m_out_valid),
      .m_out_first  (m_out_first),
      .m_clu_data   (m_clu_data),
      .m_clu_valid  (m_clu_valid),
      .m_clu_first  (m_clu_first),
      .s_apb_psel   (s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite (s_apb_pwrite),
      .s_apb_paddr  (s_apb_paddr),
      .s_apb_pwdata (s_apb_pwdata),
      .s_apb_pstrb  (s_apb_pstrb),
      .s_apb_pprot  (s_apb_pprot),
      .s_apb_pready (s_apb_pready),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pslverr(s_apb_pslverr)
  );

  tb_merge_apb_driver u_merge_apb (
      .clk    (clk),
      .rst_n  (merge_rst_n),
      .psel   (s_apb_psel),
      .penable(s_apb_penable),
      .pwrite (s_apb_pwrite),
      .paddr  (s_apb_paddr),
      .pwdata (s_apb_pwdata),
      .pstrb  (s_apb_pstrb),
      .pprot  (s_apb_pprot),
      .pready (s_apb_pready)
  );

  tb_merge_monitor u_merge_monitor (
      .clk          (clk),
      .rst_n        (merge_rst_n),
      .m_out_data   (m_out_data),
      .m_out_valid  (m_out_valid),
      .m_out_first  (m_out_first),
      .m_clu_data   (m_clu_data),
      .m_clu_valid  (m_clu_valid),
      .m_clu_first  (m_clu_first),
      .s_apb_psel   (s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite (s_apb_pwrite),
      .s_apb_pready (s_apb_pready),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pslverr(s_apb_pslverr)
  );

  tb_merge_watchdog u_watchdog (.clk(clk));

  // Run settings
  string test_name;
  string test_dir;
  string merge_events;
  int unsigned seed;
  int unsigned max_errors;
  int unsigned errors = 0;
  int unsigned clocks = 0;
  int unsigned reset_first[$];
  int unsigned reset_last[$];
  int unsigned merge_reset_clocks = 0;
  int unsigned ports_present[INSTANCES] = '{default: 0};
  int unsigned clusters_present[INSTANCES] = '{default: 0};

  // Read CLOCKS and RESET of the merger events; the APB driver reads its own records
  task automatic read_merge_events(input string path);
    int file;
    int number = 0;
    int count;
    string line;
    string keyword;
    int unsigned first;
    int unsigned last;

    file = $fopen(path, "r");
    if (file == 0) begin
      $display("ERROR: tb: cannot open merger events %s", path);
      errors++;
      return;
    end
    while ($fgets(line, file) > 0) begin
      number++;
      keyword = "";
      void'($sscanf(line, "%s", keyword));
      if (keyword == "CLOCKS") begin
        count = $sscanf(line, "CLOCKS %d", clocks);
        if (count != 1 || clocks == 0) begin
          $display("ERROR: tb: %s:%0d: unparsed CLOCKS record", path, number);
          errors++;
        end
      end else if (keyword == "RESET") begin
        count = $sscanf(line, "RESET %d %d", first, last);
        if (count != 2 || last < first) begin
          $display("ERROR: tb: %s:%0d: unparsed RESET record", path, number);
          errors++;
        end else begin
          reset_first.push_back(first);
          reset_last.push_back(last);
        end
      end
    end
    $fclose(file);
    if (clocks == 0 || reset_first.size() == 0 || reset_first[0] != 0) begin
      $display("ERROR: tb: %s: no CLOCKS record, or the first reset does not start in clock 0",
               path);
      errors++;
    end
    $display("tb: merger events %s: %0d clocks, %0d resets", path, clocks, reset_first.size());
  endtask

  function automatic bit merge_reset_low(input int unsigned clock);
    foreach (reset_first[index])
      if (clock >= reset_first[index] && clock <= reset_last[index])
        return 1;
    return 0;
  endfunction

  function automatic int unsigned sum_running();
    int unsigned total = errors + u_merge_apb.errors + u_merge_monitor.errors +
        sfj_chk_pkg::failures;
    for (int p = 0; p < INSTANCES; p++)
      total += running_errors[p];
    return total;
  endfunction

  // Count the beat 0s of both streams on the port pins while the merger runs
  always @(posedge clk)
    for (int p = 0; p < INSTANCES; p++) begin
      if (merge_rst_n && s_in_valid[p] === 1'b1 && s_in_first[p] === 1'b1)
        ports_present[p]++;
      if (merge_rst_n && s_clu_valid[p] === 1'b1 && s_clu_first[p] === 1'b1)
        clusters_present[p]++;
    end

  initial begin
    int unsigned clock;
    int unsigned total_errors;
    int unsigned failures;
    bit any_fired;

    if (!$value$plusargs("test_name=%s", test_name))
      test_name = "unnamed";
    if (!$value$plusargs("test_dir=%s", test_dir))
      test_dir = ".";
    if (!$value$plusargs("seed=%d", seed))
      seed = 0;
    if (!$value$plusargs("max_errors=%d", max_errors))
      max_errors = 100;
    if (!$value$plusargs("merge_events=%s", merge_events))
      merge_events = {test_dir, "/merge_events.txt"};
    $display("tb: test %s, seed %0d, four instances and the merger", test_name, seed);

    read_merge_events(merge_events);
    merge_rst_n = !merge_reset_low(0);
    merge_reset_clocks = merge_reset_low(0) ? 1 : 0;
    u_watchdog.arm(clocks + WATCHDOG_MARGIN);
    wait (opened.and());

    // Clock 0 is inside every reset
    for (clock = 0; clock < clocks; clock++) begin
      @(posedge clk);
      merge_rst_n <= !merge_reset_low(clock + 1);
      if (clock + 1 < clocks && merge_reset_low(clock + 1))
        merge_reset_clocks++;
      if (clock % PROGRESS_CLOCKS == 0 && clock != 0)
        $display("tb: clock %0d: frames matched %0d %0d %0d %0d, merged beats matched %0d and cluster beats %0d, %0d errors",
                 clock, frames_matched[0], frames_matched[1], frames_matched[2],
                 frames_matched[3], u_merge_monitor.out_matched, u_merge_monitor.clu_matched,
                 sum_running());
      any_fired = watchdog_fired.or();
      if (any_fired || sum_running() >= max_errors) begin
        $display("ERROR: tb: clock %0d: run stopped early", clock);
        errors++;
        break;
      end
    end

    // Close after every monitor has sampled the last clock
    @(negedge clk);
    closing = 1;
    wait (closed.and());
    for (int p = 0; p < INSTANCES; p++) begin
      if (!events_ended[p] || last_clock[p] >= clocks) begin
        $display("ERROR: tb: instance %0d: its events run to clock %0d, past the %0d clocks of the merger events",
                 p, last_clock[p], clocks);
        errors++;
      end
    end
    u_merge_apb.finish();
    u_merge_monitor.finish();
    $display("tb: merger: %0d clocks in reset, beat 0 on ports 0 to 3 in %0d, %0d, %0d and %0d clocks out of reset",
             merge_reset_clocks, ports_present[0], ports_present[1], ports_present[2],
             ports_present[3]);
    $display("tb: merger: cluster beat 0 on ports 0 to 3 in %0d, %0d, %0d and %0d clocks out of reset",
             clusters_present[0], clusters_present[1], clusters_present[2], clusters_present[3]);
    for (int p = 0; p < INSTANCES; p++) begin
      if (clusters_present[p] != ports_present[p]) begin
        $display("ERROR: tb: port %0d: %0d cluster beat 0s against %0d jet beat 0s", p,
                 clusters_present[p], ports_present[p]);
        errors++;
      end
    end

    total_errors = errors + u_merge_apb.errors + u_merge_monitor.errors;
    for (int p = 0; p < INSTANCES; p++)
      total_errors += instance_errors[p];
    failures = sfj_chk_pkg::failures;
    if (total_errors == 0 && failures == 0)
      $display("TEST PASSED %s", test_name);
    else
      $error("TEST FAILED %s: %0d errors, %0d assertion failures", test_name, total_errors,
             failures);
    $finish;
  end

endmodule
