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
  localparam int unsigned DRAIN = 4;
  localparam int unsigned FULL_LOW_W = ACC_W / 2;
  localparam int unsigned FULL_HIGH_W = ACC_W - FULL_LOW_W;

  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [BIASED_W-1:0] biased_t;
  typedef logic signed [OTHERS_W-1:0] others_t;
  typedef logic signed [NEW_W-1:0] new_t;
  typedef logic [NUM_W-1:0] num_t;

  typedef enum logic [3:0] {
    S_IDLE,
    S_SUM,
    S_DIV_PREP,
    S_DIV,
    S_DIV_SIGN,
    S_PASS_PREP,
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
  logic   [            K_W-1:0] k_q;
  logic   [            K_W-1:0] k_next;

  assign k_next = K_W'(shift_q) + K_W'(halving_q);

  // channel read
  logic   feed_valid;
  chan_t  feed_chan;
  resid_t feed_resid;

  assign feed_valid = (state_q == S_SUM || state_q == S_PASS) && feed_q < num_t'(NUM_CHANNELS);
  assign feed_chan  = chan_t'(feed_q);

  always_comb begin
    if (software_q) begin
      feed_resid = RESID_W'($signed(NEW_W'(target_i[feed_chan]) - NEW_W'(value_i[feed_chan])));
    end else begin
      feed_resid = resid_i[feed_chan];
    end
  end

  // pipeline stages over channels
  logic                         s1_valid_q;
  logic                         s1_incl_q;
  chan_t                        s1_chan_q;
  resid_t                       s1_resid_q;
  value_t                       s1_value_q;

  logic                         s2_valid_q;
  logic                         s2_check_q;
  chan_t                        s2_chan_q;
  acc_t                         s2_v_q;
  logic       [   FULL_LOW_W:0] s2_full_low_q;
  logic       [FULL_HIGH_W-1:0] s2_resid_high_q;
  logic       [FULL_HIGH_W-1:0] s2_bias_high_q;
  value_t                       s2_value_q;

  logic                         s3_valid_q;
  logic                         s3_check_q;
  chan_t                        s3_chan_q;
  value_t                       s3_delta_q;
  logic                         s3_big_q;
  value_t                       s3_value_q;
  full_t                        s3_full_q;

  logic                         s4_valid_q;
  logic                         s4_check_q;
  value_t                       s4_delta_q;
  logic                         s4_big_q;
  new_t                         s4_new_q;

  acc_t                         sum_q;
  logic                         negative_q;
  logic       [      DIV_W-1:0] div_num_q;
  logic       [        NUM_W:0] div_rem_q;
  logic       [      DIV_W-1:0] div_quot_q;
  logic       [ DIV_STEP_W-1:0] div_step_q;
  acc_t                         mean_q;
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

  // rounding shift with saturation to the value width
  acc_t shifted;
  logic shifted_big;

  always_comb begin
    shifted = s2_v_q >>> k_q;
    shifted_big = shifted > acc_t'(2 ** (VALUE_W - 1) - 1) || shifted < -acc_t'(2 ** (VALUE_W - 1));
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
  assign pass_fit = !fail_q && !low_fail;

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
      k_q           <= '0;
      s1_valid_q    <= 1'b0;
      s2_valid_q    <= 1'b0;
      s3_valid_q    <= 1'b0;
      s4_valid_q    <= 1'b0;
      found_q       <= 1'b0;
      changed_out_q <= 1'b0;
      low_valid_q   <= 1'b0;
      others_q      <= '0;
      fail_q        <= 1'b0;
      changed_q     <= 1'b0;
    end else begin
      s1_valid_q <= feed_valid;
      s2_valid_q <= s1_valid_q && state_q == S_PASS;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;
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
        S_SUM, S_PASS: begin
          if (!feed_valid) begin
            drain_q <= drain_q + 1'b1;
            if (drain_q == ($clog2(DRAIN + 1))'(DRAIN)) begin
              state_q <= (state_q == S_SUM) ? S_DIV_PREP : S_TAIL0;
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
          state_q <= S_PASS_PREP;
        end
        S_PASS_PREP: begin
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

      if (state_q == S_PASS_PREP) begin
        feed_q  <= '0;
        drain_q <= '0;
        k_q     <= k_next;
      end
      if (state_q == S_TAIL0) begin
        low_valid_q <= num_incl_q != '0;
      end

      // fit of one halving
      if (state_q == S_PASS_PREP) begin
        others_q  <= '0;
        fail_q    <= 1'b0;
        changed_q <= 1'b0;
      end
      if (s3_valid_q && s3_check_q) begin
        others_q <= others_q + others_t'(s3_delta_q);
      end
      if (s4_valid_q && s4_check_q) begin
        if (s4_big_q || s4_delta_q > value_t'(step_q) || s4_delta_q < -value_t'(step_q)
            || s4_new_q > new_t'(limit_q) || s4_new_q < -new_t'(limit_q)) begin
          fail_q <= 1'b1;
        end
        if (s4_delta_q != '0) begin
          changed_q <= 1'b1;
        end
      end

      // a restart drops whatever the pipeline still holds of the previous pass
      if (start_i) begin
        s1_valid_q <= 1'b0;
        s2_valid_q <= 1'b0;
        s3_valid_q <= 1'b0;
        s4_valid_q <= 1'b0;
        state_q <= S_SUM;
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
    s1_incl_q       <= included_q[feed_chan];
    s1_chan_q       <= feed_chan;
    s1_resid_q      <= feed_resid;
    s1_value_q      <= value_i[feed_chan];

    s2_check_q      <= s1_incl_q && s1_chan_q != low_q;
    s2_chan_q       <= s1_chan_q;
    s2_v_q          <= acc_t'(s1_biased);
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

    s3_check_q <= s2_check_q;
    s3_chan_q  <= s2_chan_q;
    s3_delta_q <= value_t'(shifted);
    s3_big_q   <= shifted_big;
    s3_value_q <= s2_value_q;
    s3_full_q  <= full_clamped;

    s4_check_q <= s3_check_q;
    s4_delta_q <= s3_delta_q;
    s4_big_q   <= s3_big_q;
    s4_new_q   <= new_t'(s3_value_q) + new_t'(s3_delta_q);

    // included sum
    if (state_q == S_SUM && s1_valid_q && s1_incl_q) begin
      sum_q <= sum_q + acc_t'(s1_resid_q);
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
    if (state_q == S_DIV_SIGN) begin
      mean_q <= negative_q ? -acc_t'(div_quot_q) : acc_t'(div_quot_q);
      if (num_incl_q == '0) begin
        mean_q <= '0;
      end
    end

    // the mean holds from the division to the end of the passes, so the biases follow it
    full_bias_q <= (acc_t'(1) <<< (FRAC - 1)) - mean_q;

    // one halving. The bias follows the rounding term one cycle later, before the first channel
    // reaches it, so the decode of k and the subtraction get a stage each.
    if (state_q == S_PASS_PREP) begin
      round_q <= (k_next == '0) ? biased_t'(0) : (biased_t'(1) <<< (k_next - 1'b1));
    end
    bias_q <= round_q - biased_t'(mean_q);
    if (s3_valid_q) begin
      work_q[s3_chan_q] <= s3_check_q ? value_t'(new_t'(s3_value_q) + new_t'(s3_delta_q))
          : s3_value_q;
    end

    // residue to the lowest included channel
    if (state_q == S_TAIL0) begin
      low_delta_q <= -others_q;
      low_value_q <= value_i[low_q];
    end
    if (state_q == S_TAIL1) begin
      low_new_q <= new_t'(low_value_q) + new_t'(low_delta_q);
      low_big_q <= low_delta_q > others_t'(2 ** (VALUE_W - 1) - 1)
          || low_delta_q < -others_t'(2 ** (VALUE_W - 1));
    end
    if (state_q == S_TAIL2 && pass_fit && !found_q) begin
      result_q <= work_q;
      if (low_valid_q) begin
        result_q[low_q] <= value_t'(low_new_q);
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

  assign full_valid_o = s3_valid_q && !software_q && halving_q == '0;
  assign full_chan_o  = s3_chan_q;
  assign full_delta_o = s3_full_q;

  `SCO_ASSERT(full_first_pass_a, full_valid_o |-> state_q inside {S_PASS, S_TAIL0})
  `SCO_ASSERT(divisor_fits_a, state_q == S_DIV |-> num_incl_q <= num_t'(NUM_CHANNELS))
  `SCO_ASSERT_KNOWN(done_known_a, done_o)
  `SCO_COVER(bound_hit_c, state_q == S_DONE && !found_q)
  `SCO_COVER(late_halving_c,
             state_q == S_TAIL2 && pass_fit && !found_q && halving_q == HALVING_W'(HALVINGS_MAX))

endmodule
