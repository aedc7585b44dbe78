// Output frame sums and counts
`include "sfj_defs.vh"

module sfj_tx_sums (
    input  wire                                               clk,
    input  wire                                               rst_n,
    input  wire                                               s_valid,
    input  wire                                               s_first,
    input  wire                                               s_last,
    input  wire                                               s_swap,
    input  wire [       `SFJ_SIZES*`SFJ_SLOTS*`SFJ_JET_W-1:0] s_jet,
    input  wire [               `SFJ_SIZES*`SFJ_JET_ET_W-1:0] s_cfg_sum_thr,
    input  wire [            `SFJ_CNT_THRS*`SFJ_JET_ET_W-1:0] s_cfg_cnt_thr,
    output wire [                `SFJ_SIZES*`SFJ_ETSUM_W-1:0] m_sum,
    output wire [`SFJ_SIZES*`SFJ_THRESHOLDS*`SFJ_COUNT_W-1:0] m_count
);

  localparam integer NS = `SFJ_SIZES;
  localparam integer NSLOT = `SFJ_SLOTS;
  localparam integer NTHR = `SFJ_THRESHOLDS;
  localparam integer JW = `SFJ_JET_W;
  localparam integer ETW = `SFJ_JET_ET_W;
  localparam integer GROUPS = NSLOT / 4;
  localparam integer GROUP_SUM_W = ETW + 2;
  localparam integer SLOT_SUM_W = ETW + 4;
  localparam integer SUM_W = `SFJ_ETSUM_W;
  localparam integer GROUP_COUNT_W = 3;
  localparam integer SLOT_COUNT_W = 5;
  localparam integer COUNT_W = `SFJ_COUNT_W;
  localparam integer CONTROL_W = 3;
  localparam integer CONTROL_VALID = 0;
  localparam integer CONTROL_FIRST = 1;
  localparam integer CONTROL_LAST = 2;

  // Active thresholds
  reg  [                      NS*ETW-1:0] sum_thr_reg;
  reg  [                 NS*NTHR*ETW-1:0] cnt_thr_reg;
  wire                                    cfg_load;

  // Control bits per stage
  reg  [                   CONTROL_W-1:0] mask_control_reg;
  reg  [                   CONTROL_W-1:0] group_control_reg;
  reg  [                   CONTROL_W-1:0] slot_control_reg;

  // Datapath
  reg  [                NS*NSLOT*ETW-1:0] kept_reg;
  reg  [               NS*NTHR*NSLOT-1:0] hit_reg;
  reg  [       NS*GROUPS*GROUP_SUM_W-1:0] group_sum_reg;
  reg  [NS*NTHR*GROUPS*GROUP_COUNT_W-1:0] group_count_reg;
  reg  [               NS*SLOT_SUM_W-1:0] slot_sum_reg;
  reg  [        NS*NTHR*SLOT_COUNT_W-1:0] slot_count_reg;
  reg  [                    NS*SUM_W-1:0] sum_reg;
  reg  [                    NS*SUM_W-1:0] sum_next;
  reg  [             NS*NTHR*COUNT_W-1:0] count_reg;
  reg  [             NS*NTHR*COUNT_W-1:0] count_next;
  reg  [                    NS*SUM_W-1:0] total_sum_reg;
  reg  [             NS*NTHR*COUNT_W-1:0] total_count_reg;

  // Load the thresholds with the swapping crossing
  // Its first slot carries no jets, so the new values apply to the whole crossing.
  assign cfg_load = s_valid & s_first & s_swap;

  always @(posedge clk) begin
    if (!rst_n) begin
      sum_thr_reg <= {(NS * ETW) {1'b0}};
      cnt_thr_reg <= {(NS * NTHR * ETW) {1'b0}};
    end else if (cfg_load) begin
      sum_thr_reg <= s_cfg_sum_thr;
      cnt_thr_reg <= s_cfg_cnt_thr;
    end
  end

  genvar s;
  genvar i;
  genvar k;
  generate
    for (s = 0; s < NS; s = s + 1) begin : g_size

      // Compare every jet with the thresholds
      for (i = 0; i < NSLOT; i = i + 1) begin : g_jet
        wire [ JW-1:0] jet;
        wire [ETW-1:0] et;
        wire [  ETW:0] sum_diff;
        assign jet = s_jet[(s*NSLOT+i)*JW+:JW];
        assign et = jet[`SFJ_JET_ETF];
        assign sum_diff = {1'b0, et} - {1'b0, sum_thr_reg[s*ETW+:ETW]};

        always @(posedge clk) begin
          kept_reg[(s*NSLOT+i)*ETW+:ETW] <= (jet[`SFJ_JET_VALID] & ~sum_diff[ETW]) ?
              et : {ETW{1'b0}};
        end

        for (k = 0; k < NTHR; k = k + 1) begin : g_thr
          wire [ETW:0] count_diff;
          assign count_diff = {1'b0, et} - {1'b0, cnt_thr_reg[(s*NTHR+k)*ETW+:ETW]};
          always @(posedge clk) begin
            hit_reg[(s*NTHR+k)*NSLOT+i] <= jet[`SFJ_JET_VALID] & ~count_diff[ETW];
          end
        end
      end

      // Add groups of four jets
      for (i = 0; i < GROUPS; i = i + 1) begin : g_group
        always @(posedge clk) begin
          group_sum_reg[(s*GROUPS+i)*GROUP_SUM_W+:GROUP_SUM_W] <=
              ({2'b0, kept_reg[(s*NSLOT+4*i)*ETW+:ETW]} +
               {2'b0, kept_reg[(s*NSLOT+4*i+1)*ETW+:ETW]}) +
              ({2'b0, kept_reg[(s*NSLOT+4*i+2)*ETW+:ETW]} +
               {2'b0, kept_reg[(s*NSLOT+4*i+3)*ETW+:ETW]});
        end
        for (k = 0; k < NTHR; k = k + 1) begin : g_thr
          wire [3:0] hit;
          assign hit = hit_reg[(s*NTHR+k)*NSLOT+4*i+:4];
          always @(posedge clk) begin
            group_count_reg[((s*NTHR+k)*GROUPS+i)*GROUP_COUNT_W+:GROUP_COUNT_W] <=
                ({2'b0, hit[0]} + {2'b0, hit[1]}) + ({2'b0, hit[2]} + {2'b0, hit[3]});
          end
        end
      end

      // Add the groups of the slot
      always @(posedge clk) begin
        slot_sum_reg[s*SLOT_SUM_W+:SLOT_SUM_W] <=
            ({2'b0, group_sum_reg[(s*GROUPS)*GROUP_SUM_W+:GROUP_SUM_W]} +
             {2'b0, group_sum_reg[(s*GROUPS+1)*GROUP_SUM_W+:GROUP_SUM_W]}) +
            ({2'b0, group_sum_reg[(s*GROUPS+2)*GROUP_SUM_W+:GROUP_SUM_W]} +
             {2'b0, group_sum_reg[(s*GROUPS+3)*GROUP_SUM_W+:GROUP_SUM_W]});
      end
      for (k = 0; k < NTHR; k = k + 1) begin : g_slot_count
        localparam integer BASE = (s * NTHR + k) * GROUPS;
        always @(posedge clk) begin
          slot_count_reg[(s*NTHR+k)*SLOT_COUNT_W+:SLOT_COUNT_W] <=
              ({2'b0, group_count_reg[BASE*GROUP_COUNT_W+:GROUP_COUNT_W]} +
               {2'b0, group_count_reg[(BASE+1)*GROUP_COUNT_W+:GROUP_COUNT_W]}) +
              ({2'b0, group_count_reg[(BASE+2)*GROUP_COUNT_W+:GROUP_COUNT_W]} +
               {2'b0, group_count_reg[(BASE+3)*GROUP_COUNT_W+:GROUP_COUNT_W]});
        end
      end
    end
  endgenerate

  // Accumulate over the crossing
  always @* begin : accumulate
    integer j;
    for (j = 0; j < NS; j = j + 1) begin
      sum_next[j*SUM_W+:SUM_W] = (slot_control_reg[CONTROL_FIRST] ? {SUM_W{1'b0}} : sum_reg[j*SUM_W+:SUM_W]) +
          {{(SUM_W - SLOT_SUM_W) {1'b0}}, slot_sum_reg[j*SLOT_SUM_W+:SLOT_SUM_W]};
    end
    for (j = 0; j < NS * NTHR; j = j + 1) begin
      count_next[j*COUNT_W+:COUNT_W] =
          (slot_control_reg[CONTROL_FIRST] ? {COUNT_W{1'b0}} : count_reg[j*COUNT_W+:COUNT_W]) +
          {{(COUNT_W - SLOT_COUNT_W) {1'b0}}, slot_count_reg[j*SLOT_COUNT_W+:SLOT_COUNT_W]};
    end
  end

  always @(posedge clk) begin
    sum_reg   <= sum_next;
    count_reg <= count_next;
  end

  // Keep the totals of the last crossing
  always @(posedge clk) begin
    if (slot_control_reg[CONTROL_VALID] & slot_control_reg[CONTROL_LAST]) begin
      total_sum_reg   <= sum_next;
      total_count_reg <= count_next;
    end
  end

  // Register the control bits
  always @(posedge clk) begin
    if (!rst_n) begin
      mask_control_reg  <= {CONTROL_W{1'b0}};
      group_control_reg <= {CONTROL_W{1'b0}};
      slot_control_reg  <= {CONTROL_W{1'b0}};
    end else begin
      mask_control_reg  <= {s_last, s_first, s_valid};
      group_control_reg <= mask_control_reg;
      slot_control_reg  <= group_control_reg;
    end
  end

  assign m_sum   = total_sum_reg;
  assign m_count = total_count_reg;

endmodule
