// RoI decision and cluster selection
`include "sfj_defs.vh"

module sfj_clu_max #(
    parameter integer CORE_COLS = `SFJ_CORE_COLS
) (
    input  wire                                                              clk,
    input  wire                                                              rst_n,
    input  wire [                                            `SFJ_TOK_W-1:0] s_tok,
    input  wire [      (`SFJ_GROUP_ROWS+2)*(CORE_COLS+2)*`SFJ_CLU_ROI_W-1:0] s_roi_sum,
    input  wire [             `SFJ_GROUP_ROWS*CORE_COLS*`SFJ_CLU_CORE_W-1:0] s_had_core,
    input  wire [             `SFJ_GROUP_ROWS*CORE_COLS*`SFJ_CLU_RING_W-1:0] s_em_ring,
    input  wire [             `SFJ_GROUP_ROWS*CORE_COLS*`SFJ_CLU_RING_W-1:0] s_had_ring,
    input  wire [               `SFJ_GROUP_ROWS*CORE_COLS*`SFJ_CLU_EC_W-1:0] s_em_cluster,
    input  wire [                             `SFJ_GROUP_ROWS*CORE_COLS-1:0] s_core_em_sat,
    input  wire [                             `SFJ_GROUP_ROWS*CORE_COLS-1:0] s_core_sat,
    input  wire [                             `SFJ_GROUP_ROWS*CORE_COLS-1:0] s_window_bad,
    input  wire [                                        `SFJ_CLU_ROI_W-1:0] s_cfg_roi_thr,
    input  wire [                                         `SFJ_EG_THR_W-1:0] s_cfg_eg_thr,
    input  wire [                                    `SFJ_EG_HAD_VETO_W-1:0] s_cfg_eg_had_veto,
    input  wire [                                            `SFJ_ISO_W-1:0] s_cfg_eg_em_iso,
    input  wire [                                            `SFJ_ISO_W-1:0] s_cfg_eg_had_iso,
    input  wire [                                            `SFJ_ISO_W-1:0] s_cfg_tau_em_iso,
    input  wire [                                         `SFJ_CLU_TC_W-1:0] s_cfg_tau_thr,
    output wire [                                            `SFJ_TOK_W-1:0] m_tok,
    output wire [              `SFJ_CLU_LISTS*`SFJ_GROUP_ROWS*CORE_COLS-1:0] m_cand,
    output wire [`SFJ_CLU_LISTS*`SFJ_GROUP_ROWS*CORE_COLS*`SFJ_CLU_ET_W-1:0] m_et,
    output wire [              `SFJ_CLU_LISTS*`SFJ_GROUP_ROWS*CORE_COLS-1:0] m_iso,
    output wire [              `SFJ_CLU_LISTS*`SFJ_GROUP_ROWS*CORE_COLS-1:0] m_sat,
    output wire [                             `SFJ_GROUP_ROWS*CORE_COLS-1:0] m_bad
);

  localparam integer TOK_W = `SFJ_TOK_W;
  localparam integer ROWS = `SFJ_GROUP_ROWS;
  localparam integer CORE = ROWS * CORE_COLS;
  localparam integer SPAN_ROWS = ROWS + 2;
  localparam integer SPAN_COLS = CORE_COLS + 2;
  localparam integer ROI_W = `SFJ_CLU_ROI_W;
  localparam integer CORE_W = `SFJ_CLU_CORE_W;
  localparam integer RING_W = `SFJ_CLU_RING_W;
  localparam integer EC_W = `SFJ_CLU_EC_W;
  localparam integer TC_W = `SFJ_CLU_TC_W;
  localparam integer ET_W = `SFJ_CLU_ET_W;
  localparam integer CMP_W = `SFJ_ISO_W;
  localparam integer EG = `SFJ_CLU_EG;
  localparam integer TAU = `SFJ_CLU_TAU;
  localparam integer STAGES = `SFJ_LAT_CLU_MAX;
  localparam [3:0] LAST_GROUP = `SFJ_GROUPS - 1;

  // Earlier neighbour directions of a pair: west, north-west, north, north-east
  localparam integer DIRECTIONS = 4;

  // Find whether a is below b from the borrow of one subtraction
  function automatic below;
    input [CMP_W-1:0] a;
    input [CMP_W-1:0] b;
    reg [CMP_W:0] difference;
    begin
      difference = {1'b0, a} - {1'b0, b};
      below = difference[CMP_W];
    end
  endfunction

  // Span positions: rows 0 to 5 are anchor rows 4j-1 to 4j+4, columns 0
  // and SPAN_COLS-1 the neighbour columns beside the core
  function is_core;
    input integer at_row;
    input integer at_col;
    begin
      is_core = (at_row >= 1) && (at_row <= ROWS) && (at_col >= 1) && (at_col <= CORE_COLS);
    end
  endfunction

  function integer direction_row;
    input integer at_direction;
    begin
      direction_row = (at_direction == 0) ? 0 : -1;
    end
  endfunction

  function integer direction_col;
    input integer at_direction;
    begin
      direction_col = (at_direction == 2) ? 0 : ((at_direction == 3) ? 1 : -1);
    end
  endfunction

  // A pair joins a later anchor and its earlier neighbour inside the span,
  // and is compared only when one of them is a core anchor
  function pair_needed;
    input integer at_row;
    input integer at_col;
    input integer at_direction;
    integer early_row;
    integer early_col;
    begin
      early_row = at_row + direction_row(at_direction);
      early_col = at_col + direction_col(at_direction);
      pair_needed = (at_row >= 1) && (early_col >= 0) && (early_col < SPAN_COLS) &&
          (is_core(at_row, at_col) || is_core(early_row, early_col));
    end
  endfunction

  // Number the needed pairs in raster order of their later anchor
  function integer pair_index;
    input integer at_row;
    input integer at_col;
    input integer at_direction;
    integer count;
    integer row_step;
    integer col_step;
    integer step;
    begin
      count = 0;
      for (row_step = 0; row_step < SPAN_ROWS; row_step = row_step + 1) begin
        for (col_step = 0; col_step < SPAN_COLS; col_step = col_step + 1) begin
          for (step = 0; step < DIRECTIONS; step = step + 1) begin
            if (((row_step * SPAN_COLS + col_step) * DIRECTIONS + step) <
                ((at_row * SPAN_COLS + at_col) * DIRECTIONS + at_direction) &&
                pair_needed(
                    row_step, col_step, step
                )) begin
              count = count + 1;
            end
          end
        end
      end
      pair_index = count;
    end
  endfunction

  localparam integer PAIRS = pair_index(SPAN_ROWS, 0, 0);

  // Active thresholds
  reg [ROI_W-1:0] roi_thr_reg;
  reg [`SFJ_EG_THR_W-1:0] eg_thr_reg;
  reg [`SFJ_EG_HAD_VETO_W-1:0] eg_had_veto_reg;
  reg [CMP_W-1:0] eg_em_iso_reg;
  reg [CMP_W-1:0] eg_had_iso_reg;
  reg [CMP_W-1:0] tau_em_iso_reg;
  reg [TC_W-1:0] tau_thr_reg;

  // Load them with the first slot of a swapping crossing
  wire cfg_load = s_tok[`SFJ_TOK_VALID] & s_tok[`SFJ_TOK_FIRST] & s_tok[`SFJ_TOK_SWAP];

  always @(posedge clk) begin
    if (!rst_n) begin
      roi_thr_reg     <= `SFJ_ROI_THR_RESET;
      eg_thr_reg      <= `SFJ_EG_THR_RESET;
      eg_had_veto_reg <= `SFJ_EG_HAD_VETO_RESET;
      eg_em_iso_reg   <= `SFJ_EG_EM_ISO_RESET;
      eg_had_iso_reg  <= `SFJ_EG_HAD_ISO_RESET;
      tau_em_iso_reg  <= `SFJ_TAU_EM_ISO_RESET;
      tau_thr_reg     <= `SFJ_TAU_THR_RESET;
    end else if (cfg_load) begin
      roi_thr_reg     <= s_cfg_roi_thr;
      eg_thr_reg      <= s_cfg_eg_thr;
      eg_had_veto_reg <= s_cfg_eg_had_veto;
      eg_em_iso_reg   <= s_cfg_eg_em_iso;
      eg_had_iso_reg  <= s_cfg_eg_had_iso;
      tau_em_iso_reg  <= s_cfg_tau_em_iso;
      tau_thr_reg     <= s_cfg_tau_thr;
    end
  end

  // Find which neighbour rows lie inside rows 0 to 39
  wire decide = s_tok[`SFJ_TOK_GVALID];
  wire above = s_tok[`SFJ_TOK_GROUP] != 4'd0;
  wire below_exists = s_tok[`SFJ_TOK_GROUP] != LAST_GROUP;

  // Compare each needed pair of neighbours
  // The earlier anchor takes the minuend, so a borrow means that the later
  // anchor is strictly greater and no borrow that the earlier one is at
  // least equal.
  wire [PAIRS-1:0] pair_below;

  genvar row, col, direction;
  generate
    for (row = 0; row < SPAN_ROWS; row = row + 1) begin : g_pair_row
      for (col = 0; col < SPAN_COLS; col = col + 1) begin : g_pair_col
        for (direction = 0; direction < DIRECTIONS; direction = direction + 1) begin : g_pair
          if (pair_needed(row, col, direction)) begin : g_needed
            localparam integer LATER = row * SPAN_COLS + col;
            localparam integer EARLY = LATER + direction_row(
                direction
            ) * SPAN_COLS + direction_col(
                direction
            );
            assign pair_below[pair_index(
                row, col, direction
            )] = below(
                {
                  {CMP_W - ROI_W{1'b0}}, s_roi_sum[EARLY*ROI_W+:ROI_W]
                },
                {
                  {CMP_W - ROI_W{1'b0}}, s_roi_sum[LATER*ROI_W+:ROI_W]
                }
            );
          end
        end
      end
    end
  endgenerate

  // Decide each core anchor against its 8 neighbours and its threshold
  // Earlier neighbours need a strict win and later ones at least a tie.
  // Neighbours outside rows 0 to 39 impose nothing.
  wire [CORE-1:0] roi_next;
  wire [CORE-1:0] eg_next;
  wire [CORE-1:0] eg_iso_next;
  wire [CORE-1:0] tau_iso_next;
  wire [CORE*TC_W-1:0] tc_next;

  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_anchor_row
      for (col = 0; col < CORE_COLS; col = col + 1) begin : g_anchor_col
        localparam integer POS = row * CORE_COLS + col;
        localparam integer AT_ROW = row + 1;
        localparam integer AT_COL = col + 1;
        localparam integer AT = AT_ROW * SPAN_COLS + AT_COL;
        wire [ROI_W-1:0] roi_sum = s_roi_sum[AT*ROI_W+:ROI_W];
        wire [CORE_W-1:0] had_core = s_had_core[POS*CORE_W+:CORE_W];
        wire [EC_W-1:0] em_cluster = s_em_cluster[POS*EC_W+:EC_W];
        wire [RING_W-1:0] em_ring = s_em_ring[POS*RING_W+:RING_W];
        wire [RING_W-1:0] had_ring = s_had_ring[POS*RING_W+:RING_W];
        wire [7:0] pass;
        wire top_exists;
        wire bottom_exists;

        if (row == 0) begin : g_top
          assign top_exists = above;
        end else begin : g_top_inside
          assign top_exists = 1'b1;
        end
        if (row == ROWS - 1) begin : g_bottom
          assign bottom_exists = below_exists;
        end else begin : g_bottom_inside
          assign bottom_exists = 1'b1;
        end

        assign pass[0] = pair_below[pair_index(AT_ROW, AT_COL, 0)];
        assign pass[1] = pair_below[pair_index(AT_ROW, AT_COL, 1)] | ~top_exists;
        assign pass[2] = pair_below[pair_index(AT_ROW, AT_COL, 2)] | ~top_exists;
        assign pass[3] = pair_below[pair_index(AT_ROW, AT_COL, 3)] | ~top_exists;
        assign pass[4] = ~pair_below[pair_index(AT_ROW, AT_COL+1, 0)];
        assign pass[5] = ~pair_below[pair_index(AT_ROW+1, AT_COL-1, 3)] | ~bottom_exists;
        assign pass[6] = ~pair_below[pair_index(AT_ROW+1, AT_COL, 2)] | ~bottom_exists;
        assign pass[7] = ~pair_below[pair_index(AT_ROW+1, AT_COL+1, 1)] | ~bottom_exists;

        assign roi_next[POS] = decide & (&pass) & ~below(
            {{CMP_W - ROI_W{1'b0}}, roi_sum}, {{CMP_W - ROI_W{1'b0}}, roi_thr_reg}
        );

        // Select e/γ and find isolation beside the decision
        assign eg_next[POS] = ~below(
            {{CMP_W - EC_W{1'b0}}, em_cluster}, {{CMP_W - `SFJ_EG_THR_W{1'b0}}, eg_thr_reg}
        ) & ~below(
            {{CMP_W - `SFJ_EG_HAD_VETO_W{1'b0}}, eg_had_veto_reg},
            {{CMP_W - CORE_W{1'b0}}, had_core}
        );
        assign eg_iso_next[POS] = ~below(eg_em_iso_reg, em_ring) & ~below(eg_had_iso_reg, had_ring);
        assign tau_iso_next[POS] = ~below(tau_em_iso_reg, em_ring);
        assign tc_next[POS*TC_W+:TC_W] = {{TC_W - EC_W{1'b0}}, em_cluster} +
            {{TC_W - CORE_W{1'b0}}, had_core};
      end
    end
  endgenerate

  // Register the decision
  reg [TOK_W-1:0] tok_reg[0:STAGES-1];
  reg [CORE-1:0] roi_reg;
  reg [CORE-1:0] eg_reg;
  reg [CORE-1:0] eg_iso_reg;
  reg [CORE-1:0] tau_iso_reg;
  reg [CORE*EC_W-1:0] ec_reg;
  reg [CORE*TC_W-1:0] tc_reg;
  reg [CORE-1:0] em_sat_reg;
  reg [CORE-1:0] sat_reg;
  reg [CORE-1:0] bad_reg;

  integer stage;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (stage = 0; stage < STAGES; stage = stage + 1) begin
        tok_reg[stage] <= {TOK_W{1'b0}};
      end
      roi_reg <= {CORE{1'b0}};
    end else begin
      tok_reg[0] <= s_tok;
      for (stage = 1; stage < STAGES; stage = stage + 1) begin
        tok_reg[stage] <= tok_reg[stage-1];
      end
      roi_reg <= roi_next;
    end
  end

  always @(posedge clk) begin
    eg_reg      <= eg_next;
    eg_iso_reg  <= eg_iso_next;
    tau_iso_reg <= tau_iso_next;
    ec_reg      <= s_em_cluster;
    tc_reg      <= tc_next;
    em_sat_reg  <= s_core_em_sat;
    sat_reg     <= s_core_sat;
    bad_reg     <= s_window_bad;
  end

  // Select τ and register the lists' inputs
  reg [2*CORE-1:0] cand_reg;
  reg [2*CORE*ET_W-1:0] et_reg;
  reg [2*CORE-1:0] iso_reg;
  reg [2*CORE-1:0] list_sat_reg;
  reg [CORE-1:0] window_bad_reg;

  wire [2*CORE-1:0] cand_next;
  wire [2*CORE*ET_W-1:0] et_next;

  generate
    for (col = 0; col < CORE; col = col + 1) begin : g_list
      wire [TC_W-1:0] tc = tc_reg[col*TC_W+:TC_W];
      assign cand_next[EG*CORE+col] = roi_reg[col] & eg_reg[col];
      assign cand_next[TAU*CORE+col] = roi_reg[col] & ~below(
          {{CMP_W - TC_W{1'b0}}, tc}, {{CMP_W - TC_W{1'b0}}, tau_thr_reg}
      );
      assign et_next[(EG*CORE+col)*ET_W+:ET_W] = {{ET_W - EC_W{1'b0}}, ec_reg[col*EC_W+:EC_W]};
      assign et_next[(TAU*CORE+col)*ET_W+:ET_W] = tc;
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      cand_reg <= {2 * CORE{1'b0}};
    end else begin
      cand_reg <= cand_next;
    end
  end

  always @(posedge clk) begin
    et_reg         <= et_next;
    iso_reg        <= {tau_iso_reg, eg_iso_reg};
    list_sat_reg   <= {sat_reg, em_sat_reg};
    window_bad_reg <= bad_reg;
  end

  assign m_tok  = tok_reg[STAGES-1];
  assign m_cand = cand_reg;
  assign m_et   = et_reg;
  assign m_iso  = iso_reg;
  assign m_sat  = list_sat_reg;
  assign m_bad  = window_bad_reg;

endmodule
