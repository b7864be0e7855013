module tb_xstart;

  timeunit 1ps;
  timeprecision 1ps;

  import sco_pkg::*;
  import sco_tb_pkg::*;

  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned CHECK_CYCLES = 400;

  `include "sco_top_harness.svh"

  // Only the reset and the valid and select inputs are driven. Every register, RAM word and
  // data input stays unknown, as after power-up.
  initial begin
    int unsigned unknown;
    rst_n = 1'b0;
    adc_valid = 1'b0;
    adc_code = 'x;
    adc_ovr = 'x;
    tready = 1'b1;
    apb_request = 'x;
    apb_request.psel = 1'b0;
    apb_request.penable = 1'b0;

    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    unknown = 0;
    for (int unsigned cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(posedge clk);
      #(SAMPLE_DELAY);
      if ($isunknown({tvalid, tuser, pready, pslverr, irq})) begin
        if (unknown < 10) begin
          $display("FAIL cycle %0d after reset: tvalid %b tuser %h pready %b pslverr %b irq %b",
                   cycle, tvalid, tuser, pready, pslverr, irq);
        end
        unknown++;
      end
    end

    if (unknown != 0) begin
      $display("0 passed, 1 failed (%0d cycles with an unknown control output)", unknown);
      $error("control output unknown after reset");
    end else begin
      $display("1 passed, 0 failed (%0d cycles after reset, every control output known)",
               CHECK_CYCLES);
    end
    $finish;
  end

endmodule
