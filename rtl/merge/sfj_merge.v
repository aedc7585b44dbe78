// Merger of four instances
`include "sfj_merge_defs.vh"

// Waive the unread included masks of rx
// Sort, sum and tx read beats that are already zero for the ports left out,
// so only the bound checkers read the masks. The formatter cannot parse a
// pragma inside a module, so the waiver spans this module, which has no
// logic of its own.
// verilog_format: off
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-but-set-net"
// verilog_format: on

module sfj_merge (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [      `SFM_IN_W-1:0] s_in_data,
    input  wire [     `SFM_PORTS-1:0] s_in_valid,
    input  wire [     `SFM_PORTS-1:0] s_in_first,
    input  wire [      `SFM_IN_W-1:0] s_clu_data,
    input  wire [     `SFM_PORTS-1:0] s_clu_valid,
    input  wire [     `SFM_PORTS-1:0] s_clu_first,
    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [`SFM_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [               31:0] s_apb_pwdata,
    input  wire [                3:0] s_apb_pstrb,
    input  wire [                2:0] s_apb_pprot,
    output wire [    `SFM_BEAT_W-1:0] m_out_data,
    output wire                       m_out_valid,
    output wire                       m_out_first,
    output wire [    `SFM_BEAT_W-1:0] m_clu_data,
    output wire                       m_clu_valid,
    output wire                       m_clu_first,
    output wire                       s_apb_pready,
    output wire [               31:0] s_apb_prdata,
    output wire                       s_apb_pslverr
);

  // Configuration
  wire [`SFM_DELAYS_W-1:0] cfg_delay;

  // Beats of the slot
  wire beat_valid;
  wire [`SFM_BEAT_IDX_W-1:0] beat_index;
  wire [`SFM_IN_W-1:0] beat_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`SFM_PORTS-1:0] included;
  wire [`SFM_PORTS-1:0] clu_included;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`SFM_IN_W-1:0] clu_beat_data;

  // Slot status
  wire status_valid;
  wire [`SFM_PORTS-1:0] status_present;
  wire [`SFM_PORTS-1:0] status_excluded;
  wire [`SFM_PORTS-1:0] status_bad;
  wire [`SFM_PORTS-1:0] status_halo;
  wire [`SFM_XNUM_W-1:0] status_xnum;
  wire [`SFM_PORTS-1:0] status_offset_valid;
  wire [`SFM_PORTS*`SFM_OFFSET_W-1:0] status_offset;
  wire [`SFM_PORTS-1:0] status_clu_present;
  wire [`SFM_PORTS-1:0] status_clu_excluded;
  wire [`SFM_PORTS-1:0] status_clu_bad;

  // Merged lists
  wire list_valid;
  wire [1:0] list_size;
  wire [`SFM_LIST_W-1:0] list;
  wire clu_list_valid;
  wire clu_list_kind;
  wire [`SFM_LIST_W-1:0] clu_list;

  // Sums and vectors
  wire sums_valid;
  wire [`SFM_SIZES*`SFM_ETSUM_W-1:0] etsum;
  wire [`SFM_SIZES*`SFM_THRESHOLDS*`SFM_COUNT_W-1:0] count;
  wire mht_valid;
  wire [`SFM_SIZES*`SFM_MHT_W-1:0] mht_x;
  wire [`SFM_SIZES*`SFM_MHT_W-1:0] mht_y;
  wire [`SFM_SIZES-1:0] mht_sat;
  wire [`SFM_CLU_COUNT_W-1:0] clu_count;

  // Receive the delayed streams
  sfj_merge_rx u_rx (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_in_data            (s_in_data),
      .s_in_valid           (s_in_valid),
      .s_in_first           (s_in_first),
      .s_clu_data           (s_clu_data),
      .s_clu_valid          (s_clu_valid),
      .s_clu_first          (s_clu_first),
      .s_cfg_delay          (cfg_delay),
      .m_beat_valid         (beat_valid),
      .m_beat_index         (beat_index),
      .m_beat_data          (beat_data),
      .m_included           (included),
      .m_clu_beat_data      (clu_beat_data),
      .m_clu_included       (clu_included),
      .m_status_valid       (status_valid),
      .m_status_present     (status_present),
      .m_status_excluded    (status_excluded),
      .m_status_bad         (status_bad),
      .m_status_halo        (status_halo),
      .m_status_xnum        (status_xnum),
      .m_status_offset_valid(status_offset_valid),
      .m_status_offset      (status_offset),
      .m_status_clu_present (status_clu_present),
      .m_status_clu_excluded(status_clu_excluded),
      .m_status_clu_bad     (status_clu_bad)
  );

  // Merge the lists
  sfj_merge_sort u_sort (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_beat_valid    (beat_valid),
      .s_beat_index    (beat_index),
      .s_beat_data     (beat_data),
      .s_status_valid  (status_valid),
      .s_status_bad    (status_bad),
      .s_clu_beat_data (clu_beat_data),
      .s_status_clu_bad(status_clu_bad),
      .m_list_valid    (list_valid),
      .m_list_size     (list_size),
      .m_list          (list),
      .m_clu_list_valid(clu_list_valid),
      .m_clu_list_kind (clu_list_kind),
      .m_clu_list      (clu_list)
  );

  // Add the sums and vectors
  sfj_merge_sum u_sum (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_beat_valid   (beat_valid),
      .s_beat_index   (beat_index),
      .s_beat_data    (beat_data),
      .s_clu_beat_data(clu_beat_data),
      .m_sums_valid   (sums_valid),
      .m_etsum        (etsum),
      .m_count        (count),
      .m_mht_valid    (mht_valid),
      .m_mht_x        (mht_x),
      .m_mht_y        (mht_y),
      .m_mht_sat      (mht_sat),
      .m_clu_count    (clu_count)
  );

  // Send the merged frame
  sfj_merge_tx u_tx (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_beat_valid         (beat_valid),
      .s_beat_index         (beat_index),
      .s_beat_data          (beat_data),
      .s_status_valid       (status_valid),
      .s_status_present     (status_present),
      .s_status_excluded    (status_excluded),
      .s_status_bad         (status_bad),
      .s_status_halo        (status_halo),
      .s_status_xnum        (status_xnum),
      .s_list_valid         (list_valid),
      .s_list_size          (list_size),
      .s_sums_valid         (sums_valid),
      .s_mht_valid          (mht_valid),
      .s_list               (list),
      .s_etsum              (etsum),
      .s_count              (count),
      .s_mht_x              (mht_x),
      .s_mht_y              (mht_y),
      .s_mht_sat            (mht_sat),
      .s_clu_beat_data      (clu_beat_data),
      .s_status_clu_present (status_clu_present),
      .s_status_clu_excluded(status_clu_excluded),
      .s_status_clu_bad     (status_clu_bad),
      .s_clu_list_valid     (clu_list_valid),
      .s_clu_list_kind      (clu_list_kind),
      .s_clu_list           (clu_list),
      .s_clu_count          (clu_count),
      .m_out_data           (m_out_data),
      .m_out_valid          (m_out_valid),
      .m_out_first          (m_out_first),
      .m_clu_data           (m_clu_data),
      .m_clu_valid          (m_clu_valid),
      .m_clu_first          (m_clu_first)
  );

  // Registers
  sfj_merge_csr u_csr (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_apb_psel           (s_apb_psel),
      .s_apb_penable        (s_apb_penable),
      .s_apb_pwrite         (s_apb_pwrite),
      .s_apb_paddr          (s_apb_paddr),
      .s_apb_pwdata         (s_apb_pwdata),
      .s_apb_pstrb          (s_apb_pstrb),
      .s_apb_pprot          (s_apb_pprot),
      .s_status_valid       (status_valid),
      .s_status_present     (status_present),
      .s_status_excluded    (status_excluded),
      .s_status_bad         (status_bad),
      .s_status_halo        (status_halo),
      .s_status_xnum        (status_xnum),
      .s_status_offset_valid(status_offset_valid),
      .s_status_offset      (status_offset),
      .s_status_clu_present (status_clu_present),
      .s_status_clu_excluded(status_clu_excluded),
      .s_status_clu_bad     (status_clu_bad),
      .s_apb_pready         (s_apb_pready),
      .s_apb_prdata         (s_apb_prdata),
      .s_apb_pslverr        (s_apb_pslverr),
      .m_cfg_delay          (cfg_delay)
  );

endmodule

// verilog_format: off
`pragma diagnostic pop
// verilog_format: on
