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

  localparam int unsigned MAX_HYPOTHESES = 32;

  // per-access strobe, read mask and wait bounds, and the expected irq_o of every frame line
  typedef struct {
    logic [APB_DATA_W/8-1:0] strobe;
    logic [APB_DATA_W-1:0]   mask;
    int                      min_wait;
    int                      max_wait;
    bit                      early;
    int                      count;
    logic [APB_DATA_W-1:0]   data[MAX_HYPOTHESES];
    logic [APB_DATA_W-1:0]   data_mask[MAX_HYPOTHESES];
    logic                    error[MAX_HYPOTHESES];
  } access_extra_t;

  access_extra_t extras[$];
  string         irq_levels[$];
  bit            has_extras;
  bit            has_irq;

  // timings left open by the specification are run as hypotheses, and every check keeps those
  // that allow what is seen
  logic [MAX_HYPOTHESES-1:0] hypotheses;
  bit                        hypotheses_failed;

  function automatic bit read_lines(string path, ref string lines[$]);
    int file;
    string line;
    file = $fopen(path, "r");
    if (file == 0) begin
      return 1'b0;
    end
    while ($fgets(line, file)) begin
      if (line.len() > 0 && line[line.len()-1] == "\n") begin
        line = line.substr(0, line.len() - 2);
      end
      if (line.len() == 0 || line[0] == "#") begin
        continue;
      end
      lines.push_back(line);
    end
    $fclose(file);
    return 1'b1;
  endfunction

  function automatic void words(string text, ref string tokens[$]);
    int start;
    tokens.delete();
    start = -1;
    for (int index = 0; index <= text.len(); index++) begin
      if (index == text.len() || text[index] == " ") begin
        if (start >= 0) begin
          tokens.push_back(text.substr(start, index - 1));
        end
        start = -1;
      end else if (start < 0) begin
        start = index;
      end
    end
  endfunction

  function automatic void read_extras(string directory);
    string lines[$];
    string tokens[$];
    access_extra_t extra;
    int strobe;
    int early;
    int data;
    int mask;
    int error;
    has_extras = read_lines({directory, "/apb.txt"}, lines);
    foreach (lines[index]) begin
      words(lines[index], tokens);
      if (tokens.size() < 5 || tokens.size() > 5 + MAX_HYPOTHESES
          || $sscanf(lines[index], "%h %h %d %d %d", strobe, mask, extra.min_wait, extra.max_wait,
                     early) != 5) begin
        $fatal(1, "bad apb.txt line %0d", index);
      end
      extra.strobe = strobe[APB_DATA_W/8-1:0];
      extra.mask = mask;
      extra.early = early != 0;
      extra.count = tokens.size() - 5;
      for (int hypothesis = 0; hypothesis < extra.count; hypothesis++) begin
        if ($sscanf(tokens[5 + hypothesis], "%h/%h/%d", data, mask, error) != 3) begin
          $fatal(1, "bad apb.txt line %0d", index);
        end
        extra.data[hypothesis] = data;
        extra.data_mask[hypothesis] = mask;
        extra.error[hypothesis] = error[0];
      end
      extras.push_back(extra);
    end
    has_irq = read_lines({directory, "/irq.txt"}, irq_levels);
  endfunction

  function automatic void keep(logic [MAX_HYPOTHESES-1:0] allowed, string what);
    if (hypotheses_failed) begin
      return;
    end
    hypotheses &= allowed;
    if (hypotheses == '0) begin
      hypotheses_failed = 1'b1;
      bench.tally.fail($sformatf("%s %s: no hypothesis of the model allows it", bench.directory,
                                 what));
    end
  endfunction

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
    sco_apb_access started;
    access_extra_t extra;
    int waits;
    bit completing;
    bit reading;
    int irq_checks;
    logic [MAX_HYPOTHESES-1:0] allowed;
    string level;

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
    read_extras(directory);
    hypotheses = '1;
    hypotheses_failed = 1'b0;
    started = null;
    irq_checks = 0;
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
      if (has_extras && bench.apb.current != null && bench.apb.current != started) begin
        started = bench.apb.current;
        waits = 0;
        if (extras.size() == 0) begin
          bench.tally.fail($sformatf("%s apb.txt ends before %s", directory, bench.apb.where()));
          extra.strobe = '1;
          extra.mask = '1;
          extra.min_wait = 0;
          extra.max_wait = 0;
          extra.early = 1'b0;
          extra.count = 0;
        end else begin
          extra = extras.pop_front();
        end
      end
      if (has_extras && apb_request.psel) begin
        apb_request.pstrb = extra.strobe;
        if (extra.early) begin
          apb_request.penable = 1'b1;
        end
      end

      #(SAMPLE_DELAY);
      seen.valid = tvalid;
      seen.user = tuser;
      seen.data = tdata;
      void'(bench.stream.sample(bench.cycle, seen, tready, 1'b0, 1'b0, bench.reset_start));
      response.pready = pready;
      response.prdata = prdata;
      response.pslverr = pslverr;
      completing = bench.apb.phase == sco_apb_master::PHASE_ACCESS && pready === 1'b1;
      reading = completing && !bench.apb.current.write;
      if (!bench.in_reset) begin
        if (!reading && prdata !== '0) begin
          bench.tally.fail($sformatf("%s cycle %0d prdata %h outside a completing read", directory,
                                     bench.cycle, prdata));
        end
        if (!completing && pslverr !== 1'b0) begin
          bench.tally.fail($sformatf("%s cycle %0d pslverr %b outside a completing access",
                                     directory, bench.cycle, pslverr));
        end
      end
      if (has_extras && bench.apb.phase == sco_apb_master::PHASE_ACCESS) begin
        if (completing) begin
          if (waits < extra.min_wait || waits > extra.max_wait) begin
            bench.tally.fail($sformatf("%s %s completed after %0d wait states, expected %0d to %0d",
                                       directory, bench.apb.where(), waits, extra.min_wait,
                                       extra.max_wait));
          end
          if (extra.count > 0) begin
            allowed = '0;
            for (int hypothesis = 0; hypothesis < extra.count; hypothesis++) begin
              allowed[hypothesis] = pslverr === extra.error[hypothesis]
                  && (!reading || (prdata & extra.data_mask[hypothesis])
                      === (extra.data[hypothesis] & extra.data_mask[hypothesis]));
            end
            keep(allowed, $sformatf("%s pslverr %b prdata %h", bench.apb.where(), pslverr, prdata));
            response.prdata = bench.apb.current.data;
            response.pslverr = bench.apb.current.error;
          end else if (reading) begin
            response.prdata = (prdata & extra.mask) | (bench.apb.current.data & ~extra.mask);
          end
        end else begin
          waits++;
        end
      end
      bench.apb.sample(response);
      if (has_irq && !bench.in_reset && bench.entry != null) begin
        if (bench.entry.frame_index >= irq_levels.size()) begin
          bench.tally.fail($sformatf("%s irq.txt ends before frame %0d", directory,
                                     bench.entry.frame_index));
        end else if (irq_levels[bench.entry.frame_index][0] == "h") begin
          level = irq_levels[bench.entry.frame_index];
          allowed = '0;
          for (int hypothesis = 0; hypothesis < level.len() - 1; hypothesis++) begin
            allowed[hypothesis] = level[hypothesis+1] == "x" || irq === (level[hypothesis+1] == "1");
          end
          irq_checks++;
          keep(allowed, $sformatf("frame %0d (stim.txt:%0d) irq %b", bench.entry.frame_index,
                                  bench.entry.line, irq));
        end else if (irq_levels[bench.entry.frame_index] != "x") begin
          irq_checks++;
          if (irq !== (irq_levels[bench.entry.frame_index] == "1")) begin
            bench.tally.fail($sformatf("%s frame %0d (stim.txt:%0d) irq expected %s seen %b",
                                       directory, bench.entry.frame_index, bench.entry.line,
                                       irq_levels[bench.entry.frame_index], irq));
          end
        end
      end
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

    if (has_extras && extras.size() != 0) begin
      bench.tally.fail($sformatf("%s %0d apb.txt lines left over", directory, extras.size()));
    end
    if (has_irq) begin
      $display("%s: %0d irq checks, hypotheses %b", directory, irq_checks, hypotheses);
    end
    if (!bench.summary()) begin
      $fatal(1, "tb_top failed");
    end
    $finish;
  end

endmodule
