// Sort unit proof properties
`include "sfj_defs.vh"

module sfj_sort_compact_proof_chk #(
    parameter int LISTS     = `SFJ_SIZES,
    parameter int POSITIONS = `SFJ_GROUP_CORE,
    parameter int REC_W     = `SFJ_CS_W,
    parameter int ET_LSB    = `SFJ_CS_W - `SFJ_SUM_W
) (
    input logic                                                       clk,
    input logic                                                       rst_n,
    input logic [                                     `SFJ_TOK_W-1:0] s_tok,
    input logic [                                LISTS*POSITIONS-1:0] s_cand,
    input logic [LISTS*POSITIONS*(REC_W-3-`SFJ_COL_W-`SFJ_ROW_W)-1:0] s_sum,
    input logic [                                LISTS*POSITIONS-1:0] s_hsat,
    input logic [                                LISTS*POSITIONS-1:0] s_hbad,
    input logic [                         LISTS*`SFJ_SLOTS*REC_W-1:0] m_slot
);

  // Hold off checks in the last clock of a reset
  // disable iff reads rst_n after the clock edge, so an attempt that starts
  // in the last reset clock would see state that the reset has just cleared.
  logic rst_n_past;
  always_ff @(posedge clk) rst_n_past <= rst_n;

  localparam int SIZES = LISTS;
  localparam int CORE = POSITIONS;
  localparam int CORE_COLS = `SFJ_CORE_COLS;
  localparam int SLOTS = `SFJ_SLOTS;
  localparam int CS_W = REC_W;
  localparam int SUM_W = REC_W - 3 - `SFJ_COL_W - `SFJ_ROW_W;
  localparam int ROW_LSB = ET_LSB - `SFJ_ROW_W;
  localparam int COL_LSB = ROW_LSB - `SFJ_COL_W;
  localparam int FLAG_W = COL_LSB - 3;
  localparam int POSITION_W = $clog2(POSITIONS);

  localparam int LAG = `SFJ_LAT_COMPACT;

  // Delay the inputs by the unit latency
  logic [SIZES*CORE-1:0] cand_line[LAG];
  logic [SIZES*CORE*SUM_W-1:0] sum_line[LAG];
  logic [SIZES*CORE-1:0] hsat_line[LAG];
  logic [SIZES*CORE-1:0] hbad_line[LAG];
  logic [3:0] group_line[LAG];
  logic [1:0] warm;

  always_ff @(posedge clk) begin
    // The unit takes candidates only with a group and clears every stage in reset
    cand_line[0]  <= rst_n && s_tok[`SFJ_TOK_GVALID] ? s_cand : '0;
    sum_line[0]   <= s_sum;
    hsat_line[0]  <= s_hsat;
    hbad_line[0]  <= s_hbad;
    group_line[0] <= s_tok[`SFJ_TOK_GROUP];
    for (int i = 1; i < LAG; i++) begin
      cand_line[i]  <= rst_n ? cand_line[i-1] : '0;
      sum_line[i]   <= sum_line[i-1];
      hsat_line[i]  <= hsat_line[i-1];
      hbad_line[i]  <= hbad_line[i-1];
      group_line[i] <= group_line[i-1];
    end
  end

  wire [SIZES*CORE-1:0] cand_qq = cand_line[LAG-1];
  wire [SIZES*CORE*SUM_W-1:0] sum_qq = sum_line[LAG-1];
  wire [SIZES*CORE-1:0] hsat_qq = hsat_line[LAG-1];
  wire [SIZES*CORE-1:0] hbad_qq = hbad_line[LAG-1];
  wire [3:0] group_qq = group_line[LAG-1];

  // Count the clocks after a reset up to the unit latency
  always_ff @(posedge clk) begin
    if (!rst_n) warm <= 2'd0;
    else if (warm != 2'(LAG)) warm <= warm + 2'd1;
  end
  wire warm_done = warm == 2'(LAG);

  // Build the expected record of a position
  // The value of a position is the ET over the flags that sit between the
  // bad bit and the column.
  function automatic logic [CS_W-1:0] expected_record(input int size, input int position);
    logic [ CS_W-1:0] record;
    logic [SUM_W-1:0] value;
    value = sum_qq[(size*CORE+position)*SUM_W+:SUM_W];
    record = '0;
    record[0] = 1'b1;
    record[1] = hsat_qq[size*CORE+position];
    record[2] = hbad_qq[size*CORE+position];
    for (int i = 0; i < FLAG_W; i++) record[3+i] = value[i];
    record[COL_LSB+:`SFJ_COL_W]  = 5'(`SFJ_CORE_FIRST + position % CORE_COLS);
    record[ROW_LSB+:`SFJ_ROW_W]  = 6'(group_qq * (CORE / CORE_COLS) + position / CORE_COLS);
    record[ET_LSB+:SUM_W-FLAG_W] = value[SUM_W-1:FLAG_W];
    return record;
  endfunction

  // Check every size
  // Valid slots come first, in strictly increasing raster order, and each
  // holds the record of a candidate position. Every candidate is in some
  // slot and empty slots are zero.
  for (genvar s = 0; s < SIZES; s++) begin : g_size
    wire [CORE-1:0] cand = cand_qq[s*CORE+:CORE];
    wire [SLOTS*CS_W-1:0] slot = m_slot[s*SLOTS*CS_W+:SLOTS*CS_W];
    logic [SLOTS*POSITION_W-1:0] slot_position;

    for (genvar k = 0; k < SLOTS; k++) begin : g_slot
      wire [CS_W-1:0] record = slot[k*CS_W+:CS_W];
      wire [5:0] row = record[ROW_LSB+:`SFJ_ROW_W];
      wire [4:0] col = record[COL_LSB+:`SFJ_COL_W];
      wire [4:0] core_col = col - 5'(`SFJ_CORE_FIRST);
      wire [5:0] row_start = 6'(group_qq * (CORE / CORE_COLS));
      wire [5:0] row_in_group = row - row_start;
      wire [POSITION_W-1:0] position = POSITION_W'(row_in_group * CORE_COLS + core_col);
      wire in_group = (row >= row_start) && (row_in_group < 6'(CORE / CORE_COLS)) &&
          (col >= 5'(`SFJ_CORE_FIRST)) && (col <= 5'(`SFJ_CORE_LAST));
      wire [CS_W-1:0] expected = expected_record(s, int'(position));
      assign slot_position[k*POSITION_W+:POSITION_W] = position;

      a_proof_record :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
          warm_done && record[0] |->
          in_group && cand[position] && (record == expected))
      else sfj_chk_pkg::assertion_failed($sformatf("%m"));

      a_proof_empty_zero :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
          warm_done && !record[0] |-> (record == '0))
      else sfj_chk_pkg::assertion_failed($sformatf("%m"));

      if (k > 0) begin : g_order
        wire [CS_W-1:0] previous = slot[(k-1)*CS_W+:CS_W];

        a_proof_raster_order :
        assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
            warm_done && record[0] |->
            previous[0] && (slot_position[(k-1)*POSITION_W+:POSITION_W] < position))
        else sfj_chk_pkg::assertion_failed($sformatf("%m"));
      end
    end

    for (genvar p = 0; p < CORE; p++) begin : g_position
      logic found;

      always_comb begin
        found = 1'b0;
        for (int k = 0; k < SLOTS; k++) begin
          found |= slot[k*CS_W] && (slot_position[k*POSITION_W+:POSITION_W] == POSITION_W'(p));
        end
      end

      a_proof_found :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) warm_done && cand[p] |-> found)
      else sfj_chk_pkg::assertion_failed($sformatf("%m"));
    end
  end

endmodule

module sfj_sort_bitonic_level_proof_chk #(
    parameter int BLOCK       = 2,
    parameter int DISTANCE    = 1,
    parameter int IN_COUNT    = 16,
    parameter int OUT_COUNT   = 16,
    parameter int KEEP_SLOT   = 1,
    parameter int CLEAR_EMPTY = 0,
    parameter int REC_W       = `SFJ_JET_W,
    parameter int ET_LSB      = `SFJ_JET_W - `SFJ_JET_ET_W,
    parameter int ET_W        = `SFJ_JET_ET_W
) (
    input logic                                                   clk,
    input logic [           IN_COUNT*(REC_W+`SFJ_SLOT_IDX_W)-1:0] s_entry,
    input logic [OUT_COUNT*(REC_W+KEEP_SLOT*`SFJ_SLOT_IDX_W)-1:0] m_entry
);

  localparam int JET_W = REC_W;
  localparam int SLOT_W = `SFJ_SLOT_IDX_W;
  localparam int ENTRY_W = JET_W + SLOT_W;
  localparam int OUT_W = JET_W + KEEP_SLOT * SLOT_W;

  // Order two entries on valid, ET and slot index
  function automatic logic beats(input logic [ENTRY_W-1:0] first, input logic [ENTRY_W-1:0] second);
    logic [JET_W-1:0] first_jet;
    logic [JET_W-1:0] second_jet;
    first_jet  = first[SLOT_W+:JET_W];
    second_jet = second[SLOT_W+:JET_W];
    return {first_jet[0], first_jet[ET_LSB+:ET_W], first[SLOT_W-1:0]} >=
        {second_jet[0], second_jet[ET_LSB+:ET_W], second[SLOT_W-1:0]};
  endfunction

  function automatic logic [OUT_W-1:0] leave(input logic [ENTRY_W-1:0] entry);
    logic [JET_W-1:0] jet;
    jet = entry[SLOT_W+:JET_W];
    if ((CLEAR_EMPTY != 0) && !jet[0]) jet = '0;
    return (KEEP_SLOT != 0) ? OUT_W'({jet, entry[SLOT_W-1:0]}) : OUT_W'(jet);
  endfunction

  // Build the expected level output
  // Each pair is put in the order of its block, the better entry first in a
  // descending block, and outputs past OUT_COUNT are dropped.
  logic [OUT_COUNT*OUT_W-1:0] expected;

  always_comb begin
    expected = '0;
    for (int i = 0; i < IN_COUNT; i++) begin
      int partner;
      logic [ENTRY_W-1:0] low;
      logic [ENTRY_W-1:0] high;
      logic descending;
      partner = i ^ DISTANCE;
      if (i < partner) begin
        low = s_entry[i*ENTRY_W+:ENTRY_W];
        high = s_entry[partner*ENTRY_W+:ENTRY_W];
        descending = (i & BLOCK) == 0;
        if (beats(low, high) != descending) begin
          low  = s_entry[partner*ENTRY_W+:ENTRY_W];
          high = s_entry[i*ENTRY_W+:ENTRY_W];
        end
        if (i < OUT_COUNT) expected[i*OUT_W+:OUT_W] = leave(low);
        if (partner < OUT_COUNT) expected[partner*OUT_W+:OUT_W] = leave(high);
      end
    end
  end

  // Compare each output with the previous input
  // The level has no reset. A four-state input with unknown bits gives an
  // unknown output, so only known inputs are checked.
  a_proof_level :
  assert property (@(posedge clk) !$isunknown(s_entry) |=> (m_entry == $past(expected)))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

endmodule

module sfj_sort_merge_proof_chk #(
    parameter int LISTS  = `SFJ_SIZES,
    parameter int REC_W  = `SFJ_JET_W,
    parameter int ET_LSB = `SFJ_JET_W - `SFJ_JET_ET_W,
    parameter int ET_W   = `SFJ_JET_ET_W
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic [            `SFJ_TOK_W-1:0] s_tok,
    input logic [LISTS*`SFJ_SLOTS*REC_W-1:0] s_jet,
    input logic [ LISTS*`SFJ_LIST*REC_W-1:0] m_list
);

  // Hold off checks in the last clock of a reset
  logic rst_n_past;
  always_ff @(posedge clk) rst_n_past <= rst_n;

  localparam int SIZES = LISTS;
  localparam int SLOTS = `SFJ_SLOTS;
  localparam int LIST = `SFJ_LIST;
  localparam int JET_W = REC_W;
  localparam int KEY_W = 1 + ET_W;
  localparam int LAG = `SFJ_LAT_BITONIC + `SFJ_LAT_MERGE;
  localparam int ENTRIES = LIST + SLOTS;
  localparam int RANK_W = 5;

  wire gvalid = s_tok[`SFJ_TOK_GVALID];
  wire restart = s_tok[`SFJ_TOK_GROUP] == 4'd0;

  function automatic logic [KEY_W-1:0] key_of(input logic [JET_W-1:0] jet);
    return {jet[0], jet[ET_LSB+:ET_W]};
  endfunction

  // Take the best of the held list and the raw group
  // Held entries come first and the group follows in slot order, so the
  // older entry wins a tie. Empty jets become zero.
  function automatic logic [LIST*JET_W-1:0] best_of(input logic [LIST*JET_W-1:0] held,
                                                    input logic [SLOTS*JET_W-1:0] group);
    logic [ENTRIES*JET_W-1:0] entry;
    logic [JET_W-1:0] jet;
    logic [RANK_W-1:0] rank;
    best_of = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      jet = (i < LIST) ? held[i*JET_W+:JET_W] : group[(i-LIST)*JET_W+:JET_W];
      entry[i*JET_W+:JET_W] = jet[0] ? jet : '0;
    end
    for (int i = 0; i < ENTRIES; i++) begin
      rank = '0;
      for (int j = 0; j < ENTRIES; j++) begin
        if ((j < i) && (key_of(entry[j*JET_W+:JET_W]) >= key_of(entry[i*JET_W+:JET_W]))) rank++;
        if ((j > i) && (key_of(entry[j*JET_W+:JET_W]) > key_of(entry[i*JET_W+:JET_W]))) rank++;
      end
      if (rank < RANK_W'(LIST)) best_of[rank*JET_W+:JET_W] = entry[i*JET_W+:JET_W];
    end
  endfunction

  // Follow each list from the first group 0 after a reset
  // The model runs at the ports and is delayed by the unit latency. The
  // unit merges groups in pairs, so its list is the one after the last odd
  // group: it reads empty while group 0 passes and holds the list after
  // group 2k-1 while group 2k passes.
  logic [LAG-1:0] ready_line;
  logic model_ready;
  wire ready_now = model_ready || (gvalid && restart);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_ready <= 1'b0;
      ready_line  <= '0;
    end else begin
      model_ready <= ready_now;
      ready_line  <= {ready_line[LAG-2:0], ready_now};
    end
  end

  wire [3:0] group_number = s_tok[`SFJ_TOK_GROUP];
  wire odd = group_number[0];

  for (genvar s = 0; s < SIZES; s++) begin : g_size
    logic [LIST*JET_W-1:0] model_list;
    logic [LIST*JET_W-1:0] shown_list;
    logic [LIST*JET_W-1:0] list_line[LAG];
    wire [LIST*JET_W-1:0] group_best = best_of(
        restart ? '0 : model_list, s_jet[s*SLOTS*JET_W+:SLOTS*JET_W]
    );
    wire [LIST*JET_W-1:0] list_now = (rst_n && gvalid) ? group_best : model_list;
    wire [LIST*JET_W-1:0] shown_now = !(rst_n && gvalid) ? shown_list :
        odd ? group_best : restart ? '0 : shown_list;
    wire [LIST*JET_W-1:0] list = m_list[s*LIST*JET_W+:LIST*JET_W];

    always_ff @(posedge clk) begin
      model_list   <= list_now;
      shown_list   <= shown_now;
      list_line[0] <= shown_now;
      for (int i = 1; i < LAG; i++) list_line[i] <= list_line[i-1];
    end

    a_proof_list :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
        ready_line[LAG-1] |-> (list == list_line[LAG-1]))
    else sfj_chk_pkg::assertion_failed($sformatf("%m"));

    for (genvar p = 0; p < LIST; p++) begin : g_order
      wire [JET_W-1:0] jet = list[p*JET_W+:JET_W];

      a_proof_empty_zero :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
          ready_line[LAG-1] |-> jet[0] || (jet == '0))
      else sfj_chk_pkg::assertion_failed($sformatf("%m"));

      if (p > 0) begin : g_next
        a_proof_sorted :
        assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) ready_line[LAG-1] |-> (key_of(
            list[(p-1)*JET_W+:JET_W]
        ) >= key_of(
            jet
        )))
        else sfj_chk_pkg::assertion_failed($sformatf("%m"));
      end
    end
  end

endmodule

bind sfj_sort_compact sfj_sort_compact_proof_chk #(
    .LISTS    (LISTS),
    .POSITIONS(POSITIONS),
    .REC_W    (REC_W),
    .ET_LSB   (ET_LSB)
) u_sfj_sort_compact_proof_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .s_tok (s_tok),
    .s_cand(s_cand),
    .s_sum (s_sum),
    .s_hsat(s_hsat),
    .s_hbad(s_hbad),
    .m_slot(m_slot)
);

bind sfj_sort_bitonic_level sfj_sort_bitonic_level_proof_chk #(
    .BLOCK      (BLOCK),
    .DISTANCE   (DISTANCE),
    .IN_COUNT   (IN_COUNT),
    .OUT_COUNT  (OUT_COUNT),
    .KEEP_SLOT  (KEEP_SLOT),
    .CLEAR_EMPTY(CLEAR_EMPTY),
    .REC_W      (REC_W),
    .ET_LSB     (ET_LSB),
    .ET_W       (ET_W)
) u_sfj_sort_bitonic_level_proof_chk (
    .clk    (clk),
    .s_entry(s_entry),
    .m_entry(m_entry)
);

bind sfj_sort_merge sfj_sort_merge_proof_chk #(
    .LISTS (LISTS),
    .REC_W (REC_W),
    .ET_LSB(ET_LSB),
    .ET_W  (ET_W)
) u_sfj_sort_merge_proof_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .s_tok (s_tok),
    .s_jet (s_jet),
    .m_list(m_list)
);
