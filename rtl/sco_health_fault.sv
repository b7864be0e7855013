`include "sco_assert.svh"

module sco_health_fault
  import sco_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic  [   NUM_LANES-1:0] stuck_i,
    input  chan_t [   NUM_LANES-1:0] lane_chan_i,
    input  logic  [NUM_CHANNELS-1:0] dead_i,
    input  logic  [NUM_CHANNELS-1:0] exclude_clear_i,
    input  logic                     rollbacks_i,
    input  logic                     bound_i,
    input  logic                     arith_i,
    input  logic                     verify_i,
    input  logic                     overrun_i,
    input  logic  [  NUM_FAULTS-1:0] fault_clear_i,
    output logic  [NUM_CHANNELS-1:0] excluded_o,
    output logic  [NUM_CHANNELS-1:0] exclude_o,
    output logic  [NUM_CHANNELS-1:0] exclude_dead_o,
    output logic                     mask_change_o,
    output logic  [  NUM_FAULTS-1:0] fault_event_o,
    output chan_t                    exclusion_chan_o,
    output logic  [  NUM_FAULTS-1:0] fault_o,
    output logic                     frozen_o
);

  // stuck flags and lane channels of the previous cycle
  logic  [NUM_LANES-1:0] stuck_q;
  chan_t [NUM_LANES-1:0] lane_chan_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stuck_q     <= '0;
      lane_chan_q <= '0;
    end else begin
      stuck_q     <= stuck_i;
      lane_chan_q <= lane_chan_i;
    end
  end

  // stuck channels
  logic [NUM_CHANNELS-1:0] excluded_q;
  logic [NUM_CHANNELS-1:0] has_lane;
  logic [NUM_CHANNELS-1:0] has_live_lane;
  logic                    other_live;
  logic [NUM_CHANNELS-1:0] stuck_hit;

  // A lane that is not stuck can only belong to another channel than a stuck one, so one live
  // lane of any included channel serves every stuck channel.
  always_comb begin
    has_lane      = '0;
    has_live_lane = '0;
    other_live    = 1'b0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      has_lane[lane_chan_q[lane]] = 1'b1;
      if (!stuck_q[lane]) begin
        has_live_lane[lane_chan_q[lane]] = 1'b1;
        if (!excluded_q[lane_chan_q[lane]]) begin
          other_live = 1'b1;
        end
      end
    end
    stuck_hit = other_live ? has_lane & ~has_live_lane : '0;
  end

  // exclusion mask, a set wins over a clear at the same edge
  logic  [NUM_CHANNELS-1:0] hit;
  logic  [NUM_CHANNELS-1:0] exclude_event;
  logic  [NUM_CHANNELS-1:0] excluded_d;
  logic                     second_exclusion;
  chan_t                    lowest_event;

  assign hit              = stuck_hit | dead_i;
  assign exclude_event    = hit & ~excluded_q;
  assign excluded_d       = (excluded_q & ~exclude_clear_i) | hit;
  assign second_exclusion = exclude_event != '0 && (excluded_d & (excluded_d - 1'b1)) != '0;

  always_comb begin
    lowest_event = '0;
    for (int c = NUM_CHANNELS - 1; c >= 0; c--) begin
      if (exclude_event[c]) begin
        lowest_event = chan_t'(c);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      excluded_q <= '0;
    end else begin
      excluded_q <= excluded_d;
    end
  end

  assign excluded_o       = excluded_q;
  assign exclude_o        = exclude_event;
  assign exclude_dead_o   = exclude_event & dead_i;
  assign mask_change_o    = excluded_d != excluded_q;
  assign exclusion_chan_o = lowest_event;

  // fault bits and freeze
  logic                  overrun_q;
  logic [NUM_FAULTS-1:0] fault_event;
  logic [NUM_FAULTS-1:0] fault_q;

  always_comb begin
    fault_event                   = '0;
    fault_event[FAULT_ROLLBACKS]  = rollbacks_i;
    fault_event[FAULT_BOUND]      = bound_i;
    fault_event[FAULT_ARITHMETIC] = arith_i;
    fault_event[FAULT_VERIFY]     = verify_i;
    fault_event[FAULT_EXCLUSION]  = second_exclusion;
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

  assign fault_event_o = fault_event;
  assign fault_o       = fault_q;
  assign frozen_o      = |fault_q;

`ifndef SYNTHESIS
  // The stuck flags of the cycle before are the source of a stuck exclusion, so its freeze is
  // due one cycle sooner after the exclusion event than for the other sources.
  logic stuck_source;
  logic [NUM_CHANNELS-1:0] stuck_source_hit;

  assign stuck_source_hit = stuck_hit & ~excluded_q;
  assign stuck_source = stuck_source_hit != '0 && $countones(excluded_d) >= 2;

  `SCO_ASSERT(freeze_bound_rollbacks_a, rollbacks_i |-> ##[1:FREEZE_BOUND] frozen_o)
  `SCO_ASSERT(freeze_bound_bound_a, bound_i |-> ##[1:FREEZE_BOUND] frozen_o)
  `SCO_ASSERT(freeze_bound_arithmetic_a, arith_i |-> ##[1:FREEZE_BOUND] frozen_o)
  `SCO_ASSERT(freeze_bound_verify_a, verify_i |-> ##[1:FREEZE_BOUND] frozen_o)
  `SCO_ASSERT(freeze_bound_overrun_a, overrun_i && !overrun_q |-> ##[1:FREEZE_BOUND] frozen_o)
  `SCO_ASSERT(freeze_bound_dead_a, (dead_i & ~excluded_q) != '0 && $countones(excluded_d)
                                   >= 2 |-> ##[1:FREEZE_BOUND] frozen_o)
  `SCO_ASSERT(freeze_bound_stuck_a, stuck_source |-> ##[1:FREEZE_BOUND-1] frozen_o)
  `SCO_ASSERT(fault_sets_bit_a, fault_event != '0 |=> (fault_o & $past(fault_event)) == $past
                                (fault_event))
  `SCO_ASSERT(frozen_is_fault_a, frozen_o == (fault_q != '0))
  `SCO_ASSERT(exclusion_kept_a, exclude_event != '0 |=> (excluded_o & $past(exclude_event)
                                ) == $past(exclude_event))
  `SCO_ASSERT_KNOWN(excluded_known_a, excluded_o)
  `SCO_ASSERT_KNOWN(frozen_known_a, frozen_o)
  `SCO_COVER(stuck_exclusion_c, stuck_hit != '0 && excluded_q == '0)
  `SCO_COVER(second_exclusion_c, second_exclusion)
  `SCO_COVER(clear_meets_exclusion_c, (exclude_clear_i & hit) != '0)
  `SCO_COVER(all_stuck_c, stuck_q == '1)
`endif

endmodule
