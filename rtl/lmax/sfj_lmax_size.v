// Local maxima of one window size
`include "sfj_defs.vh"

module sfj_lmax_size (
    input  wire                                     clk,
    input  wire                                     rst_n,
    input  wire [`SFJ_GROUP_WINDOWS*`SFJ_SUM_W-1:0] s_sum,
    input  wire [           `SFJ_GROUP_WINDOWS-1:0] s_hsat,
    input  wire [           `SFJ_GROUP_WINDOWS-1:0] s_hbad,
    input  wire [           `SFJ_GROUP_WINDOWS-1:0] s_seed,
    input  wire [ `SFJ_GROUP_WINDOWS*`SFJ_ET_W-1:0] s_center_et,
    input  wire                                     s_decide,
    input  wire                                     s_above,
    input  wire                                     s_below,
    output wire [              `SFJ_GROUP_CORE-1:0] m_cand,
    output wire [   `SFJ_GROUP_CORE*`SFJ_SUM_W-1:0] m_sum,
    output wire [              `SFJ_GROUP_CORE-1:0] m_hsat,
    output wire [              `SFJ_GROUP_CORE-1:0] m_hbad
);

  localparam integer SUM_W = `SFJ_SUM_W;
  localparam integer ET_W = `SFJ_ET_W;
  localparam integer KEY_W = SUM_W + ET_W;
  localparam integer ROWS = `SFJ_GROUP_ROWS;
  localparam integer COLS = `SFJ_WIN_COLS;
  localparam integer WIN_FIRST = `SFJ_WIN_FIRST;
  localparam integer CORE_FIRST = `SFJ_CORE_FIRST;
  localparam integer CORE_LAST = `SFJ_CORE_LAST;
  localparam integer CORE_COLS = `SFJ_CORE_COLS;
  localparam integer WINDOWS = `SFJ_GROUP_WINDOWS;
  localparam integer CORE = `SFJ_GROUP_CORE;
  localparam integer REACH = 2;
  localparam integer EARLIER = 12;
  localparam integer TAIL = REACH * COLS;
  localparam integer ROW_PAIRS = offset_base(EARLIER);
  localparam integer PAIRS = ROWS * ROW_PAIRS;
  localparam integer CROSS_ROW_0 = ROW_PAIRS - offset_base(2);
  localparam integer CROSS = CROSS_ROW_0 + ROW_PAIRS - offset_base(7);
  localparam integer PART_W = 7;
  localparam integer TOP_W = KEY_W - 3 * PART_W;

  // Find whether the earlier key is below the later one
  // The keys are subtracted in four parts, and each part gives its borrow
  // and whether it is equal. The borrows are then passed up through equal
  // parts. Synthesis builds one whole-width subtraction as a ripple that
  // only just meets the clock, so the parts are kept apart.
  function automatic key_below;
    input [KEY_W-1:0] early;
    input [KEY_W-1:0] later;
    reg [PART_W:0] part0;
    reg [PART_W:0] part1;
    reg [PART_W:0] part2;
    reg [ TOP_W:0] part3;
    begin
      part0 = {1'b0, early[0+:PART_W]} - {1'b0, later[0+:PART_W]};
      part1 = {1'b0, early[PART_W+:PART_W]} - {1'b0, later[PART_W+:PART_W]};
      part2 = {1'b0, early[2*PART_W+:PART_W]} - {1'b0, later[2*PART_W+:PART_W]};
      part3 = {1'b0, early[3*PART_W+:TOP_W]} - {1'b0, later[3*PART_W+:TOP_W]};
      key_below = part3[TOP_W] | (~|part3 & (part2[PART_W] | (~|part2 &
          (part1[PART_W] | (~|part1 & part0[PART_W])))));
    end
  endfunction

  // Offsets of the 12 earlier neighbours: same row, then one and two rows up
  function integer offset_row;
    input integer at_offset;
    begin
      if (at_offset < 2) offset_row = 0;
      else if (at_offset < 7) offset_row = -1;
      else offset_row = -2;
    end
  endfunction

  function integer offset_col;
    input integer at_offset;
    begin
      if (at_offset < 2) offset_col = -1 - at_offset;
      else if (at_offset < 7) offset_col = at_offset - 4;
      else offset_col = at_offset - 9;
    end
  endfunction

  function integer offset_index;
    input integer at_row_step;
    input integer at_col_step;
    begin
      if (at_row_step == 0) offset_index = -1 - at_col_step;
      else if (at_row_step == -1) offset_index = at_col_step + 4;
      else offset_index = at_col_step + 9;
    end
  endfunction

  function is_core;
    input integer at_col;
    begin
      is_core = (at_col >= CORE_FIRST) && (at_col <= CORE_LAST);
    end
  endfunction

  // Pairs of one earlier offset cover the columns where either position is
  // in the core, 16 plus the column step in all
  function integer offset_first_col;
    input integer at_offset;
    begin
      if (offset_col(at_offset) > 0) offset_first_col = CORE_FIRST - offset_col(at_offset);
      else offset_first_col = CORE_FIRST;
    end
  endfunction

  function integer offset_base;
    input integer at_offset;
    begin
      case (at_offset)
        0: offset_base = 0;
        1: offset_base = 17;
        2: offset_base = 35;
        3: offset_base = 53;
        4: offset_base = 70;
        5: offset_base = 86;
        6: offset_base = 103;
        7: offset_base = 121;
        8: offset_base = 139;
        9: offset_base = 156;
        10: offset_base = 172;
        11: offset_base = 189;
        default: offset_base = 207;
      endcase
    end
  endfunction

  function pair_needed;
    input integer at_col;
    input integer at_offset;
    integer earlier_col;
    begin
      earlier_col = at_col + offset_col(at_offset);
      pair_needed = (earlier_col >= WIN_FIRST) && (earlier_col < WIN_FIRST + COLS) &&
          (is_core(at_col) || is_core(earlier_col));
    end
  endfunction

  function integer pair_index;
    input integer at_row;
    input integer at_col;
    input integer at_offset;
    begin
      pair_index = at_row * ROW_PAIRS + offset_base(at_offset) + at_col -
          offset_first_col(at_offset);
    end
  endfunction

  // Pairs that reach into the group above: offsets 2 to 11 of row 0 and
  // 7 to 11 of row 1, kept a clock longer for the decision on the group
  // below them
  function integer cross_index;
    input integer at_row;
    input integer at_col;
    input integer at_offset;
    begin
      if (at_row == 0) cross_index = offset_base(at_offset) - offset_base(2);
      else cross_index = CROSS_ROW_0 + offset_base(at_offset) - offset_base(7);
      cross_index = cross_index + at_col - offset_first_col(at_offset);
    end
  endfunction

  // Rows of the two window groups held for one decision
  // Span rows 0 and 1 are rows 2 and 3 of the held window group, the first
  // two rows of the decided row group. Span rows 2 to 5 are the arriving
  // window group: the last two rows of the decided group and the first two
  // rows of the next one.
  localparam integer SPAN_ROWS = ROWS + REACH;

  reg  [           TAIL*SUM_W-1:0] last_sum_reg;
  reg  [            TAIL*ET_W-1:0] last_et_reg;
  reg  [      REACH*CORE_COLS-1:0] last_hsat_reg;
  reg  [      REACH*CORE_COLS-1:0] last_hbad_reg;
  reg  [REACH*CORE_COLS*SUM_W-1:0] last_core_sum_reg;
  reg  [                 TAIL-1:0] last_seed_reg;

  reg  [                PAIRS-1:0] cmp_reg;
  reg  [                CROSS-1:0] cross_reg;
  reg  [              WINDOWS-1:0] seed_cur_reg;
  reg  [                 TAIL-1:0] seed_below_reg;
  reg  [                 TAIL-1:0] seed_above_reg;
  reg  [           CORE*SUM_W-1:0] core_sum_reg;
  reg  [                 CORE-1:0] core_hsat_reg;
  reg  [                 CORE-1:0] core_hbad_reg;

  reg  [                 CORE-1:0] cand_reg;
  reg  [           CORE*SUM_W-1:0] sum_reg;
  reg  [                 CORE-1:0] hsat_reg;
  reg  [                 CORE-1:0] hbad_reg;

  wire [ SPAN_ROWS*COLS*KEY_W-1:0] span_key;
  wire [                PAIRS-1:0] cmp_next;
  wire [           CORE*SUM_W-1:0] arriving_core_sum;
  wire [                 CORE-1:0] arriving_core_hsat;
  wire [                 CORE-1:0] arriving_core_hbad;
  wire [                 CORE-1:0] cand_next;

  genvar row, col, offset, row_step, col_step;

  // Pick the core positions of the arriving window group
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_core_row
      for (col = CORE_FIRST; col <= CORE_LAST; col = col + 1) begin : g_core_col
        localparam integer WIN = row * COLS + col - WIN_FIRST;
        localparam integer POS = row * CORE_COLS + col - CORE_FIRST;
        assign arriving_core_hsat[POS] = s_hsat[WIN];
        assign arriving_core_hbad[POS] = s_hbad[WIN];
        assign arriving_core_sum[POS*SUM_W+:SUM_W] = s_sum[WIN*SUM_W+:SUM_W];
      end
    end
  endgenerate

  // Hold the last two rows of the window group
  // Each size keeps its own copy of the central ET, which would otherwise
  // fan out to the comparisons of all three sizes.
  always @(posedge clk) begin
    last_sum_reg      <= s_sum[REACH*COLS*SUM_W+:TAIL*SUM_W];
    last_et_reg       <= s_center_et[REACH*COLS*ET_W+:TAIL*ET_W];
    last_hsat_reg     <= arriving_core_hsat[REACH*CORE_COLS+:REACH*CORE_COLS];
    last_hbad_reg     <= arriving_core_hbad[REACH*CORE_COLS+:REACH*CORE_COLS];
    last_core_sum_reg <= arriving_core_sum[REACH*CORE_COLS*SUM_W+:REACH*CORE_COLS*SUM_W];
    last_seed_reg     <= s_seed[REACH*COLS+:TAIL];
  end

  // Line up the keys of the span
  generate
    for (row = 0; row < SPAN_ROWS; row = row + 1) begin : g_span_row
      for (col = 0; col < COLS; col = col + 1) begin : g_span_col
        localparam integer SPAN = row * COLS + col;
        if (row < REACH) begin : g_held
          assign span_key[SPAN*KEY_W+:KEY_W] = {
            last_sum_reg[SPAN*SUM_W+:SUM_W], last_et_reg[SPAN*ET_W+:ET_W]
          };
        end else begin : g_arriving
          localparam integer WIN = SPAN - TAIL;
          assign span_key[SPAN*KEY_W+:KEY_W] = {
            s_sum[WIN*SUM_W+:SUM_W], s_center_et[WIN*ET_W+:ET_W]
          };
        end
      end
    end
  endgenerate

  // Compare each position with its earlier neighbours
  // The earlier position of a pair takes the minuend, so no borrow means
  // that its key is at least equal to the later one's. Pairs of the decided
  // row group sit at its rows 0 to 3, span rows 0 to 3. Pairs that reach
  // into the next row group sit at rows 0 and 1 with an earlier row above
  // row 0, and are read from span rows 2 to 5. Only pairs between the two
  // held rows come from registers, every other pair is compared on arrival
  // because the decision needs it in the next clock.
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_cmp_row
      for (col = WIN_FIRST; col < WIN_FIRST + COLS; col = col + 1) begin : g_cmp_col
        for (offset = 0; offset < EARLIER; offset = offset + 1) begin : g_cmp
          if (pair_needed(col, offset)) begin : g_pair
            localparam integer EARLY_ROW = row + offset_row(offset);
            localparam integer LATER_SPAN = EARLY_ROW >= 0 ? row : row + ROWS;
            localparam integer EARLY_SPAN = EARLY_ROW >= 0 ? EARLY_ROW : EARLY_ROW + ROWS;
            localparam integer LATER = LATER_SPAN * COLS + col - WIN_FIRST;
            localparam integer EARLY = EARLY_SPAN * COLS + col + offset_col(offset) - WIN_FIRST;
            assign cmp_next[pair_index(
                row, col, offset
            )] = ~key_below(
                span_key[EARLY*KEY_W+:KEY_W], span_key[LATER*KEY_W+:KEY_W]
            );
          end
        end
      end
    end
  endgenerate

  // Register comparisons, seeds and outputs of the decided group
  always @(posedge clk) begin
    cmp_reg <= cmp_next;
    cross_reg <= {
      cmp_reg[ROW_PAIRS+offset_base(7)+:CROSS-CROSS_ROW_0], cmp_reg[offset_base(2)+:CROSS_ROW_0]
    };
    seed_cur_reg <= {s_seed[0+:TAIL], last_seed_reg};
    seed_below_reg <= s_seed[TAIL+:TAIL];
    seed_above_reg <= seed_cur_reg[(ROWS-REACH)*COLS+:TAIL];
    core_sum_reg <= {arriving_core_sum[0+:REACH*CORE_COLS*SUM_W], last_core_sum_reg};
    core_hsat_reg <= {arriving_core_hsat[0+:REACH*CORE_COLS], last_hsat_reg};
    core_hbad_reg <= {arriving_core_hbad[0+:REACH*CORE_COLS], last_hbad_reg};
  end

  // Decide each core position against its 24 neighbours
  // Earlier neighbours need a strict win, later ones at least a tie. A
  // neighbour that fails the seed or lies outside the crossing imposes nothing.
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_dec_row
      for (col = CORE_FIRST; col <= CORE_LAST; col = col + 1) begin : g_dec_col
        localparam integer POS = row * CORE_COLS + col - CORE_FIRST;
        wire [(2*REACH+1)*(2*REACH+1)-1:0] pass;
        for (row_step = -REACH; row_step <= REACH; row_step = row_step + 1) begin : g_dr
          for (col_step = -REACH; col_step <= REACH; col_step = col_step + 1) begin : g_dc
            localparam integer BIT = (row_step + REACH) * (2 * REACH + 1) + col_step + REACH;
            localparam integer NROW = row + row_step;
            localparam integer NCOL = col + col_step - WIN_FIRST;
            localparam [0:0] IS_EARLIER = (row_step < 0) || ((row_step == 0) && (col_step < 0));
            if ((row_step == 0) && (col_step == 0)) begin : g_centre
              assign pass[BIT] = seed_cur_reg[NROW*COLS+NCOL];
            end else begin : g_neighbour
              wire seed;
              wire exists;
              wire compare;
              if (NROW < 0) begin : g_above
                assign seed   = seed_above_reg[(NROW+REACH)*COLS+NCOL];
                assign exists = s_above;
              end else if (NROW >= ROWS) begin : g_below
                assign seed   = seed_below_reg[(NROW-ROWS)*COLS+NCOL];
                assign exists = s_below;
              end else begin : g_inside
                assign seed   = seed_cur_reg[NROW*COLS+NCOL];
                assign exists = 1'b1;
              end
              if (IS_EARLIER) begin : g_earlier
                if (NROW < 0) begin : g_across
                  assign compare = ~cross_reg[cross_index(
                      row, col, offset_index(row_step, col_step)
                  )];
                end else begin : g_within
                  assign compare = ~cmp_reg[pair_index(row, col, offset_index(row_step, col_step))];
                end
              end else if (NROW < ROWS) begin : g_later
                assign compare = cmp_reg[pair_index(
                    NROW, col+col_step, offset_index(-row_step, -col_step)
                )];
              end else begin : g_later_below
                assign compare = cmp_reg[pair_index(
                    NROW-ROWS, col+col_step, offset_index(-row_step, -col_step)
                )];
              end
              assign pass[BIT] = compare | ~seed | ~exists;
            end
          end
        end
        assign cand_next[POS] = s_decide & (&pass);
      end
    end
  endgenerate

  // Register outputs
  always @(posedge clk) begin
    if (!rst_n) begin
      cand_reg <= {CORE{1'b0}};
    end else begin
      cand_reg <= cand_next;
    end
  end

  always @(posedge clk) begin
    sum_reg  <= core_sum_reg;
    hsat_reg <= core_hsat_reg;
    hbad_reg <= core_hbad_reg;
  end

  assign m_cand = cand_reg;
  assign m_sum  = sum_reg;
  assign m_hsat = hsat_reg;
  assign m_hbad = hbad_reg;

endmodule
