// Merger register checker
`include "sfj_merge_defs.vh"

module sfj_merge_csr_chk (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                s_apb_psel,
    input logic                                s_apb_penable,
    input logic                                s_apb_pwrite,
    input logic [         `SFM_APB_ADDR_W-1:2] s_apb_paddr,
    input logic [            `SFM_DELAY_W-1:0] s_apb_pwdata,
    input logic                                s_apb_pstrb,
    input logic                                s_apb_pready,
    input logic [                        31:0] s_apb_prdata,
    input logic                                s_apb_pslverr,
    input logic                                s_status_valid,
    input logic [              `SFM_PORTS-1:0] s_status_present,
    input logic [              `SFM_PORTS-1:0] s_status_excluded,
    input logic [              `SFM_PORTS-1:0] s_status_bad,
    input logic [              `SFM_PORTS-1:0] s_status_halo,
    input logic [             `SFM_XNUM_W-1:0] s_status_xnum,
    input logic [              `SFM_PORTS-1:0] s_status_offset_valid,
    input logic [`SFM_PORTS*`SFM_OFFSET_W-1:0] s_status_offset,
    input logic [              `SFM_PORTS-1:0] s_status_clu_present,
    input logic [              `SFM_PORTS-1:0] s_status_clu_excluded,
    input logic [              `SFM_PORTS-1:0] s_status_clu_bad,
    input logic [           `SFM_DELAYS_W-1:0] m_cfg_delay,
    input logic                                write_ok,
    input logic                                clear,
    input logic [                        31:0] status,
    input logic [                        31:0] clu_status,
    input logic [`SFM_PORTS*`SFM_OFFSET_W-1:0] offsets,
    input logic [ 3*`SFM_PORTS*`SFM_CNT_W-1:0] counts,
    input logic [ 3*`SFM_PORTS*`SFM_CNT_W-1:0] clu_counts
);

  localparam int PORTS = `SFM_PORTS;
  localparam int CNT_W = `SFM_CNT_W;
  localparam int OFFSET_W = `SFM_OFFSET_W;
  localparam int DELAY_W = `SFM_DELAY_W;
  localparam int COUNTERS = 6 * PORTS;
  localparam int CLU_STATUS_W = 3 * PORTS;
  localparam logic [CNT_W-1:0] COUNT_MAX = '1;
  localparam logic [`SFM_APB_ADDR_W-1:2] WORD_CTRL = 14'h0001;
  localparam logic [`SFM_APB_ADDR_W-1:4] GROUP_DELAY = 12'h001;

  wire setup = s_apb_psel && !s_apb_penable;
  wire access = s_apb_psel && s_apb_penable;
  wire ctrl_clear_write = write_ok && s_apb_paddr == WORD_CTRL && s_apb_pstrb && s_apb_pwdata[0];
  wire delay_write = write_ok && s_apb_paddr[`SFM_APB_ADDR_W-1:4] == GROUP_DELAY && s_apb_pstrb;

  // Track the clocks since reset
  // An update depends on the status pulse three clocks earlier, so the
  // checks that look back that far wait for three clocks out of reset.
  logic [2:0] run_clocks;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_clocks <= 3'd0;
    end else if (run_clocks != 3'd4) begin
      run_clocks <= run_clocks + 3'd1;
    end
  end

  wire  rst_n_past = run_clocks != 3'd0;

  // Hold off checks in reset and in the first clock after it
  // quiet_n changes at the falling edge, so every simulator reads the same
  // value at the rising edge, whichever order it updates the inputs in.
  logic quiet_n;
  always_ff @(negedge clk) quiet_n <= rst_n && rst_n_past;
  wire settled = run_clocks >= 3'd3;

  // Line up the counters by their offset in the map
  wire [COUNTERS*CNT_W-1:0] all_counts = {clu_counts, counts};

  // Delay the slot status to the clock after its update
  // The pulse comes in S+14 and the registers change at the edge that ends
  // S+16, so they show the slot from S+17, three clocks after the pulse.
  localparam int FIELDS_W = `SFM_XNUM_W + 5 * PORTS + PORTS * OFFSET_W;
  logic [2:0] pulse_age;
  logic [FIELDS_W-1:0] fields_age[3];
  always_ff @(posedge clk) begin
    pulse_age <= {pulse_age[1:0], s_status_valid};
    fields_age[0] <= {
      s_status_xnum,
      s_status_halo,
      s_status_bad,
      s_status_excluded,
      s_status_present,
      s_status_offset_valid,
      s_status_offset
    };
    fields_age[1] <= fields_age[0];
    fields_age[2] <= fields_age[1];
  end

  logic [CLU_STATUS_W-1:0] clu_fields_age[3];
  always_ff @(posedge clk) begin
    clu_fields_age[0] <= {s_status_clu_bad, s_status_clu_excluded, s_status_clu_present};
    clu_fields_age[1] <= clu_fields_age[0];
    clu_fields_age[2] <= clu_fields_age[1];
  end

  wire updated = settled && pulse_age[2];
  wire [`SFM_XNUM_W+4*PORTS-1:0] slot_status = fields_age[2][FIELDS_W-1:PORTS+PORTS*OFFSET_W];
  wire [PORTS-1:0] slot_present = fields_age[2][PORTS+PORTS*OFFSET_W+:PORTS];
  wire [PORTS-1:0] slot_excluded = fields_age[2][2*PORTS+PORTS*OFFSET_W+:PORTS];
  wire [PORTS-1:0] slot_bad = fields_age[2][3*PORTS+PORTS*OFFSET_W+:PORTS];
  wire [PORTS-1:0] slot_offset_valid = fields_age[2][PORTS*OFFSET_W+:PORTS];
  wire [PORTS*OFFSET_W-1:0] slot_offset = fields_age[2][PORTS*OFFSET_W-1:0];
  wire [CLU_STATUS_W-1:0] slot_clu_status = clu_fields_age[2];
  wire [PORTS-1:0] slot_clu_present = slot_clu_status[0+:PORTS];
  wire [PORTS-1:0] slot_clu_excluded = slot_clu_status[PORTS+:PORTS];
  wire [PORTS-1:0] slot_clu_bad = slot_clu_status[2*PORTS+:PORTS];

  // Keep the values of the previous clock
  logic clear_prev;
  logic access_prev;
  logic setup_prev;
  logic setup_prev2;
  logic ctrl_clear_write_prev;
  logic [31:0] status_prev;
  logic [31:0] clu_status_prev;
  logic [PORTS*OFFSET_W-1:0] offsets_prev;
  logic [COUNTERS*CNT_W-1:0] counts_prev;
  always_ff @(posedge clk) begin
    clear_prev <= clear;
    access_prev <= access;
    setup_prev <= setup;
    setup_prev2 <= setup_prev;
    ctrl_clear_write_prev <= ctrl_clear_write;
    status_prev <= status;
    clu_status_prev <= clu_status;
    offsets_prev <= offsets;
    counts_prev <= all_counts;
  end

  // Follow the transfer from its setup phase to its PREADY
  // An access phase in the first clock out of reset had its setup phase
  // before that clock, and the checks of a transfer skip it.
  logic open;
  always_ff @(posedge clk) begin
    if (!rst_n) open <= 1'b0;
    else if (setup) open <= 1'b1;
    else if (s_apb_pready) open <= 1'b0;
  end

  wire  held = rst_n && !rst_n_past && access;
  logic held_prev;
  always_ff @(posedge clk) held_prev <= held;

  // APB handshake
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_apb_pready)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_wait_in_decision :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) setup |=> !s_apb_pready)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_one_wait_state :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) setup |=> !s_apb_pready ##1 s_apb_pready)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_ready_ends_transfer :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) s_apb_pready && open |-> access && access_prev && setup_prev2)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_no_ready_in_setup :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) setup |-> !s_apb_pready)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) s_apb_pslverr |-> s_apb_pready)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_data_with_ready :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) !s_apb_pready |-> s_apb_prdata == 32'd0)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_write_data_zero :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) s_apb_pready && s_apb_pwrite |-> s_apb_prdata == 32'd0)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_refused_read_zero :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) s_apb_pready && s_apb_pslverr |-> s_apb_prdata == 32'd0)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_write_on_completion :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) write_ok |-> s_apb_pready && s_apb_pwrite && !s_apb_pslverr)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_accepted_write_applied :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) s_apb_pready && s_apb_pwrite && !s_apb_pslverr |-> write_ok)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Access phase held through a reset
  a_held_answered :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
                   held ##1 rst_n |-> s_apb_pready && s_apb_pslverr && s_apb_prdata == 32'd0 && !write_ok)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_held_unchanged :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) held ##1 rst_n |=> !clear && $stable(
      m_cfg_delay
  ))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_ready_for_transfer :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) s_apb_pready |-> open || held_prev)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Model the answer of the setup address
  // Every register of the map is read from the unit's own registers here,
  // so the check covers the address decode and the read select.
  localparam logic [`SFM_APB_ADDR_W-1:8] PAGE_ZERO = '0;
  logic [31:0] map_word;
  logic map_readable;
  logic map_writable;
  always_comb begin
    map_word = '0;
    map_readable = 1'b0;
    map_writable = 1'b0;
    if (s_apb_paddr[`SFM_APB_ADDR_W-1:8] == PAGE_ZERO) begin
      case (s_apb_paddr[7:4])
        4'h0: begin
          map_readable = 1'b1;
          case (s_apb_paddr[3:2])
            2'd0: map_word = `SFM_ID;
            2'd1: map_writable = 1'b1;
            2'd2: map_word = status;
            default: map_word = clu_status;
          endcase
        end
        4'h1: begin
          map_readable = 1'b1;
          map_writable = 1'b1;
          map_word = 32'(m_cfg_delay[DELAY_W*int'(s_apb_paddr[3:2])+:DELAY_W]);
        end
        4'h2: begin
          map_readable = 1'b1;
          map_word = 32'(offsets[OFFSET_W*int'(s_apb_paddr[3:2])+:OFFSET_W]);
        end
        4'h4, 4'h5, 4'h6, 4'h7, 4'h8, 4'h9: begin
          map_readable = 1'b1;
          map_word = 32'(all_counts[CNT_W*(PORTS*(int'(s_apb_paddr[7:4])-4)+int'(s_apb_paddr[3:2]))+:CNT_W]);
        end
        default: ;
      endcase
    end
  end

  logic [31:0] expected_word;
  logic expected_error;
  always_ff @(posedge clk) begin
    if (setup) begin
      expected_word  <= map_word;
      expected_error <= !map_readable || (s_apb_pwrite && !map_writable);
    end
  end

  a_read_setup_word :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) s_apb_pready && !s_apb_pwrite && !s_apb_pslverr |->
                   s_apb_prdata == expected_word)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_error_by_map :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) s_apb_pready && open |-> s_apb_pslverr == expected_error)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Commands and configuration

  a_clear_from_write :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) clear == ctrl_clear_write_prev)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Follow the DELAY registers from the bus
  logic [`SFM_DELAYS_W-1:0] delay_model;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      delay_model <= '0;
    end else if (delay_write) begin
      delay_model[DELAY_W*int'(s_apb_paddr[3:2])+:DELAY_W] <= s_apb_pwdata;
    end
  end

  a_delay_follows_writes :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) m_cfg_delay == delay_model)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_delay_reset :
  assert property (@(posedge clk) !rst_n |=> m_cfg_delay == '0)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // STATUS takes the slot two clocks after its pulse
  a_status_updated :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) updated |-> status == {1'b1, 3'd0, slot_status})
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_status_kept :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) settled && !pulse_age[2] |-> status == status_prev)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // CLU_STATUS changes with STATUS alone, whatever CNT_CLEAR does
  a_clu_status_updated :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) updated |->
                   clu_status == {1'b1, {(31 - CLU_STATUS_W) {1'b0}}, slot_clu_status})
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_clu_status_kept :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) settled && !pulse_age[2] |-> clu_status == clu_status_prev)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_clu_status_reset :
  assert property (@(posedge clk) !rst_n |=> clu_status == '0)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Offsets take the slot or clear
  for (genvar port = 0; port < PORTS; port++) begin : g_offset
    wire [OFFSET_W-1:0] offset = offsets[OFFSET_W*port+:OFFSET_W];
    wire [OFFSET_W-1:0] offset_prev = offsets_prev[OFFSET_W*port+:OFFSET_W];
    wire taken = pulse_age[2] && slot_offset_valid[port];

    a_offset_taken :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) settled && taken |-> offset == slot_offset[OFFSET_W*port+:OFFSET_W])
    else sfj_chk_pkg::assertion_failed($sformatf("%m"));

    a_offset_cleared :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) settled && clear_prev && !taken |->
                     offset == '0)
    else sfj_chk_pkg::assertion_failed($sformatf("%m"));

    a_offset_kept :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) settled && !clear_prev && !taken |->
                     offset == offset_prev)
    else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  end

  // Counters count the slot two clocks after its pulse, saturate and clear
  // A count is 16 bits wide, so going past 65535 shows as a wrap to 0, which
  // a_count_step and a_count_saturates refuse unless a clear came first.
  wire [COUNTERS-1:0] slot_events = {
    slot_clu_bad, slot_clu_excluded, ~slot_clu_present, slot_bad, slot_excluded, ~slot_present
  };

  for (genvar counter = 0; counter < COUNTERS; counter++) begin : g_counter
    wire [CNT_W-1:0] count = all_counts[CNT_W*counter+:CNT_W];
    wire [CNT_W-1:0] count_prev = counts_prev[CNT_W*counter+:CNT_W];
    wire counted = pulse_age[2] && slot_events[counter];

    a_count_step :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) !clear_prev |-> count == count_prev || {1'b0, count} == {1'b0, count_prev} + 1'b1)
    else sfj_chk_pkg::assertion_failed($sformatf("%m"));

    a_count_saturates :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) !clear_prev && count_prev == COUNT_MAX |-> count == COUNT_MAX)
    else sfj_chk_pkg::assertion_failed($sformatf("%m"));

    a_count_only_on_update :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) settled && !clear_prev && !counted |-> count == count_prev)
    else sfj_chk_pkg::assertion_failed($sformatf("%m"));

    a_count_on_update :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) settled && !clear_prev && counted && count_prev != COUNT_MAX |-> count == count_prev + 1'b1)
    else sfj_chk_pkg::assertion_failed($sformatf("%m"));

    a_count_clear :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) settled && clear_prev |-> count == {{(CNT_W - 1) {1'b0}}, counted})
    else sfj_chk_pkg::assertion_failed($sformatf("%m"));

    a_count_reset :
    assert property (@(posedge clk) !rst_n |=> count == '0)
    else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  end

endmodule

bind sfj_merge_csr sfj_merge_csr_chk u_sfj_merge_csr_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .s_apb_psel           (s_apb_psel),
    .s_apb_penable        (s_apb_penable),
    .s_apb_pwrite         (s_apb_pwrite),
    .s_apb_paddr          (s_apb_paddr[`SFM_APB_ADDR_W-1:2]),
    .s_apb_pwdata         (s_apb_pwdata[`SFM_DELAY_W-1:0]),
    .s_apb_pstrb          (s_apb_pstrb[0]),
    .s_apb_pready         (s_apb_pready),
    .s_apb_prdata         (s_apb_prdata),
    .s_apb_pslverr        (s_apb_pslverr),
    .s_status_valid       (s_status_valid),
    .s_status_present     (s_status_present),
    .s_status_excluded    (s_status_excluded),
    .s_status_bad         (s_status_bad),
    .s_status_halo        (s_status_halo),
    .s_status_xnum        (s_status_xnum),
    .s_status_offset_valid(s_status_offset_valid),
    .s_status_offset      (s_status_offset),
    .s_status_clu_present (s_status_clu_present),
    .s_status_clu_excluded(s_status_clu_excluded),
    .s_status_clu_bad     (s_status_clu_bad),
    .m_cfg_delay          (m_cfg_delay),
    .write_ok             (write_ok_reg),
    .clear                (clear_reg),
    .status               ({status_ran_reg, 3'd0, status_reg}),
    .clu_status           ({status_ran_reg, {(31 - 3 * `SFM_PORTS) {1'b0}}, clu_status_reg}),
    .offsets              (offset_reg),
    .counts               ({bad_count_reg, excluded_count_reg, absent_count_reg}),
    .clu_counts           ({clu_bad_count_reg, clu_excluded_count_reg, clu_absent_count_reg})
);
