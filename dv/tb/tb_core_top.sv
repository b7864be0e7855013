`define SCO_TOP_CORE dut.u_core
`define SCO_TOP_LUTPOOL dut.u_core.u_datapath.u_lutpool

module tb_core_top;

  timeunit 1ps;
  timeprecision 1ps;

  import sco_pkg::*;
  import sco_tb_pkg::*;
  import sco_core_tb_pkg::*;

  localparam int unsigned HALF_PERIOD = 1250;
  localparam int unsigned SAMPLE_DELAY = 625;
  localparam int unsigned RAM_BIT_W = $clog2(2 * ENTRY_W);
  localparam int unsigned APB_WAIT_LIMIT = NUM_PAIRS + 10;

  logic                  clk;
  logic                  rst_n;
  logic                  adc_valid;
  code_t [NUM_LANES-1:0] adc_code;
  logic [NUM_LANES-1:0]  adc_ovr;
  logic                  tvalid;
  logic                  tready;
  logic [TDATA_W-1:0]    tdata;
  logic [TUSER_W-1:0]    tuser;
  apb_req_t              apb_request;
  logic                  pready;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pslverr;
  logic                  irq;

  sco_core_top_bench bench;
  logic [NUM_CHANNELS-1:0] parity_history [HISTORY_DEPTH];

  // strobe, read mask and wait bounds of every access, in file order
  typedef struct {
    logic [APB_DATA_W/8-1:0] strobe;
    logic [APB_DATA_W-1:0]   mask;
    int                      min_wait;
    int                      max_wait;
    bit                      early;
  } access_extra_t;

  access_extra_t extras[$];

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

  // parity flips through the same backdoor as tb_core
  event flip_event;
  int unsigned flip_table;
  logic [PAIR_W-1:0] flip_address;
  logic [RAM_BIT_W-1:0] flip_bit;

  for (genvar table_index = 0; table_index < NUM_TABLES; table_index++) begin : gen_flip
    always @(flip_event) begin
      if (flip_table == table_index) begin
        `SCO_TOP_LUTPOOL.gen_table[table_index].u_ram.flip(flip_address, flip_bit);
      end
    end
  end

  function automatic bit read_extras(string directory);
    int file;
    string line;
    int strobe;
    int mask;
    int early;
    access_extra_t extra;
    file = $fopen({directory, "/apb.txt"}, "r");
    if (file == 0) begin
      return 1'b0;
    end
    while ($fgets(line, file)) begin
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") begin
        continue;
      end
      if ($sscanf(line, "%h %h %d %d %d", strobe, mask, extra.min_wait, extra.max_wait, early) != 5)
      begin
        $fatal(1, "bad apb.txt line: %s", line);
      end
      extra.strobe = strobe[APB_DATA_W/8-1:0];
      extra.mask = mask;
      extra.early = early != 0;
      extras.push_back(extra);
    end
    $fclose(file);
    return 1'b1;
  endfunction

  function automatic int history_index(longint cycle);
    return int'(cycle % longint'(HISTORY_DEPTH));
  endfunction

  function automatic void check_parity(sco_expected_frame entry);
    logic [NUM_CHANNELS-1:0] expected;
    logic [NUM_CHANNELS-1:0] seen;
    if (entry == null || entry.lost || !entry.expected.valid || !tready) begin
      return;
    end
    expected = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (entry.expected.user[NUM_LANES + lane]) begin
        expected[entry.lanemap[lane % NUM_CHANNELS]] = 1'b1;
      end
    end
    seen = parity_history[history_index(entry.drive_cycle + longint'(PARITY_LATENCY))];
    if (seen !== expected) begin
      bench.tally.fail($sformatf("%s frame %0d (stim.txt:%0d) cycle %0d parity_chan_o expected %h seen %h",
                                 bench.directory, entry.frame_index, entry.line,
                                 entry.drive_cycle + longint'(PARITY_LATENCY), expected, seen));
    end
  endfunction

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
    bench.check_port("cfg_i", 1024'(bench.cfg), 1024'(`SCO_TOP_CORE.cfg_i));
    bench.check_port("ctrl_i", 1024'(bench.ctrl), 1024'(`SCO_TOP_CORE.ctrl_i));

    // the map and the spare channel count only with their request bits
    request_seen = `SCO_TOP_CORE.sw_req_i;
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

    shadow_seen = `SCO_TOP_CORE.shadow_wr_i;
    bench.check_port("shadow_wr_i.valid", 1024'(bench.shadow.valid), 1024'(shadow_seen.valid));
    if (bench.shadow.valid) begin
      bench.check_port("shadow_wr_i.kind", 1024'(bench.shadow.kind), 1024'(shadow_seen.kind));
      bench.check_port("shadow_wr_i.chan", 1024'(bench.shadow.chan), 1024'(shadow_seen.chan));
      bench.check_port("shadow_wr_i.value", 1024'(shadow_field(bench.shadow)),
                       1024'(shadow_field(shadow_seen)));
    end
    bench.check_port("fault_clear_i", 1024'(bench.fault_clear),
                     1024'(`SCO_TOP_CORE.fault_clear_i));
    bench.check_port("overrange_clear_i", 1024'(bench.overrange_clear),
                     1024'(`SCO_TOP_CORE.overrange_clear_i));
    bench.check_port("exclude_clear_i", 1024'(bench.exclude_clear),
                     1024'(`SCO_TOP_CORE.exclude_clear_i));
    bench.check_port("log_pop_i", 1024'(bench.log_pop), 1024'(`SCO_TOP_CORE.log_pop_i));
    bench.check_port("log_overflow_clear_i", 1024'(bench.log_clear),
                     1024'(`SCO_TOP_CORE.log_overflow_clear_i));
    bench.check_port("spare_clear_i", 1024'(bench.clear), 1024'(`SCO_TOP_CORE.spare_clear_i));
    bench.check_port("verify_start_i", 1024'(verify_expected),
                     1024'(`SCO_TOP_CORE.verify_start_i));

    // requests count with their valid bit, and an idle port carries any payload
    tbl_seen = `SCO_TOP_CORE.tbl_req_i;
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
                     1024'(`SCO_TOP_CORE.hist_capture_i.valid ? `SCO_TOP_CORE.hist_capture_i
                                                             : hist_start_t'('0)));
    hist_seen = `SCO_TOP_CORE.hist_req_i;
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
    beat_t seen;
    core_outputs_t outputs;
    sco_expected_frame entry;
    longint drive_time;
    spare_status_t spare_seen;
    tbl_req_t tbl_expected;
    logic verify_expected;
    apb_rsp_t response;
    sco_apb_access started;
    access_extra_t extra;
    int waits;
    bit completing;
    bit reading;

    if (!$value$plusargs("vectors=%s", directory)) begin
      $fatal(1, "missing +vectors=DIR");
    end
    if (!$value$plusargs("capture=%s", capture_path)) begin
      capture_path = "";
    end
    if (!$value$plusargs("watchdog=%d", watchdog)) begin
      watchdog = 100000;
    end
    bench = new(directory, APB_WAIT_LIMIT);
    if (!bench.open(capture_path) || !read_extras(directory)) begin
      $fatal(1, "cannot open the vectors in %s", directory);
    end
    started = null;

    forever begin
      drive_time = $time;
      bench.plan();
      if (bench.cycle == 0) begin
        rst_n = 1'b1;
        #1;
      end
      rst_n = bench.rst_n;
      adc_valid = bench.frame.valid;
      adc_code = bench.frame.code;
      adc_ovr = bench.frame.overrange;
      tready = bench.ready;
      apb_request = bench.apb.drive(bench.port_enable(), bench.first_after_reset);
      if (bench.apb.current != null && bench.apb.current != started) begin
        started = bench.apb.current;
        waits = 0;
        if (extras.size() == 0) begin
          bench.tally.fail($sformatf("%s apb.txt ends before %s", directory, bench.apb.where()));
          extra = '{strobe: '1, mask: '1, min_wait: 0, max_wait: 0, early: 1'b0};
        end else begin
          extra = extras.pop_front();
        end
      end
      if (apb_request.psel) begin
        apb_request.pstrb = extra.strobe;
        if (extra.early) begin
          apb_request.penable = 1'b1;
        end
      end
      bench.spare.drive(bench.port_enable(), tbl_expected, verify_expected);
      foreach (bench.flips[index]) begin
        flip_table = bench.flips[index].table_index;
        flip_address = PAIR_W'(bench.flips[index].entry >> 1);
        flip_bit = RAM_BIT_W'((bench.flips[index].entry & 1) * ENTRY_W
                              + bench.flips[index].bit_index);
        ->flip_event;
        #1;
      end

      #(longint'(SAMPLE_DELAY) - ($time - drive_time));
      parity_history[history_index(bench.cycle)] = `SCO_TOP_CORE.parity_chan_o;
      seen.valid = tvalid;
      seen.user = tuser;
      seen.data = tdata;
      entry = bench.stream.sample(bench.cycle, seen, tready, 1'b1, `SCO_TOP_CORE.overrun_o,
                                  bench.reset_start);
      if (!bench.reset_start) begin
        check_parity(entry);
      end
      if (!bench.in_reset && bench.origin >= 0) begin
        check_inputs(tbl_expected, verify_expected);
      end

      // apb response
      completing = bench.apb.phase == sco_apb_master::PHASE_ACCESS && pready === 1'b1;
      reading = completing && !bench.apb.current.write;
      if (!bench.in_reset) begin
        if (!reading && prdata !== '0) begin
          bench.tally.fail($sformatf("%s cycle %0d prdata %h outside a completing read", directory,
                                     bench.relative_cycle(), prdata));
        end
        if (!completing && pslverr !== 1'b0) begin
          bench.tally.fail($sformatf("%s cycle %0d pslverr %b outside a completing access",
                                     directory, bench.relative_cycle(), pslverr));
        end
      end
      response.pready = pready;
      response.prdata = prdata;
      response.pslverr = pslverr;
      if (bench.apb.phase == sco_apb_master::PHASE_ACCESS) begin
        if (completing) begin
          if (waits < extra.min_wait || waits > extra.max_wait) begin
            bench.tally.fail($sformatf("%s cycle %0d %s completed after %0d wait states, expected %0d to %0d",
                                       directory, bench.relative_cycle(), bench.apb.where(), waits,
                                       extra.min_wait, extra.max_wait));
          end
          if (reading) begin
            response.prdata = (prdata & extra.mask) | (bench.apb.current.data & ~extra.mask);
          end
        end else begin
          waits++;
        end
      end
      bench.apb.sample(response);
      if (bench.in_reset && !bench.reset_start) begin
        bench.check_low("PREADY", pready);
      end
      // no access writes IRQ_ENABLE, so the interrupt stays low
      if (irq !== 1'b0) begin
        bench.tally.fail($sformatf("%s cycle %0d irq_o %b with every enable clear", directory,
                                   bench.relative_cycle(), irq));
      end

      // the core's own checks, on its outputs inside sco_top
      spare_seen = `SCO_TOP_CORE.spare_status_o;
      if (bench.spare.passes.size() == 0) begin
        spare_seen.done = 1'b0;
      end
      bench.spare.sample(bench.cycle, `SCO_TOP_CORE.tbl_ready_o, `SCO_TOP_CORE.tbl_rsp_o,
                         `SCO_TOP_CORE.tbl_refused_o, spare_seen,
                         `SCO_TOP_CORE.spare_status_o.locked, bench.reset_start);
      if (!bench.in_reset) begin
        bench.sample_hist(`SCO_TOP_CORE.hist_busy_o, `SCO_TOP_CORE.hist_rsp_o);
      end
      outputs.token = `SCO_TOP_CORE.token_o;
      outputs.generation = `SCO_TOP_CORE.generation_o;
      outputs.event_seen = `SCO_TOP_CORE.event_o;
      outputs.verdict = `SCO_TOP_CORE.verdict_o;
      outputs.log_entry = `SCO_TOP_CORE.log_o;
      outputs.status = `SCO_TOP_CORE.status_o;
      outputs.shadow = `SCO_TOP_CORE.shadow_o;
      outputs.active = `SCO_TOP_CORE.active_o;
      outputs.lastgood = `SCO_TOP_CORE.lastgood_o;
      outputs.taken = `SCO_TOP_CORE.sw_taken_o;
      outputs.cancel = `SCO_TOP_CORE.sw_cancel_o;
      outputs.hist_run = `SCO_TOP_CORE.hist_run_o;
      outputs.log_head = `SCO_TOP_CORE.log_head_o;
      outputs.log_count = `SCO_TOP_CORE.log_count_o;
      outputs.log_overflow = `SCO_TOP_CORE.log_overflow_o;
      outputs.irq = `SCO_TOP_CORE.irq_event_o;
      outputs.spare_status = `SCO_TOP_CORE.spare_status_o;
      bench.sample_outputs(outputs);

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

    if (extras.size() != 0) begin
      bench.tally.fail($sformatf("%s %0d apb.txt lines left over", directory, extras.size()));
    end
    $display("%s: %0d APB accesses completed, %0d core input checks, %0d input mismatches",
             directory, bench.apb.completed, bench.port_checks, bench.port_failures);
    if (!bench.summary()) begin
      $fatal(1, "tb_core_top failed");
    end
    $finish;
  end

endmodule
