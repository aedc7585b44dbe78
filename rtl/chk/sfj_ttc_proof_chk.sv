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
    input logic [`SFJ_PHASE_W-1:0] m_phase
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
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) m_swap_busy == busy);

  a_proof_swap_pending :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) m_swap_pending == pending);

  a_proof_locked :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) m_locked == locked);

  a_proof_resyncing :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) m_resyncing == resyncing);

  a_proof_phase :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) m_phase == (locked ? phase : 4'd0));

  a_proof_xnum :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) m_xnum == (locked ? xnum : '0));

  a_proof_token :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      (m_tok & spy_mask) == token_line[TOKEN_DELAY-1]);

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
    .m_phase       (m_phase)
);
