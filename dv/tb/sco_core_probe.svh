  // the spare port and histogram checks and the outputs of sco_core in this cycle
  function automatic void sample_core(sco_core_bench bench);
    spare_status_t spare_seen;
    core_outputs_t outputs;

    // the table program's own verify passes end with no software pass waiting
    spare_seen = `SCO_CORE.spare_status_o;
    if (bench.spare.passes.size() == 0) begin
      spare_seen.done = 1'b0;
    end
    bench.spare.sample(bench.cycle, `SCO_CORE.tbl_ready_o, `SCO_CORE.tbl_rsp_o,
                       `SCO_CORE.tbl_refused_o, spare_seen, `SCO_CORE.spare_status_o.locked,
                       bench.reset_start);
    if (!bench.in_reset) begin
      bench.sample_hist(`SCO_CORE.hist_busy_o, `SCO_CORE.hist_rsp_o);
    end

    outputs.token = `SCO_CORE.token_o;
    outputs.generation = `SCO_CORE.generation_o;
    outputs.event_seen = `SCO_CORE.event_o;
    outputs.verdict = `SCO_CORE.verdict_o;
    outputs.log_entry = `SCO_CORE.log_o;
    outputs.status = `SCO_CORE.status_o;
    outputs.shadow = `SCO_CORE.shadow_o;
    outputs.active = `SCO_CORE.active_o;
    outputs.lastgood = `SCO_CORE.lastgood_o;
    outputs.taken = `SCO_CORE.sw_taken_o;
    outputs.cancel = `SCO_CORE.sw_cancel_o;
    outputs.hist_run = `SCO_CORE.hist_run_o;
    outputs.log_head = `SCO_CORE.log_head_o;
    outputs.log_count = `SCO_CORE.log_count_o;
    outputs.log_overflow = `SCO_CORE.log_overflow_o;
    outputs.irq = `SCO_CORE.irq_event_o;
    outputs.spare_status = `SCO_CORE.spare_status_o;
    bench.sample_outputs(outputs);
  endfunction
