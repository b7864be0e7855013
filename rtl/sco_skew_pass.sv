`include "sco_assert.svh"

module sco_skew_pass
  import sco_pkg::*;
  import sco_taps_pkg::*;
  import sco_skew_pkg::*;
#(
    parameter range_t DATA_RANGE = FIRST_RANGE,
    parameter int unsigned OUT_W = PASS_W,
    parameter bit FILL_BASE = 1'b0,
    parameter bit SQUARE = 1'b0,
    localparam int unsigned DATA_W = signed_width(DATA_RANGE)
) (
    input  logic                           clk_i,
    // assertions sample the reset synchronously in their disable condition
    // verilator lint_off SYNCASYNCNET
    input  logic                           rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  frame_ctl_t                     ctl_i,
    input  logic signed [      DATA_W-1:0] data_i    [NUM_LANES],
    input  sample_t                        base_i    [NUM_LANES],
    input  logic        [   NUM_LANES-1:0] excluded_i,
    input  skew_t       [NUM_CHANNELS-1:0] skew_i,
    input  square_t     [NUM_CHANNELS-1:0] square_i,
    output frame_ctl_t                     ctl_o,
    output logic signed [       OUT_W-1:0] data_o    [NUM_LANES],
    output sample_t                        base_o    [NUM_LANES]
);

  // stages
  localparam int unsigned STAGE_AHEAD = 0;
  localparam int unsigned STAGE_WINDOW = 1;
  // The tap differences are registered ahead of the carry-save tree, which
  // then has a cycle of its own at the slow corner.
  localparam int unsigned STAGE_DIFF = 2;
  localparam int unsigned STAGE_TREE = 3;
  localparam int unsigned STAGE_CORR = 6;
  localparam int unsigned STAGE_SATURATE = 7;

  // widths
  localparam int unsigned DIFF_W = signed_width(diff_range(DATA_RANGE));
  localparam int unsigned SUM_W = signed_width(sum_range(DATA_RANGE));
  localparam int unsigned DERIV_W = signed_width(deriv_range(DATA_RANGE));
  localparam int unsigned LOW_W = DERIV_W / 2;
  localparam int unsigned LOW_PRODUCT_W = signed_width(
      multiply_range(SKEW_RANGE, '{lo: 0, hi: (longint'(1) <<< LOW_W) - 1})
  );
  localparam int unsigned HIGH_PRODUCT_W = signed_width(
      multiply_range(SKEW_RANGE, shift_range(deriv_range(DATA_RANGE), LOW_W))
  );
  localparam int unsigned PRODUCT_W = signed_width(product_range(DATA_RANGE));
  localparam int unsigned CORR_W = signed_width(corr_range(DATA_RANGE));
  localparam int unsigned RESULT_W = signed_width(result_range(DATA_RANGE, SQUARE));
  localparam int unsigned DIFFERENCE_W = (OUT_W > RESULT_W) ? OUT_W : RESULT_W;
  localparam int unsigned FILL_W = signed_width(fill_range(DATA_W));
  localparam int unsigned SQUARE_TERM_W = signed_width(square_term_range(DATA_RANGE));

  typedef logic signed [DATA_W-1:0] data_t;

  // constants
  localparam int unsigned TREE_ROWS = NUM_TERMS + 1;
  localparam int unsigned TREE_LEVELS = tree_levels(TREE_ROWS);
  localparam logic [SUM_W-1:0] TREE_CONSTANT = SUM_W'(tree_constant(DIFF_W));
  localparam logic signed [PRODUCT_W-1:0] PRODUCT_HALF = PRODUCT_W'(1) <<< (CORR_SHIFT - 1);
  localparam logic signed [DIFFERENCE_W-1:0] OUT_MAX = DIFFERENCE_W'((longint'(1) <<< (OUT_W - 1)) - 1);
  localparam logic signed [DIFFERENCE_W-1:0] OUT_MIN = DIFFERENCE_W'(-(longint'(1) <<< (OUT_W - 1)));
  localparam logic signed [FILL_W-1:0] FILL_HALF = FILL_W'(1) <<< (FILL_SHIFT - 1);
  localparam logic signed [FILL_W-1:0] FILL_MAX = FILL_W'(DATA_RANGE.hi);
  localparam logic signed [FILL_W-1:0] FILL_MIN = FILL_W'(DATA_RANGE.lo);

  // control
  logic [PASS_LATENCY-1:0] valid_q;
  logic [PASS_LATENCY-1:0] token_q;
  logic tail_valid_q;
  skew_t [NUM_CHANNELS-1:0] active_skew_q;

  // side band and base samples
  frame_ctl_t ctl_q[PASS_LATENCY];
  sample_t base_q[PASS_LATENCY][NUM_LANES];

  // window
  data_t ahead_q[NUM_LANES];
  data_t current_q[NUM_LANES];
  data_t current_d[NUM_LANES];
  sample_t current_base[NUM_LANES];
  data_t tail_q[TAPS];
  data_t window[NUM_LANES + 2 * TAPS];

  // lanes
  logic signed [DIFF_W-1:0] diff_d[NUM_LANES][TAPS];
  logic signed [DIFF_W-1:0] diff_q[NUM_LANES][TAPS];
  logic [SUM_W-1:0] tree_sum_d[NUM_LANES];
  logic [SUM_W-1:0] tree_sum_q[NUM_LANES];
  logic [SUM_W-1:0] tree_carry_d[NUM_LANES];
  logic [SUM_W-1:0] tree_carry_q[NUM_LANES];
  logic signed [DERIV_W-1:0] deriv_d[NUM_LANES];
  logic signed [DERIV_W-1:0] deriv_q[NUM_LANES];
  skew_t lane_skew_d[NUM_LANES];
  skew_t lane_skew_q[NUM_LANES];
  logic signed [LOW_PRODUCT_W-1:0] low_product_d[NUM_LANES];
  logic signed [LOW_PRODUCT_W-1:0] low_product_q[NUM_LANES];
  logic signed [HIGH_PRODUCT_W-1:0] high_product_d[NUM_LANES];
  logic signed [HIGH_PRODUCT_W-1:0] high_product_q[NUM_LANES];
  logic signed [CORR_W-1:0] corr_d[NUM_LANES];
  logic signed [CORR_W-1:0] corr_q[NUM_LANES];
  logic signed [SQUARE_TERM_W-1:0] square_term[NUM_LANES];
  logic signed [DIFFERENCE_W-1:0] difference_d[NUM_LANES];
  logic signed [DIFFERENCE_W-1:0] difference_q[NUM_LANES];
  logic signed [OUT_W-1:0] result_d[NUM_LANES];
  logic signed [OUT_W-1:0] result_q[NUM_LANES];

  // control registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      token_q <= '0;
      tail_valid_q <= 1'b0;
      active_skew_q <= '0;
    end else begin
      valid_q <= {valid_q[PASS_LATENCY-2:0], ctl_i.valid};
      token_q <= {token_q[PASS_LATENCY-2:0], ctl_i.token};
      tail_valid_q <= valid_q[STAGE_WINDOW];
      if (token_q[STAGE_DIFF]) begin
        active_skew_q <= skew_i;
      end
    end
  end

  // side band and base delay
  always_ff @(posedge clk_i) begin
    ctl_q[0]  <= ctl_i;
    base_q[0] <= base_i;
    ctl_q[1]  <= ctl_q[0];
    base_q[1] <= current_base;
    for (int unsigned stage = 2; stage < PASS_LATENCY; stage++) begin
      ctl_q[stage]  <= ctl_q[stage-1];
      base_q[stage] <= base_q[stage-1];
    end
  end

  assign base_o = base_q[PASS_LATENCY-1];

  // Samples of an excluded channel are replaced by an interpolation of their
  // eight nearest neighbors in the stream. With FILL_BASE the replaced value
  // is the base of the pass as well. The weights of the previous and the
  // current frame are summed ahead of the look-ahead register, and those of
  // the next frame one cycle later.
  logic [NUM_LANES-1:0] excluded_q;
  data_t near_window[FILL_TAPS + NUM_LANES];
  data_t next_window[FILL_TAPS];
  logic signed [FILL_W-1:0] partial_d[NUM_LANES];
  logic signed [FILL_W-1:0] partial_q[NUM_LANES];

  // neighbors in other frames, zero from frames that are not valid
  always_comb begin
    for (int unsigned tap = 0; tap < FILL_TAPS; tap++) begin
      near_window[tap] = valid_q[STAGE_AHEAD] ? ahead_q[NUM_LANES-FILL_TAPS+tap] : data_t'(0);
      next_window[tap] = ctl_i.valid ? data_i[tap] : data_t'(0);
    end
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      near_window[FILL_TAPS+lane] = data_i[lane];
    end
  end

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_fill_lane
    logic signed [FILL_W-1:0] near[FILL_TAPS];
    logic signed [FILL_W-1:0] far[FILL_TAPS];
    logic signed [FILL_W-1:0] partial;
    logic signed [FILL_W-1:0] total;
    logic signed [FILL_W-1:0] scaled;

    for (genvar tap = 0; tap < FILL_TAPS; tap++) begin : g_tap
      localparam int unsigned AFTER = lane + tap + 1;
      localparam logic signed [FILL_W-1:0] WEIGHT = FILL_W'(FILL_WEIGHT[tap]);
      logic signed [FILL_W-1:0] earlier;

      assign earlier = FILL_W'(near_window[FILL_TAPS+lane-tap-1]);
      if (AFTER < NUM_LANES) begin : g_inside
        assign near[tap] = WEIGHT * (earlier + FILL_W'(data_i[AFTER]));
        assign far[tap]  = '0;
      end else begin : g_next
        assign near[tap] = WEIGHT * earlier;
        assign far[tap]  = WEIGHT * FILL_W'(next_window[AFTER-NUM_LANES]);
      end
    end

    // previous and current frame
    always_comb begin
      partial = FILL_HALF;
      for (int unsigned tap = 0; tap < FILL_TAPS; tap++) begin
        partial = partial + near[tap];
      end
    end
    assign partial_d[lane] = partial;

    // next frame, round and saturate
    always_comb begin
      total = partial_q[lane];
      for (int unsigned tap = 0; tap < FILL_TAPS; tap++) begin
        total = total + far[tap];
      end
    end
    assign scaled = total >>> FILL_SHIFT;

    always_comb begin
      if (!excluded_q[lane]) begin
        current_d[lane] = ahead_q[lane];
      end else if (scaled > FILL_MAX) begin
        current_d[lane] = data_t'(FILL_MAX);
      end else if (scaled < FILL_MIN) begin
        current_d[lane] = data_t'(FILL_MIN);
      end else begin
        current_d[lane] = data_t'(scaled);
      end
    end
    if (FILL_BASE) begin : g_base
      assign current_base[lane] = sample_t'(current_d[lane]);
    end else begin : g_keep_base
      assign current_base[lane] = base_q[0][lane];
    end
  end

  always_ff @(posedge clk_i) begin
    excluded_q <= excluded_i;
    partial_q  <= partial_d;
  end

  if (FILL_BASE && DATA_W != SAMPLE_W) begin : g_fill_width_check
    $error("a filled pass must take samples as its data and base");
  end

  `SCO_COVER(fill_valid, valid_q[STAGE_AHEAD] && |excluded_q)
  `SCO_COVER(fill_edge, valid_q[STAGE_AHEAD] && (excluded_q[0] || excluded_q[NUM_LANES-1]))

  // window registers
  always_ff @(posedge clk_i) begin
    ahead_q   <= data_i;
    current_q <= current_d;
    for (int unsigned tap = 0; tap < TAPS; tap++) begin
      tail_q[tap] <= current_q[NUM_LANES-TAPS+tap];
    end
  end

  // Samples of a frame that is not valid read as zero. The gate uses the
  // reset valid bits because the data registers are not reset. The look-ahead
  // samples are read filled, ahead of the current-frame register. Their fill
  // has no terms of the next frame, so no adder lies on this path.
  always_comb begin
    for (int unsigned tap = 0; tap < TAPS; tap++) begin
      window[tap] = tail_valid_q ? tail_q[tap] : data_t'(0);
      window[TAPS+NUM_LANES+tap] = valid_q[STAGE_AHEAD] ? current_d[tap] : data_t'(0);
    end
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      window[TAPS+lane] = valid_q[STAGE_WINDOW] ? current_q[lane] : data_t'(0);
    end
  end

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    logic signed [DIFF_W-1:0] diff[TAPS];
    logic [SUM_W-1:0] total;
    logic signed [PRODUCT_W-1:0] product;

    // tap differences
    for (genvar tap = 0; tap < TAPS; tap++) begin : g_diff
      assign diff_d[lane][tap] = DIFF_W'(window[TAPS+lane+tap+1])
          - DIFF_W'(window[TAPS+lane-tap-1]);
    end
    assign diff = diff_q[lane];

    // csd partial products, sign bits inverted, reduced by a carry-save tree
    for (genvar level = 0; level <= TREE_LEVELS; level++) begin : g_level
      localparam int unsigned COUNT = tree_rows(TREE_ROWS, level);
      logic [SUM_W-1:0] rows[COUNT];

      if (level == 0) begin : g_terms
        for (genvar tap = 0; tap < TAPS; tap++) begin : g_tap
          for (genvar position = 0; position < TAP_DIGITS; position++) begin : g_digit
            localparam int unsigned ROW = term_index(tap, position);

            if (PLUS_DIGITS[tap*TAP_DIGITS+position]) begin : g_add
              assign rows[ROW] = SUM_W'({~diff[tap][DIFF_W-1], diff[tap][DIFF_W-2:0]}) << position;
            end else if (MINUS_DIGITS[tap*TAP_DIGITS+position]) begin : g_subtract
              assign rows[ROW] = SUM_W'({diff[tap][DIFF_W-1], ~diff[tap][DIFF_W-2:0]}) << position;
            end
          end
        end
        assign rows[NUM_TERMS] = TREE_CONSTANT;
      end else begin : g_compress
        localparam int unsigned ABOVE = tree_rows(TREE_ROWS, level - 1);
        localparam int unsigned GROUPS = ABOVE / 3;

        // full adders
        for (genvar group = 0; group < GROUPS; group++) begin : g_csa
          logic [SUM_W-1:0] a;
          logic [SUM_W-1:0] b;
          logic [SUM_W-1:0] c;
          assign a = g_level[level-1].rows[3*group];
          assign b = g_level[level-1].rows[3*group+1];
          assign c = g_level[level-1].rows[3*group+2];
          assign rows[2*group] = a ^ b ^ c;
          assign rows[2*group+1] = ((a & b) | (a & c) | (b & c)) << 1;
        end

        // rows left over
        for (genvar row = 3 * GROUPS; row < ABOVE; row++) begin : g_keep
          assign rows[row-GROUPS] = g_level[level-1].rows[row];
        end
      end
    end

    assign tree_sum_d[lane] = g_level[TREE_LEVELS].rows[0];
    assign tree_carry_d[lane] = g_level[TREE_LEVELS].rows[1];

    // derivative and its skew
    assign total = tree_sum_q[lane] + tree_carry_q[lane];
    assign deriv_d[lane] = $signed(DERIV_W'(total >> DERIV_SHIFT));
    assign lane_skew_d[lane] = active_skew_q[ctl_q[STAGE_TREE].chan[lane]];

    // multiply, first half
    assign low_product_d[lane] = lane_skew_q[lane] * $signed({1'b0, deriv_q[lane][LOW_W-1:0]});
    assign high_product_d[lane] = lane_skew_q[lane] * $signed(deriv_q[lane][DERIV_W-1:LOW_W]);

    // multiply, second half
    assign product = (PRODUCT_W'(high_product_q[lane]) <<< LOW_W)
        + PRODUCT_W'(low_product_q[lane]) + PRODUCT_HALF;
    assign corr_d[lane] = CORR_W'(product >>> CORR_SHIFT);

    // correct, then saturate a stage later
    assign difference_d[lane] = DIFFERENCE_W'(base_q[STAGE_CORR][lane])
        - DIFFERENCE_W'(corr_q[lane]) - DIFFERENCE_W'(square_term[lane]);

    if (OUT_W < RESULT_W) begin : g_saturate
      always_comb begin
        if (difference_q[lane] > OUT_MAX) begin
          result_d[lane] = OUT_W'(OUT_MAX);
        end else if (difference_q[lane] < OUT_MIN) begin
          result_d[lane] = OUT_W'(OUT_MIN);
        end else begin
          result_d[lane] = OUT_W'(difference_q[lane]);
        end
      end

      `SCO_COVER(saturate_high, valid_q[STAGE_SATURATE] && difference_q[lane] > OUT_MAX)
      `SCO_COVER(saturate_low, valid_q[STAGE_SATURATE] && difference_q[lane] < OUT_MIN)
    end else begin : g_extend
      assign result_d[lane] = difference_q[lane];
    end
  end

  // lane pipeline
  always_ff @(posedge clk_i) begin
    diff_q <= diff_d;
    tree_sum_q <= tree_sum_d;
    tree_carry_q <= tree_carry_d;
    deriv_q <= deriv_d;
    lane_skew_q <= lane_skew_d;
    low_product_q <= low_product_d;
    high_product_q <= high_product_d;
    corr_q <= corr_d;
    difference_q <= difference_d;
    result_q <= result_d;
  end

  // Square term of the second pass. The second difference is taken from the
  // same gated window as the tap differences and follows the derivative down
  // the pipeline. The squares are latched with the skews, so every frame reads
  // both from its own generation.
  if (SQUARE) begin : g_square
    localparam int unsigned PAIR_SUM_W = signed_width(pair_range(DATA_RANGE));
    localparam int unsigned SECOND_DIFF_W = signed_width(second_diff_range(DATA_RANGE));
    localparam int unsigned SECOND_LOW_W = SECOND_DIFF_W / 2;
    localparam int unsigned SQUARE_LOW_W = signed_width(
        multiply_range(SQUARE_RANGE, '{lo: 0, hi: (longint'(1) <<< SECOND_LOW_W) - 1})
    );
    localparam int unsigned SQUARE_HIGH_W = signed_width(
        multiply_range(SQUARE_RANGE, shift_range(second_diff_range(DATA_RANGE), SECOND_LOW_W))
    );
    localparam int unsigned SQUARE_SUM_W = signed_width(square_product_range(DATA_RANGE));
    localparam logic signed [SQUARE_SUM_W-1:0] SQUARE_HALF = SQUARE_SUM_W'(1) <<< (SQUARE_TERM_SHIFT - 1);

    square_t [NUM_CHANNELS-1:0] active_square_q;
    logic signed [PAIR_SUM_W-1:0] pair_d[NUM_LANES];
    logic signed [PAIR_SUM_W-1:0] pair_q[NUM_LANES];
    data_t center_d[NUM_LANES];
    data_t center_q[NUM_LANES];
    logic signed [SECOND_DIFF_W-1:0] second_diff_d[NUM_LANES];
    logic signed [SECOND_DIFF_W-1:0] second_diff_q[NUM_LANES];
    logic signed [SECOND_DIFF_W-1:0] lane_second_diff_q[NUM_LANES];
    square_t lane_square_d[NUM_LANES];
    square_t lane_square_q[NUM_LANES];
    logic signed [SQUARE_LOW_W-1:0] square_low_d[NUM_LANES];
    logic signed [SQUARE_LOW_W-1:0] square_low_q[NUM_LANES];
    logic signed [SQUARE_HIGH_W-1:0] square_high_d[NUM_LANES];
    logic signed [SQUARE_HIGH_W-1:0] square_high_q[NUM_LANES];
    logic signed [SQUARE_TERM_W-1:0] square_term_d[NUM_LANES];
    logic signed [SQUARE_TERM_W-1:0] square_term_q[NUM_LANES];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        active_square_q <= '0;
      end else if (token_q[STAGE_DIFF]) begin
        active_square_q <= square_i;
      end
    end

    for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_square_lane
      logic signed [SQUARE_W:0] square;
      logic signed [SECOND_LOW_W:0] low;
      logic signed [SECOND_DIFF_W-SECOND_LOW_W-1:0] high;
      logic signed [SQUARE_SUM_W-1:0] sum;

      // outer pair and center
      assign pair_d[lane] = PAIR_SUM_W'(window[TAPS+lane-1]) + PAIR_SUM_W'(window[TAPS+lane+1]);
      assign center_d[lane] = window[TAPS+lane];

      // second difference
      assign second_diff_d[lane] = SECOND_DIFF_W'(pair_q[lane])
          - (SECOND_DIFF_W'(center_q[lane]) <<< 1);

      // square of the lane's channel
      assign lane_square_d[lane] = active_square_q[ctl_q[STAGE_TREE].chan[lane]];

      // multiply, first half
      assign square = {1'b0, lane_square_q[lane]};
      assign low = {1'b0, lane_second_diff_q[lane][SECOND_LOW_W-1:0]};
      assign high = lane_second_diff_q[lane][SECOND_DIFF_W-1:SECOND_LOW_W];
      assign square_low_d[lane] = square * low;
      assign square_high_d[lane] = square * high;

      // multiply, second half
      assign sum = (SQUARE_SUM_W'(square_high_q[lane]) <<< SECOND_LOW_W)
          + SQUARE_SUM_W'(square_low_q[lane]) + SQUARE_HALF;
      assign square_term_d[lane] = SQUARE_TERM_W'(sum >>> SQUARE_TERM_SHIFT);
    end

    always_ff @(posedge clk_i) begin
      pair_q <= pair_d;
      center_q <= center_d;
      second_diff_q <= second_diff_d;
      lane_second_diff_q <= second_diff_q;
      lane_square_q <= lane_square_d;
      square_low_q <= square_low_d;
      square_high_q <= square_high_d;
      square_term_q <= square_term_d;
    end

    assign square_term = square_term_q;

    for (genvar chan = 0; chan < NUM_CHANNELS; chan++) begin : g_chan
      `SCO_ASSERT(square_of_skew, active_square_q[chan] == square_of(active_skew_q[chan]))
    end

    `SCO_ASSERT(square_stable, |token_q[STAGE_DIFF:STAGE_AHEAD] |-> $stable(square_i))
    `SCO_COVER(square_term_used, valid_q[STAGE_CORR] && square_term_q[0] != '0)
  end else begin : g_no_square
    logic unused;

    assign unused = ^square_i;
    for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_zero_lane
      assign square_term[lane] = '0;
    end
  end

  // outputs, valid and token from the reset copies
  always_comb begin
    ctl_o = ctl_q[PASS_LATENCY-1];
    ctl_o.valid = valid_q[PASS_LATENCY-1];
    ctl_o.token = token_q[PASS_LATENCY-1];
  end

  assign data_o = result_q;

  // assertions
  if (NUM_LANES < TAPS) begin : g_lanes_check
    $error("a frame must hold at least as many lanes as the differentiator has taps");
  end

  if (STAGE_SATURATE != PASS_LATENCY - 2) begin : g_stages_check
    $error("the result register must be the last stage of the pass");
  end

  `SCO_ASSERT(valid_latency, ctl_i.valid |-> ##PASS_LATENCY ctl_o.valid)
  `SCO_ASSERT(invalid_latency, !ctl_i.valid |-> ##PASS_LATENCY !ctl_o.valid)
  `SCO_ASSERT(token_latency, ctl_i.token |-> ##PASS_LATENCY ctl_o.token)
  `SCO_ASSERT(no_token_latency, !ctl_i.token |-> ##PASS_LATENCY !ctl_o.token)
  `SCO_ASSERT(skew_stable, |token_q[STAGE_DIFF:STAGE_AHEAD] |-> $stable(skew_i))
  `SCO_ASSERT_KNOWN(valid_known, ctl_o.valid)
  `SCO_ASSERT_KNOWN(token_known, ctl_o.token)
  `SCO_COVER(token_valid, ctl_o.token && ctl_o.valid)
  `SCO_COVER(token_gap, ctl_o.token && !ctl_o.valid)

  `SCO_COVER(token_after_gap, token_q[STAGE_WINDOW] && valid_q[STAGE_WINDOW] && !tail_valid_q)

endmodule
