module tb_xstart;

  timeunit 1ps;
  timeprecision 1ps;

  import sco_pkg::*;

  localparam int unsigned HALF_PERIOD = 1250;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned CHECK_CYCLES = 400;

  logic                    clk;
  logic                    rst_n;
  logic                    adc_valid;
  code_t [NUM_LANES-1:0]   adc_code;
  logic [NUM_LANES-1:0]    adc_ovr;
  logic                    tvalid;
  logic                    tready;
  logic [TDATA_W-1:0]      tdata;
  logic [TUSER_W-1:0]      tuser;
  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic [APB_ADDR_W-1:0]   paddr;
  logic [APB_DATA_W-1:0]   pwdata;
  logic [APB_DATA_W/8-1:0] pstrb;
  logic [2:0]              pprot;
  logic                    pready;
  logic [APB_DATA_W-1:0]   prdata;
  logic                    pslverr;
  logic                    irq;

  sco_top u_dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .adc_valid_i    (adc_valid),
    .adc_code_i     (adc_code),
    .adc_ovr_i      (adc_ovr),
    .m_axis_tvalid_o(tvalid),
    .m_axis_tready_i(tready),
    .m_axis_tdata_o (tdata),
    .m_axis_tuser_o (tuser),
    .psel_i         (psel),
    .penable_i      (penable),
    .pwrite_i       (pwrite),
    .paddr_i        (paddr),
    .pwdata_i       (pwdata),
    .pstrb_i        (pstrb),
    .pprot_i        (pprot),
    .pready_o       (pready),
    .prdata_o       (prdata),
    .pslverr_o      (pslverr),
    .irq_o          (irq)
  );

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  // Only the reset and the valid and select inputs are driven. Every register, RAM word and
  // data input stays unknown, as after power-up.
  initial begin
    int unsigned unknown;
    rst_n = 1'b0;
    adc_valid = 1'b0;
    adc_code = 'x;
    adc_ovr = 'x;
    tready = 1'b1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 'x;
    paddr = 'x;
    pwdata = 'x;
    pstrb = 'x;
    pprot = 'x;

    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    unknown = 0;
    for (int unsigned cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(posedge clk);
      #(HALF_PERIOD / 2);
      if ($isunknown({tvalid, tuser, pready, pslverr, irq})) begin
        if (unknown < 10) begin
          $display("FAIL cycle %0d after reset: tvalid %b tuser %h pready %b pslverr %b irq %b",
                   cycle, tvalid, tuser, pready, pslverr, irq);
        end
        unknown++;
      end
    end

    if (unknown != 0) begin
      $display("0 passed, 1 failed (%0d cycles with an unknown control output)", unknown);
      $error("control output unknown after reset");
    end else begin
      $display("1 passed, 0 failed (%0d cycles after reset, every control output known)",
               CHECK_CYCLES);
    end
    $finish;
  end

endmodule
