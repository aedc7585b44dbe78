// Merger network proof harness
module merge_net_fv #(
    parameter int LIST    = 4,
    parameter int ET_BITS = 2
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          s_valid,
    input logic                          s_side,
    input logic [4*LIST*(ET_BITS+1)-1:0] s_key
);

  localparam int KEY_W = ET_BITS + 1;
  localparam int ENTRIES = 4 * LIST;
  localparam int TAG_W = $clog2(ENTRIES + 1);
  localparam int ENTRY_W = KEY_W + TAG_W;
  localparam int LAG = 2 * (1 + $clog2(LIST));

  // Take the key of an entry as the unit does
  // The top bit is the valid bit, and an empty entry has key 0 whatever
  // its other bits hold.
  function automatic logic [KEY_W-1:0] key_of(input logic [KEY_W-1:0] key);
    return key[KEY_W-1] ? key : '0;
  endfunction

  // Tag every input entry with its number plus one
  // The keys are free apart from the order of each list, and the tags tell
  // equal keys apart, so the checks below follow each entry.
  logic [ENTRIES*ENTRY_W-1:0] s_entry;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      s_entry[e*ENTRY_W+:ENTRY_W] = {TAG_W'(e + 1), s_key[e*KEY_W+:KEY_W]};
      if ((e % LIST) != 0) begin
        assume (key_of(s_key[(e-1)*KEY_W+:KEY_W]) >= key_of(s_key[e*KEY_W+:KEY_W]));
      end
    end
  end

  logic                    m_valid;
  logic                    m_side;
  logic [LIST*ENTRY_W-1:0] m_entry;

  sfj_merge_net #(
      .LIST(LIST),
      .KEY_W(KEY_W),
      .DATA_W(TAG_W),
      .SIDE_W(1),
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

  // Delay the inputs by the network latency
  logic [ENTRIES*KEY_W-1:0] key_line        [LAG];
  logic [          LAG-1:0] valid_line = '0;
  logic [          LAG-1:0] side_line;
  logic [              3:0] filled = '0;

  always_ff @(posedge clk) begin
    key_line[0] <= s_key;
    for (int i = 1; i < LAG; i++) key_line[i] <= key_line[i-1];
    valid_line <= rst_n ? {valid_line[LAG-2:0], s_valid} : '0;
    side_line  <= {side_line[LAG-2:0], s_side};
    if (filled < 4'(LAG)) filled <= filled + 4'd1;
  end

  wire [ENTRIES*KEY_W-1:0] in_key = key_line[LAG-1];
  wire                     ready = filled == 4'(LAG);

  // Check the valid and side bits
  always_comb begin
    if (started) assert (m_valid == valid_line[LAG-1]);
    if (ready) assert (m_side == side_line[LAG-1]);
  end

  // Check the merged list
  for (genvar j = 0; j < LIST; j++) begin : g_out
    wire [KEY_W-1:0] key = m_entry[j*ENTRY_W+:KEY_W];
    wire [TAG_W-1:0] tag = m_entry[j*ENTRY_W+KEY_W+:TAG_W];

    always_comb begin
      if (ready) begin
        // Sorted, greatest key first
        if (j > 0) assert (m_entry[(j-1)*ENTRY_W+:KEY_W] >= key);

        // An input entry with its own key, or an empty entry of zeros
        if (key[KEY_W-1]) begin
          assert ((tag != '0) && (tag <= TAG_W'(ENTRIES)));
          if ((tag != '0) && (tag <= TAG_W'(ENTRIES))) begin
            assert (key == in_key[(tag-1)*KEY_W+:KEY_W]);
          end
        end else begin
          assert ((key == '0) && (tag == '0));
        end

        // Listed once
        for (int other = j + 1; other < LIST; other++) begin
          if (key[KEY_W-1]) assert (tag != m_entry[other*ENTRY_W+KEY_W+:TAG_W]);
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
        if (m_entry[j*ENTRY_W+KEY_W+:TAG_W] == TAG_W'(e + 1)) listed = 1'b1;
      end
      if (ready) begin
        for (int j = 0; j < LIST; j++) begin
          if (key_of(in_key[e*KEY_W+:KEY_W]) > m_entry[j*ENTRY_W+:KEY_W]) assert (listed);
        end
      end
    end
  end

endmodule
