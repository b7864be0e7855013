`include "sco_assert.svh"

module sco_coef_metric
  import sco_pkg::*;
  import sco_coef_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          start_i,
    input  logic       [NUM_CHANNELS-1:0] included_i,
    output stats_req_t                    snap_req_o,
    input  logic                          snap_gnt_i,
    input  stats_rsp_t                    snap_rsp_i,
    output logic                          ready_o,
    output metric_t                       metric_o
);

  localparam int unsigned NUM_W = CHAN_W + 1;
  localparam int unsigned ENERGY_W = STAT_W;
  localparam int unsigned TOTAL_W = ENERGY_W + NUM_W;
  localparam int unsigned SCALED_W = ENERGY_W + NUM_W;
  localparam int unsigned DEV_W = TOTAL_W + NUM_W + 1;
  localparam int unsigned DEN_W = TOTAL_W + NUM_W;
  localparam int unsigned REM_W = DEN_W + 2;
  localparam int unsigned QUOT_STEP_W = $clog2(METRIC_W + 1);

  typedef logic [ENERGY_W-1:0] energy_t;
  typedef logic [TOTAL_W-1:0] total_t;
  typedef logic signed [SCALED_W:0] scaled_t;
  typedef logic [DEV_W-1:0] dev_t;
  typedef logic [DEN_W-1:0] den_t;
  typedef logic [REM_W-1:0] rem_t;
  typedef logic [NUM_W-1:0] num_t;

  typedef enum logic [2:0] {
    S_IDLE,
    S_TOTAL,
    S_SCALE,
    S_DEVIATION,
    S_DIVIDE,
    S_READY
  } state_e;

  state_e                         state_q;
  logic   [     NUM_CHANNELS-1:0] pair_q;
  num_t                           issue_q;
  num_t                           return_q;
  logic   [SNAP_READ_LATENCY-1:0] grant_q;

  // pairs s with slots s - 1 and s included
  logic   [     NUM_CHANNELS-1:0] pair_d;

  always_comb begin
    for (int slot = 0; slot < NUM_CHANNELS; slot++) begin
      pair_d[slot] = included_i[slot] && included_i[(slot+NUM_CHANNELS-1)%NUM_CHANNELS];
    end
  end

  // snapshot reads, one pass for the total and one for the deviation
  logic  reading;
  logic  granted;
  logic  response;
  chan_t return_slot;

  assign reading = (state_q == S_TOTAL || state_q == S_DEVIATION) && issue_q < num_t'(NUM_CHANNELS);
  assign granted = reading && snap_gnt_i;
  assign response = grant_q[SNAP_READ_LATENCY-1];
  assign return_slot = chan_t'(return_q);

  always_comb begin
    snap_req_o       = '0;
    snap_req_o.valid = reading;
    snap_req_o.snap  = SNAP_FULL;
    snap_req_o.slot  = chan_t'(issue_q);
    snap_req_o.stat  = STAT_DIFF;
  end

  // deviation pipeline: scale, difference, magnitude, sum
  num_t    pairs_q;
  total_t  total_q;
  den_t    den_q;
  logic    p1_valid_q;
  scaled_t p1_scaled_q;
  logic    p2_valid_q;
  scaled_t p2_diff_q;
  logic    p3_valid_q;
  dev_t    p3_abs_q;
  dev_t    dev_q;
  logic    pass_done;

  energy_t energy;
  scaled_t magnitude;

  assign magnitude = p2_diff_q[SCALED_W] ? -p2_diff_q : p2_diff_q;

  assign energy = energy_t'(snap_rsp_i.data);
  assign pass_done = issue_q == num_t'(NUM_CHANNELS) && grant_q == '0 && return_q == num_t'(NUM_CHANNELS);

  // restoring division of dev * 2^16 by n * T, quotient below 2^18
  rem_t                      rem_q;
  metric_t                   quot_q;
  logic    [QUOT_STEP_W-1:0] quot_step_q;
  logic    [            1:0] low_bits_q;
  rem_t                      rem_shift;
  logic                      next_bit;
  logic                      rem_fits;

  always_comb begin
    case (quot_step_q)
      QUOT_STEP_W'(1): next_bit = low_bits_q[1];
      QUOT_STEP_W'(2): next_bit = low_bits_q[0];
      default:         next_bit = 1'b0;
    endcase
    rem_shift = {rem_q[REM_W-2:0], next_bit};
    rem_fits  = rem_shift >= rem_t'(den_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= S_IDLE;
      pair_q      <= '0;
      issue_q     <= '0;
      return_q    <= '0;
      grant_q     <= '0;
      p1_valid_q  <= 1'b0;
      p2_valid_q  <= 1'b0;
      p3_valid_q  <= 1'b0;
      quot_step_q <= '0;
    end else begin
      grant_q    <= {grant_q[SNAP_READ_LATENCY-2:0], granted};
      p1_valid_q <= state_q == S_DEVIATION && response && pair_q[return_slot];
      p2_valid_q <= p1_valid_q;
      p3_valid_q <= p2_valid_q;
      if (granted) begin
        issue_q <= issue_q + 1'b1;
      end
      if (response) begin
        return_q <= return_q + 1'b1;
      end
      case (state_q)
        S_TOTAL: begin
          if (pass_done) begin
            state_q <= S_SCALE;
          end
        end
        S_SCALE: begin
          issue_q  <= '0;
          return_q <= '0;
          state_q  <= S_DEVIATION;
        end
        S_DEVIATION: begin
          if (pass_done && !p1_valid_q && !p2_valid_q && !p3_valid_q) begin
            quot_step_q <= '0;
            state_q     <= S_DIVIDE;
          end
        end
        S_DIVIDE: begin
          quot_step_q <= quot_step_q + 1'b1;
          if (quot_step_q == QUOT_STEP_W'(METRIC_W)) begin
            state_q <= S_READY;
          end
        end
        default: ;
      endcase
      if (start_i) begin
        state_q  <= S_TOTAL;
        pair_q   <= pair_d;
        issue_q  <= '0;
        return_q <= '0;
        grant_q  <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    // total over the pairs
    if (state_q == S_TOTAL && response && pair_q[return_slot]) begin
      pairs_q <= pairs_q + 1'b1;
      total_q <= total_q + total_t'(energy);
    end
    if (state_q == S_SCALE) begin
      den_q <= den_t'(pairs_q) * den_t'(total_q);
      dev_q <= '0;
    end

    // n * e - T, then its magnitude
    p1_scaled_q <= scaled_t'(pairs_q) * scaled_t'(energy);
    p2_diff_q   <= p1_scaled_q - scaled_t'(total_q);
    p3_abs_q    <= dev_t'(unsigned'(magnitude));
    if (p3_valid_q) begin
      dev_q <= dev_q + p3_abs_q;
    end

    // the first step loads dev >> 2, the next take dev[1], dev[0] and the zero fraction bits
    if (state_q == S_DIVIDE) begin
      if (quot_step_q == '0) begin
        rem_q      <= rem_t'(dev_q[DEV_W-1:2]);
        low_bits_q <= dev_q[1:0];
        quot_q     <= '0;
      end else begin
        // an empty total keeps every quotient bit at zero, so the metric is 0
        rem_q  <= rem_fits ? rem_shift - rem_t'(den_q) : rem_shift;
        quot_q <= {quot_q[METRIC_W-2:0], rem_fits && den_q != '0};
      end
    end

    if (start_i) begin
      pairs_q <= '0;
      total_q <= '0;
    end
  end

  assign ready_o  = state_q == S_READY;
  assign metric_o = quot_q;

  `SCO_ASSERT(request_held_a, snap_req_o.valid && !snap_gnt_i |=> snap_req_o.valid && $stable
                              (snap_req_o.slot))
  `SCO_ASSERT(response_valid_a, response |-> snap_rsp_i.valid)
  `SCO_ASSERT(quotient_fits_a,
              state_q == S_DIVIDE && quot_step_q != '0 |-> rem_q < rem_t'(den_q) || den_q == '0)
  `SCO_ASSERT(empty_total_a, ready_o && den_q == '0 |-> metric_o == '0)
  `SCO_COVER(empty_total_c, state_q == S_READY && den_q == '0)

endmodule
