// Register block checker
`include "sfj_defs.vh"

module sfj_csr_chk #(
    parameter int COUNTERS = 85,
    parameter int COUNT_W  = 16
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        s_apb_psel,
    input logic                        s_apb_penable,
    input logic                        s_apb_pwrite,
    input logic [ `SFJ_APB_ADDR_W-1:2] s_apb_paddr,
    input logic [                31:0] s_apb_pwdata,
    input logic [                 3:0] s_apb_pstrb,
    input logic                        s_apb_pready,
    input logic                        s_apb_pslverr,
    input logic [                31:0] s_apb_prdata,
    input logic [                31:0] prdata_reg,
    input logic [                31:0] read_data,
    input logic                        write_apply,
    input logic [ `SFJ_APB_ADDR_W-1:2] copy_addr,
    input logic                        copy_write,
    input logic [                31:0] copy_wdata,
    input logic [                 3:0] copy_wstrb,
    input logic                        m_swap_req,
    input logic                        m_resync,
    input logic                        m_lat_clear,
    input logic                        s_swap_busy,
    input logic [  `SFJ_HEIGHTS_W-1:0] m_cfg_height,
    input logic                        cnt_clear,
    input logic [COUNTERS*COUNT_W-1:0] counts,
    input logic                        s_flags_valid,
    input logic                        tok_valid,
    input logic                        tok_first,
    input logic [                 3:0] tok_slot,
    input logic                        s_spy_in_valid,
    input logic [                 3:0] s_spy_in_beat,
    input logic                        m_spy_rec,
    input logic [                 1:0] spy_state,
    input logic                        m_play_valid,
    input logic                        ram_capture,
    input logic                        ram_output,
    input logic                        ram_play,
    input logic                        ram_apb_read,
    input logic                        ram_apb_write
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
  assert property (@(posedge clk) !rst_n |=> !s_apb_pready);

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) s_apb_pslverr |-> s_apb_pready);

  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
                   s_apb_pready |-> s_apb_psel && s_apb_penable);

  a_ready_one_clock :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) s_apb_pready |=> !s_apb_pready);

  a_data_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) !s_apb_pready |-> s_apb_prdata == 32'd0);

  a_write_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) write_apply |-> s_apb_pready);

  a_wait_states :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
                   s_apb_psel && s_apb_penable && !s_apb_pready |-> ##[1:3] s_apb_pready);

  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_apb_pready);

  // Wait states by kind of access
  // Spy memory words are decoded here from the address alone: input rows
  // 0 to 95 with words 0 to 41, output rows 0 to 95.
  wire in_spy_word = s_apb_paddr[15] && s_apb_paddr[14:8] < 7'd96 && s_apb_paddr[7:2] < 6'd42;
  wire out_spy_word = s_apb_paddr[15:13] == 3'b111 && s_apb_paddr[12:5] < 8'd96;
  wire spy_word = in_spy_word || out_spy_word;
  wire setup = s_apb_psel && !s_apb_penable;

  a_no_ready_in_setup :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) setup |-> !s_apb_pready);

  a_wait_in_decision :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) setup |=> !s_apb_pready);

  a_register_one_wait :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
                   setup && !spy_word |=> !s_apb_pready ##1 s_apb_pready);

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
                   s_apb_pready && access_spy_word && !s_apb_pslverr |-> waits == 3'd3);

  a_refused_spy_word_one_wait :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
                   s_apb_pready && access_spy_word && s_apb_pslverr |-> waits == 3'd1);

  // Copies of the setup clock and the write they decide
  a_copies_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
                   s_apb_psel && s_apb_penable |->
                   copy_addr == s_apb_paddr && copy_write == s_apb_pwrite &&
                   (!s_apb_pwrite || (copy_wdata == s_apb_pwdata && copy_wstrb == s_apb_pstrb)));

  a_write_applied_on_completion :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
                   write_apply |-> s_apb_pwrite && !s_apb_pslverr);

  a_accepted_write_applied :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
                   s_apb_pready && s_apb_pwrite && !s_apb_pslverr && !access_spy_word |-> write_apply);

  // Read data leaves from a register
  a_prdata_from_register :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) s_apb_prdata === prdata_reg);

  a_refused_read_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
                   s_apb_pready && !access_write && s_apb_pslverr |-> s_apb_prdata == 32'd0);

  a_register_read_word_held :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
                   s_apb_pready && !access_write && !access_spy_word |-> s_apb_prdata === $past(
      read_data
  ));

  // Command pulses
  a_swap_req_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) m_swap_req |=> !m_swap_req);

  a_resync_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) m_resync |=> !m_resync);

  a_lat_clear_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) m_lat_clear |=> !m_lat_clear);

  a_cnt_clear_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) cnt_clear |=> !cnt_clear);

  // Counters step by at most one and never wrap
  logic clear_prev;
  logic prev_valid;
  always_ff @(posedge clk) begin
    clear_prev <= cnt_clear;
    prev_valid <= rst_n;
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
                     count == count_prev || {1'b0, count} == {1'b0, count_prev} + 1'b1);

    a_count_clear :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) prev_valid && clear_prev |-> count <= 1);
  end

  // Timing that the spy relies on
  a_flags_after_first_token :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
                   s_flags_valid |-> first_delay[FLAGS_DELAY-1]);

  a_spy_beat_matches_token :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
                   s_spy_in_valid |-> tok_valid && tok_slot == s_spy_in_beat);

  // Spy ring and playback
  a_record_while_capturing :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
                   m_spy_rec |-> spy_state == ST_ARMED || spy_state == ST_TRIGGERED);

  a_play_whole_crossing :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) $rose(
      m_play_valid
  ) |-> m_play_valid [* `SFJ_BEATS]);

  // Memory addresses follow the ring state alone
  wire capturing = spy_state == ST_ARMED || spy_state == ST_TRIGGERED;

  a_capture_while_capturing :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) ram_capture || ram_output |-> capturing);

  a_apb_while_not_capturing :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) ram_apb_read || ram_apb_write |-> !capturing);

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
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) height_legal(height_word));

  a_height_illegal_refused :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) height_write && !height_legal(
      height_after
  ) |=> s_apb_pready && s_apb_pslverr);

  a_height_illegal_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) height_write && !height_legal(
      height_after
  ) |=> $stable(
      m_cfg_height
  ) [* 2]);

  a_height_busy_refused :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
                   height_write && s_swap_busy |=> s_apb_pready && s_apb_pslverr ##0
                   $stable(
      m_cfg_height
  ) [* 2]);

  // Accepted writes leave the merged set, reads return the held one
  logic [`SFJ_SIZES*FIELD_W-1:0] height_expected;
  always_ff @(posedge clk) begin
    if (height_write) height_expected <= height_after;
  end

  a_height_written :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
                   height_write && !s_swap_busy && height_legal(
      height_after
  ) |=> s_apb_pready && !s_apb_pslverr ##1 height_word == height_expected);

  a_height_read :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
                   height_read |=> s_apb_pready && !s_apb_pslverr &&
                   s_apb_prdata == {20'd0, $past(
      height_word
  )});

  a_one_memory_user :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) $onehot0(
      {ram_capture, ram_play, ram_apb_read, ram_apb_write}
  ));

endmodule

bind sfj_csr sfj_csr_chk u_sfj_csr_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_apb_psel    (s_apb_psel),
    .s_apb_penable (s_apb_penable),
    .s_apb_pwrite  (s_apb_pwrite),
    .s_apb_paddr   (s_apb_paddr[`SFJ_APB_ADDR_W-1:2]),
    .s_apb_pwdata  (s_apb_pwdata),
    .s_apb_pstrb   (s_apb_pstrb),
    .s_apb_pready  (s_apb_pready),
    .s_apb_pslverr (s_apb_pslverr),
    .s_apb_prdata  (s_apb_prdata),
    .prdata_reg    (prdata_reg),
    .read_data     (read_data),
    .write_apply   (write_apply),
    .copy_addr     (access_addr_reg),
    .copy_write    (access_write_reg),
    .copy_wdata    (wdata_reg),
    .copy_wstrb    (wstrb_reg),
    .m_swap_req    (m_swap_req),
    .m_resync      (m_resync),
    .m_lat_clear   (m_lat_clear),
    .s_swap_busy   (s_swap_busy),
    .m_cfg_height  (m_cfg_height),
    .cnt_clear     (u_cnt.clear_reg),
    .counts        (u_cnt.count_reg),
    .s_flags_valid (s_flags_valid),
    .tok_valid     (s_tok[`SFJ_TOK_VALID]),
    .tok_first     (s_tok[`SFJ_TOK_FIRST]),
    .tok_slot      (s_tok[`SFJ_TOK_SLOT]),
    .s_spy_in_valid(s_spy_in_valid),
    .s_spy_in_beat (s_spy_in_beat),
    .m_spy_rec     (m_spy_rec),
    .spy_state     (u_spy.state_reg),
    .m_play_valid  (m_play_valid),
    .ram_capture   (u_spy.u_mem.s_in_write),
    .ram_output    (u_spy.u_mem.s_out_write),
    .ram_play      (u_spy.u_mem.s_play_read),
    .ram_apb_read  (u_spy.u_mem.s_mem_start),
    .ram_apb_write (u_spy.u_mem.write_back)
);
