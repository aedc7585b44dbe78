// Pileup density and subtraction
`include "sfj_defs.vh"

module sfj_pu (
    input  wire                                       clk,
    input  wire                                       rst_n,
    input  wire [                     `SFJ_TOK_W-1:0] s_cond_tok,
    input  wire [    `SFJ_GROUP_TOWERS*`SFJ_ET_W-1:0] s_cond_et,
    input  wire [                      `SFJ_ET_W-1:0] s_cfg_cap,
    input  wire [                 `SFJ_HEIGHTS_W-1:0] s_cfg_height,
    input  wire [                     `SFJ_TOK_W-1:0] s_tok,
    input  wire [`SFJ_SIZES*`SFJ_SLOTS*`SFJ_CS_W-1:0] s_slot,
    output wire [                     `SFJ_TOK_W-1:0] m_tok,
    output wire [`SFJ_SIZES*`SFJ_SLOTS*`SFJ_PS_W-1:0] m_slot
);

  localparam integer TW = `SFJ_TOK_W;
  localparam integer ETW = `SFJ_ET_W;
  localparam integer NS = `SFJ_SIZES;
  localparam integer NSLOT = `SFJ_SLOTS;
  localparam integer ROWS = `SFJ_GROUP_ROWS;
  localparam integer ROW_TOWERS = `SFJ_COLS * ETW;
  localparam integer RHO_W = `SFJ_RHO_W;
  localparam integer PAIR_W = RHO_W + 1;
  localparam integer LOCAL_W = RHO_W + 2;
  localparam integer PW = `SFJ_PREFIX_W;
  localparam integer UW = `SFJ_ETSUB_W;
  localparam integer CSW = `SFJ_CS_W;
  localparam integer PSW = `SFJ_PS_W;
  localparam integer FRAC = `SFJ_PU_FRAC;
  localparam integer RW = `SFJ_ROW_W;
  localparam integer GROUP_W = 4;
  localparam integer GROUP_ET_W = `SFJ_GROUP_TOWERS * ETW;
  localparam integer HW = `SFJ_HEIGHT_W;
  localparam integer HEIGHTS_W = `SFJ_HEIGHTS_W;
  localparam integer HEIGHT_MAX = `SFJ_HEIGHT_MAX;
  // Clocks from the cond tap to the row densities: the entry register and
  // sfj_pu_row
  // The densities go straight on to the prefix. The tallest window of group
  // j reaches row 4j+9, so the prefix of group j+2 must be in its register
  // when group j is differenced, and the clock the compactor used to leave
  // spare is taken by that look-ahead.
  localparam integer ROW_DEPTH = 6;
  // Compactor depth that ROW_DEPTH lines up with
  localparam integer COMPACT_DEPTH = ROW_DEPTH - 3;
  // Prefix window of one difference, rows 4j-7 to 4j+9 of group j
  localparam integer WINDOW_ROWS = 4 * ROWS + 1;
  localparam integer NEWEST_ROWS = 2;
  localparam integer OLDEST_ROWS = ROWS - 1;
  localparam integer PILES = NS * ROWS;
  localparam integer CEIL_W = UW - FRAC + 1;
  localparam integer SUMW = `SFJ_SUM_W;
  localparam integer HIGH_W = PW - FRAC;
  localparam integer LOW_W = FRAC + 4;
  localparam integer LOCAL_HIGH_W = LOCAL_W - FRAC;
  // Copies of the negated ceiling, each read by a quarter of the slots
  // The copies are marked keep, because synthesis merges equal registers.
  localparam integer COPIES = 4;
  localparam integer COPY_SLOTS = NSLOT / COPIES;
  localparam integer CEIL_COPIES_W = COPIES * PILES * CEIL_W;

  // Cond tap, active cap and heights
  reg  [       GROUP_ET_W-1:0] et_reg;
  reg  [              ETW-1:0] cap_reg;
  reg  [        HEIGHTS_W-1:0] height_reg;
  wire                         cap_load;
  reg  [        HEIGHTS_W-1:0] diff_height_reg;
  wire                         diff_height_load;

  // Densities
  reg  [               TW-1:0] row_tok_reg      [0:ROW_DEPTH-1];
  wire [       ROWS*RHO_W-1:0] rho;

  // Prefix
  reg  [               TW-1:0] pair_tok_reg;
  reg  [           PAIR_W-1:0] pair01_reg;
  reg  [           PAIR_W-1:0] pair23_reg;
  reg  [            RHO_W-1:0] rho0_reg;
  reg  [            RHO_W-1:0] rho2_reg;
  reg  [               TW-1:0] local_tok_reg;
  reg  [     ROWS*LOCAL_W-1:0] local_next;
  reg  [     ROWS*LOCAL_W-1:0] local_reg;
  wire                         restart_next;
  reg                          restart_reg;
  reg                          restart_high_reg;
  wire [             FRAC-1:0] base_low;
  wire [           HIGH_W-1:0] base_high;
  reg  [               TW-1:0] new_tok_reg;
  reg  [          ROWS*PW-1:0] new_reg;
  reg  [          ROWS*PW-1:0] new_next;
  reg  [             ROWS-1:0] carry_next;
  reg  [             ROWS-1:0] carry_reg;
  reg  [ROWS*LOCAL_HIGH_W-1:0] local_high_next;
  reg  [ROWS*LOCAL_HIGH_W-1:0] local_high_reg;
  reg  [               TW-1:0] mid_tok_reg;
  reg  [          ROWS*PW-1:0] mid_reg;
  reg  [               TW-1:0] old_tok_reg;
  reg  [          ROWS*PW-1:0] old_reg;
  reg  [          ROWS*PW-1:0] older_reg;
  reg  [   OLDEST_ROWS*PW-1:0] oldest_reg;
  wire [   WINDOW_ROWS*PW-1:0] window;

  // Pileup per size and row of the group
  reg  [               TW-1:0] diff_tok_reg;
  reg  [       PILES*FRAC-1:0] low_diff_reg;
  reg  [            PILES-1:0] borrow_reg;
  reg  [               TW-1:0] scale_tok_reg;
  reg  [     PILES*HIGH_W-1:0] high_diff_reg;
  reg  [      PILES*LOW_W-1:0] low_scale_reg;
  reg  [            PILES-1:0] fraction_reg;
  reg  [               TW-1:0] pile_tok_reg;
  (* keep *)reg  [    CEIL_COPIES_W-1:0] negated_ceil_reg;
  reg  [       PILES*FRAC-1:0] remainder_reg;

  // Subtraction
  reg  [               TW-1:0] sub_tok_reg;
  reg  [               TW-1:0] tok_reg;
  reg  [     NS*NSLOT*PSW-1:0] slot_reg;
  wire [     NS*NSLOT*PSW-1:0] slot_next;

  // Stop elaboration on a compactor depth that the density line does not match
  // The densities have no hold line, so a deeper or shallower compactor would
  // subtract the pileup of another group. The missing module names the cause.
  generate
    if (`SFJ_LAT_COMPACT != COMPACT_DEPTH) begin : g_compact_depth
      sfj_pu_row_depth_needs_compact_depth_3 u_depth_mismatch ();
    end
  endgenerate

  // Register the cond tap and load the cap and heights with the swapping crossing
  // The first slot on the cond tap already holds group 0, and it reaches the
  // compare from the entry register together with the new cap.
  assign cap_load = s_cond_tok[`SFJ_TOK_VALID] & s_cond_tok[`SFJ_TOK_FIRST] &
      s_cond_tok[`SFJ_TOK_SWAP];

  always @(posedge clk) begin
    if (!rst_n) begin
      cap_reg <= {ETW{1'b0}};
      height_reg <= `SFJ_HEIGHTS_RESET;
    end else if (cap_load) begin
      cap_reg <= s_cfg_cap;
      height_reg <= s_cfg_height;
    end
  end

  // Stage the heights for the differences
  // The last groups of a crossing are differenced up to P+20 of the next
  // crossing, well after its first slot has passed the cond tap at P+11, so
  // the differences read a second copy. It changes when the first slot
  // reaches old_tok_reg, in the clock that group 0 is differenced.
  assign diff_height_load = mid_tok_reg[`SFJ_TOK_VALID] & mid_tok_reg[`SFJ_TOK_FIRST] &
      mid_tok_reg[`SFJ_TOK_SWAP];

  always @(posedge clk) begin
    if (!rst_n) begin
      diff_height_reg <= `SFJ_HEIGHTS_RESET;
    end else if (diff_height_load) begin
      diff_height_reg <= height_reg;
    end
  end

  always @(posedge clk) begin
    et_reg <= s_cond_et;
  end

  // Compute one density per row
  genvar r;
  generate
    for (r = 0; r < ROWS; r = r + 1) begin : g_row
      sfj_pu_row u_row (
          .clk  (clk),
          .s_et (et_reg[r*ROW_TOWERS+:ROW_TOWERS]),
          .s_cap(cap_reg),
          .m_rho(rho[r*RHO_W+:RHO_W])
      );
    end
  endgenerate

  // Add densities in pairs
  always @(posedge clk) begin
    pair01_reg <= {1'b0, rho[0+:RHO_W]} + {1'b0, rho[RHO_W+:RHO_W]};
    pair23_reg <= {1'b0, rho[2*RHO_W+:RHO_W]} + {1'b0, rho[3*RHO_W+:RHO_W]};
    rho0_reg   <= rho[0+:RHO_W];
    rho2_reg   <= rho[2*RHO_W+:RHO_W];
  end

  // Form prefixes within the group
  // Slots without a group add nothing, so the prefix holds row 39 through
  // the flush slots and rows below the last read as row 39.
  always @* begin
    local_next[0+:LOCAL_W] = {2'b0, rho0_reg};
    local_next[LOCAL_W+:LOCAL_W] = {1'b0, pair01_reg};
    local_next[2*LOCAL_W+:LOCAL_W] = {1'b0, pair01_reg} + {2'b0, rho2_reg};
    local_next[3*LOCAL_W+:LOCAL_W] = {1'b0, pair01_reg} + {1'b0, pair23_reg};
  end

  always @(posedge clk) begin
    local_reg <= pair_tok_reg[`SFJ_TOK_GVALID] ? local_next : {(ROWS * LOCAL_W) {1'b0}};
  end

  // Continue the prefix down the crossing
  // The restart is decoded one clock early, because it gates the base of
  // every row ahead of the carry chain.
  assign restart_next = pair_tok_reg[`SFJ_TOK_GVALID] &
      (pair_tok_reg[`SFJ_TOK_GROUP] == {GROUP_W{1'b0}});
  assign base_low = restart_reg ? {FRAC{1'b0}} : new_reg[(ROWS-1)*PW+:FRAC];
  assign base_high = restart_high_reg ? {HIGH_W{1'b0}} : new_reg[ROWS*PW-1-:HIGH_W];

  // Add the base in two halves
  // The prefix feeds its own base, so the upper half is added one slot
  // later with the carry of the lower half, and every prefix register
  // holds the upper half of the slot before its lower half. The upper half
  // restarts one clock after the lower half, together with the upper half
  // of group 0. The slot ahead of group 0 then keeps row 39 of the crossing
  // before in both halves, because the tallest windows of group 9 read it.
  // A slot without a group adds nothing and so carries nothing. The gate on
  // the carry also keeps an unset base after reset out of the upper half.
  always @* begin : add_base
    integer k;
    reg [FRAC:0] lower;
    reg [HIGH_W-1:0] upper_local;
    for (k = 0; k < ROWS; k = k + 1) begin
      lower = {1'b0, base_low} + {1'b0, local_reg[k*LOCAL_W+:FRAC]};
      carry_next[k] = lower[FRAC] & local_tok_reg[`SFJ_TOK_GVALID];
      upper_local = {
        {(HIGH_W - LOCAL_HIGH_W) {1'b0}}, local_high_reg[k*LOCAL_HIGH_W+:LOCAL_HIGH_W]
      };
      new_next[k*PW+:PW] = {
        base_high + upper_local + {{(HIGH_W - 1) {1'b0}}, carry_reg[k]}, lower[FRAC-1:0]
      };
      local_high_next[k*LOCAL_HIGH_W+:LOCAL_HIGH_W] = local_reg[k*LOCAL_W+FRAC+:LOCAL_HIGH_W];
    end
  end

  // Shift the window of prefixes
  // Rows of a slot without a group are cleared on their way to the older
  // registers, so they read as the empty prefix above row 0 for the first
  // three groups. The upper halves are cleared by the token of the slot
  // before. The two newer registers keep the flush slots, which hold row 39.
  always @(posedge clk) begin
    carry_reg <= carry_next;
    local_high_reg <= local_high_next;
    new_reg <= new_next;
    mid_reg <= new_reg;
    old_reg <= mid_reg & {ROWS{{HIGH_W{old_tok_reg[`SFJ_TOK_GVALID]}},
                               {FRAC{mid_tok_reg[`SFJ_TOK_GVALID]}}}};
    older_reg <= old_reg;
    oldest_reg <= older_reg[PW+:OLDEST_ROWS*PW];
  end

  assign window = {new_reg[0+:NEWEST_ROWS*PW], mid_reg, old_reg, older_reg, oldest_reg};

  genvar s;
  genvar c;
  genvar tall;

  // Take prefix differences for each size and centre row
  // In the clock of a difference the window holds rows 4j-7 (entry 0) to
  // 4j+9 (entry 16), from group j-2 in the oldest register to group j+2 in
  // the newest. Differences and scaling are split at the binary point over
  // three clocks so that no clock holds a carry chain of the full prefix
  // width. The upper halves of the window rows reach a group one clock after
  // its lower halves, and the same height picks the rows in both clocks.
  generate
    for (s = 0; s < NS; s = s + 1) begin : g_size
      localparam integer HALF = `SFJ_HALF(s);
      localparam [HW-1:0] SQUARE = HALF[HW-1:0];
      localparam [HW-1:0] TALLEST = HEIGHT_MAX[HW-1:0];
      wire [HW-1:0] height = diff_height_load ? height_reg[s*HW+:HW] : diff_height_reg[s*HW+:HW];
      wire [HEIGHT_MAX:HALF] pick;
      localparam [HEIGHT_MAX:HALF] SQUARE_PICK = {{(HEIGHT_MAX - HALF) {1'b0}}, 1'b1};

      // Decode the next staged half height
      // The decode is registered, one pick register for each centre row,
      // because the select of the row choice fans out to four prefix rows
      // of 30 bits in the clock of the difference. A height outside its
      // range, which the register block refuses, picks the square window.
      for (tall = HALF; tall <= HEIGHT_MAX; tall = tall + 1) begin : g_pick
        localparam integer TALL = tall;
        if (tall == HALF) begin : g_square
          assign pick[tall] = (height <= SQUARE) | (height > TALLEST);
        end else begin : g_tall
          assign pick[tall] = height == TALL[HW-1:0];
        end
      end

      for (c = 0; c < ROWS; c = c + 1) begin : g_centre
        localparam integer PILE = s * ROWS + c;
        (* keep *)reg  [HEIGHT_MAX:HALF] pick_bottom_low_reg;
        (* keep *)reg  [HEIGHT_MAX:HALF] pick_bottom_high_reg;
        (* keep *)reg  [HEIGHT_MAX:HALF] pick_top_low_reg;
        (* keep *)reg  [HEIGHT_MAX:HALF] pick_top_high_reg;
        reg  [         PW-1:0] bottom;
        reg  [         PW-1:0] top;
        wire [         FRAC:0] low_diff;
        wire [     HIGH_W-1:0] high_diff;
        wire [      LOW_W-1:0] low_wide;
        wire [      LOW_W-1:0] low_scale;
        wire [     CEIL_W-1:0] high_wide;
        wire [     CEIL_W-1:0] high_scale;
        wire [      LOW_W-1:0] low_part;
        wire [     CEIL_W-1:0] negated_ceil_next;

        // Register the row pick of the staged heights
        // Each half of each row has its own copy, marked keep, so that a
        // pick drives about 15 bits rather than 60.
        always @(posedge clk) begin
          if (!rst_n) begin
            pick_bottom_low_reg  <= SQUARE_PICK;
            pick_bottom_high_reg <= SQUARE_PICK;
            pick_top_low_reg     <= SQUARE_PICK;
            pick_top_high_reg    <= SQUARE_PICK;
          end else begin
            pick_bottom_low_reg  <= pick;
            pick_bottom_high_reg <= pick;
            pick_top_low_reg     <= pick;
            pick_top_high_reg    <= pick;
          end
        end

        // Pick the window rows, bottom 4j+c+H and top 4j+c-H-1
        // Rows past 39 are flush slots, which hold row 39, and rows above 0
        // were cleared, so no clamp is needed.
        always @* begin : pick_rows
          integer k;
          bottom = {PW{1'b0}};
          top = {PW{1'b0}};
          for (k = HALF; k <= HEIGHT_MAX; k = k + 1) begin
            if (pick_bottom_low_reg[k]) begin
              bottom[FRAC-1:0] = bottom[FRAC-1:0] | window[(c+k+7)*PW+:FRAC];
            end
            if (pick_bottom_high_reg[k]) begin
              bottom[PW-1:FRAC] = bottom[PW-1:FRAC] | window[(c+k+7)*PW+FRAC+:PW-FRAC];
            end
            if (pick_top_low_reg[k]) begin
              top[FRAC-1:0] = top[FRAC-1:0] | window[(c-k+6)*PW+:FRAC];
            end
            if (pick_top_high_reg[k]) begin
              top[PW-1:FRAC] = top[PW-1:FRAC] | window[(c-k+6)*PW+FRAC+:PW-FRAC];
            end
          end
        end

        // Subtract the fraction bits and keep the borrow
        assign low_diff = {1'b0, bottom[FRAC-1:0]} - {1'b0, top[FRAC-1:0]};

        always @(posedge clk) begin
          low_diff_reg[PILE*FRAC+:FRAC] <= low_diff[FRAC-1:0];
          borrow_reg[PILE] <= low_diff[FRAC];
        end

        // Subtract the whole units with the borrow
        assign high_diff = bottom[PW-1:FRAC] - top[PW-1:FRAC] -
            {{(HIGH_W - 1) {1'b0}}, borrow_reg[PILE]};

        // Scale by the window width, 4x+x, 8x-x or 8x+x
        // The fraction bits are scaled one clock ahead of the whole units,
        // and their carry into the units joins the rounding.
        assign low_wide = {{(LOW_W - FRAC) {1'b0}}, low_diff_reg[PILE*FRAC+:FRAC]};
        assign high_wide = {{(CEIL_W - HIGH_W) {1'b0}}, high_diff_reg[PILE*HIGH_W+:HIGH_W]};
        if (HALF == 2) begin : g_five
          assign low_scale  = {low_wide[LOW_W-3:0], 2'b0} + low_wide;
          assign high_scale = {high_wide[CEIL_W-3:0], 2'b0} + high_wide;
        end else if (HALF == 3) begin : g_seven
          assign low_scale  = {low_wide[LOW_W-4:0], 3'b0} - low_wide;
          assign high_scale = {high_wide[CEIL_W-4:0], 3'b0} - high_wide;
        end else begin : g_nine
          assign low_scale  = {low_wide[LOW_W-4:0], 3'b0} + low_wide;
          assign high_scale = {high_wide[CEIL_W-4:0], 3'b0} + high_wide;
        end

        always @(posedge clk) begin
          high_diff_reg[PILE*HIGH_W+:HIGH_W] <= high_diff;
          low_scale_reg[PILE*LOW_W+:LOW_W] <= low_scale;
          fraction_reg[PILE] <= |low_diff_reg[PILE*FRAC+:FRAC];
        end

        // Split the pileup into a ceiling and a remainder
        // The ceiling counts whole units rounded up and is kept negated, so
        // the clock that takes the compacted slots needs only a short
        // addition to W. The pileup stays below 2^31, so the whole units
        // never wrap. The window widths are odd, so the scaled fraction bits
        // are zero exactly when the difference has none, and that flag is
        // taken one clock early.
        assign low_part = low_scale_reg[PILE*LOW_W+:LOW_W];

        assign negated_ceil_next = {CEIL_W{1'b0}} - high_scale -
            {{(CEIL_W - LOW_W + FRAC) {1'b0}}, low_part[LOW_W-1:FRAC]} -
            {{(CEIL_W - 1) {1'b0}}, fraction_reg[PILE]};

        always @(posedge clk) begin : load_copies
          integer copy;
          for (copy = 0; copy < COPIES; copy = copy + 1) begin
            negated_ceil_reg[(copy*PILES+PILE)*CEIL_W+:CEIL_W] <= negated_ceil_next;
          end
          remainder_reg[PILE*FRAC+:FRAC] <= {FRAC{1'b0}} - low_part[FRAC-1:0];
        end
      end
    end
  endgenerate

  // Add with a parallel prefix carry
  // The carry out sits above the sum. Written as a plain addition, the sum
  // is mapped to a ripple of adder cells, which is too slow behind the
  // compactor's register.
  function automatic [SUMW:0] prefix_add;
    input [SUMW-1:0] left;
    input [SUMW-1:0] right;
    integer distance;
    integer j;
    reg [SUMW-1:0] half_sum;
    reg [SUMW-1:0] gen;
    reg [SUMW-1:0] prop;
    begin
      half_sum = left ^ right;
      gen = left & right;
      prop = half_sum;
      for (distance = 1; distance < SUMW; distance = distance * 2) begin
        for (j = SUMW - 1; j >= distance; j = j - 1) begin
          gen[j]  = gen[j] | (prop[j] & gen[j-distance]);
          prop[j] = prop[j] & prop[j-distance];
        end
      end
      prefix_add = {gen[SUMW-1], half_sum ^ {gen[SUMW-2:0], 1'b0}};
    end
  endfunction

  // Subtract the pileup from every compacted slot
  // W*2^14 - U is W less the ceiling in whole units plus the remainder, and
  // is negative exactly when W is below the ceiling. The four rows of the
  // group are subtracted in parallel and the slot's row picks one, so the
  // row match runs beside the subtraction rather than ahead of it. The sign
  // comes from the carry out of the low 17 bits, taken from the same prefix
  // network as the sum. At most one row matches, so the picks are merged
  // without priority. The picked difference and whether it is kept are
  // registered, and the clamp at zero is applied a clock later, because the
  // keep bit fans out to every bit of the difference.
  genvar i;
  generate
    for (s = 0; s < NS; s = s + 1) begin : g_sub_size
      for (i = 0; i < NSLOT; i = i + 1) begin : g_slot
        localparam integer SLOT = s * NSLOT + i;
        localparam integer COPY = i / COPY_SLOTS;
        localparam integer FIRST_PILE = s * ROWS;
        wire [CSW-1:0] record;
        wire [ RW-1:0] row;
        reg  [ UW-1:0] picked;
        reg            keep;
        reg  [ UW-1:0] picked_reg;
        reg            keep_reg;
        reg  [CSW-1:0] record_reg;
        assign record = s_slot[SLOT*CSW+:CSW];
        assign row = record[`SFJ_CS_ROW];

        always @* begin : pick_row
          integer              k;
          reg     [       1:0] centre;
          reg     [CEIL_W-1:0] negated_ceil;
          reg     [    SUMW:0] total;
          reg     [  SUMW-1:0] excess;
          reg                  negative;
          reg                  match;
          picked = {UW{1'b0}};
          keep   = 1'b0;
          for (k = 0; k < ROWS; k = k + 1) begin
            centre = k[1:0];
            negated_ceil = negated_ceil_reg[(COPY*PILES+FIRST_PILE+k)*CEIL_W+:CEIL_W];
            total = prefix_add(record[`SFJ_CS_SUM], negated_ceil[SUMW-1:0]);
            excess = total[SUMW-1:0];
            negative = negated_ceil[CEIL_W-1] ^ total[SUMW];
            match = row == {pile_tok_reg[`SFJ_TOK_GROUP], centre};
            if (match) begin
              picked = picked | {excess, remainder_reg[(FIRST_PILE+k)*FRAC+:FRAC]};
              keep   = keep | !negative;
            end
          end
        end

        // Register the pick, then clamp
        always @(posedge clk) begin
          picked_reg <= picked;
          keep_reg   <= keep;
          record_reg <= record;
        end

        assign slot_next[SLOT*PSW+:PSW] = {picked_reg & {UW{keep_reg}}, record_reg};
      end
    end
  endgenerate

  // Register tokens
  always @(posedge clk) begin : register_tokens
    integer k;
    if (!rst_n) begin
      for (k = 0; k < ROW_DEPTH; k = k + 1) begin
        row_tok_reg[k] <= {TW{1'b0}};
      end
      pair_tok_reg <= {TW{1'b0}};
      local_tok_reg <= {TW{1'b0}};
      restart_reg <= 1'b0;
      restart_high_reg <= 1'b0;
      new_tok_reg <= {TW{1'b0}};
      mid_tok_reg <= {TW{1'b0}};
      old_tok_reg <= {TW{1'b0}};
      diff_tok_reg <= {TW{1'b0}};
      scale_tok_reg <= {TW{1'b0}};
      pile_tok_reg <= {TW{1'b0}};
      sub_tok_reg <= {TW{1'b0}};
      tok_reg <= {TW{1'b0}};
    end else begin
      row_tok_reg[0] <= s_cond_tok;
      for (k = 1; k < ROW_DEPTH; k = k + 1) begin
        row_tok_reg[k] <= row_tok_reg[k-1];
      end
      pair_tok_reg <= row_tok_reg[ROW_DEPTH-1];
      local_tok_reg <= pair_tok_reg;
      restart_reg <= restart_next;
      restart_high_reg <= restart_reg;
      new_tok_reg <= local_tok_reg;
      mid_tok_reg <= new_tok_reg;
      old_tok_reg <= mid_tok_reg;
      diff_tok_reg <= old_tok_reg;
      scale_tok_reg <= diff_tok_reg;
      pile_tok_reg <= scale_tok_reg;
      sub_tok_reg <= s_tok;
      tok_reg <= sub_tok_reg;
    end
  end

  always @(posedge clk) begin
    slot_reg <= slot_next;
  end

  assign m_tok  = tok_reg;
  assign m_slot = slot_reg;

endmodule
