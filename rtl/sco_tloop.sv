`include "sco_assert.svh"

module sco_tloop
  import sco_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  period_t                          period_i,
    input  cal_cfg_t                         cfg_i,
    input  logic                             running_i,
    input  logic                             frozen_i,
    input  logic          [NUM_CHANNELS-1:0] excluded_i,
    input  coef_event_t                      event_i,
    input  logic                             swap_confirm_i,
    input  chan_t                            swap_chan_i,
    input  logic                             check_swap_i,
    input  chan_t                            check_chan_i,
    input  logic                             spare_lock_i,
    input  spare_status_t                    spare_status_i,
    input  hist_run_t                        run_i,
    input  logic                             run_judged_i,
    input  logic                             run_valid_i,
    output hist_start_t                      hist_start_o,
    output logic                             table_start_o,
    output table_job_t                       table_job_o,
    output logic                             table_abort_o,
    input  logic                             table_done_i,
    output logic                             table_ready_o,
    output chan_t                            table_chan_o,
    output logic                             verify_fault_o,
    output chan_t                            verify_chan_o,
    output logic                             spare_clear_o,
    output logic                             busy_o
);

  localparam int unsigned DECIDE_CYCLE = SOLVE_FRAMES - 2;
  localparam int unsigned CREDIT_MAX = TABLE_BOUND + (1 << WINDOW_LOG2_MAX) + PERIOD_CREDIT_EXTRA;
  localparam int unsigned CREDIT_W = $clog2(CREDIT_MAX + 1);

  typedef logic [CREDIT_W-1:0] credit_t;

  // job of the histogram RAMs: a run, its verdict, then its table program
  typedef enum logic [2:0] {
    JOB_IDLE    = 3'd0,
    JOB_RUN     = 3'd1,
    JOB_JUDGE   = 3'd2,
    JOB_SPARE   = 3'd3,
    JOB_START   = 3'd4,
    JOB_PROGRAM = 3'd5
  } job_state_e;

  job_state_e                    state_q;
  table_job_t                    job_q;
  logic                          start_q;
  chan_t                         prev_chan_q;
  logic       [NUM_CHANNELS-1:0] queue_q;
  logic                          running_q;
  logic                          seen_first_q;
  credit_t                       credit_q;
  logic                          reach_q;
  logic                          program_done_q;
  logic                          verify_ended_q;
  logic                          ready_q;
  chan_t                         ready_chan_q;

  // period points and events
  logic                          decide;
  logic                          owner_change;
  logic                          swap_now;

  assign decide = period_i.phase == PHASE_SOLVE && period_i.count == COUNT_FRAME_W'(DECIDE_CYCLE);
  assign owner_change = running_i != running_q;
  assign swap_now = event_i.decision && event_i.action == ACTION_TABLE;

  // channels whose refresh is under way: a run or table in the RAMs, or a swap under check
  logic [NUM_CHANNELS-1:0] served;

  always_comb begin
    served = '0;
    if (state_q != JOB_IDLE) begin
      served[job_q.chan] = 1'b1;
    end
    if (ready_q) begin
      served[ready_chan_q] = 1'b1;
    end
    if (check_swap_i) begin
      served[check_chan_i] = 1'b1;
    end
  end

  // channel of the next run: a queued refresh first, else round robin
  logic  [NUM_CHANNELS-1:0] queue_open;
  logic                     chan_found;
  chan_t                    next_chan;

  assign queue_open = queue_q & ~served & ~excluded_i;

  always_comb begin
    chan_found = 1'b0;
    next_chan  = '0;
    if (queue_open != '0) begin
      for (int chan = NUM_CHANNELS - 1; chan >= 0; chan--) begin
        if (queue_open[chan]) begin
          next_chan = chan_t'(chan);
        end
      end
      chan_found = 1'b1;
    end else begin
      for (int step = NUM_CHANNELS; step >= 1; step--) begin
        if (!excluded_i[prev_chan_q+chan_t'(step)]) begin
          next_chan  = prev_chan_q + chan_t'(step);
          chan_found = 1'b1;
        end
      end
    end
  end

  // eligibility and the verify result at cycle d - 1
  logic eligible;
  logic verify_pass;

  assign eligible = state_q == JOB_PROGRAM && decide && seen_first_q && reach_q;
  assign verify_pass = verify_ended_q && spare_status_i.verified
      && spare_status_i.tag == WRITER_SOLVER && spare_status_i.result == VERIFY_PASS;

  // drops of a valid run and of a waiting table
  logic job_valid;
  logic job_drop_cause;
  logic job_drop;
  logic ready_drop_cause;
  logic ready_drop;

  assign job_valid = state_q == JOB_SPARE || state_q == JOB_START || state_q == JOB_PROGRAM;
  // Adaptation stopped also drops the job, because ownership may change between the frame that
  // finishes a run and its verdict, where neither the run nor the job sees it.
  assign job_drop_cause = excluded_i[job_q.chan] || frozen_i || owner_change || !running_i;
  assign job_drop = job_valid && job_drop_cause;
  assign ready_drop_cause = excluded_i[ready_chan_q] || frozen_i || owner_change;
  assign ready_drop = ready_q && !swap_now && ready_drop_cause;

  // arming and the spare
  logic rams_free;
  logic arm;
  logic spare_free;

  assign rams_free = state_q == JOB_IDLE || (eligible && !job_drop);
  assign arm = decide && running_i && cfg_i.kind_en[KIND_TABLE] && !frozen_i && rams_free
      && chan_found;
  assign spare_free = !spare_lock_i && !ready_q;

  // job state
  job_state_e state_d;

  always_comb begin
    state_d = state_q;
    case (state_q)
      JOB_RUN: begin
        if (run_i.done && !run_i.capture) begin
          state_d = run_i.abandoned ? JOB_IDLE : JOB_JUDGE;
        end
      end
      JOB_JUDGE: begin
        if (run_judged_i) begin
          if (!run_valid_i) begin
            state_d = JOB_IDLE;
          end else begin
            state_d = spare_free ? JOB_START : JOB_SPARE;
          end
        end
      end
      JOB_SPARE: begin
        if (job_drop) begin
          state_d = JOB_IDLE;
        end else if (spare_free) begin
          state_d = JOB_START;
        end
      end
      JOB_START: begin
        state_d = job_drop ? JOB_IDLE : JOB_PROGRAM;
      end
      JOB_PROGRAM: begin
        if (job_drop || eligible) begin
          state_d = JOB_IDLE;
        end
      end
      default: begin
        state_d = JOB_IDLE;
      end
    endcase

    if (arm) begin
      state_d = JOB_RUN;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= JOB_IDLE;
      job_q       <= '0;
      start_q     <= 1'b0;
      prev_chan_q <= chan_t'(NUM_CHANNELS - 1);
      running_q   <= 1'b0;
    end else begin
      state_q   <= state_d;
      start_q   <= arm;
      running_q <= running_i;
      if (arm) begin
        job_q.chan         <= next_chan;
        job_q.run_log2     <= cfg_i.run_log2;
        job_q.exc_min      <= cfg_i.exc_min;
        job_q.ens_min      <= cfg_i.ens_min;
        job_q.smooth_shift <= cfg_i.smooth_shift;
        prev_chan_q        <= next_chan;
      end
    end
  end

  // credit from the first decision point after d0; W is the one of the period that ends there
  credit_t credit_step;

  assign credit_step = (credit_t'(1) << period_i.window_log2) + credit_t'(PERIOD_CREDIT_EXTRA);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_first_q   <= 1'b0;
      credit_q       <= '0;
      reach_q        <= 1'b0;
      program_done_q <= 1'b0;
      verify_ended_q <= 1'b0;
    end else begin
      reach_q <= credit_q + credit_step >= credit_t'(TABLE_BOUND);
      if (state_d == JOB_START) begin
        seen_first_q   <= 1'b0;
        credit_q       <= '0;
        program_done_q <= 1'b0;
        verify_ended_q <= 1'b0;
      end else if (state_q == JOB_START || state_q == JOB_PROGRAM) begin
        if (period_i.decision) begin
          seen_first_q <= 1'b1;
          if (seen_first_q) begin
            credit_q <= credit_q + credit_step;
          end
        end
        if (table_done_i) begin
          program_done_q <= 1'b1;
        end
        if (spare_status_i.done && (program_done_q || table_done_i)) begin
          verify_ended_q <= 1'b1;
        end
      end
    end
  end

  // waiting table and the refresh queue
  logic [NUM_CHANNELS-1:0] queue_clear;

  always_comb begin
    queue_clear = '0;
    if (swap_confirm_i) begin
      queue_clear[swap_chan_i] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q      <= 1'b0;
      ready_chan_q <= '0;
      queue_q      <= '0;
    end else begin
      if (eligible && verify_pass && !job_drop) begin
        ready_q      <= 1'b1;
        ready_chan_q <= job_q.chan;
      end else if (ready_drop || swap_now) begin
        ready_q <= 1'b0;
      end

      queue_q <= (queue_q | event_i.retire) & ~queue_clear;
    end
  end

  // outputs
  always_comb begin
    hist_start_o          = '0;
    hist_start_o.valid    = start_q;
    hist_start_o.chan     = job_q.chan;
    hist_start_o.run_log2 = job_q.run_log2;
  end

  assign table_start_o = state_q == JOB_START && !job_drop;
  assign table_job_o = job_q;
  assign table_abort_o = job_drop || ready_drop;
  // a table dropped in cycle d - 1 is not offered to decision point d
  assign table_ready_o = (ready_q && !swap_now && !ready_drop_cause)
      || (eligible && verify_pass && !job_drop);
  assign table_chan_o = ready_q ? ready_chan_q : job_q.chan;
  assign verify_fault_o = eligible && !verify_pass && !job_drop;
  assign verify_chan_o = job_q.chan;
  assign spare_clear_o = (job_drop && state_q != JOB_SPARE) || ready_drop;
  assign busy_o = state_q == JOB_SPARE || state_q == JOB_START || state_q == JOB_PROGRAM || ready_q;

`ifndef SYNTHESIS
  logic [CREDIT_W-1:0] credit_reach;

  assign credit_reach = credit_q + credit_step;

  `SCO_ASSERT(program_ended_a, eligible |-> program_done_q && verify_ended_q)
  `SCO_ASSERT(reach_current_a, eligible |-> credit_reach >= credit_t'(TABLE_BOUND))
  `SCO_ASSERT(ready_verified_a,
              table_ready_o |-> spare_status_i.verified && spare_status_i.tag == WRITER_SOLVER)
  `SCO_ASSERT(queued_not_served_a, arm && queue_open != '0 |-> !served[next_chan])
  `SCO_ASSERT(one_table_a, !(ready_q && (state_q == JOB_START || state_q == JOB_PROGRAM)))
  `SCO_ASSERT(swap_ready_a, swap_now |-> $past(table_ready_o))
  `SCO_ASSERT(run_end_a, run_judged_i |-> $past(run_i.done))
  `SCO_ASSERT_KNOWN(start_known_a, hist_start_o.valid)
  `SCO_ASSERT_KNOWN(ready_known_a, table_ready_o)
  `SCO_COVER(arm_c, hist_start_o.valid)
  `SCO_COVER(arm_queued_c, arm && queue_open != '0)
  `SCO_COVER(queued_served_c, arm && (queue_q & served & ~excluded_i) != '0)
  `SCO_COVER(eligible_c, eligible && verify_pass)
  `SCO_COVER(verify_fault_c, verify_fault_o)
  `SCO_COVER(swap_c, swap_now)
  `SCO_COVER(drop_program_c, job_drop && state_q == JOB_PROGRAM)
  `SCO_COVER(drop_ready_c, ready_drop)
  `SCO_COVER(queue_clear_c, queue_clear != '0)
`endif

endmodule
