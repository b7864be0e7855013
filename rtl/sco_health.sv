`include "sco_assert.svh"

module sco_health
  import sco_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  period_t                          period_i,
    input  cal_cfg_t                         cfg_i,
    input  sample_frame_t                    frame_i,
    input  bypass_t                          bypass_i,
    input  coef_event_t                      event_i,
    input  logic                             arith_fault_i,
    input  logic                             overrun_i,
    input  logic                             verify_fault_i,
    input  chan_t                            verify_chan_i,
    input  logic          [   NUM_LANES-1:0] stuck_i,
    input  chan_t         [   NUM_LANES-1:0] lane_chan_i,
    input  logic          [NUM_CHANNELS-1:0] exclude_clear_i,
    // the capture flag and the over-range total are not judged
    // verilator lint_off UNUSEDSIGNAL
    input  hist_run_t                        run_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                             run_judged_o,
    output logic                             run_valid_o,
    input  logic          [  NUM_FAULTS-1:0] fault_clear_i,
    output stats_req_t                       snap_req_o,
    input  logic                             snap_gnt_i,
    input  stats_rsp_t                       snap_rsp_i,
    input  logic                             log_pop_i,
    input  logic                             log_overflow_clear_i,
    output verdict_t                         verdict_o,
    output logic          [NUM_CHANNELS-1:0] included_o,
    output logic          [NUM_CHANNELS-1:0] excluded_o,
    output logic          [  NUM_FAULTS-1:0] fault_o,
    output logic                             frozen_o,
    output log_event_t                       log_o,
    output log_entry_t                       log_head_o,
    output logic          [ LOG_COUNT_W-1:0] log_count_o,
    output logic                             log_overflow_o,
    output logic                             log_lost_o
);

  // exclusion mask, fault bits and freeze
  logic  [NUM_CHANNELS-1:0] excluded;
  logic  [NUM_CHANNELS-1:0] dead_exclude;
  logic  [NUM_CHANNELS-1:0] exclude_event;
  logic  [NUM_CHANNELS-1:0] exclude_dead;
  logic                     mask_change;
  logic  [  NUM_FAULTS-1:0] fault_event;
  chan_t                    exclusion_chan;

  sco_health_fault u_fault (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .stuck_i         (stuck_i),
      .lane_chan_i     (lane_chan_i),
      .dead_i          (dead_exclude),
      .exclude_clear_i (exclude_clear_i),
      .rollbacks_i     (event_i.fault_rollbacks),
      .bound_i         (event_i.fault_bound),
      .arith_i         (arith_fault_i),
      .verify_i        (verify_fault_i),
      .overrun_i       (overrun_i),
      .fault_clear_i   (fault_clear_i),
      .excluded_o      (excluded),
      .exclude_o       (exclude_event),
      .exclude_dead_o  (exclude_dead),
      .mask_change_o   (mask_change),
      .fault_event_o   (fault_event),
      .exclusion_chan_o(exclusion_chan),
      .fault_o         (fault_o),
      .frozen_o        (frozen_o)
  );

  assign excluded_o = excluded;

  // included slots and their channels, from the settle 0 frame
  logic  [NUM_CHANNELS-1:0] included_q;
  chan_t [NUM_CHANNELS-1:0] slot_chan_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      included_q  <= '1;
      slot_chan_q <= lanemap_identity();
    end else if (period_i.settle0) begin
      for (int s = 0; s < NUM_CHANNELS; s++) begin
        included_q[s]  <= !excluded[frame_i.ctl.chan[s]];
        slot_chan_q[s] <= frame_i.ctl.chan[s];
      end
    end
  end

  assign included_o = included_q;

  // window verdict
  sco_health_verdict u_verdict (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .period_i        (period_i),
      .cfg_i           (cfg_i),
      .frame_i         (frame_i),
      .bypass_i        (bypass_i),
      .token_issue_i   (event_i.token),
      .token_software_i(event_i.token_sw),
      .included_i      (included_q),
      .slot_chan_i     (slot_chan_q),
      .mask_change_i   (mask_change),
      .snap_req_o      (snap_req_o),
      .snap_gnt_i      (snap_gnt_i),
      .snap_rsp_i      (snap_rsp_i),
      .verdict_o       (verdict_o),
      .dead_exclude_o  (dead_exclude)
  );

  // window entry on a change of verdict, a valid window counting as one
  logic       previous_valid_q;
  log_code_e  previous_reason_q;
  logic       window_change;
  log_event_t window_entry;

  assign window_change = !verdict_o.valid
      && (previous_valid_q || verdict_o.reason != previous_reason_q);
  assign window_entry = '{
          valid: period_i.decision && verdict_o.done && window_change,
          code: verdict_o.reason,
          chan: verdict_o.chan
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      previous_valid_q  <= 1'b1;
      previous_reason_q <= log_code_e'('0);
    end else if (period_i.decision && verdict_o.done) begin
      previous_valid_q  <= verdict_o.valid;
      previous_reason_q <= verdict_o.reason;
    end
  end

  // run verdict in the cycle after the done pulse
  logic                         run_end_q;
  logic                         run_abandoned_q;
  log_code_e                    run_cause_q;
  chan_t                        run_chan_q;
  hist_count_t                  run_samples_q;
  hist_count_t                  run_distinct_q;
  logic        [HIST_COUNT_W:0] run_rail_q;
  logic                         run_few;
  logic                         run_rail;
  log_event_t                   run_entry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_end_q       <= 1'b0;
      run_abandoned_q <= 1'b0;
      run_cause_q     <= log_code_e'('0);
      run_chan_q      <= '0;
      run_samples_q   <= '0;
      run_distinct_q  <= '0;
      run_rail_q      <= '0;
    end else begin
      run_end_q <= run_i.done;
      if (run_i.done) begin
        run_abandoned_q <= run_i.abandoned;
        run_cause_q <= run_i.cause;
        run_chan_q <= run_i.chan;
        run_samples_q <= run_i.samples;
        run_distinct_q <= run_i.distinct;
        run_rail_q <= (HIST_COUNT_W + 1)'(run_i.rail_low) + (HIST_COUNT_W + 1)'(run_i.rail_high);
      end
    end
  end

  assign run_few  = run_distinct_q < hist_count_t'(cfg_i.distinct_min);
  assign run_rail = run_rail_q > (HIST_COUNT_W + 1)'(run_samples_q >> cfg_i.rail_shift);

  always_comb begin
    run_entry = '{valid: run_end_q, code: run_cause_q, chan: run_chan_q};
    if (!run_abandoned_q) begin
      run_entry.valid = run_end_q && (run_few || run_rail);
      run_entry.code  = run_few ? LOG_RUN_FEW_CODES : LOG_RUN_RAIL;
    end
  end

  assign run_judged_o = run_end_q && !run_abandoned_q;
  assign run_valid_o  = run_judged_o && !run_few && !run_rail;

  // log order
  sco_health_log u_log (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .window_i        (window_entry),
      .exclude_i       (exclude_event),
      .exclude_dead_i  (exclude_dead),
      .event_i         (event_i),
      .run_i           (run_entry),
      .fault_i         (fault_event),
      .verify_chan_i   (verify_chan_i),
      .exclusion_chan_i(exclusion_chan),
      .log_o           (log_o)
  );

  // fault log
  log_entry_t log_entry;

  assign log_entry = '{code: log_o.code, chan: log_o.chan, window: period_i.window_index};

  sco_health_fifo u_fifo (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .push_i          (log_o.valid),
      .entry_i         (log_entry),
      .pop_i           (log_pop_i),
      .overflow_clear_i(log_overflow_clear_i),
      .head_o          (log_head_o),
      .count_o         (log_count_o),
      .overflow_o      (log_overflow_o),
      .lost_o          (log_lost_o)
  );

`ifndef SYNTHESIS
  `SCO_ASSERT(verdict_at_decision_a, period_i.decision |-> verdict_o.done)
  `SCO_ASSERT(run_judged_after_done_a, run_judged_o |-> $past(run_i.done))
  `SCO_ASSERT_KNOWN(included_known_a, included_o)
  `SCO_ASSERT_KNOWN(run_judged_known_a, run_judged_o)
  `SCO_COVER(window_entry_c, window_entry.valid)
  `SCO_COVER(fault_clear_c, fault_clear_i != '0 && fault_o != '0)
  `SCO_COVER(run_few_codes_c, run_end_q && !run_abandoned_q && run_few)
  `SCO_COVER(run_rail_c, run_end_q && !run_abandoned_q && !run_few && run_rail)
  `SCO_COVER(run_abandoned_c, run_entry.valid && run_abandoned_q)
`endif

endmodule
