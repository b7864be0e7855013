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
  logic table_start_i;
  table_job_t table_job_i;
  logic table_abort_i;
  logic table_done_o;
  hist_req_t hist_req_o;
  hist_rsp_t hist_rsp_i;
  tbl_req_t tbl_req_o;
  logic tbl_ready_i;
  logic tbl_refused_i;
  logic spare_lock_i;
  logic verify_start_o;
  logic table_busy_o;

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
    .arith_fault_o(arith_fault_o),
    .table_start_i(table_start_i),
    .table_job_i(table_job_i),
    .table_abort_i(table_abort_i),
    .table_done_o(table_done_o),
    .hist_req_o(hist_req_o),
    .hist_rsp_i(hist_rsp_i),
    .tbl_req_o(tbl_req_o),
    .tbl_ready_i(tbl_ready_i),
    .tbl_refused_i(tbl_refused_i),
    .spare_lock_i(spare_lock_i),
    .verify_start_o(verify_start_o),
    .table_busy_o(table_busy_o)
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

  // histogram RAMs, one request a cycle, answered two cycles later
  localparam int unsigned RAMS = NUM_HIST_RAMS;
  localparam int unsigned PAIRS = NUM_PAIRS;
  localparam int unsigned TABLE_PRINT_LIMIT = 8;

  logic [HIST_WORD_W-1:0] hist_q[RAMS][PAIRS];
  logic [1:0] hist_valid_q;
  logic [HIST_WORD_W-1:0] hist_data_q[2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_valid_q <= '0;
    end else begin
      hist_valid_q[0] <= hist_req_o.valid && !hist_req_o.write;
      hist_valid_q[1] <= hist_valid_q[0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (hist_req_o.valid && int'(hist_req_o.ram) < int'(RAMS)) begin
      hist_data_q[0] <= hist_q[hist_req_o.ram][hist_req_o.pair];
      if (hist_req_o.write) hist_q[hist_req_o.ram][hist_req_o.pair] <= hist_req_o.wdata;
    end else begin
      hist_data_q[0] <= {$urandom, $urandom};
    end
    hist_data_q[1] <= hist_data_q[0];
  end

  always_comb begin
    hist_rsp_i.valid = hist_valid_q[1];
    hist_rsp_i.rdata = hist_valid_q[1] ? hist_data_q[1] : {$urandom, $urandom};
  end

  // spare port: every cycle ready but during a verify pass, writes refused while locked
  int verify_left;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verify_left   <= 0;
      tbl_refused_i <= 1'b0;
    end else begin
      tbl_refused_i <= tbl_req_o.valid && tbl_req_o.write && tbl_ready_i && spare_lock_i;
      if (verify_start_o && tbl_ready_i) verify_left <= int'(PAIRS) + 3;
      else if (verify_left > 0) verify_left <= verify_left - 1;
    end
  end

  assign tbl_ready_i = (verify_left == 0);

  // table case under test
  entry_t [1:0] expect_pairs[PAIRS];
  logic [HIST_WORD_W-1:0] input_q[RAMS][PAIRS];
  table_job_t job;
  int pairs_written[PAIRS];
  int writes_seen;
  int verify_starts;
  int done_pulses;
  int write_errors;
  int late_writes;
  int schedule_errors;
  int table_cycles;
  int table_printed;
  bit table_watch;
  bit table_after_abort;
  int solve_count;
  bit solve_phase;
  bit window_done;

  function automatic void table_fail(string message);
    case_ok = 1'b0;
    if (table_printed < TABLE_PRINT_LIMIT) $display("FAIL %s: %s", tag, message);
    table_printed++;
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni && table_watch) begin
      if (dut.u_seq.table_o) table_cycles++;

      // writes of the program under test
      if (tbl_req_o.valid && tbl_ready_i) begin
        if (table_after_abort) late_writes++;
        else if (!tbl_req_o.write || tbl_req_o.writer != WRITER_SOLVER)
          table_fail("spare request that is not a solver write");
        else if (spare_lock_i) table_fail("spare write while locked");
        else begin
          writes_seen++;
          pairs_written[tbl_req_o.pair]++;
          if (tbl_req_o.data != expect_pairs[tbl_req_o.pair]) begin
            write_errors++;
            if (write_errors <= 4)
              table_fail($sformatf("pair %0d written %03x %03x, expected %03x %03x", tbl_req_o.pair,
                                   tbl_req_o.data[0], tbl_req_o.data[1],
                                   expect_pairs[tbl_req_o.pair][0], expect_pairs[tbl_req_o.pair][1]));
          end
        end
      end
      if (hist_req_o.valid && hist_req_o.write) begin
        if (table_after_abort) late_writes++;
        else if (int'(hist_req_o.ram) > 1) table_fail($sformatf("write to histogram RAM %0d", hist_req_o.ram));
      end

      if (verify_start_o) begin
        if (table_after_abort) late_writes++;
        verify_starts++;
        for (int p = 0; p < int'(PAIRS); p++) begin
          if (pairs_written[p] != 1) begin
            table_fail($sformatf("pair %0d written %0d times before the verify pass", p, pairs_written[p]));
            break;
          end
        end
      end
      if (table_done_o != verify_start_o) table_fail("table_done_o apart from the verify start");
      if (table_done_o) done_pulses++;

      // the window program keeps the engine from cycle 128 until it is done
      if (solve_phase && solve_count >= int'(WINDOW_PROGRAM_START) && !window_done
          && (hist_req_o.valid || dut.u_seq.table_o))
        schedule_errors++;
    end
  end

  `SCO_ASSERT_KNOWN(known_done, proposal_o.done)
  `SCO_ASSERT_KNOWN(known_fault, arith_fault_o)
  `SCO_ASSERT_KNOWN(known_busy, busy_o)
  `SCO_ASSERT_KNOWN(known_request, snap_req_o.valid)

  // table vectors
  int tfd;
  string table_tag;

  function automatic longint read_table_number();
    longint value;
    if ($fscanf(tfd, " %d", value) != 1) $fatal(1, "table vectors: number expected in %s", table_tag);
    return value;
  endfunction

  task automatic read_table_case(output bit found);
    string word;
    longint value;
    logic [HIST_WORD_W-1:0] data;
    logic [ENTRY_W-1:0] low;
    logic [ENTRY_W-1:0] high;
    found = 0;
    while ($fscanf(tfd, " %s", word) == 1) begin
      if (word == "#") begin
        void'($fgets(word, tfd));
        continue;
      end
      if (word != "table") return;
      found = 1;
      break;
    end
    if (!found) return;
    void'($fscanf(tfd, " %s", table_tag));
    job.chan = chan_t'(read_table_number());
    job.run_log2 = 5'(read_table_number());
    job.exc_min = 16'(read_table_number());
    job.ens_min = 16'(read_table_number());
    job.smooth_shift = 3'(read_table_number());
    if ($fscanf(tfd, " %s", word) != 1 || word != "trace") $fatal(1, "table vectors: trace expected");
    for (int i = 0; i < 8; i++) value = read_table_number();
    for (int ram = 0; ram < int'(RAMS); ram++) begin
      if ($fscanf(tfd, " %s %d", word, value) != 2 || word != "ram" || value != ram)
        $fatal(1, "table vectors: ram %0d expected in %s", ram, table_tag);
      for (int p = 0; p < int'(PAIRS); p++) begin
        if ($fscanf(tfd, " %h", data) != 1) $fatal(1, "table vectors: word expected");
        input_q[ram][p] = data;
      end
    end
    if ($fscanf(tfd, " %s", word) != 1 || word != "pairs") $fatal(1, "table vectors: pairs expected");
    for (int p = 0; p < int'(PAIRS); p++) begin
      if ($fscanf(tfd, " %h %h", low, high) != 2) $fatal(1, "table vectors: pair expected");
      expect_pairs[p][0] = entry_t'(low);
      expect_pairs[p][1] = entry_t'(high);
    end
  endtask

  // periods of W = table_window around the program, with the window program in every solve slot
  int table_window;
  int lock_percent;

  task automatic table_step(phase_e phase, int count, bit lock_run);
    @(negedge clk_i);
    period_i.phase <= phase;
    period_i.count <= COUNT_FRAME_W'(count);
    period_i.settle0 <= (phase == PHASE_SETTLE) && count == 0;
    period_i.half_last <= (phase == PHASE_ACCUM) && count == (table_window >> 1) - 1;
    period_i.window_last <= (phase == PHASE_ACCUM) && count == table_window - 1;
    period_i.decision <= (phase == PHASE_SOLVE) && count == int'(SOLVE_FRAMES) - 1;
    period_i.window_log2 <= 5'($clog2(table_window));
    allow <= ($urandom_range(99) >= 10);
    table_start_i <= 1'b0;
    table_abort_i <= 1'b0;
    if (lock_run && !spare_lock_i && $urandom_range(999) < lock_percent) spare_lock_i <= 1'b1;
    else if (spare_lock_i && $urandom_range(99) < 5) spare_lock_i <= 1'b0;
    solve_phase = (phase == PHASE_SOLVE);
    solve_count = count;
    #(HALF_PERIOD / 2);
    if (phase == PHASE_SOLVE && count == 0) window_done = 0;
    if (phase == PHASE_SOLVE && proposal_o.done) window_done = 1;
    if (phase == PHASE_SOLVE && count == int'(WINDOW_PROGRAM_START) + 1 && !busy_o)
      table_fail("window program not running at solve cycle 129");
    if (phase == PHASE_SOLVE && count == int'(WINDOW_PROGRAM_END) - 1 && !proposal_o.done)
      table_fail("window program not done by solve cycle 3583");
  endtask

  typedef enum int {
    STOP_ABORT = 0,
    STOP_OWNER = 1,
    STOP_RESET = 2
  } stop_e;

  // runs periods until the verify start or until stop_after cycles of the program, then stops it
  task automatic table_program(int stop_after, stop_e stop, bit lock_run, output bit finished);
    int cycles;
    int limit;
    finished = 0;
    cycles = 0;
    limit = 64 * int'(TABLE_PROGRAM_CYCLES);
    @(negedge clk_i);
    table_job_i <= job;
    table_start_i <= 1'b1;
    while (cycles < limit && !finished) begin
      for (int count = 0; count < table_window && !finished; count++) begin
        table_step(PHASE_ACCUM, count, lock_run);
        cycles++;
        if (stop_after >= 0 && table_cycles >= stop_after) begin
          case (stop)
            STOP_OWNER: running_i <= 1'b0;
            STOP_RESET: rst_ni <= 1'b0;
            default: table_abort_i <= 1'b1;
          endcase
          table_after_abort = 1;
          @(negedge clk_i);
          table_abort_i <= 1'b0;
          running_i <= 1'b1;
          if (stop == STOP_RESET) begin
            repeat (int'(RESET_CYCLES) - 1) @(negedge clk_i);
            rst_ni <= 1'b1;
          end
          repeat (64) @(negedge clk_i);
          finished = 1;
        end
        if (verify_start_o) finished = 1;
      end
      for (int count = 0; count < int'(SOLVE_FRAMES) && !finished; count++) begin
        table_step(PHASE_SOLVE, count, lock_run);
        cycles++;
        if (verify_start_o) finished = 1;
      end
      for (int count = 0; count < int'(TRANSIT_FRAMES) && !finished; count++) begin
        table_step(PHASE_TRANSIT, count, lock_run);
        if (verify_start_o) finished = 1;
      end
      for (int count = 0; count < int'(SETTLE_FRAMES) && !finished; count++) begin
        table_step(PHASE_SETTLE, count, lock_run);
        if (verify_start_o) finished = 1;
      end
    end
    spare_lock_i <= 1'b0;
    repeat (int'(PAIRS) + 8) @(negedge clk_i);
  endtask

  task automatic load_rams();
    for (int ram = 0; ram < int'(RAMS); ram++)
      for (int p = 0; p < int'(PAIRS); p++) hist_q[ram][p] = input_q[ram][p];
  endtask

  task automatic clear_counts();
    for (int p = 0; p < int'(PAIRS); p++) pairs_written[p] = 0;
    writes_seen = 0;
    verify_starts = 0;
    done_pulses = 0;
    write_errors = 0;
    late_writes = 0;
    schedule_errors = 0;
    table_cycles = 0;
    table_after_abort = 0;
  endtask

  task automatic run_table_case(int index);
    bit finished;
    int stop_after;
    bit lock_run;
    case_ok = 1'b1;
    table_printed = 0;
    tag = table_tag;
    table_window = (index % 3 == 0) ? 1024 : 16384;
    lock_percent = 2;
    lock_run = (index % 4 == 1);
    for (int s = 0; s < M; s++)
      for (int stat = 0; stat < NUM_STATS; stat++) begin
        full_q[s][stat] = '0;
        half_q[s][stat] = '0;
      end
    included_i <= '1;
    running_i <= 1'b1;
    table_watch = 1;

    // a stopped program first, by table_abort_i, a change of ownership or a reset
    if (index < 3) begin
      clear_counts();
      load_rams();
      stop_after = $urandom_range(int'(TABLE_PROGRAM_CYCLES) / 2, 1000);
      table_program(stop_after, stop_e'(index), 1'b0, finished);
      if (late_writes != 0) table_fail($sformatf("%0d writes after the abort", late_writes));
      if (verify_starts != 0) table_fail("verify pass started by an aborted program");
      if (table_busy_o) table_fail("table_busy_o after the abort");
    end

    clear_counts();
    load_rams();
    table_program(-1, STOP_ABORT, lock_run, finished);
    table_watch = 0;
    if (!finished) table_fail("no verify start");
    if (writes_seen != int'(PAIRS)) table_fail($sformatf("%0d pairs written of %0d", writes_seen, PAIRS));
    if (verify_starts != 1 || done_pulses != 1)
      table_fail($sformatf("%0d verify starts, %0d done pulses", verify_starts, done_pulses));
    if (schedule_errors != 0)
      table_fail($sformatf("table program ran in %0d cycles of the window program", schedule_errors));
    if (table_busy_o) table_fail("table_busy_o after the verify start");
    $display("%s: table program in %0d cycles of solver time, W = %0d%s", tag, table_cycles,
             $clog2(table_window), lock_run ? ", spare locks" : "");
    if (case_ok) passed++;
    else failed++;
  endtask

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
    table_start_i = 1'b0;
    table_abort_i = 1'b0;
    table_job_i = '0;
    spare_lock_i = 1'b0;
    table_watch = 0;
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

    tfd = $fopen({folder, "/table.txt"}, "r");
    if (tfd == 0) begin
      $display("NOTE no table vectors in %s", folder);
    end else begin
      int index;
      index = 0;
      forever begin
        read_table_case(found);
        if (!found) break;
        run_table_case(index);
        index++;
      end
      $fclose(tfd);
    end

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
