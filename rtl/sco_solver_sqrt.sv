`include "sco_assert.svh"

module sco_solver_sqrt
  import sco_solver_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     abort_i,
    input  logic                     start_i,
    input  word_t                    operand_i,
    input  logic  [UNIT_WIDTH_W-1:0] width_i,
    output logic                     busy_o,
    output logic                     fault_o,
    output word_t                    root_o
);

  localparam int unsigned ROOT_W = WORD_W / 2;
  localparam int unsigned REM_W = ROOT_W + 4;
  localparam int unsigned COUNT_W = $clog2(ROOT_W / 2 + 1);

  logic busy_q;
  logic [COUNT_W-1:0] count_q;
  logic [WORD_W-1:0] operand_q;
  logic [ROOT_W-1:0] root_q;
  logic [REM_W-5:0] remainder_q;

  // operand checks
  logic [COUNT_W-1:0] steps;
  logic too_wide;

  assign steps = COUNT_W'((int'(width_i) + 3) >> 2);
  assign too_wide = (width_i < UNIT_WIDTH_W'(WORD_W)) && ((operand_i >> width_i) != '0);
  assign fault_o = start_i && (operand_i[WORD_W-1] || too_wide);

  // two root bits per step, taking the largest digit d for which 8 root d + d^2 fits the partial
  logic [REM_W-1:0] partial;
  logic [REM_W-1:0] root_wide;
  logic [REM_W-1:0] less1;
  logic [REM_W-1:0] less2;
  logic [REM_W-1:0] less3;
  logic [1:0] digit;
  logic [REM_W-1:0] remainder_next;

  assign partial = {remainder_q, operand_q[WORD_W-1-:4]};
  assign root_wide = REM_W'(root_q);
  assign less1 = partial - ((root_wide << 3) | REM_W'(1));
  assign less2 = partial - ((root_wide << 4) | REM_W'(4));
  assign less3 = partial - ((root_wide << 4) + (root_wide << 3) + REM_W'(9));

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
      count_q     <= '0;
      operand_q   <= '0;
      root_q      <= '0;
      remainder_q <= '0;
    end else if (abort_i) begin
      busy_q <= 1'b0;
    end else if (start_i) begin
      busy_q      <= 1'b1;
      count_q     <= steps;
      operand_q   <= operand_i << (WORD_W - 4 * int'(steps));
      root_q      <= '0;
      remainder_q <= '0;
    end else if (busy_q) begin
      operand_q   <= operand_q << 4;
      remainder_q <= remainder_next[REM_W-5:0];
      root_q      <= {root_q[ROOT_W-3:0], digit};
      count_q     <= count_q - 1'b1;
      busy_q      <= count_q != COUNT_W'(1);
    end
  end

  assign busy_o = busy_q;
  assign root_o = word_t'({(WORD_W - ROOT_W)'(0), root_q});

  `SCO_ASSERT(sqrt_remainder_fits, busy_q |-> remainder_next[REM_W-1-:4] == '0)
  `SCO_ASSERT(sqrt_start_idle, start_i |-> !busy_q || abort_i)
  `SCO_ASSERT(sqrt_width_legal, start_i |-> width_i >= 2 && width_i <= UNIT_WIDTH_W'(WORD_W))
  `SCO_ASSERT_KNOWN(sqrt_busy_known, busy_q)

endmodule
