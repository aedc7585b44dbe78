// Merger sort unit checker
`include "sfj_merge_defs.vh"

module sfj_merge_sort_chk (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       s_beat_valid,
    input logic [`SFM_BEAT_IDX_W-1:0] s_beat_index,
    input logic [      `SFM_IN_W-1:0] s_beat_data,
    input logic                       s_status_valid,
    input logic [     `SFM_PORTS-1:0] s_status_bad,
    input logic                       m_list_valid,
    input logic [                1:0] m_list_size,
    input logic [    `SFM_LIST_W-1:0] m_list
);

  // Hold off checks in reset and in the first clock after it
  // quiet_n changes at the falling edge, so every simulator reads the same
  // value at the rising edge, whichever order it updates the inputs in.
  logic rst_n_past;
  logic quiet_n;
  always_ff @(posedge clk) rst_n_past <= rst_n;
  always_ff @(negedge clk) quiet_n <= rst_n && rst_n_past;

  localparam int PORTS = `SFM_PORTS;
  localparam int LIST = `SFM_LIST;
  localparam int ENTRIES = PORTS * LIST;
  localparam int BEAT_W = `SFM_BEAT_W;
  localparam int JET_W = `SFM_JET_W;
  localparam int KEY_W = `SFM_KEY_W;
  localparam int FIRST_DELAY = 14;
  localparam int START_DELAY = 11;
  localparam logic [JET_W-1:0] SUSPECT_MASK = 32'd1 << `SFM_JET_SUSPECT;

  // Convert an instance jet word of port p, with its own suspect bit only
  function automatic logic [JET_W-1:0] convert(input logic [JET_W-1:0] raw, input int port);
    int column;
    logic [JET_W-1:0] word;
    if (!raw[`SFM_IN_VALID]) return '0;
    column = 16 * port + ((int'(raw[`SFM_IN_PHI]) - 6) % 16 + 16) % 16;
    word = '0;
    word[`SFM_JET_ET] = raw[`SFM_IN_ET];
    word[`SFM_JET_ETA] = raw[`SFM_IN_ETA];
    word[`SFM_JET_PHI] = 6'(unsigned'(column));
    word[`SFM_JET_SAT] = raw[`SFM_IN_SAT];
    word[`SFM_JET_SUSPECT] = raw[`SFM_IN_SUSPECT];
    word[`SFM_JET_VALID] = 1'b1;
    return word;
  endfunction

  function automatic logic [KEY_W-1:0] key_of(input logic [JET_W-1:0] word);
    return {
      word[`SFM_JET_VALID],
      word[`SFM_JET_ET],
      6'd63 - word[`SFM_JET_ETA],
      6'd63 - word[`SFM_JET_PHI]
    };
  endfunction

  // Keep the list beats and the bad ports of the slot
  logic [`SFM_IN_W-1:0] beat_copy[2:7];
  logic [PORTS-1:0] bad_copy;

  always_ff @(posedge clk) begin
    if (s_beat_valid && (s_beat_index >= 4'd2) && (s_beat_index <= 4'd7)) begin
      beat_copy[s_beat_index] <= s_beat_data;
    end
    if (s_status_valid) bad_copy <= s_status_bad;
  end

  // Convert the input entries of the size on the outputs
  logic [JET_W-1:0] input_word[ENTRIES];
  logic [JET_W-1:0] output_word[LIST];
  logic in_order;

  always_comb begin
    int size;
    size = (m_list_size > 2'd2) ? 0 : int'(m_list_size);
    in_order = 1'b1;
    for (int p = 0; p < PORTS; p++) begin
      for (int i = 0; i < LIST; i++) begin
        logic [`SFM_IN_W-1:0] beat;
        beat = beat_copy[2+2*size+i/8];
        input_word[p*LIST+i] = convert(beat[p*BEAT_W+JET_W*(i%8)+:JET_W], p);
        if ((i > 0) && (key_of(input_word[p*LIST+i-1]) < key_of(input_word[p*LIST+i]))) begin
          in_order = 1'b0;
        end
      end
    end
    for (int j = 0; j < LIST; j++) output_word[j] = m_list[j*JET_W+:JET_W];
  end

  // Judge every output entry against the inputs
  logic [LIST-1:0] empty_zero;
  logic [LIST-1:0] next_not_better;
  logic [LIST-1:0] from_input;
  logic [LIST-1:0] suspect_right;
  logic [ENTRIES-1:0] not_left_out;

  always_comb begin
    logic [KEY_W-1:0] lowest;
    lowest = key_of(output_word[0]);
    for (int j = 0; j < LIST; j++) begin
      logic [JET_W-1:0] word;
      word = output_word[j];
      if (key_of(word) < lowest) lowest = key_of(word);
      empty_zero[j] = word[`SFM_JET_VALID] || (word == '0);
      next_not_better[j] = (j == LIST - 1) || (key_of(word) >= key_of(output_word[j+1]));
      from_input[j] = !word[`SFM_JET_VALID];
      suspect_right[j] = !word[`SFM_JET_VALID];
      for (int e = 0; e < ENTRIES; e++) begin
        logic [JET_W-1:0] expected;
        expected = input_word[e];
        if ((expected | SUSPECT_MASK) == (word | SUSPECT_MASK)) from_input[j] = 1'b1;
        expected[`SFM_JET_SUSPECT] = expected[`SFM_JET_SUSPECT] |
            bad_copy[expected[`SFM_JET_PHI]>>4] | !in_order;
        if (expected == word) suspect_right[j] = 1'b1;
      end
    end
    for (int e = 0; e < ENTRIES; e++) begin
      not_left_out[e] = !input_word[e][`SFM_JET_VALID] || (key_of(input_word[e]) <= lowest);
      for (int j = 0; j < LIST; j++) begin
        if ((input_word[e] | SUSPECT_MASK) == (output_word[j] | SUSPECT_MASK)) begin
          not_left_out[e] = 1'b1;
        end
      end
    end
  end

  wire beat_header = s_beat_valid && (s_beat_index == `SFM_BEAT_HEADER);
  wire list_start = s_beat_valid && s_beat_index[0] && (s_beat_index >= 4'd3) &&
      (s_beat_index <= 4'd7);

  // Lists of sizes 0, 1 and 2 follow every slot, two clocks apart
  a_list_pulses :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) beat_header |->
      ##FIRST_DELAY (m_list_valid && (m_list_size == 2'd0))
      ##1 !m_list_valid ##1 (m_list_valid && (m_list_size == 2'd1))
      ##1 !m_list_valid ##1 (m_list_valid && (m_list_size == 2'd2)))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_list_expected :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) m_list_valid |-> $past(
      list_start, START_DELAY
  ) && ($past(
      s_beat_index, START_DELAY
  ) == {1'b0, m_list_size, 1'b1} + 4'd2))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Hold the list between pulses once one has been sent
  logic listed;

  always_ff @(posedge clk) begin
    if (!rst_n) listed <= 1'b0;
    else if (m_list_valid) listed <= 1'b1;
  end

  a_list_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) listed && !m_list_valid |->
      $stable(
      m_list
  ) && $stable(
      m_list_size
  ))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Merged list content
  // Out of order lists still give entries of the inputs, but the network
  // then neither sorts them nor keeps the best.
  a_list_sorted :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1)
      m_list_valid && in_order |-> &next_not_better)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_empty_zero :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) m_list_valid |-> &empty_zero)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_entry_from_input :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) m_list_valid |-> &from_input)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_entry_suspect :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1)
      m_list_valid |-> &suspect_right)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_none_left_out :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1)
      m_list_valid && in_order |-> &not_left_out)
  else
    sfj_chk_pkg::assertion_failed($sformatf("%m"), $sformatf(
                                  "size %0d leaves out inputs %h", m_list_size, ~not_left_out));

endmodule

bind sfj_merge_sort sfj_merge_sort_chk u_sfj_merge_sort_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_beat_valid  (s_beat_valid),
    .s_beat_index  (s_beat_index),
    .s_beat_data   (s_beat_data),
    .s_status_valid(s_status_valid),
    .s_status_bad  (s_status_bad),
    .m_list_valid  (m_list_valid),
    .m_list_size   (m_list_size),
    .m_list        (m_list)
);
