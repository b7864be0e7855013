`include "sco_assert.svh"

module sco_stats_lanes
  import sco_pkg::*;
  import sco_stats_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  sample_frame_t               frame_i,
    input  logic          [SHIFT_W-1:0] shift_i,
    output slot_value_t                 slot_value_o[NUM_CHANNELS][NUM_SUMS]
);

  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [DIFF2_W-1:0] diff2_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;

  // gated samples and the tail of the frame before
  logic valid_q;
  sample_t sample_q[NUM_LANES];
  sample_t tail_q[2];
  logic [NUM_LANES-1:0] overrange_q[3];
  sample_t window[NUM_LANES+2];

  // operands
  sample_t y_q[NUM_LANES];
  sample_t y1_q[NUM_LANES];
  sample_t y2_q[NUM_LANES];
  diff_t diff_q[NUM_LANES];
  diff2_t diff2_q[NUM_LANES];
  sample_t sum_q[NUM_LANES];

  // products and rounded lane values
  product_t product_q[NUM_LANES][SUM_SQUARE:SUM_DIFF2];
  lane_value_t lane_value_q[NUM_LANES][NUM_SUMS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= frame_i.ctl.valid;
    end
  end

  // Samples of a frame that is not valid read as zero, as sample and as
  // neighbor, so the gate sits ahead of the tail registers.
  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      sample_q[lane] <= frame_i.ctl.valid ? frame_i.sample[lane] : sample_t'(0);
    end
    overrange_q[0] <= frame_i.ctl.valid ? frame_i.ctl.overrange : '0;
    tail_q[0] <= sample_q[NUM_LANES-2];
    tail_q[1] <= sample_q[NUM_LANES-1];
    for (int unsigned stage = 1; stage < 3; stage++) begin
      overrange_q[stage] <= overrange_q[stage-1];
    end
  end

  always_comb begin
    window[0] = tail_q[0];
    window[1] = tail_q[1];
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      window[lane+2] = sample_q[lane];
    end
  end

  // operands
  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      y_q[lane] <= window[lane+2];
      y1_q[lane] <= window[lane+1];
      y2_q[lane] <= window[lane];
      diff_q[lane] <= diff_t'(window[lane+2]) - diff_t'(window[lane+1]);
      diff2_q[lane] <= diff2_t'(window[lane+2]) + diff2_t'(window[lane])
          - (diff2_t'(window[lane+1]) <<< 1);
    end
  end

  // products
  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      product_q[lane][SUM_SQUARE] <= y_q[lane] * y_q[lane];
      product_q[lane][SUM_DIFF] <= diff_q[lane] * diff_q[lane];
      product_q[lane][SUM_LAG1] <= y_q[lane] * y1_q[lane];
      product_q[lane][SUM_LAG2] <= y_q[lane] * y2_q[lane];
      product_q[lane][SUM_DIFF2] <= diff2_q[lane] * diff2_q[lane];
      sum_q[lane] <= y_q[lane];
    end
  end

  // rnd(v, sh) is v >>> sh plus bit sh - 1 of v, so the shift comes first
  // and the rounding is an increment.
  function automatic logic round_bit(logic [(1<<SHIFT_W)-1:0] low, logic [SHIFT_W-1:0] shift);
    return low[shift-1'b1];
  endfunction

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      lane_value_q[lane][SUM_SAMPLE] <= lane_value_t'(sum_q[lane]);
      for (int unsigned sum = SUM_SQUARE; sum <= SUM_DIFF2; sum++) begin
        lane_value_q[lane][sum] <= lane_value_t'(product_q[lane][sum] >>> shift_i)
            + lane_value_t'(round_bit(product_q[lane][sum][(1<<SHIFT_W)-1:0], shift_i));
      end
      lane_value_q[lane][SUM_OVERRANGE] <= lane_value_t'(overrange_q[2][lane]);
    end
  end

  // slot sums over the copies, one adder level per stage
  for (genvar level = 0; level <= COPY_LOG2; level++) begin : g_level
    localparam int unsigned COPIES = LANES_PER_CHANNEL >> level;
    slot_value_t value[NUM_CHANNELS][COPIES][NUM_SUMS];

    if (level == 0) begin : g_lanes
      always_comb begin
        for (int unsigned slot = 0; slot < NUM_CHANNELS; slot++) begin
          for (int unsigned copy = 0; copy < COPIES; copy++) begin
            for (int unsigned sum = 0; sum < NUM_SUMS; sum++) begin
              value[slot][copy][sum] = slot_value_t'(lane_value_q[copy*NUM_CHANNELS+slot][sum]);
            end
          end
        end
      end
    end else begin : g_add
      slot_value_t value_q[NUM_CHANNELS][COPIES][NUM_SUMS];

      always_ff @(posedge clk_i) begin
        for (int unsigned slot = 0; slot < NUM_CHANNELS; slot++) begin
          for (int unsigned copy = 0; copy < COPIES; copy++) begin
            for (int unsigned sum = 0; sum < NUM_SUMS; sum++) begin
              value_q[slot][copy][sum] <= g_level[level-1].value[slot][2*copy][sum]
                  + g_level[level-1].value[slot][2*copy+1][sum];
            end
          end
        end
      end

      assign value = value_q;
    end
  end

  always_comb begin
    for (int unsigned slot = 0; slot < NUM_CHANNELS; slot++) begin
      slot_value_o[slot] = g_level[COPY_LOG2].value[slot][0];
    end
  end

  // assertions
  if (LANES_PER_CHANNEL < 2) begin : g_copies_check
    $error("a slot must hold at least two lanes");
  end

  `SCO_ASSERT(shift_range, valid_q |-> shift_i >= SHIFT_W'(5))

endmodule
