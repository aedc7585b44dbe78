// Cluster frame checker
`include "sfj_defs.vh"

module sfj_clu_tx_chk (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  s_flags_valid,
    input logic                  count_write,
    input logic                  start,
    input logic [`SFJ_OUT_W-1:0] m_clu_data,
    input logic                  m_clu_valid,
    input logic                  m_clu_first,
    input logic [           3:0] m_clu_beat
);

  // Hold off checks in the last clock of a reset
  // disable iff reads rst_n after the clock edge, so an attempt that starts
  // in the last reset clock would see state that the reset has just cleared.
  logic rst_n_past;
  always_ff @(posedge clk) rst_n_past <= rst_n;

  localparam int OW = `SFJ_OUT_W;
  localparam int LANE_W = OW / `SFJ_OUT_LANES;
  localparam int WORD_W = 32;
  localparam int LIST = `SFJ_LIST;
  localparam int LISTS = `SFJ_CLU_LISTS;
  localparam int COUNT_W = `SFJ_CLU_COUNT_W;
  localparam int MAX_COUNT = `SFJ_GROUPS * `SFJ_CLU_BOUND;
  localparam int ROWS = `SFJ_ROWS;
  localparam logic [31:0] CRC_POLY = 32'hEDB88320;

  // Update a zlib CRC-32 with one beat, least significant byte first
  function automatic logic [31:0] crc_beat(input logic [31:0] state, input logic [OW-1:0] beat);
    logic [31:0] crc;
    crc = state;
    for (int bit_index = 0; bit_index < OW; bit_index++) begin
      crc = (crc[0] ^ beat[bit_index]) ? ((crc >> 1) ^ CRC_POLY) : (crc >> 1);
    end
    return crc;
  endfunction

  // Bits that a beat may set
  // Beat 0: the crossing number and 28 flags of each layer in lanes 1 to 3.
  // Beat 1: four counts. Beats 2 to 5: 32-bit words, the lists' tails in
  // lanes 0 and 1. Beat 11: the CRC. Every cluster word keeps bits 31:28 clear.
  function automatic logic [OW-1:0] allowed(input logic [3:0] beat);
    logic [OW-1:0] mask;
    mask = '0;
    case (beat)
      4'd0: begin
        mask[0+:`SFJ_XNUM_W] = '1;
        for (int lane = 1; lane < 4; lane++) begin
          mask[lane*LANE_W+:`SFJ_LAYER_LANES] = '1;
          mask[lane*LANE_W+`SFJ_FLAGS_HAD_BIT+:`SFJ_LAYER_LANES] = '1;
        end
      end
      4'd1: mask[0+:4*COUNT_W] = '1;
      4'd2, 4'd4: for (int word = 0; word < 8; word++) mask[word*WORD_W+:28] = '1;
      4'd3, 4'd5: for (int word = 0; word < LIST - 8; word++) mask[word*WORD_W+:28] = '1;
      4'd11: mask[0+:32] = '1;
      default: mask = '0;
    endcase
    return mask;
  endfunction

  // Order two listed words: valid and ET first, then lower eta, then lower phi
  function automatic logic in_order(input logic [WORD_W-1:0] first,
                                    input logic [WORD_W-1:0] second);
    logic [`SFJ_CLU_ET_W:0] first_key;
    logic [`SFJ_CLU_ET_W:0] second_key;
    first_key  = {first[`SFJ_OC_VALID], first[`SFJ_OC_ET]};
    second_key = {second[`SFJ_OC_VALID], second[`SFJ_OC_ET]};
    if (first_key != second_key) return first_key > second_key;
    if (!second[`SFJ_OC_VALID]) return 1'b1;
    return {first[`SFJ_OC_ETA], first[`SFJ_OC_PHI]} < {second[`SFJ_OC_ETA], second[`SFJ_OC_PHI]};
  endfunction

  // Track the levels of the lane flag and count rings
  // A crossing's flags and counts are written before its frame starts and
  // read at the start, so neither ring may run empty or past its four entries.
  logic [2:0] flags_level_reg;
  logic [2:0] count_level_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flags_level_reg <= 3'd0;
      count_level_reg <= 3'd0;
    end else begin
      flags_level_reg <= flags_level_reg + 3'(s_flags_valid) - 3'(start);
      count_level_reg <= count_level_reg + 3'(count_write) - 3'(start);
    end
  end

  a_flags_ring_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      (!start || (flags_level_reg != 3'd0)) && (!s_flags_valid || start || (flags_level_reg != 3'd4)))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_count_ring_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      (!start || (count_level_reg != 3'd0)) && (!count_write || start || (count_level_reg != 3'd4)))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Follow the frame: CRC, counts and the words of both lists
  logic [31:0] crc_reg;
  logic [4*COUNT_W-1:0] counts_reg;
  logic [LISTS*LIST*WORD_W-1:0] words_reg;
  logic [LISTS*LIST*WORD_W-1:0] words_now;
  logic [31:0] crc_now;

  assign crc_now = crc_beat(m_clu_first ? 32'hFFFFFFFF : crc_reg, m_clu_data);

  always_comb begin
    words_now = words_reg;
    for (int list = 0; list < LISTS; list++) begin
      if (m_clu_beat == 4'(2 + 2 * list)) words_now[list*LIST*WORD_W+:8*WORD_W] = m_clu_data;
      if (m_clu_beat == 4'(3 + 2 * list))
        words_now[(list*LIST+8)*WORD_W+:(LIST-8)*WORD_W] = m_clu_data[0+:(LIST-8)*WORD_W];
    end
  end

  always_ff @(posedge clk) begin
    if (m_clu_valid) begin
      crc_reg   <= crc_now;
      words_reg <= words_now;
      if (m_clu_beat == 4'd1) counts_reg <= m_clu_data[0+:4*COUNT_W];
    end
  end

  // Frame structure
  a_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      !m_clu_valid |-> (m_clu_data == '0) && !m_clu_first && (m_clu_beat == 4'd0))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_first_at_beat_0 :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      m_clu_valid |-> (m_clu_first == (m_clu_beat == 4'd0)))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_beats_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      m_clu_valid && (m_clu_beat != 4'd11) |=> m_clu_valid && (m_clu_beat == $past(
      m_clu_beat
  ) + 4'd1))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_start_at_beat_0 :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) $rose(
      m_clu_valid
  ) |-> m_clu_first)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_unused_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      m_clu_valid |-> (m_clu_data & ~allowed(
      m_clu_beat
  )) == '0)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // CRC of beats 0 to 10, against the checker's own bitwise CRC
  a_crc :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      m_clu_valid && (m_clu_beat == 4'd11) |-> m_clu_data[31:0] == ~crc_reg)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Counts of the crossing
  for (genvar list = 0; list < LISTS; list++) begin : g_list
    wire [COUNT_W-1:0] count = m_clu_data[2*list*COUNT_W+:COUNT_W];
    wire [COUNT_W-1:0] isolated = m_clu_data[(2*list+1)*COUNT_W+:COUNT_W];

    a_count_bound :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
        m_clu_valid && (m_clu_beat == 4'd1) |-> (count <= MAX_COUNT) && (isolated <= count))
    else sfj_chk_pkg::assertion_failed($sformatf("%m"));

    // Entries sorted best first with ties to lower eta and then lower phi,
    // empty entries last, and exactly the listed share of the count
    for (genvar entry = 0; entry < LIST; entry++) begin : g_entry
      wire [WORD_W-1:0] word = words_now[(list*LIST+entry)*WORD_W+:WORD_W];
      wire [COUNT_W-1:0] listed = (counts_reg[2*list*COUNT_W+:COUNT_W] > LIST) ? COUNT_W'(LIST) :
          counts_reg[2*list*COUNT_W+:COUNT_W];

      a_entry_place :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
          m_clu_valid && (m_clu_beat == 4'(3 + 2 * list)) |->
          (word[`SFJ_OC_VALID] == (entry < listed)) &&
          (word[`SFJ_OC_VALID] || (word == '0)) &&
          (!word[`SFJ_OC_VALID] ||
          ((word[`SFJ_OC_PHI] >= `SFJ_CORE_FIRST) && (word[`SFJ_OC_PHI] <= `SFJ_CORE_LAST) &&
          (word[`SFJ_OC_ETA] < ROWS))))
      else sfj_chk_pkg::assertion_failed($sformatf("%m"));

      if (entry > 0) begin : g_order
        wire [WORD_W-1:0] previous = words_now[(list*LIST+entry-1)*WORD_W+:WORD_W];

        a_entry_sorted :
        assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
            m_clu_valid && (m_clu_beat == 4'(3 + 2 * list)) |-> in_order(
            previous, word
        ))
        else sfj_chk_pkg::assertion_failed($sformatf("%m"));
      end
    end
  end

endmodule

bind sfj_clu_tx sfj_clu_tx_chk u_sfj_clu_tx_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_flags_valid(s_flags_valid),
    .count_write  (count_valid_reg & count_last_reg),
    .start        (start),
    .m_clu_data   (m_clu_data),
    .m_clu_valid  (m_clu_valid),
    .m_clu_first  (m_clu_first),
    .m_clu_beat   (m_clu_beat)
);
