`include "sco_assert.svh"

module sco_stats_flags
  import sco_pkg::*;
  import sco_stats_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               start_i,
    input  first_moment_t                      mean_first_i    [NUM_CHANNELS],
    input  second_moment_t                     mean_second_i   [NUM_CHANNELS],
    input  first_moment_t                      power_first_i   [NUM_CHANNELS],
    input  second_moment_t                     power_second_i  [NUM_CHANNELS],
    input  logic           [POWER_TOTAL_W-1:0] power_total_i,
    input  logic           [      SCALE_W-1:0] power_scale_i,
    input  logic           [      SCALE_W-1:0] mean_scale_i,
    input  logic           [ NUM_CHANNELS-1:0] included_i,
    input  logic           [   INCLUDED_W-1:0] included_count_i,
    input  logic           [      SHIFT_W-1:0] shift_i,
    input  logic           [WINDOW_LOG2_W-1:0] window_log2_i,
    input  logic           [              7:0] var_k_i,
    output logic           [ NUM_CHANNELS-1:0] mean_flag_o,
    output logic           [ NUM_CHANNELS-1:0] power_flag_o,
    output logic                               done_o
);

  // The right-hand sides only matter below 2^48, so the products saturate at
  // CAP and the thresholds at THRESHOLD_MAX. Saturated values stay above every
  // left-hand side after the largest right shift of the power threshold.
  localparam int unsigned ACC_W = 56;
  localparam int unsigned THRESHOLD_W = 48;
  localparam int unsigned FACTOR_W = 12;
  localparam int unsigned MEAN_POWER_W = 35;
  localparam int unsigned LOOP_STAGES = 5;
  localparam int unsigned BIT_INDEX_W = $clog2(MEAN_POWER_W);
  localparam int unsigned AMOUNT_W = SCALE_W + 2;
  localparam int unsigned SQUARE_W = 2 * FIRST_MOMENT_W;
  localparam int unsigned VARIANCE_W = SECOND_MOMENT_W + 2;
  localparam int unsigned WEIGHTED_W = VARIANCE_W + INCLUDED_W;
  localparam logic [ACC_W-1:0] CAP = '1;
  localparam logic [THRESHOLD_W-1:0] THRESHOLD_MAX = '1;

  typedef logic [ACC_W-1:0] acc_t;
  typedef logic [THRESHOLD_W-1:0] threshold_t;
  typedef logic signed [VARIANCE_W-1:0] variance_t;
  typedef logic signed [WEIGHTED_W-1:0] weighted_t;
  typedef logic [SQUARE_W-1:0] square_t;

  typedef enum logic [2:0] {
    STATE_IDLE,
    STATE_ROUND,
    STATE_SHIFT,
    STATE_MULTIPLY,
    STATE_THRESHOLD,
    STATE_SLOTS
  } state_e;

  typedef enum logic [1:0] {
    JOB_MEAN,
    JOB_SQUARE,
    JOB_POWER
  } job_e;

  // control
  state_e state_q;
  job_e job_q;
  logic [BIT_INDEX_W-1:0] bit_q;
  logic [SLOT_LOG2:0] issue_q;
  logic [LOOP_STAGES-1:0] loop_valid_q;
  logic done_q;

  // window constants
  logic [FACTOR_W-1:0] factor_q;
  logic [POWER_TOTAL_W-1:0] power_round_q;
  logic [MEAN_POWER_W-1:0] mean_power_q;
  logic [SCALE_W-1:0] power_round_shift;

  // multiplier
  acc_t acc_q;
  acc_t mean_product_q;
  acc_t power_square_q;
  acc_t operand;
  logic [MEAN_POWER_W-1:0] multiplier_q;
  logic multiplier_bit;
  logic [BIT_INDEX_W-1:0] last_bit;
  logic [ACC_W+1:0] horner;

  // thresholds
  threshold_t mean_threshold_q;
  threshold_t power_threshold_q;
  logic signed [AMOUNT_W-1:0] mean_shift;
  logic signed [AMOUNT_W-1:0] power_shift;

  // slot loop
  chan_t slot;
  logic [NUM_CHANNELS-1:0] loop_included_q[LOOP_STAGES];
  chan_t loop_slot_q[LOOP_STAGES];
  square_t mean_square_q;
  square_t power_square_slot_q;
  second_moment_t mean_second_q[2];
  second_moment_t power_second_q[2];
  second_moment_t mean_rounded_q;
  second_moment_t power_rounded_q;
  variance_t mean_variance_q[2];
  variance_t power_variance_q;
  weighted_t power_weighted_q;
  logic [NUM_CHANNELS-1:0] mean_flag_q;
  logic [NUM_CHANNELS-1:0] power_flag_q;

  // value times 2^amount, floored, saturated at the threshold width
  function automatic threshold_t scale_threshold(acc_t value, logic signed [AMOUNT_W-1:0] amount);
    logic [ACC_W+THRESHOLD_W-1:0] wide;
    if (amount >= 0) begin
      wide = (ACC_W + THRESHOLD_W)'(value) << amount;
    end else begin
      wide = (ACC_W + THRESHOLD_W)'(value >> (-amount));
    end
    if (value == CAP || wide > (ACC_W + THRESHOLD_W)'(THRESHOLD_MAX)) begin
      return THRESHOLD_MAX;
    end
    return threshold_t'(wide);
  endfunction

  // sequence
  always_comb begin
    last_bit = BIT_INDEX_W'(FACTOR_W - 1);
    operand = acc_t'(power_total_i);
    multiplier_bit = multiplier_q[MEAN_POWER_W-1];
    case (job_q)
      JOB_SQUARE: begin
        last_bit = BIT_INDEX_W'(MEAN_POWER_W - 1);
        operand  = acc_t'(mean_power_q);
      end
      JOB_POWER: operand = (bit_q == '0) ? acc_q : power_square_q;
      default:   ;
    endcase
    horner = {acc_q, 1'b0} + (multiplier_bit ? (ACC_W + 2)'(operand) : '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= STATE_IDLE;
      job_q   <= JOB_MEAN;
      bit_q   <= '0;
      issue_q <= '0;
      done_q  <= 1'b0;
    end else begin
      done_q <= 1'b0;
      case (state_q)
        STATE_IDLE: begin
          if (start_i) begin
            state_q <= STATE_ROUND;
          end
        end
        STATE_ROUND: state_q <= STATE_SHIFT;
        STATE_SHIFT: begin
          state_q <= STATE_MULTIPLY;
          job_q   <= JOB_MEAN;
          bit_q   <= '0;
        end
        STATE_MULTIPLY: begin
          bit_q <= bit_q + 1'b1;
          if (bit_q == last_bit) begin
            bit_q <= '0;
            case (job_q)
              JOB_MEAN: job_q <= JOB_SQUARE;
              JOB_SQUARE: job_q <= JOB_POWER;
              default: state_q <= STATE_THRESHOLD;
            endcase
          end
        end
        STATE_THRESHOLD: begin
          state_q <= STATE_SLOTS;
          issue_q <= '0;
        end
        STATE_SLOTS: begin
          if (issue_q < (SLOT_LOG2 + 1)'(NUM_CHANNELS)) begin
            issue_q <= issue_q + 1'b1;
          end else if (loop_valid_q == '0) begin
            state_q <= STATE_IDLE;
            done_q  <= 1'b1;
          end
        end
        default: state_q <= STATE_IDLE;
      endcase
    end
  end

  // window constants
  assign power_round_shift = SCALE_W'(POWER_ROUND_BIAS) + power_scale_i;

  always_ff @(posedge clk_i) begin
    if (state_q == STATE_IDLE) begin
      factor_q <= (included_count_i == '0) ? '0 : var_k_i * FACTOR_W'(included_count_i - 1'b1);
    end
    if (state_q == STATE_ROUND) begin
      power_round_q <= power_total_i + (POWER_TOTAL_W'(1) << (power_round_shift - 1'b1));
    end
    if (state_q == STATE_SHIFT) begin
      mean_power_q <= MEAN_POWER_W'(power_round_q >> power_round_shift);
    end
  end

  // products by Horner steps, most significant multiplier bit first
  always_ff @(posedge clk_i) begin
    if (state_q == STATE_SHIFT) begin
      multiplier_q <= {factor_q, (MEAN_POWER_W - FACTOR_W)'(0)};
    end else if (state_q == STATE_MULTIPLY) begin
      multiplier_q <= multiplier_q << 1;
      if (bit_q == last_bit) begin
        multiplier_q <= (job_q == JOB_MEAN) ? mean_power_q
            : {factor_q, (MEAN_POWER_W - FACTOR_W)'(0)};
      end
    end
    if (state_q == STATE_MULTIPLY) begin
      if (bit_q == '0) begin
        acc_q <= multiplier_bit ? operand : '0;
      end else begin
        acc_q <= (horner > (ACC_W + 2)'(CAP)) ? CAP : acc_t'(horner);
      end
      if (bit_q == '0 && job_q == JOB_SQUARE) begin
        mean_product_q <= acc_q;
      end
      if (bit_q == '0 && job_q == JOB_POWER) begin
        power_square_q <= acc_q;
      end
    end
  end

  // V1 > floor(K U 2^(sh - 2 e_m)) and V2 M_I > floor(K Ubar^2 2^(15 - log2 P - W)),
  // with K = VAR_K (M_I - 1)
  assign mean_shift = AMOUNT_W'(shift_i) - AMOUNT_W'({mean_scale_i, 1'b0});
  assign power_shift = AMOUNT_W'(POWER_FLAG_LOG2) - AMOUNT_W'(COPY_LOG2) - AMOUNT_W'(window_log2_i);

  always_ff @(posedge clk_i) begin
    if (state_q == STATE_THRESHOLD) begin
      mean_threshold_q  <= scale_threshold(mean_product_q, mean_shift);
      power_threshold_q <= scale_threshold(acc_q, power_shift);
    end
  end

  // slot loop
  assign slot = chan_t'(issue_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loop_valid_q <= '0;
    end else begin
      loop_valid_q <= {
        loop_valid_q[LOOP_STAGES-2:0],
        state_q == STATE_SLOTS && issue_q < (SLOT_LOG2 + 1)'(NUM_CHANNELS)
      };
    end
  end

  always_ff @(posedge clk_i) begin
    loop_slot_q[0] <= slot;
    loop_included_q[0] <= included_i;
    for (int unsigned stage = 1; stage < LOOP_STAGES; stage++) begin
      loop_slot_q[stage] <= loop_slot_q[stage-1];
      loop_included_q[stage] <= loop_included_q[stage-1];
    end

    // squares of the first moments
    mean_square_q <= mean_first_i[slot] * mean_first_i[slot];
    power_square_slot_q <= power_first_i[slot] * power_first_i[slot];
    mean_second_q[0] <= mean_second_i[slot];
    power_second_q[0] <= power_second_i[slot];

    // rnd(Q^2, 7)
    mean_rounded_q <= second_moment_t'((mean_square_q + square_t'(64)) >> 7);
    power_rounded_q <= second_moment_t'((power_square_slot_q + square_t'(64)) >> 7);
    mean_second_q[1] <= mean_second_q[0];
    power_second_q[1] <= power_second_q[0];

    // variances
    mean_variance_q[0] <= variance_t'({1'b0, mean_second_q[1]}) - variance_t'({1'b0, mean_rounded_q});
    power_variance_q <= variance_t'({1'b0, power_second_q[1]}) - variance_t'({1'b0, power_rounded_q});

    // V2 M_I
    mean_variance_q[1] <= mean_variance_q[0];
    power_weighted_q <= weighted_t'(power_variance_q) * $signed({1'b0, included_count_i});
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mean_flag_q  <= '0;
      power_flag_q <= '0;
    end else if (loop_valid_q[LOOP_STAGES-2]) begin
      mean_flag_q[loop_slot_q[LOOP_STAGES-2]] <= loop_included_q[LOOP_STAGES-2][loop_slot_q[LOOP_STAGES-2]]
          && (THRESHOLD_W + 1)'(mean_variance_q[1]) > $signed(
          {1'b0, mean_threshold_q}
      );
      power_flag_q[loop_slot_q[LOOP_STAGES-2]] <= loop_included_q[LOOP_STAGES-2][loop_slot_q[LOOP_STAGES-2]]
          && (THRESHOLD_W + 1)'(power_weighted_q) > $signed(
          {1'b0, power_threshold_q}
      );
    end
  end

  assign mean_flag_o = mean_flag_q;
  assign power_flag_o = power_flag_q;
  assign done_o = done_q;

  // assertions
  `SCO_ASSERT(
      mean_power_width,
      state_q == STATE_MULTIPLY |-> (power_round_q >> power_round_shift) < (POWER_TOTAL_W'(1) << MEAN_POWER_W))
  `SCO_ASSERT(start_idle, start_i |-> state_q == STATE_IDLE)
  `SCO_COVER(mean_flag, done_q && mean_flag_q != '0)
  `SCO_COVER(power_flag, done_q && power_flag_q != '0)

endmodule
