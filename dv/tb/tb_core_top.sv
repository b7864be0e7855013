`define SCO_CORE dut.u_core
`define SCO_LUTPOOL dut.u_core.u_datapath.u_lutpool

module tb_core_top;

  timeunit 1ps;
  timeprecision 1ps;

  import sco_pkg::*;
  import sco_tb_pkg::*;
  import sco_core_tb_pkg::*;

  // a spare access waits up to 2^(N-1) + 10 cycles and a SNAP_LO read up to 4096
  localparam int unsigned SNAP_WAIT_LIMIT = 4096;
  localparam int unsigned APB_WAIT_LIMIT = NUM_PAIRS + 10 > SNAP_WAIT_LIMIT ? NUM_PAIRS + 10
                                                                            : SNAP_WAIT_LIMIT;

  `include "sco_top_harness.svh"
  `include "sco_flip.svh"
  `include "sco_core_probe.svh"

  sco_core_top_bench bench;
  sco_parity_checker parity;
  sco_apb_extras     extras;

  // the shadow value is compared in the bits of its field, since the core takes no more
  function automatic logic [31:0] shadow_field(shadow_wr_t write);
    case (write.kind)
      KIND_OFFSET: return write.value & ((32'd1 << FINE_W) - 1);
      KIND_GAIN:   return write.value & ((32'd1 << GAIN_W) - 1);
      default:     return write.value & ((32'd1 << SKEW_W) - 1);
    endcase
  endfunction

  // every core input against the port lines of this cycle
  function automatic void check_inputs(tbl_req_t tbl_expected, logic verify_expected);
    sw_req_t request_seen;
    sw_req_t request_expected;
    shadow_wr_t shadow_seen;
    tbl_req_t tbl_seen;
    hist_req_t hist_seen;
    hist_req_t hist_expected;
    bench.check_port("cfg_i", 1024'(bench.cfg), 1024'(`SCO_CORE.cfg_i));
    bench.check_port("ctrl_i", 1024'(bench.ctrl), 1024'(`SCO_CORE.ctrl_i));

    // the map and the spare channel count only with their request bits
    request_seen = `SCO_CORE.sw_req_i;
    request_expected = bench.request;
    if (!request_expected.map_apply) begin
      request_seen.map = '0;
      request_expected.map = '0;
    end
    if (!request_expected.spare_commit) begin
      request_seen.spare_chan = '0;
      request_expected.spare_chan = '0;
    end
    bench.check_port("sw_req_i", 1024'(request_expected), 1024'(request_seen));

    shadow_seen = `SCO_CORE.shadow_wr_i;
    bench.check_port("shadow_wr_i.valid", 1024'(bench.shadow.valid), 1024'(shadow_seen.valid));
    if (bench.shadow.valid) begin
      bench.check_port("shadow_wr_i.kind", 1024'(bench.shadow.kind), 1024'(shadow_seen.kind));
      bench.check_port("shadow_wr_i.chan", 1024'(bench.shadow.chan), 1024'(shadow_seen.chan));
      bench.check_port("shadow_wr_i.value", 1024'(shadow_field(bench.shadow)),
                       1024'(shadow_field(shadow_seen)));
    end
    bench.check_port("fault_clear_i", 1024'(bench.fault_clear),
                     1024'(`SCO_CORE.fault_clear_i));
    bench.check_port("overrange_clear_i", 1024'(bench.overrange_clear),
                     1024'(`SCO_CORE.overrange_clear_i));
    bench.check_port("exclude_clear_i", 1024'(bench.exclude_clear),
                     1024'(`SCO_CORE.exclude_clear_i));
    bench.check_port("log_pop_i", 1024'(bench.log_pop), 1024'(`SCO_CORE.log_pop_i));
    bench.check_port("log_overflow_clear_i", 1024'(bench.log_clear),
                     1024'(`SCO_CORE.log_overflow_clear_i));
    bench.check_port("spare_clear_i", 1024'(bench.clear), 1024'(`SCO_CORE.spare_clear_i));
    bench.check_port("verify_start_i", 1024'(verify_expected),
                     1024'(`SCO_CORE.verify_start_i));

    // requests count with their valid bit, and an idle port carries any payload
    tbl_seen = `SCO_CORE.tbl_req_i;
    bench.check_port("tbl_req_i.valid", 1024'(tbl_expected.valid), 1024'(tbl_seen.valid));
    if (tbl_expected.valid) begin
      if (!tbl_expected.write) begin
        tbl_seen.data = '0;
        tbl_seen.writer = WRITER_NONE;
      end else begin
        tbl_seen.copy = '0;
      end
      bench.check_port("tbl_req_i", 1024'(tbl_expected), 1024'(tbl_seen));
    end
    bench.check_port("hist_capture_i", 1024'(bench.capture_start),
                     1024'(`SCO_CORE.hist_capture_i.valid ? `SCO_CORE.hist_capture_i
                                                             : hist_start_t'('0)));
    hist_seen = `SCO_CORE.hist_req_i;
    hist_expected = bench.hist_request;
    if (!hist_expected.valid) begin
      hist_seen = hist_seen.valid ? hist_seen : hist_req_t'('0);
    end else if (!hist_expected.write) begin
      hist_seen.wdata = '0;
    end
    bench.check_port("hist_req_i", 1024'(hist_expected), 1024'(hist_seen));
  endfunction

  // inputs change at the falling edge and outputs are sampled a quarter period later
  initial begin
    string directory;
    string capture_path;
    int watchdog;
    longint drive_time;
    tbl_req_t tbl_expected;
    logic verify_expected;
    apb_rsp_t response;

    replay_plusargs(directory, capture_path, watchdog);
    bench = new(directory, APB_WAIT_LIMIT);
    parity = new(directory, bench.tally);
    extras = new(directory, bench.tally);
    if (!bench.open(capture_path) || !extras.read()) begin
      $fatal(1, "cannot open the vectors in %s", directory);
    end

    forever begin
      drive_time = $time;
      bench.plan();
      raise_first_reset(bench);
      drive_stream(bench);
      apb_request = extras.drive(bench.apb, bench.apb.drive(bench.port_enable(),
                                                            bench.first_after_reset));
      bench.spare.drive(bench.port_enable(), tbl_expected, verify_expected);
      flip_bits(bench.flips);

      #(longint'(SAMPLE_DELAY) - ($time - drive_time));
      sample_stream_parity(bench, parity, `SCO_CORE.parity_chan_o, `SCO_CORE.overrun_o);
      if (!bench.in_reset && bench.origin >= 0) begin
        check_inputs(tbl_expected, verify_expected);
      end

      response.pready = pready;
      response.prdata = prdata;
      response.pslverr = pslverr;
      bench.apb.sample(extras.sample(bench.apb, response, bench.in_reset, bench.relative_cycle()));
      if (bench.in_reset && !bench.reset_start) begin
        bench.check_low("PREADY", pready);
      end
      // no access writes IRQ_ENABLE, so the interrupt stays low
      if (irq !== 1'b0) begin
        bench.tally.fail($sformatf("%s cycle %0d irq_o %b with every enable clear", directory,
                                   bench.relative_cycle(), irq));
      end

      // the core's own checks, on its outputs inside sco_top
      sample_core(bench);

      if (bench.stop(watchdog)) begin
        break;
      end
      @(negedge clk);
    end

    extras.finish();
    $display("%s: %0d APB accesses completed, %0d core input checks, %0d input mismatches",
             directory, bench.apb.completed, bench.port_checks, bench.port_failures);
    if (!bench.summary()) begin
      $fatal(1, "tb_core_top failed");
    end
    $finish;
  end

endmodule
