// Output and register monitor
`timescale 1ns / 1ps
module tb_out_monitor
  import tb_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 orbit_marker,
    input logic [OUT_W-1:0]     m_out_data,
    input logic                 m_out_valid,
    input logic                 m_out_first,
    input logic [OUT_W-1:0]     m_clu_data,
    input logic                 m_clu_valid,
    input logic                 m_clu_first,
    input logic                 psel,
    input logic                 penable,
    input logic                 pwrite,
    input logic [15:0]          paddr,
    input logic [31:0]          pwdata,
    input logic [3:0]           pstrb,
    input logic                 pready,
    input logic [31:0]          prdata,
    input logic                 pslverr,
    output int unsigned         frames_matched,
    output int unsigned         cluster_frames_matched,
    output int unsigned         responses_matched,
    output bit                  frame_missed,
    output bit                  cluster_frame_missed,
    output bit                  response_missed
);

  localparam int PRINT_LIMIT = 40;
  localparam int HISTORY = 64;
  // Clocks from phase 0 of a crossing to beat 0 and to the last beat of its frame
  localparam int FIRST_BEAT = 11 + LATENCY;
  localparam int LAST_BEAT = FIRST_BEAT + BEATS - 1;

  // Expected records, jet frames (F and C) and cluster frames (G and H)
  int unsigned expect_frame_clock[FRAME_KINDS][$];
  bit [BEATS*OUT_W-1:0] expect_frame_data[FRAME_KINDS][$];
  int expect_frame_beats[FRAME_KINDS][$];
  int unsigned expect_response_clock[$];
  bit [31:0] expect_response_data[$];
  bit [31:0] expect_response_mask[$];
  bit expect_response_error[$];
  int unsigned records_total = 0;
  int unsigned records_consumed = 0;

  // Reception
  int unsigned clock = 0;
  bit seen_reset_release = 0;
  bit reset_applied = 0;
  bit in_frame[FRAME_KINDS] = '{default: 0};
  int unsigned frame_start[FRAME_KINDS];
  int beat_count[FRAME_KINDS];
  bit [OUT_W-1:0] frame_beats[FRAME_KINDS][BEATS];
  bit frame_listed[FRAME_KINDS];
  bit [BEATS*OUT_W-1:0] frame_expected[FRAME_KINDS];
  int frame_expected_beats[FRAME_KINDS];
  int received_file = 0;

  // Results
  int unsigned errors = 0;
  int unsigned frames_cut[FRAME_KINDS] = '{default: 0};
  int unsigned frames_cut_listed[FRAME_KINDS] = '{default: 0};
  int unsigned pin_mismatches = 0;
  int unsigned unknown_clocks = 0;
  int latency_min = 1 << 30;
  int latency_max = -1;
  int unsigned latency_count = 0;

  // Timing frame of the block, tracked from the pins
  bit locked = 0;
  bit draining = 0;
  int unsigned drain_last;
  int phase;
  int crossing;
  int orbit_len = ORBIT_LEN_RESET;
  int orbit_lengths[$] = '{ORBIT_LEN_RESET};
  int unsigned resync_clock;
  bit resync_requested = 0;
  bit rst_previous = 1;
  bit reset_recorded = 0;
  int unsigned reset_start;
  int unsigned issue_clock[$];
  int issue_crossing[$];
  bit issue_after_lock[$];
  int unsigned history_clock[$];
  int history_crossing[$];
  bit numbering_break = 1;
  int last_frame_crossing;
  bit have_last_frame = 0;

  // Cover points of the responses
  int unsigned cover_back_to_back = 0;
  int unsigned cover_wrap = 0;
  int unsigned cover_relock = 0;
  int unsigned cover_slave_error = 0;
  int unsigned cover_wait_states = 0;
  int unsigned cover_register_waits = 0;
  int unsigned cover_spy_memory_waits = 0;
  int unsigned cover_first_clock_access = 0;
  int unsigned cover_held = 0;
  int unsigned cover_cut_beat[BEATS] = '{default: 0};
  int unsigned last_frame_clock = 0;
  int unsigned reset_end_clock = 0;
  bit ever_locked = 0;

  // APB observation
  bit apb_in_transfer = 0;
  bit apb_held = 0;
  int unsigned apb_setup_clock;
  bit [15:0] apb_setup_addr;
  bit [31:0] orbit_len_reg = ORBIT_LEN_RESET;

  // Cover points of the cluster frame
  int unsigned cover_cluster_counts[4] = '{default: 0};
  int unsigned cover_cluster_full_list[2] = '{default: 0};
  int unsigned cover_cluster_flags[3] = '{default: 0};

  initial begin
    frames_matched = 0;
    cluster_frames_matched = 0;
    responses_matched = 0;
    frame_missed = 0;
    cluster_frame_missed = 0;
    response_missed = 0;
  end

  function automatic string kind_name(input int kind);
    return kind == JET_FRAME ? "frame" : "cluster frame";
  endfunction

  task automatic fail(input string message);
    errors++;
    if (errors <= PRINT_LIMIT)
      $display("ERROR: tb: clock %0d: %s", clock, message);
    else if (errors == PRINT_LIMIT + 1)
      $display("ERROR: tb: further errors are counted but not printed");
  endtask

  // Expected file

  function automatic bit [31:0] hex_mask(input string text, output bit ok);
    bit [31:0] mask = '0;
    byte character;
    ok = text.len() == 8;
    for (int index = 0; index < text.len() && index < 8; index++) begin
      character = text.getc(index);
      if (character != "x" && character != "X")
        mask[31-4*index-:4] = 4'hF;
      if (!(character inside {["0":"9"], ["a":"f"], ["A":"F"], "x", "X"}))
        ok = 0;
    end
    return mask;
  endfunction

  function automatic bit [31:0] hex_value(input string text);
    bit [31:0] value = '0;
    byte character;
    for (int index = 0; index < text.len() && index < 8; index++) begin
      character = text.getc(index);
      value = value << 4;
      if (character >= "0" && character <= "9")
        value[3:0] = character - "0";
      else if (character >= "a" && character <= "f")
        value[3:0] = character - "a" + 10;
      else if (character >= "A" && character <= "F")
        value[3:0] = character - "A" + 10;
    end
    return value;
  endfunction

  task automatic load_expected(input string path);
    int file;
    int number;
    int count;
    int kind;
    string line;
    string keyword;
    string data_text;
    int unsigned record_clock;
    int error_flag;
    int beat_total;
    bit [OUT_W-1:0] beat[BEATS];
    bit [BEATS*OUT_W-1:0] packed_beats;
    bit ok;

    file = $fopen(path, "r");
    if (file == 0) begin
      fail($sformatf("cannot open expected file %s", path));
      return;
    end
    number = 0;
    while ($fgets(line, file) > 0) begin
      number++;
      keyword = "";
      count = $sscanf(line, "%s", keyword);
      if (number == 1) begin
        if (line.substr(0, 11) != "sfj-expect 2")
          fail($sformatf("%s:1: first line is not 'sfj-expect 2'", path));
        continue;
      end
      if (count < 1 || keyword.getc(0) == "#")
        continue;
      kind = keyword == "G" || keyword == "H" ? CLUSTER_FRAME : JET_FRAME;
      if (keyword == "F" || keyword == "G") begin
        count = $sscanf(line.substr(1, line.len() - 1), "%d %h %h %h %h %h %h %h %h %h %h %h %h",
                        record_clock, beat[0], beat[1], beat[2], beat[3], beat[4], beat[5],
                        beat[6], beat[7], beat[8], beat[9], beat[10], beat[11]);
        if (count != 13 || count_words(line) != BEATS + 2) begin
          fail($sformatf("%s:%0d: unparsed %s record", path, number, kind_name(kind)));
          continue;
        end
        for (int index = 0; index < BEATS; index++)
          packed_beats[OUT_W*index+:OUT_W] = beat[index];
        expect_frame_clock[kind].push_back(record_clock);
        expect_frame_data[kind].push_back(packed_beats);
        expect_frame_beats[kind].push_back(BEATS);
      end else if (keyword == "C" || keyword == "H") begin
        // A frame cut by reset lists only the beats sent before the cut. Pad
        // the line to 11 beats, because simulators count a scan that runs
        // past the end of a line differently.
        count = $sscanf({line.substr(1, line.len() - 1), " 0 0 0 0 0 0 0 0 0 0 0"},
                        "%d %d %h %h %h %h %h %h %h %h %h %h %h", record_clock, beat_total,
                        beat[0], beat[1], beat[2], beat[3], beat[4], beat[5], beat[6], beat[7],
                        beat[8], beat[9], beat[10]);
        if (beat_total < 1 || beat_total >= BEATS || count != 13
            || count_words(line) != beat_total + 3) begin
          fail($sformatf("%s:%0d: unparsed cut %s record", path, number, kind_name(kind)));
          continue;
        end
        packed_beats = '0;
        for (int index = 0; index < beat_total; index++)
          packed_beats[OUT_W*index+:OUT_W] = beat[index];
        expect_frame_clock[kind].push_back(record_clock);
        expect_frame_data[kind].push_back(packed_beats);
        expect_frame_beats[kind].push_back(beat_total);
      end else if (keyword == "R") begin
        count = $sscanf(line, "R %d %s %d", record_clock, data_text, error_flag);
        expect_response_mask.push_back(hex_mask(data_text, ok));
        if (count != 3 || !ok || error_flag > 1) begin
          fail($sformatf("%s:%0d: unparsed response record", path, number));
          void'(expect_response_mask.pop_back());
          continue;
        end
        expect_response_clock.push_back(record_clock);
        expect_response_data.push_back(hex_value(data_text));
        expect_response_error.push_back(error_flag[0]);
      end else begin
        fail($sformatf("%s:%0d: unknown record '%s'", path, number, keyword));
      end
    end
    $fclose(file);
    records_total = expect_response_clock.size();
    for (int each = 0; each < FRAME_KINDS; each++)
      records_total += expect_frame_clock[each].size();
    $display("tb: %s: %0d frames (%0d cut by reset), %0d cluster frames (%0d cut by reset) and %0d register responses expected",
             path, expect_frame_clock[JET_FRAME].size(),
             expect_frame_beats[JET_FRAME].size() - count_whole(JET_FRAME),
             expect_frame_clock[CLUSTER_FRAME].size(),
             expect_frame_beats[CLUSTER_FRAME].size() - count_whole(CLUSTER_FRAME),
             expect_response_clock.size());
  endtask

  function automatic int count_words(input string text);
    int words = 0;
    bit inside_word = 0;
    byte character;
    for (int index = 0; index < text.len(); index++) begin
      character = text.getc(index);
      if (character == " " || character == "\t" || character == "\n" || character == "\r")
        inside_word = 0;
      else if (!inside_word) begin
        inside_word = 1;
        words++;
      end
    end
    return words;
  endfunction

  function automatic int count_whole(input int kind);
    int whole = 0;
    for (int index = 0; index < expect_frame_beats[kind].size(); index++)
      if (expect_frame_beats[kind][index] == BEATS)
        whole++;
    return whole;
  endfunction

  task automatic open_received(input string path);
    received_file = $fopen(path, "w");
    if (received_file == 0)
      fail($sformatf("cannot write received frames to %s", path));
    else
      $fdisplay(received_file, "sfj-expect 2\n# frames received by tb_top");
  endtask

  // Timing frame

  task automatic issue(input int unsigned at_clock, input int number, input bit after_lock);
    issue_clock.push_back(at_clock);
    issue_crossing.push_back(number);
    issue_after_lock.push_back(after_lock);
    history_clock.push_back(at_clock);
    history_crossing.push_back(number);
    if (history_clock.size() > HISTORY) begin
      void'(history_clock.pop_front());
      void'(history_crossing.pop_front());
    end
  endtask

  task automatic track_timing();
    if (!rst_n) begin
      if (rst_previous) begin
        reset_start = clock;
        reset_recorded = 1;
        // Crossings whose frame would start after the reset edge are dropped
        while (issue_clock.size() != 0 && issue_clock[$] + FIRST_BEAT > clock) begin
          void'(issue_clock.pop_back());
          void'(issue_crossing.pop_back());
          void'(issue_after_lock.pop_back());
        end
      end
      locked = 0;
      draining = 0;
      resync_requested = 0;
      orbit_len = ORBIT_LEN_RESET;
      orbit_len_reg = ORBIT_LEN_RESET;
      return;
    end

    // The counter reads ORBIT_LEN at the lock and at each wrap
    if (locked) begin
      phase++;
      if (phase == BEATS) begin
        phase = 0;
        crossing++;
        if (crossing >= orbit_len) begin
          crossing = 0;
          orbit_len = orbit_len_reg;
        end
        issue(clock, crossing, 0);
      end
      if (resync_requested && resync_clock == clock) begin
        locked = 0;
        draining = 1;
        drain_last = clock - phase + LAST_BEAT;
      end
    end else if (orbit_marker && !(draining && clock <= drain_last)) begin
      if (ever_locked)
        cover_relock++;
      ever_locked = 1;
      locked = 1;
      draining = 0;
      phase = 0;
      crossing = 0;
      orbit_len = orbit_len_reg;
      issue(clock, 0, 1);
    end
    resync_requested = resync_requested && resync_clock > clock;
  endtask

  // Register transfers

  function automatic bit spy_memory(input bit [15:0] address);
    if (address >= ADDR_SPY_OUT_FIRST)
      return address < ADDR_SPY_OUT_END;
    return address >= ADDR_SPY_FIRST && address[8:2] < SPY_IN_WORDS;
  endfunction

  task automatic track_apb();
    bit [31:0] merged;
    bit [31:0] seen;
    int unsigned waits;
    string kind;

    if (psel && !penable) begin
      if (rst_n && reset_recorded && clock == reset_end_clock)
        cover_first_clock_access++;
      apb_in_transfer = 1;
      apb_held = 0;
      apb_setup_clock = clock;
      apb_setup_addr = paddr;
    end
    if (!rst_n && apb_in_transfer)
      apb_held = 1;

    // No transfer completes in a clock in which rst_n is low
    if (psel && penable && pready === 1'b1 && !rst_n) begin
      fail($sformatf("PREADY completed a transfer of %04h in reset, %0d clocks after its setup",
                     apb_setup_addr, clock - apb_setup_clock));
      apb_in_transfer = 0;
      return;
    end
    if (!(psel && penable && pready === 1'b1))
      return;

    // Completion in this clock
    kind = pwrite ? "write" : "read";
    waits = apb_in_transfer ? clock - apb_setup_clock - 1 : 0;
    if (!apb_in_transfer) begin
      fail("PREADY completed a transfer that had no setup phase");
    end else if (apb_held) begin
      // A held transfer is answered in the clock after the first clock out of reset
      if (clock != reset_end_clock + 1 || pslverr !== 1'b1 || prdata !== 32'd0)
        fail($sformatf("%s of %04h held through the reset that ended in clock %0d: completed with PSLVERR %b and PRDATA %08h",
                       kind, apb_setup_addr, reset_end_clock, pslverr, prdata));
      cover_held++;
    end else if (spy_memory(apb_setup_addr) && !pslverr) begin
      if (waits != SPY_WAIT_STATES)
        fail($sformatf("spy memory %s of %04h answered with %0d wait states", kind, apb_setup_addr, waits));
      else
        cover_spy_memory_waits++;
    end else if (waits != WAIT_STATES)
      fail($sformatf("%s%s of %04h answered with %0d wait states", pslverr ? "refused " : "", kind,
                     apb_setup_addr, waits));
    else if (!pslverr)
      cover_register_waits++;
    apb_in_transfer = 0;
    if (waits != 0)
      cover_wait_states++;
    if (pslverr)
      cover_slave_error++;

    while (expect_response_clock.size() != 0 && expect_response_clock[0] < clock) begin
      fail($sformatf("listed register response in clock %0d did not come", expect_response_clock[0]));
      response_missed = 1;
      drop_response();
    end
    if (expect_response_clock.size() == 0 || expect_response_clock[0] != clock) begin
      fail($sformatf("register %s of %04h completed, but no response is listed for this clock",
                     kind, paddr));
    end else begin
      seen = prdata;
      if ((seen & expect_response_mask[0]) != (expect_response_data[0] & expect_response_mask[0])
          || pslverr !== expect_response_error[0])
        fail($sformatf("register %s of %04h: expected data %08h (mask %08h) error %0d, seen %08h error %0d",
                       kind, paddr, expect_response_data[0],
                       expect_response_mask[0], expect_response_error[0], seen, pslverr));
      else begin
        responses_matched++;
        response_missed = 0;
      end
      drop_response();
    end

    // Writes that change the timing frame
    if (pwrite && !pslverr) begin
      if (paddr[15:2] == ADDR_CTRL[15:2] && pstrb[0] && pwdata[CTRL_RESYNC] && locked) begin
        resync_requested = 1;
        resync_clock = clock + 1;
      end
      if (paddr[15:2] == ADDR_ORBIT_LEN[15:2]) begin
        merged = orbit_len_reg;
        for (int lane = 0; lane < 4; lane++)
          if (pstrb[lane])
            merged[8*lane+:8] = pwdata[8*lane+:8];
        if (merged[11:0] != 0) begin
          orbit_len_reg = {20'd0, merged[11:0]};
          orbit_lengths.push_back(merged[11:0]);
        end
      end
    end
  endtask

  task automatic drop_response();
    void'(expect_response_clock.pop_front());
    void'(expect_response_data.pop_front());
    void'(expect_response_mask.pop_front());
    void'(expect_response_error.pop_front());
    records_consumed++;
  endtask

  // Output frames

  function automatic bit [31:0] frame_crc(input int kind);
    bit [31:0] crc = 32'hFFFF_FFFF;
    crc_fill();
    for (int beat = 0; beat <= 10; beat++)
      for (int lane = 0; lane < 4; lane++)
        crc = crc_word64(crc, frame_beats[kind][beat][64*lane+:64]);
    return ~crc;
  endfunction

  // Check the fields that beat 0 and beats 10 and 11 of both frames share
  task automatic check_common(input int kind, input int unsigned start);
    bit [31:0] crc;
    crc = frame_crc(kind);
    if (frame_beats[kind][11][31:0] != crc)
      fail($sformatf("%s at %0d: CRC field %08h, CRC of beats 0 to 10 is %08h", kind_name(kind),
                     start, frame_beats[kind][11][31:0], crc));
    if (frame_beats[kind][11][255:32] != 0 || frame_beats[kind][10] != 0)
      fail($sformatf("%s at %0d: beat 10 or unused bits of beat 11 are not zero", kind_name(kind),
                     start));
    if (frame_beats[kind][0][63:12] != 0)
      fail($sformatf("%s at %0d: unused bits of beat 0 lane 0 are not zero", kind_name(kind), start));
    for (int lane = 1; lane < 4; lane++)
      if (frame_beats[kind][0][64*lane+28+:4] != 0 || frame_beats[kind][0][64*lane+60+:4] != 0)
        fail($sformatf("%s at %0d: unused flag bits of beat 0 lane %0d are not zero", kind_name(kind),
                       start, lane));
  endtask

  task automatic check_format(input int unsigned start);
    bit [63:0] word;
    check_common(JET_FRAME, start);
    if (frame_beats[JET_FRAME][8][255:192] != 0 || frame_beats[JET_FRAME][9][255:192] != 0)
      fail($sformatf("frame at %0d: lane 3 of beat 8 or 9 is not zero", start));
    for (int size = 0; size < 3; size++)
      if (frame_beats[JET_FRAME][8][64*size+33+:30] != 0 || frame_beats[JET_FRAME][9][64*size+33+:31] != 0)
        fail($sformatf("frame at %0d: unused bits of the size %0d missing HT are not zero", start, size));
    for (int size = 0; size < 3; size++) begin
      word = frame_beats[JET_FRAME][1][64*size+:64];
      if (word[31:21] != 0)
        fail($sformatf("frame at %0d: unused bits of the size %0d sum are not zero", start, size));
      if (frame_beats[JET_FRAME][3+2*size][255:128] != 0)
        fail($sformatf("frame at %0d: lanes 2 and 3 of beat %0d are not zero", start, 3 + 2 * size));
    end
    if (frame_beats[JET_FRAME][1][255:192] != 0)
      fail($sformatf("frame at %0d: lane 3 of beat 1 is not zero", start));
    for (int beat = 2; beat <= 7; beat++)
      for (int entry = 0; entry < 8; entry++)
        if (frame_beats[JET_FRAME][beat][32*entry+28+:4] != 0)
          fail($sformatf("frame at %0d: jet word %0d of beat %0d has bits 31:28 set", start, entry, beat));
  endtask

  function automatic bit [31:0] cluster_word(input int list, input int entry);
    return frame_beats[CLUSTER_FRAME][2+2*list+entry/8][32*(entry%8)+:32];
  endfunction

  // Check the cluster frame against its layout, its counts and the order of its lists
  // These checks read the frame alone. The expected file, from the model,
  // decides every bit; this catches a frame that the model and the design
  // would both get wrong in the same way.
  task automatic check_cluster_format(input int unsigned start);
    bit [31:0] word;
    bit [31:0] previous;
    int count;
    int isolated;
    int listed;
    int listed_isolated;
    bit ended;
    string name;

    check_common(CLUSTER_FRAME, start);
    for (int beat = 6; beat <= 9; beat++)
      if (frame_beats[CLUSTER_FRAME][beat] != 0)
        fail($sformatf("cluster frame at %0d: beat %0d is not zero", start, beat));
    if (frame_beats[CLUSTER_FRAME][1][255:32] != 0)
      fail($sformatf("cluster frame at %0d: unused bits of beat 1 are not zero", start));
    if (frame_beats[CLUSTER_FRAME][3][255:128] != 0 || frame_beats[CLUSTER_FRAME][5][255:128] != 0)
      fail($sformatf("cluster frame at %0d: lanes 2 and 3 of beat 3 or 5 are not zero", start));
    for (int list = 0; list < 2; list++) begin
      name = list == 0 ? "e/gamma" : "tau";
      count = frame_beats[CLUSTER_FRAME][1][16*list+:8];
      isolated = frame_beats[CLUSTER_FRAME][1][16*list+8+:8];
      if (count > CLU_COUNT_MAX || isolated > count)
        fail($sformatf("cluster frame at %0d: %s count %0d, isolated count %0d", start, name, count,
                       isolated));
      listed = 0;
      listed_isolated = 0;
      ended = 0;
      for (int entry = 0; entry < BEATS; entry++) begin
        word = cluster_word(list, entry);
        if (word[31:28] != 0)
          fail($sformatf("cluster frame at %0d: %s entry %0d has bits 31:28 set", start, name, entry));
        if (!word[27]) begin
          if (word != 0)
            fail($sformatf("cluster frame at %0d: empty %s entry %0d is not zero", start, name, entry));
          ended = 1;
          continue;
        end
        if (ended)
          fail($sformatf("cluster frame at %0d: %s entry %0d follows an empty entry", start, name, entry));
        if (word[23:19] < 6 || word[23:19] > 21 || word[18:13] > 39)
          fail($sformatf("cluster frame at %0d: %s entry %0d at row %0d column %0d", start, name,
                         entry, word[18:13], word[23:19]));
        if (listed != 0 && (word[12:0] > previous[12:0]
                            || (word[12:0] == previous[12:0]
                                && {word[18:13], word[23:19]} <= {previous[18:13], previous[23:19]})))
          fail($sformatf("cluster frame at %0d: %s entry %0d (%08h) is out of order after %08h", start,
                         name, entry, word, previous));
        listed++;
        if (word[24])
          listed_isolated++;
        if (word[25])
          cover_cluster_flags[0]++;
        if (word[26])
          cover_cluster_flags[1]++;
        if (word[24])
          cover_cluster_flags[2]++;
        previous = word;
      end
      if (listed != (count < BEATS ? count : BEATS) || listed_isolated > isolated
          || listed - listed_isolated > count - isolated)
        fail($sformatf("cluster frame at %0d: %0d %s entries (%0d isolated) listed for counts %0d and %0d",
                       start, listed, name, listed_isolated, count, isolated));
      if (count > BEATS)
        cover_cluster_full_list[list]++;
      if (count != 0)
        cover_cluster_counts[2*list]++;
      if (isolated != 0)
        cover_cluster_counts[2*list+1]++;
    end
  endtask

  // Match a frame's beat 0 against the list, and the jet frame against the issued crossings
  task automatic start_frame(input int kind, input logic [OUT_W-1:0] data);
    int number;
    int latency;
    in_frame[kind] = 1;
    frame_start[kind] = clock;
    beat_count[kind] = 0;
    frame_listed[kind] = 0;

    while (expect_frame_clock[kind].size() != 0 && expect_frame_clock[kind][0] < clock) begin
      fail($sformatf("listed %s at %0d did not come", kind_name(kind), expect_frame_clock[kind][0]));
      note_missed(kind);
      drop_frame(kind);
    end
    if (expect_frame_clock[kind].size() != 0 && expect_frame_clock[kind][0] == clock) begin
      frame_listed[kind] = 1;
      frame_expected[kind] = expect_frame_data[kind][0];
      frame_expected_beats[kind] = expect_frame_beats[kind][0];
      drop_frame(kind);
    end
    if (kind != JET_FRAME)
      return;

    // Latency and numbering against the issued crossings
    number = data[11:0];
    while (issue_clock.size() != 0 && issue_clock[0] + FIRST_BEAT < clock) begin
      fail($sformatf("crossing %0d issued in clock %0d was lost (no frame in clock %0d)",
                     issue_crossing[0], issue_clock[0], issue_clock[0] + FIRST_BEAT));
      void'(issue_clock.pop_front());
      void'(issue_crossing.pop_front());
      void'(issue_after_lock.pop_front());
    end
    if (issue_clock.size() != 0 && issue_clock[0] + FIRST_BEAT == clock) begin
      if (issue_crossing[0] != number)
        fail($sformatf("frame carries crossing %0d, crossing %0d was issued in clock %0d",
                       number, issue_crossing[0], issue_clock[0]));
      latency = clock - (issue_clock[0] + 11);
      numbering_break = issue_after_lock[0];
      void'(issue_clock.pop_front());
      void'(issue_crossing.pop_front());
      void'(issue_after_lock.pop_front());
    end else begin
      latency = -1;
      for (int index = history_clock.size() - 1; index >= 0; index--)
        if (history_crossing[index] == number && history_clock[index] < clock) begin
          latency = clock - (history_clock[index] + 11);
          break;
        end
      fail($sformatf("frame of crossing %0d has latency %0d, the specification gives %0d",
                     number, latency, LATENCY));
      latency = -1;
    end
    if (latency >= 0) begin
      latency_count++;
      if (latency < latency_min) latency_min = latency;
      if (latency > latency_max) latency_max = latency;
    end

    // Numbering between frames
    if (have_last_frame && !numbering_break && number != last_frame_crossing + 1
        && !(number == 0 && last_frame_crossing + 1 inside {orbit_lengths}))
      fail($sformatf("frame carries crossing %0d after crossing %0d", number, last_frame_crossing));
    if (have_last_frame && clock == last_frame_clock + BEATS)
      cover_back_to_back++;
    if (have_last_frame && number == 0 && last_frame_crossing != 0 && !numbering_break)
      cover_wrap++;
    last_frame_clock = clock;
    have_last_frame = 1;
    numbering_break = 0;
    last_frame_crossing = number;
  endtask

  task automatic note_missed(input int kind);
    if (kind == JET_FRAME)
      frame_missed = 1;
    else
      cluster_frame_missed = 1;
  endtask

  task automatic note_matched(input int kind);
    if (kind == JET_FRAME) begin
      frames_matched++;
      frame_missed = 0;
    end else begin
      cluster_frames_matched++;
      cluster_frame_missed = 0;
    end
  endtask

  task automatic drop_frame(input int kind);
    void'(expect_frame_clock[kind].pop_front());
    void'(expect_frame_data[kind].pop_front());
    void'(expect_frame_beats[kind].pop_front());
    records_consumed++;
  endtask

  task automatic end_frame(input int kind, input bit at_end);
    bit cut_by_reset;
    int cut_beats;
    int listed_beats;
    int unsigned start;
    int beats;
    string line;
    string name;

    // A reset first sampled in beat j of a frame lets beats 0 to j leave
    start = frame_start[kind];
    beats = beat_count[kind];
    name = kind_name(kind);
    cut_by_reset = reset_recorded && reset_start >= start && reset_start < start + BEATS - 1;
    cut_beats = cut_by_reset ? reset_start - start + 1 : BEATS;
    if (at_end && beats < BEATS) begin
      $display("tb: %s at %0d cut after %0d beats by the end of the events", name, start, beats);
      frames_cut[kind]++;
    end else if (beats != cut_beats) begin
      if (cut_by_reset)
        fail($sformatf("%s at %0d has %0d beats, the reset in clock %0d lets exactly %0d leave",
                       name, start, beats, reset_start, cut_beats));
      else
        fail($sformatf("%s at %0d ended after %0d beats", name, start, beats));
    end else if (cut_by_reset) begin
      $display("tb: %s at %0d cut after %0d beats by the reset in clock %0d", name, start, beats,
               reset_start);
      frames_cut[kind]++;
      if (kind == JET_FRAME)
        cover_cut_beat[beats-1]++;
    end
    if (beats == BEATS) begin
      if (kind == JET_FRAME)
        check_format(start);
      else
        check_cluster_format(start);
      if (received_file != 0) begin
        line = $sformatf("%s %0d", kind == JET_FRAME ? "F" : "G", start);
        for (int beat = 0; beat < BEATS; beat++)
          line = {line, $sformatf(" %064h", frame_beats[kind][beat])};
        $fdisplay(received_file, "%s", line);
      end
    end

    // Compare with the expected file
    if (!frame_listed[kind]) begin
      if (!at_end)
        fail($sformatf("%s at %0d with %0d beats is not listed", name, start, beats));
    end else begin
      listed_beats = frame_expected_beats[kind];
      if (beats != listed_beats && !(at_end && beats < listed_beats)) begin
        fail($sformatf("%s at %0d has %0d beats, %0d are listed", name, start, beats, listed_beats));
        frame_listed[kind] = 0;
      end
      for (int beat = 0; beat < beats && beat < listed_beats; beat++)
        if (frame_beats[kind][beat] != frame_expected[kind][OUT_W*beat+:OUT_W]) begin
          fail($sformatf("%s at %0d beat %0d differs\n  expected %064h\n  seen     %064h", name,
                         start, beat, frame_expected[kind][OUT_W*beat+:OUT_W], frame_beats[kind][beat]));
          frame_listed[kind] = 0;
        end
      if (frame_listed[kind]) begin
        note_matched(kind);
        if (listed_beats < BEATS)
          frames_cut_listed[kind]++;
      end
    end
    in_frame[kind] = 0;
  endtask

  // Follow one frame output for a clock
  task automatic track_frame(input int kind, input logic [OUT_W-1:0] data, input logic valid,
                             input logic first);
    if (in_frame[kind] && valid === 1'b1 && first !== 1'b1) begin
      frame_beats[kind][beat_count[kind]] = data;
      beat_count[kind]++;
      if (beat_count[kind] == BEATS)
        end_frame(kind, 0);
      return;
    end
    if (in_frame[kind])
      end_frame(kind, 0);
    if (valid === 1'b1 && first === 1'b1) begin
      start_frame(kind, data);
      frame_beats[kind][0] = data;
      beat_count[kind] = 1;
    end else if (valid === 1'b1) begin
      fail($sformatf("%s valid is high outside a frame without first", kind_name(kind)));
    end else if (first === 1'b1) begin
      fail($sformatf("%s first is high while valid is low", kind_name(kind)));
    end else if (seen_reset_release && data !== '0) begin
      fail($sformatf("%s data is not zero while valid is low", kind_name(kind)));
    end
  endtask

  task automatic track_output();
    // The cluster frame leaves in the clocks of the jet frame, and its beat 0
    // carries the same crossing number and lane flags
    if (m_clu_valid !== m_out_valid || m_clu_first !== m_out_first) begin
      pin_mismatches++;
      if (pin_mismatches <= 5)
        fail($sformatf("m_clu_valid %b m_clu_first %b differ from m_out_valid %b m_out_first %b",
                       m_clu_valid, m_clu_first, m_out_valid, m_out_first));
    end else if (m_out_valid === 1'b1 && m_out_first === 1'b1 && m_clu_data !== m_out_data) begin
      fail($sformatf("beat 0 of the cluster frame differs from beat 0 of the jet frame\n  jet     %064h\n  cluster %064h",
                     m_out_data, m_clu_data));
    end
    track_frame(JET_FRAME, m_out_data, m_out_valid, m_out_first);
    track_frame(CLUSTER_FRAME, m_clu_data, m_clu_valid, m_clu_first);
  endtask

  always @(posedge clk) begin
    bit [31:0] prdata_known;

    // Check for unknown outputs once the reset has ended. Read data that the
    // expected file leaves open may be unknown, as unwritten spy memory is.
    if (rst_n)
      seen_reset_release = 1;
    prdata_known = '1;
    if (psel && penable && pready === 1'b1 && expect_response_clock.size() != 0
        && expect_response_clock[0] == clock)
      prdata_known = expect_response_mask[0];
    if (seen_reset_release && $isunknown({m_out_data, m_out_valid, m_out_first, m_clu_data,
                                          m_clu_valid, m_clu_first, pready, prdata & prdata_known,
                                          pslverr})) begin
      unknown_clocks++;
      if (unknown_clocks <= 5)
        fail($sformatf("X or Z on an output: valid %b first %b cluster valid %b first %b pready %b pslverr %b",
                       m_out_valid, m_out_first, m_clu_valid, m_clu_first, pready, pslverr));
    end

    track_timing();

    // Check the pins that reset holds low after its first clock
    if (!rst_n && reset_applied && clock != reset_start
        && (m_out_valid === 1'b1 || m_out_first === 1'b1 || m_clu_valid === 1'b1
            || m_clu_first === 1'b1 || pready === 1'b1))
      fail($sformatf("clock %0d of the reset from clock %0d: valid %b first %b cluster valid %b first %b pready %b",
                     clock - reset_start, reset_start, m_out_valid, m_out_first, m_clu_valid,
                     m_clu_first, pready));
    if (rst_n && !rst_previous)
      reset_end_clock = clock;
    rst_previous = rst_n;

    // Outputs carry the start state until a reset edge has passed
    if (reset_applied)
      track_output();
    if (!rst_n)
      reset_applied = 1;
    track_apb();

    // Report crossings and records whose clock has passed
    while (issue_clock.size() != 0 && issue_clock[0] + FIRST_BEAT <= clock) begin
      fail($sformatf("crossing %0d issued in clock %0d was lost (no frame in clock %0d)",
                     issue_crossing[0], issue_clock[0], issue_clock[0] + FIRST_BEAT));
      void'(issue_clock.pop_front());
      void'(issue_crossing.pop_front());
      void'(issue_after_lock.pop_front());
    end
    for (int kind = 0; kind < FRAME_KINDS; kind++)
      while (expect_frame_clock[kind].size() != 0 && expect_frame_clock[kind][0] < clock
             && !in_frame[kind]) begin
        fail($sformatf("listed %s at %0d did not come", kind_name(kind), expect_frame_clock[kind][0]));
        note_missed(kind);
        drop_frame(kind);
      end
    while (expect_response_clock.size() != 0 && expect_response_clock[0] < clock) begin
      fail($sformatf("listed register response in clock %0d did not come", expect_response_clock[0]));
      response_missed = 1;
      drop_response();
    end
    clock++;
  end

  // Close the run after the last clock was sampled
  task automatic finish();
    if (unknown_clocks > 5)
      fail($sformatf("X or Z on an output in %0d clocks in all", unknown_clocks));
    if (pin_mismatches > 5)
      fail($sformatf("the cluster frame's valid or first differed from the jet frame's in %0d clocks in all",
                     pin_mismatches));
    for (int kind = 0; kind < FRAME_KINDS; kind++) begin
      if (in_frame[kind])
        end_frame(kind, 1);
      while (expect_frame_clock[kind].size() != 0) begin
        fail($sformatf("listed %s at %0d did not come", kind_name(kind), expect_frame_clock[kind][0]));
        note_missed(kind);
        drop_frame(kind);
      end
    end
    while (expect_response_clock.size() != 0) begin
      fail($sformatf("listed register response in clock %0d did not come", expect_response_clock[0]));
      response_missed = 1;
      drop_response();
    end
    if (received_file != 0)
      $fclose(received_file);
  endtask

endmodule
