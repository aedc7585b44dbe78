// Lane receiver unit testbench
`include "sfj_defs.vh"

module tb_rx;

  localparam int LANES = `SFJ_LANES;
  localparam int LANE_W = `SFJ_LANE_W;
  localparam int BEAT_W = `SFJ_BEAT_W;
  localparam int TOK_W = `SFJ_TOK_W;
  localparam int MAX_CROSSINGS = 600;
  localparam int MAX_CLOCKS = 12 * MAX_CROSSINGS + 2000;
  localparam int MIN_CROSSINGS = 300;
  localparam int MIN_CHECKS = 200000;
  localparam int MIN_ONE_LAYER = 100;
  localparam int MAX_REPORTS = 10;
  localparam int TTC_LAG = 1;
  // The drain after a resync runs up to this many clocks after the last
  // issued slot began (P+LATENCY+22, the last beat of its output frame)
  localparam int DRAIN_END = `SFJ_LATENCY + 22;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;

  logic [BEAT_W-1:0] s_lane_data;
  logic [`SFJ_PHASE_W-1:0] s_phase;
  logic [`SFJ_XNUM_W-1:0] s_xnum;
  logic s_search;
  logic s_flush;
  logic s_drain_end;
  logic [TOK_W-1:0] s_tok;
  logic [BEAT_W-1:0] s_play_data;
  logic s_play_valid;
  wire [TOK_W-1:0] m_tok;
  wire [BEAT_W-1:0] m_data;
  wire m_flags_valid;
  wire [`SFJ_XNUM_W-1:0] m_flags_xnum;
  wire [LANES-1:0] m_flags_miss;
  wire [LANES-1:0] m_flags_mism;
  wire [LANES-1:0] m_flags_crc;
  wire [BEAT_W-1:0] m_spy_data;
  wire m_spy_valid;
  wire [3:0] m_spy_beat;

  sfj_rx dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_lane_data  (s_lane_data),
      .s_phase      (s_phase),
      .s_xnum       (s_xnum),
      .s_search     (s_search),
      .s_flush      (s_flush),
      .s_drain_end  (s_drain_end),
      .s_tok        (s_tok),
      .s_play_data  (s_play_data),
      .s_play_valid (s_play_valid),
      .m_tok        (m_tok),
      .m_data       (m_data),
      .m_flags_valid(m_flags_valid),
      .m_flags_xnum (m_flags_xnum),
      .m_flags_miss (m_flags_miss),
      .m_flags_mism (m_flags_mism),
      .m_flags_crc  (m_flags_crc),
      .m_spy_data   (m_spy_data),
      .m_spy_valid  (m_spy_valid),
      .m_spy_beat   (m_spy_beat)
  );

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Random numbers
  // A bench-local generator gives the same stimulus in every simulator.
  logic [63:0] rng_state;

  function automatic int unsigned rnd32();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state[47:16];
  endfunction

  function automatic int unsigned rnd(input int unsigned range);
    return rnd32() % range;
  endfunction

  function automatic logic [LANE_W-1:0] rnd_word();
    return {rnd32(), rnd32()};
  endfunction

  // Bit-serial CRC-32 of words 0 to 10, least significant byte first
  function automatic logic [31:0] frame_crc(input logic [LANE_W-1:0] words[12]);
    logic [31:0] crc = 32'hFFFF_FFFF;
    for (int w = 0; w <= 10; w++)
    for (int b = 0; b < LANE_W / 8; b++) begin
      crc = crc ^ {24'd0, words[w][8*b+:8]};
      for (int i = 0; i < 8; i++) crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
    end
    return ~crc;
  endfunction

  // Pin-level schedule
  // Everything below is numbered by the clock in which a word or marker
  // would be at the block's pins.
  logic [LANE_W-1:0] pin_word[MAX_CLOCKS][LANES];
  logic issued[MAX_CLOCKS];
  logic [3:0] pin_phase[MAX_CLOCKS];
  logic [11:0] pin_xnum[MAX_CLOCKS];
  logic pin_lock[MAX_CLOCKS];
  logic pin_drain_end[MAX_CLOCKS];
  int pin_crossing[MAX_CLOCKS];
  int run_clocks;

  int crossing_count;
  int crossing_start[MAX_CROSSINGS];
  logic [11:0] crossing_xnum[MAX_CROSSINGS];
  logic [3:0] crossing_extra[MAX_CROSSINGS];

  // Reference receiver results per crossing and lane
  logic entered[MAX_CROSSINGS][LANES];
  int entry_clock[MAX_CROSSINGS][LANES];
  logic saw_marker[MAX_CROSSINGS][LANES];
  logic flag_miss[MAX_CROSSINGS][LANES];
  logic flag_mism[MAX_CROSSINGS][LANES];
  logic flag_crc[MAX_CROSSINGS][LANES];

  // Stimulus statistics
  int unsigned stat_skew[7];
  int unsigned stat_kind[10];
  int unsigned stat_drops = 0;
  int unsigned stat_resyncs = 0;
  int unsigned stat_wraps = 0;
  int unsigned stat_flags[3];
  int unsigned stat_entered = 0;
  int unsigned stat_one_zeroed = 0;
  int unsigned stat_one_crc = 0;

  // Errors by check, a few printed of each
  localparam int CHECK_KINDS = 5;
  int unsigned kind_errors[CHECK_KINDS];
  string kind_name[CHECK_KINDS] = '{"token", "data", "flags", "spy", "idle"};
  int unsigned checks = 0;
  int unsigned errors = 0;
  int unsigned failures;
  string test_name;

  task automatic fail(input int kind, input string text);
    errors++;
    kind_errors[kind]++;
    if (kind_errors[kind] <= MAX_REPORTS) $display("ERROR: tb_rx: clock %0d: %s", cycle, text);
  endtask

  // Build the timing frame
  // A lock at clock base, crossings back to back with a short orbit so
  // that the crossing number wraps, and a few resyncs whose relock comes
  // DRAIN_END + 1 or more clocks after the last issued slot began: every
  // other one in the first clock after the drain, the rest up to 29 clocks
  // later.
  task automatic build_schedule(input int crossings, input int base);
    int t;
    int orbit_len;
    int xnum;
    int last_start;
    for (int i = 0; i < MAX_CLOCKS; i++) begin
      issued[i] = 1'b0;
      pin_phase[i] = 4'd0;
      pin_xnum[i] = 12'd0;
      pin_lock[i] = 1'b0;
      pin_drain_end[i] = 1'b0;
      pin_crossing[i] = -1;
    end
    orbit_len = 40 + rnd(60);
    t = base;
    xnum = 0;
    pin_lock[t] = 1'b1;
    crossing_count = 0;
    for (int n = 0; n < crossings; n++) begin
      if (n > 0 && rnd(90) == 0) begin
        t = t - 12 + DRAIN_END + 1 + ((stat_resyncs % 2 == 0) ? 0 : rnd(30));
        pin_lock[t] = 1'b1;
        xnum = 0;
        stat_resyncs++;
      end
      crossing_start[n] = t;
      crossing_xnum[n] = 12'(xnum);
      crossing_extra[n] = 4'(rnd(16));
      for (int p = 0; p < 12; p++) begin
        issued[t+p] = 1'b1;
        pin_phase[t+p] = 4'(p);
        pin_xnum[t+p] = 12'(xnum);
        pin_crossing[t+p] = n;
      end
      t = t + 12;
      xnum = xnum + 1;
      if (xnum == orbit_len) begin
        xnum = 0;
        stat_wraps++;
      end
      crossing_count++;
    end
    run_clocks = t + 40;

    // Keep the phase and crossing number running through the drain, up to
    // DRAIN_END clocks after the last issued slot began, flag its last
    // clock, then rest them at zero until the next lock, as the timing
    // control does
    last_start = base;
    for (int i = base + 1; i < run_clocks; i++)
      if (issued[i]) begin
        if (pin_phase[i] == 4'd0) last_start = i;
      end else if (i > last_start + DRAIN_END) begin
        pin_phase[i] = 4'd0;
        pin_xnum[i] = 12'd0;
      end else begin
        pin_phase[i] = (pin_phase[i-1] == 4'd11) ? 4'd0 : pin_phase[i-1] + 4'd1;
        pin_xnum[i] = (pin_phase[i] == 4'd0) ? pin_xnum[i-1] + 12'd1 : pin_xnum[i-1];
        pin_drain_end[i] = i == last_start + DRAIN_END;
      end
  endtask

  // Build every lane's stream
  // Frame kinds: 0 good, 1 lane off, 2 wrong crossing number, 3 wrong
  // header marker, 4 bad CRC, 5 wrong trailer marker, 6 data word reading
  // 8'hA5 inside the frame, 7 stuck 8'hA5 words ahead of the real header,
  // 8 lane off with a stuck 8'hA5 word, 9 frame later than phase 6.
  task automatic build_lanes();
    int skew[LANES];
    int written_to[LANES];
    logic junk[LANES];
    for (int lane = 0; lane < LANES; lane++) begin
      skew[lane] = rnd(7);
      written_to[lane] = -1;
      junk[lane] = rnd(6) == 0;
    end

    // Idle words, zero or random, and frames sent while unlocked
    for (int t = 0; t < MAX_CLOCKS; t++)
    for (int lane = 0; lane < LANES; lane++)
      pin_word[t][lane] = junk[lane] ? rnd_word() : '0;
    for (int t = 6; t < crossing_start[0] - 12; t += 12)
    for (int lane = 0; lane < LANES; lane++) begin
      pin_word[t+lane%7][lane] = {8'hA5, 28'd0, 12'(rnd(2))};
    end

    for (int n = 0; n < crossing_count; n++) begin
      int start = crossing_start[n];
      logic [11:0] xnum = crossing_xnum[n];
      int mode = rnd(10);
      for (int lane = 0; lane < LANES; lane++) begin
        logic [LANE_W-1:0] words[12];
        int kind;
        int first;
        int old_skew = skew[lane];

        // Skew, often held, sometimes changed
        if (mode < 3 || rnd(4) == 0) skew[lane] = rnd(7);
        if (skew[lane] < old_skew) stat_drops++;
        stat_skew[skew[lane]]++;

        // Kind of this frame
        if (mode == 9) kind = 0;
        else if (rnd(3) != 0) kind = 0;
        else kind = rnd(10);
        stat_kind[kind]++;

        // Words of the frame
        words[0] = {8'hA5, 28'd0, xnum};
        if (rnd(4) == 0) words[0][39:12] = 28'(rnd32());
        for (int w = 1; w <= 10; w++) words[w] = rnd_word();
        case (kind)
          2: words[0][11:0] = (rnd(2) == 0) ? xnum + 12'd1 : xnum - 12'd1;
          3: words[0][47:40] = (rnd(2) == 0) ? 8'hA4 : 8'(8'h5A + rnd(3));
          6: begin
            int w = 1 + rnd(10);
            words[w][47:40] = 8'hA5;
            if (rnd(2) == 0) words[w][11:0] = xnum;
          end
          default: ;
        endcase
        words[11] = {8'h5A, 8'(rnd(256)), 32'd0};
        words[11][31:0] = frame_crc(words);
        if (kind == 4) words[11][31:0] = words[11][31:0] ^ (32'd1 << rnd(32));
        if (kind == 5) words[11][47:40] = 8'hA5;

        // Place it on the pins; a frame overwrites older words from its
        // header clock on
        first = start + skew[lane];
        if (kind == 9) first = start + 7 + rnd(3);
        if (kind == 7) begin
          for (int t = start; t < first; t++)
            if (t > written_to[lane]) pin_word[t][lane] = {8'hA5, 28'd0, xnum + 12'd2};
          if (first == start) first = start + 1;
        end
        if (kind == 1 || kind == 8) begin
          if (kind == 8)
            for (int t = start; t < start + 12; t++)
              if (t > written_to[lane]) pin_word[t][lane] = {8'hA5, 28'h0F0_F0F0, xnum ^ 12'h800};
        end else begin
          for (int w = 0; w < 12; w++) pin_word[first+w][lane] = words[w];
          written_to[lane] = first + 11;
        end
      end
    end
  endtask

  // Reference receivers
  // Each lane is a receiver that is searching or inside a frame, run over
  // the pin words clock by clock as the specification states it.
  task automatic run_reference();
    for (int n = 0; n < crossing_count; n++)
    for (int lane = 0; lane < LANES; lane++) begin
      entered[n][lane] = 1'b0;
      entry_clock[n][lane] = -1;
      saw_marker[n][lane] = 1'b0;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      logic in_frame = 1'b0;
      int position = 0;
      for (int t = 0; t < run_clocks; t++) begin
        logic [LANE_W-1:0] word = pin_word[t][lane];
        if (pin_lock[t]) in_frame = 1'b0;

        // Note any header marker in phases 0 to 6, even inside an earlier frame
        if (issued[t] && pin_phase[t] <= 6 && word[47:40] == 8'hA5)
          saw_marker[pin_crossing[t]][lane] = 1'b1;

        if (in_frame) begin
          position++;
          if (position == 11) in_frame = 1'b0;
        end else if (issued[t] && pin_phase[t] <= 6) begin
          int n = pin_crossing[t];
          if (word[47:40] == 8'hA5 && word[11:0] == pin_xnum[t]) begin
            in_frame = 1'b1;
            position = 0;
            entered[n][lane] = 1'b1;
            entry_clock[n][lane] = t;
          end
        end
      end
    end

    // Flags of every crossing
    for (int n = 0; n < crossing_count; n++)
    for (int lane = 0; lane < LANES; lane++) begin
      flag_miss[n][lane] = !entered[n][lane] && !saw_marker[n][lane];
      flag_mism[n][lane] = !entered[n][lane] && saw_marker[n][lane];
      flag_crc[n][lane] = 1'b0;
      if (entered[n][lane]) begin
        logic [LANE_W-1:0] words[12];
        for (int w = 0; w < 12; w++) words[w] = pin_word[entry_clock[n][lane]+w][lane];
        flag_crc[n][lane] = words[11][47:40] != 8'h5A || words[11][31:0] != frame_crc(words);
        stat_entered++;
      end
      if (flag_miss[n][lane]) stat_flags[0]++;
      if (flag_mism[n][lane]) stat_flags[1]++;
      if (flag_crc[n][lane]) stat_flags[2]++;
    end

    // Count columns that lose or fail one layer and keep the other
    for (int n = 0; n < crossing_count; n++)
    for (int col = 0; col < `SFJ_LAYER_LANES; col++) begin
      int had = `SFJ_HAD_LANE0 + col;
      if (entered[n][col] != entered[n][had]) stat_one_zeroed++;
      if (entered[n][col] && entered[n][had] && flag_crc[n][col] != flag_crc[n][had])
        stat_one_crc++;
    end
  endtask

  // Token of a crossing's slot
  function automatic logic [TOK_W-1:0] token(input int n, input int slot);
    logic [TOK_W-1:0] tok = '0;
    tok[`SFJ_TOK_VALID] = 1'b1;
    tok[`SFJ_TOK_FIRST] = slot == 0;
    tok[`SFJ_TOK_SWAP] = crossing_extra[n][0];
    tok[`SFJ_TOK_GVALID] = slot <= 9;
    tok[`SFJ_TOK_SLOT] = 4'(slot);
    tok[`SFJ_TOK_GROUP] = slot <= 9 ? 4'(slot) : 4'd0;
    tok[`SFJ_TOK_XNUM] = crossing_xnum[n];
    tok[`SFJ_TOK_SPY_REC] = crossing_extra[n][1];
    tok[`SFJ_TOK_SPY_SLOT] = crossing_extra[n][3:1];
    return tok;
  endfunction

  // Drive the inputs of one clock
  // Lane words go in as they are at the pins. The ttc side describes the
  // word of the clock before, because the ttc sees the orbit marker only
  // through its entry register. s_search is high through every issued
  // slot, the phase keeps counting between issued slots after the first
  // lock, and s_flush marks each locking marker. The token of slot s is
  // given in clock P+9+s.
  task automatic drive(input int t);
    logic [BEAT_W-1:0] lanes;
    logic [TOK_W-1:0] tok;
    int ttc = t - TTC_LAG;
    for (int lane = 0; lane < LANES; lane++) lanes[lane*LANE_W+:LANE_W] = pin_word[t][lane];
    s_lane_data <= lanes;
    if (ttc >= 0) begin
      s_phase <= pin_phase[ttc];
      s_xnum <= pin_xnum[ttc];
      s_search <= issued[ttc];
      s_flush <= pin_lock[ttc];
      s_drain_end <= pin_drain_end[ttc];
    end else begin
      s_phase <= 4'd0;
      s_xnum <= 12'd0;
      s_search <= 1'b0;
      s_flush <= 1'b0;
      s_drain_end <= 1'b0;
    end
    tok = '0;
    if (t >= 9 && issued[t-9]) tok = token(pin_crossing[t-9], pin_phase[t-9]);
    s_tok <= tok;
    s_play_data <= '0;
    s_play_valid <= 1'b0;
  endtask

  // Compare the outputs of one clock
  task automatic check(input int t);
    int data_clock = t - 10;
    int spy_clock = t - 9;
    int flag_crossing = -1;
    logic data_due;
    logic spy_due;
    data_due = data_clock >= 0 && issued[data_clock];
    spy_due = spy_clock >= 0 && issued[spy_clock];
    if (t >= 21 && issued[t-21] && pin_phase[t-21] == 0) flag_crossing = pin_crossing[t-21];

    // Token and aligned data
    checks++;
    if (data_due) begin
      int n = pin_crossing[data_clock];
      int slot = pin_phase[data_clock];
      logic [TOK_W-1:0] tok = token(n, slot);
      if (m_tok !== tok)
        fail(0, $sformatf("crossing %0d slot %0d token %h, expected %h", crossing_xnum[n], slot,
                          m_tok, tok));
      if (slot <= 9)
        for (int lane = 0; lane < LANES; lane++) begin
          logic [LANE_W-1:0] want = '0;
          logic [LANE_W-1:0] seen = m_data[lane*LANE_W+:LANE_W];
          string note = " (zeroed lane)";
          if (entered[n][lane]) begin
            want = pin_word[entry_clock[n][lane]+slot+1][lane];
            note = "";
          end
          checks++;
          if (seen !== want)
            fail(1, $sformatf("crossing %0d group %0d lane %0d data %h, expected %h%s",
                              crossing_xnum[n], slot, lane, seen, want, note));
        end
    end else if (m_tok[`SFJ_TOK_VALID] !== 1'b0) begin
      fail(4, $sformatf("token valid %b without a crossing", m_tok[`SFJ_TOK_VALID]));
    end

    // Flags at P+21
    checks++;
    if (flag_crossing >= 0) begin
      logic [LANES-1:0] miss;
      logic [LANES-1:0] mism;
      logic [LANES-1:0] crc;
      int n = flag_crossing;
      for (int lane = 0; lane < LANES; lane++) begin
        miss[lane] = flag_miss[n][lane];
        mism[lane] = flag_mism[n][lane];
        crc[lane] = flag_crc[n][lane];
      end
      if (m_flags_valid !== 1'b1 || m_flags_xnum !== crossing_xnum[n] || m_flags_miss !== miss ||
          m_flags_mism !== mism || m_flags_crc !== crc)
        fail(2, $sformatf({"crossing %0d flags valid %b xnum %0d miss %h mism %h crc %h, ",
                           "expected 1 %0d %h %h %h"}, crossing_xnum[n], m_flags_valid,
                          m_flags_xnum, m_flags_miss, m_flags_mism, m_flags_crc,
                          crossing_xnum[n], miss, mism, crc));
    end else if (m_flags_valid !== 1'b0) begin
      fail(4, $sformatf("flags valid %b without a crossing", m_flags_valid));
    end

    // Spy tap at P+9+k, lanes that entered a frame
    checks++;
    if (spy_due) begin
      int n = pin_crossing[spy_clock];
      int beat = pin_phase[spy_clock];
      if (m_spy_valid !== 1'b1 || m_spy_beat !== 4'(beat))
        fail(3, $sformatf("crossing %0d spy valid %b beat %0d, expected beat %0d",
                          crossing_xnum[n], m_spy_valid, m_spy_beat, beat));
      for (int lane = 0; lane < LANES; lane++) begin
        logic [LANE_W-1:0] seen = m_spy_data[lane*LANE_W+:LANE_W];
        logic [LANE_W-1:0] want;
        if (!entered[n][lane]) continue;
        want = pin_word[entry_clock[n][lane]+beat][lane];
        checks++;
        if (seen !== want)
          fail(3, $sformatf("crossing %0d spy beat %0d lane %0d %h, expected %h",
                            crossing_xnum[n], beat, lane, seen, want));
      end
    end else if (m_spy_valid !== 1'b0) begin
      fail(4, $sformatf("spy valid %b without a crossing", m_spy_valid));
    end
  endtask

  initial begin
    int unsigned seed;
    int total;
    int base;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "unit_rx";
    if (!$value$plusargs("crossings=%d", total)) total = 400;
    if (total > MAX_CROSSINGS - 10) total = MAX_CROSSINGS - 10;
    rng_state = 64'hA076_1D64_78BD_642F ^ {32'd0, seed};
    repeat (4) void'(rnd32());
    for (int i = 0; i < CHECK_KINDS; i++) kind_errors[i] = 0;
    for (int i = 0; i < 7; i++) stat_skew[i] = 0;
    for (int i = 0; i < 10; i++) stat_kind[i] = 0;
    for (int i = 0; i < 3; i++) stat_flags[i] = 0;
    $display("tb_rx: seed %0d, %0d crossings", seed, total);

    // Build stimulus and expected values before the run
    base = 60 + rnd(12);
    build_schedule(total, base);
    build_lanes();
    run_reference();
    $display("tb_rx: %0d crossings over %0d clocks, %0d resyncs, %0d orbit wraps", crossing_count,
             run_clocks, stat_resyncs, stat_wraps);

    s_lane_data = '0;
    s_phase = '0;
    s_xnum = '0;
    s_search = 1'b0;
    s_flush = 1'b0;
    s_drain_end = 1'b0;
    s_tok = '0;
    s_play_data = '0;
    s_play_valid = 1'b0;

    // Reset, then every clock is driven from the schedule
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    while (cycle < run_clocks) begin
      if (cycle >= 8) check(cycle);
      drive(cycle);
      @(negedge clk);
      if (cycle % 1200 == 0)
        $display("tb_rx: clock %0d, %0d checks, %0d errors", cycle, checks, errors);
    end

    $display("tb_rx: skew 0-6: %0d %0d %0d %0d %0d %0d %0d, %0d skew drops", stat_skew[0],
             stat_skew[1], stat_skew[2], stat_skew[3], stat_skew[4], stat_skew[5], stat_skew[6],
             stat_drops);
    $display("tb_rx: frames: good %0d, off %0d, slip %0d, header marker %0d, bad CRC %0d, trailer marker %0d, 8'hA5 in data %0d, stuck ahead %0d, stuck off %0d, late %0d",
             stat_kind[0], stat_kind[1], stat_kind[2], stat_kind[3], stat_kind[4], stat_kind[5],
             stat_kind[6], stat_kind[7], stat_kind[8], stat_kind[9]);
    $display("tb_rx: expected flags: %0d missing, %0d mismatch, %0d bad CRC; %0d frames entered",
             stat_flags[0], stat_flags[1], stat_flags[2], stat_entered);
    $display("tb_rx: columns with one layer zeroed %0d, with one layer's CRC bad %0d",
             stat_one_zeroed, stat_one_crc);
    for (int i = 0; i < CHECK_KINDS; i++)
      if (kind_errors[i] != 0) $display("tb_rx: %0d %s errors", kind_errors[i], kind_name[i]);
    $display("tb_rx: %0d crossings, %0d checks", crossing_count, checks);
    failures = sfj_chk_pkg::failures;
    if (errors == 0 && failures == 0 && crossing_count >= MIN_CROSSINGS && checks >= MIN_CHECKS &&
        stat_one_zeroed >= MIN_ONE_LAYER && stat_one_crc >= MIN_ONE_LAYER) begin
      $display("TEST PASSED %s", test_name);
    end else begin
      $error({"TEST FAILED %s: %0d errors, %0d assertion failures, %0d crossings, %0d checks, ",
              "%0d and %0d one-layer columns (at least %0d, %0d and %0d needed)"}, test_name,
             errors, failures, crossing_count, checks, stat_one_zeroed, stat_one_crc,
             MIN_CROSSINGS, MIN_CHECKS, MIN_ONE_LAYER);
    end
    $finish;
  end

  // Watchdog
  initial begin
    int unsigned limit;
    if (!$value$plusargs("max_clocks=%d", limit)) limit = MAX_CLOCKS + 1000;
    wait (cycle >= limit);
    $error("tb_rx: watchdog, no end after %0d clocks", limit);
    $finish;
  end

endmodule
