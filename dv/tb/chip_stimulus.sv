// Event file stimulus of one instance
`timescale 1ns / 1ps
module chip_stimulus
  import tb_pkg::*;
(
    input  logic                    rst_n,
    output logic [LANES*LANE_W-1:0] lane_data,
    output logic                    psel,
    output logic                    penable,
    output logic                    pwrite,
    output logic [15:0]             paddr,
    output logic [31:0]             pwdata,
    output logic [3:0]              pstrb,
    output logic [2:0]              pprot,
    input  logic                    pready
);

  tb_lane_bfm u_lanes (.lane_data(lane_data));

  tb_apb_bfm u_apb (
      .rst_n  (rst_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .pready (pready)
  );

  // Event file state
  string label;
  string events_path;
  int events_file;
  int line_number;
  string next_line;
  string next_keyword;
  int unsigned errors = 0;
  int unsigned reset_clocks;
  int unsigned base;
  int unsigned slot_count;
  int unsigned last_clock;
  bit events_ended = 0;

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
  int lane_skew[LANES];
  int lane_crossing[LANES];
  bit [7:0] lane_header_marker[LANES];
  bit [7:0] lane_trailer_marker[LANES];
  bit lane_crc_bad[LANES];
  bit lane_off[LANES];
  bit [11:0] lane_towers[LANES][ROWS];

  // Pin state for the next clock
  bit swap_level = 0;
  bit marker_next = 0;
  int unsigned reset_until;

  // Cover points
  int unsigned cover_slip = 0;
  int unsigned cover_header_marker = 0;
  int unsigned cover_crc_bad = 0;
  int unsigned cover_trailer_marker = 0;
  int unsigned cover_lane_off = 0;
  int unsigned cover_apb_write = 0;
  int unsigned cover_apb_read = 0;
  int unsigned cover_swap_request = 0;
  int unsigned cover_skew[7] = '{default: 0};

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

  task automatic open_events(input string name, input string path);
    string line;
    int count;
    int unsigned value;
    int unsigned idle_clocks;

    label = name;
    events_path = path;
    events_file = $fopen(events_path, "r");
    if (events_file == 0) begin
      $display("ERROR: tb: instance %s: cannot open event file %s", label, events_path);
      errors++;
      events_ended = 1;
      last_clock = 0;
      reset_until = 1;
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
    $display("tb: instance %s: events %s: reset for %0d clocks, slot 0 starts in clock %0d", label,
             events_path, reset_clocks, base);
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
    $display("tb: instance %s: %0d slots, the run ends with clock %0d", label, slot_count,
             last_clock);
  endtask

  task automatic parse_lane(input int unsigned lane, input string field);
    int count;
    int unsigned value;
    if (field == "skew") begin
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
        // Scan a read on its own, because a scan past the end of a line can return -1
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
      end else if (keyword == "LANE") begin
        count = $sscanf(next_line, "LANE %d %s", lane, field);
        if (count != 2 || lane >= LANES)
          event_error("unparsed LANE record");
        else
          parse_lane(lane, field);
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
    for (int index = 0; index < LANES; index++) begin
      if (lane_off[index]) begin
        cover_lane_off++;
        continue;
      end
      cover_skew[lane_skew[index]]++;
      if (lane_crossing[index] != slot_crossing)
        cover_slip++;
      if (lane_header_marker[index] != 8'hA5)
        cover_header_marker++;
      if (lane_crc_bad[index])
        cover_crc_bad++;
      if (lane_trailer_marker[index] != 8'h5A)
        cover_trailer_marker++;
    end
    for (int index = 0; index < BEATS; index++) begin
      if (!slot_apb[index])
        continue;
      if (!slot_apb_write[index])
        cover_apb_read++;
      else begin
        cover_apb_write++;
        if (slot_apb_addr[index][15:2] == ADDR_CTRL[15:2] && slot_apb_strobe[index][0]
            && slot_apb_data[index][0])
          cover_swap_request++;
      end
    end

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

  // Work out the pins of the given clock and drive the lanes and APB
  task automatic prepare_clock(input int unsigned clock);
    int unsigned phase;
    bit in_slot;

    if (!events_ended && clock == base + BEATS * slot_count)
      read_slot();

    in_slot = clock >= base && clock < base + BEATS * slot_count;
    phase = (clock - base) % BEATS;
    marker_next = 0;
    if (in_slot && clock >= base + BEATS * (slot_count - 1)) begin
      if (phase == 0 && slot_swen_given)
        swap_level = slot_swen;
      marker_next = slot_mark[phase];
      if (slot_reset[phase] != 0 && clock + slot_reset[phase] > reset_until)
        reset_until = clock + slot_reset[phase];
      if (slot_apb[phase])
        u_apb.start(clock, slot_apb_write[phase], slot_apb_addr[phase], slot_apb_data[phase],
                    slot_apb_strobe[phase]);
    end
    u_lanes.drive(clock);
  endtask

  function automatic bit reset_low(input int unsigned clock);
    return clock < reset_until;
  endfunction

endmodule
