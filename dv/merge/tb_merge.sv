// Merger testbench
`timescale 1ns / 1ps

module tb_merge;

  // The logic has no delays, so the period is 2 ns rather than the 480 MHz
  // one, and a log time t in ns is clock (t - 1) / 2.
  localparam realtime HALF_PERIOD = 1ns;
  localparam int WATCHDOG_MARGIN = 100;

  // Clock and pins
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [1023:0] s_in_data;
  logic [3:0] s_in_valid;
  logic [3:0] s_in_first;
  logic [1023:0] s_clu_data;
  logic [3:0] s_clu_valid;
  logic [3:0] s_clu_first;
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

  always #(HALF_PERIOD) clk = ~clk;

  sfj_merge u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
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

  tb_merge_port_driver u_ports (
      .clk        (clk),
      .s_in_data  (s_in_data),
      .s_in_valid (s_in_valid),
      .s_in_first (s_in_first),
      .s_clu_data (s_clu_data),
      .s_clu_valid(s_clu_valid),
      .s_clu_first(s_clu_first)
  );

  tb_merge_apb_driver u_apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (s_apb_psel),
      .penable(s_apb_penable),
      .pwrite (s_apb_pwrite),
      .paddr  (s_apb_paddr),
      .pwdata (s_apb_pwdata),
      .pstrb  (s_apb_pstrb),
      .pprot  (s_apb_pprot),
      .pready (s_apb_pready)
  );

  tb_merge_monitor u_monitor (
      .clk          (clk),
      .rst_n        (rst_n),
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
  string events_path;
  int unsigned seed;
  int unsigned max_errors;
  int unsigned progress_frames;
  int unsigned watchdog_limit;

  // Events file
  int unsigned errors = 0;
  int unsigned clocks = 0;
  int unsigned word_lines = 0;
  int unsigned cluster_word_lines = 0;
  int unsigned apb_lines = 0;
  int unsigned reset_start[$];
  int unsigned reset_end[$];
  int reset_index = 0;

  task automatic fail(input string message);
    errors++;
    $display("ERROR: tb: %s", message);
  endtask

  function automatic bit is_blank(input string text);
    byte character;
    for (int index = 0; index < text.len(); index++) begin
      character = text.getc(index);
      if (character != " " && character != "\t" && character != "\n" && character != 8'd13)
        return 0;
    end
    return 1;
  endfunction

  // Read CLOCKS and RESET and check that every record is known
  task automatic read_events(input string path);
    int file;
    int number;
    int count;
    int position;
    string line;
    string keyword;
    string extra;
    int unsigned first_clock;
    int unsigned last_clock;
    bit clocks_given;

    file = $fopen(path, "r");
    if (file == 0) begin
      fail($sformatf("cannot open events file %s", path));
      return;
    end
    number = 0;
    clocks_given = 0;
    while ($fgets(line, file) > 0) begin
      number++;
      if (line.getc(0) == "W") begin
        word_lines++;
        continue;
      end
      if (line.getc(0) == "C" && line.getc(1) == "W") begin
        cluster_word_lines++;
        continue;
      end
      if (line.getc(0) == "#" || is_blank(line))
        continue;
      keyword = "";
      extra = "";
      void'($sscanf(line, "%s", keyword));
      if (line.getc(0) == " " || line.getc(0) == "\t") begin
        fail($sformatf("%s:%0d: record does not start in column 1", path, number));
      end else if (keyword == "APB") begin
        apb_lines++;
      end else if (keyword == "CLOCKS") begin
        count = $sscanf({line, " ."}, "CLOCKS %d %s", clocks, extra);
        if (count != 2 || extra != "." || clocks_given || clocks == 0)
          fail($sformatf("%s:%0d: unparsed or second CLOCKS record", path, number));
        clocks_given = 1;
      end else if (keyword == "RESET") begin
        count = $sscanf({line, " ."}, "RESET %d %d %s", first_clock, last_clock, extra);
        if (count != 3 || extra != "." || last_clock < first_clock) begin
          fail($sformatf("%s:%0d: unparsed RESET record", path, number));
          continue;
        end
        // Keep the intervals in order of their first clock
        position = reset_start.size();
        while (position > 0 && reset_start[position-1] > first_clock)
          position--;
        reset_start.insert(position, first_clock);
        reset_end.insert(position, last_clock);
      end else begin
        fail($sformatf("%s:%0d: unknown record '%s'", path, number, keyword));
      end
    end
    $fclose(file);
    if (!clocks_given)
      fail($sformatf("%s: no CLOCKS record", path));
    if (reset_start.size() == 0 || reset_start[0] != 0)
      fail($sformatf("%s: the first reset does not start in clock 0", path));
    $display("tb: events %s: %0d clocks, %0d resets, %0d WORD, %0d CWORD and %0d APB records",
             path, clocks, reset_start.size(), word_lines, cluster_word_lines, apb_lines);
  endtask

  // Give the level of rst_n in a clock, asked in rising order
  function automatic logic reset_level(input int unsigned at_clock);
    while (reset_index < reset_start.size() && reset_end[reset_index] < at_clock)
      reset_index++;
    return !(reset_index < reset_start.size() && reset_start[reset_index] <= at_clock);
  endfunction

  initial begin
    int unsigned clock;
    int unsigned next_progress;
    int unsigned total_errors;
    int unsigned failures;
    bit stopped;
    string stop_note;

    if (!$value$plusargs("test_name=%s", test_name))
      test_name = "unnamed";
    if (!$value$plusargs("test_dir=%s", test_dir))
      test_dir = ".";
    if (!$value$plusargs("merge_events=%s", events_path))
      events_path = {test_dir, "/merge_events.txt"};
    if (!$value$plusargs("seed=%d", seed))
      seed = 0;
    if (!$value$plusargs("max_errors=%d", max_errors))
      max_errors = 1000;
    if (!$value$plusargs("progress_frames=%d", progress_frames) || progress_frames == 0)
      progress_frames = 1000;
    $display("tb: test %s, seed %0d, folder %s", test_name, seed, test_dir);

    read_events(events_path);
    rst_n = reset_level(0);
    u_ports.set_clocks(clocks);
    if (!$value$plusargs("watchdog=%d", watchdog_limit))
      watchdog_limit = clocks + WATCHDOG_MARGIN;
    u_watchdog.arm(watchdog_limit);

    // Drive clock t + 1 after rising edge t
    next_progress = progress_frames;
    stopped = 0;
    for (clock = 0; clock < clocks; clock++) begin
      @(posedge clk);
      rst_n <= reset_level(clock + 1);
      if (u_monitor.frames_seen >= next_progress) begin
        $display("tb: clock %0d: %0d frames, %0d beats, %0d cluster beats and %0d responses matched, %0d errors, %0d assertion failures",
                 clock, u_monitor.frames_seen, u_monitor.out_matched, u_monitor.clu_matched,
                 u_monitor.apb_matched, u_monitor.errors + u_apb.errors + u_ports.errors + errors,
                 sfj_chk_pkg::failures);
        next_progress += progress_frames;
      end
      if (u_monitor.errors + u_apb.errors + u_ports.errors + errors + sfj_chk_pkg::failures >=
          max_errors) begin
        fail($sformatf("clock %0d: run stopped after %0d errors", clock, max_errors));
        stopped = 1;
        break;
      end
    end

    // Close after the monitor has sampled the last clock
    @(negedge clk);
    u_ports.finish();
    u_apb.finish();
    u_monitor.finish();
    if (u_ports.records_read != word_lines)
      fail($sformatf("%0d WORD lines counted but %0d read as records", word_lines,
                     u_ports.records_read));
    if (u_ports.cluster_records_read != cluster_word_lines)
      fail($sformatf("%0d CWORD lines counted but %0d read as records", cluster_word_lines,
                     u_ports.cluster_records_read));
    total_errors = errors + u_ports.errors + u_apb.errors + u_monitor.errors;

    // Take the failed assertions of the bound checkers
    failures = sfj_chk_pkg::failures;

    if (total_errors == 0 && failures == 0) begin
      $display("TEST PASSED %s", test_name);
    end else begin
      // Use a string, because Verilator pads a ternary of literals with spaces
      stop_note = stopped ? ", stopped early" : "";
      $display("tb: summary: %0d errors (events %0d, ports %0d, APB %0d, monitor %0d), %0d assertion failures%s; OUT %0d of %0d, CLU %0d of %0d, APB %0d of %0d, LAT %0d of %0d matched",
               total_errors, errors, u_ports.errors, u_apb.errors, u_monitor.errors, failures,
               stop_note, u_monitor.out_matched, u_monitor.out_listed, u_monitor.clu_matched,
               u_monitor.clu_listed, u_monitor.apb_matched, u_monitor.apb_listed,
               u_monitor.lat_matched, u_monitor.lat_listed);
      $error("TEST FAILED %s: %0d errors, %0d assertion failures", test_name, total_errors,
             failures);
    end
    $finish;
  end

endmodule
