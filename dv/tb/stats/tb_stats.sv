module tb_stats;

  import sco_pkg::*;

  localparam int unsigned HALF_PERIOD = 1250;
  localparam int unsigned SAMPLE_DELAY = 625;
  localparam int unsigned RESET_CYCLES = 4;

  typedef struct {
    int unsigned              issue;
    logic                     half;
    int unsigned              slot;
    int unsigned              stat;
    logic signed [STAT_W-1:0] expected;
  } read_t;

  typedef struct {
    logic                     valid;
    int unsigned              reader;
    logic signed [STAT_W-1:0] expected;
  } pending_t;

  logic clk_i;
  logic rst_ni;
  sample_frame_t frame_i;
  period_t period_i;
  cal_cfg_t cfg_i;
  logic [NUM_CHANNELS-1:0] included_i;
  stats_req_t [NUM_READERS-1:0] snap_req_i;
  logic [NUM_READERS-1:0] snap_gnt_o;
  stats_rsp_t snap_rsp_o;

  sco_stats dut (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .frame_i   (frame_i),
      .period_i  (period_i),
      .cfg_i     (cfg_i),
      .included_i(included_i),
      .snap_req_i(snap_req_i),
      .snap_gnt_o(snap_gnt_o),
      .snap_rsp_o(snap_rsp_o)
  );

  initial begin
    clk_i = 1'b0;
    forever begin
      #(HALF_PERIOD) clk_i = ~clk_i;
    end
  end

  // checks
  int unsigned errors;
  int unsigned checks;
  int unsigned passed;
  int unsigned failed;

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) begin
      $display("error: %s", text);
    end
  endfunction

  // latest copy points seen, for the log
  int unsigned full_latest;
  int unsigned half_latest;
  int unsigned half_frame;

  always @(posedge clk_i) begin
    if (rst_ni && period_i.phase == PHASE_ACCUM && period_i.half_last) begin
      half_frame = 0;
    end else begin
      half_frame++;
    end
    if (rst_ni && dut.flags_done && period_i.phase == PHASE_SOLVE
        && int'(period_i.count) > full_latest) begin
      full_latest = int'(period_i.count);
    end
    if (rst_ni && dut.half_copy && half_frame > half_latest) begin
      half_latest = half_frame;
    end
  end

  // read queues, one per reader
  read_t queue[NUM_READERS][$];
  logic active[NUM_READERS];
  logic ready;
  pending_t pipe[2];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready <= 1'b0;
    end else begin
      ready <= 1'b1;
    end
  end

  task automatic drive_idle();
    frame_i = '0;
    period_i = '0;
    period_i.phase = PHASE_WAIT;
    period_i.window_log2 = 5'd10;
    cfg_i = cal_cfg_reset();
    included_i = '1;
    snap_req_i = '0;
  endtask

  task automatic load_reads(string path);
    int fd;
    int count;
    int unsigned issue;
    int unsigned reader;
    int unsigned half;
    int unsigned slot;
    int unsigned stat;
    logic [STAT_W-1:0] value;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    void'($fscanf(fd, "%d", count));
    for (int index = 0; index < count; index++) begin
      void'($fscanf(fd, "%d %d %d %d %d %h", issue, reader, half, slot, stat, value));
      queue[reader].push_back('{issue: issue, half: half[0], slot: slot, stat: stat,
                              expected: $signed(value)});
    end
    $fclose(fd);
  endtask

  // one cycle of stimulus from the file, applied at the falling edge
  task automatic apply(int fd, int unsigned cycle);
    int unsigned reset_n;
    int unsigned phase;
    int unsigned count;
    int unsigned settle0;
    int unsigned half_last;
    int unsigned window_last;
    int unsigned decision;
    int unsigned window_log2;
    int unsigned valid;
    logic [NUM_LANES-1:0] overrange;
    logic [NUM_CHANNELS-1:0] included;
    logic [7:0] var_k;
    logic [NUM_LANES*SAMPLE_W-1:0] samples;
    void'($fscanf(
        fd,
        "%d %d %h %d %d %d %d %d %d %h %h %h %h",
        reset_n,
        phase,
        count,
        settle0,
        half_last,
        window_last,
        decision,
        window_log2,
        valid,
        overrange,
        included,
        var_k,
        samples
    ));
    rst_ni = reset_n[0];
    period_i.phase = phase_e'(phase);
    period_i.count = COUNT_FRAME_W'(count);
    period_i.settle0 = settle0[0];
    period_i.half_last = half_last[0];
    period_i.window_last = window_last[0];
    period_i.decision = decision[0];
    period_i.window_log2 = 5'(window_log2);
    frame_i.ctl.valid = valid[0];
    frame_i.ctl.overrange = overrange;
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      frame_i.sample[lane]   = samples[lane*SAMPLE_W+:SAMPLE_W];
      frame_i.ctl.chan[lane] = chan_t'(lane % NUM_CHANNELS);
    end
    included_i  = included;
    cfg_i.var_k = var_k;

    // requests: each reader holds its head until granted
    for (int unsigned reader = 0; reader < NUM_READERS; reader++) begin
      if (!active[reader]) begin
        snap_req_i[reader] = '0;
      end
      if (!active[reader] && queue[reader].size() > 0 && queue[reader][0].issue <= cycle) begin
        active[reader] = 1'b1;
        snap_req_i[reader].valid = 1'b1;
        snap_req_i[reader].snap = queue[reader][0].half ? SNAP_HALF : SNAP_FULL;
        snap_req_i[reader].slot = chan_t'(queue[reader][0].slot);
        snap_req_i[reader].stat = stat_e'(queue[reader][0].stat);
      end
    end
  endtask

  // port checks, a quarter period after the inputs
  task automatic check(int unsigned cycle);
    logic [NUM_READERS-1:0] expected_grant;
    pending_t granted;
    expected_grant = '0;
    if (ready && rst_ni) begin
      for (int reader = NUM_READERS - 1; reader >= 0; reader--) begin
        if (active[reader]) begin
          expected_grant = NUM_READERS'(1) << reader;
        end
      end
    end
    checks++;
    if (snap_gnt_o !== expected_grant) begin
      fail($sformatf("cycle %0d: grant %b, expected %b", cycle, snap_gnt_o, expected_grant));
    end

    if (!rst_ni) begin
      pipe[0] = '{valid: 1'b0, reader: 0, expected: '0};
      pipe[1] = '{valid: 1'b0, reader: 0, expected: '0};
    end
    checks++;
    if (snap_rsp_o.valid !== pipe[1].valid) begin
      fail($sformatf(
           "cycle %0d: response valid %b, expected %b", cycle, snap_rsp_o.valid, pipe[1].valid));
    end else if (pipe[1].valid && snap_rsp_o.data !== pipe[1].expected) begin
      fail($sformatf(
           "cycle %0d: reader %0d read %h, expected %h",
           cycle,
           pipe[1].reader,
           snap_rsp_o.data,
           pipe[1].expected
           ));
    end

    granted = '{valid: 1'b0, reader: 0, expected: '0};
    for (int unsigned reader = 0; reader < NUM_READERS; reader++) begin
      if (expected_grant[reader]) begin
        granted = '{valid: 1'b1, reader: reader, expected: queue[reader][0].expected};
        void'(queue[reader].pop_front());
        active[reader] = 1'b0;
      end
    end
    pipe[1] = pipe[0];
    pipe[0] = granted;
  endtask

  task automatic run_scenario(string folder, string name);
    int fd;
    int total;
    int unsigned start_errors;
    start_errors = errors;
    for (int unsigned reader = 0; reader < NUM_READERS; reader++) begin
      queue[reader].delete();
      active[reader] = 1'b0;
    end
    pipe[0] = '{valid: 1'b0, reader: 0, expected: '0};
    pipe[1] = '{valid: 1'b0, reader: 0, expected: '0};
    load_reads({folder, "/reads.txt"});
    fd = $fopen({folder, "/stim.txt"}, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s/stim.txt", folder));
    end else begin
      void'($fscanf(fd, "%d", total));

      // reset between scenarios
      @(negedge clk_i);
      drive_idle();
      rst_ni = 1'b0;
      repeat (RESET_CYCLES) @(negedge clk_i);
      rst_ni = 1'b1;

      for (int unsigned cycle = 0; cycle < total; cycle++) begin
        if (cycle > 0) begin
          @(negedge clk_i);
        end
        apply(fd, cycle);
        #(SAMPLE_DELAY);
        check(cycle);
      end
      $fclose(fd);
      for (int unsigned reader = 0; reader < NUM_READERS; reader++) begin
        if (queue[reader].size() != 0) begin
          fail($sformatf("%s: reader %0d has %0d reads left", name, reader, queue[reader].size()));
        end
      end
    end
    if (errors == start_errors) begin
      passed++;
      $display("%s: pass", name);
    end else begin
      failed++;
      $display("%s: FAIL, %0d errors", name, errors - start_errors);
    end
  endtask

  string scenarios[$] = '{"tone", "window12", "saturate", "flags", "reset"};

  initial begin
    string base;
    string only;
    string folder;
    int seed;
    int status;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("vectors=%s", base)) begin
      base = $sformatf("build/tb_stats/vectors_%0d_%0d_%0d", NUM_CHANNELS, CODE_WIDTH, seed);
    end
    // +test picks one scenario, also one outside the default list
    if ($value$plusargs("test=%s", only)) begin
      scenarios = '{only};
    end
    drive_idle();
    rst_ni = 1'b0;
    foreach (scenarios[index]) begin
      folder = {base, "/", scenarios[index]};
      if (!$test$plusargs("nogen")) begin
        status = $system(
            $sformatf(
                "python3 dv/tb/stats/gen_stats.py --build %0d,%0d --seed %0d --scenario %s --out %s",
                NUM_CHANNELS,
                CODE_WIDTH,
                seed,
                scenarios[index],
                folder
            )
        );
        if (status != 0) begin
          fail($sformatf("vector generation for %s failed", scenarios[index]));
        end
      end
      run_scenario(folder, scenarios[index]);
    end
    $display("full snapshot copied in solve cycle %0d at the latest", full_latest);
    $display("half snapshot copied %0d cycles after the last frame of the half at the latest",
             half_latest);
    $display("%0d checks, %0d errors", checks, errors);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
