// Pileup unit checker
`include "sfj_defs.vh"

module sfj_pu_chk (
    input wire                                                                  clk,
    input wire                                                                  rst_n,
    input wire [                                                `SFJ_TOK_W-1:0] s_cond_tok,
    input wire [                                            `SFJ_HEIGHTS_W-1:0] s_cfg_height,
    input wire [                                                `SFJ_TOK_W-1:0] s_tok,
    input wire [                           `SFJ_SIZES*`SFJ_SLOTS*`SFJ_CS_W-1:0] s_slot,
    input wire [                                                `SFJ_TOK_W-1:0] pair_tok_reg,
    input wire [                                `SFJ_GROUP_ROWS*`SFJ_RHO_W-1:0] rho,
    input wire [                                            `SFJ_HEIGHTS_W-1:0] height_reg,
    input wire [                                                `SFJ_TOK_W-1:0] old_tok_reg,
    input wire [                                            `SFJ_HEIGHTS_W-1:0] diff_height_reg,
    input wire [                                                `SFJ_TOK_W-1:0] pile_tok_reg,
    input wire [4*`SFJ_SIZES*`SFJ_GROUP_ROWS*(`SFJ_ETSUB_W-`SFJ_PU_FRAC+1)-1:0] negated_ceil_reg,
    input wire [                   `SFJ_SIZES*`SFJ_GROUP_ROWS*`SFJ_PU_FRAC-1:0] remainder_reg
);

  // Hold off checks in the last clock of a reset
  // disable iff reads rst_n after the clock edge, so an attempt that starts
  // in the last reset clock would see state that the reset has just cleared.
  logic rst_n_past;
  always_ff @(posedge clk) rst_n_past <= rst_n;

  localparam integer SLOT_W = 4;
  localparam [SLOT_W-1:0] LAST_SLOT = 4'd11;
  localparam [SLOT_W-1:0] FIRST_GROUP_SLOT = 4'd2;
  localparam [SLOT_W-1:0] GROUPS = 4'd10;

  wire              cond_valid = s_cond_tok[`SFJ_TOK_VALID];
  wire [SLOT_W-1:0] cond_slot = s_cond_tok[`SFJ_TOK_SLOT];
  wire              cmp_valid = s_tok[`SFJ_TOK_VALID];
  wire [SLOT_W-1:0] cmp_slot = s_tok[`SFJ_TOK_SLOT];

  // Check the slot sequence on both taps
  a_cond_slot_step :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
    cond_valid && cond_slot != LAST_SLOT |=>
      cond_valid && cond_slot == $past(
      cond_slot
  ) + 1'b1 && s_cond_tok[`SFJ_TOK_XNUM] == $past(
      s_cond_tok[`SFJ_TOK_XNUM]
  ))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_cmp_slot_step :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
    cmp_valid && cmp_slot != LAST_SLOT |=>
      cmp_valid && cmp_slot == $past(
      cmp_slot
  ) + 1'b1 && s_tok[`SFJ_TOK_XNUM] == $past(
      s_tok[`SFJ_TOK_XNUM]
  ))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Check group fields against the slots
  a_cond_group :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
    cond_valid |-> s_cond_tok[`SFJ_TOK_GVALID] == (cond_slot < GROUPS) &&
      (!s_cond_tok[`SFJ_TOK_GVALID] || s_cond_tok[`SFJ_TOK_GROUP] == cond_slot))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  a_cmp_group :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
    cmp_valid |-> s_tok[`SFJ_TOK_GVALID] == (cmp_slot >= FIRST_GROUP_SLOT) &&
      (!s_tok[`SFJ_TOK_GVALID] || s_tok[`SFJ_TOK_GROUP] == cmp_slot - FIRST_GROUP_SLOT))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Check that a slot without a group comes ahead of group 0
  a_cond_gap_before_group0 :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
    s_cond_tok[`SFJ_TOK_GVALID] && s_cond_tok[`SFJ_TOK_GROUP] == 4'd0 |->
      !$past(
      s_cond_tok[`SFJ_TOK_GVALID]
  ))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Check that each pileup meets its own group
  a_pile_meets_group :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
    cmp_valid && s_tok[`SFJ_TOK_GVALID] |->
      pile_tok_reg[`SFJ_TOK_VALID] && pile_tok_reg[`SFJ_TOK_GVALID] &&
      pile_tok_reg[`SFJ_TOK_XNUM] == s_tok[`SFJ_TOK_XNUM] &&
      pile_tok_reg[`SFJ_TOK_GROUP] == s_tok[`SFJ_TOK_GROUP])
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Check the half heights
  localparam int HW = `SFJ_HEIGHT_W;
  localparam int NS = `SFJ_SIZES;
  localparam int ROWS = `SFJ_ROWS;
  localparam int GROUP_ROWS = `SFJ_GROUP_ROWS;
  localparam int RHO_W = `SFJ_RHO_W;
  localparam int FRAC = `SFJ_PU_FRAC;
  localparam int CEIL_W = `SFJ_ETSUB_W - FRAC + 1;
  localparam int PILES = NS * GROUP_ROWS;

  function automatic logic heights_legal(input logic [`SFJ_HEIGHTS_W-1:0] heights);
    heights_legal = 1'b1;
    for (int size = 0; size < NS; size++) begin
      if ((int'(heights[size*HW+:HW]) <
          `SFJ_HALF(size)
          ) || (int'(heights[size*HW+:HW]) > `SFJ_HEIGHT_MAX)) begin
        heights_legal = 1'b0;
      end
    end
  endfunction

  a_heights_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) heights_legal(
      height_reg
  ) && heights_legal(
      diff_height_reg
  ))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  a_cond_heights_steady :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
    s_cond_tok[`SFJ_TOK_VALID] && !s_cond_tok[`SFJ_TOK_FIRST] |=> $stable(
      height_reg
  ))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // The upper halves of group 9 are differenced while slot 10 is in
  // old_tok_reg, so the copy must hold until the next first slot
  a_heights_steady :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
    old_tok_reg[`SFJ_TOK_VALID] && !old_tok_reg[`SFJ_TOK_FIRST] |->
      diff_height_reg == $past(
      diff_height_reg
  ))
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Number the crossings in their order at each tap
  // Consecutive crossings can carry one crossing number (an orbit of one
  // crossing, or crossing 0 after a relock), so the banks are picked by this
  // serial number and matched on it as well as on the crossing number. Every
  // tap sees the first slots in the same order, because the token registers
  // between the taps reset together.
  int unsigned cond_serial_reg;
  int unsigned pair_serial_reg;
  int unsigned old_serial_reg;
  int unsigned pile_serial_reg;
  wire cond_first = s_cond_tok[`SFJ_TOK_VALID] && s_cond_tok[`SFJ_TOK_FIRST];
  wire pair_first = pair_tok_reg[`SFJ_TOK_VALID] && pair_tok_reg[`SFJ_TOK_FIRST];
  wire old_first = old_tok_reg[`SFJ_TOK_VALID] && old_tok_reg[`SFJ_TOK_FIRST];
  wire pile_first = pile_tok_reg[`SFJ_TOK_VALID] && pile_tok_reg[`SFJ_TOK_FIRST];
  wire [31:0] cond_serial = cond_first ? cond_serial_reg + 1 : cond_serial_reg;
  wire [31:0] pair_serial = pair_first ? pair_serial_reg + 1 : pair_serial_reg;
  wire [31:0] old_serial = old_first ? old_serial_reg + 1 : old_serial_reg;
  wire [31:0] pile_serial = pile_first ? pile_serial_reg + 1 : pile_serial_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cond_serial_reg <= 0;
      pair_serial_reg <= 0;
      old_serial_reg  <= 0;
      pile_serial_reg <= 0;
    end else begin
      cond_serial_reg <= cond_serial;
      pair_serial_reg <= pair_serial;
      old_serial_reg  <= old_serial;
      pile_serial_reg <= pile_serial;
    end
  end

  // Record the heights and densities of each crossing
  // Two banks, because the next crossing passes the cond tap while the
  // differences of the last one still run.
  logic [`SFJ_HEIGHTS_W-1:0] heights_now;
  logic [`SFJ_HEIGHTS_W-1:0] heights_active;
  logic [`SFJ_HEIGHTS_W-1:0] heights_bank[2];
  logic [`SFJ_XNUM_W-1:0] heights_xnum[2];
  int unsigned heights_serial[2];
  logic [1:0] heights_known;
  wire cond_swap = cond_first && s_cond_tok[`SFJ_TOK_SWAP];
  wire cond_bank = cond_serial[0];

  assign heights_now = cond_swap ? s_cfg_height : heights_active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      heights_active <= `SFJ_HEIGHTS_RESET;
      heights_known  <= '0;
    end else begin
      heights_active <= heights_now;
      if (cond_first) begin
        heights_bank[cond_bank]   <= heights_now;
        heights_xnum[cond_bank]   <= s_cond_tok[`SFJ_TOK_XNUM];
        heights_serial[cond_bank] <= cond_serial;
        heights_known[cond_bank]  <= 1'b1;
      end
    end
  end

  function automatic logic heights_of(input logic [`SFJ_TOK_W-1:0] token, input logic [31:0] serial,
                                      output logic [`SFJ_HEIGHTS_W-1:0] heights);
    heights = heights_bank[serial[0]];
    heights_of = heights_known[serial[0]] && (heights_serial[serial[0]] == serial) &&
        (heights_xnum[serial[0]] == token[`SFJ_TOK_XNUM]);
  endfunction

  logic [`SFJ_HEIGHTS_W-1:0] diff_heights;
  logic diff_heights_known;

  always_comb diff_heights_known = heights_of(old_tok_reg, old_serial, diff_heights);

  a_heights_of_crossing :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
    old_tok_reg[`SFJ_TOK_VALID] && old_tok_reg[`SFJ_TOK_GVALID] && diff_heights_known |->
      diff_height_reg == diff_heights)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Keep the prefix of each crossing from the densities
  // The densities leave sfj_pu_row one clock ahead of pair_tok_reg. A bank
  // counts the rows recorded from row 0 on, so a crossing cut by a reset is
  // not checked.
  logic [GROUP_ROWS*RHO_W-1:0] rho_seen;
  longint unsigned prefix_bank[2][ROWS];
  logic [`SFJ_XNUM_W-1:0] prefix_xnum[2];
  int unsigned prefix_serial[2];
  int prefix_rows[2];
  wire pair_take = pair_tok_reg[`SFJ_TOK_VALID] && pair_tok_reg[`SFJ_TOK_GVALID];
  wire pair_bank = pair_serial[0];
  wire [3:0] pair_group = pair_tok_reg[`SFJ_TOK_GROUP];

  always_ff @(posedge clk) rho_seen <= rho;

  always_ff @(posedge clk) begin
    longint unsigned running;
    if (!rst_n) begin
      prefix_rows[0] <= 0;
      prefix_rows[1] <= 0;
    end else if (pair_take) begin
      running = (pair_group == 4'd0) ? 0 : prefix_bank[pair_bank][GROUP_ROWS*int'(pair_group)-1];
      for (int row = 0; row < GROUP_ROWS; row++) begin
        running += longint'(rho_seen[row*RHO_W+:RHO_W]);
        prefix_bank[pair_bank][GROUP_ROWS*int'(pair_group)+row] <= running;
      end
      prefix_xnum[pair_bank]   <= pair_tok_reg[`SFJ_TOK_XNUM];
      prefix_serial[pair_bank] <= pair_serial;
      if (pair_group == 4'd0) begin
        prefix_rows[pair_bank] <= GROUP_ROWS;
      end else if ((prefix_rows[pair_bank] == GROUP_ROWS * int'(pair_group)) &&
                   (prefix_serial[pair_bank] == pair_serial) &&
                   (prefix_xnum[pair_bank] == pair_tok_reg[`SFJ_TOK_XNUM])) begin
        prefix_rows[pair_bank] <= GROUP_ROWS * (int'(pair_group) + 1);
      end else begin
        prefix_rows[pair_bank] <= 0;
      end
    end
  end

  // Check each pileup against the prefix of its window
  // The pileup is the negated ceiling in whole units less the remainder.
  logic [PILES-1:0] pile_wrong;

  always_comb begin
    logic [`SFJ_HEIGHTS_W-1:0] heights;
    logic known;
    logic bank;
    int group;
    int centre;
    int height;
    int bottom;
    int top;
    int width;
    longint unsigned expected;
    longint unsigned ceiling;
    longint unsigned seen;
    logic [CEIL_W-1:0] negated;
    logic [CEIL_W-1:0] ceiling_units;
    known = heights_of(pile_tok_reg, pile_serial, heights);
    bank = pile_serial[0];
    group = int'(pile_tok_reg[`SFJ_TOK_GROUP]);
    pile_wrong = '0;
    for (int size = 0; size < NS; size++) begin
      for (int row = 0; row < GROUP_ROWS; row++) begin
        centre = GROUP_ROWS * group + row;
        height = int'(heights[size*HW+:HW]);
        bottom = (centre + height > ROWS - 1) ? ROWS - 1 : centre + height;
        top = ((centre - height < 0) ? 0 : centre - height) - 1;
        width = 2 * `SFJ_HALF(size) + 1;
        expected = longint'(width) *
            (prefix_bank[bank][bottom] - ((top < 0) ? 0 : prefix_bank[bank][top]));
        negated = negated_ceil_reg[(size*GROUP_ROWS+row)*CEIL_W+:CEIL_W];
        ceiling_units = '0 - negated;
        ceiling = longint'(ceiling_units);
        seen = (ceiling << FRAC) - longint'(remainder_reg[(size*GROUP_ROWS+row)*FRAC+:FRAC]);
        if (pile_tok_reg[`SFJ_TOK_VALID] && pile_tok_reg[`SFJ_TOK_GVALID] && known &&
            (prefix_serial[bank] == pile_serial) &&
            (prefix_xnum[bank] == pile_tok_reg[`SFJ_TOK_XNUM]) && (prefix_rows[bank] > bottom)) begin
          pile_wrong[size*GROUP_ROWS+row] = seen != expected;
        end
      end
    end
  end

  a_pileup :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) pile_wrong == '0)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Check that every candidate lies in its group
  genvar i;
  generate
    for (i = 0; i < `SFJ_SIZES * `SFJ_SLOTS; i = i + 1) begin : g_slot
      wire [ `SFJ_CS_W-1:0] record = s_slot[i*`SFJ_CS_W+:`SFJ_CS_W];
      wire [`SFJ_ROW_W-1:0] row = record[`SFJ_CS_ROW];
      a_row_in_group :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
        cmp_valid && s_tok[`SFJ_TOK_GVALID] && record[`SFJ_CS_VALID] |->
          row[`SFJ_ROW_W-1:2] == s_tok[`SFJ_TOK_GROUP])
      else sfj_chk_pkg::assertion_failed($sformatf("%m"));
      a_no_candidate_without_group :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
        !(cmp_valid && s_tok[`SFJ_TOK_GVALID]) |-> !record[`SFJ_CS_VALID])
      else sfj_chk_pkg::assertion_failed($sformatf("%m"));
    end
  endgenerate

endmodule

bind sfj_pu sfj_pu_chk u_sfj_pu_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_cond_tok      (s_cond_tok),
    .s_cfg_height    (s_cfg_height),
    .s_tok           (s_tok),
    .s_slot          (s_slot),
    .pair_tok_reg    (pair_tok_reg),
    .rho             (rho),
    .height_reg      (height_reg),
    .old_tok_reg     (old_tok_reg),
    .diff_height_reg (diff_height_reg),
    .pile_tok_reg    (pile_tok_reg),
    .negated_ceil_reg(negated_ceil_reg),
    .remainder_reg   (remainder_reg)
);
