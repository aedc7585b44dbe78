// Key comparison of the merger network
module sfj_merge_net_below #(
    parameter integer KEY_W = 27
) (
    input  wire [KEY_W-1:0] s_first,
    input  wire [KEY_W-1:0] s_second,
    output wire             m_below
);

  // Take the borrow of first - second from a parallel prefix
  // Synthesis maps a plain subtraction to a ripple chain, which leaves too
  // little of the clock for the first level behind the port delay.
  function automatic borrow_of;
    input [KEY_W-1:0] first;
    input [KEY_W-1:0] second;
    integer distance;
    integer bit_index;
    reg [KEY_W-1:0] borrow_generate;
    reg [KEY_W-1:0] borrow_propagate;
    begin
      borrow_generate  = ~first & second;
      borrow_propagate = ~(first ^ second);
      for (distance = 1; distance < KEY_W; distance = distance * 2) begin
        for (bit_index = KEY_W - 1; bit_index >= distance; bit_index = bit_index - 1) begin
          borrow_generate[bit_index] = borrow_generate[bit_index] |
              (borrow_propagate[bit_index] & borrow_generate[bit_index-distance]);
          borrow_propagate[bit_index] = borrow_propagate[bit_index] &
              borrow_propagate[bit_index-distance];
        end
      end
      borrow_of = borrow_generate[KEY_W-1];
    end
  endfunction

  assign m_below = borrow_of(s_first, s_second);

endmodule
