module tb_lutpool;

  import sco_pkg::*;
  import tb_lutpool_pkg::*;

  localparam int unsigned HALF_PERIOD = 10;
  localparam int unsigned SETTLE = 2;
  localparam int unsigned WATCHDOG_CYCLES = 3_000_000;

  logic clk_i;
  logic rst_ni;
  code_frame_t frame_i;
  tblmap_t tblmap_i;
  logic bypass_i;
  fine_frame_t frame_o;
  logic [NUM_CHANNELS-1:0] parity_chan_o;
  tbl_req_t tbl_req_i;
  logic tbl_ready_o;
  tbl_rsp_t tbl_rsp_o;
  logic tbl_refused_o;
  logic spare_lock_i;
  logic spare_clear_i;
  logic verify_start_i;
  spare_status_t spare_status_o;

  sco_lutpool dut (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .frame_i(frame_i),
    .tblmap_i(tblmap_i),
    .bypass_i(bypass_i),
    .frame_o(frame_o),
    .parity_chan_o(parity_chan_o),
    .tbl_req_i(tbl_req_i),
    .tbl_ready_o(tbl_ready_o),
    .tbl_rsp_o(tbl_rsp_o),
    .tbl_refused_o(tbl_refused_o),
    .spare_lock_i(spare_lock_i),
    .spare_clear_i(spare_clear_i),
    .verify_start_i(verify_start_i),
    .spare_status_o(spare_status_o)
  );

  initial begin
    clk_i = 1'b0;
    forever begin
      #(HALF_PERIOD) clk_i = ~clk_i;
    end
  end

  // table access through the RAM model
  int unsigned fill_salt;
  int unsigned flip_table;
  pair_t flip_pair;
  logic [4:0] flip_bit;
  event fill_event;
  event flip_event;

  for (genvar t = 0; t < NUM_TABLES; t++) begin : gen_access
    always @(fill_event) begin
      for (int unsigned pair = 0; pair < NUM_PAIRS; pair++) begin
        dut.gen_table[t].u_ram.poke(pair_t'(pair), initial_word(fill_salt, t, pair));
      end
    end

    always @(flip_event) begin
      if (flip_table == t) begin
        dut.gen_table[t].u_ram.flip(flip_pair, flip_bit);
      end
    end
  end

  // port assertions
  int unsigned assertion_errors;
  logic read_taken;
  logic refusable;

  assign read_taken = tbl_req_i.valid && !tbl_req_i.write && tbl_ready_o;
  assign refusable = tbl_req_i.valid && tbl_req_i.write && tbl_ready_o && spare_lock_i;

  function automatic void assertion_failed(string name);
    assertion_errors++;
    $display("ASSERTION %s failed at time %0t", name, $time);
  endfunction

  response_after_read: assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_taken |-> ##2 tbl_rsp_o.valid)
    else assertion_failed("response_after_read");

  response_only_after_read: assert property (@(posedge clk_i) disable iff (!rst_ni)
      tbl_rsp_o.valid |-> $past(read_taken, 2))
    else assertion_failed("response_only_after_read");

  refusal_only_when_locked: assert property (@(posedge clk_i) disable iff (!rst_ni)
      tbl_refused_o |-> refusable || $past(refusable) || $past(refusable, 2))
    else assertion_failed("refusal_only_when_locked");

  control_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !$isunknown({frame_o.ctl.valid, frame_o.ctl.token, tbl_ready_o, tbl_rsp_o.valid,
                   tbl_refused_o, spare_status_o.locked, spare_status_o.busy,
                   spare_status_o.tag, spare_status_o.verified, spare_status_o.done}))
    else assertion_failed("control_known");

  frame_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
      frame_o.ctl.valid |-> !$isunknown({frame_o, parity_chan_o}))
    else assertion_failed("frame_known");

  result_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
      spare_status_o.done |-> !$isunknown(spare_status_o.result))
    else assertion_failed("result_known");

  // stimulus state
  random_source rng;
  frame_source source;
  lutpool_scoreboard board;
  int unsigned seed;
  int unsigned cycle;
  string only;
  string test_name;
  int unsigned passed;
  int unsigned failed;
  int unsigned errors_at_start;

  bit pending_scramble;
  lanemap_t pending_lanemap;
  tblmap_t pending_map;
  logic pending_bypass;
  int unsigned last_token;
  bit token_seen;

  bit token_request;
  tbl_req_t request;
  bit verify_request;
  bit clear_request;
  bit lock_level;
  bit release_request;
  bit flip_request;
  bit request_taken;
  bit verify_taken;

  int unsigned last_write;
  int unsigned last_flip;
  int unsigned write_block_until;
  int unsigned recent_pair;
  writer_e main_writer;
  bit cleared_in_pass;
  int unsigned next_token;
  delta_t table_content [NUM_CODES];

  // one clock cycle: drive, check the outputs of this cycle, then take
  task automatic run_cycle();
    @(negedge clk_i);
    cycle++;
    if (cycle >= WATCHDOG_CYCLES) begin
      $display("watchdog expired at cycle %0d in %s", cycle, test_name);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "tb_lutpool watchdog");
    end
    if (release_request) begin
      rst_ni = 1'b1;
      release_request = 1'b0;
      board.last_event = cycle;
    end

    if (token_request) begin
      tblmap_i = pending_map;
      bypass_i = pending_bypass;
      source.lanemap = pending_lanemap;
      last_token = cycle;
      token_seen = 1'b1;
    end else if (pending_scramble && (!token_seen || cycle > last_token + LUTPOOL_LATENCY + 1)) begin
      tblmap_i = source.random_tblmap(50);
      bypass_i = rng.chance(50);
    end else begin
      tblmap_i = pending_map;
      bypass_i = pending_bypass;
    end
    frame_i = source.build_frame(token_request);
    tbl_req_i = request;
    verify_start_i = verify_request;
    spare_clear_i = clear_request;
    spare_lock_i = lock_level;
    board.take_lock(cycle, lock_level);
    #(SETTLE);

    if (rst_ni !== 1'b1) begin
      board.check_reset(cycle, frame_o, tbl_ready_o, tbl_rsp_o, tbl_refused_o, spare_status_o);
    end else begin
      board.check_frame(cycle, frame_o, parity_chan_o);
      board.check_port(cycle, tbl_ready_o, tbl_rsp_o, tbl_refused_o, spare_status_o);
    end

    // the access blocks read the flip fields before this process moves on
    if (flip_request) begin
      ->flip_event;
      #1;
      board.flip(flip_table, int'(flip_pair), int'(flip_bit));
      last_flip = cycle;
    end

    request_taken = 1'b0;
    verify_taken = 1'b0;
    if (rst_ni === 1'b1) begin
      board.take_frame(cycle, frame_i, tblmap_i, bypass_i);
      if (clear_request) begin
        board.take_clear(cycle);
      end
      if (request.valid && tbl_ready_o === 1'b1) begin
        request_taken = 1'b1;
        if (request.write) begin
          board.take_write(cycle, request);
          last_write = cycle;
          recent_pair = int'(request.pair);
        end else begin
          board.take_read(cycle, request);
        end
      end
      if (verify_request && tbl_ready_o === 1'b1) begin
        verify_taken = 1'b1;
        board.take_verify(cycle);
      end
    end

    token_request = 1'b0;
    request.valid = 1'b0;
    verify_request = 1'b0;
    clear_request = 1'b0;
    flip_request = 1'b0;
  endtask

  // every step runs in one process, which keeps the simulator's code small
  int unsigned steps_requested;
  int unsigned steps_done;

  initial begin
    steps_requested = 0;
    steps_done = 0;
    forever begin
      wait (steps_requested != steps_done);
      run_cycle();
      steps_done++;
    end
  end

  task automatic step();
    steps_requested++;
    wait (steps_done == steps_requested);
  endtask

  task automatic idle(int unsigned count);
    repeat (count) begin
      step();
    end
  endtask

  // assert at a random phase of the cycle, never on the rising edge
  task automatic reset_assert();
    int unsigned phase;
    int unsigned now;
    now = int'($time % (2 * HALF_PERIOD));
    do begin
      phase = SETTLE + 2 + rng.below(2 * HALF_PERIOD - SETTLE - 3);
    end while (phase == HALF_PERIOD);
    if (phase <= now) begin
      phase += 2 * HALF_PERIOD;
    end
    #(phase - now);
    rst_ni = 1'b0;
    board.reset(cycle);
  endtask

  task automatic fill_tables();
    fill_salt = rng.next();
    ->fill_event;
    #1;
    board.fill(fill_salt);
  endtask

  task automatic defaults();
    source.valid_percent = 90;
    source.focus_percent = 0;
    source.focus_base = '0;
    source.chan_scramble = 1'b0;
    pending_scramble = 1'b0;
    source.token_invalid = 1'b0;
    source.lanemap = lanemap_identity();
    pending_lanemap = source.lanemap;
    pending_map = tblmap_reset();
    pending_bypass = 1'b0;
    token_seen = 1'b0;
    token_request = 1'b0;
    request = '0;
    verify_request = 1'b0;
    clear_request = 1'b0;
    flip_request = 1'b0;
    main_writer = WRITER_SOLVER;
    write_block_until = 0;
    cleared_in_pass = 1'b0;
  endtask

  // reset with new RAM content, the next step is the first cycle after reset
  task automatic restart(int unsigned hold, bit lock_value);
    reset_assert();
    lock_level = lock_value;
    idle(hold);
    fill_tables();
    defaults();
    release_request = 1'b1;
  endtask

  task automatic begin_test(string name);
    test_name = name;
    errors_at_start = board.errors + assertion_errors;
    board.messages = 0;
  endtask

  task automatic end_test();
    int unsigned errors;
    int unsigned waited;
    waited = 0;
    while (board.pass_active && waited < VERIFY_LIMIT + 16) begin
      step();
      waited++;
    end
    idle(LUTPOOL_LATENCY + SETTLE_CYCLES + 2);
    errors = board.errors + assertion_errors - errors_at_start;
    if (errors == 0) begin
      passed++;
      $display("PASS %s (cycle %0d)", test_name, cycle);
    end else begin
      failed++;
      $display("FAIL %s: %0d mismatches (cycle %0d)", test_name, errors, cycle);
    end
  endtask

  function automatic bit selected(string name);
    return only == "" || only == name;
  endfunction

  // spare port operations
  task automatic send(tbl_req_t value);
    int unsigned tries;
    tries = 0;
    do begin
      request = value;
      step();
      tries++;
    end while (!request_taken && tries < VERIFY_LIMIT + 16);
    if (!request_taken) begin
      board.error(cycle, "request never taken");
    end
  endtask

  task automatic write_pair(writer_e writer, int unsigned pair, entry_t low, entry_t high);
    tbl_req_t value;
    value.valid = 1'b1;
    value.write = 1'b1;
    value.writer = writer;
    value.copy = copy_t'(rng.next());
    value.pair = pair_t'(pair);
    value.data[0] = low;
    value.data[1] = high;
    send(value);
  endtask

  task automatic read_pair(int unsigned copy, int unsigned pair);
    tbl_req_t value;
    value.valid = 1'b1;
    value.write = 1'b0;
    value.writer = rng.chance(50) ? WRITER_SOLVER : WRITER_APB;
    value.copy = copy_t'(copy);
    value.pair = pair_t'(pair);
    value.data[0] = entry_t'(rng.next());
    value.data[1] = entry_t'(rng.next());
    send(value);
  endtask

  task automatic write_content_pair(writer_e writer, int unsigned pair);
    write_pair(writer, pair, make_entry(table_content[2 * pair]),
               make_entry(table_content[2 * pair + 1]));
  endtask

  task automatic write_table(writer_e writer);
    for (int unsigned pair = 0; pair < NUM_PAIRS; pair++) begin
      write_content_pair(writer, pair);
    end
  endtask

  task automatic start_verify();
    verify_request = 1'b1;
    cleared_in_pass = 1'b0;
    step();
    if (!verify_taken) begin
      board.error(cycle, "verify_start_i not taken with the port idle");
    end
  endtask

  task automatic finish_verify();
    while (board.pass_active) begin
      step();
    end
  endtask

  // the model's expectation must match what the test built
  task automatic verify_expect(verify_e intended);
    start_verify();
    if (verify_taken && board.pass_result != intended) begin
      board.error(cycle, $sformatf("testbench built case %0d but the scoreboard expects %0d",
                                   intended, board.pass_result));
    end
    finish_verify();
    idle(1);
  endtask

  task automatic clear_spare();
    clear_request = 1'b1;
    step();
  endtask

  task automatic set_lock(bit level);
    idle(REFUSAL_LIMIT + 1);
    lock_level = level;
    step();
    idle(REFUSAL_LIMIT + 1);
  endtask

  task automatic flip_word(int unsigned table_index, int unsigned pair, int unsigned bit_index);
    flip_table = table_index;
    flip_pair = pair_t'(pair);
    flip_bit = 5'(bit_index);
    flip_request = 1'b1;
    step();
  endtask

  // the token waits for spacing, and for a quiet port when it moves the spare
  task automatic token(tblmap_t map, logic bypass_value, bit new_lanemap);
    bit moves;
    moves = map.spare != pending_map.spare;
    while (token_seen && cycle < last_token + TOKEN_SPACING) begin
      step();
    end
    if (moves) begin
      finish_verify();
      idle(SETTLE_CYCLES);
    end
    pending_map = map;
    pending_bypass = bypass_value;
    if (new_lanemap) begin
      pending_lanemap = source.random_lanemap();
    end
    token_request = 1'b1;
    step();
    if (moves) begin
      idle(LUTPOOL_LATENCY + SETTLE_CYCLES);
    end
  endtask

  // table content
  function automatic void make_monotone_table();
    int value;
    value = int'(rng.below(64)) - 96;
    for (int unsigned code = 0; code < NUM_CODES; code++) begin
      if (code != 0) begin
        case (rng.below(8))
          0: value -= 16;
          1: value += 0;
          default: value += int'(rng.below(33)) - 16;
        endcase
        if (value > 127) begin
          value = 127;
        end
        if (value < -128) begin
          value = -128;
        end
      end
      table_content[code] = delta_t'(value);
    end
  endfunction

  // a step of exactly -drop from entry code - 1 to entry code
  task automatic set_step(writer_e writer, int unsigned code, int drop);
    if (int'(table_content[code - 1]) - drop >= -128) begin
      table_content[code] = delta_t'(int'(table_content[code - 1]) - drop);
    end else begin
      table_content[code - 1] = delta_t'(int'(table_content[code]) + drop);
    end
    write_content_pair(writer, (code - 1) / 2);
    if ((code - 1) / 2 != code / 2) begin
      write_content_pair(writer, code / 2);
    end
  endtask

  // stream with flips on tables read by lanes
  task automatic flip_live(int unsigned table_index);
    int unsigned pair;
    pair = int'(source.focus_base[CODE_WIDTH-1:1]) + rng.below(FOCUS_SPAN / 2);
    flip_word(table_index, pair, rng.below(WORD_W));
  endtask

  function automatic int unsigned live_table();
    int unsigned set;
    do begin
      set = rng.below(NUM_SETS);
    end while (set == int'(pending_map.spare));
    return set * LANES_PER_CHANNEL + rng.below(LANES_PER_CHANNEL);
  endfunction

  // random traffic on every port
  task automatic random_token();
    tblmap_t map;
    logic bypass_value;
    int unsigned choice;
    map = pending_map;
    bypass_value = pending_bypass;
    choice = rng.below(100);
    if (choice < 35) begin
      map = swap_map(map, rng.below(NUM_CHANNELS), rng.chance(85));
    end else if (choice < 55) begin
      map = source.shuffle_map(map);
      map.valid[rng.below(NUM_SETS)] = rng.chance(70);
    end else if (choice < 70) begin
      for (int unsigned set = 0; set < NUM_SETS; set++) begin
        if (rng.chance(30)) begin
          map.valid[set] = ~map.valid[set];
        end
      end
    end else if (choice < 80) begin
      bypass_value = ~bypass_value;
    end else if (choice < 90) begin
      map = source.random_tblmap(70);
    end
    source.token_invalid = rng.chance(15);
    if (map.spare != pending_map.spare && rng.chance(50)) begin
      set_lock(1'b1);
    end
    token(map, bypass_value, rng.chance(40));
    source.token_invalid = 1'b0;
  endtask

  task automatic random_port_step();
    int unsigned choice;
    if (board.pass_active) begin
      if (!cleared_in_pass && cycle >= board.pass_start + 2
          && cycle < board.pass_start + NUM_PAIRS / 2 && rng.chance(1)) begin
        cleared_in_pass = 1'b1;
        clear_request = 1'b1;
        write_block_until = cycle + REFUSAL_LIMIT + 2;
      end else if (rng.chance(2)) begin
        verify_request = 1'b1;
      end else if (rng.chance(20)) begin
        request.valid = 1'b1;
        request.write = cycle >= write_block_until && rng.chance(50);
        request.writer = main_writer;
        request.copy = copy_t'(rng.next());
        request.pair = pair_t'(rng.next());
      end
      step();
      return;
    end

    choice = rng.below(1000);
    if (choice < 350) begin
      if (cycle >= write_block_until) begin
        request.valid = 1'b1;
        request.write = 1'b1;
        request.writer = rng.chance(97) ? main_writer
            : (main_writer == WRITER_SOLVER ? WRITER_APB : WRITER_SOLVER);
        request.copy = copy_t'(rng.next());
        request.pair = rng.chance(30) ? pair_t'(int'(source.focus_base[CODE_WIDTH-1:1]) + rng.below(4))
            : pair_t'(rng.next());
        request.data[0] = source.random_entry(92);
        request.data[1] = source.random_entry(92);
      end
    end else if (choice < 600) begin
      request.valid = 1'b1;
      request.write = 1'b0;
      request.writer = main_writer;
      request.copy = copy_t'(rng.next());
      request.pair = rng.chance(50) ? pair_t'(recent_pair) : pair_t'(rng.next());
    end else if (choice < 620) begin
      verify_request = 1'b1;
      cleared_in_pass = 1'b0;
    end else if (choice < 630) begin
      if (cycle >= last_write + REFUSAL_LIMIT + 1) begin
        clear_request = 1'b1;
        write_block_until = cycle + REFUSAL_LIMIT + 2;
      end
    end else if (choice < 640) begin
      if (cycle >= last_write + REFUSAL_LIMIT + 1) begin
        lock_level = ~lock_level;
        write_block_until = cycle + REFUSAL_LIMIT + 2;
      end
    end else if (choice < 690) begin
      if (cycle >= last_flip + LUTPOOL_LATENCY + 1) begin
        if (rng.chance(80)) begin
          flip_table = live_table();
          flip_pair = pair_t'(int'(source.focus_base[CODE_WIDTH-1:1]) + rng.below(FOCUS_SPAN / 2));
          flip_bit = 5'(rng.below(WORD_W));
          flip_request = 1'b1;
        end else if (board.read_due.size() == 0 && cycle >= last_write + 4) begin
          flip_table = board.spare_table(rng.below(LANES_PER_CHANNEL));
          flip_pair = pair_t'(rng.chance(50) ? recent_pair : rng.next());
          flip_bit = 5'(rng.below(WORD_W));
          flip_request = 1'b1;
          write_block_until = cycle + 2;
        end
      end
    end
    step();
  endtask

  task automatic random_traffic(int unsigned count);
    int unsigned finish;
    finish = cycle + count;
    while (cycle < finish) begin
      if (cycle >= next_token) begin
        random_token();
        next_token = cycle + TOKEN_SPACING + rng.below(200);
      end else begin
        random_port_step();
      end
    end
  endtask

  // tests
  task automatic test_reset_state();
    begin_test("reset_state");
    restart(2 + rng.below(3), 1'b0);
    idle(1 + rng.below(20));
    for (int unsigned round = 0; round < 3; round++) begin
      token(source.random_tblmap(0), rng.chance(50), 1'b1);
      idle(10 + rng.below(30));
    end
    for (int unsigned index = 0; index < 16; index++) begin
      read_pair(rng.below(LANES_PER_CHANNEL), rng.below(NUM_PAIRS));
    end
    idle(SETTLE_CYCLES);
    verify_expect(VERIFY_WRITER);
    idle(20);
    end_test();
  endtask

  task automatic test_first_cycle();
    tbl_req_t value;
    begin_test("first_cycle");

    // token with every set valid, and a read
    restart(2, 1'b0);
    pending_map = keep_spare(source.random_tblmap(100), pending_map.spare);
    pending_lanemap = source.random_lanemap();
    token_request = 1'b1;
    request.valid = 1'b1;
    request.write = 1'b0;
    request.writer = WRITER_SOLVER;
    request.copy = copy_t'(rng.next());
    request.pair = pair_t'(rng.next());
    step();
    if (!request_taken) begin
      board.error(cycle, "read in the first cycle after reset not taken");
    end
    idle(12);

    // write, then read it back at once
    restart(3, 1'b0);
    value.valid = 1'b1;
    value.write = 1'b1;
    value.writer = WRITER_APB;
    value.copy = '0;
    value.pair = pair_t'(rng.next());
    value.data[0] = source.random_entry(50);
    value.data[1] = source.random_entry(50);
    request = value;
    step();
    if (!request_taken) begin
      board.error(cycle, "write in the first cycle after reset not taken");
    end
    for (int unsigned copy = 0; copy < LANES_PER_CHANNEL; copy++) begin
      read_pair(copy, int'(value.pair));
    end
    idle(8);

    // verify with nothing written
    restart(1, 1'b0);
    verify_request = 1'b1;
    step();
    if (!verify_taken) begin
      board.error(cycle, "verify start in the first cycle after reset not taken");
    end
    finish_verify();
    idle(8);

    // lock held through reset refuses the first write
    restart(2, 1'b1);
    value.pair = pair_t'(rng.next());
    request = value;
    step();
    read_pair(0, int'(value.pair));
    idle(8);
    set_lock(1'b0);
    end_test();
  endtask

  task automatic test_spare_access();
    int unsigned pairs [$];
    begin_test("spare_access");
    restart(2, 1'b0);
    step();

    for (int unsigned index = 0; index < 400; index++) begin
      int unsigned choice;
      choice = rng.below(100);
      if (choice < 45) begin
        write_pair(WRITER_SOLVER, rng.below(NUM_PAIRS), source.random_entry(90), source.random_entry(90));
        pairs.push_back(recent_pair);
      end else if (choice < 85) begin
        read_pair(rng.below(LANES_PER_CHANNEL), (pairs.size() != 0 && rng.chance(50))
                  ? pairs[rng.below(pairs.size())] : rng.below(NUM_PAIRS));
      end else begin
        idle(1 + rng.below(3));
      end
    end
    idle(SETTLE_CYCLES + 1);

    // owners and tags
    clear_spare();
    idle(SETTLE_CYCLES + 1);
    for (int unsigned index = 0; index < 20; index++) begin
      write_pair(WRITER_APB, rng.below(NUM_PAIRS), source.random_entry(100), source.random_entry(100));
    end
    idle(SETTLE_CYCLES + 1);
    write_pair(WRITER_SOLVER, rng.below(NUM_PAIRS), source.random_entry(100), source.random_entry(100));
    idle(SETTLE_CYCLES + 1);
    write_pair(WRITER_APB, rng.below(NUM_PAIRS), source.random_entry(100), source.random_entry(100));
    write_pair(WRITER_SOLVER, rng.below(NUM_PAIRS), source.random_entry(100), source.random_entry(100));
    idle(SETTLE_CYCLES + 1);
    clear_spare();
    idle(SETTLE_CYCLES + 1);

    // read after write on one pair, back to back
    for (int unsigned index = 0; index < 20; index++) begin
      int unsigned pair;
      pair = rng.below(NUM_PAIRS);
      write_pair(WRITER_SOLVER, pair, source.random_entry(80), source.random_entry(80));
      read_pair(rng.below(LANES_PER_CHANNEL), pair);
      write_pair(WRITER_SOLVER, pair, source.random_entry(80), source.random_entry(80));
      write_pair(WRITER_SOLVER, pair, source.random_entry(80), source.random_entry(80));
      read_pair(rng.below(LANES_PER_CHANNEL), pair);
      read_pair(rng.below(LANES_PER_CHANNEL), pair);
    end
    end_test();
  endtask

  task automatic test_verify();
    int unsigned code;
    int unsigned copy;
    int unsigned pair;
    int unsigned bit_index;
    int unsigned other_bit;
    delta_t saved [NUM_CODES];
    begin_test("verify");
    restart(2, 1'b0);
    step();

    make_monotone_table();
    write_table(WRITER_SOLVER);
    verify_expect(VERIFY_PASS);
    idle(SETTLE_CYCLES + 1);
    saved = table_content;

    // monotone limit, one step past it and exactly at it
    for (int unsigned round = 0; round < 3; round++) begin
      code = 1 + rng.below(NUM_CODES - 1);
      set_step(WRITER_SOLVER, code, 17);
      verify_expect(VERIFY_MONOTONE);
      table_content = saved;
      write_content_pair(WRITER_SOLVER, (code - 1) / 2);
      write_content_pair(WRITER_SOLVER, code / 2);
      verify_expect(VERIFY_PASS);
    end
    code = 2 * (1 + rng.below(NUM_PAIRS - 1));
    set_step(WRITER_SOLVER, code, 16);
    verify_expect(VERIFY_PASS);
    code = 1 + 2 * rng.below(NUM_PAIRS);
    set_step(WRITER_SOLVER, code, 16);
    verify_expect(VERIFY_PASS);
    saved = table_content;
    idle(SETTLE_CYCLES + 1);

    // parity, one bit of one copy
    for (int unsigned round = 0; round < 3; round++) begin
      copy = rng.below(LANES_PER_CHANNEL);
      pair = rng.below(NUM_PAIRS);
      bit_index = rng.below(WORD_W);
      flip_word(board.spare_table(copy), pair, bit_index);
      verify_expect(VERIFY_PARITY);
      flip_word(board.spare_table(copy), pair, bit_index);
      verify_expect(VERIFY_PASS);
    end

    // copies differ, two delta bits of one entry
    for (int unsigned round = 0; round < 3; round++) begin
      copy = rng.below(LANES_PER_CHANNEL);
      pair = rng.below(NUM_PAIRS);
      bit_index = rng.below(DELTA_W);
      other_bit = (bit_index + 1 + rng.below(DELTA_W - 1)) % DELTA_W;
      if (rng.chance(50)) begin
        bit_index += ENTRY_W;
        other_bit += ENTRY_W;
      end
      flip_word(board.spare_table(copy), pair, bit_index);
      flip_word(board.spare_table(copy), pair, other_bit);
      verify_expect(VERIFY_MISMATCH);
      flip_word(board.spare_table(copy), pair, bit_index);
      flip_word(board.spare_table(copy), pair, other_bit);
      verify_expect(VERIFY_PASS);
    end

    // priority of parity over mismatch over monotone
    code = 1 + rng.below(NUM_CODES - 1);
    set_step(WRITER_SOLVER, code, 40);
    copy = 1 + rng.below(LANES_PER_CHANNEL - 1);
    pair = rng.below(NUM_PAIRS);
    flip_word(board.spare_table(copy), pair, 0);
    flip_word(board.spare_table(copy), pair, 1);
    other_bit = rng.below(WORD_W);
    bit_index = rng.below(NUM_PAIRS);
    flip_word(board.spare_table(0), bit_index, other_bit);
    verify_expect(VERIFY_PARITY);
    flip_word(board.spare_table(0), bit_index, other_bit);
    verify_expect(VERIFY_MISMATCH);
    flip_word(board.spare_table(copy), pair, 0);
    flip_word(board.spare_table(copy), pair, 1);
    verify_expect(VERIFY_MONOTONE);
    table_content = saved;
    write_content_pair(WRITER_SOLVER, (code - 1) / 2);
    write_content_pair(WRITER_SOLVER, code / 2);
    verify_expect(VERIFY_PASS);
    idle(SETTLE_CYCLES + 1);

    // lock refuses writes but not a verify pass
    set_lock(1'b1);
    verify_expect(VERIFY_PASS);
    pair = rng.below(NUM_PAIRS);
    write_pair(WRITER_APB, pair, source.random_entry(50), source.random_entry(50));
    write_pair(WRITER_SOLVER, pair, source.random_entry(50), source.random_entry(50));
    read_pair(rng.below(LANES_PER_CHANNEL), pair);
    idle(SETTLE_CYCLES + 1);
    set_lock(1'b0);

    // writers
    write_content_pair(WRITER_APB, rng.below(NUM_PAIRS));
    idle(SETTLE_CYCLES);
    verify_expect(VERIFY_WRITER);
    clear_spare();
    idle(SETTLE_CYCLES);
    verify_expect(VERIFY_WRITER);
    write_table(WRITER_APB);
    verify_expect(VERIFY_PASS);
    idle(SETTLE_CYCLES + 1);

    // clear during a pass
    start_verify();
    idle(2 + rng.below(NUM_PAIRS / 2));
    clear_spare();
    finish_verify();
    idle(SETTLE_CYCLES + 1);

    // an accepted write clears verified
    write_table(WRITER_SOLVER);
    verify_expect(VERIFY_PASS);
    idle(SETTLE_CYCLES + 1);
    write_content_pair(WRITER_SOLVER, rng.below(NUM_PAIRS));
    idle(SETTLE_CYCLES + 1);
    end_test();
  endtask

  task automatic test_swap();
    int unsigned first;
    int unsigned second;
    int unsigned pair;
    tblmap_t map;
    begin_test("swap");
    restart(2, 1'b0);
    step();
    token(pending_map, 1'b0, 1'b1);
    first = rng.below(NUM_CHANNELS);
    do begin
      second = rng.below(NUM_CHANNELS);
    end while (second == first);

    // commit a verified table to the first channel and lock the old set
    make_monotone_table();
    write_table(WRITER_SOLVER);
    verify_expect(VERIFY_PASS);
    set_lock(1'b1);
    token(swap_map(pending_map, first, 1'b1), 1'b0, 1'b0);
    idle(100);
    for (int unsigned index = 0; index < 8; index++) begin
      pair = rng.below(NUM_PAIRS);
      write_pair(WRITER_APB, pair, source.random_entry(100), source.random_entry(100));
      write_pair(WRITER_SOLVER, pair, source.random_entry(100), source.random_entry(100));
      read_pair(rng.below(LANES_PER_CHANNEL), pair);
    end
    idle(SETTLE_CYCLES + 1);

    // roll back, then commit again on a token frame that is not valid
    token(swap_map(pending_map, first, pending_map.valid[pending_map.spare]), 1'b0, 1'b0);
    idle(100);
    source.token_invalid = 1'b1;
    token(swap_map(pending_map, first, 1'b1), 1'b0, 1'b0);
    source.token_invalid = 1'b0;
    idle(100);
    set_lock(1'b0);

    // second channel from the APB, with a new lane map on the same token
    make_monotone_table();
    write_table(WRITER_APB);
    verify_expect(VERIFY_PASS);
    set_lock(1'b1);
    token(swap_map(pending_map, second, 1'b1), 1'b0, 1'b1);
    idle(100);
    set_lock(1'b0);

    // retire the first channel
    map = pending_map;
    map.valid[map.set_of[first]] = 1'b0;
    token(map, 1'b0, 1'b0);
    idle(100);

    // a valid bit on never written content, the unit trusts the map
    token(swap_map(pending_map, rng.below(NUM_CHANNELS), 1'b1), 1'b0, 1'b0);
    idle(100);
    end_test();
  endtask

  task automatic test_bypass();
    tblmap_t map;
    begin_test("bypass");
    restart(2, 1'b0);
    step();
    pending_scramble = 1'b1;
    map = source.random_tblmap(100);
    token(map, 1'b1, 1'b1);
    idle(80);
    token(map, 1'b0, 1'b0);
    idle(80);
    token(map, 1'b1, 1'b0);
    idle(80);
    token(source.shuffle_map(map), 1'b0, 1'b1);
    idle(80);
    end_test();
  endtask

  task automatic test_parity_stream();
    int unsigned committed [2];
    int unsigned tables [$];
    int unsigned pairs [$];
    int unsigned bits [$];
    tblmap_t map;
    begin_test("parity_stream");
    restart(2, 1'b0);
    step();
    token(pending_map, 1'b0, 1'b1);
    committed[0] = rng.below(NUM_CHANNELS);
    do begin
      committed[1] = rng.below(NUM_CHANNELS);
    end while (committed[1] == committed[0]);
    foreach (committed[index]) begin
      make_monotone_table();
      write_table(WRITER_SOLVER);
      verify_expect(VERIFY_PASS);
      token(swap_map(pending_map, committed[index], 1'b1), 1'b0, 1'b0);
    end

    source.focus_base = code_t'(rng.next()) & ~code_t'(FOCUS_SPAN - 1);
    source.focus_percent = 60;
    for (int unsigned round = 0; round < 80; round++) begin
      idle(LUTPOOL_LATENCY + 1 + rng.below(8));
      if (tables.size() != 0 && rng.chance(40)) begin
        int unsigned index;
        index = rng.below(tables.size());
        flip_word(tables[index], pairs[index], bits[index]);
        tables.delete(index);
        pairs.delete(index);
        bits.delete(index);
      end else begin
        int unsigned table_index;
        int unsigned pair;
        int unsigned bit_index;
        if (rng.chance(60)) begin
          table_index = int'(pending_map.set_of[committed[rng.below(2)]]) * LANES_PER_CHANNEL
              + rng.below(LANES_PER_CHANNEL);
        end else begin
          table_index = live_table();
        end
        pair = int'(source.focus_base[CODE_WIDTH-1:1]) + rng.below(FOCUS_SPAN / 2);
        bit_index = rng.below(WORD_W);
        flip_word(table_index, pair, bit_index);
        tables.push_back(table_index);
        pairs.push_back(pair);
        bits.push_back(bit_index);
      end
      if (round == 40) begin
        map = pending_map;
        map.valid[map.set_of[committed[0]]] = 1'b0;
        token(map, 1'b0, 1'b1);
      end
    end
    while (tables.size() != 0) begin
      flip_word(tables.pop_back(), pairs.pop_back(), bits.pop_back());
      idle(LUTPOOL_LATENCY + 1);
    end
    idle(20);
    end_test();
  endtask

  task automatic test_lane_map();
    begin_test("lane_map");
    restart(2, 1'b0);
    step();
    token(source.random_tblmap(60), 1'b0, 1'b0);
    source.chan_scramble = 1'b1;
    source.focus_percent = 40;
    source.focus_base = code_t'(rng.next()) & ~code_t'(FOCUS_SPAN - 1);
    for (int unsigned round = 0; round < 60; round++) begin
      idle(LUTPOOL_LATENCY + 1 + rng.below(6));
      flip_live(live_table());
    end
    source.chan_scramble = 1'b0;
    for (int unsigned round = 0; round < 8; round++) begin
      token(source.shuffle_map(pending_map), 1'b0, 1'b1);
      flip_live(live_table());
    end
    idle(40);
    end_test();
  endtask

  task automatic first_cycle_stimulus();
    source.valid_percent = 100;
    if (rng.chance(50)) begin
      pending_map = keep_spare(source.random_tblmap(50), pending_map.spare);
      pending_bypass = rng.chance(20);
      pending_lanemap = source.random_lanemap();
      token_request = 1'b1;
    end
    request.valid = 1'b1;
    request.write = rng.chance(50);
    request.writer = rng.chance(50) ? WRITER_SOLVER : WRITER_APB;
    request.copy = copy_t'(rng.next());
    request.pair = pair_t'(rng.next());
    request.data[0] = source.random_entry(90);
    request.data[1] = source.random_entry(90);
    step();
    if (!request_taken) begin
      board.error(cycle, "request in the first cycle after reset not taken");
    end
    source.valid_percent = 90;
  endtask

  task automatic test_reset_traffic();
    begin_test("reset_traffic");
    restart(2, 1'b0);
    step();
    for (int unsigned round = 0; round < 8; round++) begin
      pending_scramble = 1'b1;
      source.focus_percent = 25;
      source.focus_base = code_t'(rng.next()) & ~code_t'(FOCUS_SPAN - 1);
      next_token = cycle + rng.below(60);
      random_traffic(30 + rng.below(400));
      restart(1 + rng.below(4), rng.chance(25));
      first_cycle_stimulus();
      idle(10 + rng.below(20));
    end
    end_test();
  endtask

  task automatic test_random();
    begin_test("random");
    restart(2, 1'b0);
    step();
    pending_scramble = 1'b1;
    source.focus_percent = 25;
    next_token = cycle + 10;
    for (int unsigned epoch = 0; epoch < 12; epoch++) begin
      main_writer = rng.chance(50) ? WRITER_SOLVER : WRITER_APB;
      source.focus_base = code_t'(rng.next()) & ~code_t'(FOCUS_SPAN - 1);
      source.valid_percent = 70 + rng.below(31);
      if (rng.chance(40)) begin
        finish_verify();
        if (lock_level) begin
          set_lock(1'b0);
        end
        idle(SETTLE_CYCLES);
        clear_spare();
        make_monotone_table();
        write_table(main_writer);
        verify_expect(VERIFY_PASS);
        if (rng.chance(70)) begin
          if (rng.chance(50)) begin
            set_lock(1'b1);
          end
          token(swap_map(pending_map, rng.below(NUM_CHANNELS), 1'b1), 1'b0, rng.chance(30));
        end
      end
      random_traffic(400 + rng.below(600));
    end
    end_test();
  endtask

  task automatic main_tests();
    if (selected("reset_state")) begin
      test_reset_state();
    end
    if (selected("first_cycle")) begin
      test_first_cycle();
    end
    if (selected("spare_access")) begin
      test_spare_access();
    end
    if (selected("verify")) begin
      test_verify();
    end
    if (selected("swap")) begin
      test_swap();
    end
    if (selected("bypass")) begin
      test_bypass();
    end
    if (selected("parity_stream")) begin
      test_parity_stream();
    end
    if (selected("lane_map")) begin
      test_lane_map();
    end
    if (selected("reset_traffic")) begin
      test_reset_traffic();
    end
    if (selected("random")) begin
      test_random();
    end
  endtask

  initial begin
    rst_ni = 1'b0;
    cycle = 0;
    passed = 0;
    failed = 0;
    assertion_errors = 0;
    last_write = 0;
    last_flip = 0;
    last_token = 0;
    recent_pair = 0;
    next_token = 0;
    lock_level = 1'b0;
    release_request = 1'b0;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    only = "";
    void'($value$plusargs("test=%s", only));
    rng = new(seed);
    source = new(rng);
    board = new();
    defaults();
    frame_i = '0;
    tblmap_i = tblmap_reset();
    bypass_i = 1'b0;
    tbl_req_i = '0;
    spare_lock_i = 1'b0;
    spare_clear_i = 1'b0;
    verify_start_i = 1'b0;
    $display("tb_lutpool seed %0d, M = %0d, N = %0d, P = %0d", seed, NUM_CHANNELS, CODE_WIDTH,
             LANES_PER_CHANNEL);
    #(HALF_PERIOD + 1);
    main_tests();
    $display("frames %0d, lanes with delta %0d, parity lanes %0d, tokens %0d, spare moves %0d",
             board.checked_frames, board.delta_lanes, board.flagged_lanes, board.tokens,
             board.spare_moves);
    $display("writes %0d, refused %0d, reads %0d, verify pass %0d writer %0d parity %0d mismatch %0d monotone %0d",
             board.accepted_writes, board.refused_writes, board.reads,
             board.verify_count[VERIFY_PASS], board.verify_count[VERIFY_WRITER],
             board.verify_count[VERIFY_PARITY], board.verify_count[VERIFY_MISMATCH],
             board.verify_count[VERIFY_MONOTONE]);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_lutpool failed");
    end
    $finish;
  end

endmodule
