`include "sco_assert.svh"

module sco_period
  import sco_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     tap_valid_i,
    input  logic     ahead_valid_i,
    input  cal_cfg_t cfg_i,
    output cal_cfg_t cfg_o,
    output period_t  period_o,
    output logic     ahead_accum_o
);

  localparam int unsigned SOLVE_LAST = SOLVE_FRAMES - 1;
  localparam int unsigned TRANSIT_LAST = TRANSIT_FRAMES - 1;

  typedef logic [COUNT_FRAME_W-1:0] count_t;
  typedef logic [$bits(cfg_i.window_log2)-1:0] window_log2_t;

  phase_e                            phase_q;
  count_t                            count_q;
  logic         [WINDOW_INDEX_W-1:0] window_index_q;
  logic                              first_q;
  cal_cfg_t                          cfg_q;

  // window length in effect, clamped so that an unchecked configuration still gives a legal period
  window_log2_t                      window_log2;
  count_t                            accum_last;
  count_t                            half_last;

  always_comb begin
    if (cfg_q.window_log2 < window_log2_t'(WINDOW_LOG2_MIN)) begin
      window_log2 = window_log2_t'(WINDOW_LOG2_MIN);
    end else if (cfg_q.window_log2 > window_log2_t'(WINDOW_LOG2_MAX)) begin
      window_log2 = window_log2_t'(WINDOW_LOG2_MAX);
    end else begin
      window_log2 = cfg_q.window_log2;
    end
    accum_last = {COUNT_FRAME_W{1'b1}} >> (window_log2_t'(COUNT_FRAME_W) - window_log2);
    half_last  = accum_last >> 1;
  end

  // period of the tap frame
  period_t period;

  always_comb begin
    period              = '0;
    period.phase        = phase_q;
    period.count        = count_q;
    period.window_log2  = window_log2;
    period.window_index = window_index_q;
    if (phase_q == PHASE_WAIT && tap_valid_i) begin
      period.phase   = PHASE_SETTLE;
      period.count   = '0;
      period.settle0 = 1'b1;
    end
    period.half_last   = period.phase == PHASE_ACCUM && period.count == half_last;
    period.window_last = period.phase == PHASE_ACCUM && period.count == accum_last;
    period.decision    = period.phase == PHASE_SOLVE && period.count == count_t'(SOLVE_LAST);
  end

  assign period_o = period;

  // next frame
  phase_e phase_d;
  count_t count_d;

  always_comb begin
    phase_d = period.phase;
    count_d = period.count + count_t'(1);
    case (period.phase)
      PHASE_WAIT: begin
        count_d = '0;
      end
      PHASE_SETTLE: begin
        if (period.count != '0) begin
          phase_d = PHASE_ACCUM;
          count_d = '0;
        end
      end
      PHASE_ACCUM: begin
        if (period.window_last) begin
          phase_d = PHASE_SOLVE;
          count_d = '0;
        end
      end
      PHASE_SOLVE: begin
        if (period.decision) begin
          phase_d = PHASE_TRANSIT;
          count_d = '0;
        end
      end
      PHASE_TRANSIT: begin
        if (period.count == count_t'(TRANSIT_LAST)) begin
          phase_d = PHASE_WAIT;
          count_d = '0;
        end
      end
      default: begin
        phase_d = PHASE_WAIT;
        count_d = '0;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q        <= PHASE_WAIT;
      count_q        <= '0;
      window_index_q <= '0;
      first_q        <= 1'b1;
      cfg_q          <= cal_cfg_reset();
    end else begin
      phase_q <= phase_d;
      count_q <= count_d;
      first_q <= 1'b0;
      if (period.window_last) begin
        window_index_q <= window_index_q + 1'b1;
      end
      if (first_q || period.decision) begin
        cfg_q <= cfg_i;
      end
    end
  end

  assign cfg_o = cfg_q;

  // The same sequence, HIST_LEAD cycles ahead on the valid bits at the ingress output. The
  // configuration changes only at a decision point of the tap sequence, which the ahead copy
  // passes in its transit, so both see the same window length for every window.
  phase_e ahead_phase_q;
  count_t ahead_count_q;
  phase_e ahead_phase;
  count_t ahead_count;
  phase_e ahead_phase_d;
  count_t ahead_count_d;

  always_comb begin
    ahead_phase = ahead_phase_q;
    ahead_count = ahead_count_q;
    if (ahead_phase_q == PHASE_WAIT && ahead_valid_i) begin
      ahead_phase = PHASE_SETTLE;
      ahead_count = '0;
    end

    ahead_phase_d = ahead_phase;
    ahead_count_d = ahead_count + count_t'(1);
    case (ahead_phase)
      PHASE_WAIT: begin
        ahead_count_d = '0;
      end
      PHASE_SETTLE: begin
        if (ahead_count != '0) begin
          ahead_phase_d = PHASE_ACCUM;
          ahead_count_d = '0;
        end
      end
      PHASE_ACCUM: begin
        if (ahead_count == accum_last) begin
          ahead_phase_d = PHASE_SOLVE;
          ahead_count_d = '0;
        end
      end
      PHASE_SOLVE: begin
        if (ahead_count == count_t'(SOLVE_LAST)) begin
          ahead_phase_d = PHASE_TRANSIT;
          ahead_count_d = '0;
        end
      end
      PHASE_TRANSIT: begin
        if (ahead_count == count_t'(TRANSIT_LAST)) begin
          ahead_phase_d = PHASE_WAIT;
          ahead_count_d = '0;
        end
      end
      default: begin
        ahead_phase_d = PHASE_WAIT;
        ahead_count_d = '0;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_phase_q <= PHASE_WAIT;
      ahead_count_q <= '0;
    end else begin
      ahead_phase_q <= ahead_phase_d;
      ahead_count_q <= ahead_count_d;
    end
  end

  assign ahead_accum_o = ahead_phase_q == PHASE_ACCUM;

  `SCO_ASSERT_KNOWN(period_known_a, period_o)
  `SCO_ASSERT(window_legal_a, !first_q |-> cfg_q.window_log2 == window_log2)
  `SCO_ASSERT(settle_pair_a,
              period_o.settle0 |=> period_o.phase == PHASE_SETTLE && period_o.count == 1)
  `SCO_ASSERT(solve_after_window_a,
              period_o.window_last |=> period_o.phase == PHASE_SOLVE && period_o.count == 0)
  `SCO_ASSERT(transit_after_decision_a,
              period_o.decision |=> period_o.phase == PHASE_TRANSIT && period_o.count == 0)
  `SCO_COVER(settle_wait_c, phase_q == PHASE_WAIT && !tap_valid_i)

`ifndef SYNTHESIS
  logic [HIST_LEAD-1:0] ahead_accum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_accum_q <= '0;
    end else begin
      ahead_accum_q <= {ahead_accum_q[HIST_LEAD-2:0], ahead_accum_o};
    end
  end

  `SCO_ASSERT(ahead_accum_lead_a, ahead_accum_q[HIST_LEAD-1] == (period_o.phase == PHASE_ACCUM))
`endif

endmodule
