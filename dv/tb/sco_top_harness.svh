  `include "sco_clock.svh"
  `include "sco_stream_ports.svh"

  apb_req_t              apb_request;
  logic                  pready;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pslverr;
  logic                  irq;

  sco_top dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .adc_valid_i    (adc_valid),
    .adc_code_i     (adc_code),
    .adc_ovr_i      (adc_ovr),
    .m_axis_tvalid_o(tvalid),
    .m_axis_tready_i(tready),
    .m_axis_tdata_o (tdata),
    .m_axis_tuser_o (tuser),
    .psel_i         (apb_request.psel),
    .penable_i      (apb_request.penable),
    .pwrite_i       (apb_request.pwrite),
    .paddr_i        (apb_request.paddr),
    .pwdata_i       (apb_request.pwdata),
    .pstrb_i        (apb_request.pstrb),
    .pprot_i        (apb_request.pprot),
    .pready_o       (pready),
    .prdata_o       (prdata),
    .pslverr_o      (pslverr),
    .irq_o          (irq)
  );
