`include "sco_assert.svh"

module sco_health_sum #(
    parameter int unsigned WIDTH = 52,
    parameter int unsigned LOW_W = 26
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             clear_i,
    input  logic             add_i,
    input  logic [WIDTH-1:0] addend_i,
    output logic [WIDTH-1:0] sum_o,
    output logic             busy_o
);

  localparam int unsigned HIGH_W = WIDTH - LOW_W;

  // The carry out of the low half is added into the high half one cycle later, so each adder is
  // half as wide and the sum is whole from the second cycle after the last add.
  logic [   LOW_W:0] low_q;
  logic [HIGH_W-1:0] high_q;
  logic [HIGH_W-1:0] high_addend_q;
  logic              add_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_q         <= '0;
      high_q        <= '0;
      high_addend_q <= '0;
      add_q         <= 1'b0;
    end else if (clear_i) begin
      low_q         <= '0;
      high_q        <= '0;
      high_addend_q <= '0;
      add_q         <= 1'b0;
    end else begin
      low_q <= (LOW_W + 1)'(low_q[LOW_W-1:0]) + (add_i ? (LOW_W + 1)'(addend_i[LOW_W-1:0]) : '0);
      high_q <= high_q + high_addend_q + HIGH_W'(low_q[LOW_W]);
      high_addend_q <= add_i ? addend_i[WIDTH-1:LOW_W] : '0;
      add_q <= add_i;
    end
  end

  assign sum_o  = {high_q, low_q[LOW_W-1:0]};
  assign busy_o = add_q;

`ifndef SYNTHESIS
  `SCO_ASSERT(carry_taken_a, !add_i |=> !low_q[LOW_W])
`endif

endmodule
