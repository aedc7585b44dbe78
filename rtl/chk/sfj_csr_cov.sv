// Register block cover points
`include "sfj_defs.vh"

module sfj_csr_cov #(
    parameter int COUNTERS = 3 * `SFJ_LANES + 1,
    parameter int COUNT_W  = 16
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        s_apb_psel,
    input logic                        s_apb_penable,
    input logic                        s_apb_pwrite,
    input logic [ `SFJ_APB_ADDR_W-1:2] s_apb_paddr,
    input logic                        s_apb_pready,
    input logic                        s_apb_pslverr,
    input logic                        s_swap_busy,
    input logic [COUNTERS*COUNT_W-1:0] counts
);

  localparam logic [`SFJ_APB_ADDR_W-1:2] ADDR_WIN_HEIGHT = 14'h0019;
  localparam logic [`SFJ_APB_ADDR_W-1:2] ADDR_NOISE_EM = 14'h0028;
  localparam logic [`SFJ_APB_ADDR_W-1:2] ADDR_NOISE_HAD = 14'h0029;
  localparam logic [`SFJ_APB_ADDR_W-1:2] ADDR_ROI_THR = 14'h002A;
  localparam logic [`SFJ_APB_ADDR_W-1:2] ADDR_EG_THR = 14'h002B;
  localparam logic [`SFJ_APB_ADDR_W-1:2] ADDR_EG_HAD_VETO = 14'h002C;
  localparam logic [`SFJ_APB_ADDR_W-1:2] ADDR_EG_EM_ISO = 14'h002D;
  localparam logic [`SFJ_APB_ADDR_W-1:2] ADDR_EG_HAD_ISO = 14'h002E;
  localparam logic [`SFJ_APB_ADDR_W-1:2] ADDR_TAU_THR = 14'h002F;
  localparam logic [`SFJ_APB_ADDR_W-1:2] ADDR_TAU_EM_ISO = 14'h0030;
  localparam int LANES = `SFJ_LANES;
  localparam int HAD_LANE0 = `SFJ_HAD_LANE0;

  // Note WIN_HEIGHT writes in their decision clock
  logic decision;
  logic height_write_reg;
  logic busy_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) decision <= 1'b0;
    else decision <= s_apb_psel && !s_apb_penable;
    height_write_reg <= decision && s_apb_psel && s_apb_penable && s_apb_pwrite &&
                        s_apb_paddr == ADDR_WIN_HEIGHT;
    busy_reg <= s_swap_busy;
  end

  // A refusal with the swap idle can only come from a field out of range
  c_height_illegal_refused :
  cover property (@(posedge clk) disable iff (!rst_n)
                  height_write_reg && !busy_reg && s_apb_pready && s_apb_pslverr);

  c_height_busy_refused :
  cover property (@(posedge clk) disable iff (!rst_n)
                  height_write_reg && busy_reg && s_apb_pready && s_apb_pslverr);

  // Keep the address of the transfer in progress
  // Spy memory accesses complete three clocks after the decision clock, so
  // the points below judge a transfer by the copy of its setup clock.
  logic [`SFJ_APB_ADDR_W-1:2] access_addr;
  logic access_write;
  logic access_busy;
  always_ff @(posedge clk) begin
    if (s_apb_psel && !s_apb_penable) begin
      access_addr  <= s_apb_paddr;
      access_write <= s_apb_pwrite;
    end
    if (decision) access_busy <= s_swap_busy;
  end

  wire done = s_apb_pready && !s_apb_pslverr;
  wire refused = s_apb_pready && s_apb_pslverr;
  wire write_done = done && access_write;

  // Accepted writes of the cluster path registers
  c_noise_em_write :
  cover property (@(posedge clk) disable iff (!rst_n) write_done && access_addr == ADDR_NOISE_EM);

  c_noise_had_write :
  cover property (@(posedge clk) disable iff (!rst_n) write_done && access_addr == ADDR_NOISE_HAD);

  c_roi_thr_write :
  cover property (@(posedge clk) disable iff (!rst_n) write_done && access_addr == ADDR_ROI_THR);

  c_eg_thr_write :
  cover property (@(posedge clk) disable iff (!rst_n) write_done && access_addr == ADDR_EG_THR);

  c_eg_had_veto_write :
  cover property (@(posedge clk) disable iff (!rst_n) write_done && access_addr == ADDR_EG_HAD_VETO);

  c_eg_em_iso_write :
  cover property (@(posedge clk) disable iff (!rst_n) write_done && access_addr == ADDR_EG_EM_ISO);

  c_eg_had_iso_write :
  cover property (@(posedge clk) disable iff (!rst_n) write_done && access_addr == ADDR_EG_HAD_ISO);

  c_tau_thr_write :
  cover property (@(posedge clk) disable iff (!rst_n) write_done && access_addr == ADDR_TAU_THR);

  c_tau_em_iso_write :
  cover property (@(posedge clk) disable iff (!rst_n) write_done && access_addr == ADDR_TAU_EM_ISO);

  // A write to any of them refused while the swap is busy
  c_cluster_busy_refused :
  cover property (@(posedge clk) disable iff (!rst_n)
                  refused && access_write && access_busy &&
                  access_addr >= ADDR_NOISE_EM && access_addr <= ADDR_TAU_EM_ISO);

  // Access phase held through a reset, answered with an error
  logic rst_n_past;
  logic held_access;
  always_ff @(posedge clk) begin
    rst_n_past  <= rst_n;
    held_access <= rst_n && !rst_n_past && s_apb_psel && s_apb_penable;
  end

  c_apb_held_reset :
  cover property (@(posedge clk) disable iff (!rst_n) held_access && refused);

  // A hadronic lane counter counts from 65534 into saturation
  logic [COUNTERS*COUNT_W-1:0] counts_prev;
  always_ff @(posedge clk) counts_prev <= counts;

  logic had_count_max;
  always_comb begin
    had_count_max = 1'b0;
    for (int kind = 0; kind < 3; kind++) begin
      for (int lane = HAD_LANE0; lane < LANES; lane++) begin
        if (counts_prev[COUNT_W*(LANES*kind+lane)+:COUNT_W] == COUNT_W'('hFFFE) &&
            counts[COUNT_W*(LANES*kind+lane)+:COUNT_W] == COUNT_W'('hFFFF)) begin
          had_count_max = 1'b1;
        end
      end
    end
  end

  c_had_count_max :
  cover property (@(posedge clk) disable iff (!rst_n) had_count_max);

  // Edges of the spy memory windows, by byte address
  wire [15:0] byte_addr = {access_addr, 2'b00};
  wire in_page = byte_addr >= 16'h2000 && byte_addr < 16'hE000;
  wire out_page = byte_addr >= 16'hE000;
  wire [6:0] in_word = byte_addr[8:2];
  wire [3:0] out_word = byte_addr[5:2];

  c_spy_in_word_83 :
  cover property (@(posedge clk) disable iff (!rst_n) done && in_page && in_word == 7'd83);

  c_spy_in_word_84_refused :
  cover property (@(posedge clk) disable iff (!rst_n) refused && in_page && in_word == 7'd84);

  c_spy_out_word_15 :
  cover property (@(posedge clk) disable iff (!rst_n)
                  done && out_page && byte_addr < 16'hF800 && out_word == 4'd15);

endmodule

bind sfj_csr sfj_csr_cov u_sfj_csr_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_apb_psel   (s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite (s_apb_pwrite),
    .s_apb_paddr  (s_apb_paddr[`SFJ_APB_ADDR_W-1:2]),
    .s_apb_pready (s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .s_swap_busy  (s_swap_busy),
    .counts       (u_cnt.count_reg)
);
