// Saturated halo tower cover points
`include "sfj_defs.vh"

module sfj_halo_cov_size #(
    parameter int SIZE = 0
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic [          `SFJ_TOK_W-1:0] cmp_tok,
    input logic [`SFJ_SLOTS*`SFJ_CS_W-1:0] cmp_slot,
    input logic [ `SFJ_ROWS*`SFJ_COLS-1:0] sat_map,
    input logic [ `SFJ_ROWS*`SFJ_COLS-1:0] had_map
);

  localparam int HALF = `SFJ_HALF(SIZE);
  localparam int SLOTS = `SFJ_SLOTS;
  localparam int CS_W = `SFJ_CS_W;
  localparam int ROWS = `SFJ_ROWS;
  localparam int COLS = `SFJ_COLS;

  // Find a core jet flagged saturated whose saturated towers are all in the halo
  logic halo_only;
  logic halo_had;

  // Keep the loops rolled, because unrolled they ran the Verilator build out of memory
  always_comb begin
    logic [CS_W-1:0] slot;
    logic halo_seen;
    logic core_seen;
    logic had_seen;
    int row;
    int column;
    halo_only = 1'b0;
    halo_had  = 1'b0;
    /*verilator unroll_disable*/
    for (int i = 0; i < SLOTS; i++) begin
      slot = cmp_slot[i*CS_W+:CS_W];
      row = int'(slot[`SFJ_CS_ROW]);
      column = int'(slot[`SFJ_CS_COL]);
      halo_seen = 1'b0;
      core_seen = 1'b0;
      had_seen = 1'b0;
      /*verilator unroll_disable*/
      for (int dr = -HALF; dr <= HALF; dr++) begin
        for (int dx = -HALF; dx <= HALF; dx++) begin
          if ((row + dr >= 0) && (row + dr < ROWS) && (column + dx >= 0) && (column + dx < COLS) &&
              sat_map[(row+dr)*COLS+column+dx]) begin
            if ((column + dx < `SFJ_CORE_FIRST) || (column + dx > `SFJ_CORE_LAST)) begin
              halo_seen = 1'b1;
              if (had_map[(row+dr)*COLS+column+dx]) had_seen = 1'b1;
            end else begin
              core_seen = 1'b1;
            end
          end
        end
      end
      if (slot[`SFJ_CS_VALID] && slot[`SFJ_CS_SAT] && halo_seen && !core_seen) begin
        halo_only = 1'b1;
        if (had_seen) halo_had = 1'b1;
      end
    end
  end

  c_halo_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) cmp_tok[`SFJ_TOK_GVALID] && halo_only);

  // The same, with a halo tower saturated in the hadronic layer and not the EM one
  c_halo_saturated_had :
  cover property (@(posedge clk) disable iff (!rst_n) cmp_tok[`SFJ_TOK_GVALID] && halo_had);

endmodule

module sfj_halo_cov (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic [                     `SFJ_TOK_W-1:0] cond_tok,
    input logic [              `SFJ_GROUP_TOWERS-1:0] cond_sat,
    input logic [              `SFJ_GROUP_TOWERS-1:0] cond_em_sat,
    input logic [              `SFJ_GROUP_TOWERS-1:0] cond_had_sat,
    input logic [                     `SFJ_TOK_W-1:0] cmp_tok,
    input logic [`SFJ_SIZES*`SFJ_SLOTS*`SFJ_CS_W-1:0] cmp_slot
);

  localparam int SLOTS = `SFJ_SLOTS * `SFJ_CS_W;
  localparam int TOWERS = `SFJ_GROUP_TOWERS;
  localparam int GROUPS = `SFJ_GROUPS;

  // Keep the saturated flags of two crossings, one filling while the
  // compactor reads the other
  // Each side flips its copy at the first slot of a crossing instead of
  // using the crossing number, because an orbit of one crossing repeats it.
  logic [`SFJ_ROWS*`SFJ_COLS-1:0] sat_map[2];
  logic [`SFJ_ROWS*`SFJ_COLS-1:0] had_map[2];
  logic write_index;
  logic write_next;
  logic read_index;

  assign write_next = write_index ^ (cond_tok[`SFJ_TOK_VALID] && cond_tok[`SFJ_TOK_FIRST]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_index <= 1'b0;
      read_index  <= 1'b0;
    end else begin
      write_index <= write_next;
      if (cmp_tok[`SFJ_TOK_VALID] && cmp_tok[`SFJ_TOK_FIRST]) read_index <= !read_index;
      if (cond_tok[`SFJ_TOK_GVALID] && (int'(cond_tok[`SFJ_TOK_GROUP]) < GROUPS)) begin
        sat_map[write_next][int'(cond_tok[`SFJ_TOK_GROUP])*TOWERS+:TOWERS] <= cond_sat;
        had_map[write_next][int'(cond_tok[`SFJ_TOK_GROUP])*TOWERS+:TOWERS] <=
            cond_had_sat & ~cond_em_sat;
      end
    end
  end

  sfj_halo_cov_size #(
      .SIZE(0)
  ) u_5x5 (
      .clk     (clk),
      .rst_n   (rst_n),
      .cmp_tok (cmp_tok),
      .cmp_slot(cmp_slot[0*SLOTS+:SLOTS]),
      .sat_map (sat_map[read_index]),
      .had_map (had_map[read_index])
  );

  sfj_halo_cov_size #(
      .SIZE(1)
  ) u_7x7 (
      .clk     (clk),
      .rst_n   (rst_n),
      .cmp_tok (cmp_tok),
      .cmp_slot(cmp_slot[1*SLOTS+:SLOTS]),
      .sat_map (sat_map[read_index]),
      .had_map (had_map[read_index])
  );

  sfj_halo_cov_size #(
      .SIZE(2)
  ) u_9x9 (
      .clk     (clk),
      .rst_n   (rst_n),
      .cmp_tok (cmp_tok),
      .cmp_slot(cmp_slot[2*SLOTS+:SLOTS]),
      .sat_map (sat_map[read_index]),
      .had_map (had_map[read_index])
  );

endmodule

bind sfj_top sfj_halo_cov u_sfj_halo_cov (
    .clk         (clk),
    .rst_n       (rst_n),
    .cond_tok    (cond_tok),
    .cond_sat    (cond_sat),
    .cond_em_sat (cond_em_sat),
    .cond_had_sat(cond_had_sat),
    .cmp_tok     (cmp_tok),
    .cmp_slot    (cmp_slot)
);
