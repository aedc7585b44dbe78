// Pileup cover points
`include "sfj_defs.vh"

// SIZE only keeps the three instances apart, because Verilator merges the
// cover points of instances with equal parameters
module sfj_pu_cov_size #(
    parameter int SIZE = 0
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic [          `SFJ_TOK_W-1:0] m_tok,
    input  logic [`SFJ_SLOTS*`SFJ_PS_W-1:0] m_slot,
    input  logic [`SFJ_ROWS*`SFJ_RHO_W-1:0] rho,
    input  logic [           `SFJ_ROWS-1:0] rho_known,
    input  logic [       `SFJ_HEIGHT_W-1:0] height,
    input  logic                            height_known,
    output logic                            jet_out
);

  if ((SIZE < 0) || (SIZE >= `SFJ_SIZES)) begin : g_size_check
    $error("SIZE %0d is not a window size", SIZE);
  end

  localparam int SLOTS = `SFJ_SLOTS;
  localparam int PS_W = `SFJ_PS_W;
  localparam int ROWS = `SFJ_ROWS;
  localparam int RHO_W = `SFJ_RHO_W;
  localparam int HALF = `SFJ_HALF(SIZE);

  // Find windows clamped at zero and compare their pileup with the sum
  // The pileup is rebuilt from the row densities of the crossing and its
  // half height, so a pileup above the sum and one exactly equal to it are
  // told apart.
  logic clamped_above;
  logic clamped_equal;

  // Keep the loops rolled, because unrolled they ran the Verilator build out of memory
  always_comb begin
    logic [PS_W-1:0] slot;
    int centre;
    logic known;
    longint unsigned density;
    longint unsigned pileup;
    longint unsigned scaled_sum;
    clamped_above = 1'b0;
    clamped_equal = 1'b0;
    jet_out = 1'b0;
    /*verilator unroll_disable*/
    for (int i = 0; i < SLOTS; i++) begin
      slot = m_slot[i*PS_W+:PS_W];
      centre = int'(slot[`SFJ_CS_ROW]);
      known = height_known;
      density = 0;
      if (m_tok[`SFJ_TOK_GVALID] && slot[`SFJ_CS_VALID]) jet_out = height_known;
      /*verilator unroll_disable*/
      for (int row = centre - int'(height); row <= centre + int'(height); row++) begin
        if ((row >= 0) && (row < ROWS)) begin
          density += longint'(rho[row*RHO_W+:RHO_W]);
          if (!rho_known[row]) known = 1'b0;
        end
      end
      pileup = longint'(2 * HALF + 1) * density;
      scaled_sum = longint'(slot[`SFJ_CS_SUM]) << `SFJ_PU_FRAC;
      if (slot[`SFJ_CS_VALID] && known && (slot[`SFJ_CS_SUM] != '0) && (slot[`SFJ_PS_ETSUB] == '0)) begin
        if (pileup > scaled_sum) clamped_above = 1'b1;
        if (pileup == scaled_sum) clamped_equal = 1'b1;
      end
    end
  end

  c_clamp_above :
  cover property (@(posedge clk) disable iff (!rst_n) m_tok[`SFJ_TOK_GVALID] && clamped_above);

  c_clamp_equal :
  cover property (@(posedge clk) disable iff (!rst_n) m_tok[`SFJ_TOK_GVALID] && clamped_equal);

endmodule

module sfj_pu_cov (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic [                     `SFJ_TOK_W-1:0] s_cond_tok,
    input logic [    `SFJ_GROUP_TOWERS*`SFJ_ET_W-1:0] s_cond_et,
    input logic [                      `SFJ_ET_W-1:0] s_cfg_cap,
    input logic [                 `SFJ_HEIGHTS_W-1:0] s_cfg_height,
    input logic [                     `SFJ_TOK_W-1:0] m_tok,
    input logic [`SFJ_SIZES*`SFJ_SLOTS*`SFJ_PS_W-1:0] m_slot,
    input logic [                     `SFJ_TOK_W-1:0] pile_tok_reg
);

  localparam int SLOTS = `SFJ_SLOTS * `SFJ_PS_W;
  localparam int ROWS = `SFJ_ROWS;
  localparam int COLS = `SFJ_COLS;
  localparam int GROUPS = `SFJ_GROUPS;
  localparam int GROUP_ROWS = `SFJ_GROUP_ROWS;
  localparam int ET_W = `SFJ_ET_W;
  localparam int RHO_W = `SFJ_RHO_W;
  localparam int HW = `SFJ_HEIGHT_W;

  // Follow the active cap and heights, loaded with the first slot of a swapping crossing
  logic [ET_W-1:0] cap;
  logic [ET_W-1:0] cap_now;
  logic [`SFJ_HEIGHTS_W-1:0] heights;
  logic [`SFJ_HEIGHTS_W-1:0] heights_now;
  logic cap_load;

  assign cap_load = s_cond_tok[`SFJ_TOK_VALID] && s_cond_tok[`SFJ_TOK_FIRST] && s_cond_tok[`SFJ_TOK_SWAP];
  assign cap_now = cap_load ? s_cfg_cap : cap;
  assign heights_now = cap_load ? s_cfg_height : heights;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cap <= '0;
      heights <= `SFJ_HEIGHTS_RESET;
    end else if (cap_load) begin
      cap <= s_cfg_cap;
      heights <= s_cfg_height;
    end
  end

  // Take the rounded reciprocal of a tower count
  function automatic longint unsigned reciprocal(input int count);
    if (count == 0) return 0;
    return ((longint'(1) << 27) / longint'(count) + 1) >> 1;
  endfunction

  // Find the density of one row from its towers below the cap
  function automatic logic [RHO_W-1:0] density_of(input logic [COLS*ET_W-1:0] towers,
                                                  input logic [ET_W-1:0] limit);
    int count;
    longint unsigned total;
    logic [ET_W-1:0] et;
    count = 0;
    total = 0;
    for (int column = 0; column < COLS; column++) begin
      et = towers[column*ET_W+:ET_W];
      if (et < limit) begin
        count++;
        total += longint'(et);
      end
    end
    return RHO_W'((total * reciprocal(count)) >> 12);
  endfunction

  // Number the crossings in their order at the cond tap and at the output
  // Consecutive crossings can carry one crossing number (an orbit of one
  // crossing, or crossing 0 after a relock), so the banks are picked by this
  // serial number and matched on it as well as on the crossing number.
  int unsigned cond_serial_reg;
  int unsigned out_serial_reg;
  wire cond_first = s_cond_tok[`SFJ_TOK_VALID] && s_cond_tok[`SFJ_TOK_FIRST];
  wire out_first = m_tok[`SFJ_TOK_VALID] && m_tok[`SFJ_TOK_FIRST];
  wire [31:0] cond_serial = cond_first ? cond_serial_reg + 1 : cond_serial_reg;
  wire [31:0] out_serial = out_first ? out_serial_reg + 1 : out_serial_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cond_serial_reg <= 0;
      out_serial_reg  <= 0;
    end else begin
      cond_serial_reg <= cond_serial;
      out_serial_reg  <= out_serial;
    end
  end

  // Keep the row densities of two crossings
  // The densities of a crossing are complete before its first slots leave
  // the unit, and the next crossing fills the other bank.
  logic [ROWS*RHO_W-1:0] rho_bank[2];
  logic [ROWS-1:0] known_bank[2];
  logic [`SFJ_XNUM_W-1:0] xnum_bank[2];
  int unsigned serial_bank[2];
  logic [`SFJ_HEIGHTS_W-1:0] heights_bank[2];
  logic [`SFJ_XNUM_W-1:0] cond_xnum;
  logic [3:0] cond_group;
  logic cond_bank;
  logic cond_take;

  assign cond_xnum = s_cond_tok[`SFJ_TOK_XNUM];
  assign cond_group = s_cond_tok[`SFJ_TOK_GROUP];
  assign cond_bank = cond_serial[0];
  assign cond_take = s_cond_tok[`SFJ_TOK_VALID] && s_cond_tok[`SFJ_TOK_GVALID] && (int'(cond_group) < GROUPS);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      known_bank[0] <= '0;
      known_bank[1] <= '0;
    end else if (cond_take) begin
      known_bank[cond_bank] <= ((cond_group == 4'd0) ? '0 : known_bank[cond_bank]) |
          (ROWS'(4'hF) << (GROUP_ROWS * int'(cond_group)));
      xnum_bank[cond_bank] <= cond_xnum;
      serial_bank[cond_bank] <= cond_serial;
      if (cond_group == 4'd0) heights_bank[cond_bank] <= heights_now;
    end
  end

  always_ff @(posedge clk) begin
    if (cond_take) begin
      for (int row = 0; row < GROUP_ROWS; row++) begin
        rho_bank[cond_bank][(GROUP_ROWS*int'(cond_group)+row)*RHO_W+:RHO_W] <=
            density_of(s_cond_et[row*COLS*ET_W+:COLS*ET_W], cap_now);
      end
    end
  end

  // Pick the bank of the crossing that leaves
  logic [ROWS*RHO_W-1:0] rho_out;
  logic [ROWS-1:0] known_out;

  logic [`SFJ_HEIGHTS_W-1:0] heights_out;
  logic heights_known;
  logic [`SFJ_SIZES-1:0] jet_out;

  logic [`SFJ_XNUM_W-1:0] out_xnum;
  logic out_bank;

  assign out_xnum = m_tok[`SFJ_TOK_XNUM];
  assign out_bank = out_serial[0];
  assign rho_out = rho_bank[out_bank];
  assign known_out = ((serial_bank[out_bank] == out_serial) && (xnum_bank[out_bank] == out_xnum)) ?
      known_bank[out_bank] : '0;
  assign heights_out = heights_bank[out_bank];
  assign heights_known = known_out[0];

  sfj_pu_cov_size #(
      .SIZE(0)
  ) u_5x5 (
      .clk         (clk),
      .rst_n       (rst_n),
      .m_tok       (m_tok),
      .m_slot      (m_slot[0*SLOTS+:SLOTS]),
      .rho         (rho_out),
      .rho_known   (known_out),
      .height      (heights_out[0*HW+:HW]),
      .height_known(heights_known),
      .jet_out     (jet_out[0])
  );

  sfj_pu_cov_size #(
      .SIZE(1)
  ) u_7x7 (
      .clk         (clk),
      .rst_n       (rst_n),
      .m_tok       (m_tok),
      .m_slot      (m_slot[1*SLOTS+:SLOTS]),
      .rho         (rho_out),
      .rho_known   (known_out),
      .height      (heights_out[1*HW+:HW]),
      .height_known(heights_known),
      .jet_out     (jet_out[1])
  );

  sfj_pu_cov_size #(
      .SIZE(2)
  ) u_9x9 (
      .clk         (clk),
      .rst_n       (rst_n),
      .m_tok       (m_tok),
      .m_slot      (m_slot[2*SLOTS+:SLOTS]),
      .rho         (rho_out),
      .rho_known   (known_out),
      .height      (heights_out[2*HW+:HW]),
      .height_known(heights_known),
      .jet_out     (jet_out[2])
  );

  // Cover two consecutive crossings with one crossing number at the pileup tap
  logic [`SFJ_XNUM_W-1:0] pile_xnum_reg;
  logic pile_seen_reg;
  wire pile_first = pile_tok_reg[`SFJ_TOK_VALID] && pile_tok_reg[`SFJ_TOK_FIRST];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pile_seen_reg <= 1'b0;
    end else if (pile_first) begin
      pile_seen_reg <= 1'b1;
      pile_xnum_reg <= pile_tok_reg[`SFJ_TOK_XNUM];
    end
  end

  c_number_repeated :
  cover property (@(posedge clk) disable iff (!rst_n)
      pile_first && pile_seen_reg && (pile_tok_reg[`SFJ_TOK_XNUM] == pile_xnum_reg));

  // Cover every half height of every size on a jet that leaves the unit
  // The points sit here rather than in the size instances, because each
  // size has its own range of heights.
  c_height_5x5_2 :
  cover property (@(posedge clk) disable iff (!rst_n) jet_out[0] && heights_out[0*HW+:HW] == 3'd2);

  c_height_5x5_3 :
  cover property (@(posedge clk) disable iff (!rst_n) jet_out[0] && heights_out[0*HW+:HW] == 3'd3);

  c_height_5x5_4 :
  cover property (@(posedge clk) disable iff (!rst_n) jet_out[0] && heights_out[0*HW+:HW] == 3'd4);

  c_height_5x5_5 :
  cover property (@(posedge clk) disable iff (!rst_n) jet_out[0] && heights_out[0*HW+:HW] == 3'd5);

  c_height_5x5_6 :
  cover property (@(posedge clk) disable iff (!rst_n) jet_out[0] && heights_out[0*HW+:HW] == 3'd6);

  c_height_7x7_3 :
  cover property (@(posedge clk) disable iff (!rst_n) jet_out[1] && heights_out[1*HW+:HW] == 3'd3);

  c_height_7x7_4 :
  cover property (@(posedge clk) disable iff (!rst_n) jet_out[1] && heights_out[1*HW+:HW] == 3'd4);

  c_height_7x7_5 :
  cover property (@(posedge clk) disable iff (!rst_n) jet_out[1] && heights_out[1*HW+:HW] == 3'd5);

  c_height_7x7_6 :
  cover property (@(posedge clk) disable iff (!rst_n) jet_out[1] && heights_out[1*HW+:HW] == 3'd6);

  c_height_9x9_4 :
  cover property (@(posedge clk) disable iff (!rst_n) jet_out[2] && heights_out[2*HW+:HW] == 3'd4);

  c_height_9x9_5 :
  cover property (@(posedge clk) disable iff (!rst_n) jet_out[2] && heights_out[2*HW+:HW] == 3'd5);

  c_height_9x9_6 :
  cover property (@(posedge clk) disable iff (!rst_n) jet_out[2] && heights_out[2*HW+:HW] == 3'd6);

endmodule

bind sfj_pu sfj_pu_cov u_sfj_pu_cov (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_cond_tok  (s_cond_tok),
    .s_cond_et   (s_cond_et),
    .s_cfg_cap   (s_cfg_cap),
    .s_cfg_height(s_cfg_height),
    .m_tok       (m_tok),
    .m_slot      (m_slot),
    .pile_tok_reg(pile_tok_reg)
);
