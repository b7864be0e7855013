`include "sco_assert.svh"

module tb_solver;

  import sco_pkg::*;

  localparam int unsigned HALF_PERIOD = 1250;
  localparam int unsigned M = NUM_CHANNELS;
  localparam int unsigned LEAD_CYCLES = 4;
  localparam int unsigned DONE_LIMIT = WINDOW_PROGRAM_END - 1;
  localparam int unsigned FAULT_CYCLE = WINDOW_PROGRAM_END;
  localparam int unsigned PRINT_LIMIT = 6;
  localparam int unsigned NUM_CFG = 15;
  localparam int unsigned RESET_CYCLES = 3;

  typedef enum int {
    MODE_NORMAL = 0,
    MODE_ABORT  = 1,
    MODE_IDLE   = 2,
    MODE_STARVE = 3,
    MODE_RESET  = 4,
    MODE_WAKE   = 5
  } mode_e;

  logic clk_i;
  logic rst_ni;
  period_t period_i;
  cal_cfg_t cfg_i;
  logic [M-1:0] included_i;
  logic running_i;
  lanemap_t lanemap_i;
  coef_bank_t gain_i;
  stats_req_t snap_req_o;
  logic snap_gnt_i;
  stats_rsp_t snap_rsp_i;
  proposal_t proposal_o;
  logic busy_o;
  logic arith_fault_o;

  sco_solver dut (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .period_i(period_i),
    .cfg_i(cfg_i),
    .included_i(included_i),
    .running_i(running_i),
    .lanemap_i(lanemap_i),
    .gain_i(gain_i),
    .snap_req_o(snap_req_o),
    .snap_gnt_i(snap_gnt_i),
    .snap_rsp_i(snap_rsp_i),
    .proposal_o(proposal_o),
    .busy_o(busy_o),
    .arith_fault_o(arith_fault_o)
  );

  initial begin
    clk_i = 1'b0;
    forever begin
      #(HALF_PERIOD) clk_i = ~clk_i;
    end
  end

  // snapshot reader model
  logic signed [STAT_W-1:0] full_q[M][NUM_STATS];
  logic signed [STAT_W-1:0] half_q[M][NUM_STATS];
  logic allow;
  logic [1:0] rsp_valid_q;
  logic signed [STAT_W-1:0] rsp_data_q[2];

  assign snap_gnt_i = snap_req_o.valid & allow & rst_ni;

  function automatic logic signed [STAT_W-1:0] snapshot_value(stats_req_t req);
    if (int'(req.slot) >= M) return '0;
    if (req.snap == SNAP_HALF) return (req.stat == STAT_FLAGS) ? '0 : half_q[req.slot][req.stat];
    return full_q[req.slot][req.stat];
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= '0;
    end else begin
      rsp_valid_q[0] <= snap_req_o.valid & snap_gnt_i;
      rsp_valid_q[1] <= rsp_valid_q[0];
    end
  end

  always_ff @(posedge clk_i) begin
    rsp_data_q[0] <= snapshot_value(snap_req_o);
    rsp_data_q[1] <= rsp_data_q[0];
  end

  // data outside the response cycle is noise, so a read of it shows
  always_comb begin
    snap_rsp_i.valid = rsp_valid_q[1];
    snap_rsp_i.data = rsp_valid_q[1] ? rsp_data_q[1] : {$urandom, $urandom};
  end

  // case under test
  string tag;
  mode_e mode;
  longint cfg_value[NUM_CFG];
  longint expect_fault;
  longint expect_held;
  longint expect_resid[NUM_COEF_KINDS][M];
  int abort_cycle;
  int starve_cycle;
  int reset_cycle;
  int done_after_reset;
  int done_after_abort;

  int fd;
  int early_stall;
  int late_stall;
  int passed;
  int failed;
  int printed;
  bit case_ok;

  function automatic cal_cfg_t case_cfg();
    cal_cfg_t cfg;
    cfg = cal_cfg_reset();
    cfg.kind_en = 4'(cfg_value[0]);
    cfg.window_log2 = 5'(cfg_value[1]);
    cfg.mu_shift_max = 3'(cfg_value[2]);
    cfg.offset_limit = 16'(cfg_value[3]);
    cfg.offset_step = 16'(cfg_value[4]);
    cfg.gain_limit = 16'(cfg_value[5]);
    cfg.gain_step = 16'(cfg_value[6]);
    cfg.skew_limit = 15'(cfg_value[7]);
    cfg.skew_step = 15'(cfg_value[8]);
    cfg.plaus_offset = 16'(cfg_value[9]);
    cfg.plaus_gain = 16'(cfg_value[10]);
    cfg.plaus_skew = 16'(cfg_value[11]);
    cfg.half_k = 8'(cfg_value[12]);
    cfg.var_k = 8'(cfg_value[13]);
    cfg.noise_cap = 16'(cfg_value[14]);
    return cfg;
  endfunction

  function automatic void fail(string message);
    case_ok = 1'b0;
    if (printed < PRINT_LIMIT) $display("FAIL %s: %s", tag, message);
    printed++;
  endfunction

  // vectors
  task automatic expect_word(string want);
    string word;
    int count;
    count = $fscanf(fd, " %s", word);
    if (count != 1 || word != want) $fatal(1, "vector file: '%s' where '%s' was expected", word, want);
  endtask

  function automatic longint read_number();
    longint value;
    int count;
    count = $fscanf(fd, " %d", value);
    if (count != 1) $fatal(1, "vector file: number expected in case %s", tag);
    return value;
  endfunction

  task automatic read_case(output bit found);
    string word;
    int count;
    longint value;
    count = $fscanf(fd, " %s", word);
    found = (count == 1) && (word == "case");
    if (!found) return;

    count = $fscanf(fd, " %s", tag);
    mode = mode_e'(read_number());
    for (int i = 0; i < NUM_CFG; i++) cfg_value[i] = read_number();
    value = read_number();
    for (int s = 0; s < M; s++) included_i[s] <= value[s];
    for (int s = 0; s < M; s++) lanemap_i[s] <= chan_t'(read_number());
    for (int c = 0; c < M; c++) begin
      gain_i[c].offset <= '0;
      gain_i[c].gain <= gain_t'(read_number());
      gain_i[c].skew <= '0;
    end

    for (int s = 0; s < M; s++) begin
      expect_word("snap");
      for (int stat = 0; stat < NUM_STATS - 1; stat++) full_q[s][stat] = read_number();
      full_q[s][STAT_FLAGS] = read_number();
      for (int stat = 0; stat < NUM_STATS - 1; stat++) half_q[s][stat] = read_number();
      half_q[s][STAT_FLAGS] = '0;
    end

    expect_word("expect");
    expect_fault = read_number();
    expect_held = read_number();
    for (int kind = 0; kind < NUM_COEF_KINDS; kind++) begin
      expect_word("resid");
      for (int c = 0; c < M; c++) expect_resid[kind][c] = read_number();
    end
  endtask

  // one period: the end of the accumulation phase, the solve slot and transit
  int slot_cycle;
  int done_cycle;
  int fault_cycle;
  int fault_count;
  bit busy_seen;
  proposal_t first_proposal;

  task automatic set_period(phase_e phase, int count, logic window_last, logic decision);
    period_i.phase <= phase;
    period_i.count <= COUNT_FRAME_W'(count);
    period_i.settle0 <= 1'b0;
    period_i.half_last <= 1'b0;
    period_i.window_last <= window_last;
    period_i.decision <= decision;
    period_i.window_log2 <= cfg_i.window_log2;
  endtask

  task automatic step_stalls(int count);
    int stall_percent;
    stall_percent = (count < int'(VERDICT_BUDGET)) ? early_stall : late_stall;
    if (mode == MODE_STARVE && count >= starve_cycle) allow <= 1'b0;
    else allow <= ($urandom_range(99) >= stall_percent);
  endtask

  string trace_tag;
  logic [2:0] traced;

  task automatic watch(int count);
    #(HALF_PERIOD / 2);
    if (tag == trace_tag && {busy_o, proposal_o.done, arith_fault_o} != traced) begin
      $display("%s solve cycle %0d (%0t): busy %b done %b fault %b running %b", tag, count, $time, busy_o,
               proposal_o.done, arith_fault_o, running_i);
      traced = {busy_o, proposal_o.done, arith_fault_o};
    end
    if (arith_fault_o && fault_cycle < 0) fault_cycle = count;
    if (arith_fault_o) fault_count++;
    if (busy_o) busy_seen = 1'b1;
    if (mode == MODE_RESET && count > reset_cycle && proposal_o.done && done_after_reset < 0)
      done_after_reset = count;
    if (mode == MODE_ABORT && count > abort_cycle && proposal_o.done && done_after_abort < 0)
      done_after_abort = count;
    if (proposal_o.done) begin
      if (done_cycle < 0) begin
        done_cycle = count;
        first_proposal = proposal_o;
      end else if (proposal_o != first_proposal) begin
        fail($sformatf("proposal changed at solve cycle %0d while done", count));
      end
    end
  endtask

  task automatic compare_proposal();
    logic [NUM_COEF_KINDS-1:0] held;
    held = first_proposal.held;
    if (held != NUM_COEF_KINDS'(expect_held))
      fail($sformatf("held %b, expected %b", held, NUM_COEF_KINDS'(expect_held)));
    for (int kind = 0; kind < NUM_COEF_KINDS; kind++) begin
      if (held[kind] || expect_held[kind]) continue;
      for (int c = 0; c < M; c++) begin
        if (first_proposal.resid[kind][c] != resid_t'(expect_resid[kind][c]))
          fail($sformatf("kind %0d channel %0d residual %0d, expected %0d", kind, c,
                         $signed(first_proposal.resid[kind][c]), expect_resid[kind][c]));
      end
    end
  endtask

  function automatic void check_fault_cycle();
    if (fault_cycle != int'(FAULT_CYCLE))
      fail($sformatf("arithmetic fault at solve cycle %0d, expected %0d", fault_cycle, FAULT_CYCLE));
    if (fault_count != 1) fail($sformatf("arithmetic fault in %0d cycles", fault_count));
  endfunction

  task automatic judge();
    case (mode)
      MODE_NORMAL, MODE_WAKE: begin
        if (expect_fault != 0) begin
          check_fault_cycle();
          if (done_cycle >= 0) fail($sformatf("done at solve cycle %0d with a fault", done_cycle));
        end else begin
          if (fault_cycle >= 0) fail($sformatf("arithmetic fault at solve cycle %0d", fault_cycle));
          if (done_cycle < 0) fail("no done before the decision point");
          else begin
            if (done_cycle > int'(DONE_LIMIT))
              fail($sformatf("done at solve cycle %0d, after %0d", done_cycle, DONE_LIMIT));
            compare_proposal();
          end
        end
      end
      MODE_ABORT: begin
        if (fault_cycle >= 0) fail($sformatf("arithmetic fault at solve cycle %0d", fault_cycle));
        if (done_after_abort >= 0)
          fail($sformatf("done at solve cycle %0d after the abort at %0d", done_after_abort, abort_cycle));
        if (done_cycle >= 0 && done_cycle <= abort_cycle)
          $display("NOTE %s: done at %0d before the abort at %0d", tag, done_cycle, abort_cycle);
      end
      MODE_RESET: begin
        if (fault_cycle >= 0) fail($sformatf("arithmetic fault at solve cycle %0d", fault_cycle));
        if (done_after_reset >= 0) fail($sformatf("done at solve cycle %0d after a reset", done_after_reset));
      end
      MODE_IDLE: begin
        if (fault_cycle >= 0) fail($sformatf("arithmetic fault at solve cycle %0d", fault_cycle));
        if (done_cycle >= 0) fail($sformatf("done at solve cycle %0d without running", done_cycle));
        if (busy_seen) fail("busy without running");
      end
      MODE_STARVE: begin
        check_fault_cycle();
        if (done_cycle >= 0) fail($sformatf("done at solve cycle %0d while starved", done_cycle));
      end
      default: fail("unknown mode");
    endcase
  endtask

  task automatic run_case();
    int window;
    window = 1 << cfg_i.window_log2;
    done_cycle = -1;
    done_after_reset = -1;
    done_after_abort = -1;
    fault_cycle = -1;
    fault_count = 0;
    busy_seen = 1'b0;
    case_ok = 1'b1;
    printed = 0;
    abort_cycle = $urandom_range(WINDOW_PROGRAM_END - 1, WINDOW_PROGRAM_START + 2);
    starve_cycle = $urandom_range(WINDOW_PROGRAM_START + 40, WINDOW_PROGRAM_START + 2);
    reset_cycle = (mode == MODE_WAKE) ? int'(WINDOW_PROGRAM_START) - int'(RESET_CYCLES)
        : $urandom_range(600, WINDOW_PROGRAM_START + 2);

    for (int i = 0; i < int'(LEAD_CYCLES); i++) begin
      @(negedge clk_i);
      running_i <= (mode != MODE_IDLE);
      allow <= 1'b1;
      set_period(PHASE_ACCUM, window - int'(LEAD_CYCLES) + i, i == int'(LEAD_CYCLES) - 1, 1'b0);
    end
    period_i.window_index <= period_i.window_index + 1'b1;

    // the starved reader breaks the documented wait bound of the port on purpose
    if (mode == MODE_STARVE) $assertoff(0, dut.solver_stalls_in_bound);

    for (int count = 0; count < int'(SOLVE_FRAMES); count++) begin
      @(negedge clk_i);
      set_period(PHASE_SOLVE, count, 1'b0, count == int'(SOLVE_FRAMES) - 1);
      step_stalls(count);
      if (mode == MODE_ABORT && count == abort_cycle) running_i <= 1'b0;
      if ((mode == MODE_RESET || mode == MODE_WAKE) && count == reset_cycle) rst_ni <= 1'b0;
      if ((mode == MODE_RESET || mode == MODE_WAKE) && count == reset_cycle + int'(RESET_CYCLES))
        rst_ni <= 1'b1;
      watch(count);
    end

    for (int count = 0; count < int'(TRANSIT_FRAMES); count++) begin
      @(negedge clk_i);
      set_period(PHASE_TRANSIT, count, 1'b0, 1'b0);
      allow <= 1'b1;
      #(HALF_PERIOD / 2);
      if (arith_fault_o && fault_cycle < 0) fault_cycle = int'(SOLVE_FRAMES) + count;
      if (arith_fault_o) fault_count++;
      if (count == 0 && proposal_o.done) fail("done still set after the decision point");
      if (busy_o && mode != MODE_NORMAL) fail($sformatf("busy in transit cycle %0d", count));
    end

    if (mode == MODE_STARVE) $asserton(0, dut.solver_stalls_in_bound);

    judge();
    if (done_cycle >= 0) $display("%s: done at solve cycle %0d", tag, done_cycle);
    if (case_ok) passed++;
    else failed++;
  endtask

  `SCO_ASSERT_KNOWN(known_done, proposal_o.done)
  `SCO_ASSERT_KNOWN(known_fault, arith_fault_o)
  `SCO_ASSERT_KNOWN(known_busy, busy_o)
  `SCO_ASSERT_KNOWN(known_request, snap_req_o.valid)

  initial begin
    string folder;
    int seed;
    bit found;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("vectors=%s", folder)) $fatal(1, "+vectors=FOLDER is required");
    if (!$value$plusargs("trace=%s", trace_tag)) trace_tag = "";
    traced = '0;
    if (!$value$plusargs("early_stall=%d", early_stall)) early_stall = 50;
    if (!$value$plusargs("late_stall=%d", late_stall)) late_stall = 10;
    fd = $fopen({folder, "/solver.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/solver.txt", folder);

    passed = 0;
    failed = 0;
    printed = 0;
    rst_ni = 1'b0;
    running_i = 1'b0;
    allow = 1'b0;
    included_i = '0;
    lanemap_i = lanemap_identity();
    for (int c = 0; c < M; c++) gain_i[c] = coef_identity();
    cfg_i = cal_cfg_reset();
    period_i = '0;
    period_i.phase = PHASE_WAIT;
    period_i.window_log2 = cfg_i.window_log2;
    repeat (4) @(negedge clk_i);
    rst_ni <= 1'b1;
    repeat (2) @(negedge clk_i);

    forever begin
      read_case(found);
      if (!found) break;
      @(negedge clk_i);
      cfg_i <= case_cfg();
      @(negedge clk_i);
      run_case();
    end

    $fclose(fd);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
