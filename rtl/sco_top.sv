`include "sco_assert.svh"

module sco_top
  import sco_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // converter
    input  logic                     adc_valid_i,
    input  code_t [   NUM_LANES-1:0] adc_code_i,
    input  logic  [   NUM_LANES-1:0] adc_ovr_i,
    // stream
    output logic                     m_axis_tvalid_o,
    input  logic                     m_axis_tready_i,
    output logic  [     TDATA_W-1:0] m_axis_tdata_o,
    output logic  [     TUSER_W-1:0] m_axis_tuser_o,
    // apb
    input  logic                     psel_i,
    input  logic                     penable_i,
    input  logic                     pwrite_i,
    input  logic  [  APB_ADDR_W-1:0] paddr_i,
    input  logic  [  APB_DATA_W-1:0] pwdata_i,
    input  logic  [APB_DATA_W/8-1:0] pstrb_i,
    input  logic  [             2:0] pprot_i,
    output logic                     pready_o,
    output logic  [  APB_DATA_W-1:0] prdata_o,
    output logic                     pslverr_o,
    output logic                     irq_o
);

  logic rst_n;

  sco_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // core and register file
  cal_cfg_t                                      cfg;
  ctrl_t                                         ctrl;
  sw_req_t                                       sw_req;
  logic                                          sw_taken;
  logic                                          sw_cancel;
  shadow_wr_t                                    shadow_wr;
  logic          [  NUM_FAULTS-1:0]              fault_clear;
  logic                                          overrange_clear;
  logic          [NUM_CHANNELS-1:0]              exclude_clear;
  stats_req_t                                    snap_req;
  logic                                          snap_gnt;
  stats_rsp_t                                    snap_rsp;
  logic          [             1:0]              snap_copy;
  tbl_req_t                                      tbl_req;
  logic                                          tbl_ready;
  tbl_rsp_t                                      tbl_rsp;
  logic                                          tbl_refused;
  logic                                          spare_clear;
  logic                                          verify_start;
  spare_status_t                                 spare_status;
  hist_start_t                                   hist_capture;
  hist_req_t                                     hist_req;
  hist_rsp_t                                     hist_rsp;
  hist_run_t                                     hist_run;
  logic                                          hist_busy;
  logic                                          table_busy;
  logic                                          log_pop;
  logic                                          log_overflow_clear;
  log_entry_t                                    log_head;
  logic          [ LOG_COUNT_W-1:0]              log_count;
  logic                                          log_overflow;
  logic          [   NUM_LANES-1:0]              stuck;
  logic          [   NUM_LANES-1:0][COUNT_W-1:0] overrange_count;
  logic          [NUM_CHANNELS-1:0]              parity_chan;
  logic                                          overrun;
  core_status_t                                  status;
  generation_t                                   generation;
  coef_bank_t                                    shadow;
  coef_bank_t                                    active;
  coef_bank_t                                    lastgood;
  logic                                          token;
  verdict_t                                      verdict;
  coef_event_t                                   coef_event;
  log_event_t                                    log_entry;
  logic          [     NUM_IRQ-1:0]              irq_event;

  sco_core u_core (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .adc_valid_i         (adc_valid_i),
      .adc_code_i          (adc_code_i),
      .adc_ovr_i           (adc_ovr_i),
      .m_axis_tvalid_o     (m_axis_tvalid_o),
      .m_axis_tready_i     (m_axis_tready_i),
      .m_axis_tdata_o      (m_axis_tdata_o),
      .m_axis_tuser_o      (m_axis_tuser_o),
      .cfg_i               (cfg),
      .ctrl_i              (ctrl),
      .sw_req_i            (sw_req),
      .sw_taken_o          (sw_taken),
      .sw_cancel_o         (sw_cancel),
      .shadow_wr_i         (shadow_wr),
      .fault_clear_i       (fault_clear),
      .overrange_clear_i   (overrange_clear),
      .snap_req_i          (snap_req),
      .snap_gnt_o          (snap_gnt),
      .snap_rsp_o          (snap_rsp),
      .tbl_req_i           (tbl_req),
      .tbl_ready_o         (tbl_ready),
      .tbl_rsp_o           (tbl_rsp),
      .tbl_refused_o       (tbl_refused),
      .spare_clear_i       (spare_clear),
      .verify_start_i      (verify_start),
      .spare_status_o      (spare_status),
      .stuck_o             (stuck),
      .overrange_count_o   (overrange_count),
      .parity_chan_o       (parity_chan),
      .overrun_o           (overrun),
      .status_o            (status),
      .generation_o        (generation),
      .shadow_o            (shadow),
      .active_o            (active),
      .lastgood_o          (lastgood),
      .token_o             (token),
      .verdict_o           (verdict),
      .event_o             (coef_event),
      .log_o               (log_entry),
      .exclude_clear_i     (exclude_clear),
      .log_pop_i           (log_pop),
      .log_overflow_clear_i(log_overflow_clear),
      .log_head_o          (log_head),
      .log_count_o         (log_count),
      .log_overflow_o      (log_overflow),
      .hist_capture_i      (hist_capture),
      .hist_req_i          (hist_req),
      .hist_rsp_o          (hist_rsp),
      .hist_run_o          (hist_run),
      .hist_busy_o         (hist_busy),
      .irq_event_o         (irq_event),
      .table_busy_o        (table_busy),
      .snap_copy_o         (snap_copy)
  );

  sco_regs u_regs (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .psel_i              (psel_i),
      .penable_i           (penable_i),
      .pwrite_i            (pwrite_i),
      .paddr_i             (paddr_i),
      .pwdata_i            (pwdata_i),
      .pstrb_i             (pstrb_i),
      .pprot_i             (pprot_i),
      .pready_o            (pready_o),
      .prdata_o            (prdata_o),
      .pslverr_o           (pslverr_o),
      .irq_o               (irq_o),
      .cfg_o               (cfg),
      .ctrl_o              (ctrl),
      .sw_req_o            (sw_req),
      .sw_taken_i          (sw_taken),
      .sw_cancel_i         (sw_cancel),
      .shadow_wr_o         (shadow_wr),
      .fault_clear_o       (fault_clear),
      .overrange_clear_o   (overrange_clear),
      .exclude_clear_o     (exclude_clear),
      .snap_req_o          (snap_req),
      .snap_gnt_i          (snap_gnt),
      .snap_rsp_i          (snap_rsp),
      .snap_copy_i         (snap_copy),
      .tbl_req_o           (tbl_req),
      .tbl_ready_i         (tbl_ready),
      .tbl_rsp_i           (tbl_rsp),
      .tbl_refused_i       (tbl_refused),
      .spare_clear_o       (spare_clear),
      .verify_start_o      (verify_start),
      .spare_status_i      (spare_status),
      .hist_capture_o      (hist_capture),
      .hist_req_o          (hist_req),
      .hist_rsp_i          (hist_rsp),
      .hist_run_i          (hist_run),
      .hist_busy_i         (hist_busy),
      .table_busy_i        (table_busy),
      .log_pop_o           (log_pop),
      .log_overflow_clear_o(log_overflow_clear),
      .log_head_i          (log_head),
      .log_count_i         (log_count),
      .log_overflow_i      (log_overflow),
      .stuck_i             (stuck),
      .overrange_count_i   (overrange_count),
      .parity_chan_i       (parity_chan),
      .overrun_i           (overrun),
      .status_i            (status),
      .generation_i        (generation),
      .shadow_i            (shadow),
      .active_i            (active),
      .lastgood_i          (lastgood),
      .token_i             (token),
      .verdict_i           (verdict),
      .event_i             (coef_event),
      .irq_event_i         (irq_event)
  );

  // the log entry of each cycle reaches software through the fault log
  logic unused;
  assign unused = ^log_entry;

  `SCO_ASSERT_KNOWN(tvalid_known_a, m_axis_tvalid_o)
  `SCO_ASSERT_KNOWN(pready_known_a, pready_o)
  `SCO_ASSERT_KNOWN(irq_known_a, irq_o)

endmodule
