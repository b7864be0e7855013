module tb_top;

  timeunit 1ps;
  timeprecision 1ps;

  import sco_pkg::*;
  import sco_tb_pkg::*;

  `include "sco_top_harness.svh"

  sco_bench      bench;
  sco_apb_extras extras;
  string         irq_levels[$];
  bit            has_irq;

  // timings left open by the specification are run as hypotheses, and every check keeps those
  // that allow what is seen
  logic [MAX_HYPOTHESES-1:0] hypotheses;
  bit                        hypotheses_failed;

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

  // inputs change at the falling edge and outputs are sampled a quarter period later
  initial begin
    string directory;
    string capture_path;
    int apb_max_wait;
    int watchdog;
    apb_rsp_t response;
    bit completing;
    bit reading;
    int irq_checks;
    logic [MAX_HYPOTHESES-1:0] allowed;
    string level;

    replay_plusargs(directory, capture_path, watchdog);
    if (!$value$plusargs("apb_wait=%d", apb_max_wait)) begin
      apb_max_wait = 0;
    end
    bench = new(directory, 1'b0, apb_max_wait);
    extras = new(directory, bench.tally);
    void'(extras.read());
    has_irq = read_lines({directory, "/irq.txt"}, irq_levels);
    hypotheses = '1;
    hypotheses_failed = 1'b0;
    irq_checks = 0;
    if (!bench.open(capture_path)) begin
      $fatal(1, "cannot open the vectors in %s", directory);
    end

    forever begin
      bench.plan();
      drive_stream(bench);
      apb_request = extras.drive(bench.apb, bench.apb.drive(bench.port_enable(),
                                                            bench.first_after_reset));

      #(SAMPLE_DELAY);
      void'(sample_stream(bench, 1'b0, 1'b0));
      response.pready = pready;
      response.prdata = prdata;
      response.pslverr = pslverr;
      completing = bench.apb.phase == sco_apb_master::PHASE_ACCESS && pready === 1'b1;
      reading = completing && !bench.apb.current.write;
      response = extras.sample(bench.apb, response, bench.in_reset, bench.cycle);
      if (completing && extras.present && extras.current.count > 0) begin
        allowed = extras.allowed(response, reading);
        keep(allowed, $sformatf("%s pslverr %b prdata %h", bench.apb.where(), pslverr, prdata));
        response.prdata = bench.apb.current.data;
        response.pslverr = bench.apb.current.error;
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

      if (bench.stop(watchdog)) begin
        break;
      end
      @(negedge clk);
    end

    extras.finish();
    if (has_irq) begin
      $display("%s: %0d irq checks, hypotheses %b", directory, irq_checks, hypotheses);
    end
    if (!bench.summary()) begin
      $fatal(1, "tb_top failed");
    end
    $finish;
  end

endmodule
