// Row history and window row selection of one table
`include "sfj_defs.vh"

module sfj_lbuf_select #(
    parameter integer WIDTH = 17
) (
    input  wire                                                  clk,
    input  wire [                   `SFJ_GROUP_TOWERS*WIDTH-1:0] s_rows,
    input  wire                                                  s_group_first,
    input  wire                                                  s_group_second,
    input  wire                                                  s_group_last,
    output wire [`SFJ_SIZES*`SFJ_GROUP_ROWS*`SFJ_COLS*WIDTH-1:0] m_bot,
    output wire [`SFJ_SIZES*`SFJ_GROUP_ROWS*`SFJ_COLS*WIDTH-1:0] m_top
);

  localparam integer COLS = `SFJ_COLS;
  localparam integer GROUP_ROWS = `SFJ_GROUP_ROWS;
  localparam integer TOWERS = `SFJ_GROUP_TOWERS;
  localparam integer SIZES = `SFJ_SIZES;
  localparam integer ROW_W = COLS * WIDTH;
  localparam integer SELECT_W = SIZES * GROUP_ROWS * ROW_W;
  localparam [ROW_W-1:0] ROW_ZERO = {ROW_W{1'b0}};

  // Groups j, j-1 and the last row of j-2
  reg  [TOWERS*WIDTH-1:0] current_reg;
  reg  [TOWERS*WIDTH-1:0] previous_reg;
  reg  [       ROW_W-1:0] older_reg;
  reg  [    SELECT_W-1:0] bot_reg;
  reg  [    SELECT_W-1:0] top_reg;

  wire [    SELECT_W-1:0] bot_next;
  wire [    SELECT_W-1:0] top_next;

  always @(posedge clk) begin
    current_reg  <= s_rows;
    previous_reg <= current_reg;
    older_reg    <= previous_reg[(GROUP_ROWS-1)*ROW_W+:ROW_W];
  end

  genvar size, row;
  generate
    for (size = 0; size < SIZES; size = size + 1) begin : g_size
      localparam integer HALF = `SFJ_HALF(size);

      for (row = 0; row < GROUP_ROWS; row = row + 1) begin : g_row
        localparam integer OUT = (size * GROUP_ROWS + row) * ROW_W;
        localparam integer BOT_ROW = row + HALF;
        localparam integer TOP_ROW = row - HALF - 1;

        // Select bottom row, clipped at row 39
        if (BOT_ROW < GROUP_ROWS) begin : g_bot_current
          assign bot_next[OUT+:ROW_W] = current_reg[BOT_ROW*ROW_W+:ROW_W];
        end else begin : g_bot_next
          assign bot_next[OUT+:ROW_W] = s_group_last ?
              current_reg[(GROUP_ROWS-1)*ROW_W+:ROW_W] :
              s_rows[(BOT_ROW-GROUP_ROWS)*ROW_W+:ROW_W];
        end

        // Select top row, row -1 reads zero
        if (TOP_ROW >= 0) begin : g_top_current
          assign top_next[OUT+:ROW_W] = current_reg[TOP_ROW*ROW_W+:ROW_W];
        end else if (TOP_ROW >= -GROUP_ROWS) begin : g_top_previous
          assign top_next[OUT+:ROW_W] = s_group_first ?
              ROW_ZERO : previous_reg[(TOP_ROW+GROUP_ROWS)*ROW_W+:ROW_W];
        end else begin : g_top_older
          assign top_next[OUT+:ROW_W] = (s_group_first | s_group_second) ? ROW_ZERO : older_reg;
        end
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
