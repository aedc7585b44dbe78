// Running merge proof harness
`include "sfj_defs.vh"

module sort_merge_fv #(
    parameter int SIZE_CHECKED = 0,
    parameter int ET_BITS = `SFJ_JET_ET_W
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic [                      `SFJ_TOK_W-1:0] s_tok,
    input logic [`SFJ_SIZES*`SFJ_SLOTS*`SFJ_JET_W-1:0] s_jet
);

  localparam int SIZES = `SFJ_SIZES;
  localparam int LIST = `SFJ_LIST;
  localparam int JET_W = `SFJ_JET_W;
  localparam int TOK_W = `SFJ_TOK_W;
  localparam int KEY_W = 1 + `SFJ_JET_ET_W;
  localparam int LAG = `SFJ_LAT_BITONIC;
  localparam int ENTRIES = 2 * LIST;

  logic [           TOK_W-1:0] m_tok;
  logic [SIZES*LIST*JET_W-1:0] m_list;

  // Leave one size free and limit its ET to ET_BITS
  // The other sizes are held at zero so that their logic is removed. Every
  // size is built from the same code. A narrow ET gives many equal keys.
  logic [SIZES*`SFJ_SLOTS*JET_W-1:0] jet_in;

  always_comb begin
    jet_in = '0;
    jet_in[SIZE_CHECKED*`SFJ_SLOTS*JET_W+:`SFJ_SLOTS*JET_W] =
        s_jet[SIZE_CHECKED*`SFJ_SLOTS*JET_W+:`SFJ_SLOTS*JET_W];
    for (int i = 0; i < LIST; i++) begin
      logic [JET_W-1:0] jet;
      jet = dut.g_size[SIZE_CHECKED].bitonic_out[i*JET_W+:JET_W];
      assume ((jet[`SFJ_JET_ETF] >> ET_BITS) == '0);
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

  // Delay the token to the merge clock
  // filled marks the stages that hold a token taken in this run, so each
  // stage is compared with the unit once it is filled.
  logic [TOK_W-1:0] tok_line[LAG];
  logic [TOK_W-1:0] out_tok;
  logic [LAG:0] filled = '0;

  always_ff @(posedge clk) begin
    tok_line[0] <= rst_n ? s_tok : '0;
    for (int i = 1; i < LAG; i++) tok_line[i] <= rst_n ? tok_line[i-1] : '0;
    out_tok <= rst_n ? tok_line[LAG-1] : '0;
    filled <= {filled[LAG-1:0], 1'b1};
  end

  // Merge on the unit's own token
  // The token is checked against the delayed input token here, so the list
  // model can follow the token that the unit holds. Group 0 starts a new
  // list.
  wire [TOK_W-1:0] merge_tok = dut.merge_tok_reg;
  wire merge = merge_tok[`SFJ_TOK_GVALID];
  wire restart = merge_tok[`SFJ_TOK_GROUP] == 4'd0;

  always_comb begin
    for (int i = 0; i < LAG - 1; i++) begin
      if (filled[i]) assert (dut.tok_pipe_reg[i*TOK_W+:TOK_W] == tok_line[i]);
    end
    if (filled[LAG-1]) assert (merge_tok == tok_line[LAG-1]);
    if (filled[LAG]) assert (m_tok == out_tok);
    if (filled[0] && merge) assert (dut.restart_reg == {$bits(dut.restart_reg){restart}});
  end

  function automatic logic [KEY_W-1:0] key_of(input logic [JET_W-1:0] jet);
    return {jet[`SFJ_JET_VALID], jet[`SFJ_JET_ETF]};
  endfunction

  for (genvar s = SIZE_CHECKED; s <= SIZE_CHECKED; s++) begin : g_size
    logic [LIST*JET_W-1:0] model_list;
    logic [LIST*JET_W-1:0] model_next;
    logic [ENTRIES*JET_W-1:0] entry;
    logic [ENTRIES*5-1:0] rank;
    logic model_ready = 1'b0;
    wire [LIST*JET_W-1:0] list = m_list[s*LIST*JET_W+:LIST*JET_W];
    wire [LIST*JET_W-1:0] group = dut.g_size[s].bitonic_out;

    // Line up the held list ahead of the sorted group
    // With restart the held list is dropped.
    assign entry = {group, restart ? {LIST * JET_W{1'b0}} : model_list};

    // Rank every entry
    // The rank counts the entries with a greater key and the earlier entries
    // with an equal one, so the ranks are a permutation.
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

    // Take the best twelve
    always_comb begin
      model_next = '0;
      for (int i = 0; i < ENTRIES; i++) begin
        for (int p = 0; p < LIST; p++) begin
          if (rank[i*5+:5] == 5'(p)) model_next[p*JET_W+:JET_W] |= entry[i*JET_W+:JET_W];
        end
      end
    end

    // Follow the list from the first group 0
    always_ff @(posedge clk) begin
      if (merge) begin
        model_list <= model_next;
        if (restart && filled[0]) model_ready <= 1'b1;
      end
    end

    // Check the list against the model and its order
    always_comb begin
      if (model_ready) assert (list == model_list);
    end

    for (genvar p = 0; p < LIST; p++) begin : g_order
      wire [JET_W-1:0] jet = list[p*JET_W+:JET_W];
      always_comb begin
        if (model_ready) begin
          assert (jet[`SFJ_JET_VALID] || (jet == '0));
          if (p > 0) assert (key_of(list[(p-1)*JET_W+:JET_W]) >= key_of(jet));
        end
      end
    end
  end

endmodule
