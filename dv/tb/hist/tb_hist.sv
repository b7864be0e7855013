module tb_hist;

  import sco_pkg::*;

  localparam int unsigned HALF_PERIOD = 1250;
  localparam int unsigned SAMPLE_DELAY = 625;
  localparam int unsigned RESET_CYCLES = 4;

  logic clk_i;
  logic rst_ni;
  code_frame_t frame_i;
  logic ahead_accum_i;
  hist_start_t start_i;
  logic frozen_i;
  logic owner_change_i;
  lanemap_t lanemap_i;
  logic [NUM_CHANNELS-1:0] excluded_i;
  hist_req_t req_i;
  hist_rsp_t rsp_o;
  hist_run_t run_o;
  logic busy_o;

  sco_hist dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .frame_i       (frame_i),
      .ahead_accum_i (ahead_accum_i),
      .start_i       (start_i),
      .frozen_i      (frozen_i),
      .owner_change_i(owner_change_i),
      .lanemap_i     (lanemap_i),
      .excluded_i    (excluded_i),
      .req_i         (req_i),
      .rsp_o         (rsp_o),
      .run_o         (run_o),
      .busy_o        (busy_o)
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
  int unsigned cycle;

  int unsigned shown;
  int unsigned max_shown = 20;
  string last_text;

  // a record that stays wrong until the next done pulse is reported once
  function automatic void fail(string text);
    errors++;
    if (text != last_text && shown < max_shown) begin
      shown++;
      $display("error: cycle %0d: %s", cycle, text);
    end
    last_text = text;
  endfunction

  // stimulus state
  int stim_fd;
  int expect_fd;
  int unsigned repeat_left;
  logic in_reset;
  logic frame_valid;
  logic frame_ahead;
  logic [NUM_LANES-1:0] frame_overrange;
  code_t frame_code[NUM_LANES];
  chan_t frame_map[NUM_CHANNELS];
  logic stim_done;

  // one-shot inputs of the next cycle
  hist_start_t next_start;
  hist_req_t next_req;
  logic next_owner;

  // expected outputs
  int unsigned expect_left;
  string expect_busy;
  string expect_done;
  string expect_valid;
  string expect_data;
  hist_run_t expect_run;
  logic expect_cause_known;
  logic expect_ended;

  task automatic drive_idle();
    frame_i = '0;
    ahead_accum_i = 1'b0;
    start_i = '0;
    frozen_i = 1'b0;
    owner_change_i = 1'b0;
    lanemap_i = lanemap_identity();
    excluded_i = '0;
    req_i = '0;
  endtask

  task automatic read_frame();
    int valid;
    int ahead;
    logic [NUM_LANES-1:0] overrange;
    int code;
    void'($fscanf(stim_fd, "%h %h %h", valid, ahead, overrange));
    frame_valid = valid[0];
    frame_ahead = ahead[0];
    frame_overrange = overrange;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      void'($fscanf(stim_fd, "%h", code));
      frame_code[lane] = code_t'(code);
    end
  endtask

  // reads commands up to the next one that takes cycles
  task automatic read_command();
    string word;
    int value;
    int count;
    int unsigned write;
    int unsigned ram;
    int unsigned pair;
    logic [HIST_WORD_W-1:0] wdata;
    in_reset = 1'b0;
    forever begin
      if ($fscanf(stim_fd, "%s", word) != 1 || word == "end") begin
        stim_done = 1'b1;
        return;
      end
      case (word)
        "c": begin
          read_frame();
          repeat_left = 1;
          return;
        end
        "r": begin
          void'($fscanf(stim_fd, "%d %s", count, word));
          read_frame();
          repeat_left = count;
          return;
        end
        "i": begin
          void'($fscanf(stim_fd, "%d %d", value, count));
          frame_valid = 1'b0;
          frame_ahead = value[0];
          frame_overrange = '0;
          foreach (frame_code[lane]) frame_code[lane] = '0;
          repeat_left = count;
          return;
        end
        "reset": begin
          void'($fscanf(stim_fd, "%d", count));
          in_reset = 1'b1;
          repeat_left = count;
          return;
        end
        "map": begin
          void'($fscanf(stim_fd, "%d", value));
          for (int slot = 0; slot < NUM_CHANNELS; slot++) begin
            void'($fscanf(stim_fd, "%d", count));
            if (value == 0) begin
              frame_map[slot] = chan_t'(count);
            end else begin
              lanemap_i[slot] = chan_t'(count);
            end
          end
        end
        "hold": begin
          void'($fscanf(stim_fd, "%d %h", value, count));
          frozen_i   = value[0];
          excluded_i = NUM_CHANNELS'(count);
        end
        "owner": next_owner = 1'b1;
        "start": begin
          void'($fscanf(stim_fd, "%d %d %d", value, count, write));
          next_start.valid = 1'b1;
          next_start.capture = value[0];
          next_start.chan = chan_t'(count);
          next_start.run_log2 = 5'(write);
        end
        "req": begin
          void'($fscanf(stim_fd, "%d %d %h %h", write, ram, pair, wdata));
          next_req.valid = 1'b1;
          next_req.write = write[0];
          next_req.ram   = hist_ram_t'(ram);
          next_req.pair  = pair_t'(pair);
          next_req.wdata = wdata;
        end
        default: begin
          fail($sformatf("unknown stimulus command %s", word));
          stim_done = 1'b1;
          return;
        end
      endcase
    end
  endtask

  task automatic read_expect();
    string word;
    int value;
    int unsigned capture;
    int unsigned abandoned;
    int unsigned chan;
    string cause;
    forever begin
      if ($fscanf(expect_fd, "%s", word) != 1 || word == "end") begin
        expect_ended = 1'b1;
        return;
      end
      if (word == "run") begin
        void'($fscanf(expect_fd, "%d %d %s %d", capture, abandoned, cause, chan));
        expect_run = '0;
        expect_run.capture = capture[0];
        expect_run.abandoned = abandoned[0];
        expect_run.chan = chan_t'(chan);
        expect_cause_known = cause != "x";
        if (expect_cause_known) begin
          void'($sscanf(cause, "%h", value));
          expect_run.cause = log_code_e'(value);
        end
        void'($fscanf(
            expect_fd,
            "%h %h %h %h %h",
            expect_run.samples,
            expect_run.rail_low,
            expect_run.rail_high,
            expect_run.overrange,
            expect_run.distinct
        ));
      end else begin
        void'($sscanf(word, "%d", expect_left));
        void'($fscanf(
            expect_fd, "%s %s %s %s", expect_busy, expect_done, expect_valid, expect_data
        ));
        return;
      end
    end
  endtask

  // inputs of one cycle, at the falling edge
  task automatic apply_cycle();
    if (in_reset) begin
      rst_ni = 1'b0;
      frame_i = '0;
      ahead_accum_i = 1'b0;
      start_i = '0;
      req_i = '0;
      owner_change_i = 1'b0;
      return;
    end
    rst_ni = 1'b1;
    frame_i.ctl.valid = frame_valid;
    frame_i.ctl.token = 1'($urandom);
    frame_i.ctl.overrange = frame_overrange;
    frame_i.ctl.parity_error = NUM_LANES'({$urandom, $urandom});
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      frame_i.ctl.chan[lane] = frame_map[lane%NUM_CHANNELS];
      frame_i.code[lane] = frame_code[lane];
    end
    ahead_accum_i = frame_ahead;
    start_i = next_start;
    req_i = next_req;
    owner_change_i = next_owner;
    next_start = '0;
    next_req = '0;
    next_owner = 1'b0;
  endtask

  task automatic check_cycle();
    logic [HIST_WORD_W-1:0] data;
    checks++;
    if (expect_busy != "x" && busy_o !== (expect_busy == "1")) begin
      fail($sformatf("busy_o %b, expected %s", busy_o, expect_busy));
    end
    if (run_o.done !== (expect_done == "1")) begin
      fail($sformatf("run_o.done %b, expected %s", run_o.done, expect_done));
    end
    if (expect_valid == "0" && rsp_o.valid !== 1'b0) begin
      fail("rsp_o.valid without a request two cycles before");
    end
    if (expect_valid == "1") begin
      if (rsp_o.valid !== 1'b1) begin
        fail("no rsp_o.valid two cycles after a read");
      end else if (expect_data != "-") begin
        void'($sscanf(expect_data, "%h", data));
        if (rsp_o.rdata !== data) begin
          fail($sformatf("rsp_o.rdata %016h, expected %016h", rsp_o.rdata, data));
        end
      end
    end
    if (run_o.capture !== expect_run.capture || run_o.abandoned !== expect_run.abandoned
        || run_o.chan !== expect_run.chan
        || (expect_cause_known && run_o.cause !== expect_run.cause)) begin
      fail($sformatf(
           "run_o capture %b abandoned %b cause %02h chan %0d, expected %b %b %02h %0d",
           run_o.capture,
           run_o.abandoned,
           run_o.cause,
           run_o.chan,
           expect_run.capture,
           expect_run.abandoned,
           expect_run.cause,
           expect_run.chan
           ));
    end
    if (run_o.samples !== expect_run.samples || run_o.rail_low !== expect_run.rail_low
        || run_o.rail_high !== expect_run.rail_high || run_o.overrange !== expect_run.overrange
        || run_o.distinct !== expect_run.distinct) begin
      fail($sformatf(
           "run_o totals %0h %0h %0h %0h %0h, expected %0h %0h %0h %0h %0h",
           run_o.samples,
           run_o.rail_low,
           run_o.rail_high,
           run_o.overrange,
           run_o.distinct,
           expect_run.samples,
           expect_run.rail_low,
           expect_run.rail_high,
           expect_run.overrange,
           expect_run.distinct
           ));
    end
  endtask

  task automatic run_scenario(string folder, string name);
    int unsigned errors_before;
    errors_before = errors;
    stim_fd = $fopen({folder, "/stim.txt"}, "r");
    expect_fd = $fopen({folder, "/expect.txt"}, "r");
    if (stim_fd == 0 || expect_fd == 0) begin
      fail($sformatf("%s: vectors missing in %s", name, folder));
      failed++;
      return;
    end

    // reset, then cycle 0 of the vectors
    @(negedge clk_i);
    rst_ni = 1'b0;
    drive_idle();
    foreach (frame_map[slot]) frame_map[slot] = chan_t'(slot);
    next_start = '0;
    next_req = '0;
    next_owner = 1'b0;
    expect_run = '0;
    expect_cause_known = 1'b0;
    expect_left = 0;
    expect_ended = 1'b0;
    repeat_left = 0;
    stim_done = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk_i);
    cycle = 0;
    forever begin
      if (repeat_left == 0) begin
        read_command();
      end
      if (stim_done) begin
        break;
      end
      apply_cycle();
      repeat_left--;
      if (expect_left == 0) begin
        read_expect();
      end
      if (expect_ended) begin
        fail("expect.txt ends before stim.txt");
        break;
      end
      #(SAMPLE_DELAY);
      check_cycle();
      expect_left--;
      @(negedge clk_i);
      cycle++;
    end
    if (!expect_ended && expect_left == 0) begin
      read_expect();
    end
    if (!expect_ended) begin
      fail("expect.txt has cycles beyond stim.txt");
    end
    $fclose(stim_fd);
    $fclose(expect_fd);
    if (errors == errors_before) begin
      passed++;
      $display("%s: passed, %0d cycles", name, cycle);
    end else begin
      failed++;
      $display("%s: FAILED, %0d errors", name, errors - errors_before);
    end
  endtask

  string scenarios[$] = '{"clear", "forward", "abandon", "reset"};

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
      base = $sformatf("build/tb_hist/vectors_%0d_%0d_%0d", NUM_CHANNELS, CODE_WIDTH, seed);
    end
    if ($value$plusargs("test=%s", only)) begin
      scenarios = '{only};
    end
    void'($value$plusargs("max_errors=%d", max_shown));
    rst_ni = 1'b0;
    drive_idle();
    foreach (scenarios[index]) begin
      folder = {base, "/", scenarios[index]};
      if (!$test$plusargs("nogen")) begin
        status = $system(
            $sformatf(
                "python3 dv/tb/hist/gen_hist.py --build %0d,%0d --seed %0d --scenario %s --out %s",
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
    $display("%0d checks, %0d errors", checks, errors);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
