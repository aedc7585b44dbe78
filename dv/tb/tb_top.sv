// Top-level testbench
`timescale 1ns / 1ps

module tb_top;
  import tb_pkg::*;

  // The logic has no delays, so the period is set to 2 ns rather than the
  // 480 MHz one, and a log time t in ns is clock (t - 1) / 2.
  localparam realtime HALF_PERIOD = 1ns;
  localparam int PROGRESS_SLOTS = 1000;
  localparam int COUNTERS = COUNTER_KINDS * LANES;

  // Clock and pins
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [LANES*LANE_W-1:0] s_lane_data;
  logic orbit_marker;
  logic swap_enable;
  logic [OUT_W-1:0] m_out_data;
  logic m_out_valid;
  logic m_out_first;
  logic [OUT_W-1:0] m_clu_data;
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
  int unsigned frames_matched;
  int unsigned cluster_frames_matched;
  int unsigned responses_matched;
  bit frame_missed;
  bit cluster_frame_missed;
  bit response_missed;

  always #(HALF_PERIOD) clk = ~clk;

  sfj_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_lane_data  (s_lane_data),
      .orbit_marker (orbit_marker),
      .swap_enable  (swap_enable),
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

  tb_lane_bfm u_lanes (.lane_data(s_lane_data));

  tb_ttc_driver u_ttc (
      .orbit_marker(orbit_marker),
      .swap_enable (swap_enable)
  );

  tb_apb_bfm u_apb (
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

  tb_out_monitor u_monitor (
      .clk               (clk),
      .rst_n             (rst_n),
      .orbit_marker      (orbit_marker),
      .m_out_data        (m_out_data),
      .m_out_valid       (m_out_valid),
      .m_out_first       (m_out_first),
      .m_clu_data        (m_clu_data),
      .m_clu_valid       (m_clu_valid),
      .m_clu_first       (m_clu_first),
      .psel              (s_apb_psel),
      .penable           (s_apb_penable),
      .pwrite            (s_apb_pwrite),
      .paddr             (s_apb_paddr),
      .pwdata            (s_apb_pwdata),
      .pstrb             (s_apb_pstrb),
      .pready            (s_apb_pready),
      .prdata            (s_apb_prdata),
      .pslverr           (s_apb_pslverr),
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

  // Run settings
  string test_name;
  string test_dir;
  string events_path;
  string expect_path;
  string received_path;
  string make_target;
  string lane_dump_path;
  int unsigned seed;
  int unsigned max_errors;

  // Event file state
  int events_file;
  int line_number;
  string next_line;
  string next_keyword;
  int unsigned errors;
  int unsigned reset_clocks;
  int unsigned base;
  int unsigned slot_count;
  int unsigned last_clock;
  bit events_ended;

  // Current slot
  int slot_crossing;
  bit slot_mark[BEATS];
  int unsigned slot_reset[BEATS];
  bit slot_swen_given;
  bit slot_swen;
  bit slot_apb[BEATS];
  bit slot_apb_write[BEATS];
  bit [15:0] slot_apb_addr[BEATS];
  bit [31:0] slot_apb_data[BEATS];
  bit [3:0] slot_apb_strobe[BEATS];
  bit [COUNTERS-1:0] slot_preset_given[BEATS];
  bit [COUNTERS*COUNT_W-1:0] slot_preset_value[BEATS];
  int lane_skew[LANES];
  int lane_crossing[LANES];
  bit [7:0] lane_header_marker[LANES];
  bit [7:0] lane_trailer_marker[LANES];
  bit lane_crc_bad[LANES];
  bit lane_off[LANES];
  bit [11:0] lane_towers[LANES][ROWS];

  // Cover points of the stimulus
  int unsigned cover_skew[7];
  int unsigned cover_skew_drop;
  int unsigned cover_slip;
  int unsigned cover_header_marker;
  int unsigned cover_crc_bad;
  int unsigned cover_trailer_marker;
  int unsigned cover_lane_off;
  int unsigned cover_one_layer;
  int unsigned cover_mark_phase[BEATS];
  int unsigned cover_reset_mid;
  int unsigned cover_apb_read;
  int unsigned cover_apb_write;
  int unsigned cover_resync_write;
  int unsigned cover_swap_request;
  int unsigned cover_swap_enable_change;
  int previous_skew[LANES];

  // Pin state
  bit swap_level;
  int unsigned reset_until;
  int unsigned apb_count;
  int unsigned mark_count;
  int unsigned reset_count;

  // Lane counter presets of the next clock, written by tb_counter_preset
  bit preset_due;
  int unsigned preset_clock;
  bit [COUNTERS-1:0] preset_given;
  bit [COUNTERS*COUNT_W-1:0] preset_value;
  int unsigned preset_asked;
  int unsigned preset_written;
  int unsigned preset_errors;

  task automatic event_error(input string message);
    $display("ERROR: tb: %s:%0d: %s", events_path, line_number, message);
    errors++;
  endtask

  // Read the next record line into next_line and next_keyword
  task automatic read_record();
    string line;
    int count;
    next_keyword = "";
    while ($fgets(line, events_file) > 0) begin
      line_number++;
      next_keyword = "";
      count = $sscanf(line, "%s", next_keyword);
      if (count < 1 || next_keyword.getc(0) == "#") begin
        next_keyword = "";
        continue;
      end
      next_line = line;
      return;
    end
    next_keyword = "EOF";
  endtask

  task automatic open_events();
    string line;
    int count;
    int unsigned value;
    int unsigned idle_clocks;

    events_file = $fopen(events_path, "r");
    if (events_file == 0) begin
      $display("ERROR: tb: cannot open event file %s", events_path);
      errors++;
      events_ended = 1;
      last_clock = 0;
      return;
    end
    line_number = 1;
    if ($fgets(line, events_file) <= 0 || line.substr(0, 11) != "sfj-events 2")
      event_error("first line is not 'sfj-events 2'");
    reset_clocks = 1;
    idle_clocks = 0;
    read_record();
    while (next_keyword == "RESET" || next_keyword == "IDLE") begin
      count = $sscanf(next_line, "%s %d", next_keyword, value);
      if (count != 2)
        event_error("unparsed record");
      else if (next_keyword == "RESET")
        reset_clocks = value;
      else
        idle_clocks = value;
      read_record();
    end
    if (reset_clocks < 1)
      event_error("RESET needs at least one clock");
    base = reset_clocks + idle_clocks;
    reset_until = reset_clocks;
    slot_count = 0;
    check_end();
    $display("tb: events %s: reset for %0d clocks, slot 0 starts in clock %0d", events_path,
             reset_clocks, base);
  endtask

  // Note the end of the slots once END is next
  task automatic check_end();
    int count;
    int unsigned trailing;
    if (next_keyword == "SLOT")
      return;
    events_ended = 1;
    trailing = 80;
    if (next_keyword == "END") begin
      count = $sscanf(next_line, "END %d", trailing);
      if (count != 1 || trailing < 80)
        event_error("unparsed END record, or fewer than 80 clocks");
    end else begin
      event_error($sformatf("expected SLOT or END, found '%s'", next_keyword));
    end
    last_clock = base + BEATS * slot_count + trailing - 1;
    $display("tb: %0d slots, the run ends with clock %0d", slot_count, last_clock);
  endtask

  task automatic read_slot();
    int count;
    int unsigned number;
    int unsigned phase;
    int unsigned lane;
    int unsigned value;
    int unsigned address;
    int unsigned data;
    int unsigned strobe;
    string keyword;
    string field;
    bit [11:0] towers[ROWS];

    count = $sscanf(next_line, "SLOT %d %d", number, value);
    if (count != 2 || number != slot_count)
      event_error($sformatf("expected 'SLOT %0d x'", slot_count));
    slot_crossing = value;
    for (int index = 0; index < BEATS; index++) begin
      slot_mark[index] = 0;
      slot_reset[index] = 0;
      slot_apb[index] = 0;
      slot_preset_given[index] = '0;
    end
    slot_swen_given = 0;
    for (int index = 0; index < LANES; index++) begin
      lane_skew[index] = 0;
      lane_crossing[index] = slot_crossing;
      lane_header_marker[index] = 8'hA5;
      lane_trailer_marker[index] = 8'h5A;
      lane_crc_bad[index] = 0;
      lane_off[index] = 0;
      for (int row = 0; row < ROWS; row++)
        lane_towers[index][row] = '0;
    end

    read_record();
    while (next_keyword != "SLOT" && next_keyword != "END" && next_keyword != "EOF") begin
      keyword = next_keyword;
      if (keyword == "MARK") begin
        count = $sscanf(next_line, "MARK %d", phase);
        if (count != 1 || phase >= BEATS)
          event_error("unparsed MARK record");
        else
          slot_mark[phase] = 1;
      end else if (keyword == "SWEN") begin
        count = $sscanf(next_line, "SWEN %d", value);
        if (count != 1 || value > 1)
          event_error("unparsed SWEN record");
        slot_swen_given = 1;
        slot_swen = value[0];
      end else if (keyword == "RST") begin
        count = $sscanf(next_line, "RST %d %d", phase, value);
        if (count != 2 || phase >= BEATS || value == 0)
          event_error("unparsed RST record");
        else
          slot_reset[phase] = value;
      end else if (keyword == "APB") begin
        // Parse the fields of a read alone, since a scan past the end of a line can return -1
        count = $sscanf(next_line, "APB %d %s %h", phase, field, address);
        if (count == 3 && field == "W")
          count = $sscanf(next_line, "APB %d W %h %h %h", phase, address, data, strobe) + 1;
        if (phase >= BEATS || !((field == "W" && count == 5) || (field == "R" && count == 3))) begin
          event_error("unparsed APB record");
        end else begin
          if (slot_apb[phase])
            event_error("two APB records in one clock");
          slot_apb[phase] = 1;
          slot_apb_write[phase] = field == "W";
          slot_apb_addr[phase] = address[15:0];
          slot_apb_data[phase] = field == "W" ? data : 0;
          slot_apb_strobe[phase] = field == "W" ? strobe[3:0] : 0;
        end
      end else if (keyword == "PRESET") begin
        count = $sscanf(next_line, "PRESET %d %s %d %d", phase, field, lane, value);
        number = field == "miss" ? 0 : field == "mism" ? 1 : field == "crc" ? 2 : COUNTER_KINDS;
        if (count != 4 || phase >= BEATS || number >= COUNTER_KINDS || lane >= LANES || value > 16'hFFFF) begin
          event_error("unparsed PRESET record");
        end else begin
          slot_preset_given[phase][LANES*number+lane] = 1;
          slot_preset_value[phase][COUNT_W*(LANES*number+lane)+:COUNT_W] = value[COUNT_W-1:0];
        end
      end else if (keyword == "LANE") begin
        count = $sscanf(next_line, "LANE %d %s", lane, field);
        if (count != 2 || lane >= LANES) begin
          event_error("unparsed LANE record");
        end else if (field == "skew") begin
          count = $sscanf(next_line, "LANE %d skew %d", lane, value);
          if (count != 2 || value > 6)
            event_error("unparsed LANE skew record");
          else
            lane_skew[lane] = value;
        end else if (field == "hdrx") begin
          count = $sscanf(next_line, "LANE %d hdrx %d", lane, value);
          if (count != 2 || value > 4095)
            event_error("unparsed LANE hdrx record");
          else
            lane_crossing[lane] = value;
        end else if (field == "hdrm") begin
          count = $sscanf(next_line, "LANE %d hdrm %h", lane, value);
          if (count != 2 || value > 255)
            event_error("unparsed LANE hdrm record");
          else
            lane_header_marker[lane] = value[7:0];
        end else if (field == "trlm") begin
          count = $sscanf(next_line, "LANE %d trlm %h", lane, value);
          if (count != 2 || value > 255)
            event_error("unparsed LANE trlm record");
          else
            lane_trailer_marker[lane] = value[7:0];
        end else if (field == "crcbad") begin
          lane_crc_bad[lane] = 1;
        end else if (field == "off") begin
          lane_off[lane] = 1;
        end else begin
          event_error($sformatf("unknown LANE field '%s'", field));
        end
      end else if (keyword == "TOW") begin
        count = $sscanf(next_line,
                        "TOW %d %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
                        lane, towers[0], towers[1], towers[2], towers[3], towers[4], towers[5],
                        towers[6], towers[7], towers[8], towers[9], towers[10], towers[11],
                        towers[12], towers[13], towers[14], towers[15], towers[16], towers[17],
                        towers[18], towers[19], towers[20], towers[21], towers[22], towers[23],
                        towers[24], towers[25], towers[26], towers[27], towers[28], towers[29],
                        towers[30], towers[31], towers[32], towers[33], towers[34], towers[35],
                        towers[36], towers[37], towers[38], towers[39]);
        if (count != 41 || lane >= LANES)
          event_error("unparsed TOW record");
        else
          lane_towers[lane] = towers;
      end else begin
        event_error($sformatf("unknown record '%s'", keyword));
      end
      read_record();
    end

    // Count the stimulus
    for (int column = 0; column < COLUMNS; column++)
      if (lane_fault(column) != lane_fault(HAD_LANE0 + column))
        cover_one_layer++;
    for (int index = 0; index < LANES; index++) begin
      if (lane_off[index]) begin
        cover_lane_off++;
        continue;
      end
      cover_skew[lane_skew[index]]++;
      if (slot_count != 0 && lane_skew[index] < previous_skew[index])
        cover_skew_drop++;
      previous_skew[index] = lane_skew[index];
      if (lane_crossing[index] != slot_crossing)
        cover_slip++;
      if (lane_header_marker[index] != 8'hA5)
        cover_header_marker++;
      if (lane_crc_bad[index])
        cover_crc_bad++;
      if (lane_trailer_marker[index] != 8'h5A)
        cover_trailer_marker++;
    end
    for (int phase_index = 0; phase_index < BEATS; phase_index++) begin
      if (slot_mark[phase_index])
        cover_mark_phase[phase_index]++;
      if (slot_reset[phase_index] != 0)
        cover_reset_mid++;
      if (slot_apb[phase_index] && !slot_apb_write[phase_index])
        cover_apb_read++;
      if (slot_apb[phase_index] && slot_apb_write[phase_index]) begin
        cover_apb_write++;
        if (slot_apb_addr[phase_index][15:2] == ADDR_CTRL[15:2] && slot_apb_strobe[phase_index][0]) begin
          if (slot_apb_data[phase_index][CTRL_RESYNC])
            cover_resync_write++;
          if (slot_apb_data[phase_index][0])
            cover_swap_request++;
        end
      end
    end
    if (slot_swen_given && slot_swen != swap_level)
      cover_swap_enable_change++;

    // Schedule every lane's frame of this slot
    for (int index = 0; index < LANES; index++) begin
      if (lane_off[index])
        continue;
      towers = lane_towers[index];
      u_lanes.put_frame(index, base + BEATS * slot_count + lane_skew[index],
                        lane_header_marker[index], lane_crossing[index][11:0],
                        lane_crc_bad[index], lane_trailer_marker[index], towers);
    end
    slot_count++;
    check_end();
  endtask

  // Any fault of a lane's frame in the current slot
  function automatic bit lane_fault(input int lane);
    return lane_off[lane] || lane_crossing[lane] != slot_crossing || lane_header_marker[lane] != 8'hA5
           || lane_crc_bad[lane] || lane_trailer_marker[lane] != 8'h5A;
  endfunction

  // Set every driven pin for the given clock
  task automatic prepare_clock(input int unsigned clock);
    int unsigned phase;
    bit marker;
    bit in_slot;

    if (!events_ended && clock == base + BEATS * slot_count)
      read_slot();
    preset_due = 0;

    in_slot = clock >= base && clock < base + BEATS * slot_count;
    phase = (clock - base) % BEATS;
    marker = 0;
    if (in_slot && clock >= base + BEATS * (slot_count - 1)) begin
      if (phase == 0 && slot_swen_given)
        swap_level = slot_swen;
      marker = slot_mark[phase];
      if (slot_reset[phase] != 0) begin
        if (clock + slot_reset[phase] > reset_until)
          reset_until = clock + slot_reset[phase];
        reset_count++;
      end
      if (slot_preset_given[phase] != '0) begin
        preset_due = 1;
        preset_clock = clock;
        preset_given = slot_preset_given[phase];
        preset_value = slot_preset_value[phase];
        preset_asked += $countones(preset_given);
      end
      if (slot_apb[phase]) begin
        u_apb.start(clock, slot_apb_write[phase], slot_apb_addr[phase], slot_apb_data[phase],
                    slot_apb_strobe[phase]);
        apb_count++;
      end
    end
    if (marker)
      mark_count++;

    rst_n <= clock >= reset_until;
    u_ttc.drive(marker, swap_level);
    u_lanes.drive(clock);
  endtask

  int unsigned total_errors;
  int unsigned failures;

  initial begin
    int unsigned clock;

    if (!$value$plusargs("test_name=%s", test_name))
      test_name = "unnamed";
    if (!$value$plusargs("test_dir=%s", test_dir))
      test_dir = ".";
    if (!$value$plusargs("events=%s", events_path))
      events_path = {test_dir, "/events.txt"};
    if (!$value$plusargs("expect=%s", expect_path))
      expect_path = {test_dir, "/expected.txt"};
    if (!$value$plusargs("received=%s", received_path))
      received_path = {test_dir, "/received.txt"};
    if (!$value$plusargs("make_target=%s", make_target))
      make_target = "test";
    if (!$value$plusargs("seed=%d", seed))
      seed = 0;
    if (!$value$plusargs("max_errors=%d", max_errors))
      max_errors = 100;
    $display("tb: test %s, seed %0d", test_name, seed);
    if ($value$plusargs("lane_dump=%s", lane_dump_path))
      u_lanes.dump_file = $fopen(lane_dump_path, "w");

    errors = 0;
    events_ended = 0;
    swap_level = 0;
    apb_count = 0;
    mark_count = 0;
    reset_count = 0;
    preset_due = 0;
    preset_asked = 0;
    rst_n = 1'b0;
    u_monitor.load_expected(expect_path);
    u_monitor.open_received(received_path);
    open_events();

    // Clock 0 is inside the initial reset and carries idle pins
    clock = 0;
    forever begin
      @(posedge clk);
      u_apb.tick(clock);
      if (clock == last_clock && events_ended)
        break;
      prepare_clock(clock + 1);
      if ((clock - base) % (BEATS * PROGRESS_SLOTS) == 0 && clock > base)
        $display("tb: clock %0d, slot %0d: %0d frames, %0d cluster frames and %0d responses matched, %0d errors, %0d assertion failures",
                 clock, (clock - base) / BEATS, u_monitor.frames_matched,
                 u_monitor.cluster_frames_matched, u_monitor.responses_matched,
                 u_monitor.errors + errors, sfj_chk_pkg::failures);
      if (u_watchdog.fired || u_apb.stuck ||
          u_monitor.errors + errors + u_apb.errors + sfj_chk_pkg::failures >= max_errors) begin
        $display("ERROR: tb: clock %0d: run stopped early", clock);
        errors++;
        break;
      end
      clock++;
    end

    // Close after the monitor has sampled the last clock
    @(negedge clk);
    if (u_watchdog.fired)
      errors++;
    u_monitor.finish();
    total_errors = errors + u_apb.errors + u_monitor.errors + preset_errors;
    if (preset_written != preset_asked) begin
      $display("ERROR: tb: %0d lane counter presets in the event file, %0d written (tb_counter_preset is bound in RTL builds only)",
               preset_asked, preset_written);
      total_errors++;
    end else if (preset_asked != 0) begin
      $display("tb: %0d lane counter presets written", preset_written);
    end

    $display("tb: %0d slots, %0d lane frames, %0d register transfers, %0d orbit markers, %0d resets",
             slot_count, u_lanes.frames_built, u_apb.transfers, mark_count, reset_count);
    $display("tb: %0d frames matched (%0d of them cut by reset), %0d cut by reset or the end, %0d responses matched",
             u_monitor.frames_matched, u_monitor.frames_cut_listed[JET_FRAME],
             u_monitor.frames_cut[JET_FRAME], u_monitor.responses_matched);
    $display("tb: %0d cluster frames matched (%0d of them cut by reset), %0d cut by reset or the end",
             u_monitor.cluster_frames_matched, u_monitor.frames_cut_listed[CLUSTER_FRAME],
             u_monitor.frames_cut[CLUSTER_FRAME]);
    if (u_monitor.frames_cut[JET_FRAME] != 0)
      $display("tb: frames cut by reset after beat 0-10: %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
               u_monitor.cover_cut_beat[0], u_monitor.cover_cut_beat[1], u_monitor.cover_cut_beat[2],
               u_monitor.cover_cut_beat[3], u_monitor.cover_cut_beat[4], u_monitor.cover_cut_beat[5],
               u_monitor.cover_cut_beat[6], u_monitor.cover_cut_beat[7], u_monitor.cover_cut_beat[8],
               u_monitor.cover_cut_beat[9], u_monitor.cover_cut_beat[10]);
    if (u_monitor.latency_count != 0)
      $display("tb: latency %0d to %0d clocks from nominal trailer to beat 0 over %0d frames (specification %0d, target at most 40), measured by make %s",
               u_monitor.latency_min, u_monitor.latency_max, u_monitor.latency_count, LATENCY,
               make_target);
    $display("tb: cover skew 0-6: %0d %0d %0d %0d %0d %0d %0d, skew drops %0d", cover_skew[0],
             cover_skew[1], cover_skew[2], cover_skew[3], cover_skew[4], cover_skew[5],
             cover_skew[6], cover_skew_drop);
    $display("tb: cover lane errors: slips %0d, header markers %0d, bad CRCs %0d, trailer markers %0d, lanes off %0d, columns with a fault in one layer only %0d",
             cover_slip, cover_header_marker, cover_crc_bad, cover_trailer_marker, cover_lane_off,
             cover_one_layer);
    $display("tb: cover markers in phase 0-11: %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
             cover_mark_phase[0], cover_mark_phase[1], cover_mark_phase[2], cover_mark_phase[3],
             cover_mark_phase[4], cover_mark_phase[5], cover_mark_phase[6], cover_mark_phase[7],
             cover_mark_phase[8], cover_mark_phase[9], cover_mark_phase[10], cover_mark_phase[11]);
    $display("tb: cover resets in traffic %0d, APB reads %0d, writes %0d, resync writes %0d, swap requests %0d, swap_enable changes %0d",
             cover_reset_mid, cover_apb_read, cover_apb_write, cover_resync_write,
             cover_swap_request, cover_swap_enable_change);
    $display("tb: cover frames back to back %0d, orbit wraps %0d, relocks %0d, PSLVERR %0d, transfers with wait states %0d, first-clock accesses after reset %0d, frames cut by reset %0d",
             u_monitor.cover_back_to_back, u_monitor.cover_wrap, u_monitor.cover_relock,
             u_monitor.cover_slave_error, u_monitor.cover_wait_states,
             u_monitor.cover_first_clock_access, u_monitor.frames_cut_listed[JET_FRAME]);
    $display("tb: cover register accesses with one wait state %0d, spy memory accesses with three %0d, transfers held through reset %0d",
             u_monitor.cover_register_waits, u_monitor.cover_spy_memory_waits, u_monitor.cover_held);
    if (u_monitor.records_consumed != u_monitor.records_total) begin
      $display("ERROR: tb: %0d of %0d expected records consumed", u_monitor.records_consumed,
               u_monitor.records_total);
      total_errors++;
    end
    $display("tb: cover cluster frames with e/gamma %0d, isolated e/gamma %0d, tau %0d, isolated tau %0d, more than 12 e/gamma %0d, more than 12 tau %0d",
             u_monitor.cover_cluster_counts[0], u_monitor.cover_cluster_counts[1],
             u_monitor.cover_cluster_counts[2], u_monitor.cover_cluster_counts[3],
             u_monitor.cover_cluster_full_list[0], u_monitor.cover_cluster_full_list[1]);
    $display("tb: cover listed clusters saturated %0d, suspect %0d, isolated %0d",
             u_monitor.cover_cluster_flags[0], u_monitor.cover_cluster_flags[1],
             u_monitor.cover_cluster_flags[2]);
    if (u_monitor.frames_matched != 0 && u_monitor.cluster_frames_matched == 0) begin
      $display("ERROR: tb: jet frames were matched but no cluster frame was");
      total_errors++;
    end
    if (u_monitor.frames_matched + u_monitor.responses_matched == 0) begin
      $display("ERROR: tb: no expected record was matched, so the run checked nothing");
      total_errors++;
    end

    // Take the failed assertions of the bound checkers
    failures = sfj_chk_pkg::failures;

    if (total_errors == 0 && failures == 0)
      $display("TEST PASSED %s", test_name);
    else
      $error("TEST FAILED %s: %0d errors, %0d assertion failures", test_name, total_errors,
             failures);
    $finish;
  end

endmodule
