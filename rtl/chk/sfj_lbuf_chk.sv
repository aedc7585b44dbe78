// Table row buffer checker
`include "sfj_defs.vh"

module sfj_lbuf_chk (
    input logic                                                       clk,
    input logic                                                       rst_n,
    input logic [                                     `SFJ_TOK_W-1:0] s_tok,
    input logic [                   `SFJ_GROUP_TOWERS*`SFJ_SUM_W-1:0] s_sum,
    input logic [                   `SFJ_GROUP_TOWERS*`SFJ_CNT_W-1:0] s_nsat,
    input logic [                   `SFJ_GROUP_TOWERS*`SFJ_CNT_W-1:0] s_nbad,
    input logic [                   `SFJ_GROUP_WINDOWS*`SFJ_ET_W-1:0] s_center_et,
    input logic [                  `SFJ_SIZES*`SFJ_GROUP_WINDOWS-1:0] s_seed,
    input logic [                                 `SFJ_HEIGHTS_W-1:0] s_cfg_height,
    input logic [                                 `SFJ_HEIGHTS_W-1:0] height,
    input logic [                                     `SFJ_TOK_W-1:0] m_tok,
    input logic [`SFJ_SIZES*`SFJ_GROUP_ROWS*`SFJ_COLS*`SFJ_SUM_W-1:0] m_bot_sum,
    input logic [`SFJ_SIZES*`SFJ_GROUP_ROWS*`SFJ_COLS*`SFJ_SUM_W-1:0] m_top_sum,
    input logic [`SFJ_SIZES*`SFJ_GROUP_ROWS*`SFJ_COLS*`SFJ_CNT_W-1:0] m_bot_nsat,
    input logic [`SFJ_SIZES*`SFJ_GROUP_ROWS*`SFJ_COLS*`SFJ_CNT_W-1:0] m_top_nsat,
    input logic [`SFJ_SIZES*`SFJ_GROUP_ROWS*`SFJ_COLS*`SFJ_CNT_W-1:0] m_bot_nbad,
    input logic [`SFJ_SIZES*`SFJ_GROUP_ROWS*`SFJ_COLS*`SFJ_CNT_W-1:0] m_top_nbad,
    input logic [                   `SFJ_GROUP_WINDOWS*`SFJ_ET_W-1:0] m_center_et,
    input logic [                  `SFJ_SIZES*`SFJ_GROUP_WINDOWS-1:0] m_seed
);

  // Hold off checks in the last clock of a reset
  // disable iff reads rst_n after the clock edge, so an attempt that starts
  // in the last reset clock would see state that the reset has just cleared.
  logic rst_n_past;
  always_ff @(posedge clk) rst_n_past <= rst_n;

  localparam int COLS = `SFJ_COLS;
  localparam int ROWS = `SFJ_GROUP_ROWS;
  localparam int SECTOR_ROWS = `SFJ_ROWS;
  localparam int SIZES = `SFJ_SIZES;
  localparam int WINDOWS = `SFJ_GROUP_WINDOWS;
  localparam int WIN_COLS = `SFJ_WIN_COLS;
  localparam int SUM_W = `SFJ_SUM_W;
  localparam int CNT_W = `SFJ_CNT_W;
  localparam int ET_W = `SFJ_ET_W;
  localparam int HEIGHT_W = `SFJ_HEIGHT_W;
  localparam int SUM_ROW_W = COLS * SUM_W;
  localparam int CNT_ROW_W = COLS * CNT_W;
  localparam int CENTER_ROW_W = WIN_COLS * ET_W;
  localparam logic [3:0] LAST_SLOT = 4'(`SFJ_BEATS - 1);
  localparam logic [3:0] GROUPS = 4'(`SFJ_GROUPS);
  localparam logic [`SFJ_TOK_W-1:0] REWRITTEN = {{(`SFJ_TOK_W - 12) {1'b0}}, 4'hF, 4'h0, 4'h8};

  wire valid = m_tok[`SFJ_TOK_VALID];
  wire group_valid = m_tok[`SFJ_TOK_GVALID];
  wire [3:0] slot = m_tok[`SFJ_TOK_SLOT];
  wire [3:0] group = m_tok[`SFJ_TOK_GROUP];
  wire in_valid = s_tok[`SFJ_TOK_VALID];
  wire in_group_valid = s_tok[`SFJ_TOK_GVALID];
  wire [3:0] in_slot = s_tok[`SFJ_TOK_SLOT];
  wire [3:0] in_group = s_tok[`SFJ_TOK_GROUP];
  wire height_load = in_valid && s_tok[`SFJ_TOK_FIRST] && s_tok[`SFJ_TOK_SWAP];

  // Remember the previous clock
  logic settled_reg;
  logic [`SFJ_TOK_W-1:0] s_tok_reg;
  logic valid_reg;
  logic group_valid_reg;
  logic [3:0] slot_reg;
  logic [3:0] group_reg;
  logic [`SFJ_HEIGHTS_W-1:0] height_reg;
  logic height_load_reg;
  always_ff @(posedge clk) begin
    settled_reg     <= rst_n;
    s_tok_reg       <= s_tok;
    valid_reg       <= valid;
    group_valid_reg <= group_valid;
    slot_reg        <= slot;
    group_reg       <= group;
    height_reg      <= height;
    height_load_reg <= height_load;
  end

  // Keep an own copy of the active heights
  logic [`SFJ_HEIGHTS_W-1:0] heights;
  always_ff @(posedge clk) begin
    if (!rst_n) heights <= `SFJ_HEIGHTS_RESET;
    else if (height_load) heights <= s_cfg_height;
  end

  // Record the rows of the crossing as they arrive
  // A row is known from its arrival until the next crossing starts, so a
  // row of another crossing never matches.
  logic [SUM_ROW_W-1:0] sum_rows[SECTOR_ROWS];
  logic [CNT_ROW_W-1:0] nsat_rows[SECTOR_ROWS];
  logic [CNT_ROW_W-1:0] nbad_rows[SECTOR_ROWS];
  logic [CENTER_ROW_W-1:0] center_rows[SECTOR_ROWS];
  logic [SIZES*WIN_COLS-1:0] seed_rows[SECTOR_ROWS];
  logic [SECTOR_ROWS-1:0] known;
  wire in_take = in_valid && in_group_valid && (in_group < GROUPS);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      known <= '0;
    end else if (in_take) begin
      known <= ((in_slot == 4'd0) ? '0 : known) | (SECTOR_ROWS'(4'hF) << (ROWS * int'(in_group)));
    end else if (in_valid && s_tok[`SFJ_TOK_FIRST]) begin
      known <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (in_take) begin
      for (int k = 0; k < ROWS; k++) begin
        sum_rows[ROWS*int'(in_group)+k]    <= s_sum[k*SUM_ROW_W+:SUM_ROW_W];
        nsat_rows[ROWS*int'(in_group)+k]   <= s_nsat[k*CNT_ROW_W+:CNT_ROW_W];
        nbad_rows[ROWS*int'(in_group)+k]   <= s_nbad[k*CNT_ROW_W+:CNT_ROW_W];
        center_rows[ROWS*int'(in_group)+k] <= s_center_et[k*CENTER_ROW_W+:CENTER_ROW_W];
        for (int size = 0; size < SIZES; size++) begin
          seed_rows[ROWS*int'(in_group)+k][size*WIN_COLS+:WIN_COLS] <=
              s_seed[size*WINDOWS+k*WIN_COLS+:WIN_COLS];
        end
      end
    end
  end

  // Name the slot rules
  wire token_kept = (m_tok & ~REWRITTEN) == (s_tok_reg & ~REWRITTEN);
  wire slot_step = valid && slot == slot_reg + 4'd1;
  wire slot_restart = !valid || slot == 4'd0;
  wire slot_bounded = !valid || slot <= LAST_SLOT;
  wire first_at_zero = !valid || m_tok[`SFJ_TOK_FIRST] == (slot == 4'd0);
  wire group_behind_slot = group_valid == (valid && slot >= 4'd1) &&
      (!group_valid || group + 4'd2 == slot);
  wire group_step = group_valid && group == group_reg + 4'd1;
  wire in_group_is_slot = !in_valid ||
      (in_group_valid == (in_slot < GROUPS) && (!in_group_valid || in_group == in_slot));

  // Find heights outside their size's range
  logic heights_legal;
  always_comb begin
    heights_legal = 1'b1;
    for (int size = 0; size < SIZES; size++) begin
      if ((int'(height[size*HEIGHT_W+:HEIGHT_W]) <
          `SFJ_HALF(size)
          ) || (int'(height[size*HEIGHT_W+:HEIGHT_W]) > `SFJ_HEIGHT_MAX)) begin
        heights_legal = 1'b0;
      end
    end
  end

  // Compare the selected rows with rows min(c+H, 39) and max(c-H, 0)-1
  logic rows_selected;
  logic centres_regrouped;
  always_comb begin
    int centre;
    int bottom;
    int top;
    int at;
    int reach;
    rows_selected = 1'b1;
    centres_regrouped = 1'b1;
    for (int size = 0; size < SIZES; size++) begin
      reach = int'(heights[size*HEIGHT_W+:HEIGHT_W]);
      for (int k = 0; k < ROWS; k++) begin
        centre = ROWS * ((group == 4'hF) ? -1 : int'(group)) + 2 + k;
        bottom = (centre + reach > SECTOR_ROWS - 1) ? SECTOR_ROWS - 1 : centre + reach;
        top = ((centre - reach < 0) ? 0 : centre - reach) - 1;
        at = size * ROWS + k;
        if (!known[bottom] ||
            m_bot_sum[at*SUM_ROW_W+:SUM_ROW_W] != sum_rows[bottom] ||
            m_bot_nsat[at*CNT_ROW_W+:CNT_ROW_W] != nsat_rows[bottom] ||
            m_bot_nbad[at*CNT_ROW_W+:CNT_ROW_W] != nbad_rows[bottom]) begin
          rows_selected = 1'b0;
        end
        if (top < 0) begin
          if (m_top_sum[at*SUM_ROW_W+:SUM_ROW_W] != '0 ||
              m_top_nsat[at*CNT_ROW_W+:CNT_ROW_W] != '0 ||
              m_top_nbad[at*CNT_ROW_W+:CNT_ROW_W] != '0) begin
            rows_selected = 1'b0;
          end
        end else if (!known[top] ||
            m_top_sum[at*SUM_ROW_W+:SUM_ROW_W] != sum_rows[top] ||
            m_top_nsat[at*CNT_ROW_W+:CNT_ROW_W] != nsat_rows[top] ||
            m_top_nbad[at*CNT_ROW_W+:CNT_ROW_W] != nbad_rows[top]) begin
          rows_selected = 1'b0;
        end
        if (size == 0) begin
          if ((centre < 0) || (centre >= SECTOR_ROWS)) begin
            if (m_center_et[k*CENTER_ROW_W+:CENTER_ROW_W] != '0) centres_regrouped = 1'b0;
          end else if (!known[centre] || m_center_et[k*CENTER_ROW_W+:CENTER_ROW_W] != center_rows[centre]) begin
            centres_regrouped = 1'b0;
          end
        end
        if ((centre < 0) || (centre >= SECTOR_ROWS)) begin
          if (m_seed[size*WINDOWS+k*WIN_COLS+:WIN_COLS] != '0) centres_regrouped = 1'b0;
        end else if (m_seed[size*WINDOWS+k*WIN_COLS+:WIN_COLS] !=
            seed_rows[centre][size*WIN_COLS+:WIN_COLS]) begin
          centres_regrouped = 1'b0;
        end
      end
    end
  end

  // Token passes with the group rewritten
  token_fields :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) settled_reg |-> token_kept)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Slots follow each other
  slot_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) slot_bounded)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  slot_first :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) first_at_zero)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  slot_next :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      settled_reg && valid_reg && slot_reg != LAST_SLOT |-> slot_step)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  slot_after_last :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      settled_reg && valid_reg && slot_reg == LAST_SLOT |-> slot_restart)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Window group j rides slot j+2
  group_field :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) group_behind_slot)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Window groups follow -1 to 9 within a crossing
  group_next :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      settled_reg && group_valid_reg && slot_reg != LAST_SLOT |-> group_step)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Input group is the slot
  input_group_field :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) in_group_is_slot)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Active heights are legal, change only at a loading first slot and
  // follow the configuration
  height_range :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) heights_legal)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  height_held :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      settled_reg && height != height_reg |-> height_load_reg)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  height_loaded :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) height == heights)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Rows of the window group come from this crossing
  rows_bottom_top :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) group_valid |-> rows_selected)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  centre_rows :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) group_valid |-> centres_regrouped)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

endmodule

bind sfj_lbuf sfj_lbuf_chk u_sfj_lbuf_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_tok       (s_tok),
    .s_sum       (s_sum),
    .s_nsat      (s_nsat),
    .s_nbad      (s_nbad),
    .s_center_et (s_center_et),
    .s_seed      (s_seed),
    .s_cfg_height(s_cfg_height),
    .height      (height_reg),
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
