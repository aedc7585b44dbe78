// Row buffer selection proof harness
`include "sfj_defs.vh"

module lbuf_rows_fv (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic [                   `SFJ_TOK_W-1:0] s_tok,
    input logic [ `SFJ_GROUP_TOWERS*`SFJ_SUM_W-1:0] s_sum,
    input logic [ `SFJ_GROUP_TOWERS*`SFJ_CNT_W-1:0] s_nsat,
    input logic [ `SFJ_GROUP_TOWERS*`SFJ_CNT_W-1:0] s_nbad,
    input logic [ `SFJ_GROUP_WINDOWS*`SFJ_ET_W-1:0] s_center_et,
    input logic [`SFJ_SIZES*`SFJ_GROUP_WINDOWS-1:0] s_seed,
    input logic [               `SFJ_HEIGHTS_W-1:0] s_cfg_height,
    input logic [                              5:0] watch
);

  localparam int XNUM_W = `SFJ_XNUM_W;
  localparam int SIZES = `SFJ_SIZES;
  localparam int ROWS = `SFJ_ROWS;
  localparam int COLS = `SFJ_COLS;
  localparam int GROUP_ROWS = `SFJ_GROUP_ROWS;
  localparam int WIN_COLS = `SFJ_WIN_COLS;
  localparam int WINDOWS = `SFJ_GROUP_WINDOWS;
  localparam int SUM_W = `SFJ_SUM_W;
  localparam int CNT_W = `SFJ_CNT_W;
  localparam int ET_W = `SFJ_ET_W;
  localparam int HEIGHT_W = `SFJ_HEIGHT_W;
  localparam int TABLE_W = SUM_W + 2 * CNT_W;
  localparam int ROW_W = COLS * TABLE_W;
  localparam int CENTER_ROW_W = WIN_COLS * ET_W;
  localparam int SEED_ROW_W = SIZES * WIN_COLS;
  localparam int SELECT_W = SIZES * GROUP_ROWS * COLS;

  wire [`SFJ_TOK_W-1:0] m_tok;
  wire [SELECT_W*SUM_W-1:0] m_bot_sum;
  wire [SELECT_W*SUM_W-1:0] m_top_sum;
  wire [SELECT_W*CNT_W-1:0] m_bot_nsat;
  wire [SELECT_W*CNT_W-1:0] m_top_nsat;
  wire [SELECT_W*CNT_W-1:0] m_bot_nbad;
  wire [SELECT_W*CNT_W-1:0] m_top_nbad;
  wire [WINDOWS*ET_W-1:0] m_center_et;
  wire [SIZES*WINDOWS-1:0] m_seed;

  sfj_lbuf dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_tok       (s_tok),
      .s_sum       (s_sum),
      .s_nsat      (s_nsat),
      .s_nbad      (s_nbad),
      .s_center_et (s_center_et),
      .s_seed      (s_seed),
      .s_cfg_height(s_cfg_height),
      .m_tok       (m_tok),
      .m_bot_sum   (m_bot_sum),
      .m_top_sum   (m_top_sum),
      .m_bot_nsat  (m_bot_nsat),
      .m_top_nsat  (m_top_nsat),
      .m_bot_nbad  (m_bot_nbad),
      .m_top_nbad  (m_top_nbad),
      .m_center_et (m_center_et),
      .m_seed      (m_seed)
  );

  // Follow the timing frame at the unit input
  // A crossing is 12 tokens in consecutive clocks with slots 0 to 11 and
  // one crossing number, and slots 0 to 9 carry row groups 0 to 9. Between
  // crossings any number of clocks carry no valid token. After a reset the
  // next valid token starts a crossing.
  wire valid = s_tok[`SFJ_TOK_VALID];
  wire first = s_tok[`SFJ_TOK_FIRST];
  wire gvalid = s_tok[`SFJ_TOK_GVALID];
  wire [3:0] slot = s_tok[`SFJ_TOK_SLOT];
  wire [3:0] group = s_tok[`SFJ_TOK_GROUP];
  wire [XNUM_W-1:0] xnum = s_tok[`SFJ_TOK_XNUM];

  logic in_crossing = 1'b0;
  logic [3:0] next_slot = 4'd0;
  logic [XNUM_W-1:0] crossing_xnum = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_crossing <= 1'b0;
    end else if (valid) begin
      in_crossing   <= slot != 4'd11;
      next_slot     <= slot + 4'd1;
      crossing_xnum <= xnum;
    end
  end

  always_comb begin
    if (rst_n) begin
      if (in_crossing) begin
        assume (valid && !first && (slot == next_slot) && (xnum == crossing_xnum));
      end else if (valid) begin
        assume (first && (slot == 4'd0));
      end
      if (valid) begin
        assume (gvalid == (slot <= 4'd9));
        if (gvalid) assume (group == slot);
      end else begin
        assume (!gvalid);
      end
    end
  end

  // Offer legal heights only, as the register block does
  for (genvar size = 0; size < SIZES; size++) begin : g_legal
    wire [HEIGHT_W-1:0] offered = s_cfg_height[size*HEIGHT_W+:HEIGHT_W];
    always_comb begin
      assume ((int'(offered) >= `SFJ_HALF(size)) && (int'(offered) <= `SFJ_HEIGHT_MAX));
    end
  end

  // Keep the active heights of the crossing
  logic [`SFJ_HEIGHTS_W-1:0] heights;

  always_ff @(posedge clk) begin
    if (!rst_n) heights <= `SFJ_HEIGHTS_RESET;
    else if (valid && first && s_tok[`SFJ_TOK_SWAP]) heights <= s_cfg_height;
  end

  // Watch one row of the sector, any row, fixed for the trace
  // The row is recorded when it arrives and is known until the next
  // crossing starts, so a row of another crossing is never known. A design
  // that selects any other row is caught on the watched row, because the
  // data of every row are free.
  logic [5:0] watch_past;
  logic first_step = 1'b1;

  always_ff @(posedge clk) begin
    watch_past <= watch;
    first_step <= 1'b0;
  end

  always_comb begin
    assume (int'(watch) < ROWS);
    if (!first_step) assume (watch == watch_past);
  end

  wire [3:0] watch_group = watch[5:2];
  wire [1:0] watch_k = watch[1:0];
  logic [ROW_W-1:0] table_row;
  logic [CENTER_ROW_W-1:0] center_row;
  logic [SEED_ROW_W-1:0] seed_row;
  logic known;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      known <= 1'b0;
    end else if (valid && gvalid && (group == watch_group)) begin
      known <= 1'b1;
    end else if (valid && first) begin
      known <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (valid && gvalid && (group == watch_group)) begin
      for (int col = 0; col < COLS; col++) begin
        table_row[col*TABLE_W+:TABLE_W] <= {
          s_nbad[(int'(watch_k)*COLS+col)*CNT_W+:CNT_W],
          s_nsat[(int'(watch_k)*COLS+col)*CNT_W+:CNT_W],
          s_sum[(int'(watch_k)*COLS+col)*SUM_W+:SUM_W]
        };
      end
      center_row <= s_center_et[int'(watch_k)*CENTER_ROW_W+:CENTER_ROW_W];
      for (int size = 0; size < SIZES; size++) begin
        seed_row[size*WIN_COLS+:WIN_COLS] <= s_seed[size*WINDOWS+int'(watch_k)*WIN_COLS+:WIN_COLS];
      end
    end
  end

  // Delay the input token by the unit's clock
  logic [`SFJ_TOK_W-1:0] tok_past;

  always_ff @(posedge clk) begin
    tok_past <= rst_n ? s_tok : '0;
  end

  // Start checking after the first reset
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) started <= 1'b1;
  end

  // Check the token: slot s carries window group s-2
  wire out_valid = m_tok[`SFJ_TOK_VALID];
  wire out_gvalid = m_tok[`SFJ_TOK_GVALID];
  wire [3:0] out_slot = m_tok[`SFJ_TOK_SLOT];
  wire [3:0] out_group = m_tok[`SFJ_TOK_GROUP];
  int group_number;
  assign group_number = (out_group == 4'hF) ? -1 : int'(out_group);
  localparam logic [`SFJ_TOK_W-1:0] REWRITTEN = {{(`SFJ_TOK_W - 12) {1'b0}}, 4'hF, 4'h0, 4'h8};

  always_comb begin
    if (started && rst_n) begin
      assert ((m_tok & ~REWRITTEN) == (tok_past & ~REWRITTEN));
      assert (out_gvalid == (out_valid && (out_slot != 4'd0)));
      if (out_gvalid) assert (out_group == out_slot - 4'd2);
    end
  end

  // Check the selected rows against the recorded crossing
  for (genvar size = 0; size < SIZES; size++) begin : g_size
    wire [HEIGHT_W-1:0] height = heights[size*HEIGHT_W+:HEIGHT_W];

    for (genvar k = 0; k < GROUP_ROWS; k++) begin : g_row
      localparam int OUT = (size * GROUP_ROWS + k) * COLS;
      int centre;
      int bottom;
      int top;
      logic [ROW_W-1:0] bot_seen;
      logic [ROW_W-1:0] top_seen;

      always_comb begin
        centre = GROUP_ROWS * group_number + 2 + k;
        bottom = centre + int'(height);
        if (bottom > ROWS - 1) bottom = ROWS - 1;
        top = centre - int'(height);
        if (top < 0) top = 0;
        top = top - 1;
        for (int col = 0; col < COLS; col++) begin
          bot_seen[col*TABLE_W+:TABLE_W] = {
            m_bot_nbad[(OUT+col)*CNT_W+:CNT_W],
            m_bot_nsat[(OUT+col)*CNT_W+:CNT_W],
            m_bot_sum[(OUT+col)*SUM_W+:SUM_W]
          };
          top_seen[col*TABLE_W+:TABLE_W] = {
            m_top_nbad[(OUT+col)*CNT_W+:CNT_W],
            m_top_nsat[(OUT+col)*CNT_W+:CNT_W],
            m_top_sum[(OUT+col)*SUM_W+:SUM_W]
          };
        end
      end

      always_comb begin
        if (started && rst_n && out_gvalid) begin
          if (bottom == int'(watch)) assert (known && (bot_seen == table_row));
          if (top < 0)
            assert (top_seen == '0);
            else if (top == int'(watch)) assert (known && (top_seen == table_row));
        end
      end
    end
  end

  // Check central towers and seeds of the window group
  for (genvar k = 0; k < GROUP_ROWS; k++) begin : g_centre
    int   centre;
    logic in_sector;

    always_comb begin
      centre = GROUP_ROWS * group_number + 2 + k;
      in_sector = (centre >= 0) && (centre < ROWS);
    end

    always_comb begin
      if (started && rst_n && out_gvalid) begin
        if (centre == int'(watch)) begin
          assert (known && (m_center_et[k*CENTER_ROW_W+:CENTER_ROW_W] == center_row));
        end else if (!in_sector) begin
          assert (m_center_et[k*CENTER_ROW_W+:CENTER_ROW_W] == '0);
        end
        for (int size = 0; size < SIZES; size++) begin
          if (centre == int'(watch)) begin
            assert (m_seed[size*WINDOWS+k*WIN_COLS+:WIN_COLS] == seed_row[size*WIN_COLS+:WIN_COLS]);
          end else if (!in_sector) begin
            assert (m_seed[size*WINDOWS+k*WIN_COLS+:WIN_COLS] == '0);
          end
        end
      end
    end
  end

  // Check that the unit holds the same heights
  always_comb begin
    if (started && rst_n) assert (dut.height_reg == heights);
  end

endmodule
