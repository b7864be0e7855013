  logic                  rst_n;
  logic                  adc_valid;
  code_t [NUM_LANES-1:0] adc_code;
  logic [NUM_LANES-1:0]  adc_ovr;
  logic                  tvalid;
  logic                  tready;
  logic [TDATA_W-1:0]    tdata;
  logic [TUSER_W-1:0]    tuser;

  // rst_n may start low from the random initial state, which gives no falling edge, so raise
  // it for one step in the first cycle to be sure the power-on reset clears the synchronizer
  task automatic raise_first_reset(sco_replay_bench bench);
    if (bench.cycle == 0) begin
      rst_n = 1'b1;
      #1;
    end
  endtask

  // reset, converter and TREADY of this cycle
  function automatic void drive_stream(sco_replay_bench bench);
    rst_n = bench.rst_n;
    adc_valid = bench.frame.valid;
    adc_code = bench.frame.code;
    adc_ovr = bench.frame.overrange;
    tready = bench.ready;
  endfunction

  // the stream output against the frame due in this cycle
  function automatic sco_expected_frame sample_stream(sco_replay_bench bench, bit has_overrun,
                                                      logic overrun);
    beat_t seen;
    seen.valid = tvalid;
    seen.user = tuser;
    seen.data = tdata;
    return bench.stream.sample(bench.cycle, seen, tready, has_overrun, overrun, bench.reset_start);
  endfunction

  // the stream and the parity flags, for a testbench that reaches parity_chan_o and overrun_o
  function automatic void sample_stream_parity(sco_replay_bench bench, sco_parity_checker parity,
                                               logic [NUM_CHANNELS-1:0] parity_chan,
                                               logic overrun);
    sco_expected_frame entry;
    parity.record(bench.cycle, parity_chan);
    entry = sample_stream(bench, 1'b1, overrun);
    if (!bench.reset_start) begin
      parity.check(entry, tready);
    end
  endfunction
