// Local maximum cover points
`include "sfj_defs.vh"

module sfj_lmax_cov_size #(
    parameter int SIZE = 0
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic [                   `SFJ_TOK_W-1:0] s_tok,
    input logic [`SFJ_GROUP_WINDOWS*`SFJ_SUM_W-1:0] s_sum,
    input logic [ `SFJ_GROUP_WINDOWS*`SFJ_ET_W-1:0] s_center_et,
    input logic [           `SFJ_GROUP_WINDOWS-1:0] s_seed,
    input logic [                   `SFJ_TOK_W-1:0] m_tok,
    input logic [              `SFJ_GROUP_CORE-1:0] m_cand,
    output logic                                    gated_across_hit
);

  localparam int HALF = `SFJ_HALF(SIZE);
  localparam int ROWS = `SFJ_ROWS;
  localparam int GROUPS = `SFJ_GROUPS;
  localparam int GROUP_ROWS = `SFJ_GROUP_ROWS;
  localparam int WIN_COLS = `SFJ_WIN_COLS;
  localparam int CORE_COLS = `SFJ_CORE_COLS;
  localparam int CORE = `SFJ_GROUP_CORE;
  localparam int CORE_OFFSET = `SFJ_CORE_FIRST - `SFJ_WIN_FIRST;
  localparam int SUM_W = `SFJ_SUM_W;
  localparam int ET_W = `SFJ_ET_W;
  localparam int KEY_W = SUM_W + ET_W;

  // Per group: the first position of an equal-key pair, and an edge
  // position that a neighbour without a seed would have beaten
  logic [CORE-1:0] plateau_first[GROUPS];
  logic [CORE-1:0] gated_edge[GROUPS];

  function automatic logic [KEY_W-1:0] key_of(input int row, input int column);
    int index;
    index = row * WIN_COLS + column;
    key_of = {s_sum[index*SUM_W+:SUM_W], s_center_et[index*ET_W+:ET_W]};
  endfunction

  // Mark plateau and seed-gated positions of each group on entry
  // Only neighbours in the rows of the same group are compared, so a pair
  // that straddles two groups is not counted here.
  // Keep the loops rolled, because unrolled they ran the Verilator build out of memory
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int group = 0; group < GROUPS; group++) begin
        plateau_first[group] <= '0;
        gated_edge[group] <= '0;
      end
    end else if (s_tok[`SFJ_TOK_GVALID] && (int'(s_tok[`SFJ_TOK_GROUP]) < GROUPS)) begin
      logic [CORE-1:0] first;
      logic [CORE-1:0] gated;
      first = '0;
      gated = '0;
      /*verilator unroll_disable*/
      for (int row = 0; row < GROUP_ROWS; row++) begin
        /*verilator unroll_disable*/
        for (int x = 0; x < CORE_COLS; x++) begin
          int column;
          int sector_row;
          logic [KEY_W-1:0] key;
          column = x + CORE_OFFSET;
          sector_row = GROUP_ROWS * int'(s_tok[`SFJ_TOK_GROUP]) + row;
          key = key_of(row, column);
          for (int dr = -2; dr <= 2; dr++) begin
            for (int dx = -2; dx <= 2; dx++) begin
              int other_row;
              int other_column;
              logic later;
              logic [KEY_W-1:0] other_key;
              other_row = row + dr;
              other_column = column + dx;
              later = (dr > 0) || ((dr == 0) && (dx > 0));
              if (((dr != 0) || (dx != 0)) && (other_row >= 0) && (other_row < GROUP_ROWS) &&
                  s_seed[row*WIN_COLS+column]) begin
                other_key = key_of(other_row, other_column);
                if (later && s_seed[other_row*WIN_COLS+other_column] && (other_key == key)) begin
                  first[row*CORE_COLS+x] = 1'b1;
                end
                if (!s_seed[other_row*WIN_COLS+other_column] &&
                    ((sector_row < HALF) || (sector_row > ROWS - 1 - HALF)) &&
                    (later ? (other_key > key) : (other_key >= key))) begin
                  gated[row*CORE_COLS+x] = 1'b1;
                end
              end
            end
          end
        end
      end
      plateau_first[s_tok[`SFJ_TOK_GROUP]] <= first;
      gated_edge[s_tok[`SFJ_TOK_GROUP]] <= gated;
    end
  end

  // Keep the last two rows of the previous group
  localparam int TAIL = 2 * WIN_COLS;

  logic [TAIL*KEY_W-1:0] tail_key;
  logic [TAIL-1:0] tail_seed;
  logic tail_valid;
  logic [3:0] tail_group;
  logic [`SFJ_XNUM_W-1:0] tail_xnum;
  logic linked;

  always_ff @(posedge clk) begin
    if (!rst_n) tail_valid <= 1'b0;
    else tail_valid <= s_tok[`SFJ_TOK_GVALID];
    tail_group <= s_tok[`SFJ_TOK_GROUP];
    tail_xnum  <= s_tok[`SFJ_TOK_XNUM];
    for (int i = 0; i < TAIL; i++) begin
      tail_key[i*KEY_W+:KEY_W] <= key_of(GROUP_ROWS - 2 + i / WIN_COLS, i % WIN_COLS);
      tail_seed[i] <= s_seed[(GROUP_ROWS-2)*WIN_COLS+i];
    end
  end

  // Neighbours across a group boundary exist only for consecutive groups of one crossing
  assign linked = tail_valid && s_tok[`SFJ_TOK_GVALID] && (int'(s_tok[`SFJ_TOK_GROUP]) < GROUPS) &&
      (s_tok[`SFJ_TOK_GROUP] == tail_group + 4'd1) && (s_tok[`SFJ_TOK_XNUM] == tail_xnum);

  // Mark plateau and seed-gated positions whose neighbour lies in the next group
  // Rows 2 and 3 of the held group meet rows 0 and 1 of the entering one.
  // The held group takes the plateau firsts and the gated positions with a
  // later neighbour, the entering group those with an earlier neighbour.
  logic [CORE-1:0] plateau_across[GROUPS];
  logic [CORE-1:0] gated_across[GROUPS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int group = 0; group < GROUPS; group++) begin
        plateau_across[group] <= '0;
        gated_across[group] <= '0;
      end
    end else if (s_tok[`SFJ_TOK_GVALID] && (int'(s_tok[`SFJ_TOK_GROUP]) < GROUPS)) begin
      logic [CORE-1:0] first_above;
      logic [CORE-1:0] gated_above;
      logic [CORE-1:0] gated_below;
      first_above = '0;
      gated_above = '0;
      gated_below = '0;
      if (linked) begin
        /*verilator unroll_disable*/
        for (int tail_row = 0; tail_row < 2; tail_row++) begin
          /*verilator unroll_disable*/
          for (int row = 0; row < 2; row++) begin
            /*verilator unroll_disable*/
            for (int x = 0; x < CORE_COLS; x++) begin
              for (int dx = -2; dx <= 2; dx++) begin
                int column;
                int above_row;
                int below_row;
                logic [KEY_W-1:0] above_key;
                logic [KEY_W-1:0] below_key;
                logic above_seed;
                logic below_seed;
                column = x + CORE_OFFSET;
                above_row = GROUP_ROWS * int'(tail_group) + GROUP_ROWS - 2 + tail_row;
                below_row = GROUP_ROWS * int'(s_tok[`SFJ_TOK_GROUP]) + row;

                // Position x of the held group against the entering group
                if ((below_row - above_row <= 2) && (column + dx >= 0) && (column + dx < WIN_COLS)) begin
                  above_key = tail_key[(tail_row*WIN_COLS+column)*KEY_W+:KEY_W];
                  above_seed = tail_seed[tail_row*WIN_COLS+column];
                  below_key = key_of(row, column + dx);
                  below_seed = s_seed[row*WIN_COLS+column+dx];
                  if (above_seed && below_seed && (below_key == above_key)) begin
                    first_above[(GROUP_ROWS-2+tail_row)*CORE_COLS+x] = 1'b1;
                  end
                  if (above_seed && !below_seed && (below_key > above_key) &&
                      ((above_row < HALF) || (above_row > ROWS - 1 - HALF))) begin
                    gated_above[(GROUP_ROWS-2+tail_row)*CORE_COLS+x] = 1'b1;
                  end

                  // Position x of the entering group against the held group
                  above_key = tail_key[(tail_row*WIN_COLS+column+dx)*KEY_W+:KEY_W];
                  above_seed = tail_seed[tail_row*WIN_COLS+column+dx];
                  below_key = key_of(row, column);
                  below_seed = s_seed[row*WIN_COLS+column];
                  if (below_seed && !above_seed && (above_key >= below_key) &&
                      ((below_row < HALF) || (below_row > ROWS - 1 - HALF))) begin
                    gated_below[row*CORE_COLS+x] = 1'b1;
                  end
                end
              end
            end
          end
        end
        plateau_across[tail_group] <= first_above;
        gated_across[tail_group] <= gated_across[tail_group] | gated_above;
      end
      plateau_across[s_tok[`SFJ_TOK_GROUP]] <= '0;
      gated_across[s_tok[`SFJ_TOK_GROUP]] <= gated_below;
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
    last_row = m_cand[(GROUP_ROWS-1)*CORE_COLS+:CORE_COLS];
    for (int row = 0; row < GROUP_ROWS; row++) begin
      first_column[row] = m_cand[row*CORE_COLS];
      last_column[row] = m_cand[row*CORE_COLS+CORE_COLS-1];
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
      .clk        (clk),
      .rst_n      (rst_n),
      .s_tok      (s_tok),
      .s_sum      (s_sum[0*SUMS+:SUMS]),
      .s_center_et(s_center_et),
      .s_seed     (s_seed[0*WINDOWS+:WINDOWS]),
      .m_tok      (m_tok),
      .m_cand     (m_cand[0*CORE+:CORE]),
      .gated_across_hit(gated_across_hit[0])
  );

  sfj_lmax_cov_size #(
      .SIZE(1)
  ) u_7x7 (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_tok      (s_tok),
      .s_sum      (s_sum[1*SUMS+:SUMS]),
      .s_center_et(s_center_et),
      .s_seed     (s_seed[1*WINDOWS+:WINDOWS]),
      .m_tok      (m_tok),
      .m_cand     (m_cand[1*CORE+:CORE]),
      .gated_across_hit(gated_across_hit[1])
  );

  sfj_lmax_cov_size #(
      .SIZE(2)
  ) u_9x9 (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_tok      (s_tok),
      .s_sum      (s_sum[2*SUMS+:SUMS]),
      .s_center_et(s_center_et),
      .s_seed     (s_seed[2*WINDOWS+:WINDOWS]),
      .m_tok      (m_tok),
      .m_cand     (m_cand[2*CORE+:CORE]),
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
