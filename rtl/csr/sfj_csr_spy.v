// Spy ring control and playback sequencing
`include "sfj_defs.vh"

module sfj_csr_spy (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [`SFJ_APB_ADDR_W-3:0] s_word_addr,
    input  wire                       s_write,
    input  wire                       s_write_apply,
    input  wire [                2:0] s_setup_command,
    input  wire [               31:0] s_wdata,
    input  wire [               31:0] s_wmask,
    input  wire                       s_mem_start,
    output wire                       m_hit,
    output reg                        m_refuse,
    output wire                       m_mem,
    output wire                       m_busy,
    output wire [               31:0] m_rdata,
    output wire                       m_mem_done,
    output wire [               31:0] m_mem_rdata,
    input  wire                       s_locked,
    input  wire [    `SFJ_XNUM_W-1:0] s_xnum,
    input  wire [   `SFJ_PHASE_W-1:0] s_phase,
    input  wire [     `SFJ_TOK_W-1:0] s_tok,
    input  wire                       s_flags_valid,
    input  wire [     `SFJ_LANES-1:0] s_flags_miss,
    input  wire [     `SFJ_LANES-1:0] s_flags_mism,
    input  wire [     `SFJ_LANES-1:0] s_flags_crc,
    input  wire [    `SFJ_BEAT_W-1:0] s_spy_in_data,
    input  wire                       s_spy_in_valid,
    input  wire [                3:0] s_spy_in_beat,
    input  wire [   2*`SFJ_OUT_W-1:0] s_spy_out_data,
    input  wire                       s_spy_out_valid,
    input  wire [                3:0] s_spy_out_beat,
    input  wire                       s_spy_out_rec,
    input  wire [                2:0] s_spy_out_slot,
    output wire                       m_spy_rec,
    output wire [                2:0] m_spy_slot,
    output wire [    `SFJ_BEAT_W-1:0] m_play_data,
    output wire                       m_play_valid
);

  localparam integer WORD_ADDR_W = `SFJ_APB_ADDR_W - 2;
  localparam integer XNUM_W = `SFJ_XNUM_W;
  localparam integer SLOTS = 8;
  localparam integer SLOT_W = 3;
  localparam integer ROW_W = 7;
  localparam integer BEAT_W = 4;
  localparam [ROW_W:0] ROW_END = 8'd96;
  localparam [6:0] IN_WORD_END = 7'd84;
  localparam [BEAT_W-1:0] LAST_BEAT = 4'd11;

  // Word addresses of the spy registers
  localparam [WORD_ADDR_W-5:0] PAGE_SPY = 10'h030;
  localparam [3:0] REG_CTRL = 4'd0;
  localparam [3:0] REG_CMD = 4'd1;
  localparam [3:0] REG_STATUS = 4'd2;
  localparam [3:0] REG_PLAY = 4'd3;
  localparam [3:0] REG_TAG = 4'd4;
  localparam [3:0] REG_END = 4'd12;

  // Commands
  localparam [2:0] CMD_NONE = 3'b000;
  localparam [2:0] CMD_ARM = 3'b001;
  localparam [2:0] CMD_STOP = 3'b010;
  localparam [2:0] CMD_PLAY = 3'b100;

  // Ring states
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_ARMED = 2'd1;
  localparam [1:0] ST_TRIGGERED = 2'd2;
  localparam [1:0] ST_FROZEN = 2'd3;

  // Writable fields of SPY_CTRL and SPY_PLAY
  localparam [31:0] CTRL_FIELDS = 32'h0FFF_0073;
  localparam [31:0] PLAY_FIELDS = 32'h0FFF_0077;

  // Playback states
  localparam [1:0] PL_IDLE = 2'd0;
  localparam [1:0] PL_WAIT = 2'd1;
  localparam [1:0] PL_RUN = 2'd2;

  // Playback reads beat 0 of a crossing in its phase 5, so the beat leaves
  // the memory pipeline in phase 8.
  localparam [`SFJ_PHASE_W-1:0] PLAY_PHASE = 4'd5;

  // Configuration registers
  reg  [            31:0] ctrl_reg;
  reg  [            31:0] play_reg;

  wire                    xnum_en = ctrl_reg[0];
  wire                    err_en = ctrl_reg[1];
  wire [      SLOT_W-1:0] trig_count = ctrl_reg[6:4];
  wire [      XNUM_W-1:0] trig_xnum = ctrl_reg[27:16];
  wire [      SLOT_W-1:0] play_first = play_reg[2:0];
  wire [      SLOT_W-1:0] play_count = play_reg[6:4];
  wire [      XNUM_W-1:0] play_start = play_reg[27:16];

  // Ring state
  reg  [             1:0] state_reg;
  reg  [             1:0] state_next;
  reg  [      SLOT_W-1:0] next_slot_reg;
  reg  [      SLOT_W-1:0] left_reg;
  reg  [      SLOT_W-1:0] left_next;
  reg  [      SLOT_W-1:0] trig_slot_reg;
  reg  [      SLOT_W-1:0] trig_slot_next;
  reg  [      XNUM_W-1:0] trig_found_reg;
  reg  [      XNUM_W-1:0] trig_found_next;
  reg  [SLOTS*XNUM_W-1:0] tag_reg;
  reg  [       SLOTS-1:0] in_valid_reg;
  reg  [       SLOTS-1:0] out_valid_reg;
  reg  [       SLOTS-1:0] out_pend_reg;
  reg                     in_active_reg;
  reg  [      SLOT_W-1:0] in_slot_reg;
  reg                     flag_rec_reg;
  reg  [      SLOT_W-1:0] flag_slot_reg;
  reg                     rec_reg;

  // Playback state
  reg  [             1:0] play_state_reg;
  reg  [             1:0] play_state_next;
  reg  [      SLOT_W-1:0] play_slot_reg;
  reg  [      SLOT_W-1:0] play_slot_next;
  reg  [      SLOT_W-1:0] play_left_reg;
  reg  [      SLOT_W-1:0] play_left_next;
  reg  [      BEAT_W-1:0] play_beat_reg;
  reg  [      BEAT_W-1:0] play_beat_next;
  reg  [       ROW_W-1:0] play_row_reg;
  reg  [       ROW_W-1:0] play_row_next;
  reg                     play_read;

  wire                    play_busy;

  // First row of a slot
  function automatic [ROW_W-1:0] slot_row;
    input [SLOT_W-1:0] slot;
    begin
      slot_row = {1'b0, slot, 3'd0} + {2'd0, slot, 2'd0};
    end
  endfunction

  // Decode registers and memories
  wire [3:0] reg_index = s_word_addr[3:0];
  wire reg_sel = (s_word_addr[WORD_ADDR_W-1:4] == PAGE_SPY) & (reg_index < REG_END);

  // Input rows fill the 8 kB pages 1 to 6 and output rows page 7, so the
  // page alone keeps an input row below 96.
  wire [2:0] mem_page = s_word_addr[13:11];
  wire in_mem_page = (mem_page != 3'b000) & (mem_page != 3'b111);
  wire [ROW_W-1:0] in_row = {mem_page - 3'd1, s_word_addr[10:7]};
  wire [6:0] in_word = s_word_addr[6:0];
  wire in_mem_sel = in_mem_page & (in_word < IN_WORD_END);
  wire out_mem_page = mem_page == 3'b111;
  wire [ROW_W-1:0] out_row = s_word_addr[10:4];
  wire out_mem_sel = out_mem_page & ({1'b0, out_row} < ROW_END);
  wire [ROW_W-1:0] mem_row = out_mem_page ? out_row : in_row;

  assign m_mem = in_mem_sel | out_mem_sel;
  assign m_hit = reg_sel | m_mem;

  // Decide which commands the state allows
  wire armed = state_reg == ST_ARMED;
  wire triggered = state_reg == ST_TRIGGERED;
  wire capturing = armed | triggered;
  wire playing = (play_state_reg != PL_IDLE) | play_busy;
  wire spy_busy = capturing | playing;
  wire start_ok = ~capturing & ~playing;
  wire command_ok = (s_setup_command == CMD_NONE) | ((s_setup_command == CMD_ARM) & start_ok) |
                    ((s_setup_command == CMD_STOP) & spy_busy) |
                    ((s_setup_command == CMD_PLAY) & start_ok);

  // Count valid slots and pick the flagged tag
  reg [3:0] valid_count;
  reg [XNUM_W-1:0] flag_tag;
  integer slot_index;
  always @* begin
    valid_count = 4'd0;
    flag_tag    = {XNUM_W{1'b0}};
    for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin
      valid_count = valid_count + {3'd0, in_valid_reg[slot_index] & out_valid_reg[slot_index]};
      if (flag_slot_reg == slot_index[SLOT_W-1:0]) begin
        flag_tag = tag_reg[XNUM_W*slot_index+:XNUM_W];
      end
    end
  end

  // Refuse accesses
  always @* begin
    m_refuse = 1'b0;
    if (m_mem) begin
      m_refuse = spy_busy;
    end else if (reg_sel) begin
      case (reg_index)
        REG_CTRL: m_refuse = s_write & spy_busy;
        REG_CMD:  m_refuse = s_write & ~command_ok;
        REG_PLAY: m_refuse = s_write & spy_busy;
        default:  m_refuse = s_write;
      endcase
    end
  end

  // Copy status and tags in every clock
  // Status and tags can change before the decision clock, so a read takes
  // them from these copies of its setup clock. CTRL and PLAY change only
  // when a write completes and need no copy.
  reg [XNUM_W-1:0] trig_found_copy_reg;
  reg [3:0] valid_count_copy_reg;
  reg [SLOT_W-1:0] trig_slot_copy_reg;
  reg playing_copy_reg;
  reg [1:0] state_copy_reg;
  reg [SLOTS*XNUM_W-1:0] tag_copy_reg;
  reg [SLOTS-1:0] in_valid_copy_reg;
  reg [SLOTS-1:0] out_valid_copy_reg;

  always @(posedge clk) begin
    trig_found_copy_reg  <= trig_found_reg;
    valid_count_copy_reg <= valid_count;
    trig_slot_copy_reg   <= trig_slot_reg;
    playing_copy_reg     <= playing;
    state_copy_reg       <= state_reg;
    tag_copy_reg         <= tag_reg;
    in_valid_copy_reg    <= in_valid_reg;
    out_valid_copy_reg   <= out_valid_reg;
  end

  // Decode the read selects in the decision clock
  wire ctrl_select = reg_sel & (reg_index == REG_CTRL);
  wire status_select = reg_sel & (reg_index == REG_STATUS);
  wire play_select = reg_sel & (reg_index == REG_PLAY);
  reg [SLOTS-1:0] tag_select;
  always @* begin
    for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin
      tag_select[slot_index] = reg_sel & (reg_index == REG_TAG + slot_index[3:0]);
    end
  end

  // Select the read word
  wire [31:0] status_word = {
    4'd0,
    trig_found_copy_reg,
    4'd0,
    valid_count_copy_reg,
    1'b0,
    trig_slot_copy_reg,
    1'b0,
    playing_copy_reg,
    state_copy_reg
  };

  reg [31:0] read_word;
  reg [31:0] tag_word;
  always @* begin
    read_word = ({32{ctrl_select}} & ctrl_reg) | ({32{status_select}} & status_word) |
                ({32{play_select}} & play_reg);
    for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin
      tag_word = {
        14'd0,
        out_valid_copy_reg[slot_index],
        in_valid_copy_reg[slot_index],
        4'd0,
        tag_copy_reg[XNUM_W*slot_index+:XNUM_W]
      };
      read_word = read_word | ({32{tag_select[slot_index]}} & tag_word);
    end
  end

  // Decode the write address and command a clock ahead
  // A write is applied in the clock after its decision clock, and the
  // copies of address and data hold, so the decode of the previous clock is
  // the one of the write. This keeps the command decode out of the path to
  // the capture enables.
  reg  ctrl_write_reg;
  reg  play_write_reg;
  reg  arm_write_reg;
  reg  stop_write_reg;
  reg  play_command_write_reg;

  wire command_sel = reg_sel & (reg_index == REG_CMD);

  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_write_reg         <= 1'b0;
      play_write_reg         <= 1'b0;
      arm_write_reg          <= 1'b0;
      stop_write_reg         <= 1'b0;
      play_command_write_reg <= 1'b0;
    end else begin
      ctrl_write_reg         <= reg_sel & (reg_index == REG_CTRL);
      play_write_reg         <= reg_sel & (reg_index == REG_PLAY);
      arm_write_reg          <= command_sel & (s_setup_command == CMD_ARM);
      stop_write_reg         <= command_sel & (s_setup_command == CMD_STOP);
      play_command_write_reg <= command_sel & (s_setup_command == CMD_PLAY);
    end
  end

  // Apply register writes
  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_reg <= 32'd0;
      play_reg <= 32'd0;
    end else if (s_write_apply) begin
      if (ctrl_write_reg) begin
        ctrl_reg <= ((ctrl_reg & ~s_wmask) | (s_wdata & s_wmask)) & CTRL_FIELDS;
      end
      if (play_write_reg) begin
        play_reg <= ((play_reg & ~s_wmask) | (s_wdata & s_wmask)) & PLAY_FIELDS;
      end
    end
  end

  wire arm_command = s_write_apply & arm_write_reg;
  wire stop_command = s_write_apply & stop_write_reg;
  wire play_command = s_write_apply & play_command_write_reg;

  // Follow the crossings that the TTC issues
  wire tok_first = s_tok[`SFJ_TOK_VALID] & s_tok[`SFJ_TOK_FIRST];
  wire [XNUM_W-1:0] tok_xnum = s_tok[`SFJ_TOK_XNUM];
  wire tok_rec = tok_first & s_tok[`SFJ_TOK_SPY_REC] & (s_tok[`SFJ_TOK_SPY_SLOT] == next_slot_reg);

  // Trigger on the first lane error of a recorded crossing
  // The flags of a crossing arrive with the first token of the next one, so
  // flag_rec_reg still describes the flagged crossing in that clock.
  wire flags_any = s_flags_valid & (|{s_flags_miss, s_flags_mism, s_flags_crc});
  wire err_trigger = armed & err_en & flags_any & flag_rec_reg;
  wire xnum_trigger = xnum_en & (tok_xnum == trig_xnum);

  // Accept a crossing into the ring
  // The lane flags come late in the clock, so they enter the last term only.
  wire accept_open = tok_rec & ~stop_command &
                     ((armed & (trig_count != {SLOT_W{1'b0}})) |
                      (triggered & (left_reg != {SLOT_W{1'b0}})));
  wire accept = accept_open | (tok_rec & ~stop_command & armed & ~err_trigger);

  // Step the ring state
  always @* begin
    state_next      = state_reg;
    left_next       = left_reg;
    trig_slot_next  = trig_slot_reg;
    trig_found_next = trig_found_reg;
    if (arm_command) begin
      state_next      = ST_ARMED;
      left_next       = {SLOT_W{1'b0}};
      trig_slot_next  = {SLOT_W{1'b0}};
      trig_found_next = {XNUM_W{1'b0}};
    end else if (stop_command && capturing) begin
      state_next = ST_FROZEN;
    end else if (armed) begin
      if (err_trigger) begin
        state_next      = ST_TRIGGERED;
        trig_slot_next  = flag_slot_reg;
        trig_found_next = flag_tag;
        left_next       = accept ? trig_count - 1'b1 : trig_count;
      end else if (accept && xnum_trigger) begin
        state_next      = ST_TRIGGERED;
        trig_slot_next  = next_slot_reg;
        trig_found_next = tok_xnum;
        left_next       = trig_count;
      end
    end else if (triggered) begin
      if (accept) begin
        left_next = left_reg - 1'b1;
      end else if (left_reg == {SLOT_W{1'b0}} && !in_active_reg &&
                   out_pend_reg == {SLOTS{1'b0}}) begin
        state_next = ST_FROZEN;
      end
    end
  end

  wire rec_next = (state_next == ST_ARMED) |
                  ((state_next == ST_TRIGGERED) & (left_next != {SLOT_W{1'b0}}));

  // Capture input beats of accepted crossings
  wire in_write = s_spy_in_valid & (accept | (in_active_reg & (s_spy_in_beat != {BEAT_W{1'b0}})));
  // Beat 0 is written only by the accepting first token, later beats only
  // by the open slot, so the beat picks the slot without the acceptance.
  wire [SLOT_W-1:0] in_write_slot = (s_spy_in_beat == {BEAT_W{1'b0}}) ? next_slot_reg : in_slot_reg;
  wire [ROW_W-1:0] in_write_row = slot_row(in_write_slot) + {3'd0, s_spy_in_beat};
  wire in_done = in_active_reg & s_spy_in_valid & (s_spy_in_beat == LAST_BEAT);

  // Capture output beats of slots that wait for their frame
  wire out_write = s_spy_out_valid & s_spy_out_rec & out_pend_reg[s_spy_out_slot];
  wire [ROW_W-1:0] out_write_row = slot_row(s_spy_out_slot) + {3'd0, s_spy_out_beat};
  wire out_done = out_write & (s_spy_out_beat == LAST_BEAT);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= ST_IDLE;
      next_slot_reg  <= {SLOT_W{1'b0}};
      left_reg       <= {SLOT_W{1'b0}};
      trig_slot_reg  <= {SLOT_W{1'b0}};
      trig_found_reg <= {XNUM_W{1'b0}};
      tag_reg        <= {(SLOTS * XNUM_W) {1'b0}};
      in_valid_reg   <= {SLOTS{1'b0}};
      out_valid_reg  <= {SLOTS{1'b0}};
      out_pend_reg   <= {SLOTS{1'b0}};
      in_active_reg  <= 1'b0;
      in_slot_reg    <= {SLOT_W{1'b0}};
      flag_rec_reg   <= 1'b0;
      flag_slot_reg  <= {SLOT_W{1'b0}};
      rec_reg        <= 1'b0;
    end else begin
      state_reg      <= state_next;
      left_reg       <= left_next;
      trig_slot_reg  <= trig_slot_next;
      trig_found_reg <= trig_found_next;
      rec_reg        <= rec_next;

      // Track the crossing whose flags come next
      if (tok_first) begin
        flag_rec_reg  <= accept;
        flag_slot_reg <= next_slot_reg;
      end

      // Finish slots
      if (in_done) begin
        in_valid_reg[in_slot_reg] <= 1'b1;
        in_active_reg <= 1'b0;
      end
      if (out_done) begin
        out_valid_reg[s_spy_out_slot] <= 1'b1;
        out_pend_reg[s_spy_out_slot]  <= 1'b0;
      end

      // Open a slot for an accepted crossing
      if (accept) begin
        for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin
          if (next_slot_reg == slot_index[SLOT_W-1:0]) begin
            tag_reg[XNUM_W*slot_index+:XNUM_W] <= tok_xnum;
          end
        end
        in_valid_reg[next_slot_reg] <= 1'b0;
        out_valid_reg[next_slot_reg] <= 1'b0;
        out_pend_reg[next_slot_reg] <= 1'b1;
        in_active_reg <= 1'b1;
        in_slot_reg <= next_slot_reg;
        next_slot_reg <= next_slot_reg + 1'b1;
      end

      // Drop frames in flight on a command
      if (arm_command || stop_command) begin
        out_pend_reg  <= {SLOTS{1'b0}};
        in_active_reg <= 1'b0;
        flag_rec_reg  <= 1'b0;
      end
      if (arm_command) begin
        in_valid_reg  <= {SLOTS{1'b0}};
        out_valid_reg <= {SLOTS{1'b0}};
        next_slot_reg <= {SLOT_W{1'b0}};
      end
    end
  end

  // Sequence playback
  // A crossing in the run starts at its phase 5 while the TTC is locked; a
  // crossing that is not issued ends the run.
  wire play_mark = s_locked & (s_phase == PLAY_PHASE);

  always @* begin
    play_state_next = play_state_reg;
    play_slot_next  = play_slot_reg;
    play_left_next  = play_left_reg;
    play_beat_next  = play_beat_reg;
    play_row_next   = play_row_reg;
    play_read       = 1'b0;
    case (play_state_reg)
      PL_IDLE: begin
        if (play_command) begin
          play_state_next = PL_WAIT;
          play_slot_next  = play_first;
          play_left_next  = play_count;
        end
      end
      PL_WAIT: begin
        if (stop_command) begin
          play_state_next = PL_IDLE;
        end else if (play_mark && s_xnum == play_start) begin
          play_state_next = PL_RUN;
          play_beat_next  = {BEAT_W{1'b0}};
          play_row_next   = slot_row(play_slot_reg);
          play_read       = 1'b1;
        end
      end
      default: begin
        if (play_beat_reg != LAST_BEAT) begin
          play_beat_next = play_beat_reg + 1'b1;
          play_row_next  = play_row_reg + 1'b1;
          play_read      = 1'b1;
          if (stop_command) begin
            play_left_next = {SLOT_W{1'b0}};
          end
        end else if (play_mark && play_left_reg != {SLOT_W{1'b0}} && !stop_command) begin
          play_slot_next = play_slot_reg + 1'b1;
          play_left_next = play_left_reg - 1'b1;
          play_beat_next = {BEAT_W{1'b0}};
          play_row_next  = slot_row(play_slot_reg + 1'b1);
          play_read      = 1'b1;
        end else begin
          play_state_next = PL_IDLE;
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      play_state_reg <= PL_IDLE;
      play_slot_reg  <= {SLOT_W{1'b0}};
      play_left_reg  <= {SLOT_W{1'b0}};
      play_beat_reg  <= {BEAT_W{1'b0}};
      play_row_reg   <= {ROW_W{1'b0}};
    end else begin
      play_state_reg <= play_state_next;
      play_slot_reg  <= play_slot_next;
      play_left_reg  <= play_left_next;
      play_beat_reg  <= play_beat_next;
      play_row_reg   <= play_row_next;
    end
  end

  sfj_csr_spy_mem u_mem (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_in_write  (in_write),
      .s_in_row    (in_write_row),
      .s_in_data   (s_spy_in_data),
      .s_out_write (out_write),
      .s_out_row   (out_write_row),
      .s_out_data  (s_spy_out_data),
      .s_play_read (play_read),
      .s_play_row  (play_row_next),
      .s_capturing (capturing),
      .s_mem_start (s_mem_start),
      .s_mem_out   (out_mem_page),
      .s_mem_row   (mem_row),
      .s_mem_word  (in_word),
      .s_write     (s_write),
      .s_wdata     (s_wdata),
      .s_wmask     (s_wmask),
      .m_mem_done  (m_mem_done),
      .m_mem_rdata (m_mem_rdata),
      .m_play_data (m_play_data),
      .m_play_valid(m_play_valid),
      .m_play_busy (play_busy)
  );

  assign m_rdata    = read_word;
  assign m_busy     = spy_busy;
  assign m_spy_rec  = rec_reg;
  assign m_spy_slot = next_slot_reg;

endmodule
