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
    input logic [      `SFM_IN_W-1:0] s_clu_beat_data,
    input logic [     `SFM_PORTS-1:0] s_status_clu_bad,
    input logic                       m_list_valid,
    input logic [                1:0] m_list_size,
    input logic [    `SFM_LIST_W-1:0] m_list,
    input logic                       m_clu_list_valid,
    input logic                       m_clu_list_kind,
    input logic [    `SFM_LIST_W-1:0] m_clu_list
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

  typedef logic [ENTRIES-1:0][JET_W-1:0] inputs_t;
  typedef logic [LIST-1:0][JET_W-1:0] outputs_t;

  // Judgement of one merged list
  typedef struct packed {
    logic [LIST-1:0]    empty_zero;
    logic [LIST-1:0]    next_not_better;
    logic [LIST-1:0]    from_input;
    logic [LIST-1:0]    listed_once;
    logic [LIST-1:0]    suspect_right;
    logic [LIST-1:0]    disorder_flagged;
    logic [ENTRIES-1:0] not_left_out;
  } verdict_t;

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

  // Convert an instance cluster word of port p, with its own suspect bit only
  function automatic logic [JET_W-1:0] convert_cluster(input logic [JET_W-1:0] raw, input int port);
    int column;
    logic [JET_W-1:0] word;
    if (!raw[`SFM_IN_CLU_VALID]) return '0;
    column = 16 * port + ((int'(raw[`SFM_IN_CLU_PHI]) - 6) % 16 + 16) % 16;
    word = '0;
    word[`SFM_CLU_ET] = raw[`SFM_IN_CLU_ET];
    word[`SFM_CLU_ETA] = raw[`SFM_IN_CLU_ETA];
    word[`SFM_CLU_PHI] = 6'(unsigned'(column));
    word[`SFM_CLU_ISO] = raw[`SFM_IN_CLU_ISO];
    word[`SFM_CLU_SAT] = raw[`SFM_IN_CLU_SAT];
    word[`SFM_CLU_SUSPECT] = raw[`SFM_IN_CLU_SUSPECT];
    word[`SFM_CLU_VALID] = 1'b1;
    return word;
  endfunction

  // Key of a merged word, a cluster ET zero-extended to 14 bits
  function automatic logic [KEY_W-1:0] key_of(input logic [JET_W-1:0] word, input logic cluster);
    if (cluster) begin
      return {
        word[`SFM_CLU_VALID],
        1'b0,
        word[`SFM_CLU_ET],
        6'd63 - word[`SFM_CLU_ETA],
        6'd63 - word[`SFM_CLU_PHI]
      };
    end
    return {
      word[`SFM_JET_VALID],
      word[`SFM_JET_ET],
      6'd63 - word[`SFM_JET_ETA],
      6'd63 - word[`SFM_JET_PHI]
    };
  endfunction

  function automatic logic [1:0] port_of(input logic [JET_W-1:0] word, input logic cluster);
    return cluster ? 2'(word[`SFM_CLU_PHI] >> 4) : 2'(word[`SFM_JET_PHI] >> 4);
  endfunction

  // Check that no list of a set descends
  function automatic logic ordered(input inputs_t words, input logic cluster);
    for (int e = 0; e < ENTRIES; e++) begin
      if (((e % LIST) != 0) && (key_of(words[e-1], cluster) < key_of(words[e], cluster))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Judge every output entry against the inputs of its own set
  // Words are compared with the suspect bit masked, except by suspect_right,
  // which adds the bad ports and the order flag to the instance's bit.
  function automatic verdict_t judge(input inputs_t inputs, input outputs_t outputs,
                                     input logic [PORTS-1:0] bad, input logic in_order,
                                     input logic cluster);
    verdict_t verdict;
    logic [KEY_W-1:0] lowest;
    lowest = key_of(outputs[0], cluster);
    for (int j = 0; j < LIST; j++) begin
      logic [JET_W-1:0] word;
      int copies_out;
      int copies_in;
      word = outputs[j];
      if (key_of(word, cluster) < lowest) lowest = key_of(word, cluster);
      verdict.empty_zero[j] = word[`SFM_JET_VALID] || (word == '0);
      verdict.next_not_better[j] = (j == LIST - 1) ||
          (key_of(word, cluster) >= key_of(outputs[j+1], cluster));
      verdict.from_input[j] = !word[`SFM_JET_VALID];
      verdict.suspect_right[j] = !word[`SFM_JET_VALID];
      verdict.disorder_flagged[j] = in_order || !word[`SFM_JET_VALID] || word[`SFM_JET_SUSPECT];
      copies_out = 0;
      copies_in = 0;
      for (int k = 0; k < LIST; k++) begin
        if ((outputs[k] | SUSPECT_MASK) == (word | SUSPECT_MASK)) copies_out++;
      end
      for (int e = 0; e < ENTRIES; e++) begin
        logic [JET_W-1:0] expected;
        expected = inputs[e];
        if ((expected | SUSPECT_MASK) == (word | SUSPECT_MASK)) begin
          verdict.from_input[j] = 1'b1;
          copies_in++;
        end
        expected[`SFM_JET_SUSPECT] = expected[`SFM_JET_SUSPECT] |
            bad[port_of(expected, cluster)] | !in_order;
        if (expected == word) verdict.suspect_right[j] = 1'b1;
      end
      verdict.listed_once[j] = !word[`SFM_JET_VALID] || (copies_out <= copies_in);
    end
    for (int e = 0; e < ENTRIES; e++) begin
      verdict.not_left_out[e] = !inputs[e][`SFM_JET_VALID] ||
          (key_of(inputs[e], cluster) <= lowest);
      for (int j = 0; j < LIST; j++) begin
        if ((inputs[e] | SUSPECT_MASK) == (outputs[j] | SUSPECT_MASK)) begin
          verdict.not_left_out[e] = 1'b1;
        end
      end
    end
    return verdict;
  endfunction

  // Keep the list beats of the slot
  // The cluster lists leave after the next slot's cluster beat 2 has
  // arrived, so a copy of their beats is taken at the status pulse.
  logic [`SFM_IN_W-1:0] beat_copy[2:7];
  logic [`SFM_IN_W-1:0] clu_beat_copy[2:5];
  logic [`SFM_IN_W-1:0] clu_slot_copy[2:5];
  logic [PORTS-1:0] bad_copy;
  logic [PORTS-1:0] clu_bad_copy;

  always_ff @(posedge clk) begin
    if (s_beat_valid && (s_beat_index >= 4'd2) && (s_beat_index <= 4'd7)) begin
      beat_copy[s_beat_index] <= s_beat_data;
    end
    if (s_beat_valid && (s_beat_index >= 4'd2) && (s_beat_index <= 4'd5)) begin
      clu_beat_copy[s_beat_index] <= s_clu_beat_data;
    end
    if (s_status_valid) begin
      bad_copy <= s_status_bad;
      clu_bad_copy <= s_status_clu_bad;
      clu_slot_copy <= clu_beat_copy;
    end
  end

  // Convert the input entries of the lists on the outputs
  inputs_t input_word;
  outputs_t output_word;
  inputs_t clu_input_word;
  outputs_t clu_output_word;
  logic in_order;
  logic clu_in_order;
  verdict_t verdict;
  verdict_t clu_verdict;

  always_comb begin
    int size;
    int kind;
    size = (m_list_size > 2'd2) ? 0 : int'(m_list_size);
    kind = int'(m_clu_list_kind);
    for (int p = 0; p < PORTS; p++) begin
      for (int i = 0; i < LIST; i++) begin
        logic [`SFM_IN_W-1:0] beat;
        beat = beat_copy[2+2*size+i/8];
        input_word[p*LIST+i] = convert(beat[p*BEAT_W+JET_W*(i%8)+:JET_W], p);
        beat = clu_slot_copy[2+2*kind+i/8];
        clu_input_word[p*LIST+i] = convert_cluster(beat[p*BEAT_W+JET_W*(i%8)+:JET_W], p);
      end
    end
    for (int j = 0; j < LIST; j++) begin
      output_word[j] = m_list[j*JET_W+:JET_W];
      clu_output_word[j] = m_clu_list[j*JET_W+:JET_W];
    end
    in_order = ordered(input_word, 1'b0);
    clu_in_order = ordered(clu_input_word, 1'b1);
    verdict = judge(input_word, output_word, bad_copy, in_order, 1'b0);
    clu_verdict = judge(clu_input_word, clu_output_word, clu_bad_copy, clu_in_order, 1'b1);
  end

  wire beat_header = s_beat_valid && (s_beat_index == `SFM_BEAT_HEADER);
  wire list_start = s_beat_valid && s_beat_index[0] && (s_beat_index >= 4'd3) &&
      (s_beat_index <= 4'd7);
  wire clu_list_start = s_beat_valid && (s_beat_index == 4'd4 || s_beat_index == 4'd6);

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

  // The five lists of a slot leave back to back
  a_sets_back_to_back :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) beat_header |->
      ##FIRST_DELAY (m_list_valid && !m_clu_list_valid)
      ##1 (!m_list_valid && m_clu_list_valid && !m_clu_list_kind)
      ##1 (m_list_valid && !m_clu_list_valid)
      ##1 (!m_list_valid && m_clu_list_valid && m_clu_list_kind)
      ##1 (m_list_valid && !m_clu_list_valid))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_clu_list_expected :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1)
      m_clu_list_valid |-> $past(
      clu_list_start, START_DELAY
  ) && ($past(
      s_beat_index, START_DELAY
  ) == {2'b01, m_clu_list_kind, 1'b0}))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Hold each list between pulses once one has been sent
  logic listed;
  logic clu_listed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      listed <= 1'b0;
      clu_listed <= 1'b0;
    end else begin
      if (m_list_valid) listed <= 1'b1;
      if (m_clu_list_valid) clu_listed <= 1'b1;
    end
  end

  a_list_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) listed && !m_list_valid |->
      $stable(
      m_list
  ) && $stable(
      m_list_size
  ))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_clu_list_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1)
      clu_listed && !m_clu_list_valid |-> $stable(
      m_clu_list
  ) && $stable(
      m_clu_list_kind
  ))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Merged jet list content
  // Out of order lists still give entries of the inputs, but the network
  // then neither sorts them nor keeps the best.
  a_list_sorted :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1)
      m_list_valid && in_order |-> &verdict.next_not_better)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_empty_zero :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1)
      m_list_valid |-> &verdict.empty_zero)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_entry_from_input :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1)
      m_list_valid |-> &verdict.from_input)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_entry_once :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1)
      m_list_valid |-> &verdict.listed_once)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_entry_suspect :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1)
      m_list_valid |-> &verdict.suspect_right)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_none_left_out :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1)
      m_list_valid && in_order |-> &verdict.not_left_out)
  else
    sfj_chk_pkg::assertion_failed(
        $sformatf("%m"), $sformatf(
        "size %0d leaves out inputs %h", m_list_size, ~verdict.not_left_out));

  // Merged cluster list content
  a_clu_list_sorted :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1)
      m_clu_list_valid && clu_in_order |-> &clu_verdict.next_not_better)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_clu_empty_zero :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1)
      m_clu_list_valid |-> &clu_verdict.empty_zero)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_clu_entry_from_input :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1)
      m_clu_list_valid |-> &clu_verdict.from_input)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_clu_entry_once :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1)
      m_clu_list_valid |-> &clu_verdict.listed_once)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_clu_disorder_flagged :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1)
      m_clu_list_valid |-> &clu_verdict.disorder_flagged)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_clu_entry_suspect :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1)
      m_clu_list_valid |-> &clu_verdict.suspect_right)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_clu_none_left_out :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1)
      m_clu_list_valid && clu_in_order |-> &clu_verdict.not_left_out)
  else
    sfj_chk_pkg::assertion_failed(
        $sformatf("%m"), $sformatf(
        "list %0d leaves out inputs %h", m_clu_list_kind, ~clu_verdict.not_left_out));

endmodule

bind sfj_merge_sort sfj_merge_sort_chk u_sfj_merge_sort_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_beat_valid    (s_beat_valid),
    .s_beat_index    (s_beat_index),
    .s_beat_data     (s_beat_data),
    .s_status_valid  (s_status_valid),
    .s_status_bad    (s_status_bad),
    .s_clu_beat_data (s_clu_beat_data),
    .s_status_clu_bad(s_status_clu_bad),
    .m_list_valid    (m_list_valid),
    .m_list_size     (m_list_size),
    .m_list          (m_list),
    .m_clu_list_valid(m_clu_list_valid),
    .m_clu_list_kind (m_clu_list_kind),
    .m_clu_list      (m_clu_list)
);
