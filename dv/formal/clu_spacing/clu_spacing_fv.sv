// RoI spacing proof harness
`include "sfj_defs.vh"

module clu_spacing_fv #(
    parameter int CORE_COLS = 4,
    parameter int SUM_BITS  = 3
) (
    input logic                                                      clk,
    input logic                                                      rst_n,
    input logic [                                    `SFJ_TOK_W-1:0] s_tok,
    input logic [(`SFJ_GROUP_ROWS+2)*(CORE_COLS+2)*`SFJ_CLU_ROI_W-1:0] s_roi_sum,
    input logic [       `SFJ_GROUP_ROWS*CORE_COLS*`SFJ_CLU_CORE_W-1:0] s_had_core,
    input logic [       `SFJ_GROUP_ROWS*CORE_COLS*`SFJ_CLU_RING_W-1:0] s_em_ring,
    input logic [       `SFJ_GROUP_ROWS*CORE_COLS*`SFJ_CLU_RING_W-1:0] s_had_ring,
    input logic [         `SFJ_GROUP_ROWS*CORE_COLS*`SFJ_CLU_EC_W-1:0] s_em_cluster,
    input logic [                       `SFJ_GROUP_ROWS*CORE_COLS-1:0] s_core_em_sat,
    input logic [                       `SFJ_GROUP_ROWS*CORE_COLS-1:0] s_core_sat,
    input logic [                       `SFJ_GROUP_ROWS*CORE_COLS-1:0] s_window_bad,
    input logic [                                 `SFJ_CLU_ROI_W-1:0] s_cfg_roi_thr,
    input logic [                                  `SFJ_EG_THR_W-1:0] s_cfg_eg_thr,
    input logic [                             `SFJ_EG_HAD_VETO_W-1:0] s_cfg_eg_had_veto,
    input logic [                                     `SFJ_ISO_W-1:0] s_cfg_eg_em_iso,
    input logic [                                     `SFJ_ISO_W-1:0] s_cfg_eg_had_iso,
    input logic [                                     `SFJ_ISO_W-1:0] s_cfg_tau_em_iso,
    input logic [                                  `SFJ_CLU_TC_W-1:0] s_cfg_tau_thr
);

  localparam int XNUM_W = `SFJ_XNUM_W;
  localparam int TAG_W = 1 + 4 + XNUM_W;
  localparam int ROWS = `SFJ_GROUP_ROWS;
  localparam int CORE = ROWS * CORE_COLS;
  localparam int SPAN_COLS = CORE_COLS + 2;
  localparam int SPAN_ROWS = ROWS + 2;
  localparam int ROI_W = `SFJ_CLU_ROI_W;
  localparam int LAG = `SFJ_LAT_CLU_MAX;
  localparam int LINE = LAG + 2;
  localparam int EDGE_W = 2 * SPAN_COLS * ROI_W;

  wire [2*CORE-1:0] m_cand;

  sfj_clu_max #(
      .CORE_COLS(CORE_COLS)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_tok            (s_tok),
      .s_roi_sum        (s_roi_sum),
      .s_had_core       (s_had_core),
      .s_em_ring        (s_em_ring),
      .s_had_ring       (s_had_ring),
      .s_em_cluster     (s_em_cluster),
      .s_core_em_sat    (s_core_em_sat),
      .s_core_sat       (s_core_sat),
      .s_window_bad     (s_window_bad),
      .s_cfg_roi_thr    (s_cfg_roi_thr),
      .s_cfg_eg_thr     (s_cfg_eg_thr),
      .s_cfg_eg_had_veto(s_cfg_eg_had_veto),
      .s_cfg_eg_em_iso  (s_cfg_eg_em_iso),
      .s_cfg_eg_had_iso (s_cfg_eg_had_iso),
      .s_cfg_tau_em_iso (s_cfg_tau_em_iso),
      .s_cfg_tau_thr    (s_cfg_tau_thr),
      .m_tok            (),
      .m_cand           (m_cand),
      .m_et             (),
      .m_iso            (),
      .m_sat            (),
      .m_bad            ()
  );

  // Narrow the sums
  always_comb begin
    for (int i = 0; i < SPAN_ROWS * SPAN_COLS; i++) begin
      assume (32'(s_roi_sum[i*ROI_W+:ROI_W]) < (32'd1 << SUM_BITS));
    end
  end

  // Follow the timing frame at the unit input
  // A crossing is 12 tokens in consecutive clocks with slots 0 to 11 and
  // one crossing number, and slots 1 to 10 carry anchor groups 0 to 9.
  // Between crossings any number of clocks carry no valid token. After a
  // reset the next valid token starts a crossing. The crossing number of a
  // new crossing is free, so crossings may repeat or skip numbers.
  wire valid = s_tok[`SFJ_TOK_VALID];
  wire first = s_tok[`SFJ_TOK_FIRST];
  wire gvalid = s_tok[`SFJ_TOK_GVALID];
  wire [3:0] slot = s_tok[`SFJ_TOK_SLOT];
  wire [3:0] group = s_tok[`SFJ_TOK_GROUP];
  wire [XNUM_W-1:0] xnum = s_tok[`SFJ_TOK_XNUM];

  logic in_crossing = 1'b0;
  logic [3:0] next_slot = 4'd0;
  logic [XNUM_W-1:0] crossing_xnum = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_crossing <= 1'b0;
    end else if (valid) begin
      in_crossing   <= slot != 4'd11;
      next_slot     <= slot + 4'd1;
      crossing_xnum <= xnum;
    end
  end

  always_comb begin
    if (rst_n) begin
      if (in_crossing) begin
        assume (valid && !first && (slot == next_slot) && (xnum == crossing_xnum));
      end else if (valid) begin
        assume (first && (slot == 4'd0));
      end
      if (valid) begin
        assume (gvalid == ((slot >= 4'd1) && (slot <= 4'd10)));
        if (gvalid) assume (group == slot - 4'd1);
      end else begin
        assume (!gvalid);
      end
    end
  end

  // Give overlapping anchor rows one sum in both decisions
  // Anchor rows 4j+3 and 4j+4 are span rows 4 and 5 of group j and span
  // rows 0 and 1 of group j+1, and the sums unit forms both from the same
  // table rows.
  logic [EDGE_W-1:0] last_edge;
  logic last_gvalid = 1'b0;
  logic [3:0] last_group = 4'd0;
  logic [XNUM_W-1:0] last_xnum = '0;

  always_ff @(posedge clk) begin
    last_edge   <= s_roi_sum[(SPAN_ROWS-2)*SPAN_COLS*ROI_W+:EDGE_W];
    last_gvalid <= rst_n && gvalid;
    last_group  <= group;
    last_xnum   <= xnum;
  end

  always_comb begin
    if (rst_n && gvalid && last_gvalid && (group == last_group + 4'd1) && (xnum == last_xnum)) begin
      assume (s_roi_sum[0+:EDGE_W] == last_edge);
    end
  end

  // RoIs as the lists see them
  // The thresholds are free, so a set that passes every RoI into both
  // lists is among the cases proved.
  wire [CORE-1:0] cand = m_cand[0+:CORE] | m_cand[CORE+:CORE];

  // Delay gvalid, group and crossing number of the input tokens
  // Group j leaves two clocks after it entered. Reset clears the line.
  wire [TAG_W-1:0] tag = {gvalid, group, xnum};
  logic [TAG_W-1:0] tag_line[LINE];
  logic [CORE-1:0] cand_last;

  always_ff @(posedge clk) begin
    tag_line[0] <= rst_n ? tag : '0;
    for (int i = 1; i < LINE; i++) tag_line[i] <= rst_n ? tag_line[i-1] : '0;
    cand_last <= cand;
  end

  wire [TAG_W-1:0] tag_now = tag_line[LAG-1];
  wire [TAG_W-1:0] tag_before = tag_line[LAG];
  wire linked = tag_now[TAG_W-1] && tag_before[TAG_W-1] &&
      (tag_now[XNUM_W-1:0] == tag_before[XNUM_W-1:0]) &&
      (tag_now[XNUM_W+:4] == tag_before[XNUM_W+:4] + 4'd1);

  // Find candidates of one group within one anchor
  logic [CORE-1:0] crowded;

  for (genvar a = 0; a < CORE; a++) begin : g_within
    logic [CORE-1:0] near;
    for (genvar b = 0; b < CORE; b++) begin : g_other
      localparam int ROW_STEP = b / CORE_COLS - a / CORE_COLS;
      localparam int COL_STEP = b % CORE_COLS - a % CORE_COLS;
      if ((b > a) && (ROW_STEP <= 1) && (COL_STEP <= 1) && (COL_STEP >= -1)) begin : g_near
        assign near[b] = cand[b];
      end else begin : g_far
        assign near[b] = 1'b0;
      end
    end
    assign crowded[a] = cand[a] && (near != '0);
  end

  // Find candidates within one anchor across a group boundary
  logic [CORE_COLS-1:0] crowded_across;

  for (genvar a = 0; a < CORE_COLS; a++) begin : g_across
    logic [CORE_COLS-1:0] near;
    for (genvar b = 0; b < CORE_COLS; b++) begin : g_other
      if ((b - a <= 1) && (a - b <= 1)) begin : g_near
        assign near[b] = cand[b];
      end else begin : g_far
        assign near[b] = 1'b0;
      end
    end
    assign crowded_across[a] = cand_last[(ROWS-1)*CORE_COLS+a] && (near != '0);
  end

  // Start checking after the first reset
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) started <= 1'b1;
  end

  always_comb begin
    if (started) begin
      assert (crowded == '0);
      if (linked) assert (crowded_across == '0);
    end
  end

  // Reach the boundary cases
  // The first cover puts candidates on both sides of a group boundary, two
  // rows apart in one column. The second fills a group with the most RoIs
  // that spacing allows.
  logic [CORE_COLS-1:0] before_third;

  always_ff @(posedge clk) before_third <= cand[(ROWS-2)*CORE_COLS+:CORE_COLS];

  always_comb begin
    if (started) begin
      cover (linked && ((before_third & cand[0+:CORE_COLS]) != '0));
      cover ($countones(cand) == CORE / 4);
    end
  end

endmodule
