// Merger receive unit
`include "sfj_merge_defs.vh"

module sfj_merge_rx (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire [               `SFM_IN_W-1:0] s_in_data,
    input  wire [              `SFM_PORTS-1:0] s_in_valid,
    input  wire [              `SFM_PORTS-1:0] s_in_first,
    input  wire [               `SFM_IN_W-1:0] s_clu_data,
    input  wire [              `SFM_PORTS-1:0] s_clu_valid,
    input  wire [              `SFM_PORTS-1:0] s_clu_first,
    input  wire [           `SFM_DELAYS_W-1:0] s_cfg_delay,
    output wire                                m_beat_valid,
    output wire [         `SFM_BEAT_IDX_W-1:0] m_beat_index,
    output wire [               `SFM_IN_W-1:0] m_beat_data,
    output wire [              `SFM_PORTS-1:0] m_included,
    output wire [               `SFM_IN_W-1:0] m_clu_beat_data,
    output wire [              `SFM_PORTS-1:0] m_clu_included,
    output wire                                m_status_valid,
    output wire [              `SFM_PORTS-1:0] m_status_present,
    output wire [              `SFM_PORTS-1:0] m_status_excluded,
    output wire [              `SFM_PORTS-1:0] m_status_bad,
    output wire [              `SFM_PORTS-1:0] m_status_halo,
    output wire [             `SFM_XNUM_W-1:0] m_status_xnum,
    output wire [              `SFM_PORTS-1:0] m_status_offset_valid,
    output wire [`SFM_PORTS*`SFM_OFFSET_W-1:0] m_status_offset,
    output wire [              `SFM_PORTS-1:0] m_status_clu_present,
    output wire [              `SFM_PORTS-1:0] m_status_clu_excluded,
    output wire [              `SFM_PORTS-1:0] m_status_clu_bad
);

  localparam integer PORTS = `SFM_PORTS;
  localparam integer BW = `SFM_BEAT_W;
  localparam integer LW = `SFM_LANE_W;
  localparam integer LANES = BW / LW;
  localparam integer IW = `SFM_BEAT_IDX_W;
  localparam integer DLW = `SFM_DELAY_W;
  localparam integer XW = `SFM_XNUM_W;
  localparam integer CW = `SFM_CRC_W;
  localparam integer OFW = `SFM_OFFSET_W;
  localparam integer SUPPORT_W = 3;
  localparam [IW-1:0] BEAT_FIRST = 4'd0;
  localparam [IW-1:0] BEAT_LAST = `SFM_BEATS - 1;
  localparam [CW-1:0] CRC_SEED = `SFM_CRC_SEED;
  localparam integer HAD_BIT = 32;

  // Halo lanes of both layers, EM lane i in bit i and hadronic lane i in bit 32+i
  localparam [HAD_BIT-1:0] LAYER_HALO = {{(HAD_BIT - 28) {1'b0}}, `SFM_HALO_MASK};
  localparam [LW-1:0] HALO_MASK = {{(LW - 2 * HAD_BIT) {1'b0}}, LAYER_HALO, LAYER_HALO};

  // Delayed words
  wire [   PORTS*BW-1:0] tap_data;
  wire [      PORTS-1:0] tap_valid;
  wire [      PORTS-1:0] tap_first;
  wire [      PORTS-1:0] present;

  // Slot sequencing
  wire                   continuing;
  wire                   start;
  wire [         IW-1:0] view_index;
  wire [      PORTS-1:0] ignored;

  // Crossing vote
  reg  [PORTS*PORTS-1:0] same;
  reg  [      PORTS-1:0] leader;
  reg  [      PORTS-1:0] winner;
  reg  [      PORTS-1:0] vote_included;

  // Beat registers
  reg                    beat_valid_reg;
  reg  [         IW-1:0] beat_index_reg;
  reg  [   PORTS*BW-1:0] beat_data_reg;
  reg  [      PORTS-1:0] included_reg;
  wire [      PORTS-1:0] keep;

  // Slot state
  reg  [      PORTS-1:0] present_reg;
  reg  [      PORTS-1:0] halo_reg;
  reg  [         XW-1:0] xnum_reg;
  reg  [      PORTS-1:0] missing_reg;
  reg  [      PORTS-1:0] offset_valid_reg;
  reg  [  PORTS*OFW-1:0] offset_reg;
  reg  [   PORTS*CW-1:0] crc_reg;
  wire [   PORTS*CW-1:0] crc_next;
  wire [      PORTS-1:0] crc_wrong;
  wire                   last_beat;
  wire                   crc_restart;

  // Status registers
  reg                    status_valid_reg;
  reg  [      PORTS-1:0] status_present_reg;
  reg  [      PORTS-1:0] status_excluded_reg;
  reg  [      PORTS-1:0] status_bad_reg;
  reg  [      PORTS-1:0] status_halo_reg;
  reg  [         XW-1:0] status_xnum_reg;
  reg  [      PORTS-1:0] status_offset_valid_reg;
  reg  [  PORTS*OFW-1:0] status_offset_reg;

  // Cluster stream
  wire [   PORTS*BW-1:0] clu_tap_data;
  wire [      PORTS-1:0] clu_tap_valid;
  wire [      PORTS-1:0] clu_tap_first;
  wire [      PORTS-1:0] clu_present;
  wire [      PORTS-1:0] clu_number_equal;
  wire [      PORTS-1:0] clu_candidate;
  wire [      PORTS-1:0] clu_keep;
  reg  [   PORTS*BW-1:0] clu_beat_data_reg;
  reg  [      PORTS-1:0] clu_included_reg;
  reg  [      PORTS-1:0] clu_present_reg;
  reg  [      PORTS-1:0] clu_missing_reg;
  reg  [   PORTS*CW-1:0] clu_crc_reg;
  wire [   PORTS*CW-1:0] clu_crc_next;
  wire [      PORTS-1:0] clu_crc_wrong;
  reg  [      PORTS-1:0] status_clu_present_reg;
  reg  [      PORTS-1:0] status_clu_excluded_reg;
  reg  [      PORTS-1:0] status_clu_bad_reg;

  genvar p;

  // Delay both streams of each port
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_port
      sfj_merge_rx_delay u_delay (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_data (s_in_data[p*BW+:BW]),
          .s_valid(s_in_valid[p]),
          .s_first(s_in_first[p]),
          .s_delay(s_cfg_delay[p*DLW+:DLW]),
          .m_data (tap_data[p*BW+:BW]),
          .m_valid(tap_valid[p]),
          .m_first(tap_first[p])
      );

      sfj_merge_rx_delay u_clu_delay (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_data (s_clu_data[p*BW+:BW]),
          .s_valid(s_clu_valid[p]),
          .s_first(s_clu_first[p]),
          .s_delay(s_cfg_delay[p*DLW+:DLW]),
          .m_data (clu_tap_data[p*BW+:BW]),
          .m_valid(clu_tap_valid[p]),
          .m_first(clu_tap_first[p])
      );
    end
  endgenerate

  // Start a slot or step through the current one
  // The beat registers double as the slot state. The delayed word seen
  // now is one beat ahead of the beat on the outputs.
  assign present = tap_valid & tap_first;
  assign continuing = beat_valid_reg & (beat_index_reg != BEAT_LAST);
  assign start = (|present) & ~continuing;
  assign view_index = beat_index_reg + 1'b1;
  assign ignored = present & {PORTS{continuing}};
  assign last_beat = beat_valid_reg & (beat_index_reg == BEAT_LAST);

  // Vote on the crossing number
  // The lowest port of each number leads it. A leader loses to another
  // leader with more support, or with equal support and a lower port, and
  // one subtraction of the two supports decides both cases.
  always @* begin : vote
    integer first_port;
    integer second_port;
    reg [SUPPORT_W-1:0] support[0:PORTS-1];
    reg [SUPPORT_W:0] difference;
    for (first_port = 0; first_port < PORTS; first_port = first_port + 1) begin
      support[first_port] = {SUPPORT_W{1'b0}};
      leader[first_port]  = present[first_port];
      for (second_port = 0; second_port < PORTS; second_port = second_port + 1) begin
        same[first_port*PORTS+second_port] = present[first_port] & present[second_port] &
            (tap_data[first_port*BW+:XW] == tap_data[second_port*BW+:XW]);
        support[first_port] = support[first_port] +
            {{(SUPPORT_W - 1) {1'b0}}, same[first_port*PORTS+second_port]};
        if (second_port < first_port && same[first_port*PORTS+second_port]) begin
          leader[first_port] = 1'b0;
        end
      end
    end
    for (first_port = 0; first_port < PORTS; first_port = first_port + 1) begin
      winner[first_port] = leader[first_port];
      for (second_port = 0; second_port < PORTS; second_port = second_port + 1) begin
        if (second_port < first_port) begin
          difference = {1'b0, support[second_port]} - {1'b0, support[first_port]};
          if (leader[second_port] && !difference[SUPPORT_W]) winner[first_port] = 1'b0;
        end else if (second_port > first_port) begin
          difference = {1'b0, support[first_port]} - {1'b0, support[second_port]};
          if (leader[second_port] && difference[SUPPORT_W]) winner[first_port] = 1'b0;
        end
      end
    end
    for (first_port = 0; first_port < PORTS; first_port = first_port + 1) begin
      vote_included[first_port] = 1'b0;
      for (second_port = 0; second_port < PORTS; second_port = second_port + 1) begin
        vote_included[first_port] = vote_included[first_port] |
            (winner[second_port] & same[first_port*PORTS+second_port]);
      end
    end
  end

  // Keep the words of included ports with valid high
  // The reset takes part in the mask, so the beat data read zero in the
  // clock after a reset clock, as they do outside a slot.
  assign keep = {PORTS{rst_n}} & ((vote_included & {PORTS{start}}) |
      (included_reg & tap_valid & {PORTS{continuing}}));

  always @(posedge clk) begin : zero
    integer port;
    for (port = 0; port < PORTS; port = port + 1) begin
      beat_data_reg[port*BW+:BW] <= tap_data[port*BW+:BW] & {BW{keep[port]}};
    end
  end

  // Step the beat registers
  // The index returns to 0 whenever the slot does not continue, which keeps
  // the late start decision out of it.
  always @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_reg <= 1'b0;
      beat_index_reg <= BEAT_FIRST;
      included_reg   <= {PORTS{1'b0}};
      present_reg    <= {PORTS{1'b0}};
    end else begin
      beat_valid_reg <= start | continuing;
      beat_index_reg <= continuing ? view_index : BEAT_FIRST;
      if (start) begin
        included_reg <= vote_included;
        present_reg  <= present;
      end
    end
  end

  // Record the ignored beat 0s and the missing words
  // The offsets clear as the status takes them, so that the start decision
  // does not steer them.
  always @(posedge clk) begin : track
    integer port;
    if (!rst_n) begin
      offset_valid_reg <= {PORTS{1'b0}};
      offset_reg       <= {(PORTS * OFW) {1'b0}};
      missing_reg      <= {PORTS{1'b0}};
    end else begin
      if (last_beat) begin
        offset_valid_reg <= {PORTS{1'b0}};
        offset_reg       <= {(PORTS * OFW) {1'b0}};
      end else begin
        offset_valid_reg <= offset_valid_reg | ignored;
        for (port = 0; port < PORTS; port = port + 1) begin
          if (ignored[port]) offset_reg[port*OFW+:OFW] <= view_index;
        end
      end
      if (continuing) begin
        missing_reg <= ((beat_index_reg == BEAT_FIRST) ? {PORTS{1'b0}} : missing_reg) | ~tap_valid;
      end
    end
  end

  // Take the crossing number and halo flags from beat 0
  // Ports that are not included are zero by now, so an OR over the ports
  // gives the merged number.
  always @(posedge clk) begin : header
    integer port;
    integer lane;
    reg [XW-1:0] number;
    reg [PORTS-1:0] halo;
    if (!rst_n) begin
      xnum_reg <= {XW{1'b0}};
      halo_reg <= {PORTS{1'b0}};
    end else if (beat_valid_reg && beat_index_reg == BEAT_FIRST) begin
      number = {XW{1'b0}};
      halo   = {PORTS{1'b0}};
      for (port = 0; port < PORTS; port = port + 1) begin
        number = number | beat_data_reg[port*BW+:XW];
        for (lane = 1; lane < LANES; lane = lane + 1) begin
          halo[port] = halo[port] | (|(beat_data_reg[port*BW+lane*LW+:LW] & HALO_MASK));
        end
      end
      xnum_reg <= number;
      halo_reg <= halo;
    end
  end

  // Run the CRC of each port over the beats on the outputs
  // The seed is loaded behind beat 11 and while idle, so the next beat 0
  // finds it and no select sits in front of the parity trees.
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_crc
      sfj_merge_crc u_crc (
          .s_state(crc_reg[p*CW+:CW]),
          .s_data (beat_data_reg[p*BW+:BW]),
          .m_state(crc_next[p*CW+:CW])
      );
      assign crc_wrong[p] = (crc_reg[p*CW+:CW] ^ CRC_SEED) != beat_data_reg[p*BW+:CW];
    end
  endgenerate

  assign crc_restart = ~beat_valid_reg | (beat_index_reg == BEAT_LAST);

  always @(posedge clk) begin
    crc_reg <= crc_restart ? {PORTS{CRC_SEED}} : crc_next;
  end

  // Report the slot with its last beat
  always @(posedge clk) begin
    if (!rst_n) begin
      status_valid_reg        <= 1'b0;
      status_present_reg      <= {PORTS{1'b0}};
      status_excluded_reg     <= {PORTS{1'b0}};
      status_bad_reg          <= {PORTS{1'b0}};
      status_halo_reg         <= {PORTS{1'b0}};
      status_xnum_reg         <= {XW{1'b0}};
      status_offset_valid_reg <= {PORTS{1'b0}};
      status_offset_reg       <= {(PORTS * OFW) {1'b0}};
    end else begin
      status_valid_reg <= last_beat;
      if (last_beat) begin
        status_present_reg      <= present_reg;
        status_excluded_reg     <= present_reg & ~included_reg;
        status_bad_reg          <= included_reg & (crc_wrong | missing_reg);
        status_halo_reg         <= halo_reg;
        status_xnum_reg         <= xnum_reg;
        status_offset_valid_reg <= offset_valid_reg;
        status_offset_reg       <= offset_reg;
      end
    end
  end

  // Match each cluster frame with its jet frame
  // The crossing compare runs beside the vote and meets it only in the
  // final AND, so the start decision path does not grow. An included jet
  // frame carries the merged number, so its own number stands in for it.
  assign clu_present = clu_tap_valid & clu_tap_first;

  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_clu_number
      assign clu_number_equal[p] = clu_tap_data[p*BW+:XW] == tap_data[p*BW+:XW];
    end
  endgenerate

  assign clu_candidate = clu_present & clu_number_equal;

  // Keep the cluster words of included frames with valid high
  assign clu_keep = {PORTS{rst_n}} & ((vote_included & clu_candidate & {PORTS{start}}) |
      (clu_included_reg & clu_tap_valid & {PORTS{continuing}}));

  always @(posedge clk) begin : clu_zero
    integer port;
    for (port = 0; port < PORTS; port = port + 1) begin
      clu_beat_data_reg[port*BW+:BW] <= clu_tap_data[port*BW+:BW] & {BW{clu_keep[port]}};
    end
  end

  // Hold the cluster masks for the slot
  always @(posedge clk) begin
    if (!rst_n) begin
      clu_included_reg <= {PORTS{1'b0}};
      clu_present_reg  <= {PORTS{1'b0}};
    end else if (start) begin
      clu_included_reg <= vote_included & clu_candidate;
      clu_present_reg  <= clu_present;
    end
  end

  // Record the missing cluster words of beats 1 to 11
  always @(posedge clk) begin
    if (!rst_n) begin
      clu_missing_reg <= {PORTS{1'b0}};
    end else if (continuing) begin
      clu_missing_reg <= ((beat_index_reg == BEAT_FIRST) ? {PORTS{1'b0}} : clu_missing_reg) |
          ~clu_tap_valid;
    end
  end

  // Run the CRC of each cluster frame beside the jet CRC
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_clu_crc
      sfj_merge_crc u_crc (
          .s_state(clu_crc_reg[p*CW+:CW]),
          .s_data (clu_beat_data_reg[p*BW+:BW]),
          .m_state(clu_crc_next[p*CW+:CW])
      );
      assign clu_crc_wrong[p] = (clu_crc_reg[p*CW+:CW] ^ CRC_SEED) != clu_beat_data_reg[p*BW+:CW];
    end
  endgenerate

  always @(posedge clk) begin
    clu_crc_reg <= crc_restart ? {PORTS{CRC_SEED}} : clu_crc_next;
  end

  // Report the cluster frames with the slot status
  always @(posedge clk) begin
    if (!rst_n) begin
      status_clu_present_reg  <= {PORTS{1'b0}};
      status_clu_excluded_reg <= {PORTS{1'b0}};
      status_clu_bad_reg      <= {PORTS{1'b0}};
    end else if (last_beat) begin
      status_clu_present_reg  <= clu_present_reg;
      status_clu_excluded_reg <= clu_present_reg & ~clu_included_reg;
      status_clu_bad_reg      <= clu_included_reg & (clu_crc_wrong | clu_missing_reg);
    end
  end

  assign m_beat_valid          = beat_valid_reg;
  assign m_beat_index          = beat_index_reg;
  assign m_beat_data           = beat_data_reg;
  assign m_included            = included_reg;
  assign m_status_valid        = status_valid_reg;
  assign m_status_present      = status_present_reg;
  assign m_status_excluded     = status_excluded_reg;
  assign m_status_bad          = status_bad_reg;
  assign m_status_halo         = status_halo_reg;
  assign m_status_xnum         = status_xnum_reg;
  assign m_status_offset_valid = status_offset_valid_reg;
  assign m_status_offset       = status_offset_reg;
  assign m_clu_beat_data       = clu_beat_data_reg;
  assign m_clu_included        = clu_included_reg;
  assign m_status_clu_present  = status_clu_present_reg;
  assign m_status_clu_excluded = status_clu_excluded_reg;
  assign m_status_clu_bad      = status_clu_bad_reg;

endmodule
