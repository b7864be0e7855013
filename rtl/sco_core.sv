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
    output log_event_t                                    log_o
);

  // datapath
  generation_t   pending;
  logic          spare_lock;
  logic          spare_clear;
  code_frame_t   code_frame;
  sample_frame_t sample_frame;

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
      .code_frame_o     (code_frame),
      .parity_chan_o    (parity_chan_o),
      .sample_frame_o   (sample_frame),
      .tbl_req_i        (tbl_req_i),
      .tbl_ready_o      (tbl_ready_o),
      .tbl_rsp_o        (tbl_rsp_o),
      .tbl_refused_o    (tbl_refused_o),
      .spare_lock_i     (spare_lock),
      .spare_clear_i    (spare_clear),
      .verify_start_i   (verify_start_i),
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

  sco_period u_period (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .tap_valid_i(sample_frame.ctl.valid),
      .cfg_i      (cfg_i),
      .cfg_o      (cfg),
      .period_o   (period)
  );

  // snapshot port, readers in priority order
  stats_req_t [ NUM_READERS-1:0] snap_req;
  logic       [ NUM_READERS-1:0] snap_gnt;
  stats_rsp_t                    snap_rsp;
  logic       [NUM_CHANNELS-1:0] included;
  logic       [NUM_CHANNELS-1:0] excluded;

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

  // adaptation
  logic running;
  logic frozen;

  assign running = ctrl_i.adapt_en && !(|ctrl_i.bypass) && !frozen;

  // a change of ownership marks the spare unwritten, from the second cycle after reset on
  logic running_q;
  logic started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      started_q <= 1'b0;
    end else begin
      running_q <= running;
      started_q <= 1'b1;
    end
  end

  assign spare_clear = spare_clear_i || (started_q && running != running_q);

  // window program
  proposal_t proposal;
  logic      solver_busy;
  logic      arith_fault;

  sco_solver u_solver (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .period_i     (period),
      .cfg_i        (cfg),
      .included_i   (included),
      .running_i    (running),
      .lanemap_i    (pending.lanemap),
      .gain_i       (active_o),
      .snap_req_o   (snap_req[READER_SOLVER]),
      .snap_gnt_i   (snap_gnt[READER_SOLVER]),
      .snap_rsp_i   (snap_rsp),
      .proposal_o   (proposal),
      .busy_o       (solver_busy),
      .arith_fault_o(arith_fault)
  );

  // coefficient unit
  // The table loop is not built, so no table is ever offered for a swap.
  logic check_pending;
  logic token_flight;
  logic token_wait;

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
      .table_ready_i  (1'b0),
      .table_chan_i   ('0),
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
      .token_flight_o (token_flight),
      .token_wait_o   (token_wait)
  );

  assign generation_o = pending;

  // health
  // The verify fault and the histogram run entries have no source until the table loop is built.
  logic [NUM_FAULTS-1:0] fault;

  sco_health u_health (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .period_i      (period),
      .cfg_i         (cfg),
      .frame_i       (sample_frame),
      .bypass_i      (pending.bypass),
      .event_i       (event_o),
      .arith_fault_i (arith_fault),
      .overrun_i     (overrun_o),
      .verify_fault_i(1'b0),
      .verify_chan_i ('0),
      .run_log_i     ('0),
      .fault_clear_i (fault_clear_i),
      .snap_req_o    (snap_req[READER_HEALTH]),
      .snap_gnt_i    (snap_gnt[READER_HEALTH]),
      .snap_rsp_i    (snap_rsp),
      .verdict_o     (verdict_o),
      .included_o    (included),
      .excluded_o    (excluded),
      .fault_o       (fault),
      .frozen_o      (frozen),
      .log_o         (log_o)
  );

  // status
  always_comb begin
    status_o                = '0;
    status_o.phase          = period.phase;
    status_o.window_index   = period.window_index;
    status_o.running        = running;
    status_o.frozen         = frozen;
    status_o.check_pending  = check_pending;
    status_o.token_flight   = token_flight;
    status_o.token_wait     = token_wait;
    status_o.solver_busy    = solver_busy;
    status_o.fault          = fault;
    status_o.excluded       = excluded;
    status_o.included_slots = included;
  end

  // code frame, read by no unit yet
  logic unused;
  assign unused = ^code_frame;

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

  `SCO_ASSERT(core_latency_a, m_axis_tvalid_o == valid_pipe_q[DATAPATH_LATENCY-1])
  `SCO_ASSERT(token_at_decision_a, token_o |-> period.decision || sw_taken_o)
  `SCO_ASSERT_KNOWN(token_known_a, token_o)
  `SCO_ASSERT_KNOWN(frozen_known_a, frozen)
  `SCO_ASSERT_KNOWN(running_known_a, running)
  `SCO_COVER(decision_token_c, token_o && period.decision)
  `SCO_COVER(software_token_c, token_o && sw_taken_o)
  `SCO_COVER(frozen_c, frozen)
`endif

endmodule
