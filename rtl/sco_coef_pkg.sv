package sco_coef_pkg;

  import sco_pkg::*;

  // coefficient value relative to its center, wide enough for every kind
  localparam int unsigned VALUE_W = 20;
  typedef logic signed [VALUE_W-1:0] value_t;
  typedef value_t [NUM_CHANNELS-1:0] value_vec_t;

  // shifts reach F + 15 + HALVINGS_MAX
  localparam int unsigned SHIFT_W = 6;
  localparam int unsigned LIMIT_W = 16;
  localparam int unsigned ACQ_W = 16;
  localparam int unsigned MU_FIELD_W = 4;

  // full-step update of a detector and its value
  localparam int unsigned FULL_W = 16;
  localparam int unsigned FULL_MAX = (1 << (FULL_W - 1)) - 1;
  localparam int unsigned DETECT_W = 24;
  typedef logic signed [FULL_W-1:0] full_t;
  typedef logic signed [DETECT_W-1:0] detect_t;
  typedef detect_t [NUM_CHANNELS-1:0] detect_vec_t;

  // remainder carried between updates, in 2^-16 of the coefficient
  localparam int unsigned REMAINDER_W = 22;
  localparam int unsigned REMAINDER_FRAC = 16;
  localparam int unsigned REMAINDER_MAX = (NUM_CHANNELS / 2 + 1) << REMAINDER_FRAC;
  typedef logic signed [REMAINDER_W-1:0] remainder_t;
  typedef remainder_t [NUM_CHANNELS-1:0] remainder_vec_t;

  // fraction bits of each residual
  localparam int unsigned OFFSET_FRAC = 20 - CODE_WIDTH;
  localparam int unsigned GAIN_RESID_FRAC = 20;
  localparam int unsigned SKEW_RESID_FRAC = 4;

  // largest magnitude each bank field holds, relative to the center
  localparam int unsigned OFFSET_RANGE = (1 << (FINE_W - 1)) - 1;
  localparam int unsigned GAIN_RANGE = (1 << GAIN_FRAC) - 1;
  localparam int unsigned SKEW_RANGE = (1 << (SKEW_W - 1)) - 1;

  // residual-spread metric, below 2^18 by construction
  localparam int unsigned METRIC_W = 18;
  typedef logic [METRIC_W-1:0] metric_t;

  localparam int unsigned COUNT_SAT = 15;
  localparam int unsigned SPARE_HOLD_CYCLES = 32;

  // check under way
  typedef struct packed {
    logic                      pending;
    logic                      table_swap;
    chan_t                     chan;
    logic                      solver;
    logic                      fine;
    logic                      failed;
    logic [NUM_COEF_KINDS-1:0] changed;
    metric_t                   baseline;
    logic [2:0]                age;
  } check_t;

endpackage
