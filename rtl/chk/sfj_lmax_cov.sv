// Local maximum cover points
`include "sfj_defs.vh"

module sfj_lmax_cov_size #(
    parameter int SIZE = 0
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic [                   `SFJ_TOK_W-1:0] s_tok,
    input  logic [`SFJ_GROUP_WINDOWS*`SFJ_SUM_W-1:0] s_sum,
    input  logic [ `SFJ_GROUP_WINDOWS*`SFJ_ET_W-1:0] s_center_et,
    input  logic [           `SFJ_GROUP_WINDOWS-1:0] s_seed,
    input  logic [                   `SFJ_TOK_W-1:0] m_tok,
    input  logic [              `SFJ_GROUP_CORE-1:0] m_cand,
    output logic                                     gated_across_hit
);

  localparam int HALF = `SFJ_HALF(SIZE);
  localparam int ROWS = `SFJ_ROWS;
  localparam int GROUPS = `SFJ_GROUPS;
  localparam int GROUP_ROWS = `SFJ_GROUP_ROWS;
  localparam int WIN_COLS = `SFJ_WIN_COLS;
  localparam int CORE_COLS = `SFJ_CORE_COLS;
  localparam int CORE = `SFJ_GROUP_CORE;
  localparam int WINDOWS = `SFJ_GROUP_WINDOWS;
  localparam int CORE_OFFSET = `SFJ_CORE_FIRST - `SFJ_WIN_FIRST;
  localparam int SUM_W = `SFJ_SUM_W;
  localparam int ET_W = `SFJ_ET_W;
  localparam int KEY_W = SUM_W + ET_W;
  localparam int REACH = 2;
  localparam int BAND = `SFJ_HEIGHT_MAX;

  // Hold the window group before the arriving one
  logic [WINDOWS*KEY_W-1:0] held_key;
  logic [WINDOWS-1:0] held_seed;
  logic held_valid;
  logic [3:0] held_group;
  logic [`SFJ_XNUM_W-1:0] held_xnum;

  always_ff @(posedge clk) begin
    if (!rst_n) held_valid <= 1'b0;
    else held_valid <= s_tok[`SFJ_TOK_GVALID];
    held_group <= s_tok[`SFJ_TOK_GROUP];
    held_xnum  <= s_tok[`SFJ_TOK_XNUM];
    held_seed  <= s_seed;
    for (int i = 0; i < WINDOWS; i++) begin
      held_key[i*KEY_W+:KEY_W] <= {s_sum[i*SUM_W+:SUM_W], s_center_et[i*ET_W+:ET_W]};
    end
  end

  // Find whether row group j follows from window groups j-1 and j
  wire [3:0] arriving_group = s_tok[`SFJ_TOK_GROUP];
  wire linked = held_valid && s_tok[`SFJ_TOK_GVALID] && (int'(arriving_group) < GROUPS) &&
      (arriving_group == held_group + 4'd1) && (s_tok[`SFJ_TOK_XNUM] == held_xnum);

  // Read span row 0 to 7: the held window group, then the arriving one
  function automatic logic [KEY_W-1:0] span_key(input int span, input int column);
    int index;
    index = (span % GROUP_ROWS) * WIN_COLS + column;
    if (span < GROUP_ROWS) span_key = held_key[index*KEY_W+:KEY_W];
    else span_key = {s_sum[index*SUM_W+:SUM_W], s_center_et[index*ET_W+:ET_W]};
  endfunction

  function automatic logic span_seed(input int span, input int column);
    int index;
    index = (span % GROUP_ROWS) * WIN_COLS + column;
    span_seed = span < GROUP_ROWS ? held_seed[index] : s_seed[index];
  endfunction

  // Per row group: the first position of an equal-key pair inside the group
  // and across into the next one, and edge positions that a neighbour
  // without a seed would have beaten, inside the group and across
  logic [CORE-1:0] plateau_first[GROUPS];
  logic [CORE-1:0] plateau_across[GROUPS];
  logic [CORE-1:0] gated_edge[GROUPS];
  logic [CORE-1:0] gated_across[GROUPS];

  // Mark the positions of each decided row group on arrival
  // Rows 0 to 3 of the row group are span rows 2 to 5, and every neighbour
  // lies in span rows 0 to 7. Neighbours outside rows 0 to 39 do not exist.
  // Keep the loops rolled, because unrolled they ran the Verilator build out of memory
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int group = 0; group < GROUPS; group++) begin
        plateau_first[group] <= '0;
        plateau_across[group] <= '0;
        gated_edge[group] <= '0;
        gated_across[group] <= '0;
      end
    end else if (linked) begin
      logic [CORE-1:0] first;
      logic [CORE-1:0] first_across;
      logic [CORE-1:0] gated;
      logic [CORE-1:0] gated_next;
      first = '0;
      first_across = '0;
      gated = '0;
      gated_next = '0;
      /*verilator unroll_disable*/
      for (int row = 0; row < GROUP_ROWS; row++) begin
        /*verilator unroll_disable*/
        for (int x = 0; x < CORE_COLS; x++) begin
          int column;
          int sector_row;
          logic [KEY_W-1:0] key;
          column = x + CORE_OFFSET;
          sector_row = GROUP_ROWS * int'(arriving_group) + row;
          key = span_key(row + REACH, column);
          for (int dr = -2; dr <= 2; dr++) begin
            for (int dx = -2; dx <= 2; dx++) begin
              int other_row;
              int other_sector_row;
              logic later;
              logic same_group;
              logic other_seed;
              logic [KEY_W-1:0] other_key;
              other_row = row + dr;
              other_sector_row = sector_row + dr;
              later = (dr > 0) || ((dr == 0) && (dx > 0));
              same_group = (other_row >= 0) && (other_row < GROUP_ROWS);
              if (((dr != 0) || (dx != 0)) && (other_sector_row >= 0) && (other_sector_row < ROWS) &&
                  span_seed(
                      row + REACH, column
                  )) begin
                other_key  = span_key(other_row + REACH, column + dx);
                other_seed = span_seed(other_row + REACH, column + dx);
                if (later && other_seed && (other_key == key)) begin
                  if (same_group) first[row*CORE_COLS+x] = 1'b1;
                  else first_across[row*CORE_COLS+x] = 1'b1;
                end
                if (!other_seed && ((sector_row < HALF) || (sector_row > ROWS - 1 - HALF)) &&
                    (later ? (other_key > key) : (other_key >= key))) begin
                  if (same_group) gated[row*CORE_COLS+x] = 1'b1;
                  else gated_next[row*CORE_COLS+x] = 1'b1;
                end
              end
            end
          end
        end
      end
      plateau_first[arriving_group] <= first;
      plateau_across[arriving_group] <= first_across;
      gated_edge[arriving_group] <= gated;
      gated_across[arriving_group] <= gated_next;
    end
  end

  // Candidates in the outer rows and columns
  logic [CORE_COLS-1:0] first_row;
  logic [CORE_COLS-1:0] last_row;
  logic [GROUP_ROWS-1:0] first_column;
  logic [GROUP_ROWS-1:0] last_column;
  logic out_group_valid;

  always_comb begin
    first_row = m_cand[0+:CORE_COLS];
    last_row  = m_cand[(GROUP_ROWS-1)*CORE_COLS+:CORE_COLS];
    for (int row = 0; row < GROUP_ROWS; row++) begin
      first_column[row] = m_cand[row*CORE_COLS];
      last_column[row]  = m_cand[row*CORE_COLS+CORE_COLS-1];
    end
    out_group_valid = m_tok[`SFJ_TOK_GVALID] && (int'(m_tok[`SFJ_TOK_GROUP]) < GROUPS);
  end

  c_row_first :
  cover property (@(posedge clk) disable iff (!rst_n)
      out_group_valid && (m_tok[`SFJ_TOK_GROUP] == 4'd0) && (first_row != '0));

  c_row_last :
  cover property (@(posedge clk) disable iff (!rst_n)
      out_group_valid && (int'(m_tok[`SFJ_TOK_GROUP]) == GROUPS - 1) && (last_row != '0));

  c_col_first :
  cover property (@(posedge clk) disable iff (!rst_n) out_group_valid && (first_column != '0));

  c_col_last :
  cover property (@(posedge clk) disable iff (!rst_n) out_group_valid && (last_column != '0));

  c_plateau_one :
  cover property (@(posedge clk) disable iff (!rst_n)
      out_group_valid && ((m_cand & plateau_first[m_tok[`SFJ_TOK_GROUP]]) != '0));

  c_seed_gated_edge :
  cover property (@(posedge clk) disable iff (!rst_n)
      out_group_valid && ((m_cand & gated_edge[m_tok[`SFJ_TOK_GROUP]]) != '0));

  c_plateau_one_across :
  cover property (@(posedge clk) disable iff (!rst_n)
      out_group_valid && ((m_cand & plateau_across[m_tok[`SFJ_TOK_GROUP]]) != '0));

  // Candidates in the η edge bands of the tallest window
  // The unit does not know the heights, so the band of the largest half
  // height (rows 0 to 5 and 34 to 39) is covered at every size.
  logic band_top;
  logic band_bottom;

  always_comb begin
    band_top = 1'b0;
    band_bottom = 1'b0;
    for (int row = 0; row < GROUP_ROWS; row++) begin
      int sector_row;
      sector_row = GROUP_ROWS * int'(m_tok[`SFJ_TOK_GROUP]) + row;
      if (m_cand[row*CORE_COLS+:CORE_COLS] != '0) begin
        if (sector_row < BAND) band_top = 1'b1;
        if (sector_row >= ROWS - BAND) band_bottom = 1'b1;
      end
    end
  end

  c_eta_band_top :
  cover property (@(posedge clk) disable iff (!rst_n) out_group_valid && band_top);

  c_eta_band_bottom :
  cover property (@(posedge clk) disable iff (!rst_n) out_group_valid && band_bottom);

  // 5x5 has no edge row within two rows of another group, so its cover is
  // left out and the hit is passed up for the larger sizes alone
  assign gated_across_hit = out_group_valid && ((m_cand & gated_across[m_tok[`SFJ_TOK_GROUP]]) != '0);

endmodule

module sfj_lmax_cov (
    input logic                                                clk,
    input logic                                                rst_n,
    input logic [                              `SFJ_TOK_W-1:0] s_tok,
    input logic [`SFJ_SIZES*`SFJ_GROUP_WINDOWS*`SFJ_SUM_W-1:0] s_sum,
    input logic [            `SFJ_GROUP_WINDOWS*`SFJ_ET_W-1:0] s_center_et,
    input logic [           `SFJ_SIZES*`SFJ_GROUP_WINDOWS-1:0] s_seed,
    input logic [                              `SFJ_TOK_W-1:0] m_tok,
    input logic [              `SFJ_SIZES*`SFJ_GROUP_CORE-1:0] m_cand
);

  localparam int WINDOWS = `SFJ_GROUP_WINDOWS;
  localparam int SUMS = `SFJ_GROUP_WINDOWS * `SFJ_SUM_W;
  localparam int CORE = `SFJ_GROUP_CORE;

  logic [`SFJ_SIZES-1:0] gated_across_hit;

  // One instance per size, named so that each keeps its own counts
  sfj_lmax_cov_size #(
      .SIZE(0)
  ) u_5x5 (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_tok           (s_tok),
      .s_sum           (s_sum[0*SUMS+:SUMS]),
      .s_center_et     (s_center_et),
      .s_seed          (s_seed[0*WINDOWS+:WINDOWS]),
      .m_tok           (m_tok),
      .m_cand          (m_cand[0*CORE+:CORE]),
      .gated_across_hit(gated_across_hit[0])
  );

  sfj_lmax_cov_size #(
      .SIZE(1)
  ) u_7x7 (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_tok           (s_tok),
      .s_sum           (s_sum[1*SUMS+:SUMS]),
      .s_center_et     (s_center_et),
      .s_seed          (s_seed[1*WINDOWS+:WINDOWS]),
      .m_tok           (m_tok),
      .m_cand          (m_cand[1*CORE+:CORE]),
      .gated_across_hit(gated_across_hit[1])
  );

  sfj_lmax_cov_size #(
      .SIZE(2)
  ) u_9x9 (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_tok           (s_tok),
      .s_sum           (s_sum[2*SUMS+:SUMS]),
      .s_center_et     (s_center_et),
      .s_seed          (s_seed[2*WINDOWS+:WINDOWS]),
      .m_tok           (m_tok),
      .m_cand          (m_cand[2*CORE+:CORE]),
      .gated_across_hit(gated_across_hit[2])
  );

  c_seed_gated_edge_across_7x7 :
  cover property (@(posedge clk) disable iff (!rst_n) gated_across_hit[1]);

  c_seed_gated_edge_across_9x9 :
  cover property (@(posedge clk) disable iff (!rst_n) gated_across_hit[2]);

endmodule

bind sfj_lmax sfj_lmax_cov u_sfj_lmax_cov (
    .clk        (clk),
    .rst_n      (rst_n),
    .s_tok      (s_tok),
    .s_sum      (s_sum),
    .s_center_et(s_center_et),
    .s_seed     (s_seed),
    .m_tok      (m_tok),
    .m_cand     (m_cand)
);
