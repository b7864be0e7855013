`include "sco_assert.svh"

module sco_coef_limits
  import sco_pkg::*;
  import sco_coef_pkg::*;
#(
    parameter int unsigned RANGE = 1,
    parameter int unsigned FRAC  = 1
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          start_i,
    input  logic                          software_i,
    input  logic       [     SHIFT_W-1:0] shift_i,
    input  resid_vec_t                    resid_i,
    input  value_vec_t                    target_i,
    input  value_vec_t                    value_i,
    input  logic       [NUM_CHANNELS-1:0] included_i,
    input  logic       [     LIMIT_W-1:0] step_i,
    input  logic       [     LIMIT_W-1:0] limit_i,
    input  logic                          commit_i,
    input  logic                          clear_i,
    output logic                          busy_o,
    output logic                          done_o,
    output logic                          fit_o,
    output logic                          changed_o,
    output value_vec_t                    result_o,
    output logic                          full_valid_o,
    output chan_t                         full_chan_o,
    output full_t                         full_delta_o
);

  localparam int unsigned ACC_W = RESID_W + 5;
  localparam int unsigned BIASED_W = RESID_W + 2;
  localparam int unsigned DIV_RADIX = 4;
  localparam int unsigned DIV_W = ((ACC_W + DIV_RADIX - 1) / DIV_RADIX) * DIV_RADIX;
  localparam int unsigned DIV_STEPS = DIV_W / DIV_RADIX;
  localparam int unsigned DIV_STEP_W = $clog2(DIV_STEPS + 1);
  localparam int unsigned NUM_W = CHAN_W + 1;
  localparam int unsigned OTHERS_W = VALUE_W + CHAN_W + 2;
  localparam int unsigned NEW_W = VALUE_W + 1;
  localparam int unsigned HALVING_W = $clog2(HALVINGS_MAX + 1);
  localparam int unsigned K_W = SHIFT_W + 1;
  localparam int unsigned LEFT_W = $clog2(REMAINDER_FRAC + 1);
  localparam int unsigned DRAIN = 6;
  localparam int unsigned WIDE_W = BIASED_W + REMAINDER_FRAC;
  localparam int unsigned X0_W = 35;
  localparam int unsigned X_W = X0_W + 1;
  localparam int unsigned Y_W = X_W + 2;
  localparam int unsigned STEP_W = Y_W - REMAINDER_FRAC;
  localparam int unsigned FULL_LOW_W = ACC_W / 2;
  localparam int unsigned FULL_HIGH_W = ACC_W - FULL_LOW_W;

  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [BIASED_W-1:0] biased_t;
  typedef logic signed [OTHERS_W-1:0] others_t;
  typedef logic signed [NEW_W-1:0] new_t;
  typedef logic [NUM_W-1:0] num_t;
  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef logic signed [X0_W-1:0] x0_t;
  typedef logic signed [X_W-1:0] x_t;
  typedef logic signed [Y_W-1:0] y_t;
  typedef logic signed [STEP_W-1:0] step_t;
  typedef logic signed [REMAINDER_FRAC-1:0] fraction_t;
  typedef logic signed [REMAINDER_W-REMAINDER_FRAC-1:0] carry_t;

  typedef enum logic [3:0] {
    S_IDLE,
    S_SUM,
    S_DIV_PREP,
    S_DIV,
    S_DIV_SIGN,
    S_PASS_PREP,
    S_XPASS,
    S_XMEAN,
    S_PASS,
    S_TAIL0,
    S_TAIL1,
    S_TAIL2,
    S_DONE
  } state_e;

  state_e                       state_q;
  logic                         software_q;
  logic   [        SHIFT_W-1:0] shift_q;
  logic   [   NUM_CHANNELS-1:0] included_q;
  logic   [        LIMIT_W-1:0] step_q;
  value_t                       limit_q;
  num_t                         feed_q;
  logic   [$clog2(DRAIN+1)-1:0] drain_q;
  num_t                         num_incl_q;
  chan_t                        low_q;
  logic   [      HALVING_W-1:0] halving_q;
  logic   [            K_W-1:0] k_next;
  logic   [            K_W-1:0] right_q;
  logic   [         LEFT_W-1:0] left_q;
  logic                         mean_done_q;

  assign k_next = K_W'(shift_q) + K_W'(halving_q);

  // channel read
  logic   feed_valid;
  chan_t  feed_chan;
  resid_t feed_resid;

  assign feed_valid = state_q inside {S_SUM, S_XPASS, S_PASS} && feed_q < num_t'(NUM_CHANNELS);
  assign feed_chan  = chan_t'(feed_q);

  // remainders, none for a shadow commit
  remainder_vec_t remainder_q;
  remainder_vec_t work_remainder_q;
  remainder_vec_t result_remainder_q;
  remainder_t     feed_remainder;
  logic           clear_wait_q;

  assign feed_remainder = software_q ? '0 : remainder_q[feed_chan];

  logic clear_now;

  assign clear_now = (clear_i || clear_wait_q) && (!busy_o || start_i);

  always_comb begin
    if (software_q) begin
      feed_resid = RESID_W'($signed(NEW_W'(target_i[feed_chan]) - NEW_W'(value_i[feed_chan])));
    end else begin
      feed_resid = resid_i[feed_chan];
    end
  end

  // pipeline stages over channels
  logic                         s1_valid_q;
  logic                         s1_second_q;
  logic                         s1_incl_q;
  chan_t                        s1_chan_q;
  resid_t                       s1_resid_q;
  remainder_t                   s1_remainder_q;
  value_t                       s1_value_q;

  logic                         s2_valid_q;
  logic                         s2_second_q;
  logic                         s2_incl_q;
  logic                         s2_check_q;
  chan_t                        s2_chan_q;
  biased_t                      s2_v_q;
  remainder_t                   s2_remainder_q;
  logic       [   FULL_LOW_W:0] s2_full_low_q;
  logic       [FULL_HIGH_W-1:0] s2_resid_high_q;
  logic       [FULL_HIGH_W-1:0] s2_bias_high_q;
  value_t                       s2_value_q;

  logic                         s3_valid_q;
  logic                         s3_second_q;
  logic                         s3_incl_q;
  logic                         s3_check_q;
  chan_t                        s3_chan_q;
  wide_t                        s3_wide_q;
  remainder_t                   s3_remainder_q;
  value_t                       s3_value_q;
  full_t                        s3_full_q;

  logic                         s4_valid_q;
  logic                         s4_second_q;
  logic                         s4_incl_q;
  logic                         s4_check_q;
  chan_t                        s4_chan_q;
  x0_t                          s4_x0_q;
  logic                         s4_big_q;
  remainder_t                   s4_remainder_q;
  value_t                       s4_value_q;

  logic                         s5_valid_q;
  logic                         s5_second_q;
  logic                         s5_incl_q;
  logic                         s5_check_q;
  chan_t                        s5_chan_q;
  x_t                           s5_x_q;
  logic                         s5_big_q;
  value_t                       s5_value_q;

  logic                         s6_valid_q;
  logic                         s6_incl_q;
  logic                         s6_check_q;
  chan_t                        s6_chan_q;
  y_t                           s6_y_q;
  value_t                       s6_value_q;

  logic                         s7_valid_q;
  logic                         s7_incl_q;
  logic                         s7_check_q;
  chan_t                        s7_chan_q;
  value_t                       s7_delta_q;
  logic                         s7_big_q;
  fraction_t                    s7_fraction_q;
  value_t                       s7_value_q;

  logic                         s8_valid_q;
  logic                         s8_check_q;
  value_t                       s8_delta_q;
  logic                         s8_big_q;
  new_t                         s8_new_q;

  acc_t                         sum_q;
  logic                         negative_q;
  logic       [      DIV_W-1:0] div_num_q;
  logic       [        NUM_W:0] div_rem_q;
  logic       [      DIV_W-1:0] div_quot_q;
  logic       [ DIV_STEP_W-1:0] div_step_q;
  acc_t                         mean_q;
  y_t                           mean_x_q;
  y_t                           bias_x_q;
  logic                         x_big_q;
  biased_t                      round_q;
  biased_t                      bias_q;
  acc_t                         full_bias_q;
  others_t                      others_q;
  logic                         fail_q;
  logic                         changed_q;
  value_vec_t                   work_q;

  logic                         low_valid_q;
  value_t                       low_value_q;
  others_t                      low_delta_q;
  new_t                         low_new_q;
  logic                         low_big_q;
  value_t                       low_own_q;
  carry_t                       low_carry_q;
  remainder_t                   low_remainder_q;
  logic                         low_fail;

  logic                         found_q;
  logic                         changed_out_q;
  value_vec_t                   result_q;

  // floor division of a negative sum divides |sum| + count - 1
  acc_t                         magnitude;

  assign magnitude = sum_q[ACC_W-1] ? acc_t'(num_incl_q) - acc_t'(1) - sum_q : sum_q;

  // radix-16 long division by the included count
  logic [DIV_W-1:0] div_num_d;
  logic [  NUM_W:0] div_rem_d;
  logic [DIV_W-1:0] div_quot_d;

  always_comb begin
    div_num_d  = div_num_q;
    div_rem_d  = div_rem_q;
    div_quot_d = div_quot_q;
    for (int bit_index = 0; bit_index < DIV_RADIX; bit_index++) begin
      div_rem_d  = {div_rem_d[NUM_W-1:0], div_num_d[DIV_W-1]};
      div_num_d  = div_num_d << 1;
      div_quot_d = div_quot_d << 1;
      if (div_rem_d >= {1'b0, num_incl_q}) begin
        div_rem_d     = div_rem_d - {1'b0, num_incl_q};
        div_quot_d[0] = 1'b1;
      end
    end
  end

  // A residual and the mean are below 2^51 in magnitude and the rounding term is at most 2^38, so
  // the biased residual fits RESID_W + 2 bits and its add is kept to that width.
  biased_t s1_biased;

  assign s1_biased = biased_t'(s1_resid_q) + bias_q;

  // x = rnd(r, k - 16) + remainder, where a negative shift is a left shift
  wide_t shifted;
  logic  shifted_big;
  x0_t   x0;

  always_comb begin
    shifted = (wide_t'(s2_v_q) <<< left_q) >>> right_q;
    shifted_big = s3_wide_q > wide_t'(2 ** (X0_W - 1) - 1) || s3_wide_q < -wide_t'(2 ** (X0_W - 1) - 1);
    x0 = x0_t'(s3_wide_q);
    if (shifted_big) begin
      x0 = s3_wide_q[WIDE_W-1] ? -x0_t'(2 ** (X0_W - 1) - 1) : x0_t'(2 ** (X0_W - 1) - 1);
    end
  end

  // update in units of the coefficient, and the remainder it leaves
  step_t delta_wide;
  logic  delta_big;

  always_comb begin
    delta_wide = step_t'(s6_y_q >>> REMAINDER_FRAC);
    delta_big = delta_wide > step_t'(2 ** (VALUE_W - 1) - 1) || delta_wide < -step_t'(2 ** (VALUE_W - 1));
  end

  // full-step update of the first solver pass, clamped for the detectors. Its add is split in
  // halves over two stages.
  acc_t  s1_resid_wide;
  acc_t  full_sum;
  acc_t  full_shifted;
  full_t full_clamped;

  assign s1_resid_wide = acc_t'(s1_resid_q);

  always_comb begin
    full_sum = {
      s2_resid_high_q + s2_bias_high_q + FULL_HIGH_W'(s2_full_low_q[FULL_LOW_W]),
      s2_full_low_q[FULL_LOW_W-1:0]
    };
    full_shifted = full_sum >>> FRAC;
    full_clamped = full_t'(full_shifted);
    if (full_shifted > acc_t'(FULL_MAX)) begin
      full_clamped = full_t'(FULL_MAX);
    end else if (full_shifted < -acc_t'(FULL_MAX)) begin
      full_clamped = -full_t'(FULL_MAX);
    end
  end

  // fit of the lowest included channel, which takes the residue
  always_comb begin
    low_fail = low_big_q || low_delta_q > others_t'(step_q) || low_delta_q < -others_t'(step_q)
        || low_new_q > new_t'(limit_q) || low_new_q < -new_t'(limit_q);
    if (!low_valid_q) begin
      low_fail = 1'b0;
    end
  end

  logic pass_fit;
  assign pass_fit = !fail_q && !low_fail && !x_big_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= S_IDLE;
      software_q    <= 1'b0;
      shift_q       <= '0;
      included_q    <= '0;
      step_q        <= '0;
      limit_q       <= '0;
      feed_q        <= '0;
      drain_q       <= '0;
      num_incl_q    <= '0;
      low_q         <= '0;
      halving_q     <= '0;
      right_q       <= '0;
      left_q        <= '0;
      mean_done_q   <= 1'b0;
      s1_valid_q    <= 1'b0;
      s2_valid_q    <= 1'b0;
      s3_valid_q    <= 1'b0;
      s4_valid_q    <= 1'b0;
      s5_valid_q    <= 1'b0;
      s6_valid_q    <= 1'b0;
      s7_valid_q    <= 1'b0;
      s8_valid_q    <= 1'b0;
      x_big_q       <= 1'b0;
      remainder_q   <= '0;
      clear_wait_q  <= 1'b0;
      found_q       <= 1'b0;
      changed_out_q <= 1'b0;
      low_valid_q   <= 1'b0;
      others_q      <= '0;
      fail_q        <= 1'b0;
      changed_q     <= 1'b0;
    end else begin
      s1_valid_q <= feed_valid;
      s2_valid_q <= s1_valid_q && state_q != S_SUM;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;
      s5_valid_q <= s4_valid_q;
      s6_valid_q <= s5_valid_q && s5_second_q;
      s7_valid_q <= s6_valid_q;
      s8_valid_q <= s7_valid_q;
      if (feed_valid) begin
        feed_q <= feed_q + 1'b1;
        if (state_q == S_SUM && included_q[feed_chan]) begin
          num_incl_q <= num_incl_q + 1'b1;
          if (num_incl_q == '0) begin
            low_q <= feed_chan;
          end
        end
      end

      case (state_q)
        S_SUM, S_XPASS, S_PASS: begin
          if (!feed_valid) begin
            drain_q <= drain_q + 1'b1;
            if (drain_q == ($clog2(DRAIN + 1))'(DRAIN)) begin
              state_q <= (state_q == S_PASS) ? S_TAIL0 : S_DIV_PREP;
            end
          end
        end
        S_DIV_PREP: begin
          state_q <= S_DIV;
        end
        S_DIV: begin
          if (div_step_q == DIV_STEP_W'(DIV_STEPS - 1)) begin
            state_q <= S_DIV_SIGN;
          end
        end
        S_DIV_SIGN: begin
          mean_done_q <= 1'b1;
          state_q     <= mean_done_q ? S_XMEAN : S_PASS_PREP;
        end
        S_PASS_PREP: begin
          state_q <= S_XPASS;
        end
        S_XMEAN: begin
          state_q <= S_PASS;
        end
        S_TAIL0: begin
          state_q <= S_TAIL1;
        end
        S_TAIL1: begin
          state_q <= S_TAIL2;
        end
        S_TAIL2: begin
          if (pass_fit && !found_q) begin
            found_q       <= 1'b1;
            changed_out_q <= changed_q;
          end
          if (halving_q == HALVING_W'(HALVINGS_MAX)) begin
            state_q <= S_DONE;
          end else begin
            halving_q <= halving_q + 1'b1;
            state_q   <= S_PASS_PREP;
          end
        end
        default: ;
      endcase

      if (state_q == S_PASS_PREP || state_q == S_XMEAN) begin
        feed_q  <= '0;
        drain_q <= '0;
      end
      if (state_q == S_PASS_PREP) begin
        right_q <= (k_next > K_W'(REMAINDER_FRAC)) ? k_next - K_W'(REMAINDER_FRAC) : '0;
        left_q  <= (k_next < K_W'(REMAINDER_FRAC)) ? LEFT_W'(K_W'(REMAINDER_FRAC) - k_next) : '0;
      end
      if (state_q == S_TAIL0) begin
        low_valid_q <= num_incl_q != '0;
      end

      // fit of one halving
      if (state_q == S_PASS_PREP) begin
        others_q  <= '0;
        fail_q    <= 1'b0;
        changed_q <= 1'b0;
        x_big_q   <= 1'b0;
      end
      if (s5_valid_q && !s5_second_q && s5_incl_q && s5_big_q) begin
        x_big_q <= 1'b1;
      end
      if (s7_valid_q && s7_check_q) begin
        others_q <= others_q + others_t'(s7_delta_q);
      end
      if (s8_valid_q && s8_check_q) begin
        if (s8_big_q || s8_delta_q > value_t'(step_q) || s8_delta_q < -value_t'(step_q)
            || s8_new_q > new_t'(limit_q) || s8_new_q < -new_t'(limit_q)) begin
          fail_q <= 1'b1;
        end
        if (s8_delta_q != '0) begin
          changed_q <= 1'b1;
        end
      end

      // remainders of the first fitting halving. A clear that meets the passes waits for their
      // end, because they read the remainders of cycle 3584, and a commit in the same cycle as a
      // clear writes its included channels over it.
      for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
        if (commit_i && found_q && !software_q && included_q[chan]) begin
          remainder_q[chan] <= result_remainder_q[chan];
        end else if (clear_now) begin
          remainder_q[chan] <= '0;
        end
      end
      clear_wait_q <= (clear_i || clear_wait_q) && !clear_now;

      // a restart drops whatever the pipeline still holds of the previous pass
      if (start_i) begin
        s1_valid_q <= 1'b0;
        s2_valid_q <= 1'b0;
        s3_valid_q <= 1'b0;
        s4_valid_q <= 1'b0;
        s5_valid_q <= 1'b0;
        s6_valid_q <= 1'b0;
        s7_valid_q <= 1'b0;
        s8_valid_q <= 1'b0;
        state_q <= S_SUM;
        mean_done_q <= 1'b0;
        software_q <= software_i;
        shift_q <= shift_i;
        included_q <= included_i;
        step_q <= step_i;
        limit_q <= (value_t'(limit_i) > value_t'(RANGE)) ? value_t'(RANGE) : value_t'(limit_i);
        feed_q <= '0;
        drain_q <= '0;
        num_incl_q <= '0;
        low_q <= '0;
        halving_q <= '0;
        found_q <= 1'b0;
        changed_out_q <= 1'b0;
        low_valid_q <= 1'b0;
      end
    end
  end

  // datapath registers
  always_ff @(posedge clk_i) begin
    s1_second_q     <= state_q == S_PASS;
    s1_incl_q       <= included_q[feed_chan];
    s1_chan_q       <= feed_chan;
    s1_resid_q      <= feed_resid;
    s1_remainder_q  <= feed_remainder;
    s1_value_q      <= value_i[feed_chan];

    s2_second_q     <= s1_second_q;
    s2_incl_q       <= s1_incl_q;
    s2_check_q      <= s1_incl_q && s1_chan_q != low_q;
    s2_chan_q       <= s1_chan_q;
    s2_v_q          <= s1_biased;
    s2_remainder_q  <= s1_remainder_q;
    s2_full_low_q   <= {1'b0, s1_resid_wide[FULL_LOW_W-1:0]} + {1'b0, full_bias_q[FULL_LOW_W-1:0]};
    s2_resid_high_q <= s1_resid_wide[ACC_W-1:FULL_LOW_W];
    s2_bias_high_q  <= full_bias_q[ACC_W-1:FULL_LOW_W];
    s2_value_q      <= s1_value_q;
    if (!s1_incl_q) begin
      s2_v_q          <= '0;
      s2_full_low_q   <= '0;
      s2_resid_high_q <= '0;
      s2_bias_high_q  <= '0;
    end

    s3_second_q    <= s2_second_q;
    s3_incl_q      <= s2_incl_q;
    s3_check_q     <= s2_check_q;
    s3_chan_q      <= s2_chan_q;
    s3_wide_q      <= shifted;
    s3_remainder_q <= s2_remainder_q;
    s3_value_q     <= s2_value_q;
    s3_full_q      <= full_clamped;

    s4_second_q    <= s3_second_q;
    s4_incl_q      <= s3_incl_q;
    s4_check_q     <= s3_check_q;
    s4_chan_q      <= s3_chan_q;
    s4_x0_q        <= x0;
    s4_big_q       <= shifted_big;
    s4_remainder_q <= s3_remainder_q;
    s4_value_q     <= s3_value_q;

    s5_second_q    <= s4_second_q;
    s5_incl_q      <= s4_incl_q;
    s5_check_q     <= s4_check_q;
    s5_chan_q      <= s4_chan_q;
    s5_x_q         <= x_t'(s4_x0_q) + x_t'(s4_remainder_q);
    s5_big_q       <= s4_big_q;
    s5_value_q     <= s4_value_q;

    // y = x - mean + 2^15, so that Delta = y >>> 16 and the remainder is y[15:0] - 2^15
    s6_incl_q      <= s5_incl_q;
    s6_check_q     <= s5_check_q;
    s6_chan_q      <= s5_chan_q;
    s6_y_q         <= y_t'(s5_x_q) + bias_x_q;
    s6_value_q     <= s5_value_q;

    s7_incl_q      <= s6_incl_q;
    s7_check_q     <= s6_check_q;
    s7_chan_q      <= s6_chan_q;
    s7_delta_q     <= value_t'(delta_wide);
    s7_big_q       <= delta_big;
    s7_fraction_q  <= {~s6_y_q[REMAINDER_FRAC-1], s6_y_q[REMAINDER_FRAC-2:0]};
    s7_value_q     <= s6_value_q;

    s8_check_q     <= s7_check_q;
    s8_delta_q     <= s7_delta_q;
    s8_big_q       <= s7_big_q;
    s8_new_q       <= new_t'(s7_value_q) + new_t'(s7_delta_q);

    // included sums of r and of x
    if (state_q == S_SUM && s1_valid_q && s1_incl_q) begin
      sum_q <= sum_q + acc_t'(s1_resid_q);
    end
    if (state_q == S_PASS_PREP) begin
      sum_q <= '0;
    end
    if (s5_valid_q && !s5_second_q && s5_incl_q) begin
      sum_q <= sum_q + acc_t'(s5_x_q);
    end

    // mean
    if (state_q == S_DIV_PREP) begin
      negative_q <= sum_q[ACC_W-1];
      div_num_q  <= DIV_W'(unsigned'(magnitude));
      div_rem_q  <= '0;
      div_quot_q <= '0;
      div_step_q <= '0;
    end
    if (state_q == S_DIV) begin
      div_num_q  <= div_num_d;
      div_rem_q  <= div_rem_d;
      div_quot_q <= div_quot_d;
      div_step_q <= div_step_q + 1'b1;
    end
    if (state_q == S_DIV_SIGN && !mean_done_q) begin
      mean_q <= negative_q ? -acc_t'(div_quot_q) : acc_t'(div_quot_q);
      if (num_incl_q == '0) begin
        mean_q <= '0;
      end
    end
    if (state_q == S_DIV_SIGN && mean_done_q) begin
      mean_x_q <= negative_q ? -y_t'(div_quot_q) : y_t'(div_quot_q);
      if (num_incl_q == '0) begin
        mean_x_q <= '0;
      end
    end
    bias_x_q <= y_t'(2 ** (REMAINDER_FRAC - 1)) - mean_x_q;

    // the mean holds from the division to the end of the passes, so the biases follow it
    full_bias_q <= (acc_t'(1) <<< (FRAC - 1)) - mean_q;

    // one halving. The bias follows the rounding term one cycle later, before the first channel
    // reaches it, so the decode of k and the subtraction get a stage each.
    if (state_q == S_PASS_PREP) begin
      round_q <= (k_next <= K_W'(REMAINDER_FRAC)) ? biased_t'(0)
          : (biased_t'(1) <<< (k_next - K_W'(REMAINDER_FRAC + 1)));
    end
    bias_q <= round_q - biased_t'(mean_q);
    if (s7_valid_q) begin
      work_q[s7_chan_q] <= s7_check_q ? value_t'(new_t'(s7_value_q) + new_t'(s7_delta_q))
          : s7_value_q;
      work_remainder_q[s7_chan_q] <= remainder_t'(s7_fraction_q);
    end
    if (s7_valid_q && s7_incl_q && !s7_check_q) begin
      low_own_q <= s7_delta_q;
    end

    // residue to the lowest included channel
    if (state_q == S_TAIL0) begin
      low_delta_q <= -others_q;
      low_carry_q <= carry_t'(others_q + others_t'(low_own_q));
      low_value_q <= value_i[low_q];
    end
    if (state_q == S_TAIL1) begin
      low_remainder_q <= (remainder_t'(low_carry_q) <<< REMAINDER_FRAC) + work_remainder_q[low_q];
      low_new_q <= new_t'(low_value_q) + new_t'(low_delta_q);
      low_big_q <= low_delta_q > others_t'(2 ** (VALUE_W - 1) - 1)
          || low_delta_q < -others_t'(2 ** (VALUE_W - 1));
    end
    if (state_q == S_TAIL2 && pass_fit && !found_q) begin
      result_q <= work_q;
      result_remainder_q <= work_remainder_q;
      if (low_valid_q) begin
        result_q[low_q] <= value_t'(low_new_q);
        result_remainder_q[low_q] <= low_remainder_q;
      end
    end

    if (start_i) begin
      sum_q <= '0;
    end
  end

  assign busy_o       = state_q != S_IDLE && state_q != S_DONE;
  assign done_o       = state_q == S_DONE;
  assign fit_o        = found_q;
  assign changed_o    = changed_out_q;
  assign result_o     = result_q;

  assign full_valid_o = s3_valid_q && !s3_second_q && !software_q && halving_q == '0;
  assign full_chan_o  = s3_chan_q;
  assign full_delta_o = s3_full_q;

  // remainder bounds, on the included channels of the fitting halving
`ifndef SYNTHESIS
  function automatic logic remainders_bounded(
      input remainder_vec_t remainders, input logic [NUM_CHANNELS-1:0] included, input num_t count);
    longint sum;
    logic   bounded;
    sum     = 0;
    bounded = 1'b1;
    for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
      if (remainders[chan] > remainder_t'(REMAINDER_MAX)
          || remainders[chan] < -remainder_t'(REMAINDER_MAX)) begin
        bounded = 1'b0;
      end
      if (included[chan]) begin
        sum += longint'(remainders[chan]);
      end
    end
    return bounded && sum >= 0 && sum < longint'(count) + longint'(count == '0);
  endfunction
`endif

  `SCO_ASSERT(remainder_sum_a, state_q == S_DONE && found_q && !software_q |-> remainders_bounded(
                               result_remainder_q, included_q, num_incl_q))
  `SCO_ASSERT(remainder_range_a, remainders_bounded(remainder_q, '0, '0))
  `SCO_ASSERT(fit_in_range_a, state_q == S_TAIL2 && pass_fit |-> !low_big_q)
  `SCO_ASSERT(full_first_pass_a, full_valid_o |-> state_q == S_XPASS)
  `SCO_ASSERT(divisor_fits_a, state_q == S_DIV |-> num_incl_q <= num_t'(NUM_CHANNELS))
  `SCO_ASSERT_KNOWN(done_known_a, done_o)
  `SCO_COVER(bound_hit_c, state_q == S_DONE && !found_q)
  `SCO_COVER(x_big_c, state_q == S_TAIL2 && x_big_q)
  `SCO_COVER(remainder_commit_c, commit_i && found_q && !software_q)
  `SCO_COVER(clear_waits_c, clear_i && busy_o)
  `SCO_COVER(late_halving_c,
             state_q == S_TAIL2 && pass_fit && !found_q && halving_q == HALVING_W'(HALVINGS_MAX))

endmodule
