// Register block checker
`include "sfj_defs.vh"

module sfj_csr_chk #(
    parameter int COUNTERS = 3 * `SFJ_LANES + 1,
    parameter int COUNT_W  = 16
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          s_apb_psel,
    input logic                          s_apb_penable,
    input logic                          s_apb_pwrite,
    input logic [   `SFJ_APB_ADDR_W-1:2] s_apb_paddr,
    input logic [                  31:0] s_apb_pwdata,
    input logic [                   3:0] s_apb_pstrb,
    input logic                          s_apb_pready,
    input logic                          s_apb_pslverr,
    input logic [                  31:0] s_apb_prdata,
    input logic [                  31:0] prdata_reg,
    input logic [                  31:0] read_data,
    input logic                          write_apply,
    input logic [   `SFJ_APB_ADDR_W-1:2] copy_addr,
    input logic                          copy_write,
    input logic [                  31:0] copy_wdata,
    input logic [                   3:0] copy_wstrb,
    input logic                          m_swap_req,
    input logic                          m_resync,
    input logic                          m_lat_clear,
    input logic                          s_swap_busy,
    input logic [    `SFJ_HEIGHTS_W-1:0] m_cfg_height,
    input logic [         `SFJ_ET_W-1:0] m_cfg_noise_em,
    input logic [         `SFJ_ET_W-1:0] m_cfg_noise_had,
    input logic [    `SFJ_CLU_ROI_W-1:0] m_cfg_roi_thr,
    input logic [     `SFJ_EG_THR_W-1:0] m_cfg_eg_thr,
    input logic [`SFJ_EG_HAD_VETO_W-1:0] m_cfg_eg_had_veto,
    input logic [        `SFJ_ISO_W-1:0] m_cfg_eg_em_iso,
    input logic [        `SFJ_ISO_W-1:0] m_cfg_eg_had_iso,
    input logic [     `SFJ_CLU_TC_W-1:0] m_cfg_tau_thr,
    input logic [        `SFJ_ISO_W-1:0] m_cfg_tau_em_iso,
    input logic                          cnt_clear,
    input logic [  COUNTERS*COUNT_W-1:0] counts,
    input logic                          s_marker_error,
    input logic [        `SFJ_LANES-1:0] s_flags_miss,
    input logic [        `SFJ_LANES-1:0] s_flags_mism,
    input logic [        `SFJ_LANES-1:0] s_flags_crc,
    input logic                          s_flags_valid,
    input logic                          tok_valid,
    input logic                          tok_first,
    input logic [                   3:0] tok_slot,
    input logic                          s_spy_in_valid,
    input logic [                   3:0] s_spy_in_beat,
    input logic                          m_spy_rec,
    input logic [                   1:0] spy_state,
    input logic                          m_play_valid,
    input logic                          ram_capture,
    input logic                          ram_output,
    input logic                          ram_play,
    input logic                          ram_apb_read,
    input logic                          ram_apb_write,
    input logic                          ram_apb_out,
    input logic [                   6:0] ram_apb_row,
    input logic [                   6:0] ram_apb_word
);

  // Hold off checks in the last clock of a reset
  // disable iff reads rst_n after the clock edge, so an attempt that starts
  // in the last reset clock would see state that the reset has just cleared.
  logic rst_n_past;
  always_ff @(posedge clk) rst_n_past <= rst_n;

  localparam logic [1:0] ST_ARMED = 2'd1;
  localparam logic [1:0] ST_TRIGGERED = 2'd2;
  localparam int FLAGS_DELAY = 12;

  // Delay first tokens to the clock of their lane flags
  logic [FLAGS_DELAY-1:0] first_delay;
  always_ff @(posedge clk) begin
    first_delay <= {first_delay[FLAGS_DELAY-2:0], tok_valid & tok_first};
  end

  // APB handshake
  a_no_ready_after_reset :
  assert property (@(posedge clk) !rst_n |=> !s_apb_pready)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) s_apb_pslverr |-> s_apb_pready)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
                   s_apb_pready |-> s_apb_psel && s_apb_penable)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_ready_one_clock :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) s_apb_pready |=> !s_apb_pready)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_data_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) !s_apb_pready |-> s_apb_prdata == 32'd0)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_write_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) write_apply |-> s_apb_pready)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_wait_states :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
                   s_apb_psel && s_apb_penable && !s_apb_pready |-> ##[1:3] s_apb_pready)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_apb_pready)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Wait states by kind of access
  // Spy memory words are decoded here from the byte address alone: input
  // row r at 0x2000 + 512r with words 0 to 83, output row r at 0xE000 + 64r
  // with words 0 to 15, rows 0 to 95.
  localparam int IN_SPY_BASE = 'h2000;
  localparam int OUT_SPY_BASE = 'hE000;
  localparam int IN_SPY_ROW_BYTES = 512;
  localparam int OUT_SPY_ROW_BYTES = 64;
  localparam int SPY_ROWS = 96;
  localparam int IN_SPY_WORDS = `SFJ_BEAT_W / 32;
  localparam int OUT_SPY_WORDS = 2 * `SFJ_OUT_W / 32;

  wire [15:0] byte_addr = {s_apb_paddr, 2'b00};
  int in_row_number;
  int in_word_number;
  int out_row_number;
  int out_word_number;
  always_comb begin
    in_row_number   = (int'(byte_addr) - IN_SPY_BASE) / IN_SPY_ROW_BYTES;
    in_word_number  = ((int'(byte_addr) - IN_SPY_BASE) % IN_SPY_ROW_BYTES) / 4;
    out_row_number  = (int'(byte_addr) - OUT_SPY_BASE) / OUT_SPY_ROW_BYTES;
    out_word_number = ((int'(byte_addr) - OUT_SPY_BASE) % OUT_SPY_ROW_BYTES) / 4;
  end

  wire in_spy_row = int'(byte_addr) >= IN_SPY_BASE && in_row_number < SPY_ROWS;
  wire out_spy_row = int'(byte_addr) >= OUT_SPY_BASE && out_row_number < SPY_ROWS;
  wire in_spy_word = in_spy_row && in_word_number < IN_SPY_WORDS;
  wire out_spy_word = out_spy_row && out_word_number < OUT_SPY_WORDS;
  wire spy_word = in_spy_word || out_spy_word;
  wire spy_gap = (in_spy_row && !in_spy_word) || (int'(byte_addr) >= OUT_SPY_BASE && !out_spy_row);
  wire setup = s_apb_psel && !s_apb_penable;

  a_no_ready_in_setup :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) setup |-> !s_apb_pready)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_wait_in_decision :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) setup |=> !s_apb_pready)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_register_one_wait :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
                   setup && !spy_word |=> !s_apb_pready ##1 s_apb_pready)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_spy_gap_refused :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
                   setup && spy_gap |=> !s_apb_pready ##1 s_apb_pready && s_apb_pslverr)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // The macros get the row and word of the bus address
  a_spy_in_row :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
                   ram_apb_read && !ram_apb_out |->
                   in_spy_word && int'(ram_apb_row) == in_row_number &&
                   int'(ram_apb_word) == in_word_number)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_spy_out_row :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
                   ram_apb_read && ram_apb_out |->
                   out_spy_word && int'(ram_apb_row) == out_row_number &&
                   int'(ram_apb_word[3:0]) == out_word_number)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Follow the transfer from its setup phase to its PREADY
  // An access phase in the first clock out of reset had its setup phase
  // before that clock, and the checks of a transfer skip it.
  logic open;
  always_ff @(posedge clk) begin
    if (!rst_n) open <= 1'b0;
    else if (setup) open <= 1'b1;
    else if (s_apb_pready) open <= 1'b0;
  end

  wire access = s_apb_psel && s_apb_penable;
  wire held = rst_n && !rst_n_past && access;

  // Access phase held through a reset
  a_held_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
                   held ##1 rst_n |-> s_apb_pready && s_apb_pslverr && s_apb_prdata == 32'd0)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_ready_for_transfer :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) s_apb_pready |-> open || $past(
      held
  ))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_held_no_memory :
  assert property (@(posedge clk) disable iff (!rst_n) held |-> !ram_apb_read ##1 !ram_apb_read)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_held_no_write :
  assert property (@(posedge clk) disable iff (!rst_n) held ##1 rst_n |-> !write_apply ##1 $stable(
      m_cfg_height
  ))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Count the wait states of the transfer in progress
  logic [2:0] waits;
  logic access_write;
  logic access_spy_word;
  always_ff @(posedge clk) begin
    if (setup) begin
      waits           <= 3'd0;
      access_write    <= s_apb_pwrite;
      access_spy_word <= spy_word;
    end else if (s_apb_psel && s_apb_penable && !s_apb_pready && waits != 3'd7) begin
      waits <= waits + 3'd1;
    end
  end

  a_accepted_spy_word_three_waits :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
                   open && s_apb_pready && access_spy_word && !s_apb_pslverr |-> waits == 3'd3)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_refused_spy_word_one_wait :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
                   open && s_apb_pready && access_spy_word && s_apb_pslverr |-> waits == 3'd1)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Copies of the setup clock and the write they decide
  a_copies_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
                   open && access |->
                   copy_addr == s_apb_paddr && copy_write == s_apb_pwrite &&
                   (!s_apb_pwrite || (copy_wdata == s_apb_pwdata && copy_wstrb == s_apb_pstrb)))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_write_applied_on_completion :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
                   write_apply |-> s_apb_pwrite && !s_apb_pslverr)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_accepted_write_applied :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
                   s_apb_pready && s_apb_pwrite && !s_apb_pslverr && !access_spy_word |-> write_apply)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Read data leaves from a register
  a_prdata_from_register :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) s_apb_prdata === prdata_reg)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_refused_read_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
                   s_apb_pready && !access_write && s_apb_pslverr |-> s_apb_prdata == 32'd0)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_register_read_word_held :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
                   open && s_apb_pready && !access_write && !access_spy_word |-> s_apb_prdata === $past(
      read_data
  ))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Command pulses
  a_swap_req_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) m_swap_req |=> !m_swap_req)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_resync_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) m_resync |=> !m_resync)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_lat_clear_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) m_lat_clear |=> !m_lat_clear)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_cnt_clear_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) cnt_clear |=> !cnt_clear)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Counters step by at most one and never wrap
  logic clear_prev;
  logic prev_valid;
  always_ff @(posedge clk) begin
    clear_prev <= cnt_clear;
    prev_valid <= rst_n;
  end

  // Line the events up with the counter update that they cause
  // An event in clock t is counted at the end of t+1, so the copy of t+1
  // is compared with the step from t+1 to t+2.
  wire [COUNTERS-1:0] events = {
    s_marker_error,
    {`SFJ_LANES{s_flags_valid}} & s_flags_crc,
    {`SFJ_LANES{s_flags_valid}} & s_flags_mism,
    {`SFJ_LANES{s_flags_valid}} & s_flags_miss
  };
  logic [COUNTERS-1:0] events_copy;
  logic [COUNTERS-1:0] events_prev;
  always_ff @(posedge clk) begin
    if (!rst_n) events_copy <= '0;
    else events_copy <= events;
    events_prev <= events_copy;
  end

  for (genvar counter = 0; counter < COUNTERS; counter++) begin : g_counter
    wire  [COUNT_W-1:0] count = counts[COUNT_W*counter+:COUNT_W];
    logic [COUNT_W-1:0] count_prev;
    always_ff @(posedge clk) begin
      count_prev <= count;
    end

    a_count_step :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
                     prev_valid && !clear_prev |->
                     count == count_prev || {1'b0, count} == {1'b0, count_prev} + 1'b1)
    else sfj_chk_pkg::assertion_failed($sformatf("%m"));

    a_count_clear :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) prev_valid && clear_prev |-> count <= 1)
    else sfj_chk_pkg::assertion_failed($sformatf("%m"));

    a_count_exact :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
                     prev_valid |->
                     count == (clear_prev ? COUNT_W'(events_prev[counter]) :
                               (events_prev[counter] && count_prev != '1) ? count_prev + 1'b1 : count_prev))
    else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  end

  // Timing that the spy relies on
  a_flags_after_first_token :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
                   s_flags_valid |-> first_delay[FLAGS_DELAY-1])
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_spy_beat_matches_token :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
                   s_spy_in_valid |-> tok_valid && tok_slot == s_spy_in_beat)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Spy ring and playback
  a_record_while_capturing :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
                   m_spy_rec |-> spy_state == ST_ARMED || spy_state == ST_TRIGGERED)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_play_whole_crossing :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) $rose(
      m_play_valid
  ) |-> m_play_valid [* `SFJ_BEATS])
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Memory addresses follow the ring state alone
  wire capturing = spy_state == ST_ARMED || spy_state == ST_TRIGGERED;

  a_capture_while_capturing :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) ram_capture || ram_output |-> capturing)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_apb_while_not_capturing :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) ram_apb_read || ram_apb_write |-> !capturing)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // WIN_HEIGHT
  // The write is judged from the bus in its decision clock, where APB still
  // holds the data and strobes, merged with the set that the block drives.
  localparam logic [`SFJ_APB_ADDR_W-1:2] ADDR_WIN_HEIGHT = 14'h0019;
  localparam int HEIGHT_W = `SFJ_HEIGHT_W;
  localparam int FIELD_W = 4;

  function automatic logic height_legal(input logic [`SFJ_SIZES*FIELD_W-1:0] word);
    height_legal = 1'b1;
    for (int size = 0; size < `SFJ_SIZES; size++) begin
      if (int'(word[FIELD_W*size+:FIELD_W]) <
          `SFJ_HALF(size)
          || int'(word[FIELD_W*size+:FIELD_W]) > `SFJ_HEIGHT_MAX) begin
        height_legal = 1'b0;
      end
    end
  endfunction

  logic [`SFJ_SIZES*FIELD_W-1:0] height_word;
  logic [`SFJ_SIZES*FIELD_W-1:0] height_after;
  always_comb begin
    for (int size = 0; size < `SFJ_SIZES; size++) begin
      height_word[FIELD_W*size+:FIELD_W] = {1'b0, m_cfg_height[HEIGHT_W*size+:HEIGHT_W]};
    end
    for (int bit_index = 0; bit_index < `SFJ_SIZES * FIELD_W; bit_index++) begin
      height_after[bit_index] = s_apb_pstrb[bit_index/8] ? s_apb_pwdata[bit_index] : height_word[bit_index];
    end
  end

  logic decision;
  always_ff @(posedge clk) begin
    if (!rst_n) decision <= 1'b0;
    else decision <= setup;
  end

  wire height_access = decision && s_apb_psel && s_apb_penable && s_apb_paddr == ADDR_WIN_HEIGHT;
  wire height_write = height_access && s_apb_pwrite;
  wire height_read = height_access && !s_apb_pwrite;

  a_height_legal :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) height_legal(height_word))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_height_illegal_refused :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) height_write && !height_legal(
      height_after
  ) |=> s_apb_pready && s_apb_pslverr)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_height_illegal_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) height_write && !height_legal(
      height_after
  ) |=> $stable(
      m_cfg_height
  ) [* 2])
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_height_busy_refused :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
                   height_write && s_swap_busy |=> s_apb_pready && s_apb_pslverr ##0
                   $stable(
      m_cfg_height
  ) [* 2])
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Accepted writes leave the merged set, reads return the held one
  logic [`SFJ_SIZES*FIELD_W-1:0] height_expected;
  always_ff @(posedge clk) begin
    if (height_write) height_expected <= height_after;
  end

  a_height_written :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
                   height_write && !s_swap_busy && height_legal(
      height_after
  ) |=> s_apb_pready && !s_apb_pslverr ##1 height_word == height_expected)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_height_read :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
                   height_read |=> s_apb_pready && !s_apb_pslverr &&
                   s_apb_prdata == {20'd0, $past(
      height_word
  )})
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Cluster path registers
  // Each is checked against the value that the bus write leaves in it,
  // merged under the strobes and cut to its width, and read back whole.
  localparam int CLUS = 9;
  localparam logic [`SFJ_APB_ADDR_W-1:2] ADDR_CLU = 14'h0028;
  localparam logic [CLUS-1:0][31:0] CLU_FIELDS = {
    {{(32 - `SFJ_ISO_W) {1'b0}}, {`SFJ_ISO_W{1'b1}}},
    {{(32 - `SFJ_CLU_TC_W) {1'b0}}, {`SFJ_CLU_TC_W{1'b1}}},
    {{(32 - `SFJ_ISO_W) {1'b0}}, {`SFJ_ISO_W{1'b1}}},
    {{(32 - `SFJ_ISO_W) {1'b0}}, {`SFJ_ISO_W{1'b1}}},
    {{(32 - `SFJ_EG_HAD_VETO_W) {1'b0}}, {`SFJ_EG_HAD_VETO_W{1'b1}}},
    {{(32 - `SFJ_EG_THR_W) {1'b0}}, {`SFJ_EG_THR_W{1'b1}}},
    {{(32 - `SFJ_CLU_ROI_W) {1'b0}}, {`SFJ_CLU_ROI_W{1'b1}}},
    {{(32 - `SFJ_ET_W) {1'b0}}, {`SFJ_ET_W{1'b1}}},
    {{(32 - `SFJ_ET_W) {1'b0}}, {`SFJ_ET_W{1'b1}}}
  };
  localparam logic [CLUS-1:0][31:0] CLU_RESETS = {
    32'(`SFJ_TAU_EM_ISO_RESET),
    32'(`SFJ_TAU_THR_RESET),
    32'(`SFJ_EG_HAD_ISO_RESET),
    32'(`SFJ_EG_EM_ISO_RESET),
    32'(`SFJ_EG_HAD_VETO_RESET),
    32'(`SFJ_EG_THR_RESET),
    32'(`SFJ_ROI_THR_RESET),
    32'(`SFJ_NOISE_HAD_RESET),
    32'(`SFJ_NOISE_EM_RESET)
  };

  // Register 0 (NOISE_EM) is the last in each list
  wire [CLUS-1:0][31:0] clu_values = {
    32'(m_cfg_tau_em_iso),
    32'(m_cfg_tau_thr),
    32'(m_cfg_eg_had_iso),
    32'(m_cfg_eg_em_iso),
    32'(m_cfg_eg_had_veto),
    32'(m_cfg_eg_thr),
    32'(m_cfg_roi_thr),
    32'(m_cfg_noise_had),
    32'(m_cfg_noise_em)
  };

  wire [31:0] bus_mask = {
    {8{s_apb_pstrb[3]}}, {8{s_apb_pstrb[2]}}, {8{s_apb_pstrb[1]}}, {8{s_apb_pstrb[0]}}
  };

  // Decide the access in its decision clock
  wire [13:0] clu_offset = s_apb_paddr - ADDR_CLU;
  logic clu_access;
  logic [3:0] clu_index;
  logic [31:0] clu_value;
  logic [31:0] clu_fields;
  always_comb begin
    clu_access = 1'b0;
    clu_index  = '0;
    for (int clu = 0; clu < CLUS; clu++) begin
      if (clu_offset == clu[13:0]) begin
        clu_access = decision && s_apb_psel && s_apb_penable;
        clu_index  = clu[3:0];
      end
    end
    clu_value  = clu_values[clu_index];
    clu_fields = CLU_FIELDS[clu_index];
  end

  // Keep what the access must leave or return
  // A refused write must leave every register as it was, an accepted one
  // the addressed register merged under the strobes and cut to its width.
  logic clu_read_done;
  logic clu_write_done;
  logic clu_refused_done;
  logic clu_write_held;
  logic clu_refused_held;
  logic [3:0] clu_index_held;
  logic [31:0] clu_expected;
  logic [CLUS-1:0][31:0] clu_before;
  always_ff @(posedge clk) begin
    clu_read_done    <= clu_access && !s_apb_pwrite;
    clu_write_done   <= clu_access && s_apb_pwrite && !s_swap_busy;
    clu_refused_done <= clu_access && s_apb_pwrite && s_swap_busy;
    clu_write_held   <= clu_write_done;
    clu_refused_held <= clu_refused_done;
    if (clu_access) begin
      clu_index_held <= clu_index;
      clu_before <= clu_values;
      clu_expected   <= s_apb_pwrite ? ((clu_value & ~bus_mask) | (s_apb_pwdata & bus_mask)) & clu_fields :
          clu_value;
    end
  end

  a_clu_reset_value :
  assert property (@(posedge clk) !rst_n |=> clu_values == CLU_RESETS)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_clu_read :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
                   clu_read_done |-> s_apb_pready && !s_apb_pslverr && s_apb_prdata == clu_expected)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_clu_written :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
                   clu_write_done |-> s_apb_pready && !s_apb_pslverr)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_clu_written_value :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
                   clu_write_held |-> clu_values[clu_index_held] == clu_expected)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_clu_busy_refused :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
                   clu_refused_done |-> s_apb_pready && s_apb_pslverr && clu_values == clu_before)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_held_cluster_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n) held ##1 rst_n |=> $stable(clu_values))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_clu_busy_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
                   clu_refused_held |-> clu_values == clu_before)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_one_memory_user :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) $onehot0(
      {ram_capture, ram_play, ram_apb_read, ram_apb_write}
  ))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

endmodule

bind sfj_csr sfj_csr_chk u_sfj_csr_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_apb_psel       (s_apb_psel),
    .s_apb_penable    (s_apb_penable),
    .s_apb_pwrite     (s_apb_pwrite),
    .s_apb_paddr      (s_apb_paddr[`SFJ_APB_ADDR_W-1:2]),
    .s_apb_pwdata     (s_apb_pwdata),
    .s_apb_pstrb      (s_apb_pstrb),
    .s_apb_pready     (s_apb_pready),
    .s_apb_pslverr    (s_apb_pslverr),
    .s_apb_prdata     (s_apb_prdata),
    .prdata_reg       (prdata_reg),
    .read_data        (read_data),
    .write_apply      (write_apply),
    .copy_addr        (access_addr_reg),
    .copy_write       (access_write_reg),
    .copy_wdata       (wdata_reg),
    .copy_wstrb       (wstrb_reg),
    .m_swap_req       (m_swap_req),
    .m_resync         (m_resync),
    .m_lat_clear      (m_lat_clear),
    .s_swap_busy      (s_swap_busy),
    .m_cfg_height     (m_cfg_height),
    .m_cfg_noise_em   (m_cfg_noise_em),
    .m_cfg_noise_had  (m_cfg_noise_had),
    .m_cfg_roi_thr    (m_cfg_roi_thr),
    .m_cfg_eg_thr     (m_cfg_eg_thr),
    .m_cfg_eg_had_veto(m_cfg_eg_had_veto),
    .m_cfg_eg_em_iso  (m_cfg_eg_em_iso),
    .m_cfg_eg_had_iso (m_cfg_eg_had_iso),
    .m_cfg_tau_thr    (m_cfg_tau_thr),
    .m_cfg_tau_em_iso (m_cfg_tau_em_iso),
    .cnt_clear        (u_cnt.clear_reg),
    .counts           (u_cnt.count_reg),
    .s_marker_error   (s_marker_error),
    .s_flags_miss     (s_flags_miss),
    .s_flags_mism     (s_flags_mism),
    .s_flags_crc      (s_flags_crc),
    .s_flags_valid    (s_flags_valid),
    .tok_valid        (s_tok[`SFJ_TOK_VALID]),
    .tok_first        (s_tok[`SFJ_TOK_FIRST]),
    .tok_slot         (s_tok[`SFJ_TOK_SLOT]),
    .s_spy_in_valid   (s_spy_in_valid),
    .s_spy_in_beat    (s_spy_in_beat),
    .m_spy_rec        (m_spy_rec),
    .spy_state        (u_spy.state_reg),
    .m_play_valid     (m_play_valid),
    .ram_capture      (u_spy.u_mem.s_in_write),
    .ram_output       (u_spy.u_mem.s_out_write),
    .ram_play         (u_spy.u_mem.s_play_read),
    .ram_apb_read     (u_spy.u_mem.s_mem_start),
    .ram_apb_write    (u_spy.u_mem.write_back),
    .ram_apb_out      (u_spy.u_mem.s_mem_out),
    .ram_apb_row      (u_spy.u_mem.s_mem_row),
    .ram_apb_word     (u_spy.u_mem.s_mem_word)
);
