`include "sco_assert.svh"

module sco_solver_mul
  import sco_solver_pkg::*;
(
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  valid_i,
    input  word_t a_i,
    input  word_t b_i,
    output word_t product_o,
    output logic  fault_o
);

  localparam int unsigned PARTIAL_W = MUL_A_W + MUL_CHUNK_W + 1;
  localparam int unsigned PRODUCT_W = MUL_A_W + MUL_B_W;

  typedef logic signed [PARTIAL_W-1:0] partial_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;

  // operands that do not fit the multiplier raise the fault with the product
  logic operand_wide;

  assign operand_wide = (a_i != word_t'($signed(
      a_i[MUL_A_W-1:0]
  ))) || (b_i != word_t'($signed(
      b_i[MUL_B_W-1:0]
  )));

  // stage 1, one partial product per chunk of b
  logic signed [MUL_A_W-1:0] a;
  logic signed [MUL_B_W-1:0] b;
  partial_t partial_d[MUL_CHUNKS];
  partial_t partial_q[MUL_CHUNKS];
  logic valid_q;
  logic wide_q;

  assign a = a_i[MUL_A_W-1:0];
  assign b = b_i[MUL_B_W-1:0];

  always_comb begin
    for (int chunk = 0; chunk < MUL_CHUNKS; chunk++) begin
      if (chunk == MUL_CHUNKS - 1) begin
        partial_d[chunk] = partial_t'(a * $signed(b[chunk*MUL_CHUNK_W+:MUL_CHUNK_W]));
      end else begin
        partial_d[chunk] = partial_t'(a * $signed({1'b0, b[chunk*MUL_CHUNK_W+:MUL_CHUNK_W]}));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      wide_q  <= 1'b0;
      for (int chunk = 0; chunk < MUL_CHUNKS; chunk++) begin
        partial_q[chunk] <= '0;
      end
    end else begin
      valid_q <= valid_i;
      wide_q  <= valid_i && operand_wide;
      if (valid_i) begin
        partial_q <= partial_d;
      end
    end
  end

  // stage 2, sum of the shifted partial products
  product_t sum;

  always_comb begin
    sum = '0;
    for (int chunk = 0; chunk < MUL_CHUNKS; chunk++) begin
      sum = sum + (product_t'(partial_q[chunk]) <<< (chunk * MUL_CHUNK_W));
    end
  end

  word_t product_q;
  logic  fault_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_q <= '0;
      fault_q   <= 1'b0;
    end else begin
      fault_q <= valid_q && (wide_q || (sum != product_t'($signed(sum[WORD_W-1:0]))));
      if (valid_q) begin
        product_q <= sum[WORD_W-1:0];
      end
    end
  end

  assign product_o = product_q;
  assign fault_o   = fault_q;

  `SCO_ASSERT_KNOWN(mul_fault_known, fault_q)

endmodule
