// Output frame unit checker
`include "sfj_defs.vh"

module sfj_tx_chk (
    input wire                                       clk,
    input wire                                       rst_n,
    input wire [                     `SFJ_TOK_W-1:0] s_cal_tok,
    input wire [                     `SFJ_TOK_W-1:0] s_tok,
    input wire                                       s_flags_valid,
    input wire                                       start,
    input wire                                       more,
    input wire [                                3:0] beat_next,
    input wire [       `SFJ_XNUM_W+3*`SFJ_LANES-1:0] entry,
    input wire [                     `SFJ_TOK_W-1:0] frame_tok_reg,
    input wire [`SFJ_SIZES*`SFJ_LIST*`SFJ_JET_W-1:0] s_list,
    input wire [        `SFJ_SIZES*`SFJ_LIST*32-1:0] word,
    input wire [                    `SFJ_XNUM_W-1:0] s_mht_xnum,
    input wire [                     `SFJ_OUT_W-1:0] m_out_data,
    input wire                                       m_out_valid,
    input wire                                       m_out_first,
    input wire [                                3:0] m_out_beat
);

  // Hold off checks in the last clock of a reset
  // disable iff reads rst_n after the clock edge, so an attempt that starts
  // in the last reset clock would see state that the reset has just cleared.
  logic rst_n_past;
  always_ff @(posedge clk) rst_n_past <= rst_n;

  localparam integer XW = `SFJ_XNUM_W;
  localparam [2:0] RING = 3'd4;
  localparam integer LEVEL_W = 3;
  localparam [3:0] LAST_SLOT = 4'd11;
  localparam [3:0] LAST_BEAT = 4'd11;
  localparam [3:0] BEAT_SUMS = 4'd1;
  localparam [3:0] BEAT_LIST0 = 4'd2;
  localparam [3:0] BEAT_MHT_X = 4'd8;
  localparam [3:0] BEAT_MHT_Y = 4'd9;
  localparam integer LANE_W = `SFJ_OUT_W / `SFJ_OUT_LANES;
  localparam integer MHT_W = `SFJ_MHT_W;
  localparam integer LANES = `SFJ_LANES;
  localparam integer COLS = `SFJ_LAYER_LANES;
  localparam integer HAD_LANE0 = `SFJ_HAD_LANE0;
  localparam integer HAD_BIT = `SFJ_FLAGS_HAD_BIT;
  localparam integer JET_W = `SFJ_JET_W;
  localparam integer LIST = `SFJ_LIST;
  localparam integer WORDS = `SFJ_SIZES * `SFJ_LIST;
  localparam integer WORD_W = 32;

  // Unused bits of the missing-HT beats
  localparam logic [LANE_W-1:0] MHT_X_LANE = {1'b1, {(LANE_W - 1 - MHT_W) {1'b0}}, {MHT_W{1'b1}}};
  localparam logic [LANE_W-1:0] MHT_Y_LANE = {{(LANE_W - MHT_W) {1'b0}}, {MHT_W{1'b1}}};
  localparam logic [`SFJ_OUT_W-1:0] MHT_X_USED = {{LANE_W{1'b0}}, {`SFJ_SIZES{MHT_X_LANE}}};
  localparam logic [`SFJ_OUT_W-1:0] MHT_Y_USED = {{LANE_W{1'b0}}, {`SFJ_SIZES{MHT_Y_LANE}}};

  wire [XW-1:0] frame_xnum = frame_tok_reg[`SFJ_TOK_XNUM];
  wire [XW-1:0] entry_xnum = entry[3*`SFJ_LANES+:XW];

  // Track the ring level
  reg [LEVEL_W-1:0] level_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      level_reg <= {LEVEL_W{1'b0}};
    end else begin
      level_reg <= level_reg + {{(LEVEL_W - 1) {1'b0}}, s_flags_valid} -
          {{(LEVEL_W - 1) {1'b0}}, start};
    end
  end

  // Track the crossing of the last complete cal slot
  reg [XW-1:0] cal_xnum_reg;
  always @(posedge clk) begin
    if (s_cal_tok[`SFJ_TOK_VALID] && s_cal_tok[`SFJ_TOK_SLOT] == LAST_SLOT) begin
      cal_xnum_reg <= s_cal_tok[`SFJ_TOK_XNUM];
    end
  end

  // Place the flags of both layers as beat 0 carries them
  function automatic logic [3*LANE_W-1:0] flag_lanes(input logic [3*LANES-1:0] flags);
    flag_lanes = '0;
    for (int kind = 0; kind < 3; kind++) begin
      for (int c = 0; c < COLS; c++) begin
        flag_lanes[kind*LANE_W+c] = flags[kind*LANES+c];
        flag_lanes[kind*LANE_W+HAD_BIT+c] = flags[kind*LANES+HAD_LANE0+c];
      end
    end
  endfunction

  // Keep the flags of the frame's crossing from its start
  logic [3*`SFJ_LANES-1:0] frame_flags;
  always_ff @(posedge clk) begin
    if (start) frame_flags <= entry[0+:3*LANES];
  end

  // Recompute the suspect bit of every listed jet
  // A column counts when either layer's lane of it has any flag.
  logic suspect_wrong;
  always_comb begin
    logic [JET_W-1:0] jet;
    logic flagged;
    int column;
    int reach;
    suspect_wrong = 1'b0;
    /*verilator unroll_disable*/
    for (int i = 0; i < WORDS; i++) begin
      jet = s_list[i*JET_W+:JET_W];
      column = int'(jet[`SFJ_JET_COL]);
      reach = `SFJ_HALF(i / LIST) + 2;
      flagged = jet[`SFJ_JET_BAD];
      /*verilator unroll_disable*/
      for (int c = column - reach; c <= column + reach; c++) begin
        if (c >= 0 && c < COLS) begin
          for (int kind = 0; kind < 3; kind++) begin
            flagged = flagged | frame_flags[kind*LANES+c] | frame_flags[kind*LANES+HAD_LANE0+c];
          end
        end
      end
      if (jet[`SFJ_JET_VALID] && (word[i*WORD_W+`SFJ_OJ_SUSPECT] != flagged)) suspect_wrong = 1'b1;
    end
  end

  // Check the ring bounds and order
  a_ring_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) s_flags_valid |-> level_reg < RING || start)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_ring_not_empty_at_start :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) start |-> level_reg != 0)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_ring_crossing_matches :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
    start |-> entry_xnum == s_tok[`SFJ_TOK_XNUM])
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Check that frames never overlap
  a_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) start |-> !more)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Check that the sums and the list belong to the frame
  a_sums_crossing :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
    more && beat_next == BEAT_SUMS |-> cal_xnum_reg == frame_xnum)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_mht_crossing :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
    more && (beat_next == BEAT_MHT_X || beat_next == BEAT_MHT_Y) |-> s_mht_xnum == frame_xnum)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_header_flags :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
    m_out_first |-> m_out_data[LANE_W+:3*LANE_W] == flag_lanes(
      $past(entry[0+:3*LANES])
  ))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_suspect_reach :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
    more && beat_next == BEAT_LIST0 |-> !suspect_wrong)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_list_final :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
    more && beat_next == BEAT_LIST0 |->
      s_tok[`SFJ_TOK_VALID] && s_tok[`SFJ_TOK_SLOT] == LAST_SLOT &&
      s_tok[`SFJ_TOK_XNUM] == frame_xnum)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Check the output beats
  a_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
    !m_out_valid |-> m_out_data == {`SFJ_OUT_W{1'b0}} && !m_out_first)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_first_on_beat_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
    m_out_first == (m_out_valid && m_out_beat == 4'd0))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_beat_step :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
    m_out_valid && m_out_beat != LAST_BEAT |=>
      m_out_valid && m_out_beat == $past(
      m_out_beat
  ) + 1'b1)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_frame_unused_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
    m_out_valid && m_out_beat > BEAT_MHT_Y && m_out_beat < LAST_BEAT |->
      m_out_data == {`SFJ_OUT_W{1'b0}})
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_mht_unused_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
    m_out_valid && (m_out_beat == BEAT_MHT_X || m_out_beat == BEAT_MHT_Y) |->
      (m_out_data & ~(m_out_beat == BEAT_MHT_X ? MHT_X_USED : MHT_Y_USED)) == {`SFJ_OUT_W{1'b0}})
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

endmodule

bind sfj_tx sfj_tx_chk u_sfj_tx_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_cal_tok    (s_cal_tok),
    .s_tok        (s_tok),
    .s_flags_valid(s_flags_valid),
    .start        (start),
    .more         (more),
    .beat_next    (beat_next),
    .entry        (entry),
    .frame_tok_reg(frame_tok_reg),
    .s_list       (s_list),
    .word         (word),
    .s_mht_xnum   (s_mht_xnum),
    .m_out_data   (m_out_data),
    .m_out_valid  (m_out_valid),
    .m_out_first  (m_out_first),
    .m_out_beat   (m_out_beat)
);
