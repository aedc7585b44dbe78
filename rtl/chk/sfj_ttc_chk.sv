// Timing control assertions
`include "sfj_defs.vh"

module sfj_ttc_chk (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    orbit_marker,
    input logic                    swap_enable,
    input logic                    s_swap_req,
    input logic                    s_resync,
    input logic [`SFJ_PHASE_W-1:0] m_rx_phase,
    input logic [ `SFJ_XNUM_W-1:0] m_rx_xnum,
    input logic                    m_rx_search,
    input logic                    m_rx_flush,
    input logic [  `SFJ_TOK_W-1:0] m_tok,
    input logic                    m_locked,
    input logic                    m_resyncing,
    input logic                    m_swap_pending,
    input logic                    m_swap_busy,
    input logic [ `SFJ_XNUM_W-1:0] m_xnum,
    input logic [`SFJ_PHASE_W-1:0] m_phase,
    input logic                    m_marker_error,
    input logic                    swap_now
);

  // Hold off checks in the last clock of a reset
  // disable iff reads rst_n after the clock edge, so an attempt that starts
  // in the last reset clock would see state that the reset has just cleared.
  logic rst_n_past;
  always_ff @(posedge clk) rst_n_past <= rst_n;

  localparam logic [3:0] SLOT_LAST = 4'd11;
  localparam logic [3:0] GROUP_LAST = 4'd9;
  localparam logic [6:0] BUSY = `SFJ_SWAP_BUSY;
  localparam logic [6:0] AGE_MAX = 7'h7F;

  logic                    valid;
  logic                    first;
  logic                    gvalid;
  logic [             3:0] slot;
  logic [             3:0] group;
  logic                    after_reset;
  logic [             6:0] since_swap;
  logic [  `SFJ_TOK_W-1:0] tok_q;
  logic [`SFJ_PHASE_W-1:0] phase_q;
  logic                    locked_q;
  logic                    marker_q;
  logic                    marker_qq;
  logic                    enable_q;
  logic                    resync_q;
  logic                    swap_q;
  logic                    pending_q;
  logic                    request_q;
  logic [  `SFJ_TOK_W-1:0] tok_kept;
  logic [  `SFJ_TOK_W-1:0] tok_kept_q;

  assign valid  = m_tok[`SFJ_TOK_VALID];
  assign first  = m_tok[`SFJ_TOK_FIRST];
  assign gvalid = m_tok[`SFJ_TOK_GVALID];
  assign slot   = m_tok[`SFJ_TOK_SLOT];
  assign group  = m_tok[`SFJ_TOK_GROUP];

  // Fields that stay fixed for a whole crossing
  always_comb begin
    tok_kept = m_tok;
    tok_kept[`SFJ_TOK_FIRST] = 1'b0;
    tok_kept[`SFJ_TOK_GVALID] = 1'b0;
    tok_kept[`SFJ_TOK_SLOT] = 4'd0;
    tok_kept[`SFJ_TOK_GROUP] = 4'd0;
    tok_kept_q = tok_q;
    tok_kept_q[`SFJ_TOK_FIRST] = 1'b0;
    tok_kept_q[`SFJ_TOK_GVALID] = 1'b0;
    tok_kept_q[`SFJ_TOK_SLOT] = 4'd0;
    tok_kept_q[`SFJ_TOK_GROUP] = 4'd0;
  end

  // Keep the previous clock
  // Properties on these values start a clock after reset, because a
  // one-clock reset leaves the values from before it in the registers.
  always_ff @(posedge clk) begin
    tok_q     <= m_tok;
    phase_q   <= m_phase;
    locked_q  <= m_locked;
    marker_q  <= orbit_marker;
    marker_qq <= marker_q;
    enable_q  <= swap_enable;
    resync_q  <= s_resync;
    swap_q    <= swap_now;
    pending_q <= m_swap_pending;
    request_q <= s_swap_req;
    if (!rst_n) begin
      after_reset <= 1'b0;
      since_swap  <= AGE_MAX;
    end else begin
      after_reset <= 1'b1;
      if (swap_now) since_swap <= 7'd1;
      else if (since_swap != AGE_MAX) since_swap <= since_swap + 7'd1;
    end
  end

  // Token fields
  a_tok_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) !valid |-> m_tok == '0)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_tok_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) valid |-> slot <= SLOT_LAST)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_tok_first :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) valid |-> first == (slot == 4'd0))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_tok_gvalid :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) valid |-> gvalid == (slot <= GROUP_LAST))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_tok_group :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) valid |-> group == (gvalid ? slot : 4'd0))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Token sequence
  a_tok_next_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      after_reset && tok_q[`SFJ_TOK_VALID] && tok_q[`SFJ_TOK_SLOT] != SLOT_LAST |->
      valid && slot == tok_q[`SFJ_TOK_SLOT] + 4'd1 && tok_kept == tok_kept_q)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_tok_after_last :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      after_reset && tok_q[`SFJ_TOK_VALID] && tok_q[`SFJ_TOK_SLOT] == SLOT_LAST |->
      !valid || first)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_tok_continuity :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      after_reset && valid && !first |-> tok_q[`SFJ_TOK_VALID])
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_tok_while_locked :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) valid |-> m_locked || m_resyncing)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Swap busy window
  a_busy_window :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      m_swap_busy == (since_swap >= 7'd1 && since_swap <= BUSY))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_swap_at_marker :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      after_reset && swap_now |-> marker_q && enable_q && m_swap_pending)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_pending_falls_at_swap :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      after_reset && pending_q && !m_swap_pending |-> swap_q)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_pending_after_swap :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      after_reset && swap_q |-> m_swap_pending == request_q)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Lock
  a_lock_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) !(m_locked && m_resyncing))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_lock_after_marker :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      after_reset && m_locked && !locked_q |-> marker_qq)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_unlock_by_resync :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      after_reset && !m_locked && locked_q |-> resync_q)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_status_zero_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) !m_locked |-> m_phase == '0 && m_xnum == '0)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_status_phase_steps :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      after_reset && m_locked && locked_q |->
      m_phase == (phase_q == SLOT_LAST ? 4'd0 : phase_q + 4'd1))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_status_leads_rx :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      after_reset && m_locked && locked_q |-> phase_q == m_rx_phase)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_phase_range :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      m_phase <= SLOT_LAST && m_rx_phase <= SLOT_LAST)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_flush_at_lock :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      m_rx_flush |-> m_rx_search && m_rx_phase == '0 && m_rx_xnum == '0 && !m_locked)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_marker_error_locked :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) after_reset && m_marker_error |-> locked_q)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

endmodule

bind sfj_ttc sfj_ttc_chk u_sfj_ttc_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .orbit_marker  (orbit_marker),
    .swap_enable   (swap_enable),
    .s_swap_req    (s_swap_req),
    .s_resync      (s_resync),
    .m_rx_phase    (m_rx_phase),
    .m_rx_xnum     (m_rx_xnum),
    .m_rx_search   (m_rx_search),
    .m_rx_flush    (m_rx_flush),
    .m_tok         (m_tok),
    .m_locked      (m_locked),
    .m_resyncing   (m_resyncing),
    .m_swap_pending(m_swap_pending),
    .m_swap_busy   (m_swap_busy),
    .m_xnum        (m_xnum),
    .m_phase       (m_phase),
    .m_marker_error(m_marker_error),
    .swap_now      (swap_now)
);
