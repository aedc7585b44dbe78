// Lane bus-functional model
`timescale 1ns / 1ps
module tb_lane_bfm
  import tb_pkg::*;
(
    output logic [LANES*LANE_W-1:0] lane_data
);

  // The ring covers every clock a pending frame can reach: a frame starts
  // at most 6 clocks into its slot and the slot is scheduled one clock ahead.
  localparam int RING = 32;

  bit [LANE_W-1:0] ring[LANES][RING];
  int unsigned frames_built = 0;
  int dump_file = 0;

  initial lane_data = '0;

  // Build one lane frame and schedule its words from start_clock on
  task automatic put_frame(input int lane, input int unsigned start_clock,
                           input bit [7:0] header_marker, input bit [11:0] crossing,
                           input bit crc_bad, input bit [7:0] trailer_marker,
                           input bit [11:0] towers[ROWS]);
    bit [LANE_W-1:0] words[BEATS];
    bit [31:0] crc;

    crc_fill();
    words[0] = {header_marker, 28'd0, crossing};
    for (int word = 1; word <= 10; word++)
      words[word] = {towers[4*word-1], towers[4*word-2], towers[4*word-3], towers[4*word-4]};

    crc = 32'hFFFF_FFFF;
    for (int word = 0; word <= 10; word++)
      crc = crc_word48(crc, words[word]);
    crc = ~crc;
    if (crc_bad)
      crc = crc ^ 32'h0000_0001;
    words[11] = {trailer_marker, 8'd0, crc};

    // A later frame overwrites an earlier one from its header on
    for (int word = 0; word < BEATS; word++)
      ring[lane][(start_clock + word) % RING] = words[word];
    frames_built++;
  endtask

  // Present the words of one clock and free their ring entries
  task automatic drive(input int unsigned clock);
    logic [LANES*LANE_W-1:0] beat;
    for (int lane = 0; lane < LANES; lane++) begin
      beat[LANE_W*lane+:LANE_W] = ring[lane][clock % RING];
      ring[lane][clock % RING] = '0;
    end
    lane_data <= beat;
    if (dump_file != 0 && beat != 0)
      $fdisplay(dump_file, "%0d %h", clock, beat);
  endtask

endmodule
