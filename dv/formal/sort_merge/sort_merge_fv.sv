// Running merge proof harness
`include "sfj_defs.vh"

module sort_merge_fv #(
    parameter int SIZE_CHECKED = 0,
    parameter int ET_BITS = 2
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic [                      `SFJ_TOK_W-1:0] s_tok,
    input logic [`SFJ_SIZES*`SFJ_SLOTS*`SFJ_JET_W-1:0] s_jet
);

  localparam int SIZES = `SFJ_SIZES;
  localparam int SLOTS = `SFJ_SLOTS;
  localparam int LIST = `SFJ_LIST;
  localparam int JET_W = `SFJ_JET_W;
  localparam int TOK_W = `SFJ_TOK_W;
  localparam int KEY_W = 1 + `SFJ_JET_ET_W;
  localparam int LAG = `SFJ_LAT_BITONIC + `SFJ_LAT_MERGE;
  localparam int ENTRIES = 2 * LIST;

  logic [           TOK_W-1:0] m_tok;
  logic [SIZES*LIST*JET_W-1:0] m_list;

  function automatic logic [KEY_W-1:0] key_of(input logic [JET_W-1:0] jet);
    return {jet[`SFJ_JET_VALID], jet[`SFJ_JET_ETF]};
  endfunction

  // Leave one size free and feed it a sorted group
  // The other sizes are held at zero, and every size is built from the same
  // code. The stand-in sorter passes the first LIST slots, which must be
  // sorted on valid and ET with empty jets zero, as the real sorter leaves
  // them. A narrow ET gives many equal keys.
  logic [SIZES*SLOTS*JET_W-1:0] jet_in;
  wire  [      LIST*JET_W-1:0] group = s_jet[SIZE_CHECKED*SLOTS*JET_W+:LIST*JET_W];

  always_comb begin
    jet_in = '0;
    jet_in[SIZE_CHECKED*SLOTS*JET_W+:LIST*JET_W] = group;
    for (int i = 0; i < LIST; i++) begin
      logic [JET_W-1:0] jet;
      jet = group[i*JET_W+:JET_W];
      assume ((jet[`SFJ_JET_ETF] >> ET_BITS) == '0);
      if (!jet[`SFJ_JET_VALID]) assume (jet == '0);
      if (i > 0) assume (key_of(group[(i-1)*JET_W+:JET_W]) >= key_of(jet));
    end
  end

  sfj_sort_merge dut (
      .clk   (clk),
      .rst_n (rst_n),
      .s_tok (s_tok),
      .s_jet (jet_in),
      .m_tok (m_tok),
      .m_list(m_list)
  );

  // Keep the groups in the order of a crossing
  // The unit merges groups in pairs (2k, 2k+1) and relies on the tokens of
  // the block: groups 0 to 9 come in order in consecutive clocks. An even
  // group is followed by the next odd group unless a reset comes between,
  // and an odd group follows the even group before it. Between crossings
  // the tokens are free except for these rules.
  wire gvalid = s_tok[`SFJ_TOK_GVALID];
  wire [3:0] group_number = s_tok[`SFJ_TOK_GROUP];
  wire restart = group_number == 4'd0;
  logic past_even = 1'b0;
  logic [3:0] past_group = 4'd0;

  always_ff @(posedge clk) begin
    past_even  <= rst_n && gvalid && !group_number[0];
    past_group <= group_number;
  end

  always_comb begin
    if (gvalid) assume (group_number <= 4'd9);
    if (past_even && rst_n) assume (gvalid && (group_number == past_group + 4'd1));
    if (gvalid && group_number[0]) assume (past_even && (past_group == group_number - 4'd1));
  end

  // Rank the held list and the group at the ports
  // Held entries come first and the group follows in its order, so the
  // older entry wins a tie.
  logic [LIST*JET_W-1:0] model_list = '0;
  logic model_ready = 1'b0;
  logic [ENTRIES*JET_W-1:0] entry;
  logic [ENTRIES*5-1:0] rank;
  logic [LIST*JET_W-1:0] merged;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      logic [JET_W-1:0] jet;
      jet = (i < LIST) ? (restart ? '0 : model_list[i*JET_W+:JET_W]) :
          group[(i-LIST)*JET_W+:JET_W];
      entry[i*JET_W+:JET_W] = jet;
    end
  end

  for (genvar i = 0; i < ENTRIES; i++) begin : g_rank
    wire [KEY_W-1:0] own = key_of(entry[i*JET_W+:JET_W]);
    wire [ENTRIES-1:0] ahead;
    for (genvar j = 0; j < ENTRIES; j++) begin : g_other
      wire [KEY_W-1:0] other = key_of(entry[j*JET_W+:JET_W]);
      if (j < i) begin : g_earlier
        assign ahead[j] = other >= own;
      end else begin : g_later
        assign ahead[j] = other > own;
      end
    end
    always_comb begin
      rank[i*5+:5] = 5'd0;
      for (int j = 0; j < ENTRIES; j++) rank[i*5+:5] = rank[i*5+:5] + 5'(ahead[j]);
    end
  end

  // Take the best LIST entries
  always_comb begin
    merged = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      for (int p = 0; p < LIST; p++) begin
        if (rank[i*5+:5] == 5'(p)) merged[p*JET_W+:JET_W] |= entry[i*JET_W+:JET_W];
      end
    end
  end

  // Follow the list from the first group 0 after a reset
  // The unit shows the list after the last odd group: empty while group 0
  // passes, and the list after group 2k-1 while group 2k passes.
  logic [LIST*JET_W-1:0] shown_list = '0;
  wire [LIST*JET_W-1:0] list_now = (rst_n && gvalid) ? merged : model_list;
  wire [LIST*JET_W-1:0] shown_now = !(rst_n && gvalid) ? shown_list :
      group_number[0] ? merged : restart ? '0 : shown_list;
  wire ready_now = rst_n && (model_ready || (gvalid && restart));

  always_ff @(posedge clk) begin
    model_list  <= list_now;
    shown_list  <= shown_now;
    model_ready <= ready_now;
  end

  // Outside a pair the model's full list is the list it shows
  // past_even marks the clock between the two groups of a pair, and a
  // reset clears model_ready. The property holds in every reachable state
  // and keeps the induction from states where the hidden full list and the
  // shown one differ, which idle slots can hold for any number of clocks.
  always_comb begin
    if (model_ready && !past_even) assert (model_list == shown_list);
  end

  // Delay the model by the unit latency
  logic [LIST*JET_W-1:0] list_line [LAG];
  logic [      LAG-1:0] ready_line = '0;

  always_ff @(posedge clk) begin
    list_line[0] <= shown_now;
    for (int i = 1; i < LAG; i++) list_line[i] <= list_line[i-1];
    ready_line <= {ready_line[LAG-2:0], ready_now} & {LAG{rst_n}};
  end

  // Check the list against the model and its order
  wire [LIST*JET_W-1:0] list = m_list[SIZE_CHECKED*LIST*JET_W+:LIST*JET_W];

  always_comb begin
    if (ready_line[LAG-1]) assert (list == list_line[LAG-1]);
  end

  for (genvar p = 0; p < LIST; p++) begin : g_order
    wire [JET_W-1:0] jet = list[p*JET_W+:JET_W];
    always_comb begin
      if (ready_line[LAG-1]) begin
        assert (jet[`SFJ_JET_VALID] || (jet == '0));
        if (p > 0) assert (key_of(list[(p-1)*JET_W+:JET_W]) >= key_of(jet));
      end
    end
  end

endmodule
