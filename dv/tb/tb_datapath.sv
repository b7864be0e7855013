`define SCO_LUTPOOL dut.u_lutpool

module tb_datapath;

  timeunit 1ps;
  timeprecision 1ps;

  import sco_pkg::*;
  import sco_tb_pkg::*;

  `include "sco_clock.svh"
  `include "sco_stream_ports.svh"

  logic                                rst_sync_n;
  logic                                token;
  generation_t                         pending;
  logic [RUN_W-1:0]                    stuck_threshold;
  logic                                overrange_clear;
  logic [NUM_CHANNELS-1:0]             excluded;
  logic [NUM_LANES-1:0]                stuck;
  logic [NUM_LANES-1:0][COUNT_W-1:0]   overrange_count;
  code_frame_t                         code_frame;
  logic [NUM_CHANNELS-1:0]             parity_chan;
  sample_frame_t                       sample_frame;
  tbl_req_t                            tbl_req;
  logic                                tbl_ready;
  tbl_rsp_t                            tbl_rsp;
  logic                                tbl_refused;
  logic                                spare_lock;
  logic                                spare_clear;
  logic                                verify_start;
  spare_status_t                       spare_status;
  logic                                overrun;

  sco_bench          bench;
  sco_parity_checker parity;
  sco_expected_frame code_due[$];

  // the datapath takes the synchronized reset, as in the top level
  sco_rst_sync u_rst_sync (
    .clk_i (clk),
    .rst_ni(rst_n),
    .rst_no(rst_sync_n)
  );

  sco_datapath dut (
    .clk_i            (clk),
    .rst_ni           (rst_sync_n),
    .adc_valid_i      (adc_valid),
    .adc_code_i       (adc_code),
    .adc_ovr_i        (adc_ovr),
    .token_i          (token),
    .pending_i        (pending),
    .stuck_threshold_i(stuck_threshold),
    .overrange_clear_i(overrange_clear),
    .stuck_o          (stuck),
    .overrange_count_o(overrange_count),
    .excluded_i       (excluded),
    .code_frame_o     (code_frame),
    .parity_chan_o    (parity_chan),
    .sample_frame_o   (sample_frame),
    .tbl_req_i        (tbl_req),
    .tbl_ready_o      (tbl_ready),
    .tbl_rsp_o        (tbl_rsp),
    .tbl_refused_o    (tbl_refused),
    .spare_lock_i     (spare_lock),
    .spare_clear_i    (spare_clear),
    .verify_start_i   (verify_start),
    .spare_status_o   (spare_status),
    .m_axis_tvalid_o  (tvalid),
    .m_axis_tready_i  (tready),
    .m_axis_tdata_o   (tdata),
    .m_axis_tuser_o   (tuser),
    .overrun_o        (overrun)
  );

  `include "sco_flip.svh"

  // ingress tap, checked for frames that no reset interrupted
  function automatic void check_code_frame(longint cycle);
    sco_expected_frame entry;
    bit ok;
    if (code_due.size() == 0 || code_due[0].drive_cycle + longint'(INGRESS_LATENCY) != cycle) begin
      return;
    end
    entry = code_due.pop_front();
    ok = code_frame.ctl.valid === entry.frame.valid && code_frame.ctl.token === entry.frame.token;
    if (ok && entry.frame.valid) begin
      ok = code_frame.code === entry.frame.code
          && code_frame.ctl.overrange === entry.frame.overrange;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (code_frame.ctl.chan[lane] !== entry.lanemap[lane % NUM_CHANNELS]) begin
          ok = 1'b0;
        end
      end
    end
    if (!ok) begin
      bench.tally.report($sformatf("%s frame %0d (stim.txt:%0d) cycle %0d code_frame_o differs from the stimulus",
                                   bench.directory, entry.frame_index, entry.line, cycle));
    end
    bench.tally.record(ok);
  endfunction

  // inputs change at the falling edge and outputs are sampled a quarter period later
  initial begin
    string directory;
    string capture_path;
    int watchdog;
    longint drive_time;

    replay_plusargs(directory, capture_path, watchdog);
    bench = new(directory, 1'b1, 0);
    parity = new(directory, bench.tally);
    if (!bench.open(capture_path)) begin
      $fatal(1, "cannot open the vectors in %s", directory);
    end

    forever begin
      drive_time = $time;
      bench.plan();
      drive_stream(bench);
      token = bench.frame.token;
      pending = bench.pending;
      spare_lock = bench.lock;
      spare_clear = bench.clear;
      stuck_threshold = bench.threshold;
      overrange_clear = bench.overrange_clear;
      excluded = bench.excluded;
      bench.spare.drive(bench.port_enable(), tbl_req, verify_start);
      if (bench.reset_start) begin
        code_due.delete();
      end
      if (bench.entry != null) begin
        code_due.push_back(bench.entry);
      end
      flip_bits(bench.flips);

      #(longint'(SAMPLE_DELAY) - ($time - drive_time));
      sample_stream_parity(bench, parity, parity_chan, overrun);
      check_code_frame(bench.cycle);
      bench.spare.sample(bench.cycle, tbl_ready, tbl_rsp, tbl_refused, spare_status, spare_lock,
                         bench.reset_start);
      bench.sample_counters(stuck, overrange_count);

      if (bench.stop(watchdog)) begin
        break;
      end
      @(negedge clk);
    end

    if (!bench.summary()) begin
      $fatal(1, "tb_datapath failed");
    end
    $finish;
  end

endmodule
