// Pileup density and subtraction
`include "sfj_defs.vh"

module sfj_pu (
    input  wire                                       clk,
    input  wire                                       rst_n,
    input  wire [                     `SFJ_TOK_W-1:0] s_cond_tok,
    input  wire [    `SFJ_GROUP_TOWERS*`SFJ_ET_W-1:0] s_cond_et,
    input  wire [                      `SFJ_ET_W-1:0] s_cfg_cap,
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
  localparam integer LAST_ROW = `SFJ_ROWS - 1;
  localparam integer GROUP_ET_W = `SFJ_GROUP_TOWERS * ETW;
  // Clocks from the cond tap to the row densities, the entry register and sfj_pu_row
  localparam integer ROW_DEPTH = 6;
  localparam integer PILES = NS * ROWS;
  localparam integer CEIL_W = UW - FRAC + 1;
  localparam integer SUMW = `SFJ_SUM_W;

  // Cond tap and active cap
  reg  [  GROUP_ET_W-1:0] et_reg;
  reg  [         ETW-1:0] cap_reg;
  wire                    cap_load;

  // Densities
  reg  [          TW-1:0] row_tok_reg   [0:ROW_DEPTH-1];
  wire [  ROWS*RHO_W-1:0] rho;

  // Prefix
  reg  [          TW-1:0] pair_tok_reg;
  reg  [      PAIR_W-1:0] pair01_reg;
  reg  [      PAIR_W-1:0] pair23_reg;
  reg  [       RHO_W-1:0] rho0_reg;
  reg  [       RHO_W-1:0] rho2_reg;
  reg  [          TW-1:0] local_tok_reg;
  reg  [ROWS*LOCAL_W-1:0] local_reg;
  wire                    restart;
  wire [          PW-1:0] base;
  reg  [          TW-1:0] new_tok_reg;
  reg  [     ROWS*PW-1:0] new_reg;
  reg  [     ROWS*PW-1:0] new_next;
  reg  [          TW-1:0] mid_tok_reg;
  reg  [       PILES-1:0] clip_reg;
  reg  [       PILES-1:0] empty_reg;
  reg  [     ROWS*PW-1:0] mid_reg;
  reg  [     ROWS*PW-1:0] old_reg;
  reg  [          PW-1:0] oldest_reg;

  // Pileup per size and row of the group
  reg  [          TW-1:0] diff_tok_reg;
  reg  [    PILES*PW-1:0] diff_reg;
  wire [    PILES*PW-1:0] diff_next;
  reg  [          TW-1:0] scale_tok_reg;
  reg  [    PILES*UW-1:0] scale_reg;
  wire [    PILES*UW-1:0] scale_next;
  reg  [          TW-1:0] pile_tok_reg;
  reg  [PILES*CEIL_W-1:0] ceil_reg;
  reg  [  PILES*FRAC-1:0] remainder_reg;

  // Subtraction
  reg  [          TW-1:0] tok_reg;
  reg  [NS*NSLOT*PSW-1:0] slot_reg;
  wire [NS*NSLOT*PSW-1:0] slot_next;

  // Register the cond tap and load the cap with the swapping crossing
  // The first slot on the cond tap already holds group 0, and it reaches the
  // compare from the entry register together with the new cap.
  assign cap_load = s_cond_tok[`SFJ_TOK_VALID] & s_cond_tok[`SFJ_TOK_FIRST] &
      s_cond_tok[`SFJ_TOK_SWAP];

  always @(posedge clk) begin
    if (!rst_n) begin
      cap_reg <= {ETW{1'b0}};
    end else if (cap_load) begin
      cap_reg <= s_cfg_cap;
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
  always @(posedge clk) begin
    local_reg[0+:LOCAL_W] <= {2'b0, rho0_reg};
    local_reg[LOCAL_W+:LOCAL_W] <= {1'b0, pair01_reg};
    local_reg[2*LOCAL_W+:LOCAL_W] <= {1'b0, pair01_reg} + {2'b0, rho2_reg};
    local_reg[3*LOCAL_W+:LOCAL_W] <= {1'b0, pair01_reg} + {1'b0, pair23_reg};
  end

  // Continue the prefix down the crossing
  assign restart = local_tok_reg[`SFJ_TOK_GVALID] &
      (local_tok_reg[`SFJ_TOK_GROUP] == {GROUP_W{1'b0}});
  assign base = restart ? {PW{1'b0}} : new_reg[(ROWS-1)*PW+:PW];

  always @* begin : add_base
    integer k;
    for (k = 0; k < ROWS; k = k + 1) begin
      new_next[k*PW+:PW] = base + {{(PW - LOCAL_W) {1'b0}}, local_reg[k*LOCAL_W+:LOCAL_W]};
    end
  end

  // Shift the window of prefixes
  always @(posedge clk) begin
    new_reg <= new_next;
    mid_reg <= new_reg;
    old_reg <= mid_reg;
    oldest_reg <= old_reg[(ROWS-1)*PW+:PW];
  end

  // Flag the clipped rows one clock ahead of the differences
  genvar s;
  genvar c;
  generate
    for (s = 0; s < NS; s = s + 1) begin : g_clip_size
      for (c = 0; c < ROWS; c = c + 1) begin : g_clip_centre
        localparam integer HALF = `SFJ_HALF(s);
        localparam integer CLIP_LIMIT = LAST_ROW - HALF;
        localparam [RW-1:0] CLIP_AFTER = CLIP_LIMIT[RW-1:0];
        localparam [RW-1:0] EMPTY_UPTO = HALF[RW-1:0];
        localparam [1:0] CENTRE = c;
        wire [RW-1:0] centre_row;
        assign centre_row = {new_tok_reg[`SFJ_TOK_GROUP], CENTRE};

        always @(posedge clk) begin
          clip_reg[s*ROWS+c]  <= centre_row > CLIP_AFTER;
          empty_reg[s*ROWS+c] <= centre_row <= EMPTY_UPTO;
        end
      end
    end
  endgenerate

  // Take prefix differences for each size and centre row
  // The window runs from row 4j-5 (entry 0, the oldest register) to row
  // 4j+7 (entry 12, the top of the new group), with group j in the middle.
  generate
    for (s = 0; s < NS; s = s + 1) begin : g_size
      for (c = 0; c < ROWS; c = c + 1) begin : g_centre
        localparam integer HALF = `SFJ_HALF(s);
        localparam integer BOTTOM = c + HALF + 5;
        localparam integer TOP = c - HALF + 4;
        localparam integer PILE = s * ROWS + c;
        wire [PW-1:0] bottom_full;
        wire [PW-1:0] top_full;
        wire [PW-1:0] bottom;
        wire [PW-1:0] top;

        // Pick the window rows
        if (BOTTOM >= 2 * ROWS + 1) begin : g_bottom_new
          assign bottom_full = new_reg[(BOTTOM-2*ROWS-1)*PW+:PW];
        end else begin : g_bottom_mid
          assign bottom_full = mid_reg[(BOTTOM-ROWS-1)*PW+:PW];
        end
        if (TOP == 0) begin : g_top_oldest
          assign top_full = oldest_reg;
        end else if (TOP <= ROWS) begin : g_top_old
          assign top_full = old_reg[(TOP-1)*PW+:PW];
        end else begin : g_top_mid
          assign top_full = mid_reg[(TOP-ROWS-1)*PW+:PW];
        end

        // Clip at the last row and above the first
        assign bottom = clip_reg[PILE] ? mid_reg[(ROWS-1)*PW+:PW] : bottom_full;
        assign top = empty_reg[PILE] ? {PW{1'b0}} : top_full;
        assign diff_next[PILE*PW+:PW] = bottom - top;

        // Scale by the window width, 4x+x, 8x-x or 8x+x
        wire [UW-1:0] diff_wide;
        assign diff_wide = {{(UW - PW) {1'b0}}, diff_reg[PILE*PW+:PW]};
        if (HALF == 2) begin : g_five
          assign scale_next[PILE*UW+:UW] = {diff_wide[UW-3:0], 2'b0} + diff_wide;
        end else if (HALF == 3) begin : g_seven
          assign scale_next[PILE*UW+:UW] = {diff_wide[UW-4:0], 3'b0} - diff_wide;
        end else begin : g_nine
          assign scale_next[PILE*UW+:UW] = {diff_wide[UW-4:0], 3'b0} + diff_wide;
        end

        // Split the pileup into a ceiling and a remainder
        // The ceiling counts whole units rounded up, so the clock that takes
        // the compacted slots needs only a short subtraction on W.
        wire [UW-1:0] scale;
        wire          has_fraction;
        assign scale = scale_reg[PILE*UW+:UW];
        assign has_fraction = |scale[FRAC-1:0];

        always @(posedge clk) begin
          ceil_reg[PILE*CEIL_W+:CEIL_W] <= {1'b0, scale[UW-1:FRAC]} +
              {{(CEIL_W - 1) {1'b0}}, has_fraction};
          remainder_reg[PILE*FRAC+:FRAC] <= {FRAC{1'b0}} - scale[FRAC-1:0];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    diff_reg  <= diff_next;
    scale_reg <= scale_next;
  end

  // Subtract the pileup from every compacted slot
  // W*2^14 - U is W less the ceiling in whole units plus the remainder, and
  // is negative exactly when W is below the ceiling. The four rows of the
  // group are subtracted in parallel and the slot's row picks one, so the
  // row match runs beside the subtraction rather than ahead of it.
  genvar i;
  generate
    for (s = 0; s < NS; s = s + 1) begin : g_sub_size
      for (i = 0; i < NSLOT; i = i + 1) begin : g_slot
        localparam integer SLOT = s * NSLOT + i;
        wire [CSW-1:0] record;
        wire [ RW-1:0] row;
        reg  [ UW-1:0] etsub;
        assign record = s_slot[SLOT*CSW+:CSW];
        assign row = record[`SFJ_CS_ROW];

        always @* begin : pick_row
          integer k;
          reg [1:0] centre;
          reg [CEIL_W-1:0] excess;
          etsub = {UW{1'b0}};
          for (k = 0; k < ROWS; k = k + 1) begin
            centre = k[1:0];
            excess = {1'b0, record[`SFJ_CS_SUM]} - ceil_reg[(s*ROWS+k)*CEIL_W+:CEIL_W];
            if (row == {pile_tok_reg[`SFJ_TOK_GROUP], centre} && !excess[CEIL_W-1]) begin
              etsub = {excess[SUMW-1:0], remainder_reg[(s*ROWS+k)*FRAC+:FRAC]};
            end
          end
        end

        assign slot_next[SLOT*PSW+:PSW] = {etsub, record};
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
      new_tok_reg <= {TW{1'b0}};
      mid_tok_reg <= {TW{1'b0}};
      diff_tok_reg <= {TW{1'b0}};
      scale_tok_reg <= {TW{1'b0}};
      pile_tok_reg <= {TW{1'b0}};
      tok_reg <= {TW{1'b0}};
    end else begin
      row_tok_reg[0] <= s_cond_tok;
      for (k = 1; k < ROW_DEPTH; k = k + 1) begin
        row_tok_reg[k] <= row_tok_reg[k-1];
      end
      pair_tok_reg <= row_tok_reg[ROW_DEPTH-1];
      local_tok_reg <= pair_tok_reg;
      new_tok_reg <= local_tok_reg;
      mid_tok_reg <= new_tok_reg;
      diff_tok_reg <= mid_tok_reg;
      scale_tok_reg <= diff_tok_reg;
      pile_tok_reg <= scale_tok_reg;
      tok_reg <= s_tok;
    end
  end

  always @(posedge clk) begin
    slot_reg <= slot_next;
  end

  assign m_tok  = tok_reg;
  assign m_slot = slot_reg;

endmodule
