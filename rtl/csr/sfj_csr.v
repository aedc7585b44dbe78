// Control and status registers
`include "sfj_defs.vh"

// Waive the unused APB4 protection port
// PPROT carries no meaning for this block. The formatter cannot parse a
// pragma inside the port list, so the waiver spans the module.
// verilog_format: off
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-port"
// verilog_format: on

module sfj_csr (
    input  wire                                   clk,
    input  wire                                   rst_n,
    input  wire                                   s_apb_psel,
    input  wire                                   s_apb_penable,
    input  wire                                   s_apb_pwrite,
    input  wire [            `SFJ_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [                           31:0] s_apb_pwdata,
    input  wire [                            3:0] s_apb_pstrb,
    input  wire [                            2:0] s_apb_pprot,
    output wire                                   s_apb_pready,
    output wire [                           31:0] s_apb_prdata,
    output wire                                   s_apb_pslverr,
    output wire [                  `SFJ_ET_W-1:0] m_cfg_noise,
    output wire [                  `SFJ_ET_W-1:0] m_cfg_cap,
    output wire [       `SFJ_SIZES*`SFJ_ET_W-1:0] m_cfg_seed,
    output wire [   `SFJ_SIZES*`SFJ_JET_ET_W-1:0] m_cfg_sum_thr,
    output wire [`SFJ_CNT_THRS*`SFJ_JET_ET_W-1:0] m_cfg_cnt_thr,
    output wire [      `SFJ_EDGES*`SFJ_SUM_W-1:0] m_cfg_edge,
    output wire [             `SFJ_MASK_BITS-1:0] m_cfg_mask,
    output wire [     `SFJ_COEFS*`SFJ_COEF_W-1:0] m_cfg_coef,
    output wire [           `SFJ_MHT_TABLE_W-1:0] m_cfg_mht_cos,
    output wire [           `SFJ_MHT_TABLE_W-1:0] m_cfg_mht_sin,
    output wire [             `SFJ_HEIGHTS_W-1:0] m_cfg_height,
    output wire [                  `SFJ_ET_W-1:0] m_cfg_noise_em,
    output wire [                  `SFJ_ET_W-1:0] m_cfg_noise_had,
    output wire [             `SFJ_CLU_ROI_W-1:0] m_cfg_roi_thr,
    output wire [              `SFJ_EG_THR_W-1:0] m_cfg_eg_thr,
    output wire [         `SFJ_EG_HAD_VETO_W-1:0] m_cfg_eg_had_veto,
    output wire [                 `SFJ_ISO_W-1:0] m_cfg_eg_em_iso,
    output wire [                 `SFJ_ISO_W-1:0] m_cfg_eg_had_iso,
    output wire [              `SFJ_CLU_TC_W-1:0] m_cfg_tau_thr,
    output wire [                 `SFJ_ISO_W-1:0] m_cfg_tau_em_iso,
    output wire                                   m_swap_req,
    output wire                                   m_resync,
    output wire                                   m_lat_clear,
    output wire [                `SFJ_XNUM_W-1:0] m_orbit_len,
    input  wire                                   s_locked,
    input  wire                                   s_resyncing,
    input  wire                                   s_swap_pending,
    input  wire                                   s_swap_busy,
    input  wire [                `SFJ_XNUM_W-1:0] s_xnum,
    input  wire [               `SFJ_PHASE_W-1:0] s_phase,
    input  wire [                           31:0] s_orbit_count,
    input  wire [                            7:0] s_lat_last,
    input  wire [                            7:0] s_lat_min,
    input  wire [                            7:0] s_lat_max,
    input  wire                                   s_lat_valid,
    input  wire                                   s_marker_error,
    input  wire                                   s_flags_valid,
    input  wire [                 `SFJ_LANES-1:0] s_flags_miss,
    input  wire [                 `SFJ_LANES-1:0] s_flags_mism,
    input  wire [                 `SFJ_LANES-1:0] s_flags_crc,
    input  wire [                 `SFJ_TOK_W-1:0] s_tok,
    output wire                                   m_spy_rec,
    output wire [                            2:0] m_spy_slot,
    input  wire [                `SFJ_BEAT_W-1:0] s_spy_in_data,
    input  wire                                   s_spy_in_valid,
    input  wire [                            3:0] s_spy_in_beat,
    input  wire [               2*`SFJ_OUT_W-1:0] s_spy_out_data,
    input  wire                                   s_spy_out_valid,
    input  wire [                            3:0] s_spy_out_beat,
    input  wire                                   s_spy_out_rec,
    input  wire [                            2:0] s_spy_out_slot,
    output wire [                `SFJ_BEAT_W-1:0] m_play_data,
    output wire                                   m_play_valid
);

  localparam integer ADDR_W = `SFJ_APB_ADDR_W;
  localparam integer WORD_ADDR_W = ADDR_W - 2;
  localparam integer XNUM_W = `SFJ_XNUM_W;
  localparam [31:0] ID_VALUE = 32'h53464A04;

  // Word addresses of the control block
  localparam [WORD_ADDR_W-1:0] ADDR_ID = 14'h0000;
  localparam [WORD_ADDR_W-1:0] ADDR_CTRL = 14'h0001;
  localparam [WORD_ADDR_W-1:0] ADDR_STATUS = 14'h0002;
  localparam [WORD_ADDR_W-1:0] ADDR_ORBIT_LEN = 14'h0003;
  localparam [WORD_ADDR_W-1:0] ADDR_CROSSING = 14'h0004;
  localparam [WORD_ADDR_W-1:0] ADDR_ORBIT_COUNT = 14'h0005;
  localparam [WORD_ADDR_W-1:0] ADDR_LATENCY = 14'h0006;

  // CTRL fields
  localparam integer CTRL_SWAP_REQ = 0;
  localparam integer CTRL_RESYNC = 1;
  localparam integer CTRL_LAT_CLEAR = 2;
  localparam integer CTRL_CNT_CLEAR = 3;

  reg pready_reg;
  reg [31:0] prdata_reg;
  reg pslverr_reg;
  reg write_ok_reg;
  reg decision_reg;
  reg open_reg;
  reg [WORD_ADDR_W-1:0] access_addr_reg;
  // The shadow registers decode their own copy of the address, marked keep,
  // because the one copy fanned out to every select and read term of the
  // block and its read path missed the clock in the whole instance.
  (* keep *) reg [WORD_ADDR_W-1:0] cfg_addr_reg;
  reg access_write_reg;
  reg [31:0] wdata_reg;
  reg [3:0] wstrb_reg;
  reg [XNUM_W-1:0] orbit_len_reg;
  reg swap_req_reg;
  reg resync_reg;
  reg lat_clear_reg;
  reg cnt_clear_reg;

  reg pready_next;
  reg [31:0] prdata_next;
  reg pslverr_next;
  reg write_ok_next;

  reg ctrl_hit;
  reg ctrl_refuse;

  // TTC status of the setup phase
  reg [3:0] status_reg;
  reg [XNUM_W-1:0] xnum_reg;
  reg [`SFJ_PHASE_W-1:0] phase_reg;
  reg [31:0] orbit_count_reg;
  reg [23:0] latency_reg;
  reg latency_valid_reg;

  wire cfg_hit;
  wire cfg_refuse;
  wire [31:0] cfg_rdata;
  wire cnt_hit;
  wire cnt_refuse;
  wire [31:0] cnt_rdata;
  wire spy_hit;
  wire spy_refuse;
  wire spy_mem;
  wire spy_busy;
  wire [31:0] spy_rdata;
  wire spy_mem_done;
  wire [31:0] spy_mem_rdata;
  wire [31:0] read_data;

  wire setup = s_apb_psel & ~s_apb_penable;

  // Find an access phase whose setup phase a reset cleared
  // The master holds such an access until PREADY, so it is answered with an
  // error in the next clock. It never reaches the decision flag, because its
  // copies were not taken.
  wire held_access = s_apb_psel & s_apb_penable & ~open_reg;

  // Mark a transfer open from its setup phase until its PREADY
  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg <= 1'b0;
    end else if (setup | held_access) begin
      open_reg <= 1'b1;
    end else if (pready_reg) begin
      open_reg <= 1'b0;
    end
  end

  // Copy the transfer in the setup clock
  // The APB inputs arrive late in the clock, so they reach nothing but
  // these copies, the decision flag, the open mark and the answer to a held
  // access. APB holds them through the access phase, so the copies equal
  // the bus until the transfer completes.
  always @(posedge clk) begin
    if (!rst_n) begin
      decision_reg     <= 1'b0;
      access_addr_reg  <= {WORD_ADDR_W{1'b0}};
      cfg_addr_reg     <= {WORD_ADDR_W{1'b0}};
      access_write_reg <= 1'b0;
    end else begin
      decision_reg <= setup;
      if (setup) begin
        access_addr_reg  <= s_apb_paddr[ADDR_W-1:2];
        cfg_addr_reg     <= s_apb_paddr[ADDR_W-1:2];
        access_write_reg <= s_apb_pwrite;
      end
    end
  end

  always @(posedge clk) begin
    if (setup) begin
      wdata_reg <= s_apb_pwdata;
      wstrb_reg <= s_apb_pstrb;
    end
  end

  // Expand byte strobes to bit masks
  function automatic [31:0] strobe_mask;
    input [3:0] strobe;
    begin
      strobe_mask = {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
    end
  endfunction

  wire [31:0] write_mask = strobe_mask(wstrb_reg);

  // Apply an accepted write in the clock it completes
  wire write_apply = write_ok_reg;

  // Merge ORBIT_LEN bytes
  wire [XNUM_W-1:0] orbit_len_merged = (orbit_len_reg & ~write_mask[XNUM_W-1:0]) |
                                       (wdata_reg[XNUM_W-1:0] & write_mask[XNUM_W-1:0]);

  // Decode the control block
  always @* begin
    ctrl_hit    = 1'b1;
    ctrl_refuse = 1'b0;
    case (access_addr_reg)
      ADDR_ID: begin
        ctrl_refuse = access_write_reg;
      end
      ADDR_CTRL: begin
        ctrl_refuse = 1'b0;
      end
      ADDR_STATUS: begin
        ctrl_refuse = access_write_reg;
      end
      ADDR_ORBIT_LEN: begin
        ctrl_refuse = access_write_reg & (orbit_len_merged == {XNUM_W{1'b0}});
      end
      ADDR_CROSSING: begin
        ctrl_refuse = access_write_reg;
      end
      ADDR_ORBIT_COUNT: begin
        ctrl_refuse = access_write_reg;
      end
      ADDR_LATENCY: begin
        ctrl_refuse = access_write_reg;
      end
      default: begin
        ctrl_hit = 1'b0;
      end
    endcase
  end

  // Combine the blocks
  wire hit = ctrl_hit | cfg_hit | cnt_hit | spy_hit;
  wire refuse = ctrl_refuse | cfg_refuse | cnt_refuse | spy_refuse;
  wire error = ~hit | refuse;

  // Start a spy memory access in the decision clock
  // Spy memory addresses belong to no other block, so their hit and
  // refusal come from the spy alone.
  wire mem_start = decision_reg & spy_mem & ~spy_busy;

  // Answer a decided access in the next clock, a memory when its data is back
  wire respond = decision_reg & ~mem_start;

  always @* begin
    pready_next   = 1'b0;
    pslverr_next  = 1'b0;
    prdata_next   = 32'd0;
    write_ok_next = 1'b0;
    if (respond) begin
      pready_next   = 1'b1;
      pslverr_next  = error;
      write_ok_next = access_write_reg & ~error;
      if (!access_write_reg) begin
        prdata_next = read_data;
      end
    end else if (spy_mem_done) begin
      pready_next = 1'b1;
      if (!access_write_reg) begin
        prdata_next = spy_mem_rdata;
      end
    end
  end

  // Register the answer
  // A held access has no decision and no memory access in flight, so the
  // read data and the write stay zero for it without a gate.
  always @(posedge clk) begin
    if (!rst_n) begin
      pready_reg   <= 1'b0;
      pslverr_reg  <= 1'b0;
      prdata_reg   <= 32'd0;
      write_ok_reg <= 1'b0;
    end else begin
      pready_reg   <= pready_next | held_access;
      pslverr_reg  <= pslverr_next | held_access;
      prdata_reg   <= prdata_next;
      write_ok_reg <= write_ok_next;
    end
  end

  // Hold the TTC status of the setup phase
  always @(posedge clk) begin
    status_reg        <= {s_swap_busy, s_swap_pending, s_resyncing, s_locked};
    xnum_reg          <= s_xnum;
    phase_reg         <= s_phase;
    orbit_count_reg   <= s_orbit_count;
    latency_reg       <= {s_lat_max, s_lat_min, s_lat_last};
    latency_valid_reg <= s_lat_valid;
  end

  // Read the control block in the decision clock
  reg [31:0] ctrl_rdata;
  always @* begin
    case (access_addr_reg)
      ADDR_ID:          ctrl_rdata = ID_VALUE;
      ADDR_STATUS:      ctrl_rdata = {28'd0, status_reg};
      ADDR_ORBIT_LEN:   ctrl_rdata = {{(32 - XNUM_W) {1'b0}}, orbit_len_reg};
      ADDR_CROSSING:    ctrl_rdata = {12'd0, phase_reg, 4'd0, xnum_reg};
      ADDR_ORBIT_COUNT: ctrl_rdata = orbit_count_reg;
      ADDR_LATENCY:     ctrl_rdata = {latency_valid_reg, 7'd0, latency_reg};
      default:          ctrl_rdata = 32'd0;
    endcase
  end

  // Select the read word in the decision clock
  // The values are those of the setup clock, because status is copied in
  // that clock and the counters run a clock late. Every block decodes the
  // full address and returns zero for a word it does not map, and a refused
  // spy memory read selects no register, so a refused read is zero without
  // a gate. The refusal decode stays out of the read path that way.
  assign read_data = ctrl_rdata | cfg_rdata | cnt_rdata | spy_rdata;

  // Write ORBIT_LEN
  always @(posedge clk) begin
    if (!rst_n) begin
      orbit_len_reg <= `SFJ_ORBIT_LEN_DEFAULT;
    end else if (write_apply && access_addr_reg == ADDR_ORBIT_LEN) begin
      orbit_len_reg <= orbit_len_merged;
    end
  end

  // Pulse CTRL commands
  wire ctrl_act = write_apply & (access_addr_reg == ADDR_CTRL) & wstrb_reg[0];

  always @(posedge clk) begin
    if (!rst_n) begin
      swap_req_reg  <= 1'b0;
      resync_reg    <= 1'b0;
      lat_clear_reg <= 1'b0;
      cnt_clear_reg <= 1'b0;
    end else begin
      swap_req_reg  <= ctrl_act & wdata_reg[CTRL_SWAP_REQ];
      resync_reg    <= ctrl_act & wdata_reg[CTRL_RESYNC];
      lat_clear_reg <= ctrl_act & wdata_reg[CTRL_LAT_CLEAR];
      cnt_clear_reg <= ctrl_act & wdata_reg[CTRL_CNT_CLEAR];
    end
  end

  sfj_csr_cfg u_cfg (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_word_addr      (cfg_addr_reg),
      .s_write          (access_write_reg),
      .s_write_apply    (write_apply),
      .s_wdata          (wdata_reg),
      .s_wmask          (write_mask),
      .s_swap_busy      (s_swap_busy),
      .m_hit            (cfg_hit),
      .m_refuse         (cfg_refuse),
      .m_rdata          (cfg_rdata),
      .m_cfg_noise      (m_cfg_noise),
      .m_cfg_cap        (m_cfg_cap),
      .m_cfg_seed       (m_cfg_seed),
      .m_cfg_sum_thr    (m_cfg_sum_thr),
      .m_cfg_cnt_thr    (m_cfg_cnt_thr),
      .m_cfg_edge       (m_cfg_edge),
      .m_cfg_mask       (m_cfg_mask),
      .m_cfg_coef       (m_cfg_coef),
      .m_cfg_mht_cos    (m_cfg_mht_cos),
      .m_cfg_mht_sin    (m_cfg_mht_sin),
      .m_cfg_height     (m_cfg_height),
      .m_cfg_noise_em   (m_cfg_noise_em),
      .m_cfg_noise_had  (m_cfg_noise_had),
      .m_cfg_roi_thr    (m_cfg_roi_thr),
      .m_cfg_eg_thr     (m_cfg_eg_thr),
      .m_cfg_eg_had_veto(m_cfg_eg_had_veto),
      .m_cfg_eg_em_iso  (m_cfg_eg_em_iso),
      .m_cfg_eg_had_iso (m_cfg_eg_had_iso),
      .m_cfg_tau_thr    (m_cfg_tau_thr),
      .m_cfg_tau_em_iso (m_cfg_tau_em_iso)
  );

  sfj_csr_cnt u_cnt (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_word_addr   (access_addr_reg),
      .s_write       (access_write_reg),
      .s_access_addr (access_addr_reg),
      .s_clear       (cnt_clear_reg),
      .s_marker_error(s_marker_error),
      .s_flags_valid (s_flags_valid),
      .s_flags_miss  (s_flags_miss),
      .s_flags_mism  (s_flags_mism),
      .s_flags_crc   (s_flags_crc),
      .m_hit         (cnt_hit),
      .m_refuse      (cnt_refuse),
      .m_rdata       (cnt_rdata)
  );

  sfj_csr_spy u_spy (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_word_addr    (access_addr_reg),
      .s_write        (access_write_reg),
      .s_write_apply  (write_apply),
      .s_setup_command(wdata_reg[2:0] & write_mask[2:0]),
      .s_wdata        (wdata_reg),
      .s_wmask        (write_mask),
      .s_mem_start    (mem_start),
      .m_hit          (spy_hit),
      .m_refuse       (spy_refuse),
      .m_mem          (spy_mem),
      .m_busy         (spy_busy),
      .m_rdata        (spy_rdata),
      .m_mem_done     (spy_mem_done),
      .m_mem_rdata    (spy_mem_rdata),
      .s_locked       (s_locked),
      .s_xnum         (s_xnum),
      .s_phase        (s_phase),
      .s_tok          (s_tok),
      .s_flags_valid  (s_flags_valid),
      .s_flags_miss   (s_flags_miss),
      .s_flags_mism   (s_flags_mism),
      .s_flags_crc    (s_flags_crc),
      .s_spy_in_data  (s_spy_in_data),
      .s_spy_in_valid (s_spy_in_valid),
      .s_spy_in_beat  (s_spy_in_beat),
      .s_spy_out_data (s_spy_out_data),
      .s_spy_out_valid(s_spy_out_valid),
      .s_spy_out_beat (s_spy_out_beat),
      .s_spy_out_rec  (s_spy_out_rec),
      .s_spy_out_slot (s_spy_out_slot),
      .m_spy_rec      (m_spy_rec),
      .m_spy_slot     (m_spy_slot),
      .m_play_data    (m_play_data),
      .m_play_valid   (m_play_valid)
  );

  // Gate ready with the reset input so that an access phase in the first
  // reset clock does not complete, because the write it carries is dropped
  assign s_apb_pready  = pready_reg & rst_n;
  assign s_apb_prdata  = prdata_reg;
  assign s_apb_pslverr = pslverr_reg;
  assign m_swap_req    = swap_req_reg;
  assign m_resync      = resync_reg;
  assign m_lat_clear   = lat_clear_reg;
  assign m_orbit_len   = orbit_len_reg;

endmodule

// verilog_format: off
`pragma diagnostic pop
// verilog_format: on
