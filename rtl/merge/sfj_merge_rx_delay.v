// Merger port delay line
`include "sfj_merge_defs.vh"

module sfj_merge_rx_delay (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire [ `SFM_BEAT_W-1:0] s_data,
    input  wire                    s_valid,
    input  wire                    s_first,
    input  wire [`SFM_DELAY_W-1:0] s_delay,
    output wire [ `SFM_BEAT_W-1:0] m_data,
    output wire                    m_valid,
    output wire                    m_first
);

  localparam integer DW = `SFM_BEAT_W;
  localparam integer STAGES = 1 << `SFM_DELAY_W;

  // Stage 0 is the entry register and stage k holds it k clocks later
  reg [DW-1:0] data_reg[0:STAGES-1];
  reg [STAGES-1:0] valid_reg;
  reg [STAGES-1:0] first_reg;

  // Shift the words along the line
  always @(posedge clk) begin : shift
    integer stage;
    data_reg[0] <= s_data;
    for (stage = 1; stage < STAGES; stage = stage + 1) begin
      data_reg[stage] <= data_reg[stage-1];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {STAGES{1'b0}};
      first_reg <= {STAGES{1'b0}};
    end else begin
      valid_reg <= {valid_reg[STAGES-2:0], s_valid};
      first_reg <= {first_reg[STAGES-2:0], s_first};
    end
  end

  // Tap the stage that the delay selects
  assign m_data  = data_reg[s_delay];
  assign m_valid = valid_reg[s_delay];
  assign m_first = first_reg[s_delay];

endmodule
