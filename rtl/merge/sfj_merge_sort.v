// Merged jet and cluster lists of the four ports
`include "sfj_merge_defs.vh"

module sfj_merge_sort (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       s_beat_valid,
    input  wire [`SFM_BEAT_IDX_W-1:0] s_beat_index,
    input  wire [      `SFM_IN_W-1:0] s_beat_data,
    input  wire                       s_status_valid,
    input  wire [     `SFM_PORTS-1:0] s_status_bad,
    input  wire [      `SFM_IN_W-1:0] s_clu_beat_data,
    input  wire [     `SFM_PORTS-1:0] s_status_clu_bad,
    output wire                       m_list_valid,
    output wire [                1:0] m_list_size,
    output wire [    `SFM_LIST_W-1:0] m_list,
    output wire                       m_clu_list_valid,
    output wire                       m_clu_list_kind,
    output wire [    `SFM_LIST_W-1:0] m_clu_list
);

  localparam integer PORTS = `SFM_PORTS;
  localparam integer LIST = `SFM_LIST;
  localparam integer BEAT_W = `SFM_BEAT_W;
  localparam integer JET_W = `SFM_JET_W;
  localparam integer KEY_W = `SFM_KEY_W;
  localparam integer ET_W = `SFM_ET_W;
  localparam integer CLU_ET_W = `SFM_CLU_ET_W;
  localparam integer ETA_W = `SFM_ETA_W;
  localparam integer PHI_W = `SFM_PHI_W;
  localparam integer PER_BEAT = BEAT_W / JET_W;
  localparam integer HELD_W = 3 + ET_W + ETA_W + 4;
  localparam integer CLU_HELD_W = 4 + CLU_ET_W + ETA_W + 4;
  localparam integer DATA_W = 3;
  localparam integer ENTRY_W = KEY_W + DATA_W;
  localparam integer SIDE_W = 4;

  // Fields of a network entry
  // The key {valid, ET, 63 - eta, 63 - phig} is at the bottom, and its two
  // top column bits, inverted, name the port. A cluster ET fills the low 13
  // bits of the ET field.
  localparam integer KEY_VALID = KEY_W - 1;
  localparam integer KEY_ET = PHI_W + ETA_W;
  localparam integer KEY_ETA = PHI_W;
  localparam integer KEY_PORT = PHI_W - 2;
  localparam integer ENTRY_SAT = KEY_W;
  localparam integer ENTRY_SUSPECT = KEY_W + 1;
  localparam integer ENTRY_ISO = KEY_W + 2;

  // Side bits of a set
  // Bits 1:0 hold the jet size, or the cluster list (0 e/gamma, 1 tau).
  localparam integer SIDE_CLUSTER = 2;
  localparam integer SIDE_DISORDER = 3;

  // Fields of a held instance word
  localparam integer HELD_COLUMN = 0;
  localparam integer HELD_ETA = 4;
  localparam integer HELD_ET = HELD_ETA + ETA_W;
  localparam integer HELD_SAT = HELD_ET + ET_W;
  localparam integer HELD_SUSPECT = HELD_SAT + 1;
  localparam integer HELD_VALID = HELD_SUSPECT + 1;

  // Fields of a held cluster word
  localparam integer CLU_HELD_COLUMN = 0;
  localparam integer CLU_HELD_ETA = 4;
  localparam integer CLU_HELD_ET = CLU_HELD_ETA + ETA_W;
  localparam integer CLU_HELD_ISO = CLU_HELD_ET + CLU_ET_W;
  localparam integer CLU_HELD_SAT = CLU_HELD_ISO + 1;
  localparam integer CLU_HELD_SUSPECT = CLU_HELD_SAT + 1;
  localparam integer CLU_HELD_VALID = CLU_HELD_SUSPECT + 1;

  reg [PORTS*PER_BEAT*HELD_W-1:0] held_reg;
  reg [PORTS*PER_BEAT*CLU_HELD_W-1:0] clu_even_reg;
  reg [PORTS*(LIST-PER_BEAT)*CLU_HELD_W-1:0] clu_odd_reg;
  reg [PORTS-1:0] bad_reg;
  reg [PORTS-1:0] clu_bad_reg;
  reg list_valid_reg;
  reg [1:0] list_size_reg;
  reg [LIST*JET_W-1:0] list_reg;
  reg clu_list_valid_reg;
  reg clu_list_kind_reg;
  reg [LIST*JET_W-1:0] clu_list_reg;

  wire [PORTS*LIST*ENTRY_W-1:0] entry;
  wire [PORTS*(LIST-1)-1:0] descent;
  wire net_valid;
  wire [SIDE_W-1:0] net_side;
  wire [LIST*ENTRY_W-1:0] net_entry;
  wire [LIST*JET_W-1:0] list_next;
  wire [LIST*JET_W-1:0] clu_list_next;

  // Start a set on each of beats 3 to 7
  // Odd beats start the jet sizes 0, 1 and 2, and beats 4 and 6 start the
  // e/gamma and tau lists, whose two cluster beats were held in the two
  // clocks before.
  wire start = s_beat_valid & (s_beat_index >= 4'd3) & (s_beat_index <= 4'd7);
  wire cluster_turn = ~s_beat_index[0];
  wire [1:0] set_index = s_beat_index[2:1] - {cluster_turn, ~cluster_turn};
  wire disorder = |descent;
  wire even_beat = s_beat_valid & ~s_beat_index[0];
  wire odd_beat = s_beat_valid & s_beat_index[0];

  genvar port, place;
  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_port
      for (place = 0; place < LIST; place = place + 1) begin : g_place
        wire [    HELD_W-1:0] word;
        wire [CLU_HELD_W-1:0] cluster;

        // Keep the used fields of the even beat
        if (place < PER_BEAT) begin : g_held
          localparam integer SOURCE = port * BEAT_W + place * JET_W;

          always @(posedge clk) begin
            if (s_beat_valid && !s_beat_index[0]) begin
              held_reg[(port*PER_BEAT+place)*HELD_W+:HELD_W] <= {
                s_beat_data[SOURCE+`SFM_IN_VALID],
                s_beat_data[SOURCE+`SFM_IN_SUSPECT],
                s_beat_data[SOURCE+`SFM_IN_SAT],
                s_beat_data[SOURCE+:ET_W],
                s_beat_data[SOURCE+ET_W+:ETA_W],
                s_beat_data[SOURCE+ET_W+ETA_W+:4]
              };
            end
          end

          assign word = held_reg[(port*PER_BEAT+place)*HELD_W+:HELD_W];
        end else begin : g_live
          localparam integer SOURCE = port * BEAT_W + (place - PER_BEAT) * JET_W;

          assign word = {
            s_beat_data[SOURCE+`SFM_IN_VALID],
            s_beat_data[SOURCE+`SFM_IN_SUSPECT],
            s_beat_data[SOURCE+`SFM_IN_SAT],
            s_beat_data[SOURCE+:ET_W],
            s_beat_data[SOURCE+ET_W+:ETA_W],
            s_beat_data[SOURCE+ET_W+ETA_W+:4]
          };
        end

        // Keep the used fields of both cluster beats
        // Entries 0 to 7 come from the even beat and stay two clocks, and
        // entries 8 to 11 from the odd beat and stay one.
        if (place < PER_BEAT) begin : g_clu_even
          localparam integer SOURCE = port * BEAT_W + place * JET_W;
          localparam integer HELD = (port * PER_BEAT + place) * CLU_HELD_W;

          always @(posedge clk) begin
            if (even_beat) begin
              clu_even_reg[HELD+:CLU_HELD_W] <= {
                s_clu_beat_data[SOURCE+`SFM_IN_CLU_VALID],
                s_clu_beat_data[SOURCE+`SFM_IN_CLU_SUSPECT],
                s_clu_beat_data[SOURCE+`SFM_IN_CLU_SAT],
                s_clu_beat_data[SOURCE+`SFM_IN_CLU_ISO],
                s_clu_beat_data[SOURCE+:CLU_ET_W],
                s_clu_beat_data[SOURCE+CLU_ET_W+:ETA_W],
                s_clu_beat_data[SOURCE+CLU_ET_W+ETA_W+:4]
              };
            end
          end

          assign cluster = clu_even_reg[HELD+:CLU_HELD_W];
        end else begin : g_clu_odd
          localparam integer SOURCE = port * BEAT_W + (place - PER_BEAT) * JET_W;
          localparam integer HELD = (port * (LIST - PER_BEAT) + place - PER_BEAT) * CLU_HELD_W;

          always @(posedge clk) begin
            if (odd_beat) begin
              clu_odd_reg[HELD+:CLU_HELD_W] <= {
                s_clu_beat_data[SOURCE+`SFM_IN_CLU_VALID],
                s_clu_beat_data[SOURCE+`SFM_IN_CLU_SUSPECT],
                s_clu_beat_data[SOURCE+`SFM_IN_CLU_SAT],
                s_clu_beat_data[SOURCE+`SFM_IN_CLU_ISO],
                s_clu_beat_data[SOURCE+:CLU_ET_W],
                s_clu_beat_data[SOURCE+CLU_ET_W+:ETA_W],
                s_clu_beat_data[SOURCE+CLU_ET_W+ETA_W+:4]
              };
            end
          end

          assign cluster = clu_odd_reg[HELD+:CLU_HELD_W];
        end

        // Convert to the key and the global column
        // Only the low four bits of the column matter modulo 16. Empty
        // entries keep their other bits here and are cleared in the network,
        // beside its first compare.
        wire [3:0] column = word[HELD_COLUMN+:4] - 4'd6;
        wire [ENTRY_W-1:0] converted = {
          1'b0,
          word[HELD_SUSPECT],
          word[HELD_SAT],
          word[HELD_VALID],
          word[HELD_ET+:ET_W],
          ~word[HELD_ETA+:ETA_W],
          ~port[1:0],
          ~column
        };

        wire [3:0] clu_column = cluster[CLU_HELD_COLUMN+:4] - 4'd6;
        wire [ENTRY_W-1:0] clu_converted = {
          cluster[CLU_HELD_ISO],
          cluster[CLU_HELD_SUSPECT],
          cluster[CLU_HELD_SAT],
          cluster[CLU_HELD_VALID],
          {(ET_W - CLU_ET_W) {1'b0}},
          cluster[CLU_HELD_ET+:CLU_ET_W],
          ~cluster[CLU_HELD_ETA+:ETA_W],
          ~port[1:0],
          ~clu_column
        };

        // Pick the set that enters
        assign entry[(port*LIST+place)*ENTRY_W+:ENTRY_W] = cluster_turn ? clu_converted : converted;

        // Check the order against the next entry
        // An empty entry has key 0, so it never follows out of order, and a
        // valid one follows an empty one out of order through its valid bit.
        if (place > 0) begin : g_order
          wire [KEY_W-1:0] earlier = entry[(port*LIST+place-1)*ENTRY_W+:KEY_W];
          wire [KEY_W-1:0] later = entry[(port*LIST+place)*ENTRY_W+:KEY_W];
          wire             below;

          sfj_merge_net_below #(
              .KEY_W(KEY_W)
          ) u_below (
              .s_first (earlier),
              .s_second(later),
              .m_below (below)
          );

          assign descent[port*(LIST-1)+place-1] = below & later[KEY_VALID];
        end
      end
    end
  endgenerate

  sfj_merge_net #(
      .LIST       (LIST),
      .KEY_W      (KEY_W),
      .DATA_W     (DATA_W),
      .SIDE_W     (SIDE_W),
      .CLEAR_EMPTY(1)
  ) u_net (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(start),
      .s_side ({disorder, cluster_turn, set_index}),
      .s_entry(entry),
      .m_valid(net_valid),
      .m_side (net_side),
      .m_entry(net_entry)
  );

  // Hold the bad ports of the slot
  always @(posedge clk) begin
    if (s_status_valid) begin
      bad_reg     <= s_status_bad;
      clu_bad_reg <= s_status_clu_bad;
    end
  end

  // Build the merged jet and cluster words
  generate
    for (place = 0; place < LIST; place = place + 1) begin : g_word
      wire [ENTRY_W-1:0] item = net_entry[place*ENTRY_W+:ENTRY_W];
      wire [1:0] from_port = ~item[KEY_PORT+:2];
      wire suspect = item[ENTRY_SUSPECT] | bad_reg[from_port] | net_side[SIDE_DISORDER];
      wire clu_suspect = item[ENTRY_SUSPECT] | clu_bad_reg[from_port] | net_side[SIDE_DISORDER];
      wire [JET_W-1:0] word = {
        3'b000,
        1'b1,
        suspect,
        item[ENTRY_SAT],
        ~item[0+:PHI_W],
        ~item[KEY_ETA+:ETA_W],
        item[KEY_ET+:ET_W]
      };
      wire [JET_W-1:0] clu_word = {
        3'b000,
        1'b1,
        clu_suspect,
        item[ENTRY_SAT],
        item[ENTRY_ISO],
        ~item[0+:PHI_W],
        ~item[KEY_ETA+:ETA_W],
        item[KEY_ET+:CLU_ET_W]
      };

      assign list_next[place*JET_W+:JET_W] = word & {JET_W{item[KEY_VALID]}};
      assign clu_list_next[place*JET_W+:JET_W] = clu_word & {JET_W{item[KEY_VALID]}};
    end
  endgenerate

  // Split the network output by kind
  wire net_jet = net_valid & ~net_side[SIDE_CLUSTER];
  wire net_cluster = net_valid & net_side[SIDE_CLUSTER];

  always @(posedge clk) begin
    if (!rst_n) begin
      list_valid_reg     <= 1'b0;
      clu_list_valid_reg <= 1'b0;
    end else begin
      list_valid_reg     <= net_jet;
      clu_list_valid_reg <= net_cluster;
    end
  end

  // Keep each list until the next one of its kind
  always @(posedge clk) begin
    if (net_jet) begin
      list_size_reg <= net_side[1:0];
      list_reg      <= list_next;
    end
    if (net_cluster) begin
      clu_list_kind_reg <= net_side[0];
      clu_list_reg      <= clu_list_next;
    end
  end

  assign m_list_valid     = list_valid_reg;
  assign m_list_size      = list_size_reg;
  assign m_list           = list_reg;
  assign m_clu_list_valid = clu_list_valid_reg;
  assign m_clu_list_kind  = clu_list_kind_reg;
  assign m_clu_list       = clu_list_reg;

endmodule
