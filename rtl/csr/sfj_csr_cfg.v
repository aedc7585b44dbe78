// Shadow configuration registers
`include "sfj_defs.vh"

module sfj_csr_cfg (
    input  wire                                   clk,
    input  wire                                   rst_n,
    input  wire [            `SFJ_APB_ADDR_W-3:0] s_word_addr,
    input  wire                                   s_write,
    input  wire                                   s_write_apply,
    input  wire [                           31:0] s_wdata,
    input  wire [                           31:0] s_wmask,
    input  wire                                   s_swap_busy,
    output reg                                    m_hit,
    output wire                                   m_refuse,
    output reg  [                           31:0] m_rdata,
    output wire [                  `SFJ_ET_W-1:0] m_cfg_noise,
    output wire [                  `SFJ_ET_W-1:0] m_cfg_cap,
    output wire [       `SFJ_SIZES*`SFJ_ET_W-1:0] m_cfg_seed,
    output wire [   `SFJ_SIZES*`SFJ_JET_ET_W-1:0] m_cfg_sum_thr,
    output wire [`SFJ_CNT_THRS*`SFJ_JET_ET_W-1:0] m_cfg_cnt_thr,
    output wire [      `SFJ_EDGES*`SFJ_SUM_W-1:0] m_cfg_edge,
    output wire [             `SFJ_MASK_BITS-1:0] m_cfg_mask,
    output wire [     `SFJ_COEFS*`SFJ_COEF_W-1:0] m_cfg_coef,
    output wire [           `SFJ_MHT_TABLE_W-1:0] m_cfg_mht_cos,
    output wire [           `SFJ_MHT_TABLE_W-1:0] m_cfg_mht_sin,
    output wire [             `SFJ_HEIGHTS_W-1:0] m_cfg_height,
    output wire [                  `SFJ_ET_W-1:0] m_cfg_noise_em,
    output wire [                  `SFJ_ET_W-1:0] m_cfg_noise_had,
    output wire [             `SFJ_CLU_ROI_W-1:0] m_cfg_roi_thr,
    output wire [              `SFJ_EG_THR_W-1:0] m_cfg_eg_thr,
    output wire [         `SFJ_EG_HAD_VETO_W-1:0] m_cfg_eg_had_veto,
    output wire [                 `SFJ_ISO_W-1:0] m_cfg_eg_em_iso,
    output wire [                 `SFJ_ISO_W-1:0] m_cfg_eg_had_iso,
    output wire [              `SFJ_CLU_TC_W-1:0] m_cfg_tau_thr,
    output wire [                 `SFJ_ISO_W-1:0] m_cfg_tau_em_iso
);

  localparam integer WORD_ADDR_W = `SFJ_APB_ADDR_W - 2;
  localparam integer SIZES = `SFJ_SIZES;
  localparam integer ET_W = `SFJ_ET_W;
  localparam integer THR_W = `SFJ_JET_ET_W;
  localparam integer CNT_THRS = `SFJ_CNT_THRS;
  localparam integer EDGE_W = `SFJ_SUM_W;
  localparam integer EDGES = `SFJ_EDGES;
  localparam integer MASK_BITS = `SFJ_MASK_BITS;
  localparam integer MASK_WORDS = MASK_BITS / 32;
  localparam [1:0] SIZE_END = `SFJ_SIZES;
  localparam integer EDGES_PER_SIZE = `SFJ_ET_EDGES;
  localparam [2:0] EDGE_END = `SFJ_ET_EDGES;
  localparam [5:0] MASK_END = 6'd35;
  localparam [7:0] COEF_END = `SFJ_COEFS;
  localparam integer COEF_W = `SFJ_COEF_W;
  localparam integer COEFS = `SFJ_COEFS;
  localparam integer MHT_W = `SFJ_MHT_COEF_W;
  localparam integer MHT_COLS = `SFJ_MHT_TABLE_W / `SFJ_MHT_COEF_W;
  localparam integer HEIGHT_W = `SFJ_HEIGHT_W;
  localparam integer HEIGHTS_W = `SFJ_HEIGHTS_W;
  localparam integer HEIGHT_FIELD_W = 4;
  localparam [HEIGHT_FIELD_W-1:0] HEIGHT_MAX = `SFJ_HEIGHT_MAX;

  // Cluster path registers from ADDR_CLU on: NOISE_EM, NOISE_HAD, ROI_THR,
  // EG_THR, EG_HAD_VETO, EG_EM_ISO, EG_HAD_ISO, TAU_THR, TAU_EM_ISO
  localparam integer CLUS = 9;
  localparam integer CLU_SLOT_W = 14;

  // Width and reset value of a cluster path register
  function automatic integer clu_width;
    input integer clu_index;
    begin
      case (clu_index)
        0, 1:    clu_width = `SFJ_ET_W;
        2:       clu_width = `SFJ_CLU_ROI_W;
        3:       clu_width = `SFJ_EG_THR_W;
        4:       clu_width = `SFJ_EG_HAD_VETO_W;
        7:       clu_width = `SFJ_CLU_TC_W;
        default: clu_width = `SFJ_ISO_W;
      endcase
    end
  endfunction

  function automatic [CLU_SLOT_W-1:0] clu_reset;
    input integer clu_index;
    begin
      case (clu_index)
        0:       clu_reset = {{(CLU_SLOT_W - `SFJ_ET_W) {1'b0}}, `SFJ_NOISE_EM_RESET};
        1:       clu_reset = {{(CLU_SLOT_W - `SFJ_ET_W) {1'b0}}, `SFJ_NOISE_HAD_RESET};
        2:       clu_reset = {{(CLU_SLOT_W - `SFJ_CLU_ROI_W) {1'b0}}, `SFJ_ROI_THR_RESET};
        3:       clu_reset = {{(CLU_SLOT_W - `SFJ_EG_THR_W) {1'b0}}, `SFJ_EG_THR_RESET};
        4:       clu_reset = {{(CLU_SLOT_W - `SFJ_EG_HAD_VETO_W) {1'b0}}, `SFJ_EG_HAD_VETO_RESET};
        5:       clu_reset = `SFJ_EG_EM_ISO_RESET;
        6:       clu_reset = `SFJ_EG_HAD_ISO_RESET;
        7:       clu_reset = {{(CLU_SLOT_W - `SFJ_CLU_TC_W) {1'b0}}, `SFJ_TAU_THR_RESET};
        default: clu_reset = `SFJ_TAU_EM_ISO_RESET;
      endcase
    end
  endfunction

  // Reset values
  localparam [ET_W-1:0] NOISE_RESET = 10'd0;
  localparam [ET_W-1:0] CAP_RESET = 10'd0;
  localparam [ET_W-1:0] SEED_RESET = 10'd10;
  localparam [THR_W-1:0] THR_RESET = 14'd0;
  localparam [EDGE_W-1:0] EDGE_RESET = 17'h1FFFF;
  localparam [COEF_W-1:0] COEF_RESET = 12'h400;
  localparam [MHT_W-1:0] MHT_RESET = 12'h000;
  localparam [HEIGHTS_W-1:0] HEIGHT_RESET = `SFJ_HEIGHTS_RESET;

  // Word addresses
  localparam [WORD_ADDR_W-1:0] ADDR_NOISE = 14'h0010;
  localparam [WORD_ADDR_W-1:0] ADDR_CAP = 14'h0011;
  localparam [WORD_ADDR_W-1:0] ADDR_SEED = 14'h0012;
  localparam [WORD_ADDR_W-1:0] ADDR_SUM_THR = 14'h0016;
  localparam [WORD_ADDR_W-1:0] ADDR_WIN_HEIGHT = 14'h0019;
  localparam [WORD_ADDR_W-1:0] ADDR_CNT_THR = 14'h001C;
  localparam [WORD_ADDR_W-1:0] ADDR_CLU = 14'h0028;
  localparam [WORD_ADDR_W-7:0] PAGE_EDGE = 8'h01;
  localparam [WORD_ADDR_W-7:0] PAGE_MASK = 8'h02;
  localparam [WORD_ADDR_W-9:0] PAGE_COEF = 6'h01;
  localparam [WORD_ADDR_W-6:0] PAGE_MHT = 9'h006;

  reg [ET_W-1:0] noise_reg;
  reg [ET_W-1:0] cap_reg;
  reg [SIZES*ET_W-1:0] seed_reg;
  reg [SIZES*THR_W-1:0] sum_thr_reg;
  reg [CNT_THRS*THR_W-1:0] cnt_thr_reg;
  reg [EDGES*EDGE_W-1:0] edge_reg;
  reg [MASK_BITS-1:0] mask_reg;
  reg [COEFS*COEF_W-1:0] coef_reg;
  reg [MHT_COLS*MHT_W-1:0] mht_cos_reg;
  reg [MHT_COLS*MHT_W-1:0] mht_sin_reg;
  reg [HEIGHTS_W-1:0] height_reg;
  wire [CLUS*CLU_SLOT_W-1:0] clu_value;

  // Decode the pages for the hit
  wire [1:0] edge_size = s_word_addr[4:3];
  wire [2:0] edge_number = s_word_addr[2:0];
  wire edge_hit = (s_word_addr[WORD_ADDR_W-1:6] == PAGE_EDGE) & ~s_word_addr[5] &
                  (edge_size < SIZE_END) & (edge_number < EDGE_END);

  wire [5:0] mask_index = s_word_addr[5:0];
  wire mask_hit = (s_word_addr[WORD_ADDR_W-1:6] == PAGE_MASK) & (mask_index < MASK_END);

  wire [7:0] coef_index = s_word_addr[7:0];
  wire coef_hit = (s_word_addr[WORD_ADDR_W-1:8] == PAGE_COEF) & (coef_index < COEF_END);

  wire mht_hit = s_word_addr[WORD_ADDR_W-1:5] == PAGE_MHT;

  // Decide the hit in the decision clock
  integer index;
  always @* begin
    m_hit = edge_hit | mask_hit | coef_hit | mht_hit | (s_word_addr == ADDR_NOISE) |
            (s_word_addr == ADDR_CAP) | (s_word_addr == ADDR_WIN_HEIGHT);
    for (index = 0; index < SIZES; index = index + 1) begin
      m_hit = m_hit | (s_word_addr == ADDR_SEED + index[WORD_ADDR_W-1:0]) |
              (s_word_addr == ADDR_SUM_THR + index[WORD_ADDR_W-1:0]);
    end
    for (index = 0; index < CNT_THRS; index = index + 1) begin
      m_hit = m_hit | (s_word_addr == ADDR_CNT_THR + index[WORD_ADDR_W-1:0]);
    end
    for (index = 0; index < CLUS; index = index + 1) begin
      m_hit = m_hit | (s_word_addr == ADDR_CLU + index[WORD_ADDR_W-1:0]);
    end
  end

  // Check the strobed WIN_HEIGHT fields
  // The held set is always in range, so a field can only leave the range
  // through a strobed byte. Each written field is compared as 4 bits and its
  // strobe gates the result last, which keeps the wide strobe net off the
  // compares.
  wire [HEIGHTS_W-1:0] height_merged;
  wire [SIZES-1:0] height_field_illegal;
  wire [SIZES*HEIGHT_FIELD_W-1:0] height_word;
  genvar height_size;
  generate
    for (height_size = 0; height_size < SIZES; height_size = height_size + 1) begin : g_height
      localparam integer HALF = `SFJ_HALF(height_size);
      localparam [HEIGHT_FIELD_W-1:0] HEIGHT_MIN = HALF[HEIGHT_FIELD_W-1:0];
      wire strobed = s_wmask[HEIGHT_FIELD_W*height_size];
      wire [HEIGHT_FIELD_W-1:0] written = s_wdata[HEIGHT_FIELD_W*height_size+:HEIGHT_FIELD_W];
      assign height_field_illegal[height_size] = strobed &
                                                 ((written < HEIGHT_MIN) | (written > HEIGHT_MAX));
      assign height_merged[HEIGHT_W*height_size+:HEIGHT_W] =
          strobed ? written[HEIGHT_W-1:0] : height_reg[HEIGHT_W*height_size+:HEIGHT_W];
      assign height_word[HEIGHT_FIELD_W*height_size+:HEIGHT_FIELD_W] = {
        1'b0, height_reg[HEIGHT_W*height_size+:HEIGHT_W]
      };
    end
  endgenerate

  // Refuse shadow writes while a swap is busy, and heights out of range
  wire height_illegal = (s_word_addr == ADDR_WIN_HEIGHT) & (|height_field_illegal);
  assign m_refuse = m_hit & s_write & (s_swap_busy | height_illegal);

  // Decode the access address, one select per register word
  wire edge_page = (s_word_addr[WORD_ADDR_W-1:6] == PAGE_EDGE) & ~s_word_addr[5];
  wire mask_page = s_word_addr[WORD_ADDR_W-1:6] == PAGE_MASK;
  wire coef_page = s_word_addr[WORD_ADDR_W-1:8] == PAGE_COEF;
  wire mht_cos_page = (s_word_addr[WORD_ADDR_W-1:5] == PAGE_MHT) & ~s_word_addr[4];
  wire mht_sin_page = (s_word_addr[WORD_ADDR_W-1:5] == PAGE_MHT) & s_word_addr[4];

  // Split the word index into one-hot nibbles
  // Every select is an AND of a page and two nibble lines, which keeps the
  // load on the address small.
  reg [15:0] index_low;
  reg [15:0] index_high;
  always @* begin
    for (index = 0; index < 16; index = index + 1) begin
      index_low[index]  = s_word_addr[3:0] == index[3:0];
      index_high[index] = s_word_addr[7:4] == index[3:0];
    end
  end

  reg noise_sel_next;
  reg cap_sel_next;
  reg [SIZES-1:0] seed_sel_next;
  reg [SIZES-1:0] sum_thr_sel_next;
  reg [CNT_THRS-1:0] cnt_thr_sel_next;
  reg [EDGES-1:0] edge_sel_next;
  reg [MASK_WORDS-1:0] mask_sel_next;
  reg [COEFS-1:0] coef_sel_next;
  reg [MHT_COLS-1:0] mht_cos_sel_next;
  reg [MHT_COLS-1:0] mht_sin_sel_next;
  reg height_sel_next;
  reg [CLUS-1:0] clu_sel_next;
  integer size;
  integer number;
  always @* begin
    noise_sel_next = s_word_addr == ADDR_NOISE;
    cap_sel_next = s_word_addr == ADDR_CAP;
    height_sel_next = s_word_addr == ADDR_WIN_HEIGHT;
    for (index = 0; index < SIZES; index = index + 1) begin
      seed_sel_next[index]    = s_word_addr == ADDR_SEED + index[WORD_ADDR_W-1:0];
      sum_thr_sel_next[index] = s_word_addr == ADDR_SUM_THR + index[WORD_ADDR_W-1:0];
    end
    for (index = 0; index < CNT_THRS; index = index + 1) begin
      cnt_thr_sel_next[index] = s_word_addr == ADDR_CNT_THR + index[WORD_ADDR_W-1:0];
    end
    for (index = 0; index < CLUS; index = index + 1) begin
      clu_sel_next[index] = s_word_addr == ADDR_CLU + index[WORD_ADDR_W-1:0];
    end
    for (size = 0; size < SIZES; size = size + 1) begin
      for (number = 0; number < EDGES_PER_SIZE; number = number + 1) begin
        edge_sel_next[EDGES_PER_SIZE*size+number] = edge_page &
                                                    (s_word_addr[4:0] == {size[1:0], number[2:0]});
      end
    end
    for (index = 0; index < MASK_WORDS; index = index + 1) begin
      mask_sel_next[index] = mask_page & (s_word_addr[5:4] == index[5:4]) & index_low[index%16];
    end
    for (index = 0; index < COEFS; index = index + 1) begin
      coef_sel_next[index] = coef_page & index_high[index/16] & index_low[index%16];
    end
    for (index = 0; index < MHT_COLS; index = index + 1) begin
      mht_cos_sel_next[index] = mht_cos_page & index_low[index];
      mht_sin_sel_next[index] = mht_sin_page & index_low[index];
    end
  end

  // Hold the selects for the write
  // The address is held through the access, so in the clock in which a
  // write completes they name its word, and the wide write enables start
  // from flip-flops.
  reg noise_sel_reg;
  reg cap_sel_reg;
  reg [SIZES-1:0] seed_sel_reg;
  reg [SIZES-1:0] sum_thr_sel_reg;
  reg [CNT_THRS-1:0] cnt_thr_sel_reg;
  reg [EDGES-1:0] edge_sel_reg;
  reg [MASK_WORDS-1:0] mask_sel_reg;
  reg [COEFS-1:0] coef_sel_reg;
  reg [MHT_COLS-1:0] mht_cos_sel_reg;
  reg [MHT_COLS-1:0] mht_sin_sel_reg;
  reg height_sel_reg;
  reg [CLUS-1:0] clu_sel_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      noise_sel_reg   <= 1'b0;
      cap_sel_reg     <= 1'b0;
      seed_sel_reg    <= {SIZES{1'b0}};
      sum_thr_sel_reg <= {SIZES{1'b0}};
      cnt_thr_sel_reg <= {CNT_THRS{1'b0}};
      edge_sel_reg    <= {EDGES{1'b0}};
      mask_sel_reg    <= {MASK_WORDS{1'b0}};
      coef_sel_reg    <= {COEFS{1'b0}};
      mht_cos_sel_reg <= {MHT_COLS{1'b0}};
      mht_sin_sel_reg <= {MHT_COLS{1'b0}};
      height_sel_reg  <= 1'b0;
      clu_sel_reg     <= {CLUS{1'b0}};
    end else begin
      noise_sel_reg   <= noise_sel_next;
      cap_sel_reg     <= cap_sel_next;
      seed_sel_reg    <= seed_sel_next;
      sum_thr_sel_reg <= sum_thr_sel_next;
      cnt_thr_sel_reg <= cnt_thr_sel_next;
      edge_sel_reg    <= edge_sel_next;
      mask_sel_reg    <= mask_sel_next;
      coef_sel_reg    <= coef_sel_next;
      mht_cos_sel_reg <= mht_cos_sel_next;
      mht_sin_sel_reg <= mht_sin_sel_next;
      height_sel_reg  <= height_sel_next;
      clu_sel_reg     <= clu_sel_next;
    end
  end

  // Select the missing-HT table word by the low nibble alone
  // The tables join the read word as one word, not as 32 selects. With a
  // select per word, the low bits of the read word missed the clock behind
  // the coefficient page decode.
  reg [MHT_W-1:0] mht_cos_word;
  reg [MHT_W-1:0] mht_sin_word;
  always @* begin
    mht_cos_word = {MHT_W{1'b0}};
    mht_sin_word = {MHT_W{1'b0}};
    for (index = 0; index < MHT_COLS; index = index + 1) begin
      mht_cos_word = mht_cos_word | ({MHT_W{index_low[index]}} & mht_cos_reg[MHT_W*index+:MHT_W]);
      mht_sin_word = mht_sin_word | ({MHT_W{index_low[index]}} & mht_sin_reg[MHT_W*index+:MHT_W]);
    end
  end

  wire [MHT_W-1:0] mht_word = s_word_addr[4] ? mht_sin_word : mht_cos_word;

  // Read the addressed register in the decision clock
  // The selects are exclusive, so the words are ORed rather than prioritized.
  always @* begin
    m_rdata = ({32{noise_sel_next}} & {{(32 - ET_W) {1'b0}}, noise_reg}) |
              ({32{cap_sel_next}} & {{(32 - ET_W) {1'b0}}, cap_reg});
    for (index = 0; index < SIZES; index = index + 1) begin
      m_rdata = m_rdata | ({32{seed_sel_next[index]}} & {{(32 - ET_W) {1'b0}}, seed_reg[ET_W*index+:ET_W]});
      m_rdata = m_rdata |
                ({32{sum_thr_sel_next[index]}} & {{(32 - THR_W) {1'b0}}, sum_thr_reg[THR_W*index+:THR_W]});
    end
    for (index = 0; index < CNT_THRS; index = index + 1) begin
      m_rdata = m_rdata |
                ({32{cnt_thr_sel_next[index]}} & {{(32 - THR_W) {1'b0}}, cnt_thr_reg[THR_W*index+:THR_W]});
    end
    for (index = 0; index < EDGES; index = index + 1) begin
      m_rdata = m_rdata |
                ({32{edge_sel_next[index]}} & {{(32 - EDGE_W) {1'b0}}, edge_reg[EDGE_W*index+:EDGE_W]});
    end
    for (index = 0; index < MASK_WORDS; index = index + 1) begin
      m_rdata = m_rdata | ({32{mask_sel_next[index]}} & mask_reg[32*index+:32]);
    end
    for (index = 0; index < COEFS; index = index + 1) begin
      m_rdata = m_rdata |
                ({32{coef_sel_next[index]}} & {{(32 - COEF_W) {1'b0}}, coef_reg[COEF_W*index+:COEF_W]});
    end
    m_rdata = m_rdata | ({32{mht_hit}} & {{(32 - MHT_W) {1'b0}}, mht_word});
    m_rdata = m_rdata |
              ({32{height_sel_next}} & {{(32 - SIZES * HEIGHT_FIELD_W) {1'b0}}, height_word});
    for (index = 0; index < CLUS; index = index + 1) begin
      m_rdata = m_rdata |
                ({32{clu_sel_next[index]}} &
                 {{(32 - CLU_SLOT_W) {1'b0}}, clu_value[CLU_SLOT_W*index+:CLU_SLOT_W]});
    end
  end

  // Write the addressed register, bytes under their strobes
  always @(posedge clk) begin
    if (!rst_n) begin
      noise_reg   <= NOISE_RESET;
      cap_reg     <= CAP_RESET;
      seed_reg    <= {SIZES{SEED_RESET}};
      sum_thr_reg <= {SIZES{THR_RESET}};
      cnt_thr_reg <= {CNT_THRS{THR_RESET}};
      edge_reg    <= {EDGES{EDGE_RESET}};
      mask_reg    <= {MASK_BITS{1'b0}};
      coef_reg    <= {COEFS{COEF_RESET}};
      mht_cos_reg <= {MHT_COLS{MHT_RESET}};
      mht_sin_reg <= {MHT_COLS{MHT_RESET}};
      height_reg  <= HEIGHT_RESET;
    end else if (s_write_apply) begin
      if (noise_sel_reg) begin
        noise_reg <= (noise_reg & ~s_wmask[ET_W-1:0]) | (s_wdata[ET_W-1:0] & s_wmask[ET_W-1:0]);
      end
      if (cap_sel_reg) begin
        cap_reg <= (cap_reg & ~s_wmask[ET_W-1:0]) | (s_wdata[ET_W-1:0] & s_wmask[ET_W-1:0]);
      end
      if (height_sel_reg) begin
        height_reg <= height_merged;
      end
      for (index = 0; index < SIZES; index = index + 1) begin
        if (seed_sel_reg[index]) begin
          seed_reg[ET_W*index+:ET_W] <= (seed_reg[ET_W*index+:ET_W] & ~s_wmask[ET_W-1:0]) |
                                        (s_wdata[ET_W-1:0] & s_wmask[ET_W-1:0]);
        end
        if (sum_thr_sel_reg[index]) begin
          sum_thr_reg[THR_W*index+:THR_W] <= (sum_thr_reg[THR_W*index+:THR_W] &
                                              ~s_wmask[THR_W-1:0]) |
                                             (s_wdata[THR_W-1:0] & s_wmask[THR_W-1:0]);
        end
      end
      for (index = 0; index < CNT_THRS; index = index + 1) begin
        if (cnt_thr_sel_reg[index]) begin
          cnt_thr_reg[THR_W*index+:THR_W] <= (cnt_thr_reg[THR_W*index+:THR_W] &
                                              ~s_wmask[THR_W-1:0]) |
                                             (s_wdata[THR_W-1:0] & s_wmask[THR_W-1:0]);
        end
      end
      for (index = 0; index < EDGES; index = index + 1) begin
        if (edge_sel_reg[index]) begin
          edge_reg[EDGE_W*index+:EDGE_W] <= (edge_reg[EDGE_W*index+:EDGE_W] &
                                             ~s_wmask[EDGE_W-1:0]) |
                                            (s_wdata[EDGE_W-1:0] & s_wmask[EDGE_W-1:0]);
        end
      end
      for (index = 0; index < MASK_WORDS; index = index + 1) begin
        if (mask_sel_reg[index]) begin
          mask_reg[32*index+:32] <= (mask_reg[32*index+:32] & ~s_wmask) | (s_wdata & s_wmask);
        end
      end
      for (index = 0; index < COEFS; index = index + 1) begin
        if (coef_sel_reg[index]) begin
          coef_reg[COEF_W*index+:COEF_W] <= (coef_reg[COEF_W*index+:COEF_W] &
                                             ~s_wmask[COEF_W-1:0]) |
                                            (s_wdata[COEF_W-1:0] & s_wmask[COEF_W-1:0]);
        end
      end
      for (index = 0; index < MHT_COLS; index = index + 1) begin
        if (mht_cos_sel_reg[index]) begin
          mht_cos_reg[MHT_W*index+:MHT_W] <= (mht_cos_reg[MHT_W*index+:MHT_W] &
                                              ~s_wmask[MHT_W-1:0]) |
                                             (s_wdata[MHT_W-1:0] & s_wmask[MHT_W-1:0]);
        end
        if (mht_sin_sel_reg[index]) begin
          mht_sin_reg[MHT_W*index+:MHT_W] <= (mht_sin_reg[MHT_W*index+:MHT_W] &
                                              ~s_wmask[MHT_W-1:0]) |
                                             (s_wdata[MHT_W-1:0] & s_wmask[MHT_W-1:0]);
        end
      end
    end
  end

  // Hold the cluster path registers at their own widths
  // Bits of a slot above the register read zero and are never written.
  genvar clu;
  generate
    for (clu = 0; clu < CLUS; clu = clu + 1) begin : g_clu
      localparam integer WIDTH = clu_width(clu);
      localparam [CLU_SLOT_W-1:0] RESET = clu_reset(clu);
      reg [WIDTH-1:0] value_reg;
      always @(posedge clk) begin
        if (!rst_n) begin
          value_reg <= RESET[WIDTH-1:0];
        end else if (s_write_apply && clu_sel_reg[clu]) begin
          value_reg <= (value_reg & ~s_wmask[WIDTH-1:0]) | (s_wdata[WIDTH-1:0] & s_wmask[WIDTH-1:0]);
        end
      end
      if (WIDTH < CLU_SLOT_W) begin : g_pad
        assign clu_value[CLU_SLOT_W*clu+WIDTH+:CLU_SLOT_W-WIDTH] = {(CLU_SLOT_W - WIDTH) {1'b0}};
      end
      assign clu_value[CLU_SLOT_W*clu+:WIDTH] = value_reg;
    end
  endgenerate

  assign m_cfg_noise       = noise_reg;
  assign m_cfg_cap         = cap_reg;
  assign m_cfg_seed        = seed_reg;
  assign m_cfg_sum_thr     = sum_thr_reg;
  assign m_cfg_cnt_thr     = cnt_thr_reg;
  assign m_cfg_edge        = edge_reg;
  assign m_cfg_mask        = mask_reg;
  assign m_cfg_coef        = coef_reg;
  assign m_cfg_mht_cos     = mht_cos_reg;
  assign m_cfg_mht_sin     = mht_sin_reg;
  assign m_cfg_height      = height_reg;

  assign m_cfg_noise_em    = clu_value[0*CLU_SLOT_W+:`SFJ_ET_W];
  assign m_cfg_noise_had   = clu_value[1*CLU_SLOT_W+:`SFJ_ET_W];
  assign m_cfg_roi_thr     = clu_value[2*CLU_SLOT_W+:`SFJ_CLU_ROI_W];
  assign m_cfg_eg_thr      = clu_value[3*CLU_SLOT_W+:`SFJ_EG_THR_W];
  assign m_cfg_eg_had_veto = clu_value[4*CLU_SLOT_W+:`SFJ_EG_HAD_VETO_W];
  assign m_cfg_eg_em_iso   = clu_value[5*CLU_SLOT_W+:`SFJ_ISO_W];
  assign m_cfg_eg_had_iso  = clu_value[6*CLU_SLOT_W+:`SFJ_ISO_W];
  assign m_cfg_tau_thr     = clu_value[7*CLU_SLOT_W+:`SFJ_CLU_TC_W];
  assign m_cfg_tau_em_iso  = clu_value[8*CLU_SLOT_W+:`SFJ_ISO_W];

endmodule
