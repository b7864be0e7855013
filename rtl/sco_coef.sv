`include "sco_assert.svh"

module sco_coef
  import sco_pkg::*;
  import sco_coef_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  period_t                        period_i,
    input  cal_cfg_t                       cfg_i,
    input  ctrl_t                          ctrl_i,
    input  logic                           running_i,
    input  logic                           frozen_i,
    input  logic        [NUM_CHANNELS-1:0] included_i,
    input  logic        [NUM_CHANNELS-1:0] excluded_i,
    input  proposal_t                      proposal_i,
    input  verdict_t                       verdict_i,
    input  logic        [NUM_CHANNELS-1:0] parity_chan_i,
    input  logic                           table_ready_i,
    input  chan_t                          table_chan_i,
    input  sw_req_t                        sw_req_i,
    input  shadow_wr_t                     shadow_wr_i,
    output logic                           sw_taken_o,
    output logic                           sw_cancel_o,
    output stats_req_t                     snap_req_o,
    input  logic                           snap_gnt_i,
    input  stats_rsp_t                     snap_rsp_i,
    output logic                           token_o,
    output generation_t                    pending_o,
    output logic                           spare_lock_o,
    output coef_bank_t                     shadow_o,
    output coef_bank_t                     active_o,
    output coef_bank_t                     lastgood_o,
    output coef_event_t                    event_o,
    output logic                           check_pending_o,
    output logic                           check_swap_o,
    output chan_t                          check_chan_o,
    output logic                           token_flight_o,
    output logic                           token_wait_o,
    output logic                           sw_commit_o,
    output logic                           swap_confirm_o,
    output chan_t                          swap_chan_o,
    output logic                           degraded_o
);

  localparam int unsigned FLIGHT_W = $clog2(SW_TOKEN_GUARD + 1);
  localparam int unsigned HOLD_W = $clog2(SPARE_HOLD_CYCLES + 1);
  localparam int unsigned DECIDE_CYCLE = SOLVE_FRAMES - 2;
  localparam int unsigned SW_GUARD_FIRST = SOLVE_FRAMES - 1 - SW_TOKEN_GUARD - 1;
  localparam int unsigned ACQ_MAX = (1 << ACQ_W) - 1;
  localparam int unsigned THRESHOLD_W = METRIC_W + 2;
  localparam logic DEGRADED_BUILD = NUM_CHANNELS == 4;

  typedef logic [3:0] count4_t;
  typedef logic [ACQ_W-1:0] acq_t;

  // state
  generation_t                      gen_q;
  coef_bank_t                       shadow_q;
  coef_bank_t                       lastgood_q;
  tblmap_t                          lastgood_map_q;
  check_t                           check_q;
  count4_t                          rollbacks_q;
  count4_t     [NUM_COEF_KINDS-1:0] bounds_q;
  logic        [NUM_COEF_KINDS-1:0] held_q;
  acq_t        [NUM_COEF_KINDS-1:0] acq_q;
  logic                             degraded_q;
  logic        [NUM_COEF_KINDS-1:0] degraded_held_q;
  logic        [       SHIFT_W-1:0] limit_shift_q   [NUM_COEF_KINDS];
  logic                             last_table_q;
  logic        [  NUM_CHANNELS-1:0] retire_q;
  logic        [  NUM_CHANNELS-1:0] excluded_q;
  logic                             exc_changed_q;
  logic                             running_q;
  logic                             token_q;
  logic        [      FLIGHT_W-1:0] flight_q;
  logic                             swap_lock_q;
  logic        [        HOLD_W-1:0] hold_q;
  logic                             base_valid_q;
  metric_t                          base_metric_q;
  logic                             accum_token_q;
  logic                             worse_q;
  logic        [   THRESHOLD_W-1:0] threshold_q;
  logic                             taken_q;
  logic                             cancel_q;
  logic                             decided_q;
  coef_event_t                      event_q;
  logic                             sw_commit_q;
  logic                             swap_confirm_q;
  chan_t                            swap_chan_q;

  // period points
  logic                             in_solve;
  logic                             decide;
  logic                             limits_start;
  logic                             metric_start;
  logic                             sw_guard;

  assign in_solve = period_i.phase == PHASE_SOLVE;
  assign decide = in_solve && period_i.count == COUNT_FRAME_W'(DECIDE_CYCLE);
  assign limits_start = in_solve && period_i.count == COUNT_FRAME_W'(LIMITS_START);
  assign metric_start = in_solve && period_i.count == COUNT_FRAME_W'(SNAP_READY_CYCLE);
  assign sw_guard     = in_solve && period_i.count >= COUNT_FRAME_W'(SW_GUARD_FIRST)
      && period_i.count < COUNT_FRAME_W'(SOLVE_FRAMES - 1);

  // values relative to their center
  value_vec_t [NUM_COEF_KINDS-1:0] active_value;
  value_vec_t [NUM_COEF_KINDS-1:0] shadow_value;

  always_comb begin
    for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
      active_value[KIND_OFFSET][chan] = value_t'(gen_q.coef[chan].offset);
      active_value[KIND_GAIN][chan] = value_t'({1'b0, gen_q.coef[chan].gain}) - value_t'(GAIN_ONE);
      active_value[KIND_SKEW][chan] = value_t'(gen_q.coef[chan].skew);
      shadow_value[KIND_OFFSET][chan] = value_t'(shadow_q[chan].offset);
      shadow_value[KIND_GAIN][chan] = value_t'({1'b0, shadow_q[chan].gain}) - value_t'(GAIN_ONE);
      shadow_value[KIND_SKEW][chan] = value_t'(shadow_q[chan].skew);
    end
  end

  // metric of the window
  logic    metric_ready;
  metric_t metric;

  sco_coef_metric u_metric (
      .clk_i,
      .rst_ni,
      .start_i (metric_start),
      .included_i,
      .snap_req_o,
      .snap_gnt_i,
      .snap_rsp_i,
      .ready_o (metric_ready),
      .metric_o(metric)
  );

  // step size shift from the acquisition count
  logic [SHIFT_W-1:0] mu_shift[NUM_COEF_KINDS];

  always_comb begin
    for (int kind = 0; kind < NUM_COEF_KINDS; kind++) begin
      logic [ACQ_W:0] count_plus;
      count_plus     = {1'b0, acq_q[kind]} + 1'b1;
      mu_shift[kind] = '0;
      for (int bit_index = 1; bit_index <= ACQ_W; bit_index++) begin
        if (count_plus[bit_index]) begin
          mu_shift[kind] = SHIFT_W'(bit_index);
        end
      end
      if (mu_shift[kind] > SHIFT_W'(cfg_i.mu_shift_max[kind])) begin
        mu_shift[kind] = SHIFT_W'(cfg_i.mu_shift_max[kind]);
      end
    end
  end

  // limiter sharing: a waiting shadow commit keeps the solver pass from starting, and its own
  // pass stops a solver pass, so its token never waits for the solver's limits
  typedef enum logic [1:0] {
    SW_IDLE,
    SW_RUN,
    SW_READY
  } sw_state_e;

  sw_state_e                       sw_state_q;
  logic                            solver_pass_q;
  logic                            solver_valid_q;

  logic       [NUM_COEF_KINDS-1:0] limit_busy;
  logic       [NUM_COEF_KINDS-1:0] limit_done;
  logic       [NUM_COEF_KINDS-1:0] limit_fit;
  logic       [NUM_COEF_KINDS-1:0] limit_changed;
  value_vec_t [NUM_COEF_KINDS-1:0] limit_result;
  logic       [NUM_COEF_KINDS-1:0] full_valid;
  chan_t      [NUM_COEF_KINDS-1:0] full_chan;
  full_t      [NUM_COEF_KINDS-1:0] full_delta;

  logic                            commit_waiting;
  logic                            commit_limits;
  logic                            spare_waiting;
  logic                            cancel_now;
  logic                            solver_start;
  logic                            sw_start;
  logic                            software_mode;

  assign cancel_now     = (sw_req_i.commit || sw_req_i.spare_commit) && !cancel_q
      && (frozen_i || (running_i && !running_q));
  assign commit_waiting = sw_req_i.commit && !cancel_q && !cancel_now;
  assign commit_limits = commit_waiting && !taken_q;
  assign spare_waiting = sw_req_i.spare_commit && !cancel_q && !cancel_now;
  assign solver_start = limits_start && running_i && proposal_i.done && !commit_limits;
  assign sw_start = commit_limits && (sw_state_q == SW_IDLE || decided_q);
  assign software_mode = !solver_start;

  logic [LIMIT_W-1:0] step_cfg[NUM_COEF_KINDS];
  logic [LIMIT_W-1:0] limit_cfg[NUM_COEF_KINDS];
  logic [SHIFT_W-1:0] frac_bits[NUM_COEF_KINDS];
  logic [$bits(cfg_i.restart_skew)-1:0] restart_cfg[NUM_COEF_KINDS];

  always_comb begin
    step_cfg[KIND_OFFSET]  = cfg_i.offset_step;
    step_cfg[KIND_GAIN]    = cfg_i.gain_step;
    step_cfg[KIND_SKEW]    = LIMIT_W'(cfg_i.skew_step);
    limit_cfg[KIND_OFFSET] = cfg_i.offset_limit;
    limit_cfg[KIND_GAIN]   = cfg_i.gain_limit;
    limit_cfg[KIND_SKEW]   = LIMIT_W'(cfg_i.skew_limit);
    frac_bits[KIND_OFFSET] = SHIFT_W'(OFFSET_FRAC);
    frac_bits[KIND_GAIN]   = SHIFT_W'(GAIN_RESID_FRAC);
    frac_bits[KIND_SKEW]   = SHIFT_W'(SKEW_RESID_FRAC);
    restart_cfg[KIND_OFFSET] = cfg_i.restart_offset;
    restart_cfg[KIND_GAIN] = cfg_i.restart_gain;
    restart_cfg[KIND_SKEW] = cfg_i.restart_skew;
  end

  // re-acquisition detectors, updated at the decision point from the first solver pass
  logic        [NUM_COEF_KINDS-1:0] detect_run;
  logic        [NUM_COEF_KINDS-1:0] detect_clear;
  logic        [NUM_COEF_KINDS-1:0] detect_update;
  logic        [NUM_COEF_KINDS-1:0] detect_exceed;
  detect_vec_t [NUM_COEF_KINDS-1:0] detect_value;
  logic        [NUM_COEF_KINDS-1:0] remainder_commit;
  logic        [NUM_COEF_KINDS-1:0] remainder_clear;

  for (genvar kind = 0; kind < NUM_COEF_KINDS; kind++) begin : g_limits
    localparam int unsigned RANGE = (kind == KIND_OFFSET) ? OFFSET_RANGE
        : (kind == KIND_GAIN) ? GAIN_RANGE : SKEW_RANGE;
    localparam int unsigned FRAC = (kind == KIND_OFFSET) ? OFFSET_FRAC
        : (kind == KIND_GAIN) ? GAIN_RESID_FRAC : SKEW_RESID_FRAC;

    sco_coef_limits #(
        .RANGE(RANGE),
        .FRAC (FRAC)
    ) u_limits (
        .clk_i,
        .rst_ni,
        .start_i     (solver_start || sw_start),
        .software_i  (software_mode),
        .shift_i     (software_mode ? '0 : frac_bits[kind] + mu_shift[kind]),
        .resid_i     (proposal_i.resid[kind]),
        .target_i    (shadow_value[kind]),
        .value_i     (active_value[kind]),
        .included_i  (~excluded_i),
        .step_i      (step_cfg[kind]),
        .limit_i     (limit_cfg[kind]),
        .commit_i    (remainder_commit[kind]),
        .clear_i     (remainder_clear[kind]),
        .busy_o      (limit_busy[kind]),
        .done_o      (limit_done[kind]),
        .fit_o       (limit_fit[kind]),
        .changed_o   (limit_changed[kind]),
        .result_o    (limit_result[kind]),
        .full_valid_o(full_valid[kind]),
        .full_chan_o (full_chan[kind]),
        .full_delta_o(full_delta[kind])
    );

    sco_coef_detect u_detect (
        .clk_i,
        .rst_ni,
        .start_i     (solver_start),
        .full_valid_i(full_valid[kind]),
        .full_chan_i (full_chan[kind]),
        .full_delta_i(full_delta[kind]),
        .shift_i     (cfg_i.restart_shift),
        .limit_i     (restart_cfg[kind]),
        .clear_i     (detect_clear[kind]),
        .update_i    (detect_update[kind]),
        .exceed_o    (detect_exceed[kind]),
        .value_o     (detect_value[kind])
    );
  end

  // limited bank: a kind that did not fit keeps its active values
  function automatic coef_bank_t limited_bank(input coef_bank_t active,
                                              input logic [NUM_COEF_KINDS-1:0] take,
                                              input value_vec_t [NUM_COEF_KINDS-1:0] result);
    coef_bank_t bank;
    bank = active;
    for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
      if (take[KIND_OFFSET]) begin
        bank[chan].offset = fine_t'(result[KIND_OFFSET][chan]);
      end
      if (take[KIND_GAIN]) begin
        bank[chan].gain = gain_t'(result[KIND_GAIN][chan] + value_t'(GAIN_ONE));
      end
      if (take[KIND_SKEW]) begin
        bank[chan].skew = skew_t'(result[KIND_SKEW][chan]);
      end
    end
    return bank;
  endfunction

  // table swap of one channel with the spare set
  function automatic tblmap_t swap_map(input tblmap_t map, input chan_t chan);
    tblmap_t swapped;
    swapped                  = map;
    swapped.set_of[chan]     = map.spare;
    swapped.spare            = map.set_of[chan];
    swapped.valid[map.spare] = 1'b1;
    return swapped;
  endfunction

  function automatic tblmap_t retire_map(input tblmap_t map, input logic [NUM_CHANNELS-1:0] retire);
    tblmap_t retired;
    retired = map;
    for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
      if (retire[chan]) begin
        retired.valid[map.set_of[chan]] = 1'b0;
      end
    end
    return retired;
  endfunction

  function automatic count4_t count_up(input count4_t count);
    return (count == count4_t'(COUNT_SAT)) ? count : count + 1'b1;
  endfunction

  // decision point inputs, as they are in cycle d - 1
  logic                      window_valid;
  logic [  NUM_CHANNELS-1:0] retire_now;
  logic                      retire_any;
  logic                      exclusion_changed;
  logic [NUM_COEF_KINDS-1:0] kind_live;
  logic [NUM_COEF_KINDS-1:0] kind_take;
  logic [NUM_COEF_KINDS-1:0] kind_fine;
  logic                      has_proposal;
  logic                      degraded_now;
  logic [NUM_COEF_KINDS-1:0] degraded_hold;
  logic [NUM_COEF_KINDS-1:0] detect_idle;

  assign window_valid      = verdict_i.done && verdict_i.valid;
  assign retire_now        = retire_q | parity_chan_i;
  assign retire_any        = |retire_now;
  assign exclusion_changed = exc_changed_q || excluded_i != excluded_q;

  // gain and skew of the 4-way build hold while a channel is excluded, or when the window left
  // a slot out, because the mask can change after the window's estimates were made
  logic [NUM_CHANNELS-1:0] window_included_q;

  assign degraded_now = DEGRADED_BUILD && (excluded_i != '0 || window_included_q != '1);

  // a fine commit whose check has not failed yet is checked once more
  logic repeat_check;

  assign repeat_check = check_q.fine && !check_q.failed;

  always_comb begin
    degraded_hold            = '0;
    degraded_hold[KIND_GAIN] = degraded_now && cfg_i.kind_en[KIND_GAIN];
    degraded_hold[KIND_SKEW] = degraded_now && cfg_i.kind_en[KIND_SKEW];
    for (int kind = 0; kind < NUM_COEF_KINDS; kind++) begin
      kind_live[kind] = cfg_i.kind_en[kind] && !proposal_i.held[kind] && !degraded_hold[kind]
          && solver_valid_q && !commit_limits;
      kind_take[kind] = kind_live[kind] && limit_fit[kind] && limit_changed[kind];
      kind_fine[kind] = !kind_take[kind] || kind == int'(KIND_OFFSET)
          || limit_shift_q[kind] >= SHIFT_W'(cfg_i.check_shift);
      detect_run[kind] = limit_shift_q[kind] > SHIFT_W'(cfg_i.restart_shift);
      detect_idle[kind] = mu_shift[kind] <= SHIFT_W'(cfg_i.restart_shift);
    end
    has_proposal = |kind_take;
  end

  // software token
  logic bypass_change;
  logic sw_change;
  logic sw_blocked;
  logic sw_issue;

  assign bypass_change = ctrl_i.bypass != gen_q.bypass;
  assign sw_change = bypass_change || sw_req_i.map_apply || commit_waiting || spare_waiting;
  assign sw_blocked = commit_waiting && (sw_state_q != SW_READY || sw_start || period_i.decision);
  assign sw_issue      = sw_change && !sw_blocked && !token_q && flight_q <= FLIGHT_W'(1)
      && !sw_guard && !decide;

  // next state
  generation_t                      gen_d;
  coef_bank_t                       lastgood_d;
  tblmap_t                          lastgood_map_d;
  check_t                           check_d;
  count4_t                          rollbacks_d;
  count4_t     [NUM_COEF_KINDS-1:0] bounds_d;
  logic        [NUM_COEF_KINDS-1:0] held_d;
  acq_t        [NUM_COEF_KINDS-1:0] acq_d;
  logic                             degraded_d;
  logic        [NUM_COEF_KINDS-1:0] degraded_held_d;
  logic                             last_table_d;
  logic                             swap_lock_d;
  logic                             hold_load;
  logic                             shadow_load;
  logic                             token_d;
  logic                             base_valid_d;
  coef_event_t                      event_d;
  logic                             swap_confirm_d;
  chan_t                            swap_chan_d;

  always_comb begin
    logic rollback;
    logic retire;
    logic confirm;
    logic evaluate;

    gen_d           = gen_q;
    lastgood_d      = lastgood_q;
    lastgood_map_d  = lastgood_map_q;
    check_d         = check_q;
    rollbacks_d     = rollbacks_q;
    bounds_d        = bounds_q;
    held_d          = held_q;
    acq_d           = acq_q;
    degraded_d      = degraded_q;
    degraded_held_d = degraded_held_q;
    detect_update   = '0;
    last_table_d    = last_table_q;
    swap_lock_d     = swap_lock_q;
    hold_load       = 1'b0;
    shadow_load     = 1'b0;
    token_d         = 1'b0;
    base_valid_d    = base_valid_q && !token_q;
    event_d         = '0;
    swap_confirm_d  = 1'b0;
    swap_chan_d     = check_q.chan;
    rollback        = 1'b0;
    retire          = 1'b0;
    confirm         = 1'b0;
    evaluate        = 1'b0;

    if (decide) begin
      event_d.decision = 1'b1;

      // held kinds
      if (window_valid && proposal_i.done) begin
        for (int kind = 0; kind < NUM_COEF_KINDS; kind++) begin
          held_d[kind] = cfg_i.kind_en[kind] && proposal_i.held[kind];
        end
        event_d.kind_hold = held_d & ~held_q;
      end

      // degraded hold, from the exclusion mask of this cycle
      degraded_d            = degraded_now;
      degraded_held_d       = degraded_hold;
      event_d.kind_degraded = degraded_hold & ~degraded_held_q;

      // rows 1 to 6
      if (check_q.pending && (frozen_i || retire_any || exclusion_changed)) begin
        event_d.row           = frozen_i ? 4'd1 : 4'd2;
        rollback              = 1'b1;
        retire                = 1'b1;
        event_d.rollback_code = LOG_ROLLBACK_CANCEL;
      end else if (retire_any) begin
        event_d.row = 4'd3;
        retire      = 1'b1;
      end else if (check_q.pending && window_valid && worse_q && repeat_check) begin
        event_d.row          = 4'd4;
        event_d.check_repeat = 1'b1;
        check_d.failed       = 1'b1;
      end else if (check_q.pending && window_valid && worse_q) begin
        event_d.row = 4'd4;
        rollback = 1'b1;
        event_d.rollback_code = LOG_ROLLBACK_METRIC;
        rollbacks_d = count_up(rollbacks_q);
        event_d.fault_rollbacks = rollbacks_d == cfg_i.fault_rollbacks
            && rollbacks_q != cfg_i.fault_rollbacks;
      end else if (check_q.pending && window_valid) begin
        confirm  = 1'b1;
        evaluate = 1'b1;
      end else if (check_q.pending) begin
        event_d.row = 4'd6;
        check_d.age = check_q.age + 1'b1;
        if (check_d.age == 3'(CHECK_TIMEOUT)) begin
          rollback              = 1'b1;
          event_d.rollback_code = LOG_ROLLBACK_TIMEOUT;
        end
      end else begin
        evaluate = 1'b1;
      end

      if (confirm) begin
        event_d.confirm = 1'b1;
        lastgood_d      = gen_q.coef;
        lastgood_map_d  = gen_q.tblmap;
        check_d         = '0;
        rollbacks_d     = '0;
        swap_lock_d     = 1'b0;
        swap_confirm_d  = check_q.table_swap;
        if (check_q.solver) begin
          for (int kind = 0; kind < NUM_COEF_KINDS; kind++) begin
            if (check_q.changed[kind] && acq_q[kind] != acq_t'(ACQ_MAX)) begin
              acq_d[kind] = acq_q[kind] + 1'b1;
            end
          end
        end
      end

      if (rollback) begin
        event_d.action        = ACTION_ROLLBACK;
        event_d.rollback      = 1'b1;
        event_d.rollback_chan = check_q.table_swap ? check_q.chan : '0;
        token_d               = 1'b1;
        gen_d.coef            = lastgood_q;
        gen_d.tblmap          = lastgood_map_q;
        check_d               = '0;
        if (check_q.table_swap) begin
          swap_lock_d = 1'b0;
          hold_load   = 1'b1;
        end
      end

      // a retire is not checked, so last-good loses the table too
      if (retire) begin
        if (!rollback) begin
          event_d.action = ACTION_RETIRE;
        end
        event_d.retire = retire_now;
        token_d        = 1'b1;
        gen_d.tblmap   = retire_map(gen_d.tblmap, retire_now);
        lastgood_map_d = retire_map(lastgood_map_q, retire_now);
      end

      // rows 7 to 10
      if (evaluate) begin
        if (frozen_i || !running_i || !window_valid) begin
          event_d.row = 4'd7;
        end else begin
          detect_update = kind_live & detect_run;
          for (int kind = 0; kind < NUM_COEF_KINDS; kind++) begin
            if (kind_live[kind]) begin
              if (limit_fit[kind]) begin
                bounds_d[kind] = '0;
              end else begin
                event_d.bound_hit[kind] = 1'b1;
                bounds_d[kind]          = count_up(bounds_q[kind]);
              end
            end
          end
          for (int kind = NUM_COEF_KINDS - 1; kind >= 0; kind--) begin
            if (event_d.bound_hit[kind] && bounds_d[kind] == cfg_i.fault_bounds
                && bounds_q[kind] != cfg_i.fault_bounds) begin
              event_d.fault_bound      = 1'b1;
              event_d.fault_bound_kind = 2'(kind);
            end
          end

          if (table_ready_i && (!last_table_q || !has_proposal)) begin
            event_d.row        = 4'd8;
            event_d.action     = ACTION_TABLE;
            token_d            = 1'b1;
            gen_d.tblmap       = swap_map(gen_q.tblmap, table_chan_i);
            last_table_d       = 1'b1;
            swap_lock_d        = 1'b1;
            check_d            = '0;
            check_d.pending    = 1'b1;
            check_d.table_swap = 1'b1;
            check_d.chan       = table_chan_i;
            check_d.solver     = 1'b1;
            check_d.baseline   = metric;
          end else if (has_proposal) begin
            event_d.row      = 4'd9;
            event_d.action   = ACTION_COMMIT;
            token_d          = 1'b1;
            gen_d.coef       = limited_bank(gen_q.coef, kind_take, limit_result);
            shadow_load      = 1'b1;
            last_table_d     = 1'b0;
            check_d          = '0;
            check_d.pending  = 1'b1;
            check_d.solver   = 1'b1;
            check_d.fine     = &kind_fine;
            check_d.changed  = kind_take;
            check_d.baseline = metric;
          end else begin
            event_d.row = 4'd10;
          end
        end
      end

      // restarts follow the decision point's own action
      event_d.restart = detect_update & detect_exceed;
      for (int kind = 0; kind < NUM_COEF_KINDS; kind++) begin
        if (event_d.restart[kind]) begin
          acq_d[kind] = '0;
        end
      end

      event_d.token = token_d;
      base_valid_d  = window_valid && metric_ready && !accum_token_q && !token_d;

    end else if (sw_issue) begin
      token_d          = 1'b1;
      event_d.token    = 1'b1;
      event_d.token_sw = 1'b1;
      event_d.action   = ACTION_SOFTWARE;
      gen_d.bypass     = ctrl_i.bypass;
      if (sw_req_i.map_apply) begin
        gen_d.lanemap = sw_req_i.map;
      end
      if (commit_waiting) begin
        gen_d.coef   = limited_bank(gen_q.coef, limit_fit, limit_result);
        last_table_d = 1'b0;
      end
      if (spare_waiting) begin
        gen_d.tblmap = swap_map(gen_q.tblmap, sw_req_i.spare_chan);
        last_table_d = 1'b1;
      end
      base_valid_d = 1'b0;

      // a software commit replaces a check still pending, and without a valid baseline window
      // it is confirmed at its token
      if (commit_waiting || spare_waiting) begin
        lastgood_d     = gen_q.coef;
        lastgood_map_d = gen_q.tblmap;
        if (base_valid_q) begin
          check_d            = '0;
          check_d.pending    = 1'b1;
          check_d.table_swap = spare_waiting;
          check_d.chan       = spare_waiting ? sw_req_i.spare_chan : '0;
          check_d.baseline   = base_metric_q;
          swap_lock_d        = spare_waiting;
        end else begin
          event_d.confirm = 1'b1;
          lastgood_d      = gen_d.coef;
          lastgood_map_d  = gen_d.tblmap;
          check_d         = '0;
          rollbacks_d     = '0;
          swap_lock_d     = 1'b0;
          hold_load       = spare_waiting;
          swap_confirm_d  = spare_waiting;
          swap_chan_d     = sw_req_i.spare_chan;
        end
      end
    end

    // adaptation starts to run
    if (running_i && !running_q) begin
      acq_d = '0;
    end
  end

  // a detector is zero while its kind runs at a step size shift of at most RESTART_SHIFT
  assign detect_clear = detect_idle | event_d.restart | {NUM_COEF_KINDS{running_i && !running_q}};

  // remainders follow the fitting limits at rows 9 and 10, and clear with a rollback, a software
  // commit, a restart and an adaptation start
  logic software_commit;

  assign software_commit = sw_issue && !decide && (commit_waiting || spare_waiting);

  always_comb begin
    for (int kind = 0; kind < NUM_COEF_KINDS; kind++) begin
      remainder_commit[kind] = decide && event_d.row inside {4'd9, 4'd10} && kind_live[kind]
          && limit_fit[kind] && !event_d.restart[kind];
    end
  end

  assign remainder_clear = event_d.restart | {NUM_COEF_KINDS{
      (running_i && !running_q) || (decide && event_d.rollback) || software_commit}};

  // sequential state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_q             <= generation_reset();
      lastgood_q        <= generation_reset().coef;
      lastgood_map_q    <= tblmap_reset();
      check_q           <= '0;
      rollbacks_q       <= '0;
      bounds_q          <= '0;
      held_q            <= '0;
      acq_q             <= '0;
      degraded_q        <= 1'b0;
      degraded_held_q   <= '0;
      window_included_q <= '1;
      limit_shift_q     <= '{default: '0};
      last_table_q      <= 1'b0;
      retire_q          <= '0;
      excluded_q        <= '0;
      exc_changed_q     <= 1'b0;
      running_q         <= 1'b0;
      token_q           <= 1'b0;
      flight_q          <= '0;
      swap_lock_q       <= 1'b0;
      hold_q            <= '0;
      base_valid_q      <= 1'b0;
      base_metric_q     <= '0;
      accum_token_q     <= 1'b0;
      worse_q           <= 1'b0;
      threshold_q       <= '0;
      taken_q           <= 1'b0;
      cancel_q          <= 1'b0;
      decided_q         <= 1'b0;
      event_q           <= '0;
      sw_commit_q       <= 1'b0;
      swap_confirm_q    <= 1'b0;
      swap_chan_q       <= '0;
      sw_state_q        <= SW_IDLE;
      solver_pass_q     <= 1'b0;
      solver_valid_q    <= 1'b0;
    end else begin
      gen_q           <= gen_d;
      lastgood_q      <= lastgood_d;
      lastgood_map_q  <= lastgood_map_d;
      check_q         <= check_d;
      rollbacks_q     <= rollbacks_d;
      bounds_q        <= bounds_d;
      held_q          <= held_d;
      acq_q           <= acq_d;
      degraded_q      <= degraded_d;
      degraded_held_q <= degraded_held_d;
      last_table_q    <= last_table_d;

      // included slots of the window, as the window program takes them
      if (metric_start) begin
        window_included_q <= included_i;
      end

      // step size shifts of the solver's limits, for the detectors and the fine commit
      if (limits_start) begin
        limit_shift_q <= mu_shift;
      end
      swap_lock_q    <= swap_lock_d;
      token_q        <= token_d;
      base_valid_q   <= base_valid_d;
      event_q        <= event_d;
      taken_q        <= sw_issue && !decide;
      sw_commit_q    <= software_commit;
      swap_confirm_q <= swap_confirm_d;
      swap_chan_q    <= swap_chan_d;
      cancel_q       <= cancel_now;
      decided_q      <= period_i.decision;
      running_q      <= running_i;
      excluded_q     <= excluded_i;

      // retire requests since the previous decision point
      retire_q       <= decide ? '0 : retire_q | parity_chan_i;

      // exclusion changes since the commit under check
      if (token_d && check_d.pending) begin
        exc_changed_q <= 1'b0;
      end else if (excluded_i != excluded_q) begin
        exc_changed_q <= 1'b1;
      end

      if (token_q) begin
        flight_q <= FLIGHT_W'(SW_TOKEN_GUARD);
      end else if (flight_q != '0) begin
        flight_q <= flight_q - 1'b1;
      end

      if (hold_load) begin
        hold_q <= HOLD_W'(SPARE_HOLD_CYCLES);
      end else if (hold_q != '0) begin
        hold_q <= hold_q - 1'b1;
      end

      // software commit baseline
      if (decide) begin
        base_metric_q <= metric;
      end
      if (period_i.window_last) begin
        accum_token_q <= 1'b0;
      end else if (token_q) begin
        accum_token_q <= 1'b1;
      end

      // failing check, two stages ahead of the decision
      threshold_q <= THRESHOLD_W'(check_q.baseline) + THRESHOLD_W'(check_q.baseline >> cfg_i.metric_margin)
          + THRESHOLD_W'(cfg_i.metric_floor);
      worse_q <= THRESHOLD_W'(metric) > threshold_q;

      // limiter owner
      if (solver_start) begin
        solver_pass_q <= 1'b1;
      end else if (sw_start) begin
        solver_pass_q <= 1'b0;
        sw_state_q    <= SW_RUN;
      end else if (sw_state_q == SW_RUN && limit_done == '1) begin
        sw_state_q <= SW_READY;
      end
      if (!commit_waiting || (sw_issue && !decide)) begin
        sw_state_q <= SW_IDLE;
      end
      solver_valid_q <= solver_pass_q && limit_done == '1 && !sw_start && !decide;
      if (decide) begin
        solver_pass_q <= 1'b0;
      end
    end
  end

  // shadow bank, written by software, and by the solver with every coefficient commit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= generation_reset().coef;
    end else if (shadow_load) begin
      shadow_q <= gen_d.coef;
    end else if (shadow_wr_i.valid) begin
      case (shadow_wr_i.kind)
        KIND_OFFSET: shadow_q[shadow_wr_i.chan].offset <= fine_t'(shadow_wr_i.value[FINE_W-1:0]);
        KIND_GAIN: shadow_q[shadow_wr_i.chan].gain <= gain_t'(shadow_wr_i.value[GAIN_W-1:0]);
        KIND_SKEW: shadow_q[shadow_wr_i.chan].skew <= skew_t'(shadow_wr_i.value[SKEW_W-1:0]);
        default: ;
      endcase
    end
  end

  // outputs
  assign token_o         = token_q;
  assign pending_o       = gen_q;
  assign sw_taken_o      = taken_q;
  assign sw_cancel_o     = cancel_q;
  assign spare_lock_o    = swap_lock_q || hold_q != '0 || spare_waiting;
  assign shadow_o        = shadow_q;
  assign active_o        = gen_q.coef;
  assign lastgood_o      = lastgood_q;
  assign event_o         = event_q;
  assign check_pending_o = check_q.pending;
  assign check_swap_o    = check_q.pending && check_q.table_swap;
  assign check_chan_o    = check_q.chan;
  assign token_flight_o  = token_q || flight_q != '0;
  assign token_wait_o    = sw_change;
  assign sw_commit_o     = sw_commit_q;
  assign swap_confirm_o  = swap_confirm_q;
  assign swap_chan_o     = swap_chan_q;
  assign degraded_o      = degraded_q;

  `SCO_ASSERT(token_spacing_a, token_q |-> flight_q == '0)
  `SCO_ASSERT(pending_stable_a, !token_q && token_flight_o |-> $stable(gen_q))
  `SCO_ASSERT(metric_budget_a,
              in_solve && period_i.count == COUNT_FRAME_W'(METRIC_BUDGET - 1) |-> metric_ready)
  `SCO_ASSERT(limits_budget_a, decide && solver_pass_q |-> limit_done == '1)
  `SCO_ASSERT(one_commit_request_a, !(sw_req_i.commit && sw_req_i.spare_commit))
  `SCO_ASSERT(sw_limits_ended_a, sw_state_q == SW_READY |-> limit_busy == '0)
  `SCO_ASSERT(solver_after_commit_a, solver_pass_q |-> !$past(commit_limits))
  `SCO_ASSERT_KNOWN(token_known_a, token_o)
  `SCO_ASSERT_KNOWN(event_known_a, event_o)

  // degraded hold and repeated check
  logic degraded_quiet;
  logic repeat_commit;

  assign degraded_quiet = ((kind_take | event_d.bound_hit | detect_update) & degraded_hold) == '0;
  assign repeat_commit  = event_d.action inside {ACTION_COMMIT, ACTION_TABLE};

  `SCO_ASSERT(repeat_no_commit_a, decide && check_q.failed && !event_d.confirm |-> !repeat_commit)
  `SCO_ASSERT(repeat_fine_only_a, check_q.failed |-> check_q.pending && check_q.fine)
  `SCO_ASSERT(repeat_no_token_a, event_q.check_repeat |-> check_q.pending && !token_q)
  `SCO_ASSERT(repeat_baseline_a, event_q.check_repeat |-> $stable(check_q.baseline))
  `SCO_ASSERT(degraded_build_a, !degraded_q || DEGRADED_BUILD)
  `SCO_ASSERT(degraded_held_a,
              degraded_held_q != '0 |-> degraded_q && !degraded_held_q[KIND_OFFSET])
  `SCO_ASSERT(degraded_follows_mask_a, decide |-> degraded_d == degraded_now)
  `SCO_ASSERT(degraded_holds_a, decide |-> degraded_quiet)
  `SCO_ASSERT(restart_on_update_a, (event_d.restart & ~detect_update) == '0)

  for (genvar kind = 0; kind < NUM_COEF_KINDS; kind++) begin : g_detect_checks
    `SCO_ASSERT(detect_idle_a, detect_idle[kind] |=> detect_value[kind] == '0)
    `SCO_ASSERT(restart_clears_a,
                event_q.restart[kind] |-> acq_q[kind] == '0 && detect_value[kind] == '0)
  end

  `SCO_COVER(restart_c, event_q.restart != '0)
  `SCO_COVER(repeat_c, event_q.check_repeat)
  `SCO_COVER(repeat_confirm_c, decide && check_q.failed && event_d.confirm)
  `SCO_COVER(
      repeat_rollback_c,
      decide && check_q.failed && event_d.rollback && event_d.rollback_code == LOG_ROLLBACK_METRIC)
  `SCO_COVER(degraded_enter_c, event_q.kind_degraded != '0)
  `SCO_COVER(degraded_exit_c, decide && !degraded_now && degraded_q)
  `SCO_COVER(degraded_window_c, decide && degraded_now && excluded_i == '0)
  `SCO_COVER(cancel_retire_c, event_q.decision && event_q.row == 4'd2 && event_q.retire != '0)
  `SCO_COVER(confirm_commit_c,
             event_q.decision && event_q.confirm && event_q.action == ACTION_COMMIT)
  `SCO_COVER(timeout_c, event_q.rollback && event_q.rollback_code == LOG_ROLLBACK_TIMEOUT)
  `SCO_COVER(commit_over_check_c, sw_issue && (commit_waiting || spare_waiting) && check_q.pending)

  `SCO_COVER(
      sw_token_delayed_c,
      sw_change && !sw_blocked && !token_q && flight_q <= FLIGHT_W'(1) && (sw_guard || decide))

endmodule
