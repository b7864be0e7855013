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

  // calibration core, reset configuration and no software requests until the register file is in
  cal_cfg_t                                      cfg;
  ctrl_t                                         ctrl;
  stats_rsp_t                                    snap_rsp;
  spare_status_t                                 spare_status;
  tbl_rsp_t                                      tbl_rsp;
  core_status_t                                  status;
  generation_t                                   generation;
  coef_bank_t                                    shadow;
  coef_bank_t                                    active;
  coef_bank_t                                    lastgood;
  verdict_t                                      verdict;
  coef_event_t                                   coef_event;
  log_event_t                                    log_entry;
  logic          [   NUM_LANES-1:0]              stuck;
  logic          [   NUM_LANES-1:0][COUNT_W-1:0] overrange_count;
  logic          [NUM_CHANNELS-1:0]              parity_chan;
  logic                                          sw_taken;
  logic                                          sw_cancel;
  logic                                          snap_gnt;
  logic                                          tbl_ready;
  logic                                          tbl_refused;
  logic                                          overrun;
  logic                                          token;

  assign cfg  = cal_cfg_reset();
  assign ctrl = '0;

  sco_core u_core (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .adc_valid_i      (adc_valid_i),
      .adc_code_i       (adc_code_i),
      .adc_ovr_i        (adc_ovr_i),
      .m_axis_tvalid_o  (m_axis_tvalid_o),
      .m_axis_tready_i  (m_axis_tready_i),
      .m_axis_tdata_o   (m_axis_tdata_o),
      .m_axis_tuser_o   (m_axis_tuser_o),
      .cfg_i            (cfg),
      .ctrl_i           (ctrl),
      .sw_req_i         ('0),
      .sw_taken_o       (sw_taken),
      .sw_cancel_o      (sw_cancel),
      .shadow_wr_i      ('0),
      .fault_clear_i    ('0),
      .overrange_clear_i(1'b0),
      .snap_req_i       ('0),
      .snap_gnt_o       (snap_gnt),
      .snap_rsp_o       (snap_rsp),
      .tbl_req_i        ('0),
      .tbl_ready_o      (tbl_ready),
      .tbl_rsp_o        (tbl_rsp),
      .tbl_refused_o    (tbl_refused),
      .spare_clear_i    (1'b0),
      .verify_start_i   (1'b0),
      .spare_status_o   (spare_status),
      .stuck_o          (stuck),
      .overrange_count_o(overrange_count),
      .parity_chan_o    (parity_chan),
      .overrun_o        (overrun),
      .status_o         (status),
      .generation_o     (generation),
      .shadow_o         (shadow),
      .active_o         (active),
      .lastgood_o       (lastgood),
      .token_o          (token),
      .verdict_o        (verdict),
      .event_o          (coef_event),
      .log_o            (log_entry)
  );

  // apb: every access is refused until the register file is in
  assign pready_o  = rst_n;
  assign pslverr_o = rst_n && psel_i && penable_i;
  assign prdata_o  = '0;
  assign irq_o     = 1'b0;

  // outputs not yet consumed
  logic unused;
  assign unused = ^{snap_rsp, spare_status, tbl_rsp, status, generation, shadow, active, lastgood,
                    verdict, coef_event, log_entry, stuck, overrange_count, parity_chan, sw_taken,
                    sw_cancel, snap_gnt, tbl_ready, tbl_refused, overrun, token, pwrite_i, paddr_i,
                    pwdata_i, pstrb_i, pprot_i};

  `SCO_ASSERT_KNOWN(tvalid_known_a, m_axis_tvalid_o)
  `SCO_ASSERT_KNOWN(pready_known_a, pready_o)
  `SCO_ASSERT_KNOWN(irq_known_a, irq_o)

endmodule
