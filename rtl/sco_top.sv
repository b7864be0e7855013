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

  // calibration side, reset generation until the calibration units are in
  generation_t                                   pending;
  tbl_req_t                                      tbl_req;
  code_frame_t                                   code_frame;
  sample_frame_t                                 sample_frame;
  spare_status_t                                 spare_status;
  tbl_rsp_t                                      tbl_rsp;
  logic          [   NUM_LANES-1:0]              stuck;
  logic          [   NUM_LANES-1:0][COUNT_W-1:0] overrange_count;
  logic          [NUM_CHANNELS-1:0]              parity_chan;
  logic                                          tbl_ready;
  logic                                          tbl_refused;
  logic                                          overrun;

  assign pending = generation_reset();
  assign tbl_req = '0;

  sco_datapath u_datapath (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .adc_valid_i      (adc_valid_i),
      .adc_code_i       (adc_code_i),
      .adc_ovr_i        (adc_ovr_i),
      .token_i          (1'b0),
      .pending_i        (pending),
      .stuck_threshold_i('0),
      .overrange_clear_i(1'b0),
      .stuck_o          (stuck),
      .overrange_count_o(overrange_count),
      .code_frame_o     (code_frame),
      .parity_chan_o    (parity_chan),
      .sample_frame_o   (sample_frame),
      .tbl_req_i        (tbl_req),
      .tbl_ready_o      (tbl_ready),
      .tbl_rsp_o        (tbl_rsp),
      .tbl_refused_o    (tbl_refused),
      .spare_lock_i     (1'b0),
      .spare_clear_i    (1'b0),
      .verify_start_i   (1'b0),
      .spare_status_o   (spare_status),
      .m_axis_tvalid_o  (m_axis_tvalid_o),
      .m_axis_tready_i  (m_axis_tready_i),
      .m_axis_tdata_o   (m_axis_tdata_o),
      .m_axis_tuser_o   (m_axis_tuser_o),
      .overrun_o        (overrun)
  );

  // apb: every access is refused until the register file is in
  assign pready_o  = rst_n;
  assign pslverr_o = rst_n && psel_i && penable_i;
  assign prdata_o  = '0;
  assign irq_o     = 1'b0;

  // outputs not yet consumed
  logic unused;
  assign unused = ^{code_frame, sample_frame, spare_status, tbl_rsp, stuck, overrange_count,
                    parity_chan, tbl_ready, tbl_refused, overrun, pwrite_i, paddr_i, pwdata_i,
                    pstrb_i, pprot_i};

  `SCO_ASSERT_KNOWN(tvalid_known_a, m_axis_tvalid_o)
  `SCO_ASSERT_KNOWN(pready_known_a, pready_o)
  `SCO_ASSERT_KNOWN(irq_known_a, irq_o)

endmodule
