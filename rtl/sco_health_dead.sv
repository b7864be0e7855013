`include "sco_assert.svh"

module sco_health_dead
  import sco_pkg::*;
#(
    localparam int unsigned VARIANCE_W = STAT_W
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic  [             3:0] dead_shift_i,
    input  logic  [            15:0] plaus_gain_i,
    input  logic                     start_i,
    input  logic                     slot_valid_i,
    input  chan_t                    slot_i,
    input  logic                     slot_included_i,
    input  logic  [  VARIANCE_W-1:0] variance_i,
    input  logic                     test_i,
    output logic                     scanned_o,
    output logic                     done_o,
    output logic                     candidate_o,
    output logic                     agree_o,
    output logic  [NUM_CHANNELS-1:0] dead_o
);

  localparam int unsigned HALF_W = 16;
  localparam int unsigned REST_W = CHAN_W + 1;
  localparam int unsigned WIDE_W = VARIANCE_W + 3;
  localparam int unsigned PREP_CYCLES = 4;
  localparam int unsigned PREP_W = $clog2(PREP_CYCLES);

  typedef logic [VARIANCE_W-1:0] variance_t;
  typedef logic signed [WIDE_W-1:0] wide_t;

  typedef enum logic [2:0] {
    STATE_IDLE  = 3'd0,
    STATE_PREP  = 3'd1,
    STATE_SCAN  = 3'd2,
    STATE_SPLIT = 3'd3,
    STATE_REF   = 3'd4,
    STATE_LIMIT = 3'd5,
    STATE_CHECK = 3'd6,
    STATE_DONE  = 3'd7
  } state_e;

  typedef enum logic [1:0] {
    PASS_SCAN  = 2'd0,
    PASS_REF   = 2'd1,
    PASS_CHECK = 2'd2
  } pass_e;

  // slot values of the window
  variance_t                    variance_q [NUM_CHANNELS];
  logic      [NUM_CHANNELS-1:0] included_q;
  logic      [NUM_CHANNELS-1:0] dead_q;
  variance_t                    maximum_q;

  always_ff @(posedge clk_i) begin
    if (slot_valid_i) begin
      variance_q[slot_i] <= variance_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      included_q <= '0;
      maximum_q  <= '0;
    end else if (start_i) begin
      included_q <= '0;
      maximum_q  <= '0;
    end else if (slot_valid_i) begin
      included_q[slot_i] <= slot_included_i;
      if (slot_included_i && variance_i > maximum_q) begin
        maximum_q <= variance_i;
      end
    end
  end

  // sequencer
  state_e              state_q;
  logic   [PREP_W-1:0] prep_q;
  chan_t               index_q;
  logic                issue;
  logic                draining;

  assign issue = state_q == STATE_SCAN || state_q == STATE_REF || state_q == STATE_CHECK;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= STATE_IDLE;
      prep_q  <= '0;
      index_q <= '0;
    end else if (start_i) begin
      state_q <= STATE_IDLE;
      prep_q  <= '0;
      index_q <= '0;
    end else begin
      case (state_q)
        STATE_IDLE: begin
          if (test_i) begin
            state_q <= STATE_PREP;
            prep_q  <= '0;
          end
        end
        STATE_PREP: begin
          prep_q <= prep_q + 1'b1;
          if (prep_q == PREP_W'(PREP_CYCLES - 1)) begin
            state_q <= STATE_SCAN;
            index_q <= '0;
          end
        end
        STATE_SCAN, STATE_REF, STATE_CHECK: begin
          index_q <= index_q + 1'b1;
          if (index_q == chan_t'(NUM_CHANNELS - 1)) begin
            case (state_q)
              STATE_SCAN: state_q <= STATE_SPLIT;
              STATE_REF: begin
                state_q <= STATE_LIMIT;
                prep_q  <= '0;
              end
              default: state_q <= STATE_DONE;
            endcase
          end
        end
        STATE_SPLIT: begin
          if (!draining) begin
            state_q <= STATE_REF;
            index_q <= '0;
          end
        end
        STATE_LIMIT: begin
          // the limits follow the reference variance four cycles later
          if (!draining) begin
            prep_q <= prep_q + 1'b1;
            if (prep_q == PREP_W'(PREP_CYCLES - 1)) begin
              state_q <= STATE_CHECK;
              index_q <= '0;
            end
          end
        end
        default: ;
      endcase
    end
  end

  // dead limit from the largest variance, and the agreement limits from the reference
  // The gain test (v_ref - v_s) * 2^16 <= PLAUS_GAIN * v_ref holds exactly when v_s is at least
  // v_ref - floor(PLAUS_GAIN * v_ref / 2^16), so the product is formed once, in 16-bit pieces, and
  // the neighbor limit takes one more bit of it.
  logic      [ 3:0] dead_shift_q;
  logic      [15:0] plaus_gain_q;
  variance_t        dead_limit_q;
  variance_t        reference_q;
  logic      [31:0] piece_q       [3];
  logic      [16:0] gain_low_q;
  logic      [31:0] gain_high_q;
  logic             gain_half_q;
  variance_t        gain_q;
  wide_t            double_gain_q;
  variance_t        threshold_q;
  wide_t            lower_q;
  wide_t            upper_q;
  variance_t        below_mask;

  assign below_mask = ~(variance_t'('1) << dead_shift_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dead_shift_q  <= '0;
      plaus_gain_q  <= '0;
      dead_limit_q  <= '0;
      piece_q       <= '{default: '0};
      gain_low_q    <= '0;
      gain_high_q   <= '0;
      gain_half_q   <= 1'b0;
      gain_q        <= '0;
      double_gain_q <= '0;
      threshold_q   <= '0;
      lower_q       <= '0;
      upper_q       <= '0;
    end else begin
      dead_shift_q <= dead_shift_i;
      plaus_gain_q <= plaus_gain_i;
      dead_limit_q <= (maximum_q >> dead_shift_q) + variance_t'((maximum_q & below_mask) != '0);
      for (int i = 0; i < 3; i++) begin
        piece_q[i] <= plaus_gain_q * reference_q[i*HALF_W+:HALF_W];
      end
      gain_low_q <= 17'(piece_q[1][HALF_W-1:0]) + 17'(piece_q[0][31:HALF_W]);
      gain_high_q <= piece_q[2] + 32'(piece_q[1][31:HALF_W]);
      gain_half_q <= piece_q[0][HALF_W-1];
      gain_q <= {gain_high_q + 32'(gain_low_q[HALF_W]), gain_low_q[HALF_W-1:0]};
      double_gain_q <= wide_t'({
        gain_high_q + 32'(gain_low_q[HALF_W]), gain_low_q[HALF_W-1:0], gain_half_q
      });
      threshold_q <= reference_q - gain_q;
      lower_q <= wide_t'(reference_q) - double_gain_q;
      upper_q <= wide_t'(reference_q) + double_gain_q;
    end
  end

  // slot pick
  logic                         pick_valid_q;
  pass_e                        pick_pass_q;
  chan_t                        pick_slot_q;
  logic                         pick_included_q;
  logic                         pick_dead_q;
  logic                         pick_neighbor_q;
  variance_t                    pick_variance_q;
  pass_e                        pass;
  logic      [NUM_CHANNELS-1:0] neighbor;

  assign pass = state_q == STATE_SCAN ? PASS_SCAN : state_q == STATE_REF ? PASS_REF : PASS_CHECK;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q    <= 1'b0;
      pick_pass_q     <= PASS_SCAN;
      pick_slot_q     <= '0;
      pick_included_q <= 1'b0;
      pick_dead_q     <= 1'b0;
      pick_neighbor_q <= 1'b0;
      pick_variance_q <= '0;
    end else begin
      pick_valid_q    <= issue && !start_i;
      pick_pass_q     <= pass;
      pick_slot_q     <= index_q;
      pick_included_q <= included_q[index_q];
      pick_dead_q     <= dead_q[index_q];
      pick_neighbor_q <= neighbor[index_q];
      pick_variance_q <= variance_q[index_q];
    end
  end

  // dead candidates
  always_comb begin
    for (int s = 0; s < NUM_CHANNELS; s++) begin
      neighbor[s] = dead_q[(s+NUM_CHANNELS-1)%NUM_CHANNELS] || dead_q[(s+1)%NUM_CHANNELS];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dead_q <= '0;
    end else if (start_i) begin
      dead_q <= '0;
    end else if (pick_valid_q && pick_pass_q == PASS_SCAN) begin
      dead_q[pick_slot_q] <= pick_included_q && pick_variance_q < dead_limit_q
          && dead_shift_q != '0;
    end
  end

  // reference over the slots clear of candidates and their neighbors
  logic [REST_W-1:0] rest_count_q;
  logic              ref_member;
  logic              neighbor_member;

  assign ref_member      = pick_included_q && !pick_dead_q && !pick_neighbor_q;
  assign neighbor_member = pick_included_q && !pick_dead_q && pick_neighbor_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reference_q  <= '0;
      rest_count_q <= '0;
    end else if (start_i) begin
      reference_q  <= '0;
      rest_count_q <= '0;
    end else if (pick_valid_q && pick_pass_q == PASS_REF && ref_member) begin
      if (pick_variance_q > reference_q) begin
        reference_q <= pick_variance_q;
      end
      rest_count_q <= rest_count_q + 1'b1;
    end
  end

  // agreement of the remaining slots
  logic check_valid_q;
  logic check_member_q;
  logic check_neighbor_q;
  logic gain_ok_q;
  logic band_ok_q;
  logic agree_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q    <= 1'b0;
      check_member_q   <= 1'b0;
      check_neighbor_q <= 1'b0;
      gain_ok_q        <= 1'b0;
      band_ok_q        <= 1'b0;
    end else begin
      check_valid_q <= pick_valid_q && pick_pass_q == PASS_CHECK && !start_i;
      check_member_q <= ref_member;
      check_neighbor_q <= neighbor_member;
      gain_ok_q <= pick_variance_q >= threshold_q;
      band_ok_q <= wide_t'(pick_variance_q) >= lower_q && wide_t'(pick_variance_q) <= upper_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      agree_q <= 1'b1;
    end else if (start_i) begin
      agree_q <= 1'b1;
    end else if (check_valid_q && check_member_q && !gain_ok_q) begin
      agree_q <= 1'b0;
    end else if (check_valid_q && check_neighbor_q && !band_ok_q) begin
      agree_q <= 1'b0;
    end
  end

  assign draining = pick_valid_q || check_valid_q;

  // candidates are final once the last scan pick has landed
  assign scanned_o = state_q == STATE_REF || state_q == STATE_LIMIT || state_q == STATE_CHECK
      || state_q == STATE_DONE || (state_q == STATE_SPLIT && !draining);
  assign done_o = state_q == STATE_DONE && !draining;
  assign candidate_o = dead_q != '0;
  assign agree_o = agree_q && rest_count_q != '0;
  assign dead_o = dead_q;

`ifndef SYNTHESIS
  `SCO_ASSERT(test_when_idle_a, test_i |-> state_q == STATE_IDLE)
  `SCO_ASSERT(dead_included_a, (dead_q & ~included_q) == '0)
  `SCO_ASSERT(threshold_in_range_a, state_q == STATE_CHECK |-> threshold_q <= reference_q)
  `SCO_ASSERT(
      limits_ordered_a,
      state_q == STATE_CHECK |-> lower_q <= wide_t'(threshold_q) && upper_q >= wide_t'(reference_q))
  `SCO_ASSERT(candidates_held_a, scanned_o && !start_i |=> $stable(dead_q))
  `SCO_ASSERT(largest_not_candidate_a, scanned_o && included_q != '0 |-> dead_q != included_q)
  `SCO_ASSERT(shift_zero_no_candidate_a,
              state_q == STATE_SPLIT && !draining && dead_shift_q == '0 |-> dead_q == '0)
  `SCO_ASSERT(reference_held_a, state_q == STATE_CHECK |-> $stable(reference_q))
  `SCO_ASSERT_KNOWN(done_known_a, done_o)
  `SCO_COVER(candidate_agree_c, done_o && candidate_o && agree_o)
  `SCO_COVER(candidate_spread_c, done_o && candidate_o && !agree_o)
  `SCO_COVER(neighbor_checked_c, check_valid_q && check_neighbor_q && band_ok_q)
`endif

endmodule
