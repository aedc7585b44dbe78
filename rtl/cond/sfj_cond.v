// Tower conditioning
`include "sfj_defs.vh"

module sfj_cond (
    input  wire                                     clk,
    input  wire                                     rst_n,
    input  wire [                   `SFJ_TOK_W-1:0] s_tok,
    input  wire [                  `SFJ_BEAT_W-1:0] s_data,
    input  wire [               `SFJ_MASK_BITS-1:0] s_cfg_mask,
    input  wire [                    `SFJ_ET_W-1:0] s_cfg_noise,
    input  wire [         `SFJ_SIZES*`SFJ_ET_W-1:0] s_cfg_seed,
    input  wire [                    `SFJ_ET_W-1:0] s_cfg_noise_em,
    input  wire [                    `SFJ_ET_W-1:0] s_cfg_noise_had,
    output wire [                   `SFJ_TOK_W-1:0] m_tok,
    output wire [  `SFJ_GROUP_TOWERS*`SFJ_ET_W-1:0] m_et,
    output wire [            `SFJ_GROUP_TOWERS-1:0] m_sat,
    output wire [            `SFJ_GROUP_TOWERS-1:0] m_bad,
    output wire [ `SFJ_GROUP_WINDOWS*`SFJ_ET_W-1:0] m_center_et,
    output wire [`SFJ_SIZES*`SFJ_GROUP_WINDOWS-1:0] m_seed,
    output wire [  `SFJ_GROUP_TOWERS*`SFJ_ET_W-1:0] m_em_et,
    output wire [  `SFJ_GROUP_TOWERS*`SFJ_ET_W-1:0] m_had_et,
    output wire [            `SFJ_GROUP_TOWERS-1:0] m_em_sat,
    output wire [            `SFJ_GROUP_TOWERS-1:0] m_had_sat,
    output wire [            `SFJ_GROUP_TOWERS-1:0] m_em_bad,
    output wire [            `SFJ_GROUP_TOWERS-1:0] m_had_bad
);

  localparam integer TOK_W = `SFJ_TOK_W;
  localparam integer ET_W = `SFJ_ET_W;
  localparam integer SUM_W = `SFJ_ET_W + 1;
  localparam integer COLS = `SFJ_COLS;
  localparam integer GROUPS = `SFJ_GROUPS;
  localparam integer GROUP_ROWS = `SFJ_GROUP_ROWS;
  localparam integer TOWERS = `SFJ_GROUP_TOWERS;
  localparam integer WINDOWS = `SFJ_GROUP_WINDOWS;
  localparam integer WIN_FIRST = `SFJ_WIN_FIRST;
  localparam integer WIN_COLS = `SFJ_WIN_COLS;
  localparam integer SIZES = `SFJ_SIZES;
  localparam integer MASK_BITS = `SFJ_MASK_BITS;
  localparam integer LANE_W = `SFJ_LANE_W;
  localparam integer HAD_LANE0 = `SFJ_HAD_LANE0;
  localparam integer TOWER_W = `SFJ_TOWER_W;
  localparam integer GROUP_CODES = 16;
  localparam [ET_W-1:0] NOISE_RESET = 10'd0;
  localparam [ET_W-1:0] SEED_RESET = 10'd10;
  localparam [ET_W-1:0] ET_ZERO = {ET_W{1'b0}};

  reg [TOK_W-1:0] tok_reg;
  reg [MASK_BITS-1:0] mask_reg;
  reg [ET_W-1:0] noise_reg;
  reg [SIZES*ET_W-1:0] seed_reg;
  reg [ET_W-1:0] noise_em_reg;
  reg [ET_W-1:0] noise_had_reg;
  reg [TOWERS*ET_W-1:0] et_reg;
  reg [TOWERS-1:0] sat_reg;
  reg [TOWERS-1:0] bad_reg;
  reg [WINDOWS*ET_W-1:0] center_et_reg;
  reg [SIZES*WINDOWS-1:0] seed_pass_reg;
  reg [TOWERS*ET_W-1:0] em_et_reg;
  reg [TOWERS*ET_W-1:0] had_et_reg;
  reg [TOWERS-1:0] em_sat_reg;
  reg [TOWERS-1:0] had_sat_reg;
  reg [TOWERS-1:0] em_bad_reg;
  reg [TOWERS-1:0] had_bad_reg;

  wire [TOWERS*ET_W-1:0] et_next;
  wire [TOWERS-1:0] sat_next;
  wire [TOWERS-1:0] bad_next;
  wire [WINDOWS*ET_W-1:0] center_et_next;
  wire [SIZES*WINDOWS-1:0] seed_pass_next;
  wire [TOWERS*ET_W-1:0] em_et_next;
  wire [TOWERS*ET_W-1:0] had_et_next;
  wire [TOWERS-1:0] em_sat_next;
  wire [TOWERS-1:0] had_sat_next;
  wire [TOWERS-1:0] em_bad_next;
  wire [TOWERS-1:0] had_bad_next;

  wire group_valid = s_tok[`SFJ_TOK_GVALID];
  wire cfg_load = s_tok[`SFJ_TOK_VALID] & s_tok[`SFJ_TOK_FIRST] & s_tok[`SFJ_TOK_SWAP];

  // Load active configuration
  always @(posedge clk) begin
    if (!rst_n) begin
      mask_reg      <= {MASK_BITS{1'b0}};
      noise_reg     <= NOISE_RESET;
      seed_reg      <= {SIZES{SEED_RESET}};
      noise_em_reg  <= `SFJ_NOISE_EM_RESET;
      noise_had_reg <= `SFJ_NOISE_HAD_RESET;
    end else if (cfg_load) begin
      mask_reg      <= s_cfg_mask;
      noise_reg     <= s_cfg_noise;
      seed_reg      <= s_cfg_seed;
      noise_em_reg  <= s_cfg_noise_em;
      noise_had_reg <= s_cfg_noise_had;
    end
  end

  // Select mask bits of the group
  wire [GROUP_CODES-1:0] group_onehot = {{(GROUP_CODES - 1) {1'b0}}, 1'b1} << s_tok[`SFJ_TOK_GROUP];
  reg [TOWERS-1:0] group_mask_active;
  reg [TOWERS-1:0] group_mask_shadow;
  integer group;
  always @* begin
    group_mask_active = {TOWERS{1'b0}};
    group_mask_shadow = {TOWERS{1'b0}};
    for (group = 0; group < GROUPS; group = group + 1) begin
      group_mask_active = group_mask_active |
          ({TOWERS{group_onehot[group]}} & mask_reg[group*TOWERS+:TOWERS]);
      group_mask_shadow = group_mask_shadow |
          ({TOWERS{group_onehot[group]}} & s_cfg_mask[group*TOWERS+:TOWERS]);
    end
  end

  // Add the two layers of every tower
  wire [ TOWERS*ET_W-1:0] em_raw;
  wire [ TOWERS*ET_W-1:0] had_raw;
  wire [TOWERS*SUM_W-1:0] layer_sum;

  genvar copy, row, col, size;
  generate
    for (row = 0; row < GROUP_ROWS; row = row + 1) begin : g_sum_row
      for (col = 0; col < COLS; col = col + 1) begin : g_sum_col
        localparam integer TOWER = row * COLS + col;
        localparam integer EM_LSB = col * LANE_W + row * TOWER_W;
        localparam integer HAD_LSB = (HAD_LANE0 + col) * LANE_W + row * TOWER_W;

        assign em_raw[TOWER*ET_W+:ET_W] = s_data[EM_LSB+:ET_W];
        assign had_raw[TOWER*ET_W+:ET_W] = s_data[HAD_LSB+:ET_W];
        assign layer_sum[TOWER*SUM_W+:SUM_W] = {1'b0, s_data[EM_LSB+:ET_W]} +
            {1'b0, s_data[HAD_LSB+:ET_W]};
      end
    end
  endgenerate

  // Condition with the active and the shadow set
  // Every compare reads the unclamped sum. Each threshold is at most 1023,
  // so the result equals the compare of the clamped ET and the clamp stays
  // off the compare path.
  wire [2*TOWERS-1:0] keep_copy;
  wire [2*TOWERS-1:0] pass_copy;
  wire [2*TOWERS-1:0] em_pass_copy;
  wire [2*TOWERS-1:0] had_pass_copy;
  wire [2*SIZES*WINDOWS-1:0] seed_copy;

  generate
    for (copy = 0; copy < 2; copy = copy + 1) begin : g_copy
      wire [    TOWERS-1:0] mask = (copy == 0) ? group_mask_active : group_mask_shadow;
      wire [      ET_W-1:0] noise = (copy == 0) ? noise_reg : s_cfg_noise;
      wire [SIZES*ET_W-1:0] seed = (copy == 0) ? seed_reg : s_cfg_seed;
      wire [      ET_W-1:0] noise_em = (copy == 0) ? noise_em_reg : s_cfg_noise_em;
      wire [      ET_W-1:0] noise_had = (copy == 0) ? noise_had_reg : s_cfg_noise_had;

      for (row = 0; row < GROUP_ROWS; row = row + 1) begin : g_row
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          localparam integer TOWER = row * COLS + col;
          localparam integer AT = copy * TOWERS + TOWER;

          wire [SUM_W-1:0] sum = layer_sum[TOWER*SUM_W+:SUM_W];
          wire [  SUM_W:0] noise_diff = {1'b0, sum} - {2'b0, noise};
          wire [   ET_W:0] em_diff = {1'b0, em_raw[TOWER*ET_W+:ET_W]} - {1'b0, noise_em};
          wire [   ET_W:0] had_diff = {1'b0, had_raw[TOWER*ET_W+:ET_W]} - {1'b0, noise_had};

          // Apply mask and noise thresholds
          assign keep_copy[AT]     = ~mask[TOWER];
          assign pass_copy[AT]     = ~mask[TOWER] & ~noise_diff[SUM_W];
          assign em_pass_copy[AT]  = ~mask[TOWER] & ~em_diff[ET_W];
          assign had_pass_copy[AT] = ~mask[TOWER] & ~had_diff[ET_W];

          // Compare the sum beside the noise test
          if (col >= WIN_FIRST && col < WIN_FIRST + WIN_COLS) begin : g_center
            localparam integer WINDOW = row * WIN_COLS + col - WIN_FIRST;

            for (size = 0; size < SIZES; size = size + 1) begin : g_size
              wire [SUM_W:0] seed_diff = {1'b0, sum} - {2'b0, seed[size*ET_W+:ET_W]};
              wire seed_zero = seed[size*ET_W+:ET_W] == ET_ZERO;

              assign seed_copy[(copy*SIZES+size)*WINDOWS+WINDOW] =
                  pass_copy[AT] ? ~seed_diff[SUM_W] : seed_zero;
            end
          end
        end
      end
    end
  endgenerate

  // Slot 0 of the swapping crossing is conditioned in the loading clock, so
  // it takes the shadow set straight from the inputs. The choice is made
  // after the compares to keep the late token off them.
  wire [TOWERS-1:0] keep = {TOWERS{group_valid}} &
      (cfg_load ? keep_copy[TOWERS+:TOWERS] : keep_copy[0+:TOWERS]);
  wire [TOWERS-1:0] pass = {TOWERS{group_valid}} &
      (cfg_load ? pass_copy[TOWERS+:TOWERS] : pass_copy[0+:TOWERS]);
  wire [TOWERS-1:0] em_pass = {TOWERS{group_valid}} &
      (cfg_load ? em_pass_copy[TOWERS+:TOWERS] : em_pass_copy[0+:TOWERS]);
  wire [TOWERS-1:0] had_pass = {TOWERS{group_valid}} &
      (cfg_load ? had_pass_copy[TOWERS+:TOWERS] : had_pass_copy[0+:TOWERS]);
  assign seed_pass_next = {(SIZES * WINDOWS) {group_valid}} &
      (cfg_load ? seed_copy[SIZES*WINDOWS+:SIZES*WINDOWS] : seed_copy[0+:SIZES*WINDOWS]);

  // Gate towers with the chosen set
  generate
    for (row = 0; row < GROUP_ROWS; row = row + 1) begin : g_out_row
      for (col = 0; col < COLS; col = col + 1) begin : g_out_col
        localparam integer TOWER = row * COLS + col;
        localparam integer EM_LSB = col * LANE_W + row * TOWER_W;
        localparam integer HAD_LSB = (HAD_LANE0 + col) * LANE_W + row * TOWER_W;

        wire [SUM_W-1:0] sum = layer_sum[TOWER*SUM_W+:SUM_W];
        wire [ ET_W-1:0] em_et = em_raw[TOWER*ET_W+:ET_W];
        wire [ ET_W-1:0] had_et = had_raw[TOWER*ET_W+:ET_W];
        wire [ ET_W-1:0] clamped = sum[ET_W-1:0] | {ET_W{sum[ET_W]}};
        wire             em_bad = s_data[EM_LSB+`SFJ_TOWER_BAD];
        wire             had_bad = s_data[HAD_LSB+`SFJ_TOWER_BAD];

        // Jet tower
        // A layer at 1023 always takes the sum to 1023 or more, so the
        // test of the sum alone covers both layer conditions.
        assign et_next[TOWER*ET_W+:ET_W] = pass[TOWER] ? clamped : ET_ZERO;
        assign sat_next[TOWER] = keep[TOWER] & (sum[ET_W] | (&sum[ET_W-1:0]));
        assign bad_next[TOWER] = keep[TOWER] & (em_bad | had_bad);

        // Cluster layers
        assign em_et_next[TOWER*ET_W+:ET_W] = em_pass[TOWER] ? em_et : ET_ZERO;
        assign had_et_next[TOWER*ET_W+:ET_W] = had_pass[TOWER] ? had_et : ET_ZERO;
        assign em_sat_next[TOWER] = keep[TOWER] & (em_et == `SFJ_ET_SATURATED);
        assign had_sat_next[TOWER] = keep[TOWER] & (had_et == `SFJ_ET_SATURATED);
        assign em_bad_next[TOWER] = keep[TOWER] & em_bad;
        assign had_bad_next[TOWER] = keep[TOWER] & had_bad;

        if (col >= WIN_FIRST && col < WIN_FIRST + WIN_COLS) begin : g_out_center
          localparam integer WINDOW = row * WIN_COLS + col - WIN_FIRST;

          assign center_et_next[WINDOW*ET_W+:ET_W] = et_next[TOWER*ET_W+:ET_W];
        end
      end
    end
  endgenerate

  // Register token
  always @(posedge clk) begin
    if (!rst_n) begin
      tok_reg <= {TOK_W{1'b0}};
    end else begin
      tok_reg <= s_tok;
    end
  end

  // Register conditioned group
  always @(posedge clk) begin
    et_reg        <= et_next;
    sat_reg       <= sat_next;
    bad_reg       <= bad_next;
    center_et_reg <= center_et_next;
    seed_pass_reg <= seed_pass_next;
    em_et_reg     <= em_et_next;
    had_et_reg    <= had_et_next;
    em_sat_reg    <= em_sat_next;
    had_sat_reg   <= had_sat_next;
    em_bad_reg    <= em_bad_next;
    had_bad_reg   <= had_bad_next;
  end

  assign m_tok       = tok_reg;
  assign m_et        = et_reg;
  assign m_sat       = sat_reg;
  assign m_bad       = bad_reg;
  assign m_center_et = center_et_reg;
  assign m_seed      = seed_pass_reg;
  assign m_em_et     = em_et_reg;
  assign m_had_et    = had_et_reg;
  assign m_em_sat    = em_sat_reg;
  assign m_had_sat   = had_sat_reg;
  assign m_em_bad    = em_bad_reg;
  assign m_had_bad   = had_bad_reg;

endmodule
