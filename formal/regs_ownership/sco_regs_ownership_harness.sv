module sco_regs_ownership_harness
  import sco_pkg::*;
  import sco_regs_pkg::*;
(
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input logic                                          psel_i,
    input logic                                          penable_i,
    input logic                                          pwrite_i,
    input logic          [  APB_ADDR_W-1:0]              paddr_i,
    input logic          [  APB_DATA_W-1:0]              pwdata_i,
    input logic          [APB_DATA_W/8-1:0]              pstrb_i,
    input logic          [             2:0]              pprot_i,
    input logic                                          sw_taken_i,
    input logic                                          sw_cancel_i,
    input logic                                          snap_gnt_i,
    input stats_rsp_t                                    snap_rsp_i,
    input logic          [             1:0]              snap_copy_i,
    input logic                                          tbl_ready_i,
    input tbl_rsp_t                                      tbl_rsp_i,
    input logic                                          tbl_refused_i,
    input spare_status_t                                 spare_status_i,
    input hist_rsp_t                                     hist_rsp_i,
    input hist_run_t                                     hist_run_i,
    input logic                                          hist_busy_i,
    input logic                                          table_busy_i,
    input log_entry_t                                    log_head_i,
    input logic          [ LOG_COUNT_W-1:0]              log_count_i,
    input logic                                          log_overflow_i,
    input logic          [   NUM_LANES-1:0]              stuck_i,
    input logic          [   NUM_LANES-1:0][COUNT_W-1:0] overrange_count_i,
    input logic          [NUM_CHANNELS-1:0]              parity_chan_i,
    input logic                                          overrun_i,
    input core_status_t                                  status_i,
    input generation_t                                   generation_i,
    input coef_bank_t                                    shadow_i,
    input coef_bank_t                                    active_i,
    input coef_bank_t                                    lastgood_i,
    input logic                                          token_i,
    input verdict_t                                      verdict_i,
    input coef_event_t                                   event_i,
    input logic          [     NUM_IRQ-1:0]              irq_event_i
);

  // The properties and the rules of the core side are in sco_regs_props, which is bound into
  // sco_regs as in simulation.
  sco_regs u_regs (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .psel_i              (psel_i),
      .penable_i           (penable_i),
      .pwrite_i            (pwrite_i),
      .paddr_i             (paddr_i),
      .pwdata_i            (pwdata_i),
      .pstrb_i             (pstrb_i),
      .pprot_i             (pprot_i),
      .pready_o            (),
      .prdata_o            (),
      .pslverr_o           (),
      .irq_o               (),
      .cfg_o               (),
      .ctrl_o              (),
      .sw_req_o            (),
      .sw_taken_i          (sw_taken_i),
      .sw_cancel_i         (sw_cancel_i),
      .shadow_wr_o         (),
      .fault_clear_o       (),
      .overrange_clear_o   (),
      .exclude_clear_o     (),
      .snap_req_o          (),
      .snap_gnt_i          (snap_gnt_i),
      .snap_rsp_i          (snap_rsp_i),
      .snap_copy_i         (snap_copy_i),
      .tbl_req_o           (),
      .tbl_ready_i         (tbl_ready_i),
      .tbl_rsp_i           (tbl_rsp_i),
      .tbl_refused_i       (tbl_refused_i),
      .spare_clear_o       (),
      .verify_start_o      (),
      .spare_status_i      (spare_status_i),
      .hist_capture_o      (),
      .hist_req_o          (),
      .hist_rsp_i          (hist_rsp_i),
      .hist_run_i          (hist_run_i),
      .hist_busy_i         (hist_busy_i),
      .table_busy_i        (table_busy_i),
      .log_pop_o           (),
      .log_overflow_clear_o(),
      .log_head_i          (log_head_i),
      .log_count_i         (log_count_i),
      .log_overflow_i      (log_overflow_i),
      .stuck_i             (stuck_i),
      .overrange_count_i   (overrange_count_i),
      .parity_chan_i       (parity_chan_i),
      .overrun_i           (overrun_i),
      .status_i            (status_i),
      .generation_i        (generation_i),
      .shadow_i            (shadow_i),
      .active_i            (active_i),
      .lastgood_i          (lastgood_i),
      .token_i             (token_i),
      .verdict_i           (verdict_i),
      .event_i             (event_i),
      .irq_event_i         (irq_event_i)
  );

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

endmodule
