// Window height cover points
`include "sfj_defs.vh"

module sfj_lbuf_cov (
    input logic                      clk,
    input logic                      rst_n,
    input logic [    `SFJ_TOK_W-1:0] s_tok,
    input logic [`SFJ_HEIGHTS_W-1:0] s_cfg_height,
    input logic [`SFJ_HEIGHTS_W-1:0] height,
    input logic [    `SFJ_TOK_W-1:0] m_tok
);

  localparam int HEIGHT_W = `SFJ_HEIGHT_W;

  wire window_group = m_tok[`SFJ_TOK_GVALID];
  wire [HEIGHT_W-1:0] height_5x5 = height[0*HEIGHT_W+:HEIGHT_W];
  wire [HEIGHT_W-1:0] height_7x7 = height[1*HEIGHT_W+:HEIGHT_W];
  wire [HEIGHT_W-1:0] height_9x9 = height[2*HEIGHT_W+:HEIGHT_W];
  wire height_load = s_tok[`SFJ_TOK_VALID] && s_tok[`SFJ_TOK_FIRST] && s_tok[`SFJ_TOK_SWAP];

  // Cover every legal half height of every size in use
  c_height_5x5_2 :
  cover property (@(posedge clk) disable iff (!rst_n) window_group && height_5x5 == 3'd2);
  c_height_5x5_3 :
  cover property (@(posedge clk) disable iff (!rst_n) window_group && height_5x5 == 3'd3);
  c_height_5x5_4 :
  cover property (@(posedge clk) disable iff (!rst_n) window_group && height_5x5 == 3'd4);
  c_height_5x5_5 :
  cover property (@(posedge clk) disable iff (!rst_n) window_group && height_5x5 == 3'd5);
  c_height_5x5_6 :
  cover property (@(posedge clk) disable iff (!rst_n) window_group && height_5x5 == 3'd6);
  c_height_7x7_3 :
  cover property (@(posedge clk) disable iff (!rst_n) window_group && height_7x7 == 3'd3);
  c_height_7x7_4 :
  cover property (@(posedge clk) disable iff (!rst_n) window_group && height_7x7 == 3'd4);
  c_height_7x7_5 :
  cover property (@(posedge clk) disable iff (!rst_n) window_group && height_7x7 == 3'd5);
  c_height_7x7_6 :
  cover property (@(posedge clk) disable iff (!rst_n) window_group && height_7x7 == 3'd6);
  c_height_9x9_4 :
  cover property (@(posedge clk) disable iff (!rst_n) window_group && height_9x9 == 3'd4);
  c_height_9x9_5 :
  cover property (@(posedge clk) disable iff (!rst_n) window_group && height_9x9 == 3'd5);
  c_height_9x9_6 :
  cover property (@(posedge clk) disable iff (!rst_n) window_group && height_9x9 == 3'd6);

  // Cover a swap that changes the active heights
  c_height_swap :
  cover property (@(posedge clk) disable iff (!rst_n) height_load && s_cfg_height != height);

endmodule

bind sfj_lbuf sfj_lbuf_cov u_sfj_lbuf_cov (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_tok       (s_tok),
    .s_cfg_height(s_cfg_height),
    .height      (height_reg),
    .m_tok       (m_tok)
);
