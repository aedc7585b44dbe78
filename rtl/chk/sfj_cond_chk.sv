// Conditioning checker
`include "sfj_defs.vh"

module sfj_cond_chk (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic [                   `SFJ_TOK_W-1:0] s_tok,
    input logic [                  `SFJ_BEAT_W-1:0] s_data,
    input logic [               `SFJ_MASK_BITS-1:0] s_cfg_mask,
    input logic [                    `SFJ_ET_W-1:0] s_cfg_noise,
    input logic [         `SFJ_SIZES*`SFJ_ET_W-1:0] s_cfg_seed,
    input logic [                    `SFJ_ET_W-1:0] s_cfg_noise_em,
    input logic [                    `SFJ_ET_W-1:0] s_cfg_noise_had,
    input logic [                   `SFJ_TOK_W-1:0] m_tok,
    input logic [  `SFJ_GROUP_TOWERS*`SFJ_ET_W-1:0] m_et,
    input logic [            `SFJ_GROUP_TOWERS-1:0] m_sat,
    input logic [            `SFJ_GROUP_TOWERS-1:0] m_bad,
    input logic [ `SFJ_GROUP_WINDOWS*`SFJ_ET_W-1:0] m_center_et,
    input logic [`SFJ_SIZES*`SFJ_GROUP_WINDOWS-1:0] m_seed,
    input logic [  `SFJ_GROUP_TOWERS*`SFJ_ET_W-1:0] m_em_et,
    input logic [  `SFJ_GROUP_TOWERS*`SFJ_ET_W-1:0] m_had_et,
    input logic [            `SFJ_GROUP_TOWERS-1:0] m_em_sat,
    input logic [            `SFJ_GROUP_TOWERS-1:0] m_had_sat,
    input logic [            `SFJ_GROUP_TOWERS-1:0] m_em_bad,
    input logic [            `SFJ_GROUP_TOWERS-1:0] m_had_bad
);

  // Hold off checks in the last clock of a reset
  // disable iff reads rst_n after the clock edge, so an attempt that starts
  // in the last reset clock would see state that the reset has just cleared.
  logic rst_n_past;
  always_ff @(posedge clk) rst_n_past <= rst_n;

  localparam int ET_W = `SFJ_ET_W;
  localparam int ET_MAX = 1023;
  localparam int COLS = `SFJ_COLS;
  localparam int TOWERS = `SFJ_GROUP_TOWERS;
  localparam int WINDOWS = `SFJ_GROUP_WINDOWS;
  localparam int SIZES = `SFJ_SIZES;
  localparam int LANE_W = `SFJ_LANE_W;
  localparam int TOWER_W = `SFJ_TOWER_W;
  localparam logic [ET_W-1:0] NOISE_RESET = 10'd0;
  localparam logic [ET_W-1:0] SEED_RESET = 10'd10;
  localparam int WIN_FIRST = `SFJ_WIN_FIRST;
  localparam int WIN_COLS = `SFJ_WIN_COLS;
  localparam logic [3:0] LAST_SLOT = 4'(`SFJ_BEATS - 1);
  localparam logic [3:0] GROUPS = 4'(`SFJ_GROUPS);

  wire                   valid = m_tok[`SFJ_TOK_VALID];
  wire                   group_valid = m_tok[`SFJ_TOK_GVALID];
  wire  [           3:0] slot = m_tok[`SFJ_TOK_SLOT];
  wire  [           3:0] group = m_tok[`SFJ_TOK_GROUP];

  // Remember the previous clock
  logic                  settled_reg;
  logic [`SFJ_TOK_W-1:0] s_tok_reg;
  logic                  valid_reg;
  logic [           3:0] slot_reg;
  always_ff @(posedge clk) begin
    settled_reg <= rst_n;
    s_tok_reg   <= s_tok;
    valid_reg   <= valid;
    slot_reg    <= slot;
  end

  // Name the slot rules
  wire token_same = m_tok == s_tok_reg;
  wire slot_step = valid && slot == slot_reg + 4'd1;
  wire slot_restart = !valid || slot == 4'd0;
  wire slot_bounded = !valid || slot <= LAST_SLOT;
  wire first_at_zero = !valid || m_tok[`SFJ_TOK_FIRST] == (slot == 4'd0);
  wire group_is_slot = !valid || (group_valid == (slot < GROUPS) && (!group_valid || group == slot));

  // Compare saturated towers and central copies
  logic data_consistent;
  logic data_zero;
  always_comb begin
    data_consistent = 1'b1;
    for (int tower = 0; tower < `SFJ_GROUP_TOWERS; tower++) begin
      if (m_sat[tower] && m_et[tower*ET_W+:ET_W] != `SFJ_ET_SATURATED) data_consistent = 1'b0;
    end
    for (int window = 0; window < `SFJ_GROUP_WINDOWS; window++) begin
      if (m_center_et[window*ET_W+:ET_W] !=
          m_et[((window / WIN_COLS) * COLS + window % WIN_COLS + WIN_FIRST)*ET_W+:ET_W]) begin
        data_consistent = 1'b0;
      end
    end
    data_zero = m_et == '0 && m_sat == '0 && m_bad == '0 && m_center_et == '0 && m_seed == '0 &&
        m_em_et == '0 && m_had_et == '0 && m_em_sat == '0 && m_had_sat == '0 && m_em_bad == '0 &&
        m_had_bad == '0;
  end

  // Keep an active configuration of its own
  logic [`SFJ_MASK_BITS-1:0] mask_active;
  logic [ET_W-1:0] noise_active;
  logic [SIZES*ET_W-1:0] seed_active;
  logic [ET_W-1:0] noise_em_active;
  logic [ET_W-1:0] noise_had_active;
  wire swap_now = s_tok[`SFJ_TOK_VALID] && s_tok[`SFJ_TOK_FIRST] && s_tok[`SFJ_TOK_SWAP];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mask_active      <= '0;
      noise_active     <= NOISE_RESET;
      seed_active      <= {SIZES{SEED_RESET}};
      noise_em_active  <= `SFJ_NOISE_EM_RESET;
      noise_had_active <= `SFJ_NOISE_HAD_RESET;
    end else if (swap_now) begin
      mask_active      <= s_cfg_mask;
      noise_active     <= s_cfg_noise;
      seed_active      <= s_cfg_seed;
      noise_em_active  <= s_cfg_noise_em;
      noise_had_active <= s_cfg_noise_had;
    end
  end

  // Condition the input group by the definitions
  // The slot that carries the swap is conditioned with the new set. The jet
  // tower clamps first and every threshold compares the clamped ET.
  logic [TOWERS*ET_W-1:0] want_et;
  logic [TOWERS-1:0] want_sat;
  logic [TOWERS-1:0] want_bad;
  logic [WINDOWS*ET_W-1:0] want_center_et;
  logic [SIZES*WINDOWS-1:0] want_seed;
  logic [TOWERS*ET_W-1:0] want_em_et;
  logic [TOWERS*ET_W-1:0] want_had_et;
  logic [TOWERS-1:0] want_em_sat;
  logic [TOWERS-1:0] want_had_sat;
  logic [TOWERS-1:0] want_em_bad;
  logic [TOWERS-1:0] want_had_bad;

  wire [`SFJ_MASK_BITS-1:0] mask_used = swap_now ? s_cfg_mask : mask_active;
  wire [ET_W-1:0] noise_used = swap_now ? s_cfg_noise : noise_active;
  wire [SIZES*ET_W-1:0] seed_used = swap_now ? s_cfg_seed : seed_active;
  wire [ET_W-1:0] noise_em_used = swap_now ? s_cfg_noise_em : noise_em_active;
  wire [ET_W-1:0] noise_had_used = swap_now ? s_cfg_noise_had : noise_had_active;

  always_comb begin
    int noise;
    int noise_em;
    int noise_had;
    int seed[SIZES];
    int group_now;
    noise = int'(noise_used);
    noise_em = int'(noise_em_used);
    noise_had = int'(noise_had_used);
    for (int size = 0; size < SIZES; size++) seed[size] = int'(seed_used[size*ET_W+:ET_W]);
    group_now = int'(s_tok[`SFJ_TOK_GROUP]);
    want_et = '0;
    want_sat = '0;
    want_bad = '0;
    want_center_et = '0;
    want_seed = '0;
    want_em_et = '0;
    want_had_et = '0;
    want_em_sat = '0;
    want_had_sat = '0;
    want_em_bad = '0;
    want_had_bad = '0;
    for (int tower = 0; tower < TOWERS; tower++) begin
      int   row;
      int   col;
      int   em;
      int   had;
      int   sum;
      int   jet;
      int   window;
      logic em_bad;
      logic had_bad;
      row = tower / COLS;
      col = tower % COLS;
      em = int'(s_data[col*LANE_W+row*TOWER_W+:ET_W]);
      had = int'(s_data[(`SFJ_HAD_LANE0+col)*LANE_W+row*TOWER_W+:ET_W]);
      em_bad = s_data[col*LANE_W+row*TOWER_W+`SFJ_TOWER_BAD];
      had_bad = s_data[(`SFJ_HAD_LANE0+col)*LANE_W+row*TOWER_W+`SFJ_TOWER_BAD];
      sum = em + had;
      jet = 0;
      if (s_tok[`SFJ_TOK_GVALID] && !mask_used[COLS*(`SFJ_GROUP_ROWS*group_now+row)+col]) begin
        jet = (sum > ET_MAX) ? ET_MAX : sum;
        if (jet < noise) jet = 0;
        want_et[tower*ET_W+:ET_W] = ET_W'(unsigned'(jet));
        want_sat[tower] = em == ET_MAX || had == ET_MAX || sum >= ET_MAX;
        want_bad[tower] = em_bad || had_bad;
        want_em_et[tower*ET_W+:ET_W] = (em < noise_em) ? '0 : ET_W'(unsigned'(em));
        want_had_et[tower*ET_W+:ET_W] = (had < noise_had) ? '0 : ET_W'(unsigned'(had));
        want_em_sat[tower] = em == ET_MAX;
        want_had_sat[tower] = had == ET_MAX;
        want_em_bad[tower] = em_bad;
        want_had_bad[tower] = had_bad;
      end
      window = row * WIN_COLS + col - WIN_FIRST;
      if (col >= WIN_FIRST && col < WIN_FIRST + WIN_COLS) begin
        want_center_et[window*ET_W+:ET_W] = ET_W'(unsigned'(jet));
        for (int size = 0; size < SIZES; size++) begin
          want_seed[size*WINDOWS+window] = s_tok[`SFJ_TOK_GVALID] && jet >= seed[size];
        end
      end
    end
  end

  // Hold the expected group for the output clock
  logic [TOWERS*ET_W-1:0] want_et_reg;
  logic [TOWERS-1:0] want_sat_reg;
  logic [TOWERS-1:0] want_bad_reg;
  logic [WINDOWS*ET_W-1:0] want_center_et_reg;
  logic [SIZES*WINDOWS-1:0] want_seed_reg;
  logic [TOWERS*ET_W-1:0] want_em_et_reg;
  logic [TOWERS*ET_W-1:0] want_had_et_reg;
  logic [TOWERS-1:0] want_em_sat_reg;
  logic [TOWERS-1:0] want_had_sat_reg;
  logic [TOWERS-1:0] want_em_bad_reg;
  logic [TOWERS-1:0] want_had_bad_reg;

  always_ff @(posedge clk) begin
    want_et_reg        <= want_et;
    want_sat_reg       <= want_sat;
    want_bad_reg       <= want_bad;
    want_center_et_reg <= want_center_et;
    want_seed_reg      <= want_seed;
    want_em_et_reg     <= want_em_et;
    want_had_et_reg    <= want_had_et;
    want_em_sat_reg    <= want_em_sat;
    want_had_sat_reg   <= want_had_sat;
    want_em_bad_reg    <= want_em_bad;
    want_had_bad_reg   <= want_had_bad;
  end

  wire jet_as_defined = m_et == want_et_reg && m_sat == want_sat_reg && m_bad == want_bad_reg;
  wire seed_as_defined = m_center_et == want_center_et_reg && m_seed == want_seed_reg;
  wire em_as_defined = m_em_et == want_em_et_reg && m_em_sat == want_em_sat_reg &&
      m_em_bad == want_em_bad_reg;
  wire had_as_defined = m_had_et == want_had_et_reg && m_had_sat == want_had_sat_reg &&
      m_had_bad == want_had_bad_reg;

  // Token passes unchanged
  token_registered :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) settled_reg |-> token_same)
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

  // Group is the slot
  group_field :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) group_is_slot)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Flush slots carry zero data
  flush_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) settled_reg && !group_valid |-> data_zero)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Saturated towers keep 1023 and centres copy their towers
  data_check :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) settled_reg |-> data_consistent)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Every output follows its definition
  jet_tower :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) settled_reg |-> jet_as_defined)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  jet_seed :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) settled_reg |-> seed_as_defined)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  em_layer :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) settled_reg |-> em_as_defined)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  had_layer :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) settled_reg |-> had_as_defined)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

endmodule

bind sfj_cond sfj_cond_chk u_sfj_cond_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_tok          (s_tok),
    .s_data         (s_data),
    .s_cfg_mask     (s_cfg_mask),
    .s_cfg_noise    (s_cfg_noise),
    .s_cfg_seed     (s_cfg_seed),
    .s_cfg_noise_em (s_cfg_noise_em),
    .s_cfg_noise_had(s_cfg_noise_had),
    .m_tok          (m_tok),
    .m_et           (m_et),
    .m_sat          (m_sat),
    .m_bad          (m_bad),
    .m_center_et    (m_center_et),
    .m_seed         (m_seed),
    .m_em_et        (m_em_et),
    .m_had_et       (m_had_et),
    .m_em_sat       (m_em_sat),
    .m_had_sat      (m_had_sat),
    .m_em_bad       (m_em_bad),
    .m_had_bad      (m_had_bad)
);
