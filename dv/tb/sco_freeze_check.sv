`include "sco_assert.svh"

module sco_freeze_check
  import sco_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input coef_event_t                    event_i,
    input logic                           arith_fault_i,
    input logic                           overrun_i,
    input logic                           verify_fault_i,
    input logic        [NUM_CHANNELS-1:0] excluded_i,
    input logic        [  NUM_FAULTS-1:0] fault_i,
    input logic                           frozen_i
);

  logic                    overrun_q;
  logic [NUM_CHANNELS-1:0] excluded_q;
  logic                    overrun_rise;
  logic                    second_exclusion;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overrun_q  <= 1'b0;
      excluded_q <= '0;
    end else begin
      overrun_q  <= overrun_i;
      excluded_q <= excluded_i;
    end
  end

  assign overrun_rise = overrun_i && !overrun_q;

  // the fault is raised with the exclusion event, so freeze shows with the mask bit
  assign second_exclusion = |(excluded_i & ~excluded_q) && $countones(excluded_i) >= 2;

  // freeze is the or of the fault bits
  `SCO_ASSERT(frozen_is_fault_or, frozen_i == |fault_i)

  // every source within the bound
  `SCO_ASSERT(freeze_after_rollbacks, event_i.fault_rollbacks |-> ##[1:FREEZE_BOUND] frozen_i)
  `SCO_ASSERT(freeze_after_bound, event_i.fault_bound |-> ##[1:FREEZE_BOUND] frozen_i)
  `SCO_ASSERT(freeze_after_arithmetic, arith_fault_i |-> ##[1:FREEZE_BOUND] frozen_i)
  `SCO_ASSERT(freeze_after_verify, verify_fault_i |-> ##[1:FREEZE_BOUND] frozen_i)
  `SCO_ASSERT(freeze_after_overrun, overrun_rise |-> ##[1:FREEZE_BOUND] frozen_i)
  `SCO_ASSERT(freeze_after_exclusion, second_exclusion |-> frozen_i)

  // the bit of each source
  `SCO_ASSERT(rollbacks_bit, event_i.fault_rollbacks |=> fault_i[FAULT_ROLLBACKS])
  `SCO_ASSERT(bound_bit, event_i.fault_bound |=> fault_i[FAULT_BOUND])
  `SCO_ASSERT(arithmetic_bit, arith_fault_i |=> fault_i[FAULT_ARITHMETIC])
  `SCO_ASSERT(verify_bit, verify_fault_i |=> fault_i[FAULT_VERIFY])
  `SCO_ASSERT(overrun_bit, overrun_rise |=> fault_i[FAULT_OVERRUN])
  `SCO_ASSERT(exclusion_bit, second_exclusion |-> fault_i[FAULT_EXCLUSION])

  `SCO_COVER(rollbacks_frozen, event_i.fault_rollbacks)
  `SCO_COVER(bound_frozen, event_i.fault_bound)
  `SCO_COVER(arithmetic_frozen, arith_fault_i)
  `SCO_COVER(verify_frozen, verify_fault_i)
  `SCO_COVER(overrun_frozen, overrun_rise)
  `SCO_COVER(exclusion_frozen, second_exclusion)

endmodule

// a misspelt port of the bound unit must not become an implicit net
`default_nettype none

bind sco_health sco_freeze_check u_freeze_check (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .event_i       (event_i),
    .arith_fault_i (arith_fault_i),
    .overrun_i     (overrun_i),
    .verify_fault_i(verify_fault_i),
    .excluded_i    (excluded_o),
    .fault_i       (fault_o),
    .frozen_i      (frozen_o)
);

`default_nettype wire
