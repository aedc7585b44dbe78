// Merger cover points
`include "sfj_merge_defs.vh"

module sfj_merge_cov (
    input logic                             clk,
    input logic                             rst_n,
    input logic [            `SFM_IN_W-1:0] s_in_data,
    input logic [           `SFM_PORTS-1:0] s_in_valid,
    input logic [           `SFM_PORTS-1:0] s_in_first,
    input logic [            `SFM_IN_W-1:0] s_clu_data,
    input logic [           `SFM_PORTS-1:0] s_clu_valid,
    input logic [           `SFM_PORTS-1:0] s_clu_first,
    input logic [          `SFM_BEAT_W-1:0] m_out_data,
    input logic                             m_out_valid,
    input logic                             m_out_first,
    input logic [          `SFM_BEAT_W-1:0] m_clu_data,
    input logic                             m_clu_valid,
    input logic                             m_clu_first,
    input logic                             s_apb_psel,
    input logic                             s_apb_penable,
    input logic                             s_apb_pwrite,
    input logic [      `SFM_APB_ADDR_W-1:0] s_apb_paddr,
    input logic [                     31:0] s_apb_pwdata,
    input logic [                      3:0] s_apb_pstrb,
    input logic                             s_apb_pready,
    input logic [                     31:0] s_apb_prdata,
    input logic                             s_apb_pslverr,
    input logic [        `SFM_DELAYS_W-1:0] cfg_delay,
    input logic                             rx_beat_valid,
    input logic [      `SFM_BEAT_IDX_W-1:0] rx_beat_index,
    input logic [            `SFM_IN_W-1:0] rx_beat_data,
    input logic                             rx_status_valid,
    input logic [           `SFM_PORTS-1:0] rx_status_present,
    input logic [           `SFM_PORTS-1:0] rx_status_excluded,
    input logic [           `SFM_PORTS-1:0] rx_status_bad,
    input logic [           `SFM_PORTS-1:0] rx_status_halo,
    input logic                             sum_mht_valid,
    input logic [`SFM_SIZES*`SFM_MHT_W-1:0] sum_mht_x,
    input logic [`SFM_SIZES*`SFM_MHT_W-1:0] sum_mht_y
);

  import sfj_merge_chk_pkg::*;

  localparam int PORTS = `SFM_PORTS;
  localparam int SIZES = `SFM_SIZES;
  localparam int XNUM_W = `SFM_XNUM_W;
  localparam int MHT_W = `SFM_MHT_W;
  localparam int LIST_BEAT_W = (LIST - 8) * JET_W;
  localparam logic [MHT_W-1:0] MHT_TOP = MHT_W'(1 << 24);
  localparam logic [MHT_W-1:0] MHT_BOTTOM = MHT_W'(-(1 << 24));

  logic rst_n_past;
  always_ff @(posedge clk) rst_n_past <= rst_n;

  // Slot starts rebuilt from the pins
  logic [PORTS-1:0] tap_valid;
  logic [PORTS*XNUM_W-1:0] tap_xnum;
  logic [PORTS-1:0] beat0;
  logic start;
  logic [4:0] since;
  logic seen;
  logic [19:1] hist;

  sfj_merge_slot_ref u_slot (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_in_valid (s_in_valid),
      .s_in_first (s_in_first),
      .s_in_data  (s_in_data),
      .s_cfg_delay(cfg_delay),
      .tap_valid  (tap_valid),
      .tap_xnum   (tap_xnum),
      .beat0      (beat0),
      .start      (start),
      .since      (since),
      .seen       (seen),
      .hist       (hist)
  );

  // Absent ports
  c_absent_p0 :
  cover property (@(posedge clk) disable iff (!rst_n) rx_status_valid && !rx_status_present[0]);

  c_absent_p1 :
  cover property (@(posedge clk) disable iff (!rst_n) rx_status_valid && !rx_status_present[1]);

  c_absent_p2 :
  cover property (@(posedge clk) disable iff (!rst_n) rx_status_valid && !rx_status_present[2]);

  c_absent_p3 :
  cover property (@(posedge clk) disable iff (!rst_n) rx_status_valid && !rx_status_present[3]);

  // Classify the crossing vote of four present ports
  // The pattern is kept until the status pulse of its slot, which comes
  // after the start of a back-to-back slot.
  logic vote_3_1;
  logic vote_2_2;
  logic vote_2_1_1;
  logic [2:0] vote_held;
  logic [2:0] vote_slot;

  always_comb begin
    int agree[PORTS];
    int pairs;
    int singles;
    int triples;
    pairs   = 0;
    singles = 0;
    triples = 0;
    for (int p = 0; p < PORTS; p++) begin
      agree[p] = 0;
      for (int q = 0; q < PORTS; q++) begin
        if (tap_xnum[p*XNUM_W+:XNUM_W] == tap_xnum[q*XNUM_W+:XNUM_W]) agree[p]++;
      end
      if (agree[p] == 1) singles++;
      if (agree[p] == 2) pairs++;
      if (agree[p] == 3) triples++;
    end
    vote_3_1   = beat0 == 4'hF && triples == 3 && singles == 1;
    vote_2_2   = beat0 == 4'hF && pairs == 4;
    vote_2_1_1 = beat0 == 4'hF && pairs == 2 && singles == 2;
  end

  always_ff @(posedge clk) begin
    if (start) vote_held <= {vote_2_1_1, vote_2_2, vote_3_1};
    if (hist[11]) vote_slot <= vote_held;
  end

  c_vote_3_1 :
  cover property (@(posedge clk) disable iff (!rst_n) rx_status_valid && vote_slot[0] && $countones(
      rx_status_excluded
  ) == 1);

  c_vote_2_2 :
  cover property (@(posedge clk) disable iff (!rst_n) rx_status_valid && vote_slot[1] && $countones(
      rx_status_excluded
  ) == 2);

  c_vote_2_1_1 :
  cover property (@(posedge clk) disable iff (!rst_n) rx_status_valid && vote_slot[2] && $countones(
      rx_status_excluded
  ) == 2);

  // Valid of the present ports through the slot
  logic [PORTS-1:0] slot_valid;
  logic [PORTS-1:0] slot_valid_all;
  logic [PORTS-1:0] valid_fall;
  logic in_slot;

  assign in_slot = since >= 5'd1 && since <= 5'd11;
  assign valid_fall = in_slot ? slot_valid & ~tap_valid : '0;

  always_ff @(posedge clk) begin
    if (start) slot_valid <= beat0;
    else if (in_slot) slot_valid <= slot_valid & tap_valid;
    if (since == 5'd11) slot_valid_all <= slot_valid & tap_valid;
  end

  c_bad_crc :
  cover property (@(posedge clk) disable iff (!rst_n)
                  rx_status_valid && |(rx_status_bad & slot_valid_all & rx_status_present & ~rx_status_excluded));

  c_valid_fall_b1 :
  cover property (@(posedge clk) disable iff (!rst_n) since == 5'd1 && |valid_fall);

  c_valid_fall_b2 :
  cover property (@(posedge clk) disable iff (!rst_n) since == 5'd2 && |valid_fall);

  c_valid_fall_b3 :
  cover property (@(posedge clk) disable iff (!rst_n) since == 5'd3 && |valid_fall);

  c_valid_fall_b4 :
  cover property (@(posedge clk) disable iff (!rst_n) since == 5'd4 && |valid_fall);

  c_valid_fall_b5 :
  cover property (@(posedge clk) disable iff (!rst_n) since == 5'd5 && |valid_fall);

  c_valid_fall_b6 :
  cover property (@(posedge clk) disable iff (!rst_n) since == 5'd6 && |valid_fall);

  c_valid_fall_b7 :
  cover property (@(posedge clk) disable iff (!rst_n) since == 5'd7 && |valid_fall);

  c_valid_fall_b8 :
  cover property (@(posedge clk) disable iff (!rst_n) since == 5'd8 && |valid_fall);

  c_valid_fall_b9 :
  cover property (@(posedge clk) disable iff (!rst_n) since == 5'd9 && |valid_fall);

  c_valid_fall_b10 :
  cover property (@(posedge clk) disable iff (!rst_n) since == 5'd10 && |valid_fall);

  c_valid_fall_b11 :
  cover property (@(posedge clk) disable iff (!rst_n) since == 5'd11 && |valid_fall);

  // Column flags from one layer's lane
  // Lanes 1 to 3 of beat 0 hold EM lane c in bit c and hadronic lane c in
  // bit 32+c. A port that is not included reads zero here.
  localparam int LANE_W = `SFM_LANE_W;
  localparam int COLS = 28;
  localparam int HAD_BIT = 32;

  logic flag_had_only;
  logic [PORTS-1:0] em_halo_now;
  logic [PORTS-1:0] had_halo_now;
  logic [PORTS-1:0] em_halo;
  logic [PORTS-1:0] had_halo;

  always_comb begin
    logic em_bit;
    logic had_bit;
    flag_had_only = 1'b0;
    em_halo_now   = '0;
    had_halo_now  = '0;
    for (int p = 0; p < PORTS; p++) begin
      for (int lane = 1; lane < 4; lane++) begin
        for (int c = 0; c < COLS; c++) begin
          em_bit  = rx_beat_data[p*BEAT_W+lane*LANE_W+c];
          had_bit = rx_beat_data[p*BEAT_W+lane*LANE_W+HAD_BIT+c];
          if (c >= `SFM_CORE_FIRST && c < `SFM_CORE_FIRST + `SFM_CORE_COLS) begin
            if (had_bit && !em_bit) flag_had_only = 1'b1;
          end else begin
            if (em_bit) em_halo_now[p] = 1'b1;
            if (had_bit) had_halo_now[p] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rx_beat_valid && rx_beat_index == 4'd0) begin
      em_halo  <= em_halo_now;
      had_halo <= had_halo_now;
    end
  end

  c_flag_had_only :
  cover property (@(posedge clk) disable iff (!rst_n) rx_beat_valid && rx_beat_index == 4'd0 && flag_had_only);

  c_halo_had_only :
  cover property (@(posedge clk) disable iff (!rst_n) rx_status_valid && |(rx_status_halo & had_halo & ~em_halo));

  // Unsorted lists of included ports
  logic [BEAT_W*PORTS-1:0] rx_beat_data_q;
  logic [PORTS-1:0] list_unsorted;

  always_ff @(posedge clk) rx_beat_data_q <= rx_beat_data;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      list_unsorted[p] = !port_list_in_order({rx_beat_data[p*BEAT_W+:LIST_BEAT_W],
                                              rx_beat_data_q[p*BEAT_W+:BEAT_W]}, 2'(unsigned'(p)));
    end
  end

  c_unsorted_s0 :
  cover property (@(posedge clk) disable iff (!rst_n) rx_beat_valid && rx_beat_index == 4'd3 && |list_unsorted);

  c_unsorted_s1 :
  cover property (@(posedge clk) disable iff (!rst_n) rx_beat_valid && rx_beat_index == 4'd5 && |list_unsorted);

  c_unsorted_s2 :
  cover property (@(posedge clk) disable iff (!rst_n) rx_beat_valid && rx_beat_index == 4'd7 && |list_unsorted);

  // Ignored beat 0 by offset
  logic ignored;
  logic ignored_last_q;
  assign ignored = in_slot && |beat0;

  always_ff @(posedge clk) ignored_last_q <= ignored && since == 5'd11;

  c_offset_1 :
  cover property (@(posedge clk) disable iff (!rst_n) ignored && since == 5'd1);

  c_offset_2 :
  cover property (@(posedge clk) disable iff (!rst_n) ignored && since == 5'd2);

  c_offset_3 :
  cover property (@(posedge clk) disable iff (!rst_n) ignored && since == 5'd3);

  c_offset_4 :
  cover property (@(posedge clk) disable iff (!rst_n) ignored && since == 5'd4);

  c_offset_5 :
  cover property (@(posedge clk) disable iff (!rst_n) ignored && since == 5'd5);

  c_offset_6 :
  cover property (@(posedge clk) disable iff (!rst_n) ignored && since == 5'd6);

  c_offset_7 :
  cover property (@(posedge clk) disable iff (!rst_n) ignored && since == 5'd7);

  c_offset_11 :
  cover property (@(posedge clk) disable iff (!rst_n) ignored && since == 5'd11);

  c_beat0_after_last :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past) start && since == 5'd12 && ignored_last_q);

  // DELAY change while frames arrive
  logic [`SFM_DELAYS_W-1:0] cfg_delay_q;
  always_ff @(posedge clk) cfg_delay_q <= cfg_delay;

  c_delay_change :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
                  cfg_delay != cfg_delay_q && (in_slot || start || |s_in_valid));

  // Gaps between slots
  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) start && seen && since == 5'd12);

  c_gap_1 :
  cover property (@(posedge clk) disable iff (!rst_n) start && seen && since == 5'd13);

  c_gap_2_to_11 :
  cover property (@(posedge clk) disable iff (!rst_n) start && seen && since >= 5'd14 && since <= 5'd23);

  c_gap_12_or_more :
  cover property (@(posedge clk) disable iff (!rst_n) start && seen && since >= 5'd24);

  // Resets in a slot and in an output frame
  logic [3:0] out_count;
  always_ff @(posedge clk) begin
    if (!rst_n || !m_out_valid) out_count <= '0;
    else if (m_out_first) out_count <= 4'd1;
    else if (out_count != 4'd15) out_count <= out_count + 4'd1;
  end

  c_reset_in_slot :
  cover property (@(posedge clk) !rst_n && rst_n_past && (in_slot || start));

  c_reset_in_frame :
  cover property (@(posedge clk) !rst_n && rst_n_past && m_out_valid && (m_out_first || out_count != 4'd11));

  // APB setup in the first clock after reset, completed
  logic setup;
  logic setup_after_reset;
  assign setup = s_apb_psel && !s_apb_penable;

  always_ff @(posedge clk) begin
    if (!rst_n) setup_after_reset <= 1'b0;
    else if (setup) setup_after_reset <= !rst_n_past;
  end

  c_apb_after_reset :
  cover property (@(posedge clk) disable iff (!rst_n) s_apb_pready && setup_after_reset);

  // Access phase held through a reset, answered with an error
  logic held_access;
  always_ff @(posedge clk) held_access <= rst_n && !rst_n_past && s_apb_psel && s_apb_penable;

  c_apb_held_reset :
  cover property (@(posedge clk) disable iff (!rst_n) held_access && s_apb_pready && s_apb_pslverr);

  // Saturated counter read, then CNT_CLEAR
  logic [`SFM_APB_ADDR_W-1:2] access_addr;
  logic access_write;
  logic access_clear;
  logic saturated_read;
  logic counter_addr;

  assign counter_addr = access_addr >= 14'h10 && access_addr <= 14'h1B;

  always_ff @(posedge clk) begin
    if (setup) begin
      access_addr  <= s_apb_paddr[`SFM_APB_ADDR_W-1:2];
      access_write <= s_apb_pwrite;
      access_clear <= s_apb_pwdata[0] && s_apb_pstrb[0];
    end
    if (!rst_n) saturated_read <= 1'b0;
    else if (s_apb_pready && !s_apb_pslverr && !access_write && counter_addr && s_apb_prdata == 32'h0000FFFF)
      saturated_read <= 1'b1;
  end

  c_saturated_clear :
  cover property (@(posedge clk) disable iff (!rst_n)
                  s_apb_pready && !s_apb_pslverr && access_write && access_addr == 14'h1 && access_clear &&
                  saturated_read);

  // Vector sums at the ends of the range
  logic mht_top;
  logic mht_bottom;
  always_comb begin
    mht_top = 1'b0;
    mht_bottom = 1'b0;
    for (int s = 0; s < SIZES; s++) begin
      if (sum_mht_x[s*MHT_W+:MHT_W] == MHT_TOP || sum_mht_y[s*MHT_W+:MHT_W] == MHT_TOP)
        mht_top = 1'b1;
      if (sum_mht_x[s*MHT_W+:MHT_W] == MHT_BOTTOM || sum_mht_y[s*MHT_W+:MHT_W] == MHT_BOTTOM)
        mht_bottom = 1'b1;
    end
  end

  c_mht_top :
  cover property (@(posedge clk) disable iff (!rst_n) sum_mht_valid && mht_top);

  c_mht_bottom :
  cover property (@(posedge clk) disable iff (!rst_n) sum_mht_valid && mht_bottom);

  // Rounding ties of the exact sums
  logic tie_even_now;
  logic tie_odd_now;
  logic tie_even;
  logic tie_odd;

  always_comb begin
    logic signed [`SFM_MHT_SUM_W-1:0] sum;
    tie_even_now = 1'b0;
    tie_odd_now  = 1'b0;
    for (int s = 0; s < SIZES; s++) begin
      sum = vector_sum(rx_beat_data, s);
      if (sum[`SFM_MHT_FRAC-1:0] == 10'd512) begin
        if (sum[`SFM_MHT_FRAC]) tie_odd_now = 1'b1;
        else tie_even_now = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rx_beat_valid && rx_beat_index == `SFM_BEAT_MHT_X) begin
      tie_even <= tie_even_now;
      tie_odd  <= tie_odd_now;
    end else if (rx_beat_valid && rx_beat_index == `SFM_BEAT_MHT_Y) begin
      tie_even <= tie_even || tie_even_now;
      tie_odd  <= tie_odd || tie_odd_now;
    end
  end

  c_tie_even :
  cover property (@(posedge clk) disable iff (!rst_n) sum_mht_valid && tie_even);

  c_tie_odd :
  cover property (@(posedge clk) disable iff (!rst_n) sum_mht_valid && tie_odd);

  // Cluster stream of each port
  logic [PORTS-1:0] clu_valid;
  logic [PORTS-1:0] clu_first;
  logic [`SFM_IN_W-1:0] clu_data;
  logic [`SFM_IN_W-1:0] clu_data_q;
  logic [PORTS-1:0] clu_beat0;

  sfj_merge_clu_tap u_clu_tap (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_clu_valid(s_clu_valid),
      .s_clu_first(s_clu_first),
      .s_clu_data (s_clu_data),
      .s_cfg_delay(cfg_delay),
      .tap_valid  (clu_valid),
      .tap_first  (clu_first),
      .tap_data   (clu_data)
  );

  assign clu_beat0 = clu_valid & clu_first;

  // Follow the cluster frames of the slot
  // The frame facts are kept at the last beat, S+11, until the merged
  // frames of the slot leave, which is after a back-to-back slot starts.
  logic [PORTS-1:0] clu_present;
  logic [PORTS-1:0] clu_slot_valid;
  logic [PORTS-1:0] clu_fall;
  logic [PORTS*XNUM_W-1:0] clu_xnum;
  logic [31:0] clu_crc[PORTS];
  logic [PORTS-1:0] clu_valid_all;
  logic [PORTS-1:0] clu_unsorted[`SFM_CLU_LISTS];
  logic [PORTS-1:0] clu_list_unsorted_now;
  logic [PORTS-1:0] clu_crc_wrong_now;
  logic [PORTS-1:0] held_present;
  logic [PORTS*XNUM_W-1:0] held_xnum;
  logic [PORTS-1:0] held_crc_wrong;
  logic [PORTS-1:0] held_valid_all;
  logic [PORTS-1:0] held_unsorted[`SFM_CLU_LISTS];

  assign clu_fall = in_slot ? clu_slot_valid & ~clu_valid : '0;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      clu_list_unsorted_now[p] = !port_clu_list_in_order(
          {clu_data[p*BEAT_W+:LIST_BEAT_W], clu_data_q[p*BEAT_W+:BEAT_W]}, 2'(unsigned'(p)));
      clu_crc_wrong_now[p] = ~clu_crc[p] != clu_data[p*BEAT_W+:32];
    end
  end

  always_ff @(posedge clk) begin
    clu_data_q <= clu_data;
    if (start) begin
      clu_present    <= clu_beat0;
      clu_slot_valid <= clu_beat0;
      clu_valid_all  <= '1;
      for (int p = 0; p < PORTS; p++) begin
        clu_xnum[p*XNUM_W+:XNUM_W] <= clu_data[p*BEAT_W+:XNUM_W];
        clu_crc[p] <= crc_beat(32'hFFFF_FFFF, clu_data[p*BEAT_W+:BEAT_W]);
      end
    end else if (in_slot) begin
      clu_slot_valid <= clu_slot_valid & clu_valid;
      clu_valid_all  <= clu_valid_all & clu_valid;
      if (since <= 5'd10) begin
        for (int p = 0; p < PORTS; p++) begin
          clu_crc[p] <= crc_beat(clu_crc[p], clu_data[p*BEAT_W+:BEAT_W]);
        end
      end
      if (since == 5'd3) clu_unsorted[0] <= clu_list_unsorted_now;
      if (since == 5'd5) clu_unsorted[1] <= clu_list_unsorted_now;
    end
    if (since == 5'd11) begin
      held_present     <= clu_present;
      held_xnum        <= clu_xnum;
      held_crc_wrong   <= clu_crc_wrong_now;
      held_valid_all   <= clu_valid_all & clu_valid;
      held_unsorted[0] <= clu_unsorted[0];
      held_unsorted[1] <= clu_unsorted[1];
    end
  end

  // Jet status of the slot from the merged jet frame, S+16
  logic header;
  logic [PORTS-1:0] jet_present;
  logic [PORTS-1:0] jet_excluded;
  logic [PORTS-1:0] jet_bad;
  logic [PORTS-1:0] clu_xnum_match;
  logic [PORTS-1:0] clu_included;
  logic [PORTS-1:0] clu_good;

  assign header       = hist[15];
  assign jet_present  = m_out_data[19:16];
  assign jet_excluded = m_out_data[23:20];
  assign jet_bad      = m_out_data[27:24];
  assign clu_good     = held_valid_all & ~held_crc_wrong;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      clu_xnum_match[p] = held_xnum[p*XNUM_W+:XNUM_W] == m_out_data[XNUM_W-1:0];
    end
    clu_included = jet_present & ~jet_excluded & held_present & clu_xnum_match;
  end

  c_clu_absent_jet_good :
  cover property (@(posedge clk) disable iff (!rst_n)
                  header && |(jet_present & ~jet_excluded & ~jet_bad & ~held_present));

  c_clu_jet_absent :
  cover property (@(posedge clk) disable iff (!rst_n) header && |(~jet_present & held_present));

  c_clu_xnum :
  cover property (@(posedge clk) disable iff (!rst_n)
                  header && |(jet_present & ~jet_excluded & held_present & ~clu_xnum_match));

  c_clu_jet_excluded :
  cover property (@(posedge clk) disable iff (!rst_n)
                  header && |(jet_present & jet_excluded & held_present & clu_good));

  c_clu_bad_crc :
  cover property (@(posedge clk) disable iff (!rst_n)
                  header && |(clu_included & held_valid_all & held_crc_wrong));

  c_clu_jet_bad :
  cover property (@(posedge clk) disable iff (!rst_n) header && |(jet_bad & clu_included & clu_good));

  c_clu_unsorted_eg :
  cover property (@(posedge clk) disable iff (!rst_n) header && |(clu_included & held_unsorted[0]));

  c_clu_unsorted_tau :
  cover property (@(posedge clk) disable iff (!rst_n) header && |(clu_included & held_unsorted[1]));

  // Cluster valid falling inside the slot
  c_clu_valid_fall_b1 :
  cover property (@(posedge clk) disable iff (!rst_n) since == 5'd1 && |clu_fall);

  c_clu_valid_fall_b2 :
  cover property (@(posedge clk) disable iff (!rst_n) since == 5'd2 && |clu_fall);

  c_clu_valid_fall_b3 :
  cover property (@(posedge clk) disable iff (!rst_n) since == 5'd3 && |clu_fall);

  c_clu_valid_fall_b4 :
  cover property (@(posedge clk) disable iff (!rst_n) since == 5'd4 && |clu_fall);

  c_clu_valid_fall_b5 :
  cover property (@(posedge clk) disable iff (!rst_n) since == 5'd5 && |clu_fall);

  c_clu_valid_fall_b6 :
  cover property (@(posedge clk) disable iff (!rst_n) since == 5'd6 && |clu_fall);

  c_clu_valid_fall_b7 :
  cover property (@(posedge clk) disable iff (!rst_n) since == 5'd7 && |clu_fall);

  c_clu_valid_fall_b8 :
  cover property (@(posedge clk) disable iff (!rst_n) since == 5'd8 && |clu_fall);

  c_clu_valid_fall_b9 :
  cover property (@(posedge clk) disable iff (!rst_n) since == 5'd9 && |clu_fall);

  c_clu_valid_fall_b10 :
  cover property (@(posedge clk) disable iff (!rst_n) since == 5'd10 && |clu_fall);

  c_clu_valid_fall_b11 :
  cover property (@(posedge clk) disable iff (!rst_n) since == 5'd11 && |clu_fall);

  // Cluster beat 0 inside and outside slots
  c_clu_beat0_s11 :
  cover property (@(posedge clk) disable iff (!rst_n) since == 5'd11 && |clu_beat0);

  c_clu_beat0_inside :
  cover property (@(posedge clk) disable iff (!rst_n) since >= 5'd1 && since <= 5'd10 && |clu_beat0);

  c_clu_beat0_no_slot :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past) !start && !in_slot && |clu_beat0);

  // Ports offset on both streams
  logic [PORTS-1:0] both_ignored;
  assign both_ignored = in_slot ? beat0 & clu_beat0 : '0;

  c_clu_offset_1 :
  cover property (@(posedge clk) disable iff (!rst_n) since == 5'd1 && |both_ignored);

  c_clu_offset_2 :
  cover property (@(posedge clk) disable iff (!rst_n) since == 5'd2 && |both_ignored);

  c_clu_offset_3 :
  cover property (@(posedge clk) disable iff (!rst_n) since == 5'd3 && |both_ignored);

  c_clu_offset_4 :
  cover property (@(posedge clk) disable iff (!rst_n) since == 5'd4 && |both_ignored);

  c_clu_offset_5 :
  cover property (@(posedge clk) disable iff (!rst_n) since == 5'd5 && |both_ignored);

  c_clu_offset_6 :
  cover property (@(posedge clk) disable iff (!rst_n) since == 5'd6 && |both_ignored);

  c_clu_offset_7 :
  cover property (@(posedge clk) disable iff (!rst_n) since == 5'd7 && |both_ignored);

  // Back-to-back slots with cluster frames
  c_clu_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
                  start && seen && since == 5'd12 && |held_present && |clu_beat0);

  // Cluster counter increment with CNT_CLEAR completing in S+15
  logic clear_done;
  logic clear_before_update;
  assign clear_done = s_apb_pready && !s_apb_pslverr && access_write && access_addr == 14'h1 && access_clear;

  always_ff @(posedge clk) begin
    if (!rst_n) clear_before_update <= 1'b0;
    else clear_before_update <= clear_done && hist[14];
  end

  c_clu_count_clear :
  cover property (@(posedge clk) disable iff (!rst_n)
                  header && clear_before_update && |(~clu_included | ~clu_good));

  // Reset in a slot with cluster frames, then an APB access
  logic clu_reset_cut;
  logic clu_reset_cut_held;
  assign clu_reset_cut = !rst_n && rst_n_past && (start ? |clu_beat0 : in_slot && |clu_present);

  always_ff @(posedge clk) begin
    if (!rst_n && rst_n_past) clu_reset_cut_held <= clu_reset_cut;
  end

  c_clu_reset_in_slot :
  cover property (@(posedge clk) clu_reset_cut);

  c_clu_apb_after_reset :
  cover property (@(posedge clk) disable iff (!rst_n) s_apb_pready && setup_after_reset && clu_reset_cut_held);

  // Merged cluster lists on the pins
  logic [3:0] clu_count;
  logic [3:0] clu_index;
  logic [BEAT_W-1:0] m_clu_data_q;
  logic clu_list_beat;
  logic [LIST*JET_W-1:0] clu_list;
  logic clu_list_short;
  logic clu_list_tie;
  logic [`SFM_CLU_LISTS-1:0] slot_unsorted;
  logic slot_bad;

  assign clu_index = m_clu_first ? 4'd0 : clu_count;
  assign clu_list_beat = m_clu_valid && clu_index inside {4'd3, 4'd5};
  assign clu_list = {m_clu_data[LIST_BEAT_W-1:0], m_clu_data_q};

  always_ff @(posedge clk) begin
    m_clu_data_q <= m_clu_data;
    if (!rst_n || !m_clu_valid) clu_count <= '0;
    else if (m_clu_first) clu_count <= 4'd1;
    else if (clu_count != 4'd15) clu_count <= clu_count + 4'd1;
    if (header) begin
      slot_unsorted[0] <= |(clu_included & held_unsorted[0]);
      slot_unsorted[1] <= |(clu_included & held_unsorted[1]);
      slot_bad <= |(clu_included & ~clu_good);
    end
  end

  // Ties on ET between neighbours of two ports
  always_comb begin
    logic [JET_W-1:0] word;
    logic [JET_W-1:0] following;
    logic [5:0] column;
    logic [5:0] following_column;
    clu_list_short = 1'b0;
    clu_list_tie   = 1'b0;
    for (int i = 0; i < LIST; i++) begin
      word = clu_list[i*JET_W+:JET_W];
      if (!word[`SFM_CLU_VALID]) clu_list_short = 1'b1;
      if (i < LIST - 1) begin
        following = clu_list[(i+1)*JET_W+:JET_W];
        column = word[`SFM_CLU_PHI];
        following_column = following[`SFM_CLU_PHI];
        if (word[`SFM_CLU_VALID] && following[`SFM_CLU_VALID]
            && word[`SFM_CLU_ET] == following[`SFM_CLU_ET] && column[5:4] != following_column[5:4])
          clu_list_tie = 1'b1;
      end
    end
  end

  c_clu_tie_ports :
  cover property (@(posedge clk) disable iff (!rst_n) clu_list_beat && clu_list_tie);

  c_clu_short_unsorted :
  cover property (@(posedge clk) disable iff (!rst_n)
                  clu_list_beat && clu_list_short && slot_unsorted[clu_index == 4'd5]);

  c_clu_short_bad :
  cover property (@(posedge clk) disable iff (!rst_n) clu_list_beat && clu_list_short && slot_bad);

endmodule

bind sfj_merge sfj_merge_cov u_sfj_merge_cov (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_in_data         (s_in_data),
    .s_in_valid        (s_in_valid),
    .s_in_first        (s_in_first),
    .s_clu_data        (s_clu_data),
    .s_clu_valid       (s_clu_valid),
    .s_clu_first       (s_clu_first),
    .m_out_data        (m_out_data),
    .m_out_valid       (m_out_valid),
    .m_out_first       (m_out_first),
    .m_clu_data        (m_clu_data),
    .m_clu_valid       (m_clu_valid),
    .m_clu_first       (m_clu_first),
    .s_apb_psel        (s_apb_psel),
    .s_apb_penable     (s_apb_penable),
    .s_apb_pwrite      (s_apb_pwrite),
    .s_apb_paddr       (s_apb_paddr),
    .s_apb_pwdata      (s_apb_pwdata),
    .s_apb_pstrb       (s_apb_pstrb),
    .s_apb_pready      (s_apb_pready),
    .s_apb_prdata      (s_apb_prdata),
    .s_apb_pslverr     (s_apb_pslverr),
    .cfg_delay         (u_csr.m_cfg_delay),
    .rx_beat_valid     (u_rx.m_beat_valid),
    .rx_beat_index     (u_rx.m_beat_index),
    .rx_beat_data      (u_rx.m_beat_data),
    .rx_status_valid   (u_rx.m_status_valid),
    .rx_status_present (u_rx.m_status_present),
    .rx_status_excluded(u_rx.m_status_excluded),
    .rx_status_bad     (u_rx.m_status_bad),
    .rx_status_halo    (u_rx.m_status_halo),
    .sum_mht_valid     (u_sum.m_mht_valid),
    .sum_mht_x         (u_sum.m_mht_x),
    .sum_mht_y         (u_sum.m_mht_y)
);
