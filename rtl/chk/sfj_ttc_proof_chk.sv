// Timing control proof properties
`include "sfj_defs.vh"

module sfj_ttc_proof_chk (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    orbit_marker,
    input logic                    swap_enable,
    input logic                    s_swap_req,
    input logic                    s_resync,
    input logic [ `SFJ_XNUM_W-1:0] s_orbit_len,
    input logic [  `SFJ_TOK_W-1:0] m_tok,
    input logic                    m_locked,
    input logic                    m_resyncing,
    input logic                    m_swap_pending,
    input logic                    m_swap_busy,
    input logic [ `SFJ_XNUM_W-1:0] m_xnum,
    input logic [`SFJ_PHASE_W-1:0] m_phase,
    input logic [`SFJ_PHASE_W-1:0] m_rx_phase,
    input logic [ `SFJ_XNUM_W-1:0] m_rx_xnum,
    input logic                    m_rx_flush,
    input logic                    m_rx_drain_end,
    input logic [             1:0] state_reg,
    input logic                    drain_done,
    input logic [             2:0] drain_reg,
    input logic [ `SFJ_XNUM_W-1:0] orbit_last_reg,
    input logic                    issue_reg,
    input logic                    swap_cross_reg,
    input logic                    unit_swap,
    input logic [             5:0] busy_count_reg
);

  // Hold off checks in the last clock of a reset
  // disable iff reads rst_n after the clock edge, so an attempt that starts
  // in the last reset clock would see state that the reset has just cleared.
  logic rst_n_past;
  always_ff @(posedge clk) rst_n_past <= rst_n;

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

  // Timing frame model in pin time
  // mode is the lock state and age counts clocks since the locking marker
  // up to 2. The orbit length is taken in the clock after each orbit start,
  // as the unit reads it, because the register block may change it at any
  // time. The swap ages saturate at 63.
  logic [1:0] mode;
  logic [1:0] age;
  logic [3:0] phase;
  logic [XW-1:0] xnum;
  logic [XW-1:0] orbit_last;
  logic orbit_start;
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
  wire orbit_home = (lock | (mode != ARMED)) & (phase_now == 4'd0) & (xnum_now == '0);

  // Find the busy window of the last swap at least two clocks old
  wire [5:0] busy_age = (since_swap >= 6'd2) ? since_swap : since_earlier;
  wire busy = (busy_age >= 6'd2) && (busy_age <= 6'd49);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode            <= ARMED;
      age             <= 2'd0;
      phase           <= 4'd0;
      xnum            <= '0;
      orbit_last      <= '0;
      orbit_start     <= 1'b0;
      drain_crossings <= 3'd0;
      drain_last      <= 1'b0;
      issued_held     <= 1'b0;
      swap_held       <= 1'b0;
      resyncing       <= 1'b0;
      pending         <= 1'b0;
      fired_last      <= 1'b0;
      since_swap      <= 6'h3F;
      since_earlier   <= 6'h3F;
    end else begin
      // Advance phase and crossing
      phase <= (phase_now == 4'd11) ? 4'd0 : phase_now + 4'd1;
      if (phase_now == 4'd11) xnum <= (xnum_now == orbit_last) ? '0 : xnum_now + 1'b1;
      else xnum <= xnum_now;
      orbit_start <= orbit_home;
      if (orbit_start) orbit_last <= s_orbit_len - 1'b1;

      // Note the last clock of the drain, which the receiver counters
      // describe in the next clock
      drain_last <= (mode == DRAIN) && (phase == IGNORE_PHASE) &&
          (drain_crossings == IGNORE_CROSSINGS);

      // Step the lock state
      case (mode)
        ARMED:
        if (orbit_marker) begin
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

  // Build the expected tokens
  // Slot s of a crossing whose phase 0 is at P leaves in P+9+s. The spy
  // fields come from the register block and are left out.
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

  // Compare the unit with the model
  a_proof_swap_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) m_swap_busy == busy)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_proof_swap_pending :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) m_swap_pending == pending)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_proof_locked :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) m_locked == locked)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_proof_resyncing :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) m_resyncing == resyncing)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_proof_phase :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) m_phase == (locked ? phase : 4'd0))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_proof_xnum :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) m_xnum == (locked ? xnum : '0))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_proof_drain_end :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) m_rx_drain_end == drain_last)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_proof_token :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      (m_tok & spy_mask) == token_line[TOKEN_DELAY-1])
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Helper invariants of the proof
  // The proof asserts these to close its induction in one clock. They tie
  // the registers of the unit and of the model to the model state.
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

  function automatic logic [3:0] phase_before(input logic [3:0] now, input logic [3:0] clocks);
    phase_before = (now >= clocks) ? now - clocks : now + 4'd12 - clocks;
  endfunction

  // Describe the previous clock, which the receiver counters hold
  wire [3:0] phase_last = (phase == 4'd0) ? 4'd11 : phase - 4'd1;
  wire [XW-1:0] xnum_last = (phase != 4'd0) ? xnum : (xnum == '0) ? orbit_last : xnum - 1'b1;
  wire [TW-1:0] token_last = token_of(issued_held, phase_last, xnum_last, swap_held);
  wire lock_clock = (mode == RUN) & (age == 2'd1);
  wire drain_later = (drain_crossings > 3'd1) | ((drain_crossings == 3'd1) & (phase != 4'd0));
  wire issue_over = (mode == DRAIN) & drain_later;
  wire line_empty = (mode == ARMED) | ((mode == DRAIN) & (drain_crossings > 3'd1));

  // Model state
  a_proof_model_range :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      (mode != 2'd3) && (age != 2'd3) && (phase <= 4'd11) && (xnum <= orbit_last))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_proof_model_age :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      (mode != ARMED) |-> (age != 2'd0))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_proof_model_lock :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      lock_clock |-> (phase == 4'd1) && (xnum == '0) && issued_held)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_proof_model_drain :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      (mode == DRAIN) |-> (drain_crossings <= IGNORE_CROSSINGS) &&
      ((drain_crossings != IGNORE_CROSSINGS) || (phase <= IGNORE_PHASE)))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_proof_model_issue_over :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      issue_over |-> !issued_held && !swap_held)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_proof_model_swap_issued :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) swap_held |-> issued_held)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_proof_model_fired :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      (since_swap != 6'd0) && (fired_last == (since_swap == 6'd1)))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_proof_model_fired_phase :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      (phase == 4'd1) |-> (swap_held == fired_last))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Token line
  a_proof_line_entry :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) token_line[0] == token_last)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  for (genvar i = 0; i < TOKEN_DELAY; i++) begin : g_line
    wire valid = token_line[i][`SFJ_TOK_VALID];
    wire [3:0] slot = token_line[i][`SFJ_TOK_SLOT];
    wire [XW-1:0] number = token_line[i][`SFJ_TOK_XNUM];
    wire swap_bit = token_line[i][`SFJ_TOK_SWAP];
    wire [3:0] slot_expected = phase_before(phase, 4'(i + 1));
    wire [TW-1:0] token_formed = token_of(valid, slot, number, swap_bit);

    a_proof_line_form :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
        token_line[i] == token_formed)
    else sfj_chk_pkg::assertion_failed($sformatf("%m"));

    a_proof_line_slot :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
        valid |-> (slot == slot_expected))
    else sfj_chk_pkg::assertion_failed($sformatf("%m"));

    a_proof_line_empty :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) line_empty |-> !valid)
    else sfj_chk_pkg::assertion_failed($sformatf("%m"));

    // Link each entry to the one a clock younger
    if (i > 0) begin : g_follow
      wire continued = token_line[i-1][`SFJ_TOK_VALID] && (token_line[i-1][`SFJ_TOK_SLOT] != 4'd0);
      wire [3:0] slot_earlier = token_line[i-1][`SFJ_TOK_SLOT] - 4'd1;
      wire [TW-1:0] token_earlier = token_of(
          1'b1, slot_earlier, token_line[i-1][`SFJ_TOK_XNUM], token_line[i-1][`SFJ_TOK_SWAP]
      );

      a_proof_line_before :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
          continued |-> (token_line[i] == token_earlier))
      else sfj_chk_pkg::assertion_failed($sformatf("%m"));

      a_proof_line_last :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
          !continued |-> !valid || (slot == 4'd11))
      else sfj_chk_pkg::assertion_failed($sformatf("%m"));
    end
  end

  // Unit registers
  a_proof_unit_locked :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      locked == (state_reg == ST_LOCKED))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_proof_unit_lock :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) lock_clock |-> m_rx_flush)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_proof_unit_armed :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      (mode == ARMED) |-> ((state_reg == ST_ARMED) && !m_rx_flush) || drain_done)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_proof_unit_drain :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      (mode == DRAIN) |-> (state_reg == ST_DRAIN))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_proof_unit_rest :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      (state_reg == ST_ARMED) |-> (m_rx_phase == 4'd0) && (m_rx_xnum == '0))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_proof_unit_counters :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      (state_reg != ST_ARMED) |->
      (m_rx_phase == phase_last) && (m_rx_xnum == xnum_last) && (orbit_last_reg == orbit_last))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_proof_unit_drain_count :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      (state_reg == ST_DRAIN) |-> (drain_reg == drain_crossings - 3'(phase == 4'd0)))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_proof_unit_issue :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      issue_reg == (issued_held && !lock_clock))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_proof_unit_swap_crossing :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      swap_cross_reg == (swap_held && (phase != 4'd1)))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_proof_unit_swap :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) unit_swap == fired_last)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_proof_unit_busy_count :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      m_swap_busy |-> (busy_count_reg == 6'd49 - busy_age))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

endmodule

bind sfj_ttc sfj_ttc_proof_chk u_sfj_ttc_proof_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .orbit_marker  (orbit_marker),
    .swap_enable   (swap_enable),
    .s_swap_req    (s_swap_req),
    .s_resync      (s_resync),
    .s_orbit_len   (s_orbit_len),
    .m_tok         (m_tok),
    .m_locked      (m_locked),
    .m_resyncing   (m_resyncing),
    .m_swap_pending(m_swap_pending),
    .m_swap_busy   (m_swap_busy),
    .m_xnum        (m_xnum),
    .m_phase       (m_phase),
    .m_rx_phase    (m_rx_phase),
    .m_rx_xnum     (m_rx_xnum),
    .m_rx_flush    (m_rx_flush),
    .m_rx_drain_end(m_rx_drain_end),
    .state_reg     (state_reg),
    .drain_done    (drain_done),
    .drain_reg     (drain_reg),
    .orbit_last_reg(orbit_last_reg),
    .issue_reg     (issue_reg),
    .swap_cross_reg(swap_cross_reg),
    .unit_swap     (swap_now),
    .busy_count_reg(busy_count_reg)
);
