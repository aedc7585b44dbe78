// Timing control proof harness
`include "sfj_defs.vh"

module ttc_fv #(
    parameter int ORBIT_LEN_MAX = 4095
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [`SFJ_XNUM_W-1:0] orbit_len,
    input logic                   orbit_marker,
    input logic                   swap_enable,
    input logic                   s_swap_req,
    input logic                   s_resync,
    input logic                   s_lat_clear,
    input logic                   s_spy_rec,
    input logic [            2:0] s_spy_slot,
    input logic                   s_out_first,
    input logic [`SFJ_XNUM_W-1:0] s_out_data
);

  localparam int XW = `SFJ_XNUM_W;
  localparam int TW = `SFJ_TOK_W;
  localparam int TOKEN_DELAY = 9;
  localparam logic [1:0] ARMED = 2'd0;
  localparam logic [1:0] RUN = 2'd1;
  localparam logic [1:0] DRAIN = 2'd2;

  // A resync in the slot that starts in clock P ignores markers up to the
  // last beat of that crossing's frame, P+LATENCY+22, which is phase
  // IGNORE_PHASE of the IGNORE_CROSSINGS-th crossing after it.
  localparam int IGNORE_LAST = `SFJ_LATENCY + 22;
  localparam logic [2:0] IGNORE_CROSSINGS = 3'(IGNORE_LAST / 12);
  localparam logic [3:0] IGNORE_PHASE = 4'(IGNORE_LAST % 12);

  // Hold the orbit length for the whole run
  logic [XW-1:0] orbit_len_first;
  logic first_clock = 1'b1;

  always_ff @(posedge clk) begin
    first_clock     <= 1'b0;
    orbit_len_first <= first_clock ? orbit_len : orbit_len_first;
  end

  always_comb begin
    assume ((orbit_len != '0) && (orbit_len <= ORBIT_LEN_MAX));
    if (!first_clock) assume (orbit_len == orbit_len_first);
  end

  logic [     `SFJ_PHASE_W-1:0] m_rx_phase;
  logic [               XW-1:0] m_rx_xnum;
  logic                         m_rx_search;
  logic                         m_rx_flush;
  logic                         m_rx_drain_end;
  logic [               TW-1:0] m_tok;
  logic                         m_locked;
  logic                         m_resyncing;
  logic                         m_swap_pending;
  logic                         m_swap_busy;
  logic [               XW-1:0] m_xnum;
  logic [     `SFJ_PHASE_W-1:0] m_phase;

  sfj_ttc dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .orbit_marker  (orbit_marker),
      .swap_enable   (swap_enable),
      .m_rx_phase    (m_rx_phase),
      .m_rx_xnum     (m_rx_xnum),
      .m_rx_search   (m_rx_search),
      .m_rx_flush    (m_rx_flush),
      .m_rx_drain_end(m_rx_drain_end),
      .m_tok         (m_tok),
      .s_swap_req    (s_swap_req),
      .s_resync      (s_resync),
      .s_lat_clear   (s_lat_clear),
      .s_orbit_len   (orbit_len),
      .s_spy_rec     (s_spy_rec),
      .s_spy_slot    (s_spy_slot),
      .s_out_first   (s_out_first),
      .s_out_data    (s_out_data),
      .m_locked      (m_locked),
      .m_resyncing   (m_resyncing),
      .m_swap_pending(m_swap_pending),
      .m_swap_busy   (m_swap_busy),
      .m_xnum        (m_xnum),
      .m_phase       (m_phase),
      .m_orbit_count (),
      .m_lat_last    (),
      .m_lat_min     (),
      .m_lat_max     (),
      .m_lat_valid   (),
      .m_marker_error()
  );

  // Timing frame model in pin time
  // Every register holds the value of the clock it is read in. mode is the
  // lock state and age counts clocks since the locking marker up to 2. A
  // resync in the slot that starts in clock P ignores markers up to
  // P+LATENCY+22 (P+60), the last beat of that crossing's frame.
  // The swap ages saturate at 63.
  logic [1:0] mode;
  logic [1:0] age;
  logic [3:0] phase;
  logic [XW-1:0] xnum;
  logic [2:0] drain_crossings;
  logic drain_last;
  logic issued_held;
  logic swap_held;
  logic resyncing;
  logic pending;
  logic fired_last;
  logic [5:0] since_swap;
  logic [5:0] since_earlier;

  wire lock = (mode == ARMED) & orbit_marker;
  wire resync = s_resync & (mode == RUN) & (age == 2'd2);
  wire home = (mode == RUN) & (phase == 4'd0) & (xnum == '0);
  wire pending_now = (pending & ~fired_last) | s_swap_req;
  wire swap = orbit_marker & swap_enable & pending_now & (lock | (home & ~resync));
  wire [3:0] phase_now = lock ? 4'd0 : phase;
  wire [XW-1:0] xnum_now = lock ? '0 : xnum;
  wire crossing_start = lock | ((mode != ARMED) & (phase == 4'd0));
  wire issued_now = crossing_start ? (lock | (mode == RUN)) : issued_held;
  wire swap_now = crossing_start ? swap : swap_held;
  wire locked = (mode == RUN) & (age == 2'd2);

  // Swaps are at least a crossing apart, so the busy window of a clock
  // belongs to the last swap at least two clocks old.
  wire [5:0] busy_age = (since_swap >= 6'd2) ? since_swap : since_earlier;
  wire busy = (busy_age >= 6'd2) && (busy_age <= 6'd49);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode        <= ARMED;
      age         <= 2'd0;
      phase       <= 4'd0;
      xnum        <= '0;
      drain_crossings <= 3'd0;
      drain_last  <= 1'b0;
      issued_held <= 1'b0;
      swap_held   <= 1'b0;
      resyncing   <= 1'b0;
      pending     <= 1'b0;
      fired_last  <= 1'b0;
      since_swap  <= 6'h3F;
      since_earlier <= 6'h3F;
    end else begin
      // Advance phase and crossing
      phase <= (phase_now == 4'd11) ? 4'd0 : phase_now + 4'd1;
      if (phase_now == 4'd11) xnum <= (xnum_now == orbit_len - 1'b1) ? '0 : xnum_now + 1'b1;
      else xnum <= xnum_now;

      // Note the last clock of the drain, which the receiver counters
      // describe in the next clock
      drain_last <= (mode == DRAIN) && (phase == IGNORE_PHASE) &&
                    (drain_crossings == IGNORE_CROSSINGS);

      // Step the lock state
      case (mode)
        ARMED: if (orbit_marker) begin
          mode <= RUN;
          age  <= 2'd1;
        end
        RUN: begin
          if (age == 2'd1) age <= 2'd2;
          if (resync) begin
            mode            <= DRAIN;
            drain_crossings <= (phase == 4'd11) ? 3'd1 : 3'd0;
          end
        end
        default: begin
          if (phase == 4'd11) drain_crossings <= drain_crossings + 3'd1;
          if ((phase == IGNORE_PHASE) && (drain_crossings == IGNORE_CROSSINGS)) mode <= ARMED;
        end
      endcase

      issued_held <= issued_now;
      swap_held   <= swap_now;
      resyncing   <= resync | (resyncing & ~((mode == RUN) & (age == 2'd1)));
      pending     <= pending_now;
      fired_last  <= swap;
      if (swap) since_swap <= 6'd1;
      else if (since_swap != 6'h3F) since_swap <= since_swap + 6'd1;
      if (swap) since_earlier <= (since_swap != 6'h3F) ? since_swap + 6'd1 : 6'h3F;
      else if (since_earlier != 6'h3F) since_earlier <= since_earlier + 6'd1;
    end
  end

  // Expected tokens
  // Slot s of a crossing whose phase 0 is at P leaves in P+9+s. The spy
  // fields come from the register block and are left out of the comparison.
  logic [TW-1:0] token_line[TOKEN_DELAY];
  logic [TW-1:0] token_now;
  logic [TW-1:0] spy_mask;

  always_comb begin
    token_now = '0;
    if (issued_now) begin
      token_now[`SFJ_TOK_VALID]  = 1'b1;
      token_now[`SFJ_TOK_FIRST]  = phase_now == 4'd0;
      token_now[`SFJ_TOK_SWAP]   = swap_now;
      token_now[`SFJ_TOK_GVALID] = phase_now <= 4'd9;
      token_now[`SFJ_TOK_SLOT]   = phase_now;
      token_now[`SFJ_TOK_GROUP]  = (phase_now <= 4'd9) ? phase_now : 4'd0;
      token_now[`SFJ_TOK_XNUM]   = xnum_now;
    end
    spy_mask = '1;
    spy_mask[`SFJ_TOK_SPY_REC] = 1'b0;
    spy_mask[`SFJ_TOK_SPY_SLOT] = 3'd0;
  end

  always_ff @(posedge clk) begin
    token_line[0] <= rst_n ? token_now : '0;
    for (int i = 1; i < TOKEN_DELAY; i++) token_line[i] <= rst_n ? token_line[i-1] : '0;
  end

  // Start checking after the first reset
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) started <= 1'b1;
  end

  always_comb begin
    if (started) begin
      assert (m_swap_busy == busy);
      assert (m_swap_pending == pending);
      assert (m_locked == locked);
      assert (m_resyncing == resyncing);
      assert (m_phase == (locked ? phase : 4'd0));
      assert (m_xnum == (locked ? xnum : '0));
      assert (m_rx_drain_end == drain_last);
      assert ((m_tok & spy_mask) == token_line[TOKEN_DELAY-1]);
    end
  end

  // Helper invariants
  // They tie the registers of the unit and of the model to the model state,
  // so that the induction closes in one clock. They are asserted like the
  // properties above, never assumed.
  localparam logic [1:0] ST_ARMED = 2'b00;
  localparam logic [1:0] ST_LOCKED = 2'b01;
  localparam logic [1:0] ST_DRAIN = 2'b10;

  function automatic logic [TW-1:0] token_of(input logic valid, input logic [3:0] slot,
                                             input logic [XW-1:0] number, input logic swap_bit);
    token_of = '0;
    if (valid) begin
      token_of[`SFJ_TOK_VALID]  = 1'b1;
      token_of[`SFJ_TOK_FIRST]  = slot == 4'd0;
      token_of[`SFJ_TOK_SWAP]   = swap_bit;
      token_of[`SFJ_TOK_GVALID] = slot <= 4'd9;
      token_of[`SFJ_TOK_SLOT]   = slot;
      token_of[`SFJ_TOK_GROUP]  = (slot <= 4'd9) ? slot : 4'd0;
      token_of[`SFJ_TOK_XNUM]   = number;
    end
  endfunction

  // Count the phase back without a remainder
  // A 32-bit remainder here made each step of the base case take minutes.
  function automatic logic [3:0] phase_before(input logic [3:0] now, input logic [3:0] clocks);
    phase_before = (now >= clocks) ? now - clocks : now + 4'd12 - clocks;
  endfunction

  // Describe the previous clock, which the receiver counters hold
  wire [3:0] phase_last = (phase == 4'd0) ? 4'd11 : phase - 4'd1;
  wire [XW-1:0] xnum_last = (phase != 4'd0) ? xnum : (xnum == '0) ? orbit_len - 1'b1 : xnum - 1'b1;
  wire [TW-1:0] token_last = token_of(issued_held, phase_last, xnum_last, swap_held);
  wire lock_clock = (mode == RUN) & (age == 2'd1);
  wire drain_later = (drain_crossings > 3'd1) | ((drain_crossings == 3'd1) & (phase != 4'd0));
  wire issue_over = (mode == DRAIN) & drain_later;
  wire line_empty = (mode == ARMED) | ((mode == DRAIN) & (drain_crossings > 3'd1));

  always_comb begin
    if (started) begin
      // Model state
      assert ((mode != 2'd3) && (age != 2'd3) && (phase <= 4'd11) && (xnum < orbit_len));
      assert ((mode == ARMED) || (age != 2'd0));
      assert (!lock_clock || ((phase == 4'd1) && (xnum == '0) && issued_held));
      assert ((mode != DRAIN) || (drain_crossings <= IGNORE_CROSSINGS));
      assert ((mode != DRAIN) || (drain_crossings != IGNORE_CROSSINGS) || (phase <= IGNORE_PHASE));
      assert (!issue_over || (!issued_held && !swap_held));
      assert (!swap_held || issued_held);
      assert ((since_swap != 6'd0) && (fired_last == (since_swap == 6'd1)));
      assert ((phase != 4'd1) || (swap_held == fired_last));

      // Token line
      assert (token_line[0] == token_last);
      for (int i = 0; i < TOKEN_DELAY; i++) begin
        assert (token_line[i] == token_of(token_line[i][`SFJ_TOK_VALID],
                                          token_line[i][`SFJ_TOK_SLOT],
                                          token_line[i][`SFJ_TOK_XNUM],
                                          token_line[i][`SFJ_TOK_SWAP]));
        if (token_line[i][`SFJ_TOK_VALID])
          assert (token_line[i][`SFJ_TOK_SLOT] == phase_before(phase, 4'(i + 1)));
        assert (!line_empty || !token_line[i][`SFJ_TOK_VALID]);
      end

      // Link each entry to the one a clock younger
      for (int i = 1; i < TOKEN_DELAY; i++) begin
        if (token_line[i-1][`SFJ_TOK_VALID] && (token_line[i-1][`SFJ_TOK_SLOT] != 4'd0))
          assert (token_line[i] == token_of(1'b1,
                                            token_line[i-1][`SFJ_TOK_SLOT] - 4'd1,
                                            token_line[i-1][`SFJ_TOK_XNUM],
                                            token_line[i-1][`SFJ_TOK_SWAP]));
        else assert (!token_line[i][`SFJ_TOK_VALID] || (token_line[i][`SFJ_TOK_SLOT] == 4'd11));
      end

      // Unit registers
      assert (locked == (dut.state_reg == ST_LOCKED));
      assert (!lock_clock || m_rx_flush);
      assert ((mode != ARMED) || ((dut.state_reg == ST_ARMED) && !m_rx_flush) || dut.drain_done);
      assert ((mode != DRAIN) || (dut.state_reg == ST_DRAIN));
      if (dut.state_reg == ST_ARMED) assert ((m_rx_phase == 4'd0) && (m_rx_xnum == '0));
      else
        assert ((m_rx_phase == phase_last) && (m_rx_xnum == xnum_last) &&
                (dut.orbit_last_reg == orbit_len - 1'b1));
      if (dut.state_reg == ST_DRAIN)
        assert (dut.drain_reg == drain_crossings - 3'(phase == 4'd0));
      assert (dut.issue_reg == (issued_held && !lock_clock));
      assert (dut.swap_cross_reg == (swap_held && (phase != 4'd1)));
      assert (dut.swap_now == fired_last);
      assert (!m_swap_busy || (dut.busy_count_reg == 6'd49 - busy_age));
    end
  end

endmodule
