// Local maxima proof properties
`include "sfj_defs.vh"

module sfj_lmax_proof_chk (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [                `SFJ_TOK_W-1:0] s_tok,
    input logic [`SFJ_SIZES*`SFJ_GROUP_CORE-1:0] m_cand
);

  // Hold off checks in the last clock of a reset
  // disable iff reads rst_n after the clock edge, so an attempt that starts
  // in the last reset clock would see state that the reset has just cleared.
  logic rst_n_past;
  always_ff @(posedge clk) rst_n_past <= rst_n;

  localparam int XNUM_W = `SFJ_XNUM_W;
  localparam int TAG_W = 1 + 4 + XNUM_W;
  localparam int SIZES = `SFJ_SIZES;
  localparam int CORE = `SFJ_GROUP_CORE;
  localparam int COLS = `SFJ_CORE_COLS;
  localparam int ROWS = `SFJ_GROUP_ROWS;
  localparam int REACH = 2;
  localparam int TAIL = REACH * COLS;
  localparam int LAG = `SFJ_LAT_LMAX + 1;

  // Delay gvalid, group and crossing number of the input tokens
  // A group entering in clock t leaves in t+3, so the output of clock t
  // belongs to the token at the input in t-3. Reset clears the line.
  wire [TAG_W-1:0] tag = {s_tok[`SFJ_TOK_GVALID], s_tok[`SFJ_TOK_GROUP], s_tok[`SFJ_TOK_XNUM]};
  logic [TAG_W-1:0] tag_line[LAG+1];

  always_ff @(posedge clk) begin
    tag_line[0] <= rst_n ? tag : '0;
    for (int i = 1; i <= LAG; i++) tag_line[i] <= rst_n ? tag_line[i-1] : '0;
  end

  // Link group j+1 to group j of the same crossing
  function automatic logic follows(input logic [TAG_W-1:0] later, input logic [TAG_W-1:0] earlier);
    return later[TAG_W-1] && earlier[TAG_W-1] && (later[XNUM_W-1:0] == earlier[XNUM_W-1:0]) &&
        (later[XNUM_W+:4] == earlier[XNUM_W+:4] + 4'd1);
  endfunction

  wire linked = follows(tag_line[LAG-1], tag_line[LAG]);

  // Check each size
  for (genvar s = 0; s < SIZES; s++) begin : g_size
    wire [CORE-1:0] cand = m_cand[s*CORE+:CORE];
    logic [CORE-1:0] cand_last;
    logic [CORE-1:0] crowded;
    logic [TAIL-1:0] crowded_across;

    always_ff @(posedge clk) cand_last <= cand;

    // Find candidates of one group within 2 rows and 2 columns
    for (genvar a = 0; a < CORE; a++) begin : g_within
      logic [CORE-1:0] near;
      for (genvar b = 0; b < CORE; b++) begin : g_other
        localparam int ROW_STEP = b / COLS - a / COLS;
        localparam int COL_STEP = b % COLS - a % COLS;
        if ((b > a) && (ROW_STEP <= REACH) && (COL_STEP <= REACH) && (COL_STEP >= -REACH)) begin : g_near
          assign near[b] = cand[b];
        end else begin : g_far
          assign near[b] = 1'b0;
        end
      end
      assign crowded[a] = cand[a] && (near != '0);
    end

    // Find candidates within 2 rows and 2 columns across a group boundary
    for (genvar a = 0; a < TAIL; a++) begin : g_across
      logic [TAIL-1:0] near;
      for (genvar b = 0; b < TAIL; b++) begin : g_other
        localparam int ROW_STEP = b / COLS + ROWS - (a / COLS + ROWS - REACH);
        localparam int COL_STEP = b % COLS - a % COLS;
        if ((ROW_STEP <= REACH) && (COL_STEP <= REACH) && (COL_STEP >= -REACH)) begin : g_near
          assign near[b] = cand[b];
        end else begin : g_far
          assign near[b] = 1'b0;
        end
      end
      assign crowded_across[a] = cand_last[(ROWS-REACH)*COLS+a] && (near != '0);
    end

    a_proof_spaced :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) crowded == '0);

    a_proof_spaced_across :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) linked |-> (crowded_across == '0));
  end

endmodule

bind sfj_lmax sfj_lmax_proof_chk u_sfj_lmax_proof_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .s_tok (s_tok),
    .m_cand(m_cand)
);
