package sco_stats_pkg;

  import sco_pkg::*;

  // sums per slot, in stat_e order
  localparam int unsigned SUM_SAMPLE = 0;
  localparam int unsigned SUM_SQUARE = 1;
  localparam int unsigned SUM_DIFF = 2;
  localparam int unsigned SUM_LAG1 = 3;
  localparam int unsigned SUM_LAG2 = 4;
  localparam int unsigned SUM_DIFF2 = 5;
  localparam int unsigned SUM_OVERRANGE = 6;
  localparam int unsigned NUM_TAPERED = 6;
  localparam int unsigned NUM_SUMS = 7;

  // software reader of the snapshot port, cycles held without a grant before it is promoted
  localparam int unsigned SNAP_GRANT_MAX = 4093;
  localparam int unsigned SNAP_WAIT_W = $clog2(SNAP_GRANT_MAX + 1);
  localparam int unsigned SUM_INDEX_W = 3;

  // build
  localparam int unsigned COPY_LOG2 = $clog2(LANES_PER_CHANNEL);
  localparam int unsigned SLOT_LOG2 = $clog2(NUM_CHANNELS);
  localparam int unsigned INCLUDED_W = $clog2(NUM_CHANNELS + 1);
  localparam int unsigned WINDOW_LOG2_W = $clog2(WINDOW_LOG2_MAX + 1);

  // sh = log2(P) + W - 6
  localparam int unsigned LANE_SHIFT_BIAS = 6;

  // taper
  localparam int unsigned HALF_BLOCKS = TAPER_BLOCKS / 2;
  localparam int unsigned BLOCK_W = $clog2(TAPER_BLOCKS);
  localparam int unsigned KNOT_INDEX_W = $clog2(HALF_BLOCKS);
  localparam int unsigned BLOCK_LOG2_MAX = WINDOW_LOG2_MAX - BLOCK_W;
  localparam int unsigned KNOT_W = 12;
  localparam int unsigned SLOPE_W = 8;

  // slope term rounded by W - 6
  localparam int unsigned SLOPE_SHIFT_BIAS = 6;

  // widths of the lane and slot values
  localparam int unsigned DIFF_W = SAMPLE_W + 1;
  localparam int unsigned DIFF2_W = SAMPLE_W + 2;
  localparam int unsigned PRODUCT_W = 2 * DIFF2_W;
  localparam int unsigned SHIFT_W = 4;
  localparam int unsigned LANE_VALUE_W = PRODUCT_W - 5;
  localparam int unsigned SLOT_VALUE_W = LANE_VALUE_W + COPY_LOG2;
  localparam int unsigned BLOCK_SUM_W = 35;
  localparam int unsigned RUNNING_W = BLOCK_SUM_W + BLOCK_LOG2_MAX;
  localparam int unsigned MOMENT_W = RUNNING_W + 2;
  localparam int unsigned LEVEL_PRODUCT_W = BLOCK_SUM_W + KNOT_W + 1;
  localparam int unsigned SLOPE_PRODUCT_W = MOMENT_W + SLOPE_W;

  typedef logic signed [LANE_VALUE_W-1:0] lane_value_t;
  typedef logic signed [SLOT_VALUE_W-1:0] slot_value_t;
  typedef logic signed [BLOCK_SUM_W-1:0] block_sum_t;
  typedef logic signed [RUNNING_W-1:0] running_t;
  typedef logic signed [STAT_W-1:0] stat_t;
  typedef logic [BLOCK_W-1:0] block_t;

  localparam stat_t STAT_MAX = stat_t'((64'sd1 <<< (STAT_W - 1)) - 1);
  localparam stat_t STAT_MIN = -STAT_MAX;

  // block variation
  localparam int unsigned DEVIATION_W = 16;
  localparam int unsigned SPREAD_W = BLOCK_SUM_W + SLOT_LOG2 + 2;
  localparam int unsigned LEVEL_W = SPREAD_W - 1;
  localparam int unsigned FIRST_MOMENT_W = DEVIATION_W + BLOCK_W;
  localparam int unsigned SECOND_MOMENT_W = 2 * DEVIATION_W + BLOCK_W;
  localparam int unsigned POWER_TOTAL_W = LEVEL_W + BLOCK_W;
  localparam int unsigned SCALE_W = 5;
  localparam int unsigned BETA_W = 6;

  // e_p = max(0, beta - 14) and e_m = max(0, floor((beta + sh) / 2) - 7)
  localparam int unsigned POWER_SCALE_BIAS = 14;
  localparam int unsigned MEAN_SCALE_BIAS = 7;

  // Ubar = rnd(U, 7 + e_p), and the 2^15 of the power flag
  localparam int unsigned POWER_ROUND_BIAS = 7;
  localparam int unsigned POWER_FLAG_LOG2 = 15;

  typedef logic signed [DEVIATION_W-1:0] deviation_t;
  typedef logic signed [FIRST_MOMENT_W-1:0] first_moment_t;
  typedef logic signed [SECOND_MOMENT_W-1:0] second_moment_t;

  // k_j = floor(1024 (1 - cos(2 pi j / 64)) + 1/2)
  localparam logic [KNOT_W-1:0] KNOTS[HALF_BLOCKS+1] = '{
      12'd0,
      12'd5,
      12'd20,
      12'd44,
      12'd78,
      12'd121,
      12'd173,
      12'd232,
      12'd300,
      12'd374,
      12'd455,
      12'd541,
      12'd632,
      12'd727,
      12'd824,
      12'd924,
      12'd1024,
      12'd1124,
      12'd1224,
      12'd1321,
      12'd1416,
      12'd1507,
      12'd1593,
      12'd1674,
      12'd1748,
      12'd1816,
      12'd1875,
      12'd1927,
      12'd1970,
      12'd2004,
      12'd2028,
      12'd2043,
      12'd2048,
      12'd2043,
      12'd2028,
      12'd2004,
      12'd1970,
      12'd1927,
      12'd1875,
      12'd1816,
      12'd1748,
      12'd1674,
      12'd1593,
      12'd1507,
      12'd1416,
      12'd1321,
      12'd1224,
      12'd1124,
      12'd1024,
      12'd924,
      12'd824,
      12'd727,
      12'd632,
      12'd541,
      12'd455,
      12'd374,
      12'd300,
      12'd232,
      12'd173,
      12'd121,
      12'd78,
      12'd44,
      12'd20,
      12'd5,
      12'd0
  };

  function automatic logic [KNOT_W-1:0] knot(logic [KNOT_INDEX_W-1:0] index);
    return KNOTS[{1'b0, index}];
  endfunction

  function automatic logic signed [SLOPE_W-1:0] slope(logic [KNOT_INDEX_W-1:0] index);
    return SLOPE_W
        '($signed({1'b0, KNOTS[{1'b0, index}+1'b1]}) - $signed({1'b0, KNOTS[{1'b0, index}]}));
  endfunction

  // slot values reach the slot units this many cycles after the tap
  localparam int unsigned LANES_LATENCY = 4 + COPY_LOG2;

  // frame of the statistics pipeline
  typedef struct packed {
    logic   accum;
    logic   block_first;
    logic   block_last;
    block_t block;
  } stage_ctl_t;

endpackage
