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
    input  log_event_t                       run_log_i,
    input  logic          [  NUM_FAULTS-1:0] fault_clear_i,
    output stats_req_t                       snap_req_o,
    input  logic                             snap_gnt_i,
    input  stats_rsp_t                       snap_rsp_i,
    output verdict_t                         verdict_o,
    output logic          [NUM_CHANNELS-1:0] included_o,
    output logic          [NUM_CHANNELS-1:0] excluded_o,
    output logic          [  NUM_FAULTS-1:0] fault_o,
    output logic                             frozen_o,
    output log_event_t                       log_o
);

  // exclusion mask
  // The stuck and dead channel tests are not built, so no channel is ever excluded and every
  // exclusion input of the log and the fault bits is held low.
  logic  [NUM_CHANNELS-1:0] excluded;
  logic  [NUM_CHANNELS-1:0] exclude_set;
  logic  [NUM_CHANNELS-1:0] exclude_dead;
  logic                     exclusion_fault;
  chan_t                    exclusion_chan;

  assign excluded        = '0;
  assign exclude_set     = '0;
  assign exclude_dead    = '0;
  assign exclusion_fault = 1'b0;
  assign exclusion_chan  = '0;
  assign excluded_o      = excluded;

  // included slots, from the channels of the settle 0 frame
  logic [NUM_CHANNELS-1:0] included_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      included_q <= '1;
    end else if (period_i.settle0) begin
      for (int s = 0; s < NUM_CHANNELS; s++) begin
        included_q[s] <= !excluded[frame_i.ctl.chan[s]];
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
      .snap_req_o      (snap_req_o),
      .snap_gnt_i      (snap_gnt_i),
      .snap_rsp_i      (snap_rsp_i),
      .verdict_o       (verdict_o)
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

  // fault bits and freeze
  logic                  overrun_q;
  logic [NUM_FAULTS-1:0] fault_event;
  logic [NUM_FAULTS-1:0] fault_q;

  always_comb begin
    fault_event                   = '0;
    fault_event[FAULT_ROLLBACKS]  = event_i.fault_rollbacks;
    fault_event[FAULT_BOUND]      = event_i.fault_bound;
    fault_event[FAULT_ARITHMETIC] = arith_fault_i;
    fault_event[FAULT_VERIFY]     = verify_fault_i;
    fault_event[FAULT_EXCLUSION]  = exclusion_fault;
    fault_event[FAULT_OVERRUN]    = overrun_i && !overrun_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overrun_q <= 1'b0;
      fault_q   <= '0;
    end else begin
      overrun_q <= overrun_i;
      fault_q   <= (fault_q & ~fault_clear_i) | fault_event;
    end
  end

  assign fault_o  = fault_q;
  assign frozen_o = |fault_q;

  // log order
  sco_health_log u_log (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .window_i        (window_entry),
      .exclude_i       (exclude_set),
      .exclude_dead_i  (exclude_dead),
      .event_i         (event_i),
      .run_i           (run_log_i),
      .fault_i         (fault_event),
      .verify_chan_i   (verify_chan_i),
      .exclusion_chan_i(exclusion_chan),
      .log_o           (log_o)
  );

`ifndef SYNTHESIS
  `SCO_ASSERT(verdict_at_decision_a, period_i.decision |-> verdict_o.done)
  `SCO_ASSERT(fault_sets_bit_a, fault_event != '0 |=> (fault_o & $past(fault_event)) == $past
                                (fault_event))
  `SCO_ASSERT(fault_freezes_a, fault_event != '0 |=> frozen_o)
  `SCO_ASSERT_KNOWN(frozen_known_a, frozen_o)
  `SCO_ASSERT_KNOWN(included_known_a, included_o)
  `SCO_COVER(window_entry_c, window_entry.valid)
  `SCO_COVER(fault_clear_c, fault_clear_i != '0 && fault_q != '0)
`endif

endmodule
