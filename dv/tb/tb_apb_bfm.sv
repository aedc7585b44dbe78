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
  int unsigned transfers = 0;
  int unsigned errors = 0;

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
    state = SETUP;
  endtask

  // Advance after the pins of one clock were sampled
  task automatic tick(input int unsigned clock);
    case (state)
      SETUP: begin
        if (clock == setup_clock) begin
          penable <= 1'b1;
          state = ACCESS;
        end
      end
      ACCESS: begin
        if (!rst_n) begin
          // A reset ends the transfer without a response, so drop it
          $display("tb: clock %0d: APB transfer set up in clock %0d cut by reset", clock, setup_clock);
          release_bus();
          state = IDLE;
        end else if (pready === 1'b1) begin
          release_bus();
          state = IDLE;
          transfers++;
        end else if (clock - setup_clock > STUCK_LIMIT) begin
          $display("ERROR: tb: clock %0d: APB transfer set up in clock %0d has no PREADY after %0d clocks",
                   clock, setup_clock, STUCK_LIMIT);
          errors++;
          release_bus();
          state = IDLE;
        end
      end
      default: ;
    endcase
  endtask

endmodule
