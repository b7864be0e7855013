`include "sco_assert.svh"

module sco_health_band #(
    parameter int unsigned ACC_W   = 52,
    parameter int unsigned RATIO_W = 15
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      load_i,
    input  logic                      step_i,
    input  logic        [RATIO_W-1:0] pair_count_i,
    input  logic        [RATIO_W-1:0] ratio_i,
    input  logic signed [  ACC_W-1:0] diff_sum_i,
    input  logic signed [  ACC_W-1:0] diff2_sum_i,
    output logic                      above_o
);

  localparam int unsigned PROD_W = ACC_W + RATIO_W + 9;
  localparam int unsigned LOW_W = (ACC_W + 1) / 2;

  typedef logic signed [ACC_W:0] upper_t;
  typedef logic signed [PROD_W-1:0] prod_t;

  // products 256 |P1| sum(DIFF2) and OOB_RATIO |P3| sum(DIFF)
  // Each step adds into the upper half and shifts the product right, so the adder is only as wide
  // as the sum and not as the product. A step takes two cycles, the low half of the add and then
  // the high half with its carry and the shift, and the addend of the next step is registered from
  // the next multiplier bit.
  logic                 phase_q;
  upper_t               second_upper_q;
  upper_t               first_upper_q;
  logic   [RATIO_W-1:0] second_lower_q;
  logic   [RATIO_W-1:0] first_lower_q;
  upper_t               second_addend_q;
  upper_t               first_addend_q;
  logic   [    LOW_W:0] second_part_q;
  logic   [    LOW_W:0] first_part_q;
  upper_t               second_sum;
  upper_t               first_sum;
  prod_t                second;
  prod_t                first;

  assign second_sum = {
    second_upper_q[ACC_W:LOW_W] + second_addend_q[ACC_W:LOW_W] + (ACC_W + 1 - LOW_W)'(second_part_q[LOW_W]),
    second_part_q[LOW_W-1:0]
  };
  assign first_sum = {
    first_upper_q[ACC_W:LOW_W] + first_addend_q[ACC_W:LOW_W] + (ACC_W + 1 - LOW_W)'(first_part_q[LOW_W]),
    first_part_q[LOW_W-1:0]
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q         <= 1'b0;
      second_upper_q  <= '0;
      first_upper_q   <= '0;
      second_lower_q  <= '0;
      first_lower_q   <= '0;
      second_addend_q <= '0;
      first_addend_q  <= '0;
      second_part_q   <= '0;
      first_part_q    <= '0;
    end else if (load_i) begin
      phase_q         <= 1'b0;
      second_upper_q  <= '0;
      first_upper_q   <= '0;
      second_lower_q  <= pair_count_i;
      first_lower_q   <= ratio_i;
      second_addend_q <= pair_count_i[0] ? upper_t'(diff2_sum_i) : '0;
      first_addend_q  <= ratio_i[0] ? upper_t'(diff_sum_i) : '0;
    end else if (step_i && !phase_q) begin
      phase_q <= 1'b1;
      second_part_q <= (LOW_W + 1)'(second_upper_q[LOW_W-1:0]) + (LOW_W + 1)'(second_addend_q[LOW_W-1:0]);
      first_part_q <= (LOW_W + 1)'(first_upper_q[LOW_W-1:0]) + (LOW_W + 1)'(first_addend_q[LOW_W-1:0]);
    end else if (step_i) begin
      phase_q         <= 1'b0;
      second_upper_q  <= second_sum >>> 1;
      first_upper_q   <= first_sum >>> 1;
      second_lower_q  <= {second_sum[0], second_lower_q[RATIO_W-1:1]};
      first_lower_q   <= {first_sum[0], first_lower_q[RATIO_W-1:1]};
      second_addend_q <= second_lower_q[1] ? upper_t'(diff2_sum_i) : '0;
      first_addend_q  <= first_lower_q[1] ? upper_t'(diff_sum_i) : '0;
    end
  end

  assign second  = prod_t'($signed({second_upper_q, second_lower_q})) <<< 8;
  assign first   = prod_t'($signed({first_upper_q, first_lower_q}));
  assign above_o = second > first;

`ifndef SYNTHESIS
  `SCO_ASSERT(sums_stable_a, step_i |-> $stable(diff_sum_i) && $stable(diff2_sum_i))
`endif

endmodule
