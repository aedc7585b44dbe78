// Merger input port driver
`timescale 1ns / 1ps
module tb_merge_port_driver (
    input  logic          clk,
    output logic [1023:0] s_in_data,
    output logic [3:0]    s_in_valid,
    output logic [3:0]    s_in_first,
    output logic [1023:0] s_clu_data,
    output logic [3:0]    s_clu_valid,
    output logic [3:0]    s_clu_first
);

  localparam int PORTS = 4;
  localparam int PRINT_LIMIT = 20;

  // Streams of WORD (jet) and CWORD (cluster) records, each read on its own
  localparam int JET = 0;
  localparam int CLUSTER = 1;
  localparam int STREAMS = 2;

  string events_path = "";
  bit loaded = 0;
  int events_file[STREAMS] = '{default: 0};
  int line_number[STREAMS] = '{default: 0};
  bit word_pending[STREAMS] = '{default: 0};
  int unsigned word_clock[STREAMS];
  int unsigned word_port[STREAMS];
  bit word_valid[STREAMS];
  bit word_first[STREAMS];
  bit [255:0] word_data[STREAMS];
  bit word_started[STREAMS] = '{default: 0};
  int unsigned last_clock[STREAMS];
  bit [PORTS-1:0] ports_seen[STREAMS];

  // Results
  int unsigned clock = 0;
  int unsigned clock_limit = 32'hFFFF_FFFF;
  int unsigned errors = 0;
  int unsigned printed = 0;
  int unsigned records_read = 0;
  int unsigned cluster_records_read = 0;
  int unsigned words_driven[STREAMS][PORTS] = '{default: 0};
  int unsigned firsts_driven[STREAMS][PORTS] = '{default: 0};

  initial begin
    s_in_data = '0;
    s_in_valid = '0;
    s_in_first = '0;
    s_clu_data = '0;
    s_clu_valid = '0;
    s_clu_first = '0;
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

  function automatic string keyword_of(input int stream);
    if (stream == JET)
      return "WORD";
    return "CWORD";
  endfunction

  // A line of the stream, told by its first letters alone
  // CLOCKS also begins with C, so a CWORD line is told by its second letter.
  function automatic bit of_stream(input string line, input int stream);
    if (stream == JET)
      return line.getc(0) == "W";
    return line.getc(0) == "C" && line.getc(1) == "W";
  endfunction

  // Open an events file and drive its clock 0 at once
  task automatic load(input string path);
    bit [1023:0] data;
    bit [3:0] valid;
    bit [3:0] first;

    events_path = path;
    loaded = 1;
    for (int stream = 0; stream < STREAMS; stream++) begin
      if (events_file[stream] != 0)
        $fclose(events_file[stream]);
      word_pending[stream] = 0;
      word_started[stream] = 0;
      line_number[stream] = 0;
      events_file[stream] = $fopen(path, "r");
      if (events_file[stream] == 0) begin
        fail($sformatf("cannot open events file %s", path));
        return;
      end
      read_word(stream);
    end
    if (clock == 0) begin
      collect(JET, 0, data, valid, first);
      s_in_data = data;
      s_in_valid = valid;
      s_in_first = first;
      collect(CLUSTER, 0, data, valid, first);
      s_clu_data = data;
      s_clu_valid = valid;
      s_clu_first = first;
    end
  endtask

  // Advance a stream to its next record, skipping the others
  task automatic read_word(input int stream);
    string line;
    string keyword;
    string data_text;
    string name;
    int count;
    int unsigned at_clock;
    int unsigned port;
    int unsigned valid;
    int unsigned first;

    word_pending[stream] = 0;
    if (events_file[stream] == 0)
      return;
    name = keyword_of(stream);
    while ($fgets(line, events_file[stream]) > 0) begin
      line_number[stream]++;
      if (!of_stream(line, stream))
        continue;
      if (stream == JET)
        records_read++;
      else
        cluster_records_read++;
      count = $sscanf(line, "%s %d %d %d %d %s", keyword, at_clock, port, valid, first,
                      data_text);
      if (count != 6 || keyword != name || port >= PORTS || valid > 1 || first > 1
          || data_text.len() != 64 || count_words(line) != 6) begin
        fail($sformatf("%s:%0d: unparsed %s record", events_path, line_number[stream], name));
        continue;
      end
      if (word_started[stream] && at_clock < last_clock[stream]) begin
        fail($sformatf("%s:%0d: %s record of an earlier clock than the one before it",
                       events_path, line_number[stream], name));
        continue;
      end
      if (!word_started[stream] || at_clock != last_clock[stream])
        ports_seen[stream] = '0;
      if (ports_seen[stream][port]) begin
        fail($sformatf("%s:%0d: second %s record of clock %0d port %0d", events_path,
                       line_number[stream], name, at_clock, port));
        continue;
      end
      if ($sscanf(data_text, "%h", word_data[stream]) != 1) begin
        fail($sformatf("%s:%0d: unparsed %s data", events_path, line_number[stream], name));
        continue;
      end
      word_clock[stream] = at_clock;
      word_port[stream] = port;
      word_valid[stream] = valid[0];
      word_first[stream] = first[0];
      word_started[stream] = 1;
      last_clock[stream] = at_clock;
      ports_seen[stream][port] = 1'b1;
      word_pending[stream] = 1;
      return;
    end
    $fclose(events_file[stream]);
    events_file[stream] = 0;
  endtask

  // Collect the pins of one stream and clock from its records
  task automatic collect(input int stream, input int unsigned at_clock, output bit [1023:0] data,
                         output bit [3:0] valid, output bit [3:0] first);
    data = '0;
    valid = '0;
    first = '0;
    while (word_pending[stream] && word_clock[stream] < at_clock) begin
      fail($sformatf("%s record of clock %0d port %0d came too late to drive", keyword_of(stream),
                     word_clock[stream], word_port[stream]));
      read_word(stream);
    end
    while (word_pending[stream] && word_clock[stream] == at_clock) begin
      data[256*word_port[stream]+:256] = word_data[stream];
      valid[word_port[stream]] = word_valid[stream];
      first[word_port[stream]] = word_first[stream];
      if (word_valid[stream])
        words_driven[stream][word_port[stream]]++;
      if (word_valid[stream] && word_first[stream])
        firsts_driven[stream][word_port[stream]]++;
      read_word(stream);
    end
  endtask

  // Drive clock u + 1 after rising edge u
  always @(posedge clk) begin
    bit [1023:0] data;
    bit [3:0] valid;
    bit [3:0] first;
    bit [1023:0] cluster_data;
    bit [3:0] cluster_valid;
    bit [3:0] cluster_first;
    data = '0;
    valid = '0;
    first = '0;
    cluster_data = '0;
    cluster_valid = '0;
    cluster_first = '0;
    if (clock + 1 < clock_limit) begin
      collect(JET, clock + 1, data, valid, first);
      collect(CLUSTER, clock + 1, cluster_data, cluster_valid, cluster_first);
    end
    s_in_data <= data;
    s_in_valid <= valid;
    s_in_first <= first;
    s_clu_data <= cluster_data;
    s_clu_valid <= cluster_valid;
    s_clu_first <= cluster_first;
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
    int unsigned left;
    if (!loaded)
      fail("no events file was loaded (+test_dir or +merge_events)");
    for (int stream = 0; stream < STREAMS; stream++) begin
      left = 0;
      while (word_pending[stream]) begin
        left++;
        read_word(stream);
      end
      if (left != 0)
        fail($sformatf("%0d %s records lie past the last clock and were not driven", left,
                       keyword_of(stream)));
    end
    $display("tb: ports: %0d WORD records; valid words %0d %0d %0d %0d, beat 0s %0d %0d %0d %0d",
             records_read, words_driven[JET][0], words_driven[JET][1], words_driven[JET][2],
             words_driven[JET][3], firsts_driven[JET][0], firsts_driven[JET][1],
             firsts_driven[JET][2], firsts_driven[JET][3]);
    $display("tb: ports: %0d CWORD records; valid words %0d %0d %0d %0d, beat 0s %0d %0d %0d %0d",
             cluster_records_read, words_driven[CLUSTER][0], words_driven[CLUSTER][1],
             words_driven[CLUSTER][2], words_driven[CLUSTER][3], firsts_driven[CLUSTER][0],
             firsts_driven[CLUSTER][1], firsts_driven[CLUSTER][2], firsts_driven[CLUSTER][3]);
  endtask

endmodule
