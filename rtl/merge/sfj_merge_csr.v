// Merger registers
`include "sfj_merge_defs.vh"

module sfj_merge_csr (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire                                s_apb_psel,
    input  wire                                s_apb_penable,
    input  wire                                s_apb_pwrite,
    input  wire [         `SFM_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [                        31:0] s_apb_pwdata,
    input  wire [                         3:0] s_apb_pstrb,
    input  wire [                         2:0] s_apb_pprot,
    input  wire                                s_status_valid,
    input  wire [              `SFM_PORTS-1:0] s_status_present,
    input  wire [              `SFM_PORTS-1:0] s_status_excluded,
    input  wire [              `SFM_PORTS-1:0] s_status_bad,
    input  wire [              `SFM_PORTS-1:0] s_status_halo,
    input  wire [             `SFM_XNUM_W-1:0] s_status_xnum,
    input  wire [              `SFM_PORTS-1:0] s_status_offset_valid,
    input  wire [`SFM_PORTS*`SFM_OFFSET_W-1:0] s_status_offset,
    input  wire [              `SFM_PORTS-1:0] s_status_clu_present,
    input  wire [              `SFM_PORTS-1:0] s_status_clu_excluded,
    input  wire [              `SFM_PORTS-1:0] s_status_clu_bad,
    output wire                                s_apb_pready,
    output wire [                        31:0] s_apb_prdata,
    output wire                                s_apb_pslverr,
    output wire [           `SFM_DELAYS_W-1:0] m_cfg_delay
);

  localparam integer ADDR_W = `SFM_APB_ADDR_W;
  localparam integer WORD_ADDR_W = ADDR_W - 2;
  localparam integer PORTS = `SFM_PORTS;
  localparam integer PORT_IDX_W = `SFM_PORT_IDX_W;
  localparam integer DELAY_W = `SFM_DELAY_W;
  localparam integer DELAYS_W = `SFM_DELAYS_W;
  localparam integer OFFSET_W = `SFM_OFFSET_W;
  localparam integer XNUM_W = `SFM_XNUM_W;
  localparam integer CNT_W = `SFM_CNT_W;
  localparam integer STATUS_W = 4 * PORTS + XNUM_W;
  localparam integer CLU_STATUS_W = 3 * PORTS;
  localparam [CNT_W-1:0] COUNT_MAX = {CNT_W{1'b1}};
  localparam [CNT_W-1:0] COUNT_ONE = {{(CNT_W - 1) {1'b0}}, 1'b1};

  // Word groups of 16 bytes, with the port in the word address bits 1:0
  localparam integer GROUP_W = 4;
  localparam [GROUP_W-1:0] GROUP_CONTROL = 4'd0;
  localparam [GROUP_W-1:0] GROUP_DELAY = 4'd1;
  localparam [GROUP_W-1:0] GROUP_OFFSET = 4'd2;
  localparam [GROUP_W-1:0] GROUP_ABSENT = 4'd4;
  localparam [GROUP_W-1:0] GROUP_EXCLUDED = 4'd5;
  localparam [GROUP_W-1:0] GROUP_BAD = 4'd6;
  localparam [GROUP_W-1:0] GROUP_CLU_ABSENT = 4'd7;
  localparam [GROUP_W-1:0] GROUP_CLU_EXCLUDED = 4'd8;
  localparam [GROUP_W-1:0] GROUP_CLU_BAD = 4'd9;
  localparam integer PAGE_W = WORD_ADDR_W - GROUP_W - PORT_IDX_W;

  // Words of the control group
  localparam [PORT_IDX_W-1:0] WORD_ID = 2'd0;
  localparam [PORT_IDX_W-1:0] WORD_CTRL = 2'd1;
  localparam [PORT_IDX_W-1:0] WORD_STATUS = 2'd2;
  localparam [PORT_IDX_W-1:0] WORD_CLU_STATUS = 2'd3;

  // CTRL fields
  localparam integer CTRL_CNT_CLEAR = 0;

  reg decision_reg;
  reg open_reg;
  reg [WORD_ADDR_W-1:0] access_addr_reg;
  reg access_write_reg;
  reg [DELAY_W-1:0] wdata_reg;
  reg wstrb_reg;
  reg [31:0] control_word_reg;
  reg [DELAY_W-1:0] delay_word_reg;
  reg [OFFSET_W-1:0] offset_word_reg;
  reg [CNT_W-1:0] absent_word_reg;
  reg [CNT_W-1:0] excluded_word_reg;
  reg [CNT_W-1:0] bad_word_reg;
  reg [CNT_W-1:0] clu_absent_word_reg;
  reg [CNT_W-1:0] clu_excluded_word_reg;
  reg [CNT_W-1:0] clu_bad_word_reg;
  reg pready_reg;
  reg [31:0] prdata_reg;
  reg pslverr_reg;
  reg write_ok_reg;
  reg clear_reg;

  reg slot_valid_reg;
  reg update_reg;
  reg [PORTS-1:0] slot_present_reg;
  reg [PORTS-1:0] slot_excluded_reg;
  reg [PORTS-1:0] slot_bad_reg;
  reg [PORTS-1:0] slot_halo_reg;
  reg [XNUM_W-1:0] slot_xnum_reg;
  reg [PORTS-1:0] slot_offset_valid_reg;
  reg [PORTS*OFFSET_W-1:0] slot_offset_reg;
  reg [PORTS-1:0] slot_clu_present_reg;
  reg [PORTS-1:0] slot_clu_excluded_reg;
  reg [PORTS-1:0] slot_clu_bad_reg;

  reg [DELAYS_W-1:0] delay_reg;
  reg [STATUS_W-1:0] status_reg;
  reg status_ran_reg;
  reg [PORTS*OFFSET_W-1:0] offset_reg;
  reg [PORTS*CNT_W-1:0] absent_count_reg;
  reg [PORTS*CNT_W-1:0] excluded_count_reg;
  reg [PORTS*CNT_W-1:0] bad_count_reg;
  reg [CLU_STATUS_W-1:0] clu_status_reg;
  reg [PORTS*CNT_W-1:0] clu_absent_count_reg;
  reg [PORTS*CNT_W-1:0] clu_excluded_count_reg;
  reg [PORTS*CNT_W-1:0] clu_bad_count_reg;

  reg [DELAY_W-1:0] delay_word;
  reg [OFFSET_W-1:0] offset_word;
  reg [CNT_W-1:0] absent_count_word;
  reg [CNT_W-1:0] excluded_count_word;
  reg [CNT_W-1:0] bad_count_word;
  reg [CNT_W-1:0] clu_absent_count_word;
  reg [CNT_W-1:0] clu_excluded_count_word;
  reg [CNT_W-1:0] clu_bad_count_word;
  reg [31:0] control_word;
  reg [31:0] read_word;
  reg [PORTS*OFFSET_W-1:0] offset_next;
  reg [PORTS*CNT_W-1:0] absent_count_next;
  reg [PORTS*CNT_W-1:0] excluded_count_next;
  reg [PORTS*CNT_W-1:0] bad_count_next;
  reg [PORTS*CNT_W-1:0] clu_absent_count_next;
  reg [PORTS*CNT_W-1:0] clu_excluded_count_next;
  reg [PORTS*CNT_W-1:0] clu_bad_count_next;

  // Gather the inputs that the map ignores
  // Address bits 1:0, PPROT and the write bytes above the DELAY field carry
  // no meaning here. Lint skips this net by its name and its attribute.
  (* maybe_unused *)
  wire unused_apb = &{1'b0, s_apb_paddr[1:0], s_apb_pprot, s_apb_pwdata[31:DELAY_W], s_apb_pstrb[3:1]};

  wire setup = s_apb_psel & ~s_apb_penable;

  // Find an access phase whose setup phase a reset cleared
  // The master holds such an access until PREADY, so it is answered with an
  // error in the next clock. It has no decision, so it returns zero and
  // writes nothing.
  wire held_access = s_apb_psel & s_apb_penable & ~open_reg;

  // Mark a transfer open from its setup phase until its PREADY
  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg <= 1'b0;
    end else if (setup | held_access) begin
      open_reg <= 1'b1;
    end else if (pready_reg) begin
      open_reg <= 1'b0;
    end
  end

  // Copy the transfer in the setup clock
  always @(posedge clk) begin
    if (!rst_n) begin
      decision_reg     <= 1'b0;
      access_addr_reg  <= {WORD_ADDR_W{1'b0}};
      access_write_reg <= 1'b0;
    end else begin
      decision_reg <= setup;
      if (setup) begin
        access_addr_reg  <= s_apb_paddr[ADDR_W-1:2];
        access_write_reg <= s_apb_pwrite;
      end
    end
  end

  always @(posedge clk) begin
    if (setup) begin
      wdata_reg <= s_apb_pwdata[DELAY_W-1:0];
      wstrb_reg <= s_apb_pstrb[0];
    end
  end

  // Select the port word of every register group in the setup clock
  // The words are taken in the setup clock, because a slot update or a clear
  // in that clock must not reach a read whose setup phase came before it.
  // Only the port is selected here, behind the input delay of the address,
  // and the group is selected in the decision clock.
  wire [PORT_IDX_W-1:0] setup_port = s_apb_paddr[PORT_IDX_W+1:2];

  // Pick the port word of each array
  integer port;
  always @* begin
    delay_word          = {DELAY_W{1'b0}};
    offset_word         = {OFFSET_W{1'b0}};
    absent_count_word   = {CNT_W{1'b0}};
    excluded_count_word = {CNT_W{1'b0}};
    bad_count_word      = {CNT_W{1'b0}};
    for (port = 0; port < PORTS; port = port + 1) begin
      if (setup_port == port[PORT_IDX_W-1:0]) begin
        delay_word          = delay_reg[DELAY_W*port+:DELAY_W];
        offset_word         = offset_reg[OFFSET_W*port+:OFFSET_W];
        absent_count_word   = absent_count_reg[CNT_W*port+:CNT_W];
        excluded_count_word = excluded_count_reg[CNT_W*port+:CNT_W];
        bad_count_word      = bad_count_reg[CNT_W*port+:CNT_W];
      end
    end
  end

  // Pick the port word of each cluster array
  integer clu_port;
  always @* begin
    clu_absent_count_word   = {CNT_W{1'b0}};
    clu_excluded_count_word = {CNT_W{1'b0}};
    clu_bad_count_word      = {CNT_W{1'b0}};
    for (clu_port = 0; clu_port < PORTS; clu_port = clu_port + 1) begin
      if (setup_port == clu_port[PORT_IDX_W-1:0]) begin
        clu_absent_count_word   = clu_absent_count_reg[CNT_W*clu_port+:CNT_W];
        clu_excluded_count_word = clu_excluded_count_reg[CNT_W*clu_port+:CNT_W];
        clu_bad_count_word      = clu_bad_count_reg[CNT_W*clu_port+:CNT_W];
      end
    end
  end

  // Pick the word of the control group
  wire [31:0] status_word = {status_ran_reg, {(31 - STATUS_W) {1'b0}}, status_reg};
  wire [31:0] clu_status_word = {status_ran_reg, {(31 - CLU_STATUS_W) {1'b0}}, clu_status_reg};

  always @* begin
    case (setup_port)
      WORD_ID:         control_word = `SFM_ID;
      WORD_STATUS:     control_word = status_word;
      WORD_CLU_STATUS: control_word = clu_status_word;
      default:         control_word = 32'd0;
    endcase
  end

  always @(posedge clk) begin
    if (setup) begin
      control_word_reg      <= control_word;
      delay_word_reg        <= delay_word;
      offset_word_reg       <= offset_word;
      absent_word_reg       <= absent_count_word;
      excluded_word_reg     <= excluded_count_word;
      bad_word_reg          <= bad_count_word;
      clu_absent_word_reg   <= clu_absent_count_word;
      clu_excluded_word_reg <= clu_excluded_count_word;
      clu_bad_word_reg      <= clu_bad_count_word;
    end
  end

  // Decode the copied address in the decision clock
  wire access_page = access_addr_reg[WORD_ADDR_W-1:GROUP_W+PORT_IDX_W] == {PAGE_W{1'b0}};
  wire [GROUP_W-1:0] access_group = access_addr_reg[GROUP_W+PORT_IDX_W-1:PORT_IDX_W];
  wire [PORT_IDX_W-1:0] access_port = access_addr_reg[PORT_IDX_W-1:0];
  wire control_group = access_page & (access_group == GROUP_CONTROL);
  wire delay_group = access_page & (access_group == GROUP_DELAY);
  wire ctrl_word = control_group & (access_port == WORD_CTRL);

  wire array_group = (access_group == GROUP_OFFSET) |
                     (access_group == GROUP_ABSENT) |
                     (access_group == GROUP_EXCLUDED) |
                     (access_group == GROUP_BAD) |
                     (access_group == GROUP_CLU_ABSENT) |
                     (access_group == GROUP_CLU_EXCLUDED) |
                     (access_group == GROUP_CLU_BAD);
  wire hit = control_group | delay_group | (access_page & array_group);
  wire writable = ctrl_word | delay_group;
  wire error = ~hit | (access_write_reg & ~writable);

  // Select the group word of the copied address
  always @* begin
    case (access_group)
      GROUP_CONTROL:      read_word = control_word_reg;
      GROUP_DELAY:        read_word = {{(32 - DELAY_W) {1'b0}}, delay_word_reg};
      GROUP_OFFSET:       read_word = {{(32 - OFFSET_W) {1'b0}}, offset_word_reg};
      GROUP_ABSENT:       read_word = {{(32 - CNT_W) {1'b0}}, absent_word_reg};
      GROUP_EXCLUDED:     read_word = {{(32 - CNT_W) {1'b0}}, excluded_word_reg};
      GROUP_BAD:          read_word = {{(32 - CNT_W) {1'b0}}, bad_word_reg};
      GROUP_CLU_ABSENT:   read_word = {{(32 - CNT_W) {1'b0}}, clu_absent_word_reg};
      GROUP_CLU_EXCLUDED: read_word = {{(32 - CNT_W) {1'b0}}, clu_excluded_word_reg};
      GROUP_CLU_BAD:      read_word = {{(32 - CNT_W) {1'b0}}, clu_bad_word_reg};
      default:            read_word = 32'd0;
    endcase
  end

  // Answer in the clock after the decision
  always @(posedge clk) begin
    if (!rst_n) begin
      pready_reg   <= 1'b0;
      pslverr_reg  <= 1'b0;
      prdata_reg   <= 32'd0;
      write_ok_reg <= 1'b0;
    end else begin
      pready_reg   <= decision_reg | held_access;
      pslverr_reg  <= (decision_reg & error) | held_access;
      prdata_reg   <= {32{decision_reg & ~access_write_reg & ~error}} & read_word;
      write_ok_reg <= decision_reg & access_write_reg & ~error;
    end
  end

  // Apply an accepted write in the clock it completes
  wire write_byte0 = write_ok_reg & wstrb_reg;

  integer write_port;
  always @(posedge clk) begin
    if (!rst_n) begin
      delay_reg <= {DELAYS_W{1'b0}};
    end else begin
      for (write_port = 0; write_port < PORTS; write_port = write_port + 1) begin
        if (write_byte0 && delay_group && access_port == write_port[PORT_IDX_W-1:0]) begin
          delay_reg[DELAY_W*write_port+:DELAY_W] <= wdata_reg;
        end
      end
    end
  end

  // Pulse the counter clear
  always @(posedge clk) begin
    if (!rst_n) begin
      clear_reg <= 1'b0;
    end else begin
      clear_reg <= write_byte0 & ctrl_word & wdata_reg[CTRL_CNT_CLEAR];
    end
  end

  // Take the slot status on entry
  always @(posedge clk) begin
    if (!rst_n) begin
      slot_valid_reg <= 1'b0;
      update_reg     <= 1'b0;
    end else begin
      slot_valid_reg <= s_status_valid;
      update_reg     <= slot_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s_status_valid) begin
      slot_present_reg      <= s_status_present;
      slot_excluded_reg     <= s_status_excluded;
      slot_bad_reg          <= s_status_bad;
      slot_halo_reg         <= s_status_halo;
      slot_xnum_reg         <= s_status_xnum;
      slot_offset_valid_reg <= s_status_offset_valid;
      slot_offset_reg       <= s_status_offset;
      slot_clu_present_reg  <= s_status_clu_present;
      slot_clu_excluded_reg <= s_status_clu_excluded;
      slot_clu_bad_reg      <= s_status_clu_bad;
    end
  end

  // Step a counter
  // A clear that meets a counted slot leaves 1, so the event is not lost.
  function automatic [CNT_W-1:0] count_step;
    input [CNT_W-1:0] count;
    input count_event;
    input clear;
    begin
      if (clear) begin
        count_step = count_event ? COUNT_ONE : {CNT_W{1'b0}};
      end else if (count_event && count != COUNT_MAX) begin
        count_step = count + COUNT_ONE;
      end else begin
        count_step = count;
      end
    end
  endfunction

  // Count the slot and take its offsets
  integer count_port;
  always @* begin
    for (count_port = 0; count_port < PORTS; count_port = count_port + 1) begin
      absent_count_next[CNT_W*count_port+:CNT_W] = count_step(
        absent_count_reg[CNT_W*count_port+:CNT_W],
        update_reg & ~slot_present_reg[count_port],
        clear_reg
      );
      excluded_count_next[CNT_W*count_port+:CNT_W] = count_step(
        excluded_count_reg[CNT_W*count_port+:CNT_W],
        update_reg & slot_excluded_reg[count_port],
        clear_reg
      );
      bad_count_next[CNT_W*count_port+:CNT_W] = count_step(
          bad_count_reg[CNT_W*count_port+:CNT_W], update_reg & slot_bad_reg[count_port], clear_reg);
      clu_absent_count_next[CNT_W*count_port+:CNT_W] = count_step(
        clu_absent_count_reg[CNT_W*count_port+:CNT_W],
        update_reg & ~slot_clu_present_reg[count_port],
        clear_reg
      );
      clu_excluded_count_next[CNT_W*count_port+:CNT_W] = count_step(
        clu_excluded_count_reg[CNT_W*count_port+:CNT_W],
        update_reg & slot_clu_excluded_reg[count_port],
        clear_reg
      );
      clu_bad_count_next[CNT_W*count_port+:CNT_W] = count_step(
        clu_bad_count_reg[CNT_W*count_port+:CNT_W],
        update_reg & slot_clu_bad_reg[count_port],
        clear_reg
      );
      if (update_reg && slot_offset_valid_reg[count_port]) begin
        offset_next[OFFSET_W*count_port+:OFFSET_W] = slot_offset_reg[OFFSET_W*count_port+:OFFSET_W];
      end else if (clear_reg) begin
        offset_next[OFFSET_W*count_port+:OFFSET_W] = {OFFSET_W{1'b0}};
      end else begin
        offset_next[OFFSET_W*count_port+:OFFSET_W] = offset_reg[OFFSET_W*count_port+:OFFSET_W];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      absent_count_reg   <= {(PORTS * CNT_W) {1'b0}};
      excluded_count_reg <= {(PORTS * CNT_W) {1'b0}};
      bad_count_reg      <= {(PORTS * CNT_W) {1'b0}};
      offset_reg         <= {(PORTS * OFFSET_W) {1'b0}};
    end else begin
      absent_count_reg   <= absent_count_next;
      excluded_count_reg <= excluded_count_next;
      bad_count_reg      <= bad_count_next;
      offset_reg         <= offset_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      clu_absent_count_reg   <= {(PORTS * CNT_W) {1'b0}};
      clu_excluded_count_reg <= {(PORTS * CNT_W) {1'b0}};
      clu_bad_count_reg      <= {(PORTS * CNT_W) {1'b0}};
    end else begin
      clu_absent_count_reg   <= clu_absent_count_next;
      clu_excluded_count_reg <= clu_excluded_count_next;
      clu_bad_count_reg      <= clu_bad_count_next;
    end
  end

  // Update STATUS for the slot
  always @(posedge clk) begin
    if (!rst_n) begin
      status_reg <= {STATUS_W{1'b0}};
      status_ran_reg <= 1'b0;
    end else if (update_reg) begin
      status_reg <= {
        slot_xnum_reg, slot_halo_reg, slot_bad_reg, slot_excluded_reg, slot_present_reg
      };
      status_ran_reg <= 1'b1;
    end
  end

  // Update CLU_STATUS with STATUS
  always @(posedge clk) begin
    if (!rst_n) begin
      clu_status_reg <= {CLU_STATUS_W{1'b0}};
    end else if (update_reg) begin
      clu_status_reg <= {slot_clu_bad_reg, slot_clu_excluded_reg, slot_clu_present_reg};
    end
  end

  // Gate ready with the reset input so that an access phase in the first
  // reset clock does not complete, because the write it carries is dropped
  assign s_apb_pready  = pready_reg & rst_n;
  assign s_apb_prdata  = prdata_reg;
  assign s_apb_pslverr = pslverr_reg;
  assign m_cfg_delay   = delay_reg;

endmodule
