// Cluster list sort
`include "sfj_defs.vh"

module sfj_clu_sort (
    input  wire                                                    clk,
    input  wire                                                    rst_n,
    input  wire [                                  `SFJ_TOK_W-1:0] s_tok,
    input  wire [              `SFJ_CLU_LISTS*`SFJ_GROUP_CORE-1:0] s_cand,
    input  wire [`SFJ_CLU_LISTS*`SFJ_GROUP_CORE*`SFJ_CLU_ET_W-1:0] s_et,
    input  wire [              `SFJ_CLU_LISTS*`SFJ_GROUP_CORE-1:0] s_iso,
    input  wire [              `SFJ_CLU_LISTS*`SFJ_GROUP_CORE-1:0] s_sat,
    input  wire [                             `SFJ_GROUP_CORE-1:0] s_bad,
    output wire [                                  `SFJ_TOK_W-1:0] m_tok,
    output wire [          `SFJ_CLU_LISTS*`SFJ_LIST*`SFJ_CR_W-1:0] m_list
);

  localparam integer LISTS = `SFJ_CLU_LISTS;
  localparam integer CORE = `SFJ_GROUP_CORE;
  localparam integer SLOTS = `SFJ_SLOTS;
  localparam integer ET_W = `SFJ_CLU_ET_W;
  localparam integer CR_W = `SFJ_CR_W;
  localparam integer TOK_W = `SFJ_TOK_W;
  // ET over the isolated bit, as the compactor takes them a position
  localparam integer VALUE_W = ET_W + 1;

  wire [LISTS*CORE*VALUE_W-1:0] value;
  wire [        LISTS*CORE-1:0] bad;
  wire [             TOK_W-1:0] slot_tok;
  wire [  LISTS*SLOTS*CR_W-1:0] slot;

  // Pair each ET with its isolated bit and give both lists the bad bit
  genvar index;
  generate
    for (index = 0; index < LISTS * CORE; index = index + 1) begin : g_value
      assign value[index*VALUE_W+:VALUE_W] = {s_et[index*ET_W+:ET_W], s_iso[index]};
    end
  endgenerate

  assign bad = {LISTS{s_bad}};

  // Compact each group into slots in raster order
  sfj_sort_compact #(
      .LISTS    (LISTS),
      .POSITIONS(CORE),
      .BOUND    (`SFJ_CLU_BOUND),
      .REC_W    (CR_W),
      .ET_LSB   (`SFJ_CR_ET_LSB),
      .ET_W     (ET_W)
  ) u_compact (
      .clk   (clk),
      .rst_n (rst_n),
      .s_tok (s_tok),
      .s_cand(s_cand),
      .s_sum (value),
      .s_hsat(s_sat),
      .s_hbad(bad),
      .m_tok (slot_tok),
      .m_slot(slot)
  );

  // Sort each group and merge it into the running list
  sfj_sort_merge #(
      .LISTS (LISTS),
      .REC_W (CR_W),
      .ET_LSB(`SFJ_CR_ET_LSB),
      .ET_W  (ET_W)
  ) u_merge (
      .clk   (clk),
      .rst_n (rst_n),
      .s_tok (slot_tok),
      .s_jet (slot),
      .m_tok (m_tok),
      .m_list(m_list)
  );

endmodule
