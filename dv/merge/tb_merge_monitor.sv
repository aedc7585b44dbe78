// Merger output and register monitor
`timescale 1ns / 1ps
module tb_merge_monitor (
    input logic         clk,
    input logic         rst_n,
    input logic [255:0] m_out_data,
    input logic         m_out_valid,
    input logic         m_out_first,
    input logic [255:0] m_clu_data,
    input logic         m_clu_valid,
    input logic         m_clu_first,
    input logic         s_apb_psel,
    input logic         s_apb_penable,
    input logic         s_apb_pwrite,
    input logic         s_apb_pready,
    input logic [31:0]  s_apb_prdata,
    input logic         s_apb_pslverr
);

  localparam int BEATS = 12;
  localparam int LATENCY = 16;
  localparam int PRINT_LIMIT = 20;

  // Expected file
  string expected_path = "";
  bit loaded = 0;
  int out_file = 0;
  int out_line = 0;
  bit out_pending = 0;
  int unsigned out_clock;
  bit out_first;
  bit [255:0] out_data;
  int unsigned out_last_clock;
  bit out_started = 0;
  int unsigned out_listed = 0;
  int unsigned out_read = 0;
  int clu_file = 0;
  int clu_line = 0;
  bit clu_pending = 0;
  int unsigned clu_clock;
  bit clu_first;
  bit [255:0] clu_data;
  int unsigned clu_last_clock;
  bit clu_started = 0;
  int unsigned clu_listed = 0;
  int unsigned clu_read = 0;
  int unsigned apb_clock[$];
  bit apb_write[$];
  bit [31:0] apb_data[$];
  bit apb_error[$];
  int unsigned apb_listed = 0;
  int unsigned lat_clock[$];
  int unsigned lat_listed = 0;

  // Clock and reset state
  int unsigned clock = 0;
  bit reset_seen = 0;
  int unsigned last_reset_clock = 0;

  // Frame state
  bit in_frame = 0;
  int beat = 0;
  bit [31:0] crc;
  bit [31:0] crc_table[256];
  bit [255:0] allowed_bits[BEATS];
  bit in_cluster_frame = 0;
  int cluster_beat = 0;
  bit [31:0] cluster_crc;
  bit [255:0] cluster_allowed_bits[BEATS];

  // Results
  int unsigned errors = 0;
  int unsigned printed = 0;
  int unsigned clocks_checked = 0;
  int unsigned out_matched = 0;
  int unsigned clu_matched = 0;
  int unsigned apb_matched = 0;
  int unsigned lat_matched = 0;
  int unsigned lat_cut = 0;
  int unsigned frames_seen = 0;
  int unsigned frames_whole = 0;
  int unsigned frames_cut = 0;
  int unsigned cluster_frames_seen = 0;
  int unsigned cluster_frames_whole = 0;
  int unsigned cluster_frames_cut = 0;
  int unsigned reads_seen = 0;
  int unsigned writes_seen = 0;
  int unsigned slave_errors_seen = 0;

  task automatic fail(input string message);
    errors++;
    if (printed < PRINT_LIMIT) begin
      $display("ERROR: tb: monitor: %s", message);
      printed++;
      if (printed == PRINT_LIMIT)
        $display("tb: monitor: further differences are counted but not printed");
    end
  endtask

  // Build the CRC-32 byte table and the bits that each merged beat of both frames may set
  initial begin
    bit [31:0] value;
    for (int index = 0; index < 256; index++) begin
      value = index;
      for (int bit_index = 0; bit_index < 8; bit_index++)
        value = value[0] ? (value >> 1) ^ 32'hEDB88320 : value >> 1;
      crc_table[index] = value;
    end

    for (int index = 0; index < BEATS; index++)
      allowed_bits[index] = '0;
    allowed_bits[0] = {{192{1'b1}}, 32'd0, 32'hFFFF_0FFF};
    for (int lane = 0; lane < 3; lane++) begin
      allowed_bits[1][64*lane+:64] = 64'hFFFF_FFFF_FF7F_FFFF;
      allowed_bits[8][64*lane+:64] = 64'h8000_0000_03FF_FFFF;
      allowed_bits[9][64*lane+:64] = 64'h0000_0000_03FF_FFFF;
    end
    for (int index = 2; index <= 7; index++)
      for (int word = 0; word < 8; word++)
        if (index % 2 == 0 || word < 4)
          allowed_bits[index][32*word+:32] = 32'h1FFF_FFFF;
    allowed_bits[11][31:0] = 32'hFFFF_FFFF;

    for (int index = 0; index < BEATS; index++)
      cluster_allowed_bits[index] = '0;
    cluster_allowed_bits[0] = {{192{1'b1}}, 32'd0, 32'h0FFF_0FFF};
    cluster_allowed_bits[1][39:0] = '1;
    for (int index = 2; index <= 5; index++)
      for (int word = 0; word < 8; word++)
        if (index % 2 == 0 || word < 4)
          cluster_allowed_bits[index][32*word+:32] = 32'h1FFF_FFFF;
    cluster_allowed_bits[6] = {{192{1'b1}}, 64'd0};
    cluster_allowed_bits[11][31:0] = 32'hFFFF_FFFF;
  end

  // Load from +merge_expected=FILE or +test_dir=DIR unless a bench called load first
  initial begin
    string path;
    string folder;
    if ($value$plusargs("merge_expected=%s", path))
      load(path);
    else if ($value$plusargs("test_dir=%s", folder))
      if (!loaded)
        load({folder, "/merge_expected.txt"});
  end

  function automatic string kind_name(input bit write);
    return write ? "write" : "read";
  endfunction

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

  function automatic bit is_blank(input string text);
    byte character;
    for (int index = 0; index < text.len(); index++) begin
      character = text.getc(index);
      if (character != " " && character != "\t" && character != "\n" && character != 8'd13)
        return 0;
    end
    return 1;
  endfunction

  // Read the APB and LAT records, then open the OUT and CLU records as streams
  task automatic load(input string path);
    int file;
    int number;
    int count;
    string line;
    string keyword;
    string kind;
    string data_text;
    int unsigned record_clock;
    int unsigned error_flag;
    bit [31:0] data;

    if (out_file != 0)
      $fclose(out_file);
    out_file = 0;
    out_pending = 0;
    out_started = 0;
    out_listed = 0;
    out_read = 0;
    out_line = 0;
    if (clu_file != 0)
      $fclose(clu_file);
    clu_file = 0;
    clu_pending = 0;
    clu_started = 0;
    clu_listed = 0;
    clu_read = 0;
    clu_line = 0;
    apb_clock.delete();
    apb_write.delete();
    apb_data.delete();
    apb_error.delete();
    lat_clock.delete();
    expected_path = path;
    loaded = 1;

    file = $fopen(path, "r");
    if (file == 0) begin
      fail($sformatf("cannot open expected file %s", path));
      return;
    end
    number = 0;
    while ($fgets(line, file) > 0) begin
      number++;
      if (line.getc(0) == "O") begin
        out_listed++;
        continue;
      end
      if (line.getc(0) == "C") begin
        clu_listed++;
        continue;
      end
      if (line.getc(0) == "#" || is_blank(line))
        continue;
      keyword = "";
      count = $sscanf(line, "%s", keyword);
      if (line.getc(0) == " " || line.getc(0) == "\t") begin
        fail($sformatf("%s:%0d: record does not start in column 1", path, number));
      end else if (keyword == "APB") begin
        // Scan each kind with its own format, since a scan past the end of a line can return -1
        count = $sscanf(line, "APB %d %s", record_clock, kind);
        if (count == 2 && kind == "R")
          count = $sscanf(line, "APB %d R %s %d", record_clock, data_text, error_flag) + 1;
        else if (count == 2 && kind == "W")
          count = $sscanf(line, "APB %d W %d", record_clock, error_flag) + 2;
        if (count != 4 || error_flag > 1 || count_words(line) != (kind == "R" ? 5 : 4)
            || (kind == "R" && data_text.len() != 8)) begin
          fail($sformatf("%s:%0d: unparsed APB record", path, number));
          continue;
        end
        if (apb_clock.size() != 0 && record_clock <= apb_clock[$]) begin
          fail($sformatf("%s:%0d: APB record not after the previous one", path, number));
          continue;
        end
        data = '0;
        if (kind == "R" && $sscanf(data_text, "%h", data) != 1)
          fail($sformatf("%s:%0d: unparsed APB read data", path, number));
        apb_clock.push_back(record_clock);
        apb_write.push_back(kind == "W");
        apb_data.push_back(data);
        apb_error.push_back(error_flag[0]);
      end else if (keyword == "LAT") begin
        count = $sscanf(line, "LAT %d", record_clock);
        if (count != 1 || count_words(line) != 2) begin
          fail($sformatf("%s:%0d: unparsed LAT record", path, number));
          continue;
        end
        if (lat_clock.size() != 0 && record_clock <= lat_clock[$]) begin
          fail($sformatf("%s:%0d: LAT record not after the previous one", path, number));
          continue;
        end
        lat_clock.push_back(record_clock);
      end else begin
        fail($sformatf("%s:%0d: unknown record '%s'", path, number, keyword));
      end
    end
    $fclose(file);
    apb_listed = apb_clock.size();
    lat_listed = lat_clock.size();

    out_file = $fopen(path, "r");
    if (out_file == 0) begin
      fail($sformatf("cannot open expected file %s a second time", path));
      return;
    end
    read_out();

    clu_file = $fopen(path, "r");
    if (clu_file == 0) begin
      fail($sformatf("cannot open expected file %s a third time", path));
      return;
    end
    read_clu();
    $display("tb: monitor: %s: %0d OUT, %0d CLU, %0d APB and %0d LAT records", path, out_listed,
             clu_listed, apb_listed, lat_listed);
  endtask

  // Advance the OUT stream to its next record
  task automatic read_out();
    string line;
    string keyword;
    string data_text;
    int count;
    int unsigned record_clock;
    int unsigned first_flag;

    out_pending = 0;
    if (out_file == 0)
      return;
    while ($fgets(line, out_file) > 0) begin
      out_line++;
      if (line.getc(0) != "O")
        continue;
      out_read++;
      count = $sscanf(line, "%s %d %d %s", keyword, record_clock, first_flag, data_text);
      if (count != 4 || keyword != "OUT" || first_flag > 1 || data_text.len() != 64
          || count_words(line) != 4) begin
        fail($sformatf("%s:%0d: unparsed OUT record", expected_path, out_line));
        continue;
      end
      if (out_started && record_clock <= out_last_clock) begin
        fail($sformatf("%s:%0d: OUT record not after the previous one", expected_path, out_line));
        continue;
      end
      if ($sscanf(data_text, "%h", out_data) != 1) begin
        fail($sformatf("%s:%0d: unparsed OUT data", expected_path, out_line));
        continue;
      end
      out_clock = record_clock;
      out_first = first_flag[0];
      out_last_clock = record_clock;
      out_started = 1;
      out_pending = 1;
      return;
    end
    $fclose(out_file);
    out_file = 0;
  endtask

  // Advance the CLU stream to its next record
  // Every line that begins with C is taken as a CLU record, so that load and
  // this stream count the same lines.
  task automatic read_clu();
    string line;
    string keyword;
    string data_text;
    int count;
    int unsigned record_clock;
    int unsigned first_flag;

    clu_pending = 0;
    if (clu_file == 0)
      return;
    while ($fgets(line, clu_file) > 0) begin
      clu_line++;
      if (line.getc(0) != "C")
        continue;
      clu_read++;
      count = $sscanf(line, "%s %d %d %s", keyword, record_clock, first_flag, data_text);
      if (count != 4 || keyword != "CLU" || first_flag > 1 || data_text.len() != 64
          || count_words(line) != 4) begin
        fail($sformatf("%s:%0d: unparsed CLU record", expected_path, clu_line));
        continue;
      end
      if (clu_started && record_clock <= clu_last_clock) begin
        fail($sformatf("%s:%0d: CLU record not after the previous one", expected_path, clu_line));
        continue;
      end
      if ($sscanf(data_text, "%h", clu_data) != 1) begin
        fail($sformatf("%s:%0d: unparsed CLU data", expected_path, clu_line));
        continue;
      end
      clu_clock = record_clock;
      clu_first = first_flag[0];
      clu_last_clock = record_clock;
      clu_started = 1;
      clu_pending = 1;
      return;
    end
    $fclose(clu_file);
    clu_file = 0;
  endtask

  // Compare one clock against the expected records
  task automatic check_expected();
    bit listed;
    bit clu_listed_here;
    bit good;

    while (out_pending && out_clock < clock) begin
      fail($sformatf("clock %0d: OUT record lies before the first reset and was not checked",
                     out_clock));
      read_out();
    end
    listed = out_pending && out_clock == clock;
    while (clu_pending && clu_clock < clock) begin
      fail($sformatf("clock %0d: CLU record lies before the first reset and was not checked",
                     clu_clock));
      read_clu();
    end
    clu_listed_here = clu_pending && clu_clock == clock;

    // Both frames leave in the same clocks, so the records must pair up
    if (listed && !clu_listed_here)
      fail($sformatf("clock %0d: OUT record without a CLU record of the same clock", clock));
    if (clu_listed_here && !listed)
      fail($sformatf("clock %0d: CLU record without an OUT record of the same clock", clock));

    // Check the slot starts
    while (lat_clock.size() != 0 && lat_clock[0] + LATENCY <= clock) begin
      if (lat_clock[0] + LATENCY < clock)
        fail($sformatf("clock %0d: LAT record lies before the first reset and was not checked",
                       lat_clock[0]));
      else if (reset_seen && last_reset_clock >= lat_clock[0])
        lat_cut++;
      else if (!listed || !out_first)
        fail($sformatf("clock %0d: LAT %0d has no OUT record with F = 1 in this clock", clock,
                       lat_clock[0]));
      else if (!clu_listed_here || !clu_first)
        fail($sformatf("clock %0d: LAT %0d has no CLU record with F = 1 in this clock", clock,
                       lat_clock[0]));
      else if (m_out_valid !== 1'b1 || m_out_first !== 1'b1)
        fail($sformatf("clock %0d: slot of clock %0d: no beat 0 on the pins %0d clocks later",
                       clock, lat_clock[0], LATENCY));
      else if (m_clu_valid !== 1'b1 || m_clu_first !== 1'b1)
        fail($sformatf("clock %0d: slot of clock %0d: no cluster beat 0 on the pins %0d clocks later",
                       clock, lat_clock[0], LATENCY));
      else
        lat_matched++;
      void'(lat_clock.pop_front());
    end

    // Check the output beat
    if (listed) begin
      good = 1;
      if (m_out_valid !== 1'b1) begin
        fail($sformatf("clock %0d: m_out_valid: expected 1, seen %b", clock, m_out_valid));
        good = 0;
      end
      if (m_out_first !== out_first) begin
        fail($sformatf("clock %0d: m_out_first: expected %b, seen %b", clock, out_first,
                       m_out_first));
        good = 0;
      end
      if (m_out_data !== out_data) begin
        fail($sformatf("clock %0d: m_out_data: expected %h, seen %h", clock, out_data,
                       m_out_data));
        good = 0;
      end
      if (good)
        out_matched++;
      read_out();
    end else if (m_out_valid !== 1'b0 || m_out_first !== 1'b0 || m_out_data !== '0) begin
      fail($sformatf("clock %0d: no beat expected, seen m_out_valid %b, m_out_first %b, m_out_data %h",
                     clock, m_out_valid, m_out_first, m_out_data));
    end

    // Check the cluster beat
    if (clu_listed_here) begin
      good = 1;
      if (m_clu_valid !== 1'b1) begin
        fail($sformatf("clock %0d: m_clu_valid: expected 1, seen %b", clock, m_clu_valid));
        good = 0;
      end
      if (m_clu_first !== clu_first) begin
        fail($sformatf("clock %0d: m_clu_first: expected %b, seen %b", clock, clu_first,
                       m_clu_first));
        good = 0;
      end
      if (m_clu_data !== clu_data) begin
        fail($sformatf("clock %0d: m_clu_data: expected %h, seen %h", clock, clu_data,
                       m_clu_data));
        good = 0;
      end
      if (good)
        clu_matched++;
      read_clu();
    end else if (m_clu_valid !== 1'b0 || m_clu_first !== 1'b0 || m_clu_data !== '0) begin
      fail($sformatf("clock %0d: no cluster beat expected, seen m_clu_valid %b, m_clu_first %b, m_clu_data %h",
                     clock, m_clu_valid, m_clu_first, m_clu_data));
    end

    // Check the register response
    while (apb_clock.size() != 0 && apb_clock[0] < clock) begin
      fail($sformatf("clock %0d: APB record lies before the first reset and was not checked",
                     apb_clock[0]));
      void'(apb_clock.pop_front());
      void'(apb_write.pop_front());
      void'(apb_data.pop_front());
      void'(apb_error.pop_front());
    end
    if (apb_clock.size() != 0 && apb_clock[0] == clock) begin
      good = 1;
      if (s_apb_pready !== 1'b1) begin
        fail($sformatf("clock %0d: s_apb_pready: expected 1 (%s completes), seen %b", clock,
                       kind_name(apb_write[0]), s_apb_pready));
        good = 0;
      end else begin
        if (!apb_write[0] && s_apb_prdata !== apb_data[0]) begin
          fail($sformatf("clock %0d: s_apb_prdata: expected %h, seen %h", clock, apb_data[0],
                         s_apb_prdata));
          good = 0;
        end
        if (s_apb_pslverr !== apb_error[0]) begin
          fail($sformatf("clock %0d: s_apb_pslverr of a %s: expected %b, seen %b", clock,
                         kind_name(apb_write[0]), apb_error[0], s_apb_pslverr));
          good = 0;
        end
        if (s_apb_pwrite !== apb_write[0]) begin
          fail($sformatf("clock %0d: a %s completes while s_apb_pwrite is %b", clock,
                         kind_name(apb_write[0]), s_apb_pwrite));
          good = 0;
        end
      end
      if (good)
        apb_matched++;
      void'(apb_clock.pop_front());
      void'(apb_write.pop_front());
      void'(apb_data.pop_front());
      void'(apb_error.pop_front());
    end else if (s_apb_pready !== 1'b0) begin
      fail($sformatf("clock %0d: s_apb_pready: expected 0, seen %b", clock, s_apb_pready));
    end
  endtask

  // Check the frame rules that need no expected file
  task automatic check_frame();
    bit [255:0] data;

    if (s_apb_pready === 1'b1 && (s_apb_psel !== 1'b1 || s_apb_penable !== 1'b1))
      fail($sformatf("clock %0d: s_apb_pready high outside an access phase", clock));
    if (s_apb_pready === 1'b1 && rst_n !== 1'b1)
      fail($sformatf("clock %0d: s_apb_pready high while rst_n is low", clock));
    if (s_apb_pready === 1'b1 && s_apb_pslverr === 1'b1)
      slave_errors_seen++;

    if (m_out_first === 1'b1 && m_out_valid !== 1'b1)
      fail($sformatf("clock %0d: m_out_first high without m_out_valid", clock));

    if (m_out_valid !== 1'b1) begin
      if (m_out_data !== '0)
        fail($sformatf("clock %0d: m_out_data is not zero while m_out_valid is low", clock));
      if (in_frame) begin
        if (reset_seen && last_reset_clock == clock - 1)
          frames_cut++;
        else
          fail($sformatf("clock %0d: frame ends after %0d beats", clock, beat));
        in_frame = 0;
      end
      return;
    end

    // Follow the beats of a frame
    if (reset_seen && clock <= last_reset_clock + LATENCY)
      fail($sformatf("clock %0d: m_out_valid high %0d clocks after rst_n was low", clock,
                     clock - last_reset_clock));
    if (m_out_first === 1'b1) begin
      if (in_frame)
        fail($sformatf("clock %0d: beat 0 after only %0d beats of a frame", clock, beat));
      in_frame = 1;
      beat = 0;
      crc = 32'hFFFF_FFFF;
      frames_seen++;
    end else if (!in_frame) begin
      fail($sformatf("clock %0d: m_out_valid high outside a frame", clock));
      return;
    end

    data = m_out_data;
    if ((data & ~allowed_bits[beat]) != '0)
      fail($sformatf("clock %0d: beat %0d sets unused bits %h", clock, beat,
                     data & ~allowed_bits[beat]));
    if (beat >= 2 && beat <= 7)
      for (int word = 0; word < 8; word++)
        if (!data[32*word+28] && data[32*word+:32] != 0)
          fail($sformatf("clock %0d: beat %0d: empty jet word %0d is not zero", clock, beat,
                         word));
    if (beat < BEATS - 1) begin
      for (int index = 0; index < 32; index++)
        crc = crc_table[crc[7:0] ^ data[8*index+:8]] ^ (crc >> 8);
    end else begin
      if (data[31:0] != ~crc)
        fail($sformatf("clock %0d: frame CRC %h, computed %h", clock, data[31:0], ~crc));
      frames_whole++;
      in_frame = 0;
    end
    beat++;
  endtask

  // Check the cluster frame rules that need no expected file
  task automatic check_cluster_frame();
    bit [255:0] data;

    if (m_clu_valid !== m_out_valid || m_clu_first !== m_out_first)
      fail($sformatf("clock %0d: m_clu_valid %b and m_clu_first %b differ from m_out_valid %b and m_out_first %b",
                     clock, m_clu_valid, m_clu_first, m_out_valid, m_out_first));
    if (m_clu_first === 1'b1 && m_clu_valid !== 1'b1)
      fail($sformatf("clock %0d: m_clu_first high without m_clu_valid", clock));

    if (m_clu_valid !== 1'b1) begin
      if (m_clu_data !== '0)
        fail($sformatf("clock %0d: m_clu_data is not zero while m_clu_valid is low", clock));
      if (in_cluster_frame) begin
        if (reset_seen && last_reset_clock == clock - 1)
          cluster_frames_cut++;
        else
          fail($sformatf("clock %0d: cluster frame ends after %0d beats", clock, cluster_beat));
        in_cluster_frame = 0;
      end
      return;
    end

    // Follow the beats of a cluster frame
    if (m_clu_first === 1'b1) begin
      if (in_cluster_frame)
        fail($sformatf("clock %0d: cluster beat 0 after only %0d beats of a frame", clock,
                       cluster_beat));
      in_cluster_frame = 1;
      cluster_beat = 0;
      cluster_crc = 32'hFFFF_FFFF;
      cluster_frames_seen++;
    end else if (!in_cluster_frame) begin
      fail($sformatf("clock %0d: m_clu_valid high outside a frame", clock));
      return;
    end

    data = m_clu_data;
    if ((data & ~cluster_allowed_bits[cluster_beat]) != '0)
      fail($sformatf("clock %0d: cluster beat %0d sets unused bits %h", clock, cluster_beat,
                     data & ~cluster_allowed_bits[cluster_beat]));
    if (cluster_beat >= 2 && cluster_beat <= 5)
      for (int word = 0; word < 8; word++)
        if (!data[32*word+28] && data[32*word+:32] != 0)
          fail($sformatf("clock %0d: cluster beat %0d: empty cluster word %0d is not zero", clock,
                         cluster_beat, word));
    if (cluster_beat < BEATS - 1) begin
      for (int index = 0; index < 32; index++)
        cluster_crc = crc_table[cluster_crc[7:0] ^ data[8*index+:8]] ^ (cluster_crc >> 8);
    end else begin
      if (data[31:0] != ~cluster_crc)
        fail($sformatf("clock %0d: cluster frame CRC %h, computed %h", clock, data[31:0],
                       ~cluster_crc));
      cluster_frames_whole++;
      in_cluster_frame = 0;
    end
    cluster_beat++;
  endtask

  // Sample the outputs of clock t at rising edge t
  always @(posedge clk) begin
    if (reset_seen) begin
      clocks_checked++;
      check_expected();
      check_frame();
      check_cluster_frame();
      if (s_apb_pready === 1'b1 && s_apb_psel === 1'b1 && s_apb_penable === 1'b1) begin
        if (s_apb_pwrite === 1'b1)
          writes_seen++;
        else
          reads_seen++;
      end
    end
    if (rst_n !== 1'b1) begin
      reset_seen = 1;
      last_reset_clock = clock;
    end
    clock++;
  end

  // Check that every record was consumed and something matched
  task automatic finish();
    int unsigned out_left = 0;
    int unsigned clu_left = 0;

    if (!loaded)
      fail("no expected file was loaded (+test_dir or +merge_expected)");
    while (out_pending) begin
      out_left++;
      read_out();
    end
    if (out_read != out_listed)
      fail($sformatf("%s: %0d OUT lines counted but %0d read as records", expected_path,
                     out_listed, out_read));
    if (out_left != 0)
      fail($sformatf("%0d OUT records lie at or after clock %0d and were not checked", out_left,
                     clock));
    while (clu_pending) begin
      clu_left++;
      read_clu();
    end
    if (clu_read != clu_listed)
      fail($sformatf("%s: %0d CLU lines counted but %0d read as records", expected_path,
                     clu_listed, clu_read));
    if (clu_left != 0)
      fail($sformatf("%0d CLU records lie at or after clock %0d and were not checked", clu_left,
                     clock));
    if (apb_clock.size() != 0)
      fail($sformatf("%0d APB records from clock %0d on were not checked", apb_clock.size(),
                     apb_clock[0]));
    if (lat_clock.size() != 0)
      fail($sformatf("%0d LAT records from clock %0d on were not checked", lat_clock.size(),
                     lat_clock[0]));
    if (out_matched == 0)
      fail("no OUT record matched, so the run checked no merged frame");
    if (out_listed != 0 && clu_listed == 0)
      fail("the expected file has OUT records but no CLU record, so no merged cluster frame can be checked");
    if (clu_matched == 0)
      fail("no CLU record matched, so the run checked no merged cluster frame");
    $display("tb: monitor: %0d clocks checked, OUT %0d of %0d matched, CLU %0d of %0d matched, APB %0d of %0d matched, LAT %0d of %0d matched (%0d cut by reset)",
             clocks_checked, out_matched, out_listed, clu_matched, clu_listed, apb_matched,
             apb_listed, lat_matched, lat_listed, lat_cut);
    $display("tb: monitor: %0d frames seen, %0d whole, %0d cut by reset; %0d cluster frames seen, %0d whole, %0d cut by reset",
             frames_seen, frames_whole, frames_cut, cluster_frames_seen, cluster_frames_whole,
             cluster_frames_cut);
    $display("tb: monitor: %0d reads, %0d writes, %0d with PSLVERR; %0d errors", reads_seen,
             writes_seen, slave_errors_seen, errors);
  endtask

endmodule
