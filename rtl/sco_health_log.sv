`include "sco_assert.svh"

module sco_health_log
  import sco_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  log_event_t                     window_i,
    input  logic        [NUM_CHANNELS-1:0] exclude_i,
    input  logic        [NUM_CHANNELS-1:0] exclude_dead_i,
    // verilator lint_off UNUSEDSIGNAL
    input  coef_event_t                    event_i,
    // verilator lint_on UNUSEDSIGNAL
    input  log_event_t                     run_i,
    input  logic        [  NUM_FAULTS-1:0] fault_i,
    input  chan_t                          verify_chan_i,
    input  chan_t                          exclusion_chan_i,
    output log_event_t                     log_o
);

  function automatic log_code_e fault_code(int unsigned fault);
    case (fault)
      FAULT_ROLLBACKS:  return LOG_FAULT_ROLLBACKS;
      FAULT_BOUND:      return LOG_FAULT_BOUND;
      FAULT_ARITHMETIC: return LOG_FAULT_ARITHMETIC;
      FAULT_VERIFY:     return LOG_FAULT_VERIFY;
      FAULT_EXCLUSION:  return LOG_FAULT_EXCLUSION;
      default:          return LOG_FAULT_OVERRUN;
    endcase
  endfunction

  // pending entries in log order
  log_event_t                      window_q;
  logic       [  NUM_CHANNELS-1:0] exclude_q;
  logic       [  NUM_CHANNELS-1:0] exclude_dead_q;
  logic       [NUM_COEF_KINDS-1:0] hold_q;
  logic       [NUM_COEF_KINDS-1:0] degraded_q;
  logic       [NUM_COEF_KINDS-1:0] bound_q;
  logic       [NUM_COEF_KINDS-1:0] restart_q;
  log_event_t                      rollback_q;
  logic                            repeat_q;
  logic       [  NUM_CHANNELS-1:0] retire_q;
  log_event_t                      run_q;
  logic       [    NUM_FAULTS-1:0] fault_q;
  chan_t      [    NUM_FAULTS-1:0] fault_chan_q;

  // first pending entry, and the bit it clears
  logic                            window_write;
  logic       [  NUM_CHANNELS-1:0] exclude_write;
  logic       [NUM_COEF_KINDS-1:0] hold_write;
  logic       [NUM_COEF_KINDS-1:0] degraded_write;
  logic       [NUM_COEF_KINDS-1:0] bound_write;
  logic       [NUM_COEF_KINDS-1:0] restart_write;
  logic                            rollback_write;
  logic                            repeat_write;
  logic       [  NUM_CHANNELS-1:0] retire_write;
  logic                            run_write;
  logic       [    NUM_FAULTS-1:0] fault_write;

  always_comb begin
    log_o          = '0;
    window_write   = 1'b0;
    exclude_write  = '0;
    hold_write     = '0;
    degraded_write = '0;
    bound_write    = '0;
    restart_write  = '0;
    rollback_write = 1'b0;
    repeat_write   = 1'b0;
    retire_write   = '0;
    run_write      = 1'b0;
    fault_write    = '0;

    if (window_q.valid) begin
      log_o        = window_q;
      window_write = 1'b1;
    end

    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (!log_o.valid && exclude_q[c]) begin
        log_o            = '{valid: 1'b1, code: LOG_EXCLUDE_STUCK, chan: chan_t'(c)};
        exclude_write[c] = 1'b1;
        if (exclude_dead_q[c]) begin
          log_o.code = LOG_EXCLUDE_DEAD;
        end
      end
    end

    for (int k = 0; k < NUM_COEF_KINDS; k++) begin
      if (!log_o.valid && hold_q[k]) begin
        log_o         = '{valid: 1'b1, code: LOG_KIND_HOLD, chan: chan_t'(k)};
        hold_write[k] = 1'b1;
      end
    end

    for (int k = 0; k < NUM_COEF_KINDS; k++) begin
      if (!log_o.valid && degraded_q[k]) begin
        log_o             = '{valid: 1'b1, code: LOG_KIND_DEGRADED, chan: chan_t'(k)};
        degraded_write[k] = 1'b1;
      end
    end

    for (int k = 0; k < NUM_COEF_KINDS; k++) begin
      if (!log_o.valid && bound_q[k]) begin
        log_o          = '{valid: 1'b1, code: LOG_KIND_BOUND, chan: chan_t'(k)};
        bound_write[k] = 1'b1;
      end
    end

    for (int k = 0; k < NUM_COEF_KINDS; k++) begin
      if (!log_o.valid && restart_q[k]) begin
        log_o            = '{valid: 1'b1, code: LOG_RESTART, chan: chan_t'(k)};
        restart_write[k] = 1'b1;
      end
    end

    if (!log_o.valid && rollback_q.valid) begin
      log_o          = rollback_q;
      rollback_write = 1'b1;
    end

    if (!log_o.valid && repeat_q) begin
      log_o        = '{valid: 1'b1, code: LOG_CHECK_REPEAT, chan: '0};
      repeat_write = 1'b1;
    end

    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (!log_o.valid && retire_q[c]) begin
        log_o           = '{valid: 1'b1, code: LOG_TABLE_RETIRE, chan: chan_t'(c)};
        retire_write[c] = 1'b1;
      end
    end

    if (!log_o.valid && run_q.valid) begin
      log_o     = run_q;
      run_write = 1'b1;
    end

    for (int f = 0; f < NUM_FAULTS; f++) begin
      if (!log_o.valid && fault_q[f]) begin
        log_o          = '{valid: 1'b1, code: fault_code(f), chan: fault_chan_q[f]};
        fault_write[f] = 1'b1;
      end
    end
  end

  // An event whose pending bit is still set is dropped, and the entry already pending keeps its
  // channel and code.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q       <= '0;
      exclude_q      <= '0;
      exclude_dead_q <= '0;
      hold_q         <= '0;
      degraded_q     <= '0;
      bound_q        <= '0;
      restart_q      <= '0;
      rollback_q     <= '0;
      repeat_q       <= 1'b0;
      retire_q       <= '0;
      run_q          <= '0;
      fault_q        <= '0;
      fault_chan_q   <= '0;
    end else begin
      if (window_i.valid && (!window_q.valid || window_write)) begin
        window_q <= window_i;
      end else if (window_write) begin
        window_q.valid <= 1'b0;
      end

      exclude_q <= (exclude_q & ~exclude_write) | (exclude_i & (~exclude_q | exclude_write));
      exclude_dead_q <= (exclude_dead_q & ~exclude_write)
          | (exclude_dead_i & exclude_i & (~exclude_q | exclude_write));

      hold_q <= (hold_q & ~hold_write) | (event_i.kind_hold & (~hold_q | hold_write));
      degraded_q <= (degraded_q & ~degraded_write)
          | (event_i.kind_degraded & (~degraded_q | degraded_write));
      bound_q <= (bound_q & ~bound_write) | (event_i.bound_hit & (~bound_q | bound_write));
      restart_q <= (restart_q & ~restart_write) | (event_i.restart & (~restart_q | restart_write));
      repeat_q <= (repeat_q && !repeat_write) || event_i.check_repeat;

      if (event_i.rollback && (!rollback_q.valid || rollback_write)) begin
        rollback_q <= '{valid: 1'b1, code: event_i.rollback_code, chan: event_i.rollback_chan};
      end else if (rollback_write) begin
        rollback_q.valid <= 1'b0;
      end

      retire_q <= (retire_q & ~retire_write) | (event_i.retire & (~retire_q | retire_write));

      if (run_i.valid && (!run_q.valid || run_write)) begin
        run_q <= run_i;
      end else if (run_write) begin
        run_q.valid <= 1'b0;
      end

      fault_q <= (fault_q & ~fault_write) | (fault_i & (~fault_q | fault_write));
      if (fault_i[FAULT_BOUND] && (!fault_q[FAULT_BOUND] || fault_write[FAULT_BOUND])) begin
        fault_chan_q[FAULT_BOUND] <= chan_t'(event_i.fault_bound_kind);
      end
      if (fault_i[FAULT_VERIFY] && (!fault_q[FAULT_VERIFY] || fault_write[FAULT_VERIFY])) begin
        fault_chan_q[FAULT_VERIFY] <= verify_chan_i;
      end
      if (fault_i[FAULT_EXCLUSION]
          && (!fault_q[FAULT_EXCLUSION] || fault_write[FAULT_EXCLUSION])) begin
        fault_chan_q[FAULT_EXCLUSION] <= exclusion_chan_i;
      end
    end
  end

`ifndef SYNTHESIS
  `SCO_ASSERT_KNOWN(log_known_a, log_o.valid)
  `SCO_ASSERT(log_code_known_a, log_o.valid |-> !$isunknown(log_o))
  `SCO_ASSERT(one_write_a, $onehot0({window_write, exclude_write, hold_write, degraded_write,
                                     bound_write, restart_write, rollback_write, repeat_write,
                                     retire_write, run_write, fault_write}))
  `SCO_COVER(window_lost_c, window_q.valid && window_i.valid)
  `SCO_COVER(fault_after_retire_c, log_o.valid && log_o.code == LOG_TABLE_RETIRE && fault_q != '0)
`endif

  // every code written to the log
  `SCO_COVER(window_out_of_band_c, log_o.valid && log_o.code == LOG_WINDOW_OUT_OF_BAND)
  `SCO_COVER(window_clip_c, log_o.valid && log_o.code == LOG_WINDOW_CLIP)
  `SCO_COVER(window_silent_c, log_o.valid && log_o.code == LOG_WINDOW_SILENT)
  `SCO_COVER(window_dc_c, log_o.valid && log_o.code == LOG_WINDOW_DC)
  `SCO_COVER(window_saturation_c, log_o.valid && log_o.code == LOG_WINDOW_SATURATION)
  `SCO_COVER(window_parity_c, log_o.valid && log_o.code == LOG_WINDOW_PARITY)
  `SCO_COVER(window_gap_c, log_o.valid && log_o.code == LOG_WINDOW_GAP)
  `SCO_COVER(window_bypass_c, log_o.valid && log_o.code == LOG_WINDOW_BYPASS)
  `SCO_COVER(window_token_c, log_o.valid && log_o.code == LOG_WINDOW_TOKEN)
  `SCO_COVER(window_exclusion_c, log_o.valid && log_o.code == LOG_WINDOW_EXCLUSION)
  `SCO_COVER(window_spread_c, log_o.valid && log_o.code == LOG_WINDOW_SPREAD)
  `SCO_COVER(run_few_codes_c, log_o.valid && log_o.code == LOG_RUN_FEW_CODES)
  `SCO_COVER(run_rail_c, log_o.valid && log_o.code == LOG_RUN_RAIL)
  `SCO_COVER(run_exclusion_c, log_o.valid && log_o.code == LOG_RUN_EXCLUSION)
  `SCO_COVER(run_gap_c, log_o.valid && log_o.code == LOG_RUN_GAP)
  `SCO_COVER(run_abandoned_c, log_o.valid && log_o.code == LOG_RUN_ABANDONED)
  `SCO_COVER(exclude_stuck_c, log_o.valid && log_o.code == LOG_EXCLUDE_STUCK)
  `SCO_COVER(exclude_dead_c, log_o.valid && log_o.code == LOG_EXCLUDE_DEAD)
  `SCO_COVER(kind_hold_c, log_o.valid && log_o.code == LOG_KIND_HOLD)
  `SCO_COVER(kind_degraded_c, log_o.valid && log_o.code == LOG_KIND_DEGRADED)
  `SCO_COVER(kind_bound_c, log_o.valid && log_o.code == LOG_KIND_BOUND)
  `SCO_COVER(restart_c, log_o.valid && log_o.code == LOG_RESTART)
  `SCO_COVER(rollback_metric_c, log_o.valid && log_o.code == LOG_ROLLBACK_METRIC)
  `SCO_COVER(rollback_timeout_c, log_o.valid && log_o.code == LOG_ROLLBACK_TIMEOUT)
  `SCO_COVER(rollback_cancel_c, log_o.valid && log_o.code == LOG_ROLLBACK_CANCEL)
  `SCO_COVER(check_repeat_c, log_o.valid && log_o.code == LOG_CHECK_REPEAT)
  `SCO_COVER(table_retire_c, log_o.valid && log_o.code == LOG_TABLE_RETIRE)
  `SCO_COVER(fault_rollbacks_c, log_o.valid && log_o.code == LOG_FAULT_ROLLBACKS)
  `SCO_COVER(fault_bound_c, log_o.valid && log_o.code == LOG_FAULT_BOUND)
  `SCO_COVER(fault_arithmetic_c, log_o.valid && log_o.code == LOG_FAULT_ARITHMETIC)
  `SCO_COVER(fault_verify_c, log_o.valid && log_o.code == LOG_FAULT_VERIFY)
  `SCO_COVER(fault_exclusion_c, log_o.valid && log_o.code == LOG_FAULT_EXCLUSION)
  `SCO_COVER(fault_overrun_c, log_o.valid && log_o.code == LOG_FAULT_OVERRUN)

endmodule
