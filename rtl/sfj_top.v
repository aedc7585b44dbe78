// sandflat-jf jet finder top level
`include "sfj_defs.vh"

// Waive the cluster frame's beat number, which only the bound checker reads
// The formatter cannot parse a pragma inside a module, so the waiver spans it.
// verilog_format: off
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-but-set-net"
// verilog_format: on

module sfj_top (
    input wire clk,
    input wire rst_n,

    input wire [`SFJ_BEAT_W-1:0] s_lane_data,
    input wire                   orbit_marker,
    input wire                   swap_enable,

    output wire [`SFJ_OUT_W-1:0] m_out_data,
    output wire                  m_out_valid,
    output wire                  m_out_first,

    output wire [`SFJ_OUT_W-1:0] m_clu_data,
    output wire                  m_clu_valid,
    output wire                  m_clu_first,

    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [`SFJ_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [               31:0] s_apb_pwdata,
    input  wire [                3:0] s_apb_pstrb,
    input  wire [                2:0] s_apb_pprot,
    output wire                       s_apb_pready,
    output wire [               31:0] s_apb_prdata,
    output wire                       s_apb_pslverr
);

  localparam integer TW = `SFJ_TOK_W;
  localparam integer BW = `SFJ_BEAT_W;
  localparam integer NS = `SFJ_SIZES;
  localparam integer NL = `SFJ_CLU_LISTS;
  localparam integer NA = `SFJ_GROUP_CORE;

  // Shadow configuration
  wire [                       `SFJ_ET_W-1:0] cfg_noise;
  wire [                       `SFJ_ET_W-1:0] cfg_cap;
  wire [                    NS*`SFJ_ET_W-1:0] cfg_seed;
  wire [                NS*`SFJ_JET_ET_W-1:0] cfg_sum_thr;
  wire [     `SFJ_CNT_THRS*`SFJ_JET_ET_W-1:0] cfg_cnt_thr;
  wire [           `SFJ_EDGES*`SFJ_SUM_W-1:0] cfg_edge;
  wire [                  `SFJ_MASK_BITS-1:0] cfg_mask;
  wire [          `SFJ_COEFS*`SFJ_COEF_W-1:0] cfg_coef;
  wire [                `SFJ_MHT_TABLE_W-1:0] cfg_mht_cos;
  wire [                `SFJ_MHT_TABLE_W-1:0] cfg_mht_sin;
  wire [                  `SFJ_HEIGHTS_W-1:0] cfg_height;
  wire [                       `SFJ_ET_W-1:0] cfg_noise_em;
  wire [                       `SFJ_ET_W-1:0] cfg_noise_had;
  wire [                  `SFJ_CLU_ROI_W-1:0] cfg_roi_thr;
  wire [                   `SFJ_EG_THR_W-1:0] cfg_eg_thr;
  wire [              `SFJ_EG_HAD_VETO_W-1:0] cfg_eg_had_veto;
  wire [                      `SFJ_ISO_W-1:0] cfg_eg_em_iso;
  wire [                      `SFJ_ISO_W-1:0] cfg_eg_had_iso;
  wire [                   `SFJ_CLU_TC_W-1:0] cfg_tau_thr;
  wire [                      `SFJ_ISO_W-1:0] cfg_tau_em_iso;

  // Timing control
  wire [                    `SFJ_PHASE_W-1:0] ttc_rx_phase;
  wire [                     `SFJ_XNUM_W-1:0] ttc_rx_xnum;
  wire                                        ttc_rx_search;
  wire                                        ttc_rx_flush;
  wire                                        ttc_rx_drain_end;
  wire [                              TW-1:0] ttc_rx_tok;
  wire                                        csr_swap_req;
  wire                                        csr_resync;
  wire                                        csr_lat_clear;
  wire [                     `SFJ_XNUM_W-1:0] csr_orbit_len;
  wire                                        csr_spy_rec;
  wire [                                 2:0] csr_spy_slot;
  wire                                        ttc_locked;
  wire                                        ttc_resyncing;
  wire                                        ttc_swap_pending;
  wire                                        ttc_swap_busy;
  wire [                     `SFJ_XNUM_W-1:0] ttc_xnum;
  wire [                    `SFJ_PHASE_W-1:0] ttc_phase;
  wire [                                31:0] ttc_orbit_count;
  wire [                                 7:0] ttc_lat_last;
  wire [                                 7:0] ttc_lat_min;
  wire [                                 7:0] ttc_lat_max;
  wire                                        ttc_lat_valid;
  wire                                        ttc_marker_error;

  // Receivers
  wire [                              TW-1:0] rx_tok;
  wire [                              BW-1:0] rx_data;
  wire                                        rx_flags_valid;
  wire [                     `SFJ_XNUM_W-1:0] rx_flags_xnum;
  wire [                      `SFJ_LANES-1:0] rx_flags_miss;
  wire [                      `SFJ_LANES-1:0] rx_flags_mism;
  wire [                      `SFJ_LANES-1:0] rx_flags_crc;
  wire [                              BW-1:0] rx_spy_data;
  wire                                        rx_spy_valid;
  wire [                                 3:0] rx_spy_beat;
  wire [                              BW-1:0] csr_play_data;
  wire                                        csr_play_valid;

  // Conditioning
  wire [                              TW-1:0] cond_tok;
  wire [     `SFJ_GROUP_TOWERS*`SFJ_ET_W-1:0] cond_et;
  wire [               `SFJ_GROUP_TOWERS-1:0] cond_sat;
  wire [               `SFJ_GROUP_TOWERS-1:0] cond_bad;
  wire [    `SFJ_GROUP_WINDOWS*`SFJ_ET_W-1:0] cond_center_et;
  wire [           NS*`SFJ_GROUP_WINDOWS-1:0] cond_seed;
  wire [     `SFJ_GROUP_TOWERS*`SFJ_ET_W-1:0] cond_em_et;
  wire [     `SFJ_GROUP_TOWERS*`SFJ_ET_W-1:0] cond_had_et;
  wire [               `SFJ_GROUP_TOWERS-1:0] cond_em_sat;
  wire [               `SFJ_GROUP_TOWERS-1:0] cond_had_sat;
  wire [               `SFJ_GROUP_TOWERS-1:0] cond_em_bad;
  wire [               `SFJ_GROUP_TOWERS-1:0] cond_had_bad;

  // Summed-area tables
  wire [                              TW-1:0] sat_tok;
  wire [    `SFJ_GROUP_TOWERS*`SFJ_SUM_W-1:0] sat_sum;
  wire [    `SFJ_GROUP_TOWERS*`SFJ_CNT_W-1:0] sat_nsat;
  wire [    `SFJ_GROUP_TOWERS*`SFJ_CNT_W-1:0] sat_nbad;
  wire [    `SFJ_GROUP_WINDOWS*`SFJ_ET_W-1:0] sat_center_et;
  wire [           NS*`SFJ_GROUP_WINDOWS-1:0] sat_seed;
  wire [`SFJ_GROUP_TOWERS*`SFJ_CLU_SUM_W-1:0] sat_em_sum;
  wire [`SFJ_GROUP_TOWERS*`SFJ_CLU_SUM_W-1:0] sat_had_sum;
  wire [               `SFJ_GROUP_TOWERS-1:0] sat_em_sat;
  wire [               `SFJ_GROUP_TOWERS-1:0] sat_had_sat;
  wire [               `SFJ_GROUP_TOWERS-1:0] sat_em_bad;
  wire [               `SFJ_GROUP_TOWERS-1:0] sat_had_bad;

  // Line buffer
  localparam integer ROWSEL = NS * `SFJ_GROUP_ROWS * `SFJ_COLS;
  wire [                              TW-1:0] lbuf_tok;
  wire [               ROWSEL*`SFJ_SUM_W-1:0] lbuf_bot_sum;
  wire [               ROWSEL*`SFJ_SUM_W-1:0] lbuf_top_sum;
  wire [               ROWSEL*`SFJ_CNT_W-1:0] lbuf_bot_nsat;
  wire [               ROWSEL*`SFJ_CNT_W-1:0] lbuf_top_nsat;
  wire [               ROWSEL*`SFJ_CNT_W-1:0] lbuf_bot_nbad;
  wire [               ROWSEL*`SFJ_CNT_W-1:0] lbuf_top_nbad;
  wire [    `SFJ_GROUP_WINDOWS*`SFJ_ET_W-1:0] lbuf_center_et;
  wire [           NS*`SFJ_GROUP_WINDOWS-1:0] lbuf_seed;

  // Window sums
  wire [                              TW-1:0] win_tok;
  wire [NS*`SFJ_GROUP_WINDOWS*`SFJ_SUM_W-1:0] win_sum;
  wire [           NS*`SFJ_GROUP_WINDOWS-1:0] win_hsat;
  wire [           NS*`SFJ_GROUP_WINDOWS-1:0] win_hbad;
  wire [    `SFJ_GROUP_WINDOWS*`SFJ_ET_W-1:0] win_center_et;
  wire [           NS*`SFJ_GROUP_WINDOWS-1:0] win_seed;

  // Local maxima
  wire [                              TW-1:0] lmax_tok;
  wire [              NS*`SFJ_GROUP_CORE-1:0] lmax_cand;
  wire [   NS*`SFJ_GROUP_CORE*`SFJ_SUM_W-1:0] lmax_sum;
  wire [              NS*`SFJ_GROUP_CORE-1:0] lmax_hsat;
  wire [              NS*`SFJ_GROUP_CORE-1:0] lmax_hbad;

  // Compacted, subtracted and calibrated slots
  wire [                              TW-1:0] cmp_tok;
  wire [         NS*`SFJ_SLOTS*`SFJ_CS_W-1:0] cmp_slot;
  wire [                              TW-1:0] pu_tok;
  wire [         NS*`SFJ_SLOTS*`SFJ_PS_W-1:0] pu_slot;
  wire [                              TW-1:0] cal_tok;
  wire [        NS*`SFJ_SLOTS*`SFJ_JET_W-1:0] cal_jet;

  // Sorted lists
  wire [                              TW-1:0] merge_tok;
  wire [         NS*`SFJ_LIST*`SFJ_JET_W-1:0] merge_list;

  // Missing HT
  wire [                     `SFJ_XNUM_W-1:0] mht_xnum;
  wire [                   NS*`SFJ_MHT_W-1:0] mht_x;
  wire [                   NS*`SFJ_MHT_W-1:0] mht_y;
  wire [                              NS-1:0] mht_sat;

  // Cluster windows
  localparam integer ROI_SUMS = (`SFJ_GROUP_ROWS + 2) * (`SFJ_CORE_COLS + 2);
  wire [                     TW-1:0] clu_win_tok;
  wire [ROI_SUMS*`SFJ_CLU_ROI_W-1:0] clu_roi_sum;
  wire [     NA*`SFJ_CLU_CORE_W-1:0] clu_had_core;
  wire [     NA*`SFJ_CLU_RING_W-1:0] clu_em_ring;
  wire [     NA*`SFJ_CLU_RING_W-1:0] clu_had_ring;
  wire [       NA*`SFJ_CLU_EC_W-1:0] clu_em_cluster;
  wire [                     NA-1:0] clu_core_em_sat;
  wire [                     NA-1:0] clu_core_sat;
  wire [                     NA-1:0] clu_window_bad;

  // Cluster anchors, lists and frame
  wire [                     TW-1:0] max_tok;
  wire [                  NL*NA-1:0] max_cand;
  wire [    NL*NA*`SFJ_CLU_ET_W-1:0] max_et;
  wire [                  NL*NA-1:0] max_iso;
  wire [                  NL*NA-1:0] max_sat;
  wire [                     NA-1:0] max_bad;
  wire [                     TW-1:0] clu_sort_tok;
  wire [ NL*`SFJ_LIST*`SFJ_CR_W-1:0] clu_sort_list;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                        3:0] clu_beat;
  /* verilator lint_on UNUSEDSIGNAL */

  // Output frame
  wire [                        3:0] tx_beat;
  wire                               tx_spy_rec;
  wire [                        2:0] tx_spy_slot;

  sfj_ttc u_ttc (
      .clk           (clk),
      .rst_n         (rst_n),
      .orbit_marker  (orbit_marker),
      .swap_enable   (swap_enable),
      .m_rx_phase    (ttc_rx_phase),
      .m_rx_xnum     (ttc_rx_xnum),
      .m_rx_search   (ttc_rx_search),
      .m_rx_flush    (ttc_rx_flush),
      .m_rx_drain_end(ttc_rx_drain_end),
      .m_tok         (ttc_rx_tok),
      .s_swap_req    (csr_swap_req),
      .s_resync      (csr_resync),
      .s_lat_clear   (csr_lat_clear),
      .s_orbit_len   (csr_orbit_len),
      .s_spy_rec     (csr_spy_rec),
      .s_spy_slot    (csr_spy_slot),
      .s_out_first   (m_out_first),
      .s_out_data    (m_out_data[`SFJ_XNUM_W-1:0]),
      .m_locked      (ttc_locked),
      .m_resyncing   (ttc_resyncing),
      .m_swap_pending(ttc_swap_pending),
      .m_swap_busy   (ttc_swap_busy),
      .m_xnum        (ttc_xnum),
      .m_phase       (ttc_phase),
      .m_orbit_count (ttc_orbit_count),
      .m_lat_last    (ttc_lat_last),
      .m_lat_min     (ttc_lat_min),
      .m_lat_max     (ttc_lat_max),
      .m_lat_valid   (ttc_lat_valid),
      .m_marker_error(ttc_marker_error)
  );

  sfj_rx u_rx (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_lane_data  (s_lane_data),
      .s_phase      (ttc_rx_phase),
      .s_xnum       (ttc_rx_xnum),
      .s_search     (ttc_rx_search),
      .s_flush      (ttc_rx_flush),
      .s_drain_end  (ttc_rx_drain_end),
      .s_tok        (ttc_rx_tok),
      .s_play_data  (csr_play_data),
      .s_play_valid (csr_play_valid),
      .m_tok        (rx_tok),
      .m_data       (rx_data),
      .m_flags_valid(rx_flags_valid),
      .m_flags_xnum (rx_flags_xnum),
      .m_flags_miss (rx_flags_miss),
      .m_flags_mism (rx_flags_mism),
      .m_flags_crc  (rx_flags_crc),
      .m_spy_data   (rx_spy_data),
      .m_spy_valid  (rx_spy_valid),
      .m_spy_beat   (rx_spy_beat)
  );

  sfj_cond u_cond (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_tok          (rx_tok),
      .s_data         (rx_data),
      .s_cfg_mask     (cfg_mask),
      .s_cfg_noise    (cfg_noise),
      .s_cfg_seed     (cfg_seed),
      .s_cfg_noise_em (cfg_noise_em),
      .s_cfg_noise_had(cfg_noise_had),
      .m_tok          (cond_tok),
      .m_et           (cond_et),
      .m_sat          (cond_sat),
      .m_bad          (cond_bad),
      .m_center_et    (cond_center_et),
      .m_seed         (cond_seed),
      .m_em_et        (cond_em_et),
      .m_had_et       (cond_had_et),
      .m_em_sat       (cond_em_sat),
      .m_had_sat      (cond_had_sat),
      .m_em_bad       (cond_em_bad),
      .m_had_bad      (cond_had_bad)
  );

  sfj_sat u_sat (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_tok      (cond_tok),
      .s_et       (cond_et),
      .s_sat      (cond_sat),
      .s_bad      (cond_bad),
      .s_center_et(cond_center_et),
      .s_seed     (cond_seed),
      .s_em_et    (cond_em_et),
      .s_had_et   (cond_had_et),
      .s_em_sat   (cond_em_sat),
      .s_had_sat  (cond_had_sat),
      .s_em_bad   (cond_em_bad),
      .s_had_bad  (cond_had_bad),
      .m_tok      (sat_tok),
      .m_sum      (sat_sum),
      .m_nsat     (sat_nsat),
      .m_nbad     (sat_nbad),
      .m_center_et(sat_center_et),
      .m_seed     (sat_seed),
      .m_em_sum   (sat_em_sum),
      .m_had_sum  (sat_had_sum),
      .m_em_sat   (sat_em_sat),
      .m_had_sat  (sat_had_sat),
      .m_em_bad   (sat_em_bad),
      .m_had_bad  (sat_had_bad)
  );

  sfj_lbuf u_lbuf (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_tok       (sat_tok),
      .s_sum       (sat_sum),
      .s_nsat      (sat_nsat),
      .s_nbad      (sat_nbad),
      .s_center_et (sat_center_et),
      .s_seed      (sat_seed),
      .s_cfg_height(cfg_height),
      .m_tok       (lbuf_tok),
      .m_bot_sum   (lbuf_bot_sum),
      .m_top_sum   (lbuf_top_sum),
      .m_bot_nsat  (lbuf_bot_nsat),
      .m_top_nsat  (lbuf_top_nsat),
      .m_bot_nbad  (lbuf_bot_nbad),
      .m_top_nbad  (lbuf_top_nbad),
      .m_center_et (lbuf_center_et),
      .m_seed      (lbuf_seed)
  );

  sfj_win u_win (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_tok      (lbuf_tok),
      .s_bot_sum  (lbuf_bot_sum),
      .s_top_sum  (lbuf_top_sum),
      .s_bot_nsat (lbuf_bot_nsat),
      .s_top_nsat (lbuf_top_nsat),
      .s_bot_nbad (lbuf_bot_nbad),
      .s_top_nbad (lbuf_top_nbad),
      .s_center_et(lbuf_center_et),
      .s_seed     (lbuf_seed),
      .m_tok      (win_tok),
      .m_sum      (win_sum),
      .m_hsat     (win_hsat),
      .m_hbad     (win_hbad),
      .m_center_et(win_center_et),
      .m_seed     (win_seed)
  );

  sfj_lmax u_lmax (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_tok      (win_tok),
      .s_sum      (win_sum),
      .s_hsat     (win_hsat),
      .s_hbad     (win_hbad),
      .s_center_et(win_center_et),
      .s_seed     (win_seed),
      .m_tok      (lmax_tok),
      .m_cand     (lmax_cand),
      .m_sum      (lmax_sum),
      .m_hsat     (lmax_hsat),
      .m_hbad     (lmax_hbad)
  );

  sfj_sort_compact u_compact (
      .clk   (clk),
      .rst_n (rst_n),
      .s_tok (lmax_tok),
      .s_cand(lmax_cand),
      .s_sum (lmax_sum),
      .s_hsat(lmax_hsat),
      .s_hbad(lmax_hbad),
      .m_tok (cmp_tok),
      .m_slot(cmp_slot)
  );

  sfj_pu u_pu (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_cond_tok  (cond_tok),
      .s_cond_et   (cond_et),
      .s_cfg_cap   (cfg_cap),
      .s_cfg_height(cfg_height),
      .s_tok       (cmp_tok),
      .s_slot      (cmp_slot),
      .m_tok       (pu_tok),
      .m_slot      (pu_slot)
  );

  sfj_cal u_cal (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_tok     (pu_tok),
      .s_slot    (pu_slot),
      .s_cfg_edge(cfg_edge),
      .s_cfg_coef(cfg_coef),
      .m_tok     (cal_tok),
      .m_jet     (cal_jet)
  );

  sfj_sort_merge u_merge (
      .clk   (clk),
      .rst_n (rst_n),
      .s_tok (cal_tok),
      .s_jet (cal_jet),
      .m_tok (merge_tok),
      .m_list(merge_list)
  );

  sfj_mht u_mht (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_cal_tok    (cal_tok),
      .s_cal_jet    (cal_jet),
      .s_cfg_sum_thr(cfg_sum_thr),
      .s_cfg_mht_cos(cfg_mht_cos),
      .s_cfg_mht_sin(cfg_mht_sin),
      .m_mht_xnum   (mht_xnum),
      .m_mht_x      (mht_x),
      .m_mht_y      (mht_y),
      .m_mht_sat    (mht_sat)
  );

  sfj_clu_win u_clu_win (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_tok        (sat_tok),
      .s_em_sum     (sat_em_sum),
      .s_had_sum    (sat_had_sum),
      .s_em_sat     (sat_em_sat),
      .s_had_sat    (sat_had_sat),
      .s_em_bad     (sat_em_bad),
      .s_had_bad    (sat_had_bad),
      .m_tok        (clu_win_tok),
      .m_roi_sum    (clu_roi_sum),
      .m_had_core   (clu_had_core),
      .m_em_ring    (clu_em_ring),
      .m_had_ring   (clu_had_ring),
      .m_em_cluster (clu_em_cluster),
      .m_core_em_sat(clu_core_em_sat),
      .m_core_sat   (clu_core_sat),
      .m_window_bad (clu_window_bad)
  );

  sfj_clu_max u_clu_max (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_tok            (clu_win_tok),
      .s_roi_sum        (clu_roi_sum),
      .s_had_core       (clu_had_core),
      .s_em_ring        (clu_em_ring),
      .s_had_ring       (clu_had_ring),
      .s_em_cluster     (clu_em_cluster),
      .s_core_em_sat    (clu_core_em_sat),
      .s_core_sat       (clu_core_sat),
      .s_window_bad     (clu_window_bad),
      .s_cfg_roi_thr    (cfg_roi_thr),
      .s_cfg_eg_thr     (cfg_eg_thr),
      .s_cfg_eg_had_veto(cfg_eg_had_veto),
      .s_cfg_eg_em_iso  (cfg_eg_em_iso),
      .s_cfg_eg_had_iso (cfg_eg_had_iso),
      .s_cfg_tau_em_iso (cfg_tau_em_iso),
      .s_cfg_tau_thr    (cfg_tau_thr),
      .m_tok            (max_tok),
      .m_cand           (max_cand),
      .m_et             (max_et),
      .m_iso            (max_iso),
      .m_sat            (max_sat),
      .m_bad            (max_bad)
  );

  sfj_clu_sort u_clu_sort (
      .clk   (clk),
      .rst_n (rst_n),
      .s_tok (max_tok),
      .s_cand(max_cand),
      .s_et  (max_et),
      .s_iso (max_iso),
      .s_sat (max_sat),
      .s_bad (max_bad),
      .m_tok (clu_sort_tok),
      .m_list(clu_sort_list)
  );

  sfj_clu_tx u_clu_tx (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_cand_tok   (max_tok),
      .s_cand       (max_cand),
      .s_iso        (max_iso),
      .s_tok        (clu_sort_tok),
      .s_list       (clu_sort_list),
      .s_flags_valid(rx_flags_valid),
      .s_flags_xnum (rx_flags_xnum),
      .s_flags_miss (rx_flags_miss),
      .s_flags_mism (rx_flags_mism),
      .s_flags_crc  (rx_flags_crc),
      .m_clu_data   (m_clu_data),
      .m_clu_valid  (m_clu_valid),
      .m_clu_first  (m_clu_first),
      .m_clu_beat   (clu_beat)
  );

  sfj_tx u_tx (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_cal_tok     (cal_tok),
      .s_cal_jet     (cal_jet),
      .s_tok         (merge_tok),
      .s_list        (merge_list),
      .s_flags_valid (rx_flags_valid),
      .s_flags_xnum  (rx_flags_xnum),
      .s_flags_miss  (rx_flags_miss),
      .s_flags_mism  (rx_flags_mism),
      .s_flags_crc   (rx_flags_crc),
      .s_cfg_sum_thr (cfg_sum_thr),
      .s_cfg_cnt_thr (cfg_cnt_thr),
      .s_mht_xnum    (mht_xnum),
      .s_mht_x       (mht_x),
      .s_mht_y       (mht_y),
      .s_mht_sat     (mht_sat),
      .m_out_data    (m_out_data),
      .m_out_valid   (m_out_valid),
      .m_out_first   (m_out_first),
      .m_out_beat    (tx_beat),
      .m_out_spy_rec (tx_spy_rec),
      .m_out_spy_slot(tx_spy_slot)
  );

  sfj_csr u_csr (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_apb_psel       (s_apb_psel),
      .s_apb_penable    (s_apb_penable),
      .s_apb_pwrite     (s_apb_pwrite),
      .s_apb_paddr      (s_apb_paddr),
      .s_apb_pwdata     (s_apb_pwdata),
      .s_apb_pstrb      (s_apb_pstrb),
      .s_apb_pprot      (s_apb_pprot),
      .s_apb_pready     (s_apb_pready),
      .s_apb_prdata     (s_apb_prdata),
      .s_apb_pslverr    (s_apb_pslverr),
      .m_cfg_noise      (cfg_noise),
      .m_cfg_cap        (cfg_cap),
      .m_cfg_seed       (cfg_seed),
      .m_cfg_sum_thr    (cfg_sum_thr),
      .m_cfg_cnt_thr    (cfg_cnt_thr),
      .m_cfg_edge       (cfg_edge),
      .m_cfg_mask       (cfg_mask),
      .m_cfg_coef       (cfg_coef),
      .m_cfg_mht_cos    (cfg_mht_cos),
      .m_cfg_mht_sin    (cfg_mht_sin),
      .m_cfg_height     (cfg_height),
      .m_cfg_noise_em   (cfg_noise_em),
      .m_cfg_noise_had  (cfg_noise_had),
      .m_cfg_roi_thr    (cfg_roi_thr),
      .m_cfg_eg_thr     (cfg_eg_thr),
      .m_cfg_eg_had_veto(cfg_eg_had_veto),
      .m_cfg_eg_em_iso  (cfg_eg_em_iso),
      .m_cfg_eg_had_iso (cfg_eg_had_iso),
      .m_cfg_tau_thr    (cfg_tau_thr),
      .m_cfg_tau_em_iso (cfg_tau_em_iso),
      .m_swap_req       (csr_swap_req),
      .m_resync         (csr_resync),
      .m_lat_clear      (csr_lat_clear),
      .m_orbit_len      (csr_orbit_len),
      .s_locked         (ttc_locked),
      .s_resyncing      (ttc_resyncing),
      .s_swap_pending   (ttc_swap_pending),
      .s_swap_busy      (ttc_swap_busy),
      .s_xnum           (ttc_xnum),
      .s_phase          (ttc_phase),
      .s_orbit_count    (ttc_orbit_count),
      .s_lat_last       (ttc_lat_last),
      .s_lat_min        (ttc_lat_min),
      .s_lat_max        (ttc_lat_max),
      .s_lat_valid      (ttc_lat_valid),
      .s_marker_error   (ttc_marker_error),
      .s_flags_valid    (rx_flags_valid),
      .s_flags_miss     (rx_flags_miss),
      .s_flags_mism     (rx_flags_mism),
      .s_flags_crc      (rx_flags_crc),
      .s_tok            (ttc_rx_tok),
      .m_spy_rec        (csr_spy_rec),
      .m_spy_slot       (csr_spy_slot),
      .s_spy_in_data    (rx_spy_data),
      .s_spy_in_valid   (rx_spy_valid),
      .s_spy_in_beat    (rx_spy_beat),
      .s_spy_out_data   ({m_clu_data, m_out_data}),
      .s_spy_out_valid  (m_out_valid),
      .s_spy_out_beat   (tx_beat),
      .s_spy_out_rec    (tx_spy_rec),
      .s_spy_out_slot   (tx_spy_slot),
      .m_play_data      (csr_play_data),
      .m_play_valid     (csr_play_valid)
  );

endmodule

// verilog_format: off
`pragma diagnostic pop
// verilog_format: on
