`include "sco_assert.svh"

module sco_stats_slot
  import sco_pkg::*;
  import sco_stats_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  slot_value_t                     value_i      [NUM_SUMS],
    input  stage_ctl_t                      ctl_i,
    input  logic        [WINDOW_LOG2_W-1:0] window_log2_i,
    output block_sum_t                      block_sum_o  [NUM_SUMS],
    output stat_t                           sum_o        [NUM_SUMS],
    output logic                            saturated_o,
    output logic                            done_o,
    output block_t                          done_block_o
);

  localparam int unsigned TERM_STAGES = 8;
  localparam int unsigned RUNNING_LOW_W = 24;
  localparam int unsigned RUNNING_HIGH_W = RUNNING_W - RUNNING_LOW_W;
  localparam logic [SUM_INDEX_W-1:0] LAST_SUM = SUM_INDEX_W'(NUM_SUMS - 1);
  localparam int unsigned MOMENT_LOW_W = MOMENT_W / 2;
  localparam int unsigned MOMENT_HIGH_W = MOMENT_W - MOMENT_LOW_W;

  typedef logic signed [MOMENT_W-1:0] moment_t;
  typedef logic signed [LEVEL_PRODUCT_W-1:0] level_product_t;
  typedef logic signed [SLOPE_PRODUCT_W-1:0] slope_product_t;
  typedef logic signed [SLOPE_W+MOMENT_LOW_W:0] slope_low_t;
  typedef logic signed [SLOPE_W+MOMENT_HIGH_W-1:0] slope_high_t;
  typedef logic signed [STAT_W:0] total_t;
  typedef logic [RUNNING_LOW_W-1:0] running_low_t;
  typedef logic [RUNNING_HIGH_W-1:0] running_high_t;

  typedef struct packed {
    logic                   valid;
    logic                   first;
    logic [SUM_INDEX_W-1:0] sum;
    block_t                 block;
  } term_tag_t;

  // block sums
  stage_ctl_t value_ctl_q;
  logic capture_q;
  logic combine_q;
  block_t capture_block_q;
  block_sum_t block_next[NUM_SUMS];
  block_sum_t block_sum_q[NUM_SUMS];
  block_sum_t partial_sum_q[NUM_SUMS];
  running_low_t running_low_d[NUM_TAPERED];
  logic running_carry_d[NUM_TAPERED];
  running_high_t running_high_d[NUM_TAPERED];
  running_low_t partial_low_q[NUM_TAPERED];
  logic partial_carry_q[NUM_TAPERED];
  running_high_t partial_high_q[NUM_TAPERED];

  // block hold and term sequence
  block_sum_t hold_sum_q[NUM_SUMS];
  running_low_t hold_low_q[NUM_TAPERED];
  logic hold_carry_q[NUM_TAPERED];
  running_high_t hold_high_q[NUM_TAPERED];
  running_t hold_running_q[NUM_TAPERED];
  block_t hold_block_q;
  logic sequence_active_q;
  logic [SUM_INDEX_W-1:0] sequence_sum_q;
  block_sum_t next_sum;
  running_t next_running;
  logic [KNOT_INDEX_W-1:0] knot_index;

  // term pipeline
  term_tag_t tag_q[TERM_STAGES];
  logic [WINDOW_LOG2_W-1:0] moment_shift;
  logic [WINDOW_LOG2_W-1:0] round_shift;
  slope_product_t slope_half;
  block_sum_t level_q[2];
  logic [KNOT_W-1:0] knot_q[2];
  logic signed [SLOPE_W-1:0] slope_q[2];
  moment_t partial_q;
  moment_t scaled_q;
  moment_t moment_q;
  level_product_t level_product_q[3];
  slope_low_t slope_low_q;
  slope_high_t slope_high_q;
  slope_product_t slope_round_q;
  stat_t slope_term_q;
  stat_t term_q;
  stat_t previous_sum;
  total_t total_q;
  total_t total_d;

  // window sums
  stat_t sum_q[NUM_SUMS];
  logic saturated_q;
  logic done_q;
  block_t done_block_q;

  // stage control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      value_ctl_q <= '0;
      capture_q <= 1'b0;
      combine_q <= 1'b0;
      capture_block_q <= '0;
    end else begin
      value_ctl_q <= ctl_i;
      capture_q <= value_ctl_q.accum && value_ctl_q.block_last;
      combine_q <= capture_q;
      capture_block_q <= value_ctl_q.block;
    end
  end

  // With C the sum over the block of the running block sum, B1 = N_b B0 - C,
  // so 2 B1 + B0 = 2 N_b B0 + B0 - 2 C needs no multiply by the frame index.
  // The partial sums are cleared one cycle ahead of the first frame of a
  // block, so the clear, which fans out to every slot, never sits in front of
  // an adder. C is kept as a low half, its carry and a high half that takes
  // the carry one frame later, so no frame runs a 46-bit carry chain.
  always_comb begin
    for (int unsigned sum = 0; sum < NUM_SUMS; sum++) begin
      block_next[sum] = partial_sum_q[sum] + block_sum_t'(value_i[sum]);
    end
    for (int unsigned sum = 0; sum < NUM_TAPERED; sum++) begin
      {running_carry_d[sum], running_low_d[sum]} = {1'b0, partial_low_q[sum]}
          + {1'b0, block_sum_q[sum][RUNNING_LOW_W-1:0]};
      running_high_d[sum] = partial_high_q[sum] +
          running_high_t'($signed(block_sum_q[sum][BLOCK_SUM_W-1:RUNNING_LOW_W])) +
          running_high_t'(partial_carry_q[sum]);
    end
  end

  always_ff @(posedge clk_i) begin
    block_sum_q <= block_next;
    for (int unsigned sum = 0; sum < NUM_SUMS; sum++) begin
      partial_sum_q[sum] <= ctl_i.block_first ? block_sum_t'(0) : block_next[sum];
    end
    for (int unsigned sum = 0; sum < NUM_TAPERED; sum++) begin
      partial_low_q[sum]   <= value_ctl_q.block_first ? '0 : running_low_d[sum];
      partial_carry_q[sum] <= !value_ctl_q.block_first && running_carry_d[sum];
      partial_high_q[sum]  <= value_ctl_q.block_first ? '0 : running_high_d[sum];
    end
  end

  // hold the block while its terms are formed
  always_ff @(posedge clk_i) begin
    if (capture_q) begin
      hold_sum_q   <= block_sum_q;
      hold_low_q   <= running_low_d;
      hold_carry_q <= running_carry_d;
      hold_high_q  <= running_high_d;
      hold_block_q <= capture_block_q;
    end
    if (combine_q) begin
      for (int unsigned sum = 0; sum < NUM_TAPERED; sum++) begin
        hold_running_q[sum] <= {
          hold_high_q[sum] + running_high_t'(hold_carry_q[sum]), hold_low_q[sum]
        };
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sequence_active_q <= 1'b0;
      sequence_sum_q <= '0;
    end else if (combine_q) begin
      sequence_active_q <= 1'b1;
      sequence_sum_q <= '0;
    end else if (sequence_active_q) begin
      sequence_active_q <= sequence_sum_q != LAST_SUM;
      sequence_sum_q <= sequence_sum_q + 1'b1;
    end
  end

  always_comb begin
    next_sum = '0;
    next_running = '0;
    for (int unsigned sum = 0; sum < NUM_SUMS; sum++) begin
      if (sequence_sum_q == SUM_INDEX_W'(sum)) begin
        next_sum = hold_sum_q[sum];
      end
    end
    for (int unsigned sum = 0; sum < NUM_TAPERED; sum++) begin
      if (sequence_sum_q == SUM_INDEX_W'(sum)) begin
        next_running = hold_running_q[sum];
      end
    end
  end
  assign knot_index = hold_block_q[KNOT_INDEX_W-1:0];

  // term tags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = 0; stage < TERM_STAGES; stage++) begin
        tag_q[stage] <= '0;
      end
    end else begin
      tag_q[0] <= '{
          valid: sequence_active_q,
          first: hold_block_q == '0,
          sum: sequence_sum_q,
          block: hold_block_q
      };
      for (int unsigned stage = 1; stage < TERM_STAGES; stage++) begin
        tag_q[stage] <= tag_q[stage-1];
      end
    end
  end

  // The over-range count takes the knot 1 and the slope 0, which turns its
  // term into the plain block sum.
  assign moment_shift = window_log2_i - WINDOW_LOG2_W'(SLOPE_SHIFT_BIAS);
  assign round_shift  = window_log2_i - WINDOW_LOG2_W'(SLOPE_SHIFT_BIAS + 1);
  assign slope_half   = slope_product_t'(1) <<< round_shift;

  always_ff @(posedge clk_i) begin
    // 2 N_b B0, B0 - 2 C
    level_q[0] <= next_sum;
    scaled_q <= moment_t'(next_sum) <<< moment_shift;
    partial_q <= moment_t'(next_sum) - (moment_t'(next_running) <<< 1);
    knot_q[0] <= (sequence_sum_q == LAST_SUM) ? KNOT_W'(1) : knot(knot_index);
    slope_q[0] <= (sequence_sum_q == LAST_SUM) ? '0 : slope(knot_index);

    // 2 B1 + B0
    moment_q <= scaled_q + partial_q;
    level_q[1] <= level_q[0];
    knot_q[1] <= knot_q[0];
    slope_q[1] <= slope_q[0];

    // products, the slope product in two halves of the moment that the rounding adds
    level_product_q[0] <= $signed({1'b0, knot_q[1]}) * level_q[1];
    slope_low_q <= slope_q[1] * $signed({1'b0, moment_q[MOMENT_LOW_W-1:0]});
    slope_high_q <= slope_q[1] * $signed(moment_q[MOMENT_W-1:MOMENT_LOW_W]);

    // rounding, shift and term
    slope_round_q <= (slope_product_t'(slope_high_q) <<< MOMENT_LOW_W)
        + slope_product_t'(slope_low_q) + slope_half;
    level_product_q[1] <= level_product_q[0];
    slope_term_q <= stat_t'(slope_round_q >>> moment_shift);
    level_product_q[2] <= level_product_q[1];
    term_q <= stat_t'(level_product_q[2]) + slope_term_q;
  end

  // window sums saturate
  always_comb begin
    previous_sum = '0;
    for (int unsigned sum = 0; sum < NUM_SUMS; sum++) begin
      if (tag_q[5].sum == SUM_INDEX_W'(sum) && !tag_q[5].first) begin
        previous_sum = sum_q[sum];
      end
    end
  end

  assign total_d = total_t'(previous_sum) + total_t'(term_q);

  always_ff @(posedge clk_i) begin
    total_q <= total_d;
  end

  always_ff @(posedge clk_i) begin
    if (tag_q[6].valid) begin
      if (total_q > total_t'(STAT_MAX)) begin
        sum_q[tag_q[6].sum] <= STAT_MAX;
      end else if (total_q < total_t'(STAT_MIN)) begin
        sum_q[tag_q[6].sum] <= STAT_MIN;
      end else begin
        sum_q[tag_q[6].sum] <= stat_t'(total_q);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      saturated_q <= 1'b0;
      done_q <= 1'b0;
      done_block_q <= '0;
    end else begin
      if (tag_q[6].valid) begin
        saturated_q <= (!tag_q[6].first || (tag_q[6].sum != '0)) && saturated_q
            || (total_q > total_t'(STAT_MAX)) || (total_q < total_t'(STAT_MIN));
      end
      done_q <= tag_q[6].valid && (tag_q[6].sum == LAST_SUM);
      done_block_q <= tag_q[6].block;
    end
  end

  assign block_sum_o = hold_sum_q;
  assign sum_o = sum_q;
  assign saturated_o = saturated_q;
  assign done_o = done_q;
  assign done_block_o = done_block_q;

  // assertions
  `SCO_ASSERT(block_spacing, combine_q |-> !sequence_active_q || sequence_sum_q == LAST_SUM)
  `SCO_ASSERT(
      window_range,
      value_ctl_q.accum |-> window_log2_i >= WINDOW_LOG2_W'(WINDOW_LOG2_MIN) && window_log2_i <= WINDOW_LOG2_W'(WINDOW_LOG2_MAX))
  `SCO_COVER(saturate_high, tag_q[6].valid && total_q > total_t'(STAT_MAX))
  `SCO_COVER(saturate_low, tag_q[6].valid && total_q < total_t'(STAT_MIN))

endmodule
