`include "sco_assert.svh"

module sco_coef_detect
  import sco_pkg::*;
  import sco_coef_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               start_i,
    input  logic               full_valid_i,
    input  chan_t              full_chan_i,
    input  full_t              full_delta_i,
    input  logic        [ 2:0] shift_i,
    input  logic        [14:0] limit_i,
    input  logic               clear_i,
    input  logic               update_i,
    output logic               exceed_o,
    output detect_vec_t        value_o
);

  localparam int unsigned SUM_W = DETECT_W + 2;
  localparam int unsigned THRESHOLD_W = DETECT_W + 1;
  localparam int unsigned DETECT_BOUND = 1 << 22;

  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [THRESHOLD_W-1:0] threshold_t;

  detect_vec_t value_q;
  detect_vec_t next_q;

  // value of the channel and its decay a >>> S
  logic        read_valid_q;
  chan_t       read_chan_q;
  detect_t     read_value_q;
  detect_t     read_decay_q;
  full_t       read_delta_q;
  detect_t     current;

  assign current = value_q[full_chan_i];

  // a + d - (a >>> S)
  logic  sum_valid_q;
  chan_t sum_chan_q;
  sum_t  sum_q;

  // new value, which stays below 2^22 in magnitude because |d| <= 32767 and S <= 7
  logic    new_valid_q;
  detect_t new_q;
  detect_t updated;

  assign updated = detect_t'(sum_q);

  // restart limit in the detector's scale, zero turns it off
  threshold_t threshold_q;
  logic       enabled_q;
  logic       exceed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      value_q      <= '0;
      read_valid_q <= 1'b0;
      sum_valid_q  <= 1'b0;
      new_valid_q  <= 1'b0;
      enabled_q    <= 1'b0;
      exceed_q     <= 1'b0;
    end else begin
      read_valid_q <= full_valid_i && !start_i;
      sum_valid_q  <= read_valid_q && !start_i;
      new_valid_q  <= sum_valid_q && !start_i;
      enabled_q    <= limit_i != '0;

      if (start_i) begin
        exceed_q <= 1'b0;
      end else if (new_valid_q && (threshold_t'(new_q) > threshold_q
          || threshold_t'(new_q) < -threshold_q)) begin
        exceed_q <= 1'b1;
      end

      if (clear_i) begin
        value_q <= '0;
      end else if (update_i) begin
        value_q <= next_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    threshold_q  <= threshold_t'(limit_i) << shift_i;
    read_chan_q  <= full_chan_i;
    read_value_q <= current;
    read_decay_q <= current >>> shift_i;
    read_delta_q <= full_delta_i;
    sum_chan_q   <= read_chan_q;
    sum_q        <= sum_t'(read_value_q) + sum_t'(read_delta_q) - sum_t'(read_decay_q);
    new_q        <= updated;
    if (sum_valid_q) begin
      next_q[sum_chan_q] <= updated;
    end
  end

  assign exceed_o = exceed_q && enabled_q;
  assign value_o  = value_q;

  `SCO_ASSERT(cleared_a, clear_i |=> value_q == '0)
  `SCO_ASSERT(detect_bound_a,
              sum_valid_q |-> sum_q < sum_t'(DETECT_BOUND) && sum_q > -sum_t'(DETECT_BOUND))
  `SCO_ASSERT(update_after_pass_a, update_i |-> !read_valid_q && !sum_valid_q && !new_valid_q)
  `SCO_ASSERT_KNOWN(exceed_known_a, exceed_o)

endmodule
