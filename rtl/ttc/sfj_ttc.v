// Timing, trigger and control
`include "sfj_defs.vh"

module sfj_ttc (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    orbit_marker,
    input  wire                    swap_enable,
    output wire [`SFJ_PHASE_W-1:0] m_rx_phase,
    output wire [ `SFJ_XNUM_W-1:0] m_rx_xnum,
    output wire                    m_rx_search,
    output wire                    m_rx_flush,
    output wire                    m_rx_drain_end,
    output wire [  `SFJ_TOK_W-1:0] m_tok,
    input  wire                    s_swap_req,
    input  wire                    s_resync,
    input  wire                    s_lat_clear,
    input  wire [ `SFJ_XNUM_W-1:0] s_orbit_len,
    input  wire                    s_spy_rec,
    input  wire [             2:0] s_spy_slot,
    input  wire                    s_out_first,
    input  wire [ `SFJ_XNUM_W-1:0] s_out_data,
    output wire                    m_locked,
    output wire                    m_resyncing,
    output wire                    m_swap_pending,
    output wire                    m_swap_busy,
    output wire [ `SFJ_XNUM_W-1:0] m_xnum,
    output wire [`SFJ_PHASE_W-1:0] m_phase,
    output wire [            31:0] m_orbit_count,
    output wire [             7:0] m_lat_last,
    output wire [             7:0] m_lat_min,
    output wire [             7:0] m_lat_max,
    output wire                    m_lat_valid,
    output wire                    m_marker_error
);

  localparam integer PW = `SFJ_PHASE_W;
  localparam integer XW = `SFJ_XNUM_W;
  localparam integer TW = `SFJ_TOK_W;
  localparam integer LW = 8;
  localparam integer RING = 4;
  localparam integer RING_W = 2;
  localparam [2:0] RING_FULL = 3'd4;

  localparam [PW-1:0] PHASE_LAST = 4'd11;
  localparam [PW-1:0] PHASE_SLOT0 = 4'd7;
  localparam [PW-1:0] PHASE_TRAILER = 4'd10;
  localparam [PW-1:0] SLOT_LAST = 4'd11;
  localparam [PW-1:0] GROUP_LAST = 4'd9;

  // The last issued crossing's frame leaves with its last beat in clock
  // P+LATENCY+22 of its slot (P+60 at a latency of 38), which is phase
  // DRAIN_PHASE of the DRAIN_CROSSINGS-th crossing after it. Markers are
  // ignored up to that clock and may lock again from the next one. The
  // drain ends when the receiver-time counters describe that clock.
  localparam integer DRAIN_END = `SFJ_LATENCY + 22;
  localparam integer DRAIN_CROSSINGS_N = DRAIN_END / 12;
  localparam integer DRAIN_PHASE_N = DRAIN_END % 12;
  localparam [2:0] DRAIN_CROSSINGS = DRAIN_CROSSINGS_N[2:0];
  localparam [PW-1:0] DRAIN_PHASE = DRAIN_PHASE_N[PW-1:0];

  localparam [5:0] BUSY_LAST = `SFJ_SWAP_BUSY - 1;
  localparam [XW-1:0] ORBIT_LAST_DEFAULT = `SFJ_ORBIT_LEN_DEFAULT - 12'd1;

  // Lock states
  localparam [1:0] ST_ARMED = 2'b00;
  localparam [1:0] ST_LOCKED = 2'b01;
  localparam [1:0] ST_DRAIN = 2'b10;

  reg marker_reg;
  reg swap_enable_reg;
  reg [1:0] state_reg;
  reg [1:0] state_next;
  reg resyncing_reg;
  reg [2:0] drain_reg;
  reg [2:0] drain_next;
  reg drain_end_reg;
  reg [PW-1:0] phase_reg;
  reg [PW-1:0] phase_next;
  reg [XW-1:0] xnum_reg;
  reg [XW-1:0] xnum_next;
  reg [XW-1:0] orbit_last_reg;
  reg issue_reg;
  reg swap_cross_reg;
  reg pending_reg;
  reg busy_reg;
  reg [5:0] busy_count_reg;
  reg marker_error_reg;
  reg [TW-1:0] tok_reg;
  reg [TW-1:0] tok_next;
  reg [PW-1:0] stat_phase_reg;
  reg [PW-1:0] stat_phase_next;
  reg [XW-1:0] stat_xnum_reg;
  reg [XW-1:0] stat_xnum_next;
  reg [31:0] orbit_count_reg;
  reg [31:0] orbit_count_next;
  reg orbit_low_full_reg;
  reg orbit_low_full_next;

  // Decode the receiver-time state
  // The counters describe the word in the receivers' input register, which
  // is the pin word of the previous clock. In the armed state they rest at
  // phase 0 of crossing 0, so the locking clock needs no override.
  wire armed = state_reg == ST_ARMED;
  wire locked = state_reg == ST_LOCKED;
  wire draining = state_reg == ST_DRAIN;
  wire lock_now = marker_reg & armed;
  wire crossing_end = phase_reg == PHASE_LAST;
  wire orbit_end = crossing_end & (xnum_reg == orbit_last_reg);
  wire drain_done = draining & (phase_reg == DRAIN_PHASE) & (drain_reg == DRAIN_CROSSINGS);
  wire marker_home = (phase_reg == {PW{1'b0}}) & (xnum_reg == {XW{1'b0}});
  wire resync_now = s_resync & locked;
  wire swap_now = marker_reg & swap_enable_reg & pending_reg & (lock_now | (locked & marker_home));

  // Register marker and enable on entry
  always @(posedge clk) begin
    if (!rst_n) begin
      marker_reg      <= 1'b0;
      swap_enable_reg <= 1'b0;
    end else begin
      marker_reg      <= orbit_marker;
      swap_enable_reg <= swap_enable;
    end
  end

  // Lock state
  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      ST_ARMED:  if (lock_now) state_next = ST_LOCKED;
      ST_LOCKED: if (resync_now) state_next = ST_DRAIN;
      ST_DRAIN:  if (drain_done) state_next = ST_ARMED;
      default:   state_next = ST_ARMED;
    endcase
  end

  always @(*) begin
    drain_next = drain_reg;
    if (resync_now) drain_next = 3'd0;
    else if (draining & crossing_end) drain_next = drain_reg + 3'd1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg     <= ST_ARMED;
      resyncing_reg <= 1'b0;
      drain_reg     <= 3'd0;
    end else begin
      state_reg     <= state_next;
      resyncing_reg <= resync_now | (resyncing_reg & ~lock_now);
      drain_reg     <= drain_next;
    end
  end

  // Count phase and crossing in receiver time
  always @(*) begin
    phase_next = crossing_end ? {PW{1'b0}} : phase_reg + 4'd1;
    xnum_next  = xnum_reg;
    if (crossing_end) xnum_next = orbit_end ? {XW{1'b0}} : xnum_reg + 12'd1;
    if (lock_now) begin
      phase_next = 4'd1;
      xnum_next  = {XW{1'b0}};
    end else if (armed | drain_done) begin
      phase_next = {PW{1'b0}};
      xnum_next  = {XW{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg      <= {PW{1'b0}};
      xnum_reg       <= {XW{1'b0}};
      orbit_last_reg <= ORBIT_LAST_DEFAULT;
    end else begin
      phase_reg <= phase_next;
      xnum_reg  <= xnum_next;

      // Read the orbit length at every orbit start
      if ((lock_now | ~armed) & marker_home) orbit_last_reg <= s_orbit_len - 12'd1;
    end
  end

  // Flag the end of the drain to the receivers
  // The phase jumps from DRAIN_PHASE to rest at 0 after the last drain
  // clock instead of stepping, and the receivers decode their phase a clock
  // ahead, so they take this flag beside the phase. It is the drain-end
  // decode of the clock, registered from the next-state values so that no
  // decode sits between its register and the receivers.
  always @(posedge clk) begin
    if (!rst_n) drain_end_reg <= 1'b0;
    else
      drain_end_reg <= (state_next == ST_DRAIN) & (phase_next == DRAIN_PHASE) &
          (drain_next == DRAIN_CROSSINGS);
  end

  // Issue crossings until a resync
  // A resync seen at the last phase still issues the crossing that starts
  // next, because that crossing holds the clock after the request.
  always @(posedge clk) begin
    if (!rst_n) begin
      issue_reg      <= 1'b0;
      swap_cross_reg <= 1'b0;
    end else begin
      if (lock_now) issue_reg <= 1'b1;
      else if (armed | crossing_end) issue_reg <= locked;
      if (swap_now) swap_cross_reg <= 1'b1;
      else if (armed | crossing_end) swap_cross_reg <= 1'b0;
    end
  end

  // Schedule the swap
  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg      <= 1'b0;
      busy_reg         <= 1'b0;
      busy_count_reg   <= 6'd0;
      marker_error_reg <= 1'b0;
    end else begin
      pending_reg      <= (pending_reg & ~swap_now) | s_swap_req;
      marker_error_reg <= marker_reg & locked & ~marker_home;
      if (swap_now) begin
        busy_reg       <= 1'b1;
        busy_count_reg <= BUSY_LAST;
      end else if (busy_reg) begin
        busy_reg       <= busy_count_reg != 6'd0;
        busy_count_reg <= busy_count_reg - 6'd1;
      end
    end
  end

  // Build tokens
  // Slot 0 of a crossing leaves in the clock after receiver phase 7.
  always @(*) begin
    tok_next = {TW{1'b0}};
    if (issue_reg & (phase_reg == PHASE_SLOT0)) begin
      tok_next[`SFJ_TOK_VALID]    = 1'b1;
      tok_next[`SFJ_TOK_FIRST]    = 1'b1;
      tok_next[`SFJ_TOK_SWAP]     = swap_cross_reg;
      tok_next[`SFJ_TOK_GVALID]   = 1'b1;
      tok_next[`SFJ_TOK_XNUM]     = xnum_reg;
      tok_next[`SFJ_TOK_SPY_REC]  = s_spy_rec;
      tok_next[`SFJ_TOK_SPY_SLOT] = s_spy_slot;
    end else if (tok_reg[`SFJ_TOK_VALID] & (tok_reg[`SFJ_TOK_SLOT] != SLOT_LAST)) begin
      tok_next = tok_reg;
      tok_next[`SFJ_TOK_FIRST] = 1'b0;
      tok_next[`SFJ_TOK_SLOT] = tok_reg[`SFJ_TOK_SLOT] + 4'd1;
      tok_next[`SFJ_TOK_GVALID] = tok_reg[`SFJ_TOK_SLOT] < GROUP_LAST;
      tok_next[`SFJ_TOK_GROUP] = tok_next[`SFJ_TOK_GVALID] ? tok_next[`SFJ_TOK_SLOT] : 4'd0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) tok_reg <= {TW{1'b0}};
    else tok_reg <= tok_next;
  end

  // Count status in pin time
  // The status copy runs one clock ahead of the receiver counters and
  // reads zero until the lock is reported.
  wire stat_end = stat_phase_reg == PHASE_LAST;
  wire stat_wrap = stat_end & (stat_xnum_reg == orbit_last_reg);
  wire locked_next = state_next == ST_LOCKED;

  // Increment the orbit count in two halves
  // The carry out of the low half is kept in a register of its own, so the
  // two 16-bit increments run side by side instead of as one 32-bit chain.
  wire [31:0] orbit_count_step = {
    orbit_count_reg[31:16] + {15'd0, orbit_low_full_reg}, orbit_count_reg[15:0] + 16'd1
  };

  always @(*) begin
    stat_phase_next     = stat_end ? {PW{1'b0}} : stat_phase_reg + 4'd1;
    stat_xnum_next      = stat_xnum_reg;
    orbit_count_next    = orbit_count_reg;
    orbit_low_full_next = orbit_low_full_reg;
    if (stat_end) stat_xnum_next = stat_wrap ? {XW{1'b0}} : stat_xnum_reg + 12'd1;
    if (stat_wrap) begin
      orbit_count_next    = orbit_count_step;
      orbit_low_full_next = orbit_count_reg[15:0] == 16'hFFFE;
    end
    if (lock_now) begin
      stat_phase_next     = 4'd2;
      stat_xnum_next      = {XW{1'b0}};
      orbit_count_next    = 32'd0;
      orbit_low_full_next = 1'b0;
    end else if (!locked_next) begin
      stat_phase_next     = {PW{1'b0}};
      stat_xnum_next      = {XW{1'b0}};
      orbit_count_next    = orbit_count_reg;
      orbit_low_full_next = orbit_low_full_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      stat_phase_reg <= {PW{1'b0}};
      stat_xnum_reg <= {XW{1'b0}};
      orbit_count_reg <= 32'd0;
      orbit_low_full_reg <= 1'b0;
    end else begin
      stat_phase_reg <= stat_phase_next;
      stat_xnum_reg <= stat_xnum_next;
      orbit_count_reg <= orbit_count_next;
      orbit_low_full_reg <= orbit_low_full_next;
    end
  end

  // Measure latency
  reg  [    LW-1:0] stamp_reg;
  reg  [RING_W-1:0] ring_wr_reg;
  reg  [RING_W-1:0] ring_rd_reg;
  reg  [       2:0] ring_count_reg;
  wire              ring_push = issue_reg & (phase_reg == PHASE_TRAILER);
  wire              ring_pop = s_out_first & (ring_count_reg != 3'd0);
  wire              ring_full = ring_count_reg == RING_FULL;
  wire              ring_drop = ring_push & ~ring_pop & ring_full;

  always @(posedge clk) begin
    if (!rst_n) begin
      stamp_reg      <= {LW{1'b0}};
      ring_wr_reg    <= {RING_W{1'b0}};
      ring_rd_reg    <= {RING_W{1'b0}};
      ring_count_reg <= 3'd0;
    end else begin
      stamp_reg <= stamp_reg + 8'd1;
      if (ring_push) ring_wr_reg <= ring_wr_reg + 2'd1;
      if (ring_pop | ring_drop) ring_rd_reg <= ring_rd_reg + 2'd1;
      if (ring_push & ~ring_pop & ~ring_full) ring_count_reg <= ring_count_reg + 3'd1;
      else if (ring_pop & ~ring_push) ring_count_reg <= ring_count_reg - 3'd1;
    end
  end

  // Keep start times of crossings in flight
  reg [LW-1:0] ring_stamp_reg[0:RING-1];
  reg [XW-1:0] ring_xnum_reg [0:RING-1];

  always @(posedge clk) begin
    if (ring_push) begin
      ring_stamp_reg[ring_wr_reg] <= stamp_reg;
      ring_xnum_reg[ring_wr_reg]  <= xnum_reg;
    end
  end

  // Time the frame that leaves
  reg meas_valid_reg;
  reg [LW-1:0] meas_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      meas_valid_reg <= 1'b0;
      meas_reg       <= {LW{1'b0}};
    end else begin
      meas_valid_reg <= ring_pop & (s_out_data == ring_xnum_reg[ring_rd_reg]);
      if (ring_pop) meas_reg <= stamp_reg - ring_stamp_reg[ring_rd_reg];
    end
  end

  // Keep last, minimum and maximum
  // A clear restarts from the reset values, and a measurement in the same
  // clock is applied on top of them.
  reg [LW-1:0] lat_last_reg;
  reg [LW-1:0] lat_min_reg;
  reg [LW-1:0] lat_max_reg;
  reg lat_valid_reg;
  wire [LW-1:0] base_min = s_lat_clear ? {LW{1'b1}} : lat_min_reg;
  wire [LW-1:0] base_max = s_lat_clear ? {LW{1'b0}} : lat_max_reg;
  wire [LW:0] min_diff = {1'b0, meas_reg} - {1'b0, base_min};
  wire [LW:0] max_diff = {1'b0, base_max} - {1'b0, meas_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      lat_last_reg  <= {LW{1'b0}};
      lat_min_reg   <= {LW{1'b1}};
      lat_max_reg   <= {LW{1'b0}};
      lat_valid_reg <= 1'b0;
    end else if (meas_valid_reg) begin
      lat_last_reg  <= meas_reg;
      lat_min_reg   <= min_diff[LW] ? meas_reg : base_min;
      lat_max_reg   <= max_diff[LW] ? meas_reg : base_max;
      lat_valid_reg <= 1'b1;
    end else if (s_lat_clear) begin
      lat_last_reg  <= {LW{1'b0}};
      lat_min_reg   <= {LW{1'b1}};
      lat_max_reg   <= {LW{1'b0}};
      lat_valid_reg <= 1'b0;
    end
  end

  // Drive outputs
  // Search and flush add the registered marker for the locking clock only,
  // because that clock's word is already in the receivers' input register.
  assign m_rx_phase     = phase_reg;
  assign m_rx_xnum      = xnum_reg;
  assign m_rx_search    = issue_reg | lock_now;
  assign m_rx_flush     = lock_now;
  assign m_rx_drain_end = drain_end_reg;
  assign m_tok          = tok_reg;
  assign m_locked       = state_reg[0];
  assign m_resyncing    = resyncing_reg;
  assign m_swap_pending = pending_reg;
  assign m_swap_busy    = busy_reg;
  assign m_xnum         = stat_xnum_reg;
  assign m_phase        = stat_phase_reg;
  assign m_orbit_count  = orbit_count_reg;
  assign m_lat_last     = lat_last_reg;
  assign m_lat_min      = lat_min_reg;
  assign m_lat_max      = lat_max_reg;
  assign m_lat_valid    = lat_valid_reg;
  assign m_marker_error = marker_error_reg;

endmodule
