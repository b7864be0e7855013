module tb_coef;
  import sco_pkg::*;

  localparam int unsigned M = NUM_CHANNELS;
  localparam int unsigned ACCUM_FRAMES = 16;
  localparam int unsigned SOLVE_LAST = SOLVE_FRAMES - 1;
  localparam int unsigned LIMITS_CYCLE = 3584;
  localparam int unsigned METRIC_CYCLE = 128;
  localparam int unsigned VERDICT_CYCLE = 600;
  localparam int unsigned PROPOSAL_CYCLE = 2000;
  localparam int unsigned LOCK_HOLD = 32;
  localparam int unsigned SAT = 15;
  localparam longint OFFSET_MAX = (longint'(1) << (FINE_W - 1)) - 1;
  localparam longint WATCHDOG_CYCLES = 64'd20_000_000;
  localparam int ACQ_SAT = 65535;
  localparam longint FULL_MAX = 32767;
  localparam longint DETECT_BOUND = longint'(1) << 22;

  // a shadow commit waits for its limits, 11M + 206 cycles after the request appears
  localparam longint SHADOW_LIMITS_CYCLES = 11 * M + 206;

  typedef longint vec_t[M];

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #5 clk_i = ~clk_i;

  // unit under test
  period_t             period_i;
  cal_cfg_t            cfg_i;
  ctrl_t               ctrl_i;
  logic                running_i;
  logic                frozen_i;
  logic        [M-1:0] included_i;
  logic        [M-1:0] excluded_i;
  proposal_t           proposal_i;
  verdict_t            verdict_i;
  logic        [M-1:0] parity_chan_i;
  logic                table_ready_i;
  chan_t               table_chan_i;
  sw_req_t             sw_req_i;
  shadow_wr_t          shadow_wr_i;
  logic                sw_taken_o;
  logic                sw_cancel_o;
  stats_req_t          snap_req_o;
  logic                snap_gnt_i;
  stats_rsp_t          snap_rsp_i;
  logic                token_o;
  generation_t         pending_o;
  logic                spare_lock_o;
  coef_bank_t          shadow_o;
  coef_bank_t          active_o;
  coef_bank_t          lastgood_o;
  coef_event_t         event_o;
  logic                check_pending_o;
  logic                token_flight_o;
  logic                token_wait_o;
  logic                degraded_o;

  sco_coef dut (
      .clk_i,
      .rst_ni,
      .period_i,
      .cfg_i,
      .ctrl_i,
      .running_i,
      .frozen_i,
      .included_i,
      .excluded_i,
      .proposal_i,
      .verdict_i,
      .parity_chan_i,
      .table_ready_i,
      .table_chan_i,
      .sw_req_i,
      .shadow_wr_i,
      .sw_taken_o,
      .sw_cancel_o,
      .snap_req_o,
      .snap_gnt_i,
      .snap_rsp_i,
      .token_o,
      .pending_o,
      .spare_lock_o,
      .shadow_o,
      .active_o,
      .lastgood_o,
      .event_o,
      .check_pending_o,
      .token_flight_o,
      .token_wait_o,
      .check_swap_o  (),
      .check_chan_o  (),
      .sw_commit_o   (),
      .swap_confirm_o(),
      .swap_chan_o   (),
      .degraded_o
  );

  // period sequencer, checked on its own
  logic     tap_valid_i;
  logic     ahead_valid_i;
  logic     [HIST_LEAD-1:0] ahead_pipe;
  cal_cfg_t seq_cfg_i;
  cal_cfg_t seq_cfg_o;
  period_t  seq_period_o;

  sco_period seq (
      .clk_i,
      .rst_ni,
      .tap_valid_i,
      .ahead_valid_i,
      .cfg_i        (seq_cfg_i),
      .cfg_o        (seq_cfg_o),
      .period_o     (seq_period_o),
      .ahead_accum_o()
  );

  // random source, xorshift so that every simulator draws the same numbers
  int unsigned rng_state;

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int unsigned below(int unsigned limit);
    return (limit == 0) ? 0 : rand32() % limit;
  endfunction

  function automatic bit chance(int unsigned percent);
    return below(100) < percent;
  endfunction

  function automatic longint rand_signed(longint magnitude);
    longint value;
    value = longint'({rand32(), rand32()} & 64'h7fff_ffff_ffff_ffff) % (magnitude + 1);
    return chance(50) ? -value : value;
  endfunction

  // results
  int unsigned passed;
  int unsigned failed;
  longint cycle;
  string test_name;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("FAIL %s cycle %0d: %s", test_name, cycle, what);
      end
    end
  endfunction

  // arithmetic of the specification
  function automatic longint floor_div(longint a, longint b);
    longint q;
    q = a / b;
    if (a % b != 0 && a < 0) begin
      q -= 1;
    end
    return q;
  endfunction

  function automatic longint rnd(longint v, int k);
    return (k == 0) ? v : (v + (longint'(1) <<< (k - 1))) >>> k;
  endfunction

  // rounding shift of the remainder steps, a negative shift is a left shift
  function automatic longint rnd_signed(longint v, int k);
    return (k < 0) ? v <<< -k : rnd(v, k);
  endfunction

  function automatic longint abs64(longint v);
    return v < 0 ? -v : v;
  endfunction

  // the limits of one kind, values relative to the center, with the remainders carried in
  function automatic void ref_limits(input vec_t resid, input vec_t value, input bit [M-1:0] incl,
                                     input int shift, input longint step, input longint limit,
                                     input vec_t remainder, output bit fit, output bit changed,
                                     output vec_t result, output vec_t remainder_out);
    /* verilator no_inline_task */
    longint sum;
    longint mean;
    int count;
    int low;
    vec_t delta;
    vec_t x;
    sum   = 0;
    count = 0;
    low   = -1;
    for (int c = 0; c < M; c++) begin
      result[c] = value[c];
      remainder_out[c] = remainder[c];
      if (incl[c]) begin
        sum += resid[c];
        count++;
        if (low < 0) low = c;
      end
    end
    fit     = 1'b0;
    changed = 1'b0;
    mean    = (count == 0) ? 0 : floor_div(sum, count);
    for (int h = 0; h <= HALVINGS_MAX; h++) begin
      longint total;
      longint x_sum;
      longint x_mean;
      bit ok;
      total = 0;
      x_sum = 0;
      for (int c = 0; c < M; c++) begin
        x[c] = incl[c] ? rnd_signed(resid[c] - mean, shift + h - 16) + remainder[c] : 0;
        x_sum += x[c];
      end
      x_mean = (count == 0) ? 0 : floor_div(x_sum, count);
      for (int c = 0; c < M; c++) begin
        if (incl[c]) x[c] -= x_mean;
        delta[c] = incl[c] ? rnd(x[c], 16) : 0;
        total += delta[c];
      end
      if (low >= 0) delta[low] -= total;
      ok = 1'b1;
      for (int c = 0; c < M; c++) begin
        if (incl[c] && (abs64(delta[c]) > step || abs64(value[c] + delta[c]) > limit)) ok = 1'b0;
      end
      if (ok) begin
        fit = 1'b1;
        for (int c = 0; c < M; c++) begin
          result[c] = value[c] + delta[c];
          if (delta[c] != 0) changed = 1'b1;
          if (incl[c]) remainder_out[c] = x[c] - delta[c] * 65536;
        end
        return;
      end
    end
  endfunction

  // full-step updates of the detectors, from the mean-removed residual
  function automatic void ref_full(input vec_t resid, input bit [M-1:0] incl, input int frac,
                                   output vec_t full);
    /* verilator no_inline_task */
    longint sum;
    longint mean;
    int count;
    sum   = 0;
    count = 0;
    for (int c = 0; c < M; c++) begin
      if (incl[c]) begin
        sum += resid[c];
        count++;
      end
    end
    mean = (count == 0) ? 0 : floor_div(sum, count);
    for (int c = 0; c < M; c++) begin
      full[c] = incl[c] ? rnd(resid[c] - mean, frac) : 0;
      if (full[c] > FULL_MAX) full[c] = FULL_MAX;
      if (full[c] < -FULL_MAX) full[c] = -FULL_MAX;
    end
  endfunction


  // residual-spread metric
  function automatic longint ref_metric(input longint energy[M], input bit [M-1:0] incl);
    /* verilator no_inline_task */
    logic [127:0] total;
    logic [127:0] dev;
    logic signed [127:0] diff;
    int n;
    total = 0;
    dev   = 0;
    n     = 0;
    for (int s = 0; s < M; s++) begin
      if (incl[s] && incl[(s+M-1)%M]) begin
        n++;
        total += 128'(energy[s]);
      end
    end
    if (total == 0) return 0;
    for (int s = 0; s < M; s++) begin
      if (incl[s] && incl[(s+M-1)%M]) begin
        diff = $signed(128'(n) * 128'(energy[s])) - $signed(total);
        dev += 128'(diff < 0 ? -diff : diff);
      end
    end
    return longint'((dev << 16) / (128'(n) * total));
  endfunction

  // bank access relative to the center
  function automatic longint get_value(coef_bank_t bank, int kind, int c);
    case (kind)
      0: return longint'(bank[c].offset);
      1: return longint'({1'b0, bank[c].gain}) - 131072;
      default: return longint'(bank[c].skew);
    endcase
  endfunction

  function automatic void set_value(inout coef_bank_t bank, input int kind, input int c,
                                    input longint v);
    case (kind)
      0: bank[c].offset = fine_t'(v);
      1: bank[c].gain = gain_t'(v + 131072);
      default: bank[c].skew = skew_t'(v);
    endcase
  endfunction

  function automatic int frac_bits(int kind);
    return (kind == 0) ? 20 - CODE_WIDTH : (kind == 1) ? 20 : 4;
  endfunction

  function automatic longint kind_step(cal_cfg_t cfg, int kind);
    return (kind == 0) ? cfg.offset_step : (kind == 1) ? cfg.gain_step : cfg.skew_step;
  endfunction

  function automatic longint kind_limit(cal_cfg_t cfg, int kind);
    return (kind == 0) ? cfg.offset_limit : (kind == 1) ? cfg.gain_limit : cfg.skew_limit;
  endfunction

  function automatic longint kind_restart(cal_cfg_t cfg, int kind);
    return (kind == 0) ? cfg.restart_offset : (kind == 1) ? cfg.restart_gain : cfg.restart_skew;
  endfunction

  function automatic int step_shift(int count, int shift_max);
    int u;
    u = 0;
    while ((count + 1) >> (u + 1) != 0) u++;
    return (u > shift_max) ? shift_max : u;
  endfunction

  function automatic tblmap_t ref_swap(tblmap_t map, int chan);
    tblmap_t swapped;
    swapped = map;
    swapped.set_of[chan] = map.spare;
    swapped.spare = map.set_of[chan];
    swapped.valid[map.spare] = 1'b1;
    return swapped;
  endfunction

  function automatic tblmap_t ref_retire(tblmap_t map, logic [M-1:0] retire);
    tblmap_t retired;
    retired = map;
    for (int c = 0; c < M; c++) begin
      if (retire[c]) retired.valid[map.set_of[c]] = 1'b0;
    end
    return retired;
  endfunction

  function automatic int sat_up(int count);
    return (count >= SAT) ? SAT : count + 1;
  endfunction

  // test knobs
  int unsigned         k_valid;
  int unsigned         k_running;
  int unsigned         k_frozen;
  int unsigned         k_done;
  int unsigned         k_held;
  int unsigned         k_parity;
  int unsigned         k_exclude;
  int unsigned         k_table;
  int unsigned         k_always_better;
  int unsigned         k_limit_stress;
  int unsigned         k_wide;
  int unsigned         k_software;
  int unsigned         k_streak;
  int unsigned         k_over_check;
  int unsigned         k_stop;
  int unsigned         k_fine;
  int unsigned         sw_over_check;
  int unsigned         late_commits;
  int unsigned         late_resumes;
  int                  s_streak;
  bit                  s_wide;
  bit                  s_repeat;
  bit                  taken_seen;

  // reference state
  generation_t         r_gen;
  coef_bank_t          r_lastgood;
  tblmap_t             r_lastgood_map;
  bit                  r_pending;
  bit                  r_table;
  int                  r_chan;
  bit                  r_solver;
  bit          [  2:0] r_changed;
  longint              r_baseline;
  int                  r_age;
  int                  r_rollbacks;
  int                  r_bounds        [3];
  bit          [  2:0] r_held;
  int                  r_acq           [3];
  bit                  r_fine;
  bit                  r_failed;
  longint              r_detect        [3][M];
  bit                  r_degraded;
  bit          [  2:0] r_degraded_held;
  logic        [M-1:0] r_window_incl;
  vec_t                r_remainder     [3];
  bit                  r_last_table;
  logic        [M-1:0] r_retire;
  bit                  r_exc_changed;
  logic        [M-1:0] r_exc_prev;
  bit                  r_running_prev;
  bit                  r_swap_lock;
  int                  r_hold;

  coef_bank_t          r_shadow;
  bit                  r_token_now;
  bit                  r_cancel_q;
  longint              r_commit_since;
  logic        [M-1:0] r_commit_incl;
  longint              r_last_token;
  bit                  r_base_valid;
  longint              r_base_metric;
  bit                  r_accum_token;

  // expectations for the next cycle, and for this cycle's combinational outputs
  bit                  e_token;
  coef_event_t         e_event;
  bit                  e_taken;
  bit                  e_cancel;
  bit                  e_lock_now;

  // per-period work of the reference
  longint              p_metric;
  bit                  p_limits_ran;
  bit          [  2:0] p_fit;
  bit          [  2:0] p_changed;
  vec_t                p_result        [3];
  vec_t                p_full          [3];
  vec_t                p_remainder     [3];
  int                  p_shift         [3];

  // stimulus of one period
  longint              energy          [M];
  vec_t                resid           [3];
  int                  s_parity_cycle;
  logic        [M-1:0] s_parity_mask;
  int                  s_exclude_cycle;
  logic        [M-1:0] s_exclude_mask;
  int                  s_stop_cycle;
  int                  s_resume_cycle;
  bit                  s_verdict_valid;
  bit                  s_proposal_done;
  bit          [  2:0] s_held;

  // wide residual coverage
  int unsigned         wide_seen       [3][2][2];
  bit          [  7:0] wide_halvings;
  bit          [  7:0] wide_shifts;

  // snapshot port model
  logic        [  1:0] grant_pipe;
  chan_t               grant_slot      [2];

  task automatic reset_inputs();
    period_i       = '0;
    period_i.phase = PHASE_WAIT;
    cfg_i          = cal_cfg_reset();
    ctrl_i         = '0;
    running_i      = 1'b0;
    frozen_i       = 1'b0;
    included_i     = '1;
    excluded_i     = '0;
    proposal_i     = '0;
    verdict_i      = '0;
    parity_chan_i  = '0;
    table_ready_i  = 1'b0;
    table_chan_i   = '0;
    sw_req_i       = '0;
    shadow_wr_i    = '0;
    snap_gnt_i     = 1'b0;
    snap_rsp_i     = '0;
    tap_valid_i    = 1'b0;
    ahead_valid_i  = 1'b0;
    ahead_pipe     = '0;
    seq_cfg_i      = cal_cfg_reset();
    grant_pipe     = '0;
  endtask

  task automatic reset_reference();
    r_gen          = generation_reset();
    r_lastgood     = r_gen.coef;
    r_lastgood_map = r_gen.tblmap;
    r_pending      = 1'b0;
    r_table        = 1'b0;
    r_chan         = 0;
    r_solver       = 1'b0;
    r_changed      = '0;
    r_baseline     = 0;
    r_age          = 0;
    r_rollbacks    = 0;
    r_bounds       = '{0, 0, 0};
    r_held         = '0;
    r_acq          = '{0, 0, 0};
    r_fine         = 1'b0;
    r_failed       = 1'b0;
    r_detect       = '{default: 0};
    r_degraded     = 1'b0;
    r_degraded_held = '0;
    r_window_incl  = '1;
    r_remainder    = '{default: '{default: 0}};
    r_last_table   = 1'b0;
    r_retire       = '0;
    r_exc_changed  = 1'b0;
    r_exc_prev     = '0;
    r_running_prev = 1'b0;
    r_swap_lock    = 1'b0;
    r_hold         = 0;
    e_token        = 1'b0;
    e_event        = '0;
    e_taken        = 1'b0;
    e_cancel       = 1'b0;
    e_lock_now     = 1'b0;
    r_shadow       = r_gen.coef;
    r_token_now    = 1'b0;
    r_cancel_q     = 1'b0;
    r_commit_since = -1;
    r_commit_incl  = '1;
    r_last_token   = -1000;
    r_base_valid   = 1'b0;
    r_base_metric  = 0;
    r_accum_token  = 1'b0;
    taken_seen     = 1'b0;
  endtask

  task automatic do_reset();
    rst_ni = 1'b0;
    reset_inputs();
    reset_reference();
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
  endtask

  // outputs of this cycle against the reference
  function automatic void check_outputs();
    check(token_o === e_token, $sformatf("token %b, expected %b", token_o, e_token));
    check(event_o === e_event, $sformatf("event %h, expected %h", event_o, e_event));
    check(pending_o === r_gen, "pending generation");
    check(active_o === r_gen.coef, "active bank");
    check(lastgood_o === r_lastgood, "last-good bank");
    check(check_pending_o === r_pending, $sformatf(
          "check pending %b, expected %b", check_pending_o, r_pending));
    check(sw_taken_o === e_taken, "software requests taken");
    check(sw_cancel_o === e_cancel, "software requests cancelled");
    check(shadow_o === r_shadow, "shadow bank");
    check(degraded_o === r_degraded, $sformatf("degraded %b, expected %b", degraded_o, r_degraded));
    // a clear that meets the passes takes effect in the cycle after their end
    if (!dut.g_limits[0].u_limits.busy_o && !dut.g_limits[0].u_limits.clear_wait_q) begin
      check_remainders(0, dut.g_limits[0].u_limits.remainder_q);
    end
    if (!dut.g_limits[1].u_limits.busy_o && !dut.g_limits[1].u_limits.clear_wait_q) begin
      check_remainders(1, dut.g_limits[1].u_limits.remainder_q);
    end
    if (!dut.g_limits[2].u_limits.busy_o && !dut.g_limits[2].u_limits.clear_wait_q) begin
      check_remainders(2, dut.g_limits[2].u_limits.remainder_q);
    end
  endfunction

  function automatic void check_remainders(int kind, sco_coef_pkg::remainder_vec_t remainders);
    for (int c = 0; c < M; c++) begin
      check(longint'(remainders[c]) == r_remainder[kind][c], $sformatf(
            "remainder of kind %0d channel %0d is %0d, expected %0d", kind, c, remainders[c],
            r_remainder[kind][c]));
    end
  endfunction

  // snapshot port: random grants, response two cycles later
  function automatic void drive_snapshot();
    snap_rsp_i = '0;
    if (grant_pipe[1]) begin
      snap_rsp_i.valid = 1'b1;
      snap_rsp_i.data  = STAT_W'(energy[grant_slot[1]]);
    end
    grant_pipe[1] = grant_pipe[0];
    grant_slot[1] = grant_slot[0];
    snap_gnt_i    = snap_req_o.valid && chance(60);
    check(!snap_req_o.valid || (snap_req_o.stat == STAT_DIFF && snap_req_o.snap == SNAP_FULL),
          "metric reads STAT_DIFF of the full snapshot");
    grant_pipe[0] = snap_gnt_i;
    grant_slot[0] = snap_req_o.slot;
  endfunction

  // reference at the end of one cycle, with that cycle's inputs
  function automatic void reference_cycle();
    bit decide;
    bit cancel_now;
    bit commit_w;
    bit spare_w;
    bit taken_now;
    taken_now = e_taken;
    r_token_now = e_token;
    e_token = 1'b0;
    e_event = '0;
    e_taken = 1'b0;
    e_cancel = 1'b0;
    decide = period_i.phase == PHASE_SOLVE && period_i.count == COUNT_FRAME_W'(SOLVE_LAST - 1);

    // software requests as the unit sees them in this cycle
    cancel_now = (sw_req_i.commit || sw_req_i.spare_commit) && !r_cancel_q
        && (frozen_i || (running_i && !r_running_prev));
    commit_w = sw_req_i.commit && !r_cancel_q && !cancel_now;
    spare_w = sw_req_i.spare_commit && !r_cancel_q && !cancel_now;
    if (!commit_w) begin
      r_commit_since = -1;
    end else if (r_commit_since < 0 || (period_i.phase == PHASE_TRANSIT && period_i.count == 0)) begin
      r_commit_since = cycle;
      r_commit_incl  = ~excluded_i;
    end
    e_lock_now = r_swap_lock || r_hold != 0 || spare_w;
    if (r_hold > 0) r_hold--;
    r_cancel_q = cancel_now;
    e_cancel   = cancel_now;
    if (period_i.window_last) r_accum_token = 1'b0;
    else if (r_token_now) r_accum_token = 1'b1;
    if (r_token_now) r_base_valid = 1'b0;

    // an adaptation start clears the remainders before the limits and the decision point take them
    if (running_i && !r_running_prev) r_remainder = '{default: '{default: 0}};

    // limits with the counts of this cycle, taken by a waiting shadow commit first
    if (period_i.phase == PHASE_SOLVE && period_i.count == COUNT_FRAME_W'(LIMITS_CYCLE)) begin
      p_limits_ran = running_i && proposal_i.done && !(commit_w && !taken_now);
      for (int kind = 0; kind < 3; kind++) begin
        vec_t value;
        for (int c = 0; c < M; c++) value[c] = get_value(r_gen.coef, kind, c);
        p_shift[kind] = step_shift(r_acq[kind], int'(cfg_i.mu_shift_max[kind]));
        ref_limits(resid[kind], value, ~excluded_i, frac_bits(kind) + p_shift[kind], kind_step(
                   cfg_i, kind), kind_limit(cfg_i, kind), r_remainder[kind], p_fit[kind],
                   p_changed[kind], p_result[kind], p_remainder[kind]);
        ref_full(resid[kind], ~excluded_i, frac_bits(kind), p_full[kind]);
      end
    end

    if (commit_w && !taken_now && period_i.phase == PHASE_SOLVE
        && period_i.count >= COUNT_FRAME_W'(LIMITS_CYCLE)) begin
      p_limits_ran = 1'b0;
    end

    if (period_i.phase == PHASE_SOLVE && period_i.count == COUNT_FRAME_W'(METRIC_CYCLE)) begin
      r_window_incl = included_i;
    end


    if (decide) begin
      logic [M-1:0] retire_now;
      bit window_valid;
      bit worse;
      bit rollback;
      bit retire;
      bit evaluate;
      bit [2:0] live;
      bit [2:0] take;
      bit [2:0] restart;
      bit [2:0] degraded_held;
      bit has_proposal;
      longint bound;
      retire_now = r_retire | parity_chan_i;
      window_valid = verdict_i.done && verdict_i.valid;
      bound = r_baseline + (r_baseline >> cfg_i.metric_margin) + longint'(cfg_i.metric_floor);
      worse = p_metric > bound;
      rollback = 1'b0;
      retire = 1'b0;
      evaluate = 1'b0;
      e_event.decision = 1'b1;
      restart = '0;

      // degraded hold of the 4-way build, from the exclusion mask of this cycle and the window's
      // own included slots
      r_degraded = M == 4 && (excluded_i != '0 || r_window_incl != '1);
      degraded_held = '0;
      for (int kind = 1; kind < 3; kind++) degraded_held[kind] = r_degraded && cfg_i.kind_en[kind];
      e_event.kind_degraded = degraded_held & ~r_degraded_held;
      r_degraded_held = degraded_held;

      // detectors of a kind at a small step size shift are zero
      for (int kind = 0; kind < 3; kind++) begin
        if (p_shift[kind] <= int'(cfg_i.restart_shift)) begin
          for (int c = 0; c < M; c++) r_detect[kind][c] = 0;
        end
      end
      for (int kind = 0; kind < 3; kind++) begin
        live[kind] = cfg_i.kind_en[kind] && !proposal_i.held[kind] && !degraded_held[kind]
            && p_limits_ran;
        take[kind] = live[kind] && p_fit[kind] && p_changed[kind];
      end
      has_proposal = |take;

      if (window_valid && proposal_i.done) begin
        bit [2:0] held_new;
        for (int kind = 0; kind < 3; kind++)
        held_new[kind] = cfg_i.kind_en[kind] && proposal_i.held[kind];
        e_event.kind_hold = held_new & ~r_held;
        r_held = held_new;
      end

      if (r_pending && (frozen_i || retire_now != '0 || r_exc_changed || excluded_i != r_exc_prev)) begin
        e_event.row = frozen_i ? 1 : 2;
        rollback = 1'b1;
        retire = 1'b1;
        e_event.rollback_code = LOG_ROLLBACK_CANCEL;
      end else if (retire_now != '0) begin
        e_event.row = 3;
        retire = 1'b1;
      end else if (r_pending && window_valid && worse && r_fine && !r_failed) begin
        e_event.row = 4;
        e_event.check_repeat = 1'b1;
        r_failed = 1'b1;
      end else if (r_pending && window_valid && worse) begin
        int previous;
        e_event.row = 4;
        rollback = 1'b1;
        e_event.rollback_code = LOG_ROLLBACK_METRIC;
        previous = r_rollbacks;
        r_rollbacks = sat_up(r_rollbacks);
        e_event.fault_rollbacks = r_rollbacks == cfg_i.fault_rollbacks && previous != cfg_i.fault_rollbacks;
      end else if (r_pending && window_valid) begin
        e_event.confirm = 1'b1;
        r_lastgood = r_gen.coef;
        r_lastgood_map = r_gen.tblmap;
        r_rollbacks = 0;
        r_swap_lock = 1'b0;
        if (r_solver) begin
          for (int kind = 0; kind < 3; kind++)
          if (r_changed[kind] && r_acq[kind] < ACQ_SAT) r_acq[kind]++;
        end
        r_pending = 1'b0;
        evaluate  = 1'b1;
      end else if (r_pending) begin
        e_event.row = 6;
        r_age++;
        if (r_age == CHECK_TIMEOUT) begin
          rollback = 1'b1;
          e_event.rollback_code = LOG_ROLLBACK_TIMEOUT;
        end
      end else begin
        evaluate = 1'b1;
      end

      if (rollback) begin
        e_event.action = ACTION_ROLLBACK;
        e_event.rollback = 1'b1;
        e_event.rollback_chan = r_table ? chan_t'(r_chan) : '0;
        e_token = 1'b1;
        r_gen.coef = r_lastgood;
        r_gen.tblmap = r_lastgood_map;
        if (r_table) begin
          r_swap_lock = 1'b0;
          r_hold = LOCK_HOLD;
        end
        r_pending = 1'b0;
      end
      if (retire) begin
        if (!rollback) e_event.action = ACTION_RETIRE;
        e_event.retire = retire_now;
        e_token = 1'b1;
        r_gen.tblmap = ref_retire(r_gen.tblmap, retire_now);
        r_lastgood_map = ref_retire(r_lastgood_map, retire_now);
      end

      if (evaluate) begin
        if (frozen_i || !running_i || !window_valid) begin
          e_event.row = 7;
        end else begin
          for (int kind = 0; kind < 3; kind++) begin
            if (live[kind] && p_shift[kind] > int'(cfg_i.restart_shift)) begin
              longint threshold;
              threshold = kind_restart(cfg_i, kind) << cfg_i.restart_shift;
              for (int c = 0; c < M; c++) begin
                longint a;
                a = r_detect[kind][c];
                a = a + p_full[kind][c] - (a >>> cfg_i.restart_shift);
                check(abs64(a) < DETECT_BOUND, $sformatf("detector value %0d out of range", a));
                r_detect[kind][c] = a;
                if (threshold != 0 && abs64(a) > threshold) restart[kind] = 1'b1;
              end
            end
          end
          for (int kind = 0; kind < 3; kind++) begin
            if (live[kind]) begin
              if (p_fit[kind]) begin
                r_bounds[kind] = 0;
              end else begin
                int previous;
                previous = r_bounds[kind];
                e_event.bound_hit[kind] = 1'b1;
                r_bounds[kind] = sat_up(r_bounds[kind]);
                if (!e_event.fault_bound && r_bounds[kind] == cfg_i.fault_bounds
                    && previous != cfg_i.fault_bounds) begin
                  e_event.fault_bound = 1'b1;
                  e_event.fault_bound_kind = 2'(kind);
                end
              end
            end
          end
          if (table_ready_i && (!r_last_table || !has_proposal)) begin
            e_event.row = 8;
            e_event.action = ACTION_TABLE;
            e_token = 1'b1;
            r_gen.tblmap = ref_swap(r_gen.tblmap, int'(table_chan_i));
            r_last_table = 1'b1;
            r_swap_lock = 1'b1;
            r_pending = 1'b1;
            r_table = 1'b1;
            r_chan = int'(table_chan_i);
            r_solver = 1'b1;
            r_changed = '0;
            r_fine = 1'b0;
            r_failed = 1'b0;
            r_baseline = p_metric;
            r_age = 0;
          end else if (has_proposal) begin
            e_event.row = 9;
            e_event.action = ACTION_COMMIT;
            e_token = 1'b1;
            for (int kind = 0; kind < 3; kind++) begin
              if (take[kind]) begin
                for (int c = 0; c < M; c++) set_value(r_gen.coef, kind, c, p_result[kind][c]);
              end
            end
            r_shadow = r_gen.coef;
            r_last_table = 1'b0;
            r_pending = 1'b1;
            r_table = 1'b0;
            r_chan = 0;
            r_solver = 1'b1;
            r_changed = take;
            r_fine = 1'b1;
            for (int kind = 1; kind < 3; kind++) begin
              if (take[kind] && p_shift[kind] < int'(cfg_i.check_shift)) r_fine = 1'b0;
            end
            r_failed = 1'b0;
            r_baseline = p_metric;
            r_age = 0;
          end else begin
            e_event.row = 10;
          end
          if (e_event.row != 8) begin
            for (int kind = 0; kind < 3; kind++) begin
              if (live[kind] && p_fit[kind]) r_remainder[kind] = p_remainder[kind];
            end
          end
        end
      end

      // restarts after the decision point's own action
      e_event.restart = restart;
      for (int kind = 0; kind < 3; kind++) begin
        if (restart[kind]) begin
          r_acq[kind] = 0;
          for (int c = 0; c < M; c++) r_detect[kind][c] = 0;
          r_remainder[kind] = '{default: 0};
        end
        if (rollback) r_remainder[kind] = '{default: 0};
      end
      e_event.token = e_token;
      r_base_valid = window_valid && !r_accum_token && !e_token;
      r_base_metric = p_metric;
      r_retire = '0;
    end else begin
      bit ready;
      bit change;
      bit guard;
      r_retire |= parity_chan_i;
      // the limits start again in the cycle after a decision point, so no commit token lands there
      ready = commit_w && cycle >= r_commit_since + SHADOW_LIMITS_CYCLES
          && !(period_i.phase == PHASE_SOLVE && period_i.count == COUNT_FRAME_W'(SOLVE_LAST));
      change = ctrl_i.bypass != r_gen.bypass || sw_req_i.map_apply || ready || spare_w;
      guard  = period_i.phase == PHASE_SOLVE && period_i.count >= COUNT_FRAME_W'(SOLVE_LAST - 30)
          && period_i.count < COUNT_FRAME_W'(SOLVE_LAST);
      if (change && !(commit_w && !ready) && !r_token_now && cycle - r_last_token >= 29 && !guard) begin
        e_token = 1'b1;
        e_taken = 1'b1;
        e_event.token = 1'b1;
        e_event.token_sw = 1'b1;
        e_event.action = ACTION_SOFTWARE;
        r_gen.bypass = ctrl_i.bypass;
        if (sw_req_i.map_apply) r_gen.lanemap = sw_req_i.map;
        // a commit replaces a check still pending, and the banks it replaces become last-good
        if (commit_w || spare_w) begin
          if (r_pending) sw_over_check++;
          r_lastgood = r_gen.coef;
          r_lastgood_map = r_gen.tblmap;
        end
        if (commit_w) begin
          for (int kind = 0; kind < 3; kind++) begin
            vec_t value;
            vec_t target;
            vec_t delta;
            vec_t result;
            vec_t zero;
            vec_t unused;
            bit   fit;
            bit   changed;
            zero = '{default: 0};
            for (int c = 0; c < M; c++) begin
              value[c]  = get_value(r_gen.coef, kind, c);
              target[c] = get_value(r_shadow, kind, c);
              delta[c]  = target[c] - value[c];
            end
            ref_limits(delta, value, r_commit_incl, 0, kind_step(cfg_i, kind), kind_limit(cfg_i,
                       kind), zero, fit, changed, result, unused);
            if (fit) for (int c = 0; c < M; c++) set_value(r_gen.coef, kind, c, result[c]);
          end
        end
        if (spare_w) r_gen.tblmap = ref_swap(r_gen.tblmap, int'(sw_req_i.spare_chan));
        if (commit_w || spare_w) r_remainder = '{default: '{default: 0}};
        if (commit_w) r_last_table = 1'b0;
        if (spare_w) r_last_table = 1'b1;
        if (commit_w || spare_w) begin
          if (r_base_valid) begin
            r_pending   = 1'b1;
            r_table     = spare_w;
            r_chan      = spare_w ? int'(sw_req_i.spare_chan) : 0;
            r_solver    = 1'b0;
            r_changed   = '0;
            r_fine      = 1'b0;
            r_failed    = 1'b0;
            r_baseline  = r_base_metric;
            r_age       = 0;
            r_swap_lock = spare_w;
          end else begin
            e_event.confirm = 1'b1;
            r_lastgood = r_gen.coef;
            r_lastgood_map = r_gen.tblmap;
            r_rollbacks = 0;
            r_pending = 1'b0;
            r_swap_lock = 1'b0;
            if (spare_w) r_hold = LOCK_HOLD;
          end
        end
        r_base_valid = 1'b0;
      end
    end
    if (e_token) r_last_token = cycle + 1;

    if (e_token && r_pending) r_exc_changed = 1'b0;
    else if (excluded_i != r_exc_prev) r_exc_changed = 1'b1;
    r_exc_prev = excluded_i;
    if (running_i && !r_running_prev) begin
      r_acq = '{0, 0, 0};
      r_detect = '{default: 0};
    end
    r_running_prev = running_i;
  endfunction

  function automatic longint resid_scale(int kind, int shift);
    int pick;
    longint unit_delta;
    pick = below(k_limit_stress ? 6 : 3);
    case (pick)
      0: unit_delta = 8;
      1: unit_delta = 256;
      2: unit_delta = 2048;
      3: unit_delta = kind_step(cfg_i, kind);
      4: unit_delta = 4 * kind_step(cfg_i, kind) + 1;
      default: unit_delta = 40 * kind_limit(cfg_i, kind) + 7;
    endcase
    if (shift + $clog2(unit_delta + 1) > 49) unit_delta = longint'(1) << (49 - shift);
    return unit_delta;
  endfunction

  function automatic void plan_period();
    s_verdict_valid = chance(k_valid);
    s_proposal_done = chance(k_done);
    for (int kind = 0; kind < 3; kind++) s_held[kind] = chance(k_held);
    s_parity_cycle = chance(k_parity) ? int'(below(ACCUM_FRAMES + SOLVE_FRAMES + 40)) : -1;
    if (k_parity != 0 && chance(30))
      s_parity_cycle = ACCUM_FRAMES + 2 + int'(SOLVE_LAST) - int'(below(3));
    s_parity_mask = M'(1) << below(M);
    if (chance(20)) s_parity_mask |= M'(1) << below(M);
    s_exclude_cycle = chance(k_exclude) ? int'(below(ACCUM_FRAMES + SOLVE_FRAMES)) : -1;
    s_exclude_mask  = excluded_i ^ (M'(1) << below(M));
    if ($countones(s_exclude_mask) > M / 2) s_exclude_mask = '0;

    // the channel set of a wide case stays as it was at the proposal, sometimes with none excluded
    if (s_wide && chance(40)) begin
      s_exclude_cycle = int'(below(2 + ACCUM_FRAMES + PROPOSAL_CYCLE));
      s_exclude_mask  = '0;
    end
    if (s_wide && s_exclude_cycle >= int'(2 + ACCUM_FRAMES + PROPOSAL_CYCLE))
      s_exclude_cycle = int'(below(2 + ACCUM_FRAMES + PROPOSAL_CYCLE));

    running_i = chance(k_running);
    frozen_i = chance(k_frozen);

    // adaptation stops after the limits start, and may run again before the decision point
    s_stop_cycle = -1;
    s_resume_cycle = -1;
    if (chance(k_stop)) begin
      s_stop_cycle = 2 + ACCUM_FRAMES + int'(LIMITS_CYCLE) + 1 + int'(below(440));
      if (chance(50))
        s_resume_cycle = s_stop_cycle + 3 + int'(below(2 + ACCUM_FRAMES + SOLVE_LAST - 2 - s_stop_cycle - 3));
    end
    table_ready_i = chance(k_table);
    table_chan_i = chan_t'(below(M));

    // runs of invalid windows that age a check to its time-out
    if (k_streak != 0 && s_streak == 0 && chance(6)) s_streak = 3 + int'(below(4));
    if (s_streak > 0) begin
      s_streak--;
      s_verdict_valid = 1'b0;
      s_parity_cycle = -1;
      s_exclude_cycle = -1;
      frozen_i = 1'b0;
    end

    // the same energies again give a metric equal to the baseline, which must not fail the check
    if (s_repeat) return;

    // window energies, sometimes all zero
    for (int s = 0; s < M; s++) begin
      energy[s] = chance(3) ? 0 : longint'(1 << 20) + longint'(below(1 << 16)) * (1 + below(4));
    end
    if (chance(5)) for (int s = 0; s < M; s++) energy[s] = 0;
    if (chance(5)) for (int s = 0; s < M; s++) energy[s] = longint'(1 + 2 * (s % 2)) << 20;
    if (chance(5))
      for (int s = 0; s < M; s++) energy[s] = longint'(47'h7fff_ffff_ffff) - below(1000);
  endfunction

  function automatic void plan_config();
    cfg_i  = cal_cfg_reset();
    s_wide = k_wide != 0 && chance(k_wide);
    for (int kind = 0; kind < 3; kind++) cfg_i.mu_shift_max[kind] = 4'(below(chance(10) ? 16 : 8));
    cfg_i.check_shift     = 4'(chance(70) ? below(2) : below(16));
    if (chance(k_fine)) cfg_i.check_shift = '0;
    cfg_i.restart_shift   = 3'(chance(50) ? 0 : below(8));
    cfg_i.restart_offset  = chance(10) ? 16'd0 : 16'(1 + below(chance(50) ? 64 : 4096));
    cfg_i.restart_gain    = chance(10) ? 16'd0 : 16'(1 + below(chance(50) ? 64 : 4096));
    cfg_i.restart_skew    = chance(10) ? 15'd0 : 15'(1 + below(chance(50) ? 64 : 4096));
    cfg_i.fault_rollbacks = 4'(1 + below(4));
    cfg_i.fault_bounds    = 4'(1 + below(4));
    cfg_i.metric_margin   = 4'(below(5));
    cfg_i.metric_floor    = 16'(below(2) ? below(512) : below(64));
    s_repeat = chance(25);
    if (s_repeat) begin
      cfg_i.metric_margin = 4'd15;
      cfg_i.metric_floor  = '0;
    end
    if (chance(85)) cfg_i.kind_en = 4'hf;
    else cfg_i.kind_en = 4'(below(16));
    if (k_limit_stress) begin
      cfg_i.offset_step  = 16'(1 + below(600));
      cfg_i.offset_limit = 16'(cfg_i.offset_step + below(1200));
      cfg_i.gain_step    = 16'(1 + below(8192));
      cfg_i.gain_limit   = 16'(cfg_i.gain_step + below(16384));
      cfg_i.skew_step    = 15'(1 + below(8192));
      cfg_i.skew_limit   = 15'(cfg_i.skew_step + below(16384));

      // wide steps, so that a wide case can still fit a few halvings later
      if (s_wide && chance(50)) begin
        cfg_i.offset_step  = 16'(16384 + below(49152));
        cfg_i.offset_limit = 16'(cfg_i.offset_step + below(65536 - cfg_i.offset_step));
        cfg_i.gain_step    = 16'(16384 + below(49152));
        cfg_i.gain_limit   = 16'(cfg_i.gain_step + below(65536 - cfg_i.gain_step));
        cfg_i.skew_step    = 15'(8192 + below(24576));
        cfg_i.skew_limit   = 15'(cfg_i.skew_step + below(32768 - cfg_i.skew_step));
      end
      if (CODE_WIDTH == 10 && cfg_i.offset_limit > 16383) cfg_i.offset_limit = 16383;
    end
    if (k_always_better) begin
      cfg_i.metric_floor = 16'hffff;
    end
  endfunction

  function automatic void plan_residuals();
    for (int kind = 0; kind < 3; kind++) begin
      int shift;
      longint scale;
      shift = frac_bits(kind) + step_shift(r_acq[kind], int'(cfg_i.mu_shift_max[kind]));
      scale = resid_scale(kind, shift);
      for (int c = 0; c < M; c++) begin
        resid[kind][c] = excluded_i[c] ? 0 :
            rand_signed(scale) * (longint'(1) <<< shift) + rand_signed((longint'(1) <<< shift) - 1);
        proposal_i.resid[kind][c] = resid_t'(resid[kind][c]);
      end
      if (s_wide && chance(60)) plan_wide(kind, shift);
    end
  endfunction

  // One channel's update is 2^19 to 2^21 - 1 in magnitude at a random halving, too wide for a
  // value, and the lowest included channel carries the opposite residual. Every included channel
  // also carries the same whole-step offset, which the mean removes exactly.
  function automatic void plan_wide(int kind, int shift);
    int low;
    int count;
    int big;
    int halving;
    int others[M];
    bit negative;
    longint unit;
    longint step;
    longint magnitude;
    longint offset;
    longint total;
    low   = -1;
    count = 0;
    for (int c = 0; c < M; c++) begin
      if (excluded_i[c]) continue;
      if (low < 0) begin
        low = c;
      end else begin
        others[count] = c;
        count++;
      end
    end
    if (count == 0) return;
    big = others[below(count)];

    // halving at which the update lands in the window
    halving = int'(below(HALVINGS_MAX + 1));
    while (shift + halving > 29) halving--;
    unit = longint'(1) <<< (shift + halving);
    step = kind_step(cfg_i, kind);
    case (below(5))
      0: magnitude = (longint'(1) << 20) + rand_signed(step / 2);
      1: magnitude = (longint'(1) << 21) - 1 - longint'(below(int'(step / 2) + 1));
      2: magnitude = longint'(1) << 19;
      3: magnitude = (longint'(1) << 21) - 1;
      default: magnitude = (longint'(1) << 19) + 1 + longint'(below(3 * (1 << 19) - 2));
    endcase
    negative = chance(50);
    offset = rand_signed(4);

    // residuals
    total = 0;
    for (int c = 0; c < M; c++) begin
      if (c == low || excluded_i[c]) continue;
      if (c == big) resid[kind][c] = ((negative ? -magnitude : magnitude) + offset) * unit;
      else resid[kind][c] = (rand_signed(step / 4) + offset) * unit;
      resid[kind][c] += rand_signed(unit / 2 - 1);
      total += resid[kind][c];
    end
    resid[kind][low] = longint'(count + 1) * offset * unit - total;
    for (int c = 0; c < M; c++) proposal_i.resid[kind][c] = resid_t'(resid[kind][c]);

    wide_seen[kind][negative][excluded_i != '0]++;
    wide_halvings[halving] = 1'b1;
    wide_shifts[shift-frac_bits(kind)] = 1'b1;
  endfunction

  // register file side of the software requests
  function automatic lanemap_t random_map();
    lanemap_t map;
    map = lanemap_identity();
    for (int slot = M - 1; slot > 0; slot--) begin
      int other;
      chan_t keep;
      other = int'(below(slot + 1));
      keep = map[slot];
      map[slot] = map[other];
      map[other] = keep;
    end
    return map;
  endfunction

  function automatic void drive_software();
    bit owned;
    bit quiet;
    shadow_wr_i = '0;
    // the requests carried by a token clear after its pulse, a cancel clears both commits
    if (taken_seen) begin
      sw_req_i.map_apply    = 1'b0;
      sw_req_i.commit       = 1'b0;
      sw_req_i.spare_commit = 1'b0;
    end
    if (sw_cancel_o) begin
      sw_req_i.commit       = 1'b0;
      sw_req_i.spare_commit = 1'b0;
    end
    quiet      = taken_seen || sw_taken_o || sw_cancel_o;
    taken_seen = sw_taken_o;
    owned      = !running_i;

    if (!quiet && chance(1) && chance(30)) ctrl_i.bypass = bypass_t'(below(8));
    if (!quiet && !sw_req_i.map_apply && chance(1) && chance(30)) begin
      sw_req_i.map_apply = 1'b1;
      sw_req_i.map = random_map();
    end
    if (!quiet && owned && !sw_req_i.commit && chance(3)) begin
      int kind;
      int c;
      longint v;
      kind = int'(below(3));
      c = int'(below(M));
      v = rand_signed(kind_limit(cfg_i, kind) + kind_limit(cfg_i, kind) / 2);
      if (kind == 0 && abs64(v) > OFFSET_MAX) v = OFFSET_MAX;
      shadow_wr_i.valid = 1'b1;
      shadow_wr_i.kind  = kind_e'(kind);
      shadow_wr_i.chan  = chan_t'(c);
      shadow_wr_i.value = (kind == 1) ? 32'(v + 131072) : 32'(v);
      set_value(r_shadow, kind, c, v);
    end
    // a commit that the core's environment requests right after a decision point that left a
    // check pending
    if (!quiet && owned && !frozen_i && k_over_check != 0 && r_pending && !sw_req_i.commit
        && !sw_req_i.spare_commit && !shadow_wr_i.valid && period_i.phase == PHASE_TRANSIT
        && period_i.count == 0 && chance(k_over_check)) begin
      if (chance(75) || r_swap_lock || r_hold != 0) begin
        sw_req_i.commit = 1'b1;
      end else begin
        sw_req_i.spare_commit = 1'b1;
        sw_req_i.spare_chan   = chan_t'(below(M));
      end
    end
    // a shadow commit while the solver's limits still run, or have ended, in this solve slot
    if (!quiet && owned && !frozen_i && !r_pending && !sw_req_i.commit && !sw_req_i.spare_commit
        && s_stop_cycle >= 0 && index == s_stop_cycle + 1) begin
      sw_req_i.commit = 1'b1;
      late_commits++;
    end
    if (!quiet && owned && !frozen_i && !r_pending && !sw_req_i.commit && !sw_req_i.spare_commit
        && !shadow_wr_i.valid && chance(
            1
        ) && chance(
            40
        )) begin
      if (chance(60)) begin
        sw_req_i.commit = 1'b1;
      end else begin
        sw_req_i.spare_commit = 1'b1;
        sw_req_i.spare_chan   = chan_t'(below(M));
      end
    end
  endfunction

  // period driver, one call per cycle from the clock process
  localparam int PERIOD_CYCLES = 2 + ACCUM_FRAMES + SOLVE_FRAMES + TRANSIT_FRAMES;

  bit driving;
  int index;
  int periods_done;

  function automatic void drive_cycle();
    phase_e phase;
    int count;
    if (index == 0) plan_period();
    if (index < 2) begin
      phase = PHASE_SETTLE;
      count = index;
    end else if (index < 2 + ACCUM_FRAMES) begin
      phase = PHASE_ACCUM;
      count = index - 2;
    end else if (index < 2 + ACCUM_FRAMES + SOLVE_FRAMES) begin
      phase = PHASE_SOLVE;
      count = index - 2 - ACCUM_FRAMES;
    end else begin
      phase = PHASE_TRANSIT;
      count = index - 2 - ACCUM_FRAMES - SOLVE_FRAMES;
    end
    if (phase == PHASE_TRANSIT && count == 0) begin
      // the configuration in effect changes at the edge that ends a decision point
      plan_config();
      verdict_i  = '0;
      proposal_i = '0;
    end

    period_i = '0;
    period_i.phase = phase;
    period_i.count = COUNT_FRAME_W'(count);
    period_i.settle0 = index == 0;
    period_i.window_last = index == 1 + ACCUM_FRAMES;
    period_i.decision = phase == PHASE_SOLVE && count == int'(SOLVE_LAST);
    period_i.window_log2 = 5'd16;
    parity_chan_i = (index == s_parity_cycle) ? s_parity_mask : '0;
    if (index == s_stop_cycle) running_i = 1'b0;
    if (index == s_resume_cycle) begin
      running_i = 1'b1;
      late_resumes++;
    end
    if (index == s_exclude_cycle) excluded_i = s_exclude_mask;
    if (index == 0) included_i = ~excluded_i;

    if (phase == PHASE_SOLVE && count == int'(VERDICT_CYCLE)) begin
      verdict_i.done  = 1'b1;
      verdict_i.valid = s_verdict_valid;
    end
    if (phase == PHASE_SOLVE && count == int'(PROPOSAL_CYCLE) && s_proposal_done) begin
      plan_residuals();
      proposal_i.done = 1'b1;
      proposal_i.held = s_held;
    end
    if (phase == PHASE_SOLVE && count == int'(METRIC_CYCLE)) begin
      p_metric = ref_metric(energy, included_i);
    end
    if (phase == PHASE_SOLVE && count == int'(METRIC_BUDGET)) begin
      check(dut.metric_ready === 1'b1 && longint'(dut.metric) == p_metric, $sformatf(
            "metric %0d, expected %0d", dut.metric, p_metric));
    end
    if (k_software != 0) drive_software();
    drive_snapshot();
    reference_cycle();
    index++;
    if (index == PERIOD_CYCLES) begin
      index = 0;
      periods_done++;
    end
  endfunction

  always @(negedge clk_i) begin
    if (driving) begin
      cycle++;
      check_outputs();
      drive_cycle();
    end
  end

  task automatic run_periods(int periods);
    index = 0;
    periods_done = 0;
    driving = 1'b1;
    wait (periods_done == periods);
    driving = 1'b0;
  endtask

  // combinational outputs, sampled before the edge
  always @(posedge clk_i) begin
    if (driving) begin
      check(spare_lock_o === e_lock_now, $sformatf(
            "spare lock %b, expected %b", spare_lock_o, e_lock_now));
    end
  end

  // coverage of the rows and actions
  int unsigned rows_seen[11];
  int unsigned confirms;
  int unsigned bound_hits;

  int unsigned restarts_seen;
  int unsigned repeats_seen;
  int unsigned repeat_confirms;
  int unsigned repeat_rollbacks;
  int unsigned degraded_entries;
  int unsigned degraded_exits;
  bit          repeat_open;
  bit          degraded_seen;

  int unsigned sw_tokens_seen;
  int unsigned sw_confirms_seen;
  int unsigned sw_cancels_seen;

  always @(posedge clk_i) begin
    if (rst_ni && event_o.token_sw) begin
      sw_tokens_seen++;
      if (event_o.confirm) sw_confirms_seen++;
    end
    if (rst_ni && sw_cancel_o) sw_cancels_seen++;
    if (rst_ni && event_o.decision) begin
      if (event_o.restart != '0) restarts_seen++;
      if (event_o.kind_degraded != '0) degraded_entries++;
      if (degraded_seen && !degraded_o) degraded_exits++;
      degraded_seen = degraded_o;
      if (repeat_open && event_o.confirm) repeat_confirms++;
      if (repeat_open && event_o.rollback && event_o.rollback_code == LOG_ROLLBACK_METRIC)
        repeat_rollbacks++;
      if (event_o.confirm || event_o.rollback) repeat_open = 1'b0;
      if (event_o.check_repeat) begin
        repeats_seen++;
        repeat_open = 1'b1;
      end
      rows_seen[event_o.row]++;
      if (event_o.confirm) confirms++;
      if (event_o.bound_hit != '0) bound_hits++;
    end
  end

  task automatic test_decision_rows(int periods);
    test_name       = "decision_rows";
    k_wide          = 0;
    k_over_check    = 0;
    k_valid         = 75;
    k_running       = 85;
    k_frozen        = 12;
    k_done          = 90;
    k_held          = 12;
    k_parity        = 10;
    k_exclude       = 6;
    k_table         = 30;
    k_always_better = 0;
    k_limit_stress  = 0;
    k_software      = 0;
    k_streak        = 1;
    s_streak        = 0;
    do_reset();
    run_periods(periods);
    for (int row = 1; row <= 10; row++) begin
      check(row == 5 ? confirms != 0 : rows_seen[row] != 0, $sformatf("row %0d never taken", row));
    end
    if (M == 4) begin
      check(degraded_entries != 0 && degraded_exits != 0, $sformatf(
            "degraded hold entered %0d and left %0d times", degraded_entries, degraded_exits));
    end
    $display("restarts %0d, repeated checks %0d (confirmed %0d, rolled back %0d), degraded %0d/%0d",
             restarts_seen, repeats_seen, repeat_confirms, repeat_rollbacks, degraded_entries,
             degraded_exits);
  endtask

  // restarts and repeated checks of fine commits, on windows that are mostly valid
  task automatic test_reacquire(int periods);
    test_name       = "reacquire";
    k_wide          = 0;
    k_over_check    = 0;
    k_valid         = 90;
    k_running       = 97;
    k_frozen        = 0;
    k_done          = 100;
    k_held          = 5;
    k_parity        = 0;
    k_exclude       = 4;
    k_table         = 0;
    k_always_better = 0;
    k_limit_stress  = 0;
    k_software      = 0;
    k_streak        = 0;
    k_fine          = 80;
    do_reset();
    run_periods(periods);
    k_fine = 0;
    check(restarts_seen != 0, "no restart seen");
    check(repeat_confirms != 0, "no repeated check that confirms");
    check(repeat_rollbacks != 0, "no repeated check that rolls back");
    $display("restarts %0d, repeated checks %0d (confirmed %0d, rolled back %0d)", restarts_seen,
             repeats_seen, repeat_confirms, repeat_rollbacks);
  endtask

  task automatic test_limiter(int periods);
    test_name       = "limiter";
    k_wide          = 50;
    k_over_check    = 0;
    k_valid         = 100;
    k_running       = 100;
    k_frozen        = 0;
    k_done          = 100;
    k_held          = 5;
    k_parity        = 0;
    k_exclude       = 30;
    k_table         = 0;
    k_always_better = 1;
    k_limit_stress  = 1;
    k_software      = 0;
    k_streak        = 0;
    do_reset();
    run_periods(periods);
    check(bound_hits != 0, "no bound hit seen");
    check(confirms != 0, "no confirmation seen");
    for (int kind = 0; kind < 3; kind++) begin
      for (int sign = 0; sign < 2; sign++) begin
        for (int excluded = 0; excluded < 2; excluded++) begin
          check(wide_seen[kind][sign][excluded] != 0, $sformatf(
                "no wide case of kind %0d, negative %0d, excluded %0d", kind, sign, excluded));
        end
      end
    end
    check(wide_halvings == 8'((1 << (HALVINGS_MAX + 1)) - 1), $sformatf(
          "wide cases at halvings %b only", wide_halvings));
    check($countones(wide_shifts) > 1, $sformatf("wide cases at step shifts %b only", wide_shifts));
    $display("wide cases %p, halvings %b, step shifts %b", wide_seen, wide_halvings, wide_shifts);
  endtask

  task automatic test_sw_tokens(int periods);
    test_name       = "sw_tokens";
    k_wide          = 0;
    k_over_check    = 0;
    k_valid         = 70;
    k_running       = 12;
    k_frozen        = 10;
    k_done          = 50;
    k_held          = 10;
    k_parity        = 5;
    k_exclude       = 3;
    k_table         = 10;
    k_always_better = 0;
    k_limit_stress  = 0;
    k_software      = 1;
    k_streak        = 0;
    do_reset();
    run_periods(periods);
    k_software = 0;
    check(sw_tokens_seen != 0, "no software token seen");
    check(sw_confirms_seen != 0, "no software commit confirmed at its token");
    check(sw_cancels_seen != 0, "no software request cancelled");
  endtask

  // a shadow commit after adaptation stops in the solve slot takes the limiters from the solver
  task automatic test_commit_limits(int periods);
    test_name       = "commit_limits";
    k_wide          = 0;
    k_over_check    = 0;
    k_valid         = 85;
    k_running       = 100;
    k_frozen        = 0;
    k_done          = 100;
    k_held          = 5;
    k_parity        = 0;
    k_exclude       = 0;
    k_table         = 10;
    k_always_better = 1;
    k_limit_stress  = 0;
    k_software      = 1;
    k_streak        = 0;
    k_stop          = 70;
    do_reset();
    late_commits = 0;
    late_resumes = 0;
    run_periods(periods);
    k_software = 0;
    k_stop     = 0;
    check(late_commits != 0, "no shadow commit after the limits started");
    check(late_resumes != 0, "adaptation never ran again before a decision point");
    $display("late shadow commits %0d, resumed %0d", late_commits, late_resumes);
  endtask

  // a software commit over a check left pending by an invalid window, with adaptation off
  task automatic test_over_check(int periods);
    test_name       = "over_check";
    k_wide          = 0;
    k_over_check    = 90;
    k_valid         = 50;
    k_running       = 45;
    k_frozen        = 0;
    k_done          = 100;
    k_held          = 0;
    k_parity        = 0;
    k_exclude       = 0;
    k_table         = 10;
    k_always_better = 0;
    k_limit_stress  = 0;
    k_software      = 1;
    k_streak        = 0;
    do_reset();
    sw_over_check = 0;
    run_periods(periods);
    k_software = 0;
    check(sw_over_check != 0, "no software commit over a pending check");
    $display("software commits over a pending check %0d", sw_over_check);
  endtask

  // period sequencer against its own reference
  task automatic test_period(int windows);
    phase_e phase;
    int count;
    int w;
    int ended;
    bit first;
    test_name = "period";
    do_reset();
    phase = PHASE_WAIT;
    count = 0;
    ended = 0;
    first = 1'b1;
    w     = 16;
    while (ended < windows) begin
      period_t expected;
      cycle++;
      // the tap sees the ingress output's valid bits HIST_LEAD cycles later
      ahead_valid_i = chance(phase == PHASE_WAIT ? 30 : 90);
      tap_valid_i = ahead_pipe[HIST_LEAD-1];
      ahead_pipe = {ahead_pipe[HIST_LEAD-2:0], ahead_valid_i};
      if (chance(2)) begin
        seq_cfg_i.window_log2  = 5'(10 + below(3));
        seq_cfg_i.metric_floor = 16'(rand32());
      end
      #1;
      expected = '0;
      expected.phase = phase;
      expected.count = COUNT_FRAME_W'(count);
      expected.window_log2 = 5'(w);
      expected.window_index = 16'(ended);
      if (phase == PHASE_WAIT && tap_valid_i) begin
        expected.phase   = PHASE_SETTLE;
        expected.settle0 = 1'b1;
      end
      expected.half_last = expected.phase == PHASE_ACCUM && count == (1 << (w - 1)) - 1;
      expected.window_last = expected.phase == PHASE_ACCUM && count == (1 << w) - 1;
      expected.decision = expected.phase == PHASE_SOLVE && count == int'(SOLVE_LAST);
      check(seq_period_o === expected, $sformatf("period %h, expected %h", seq_period_o, expected));
      check(seq_cfg_o === (first ? cal_cfg_reset() : seq_cfg_o),
            "configuration previous the first load");

      // next frame
      if (first || expected.decision) begin
        w = int'(seq_cfg_i.window_log2);
      end
      first = 1'b0;
      case (expected.phase)
        PHASE_WAIT: count = 0;
        PHASE_SETTLE: begin
          if (count == 1) begin
            phase = PHASE_ACCUM;
            count = 0;
          end else begin
            phase = PHASE_SETTLE;
            count = 1;
          end
        end
        PHASE_ACCUM: begin
          if (expected.window_last) begin
            phase = PHASE_SOLVE;
            count = 0;
            ended++;
          end else count++;
        end
        PHASE_SOLVE: begin
          if (expected.decision) begin
            phase = PHASE_TRANSIT;
            count = 0;
          end else count++;
        end
        default: begin
          if (count == int'(TRANSIT_FRAMES) - 1) begin
            phase = PHASE_WAIT;
            count = 0;
          end else count++;
        end
      endcase
      @(posedge clk_i);
      #1;
      check(seq_cfg_o.window_log2 == 5'(w), "window length in effect");
      @(negedge clk_i);
    end
  endtask

  initial begin
    int unsigned seed;
    string only;
    int periods;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    only = "";
    void'($value$plusargs("test=%s", only));
    periods = 120;
    void'($value$plusargs("periods=%d", periods));
    rng_state = 32'h9e37_79b9 ^ (seed * 32'h85eb_ca6b);
    if (rng_state == 0) rng_state = 1;
    passed = 0;
    failed = 0;
    cycle  = 0;
    $display("tb_coef seed %0d, M = %0d, N = %0d", seed, NUM_CHANNELS, CODE_WIDTH);
    reset_inputs();
    if (only == "" || only == "period") test_period(6);
    if (only == "" || only == "limiter") test_limiter(periods);
    if (only == "" || only == "decision_rows") test_decision_rows(2 * periods);
    if (only == "" || only == "sw_tokens") test_sw_tokens(periods);
    if (only == "" || only == "over_check") test_over_check(periods);
    if (only == "" || only == "commit_limits") test_commit_limits(periods);
    if (only == "" || only == "reacquire") test_reacquire(periods);
    $display("rows taken %p, confirmations %0d, bound hits %0d", rows_seen, confirms, bound_hits);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_coef failed");
    $finish;
  end

endmodule
