// Merger APB driver
`timescale 1ns / 1ps
module tb_merge_apb_driver (
    input  logic        clk,
    input  logic        rst_n,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [15:0] paddr,
    output logic [31:0] pwdata,
    output logic [3:0]  pstrb,
    output logic [2:0]  pprot,
    input  logic        pready
);

  typedef enum int {IDLE, SETUP, ACCESS} state_t;

  // Every merger access has one wait state, so an access phase that sees this many
  // clocks with rst_n high and no PREADY is taken as stuck.
  localparam int STUCK_LIMIT = 16;
  localparam int PRINT_LIMIT = 20;

  // Records of the events file
  string events_path = "";
  bit loaded = 0;
  int unsigned record_clock[$];
  bit record_write[$];
  bit [15:0] record_addr[$];
  bit [31:0] record_data[$];
  bit [3:0] record_strobe[$];

  // Bus state
  int unsigned clock = 0;
  state_t state = IDLE;
  int unsigned setup_clock;
  int unsigned waited = 0;
  bit reset_met = 0;
  string test_name;

  // Results
  int unsigned errors = 0;
  int unsigned printed = 0;
  int unsigned started = 0;
  int unsigned completed = 0;
  int unsigned held = 0;
  int unsigned reads = 0;
  int unsigned writes = 0;

  initial begin
    if (!$value$plusargs("test_name=%s", test_name))
      test_name = "unnamed";
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  // Load from +merge_events=FILE or +test_dir=DIR unless a bench called load first
  initial begin
    string path;
    string folder;
    if ($value$plusargs("merge_events=%s", path))
      load(path);
    else if ($value$plusargs("test_dir=%s", folder))
      if (!loaded)
        load({folder, "/merge_events.txt"});
  end

  task automatic fail(input string message);
    errors++;
    if (printed < PRINT_LIMIT) begin
      $display("ERROR: tb: apb: %s", message);
      printed++;
    end
  endtask

  function automatic int count_words(input string text);
    int words = 0;
    bit inside_word = 0;
    byte character;
    for (int index = 0; index < text.len(); index++) begin
      character = text.getc(index);
      if (character == " " || character == "\t" || character == "\n" || character == 8'd13)
        inside_word = 0;
      else if (!inside_word) begin
        inside_word = 1;
        words++;
      end
    end
    return words;
  endfunction

  // Read the APB records of an events file and skip the others
  task automatic load(input string path);
    int file;
    int number;
    int count;
    string line;
    string kind;
    string address_text;
    string data_text;
    string strobe_text;
    int unsigned at_clock;
    bit [15:0] address;
    bit [31:0] data;
    bit [3:0] strobe;
    bit good;

    record_clock.delete();
    record_write.delete();
    record_addr.delete();
    record_data.delete();
    record_strobe.delete();
    events_path = path;
    loaded = 1;
    file = $fopen(path, "r");
    if (file == 0) begin
      fail($sformatf("cannot open events file %s", path));
      return;
    end
    number = 0;
    while ($fgets(line, file) > 0) begin
      number++;
      if (line.getc(0) != "A" || line.substr(0, 3) != "APB ")
        continue;
      // Scan each kind with its own format, since a scan past the end of a line can return -1
      count = $sscanf(line, "APB %d %s %s", at_clock, kind, address_text);
      good = count == 3 && address_text.len() == 4;
      data_text = "00000000";
      strobe_text = "0";
      if (good && kind == "W") begin
        count = $sscanf(line, "APB %d W %s %s %s", at_clock, address_text, data_text,
                        strobe_text);
        good = count == 4 && count_words(line) == 6 && data_text.len() == 8
            && strobe_text.len() == 1;
      end else begin
        good = good && kind == "R" && count_words(line) == 4;
      end
      if (good)
        good = $sscanf(address_text, "%h", address) == 1 && $sscanf(data_text, "%h", data) == 1
            && $sscanf(strobe_text, "%h", strobe) == 1;
      if (!good) begin
        fail($sformatf("%s:%0d: unparsed APB record", path, number));
        continue;
      end
      if (record_clock.size() != 0 && at_clock <= record_clock[$]) begin
        fail($sformatf("%s:%0d: APB record not after the previous one", path, number));
        continue;
      end
      record_clock.push_back(at_clock);
      record_write.push_back(kind == "W");
      record_addr.push_back(address);
      record_data.push_back(data);
      record_strobe.push_back(strobe);
    end
    $fclose(file);
    $display("tb: apb: %s: %0d APB records", path, record_clock.size());

    // Drive an access set up in clock 0 before the first edge
    if (clock == 0 && record_clock.size() != 0 && record_clock[0] == 0) begin
      psel = 1'b1;
      penable = 1'b0;
      pwrite = record_write[0];
      paddr = record_addr[0];
      pwdata = record_data[0];
      pstrb = record_strobe[0];
      pprot = 3'd0;
      setup_clock = 0;
      state = SETUP;
      count_start();
    end
  endtask

  task automatic count_start();
    waited = 0;
    reset_met = 0;
    started++;
    if (record_write[0])
      writes++;
    else
      reads++;
    void'(record_clock.pop_front());
    void'(record_write.pop_front());
    void'(record_addr.pop_front());
    void'(record_data.pop_front());
    void'(record_strobe.pop_front());
  endtask

  // Follow the transfer of clock u and set the bus for clock u + 1
  // A transfer stays on the bus through a reset until PREADY, because an APB
  // master has no other way to end an access phase.
  task automatic step(input int unsigned now);
    if (state != IDLE && rst_n !== 1'b1)
      reset_met = 1;
    case (state)
      SETUP: state = ACCESS;
      ACCESS: begin
        if (pready === 1'b1) begin
          completed++;
          if (reset_met)
            held++;
          state = IDLE;
        end else if (rst_n === 1'b1) begin
          waited++;
        end
      end
      default: ;
    endcase

    // End the run on an access phase that gets no PREADY
    if (state == ACCESS && waited >= STUCK_LIMIT) begin
      errors++;
      $display("ERROR: tb: apb: clock %0d: watchdog: access set up in clock %0d has no PREADY after %0d clocks with rst_n high",
               now, setup_clock, STUCK_LIMIT);
      $display("tb: apb: %0d accesses started, %0d completed, %0d of them held through a reset",
               started, completed, held);
      $error("TEST FAILED %s: APB watchdog", test_name);
      $finish;
    end

    // Keep a record that falls due during an open access until the bus is free
    if (record_clock.size() != 0 && record_clock[0] == now + 1 && state != IDLE)
      fail($sformatf("clock %0d: APB record waits, the access set up in clock %0d has not completed",
                     now + 1, setup_clock));

    if (record_clock.size() != 0 && record_clock[0] <= now + 1 && state == IDLE) begin
      if (record_clock[0] != now + 1)
        fail($sformatf("clock %0d: APB record of clock %0d starts late", now + 1, record_clock[0]));
      psel <= 1'b1;
      penable <= 1'b0;
      pwrite <= record_write[0];
      paddr <= record_addr[0];
      pwdata <= record_data[0];
      pstrb <= record_strobe[0];
      pprot <= 3'd0;
      setup_clock = now + 1;
      state = SETUP;
      count_start();
    end else if (state == ACCESS) begin
      penable <= 1'b1;
    end else if (state == IDLE) begin
      psel <= 1'b0;
      penable <= 1'b0;
      pwrite <= 1'b0;
      paddr <= '0;
      pwdata <= '0;
      pstrb <= '0;
    end
  endtask

  always @(posedge clk) begin
    step(clock);
    clock++;
  end

  // Check that every record was started and every access ended
  task automatic finish();
    if (!loaded)
      fail("no events file was loaded (+test_dir or +merge_events)");
    if (record_clock.size() != 0)
      fail($sformatf("%0d APB records from clock %0d on were not started", record_clock.size(),
                     record_clock[0]));
    if (state != IDLE)
      fail($sformatf("the access set up in clock %0d is still open at the end", setup_clock));
    $display("tb: apb: %0d accesses started (%0d reads, %0d writes), %0d completed, %0d held through a reset, %0d errors",
             started, reads, writes, completed, held, errors);
  endtask

endmodule
