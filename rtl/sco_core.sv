`include "sco_assert.svh"

module sco_core
  import sco_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    // converter
    input  logic                                          adc_valid_i,
    input  code_t         [   NUM_LANES-1:0]              adc_code_i,
    input  logic          [   NUM_LANES-1:0]              adc_ovr_i,
    // stream
    output logic                                          m_axis_tvalid_o,
    input  logic                                          m_axis_tready_i,
    output logic          [     TDATA_W-1:0]              m_axis_tdata_o,
    output logic          [     TUSER_W-1:0]              m_axis_tuser_o,
    // configuration and software requests
    input  cal_cfg_t                                      cfg_i,
    input  ctrl_t                                         ctrl_i,
    input  sw_req_t                                       sw_req_i,
    output logic                                          sw_taken_o,
    output logic                                          sw_cancel_o,
    input  shadow_wr_t                                    shadow_wr_i,
    input  logic          [  NUM_FAULTS-1:0]              fault_clear_i,
    input  logic                                          overrange_clear_i,
    // software snapshot reader
    input  stats_req_t                                    snap_req_i,
    output logic                                          snap_gnt_o,
    output stats_rsp_t                                    snap_rsp_o,
    // software side of the spare set
    input  tbl_req_t                                      tbl_req_i,
    output logic                                          tbl_ready_o,
    output tbl_rsp_t                                      tbl_rsp_o,
    output logic                                          tbl_refused_o,
    input  logic                                          spare_clear_i,
    input  logic                                          verify_start_i,
    output spare_status_t                                 spare_status_o,
    // ingress counters and datapath events
    output logic          [   NUM_LANES-1:0]              stuck_o,
    output logic          [   NUM_LANES-1:0][COUNT_W-1:0] overrange_count_o,
    output logic          [NUM_CHANNELS-1:0]              parity_chan_o,
    output logic                                          overrun_o,
    // calibration state
    output core_status_t                                  status_o,
    output generation_t                                   generation_o,
    output coef_bank_t                                    shadow_o,
    output coef_bank_t                                    active_o,
    output coef_bank_t                                    lastgood_o,
    output logic                                          token_o,
    output verdict_t                                      verdict_o,
    output coef_event_t                                   event_o,
    output log_event_t                                    log_o,
    // exclusion and fault log readout
    input  logic          [NUM_CHANNELS-1:0]              exclude_clear_i,
    input  logic                                          log_pop_i,
    input  logic                                          log_overflow_clear_i,
    output log_entry_t                                    log_head_o,
    output logic          [ LOG_COUNT_W-1:0]              log_count_o,
    output logic                                          log_overflow_o,
    // histogram capture and RAM port of software
    input  hist_start_t                                   hist_capture_i,
    input  hist_req_t                                     hist_req_i,
    output hist_rsp_t                                     hist_rsp_o,
    output hist_run_t                                     hist_run_o,
    output logic                                          hist_busy_o,
    // interrupt events
    output logic          [     NUM_IRQ-1:0]              irq_event_o,
    // register file status
    output logic                                          table_busy_o,
    output logic          [             1:0]              snap_copy_o
);

  // datapath
  generation_t                      pending;
  logic          [NUM_CHANNELS-1:0] excluded;
  logic                             spare_lock;
  logic                             spare_clear;
  code_frame_t                      code_frame;
  sample_frame_t                    sample_frame;
  tbl_req_t                         tbl_req;
  logic                             tbl_ready;
  tbl_rsp_t                         tbl_rsp;
  logic                             tbl_refused;
  logic                             verify_start;

  sco_datapath u_datapath (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .adc_valid_i      (adc_valid_i),
      .adc_code_i       (adc_code_i),
      .adc_ovr_i        (adc_ovr_i),
      .token_i          (token_o),
      .pending_i        (pending),
      .stuck_threshold_i(cfg_i.stuck_threshold),
      .overrange_clear_i(overrange_clear_i),
      .stuck_o          (stuck_o),
      .overrange_count_o(overrange_count_o),
      .excluded_i       (excluded),
      .code_frame_o     (code_frame),
      .parity_chan_o    (parity_chan_o),
      .sample_frame_o   (sample_frame),
      .tbl_req_i        (tbl_req),
      .tbl_ready_o      (tbl_ready),
      .tbl_rsp_o        (tbl_rsp),
      .tbl_refused_o    (tbl_refused),
      .spare_lock_i     (spare_lock),
      .spare_clear_i    (spare_clear),
      .verify_start_i   (verify_start),
      .spare_status_o   (spare_status_o),
      .m_axis_tvalid_o  (m_axis_tvalid_o),
      .m_axis_tready_i  (m_axis_tready_i),
      .m_axis_tdata_o   (m_axis_tdata_o),
      .m_axis_tuser_o   (m_axis_tuser_o),
      .overrun_o        (overrun_o)
  );

  // period and configuration in effect
  cal_cfg_t cfg;
  period_t  period;
  logic     ahead_accum;

  sco_period u_period (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tap_valid_i  (sample_frame.ctl.valid),
      .ahead_valid_i(code_frame.ctl.valid),
      .cfg_i        (cfg_i),
      .cfg_o        (cfg),
      .period_o     (period),
      .ahead_accum_o(ahead_accum)
  );

  // snapshot port, readers in priority order
  stats_req_t [ NUM_READERS-1:0] snap_req;
  logic       [ NUM_READERS-1:0] snap_gnt;
  stats_rsp_t                    snap_rsp;
  logic       [NUM_CHANNELS-1:0] included;

  assign snap_req[READER_SW] = snap_req_i;
  assign snap_gnt_o          = snap_gnt[READER_SW];
  assign snap_rsp_o          = snap_rsp;

  sco_stats u_stats (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .frame_i   (sample_frame),
      .period_i  (period),
      .cfg_i     (cfg),
      .included_i(included),
      .snap_req_i(snap_req),
      .snap_gnt_o(snap_gnt),
      .snap_rsp_o(snap_rsp)
  );

  // adaptation and ownership
  logic running;
  logic frozen;
  logic owner_change;
  logic running_q;
  logic started_q;

  assign running = ctrl_i.adapt_en && !(|ctrl_i.bypass) && !frozen;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      started_q <= 1'b0;
    end else begin
      running_q <= running;
      started_q <= 1'b1;
    end
  end

  // from the second cycle after reset on
  assign owner_change = started_q && running != running_q;

  // histogram runs and captures
  hist_start_t tloop_start;
  hist_start_t hist_start;
  hist_req_t   solver_hist_req;
  hist_req_t   hist_req;
  hist_rsp_t   hist_rsp;
  hist_run_t   hist_run;
  logic        hist_busy;

  always_comb begin
    hist_start          = hist_capture_i;
    hist_start.capture  = 1'b1;
    hist_start.run_log2 = cfg.run_log2;
    if (tloop_start.valid) begin
      hist_start = tloop_start;
    end
  end

  assign hist_req = running ? solver_hist_req : hist_req_i;

  sco_hist u_hist (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .frame_i       (code_frame),
      .ahead_accum_i (ahead_accum),
      .start_i       (hist_start),
      .frozen_i      (frozen),
      .owner_change_i(owner_change),
      .lanemap_i     (pending.lanemap),
      .excluded_i    (excluded),
      .req_i         (hist_req),
      .rsp_o         (hist_rsp),
      .run_o         (hist_run),
      .busy_o        (hist_busy)
  );

  // a response goes to the owner of its request
  logic [HIST_READ_LATENCY-1:0] hist_sw_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_sw_q <= '0;
    end else begin
      hist_sw_q <= {hist_sw_q[HIST_READ_LATENCY-2:0], !running && hist_req_i.valid};
    end
  end

  hist_rsp_t solver_hist_rsp;

  always_comb begin
    hist_rsp_o            = hist_rsp;
    hist_rsp_o.valid      = hist_rsp.valid && hist_sw_q[HIST_READ_LATENCY-1];
    solver_hist_rsp       = hist_rsp;
    solver_hist_rsp.valid = hist_rsp.valid && !hist_sw_q[HIST_READ_LATENCY-1];
  end

  assign hist_run_o  = hist_run;
  assign hist_busy_o = hist_busy;

  // spare port: the solver while adaptation runs, software otherwise
  tbl_req_t solver_tbl_req;
  logic     solver_verify_start;

  assign tbl_req       = running ? solver_tbl_req : tbl_req_i;
  assign tbl_ready_o   = tbl_ready && !running;
  assign tbl_rsp_o     = tbl_rsp;
  assign tbl_refused_o = tbl_refused;
  assign verify_start  = verify_start_i || solver_verify_start;

  // window and table programs
  proposal_t  proposal;
  logic       solver_busy;
  logic       arith_fault;
  logic       table_start;
  table_job_t table_job;
  logic       table_abort;
  logic       table_done;
  logic       solver_table_busy;

  sco_solver u_solver (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .period_i      (period),
      .cfg_i         (cfg),
      .included_i    (included),
      .running_i     (running),
      .lanemap_i     (pending.lanemap),
      .gain_i        (active_o),
      .snap_req_o    (snap_req[READER_SOLVER]),
      .snap_gnt_i    (snap_gnt[READER_SOLVER]),
      .snap_rsp_i    (snap_rsp),
      .proposal_o    (proposal),
      .busy_o        (solver_busy),
      .arith_fault_o (arith_fault),
      .table_start_i (table_start),
      .table_job_i   (table_job),
      .table_abort_i (table_abort),
      .table_done_o  (table_done),
      .hist_req_o    (solver_hist_req),
      .hist_rsp_i    (solver_hist_rsp),
      .tbl_req_o     (solver_tbl_req),
      .tbl_ready_i   (tbl_ready && running),
      .tbl_refused_i (tbl_refused),
      .spare_lock_i  (spare_lock),
      .verify_start_o(solver_verify_start),
      .table_busy_o  (solver_table_busy)
  );

  // coefficient unit
  logic  check_pending;
  logic  check_swap;
  chan_t check_chan;
  logic  token_flight;
  logic  token_wait;
  logic  sw_commit;
  logic  swap_confirm;
  chan_t swap_chan;
  logic  degraded;
  logic  table_ready;
  chan_t table_chan;

  sco_coef u_coef (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .period_i       (period),
      .cfg_i          (cfg),
      .ctrl_i         (ctrl_i),
      .running_i      (running),
      .frozen_i       (frozen),
      .included_i     (included),
      .excluded_i     (excluded),
      .proposal_i     (proposal),
      .verdict_i      (verdict_o),
      .parity_chan_i  (parity_chan_o),
      .table_ready_i  (table_ready),
      .table_chan_i   (table_chan),
      .sw_req_i       (sw_req_i),
      .shadow_wr_i    (shadow_wr_i),
      .sw_taken_o     (sw_taken_o),
      .sw_cancel_o    (sw_cancel_o),
      .snap_req_o     (snap_req[READER_COEF]),
      .snap_gnt_i     (snap_gnt[READER_COEF]),
      .snap_rsp_i     (snap_rsp),
      .token_o        (token_o),
      .pending_o      (pending),
      .spare_lock_o   (spare_lock),
      .shadow_o       (shadow_o),
      .active_o       (active_o),
      .lastgood_o     (lastgood_o),
      .event_o        (event_o),
      .check_pending_o(check_pending),
      .check_swap_o   (check_swap),
      .check_chan_o   (check_chan),
      .token_flight_o (token_flight),
      .token_wait_o   (token_wait),
      .sw_commit_o    (sw_commit),
      .swap_confirm_o (swap_confirm),
      .swap_chan_o    (swap_chan),
      .degraded_o     (degraded)
  );

  assign generation_o = pending;

  // table loop
  logic  run_judged;
  logic  run_valid;
  logic  verify_fault;
  chan_t verify_chan;
  logic  tloop_spare_clear;
  logic  tloop_busy;

  sco_tloop u_tloop (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .period_i      (period),
      .cfg_i         (cfg),
      .running_i     (running),
      .frozen_i      (frozen),
      .excluded_i    (excluded),
      .event_i       (event_o),
      .swap_confirm_i(swap_confirm),
      .swap_chan_i   (swap_chan),
      .check_swap_i  (check_swap),
      .check_chan_i  (check_chan),
      .spare_lock_i  (spare_lock),
      .spare_status_i(spare_status_o),
      .run_i         (hist_run),
      .run_judged_i  (run_judged),
      .run_valid_i   (run_valid),
      .hist_start_o  (tloop_start),
      .table_start_o (table_start),
      .table_job_o   (table_job),
      .table_abort_o (table_abort),
      .table_done_i  (table_done),
      .table_ready_o (table_ready),
      .table_chan_o  (table_chan),
      .verify_fault_o(verify_fault),
      .verify_chan_o (verify_chan),
      .spare_clear_o (tloop_spare_clear),
      .busy_o        (tloop_busy)
  );

  assign spare_clear  = spare_clear_i || owner_change || tloop_spare_clear;
  assign table_busy_o = tloop_busy || solver_table_busy;

  // health
  logic [NUM_FAULTS-1:0] fault;
  logic                  log_lost;

  sco_health u_health (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .period_i            (period),
      .cfg_i               (cfg),
      .frame_i             (sample_frame),
      .bypass_i            (pending.bypass),
      .event_i             (event_o),
      .arith_fault_i       (arith_fault),
      .overrun_i           (overrun_o),
      .verify_fault_i      (verify_fault),
      .verify_chan_i       (verify_chan),
      .stuck_i             (stuck_o),
      .lane_chan_i         (code_frame.ctl.chan),
      .exclude_clear_i     (exclude_clear_i),
      .run_i               (hist_run),
      .run_judged_o        (run_judged),
      .run_valid_o         (run_valid),
      .fault_clear_i       (fault_clear_i),
      .snap_req_o          (snap_req[READER_HEALTH]),
      .snap_gnt_i          (snap_gnt[READER_HEALTH]),
      .snap_rsp_i          (snap_rsp),
      .log_pop_i           (log_pop_i),
      .log_overflow_clear_i(log_overflow_clear_i),
      .verdict_o           (verdict_o),
      .included_o          (included),
      .excluded_o          (excluded),
      .fault_o             (fault),
      .frozen_o            (frozen),
      .log_o               (log_o),
      .log_head_o          (log_head_o),
      .log_count_o         (log_count_o),
      .log_overflow_o      (log_overflow_o),
      .log_lost_o          (log_lost)
  );

  // status
  always_comb begin
    status_o                = '0;
    status_o.phase          = period.phase;
    status_o.window_index   = period.window_index;
    status_o.running        = running;
    status_o.frozen         = frozen;
    status_o.check_pending  = check_pending;
    status_o.degraded       = degraded;
    status_o.token_flight   = token_flight;
    status_o.token_wait     = token_wait;
    status_o.solver_busy    = solver_busy;
    status_o.fault          = fault;
    status_o.excluded       = excluded;
    status_o.included_slots = included;
  end

  // snapshot copies, once each snapshot is complete
  logic [COUNT_FRAME_W-1:0] half_ready_count;

  assign half_ready_count = (COUNT_FRAME_W'(1) << (period.window_log2 - 5'd1))
      + COUNT_FRAME_W'(SNAP_READY_CYCLE - 1);
  assign snap_copy_o[0] = period.phase == PHASE_ACCUM && period.count == half_ready_count;
  assign snap_copy_o[1] = period.phase == PHASE_SOLVE
      && period.count == COUNT_FRAME_W'(SNAP_READY_CYCLE);

  // interrupt events
  logic [  NUM_FAULTS-1:0] fault_q;
  logic [NUM_CHANNELS-1:0] excluded_q;
  logic                    verdict_done_q;
  logic                    sw_verify_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_q        <= '0;
      excluded_q     <= '0;
      verdict_done_q <= 1'b0;
      sw_verify_q    <= 1'b0;
    end else begin
      fault_q        <= fault;
      excluded_q     <= excluded;
      verdict_done_q <= verdict_o.done;
      if (verify_start_i && tbl_ready) begin
        sw_verify_q <= 1'b1;
      end else if (solver_verify_start && tbl_ready || spare_status_o.done) begin
        sw_verify_q <= 1'b0;
      end
    end
  end

  always_comb begin
    irq_event_o = '0;
    irq_event_o[IRQ_FAULT] = |(fault & ~fault_q);
    irq_event_o[IRQ_LOG] = log_o.valid && !log_lost;
    irq_event_o[IRQ_LOG_OVERFLOW] = log_lost;
    irq_event_o[IRQ_WINDOW] = verdict_o.done && !verdict_done_q;
    irq_event_o[IRQ_COMMIT]       = event_o.token && (event_o.action == ACTION_COMMIT
        || event_o.action == ACTION_TABLE || sw_commit);
    irq_event_o[IRQ_ROLLBACK] = event_o.rollback;
    irq_event_o[IRQ_CONFIRM] = event_o.confirm;
    irq_event_o[IRQ_EXCLUDE] = |(excluded & ~excluded_q);
    irq_event_o[IRQ_PARITY] = |parity_chan_o;
    irq_event_o[IRQ_VERIFY_DONE] = spare_status_o.done && sw_verify_q;
    irq_event_o[IRQ_HIST_DONE] = hist_run.done && hist_run.capture;
    irq_event_o[IRQ_APPLIED] = sw_taken_o;
    irq_event_o[IRQ_OVERRUN] = overrun_o;
  end


`ifndef SYNTHESIS
  // fixed latency through commits, bypass and faults
  logic [DATAPATH_LATENCY-1:0] valid_pipe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_pipe_q <= '0;
    end else begin
      valid_pipe_q <= {valid_pipe_q[DATAPATH_LATENCY-2:0], adc_valid_i};
    end
  end

  // the hardware readers keep to their part of the solve slot
`ifndef SYNTHESIS
  logic hardware_read;
  logic read_window;

  assign hardware_read = snap_req[READER_HEALTH].valid || snap_req[READER_COEF].valid
      || snap_req[READER_SOLVER].valid;
  assign read_window = period.phase == PHASE_SOLVE
      && period.count >= COUNT_FRAME_W'(SNAP_READY_CYCLE)
      && period.count < COUNT_FRAME_W'(LIMITS_START);

  `SCO_ASSERT(hardware_reads_a, hardware_read |-> read_window)
`endif

  `SCO_ASSERT(core_latency_a, m_axis_tvalid_o == valid_pipe_q[DATAPATH_LATENCY-1])
  `SCO_ASSERT(token_at_decision_a, token_o |-> period.decision || sw_taken_o)
  `SCO_ASSERT_KNOWN(token_known_a, token_o)
  `SCO_ASSERT_KNOWN(frozen_known_a, frozen)
  `SCO_ASSERT_KNOWN(running_known_a, running)
  `SCO_ASSERT(one_hist_start_a, !(tloop_start.valid && hist_capture_i.valid))
  `SCO_ASSERT(hist_start_idle_a, tloop_start.valid |-> !hist_busy)
  `SCO_COVER(decision_token_c, token_o && period.decision)
  `SCO_COVER(software_token_c, token_o && sw_taken_o)
  `SCO_COVER(frozen_c, frozen)
  `SCO_COVER(table_swap_c, event_o.decision && event_o.action == ACTION_TABLE)
  `SCO_COVER(capture_done_c, irq_event_o[IRQ_HIST_DONE])
  `SCO_COVER(sw_verify_done_c, irq_event_o[IRQ_VERIFY_DONE])
`endif

endmodule
