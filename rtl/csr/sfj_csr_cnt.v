// Lane error and marker counters
`include "sfj_defs.vh"

module sfj_csr_cnt (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [`SFJ_APB_ADDR_W-3:0] s_word_addr,
    input  wire                       s_write,
    input  wire [`SFJ_APB_ADDR_W-3:0] s_access_addr,
    input  wire                       s_clear,
    input  wire                       s_marker_error,
    input  wire                       s_flags_valid,
    input  wire [     `SFJ_LANES-1:0] s_flags_miss,
    input  wire [     `SFJ_LANES-1:0] s_flags_mism,
    input  wire [     `SFJ_LANES-1:0] s_flags_crc,
    output reg                        m_hit,
    output wire                       m_refuse,
    output reg  [               31:0] m_rdata
);

  localparam integer WORD_ADDR_W = `SFJ_APB_ADDR_W - 2;
  localparam integer LANES = `SFJ_LANES;
  localparam integer KINDS = 3;
  localparam integer COUNTERS = KINDS * LANES + 1;
  localparam integer COUNT_W = 16;
  localparam [COUNT_W-1:0] COUNT_MAX = 16'hFFFF;
  localparam [COUNT_W-1:0] COUNT_ONE = 16'd1;

  // Word addresses; the marker counter is the last counter
  // Each kind has a page of 64 words, lane i in word i.
  localparam [WORD_ADDR_W-1:0] ADDR_MARKER_ERRORS = 14'h0007;
  localparam [WORD_ADDR_W-9:0] PAGE_LANE = 6'h02;
  localparam integer MARKER = KINDS * LANES;
  localparam [1:0] KIND_END = 2'd3;
  localparam [5:0] LANE_END = `SFJ_LANES;

  reg [COUNTERS*COUNT_W-1:0] count_reg;
  reg [COUNTERS*COUNT_W-1:0] count_next;
  reg [COUNTERS-1:0] event_reg;
  reg clear_reg;

  // Gather the events of one clock
  wire [COUNTERS-1:0] event_hit = {
    s_marker_error,
    {LANES{s_flags_valid}} & s_flags_crc,
    {LANES{s_flags_valid}} & s_flags_mism,
    {LANES{s_flags_valid}} & s_flags_miss
  };

  // Delay events and clear by one clock
  // A read selects its counter in the access phase, a clock after its setup
  // phase, so the counters run a clock late to answer with the count of the
  // setup phase. The delay also registers these inputs on entry.
  always @(posedge clk) begin
    if (!rst_n) begin
      event_reg <= {COUNTERS{1'b0}};
      clear_reg <= 1'b0;
    end else begin
      event_reg <= event_hit;
      clear_reg <= s_clear;
    end
  end

  // Count, saturate, clear
  // A clear that meets an event leaves 1, so the event is not lost.
  integer counter;
  reg [COUNT_W-1:0] count_old;
  always @* begin
    for (counter = 0; counter < COUNTERS; counter = counter + 1) begin
      count_old = count_reg[COUNT_W*counter+:COUNT_W];
      if (clear_reg) begin
        count_next[COUNT_W*counter+:COUNT_W] = event_reg[counter] ? COUNT_ONE : {COUNT_W{1'b0}};
      end else if (event_reg[counter] && count_old != COUNT_MAX) begin
        count_next[COUNT_W*counter+:COUNT_W] = count_old + COUNT_ONE;
      end else begin
        count_next[COUNT_W*counter+:COUNT_W] = count_old;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {(COUNTERS * COUNT_W) {1'b0}};
    end else begin
      count_reg <= count_next;
    end
  end

  // Decode the counter pages
  wire [1:0] kind = s_word_addr[7:6];
  wire [5:0] lane = s_word_addr[5:0];
  wire lane_sel = (s_word_addr[WORD_ADDR_W-1:8] == PAGE_LANE) & (kind < KIND_END) & (lane < LANE_END);

  // Split the access address into one-hot lines
  // Each counter select is an AND of three lines, which keeps the load of
  // 168 selects on the address copy small.
  wire access_lane = s_access_addr[WORD_ADDR_W-1:8] == PAGE_LANE;
  reg [KINDS-1:0] kind_line;
  reg [3:0] lane_high_line;
  reg [15:0] lane_low_line;
  integer line;
  always @* begin
    for (line = 0; line < KINDS; line = line + 1) begin
      kind_line[line] = access_lane & (s_access_addr[7:6] == line[1:0]);
    end
    for (line = 0; line < 4; line = line + 1) begin
      lane_high_line[line] = s_access_addr[5:4] == line[1:0];
    end
    for (line = 0; line < 16; line = line + 1) begin
      lane_low_line[line] = s_access_addr[3:0] == line[3:0];
    end
  end

  // Read the counter of the access address
  // The selects are exclusive, so the words are ORed rather than prioritized.
  integer kind_index;
  integer lane_index;
  reg select;
  always @* begin
    m_hit   = lane_sel | (s_word_addr == ADDR_MARKER_ERRORS);
    select  = s_access_addr == ADDR_MARKER_ERRORS;
    m_rdata = {32{select}} & {16'd0, count_reg[COUNT_W*MARKER+:COUNT_W]};
    for (kind_index = 0; kind_index < KINDS; kind_index = kind_index + 1) begin
      for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin
        select = kind_line[kind_index] & lane_high_line[lane_index/16] & lane_low_line[lane_index%16];
        m_rdata = m_rdata |
                  ({32{select}} & {16'd0, count_reg[COUNT_W*(LANES*kind_index+lane_index)+:COUNT_W]});
      end
    end
  end

  // Refuse every write
  assign m_refuse = m_hit & s_write;

endmodule
