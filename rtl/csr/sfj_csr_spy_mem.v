// Spy memories, capture ports and playback data
`include "sfj_defs.vh"

module sfj_csr_spy_mem (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    s_in_write,
    input  wire [             6:0] s_in_row,
    input  wire [ `SFJ_BEAT_W-1:0] s_in_data,
    input  wire                    s_out_write,
    input  wire [             6:0] s_out_row,
    input  wire [2*`SFJ_OUT_W-1:0] s_out_data,
    input  wire                    s_play_read,
    input  wire [             6:0] s_play_row,
    input  wire                    s_capturing,
    input  wire                    s_mem_start,
    input  wire                    s_mem_out,
    input  wire [             6:0] s_mem_row,
    input  wire [             6:0] s_mem_word,
    input  wire                    s_write,
    input  wire [            31:0] s_wdata,
    input  wire [            31:0] s_wmask,
    output wire                    m_mem_done,
    output wire [            31:0] m_mem_rdata,
    output wire [ `SFJ_BEAT_W-1:0] m_play_data,
    output wire                    m_play_valid,
    output wire                    m_play_busy
);

  localparam integer IN_W = `SFJ_BEAT_W;
  localparam integer OUT_W = 2 * `SFJ_OUT_W;
  localparam integer IN_WORDS = IN_W / 32;
  localparam integer OUT_WORDS = OUT_W / 32;
  localparam integer ROW_W = 7;
  localparam integer MACRO_W = 64;
  localparam integer IN_MACROS = IN_W / MACRO_W;

  // Memory access phases
  localparam [1:0] MEM_IDLE = 2'd0;
  localparam [1:0] MEM_READ = 2'd1;
  localparam [1:0] MEM_DATA = 2'd2;

  reg  [                1:0] mem_phase_reg;
  reg  [                1:0] mem_phase_next;

  (* keep *)reg  [      IN_MACROS-1:0] in_ce_reg;
  (* keep *)reg  [      IN_MACROS-1:0] in_we_reg;
  (* keep *)reg  [IN_MACROS*ROW_W-1:0] in_addr_reg;
  reg  [           IN_W-1:0] in_wdata_reg;
  reg                        in_ce_next;
  reg                        in_we_next;
  reg  [          ROW_W-1:0] in_addr_next;
  reg  [           IN_W-1:0] in_wdata_next;

  reg                        out_ce_reg;
  reg                        out_we_reg;
  reg  [          ROW_W-1:0] out_addr_reg;
  reg  [          OUT_W-1:0] out_wdata_reg;
  reg                        out_ce_next;
  reg                        out_we_next;
  reg  [          ROW_W-1:0] out_addr_next;
  reg  [          OUT_W-1:0] out_wdata_next;

  reg                        play_read_reg;
  reg                        play_data_reg;
  reg                        play_valid_reg;
  reg  [           IN_W-1:0] play_beat_reg;

  wire [           IN_W-1:0] in_rdata;
  wire [          OUT_W-1:0] out_rdata;

  // Step the APB access: address, macro read, data
  wire                       mem_data = mem_phase_reg == MEM_DATA;

  always @* begin
    case (mem_phase_reg)
      MEM_IDLE: mem_phase_next = s_mem_start ? MEM_READ : MEM_IDLE;
      MEM_READ: mem_phase_next = MEM_DATA;
      default:  mem_phase_next = MEM_IDLE;
    endcase
  end

  // Decode the addressed word a clock ahead
  // The macro data is back two clocks after the decision clock, and the
  // address copy holds until the access ends, so the decode is registered
  // to keep it out of the path from the macro to the write-back data.
  reg     [ IN_WORDS-1:0] in_word_sel_reg;
  reg     [OUT_WORDS-1:0] out_word_sel_reg;
  reg                     mem_out_reg;
  integer                 word;
  always @(posedge clk) begin
    if (!rst_n) begin
      in_word_sel_reg  <= {IN_WORDS{1'b0}};
      out_word_sel_reg <= {OUT_WORDS{1'b0}};
      mem_out_reg      <= 1'b0;
    end else begin
      for (word = 0; word < IN_WORDS; word = word + 1) begin
        in_word_sel_reg[word] <= s_mem_word == word[6:0];
      end
      for (word = 0; word < OUT_WORDS; word = word + 1) begin
        out_word_sel_reg[word] <= s_mem_word[3:0] == word[3:0];
      end
      mem_out_reg <= s_mem_out;
    end
  end

  // Select the addressed word
  reg [31:0] in_word;
  reg [31:0] out_word;
  always @* begin
    in_word  = 32'd0;
    out_word = 32'd0;
    for (word = 0; word < IN_WORDS; word = word + 1) begin
      in_word = in_word | ({32{in_word_sel_reg[word]}} & in_rdata[32*word+:32]);
    end
    for (word = 0; word < OUT_WORDS; word = word + 1) begin
      out_word = out_word | ({32{out_word_sel_reg[word]}} & out_rdata[32*word+:32]);
    end
  end

  wire [31:0] old_word = mem_out_reg ? out_word : in_word;
  wire [31:0] new_word = (old_word & ~s_wmask) | (s_wdata & s_wmask);

  // Replace one word of the row that was read
  reg [IN_W-1:0] in_merged;
  reg [OUT_W-1:0] out_merged;
  always @* begin
    in_merged  = in_rdata;
    out_merged = out_rdata;
    for (word = 0; word < IN_WORDS; word = word + 1) begin
      if (in_word_sel_reg[word]) begin
        in_merged[32*word+:32] = new_word;
      end
    end
    for (word = 0; word < OUT_WORDS; word = word + 1) begin
      if (out_word_sel_reg[word]) begin
        out_merged[32*word+:32] = new_word;
      end
    end
  end

  // Keep the direction of the access
  reg mem_write_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      mem_write_reg <= 1'b0;
    end else if (s_mem_start) begin
      mem_write_reg <= s_write;
    end
  end

  wire write_back = mem_data & mem_write_reg;

  // Drive the input spy port
  // Capture, playback and APB access never meet, because APB access is
  // refused while the spy records or plays. Address and data therefore take
  // no priority chain through the APB decode. The capture address is taken
  // whenever the ring records and the capture data whenever there is no
  // write-back, so neither select waits for the capture decision.
  always @* begin
    in_ce_next = s_in_write | s_play_read | (s_mem_start & ~s_mem_out) | (write_back & ~mem_out_reg);
    in_we_next = s_in_write | (write_back & ~mem_out_reg);
    if (s_play_read) begin
      in_addr_next = s_play_row;
    end else if (s_capturing) begin
      in_addr_next = s_in_row;
    end else begin
      in_addr_next = s_mem_row;
    end
    if (write_back) begin
      in_wdata_next = in_merged;
    end else begin
      in_wdata_next = s_in_data;
    end
  end

  // Drive the output spy port
  always @* begin
    out_ce_next = s_out_write | (s_mem_start & s_mem_out) | (write_back & mem_out_reg);
    out_we_next = s_out_write | (write_back & mem_out_reg);
    if (s_capturing) begin
      out_addr_next = s_out_row;
    end else begin
      out_addr_next = s_mem_row;
    end
    if (s_out_write) begin
      out_wdata_next = s_out_data;
    end else if (write_back) begin
      out_wdata_next = out_merged;
    end else begin
      out_wdata_next = out_wdata_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      mem_phase_reg  <= MEM_IDLE;
      in_ce_reg      <= {IN_MACROS{1'b0}};
      in_we_reg      <= {IN_MACROS{1'b0}};
      out_ce_reg     <= 1'b0;
      out_we_reg     <= 1'b0;
      play_read_reg  <= 1'b0;
      play_data_reg  <= 1'b0;
      play_valid_reg <= 1'b0;
    end else begin
      mem_phase_reg  <= mem_phase_next;
      in_ce_reg      <= {IN_MACROS{in_ce_next}};
      in_we_reg      <= {IN_MACROS{in_we_next}};
      out_ce_reg     <= out_ce_next;
      out_we_reg     <= out_we_next;
      play_read_reg  <= s_play_read & ~s_in_write;
      play_data_reg  <= play_read_reg;
      play_valid_reg <= play_data_reg;
    end
  end

  always @(posedge clk) begin
    in_addr_reg   <= {IN_MACROS{in_addr_next}};
    in_wdata_reg  <= in_wdata_next;
    out_addr_reg  <= out_addr_next;
    out_wdata_reg <= out_wdata_next;
  end

  // Register played beats
  always @(posedge clk) begin
    if (play_data_reg) begin
      play_beat_reg <= in_rdata;
    end
  end

  // Place the input memory one macro column at a time
  // Each column has its own copy of the control registers, because one
  // register cannot drive the pins of every column within the clock.
  genvar column;
  generate
    for (column = 0; column < IN_MACROS; column = column + 1) begin : g_in_column
      sfj_ram_sp #(
          .WIDTH (MACRO_W),
          .ADDR_W(ROW_W)
      ) u_in_ram (
          .clk    (clk),
          .s_ce   (in_ce_reg[column]),
          .s_we   (in_we_reg[column]),
          .s_addr (in_addr_reg[column*ROW_W+:ROW_W]),
          .s_wdata(in_wdata_reg[column*MACRO_W+:MACRO_W]),
          .m_rdata(in_rdata[column*MACRO_W+:MACRO_W])
      );
    end
  endgenerate

  sfj_ram_sp #(
      .WIDTH (OUT_W),
      .ADDR_W(ROW_W)
  ) u_out_ram (
      .clk    (clk),
      .s_ce   (out_ce_reg),
      .s_we   (out_we_reg),
      .s_addr (out_addr_reg),
      .s_wdata(out_wdata_reg),
      .m_rdata(out_rdata)
  );

  assign m_mem_done   = mem_data;
  assign m_mem_rdata  = old_word;
  assign m_play_data  = play_beat_reg;
  assign m_play_valid = play_valid_reg;
  assign m_play_busy  = play_read_reg | play_data_reg | play_valid_reg;

endmodule
