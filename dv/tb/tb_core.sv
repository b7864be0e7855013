`define SCO_CORE dut
`define SCO_LUTPOOL dut.u_datapath.u_lutpool

module tb_core;

  timeunit 1ps;
  timeprecision 1ps;

  import sco_pkg::*;
  import sco_tb_pkg::*;
  import sco_core_tb_pkg::*;

  `include "sco_clock.svh"
  `include "sco_stream_ports.svh"

  logic                              rst_sync_n;
  cal_cfg_t                          cfg;
  ctrl_t                             ctrl;
  sw_req_t                           sw_req;
  logic                              sw_taken;
  logic                              sw_cancel;
  shadow_wr_t                        shadow_wr;
  logic [NUM_FAULTS-1:0]             fault_clear;
  logic                              overrange_clear;
  stats_req_t                        snap_req;
  logic                              snap_gnt;
  stats_rsp_t                        snap_rsp;
  tbl_req_t                          tbl_req;
  logic                              tbl_ready;
  tbl_rsp_t                          tbl_rsp;
  logic                              tbl_refused;
  logic                              spare_clear;
  logic                              verify_start;
  spare_status_t                     spare_status;
  logic [NUM_LANES-1:0]              stuck;
  logic [NUM_LANES-1:0][COUNT_W-1:0] overrange_count;
  logic [NUM_CHANNELS-1:0]           parity_chan;
  logic                              overrun;
  core_status_t                      status;
  generation_t                       generation;
  coef_bank_t                        shadow;
  coef_bank_t                        active;
  coef_bank_t                        lastgood;
  logic                              token;
  verdict_t                          verdict;
  coef_event_t                       coef_event;
  log_event_t                        log_entry;
  logic [NUM_CHANNELS-1:0]           exclude_clear;
  logic                              log_pop;
  logic                              log_overflow_clear;
  log_entry_t                        log_head;
  logic [LOG_COUNT_W-1:0]            log_count;
  logic                              log_overflow;
  hist_start_t                       hist_capture;
  hist_req_t                         hist_req;
  hist_rsp_t                         hist_rsp;
  hist_run_t                         hist_run;
  logic                              hist_busy;
  logic [NUM_IRQ-1:0]                irq_event;

  sco_core_bench     bench;
  sco_parity_checker parity;

  // same reset timing as the top level
  sco_rst_sync u_rst_sync (
    .clk_i (clk),
    .rst_ni(rst_n),
    .rst_no(rst_sync_n)
  );

  sco_core dut (
    .clk_i               (clk),
    .rst_ni              (rst_sync_n),
    .adc_valid_i         (adc_valid),
    .adc_code_i          (adc_code),
    .adc_ovr_i           (adc_ovr),
    .m_axis_tvalid_o     (tvalid),
    .m_axis_tready_i     (tready),
    .m_axis_tdata_o      (tdata),
    .m_axis_tuser_o      (tuser),
    .cfg_i               (cfg),
    .ctrl_i              (ctrl),
    .sw_req_i            (sw_req),
    .sw_taken_o          (sw_taken),
    .sw_cancel_o         (sw_cancel),
    .shadow_wr_i         (shadow_wr),
    .fault_clear_i       (fault_clear),
    .overrange_clear_i   (overrange_clear),
    .snap_req_i          (snap_req),
    .snap_gnt_o          (snap_gnt),
    .snap_rsp_o          (snap_rsp),
    .tbl_req_i           (tbl_req),
    .tbl_ready_o         (tbl_ready),
    .tbl_rsp_o           (tbl_rsp),
    .tbl_refused_o       (tbl_refused),
    .spare_clear_i       (spare_clear),
    .verify_start_i      (verify_start),
    .spare_status_o      (spare_status),
    .stuck_o             (stuck),
    .overrange_count_o   (overrange_count),
    .parity_chan_o       (parity_chan),
    .overrun_o           (overrun),
    .status_o            (status),
    .generation_o        (generation),
    .shadow_o            (shadow),
    .active_o            (active),
    .lastgood_o          (lastgood),
    .token_o             (token),
    .verdict_o           (verdict),
    .event_o             (coef_event),
    .log_o               (log_entry),
    .exclude_clear_i     (exclude_clear),
    .log_pop_i           (log_pop),
    .log_overflow_clear_i(log_overflow_clear),
    .log_head_o          (log_head),
    .log_count_o         (log_count),
    .log_overflow_o      (log_overflow),
    .hist_capture_i      (hist_capture),
    .hist_req_i          (hist_req),
    .hist_rsp_o          (hist_rsp),
    .hist_run_o          (hist_run),
    .hist_busy_o         (hist_busy),
    .irq_event_o         (irq_event)
  );

  `include "sco_flip.svh"
  `include "sco_core_probe.svh"

  // inputs change at the falling edge and outputs are sampled a quarter period later
  initial begin
    string directory;
    string capture_path;
    int watchdog;
    longint drive_time;

    replay_plusargs(directory, capture_path, watchdog);
    bench = new(directory);
    parity = new(directory, bench.tally);
    if (!bench.open(capture_path)) begin
      $fatal(1, "cannot open the vectors in %s", directory);
    end

    forever begin
      drive_time = $time;
      bench.plan();
      raise_first_reset(bench);
      drive_stream(bench);
      cfg = bench.cfg;
      ctrl = bench.ctrl;
      sw_req = bench.request;
      shadow_wr = bench.shadow;
      fault_clear = bench.fault_clear;
      overrange_clear = bench.overrange_clear;
      spare_clear = bench.clear;
      snap_req = bench.snap_request;
      exclude_clear = bench.exclude_clear;
      log_pop = bench.log_pop;
      log_overflow_clear = bench.log_clear;
      hist_capture = bench.capture_start;
      hist_req = bench.hist_request;
      bench.spare.drive(bench.port_enable(), tbl_req, verify_start);
      flip_bits(bench.flips);

      #(longint'(SAMPLE_DELAY) - ($time - drive_time));
      sample_stream_parity(bench, parity, parity_chan, overrun);
      bench.snaps.sample(bench.cycle, snap_gnt, snap_rsp, bench.reset_start);
      bench.sample_counters(stuck, overrange_count);
      sample_core(bench);

      if (bench.stop(watchdog)) begin
        break;
      end
      @(negedge clk);
    end

    if (!bench.summary()) begin
      $fatal(1, "tb_core failed");
    end
    $finish;
  end

endmodule
