// Merger checker
`include "sfj_merge_defs.vh"

package sfj_merge_chk_pkg;

  localparam int KEY_W = `SFM_KEY_W;
  localparam int LIST = `SFM_LIST;
  localparam int JET_W = `SFM_JET_W;
  localparam int BEAT_W = `SFM_BEAT_W;
  localparam int CLU_KEY_W = 1 + `SFM_CLU_ET_W + `SFM_ETA_W + `SFM_PHI_W;

  // Key of an instance jet word on port p
  function automatic logic [KEY_W-1:0] port_key(input logic [JET_W-1:0] word,
                                                input logic [1:0] port);
    logic [3:0] column;
    logic [5:0] global_column;
    column = 4'(word[`SFM_IN_PHI] - 5'd6);
    global_column = {port, column};
    if (!word[`SFM_IN_VALID]) port_key = '0;
    else port_key = {1'b1, word[`SFM_IN_ET], 6'd63 - word[`SFM_IN_ETA], 6'd63 - global_column};
  endfunction

  // Key of a merged jet word
  function automatic logic [KEY_W-1:0] merged_key(input logic [JET_W-1:0] word);
    if (!word[`SFM_JET_VALID]) merged_key = '0;
    else
      merged_key = {
        1'b1, word[`SFM_JET_ET], 6'd63 - word[`SFM_JET_ETA], 6'd63 - word[`SFM_JET_PHI]
      };
  endfunction

  // List of one port in order, entry i at 32i of the two list beats
  function automatic logic port_list_in_order(input logic [LIST*JET_W-1:0] words,
                                              input logic [1:0] port);
    logic [KEY_W-1:0] previous;
    logic [KEY_W-1:0] current;
    port_list_in_order = 1'b1;
    previous = '0;
    for (int i = 0; i < LIST; i++) begin
      current = port_key(words[i*JET_W+:JET_W], port);
      if (i > 0 && current > previous) port_list_in_order = 1'b0;
      previous = current;
    end
  endfunction

  function automatic logic merged_list_in_order(input logic [LIST*JET_W-1:0] words);
    logic [KEY_W-1:0] previous;
    logic [KEY_W-1:0] current;
    merged_list_in_order = 1'b1;
    previous = '0;
    for (int i = 0; i < LIST; i++) begin
      current = merged_key(words[i*JET_W+:JET_W]);
      if (i > 0 && current > previous) merged_list_in_order = 1'b0;
      previous = current;
    end
  endfunction

  function automatic logic merged_empty_zero(input logic [LIST*JET_W-1:0] words);
    merged_empty_zero = 1'b1;
    for (int i = 0; i < LIST; i++) begin
      if (!words[i*JET_W+`SFM_JET_VALID] && words[i*JET_W+:JET_W] != '0) merged_empty_zero = 1'b0;
    end
  endfunction

  // Key of an instance cluster word on port p
  function automatic logic [CLU_KEY_W-1:0] port_clu_key(input logic [JET_W-1:0] word,
                                                        input logic [1:0] port);
    logic [3:0] column;
    logic [5:0] global_column;
    column = 4'(word[`SFM_IN_CLU_PHI] - 5'd6);
    global_column = {port, column};
    if (!word[`SFM_IN_CLU_VALID]) port_clu_key = '0;
    else
      port_clu_key = {
        1'b1, word[`SFM_IN_CLU_ET], 6'd63 - word[`SFM_IN_CLU_ETA], 6'd63 - global_column
      };
  endfunction

  function automatic logic port_clu_list_in_order(input logic [LIST*JET_W-1:0] words,
                                                  input logic [1:0] port);
    logic [CLU_KEY_W-1:0] previous;
    logic [CLU_KEY_W-1:0] current;
    port_clu_list_in_order = 1'b1;
    previous = '0;
    for (int i = 0; i < LIST; i++) begin
      current = port_clu_key(words[i*JET_W+:JET_W], port);
      if (i > 0 && current > previous) port_clu_list_in_order = 1'b0;
      previous = current;
    end
  endfunction

  // Key of a merged cluster word
  function automatic logic [CLU_KEY_W-1:0] merged_clu_key(input logic [JET_W-1:0] word);
    if (!word[`SFM_CLU_VALID]) merged_clu_key = '0;
    else
      merged_clu_key = {
        1'b1, word[`SFM_CLU_ET], 6'd63 - word[`SFM_CLU_ETA], 6'd63 - word[`SFM_CLU_PHI]
      };
  endfunction

  function automatic logic merged_clu_list_in_order(input logic [LIST*JET_W-1:0] words);
    logic [CLU_KEY_W-1:0] previous;
    logic [CLU_KEY_W-1:0] current;
    merged_clu_list_in_order = 1'b1;
    previous = '0;
    for (int i = 0; i < LIST; i++) begin
      current = merged_clu_key(words[i*JET_W+:JET_W]);
      if (i > 0 && current > previous) merged_clu_list_in_order = 1'b0;
      previous = current;
    end
  endfunction

  // Merged cluster list with every valid entry suspect
  function automatic logic merged_clu_list_flagged(input logic [LIST*JET_W-1:0] words);
    merged_clu_list_flagged = 1'b1;
    for (int i = 0; i < LIST; i++) begin
      if (words[i*JET_W+`SFM_CLU_VALID] && !words[i*JET_W+`SFM_CLU_SUSPECT])
        merged_clu_list_flagged = 1'b0;
    end
  endfunction

  function automatic logic merged_clu_empty_zero(input logic [LIST*JET_W-1:0] words);
    merged_clu_empty_zero = 1'b1;
    for (int i = 0; i < LIST; i++) begin
      if (!words[i*JET_W+`SFM_CLU_VALID] && words[i*JET_W+:JET_W] != '0)
        merged_clu_empty_zero = 1'b0;
    end
  endfunction

  // Bits that beat b of the merged cluster frame may set
  function automatic logic [BEAT_W-1:0] clu_used_bits(input logic [3:0] beat);
    clu_used_bits = '0;
    case (beat)
      4'd0: clu_used_bits = {{192{1'b1}}, 32'd0, 32'h0FFF_0FFF};
      4'd1: clu_used_bits[39:0] = '1;
      4'd2, 4'd4: for (int w = 0; w < 8; w++) clu_used_bits[32*w+:32] = 32'h1FFF_FFFF;
      4'd3, 4'd5: for (int w = 0; w < 4; w++) clu_used_bits[32*w+:32] = 32'h1FFF_FFFF;
      4'd6: clu_used_bits = {{192{1'b1}}, 64'd0};
      4'd11: clu_used_bits[31:0] = '1;
      default: clu_used_bits = '0;
    endcase
  endfunction

  // CRC-32 of one beat, bytes from the least significant, each from bit 0
  function automatic logic [31:0] crc_beat(input logic [31:0] crc, input logic [BEAT_W-1:0] beat);
    crc_beat = crc;
    for (int i = 0; i < BEAT_W; i++) begin
      if (crc_beat[0] ^ beat[i]) crc_beat = (crc_beat >> 1) ^ `SFM_CRC_POLY;
      else crc_beat = crc_beat >> 1;
    end
  endfunction

  // Exact vector sum of the four ports, lane s of a beat
  function automatic logic signed [`SFM_MHT_SUM_W-1:0] vector_sum(input logic [`SFM_IN_W-1:0] beat,
                                                                  input int size);
    vector_sum = '0;
    for (int p = 0; p < `SFM_PORTS; p++) begin
      vector_sum += `SFM_MHT_SUM_W'(signed'(beat[p*`SFM_BEAT_W+size*`SFM_LANE_W+:`SFM_IN_MHT_W]));
    end
  endfunction

  // Round to 0.25 GeV, ties to even
  function automatic logic [`SFM_MHT_W-1:0] round_vector(
      input logic signed [`SFM_MHT_SUM_W-1:0] sum);
    logic signed [`SFM_MHT_SUM_W-1:0] quotient;
    logic [`SFM_MHT_FRAC-1:0] remainder;
    quotient  = sum >>> `SFM_MHT_FRAC;
    remainder = sum[`SFM_MHT_FRAC-1:0];
    if (remainder > 10'd512 || (remainder == 10'd512 && quotient[0])) quotient += 1;
    round_vector = quotient[`SFM_MHT_W-1:0];
  endfunction

endpackage

// Reference slot timing from the pins and the DELAY registers
// Clock u of this model shows the delayed word of clock u - 1, as the slot
// logic of the receiver does, so a slot that starts in S is seen in S+1
// and hist[k] holds the start of S+1-k.
module sfj_merge_slot_ref (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic [            `SFM_PORTS-1:0] s_in_valid,
    input  logic [            `SFM_PORTS-1:0] s_in_first,
    input  logic [             `SFM_IN_W-1:0] s_in_data,
    input  logic [         `SFM_DELAYS_W-1:0] s_cfg_delay,
    output logic [            `SFM_PORTS-1:0] tap_valid,
    output logic [`SFM_PORTS*`SFM_XNUM_W-1:0] tap_xnum,
    output logic [            `SFM_PORTS-1:0] beat0,
    output logic                              start,
    output logic [                       4:0] since,
    output logic                              seen,
    output logic [                      19:1] hist
);

  localparam int PORTS = `SFM_PORTS;
  localparam int STAGES = 7;
  localparam int XNUM_W = `SFM_XNUM_W;
  localparam logic [4:0] IDLE = 5'd31;

  logic [PORTS-1:0] entry_valid;
  logic [PORTS-1:0] entry_first;
  logic [PORTS*XNUM_W-1:0] entry_xnum;
  logic [PORTS-1:0] line_valid[STAGES];
  logic [PORTS-1:0] line_first[STAGES];
  logic [PORTS*XNUM_W-1:0] line_xnum[STAGES];
  logic [PORTS-1:0] tap_first;

  // Entry registers and delay line, words of a reset clock without valid
  always_ff @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      entry_xnum[p*XNUM_W+:XNUM_W] <= s_in_data[p*`SFM_BEAT_W+:XNUM_W];
    end
    line_xnum[0] <= entry_xnum;
    for (int k = 1; k < STAGES; k++) line_xnum[k] <= line_xnum[k-1];
    if (!rst_n) begin
      entry_valid <= '0;
      entry_first <= '0;
      for (int k = 0; k < STAGES; k++) begin
        line_valid[k] <= '0;
        line_first[k] <= '0;
      end
    end else begin
      entry_valid   <= s_in_valid;
      entry_first   <= s_in_first;
      line_valid[0] <= entry_valid;
      line_first[0] <= entry_first;
      for (int k = 1; k < STAGES; k++) begin
        line_valid[k] <= line_valid[k-1];
        line_first[k] <= line_first[k-1];
      end
    end
  end

  // Tap of each port by its DELAY of this clock
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      int delay;
      delay = int'(s_cfg_delay[p*`SFM_DELAY_W+:`SFM_DELAY_W]);
      if (delay == 0) begin
        tap_valid[p] = entry_valid[p];
        tap_first[p] = entry_first[p];
        tap_xnum[p*XNUM_W+:XNUM_W] = entry_xnum[p*XNUM_W+:XNUM_W];
      end else begin
        tap_valid[p] = line_valid[delay-1][p];
        tap_first[p] = line_first[delay-1][p];
        tap_xnum[p*XNUM_W+:XNUM_W] = line_xnum[delay-1][p*XNUM_W+:XNUM_W];
      end
    end
  end

  // Slot starts
  assign beat0 = tap_valid & tap_first;
  assign start = (|beat0) && since >= 5'd12;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since <= IDLE;
      seen  <= 1'b0;
      hist  <= '0;
    end else begin
      if (start) since <= 5'd1;
      else if (since != IDLE) since <= since + 5'd1;
      if (start) seen <= 1'b1;
      hist <= {hist[18:1], start};
    end
  end

endmodule

// Cluster stream delayed as the jet stream, from the pins and the DELAY registers
// Clock u shows the delayed word of clock u - 1, as in sfj_merge_slot_ref, and
// a word with valid low reads as zero.
module sfj_merge_clu_tap (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic [   `SFM_PORTS-1:0] s_clu_valid,
    input  logic [   `SFM_PORTS-1:0] s_clu_first,
    input  logic [    `SFM_IN_W-1:0] s_clu_data,
    input  logic [`SFM_DELAYS_W-1:0] s_cfg_delay,
    output logic [   `SFM_PORTS-1:0] tap_valid,
    output logic [   `SFM_PORTS-1:0] tap_first,
    output logic [    `SFM_IN_W-1:0] tap_data
);

  localparam int PORTS = `SFM_PORTS;
  localparam int STAGES = 7;
  localparam int BEAT_W = `SFM_BEAT_W;

  logic [PORTS-1:0] entry_valid;
  logic [PORTS-1:0] entry_first;
  logic [`SFM_IN_W-1:0] entry_data;
  logic [PORTS-1:0] line_valid[STAGES];
  logic [PORTS-1:0] line_first[STAGES];
  logic [`SFM_IN_W-1:0] line_data[STAGES];

  // Entry registers and delay line, words of a reset clock without valid
  always_ff @(posedge clk) begin
    entry_data   <= s_clu_data;
    line_data[0] <= entry_data;
    for (int k = 1; k < STAGES; k++) line_data[k] <= line_data[k-1];
    if (!rst_n) begin
      entry_valid <= '0;
      entry_first <= '0;
      for (int k = 0; k < STAGES; k++) begin
        line_valid[k] <= '0;
        line_first[k] <= '0;
      end
    end else begin
      entry_valid   <= s_clu_valid;
      entry_first   <= s_clu_first;
      line_valid[0] <= entry_valid;
      line_first[0] <= entry_first;
      for (int k = 1; k < STAGES; k++) begin
        line_valid[k] <= line_valid[k-1];
        line_first[k] <= line_first[k-1];
      end
    end
  end

  // Tap of each port by its DELAY of this clock
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      int delay;
      delay = int'(s_cfg_delay[p*`SFM_DELAY_W+:`SFM_DELAY_W]);
      if (delay == 0) begin
        tap_valid[p] = entry_valid[p];
        tap_first[p] = entry_first[p];
        tap_data[p*BEAT_W+:BEAT_W] = entry_data[p*BEAT_W+:BEAT_W];
      end else begin
        tap_valid[p] = line_valid[delay-1][p];
        tap_first[p] = line_first[delay-1][p];
        tap_data[p*BEAT_W+:BEAT_W] = line_data[delay-1][p*BEAT_W+:BEAT_W];
      end
      if (!tap_valid[p]) tap_data[p*BEAT_W+:BEAT_W] = '0;
    end
  end

endmodule

module sfj_merge_chk (
    input logic                             clk,
    input logic                             rst_n,
    input logic [            `SFM_IN_W-1:0] s_in_data,
    input logic [           `SFM_PORTS-1:0] s_in_valid,
    input logic [           `SFM_PORTS-1:0] s_in_first,
    input logic [          `SFM_BEAT_W-1:0] m_out_data,
    input logic                             m_out_valid,
    input logic                             m_out_first,
    input logic [          `SFM_BEAT_W-1:0] m_clu_data,
    input logic                             m_clu_valid,
    input logic                             m_clu_first,
    input logic                             s_apb_psel,
    input logic                             s_apb_penable,
    input logic                             s_apb_pready,
    input logic                             s_apb_pslverr,
    input logic [        `SFM_DELAYS_W-1:0] cfg_delay,
    input logic                             rx_beat_valid,
    input logic [      `SFM_BEAT_IDX_W-1:0] rx_beat_index,
    input logic [            `SFM_IN_W-1:0] rx_beat_data,
    input logic                             rx_status_valid,
    input logic                             sort_beat_valid,
    input logic [      `SFM_BEAT_IDX_W-1:0] sort_beat_index,
    input logic [            `SFM_IN_W-1:0] sort_beat_data,
    input logic                             sort_list_valid,
    input logic [                      1:0] sort_list_size,
    input logic                             sum_sums_valid,
    input logic                             sum_mht_valid,
    input logic [`SFM_SIZES*`SFM_MHT_W-1:0] sum_mht_x,
    input logic [`SFM_SIZES*`SFM_MHT_W-1:0] sum_mht_y,
    input logic [           `SFM_SIZES-1:0] sum_mht_sat
);

  import sfj_merge_chk_pkg::*;

  localparam int PORTS = `SFM_PORTS;
  localparam int SIZES = `SFM_SIZES;
  localparam int LIST_BEAT_W = (LIST - 8) * JET_W;
  localparam int MHT_W = `SFM_MHT_W;

  // Hold off checks in reset and in the first clock after it
  // quiet_n changes at the falling edge, so every simulator reads the same
  // value at the rising edge, whichever order it updates the inputs in.
  logic rst_n_past;
  logic quiet_n;
  always_ff @(posedge clk) rst_n_past <= rst_n;
  always_ff @(negedge clk) quiet_n <= rst_n && rst_n_past;

  // Slot starts rebuilt from the pins
  logic [19:1] hist;

  sfj_merge_slot_ref u_slot (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_in_valid (s_in_valid),
      .s_in_first (s_in_first),
      .s_in_data  (s_in_data),
      .s_cfg_delay(cfg_delay),
      .tap_valid  (),
      .tap_xnum   (),
      .beat0      (),
      .start      (),
      .since      (),
      .seen       (),
      .hist       (hist)
  );

  // Receiver beats in runs of 12
  logic rx_beat_valid_q;
  logic [`SFM_BEAT_IDX_W-1:0] rx_beat_index_q;
  logic rx_beat0;
  assign rx_beat0 = rx_beat_valid && rx_beat_index == '0;

  always_ff @(posedge clk) begin
    rx_beat_index_q <= rx_beat_index;
    if (!rst_n) rx_beat_valid_q <= 1'b0;
    else rx_beat_valid_q <= rx_beat_valid;
  end

  a_rx_index_range :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1)
                   rx_beat_valid |-> rx_beat_index <= 4'd11)
  else
    sfj_chk_pkg::assertion_failed($sformatf("%m"), $sformatf(
                                  "receiver beat index %0d above 11", rx_beat_index));

  a_rx_run_continues :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1)
                   rx_beat_valid && rx_beat_index < 4'd11 |=>
                   rx_beat_valid && rx_beat_index == rx_beat_index_q + 4'd1)
  else
    sfj_chk_pkg::assertion_failed($sformatf("%m"), $sformatf(
                                  "receiver run of beats broken after beat %0d", rx_beat_index_q));

  a_rx_run_starts_at_zero :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1)
                   rx_beat_valid && !(rx_beat_valid_q && rx_beat_index_q != 4'd11) |-> rx_beat_index == '0)
  else
    sfj_chk_pkg::assertion_failed($sformatf("%m"), $sformatf(
                                  "receiver run starts with beat %0d", rx_beat_index));

  a_rx_status_after_beat0 :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) rx_beat0 |-> ##12 rx_status_valid)
  else
    sfj_chk_pkg::assertion_failed($sformatf("%m"),
                                  "no receiver status pulse 12 clocks after receiver beat 0");

  // Constant latency from the slot start S, seen here in S+1
  a_rx_beat0_latency :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) rx_beat0 == hist[1])
  else
    sfj_chk_pkg::assertion_failed(
        $sformatf("%m"), $sformatf(
        "receiver beat 0 %s in S+2", hist[1] ? "missing" : "without a slot start"));

  a_rx_status_latency :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) rx_status_valid == hist[13])
  else
    sfj_chk_pkg::assertion_failed(
        $sformatf("%m"), $sformatf(
        "receiver status pulse %s in S+14", hist[13] ? "missing" : "without a slot start"));

  a_sums_latency :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) sum_sums_valid == hist[5])
  else
    sfj_chk_pkg::assertion_failed(
        $sformatf("%m"), $sformatf(
        "sum pulse %s in S+6", hist[5] ? "missing" : "without a slot start"));

  a_mht_latency :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) sum_mht_valid == hist[13])
  else
    sfj_chk_pkg::assertion_failed(
        $sformatf("%m"), $sformatf(
        "vector pulse %s in S+14", hist[13] ? "missing" : "without a slot start"));

  a_list_latency :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1)
                   sort_list_valid == (hist[15] || hist[17] || hist[19]))
  else
    sfj_chk_pkg::assertion_failed(
        $sformatf("%m"), $sformatf(
        "list pulse %s in S+16, S+18 or S+20", sort_list_valid ? "without a slot start" : "missing"
        ));

  a_list_size :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1)
                   sort_list_valid |-> sort_list_size == (hist[15] ? 2'd0 : hist[17] ? 2'd1 : 2'd2))
  else
    sfj_chk_pkg::assertion_failed($sformatf("%m"), $sformatf(
                                  "list of size %0d in the clock of another size", sort_list_size));

  a_out_latency :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) hist[15] |-> m_out_valid && m_out_first)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"), "merged beat 0 missing in S+16");

  a_out_first_has_slot :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) m_out_first |-> hist[15])
  else
    sfj_chk_pkg::assertion_failed($sformatf("%m"),
                                  "merged beat 0 without a slot start 16 clocks before");

  // Output frames of 12 beats
  logic [3:0] out_count;
  logic [3:0] out_index;
  logic [BEAT_W-1:0] out_data_q;
  assign out_index = m_out_first ? 4'd0 : out_count;

  always_ff @(posedge clk) begin
    out_data_q <= m_out_data;
    if (!rst_n || !m_out_valid) out_count <= '0;
    else if (m_out_first) out_count <= 4'd1;
    else if (out_count != 4'd15) out_count <= out_count + 4'd1;
  end

  a_out_first_with_valid :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) m_out_first |-> m_out_valid)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"), "m_out_first without m_out_valid");

  a_out_first_on_beat0 :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1)
                   m_out_first |-> out_count == 4'd0 || out_count == 4'd12)
  else
    sfj_chk_pkg::assertion_failed($sformatf("%m"), $sformatf(
                                  "m_out_first on beat %0d of a frame", out_count));

  a_out_twelve_beats :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1)
                   out_count inside {[4'd1 : 4'd11]} |-> m_out_valid && !m_out_first)
  else
    sfj_chk_pkg::assertion_failed($sformatf("%m"), $sformatf("frame ends after %0d beats", out_count
                                  ));

  a_out_valid_in_frame :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1)
                   m_out_valid && !m_out_first |-> out_count inside {[4'd1 : 4'd11]})
  else sfj_chk_pkg::assertion_failed($sformatf("%m"), "m_out_valid outside a frame of 12 beats");

  a_out_idle_zero :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) !m_out_valid |-> m_out_data == '0)
  else
    sfj_chk_pkg::assertion_failed($sformatf("%m"), "m_out_data not zero while m_out_valid is low");

  // Order of the ports' lists from the sorter's input beats
  logic [BEAT_W*PORTS-1:0] sort_beat_data_q;
  logic [SIZES-1:0] ports_in_order;
  logic [SIZES-1:0] frame_in_order;
  logic sort_list_beat;
  int sort_list_of;

  assign sort_list_beat = sort_beat_valid && sort_beat_index inside {4'd3, 4'd5, 4'd7};
  assign sort_list_of   = (int'(sort_beat_index) - 3) / 2;

  always_ff @(posedge clk) begin
    sort_beat_data_q <= sort_beat_data;
    if (sort_list_beat) begin
      logic in_order;
      in_order = 1'b1;
      for (int p = 0; p < PORTS; p++) begin
        if (!port_list_in_order(
                {
                  sort_beat_data[p*BEAT_W+:LIST_BEAT_W], sort_beat_data_q[p*BEAT_W+:BEAT_W]
                },
                2'(unsigned'(p))
            ))
          in_order = 1'b0;
      end
      ports_in_order[sort_list_of] <= in_order;
    end
    if (hist[13]) frame_in_order <= ports_in_order;
  end

  // Merged lists on the pins
  logic out_list_beat;
  int out_list_of;
  logic [LIST*JET_W-1:0] out_list;
  assign out_list_beat = m_out_valid && out_index inside {4'd3, 4'd5, 4'd7};
  assign out_list_of = (int'(out_index) - 3) / 2;
  assign out_list = {m_out_data[LIST_BEAT_W-1:0], out_data_q};

  a_list_sorted :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1)
                   out_list_beat && frame_in_order[out_list_of] |-> merged_list_in_order(
      out_list
  ))
  else
    sfj_chk_pkg::assertion_failed(
        $sformatf("%m"), $sformatf(
        "merged list of size %0d out of order although every port's list is in order", out_list_of
        ));

  a_list_empty_zero :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1)
                   out_list_beat |-> merged_empty_zero(
      out_list
  ))
  else
    sfj_chk_pkg::assertion_failed($sformatf("%m"), $sformatf(
                                  "empty entry of the merged list of size %0d not zero", out_list_of
                                  ));

  // Rounded vectors from the receiver beats
  logic signed [`SFM_MHT_SUM_W-1:0] sum_x[SIZES];
  logic signed [`SFM_MHT_SUM_W-1:0] sum_y[SIZES];
  logic [SIZES-1:0] sum_sat;
  logic [SIZES*MHT_W-1:0] rounded_x;
  logic [SIZES*MHT_W-1:0] rounded_y;

  always_ff @(posedge clk) begin
    if (rx_beat_valid && rx_beat_index == `SFM_BEAT_MHT_X) begin
      for (int s = 0; s < SIZES; s++) begin
        sum_x[s]   <= vector_sum(rx_beat_data, s);
        sum_sat[s] <= 1'b0;
        for (int p = 0; p < PORTS; p++) begin
          if (rx_beat_data[p*BEAT_W+s*`SFM_LANE_W+63]) sum_sat[s] <= 1'b1;
        end
      end
    end
    if (rx_beat_valid && rx_beat_index == `SFM_BEAT_MHT_Y) begin
      for (int s = 0; s < SIZES; s++) sum_y[s] <= vector_sum(rx_beat_data, s);
    end
  end

  always_comb begin
    for (int s = 0; s < SIZES; s++) begin
      rounded_x[s*MHT_W+:MHT_W] = round_vector(sum_x[s]);
      rounded_y[s*MHT_W+:MHT_W] = round_vector(sum_y[s]);
    end
  end

  a_mht_rounded :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1)
                   sum_mht_valid |-> sum_mht_x == rounded_x && sum_mht_y == rounded_y)
  else
    sfj_chk_pkg::assertion_failed($sformatf("%m"), $sformatf(
                                  "rounded vectors x %h y %h, expected x %h y %h from the receiver beats",
                                  sum_mht_x,
                                  sum_mht_y,
                                  rounded_x,
                                  rounded_y
                                  ));

  a_mht_saturated :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) sum_mht_valid |-> sum_mht_sat == sum_sat)
  else
    sfj_chk_pkg::assertion_failed($sformatf("%m"), $sformatf(
                                  "missing-HT saturated flags %b, expected %b", sum_mht_sat, sum_sat
                                  ));

  // APB at the ports
  logic [1:0] apb_step;
  always_ff @(posedge clk) begin
    if (!rst_n) apb_step <= '0;
    else if (s_apb_psel && !s_apb_penable) apb_step <= 2'd1;
    else if (s_apb_psel && s_apb_penable && !s_apb_pready && apb_step != 2'd3)
      apb_step <= apb_step + 2'd1;
    else apb_step <= '0;
  end

  // Note an access phase held through a reset, answered in the next clock
  logic apb_held;
  always_ff @(posedge clk) apb_held <= rst_n && !rst_n_past && s_apb_psel && s_apb_penable;

  // Skip clock 0, whose outputs no reset edge has set yet
  logic clock_seen = 1'b0;
  always_ff @(posedge clk) clock_seen <= 1'b1;

  a_pready_low_in_reset :
  assert property (@(posedge clk) !rst_n && clock_seen |-> !s_apb_pready)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"), "s_apb_pready high in reset");

  a_pready_second_access_clock :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1)
                   s_apb_pready |-> s_apb_psel && s_apb_penable && (apb_step == 2'd2 || apb_held))
  else
    sfj_chk_pkg::assertion_failed($sformatf("%m"), "s_apb_pready outside the second access clock");

  a_pready_one_wait_state :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1)
                   s_apb_psel && s_apb_penable && apb_step == 2'd2 |-> s_apb_pready)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"), "no s_apb_pready in the second access clock");

  a_held_pready_error :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) apb_held && rst_n |-> s_apb_pready && s_apb_pslverr)
  else
    sfj_chk_pkg::assertion_failed($sformatf("%m"), "held access phase not answered with an error");

  a_pslverr_with_pready :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1) s_apb_pslverr |-> s_apb_pready)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"), "s_apb_pslverr without s_apb_pready");

  // Merged cluster frame in the clocks of the jet frame
  // These hold in reset too, because both outputs go idle together.
  a_clu_with_out :
  assert property (@(posedge clk) clock_seen |-> m_clu_valid == m_out_valid && m_clu_first == m_out_first)
  else
    sfj_chk_pkg::assertion_failed($sformatf("%m"), $sformatf(
                                  "m_clu_valid %b and m_clu_first %b, m_out_valid %b and m_out_first %b",
                                  m_clu_valid,
                                  m_clu_first,
                                  m_out_valid,
                                  m_out_first
                                  ));

  a_clu_idle_zero :
  assert property (@(posedge clk) clock_seen && !m_clu_valid |-> m_clu_data == '0)
  else
    sfj_chk_pkg::assertion_failed($sformatf("%m"), "m_clu_data not zero while m_clu_valid is low");

  // Cluster beats in frames of 12
  logic [3:0] clu_count;
  logic [3:0] clu_index;
  logic [BEAT_W-1:0] clu_data_q;
  assign clu_index = m_clu_first ? 4'd0 : clu_count;

  always_ff @(posedge clk) begin
    clu_data_q <= m_clu_data;
    if (!rst_n || !m_clu_valid) clu_count <= '0;
    else if (m_clu_first) clu_count <= 4'd1;
    else if (clu_count != 4'd15) clu_count <= clu_count + 4'd1;
  end

  a_clu_unused_zero :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1)
                   m_clu_valid && clu_index <= 4'd11 |-> (m_clu_data & ~clu_used_bits(
      clu_index
  )) == '0)
  else
    sfj_chk_pkg::assertion_failed(
        $sformatf("%m"), $sformatf(
        "cluster beat %0d sets unused bits %h", clu_index, m_clu_data & ~clu_used_bits(clu_index)));

  // Merged cluster lists on the pins
  logic clu_list_beat;
  int clu_list_of;
  logic [LIST*JET_W-1:0] clu_list;
  assign clu_list_beat = m_clu_valid && clu_index inside {4'd3, 4'd5};
  assign clu_list_of = (int'(clu_index) - 3) / 2;
  assign clu_list = {m_clu_data[LIST_BEAT_W-1:0], clu_data_q};

  a_clu_list_empty_zero :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1)
                   clu_list_beat |-> merged_clu_empty_zero(
      clu_list
  ))
  else
    sfj_chk_pkg::assertion_failed($sformatf("%m"), $sformatf(
                                  "empty entry of merged cluster list %0d not zero", clu_list_of));

  // An out-of-order port list flags every valid entry suspect, and only then
  // may the merged list be out of order.
  a_clu_list_sorted :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || quiet_n !== 1'b1)
                   clu_list_beat && !merged_clu_list_flagged(
      clu_list
  ) |-> merged_clu_list_in_order(
      clu_list
  ))
  else
    sfj_chk_pkg::assertion_failed(
        $sformatf("%m"), $sformatf(
        "merged cluster list %0d out of order with an entry not suspect", clu_list_of));

endmodule

bind sfj_merge sfj_merge_chk u_sfj_merge_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_in_data      (s_in_data),
    .s_in_valid     (s_in_valid),
    .s_in_first     (s_in_first),
    .m_out_data     (m_out_data),
    .m_out_valid    (m_out_valid),
    .m_out_first    (m_out_first),
    .m_clu_data     (m_clu_data),
    .m_clu_valid    (m_clu_valid),
    .m_clu_first    (m_clu_first),
    .s_apb_psel     (s_apb_psel),
    .s_apb_penable  (s_apb_penable),
    .s_apb_pready   (s_apb_pready),
    .s_apb_pslverr  (s_apb_pslverr),
    .cfg_delay      (u_csr.m_cfg_delay),
    .rx_beat_valid  (u_rx.m_beat_valid),
    .rx_beat_index  (u_rx.m_beat_index),
    .rx_beat_data   (u_rx.m_beat_data),
    .rx_status_valid(u_rx.m_status_valid),
    .sort_beat_valid(u_sort.s_beat_valid),
    .sort_beat_index(u_sort.s_beat_index),
    .sort_beat_data (u_sort.s_beat_data),
    .sort_list_valid(u_sort.m_list_valid),
    .sort_list_size (u_sort.m_list_size),
    .sum_sums_valid (u_sum.m_sums_valid),
    .sum_mht_valid  (u_sum.m_mht_valid),
    .sum_mht_x      (u_sum.m_mht_x),
    .sum_mht_y      (u_sum.m_mht_y),
    .sum_mht_sat    (u_sum.m_mht_sat)
);
