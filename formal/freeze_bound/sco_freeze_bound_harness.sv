module sco_freeze_bound_harness
  import sco_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic  [   NUM_LANES-1:0] stuck_i,
    input chan_t [   NUM_LANES-1:0] lane_chan_i,
    input logic  [NUM_CHANNELS-1:0] dead_i,
    input logic  [NUM_CHANNELS-1:0] exclude_clear_i,
    input logic                     rollbacks_i,
    input logic                     bound_i,
    input logic                     arith_i,
    input logic                     verify_i,
    input logic                     overrun_i,
    input logic  [  NUM_FAULTS-1:0] fault_clear_i
);

  logic  [NUM_CHANNELS-1:0] excluded;
  logic  [NUM_CHANNELS-1:0] exclude_event;
  logic  [NUM_CHANNELS-1:0] exclude_dead;
  logic                     mask_change;
  logic  [  NUM_FAULTS-1:0] fault_event;
  chan_t                    exclusion_chan;
  logic  [  NUM_FAULTS-1:0] fault;
  logic                     frozen;

  sco_health_fault u_fault (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .stuck_i         (stuck_i),
      .lane_chan_i     (lane_chan_i),
      .dead_i          (dead_i),
      .exclude_clear_i (exclude_clear_i),
      .rollbacks_i     (rollbacks_i),
      .bound_i         (bound_i),
      .arith_i         (arith_i),
      .verify_i        (verify_i),
      .overrun_i       (overrun_i),
      .fault_clear_i   (fault_clear_i),
      .excluded_o      (excluded),
      .exclude_o       (exclude_event),
      .exclude_dead_o  (exclude_dead),
      .mask_change_o   (mask_change),
      .fault_event_o   (fault_event),
      .exclusion_chan_o(exclusion_chan),
      .fault_o         (fault),
      .frozen_o        (frozen)
  );

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // stuck flags of the cycle before, kept apart from the unit's own stage
  logic  [NUM_LANES-1:0] stuck_q;
  chan_t [NUM_LANES-1:0] lane_chan_q;
  logic                  overrun_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stuck_q     <= '0;
      lane_chan_q <= '0;
      overrun_q   <= 1'b0;
    end else begin
      stuck_q     <= stuck_i;
      lane_chan_q <= lane_chan_i;
      overrun_q   <= overrun_i;
    end
  end

  // a channel is stuck when every lane it has is stuck and a lane of an included channel is not
  logic [NUM_CHANNELS-1:0] stuck_chan;
  logic [NUM_CHANNELS-1:0] mask_after;
  logic                    several;
  logic                    stuck_source;
  logic                    dead_source;
  logic                    direct_source;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      logic lanes;
      logic all_stuck;
      logic other;
      lanes     = 1'b0;
      all_stuck = 1'b1;
      other     = 1'b0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (lane_chan_q[lane] == chan_t'(c)) begin
          lanes = 1'b1;
          all_stuck = all_stuck && stuck_q[lane];
        end else if (!stuck_q[lane] && !excluded[lane_chan_q[lane]]) begin
          other = 1'b1;
        end
      end
      stuck_chan[c] = lanes && all_stuck && other;
    end
  end

  assign mask_after = (excluded & ~exclude_clear_i) | stuck_chan | dead_i;

  always_comb begin
    int count;
    count = 0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      count += int'(mask_after[c]);
    end
    several = count >= 2;
  end

  assign stuck_source = (stuck_chan & ~excluded) != '0 && several;
  assign dead_source = (dead_i & ~excluded) != '0 && several;
  assign direct_source = rollbacks_i || bound_i || arith_i || verify_i || (overrun_i && !overrun_q)
      || dead_source;

  // sources not yet followed by freeze, by age in cycles
  // A stuck source is seen one cycle after the flags that make it, so it enters at age two.
  logic waiting_1_q;
  logic waiting_2_q;
  logic waiting_3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_1_q <= 1'b0;
      waiting_2_q <= 1'b0;
      waiting_3_q <= 1'b0;
    end else begin
      waiting_1_q <= direct_source;
      waiting_2_q <= (waiting_1_q || stuck_source) && !frozen;
      waiting_3_q <= waiting_2_q && !frozen;
    end
  end

  always_comb begin
    if (rst_ni) begin
      // freeze_bound_*_a in sco_health_fault
      assert (!(waiting_3_q && !frozen));

      // frozen_is_fault_a
      assert (frozen == (fault != '0));

      // stage of the stuck test
      assert (u_fault.stuck_q == stuck_q && u_fault.lane_chan_q == lane_chan_q);
    end
  end

endmodule
