// Merger input port driver
`timescale 1ns / 1ps
module tb_merge_port_driver (
    input  logic          clk,
    output logic [1023:0] s_in_data,
    output logic [3:0]    s_in_valid,
    output logic [3:0]    s_in_first
);

  localparam int PORTS = 4;
  localparam int PRINT_LIMIT = 20;

  // Stream of WORD records
  string events_path = "";
  bit loaded = 0;
  int events_file = 0;
  int line_number = 0;
  bit word_pending = 0;
  int unsigned word_clock;
  int unsigned word_port;
  bit word_valid;
  bit word_first;
  bit [255:0] word_data;
  bit word_started = 0;
  int unsigned last_clock;
  bit [PORTS-1:0] ports_seen;

  // Results
  int unsigned clock = 0;
  int unsigned clock_limit = 32'hFFFF_FFFF;
  int unsigned errors = 0;
  int unsigned printed = 0;
  int unsigned records_read = 0;
  int unsigned words_driven[PORTS] = '{default: 0};
  int unsigned firsts_driven[PORTS] = '{default: 0};

  initial begin
    s_in_data = '0;
    s_in_valid = '0;
    s_in_first = '0;
  end

  task automatic fail(input string message);
    errors++;
    if (printed < PRINT_LIMIT) begin
      $display("ERROR: tb: ports: %s", message);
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

  // Open an events file and drive its clock 0 at once
  task automatic load(input string path);
    bit [1023:0] data;
    bit [3:0] valid;
    bit [3:0] first;

    if (events_file != 0)
      $fclose(events_file);
    events_path = path;
    loaded = 1;
    word_pending = 0;
    word_started = 0;
    line_number = 0;
    events_file = $fopen(path, "r");
    if (events_file == 0) begin
      fail($sformatf("cannot open events file %s", path));
      return;
    end
    read_word();
    if (clock == 0) begin
      collect(0, data, valid, first);
      s_in_data = data;
      s_in_valid = valid;
      s_in_first = first;
    end
  endtask

  // Advance to the next WORD record, skipping the others
  task automatic read_word();
    string line;
    string keyword;
    string data_text;
    int count;
    int unsigned at_clock;
    int unsigned port;
    int unsigned valid;
    int unsigned first;

    word_pending = 0;
    if (events_file == 0)
      return;
    while ($fgets(line, events_file) > 0) begin
      line_number++;
      if (line.getc(0) != "W")
        continue;
      records_read++;
      count = $sscanf(line, "%s %d %d %d %d %s", keyword, at_clock, port, valid, first,
                      data_text);
      if (count != 6 || keyword != "WORD" || port >= PORTS || valid > 1 || first > 1
          || data_text.len() != 64 || count_words(line) != 6) begin
        fail($sformatf("%s:%0d: unparsed WORD record", events_path, line_number));
        continue;
      end
      if (word_started && at_clock < last_clock) begin
        fail($sformatf("%s:%0d: WORD record of an earlier clock than the one before it",
                       events_path, line_number));
        continue;
      end
      if (!word_started || at_clock != last_clock)
        ports_seen = '0;
      if (ports_seen[port]) begin
        fail($sformatf("%s:%0d: second WORD record of clock %0d port %0d", events_path,
                       line_number, at_clock, port));
        continue;
      end
      if ($sscanf(data_text, "%h", word_data) != 1) begin
        fail($sformatf("%s:%0d: unparsed WORD data", events_path, line_number));
        continue;
      end
      word_clock = at_clock;
      word_port = port;
      word_valid = valid[0];
      word_first = first[0];
      word_started = 1;
      last_clock = at_clock;
      ports_seen[port] = 1'b1;
      word_pending = 1;
      return;
    end
    $fclose(events_file);
    events_file = 0;
  endtask

  // Collect the pins of one clock from its records
  task automatic collect(input int unsigned at_clock, output bit [1023:0] data,
                         output bit [3:0] valid, output bit [3:0] first);
    data = '0;
    valid = '0;
    first = '0;
    while (word_pending && word_clock < at_clock) begin
      fail($sformatf("WORD record of clock %0d port %0d came too late to drive", word_clock,
                     word_port));
      read_word();
    end
    while (word_pending && word_clock == at_clock) begin
      data[256*word_port+:256] = word_data;
      valid[word_port] = word_valid;
      first[word_port] = word_first;
      if (word_valid)
        words_driven[word_port]++;
      if (word_valid && word_first)
        firsts_driven[word_port]++;
      read_word();
    end
  endtask

  // Drive clock u + 1 after rising edge u
  always @(posedge clk) begin
    bit [1023:0] data;
    bit [3:0] valid;
    bit [3:0] first;
    data = '0;
    valid = '0;
    first = '0;
    if (clock + 1 < clock_limit)
      collect(clock + 1, data, valid, first);
    s_in_data <= data;
    s_in_valid <= valid;
    s_in_first <= first;
    clock++;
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

  // Leave records from clock n on undriven, so that finish counts them
  task automatic set_clocks(input int unsigned clocks);
    clock_limit = clocks;
  endtask

  // Count the records past the last clock
  task automatic finish();
    int unsigned left = 0;
    if (!loaded)
      fail("no events file was loaded (+test_dir or +merge_events)");
    while (word_pending) begin
      left++;
      read_word();
    end
    if (left != 0)
      fail($sformatf("%0d WORD records lie past the last clock and were not driven", left));
    $display("tb: ports: %0d WORD records; valid words %0d %0d %0d %0d, beat 0s %0d %0d %0d %0d",
             records_read, words_driven[0], words_driven[1], words_driven[2], words_driven[3],
             firsts_driven[0], firsts_driven[1], firsts_driven[2], firsts_driven[3]);
  endtask

endmodule
