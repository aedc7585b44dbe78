// APB4 master bus-functional model
`timescale 1ns / 1ps
module tb_apb_bfm
  import tb_pkg::*;
(
    input  logic        rst_n,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [15:0] paddr,
    output logic [31:0] pwdata,
    output logic [3:0]  pstrb,
    output logic [2:0]  pprot,
    input  logic        pready
);

  typedef enum int {IDLE, SETUP, ACCESS} state_t;

  localparam int STUCK_LIMIT = 64;

  state_t state = IDLE;
  int unsigned setup_clock;
  int unsigned waited;
  bit held;
  int unsigned transfers = 0;
  int unsigned held_transfers = 0;
  int unsigned errors = 0;
  bit stuck = 0;

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  function automatic bit busy();
    return state != IDLE;
  endfunction

  task automatic release_bus();
    psel <= 1'b0;
    penable <= 1'b0;
    pwrite <= 1'b0;
    paddr <= '0;
    pwdata <= '0;
    pstrb <= '0;
  endtask

  // Start a transfer whose setup phase is the next clock
  task automatic start(input int unsigned clock, input bit write, input bit [15:0] address,
                       input bit [31:0] data, input bit [3:0] strobe);
    if (state != IDLE) begin
      $display("ERROR: tb: clock %0d: APB transfer to %04h starts before the one set up in clock %0d completed",
               clock, address, setup_clock);
      errors++;
      return;
    end
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= address;
    pwdata <= write ? data : 32'd0;
    pstrb <= write ? strobe : 4'd0;
    pprot <= 3'd0;
    setup_clock = clock;
    waited = 0;
    held = 0;
    state = SETUP;
  endtask

  // Advance after the pins of one clock were sampled
  task automatic tick(input int unsigned clock);
    if (state == IDLE)
      return;

    // Hold the transfer through a reset, as an APB master does not see it
    if (!rst_n) begin
      if (!held)
        $display("tb: clock %0d: APB transfer to %04h set up in clock %0d held through reset", clock,
                 paddr, setup_clock);
      held = 1;
    end

    case (state)
      SETUP: begin
        if (clock == setup_clock) begin
          penable <= 1'b1;
          state = ACCESS;
        end
      end
      ACCESS: begin
        if (pready === 1'b1) begin
          if (held) begin
            $display("tb: clock %0d: APB transfer to %04h set up in clock %0d completed after reset",
                     clock, paddr, setup_clock);
            held_transfers++;
          end
          release_bus();
          state = IDLE;
          transfers++;
        end else if (rst_n) begin
          waited++;
        end
        // Count the clocks with rst_n high over every reset that holds the transfer
        if (state == ACCESS && waited > STUCK_LIMIT) begin
          $display("ERROR: tb: clock %0d: APB transfer to %04h set up in clock %0d has no PREADY in %0d clocks out of reset",
                   clock, paddr, setup_clock, STUCK_LIMIT);
          errors++;
          stuck = 1;
          release_bus();
          state = IDLE;
        end
      end
      default: ;
    endcase
  endtask

endmodule
