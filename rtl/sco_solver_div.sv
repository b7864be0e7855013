`include "sco_assert.svh"

module sco_solver_div
  import sco_solver_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     abort_i,
    input  logic                     start_i,
    input  logic                     saturate_i,
    input  word_t                    dividend_i,
    input  word_t                    divisor_i,
    input  logic  [UNIT_WIDTH_W-1:0] width_i,
    output logic                     busy_o,
    output logic                     fault_o,
    output word_t                    quotient_o
);

  localparam int unsigned REM_W = WORD_W + 2;
  localparam int unsigned COUNT_W = $clog2(WORD_W / 2 + 1);

  typedef logic [REM_W-1:0] rem_t;

  logic busy_q;
  logic fix_q;
  logic negative_q;
  logic [COUNT_W-1:0] count_q;
  logic [WORD_W-1:0] numerator_q;
  logic [WORD_W-1:0] quotient_q;
  rem_t remainder_q;
  rem_t divisor1_q;
  rem_t divisor2_q;
  rem_t divisor3_q;

  // operand checks
  logic [WORD_W-1:0] magnitude;
  logic [COUNT_W-1:0] steps;
  logic too_wide;
  logic bad_divisor;
  logic [WORD_W-1:0] upper;
  logic overflow;

  assign magnitude = dividend_i[WORD_W-1] ? WORD_W'(-dividend_i) : WORD_W'(dividend_i);
  assign steps = COUNT_W'((int'(width_i) + 1) >> 1);
  assign too_wide = !saturate_i && (width_i < UNIT_WIDTH_W'(WORD_W))
      && ((magnitude >> width_i) != '0);
  assign bad_divisor = divisor_i <= 0;
  assign fault_o = start_i && (too_wide || bad_divisor);

  // a saturating divide keeps width_i quotient bits and starts from the bits above them
  assign upper = saturate_i ? magnitude >> (2 * int'(steps)) : '0;
  assign overflow = saturate_i && (REM_W'(upper) >= REM_W'($unsigned(divisor_i)));

  // radix-4 step
  rem_t partial;
  rem_t less1;
  rem_t less2;
  rem_t less3;
  logic [1:0] digit;
  rem_t remainder_next;

  assign partial = {remainder_q[REM_W-3:0], numerator_q[WORD_W-1-:2]};
  assign less1   = partial - divisor1_q;
  assign less2   = partial - divisor2_q;
  assign less3   = partial - divisor3_q;

  always_comb begin
    if (!less3[REM_W-1]) begin
      digit = 2'd3;
      remainder_next = less3;
    end else if (!less2[REM_W-1]) begin
      digit = 2'd2;
      remainder_next = less2;
    end else if (!less1[REM_W-1]) begin
      digit = 2'd1;
      remainder_next = less1;
    end else begin
      digit = 2'd0;
      remainder_next = partial;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= 1'b0;
      fix_q       <= 1'b0;
      negative_q  <= 1'b0;
      count_q     <= '0;
      numerator_q <= '0;
      quotient_q  <= '0;
      remainder_q <= '0;
      divisor1_q  <= '0;
      divisor2_q  <= '0;
      divisor3_q  <= '0;
    end else if (abort_i) begin
      busy_q <= 1'b0;
      fix_q  <= 1'b0;
    end else if (start_i && overflow) begin
      busy_q      <= 1'b1;
      fix_q       <= 1'b1;
      negative_q  <= dividend_i[WORD_W-1];
      count_q     <= '0;
      quotient_q  <= (WORD_W'(1) << (2 * int'(steps))) - 1'b1;
      remainder_q <= REM_W'(1);
    end else if (start_i) begin
      busy_q      <= 1'b1;
      fix_q       <= 1'b0;
      negative_q  <= dividend_i[WORD_W-1];
      count_q     <= steps;
      numerator_q <= magnitude << (WORD_W - 2 * int'(steps));
      quotient_q  <= '0;
      remainder_q <= REM_W'(upper);
      divisor1_q  <= REM_W'($unsigned(divisor_i));
      divisor2_q  <= REM_W'($unsigned(divisor_i)) << 1;
      divisor3_q  <= REM_W'($unsigned(divisor_i)) + (REM_W'($unsigned(divisor_i)) << 1);
    end else if (busy_q && !fix_q) begin
      numerator_q <= numerator_q << 2;
      quotient_q  <= {quotient_q[WORD_W-3:0], digit};
      remainder_q <= remainder_next;
      count_q     <= count_q - 1'b1;
      fix_q       <= count_q == COUNT_W'(1);
    end else if (fix_q) begin
      // floor of a negative quotient
      if (negative_q) begin
        quotient_q <= -quotient_q - WORD_W'(remainder_q != '0);
      end
      fix_q  <= 1'b0;
      busy_q <= 1'b0;
    end
  end

  assign busy_o = busy_q;
  assign quotient_o = word_t'(quotient_q);

  `SCO_ASSERT(div_start_idle, start_i |-> !busy_q || abort_i)
  `SCO_ASSERT(div_width_legal, start_i |-> width_i >= 1 && width_i <= UNIT_WIDTH_W'(WORD_W))
  `SCO_ASSERT_KNOWN(div_busy_known, busy_q)

endmodule
