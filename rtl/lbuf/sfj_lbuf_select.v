// Row history and window row selection of one table
`include "sfj_defs.vh"

module sfj_lbuf_select #(
    parameter integer WIDTH = 17
) (
    input  wire                                                  clk,
    input  wire                                                  rst_n,
    input  wire [                   `SFJ_GROUP_TOWERS*WIDTH-1:0] s_rows,
    input  wire                                                  s_select_live,
    input  wire [                                           3:0] s_select_group,
    input  wire [                            `SFJ_HEIGHTS_W-1:0] s_select_height,
    output wire [`SFJ_SIZES*`SFJ_GROUP_ROWS*`SFJ_COLS*WIDTH-1:0] m_bot,
    output wire [`SFJ_SIZES*`SFJ_GROUP_ROWS*`SFJ_COLS*WIDTH-1:0] m_top
);

  localparam integer COLS = `SFJ_COLS;
  localparam integer GROUP_ROWS = `SFJ_GROUP_ROWS;
  localparam integer TOWERS = `SFJ_GROUP_TOWERS;
  localparam integer SIZES = `SFJ_SIZES;
  localparam integer LAST_ROW = `SFJ_ROWS - 1;
  localparam integer LAST_GROUP = `SFJ_GROUPS - 1;
  localparam integer HEIGHT_W = `SFJ_HEIGHT_W;
  localparam integer HEIGHT_MAX = `SFJ_HEIGHT_MAX;
  localparam integer ROW_W = COLS * WIDTH;
  localparam integer SELECT_W = SIZES * GROUP_ROWS * ROW_W;

  // Rows held for window group j, from row 4j-5 (position 0) to row 4j+11
  // (position 16): the last row of group j-2, groups j-1, j, j+1 and the
  // input group j+2
  localparam integer BEHIND = GROUP_ROWS + 1;
  localparam integer POSITIONS = BEHIND + 3 * GROUP_ROWS;
  localparam integer GROUP_CHOICES = LAST_GROUP + 2;
  localparam integer HEIGHT_CHOICES = 1 << HEIGHT_W;
  localparam integer PAIRS = GROUP_CHOICES * HEIGHT_CHOICES;

  // Find the position of the bottom row, min(c+H, 39)
  function automatic integer bottom_position;
    input integer group;
    input integer window_row;
    input integer height;
    integer bottom;
    begin
      bottom = GROUP_ROWS * group + 2 + window_row + height;
      if (bottom > LAST_ROW) bottom = LAST_ROW;
      bottom_position = bottom - GROUP_ROWS * group + BEHIND;
    end
  endfunction

  // Find the position of the top row, max(c-H, 0)-1, or -1 for row -1
  function automatic integer top_position;
    input integer group;
    input integer window_row;
    input integer height;
    integer top;
    begin
      top = GROUP_ROWS * group + 2 + window_row - height;
      if (top <= 0) top_position = -1;
      else top_position = top - 1 - GROUP_ROWS * group + BEHIND;
    end
  endfunction

  // Mark the window groups and legal heights that select one position
  // Bit (g+1)*8+H is set when window group g at half height H selects it.
  function automatic [PAIRS-1:0] pairs_of;
    input integer half;
    input integer window_row;
    input integer top_side;
    input integer target;
    integer group;
    integer height;
    integer at;
    begin
      pairs_of = {PAIRS{1'b0}};
      for (group = -1; group <= LAST_GROUP; group = group + 1) begin
        for (height = half; height <= HEIGHT_MAX; height = height + 1) begin
          at = top_side != 0 ? top_position(group, window_row, height) :
              bottom_position(group, window_row, height);
          if (at == target) pairs_of[(group+1)*HEIGHT_CHOICES+height] = 1'b1;
        end
      end
    end
  endfunction

  // Groups j+1, j, j-1 and the last row of j-2
  reg  [   TOWERS*WIDTH-1:0] ahead_reg;
  reg  [   TOWERS*WIDTH-1:0] current_reg;
  reg  [   TOWERS*WIDTH-1:0] previous_reg;
  reg  [          ROW_W-1:0] older_reg;
  reg  [       SELECT_W-1:0] bot_reg;
  reg  [       SELECT_W-1:0] top_reg;

  wire [POSITIONS*ROW_W-1:0] rows = {s_rows, ahead_reg, current_reg, previous_reg, older_reg};
  wire [       SELECT_W-1:0] bot_next;
  wire [       SELECT_W-1:0] top_next;

  always @(posedge clk) begin
    ahead_reg    <= s_rows;
    current_reg  <= ahead_reg;
    previous_reg <= current_reg;
    older_reg    <= previous_reg[(GROUP_ROWS-1)*ROW_W+:ROW_W];
  end

  // Decode the window group of the next clock, -1 to 9
  wire [GROUP_CHOICES-1:0] group_hit;

  genvar choice, size, row, position;
  generate
    for (choice = 0; choice < GROUP_CHOICES; choice = choice + 1) begin : g_group
      localparam integer WRAPPED = (choice + 15) % 16;
      localparam [3:0] CODE = WRAPPED[3:0];

      assign group_hit[choice] = s_select_live & (s_select_group == CODE);
    end

    for (size = 0; size < SIZES; size = size + 1) begin : g_size
      localparam integer HALF = `SFJ_HALF(size);

      wire [HEIGHT_W-1:0] height = s_select_height[size*HEIGHT_W+:HEIGHT_W];
      wire [HEIGHT_CHOICES-1:0] height_hit;
      wire [PAIRS-1:0] pair_hit;

      for (choice = 0; choice < HEIGHT_CHOICES; choice = choice + 1) begin : g_height
        localparam [HEIGHT_W-1:0] CODE = choice;

        assign height_hit[choice] = height == CODE;
      end

      for (choice = 0; choice < PAIRS; choice = choice + 1) begin : g_pair
        assign pair_hit[choice] = group_hit[choice/HEIGHT_CHOICES] &
            height_hit[choice%HEIGHT_CHOICES];
      end

      for (row = 0; row < GROUP_ROWS; row = row + 1) begin : g_row
        localparam integer OUT = (size * GROUP_ROWS + row) * ROW_W;

        wire    [POSITIONS-1:0] bot_select_next;
        wire    [POSITIONS-1:0] top_select_next;
        reg     [POSITIONS-1:0] bot_select_reg;
        reg     [POSITIONS-1:0] top_select_reg;
        reg     [    ROW_W-1:0] bot_row;
        reg     [    ROW_W-1:0] top_row;
        integer                 mux_at;

        // Decode the rows of the next window group
        // The select is registered a clock ahead from the predicted group and
        // the height set of the next clock, so that only an AND-OR of at most
        // six rows sits in front of the output register.
        for (position = 0; position < POSITIONS; position = position + 1) begin : g_position
          localparam [PAIRS-1:0] BOT_PAIRS = pairs_of(HALF, row, 0, position);
          localparam [PAIRS-1:0] TOP_PAIRS = pairs_of(HALF, row, 1, position);

          assign bot_select_next[position] = |(pair_hit & BOT_PAIRS);
          assign top_select_next[position] = |(pair_hit & TOP_PAIRS);
        end

        always @(posedge clk) begin
          if (!rst_n) begin
            bot_select_reg <= {POSITIONS{1'b0}};
            top_select_reg <= {POSITIONS{1'b0}};
          end else begin
            bot_select_reg <= bot_select_next;
            top_select_reg <= top_select_next;
          end
        end

        // Select bottom and top rows, no select reads zero
        always @* begin
          bot_row = {ROW_W{1'b0}};
          top_row = {ROW_W{1'b0}};
          for (mux_at = 0; mux_at < POSITIONS; mux_at = mux_at + 1) begin
            bot_row = bot_row | ({ROW_W{bot_select_reg[mux_at]}} & rows[mux_at*ROW_W+:ROW_W]);
            top_row = top_row | ({ROW_W{top_select_reg[mux_at]}} & rows[mux_at*ROW_W+:ROW_W]);
          end
        end

        assign bot_next[OUT+:ROW_W] = bot_row;
        assign top_next[OUT+:ROW_W] = top_row;
      end
    end
  endgenerate

  always @(posedge clk) begin
    bot_reg <= bot_next;
    top_reg <= top_next;
  end

  assign m_bot = bot_reg;
  assign m_top = top_reg;

endmodule
