// Merger receive unit checker
`include "sfj_merge_defs.vh"

module sfj_merge_rx_chk (
    input wire                                clk,
    input wire                                rst_n,
    input wire [              `SFM_PORTS-1:0] present,
    input wire [               `SFM_IN_W-1:0] tap_data,
    input wire                                start,
    input wire [              `SFM_PORTS-1:0] present_reg,
    input wire                                m_beat_valid,
    input wire [         `SFM_BEAT_IDX_W-1:0] m_beat_index,
    input wire [               `SFM_IN_W-1:0] m_beat_data,
    input wire [              `SFM_PORTS-1:0] m_included,
    input wire                                m_status_valid,
    input wire [              `SFM_PORTS-1:0] m_status_present,
    input wire [              `SFM_PORTS-1:0] m_status_excluded,
    input wire [              `SFM_PORTS-1:0] m_status_bad,
    input wire [              `SFM_PORTS-1:0] m_status_halo,
    input wire [             `SFM_XNUM_W-1:0] m_status_xnum,
    input wire [              `SFM_PORTS-1:0] m_status_offset_valid,
    input wire [`SFM_PORTS*`SFM_OFFSET_W-1:0] m_status_offset,
    input wire [              `SFM_PORTS-1:0] clu_present,
    input wire [               `SFM_IN_W-1:0] clu_tap_data,
    input wire [              `SFM_PORTS-1:0] clu_tap_valid,
    input wire [              `SFM_PORTS-1:0] clu_present_reg,
    input wire [               `SFM_IN_W-1:0] m_clu_beat_data,
    input wire [              `SFM_PORTS-1:0] m_clu_included,
    input wire [              `SFM_PORTS-1:0] m_status_clu_present,
    input wire [              `SFM_PORTS-1:0] m_status_clu_excluded,
    input wire [              `SFM_PORTS-1:0] m_status_clu_bad
);

  localparam int PORTS = `SFM_PORTS;
  localparam int BW = `SFM_BEAT_W;
  localparam int XW = `SFM_XNUM_W;
  localparam int OFW = `SFM_OFFSET_W;
  localparam int IW = `SFM_BEAT_IDX_W;
  localparam logic [IW-1:0] BEAT_LAST = IW'(`SFM_BEATS - 1);
  localparam int STATUS_AFTER = `SFM_BEATS;
  localparam int LW = `SFM_LANE_W;
  localparam int COLS = 28;
  localparam int HAD_BIT = 32;
  localparam int CORE_FIRST = `SFM_CORE_FIRST;
  localparam int CORE_LAST = `SFM_CORE_FIRST + `SFM_CORE_COLS - 1;
  localparam int CW = `SFM_CRC_W;
  localparam logic [CW-1:0] CRC_POLY = `SFM_CRC_POLY;

  // Hold off checks in reset and in the first clock after it
  // quiet_n changes at the falling edge, so every simulator reads the same
  // value at the rising edge, whichever order it updates the inputs in.
  logic rst_n_past;
  logic quiet_n;
  always_ff @(posedge clk) rst_n_past <= rst_n;
  always_ff @(negedge clk) quiet_n <= rst_n && rst_n_past;

  // Find whether the present ports carry one crossing number
  logic one_number;
  always_comb begin
    one_number = 1'b1;
    for (int first = 0; first < PORTS; first++) begin
      for (int second = 0; second < PORTS; second++) begin
        if (present[first] && present[second] &&
            tap_data[first*BW+:XW] != tap_data[second*BW+:XW]) begin
          one_number = 1'b0;
        end
      end
    end
  end

  // Gather the words of ports that are not included
  logic [PORTS-1:0] stray_word;
  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      stray_word[port] = !m_included[port] && m_beat_data[port*BW+:BW] != '0;
    end
  end

  // Find the halo errors of beat 0 in either layer
  // A halo lane is a column outside 6 to 21, and its hadronic lane sits
  // 32 bits above its EM lane in lanes 1 to 3.
  logic [PORTS-1:0] halo_now;
  logic [PORTS-1:0] halo_slot;
  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      halo_now[port] = 1'b0;
      for (int lane = 1; lane < 4; lane++) begin
        for (int c = 0; c < COLS; c++) begin
          if ((c < CORE_FIRST || c > CORE_LAST) &&
              (m_beat_data[port*BW+lane*LW+c] || m_beat_data[port*BW+lane*LW+HAD_BIT+c]))
            halo_now[port] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (m_beat_valid && m_beat_index == '0) halo_slot <= halo_now;
  end

  // Find the cluster frames that carry their jet frame's number
  logic [PORTS-1:0] clu_same_number;
  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      clu_same_number[port] = clu_tap_data[port*BW+:XW] == tap_data[port*BW+:XW];
    end
  end

  // Gather the cluster words that differ from the tap of the clock before
  // A word is kept only for an included frame with valid high, and is zero
  // otherwise.
  logic [PORTS*BW-1:0] clu_tap_data_past;
  logic [PORTS-1:0] clu_tap_valid_past;
  always_ff @(posedge clk) begin
    clu_tap_data_past  <= clu_tap_data;
    clu_tap_valid_past <= clu_tap_valid;
  end

  logic [PORTS-1:0] clu_stray_word;
  logic [PORTS-1:0] clu_word_wrong;
  logic [PORTS-1:0] clu_number_differs;
  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      clu_stray_word[port] = !m_clu_included[port] && m_clu_beat_data[port*BW+:BW] != '0;
      clu_word_wrong[port] = m_clu_beat_data[port*BW+:BW] !=
          (m_clu_included[port] && clu_tap_valid_past[port] ? clu_tap_data_past[port*BW+:BW] : '0);
      clu_number_differs[port] = m_clu_included[port] &&
          m_clu_beat_data[port*BW+:XW] != m_beat_data[port*BW+:XW];
    end
  end

  // Work out the bad cluster frames a bit at a time
  // The unit folds a whole beat into the CRC through parity trees, so this
  // serial form is a second derivation of the same sum.
  logic [PORTS*CW-1:0] clu_crc;
  logic [PORTS-1:0] clu_missing;
  logic [PORTS-1:0] clu_bad_expected;
  always_ff @(posedge clk) begin
    if (m_beat_valid) begin
      for (int port = 0; port < PORTS; port++) begin
        if (m_beat_index == '0) begin
          clu_crc[port*CW+:CW] <= crc_beat('1, m_clu_beat_data[port*BW+:BW]);
          clu_missing[port] <= 1'b0;
        end else if (m_beat_index != BEAT_LAST) begin
          clu_crc[port*CW+:CW] <= crc_beat(clu_crc[port*CW+:CW], m_clu_beat_data[port*BW+:BW]);
          clu_missing[port] <= clu_missing[port] || !clu_tap_valid_past[port];
        end else begin
          clu_bad_expected[port] <= m_clu_included[port] &&
              (clu_missing[port] || !clu_tap_valid_past[port] ||
               ~clu_crc[port*CW+:CW] != m_clu_beat_data[port*BW+:CW]);
        end
      end
    end
  end

  wire in_slot = m_beat_valid && m_beat_index != BEAT_LAST;
  wire last_beat = m_beat_valid && m_beat_index == BEAT_LAST;

  // Check that a slot runs through indices 0 to 11 in order
  a_index_in_range :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) m_beat_valid |-> m_beat_index <= BEAT_LAST)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_index_steps :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) in_slot |=> m_beat_valid && m_beat_index == $past(
      m_beat_index
  ) + 1'b1)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_slot_begins_at_zero :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) !in_slot |=> !m_beat_valid || m_beat_index == '0)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Check that slots start exactly on a delayed beat 0 outside a slot
  a_start_on_beat_zero :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) !in_slot && |present |=> m_beat_valid && m_beat_index == '0)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_idle_without_beat_zero :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) !in_slot && !(|present) |=> !m_beat_valid)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_start_decision :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) start == (!in_slot && |present))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Check the status pulse 12 clocks after beat 0 is on the outputs
  a_status_after_beat_zero :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) m_beat_valid && m_beat_index == '0 |-> ##STATUS_AFTER m_status_valid)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_status_after_last_beat :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) m_status_valid |-> $past(
      last_beat
  ))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_status_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) !m_status_valid |-> $stable(
      {
        m_status_present,
        m_status_excluded,
        m_status_bad,
        m_status_halo,
        m_status_xnum,
        m_status_offset_valid,
        m_status_offset
      }
  ))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Check the included and excluded masks
  a_included_present :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) m_beat_valid |-> m_included != '0 && (m_included & ~present_reg) == '0)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_included_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) in_slot |=> $stable(
      m_included
  ) && $stable(
      present_reg
  ))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_present_at_start :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) start |=> present_reg == $past(
      present
  ))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_one_number_includes_all :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) start && one_number |=> m_included == $past(
      present
  ))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_excluded_rest :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) m_status_valid |-> m_status_present == $past(
      present_reg
  ) && m_status_excluded == ($past(
      present_reg
  ) & ~$past(
      m_included
  )))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_flags_of_included :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) m_status_valid |-> ((m_status_bad | m_status_halo) & ~$past(
      m_included
  )) == '0)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_halo_both_layers :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) m_status_valid |-> m_status_halo == halo_slot)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_offsets_in_range :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) m_status_valid |-> offsets_in_range(
      m_status_offset_valid, m_status_offset
  ))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Check the zeroing of the beat data
  a_zero_not_included :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) m_beat_valid |-> stray_word == '0)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_zero_outside_slot :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) !m_beat_valid |-> m_beat_data == '0)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Check that a cluster beat 0 alone never starts a slot
  a_clu_no_start :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) !in_slot && !(|present) && |clu_present |=> !m_beat_valid && m_clu_beat_data == '0)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Check the cluster masks
  a_clu_included_of_jet :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) m_beat_valid |-> (m_clu_included & ~(m_included & clu_present_reg)) == '0)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_clu_included_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) in_slot |=> $stable(
      m_clu_included
  ) && $stable(
      clu_present_reg
  ))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_clu_present_at_start :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) start |=> clu_present_reg == $past(
      clu_present
  ))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_clu_included_at_start :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) start |=> m_clu_included == (m_included & $past(
      clu_present & clu_same_number
  )))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_clu_number_of_slot :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) m_beat_valid && m_beat_index == '0 |-> clu_number_differs == '0)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Check the cluster status
  a_clu_status_groups :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) m_status_valid |-> m_status_clu_present == $past(
      clu_present_reg
  ) && m_status_clu_excluded == ($past(
      clu_present_reg
  ) & ~$past(
      m_clu_included
  )))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_clu_excluded_present :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) m_status_valid |-> (m_status_clu_excluded & ~m_status_clu_present) == '0)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_clu_bad_included :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) m_status_valid |-> (m_status_clu_bad & ~$past(
      m_clu_included
  )) == '0)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_clu_bad_frame :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) m_status_valid |-> m_status_clu_bad == clu_bad_expected)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_clu_status_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) !m_status_valid |-> $stable(
      {m_status_clu_present, m_status_clu_excluded, m_status_clu_bad}
  ))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Check the zeroing of the cluster beat data
  a_clu_zero_not_included :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) m_beat_valid |-> clu_stray_word == '0)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_clu_word_of_tap :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) m_beat_valid |-> clu_word_wrong == '0)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_clu_zero_outside_slot :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) !m_beat_valid |-> m_clu_beat_data == '0)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Check that the outputs are quiet in the clock after a reset clock
  a_quiet_after_reset :
  assert property (@(posedge clk) !rst_n |=> !m_beat_valid && !m_status_valid && m_beat_data == '0)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_clu_quiet_after_reset :
  assert property (@(posedge clk) !rst_n |=> m_clu_beat_data == '0 && m_clu_included == '0 &&
      {m_status_clu_present, m_status_clu_excluded, m_status_clu_bad} == '0)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  function automatic logic offsets_in_range(input logic [PORTS-1:0] valid,
                                            input logic [PORTS*OFW-1:0] offset);
    offsets_in_range = 1'b1;
    for (int port = 0; port < PORTS; port++) begin
      if (valid[port] && (offset[port*OFW+:OFW] == '0 || offset[port*OFW+:OFW] > BEAT_LAST)) begin
        offsets_in_range = 1'b0;
      end
      if (!valid[port] && offset[port*OFW+:OFW] != '0) offsets_in_range = 1'b0;
    end
  endfunction

  // Step the reflected CRC-32 through one beat, lane 0 bit 0 first
  function automatic logic [CW-1:0] crc_beat(input logic [CW-1:0] state, input logic [BW-1:0] beat);
    crc_beat = state;
    for (int bit_index = 0; bit_index < BW; bit_index++) begin
      if (crc_beat[0] ^ beat[bit_index]) crc_beat = (crc_beat >> 1) ^ CRC_POLY;
      else crc_beat = crc_beat >> 1;
    end
  endfunction

endmodule

bind sfj_merge_rx sfj_merge_rx_chk u_sfj_merge_rx_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .present              (present),
    .tap_data             (tap_data),
    .start                (start),
    .present_reg          (present_reg),
    .m_beat_valid         (m_beat_valid),
    .m_beat_index         (m_beat_index),
    .m_beat_data          (m_beat_data),
    .m_included           (m_included),
    .m_status_valid       (m_status_valid),
    .m_status_present     (m_status_present),
    .m_status_excluded    (m_status_excluded),
    .m_status_bad         (m_status_bad),
    .m_status_halo        (m_status_halo),
    .m_status_xnum        (m_status_xnum),
    .m_status_offset_valid(m_status_offset_valid),
    .m_status_offset      (m_status_offset),
    .clu_present          (clu_present),
    .clu_tap_data         (clu_tap_data),
    .clu_tap_valid        (clu_tap_valid),
    .clu_present_reg      (clu_present_reg),
    .m_clu_beat_data      (m_clu_beat_data),
    .m_clu_included       (m_clu_included),
    .m_status_clu_present (m_status_clu_present),
    .m_status_clu_excluded(m_status_clu_excluded),
    .m_status_clu_bad     (m_status_clu_bad)
);
