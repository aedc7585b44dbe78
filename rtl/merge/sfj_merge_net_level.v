// Half-cleaner level of the merger network
module sfj_merge_net_level #(
    parameter integer DISTANCE  = 1,
    parameter integer KEY_W     = 27,
    parameter integer DATA_W    = 2,
    parameter integer IN_COUNT  = 16,
    parameter integer OUT_COUNT = 16
) (
    input  wire                                clk,
    input  wire [ IN_COUNT*(KEY_W+DATA_W)-1:0] s_entry,
    output wire [OUT_COUNT*(KEY_W+DATA_W)-1:0] m_entry
);

  localparam integer ENTRY_W = KEY_W + DATA_W;

  reg [OUT_COUNT*ENTRY_W-1:0] entry_reg;

  genvar index;
  generate
    for (index = 0; index < OUT_COUNT; index = index + 1) begin : g_pair
      localparam integer PARTNER = index ^ DISTANCE;
      if (index < PARTNER) begin : g_exchange
        wire [ENTRY_W-1:0] first = s_entry[index*ENTRY_W+:ENTRY_W];
        wire [ENTRY_W-1:0] second = s_entry[PARTNER*ENTRY_W+:ENTRY_W];
        wire               below;

        sfj_merge_net_below #(
            .KEY_W(KEY_W)
        ) u_below (
            .s_first (first[KEY_W-1:0]),
            .s_second(second[KEY_W-1:0]),
            .m_below (below)
        );

        // Swap only when the key at the higher position is greater
        wire keep = ~below;

        always @(posedge clk) begin
          entry_reg[index*ENTRY_W+:ENTRY_W] <= keep ? first : second;
        end

        if (PARTNER < OUT_COUNT) begin : g_high
          always @(posedge clk) begin
            entry_reg[PARTNER*ENTRY_W+:ENTRY_W] <= keep ? second : first;
          end
        end
      end
    end
  endgenerate

  assign m_entry = entry_reg;

endmodule
