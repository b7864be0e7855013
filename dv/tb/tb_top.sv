module tb_top;

  timeunit 1ps;
  timeprecision 1ps;

  import sco_pkg::*;
  import sco_tb_pkg::*;

  localparam int unsigned HALF_PERIOD = 1250;
  localparam int unsigned SAMPLE_DELAY = 625;

  logic                    clk;
  logic                    rst_n;
  logic                    adc_valid;
  code_t [NUM_LANES-1:0]   adc_code;
  logic [NUM_LANES-1:0]    adc_ovr;
  logic                    tvalid;
  logic                    tready;
  logic [TDATA_W-1:0]      tdata;
  logic [TUSER_W-1:0]      tuser;
  apb_req_t                apb_request;
  logic                    pready;
  logic [APB_DATA_W-1:0]   prdata;
  logic                    pslverr;
  logic                    irq;

  sco_bench bench;

  initial begin
    clk = 1'b0;
    forever begin
      #(HALF_PERIOD) clk = ~clk;
    end
  end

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

  // inputs change at the falling edge and outputs are sampled a quarter period later
  initial begin
    string directory;
    string capture_path;
    int apb_max_wait;
    int watchdog;
    beat_t seen;
    apb_rsp_t response;

    if (!$value$plusargs("vectors=%s", directory)) begin
      $fatal(1, "missing +vectors=DIR");
    end
    if (!$value$plusargs("capture=%s", capture_path)) begin
      capture_path = "";
    end
    if (!$value$plusargs("apb_wait=%d", apb_max_wait)) begin
      apb_max_wait = 0;
    end
    if (!$value$plusargs("watchdog=%d", watchdog)) begin
      watchdog = 100000;
    end
    bench = new(directory, 1'b0, apb_max_wait);
    if (!bench.open(capture_path)) begin
      $fatal(1, "cannot open the vectors in %s", directory);
    end

    forever begin
      bench.plan();
      rst_n = bench.rst_n;
      adc_valid = bench.frame.valid;
      adc_code = bench.frame.code;
      adc_ovr = bench.frame.overrange;
      tready = bench.ready;
      apb_request = bench.apb.drive(bench.port_enable(), bench.first_after_reset);

      #(SAMPLE_DELAY);
      seen.valid = tvalid;
      seen.user = tuser;
      seen.data = tdata;
      void'(bench.stream.sample(bench.cycle, seen, tready, 1'b0, 1'b0, bench.reset_start));
      response.pready = pready;
      response.prdata = prdata;
      response.pslverr = pslverr;
      bench.apb.sample(response);
      bench.check_low("PREADY", pready);
      bench.check_low("irq", irq);

      if (bench.finished()) begin
        break;
      end
      if (bench.stalled(watchdog)) begin
        $display("FAIL %s watchdog expired after %0d cycles without progress", directory,
                 watchdog);
        bench.tally.record(1'b0);
        break;
      end
      @(negedge clk);
    end

    if (!bench.summary()) begin
      $fatal(1, "tb_top failed");
    end
    $finish;
  end

endmodule
