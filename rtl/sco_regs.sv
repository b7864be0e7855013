`include "sco_assert.svh"

module sco_regs
  import sco_pkg::*;
  import sco_regs_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    // apb
    input  logic                                          psel_i,
    input  logic                                          penable_i,
    input  logic                                          pwrite_i,
    input  logic          [  APB_ADDR_W-1:0]              paddr_i,
    input  logic          [  APB_DATA_W-1:0]              pwdata_i,
    input  logic          [APB_DATA_W/8-1:0]              pstrb_i,
    input  logic          [             2:0]              pprot_i,
    output logic                                          pready_o,
    output logic          [  APB_DATA_W-1:0]              prdata_o,
    output logic                                          pslverr_o,
    output logic                                          irq_o,
    // configuration and software requests
    output cal_cfg_t                                      cfg_o,
    output ctrl_t                                         ctrl_o,
    output sw_req_t                                       sw_req_o,
    input  logic                                          sw_taken_i,
    input  logic                                          sw_cancel_i,
    output shadow_wr_t                                    shadow_wr_o,
    output logic          [  NUM_FAULTS-1:0]              fault_clear_o,
    output logic                                          overrange_clear_o,
    output logic          [NUM_CHANNELS-1:0]              exclude_clear_o,
    // snapshot reader
    output stats_req_t                                    snap_req_o,
    input  logic                                          snap_gnt_i,
    input  stats_rsp_t                                    snap_rsp_i,
    input  logic          [             1:0]              snap_copy_i,
    // spare set
    output tbl_req_t                                      tbl_req_o,
    input  logic                                          tbl_ready_i,
    input  tbl_rsp_t                                      tbl_rsp_i,
    input  logic                                          tbl_refused_i,
    output logic                                          spare_clear_o,
    output logic                                          verify_start_o,
    input  spare_status_t                                 spare_status_i,
    // histograms
    output hist_start_t                                   hist_capture_o,
    output hist_req_t                                     hist_req_o,
    input  hist_rsp_t                                     hist_rsp_i,
    input  hist_run_t                                     hist_run_i,
    input  logic                                          hist_busy_i,
    input  logic                                          table_busy_i,
    // fault log
    output logic                                          log_pop_o,
    output logic                                          log_overflow_clear_o,
    input  log_entry_t                                    log_head_i,
    input  logic          [ LOG_COUNT_W-1:0]              log_count_i,
    input  logic                                          log_overflow_i,
    // core state and events
    input  logic          [   NUM_LANES-1:0]              stuck_i,
    input  logic          [   NUM_LANES-1:0][COUNT_W-1:0] overrange_count_i,
    input  logic          [NUM_CHANNELS-1:0]              parity_chan_i,
    input  logic                                          overrun_i,
    input  core_status_t                                  status_i,
    input  generation_t                                   generation_i,
    input  coef_bank_t                                    shadow_i,
    input  coef_bank_t                                    active_i,
    input  coef_bank_t                                    lastgood_i,
    input  logic                                          token_i,
    input  verdict_t                                      verdict_i,
    input  coef_event_t                                   event_i,
    input  logic          [     NUM_IRQ-1:0]              irq_event_i
);

  // front end
  logic  take;
  logic  error;
  data_t rdata;
  logic  port;
  logic  port_done;
  logic  port_error;
  data_t port_rdata;

  sco_regs_apb u_apb (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .psel_i      (psel_i),
      .pwrite_i    (pwrite_i),
      .pready_o    (pready_o),
      .prdata_o    (prdata_o),
      .pslverr_o   (pslverr_o),
      .take_o      (take),
      .error_i     (error),
      .rdata_i     (rdata),
      .port_i      (port),
      .port_done_i (port_done),
      .port_error_i(port_error),
      .port_rdata_i(port_rdata)
  );

  // registers
  port_e                                        port_kind;
  tbl_req_t                                     tbl_req;
  hist_req_t                                    hist_req;
  logic                                         hist_upper;
  stats_req_t                                   snap_req;
  data_t                                        snap_hi;
  logic                                         sw_commit;
  logic                                         sw_spare;
  logic                                         count_clear;
  logic       [       NUM_IRQ-1:0]              irq_clear;
  logic                                         irq_enable_write;
  logic       [  NUM_CHANNELS-1:0]              parity_clear;
  logic       [  NUM_COUNTERS-1:0][COUNT_W-1:0] count;
  logic       [       NUM_IRQ-1:0]              irq_raw;
  logic       [       NUM_IRQ-1:0]              irq_enable;
  logic       [  NUM_CHANNELS-1:0]              parity;
  logic                                         capture_busy;
  logic                                         run_table_loop;
  chan_t                                        run_chan;
  logic                                         run_abandoned;
  logic                                         run_done;
  logic                                         snap_full_valid;
  logic                                         snap_half_valid;
  logic       [WINDOW_INDEX_W-1:0]              snap_index;

  sco_regs_file u_file (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .take_i              (take),
      .write_i             (pwrite_i),
      .addr_i              (paddr_i),
      .wdata_i             (pwdata_i),
      .strb_i              (pstrb_i),
      .error_o             (error),
      .rdata_o             (rdata),
      .port_o              (port),
      .port_kind_o         (port_kind),
      .tbl_req_o           (tbl_req),
      .hist_req_o          (hist_req),
      .hist_upper_o        (hist_upper),
      .snap_req_o          (snap_req),
      .snap_hi_i           (snap_hi),
      .cfg_o               (cfg_o),
      .ctrl_o              (ctrl_o),
      .sw_req_o            (sw_req_o),
      .sw_taken_i          (sw_taken_i),
      .sw_cancel_i         (sw_cancel_i),
      .sw_commit_o         (sw_commit),
      .sw_spare_o          (sw_spare),
      .shadow_wr_o         (shadow_wr_o),
      .fault_clear_o       (fault_clear_o),
      .exclude_clear_o     (exclude_clear_o),
      .overrange_clear_o   (overrange_clear_o),
      .count_clear_o       (count_clear),
      .irq_clear_o         (irq_clear),
      .irq_enable_write_o  (irq_enable_write),
      .parity_clear_o      (parity_clear),
      .log_pop_o           (log_pop_o),
      .log_overflow_clear_o(log_overflow_clear_o),
      .spare_clear_o       (spare_clear_o),
      .verify_start_o      (verify_start_o),
      .hist_capture_o      (hist_capture_o),
      .status_i            (status_i),
      .generation_i        (generation_i),
      .shadow_i            (shadow_i),
      .active_i            (active_i),
      .lastgood_i          (lastgood_i),
      .stuck_i             (stuck_i),
      .overrange_count_i   (overrange_count_i),
      .spare_status_i      (spare_status_i),
      .log_head_i          (log_head_i),
      .log_count_i         (log_count_i),
      .log_overflow_i      (log_overflow_i),
      .hist_run_i          (hist_run_i),
      .hist_busy_i         (hist_busy_i),
      .table_busy_i        (table_busy_i),
      .count_i             (count),
      .irq_raw_i           (irq_raw),
      .irq_enable_i        (irq_enable),
      .parity_i            (parity),
      .capture_busy_i      (capture_busy),
      .run_table_loop_i    (run_table_loop),
      .run_chan_i          (run_chan),
      .run_abandoned_i     (run_abandoned),
      .run_done_i          (run_done),
      .snap_full_valid_i   (snap_full_valid),
      .snap_half_valid_i   (snap_half_valid),
      .snap_index_i        (snap_index)
  );

  // counters, interrupts and run records
  sco_regs_events u_events (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .count_clear_i     (count_clear),
      .irq_clear_i       (irq_clear),
      .irq_enable_write_i(irq_enable_write),
      .irq_enable_i      (pwdata_i[NUM_IRQ-1:0]),
      .parity_clear_i    (parity_clear),
      .capture_start_i   (hist_capture_o.valid),
      .verdict_i         (verdict_i),
      .event_i           (event_i),
      .sw_commit_i       (sw_commit),
      .sw_spare_i        (sw_spare),
      .token_i           (token_i),
      .overrun_i         (overrun_i),
      .parity_chan_i     (parity_chan_i),
      .irq_event_i       (irq_event_i),
      .hist_run_i        (hist_run_i),
      .snap_copy_i       (snap_copy_i),
      .window_index_i    (status_i.window_index),
      .count_o           (count),
      .irq_raw_o         (irq_raw),
      .irq_enable_o      (irq_enable),
      .parity_o          (parity),
      .capture_busy_o    (capture_busy),
      .run_table_loop_o  (run_table_loop),
      .run_chan_o        (run_chan),
      .run_abandoned_o   (run_abandoned),
      .run_done_o        (run_done),
      .snap_full_valid_o (snap_full_valid),
      .snap_half_valid_o (snap_half_valid),
      .snap_index_o      (snap_index),
      .irq_o             (irq_o)
  );

  // port sequencer
  sco_regs_ports u_ports (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (take && port && !error),
      .kind_i       (port_kind),
      .tbl_req_i    (tbl_req),
      .hist_req_i   (hist_req),
      .hist_upper_i (hist_upper),
      .snap_req_i   (snap_req),
      .done_o       (port_done),
      .error_o      (port_error),
      .rdata_o      (port_rdata),
      .snap_hi_o    (snap_hi),
      .tbl_req_o    (tbl_req_o),
      .tbl_ready_i  (tbl_ready_i),
      .tbl_rsp_i    (tbl_rsp_i),
      .tbl_refused_i(tbl_refused_i),
      .hist_req_o   (hist_req_o),
      .hist_rsp_i   (hist_rsp_i),
      .snap_req_o   (snap_req_o),
      .snap_gnt_i   (snap_gnt_i),
      .snap_rsp_i   (snap_rsp_i)
  );

  // PENABLE and PPROT carry nothing that the slave needs, since an access is taken on PSEL
  logic unused;
  assign unused = ^{penable_i, pprot_i};

  `SCO_ASSERT_KNOWN(pready_known, pready_o)
  `SCO_ASSERT_KNOWN(irq_known, irq_o)
  `SCO_ASSERT(prdata_on_read, !pready_o |-> prdata_o == '0 && !pslverr_o)

endmodule
