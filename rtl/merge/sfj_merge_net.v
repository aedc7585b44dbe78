// Merge network of four lists
module sfj_merge_net #(
    parameter integer LIST = 12,
    parameter integer KEY_W = 27,
    parameter integer DATA_W = 2,
    parameter integer SIDE_W = 3,
    parameter integer CLEAR_EMPTY = 0
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             s_valid,
    input  wire [               SIDE_W-1:0] s_side,
    input  wire [4*LIST*(KEY_W+DATA_W)-1:0] s_entry,
    output wire                             m_valid,
    output wire [               SIDE_W-1:0] m_side,
    output wire [  LIST*(KEY_W+DATA_W)-1:0] m_entry
);

  // Count the levels of one merge
  function integer levels_of;
    input integer list;
    integer size;
    begin
      levels_of = 1;
      for (size = 1; size < list; size = size * 2) levels_of = levels_of + 1;
    end
  endfunction

  localparam integer ENTRY_W = KEY_W + DATA_W;
  localparam integer LIST_W = LIST * ENTRY_W;
  localparam integer LEVELS = 2 * levels_of(LIST);

  reg  [       LEVELS-1:0] valid_reg;
  reg  [LEVELS*SIDE_W-1:0] side_reg;
  wire [       LIST_W-1:0] low_entry;
  wire [       LIST_W-1:0] high_entry;

  // Carry the valid bit and the side bits beside the levels
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {LEVELS{1'b0}};
    end else begin
      valid_reg <= {valid_reg[LEVELS-2:0], s_valid};
    end
  end

  always @(posedge clk) begin
    side_reg <= {side_reg[(LEVELS-1)*SIDE_W-1:0], s_side};
  end

  // Merge lists 0 and 1, and lists 2 and 3, side by side
  sfj_merge_net_merge #(
      .LIST       (LIST),
      .KEY_W      (KEY_W),
      .DATA_W     (DATA_W),
      .CLEAR_EMPTY(CLEAR_EMPTY)
  ) u_merge_low (
      .clk     (clk),
      .s_first (s_entry[0*LIST_W+:LIST_W]),
      .s_second(s_entry[1*LIST_W+:LIST_W]),
      .m_entry (low_entry)
  );

  sfj_merge_net_merge #(
      .LIST       (LIST),
      .KEY_W      (KEY_W),
      .DATA_W     (DATA_W),
      .CLEAR_EMPTY(CLEAR_EMPTY)
  ) u_merge_high (
      .clk     (clk),
      .s_first (s_entry[2*LIST_W+:LIST_W]),
      .s_second(s_entry[3*LIST_W+:LIST_W]),
      .m_entry (high_entry)
  );

  // Merge the two results
  sfj_merge_net_merge #(
      .LIST  (LIST),
      .KEY_W (KEY_W),
      .DATA_W(DATA_W)
  ) u_merge_final (
      .clk     (clk),
      .s_first (low_entry),
      .s_second(high_entry),
      .m_entry (m_entry)
  );

  assign m_valid = valid_reg[LEVELS-1];
  assign m_side  = side_reg[(LEVELS-1)*SIDE_W+:SIDE_W];

endmodule
