// Merger network proof harness
module merge_net_fv #(
    parameter int LIST      = 4,
    parameter int ET_BITS   = 2,
    parameter int PAYLOAD_W = 3,
    parameter int SIDE_W    = 4
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          s_valid,
    input logic                          s_ordered,
    input logic [            SIDE_W-1:0] s_side,
    input logic [4*LIST*(ET_BITS+1)-1:0] s_key,
    input logic [  4*LIST*PAYLOAD_W-1:0] s_payload
);

  localparam int KEY_W = ET_BITS + 1;
  localparam int ENTRIES = 4 * LIST;
  localparam int TAG_W = $clog2(ENTRIES + 1);
  localparam int DATA_W = PAYLOAD_W + TAG_W;
  localparam int ENTRY_W = KEY_W + DATA_W;
  localparam int RECORD_W = KEY_W + PAYLOAD_W;
  localparam int LAG = 2 * (1 + $clog2(LIST));

  // Take the key of an entry as the unit does
  // The top bit is the valid bit, and an empty entry has key 0 whatever
  // its other bits hold.
  function automatic logic [KEY_W-1:0] key_of(input logic [KEY_W-1:0] key);
    return key[KEY_W-1] ? key : '0;
  endfunction

  // Build the entries of every set
  // The free payload sits right above the key, where the unit keeps its data
  // bits, and a tag of the entry number plus one sits above it, so that the
  // checks below can follow equal keys. A set whose s_ordered is low may
  // hold its lists in any order, as an unsorted instance list does.
  logic [ ENTRIES*ENTRY_W-1:0] s_entry;
  logic [ENTRIES*RECORD_W-1:0] s_record;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      s_record[e*RECORD_W+:RECORD_W] = {s_payload[e*PAYLOAD_W+:PAYLOAD_W], s_key[e*KEY_W+:KEY_W]};
      s_entry[e*ENTRY_W+:ENTRY_W] = {TAG_W'(e + 1), s_record[e*RECORD_W+:RECORD_W]};
      if (s_ordered && ((e % LIST) != 0)) begin
        assume (key_of(s_key[(e-1)*KEY_W+:KEY_W]) >= key_of(s_key[e*KEY_W+:KEY_W]));
      end
    end
  end

  logic                    m_valid;
  logic [      SIDE_W-1:0] m_side;
  logic [LIST*ENTRY_W-1:0] m_entry;

  sfj_merge_net #(
      .LIST       (LIST),
      .KEY_W      (KEY_W),
      .DATA_W     (DATA_W),
      .SIDE_W     (SIDE_W),
      .CLEAR_EMPTY(1)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_side (s_side),
      .s_entry(s_entry),
      .m_valid(m_valid),
      .m_side (m_side),
      .m_entry(m_entry)
  );

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Delay every set by the network latency
  // The lines shift in every clock, valid or not, so the checks below hold
  // each output against the one set that entered LAG clocks before it.
  logic [ENTRIES*RECORD_W-1:0] record_line     [LAG];
  logic [          SIDE_W-1:0] side_line       [LAG];
  logic [             LAG-1:0] valid_line = '0;
  logic [             LAG-1:0] ordered_line;
  logic [                 3:0] filled = '0;

  always_ff @(posedge clk) begin
    record_line[0] <= s_record;
    side_line[0]   <= s_side;
    for (int i = 1; i < LAG; i++) begin
      record_line[i] <= record_line[i-1];
      side_line[i]   <= side_line[i-1];
    end
    valid_line   <= rst_n ? {valid_line[LAG-2:0], s_valid} : '0;
    ordered_line <= {ordered_line[LAG-2:0], s_ordered};
    if (filled < 4'(LAG)) filled <= filled + 4'd1;
  end

  wire [ENTRIES*RECORD_W-1:0] in_record = record_line[LAG-1];
  wire                        in_ordered = ordered_line[LAG-1];
  wire                        ready = filled == 4'(LAG);

  // Check the valid and side bits
  always_comb begin
    if (started) assert (m_valid == valid_line[LAG-1]);
    if (ready) assert (m_side == side_line[LAG-1]);
  end

  // Check the merged list
  for (genvar j = 0; j < LIST; j++) begin : g_out
    wire [   KEY_W-1:0] key = m_entry[j*ENTRY_W+:KEY_W];
    wire [RECORD_W-1:0] record = m_entry[j*ENTRY_W+:RECORD_W];
    wire [   TAG_W-1:0] tag = m_entry[j*ENTRY_W+RECORD_W+:TAG_W];

    always_comb begin
      if (ready) begin
        // Sorted, greatest key first
        if (j > 0) begin
          if (in_ordered) assert (m_entry[(j-1)*ENTRY_W+:KEY_W] >= key);
        end

        // An input entry of the same set with its own key and payload
        if (key[KEY_W-1]) begin
          assert ((tag != '0) && (tag <= TAG_W'(ENTRIES)));
          if ((tag != '0) && (tag <= TAG_W'(ENTRIES))) begin
            assert (record == in_record[(tag-1)*RECORD_W+:RECORD_W]);
          end
        end else begin
          assert (m_entry[j*ENTRY_W+:ENTRY_W] == '0);
        end

        // Listed once
        for (int other = j + 1; other < LIST; other++) begin
          if (key[KEY_W-1]) assert (tag != m_entry[other*ENTRY_W+RECORD_W+:TAG_W]);
        end
      end
    end
  end

  // No input entry that beats a listed one is left out
  for (genvar e = 0; e < ENTRIES; e++) begin : g_in
    logic listed;

    always_comb begin
      listed = 1'b0;
      for (int j = 0; j < LIST; j++) begin
        if (m_entry[j*ENTRY_W+RECORD_W+:TAG_W] == TAG_W'(e + 1)) listed = 1'b1;
      end
      if (ready && in_ordered) begin
        for (int j = 0; j < LIST; j++) begin
          if (key_of(in_record[e*RECORD_W+:KEY_W]) > m_entry[j*ENTRY_W+:KEY_W]) assert (listed);
        end
      end
    end
  end

  // Reach the five sets of a slot back to back
  // The side values name jet sizes 0, 1 and 2 and the e/γ and τ sets as the
  // sort unit does (bit 2 for a cluster set, the size or the list below
  // it), in the order that it feeds them, though any five values would do.
  // Every valid entry of a cluster set carries the third payload bit, which
  // the jet sets leave clear, and an idle clock comes before and after the
  // five. The shape must be seen at the input and again exactly LAG clocks
  // later at the output, so the cover cannot be reached when the network
  // shifts the side bits or the entries of one set against another.
  localparam int SETS = 5;

  function automatic logic [SIDE_W-1:0] scheduled_side(input logic [2:0] set);
    case (set)
      3'd0: return SIDE_W'(0);
      3'd1: return SIDE_W'(4);
      3'd2: return SIDE_W'(1);
      3'd3: return SIDE_W'(5);
      default: return SIDE_W'(2);
    endcase
  endfunction

  function automatic logic cluster_set(input logic [2:0] set);
    return (set == 3'd1) || (set == 3'd3);
  endfunction

  // Follow the schedule at the input
  logic [2:0] sets_sent = '0;
  logic idle_sent = 1'b0;
  logic [LAG-1:0] sent_line = '0;
  logic send_matches;
  logic sent;
  wire sent_cluster = cluster_set(sets_sent);

  always_comb begin
    send_matches = started && rst_n && s_valid && s_ordered && s_key[KEY_W-1] &&
        (s_side == scheduled_side(sets_sent));
    for (int e = 0; e < ENTRIES; e++) begin
      if (s_key[e*KEY_W+KEY_W-1] && (s_payload[e*PAYLOAD_W+PAYLOAD_W-1] != sent_cluster)) begin
        send_matches = 1'b0;
      end
    end
    sent = started && rst_n && !s_valid && (sets_sent == 3'(SETS));
  end

  always_ff @(posedge clk) begin
    idle_sent <= started && rst_n && !s_valid;
    sent_line <= {sent_line[LAG-2:0], sent};
    if (send_matches && (sets_sent < 3'(SETS)) && ((sets_sent != '0) || idle_sent)) begin
      sets_sent <= sets_sent + 3'd1;
    end else begin
      sets_sent <= '0;
    end
  end

  // Follow the schedule at the output
  logic [2:0] sets_seen = '0;
  logic idle_seen = 1'b0;
  logic seen_matches;
  wire seen_cluster = cluster_set(sets_seen);

  always_comb begin
    seen_matches = ready && m_valid && in_ordered && m_entry[KEY_W-1] &&
        (m_side == scheduled_side(sets_seen));
    for (int j = 0; j < LIST; j++) begin
      if (m_entry[j*ENTRY_W+KEY_W-1] && (m_entry[j*ENTRY_W+RECORD_W-1] != seen_cluster)) begin
        seen_matches = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    idle_seen <= ready && !m_valid;
    if (seen_matches && (sets_seen < 3'(SETS)) && ((sets_seen != '0) || idle_seen)) begin
      sets_seen <= sets_seen + 3'd1;
    end else begin
      sets_seen <= '0;
    end
  end

  always_comb begin
    cover (ready && !m_valid && (sets_seen == 3'(SETS)) && sent_line[LAG-1]);
  end

endmodule
