// Compactor and merge checkers
`include "sfj_defs.vh"

module sfj_sort_compact_chk #(
    parameter int LISTS     = `SFJ_SIZES,
    parameter int POSITIONS = `SFJ_GROUP_CORE,
    parameter int BOUND     = `SFJ_JET_BOUND,
    parameter int REC_W     = `SFJ_CS_W,
    parameter int ET_LSB    = `SFJ_CS_W - `SFJ_SUM_W
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic [            `SFJ_TOK_W-1:0] s_tok,
    input logic [       LISTS*POSITIONS-1:0] s_cand,
    input logic [            `SFJ_TOK_W-1:0] m_tok,
    input logic [LISTS*`SFJ_SLOTS*REC_W-1:0] m_slot
);

  // Hold off checks in the last clock of a reset
  // disable iff reads rst_n after the clock edge, so an attempt that starts
  // in the last reset clock would see state that the reset has just cleared.
  logic rst_n_past;
  always_ff @(posedge clk) rst_n_past <= rst_n;

  localparam int SIZES = LISTS;
  localparam int CORE = POSITIONS;
  localparam int SLOTS = `SFJ_SLOTS;
  localparam int CS_W = REC_W;
  localparam int LAG = `SFJ_LAT_COMPACT;

  // Row and column sit below the ET in every slot record
  localparam int ROW_LSB = ET_LSB - `SFJ_ROW_W;
  localparam int COL_LSB = ROW_LSB - `SFJ_COL_W;
  localparam int PLACE_W = `SFJ_ROW_W + `SFJ_COL_W;

  logic [1:0] warm_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) warm_reg <= 2'd0;
    else if (warm_reg != 2'd3) warm_reg <= warm_reg + 2'd1;
  end

  // Valid slots first, in raster order, empty slots zero
  function automatic logic slots_ordered(input logic [SLOTS*CS_W-1:0] slot);
    logic [CS_W-1:0] this_slot;
    logic [CS_W-1:0] last_slot;
    slots_ordered = 1'b1;
    for (int i = 0; i < SLOTS; i++) begin
      this_slot = slot[i*CS_W+:CS_W];
      if (!this_slot[0] && (this_slot != '0)) slots_ordered = 1'b0;
      if (i > 0) begin
        last_slot = slot[(i-1)*CS_W+:CS_W];
        if (this_slot[0] && !last_slot[0]) slots_ordered = 1'b0;
        if (this_slot[0] && (this_slot[COL_LSB+:PLACE_W] <= last_slot[COL_LSB+:PLACE_W])) begin
          slots_ordered = 1'b0;
        end
      end
    end
  endfunction

  function automatic int valid_slots(input logic [SLOTS*CS_W-1:0] slot);
    valid_slots = 0;
    for (int i = 0; i < SLOTS; i++) valid_slots += int'(slot[i*CS_W]);
  endfunction

  function automatic logic rows_in_group(input logic [SLOTS*CS_W-1:0] slot,
                                         input logic [3:0] group);
    logic [CS_W-1:0] this_slot;
    logic [`SFJ_ROW_W-1:0] row;
    rows_in_group = 1'b1;
    for (int i = 0; i < SLOTS; i++) begin
      this_slot = slot[i*CS_W+:CS_W];
      row = this_slot[ROW_LSB+:`SFJ_ROW_W];
      if (this_slot[0] && (row[`SFJ_ROW_W-1:2] != group)) rows_in_group = 1'b0;
    end
  endfunction

  a_token_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) (warm_reg >= LAG) |-> (m_tok == $past(
      s_tok, LAG
  )))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_no_group_no_cand :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) !s_tok[`SFJ_TOK_GVALID] |-> (s_cand == '0))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  generate
    for (genvar s = 0; s < SIZES; s++) begin : g_size
      a_at_most_bound :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) $countones(
          s_cand[s*CORE+:CORE]
      ) <= BOUND)
      else sfj_chk_pkg::assertion_failed($sformatf("%m"));

      a_slots_ordered :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) (warm_reg >= LAG) |-> slots_ordered(
          m_slot[s*SLOTS*CS_W+:SLOTS*CS_W]
      ))
      else sfj_chk_pkg::assertion_failed($sformatf("%m"));

      a_slot_count :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) (warm_reg >= LAG) |-> (valid_slots(
          m_slot[s*SLOTS*CS_W+:SLOTS*CS_W]
      ) == $countones(
          $past(s_cand[s*CORE+:CORE], LAG)
      )))
      else sfj_chk_pkg::assertion_failed($sformatf("%m"));

      a_slot_rows :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) m_tok[`SFJ_TOK_GVALID] |-> rows_in_group(
          m_slot[s*SLOTS*CS_W+:SLOTS*CS_W], m_tok[`SFJ_TOK_GROUP]
      ))
      else sfj_chk_pkg::assertion_failed($sformatf("%m"));
    end
  endgenerate

endmodule

module sfj_sort_merge_chk #(
    parameter int LISTS  = `SFJ_SIZES,
    parameter int REC_W  = `SFJ_JET_W,
    parameter int ET_LSB = `SFJ_JET_W - `SFJ_JET_ET_W,
    parameter int ET_W   = `SFJ_JET_ET_W
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic [                 `SFJ_TOK_W-1:0] s_tok,
    input logic [                 `SFJ_TOK_W-1:0] m_tok,
    input logic [      LISTS*`SFJ_LIST*REC_W-1:0] m_list,
    input logic [                 `SFJ_TOK_W-1:0] merge_tok,
    input logic [      LISTS*`SFJ_LIST*REC_W-1:0] sorted_jet,
    input logic [LISTS*`SFJ_LIST*3*`SFJ_LIST-1:0] select
);

  // Hold off checks in the last clock of a reset
  logic rst_n_past;
  always_ff @(posedge clk) rst_n_past <= rst_n;

  localparam int SIZES = LISTS;
  localparam int LIST = `SFJ_LIST;
  localparam int JET_W = REC_W;
  localparam int CHOICES = 3 * LIST;
  localparam int PLACE_W = `SFJ_ROW_W + `SFJ_COL_W;
  localparam int COL_LSB = ET_LSB - PLACE_W;
  localparam int LAG = `SFJ_LAT_BITONIC + `SFJ_LAT_MERGE;

  logic [3:0] warm_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) warm_reg <= 4'd0;
    else if (warm_reg != 4'd15) warm_reg <= warm_reg + 4'd1;
  end

  // Best first on valid and ET, then lower row and column; empty entries zero
  function automatic logic jets_sorted(input logic [LIST*JET_W-1:0] jets);
    logic [JET_W-1:0] this_jet;
    logic [JET_W-1:0] last_jet;
    logic [ET_W:0] this_key;
    logic [ET_W:0] last_key;
    jets_sorted = 1'b1;
    for (int i = 0; i < LIST; i++) begin
      this_jet = jets[i*JET_W+:JET_W];
      if (!this_jet[0] && (this_jet != '0)) jets_sorted = 1'b0;
      if (i > 0) begin
        last_jet = jets[(i-1)*JET_W+:JET_W];
        this_key = {this_jet[0], this_jet[ET_LSB+:ET_W]};
        last_key = {last_jet[0], last_jet[ET_LSB+:ET_W]};
        if (this_key > last_key) jets_sorted = 1'b0;
        if (this_jet[0] && (this_key == last_key) &&
            (this_jet[COL_LSB+:PLACE_W] <= last_jet[COL_LSB+:PLACE_W])) begin
          jets_sorted = 1'b0;
        end
      end
    end
  endfunction

  a_token_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) (warm_reg >= LAG) |-> (m_tok == $past(
      s_tok, LAG
  )))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  generate
    for (genvar s = 0; s < SIZES; s++) begin : g_size
      a_bitonic_sorted :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
          merge_tok[`SFJ_TOK_GVALID] |-> jets_sorted(
          sorted_jet[s*LIST*JET_W+:LIST*JET_W]
      ))
      else sfj_chk_pkg::assertion_failed($sformatf("%m"));

      // The list changes once a pair: it reads empty while group 0 passes
      // and keeps the list after group 2k-1 while group 2k passes
      a_list_empty_at_restart :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
          m_tok[`SFJ_TOK_GVALID] && m_tok[`SFJ_TOK_GROUP] == 4'd0 |->
          m_list[s*LIST*JET_W+:LIST*JET_W] == '0)
      else sfj_chk_pkg::assertion_failed($sformatf("%m"));

      a_list_held_at_even :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
          m_tok[`SFJ_TOK_GVALID] && m_tok[`SFJ_TOK_GROUP] != 4'd0 && m_tok[`SFJ_TOK_GROUP] % 2 == 0 |->
          m_list[s*LIST*JET_W+:LIST*JET_W] == $past(
          m_list[s*LIST*JET_W+:LIST*JET_W]
      ))
      else sfj_chk_pkg::assertion_failed($sformatf("%m"));

      a_list_sorted :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) m_tok[`SFJ_TOK_GVALID] |-> jets_sorted(
          m_list[s*LIST*JET_W+:LIST*JET_W]
      ))
      else sfj_chk_pkg::assertion_failed($sformatf("%m"));

      // Groups merge in pairs, in the clock after the odd group's compare
      for (genvar p = 0; p < LIST; p++) begin : g_place
        a_select_onehot :
        assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
            merge_tok[`SFJ_TOK_GVALID] && merge_tok[`SFJ_TOK_GROUP] % 2 == 1 |-> $onehot(
            select[(s*LIST+p)*CHOICES+:CHOICES]
        ))
        else sfj_chk_pkg::assertion_failed($sformatf("%m"));
      end
    end
  endgenerate

endmodule

bind sfj_sort_compact sfj_sort_compact_chk #(
    .LISTS    (LISTS),
    .POSITIONS(POSITIONS),
    .BOUND    (BOUND),
    .REC_W    (REC_W),
    .ET_LSB   (ET_LSB)
) u_sfj_sort_compact_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .s_tok (s_tok),
    .s_cand(s_cand),
    .m_tok (m_tok),
    .m_slot(m_slot)
);

bind sfj_sort_merge sfj_sort_merge_chk #(
    .LISTS (LISTS),
    .REC_W (REC_W),
    .ET_LSB(ET_LSB),
    .ET_W  (ET_W)
) u_sfj_sort_merge_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .s_tok     (s_tok),
    .m_tok     (m_tok),
    .m_list    (m_list),
    .merge_tok (merge_tok_reg),
    .sorted_jet(sorted_jet),
    .select    (select)
);
