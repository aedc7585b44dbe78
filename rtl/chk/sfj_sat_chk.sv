// Summed-area table checker
`include "sfj_defs.vh"

module sfj_sat_chk (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic [                      `SFJ_TOK_W-1:0] s_tok,
    input logic [     `SFJ_GROUP_TOWERS*`SFJ_ET_W-1:0] s_et,
    input logic [               `SFJ_GROUP_TOWERS-1:0] s_sat,
    input logic [               `SFJ_GROUP_TOWERS-1:0] s_bad,
    input logic [     `SFJ_GROUP_TOWERS*`SFJ_ET_W-1:0] s_em_et,
    input logic [     `SFJ_GROUP_TOWERS*`SFJ_ET_W-1:0] s_had_et,
    input logic [               `SFJ_GROUP_TOWERS-1:0] s_em_sat,
    input logic [               `SFJ_GROUP_TOWERS-1:0] s_had_sat,
    input logic [               `SFJ_GROUP_TOWERS-1:0] s_em_bad,
    input logic [               `SFJ_GROUP_TOWERS-1:0] s_had_bad,
    input logic [                      `SFJ_TOK_W-1:0] m_tok,
    input logic [    `SFJ_GROUP_TOWERS*`SFJ_SUM_W-1:0] m_sum,
    input logic [    `SFJ_GROUP_TOWERS*`SFJ_CNT_W-1:0] m_nsat,
    input logic [    `SFJ_GROUP_TOWERS*`SFJ_CNT_W-1:0] m_nbad,
    input logic [`SFJ_GROUP_TOWERS*`SFJ_CLU_SUM_W-1:0] m_em_sum,
    input logic [`SFJ_GROUP_TOWERS*`SFJ_CLU_SUM_W-1:0] m_had_sum,
    input logic [               `SFJ_GROUP_TOWERS-1:0] m_em_sat,
    input logic [               `SFJ_GROUP_TOWERS-1:0] m_had_sat,
    input logic [               `SFJ_GROUP_TOWERS-1:0] m_em_bad,
    input logic [               `SFJ_GROUP_TOWERS-1:0] m_had_bad
);

  // Hold off checks in the last clock of a reset
  // disable iff reads rst_n after the clock edge, so an attempt that starts
  // in the last reset clock would see state that the reset has just cleared.
  logic rst_n_past;
  always_ff @(posedge clk) rst_n_past <= rst_n;

  localparam int STAGES = `SFJ_LAT_SAT;
  localparam int ET_W = `SFJ_ET_W;
  localparam int SUM_W = `SFJ_SUM_W;
  localparam int CNT_W = `SFJ_CNT_W;
  localparam int CLU_W = `SFJ_CLU_SUM_W;
  localparam int COLS = `SFJ_COLS;
  localparam int GROUP_ROWS = `SFJ_GROUP_ROWS;
  localparam int TOWERS = `SFJ_GROUP_TOWERS;
  localparam int TABLES = 5;
  localparam int ET_TABLE = 0;
  localparam int NSAT_TABLE = 1;
  localparam int NBAD_TABLE = 2;
  localparam int EM_TABLE = 3;
  localparam int HAD_TABLE = 4;
  localparam logic [3:0] LAST_SLOT = 4'(`SFJ_BEATS - 1);
  localparam logic [3:0] GROUPS = 4'(`SFJ_GROUPS);

  wire                   valid = m_tok[`SFJ_TOK_VALID];
  wire                   group_valid = m_tok[`SFJ_TOK_GVALID];
  wire  [           3:0] slot = m_tok[`SFJ_TOK_SLOT];
  wire  [           3:0] group = m_tok[`SFJ_TOK_GROUP];

  // Remember earlier clocks
  logic [    STAGES-1:0] settled_reg;
  logic [`SFJ_TOK_W-1:0] s_tok_reg                            [STAGES];
  logic                  valid_reg;
  logic [           3:0] slot_reg;
  always_ff @(posedge clk) begin
    settled_reg  <= rst_n ? {settled_reg[STAGES-2:0], 1'b1} : '0;
    s_tok_reg[0] <= s_tok;
    for (int stage = 1; stage < STAGES; stage++) s_tok_reg[stage] <= s_tok_reg[stage-1];
    valid_reg <= valid;
    slot_reg  <= slot;
  end

  // Name the slot rules
  wire token_same = m_tok == s_tok_reg[STAGES-1];
  wire slot_step = valid && slot == slot_reg + 4'd1;
  wire slot_restart = !valid || slot == 4'd0;
  wire slot_bounded = !valid || slot <= LAST_SLOT;
  wire first_at_zero = !valid || m_tok[`SFJ_TOK_FIRST] == (slot == 4'd0);
  wire group_is_slot = !valid || (group_valid == (slot < GROUPS) && (!group_valid || group == slot));

  // Running reference of every table
  // Each column total runs down η from group 0 of a crossing, and a table
  // entry is the sum of the totals of its column and every column before
  // it. The reference starts at the first group 0 after reset.
  wire in_group_valid = s_tok[`SFJ_TOK_GVALID];
  wire in_group_first = in_group_valid && s_tok[`SFJ_TOK_GROUP] == 4'd0;
  int unsigned column_total[TABLES][COLS];
  int unsigned column_next[TABLES][COLS];
  int unsigned table_next[TABLES][TOWERS];
  logic started;

  function automatic int unsigned tower_value(input int table_index, input int tower);
    case (table_index)
      ET_TABLE:   return 32'(s_et[tower*ET_W+:ET_W]);
      NSAT_TABLE: return 32'(s_sat[tower]);
      NBAD_TABLE: return 32'(s_bad[tower]);
      EM_TABLE:   return 32'(s_em_et[tower*ET_W+:ET_W]);
      default:    return 32'(s_had_et[tower*ET_W+:ET_W]);
    endcase
  endfunction

  always_comb begin
    for (int table_index = 0; table_index < TABLES; table_index++) begin
      for (int col = 0; col < COLS; col++) begin
        column_next[table_index][col] = in_group_first ? 0 : column_total[table_index][col];
      end
      for (int row = 0; row < GROUP_ROWS; row++) begin
        int unsigned running;
        running = 0;
        for (int col = 0; col < COLS; col++) begin
          column_next[table_index][col] += tower_value(table_index, row * COLS + col);
          running += column_next[table_index][col];
          table_next[table_index][row*COLS+col] = running;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) started <= 1'b0;
    else if (in_group_first) started <= 1'b1;
    if (in_group_valid) column_total <= column_next;
  end

  // Delay the reference and the flags to the output clock
  int unsigned table_want[STAGES][TABLES][TOWERS];
  logic [STAGES-1:0] want_valid;
  logic [4*TOWERS-1:0] flags_want[STAGES];

  always_ff @(posedge clk) begin
    table_want[0] <= table_next;
    want_valid[0] <= in_group_valid && (started || in_group_first);
    flags_want[0] <= {s_had_bad, s_em_bad, s_had_sat, s_em_sat};
    for (int stage = 1; stage < STAGES; stage++) begin
      table_want[stage] <= table_want[stage-1];
      want_valid[stage] <= want_valid[stage-1];
      flags_want[stage] <= flags_want[stage-1];
    end
    if (!rst_n) want_valid <= '0;
  end

  // Compare every table entry
  logic [TABLES-1:0] table_match;
  always_comb begin
    table_match = '1;
    for (int tower = 0; tower < TOWERS; tower++) begin
      if (m_sum[tower*SUM_W+:SUM_W] != SUM_W'(table_want[STAGES-1][ET_TABLE][tower]))
        table_match[ET_TABLE] = 1'b0;
      if (m_nsat[tower*CNT_W+:CNT_W] != CNT_W'(table_want[STAGES-1][NSAT_TABLE][tower]))
        table_match[NSAT_TABLE] = 1'b0;
      if (m_nbad[tower*CNT_W+:CNT_W] != CNT_W'(table_want[STAGES-1][NBAD_TABLE][tower]))
        table_match[NBAD_TABLE] = 1'b0;
      if (m_em_sum[tower*CLU_W+:CLU_W] != CLU_W'(table_want[STAGES-1][EM_TABLE][tower]))
        table_match[EM_TABLE] = 1'b0;
      if (m_had_sum[tower*CLU_W+:CLU_W] != CLU_W'(table_want[STAGES-1][HAD_TABLE][tower]))
        table_match[HAD_TABLE] = 1'b0;
    end
  end

  wire table_due = settled_reg[STAGES-1] && want_valid[STAGES-1];
  wire flags_same = {m_had_bad, m_em_bad, m_had_sat, m_em_sat} == flags_want[STAGES-1];

  // Token passes unchanged through every stage
  token_registered :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) settled_reg[STAGES-1] |-> token_same)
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
      settled_reg[0] && valid_reg && slot_reg != LAST_SLOT |-> slot_step)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  slot_after_last :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      settled_reg[0] && valid_reg && slot_reg == LAST_SLOT |-> slot_restart)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Group is the slot
  group_field :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) group_is_slot)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Tables follow the running reference
  et_table :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) table_due |-> table_match[ET_TABLE])
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  count_tables :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past)
      table_due |-> table_match[NSAT_TABLE] && table_match[NBAD_TABLE])
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  em_table :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) table_due |-> table_match[EM_TABLE])
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));
  had_table :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) table_due |-> table_match[HAD_TABLE])
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

  // Layer flags pass aligned with the rows
  layer_flags :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past) settled_reg[STAGES-1] |-> flags_same)
  else sfj_chk_pkg::assertion_failed($sformatf("%m"));

endmodule

bind sfj_sat sfj_sat_chk u_sfj_sat_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .s_tok    (s_tok),
    .s_et     (s_et),
    .s_sat    (s_sat),
    .s_bad    (s_bad),
    .s_em_et  (s_em_et),
    .s_had_et (s_had_et),
    .s_em_sat (s_em_sat),
    .s_had_sat(s_had_sat),
    .s_em_bad (s_em_bad),
    .s_had_bad(s_had_bad),
    .m_tok    (m_tok),
    .m_sum    (m_sum),
    .m_nsat   (m_nsat),
    .m_nbad   (m_nbad),
    .m_em_sum (m_em_sum),
    .m_had_sum(m_had_sum),
    .m_em_sat (m_em_sat),
    .m_had_sat(m_had_sat),
    .m_em_bad (m_em_bad),
    .m_had_bad(m_had_bad)
);
