  // w1c bits against a hardware set
  typedef enum int {
    W1C_IRQ,
    W1C_PARITY,
    W1C_FAULT,
    W1C_EXCLUDE,
    W1C_OVERFLOW
  } w1c_e;

  function automatic addr_t w1c_address(w1c_e target);
    case (target)
      W1C_IRQ: return ADDR_IRQ_RAW;
      W1C_PARITY: return ADDR_PARITY;
      W1C_EXCLUDE: return ADDR_EXCLUDE;
      W1C_OVERFLOW: return ADDR_LOG_STATUS;
      default: return ADDR_FAULT;
    endcase
  endfunction

  function automatic data_t w1c_mask(w1c_e target, int index);
    return target == W1C_OVERFLOW ? data_t'(1 << 8) : data_t'(1 << index);
  endfunction

  function automatic req_e w1c_request(w1c_e target);
    case (target)
      W1C_FAULT: return REQ_FAULT_CLEAR;
      W1C_EXCLUDE: return REQ_EXCLUDE_CLEAR;
      W1C_OVERFLOW: return REQ_OVERFLOW_CLEAR;
      default: return NUM_REQ;
    endcase
  endfunction

  task automatic hardware_set(w1c_e target, int index, longint at);
    case (target)
      W1C_IRQ: pulse_irq(at, index);
      W1C_PARITY: pulse_parity(at, M'(1) << index);
      W1C_EXCLUDE: pulse_exclude(at, M'(1) << index);
      W1C_OVERFLOW: pulse_overflow(at);
      default: pulse_fault(at, NUM_FAULTS'(1) << index);
    endcase
  endtask

  task automatic w1c_race(w1c_e target, int index, bit preset, int offset);
    longint k;
    addr_t address;
    data_t mask;
    req_e request;
    bit expected;
    address = w1c_address(target);
    mask = w1c_mask(target, index);
    request = w1c_request(target);
    expected = offset >= 0;
    scene = $sformatf("%s bit %0d %s, %s", target.name(), index, preset ? "set before" : "clear before",
                      offset_name(offset));
    reset_dut();
    if (target == W1C_IRQ) begin
      write_ok(ADDR_IRQ_ENABLE, mask);
    end
    if (preset) begin
      hardware_set(target, index, cycle);
      step(2);
      read_field(address, mask, mask, "bit before the race");
    end
    step(2);
    clear_requests();
    k = cycle + 1;
    fork
      begin
        at_cycle(k);
        write_ok(address, mask);
      end
      hardware_set(target, index, k + offset);
    join
    step(3);
    read_field(address, mask, expected ? mask : '0, "bit after the edge");
    if (target == W1C_FAULT) begin
      read_field(ADDR_STATUS, 32'h2, expected ? 32'h2 : 32'h0, "STATUS.FROZEN");
    end

    // the clear request of a bit held by the core
    if (request != NUM_REQ) begin
      check(req_count[request] <= 1, $sformatf("%s held for %0d cycles", request.name(),
                                               req_count[request]));
      if (preset || offset < 0) begin
        check(req_count[request] == 1 && req_first[request] == k,
              $sformatf("%s expected in cycle %0d, seen %0d times from %0d", request.name(), k,
                        req_count[request], req_first[request]));
      end
      expect_requests(1 << request, "w1c");
    end else begin
      expect_requests(0, "w1c");
    end

    // irq_o follows IRQ_RAW one cycle later
    if (target == W1C_IRQ) begin
      for (longint c = k - 1; c <= k + 3; c++) begin
        bit raw;
        raw = (c <= k && (preset || c > k + offset)) || (c > k && offset >= 0 && c > k + offset);
        check(irq_seen.exists(c + 1) && irq_seen[c+1] == raw,
              $sformatf("irq_o in cycle %0d expected %b", c + 1, raw));
      end
    end
  endtask

  task automatic case_w1c();
    for (int preset = 0; preset < 2; preset++) begin
      foreach (OFFSETS[o]) begin
        for (int index = 0; index < NUM_IRQ; index++) begin
          w1c_race(W1C_IRQ, index, preset, OFFSETS[o]);
        end
        for (int index = 0; index < NUM_FAULTS; index++) begin
          w1c_race(W1C_FAULT, index, preset, OFFSETS[o]);
        end
        w1c_race(W1C_PARITY, 0, preset, OFFSETS[o]);
        w1c_race(W1C_PARITY, M - 1, preset, OFFSETS[o]);
        w1c_race(W1C_EXCLUDE, 0, preset, OFFSETS[o]);
        w1c_race(W1C_EXCLUDE, M - 1, preset, OFFSETS[o]);
        w1c_race(W1C_OVERFLOW, 0, preset, OFFSETS[o]);
      end
    end
  endtask

  // CMD.FAULT_CLEAR with an old fault and a new one
  task automatic fault_clear_race(int offset);
    longint k;
    scene = $sformatf("CMD.FAULT_CLEAR, old ROLLBACKS and new OVERRUN, %s", offset_name(offset));
    reset_dut();
    pulse_fault(cycle, NUM_FAULTS'(1) << FAULT_ROLLBACKS);
    step(3);
    clear_requests();
    k = cycle + 1;
    fork
      begin
        at_cycle(k);
        write_ok(ADDR_CMD, 32'h2);
      end
      pulse_fault(k + offset, NUM_FAULTS'(1) << FAULT_OVERRUN);
    join
    step(3);
    read_expect(ADDR_FAULT, offset >= 0 ? (32'h1 << FAULT_OVERRUN) : 32'h0, "FAULT after the clear");
    read_field(ADDR_STATUS, 32'h2, offset >= 0 ? 32'h2 : 32'h0, "STATUS.FROZEN");
    check(req_count[REQ_FAULT_CLEAR] == 1 && req_first[REQ_FAULT_CLEAR] == k
          && req_value[REQ_FAULT_CLEAR][FAULT_ROLLBACKS],
          $sformatf("fault_clear_o with ROLLBACKS expected once in cycle %0d, seen %0d times from %0d value %h",
                    k, req_count[REQ_FAULT_CLEAR], req_first[REQ_FAULT_CLEAR],
                    req_value[REQ_FAULT_CLEAR]));
  endtask

  task automatic case_fault_clear();
    foreach (OFFSETS[o]) begin
      fault_clear_race(OFFSETS[o]);
    end
  endtask

  // fault log pop against a push
  function automatic log_entry_t log_entry(int index);
    log_entry_t entry;
    entry.code = LOG_WINDOW_CLIP;
    entry.chan = chan_t'(index);
    entry.window = WINDOW_INDEX_W'(index);
    return entry;
  endfunction

  function automatic data_t head_word(log_entry_t entry);
    return {1'b1, 1'b0, 6'(entry.code), 4'b0, 4'(entry.chan), 16'(entry.window)};
  endfunction

  task automatic log_race(int fill, int offset);
    longint k;
    log_entry_t model[$];
    log_entry_t pushed;
    bit overflow;
    scene = $sformatf("LOG_POP with %0d entries, %s", fill, offset_name(offset));
    reset_dut();
    for (int index = 0; index < fill; index++) begin
      pulse_push(cycle, log_entry(index));
      model.push_back(log_entry(index));
    end
    step(2);
    read_field(ADDR_LOG_STATUS, 32'h3f, data_t'(fill), "LOG_STATUS.COUNT before the pop");
    pushed = log_entry(100);
    overflow = 1'b0;
    if (offset < 0) begin
      if (model.size() < LOG_DEPTH) begin
        model.push_back(pushed);
      end else begin
        overflow = 1'b1;
      end
      if (model.size() > 0) begin
        void'(model.pop_front());
      end
    end else begin
      if (model.size() > 0) begin
        void'(model.pop_front());
      end
      model.push_back(pushed);
    end
    clear_requests();
    k = cycle + 1;
    fork
      begin
        at_cycle(k);
        write_ok(ADDR_LOG_POP, 32'h1);
      end
      pulse_push(k + offset, pushed);
    join
    step(3);
    read_expect(ADDR_LOG_STATUS, {23'b0, overflow, 2'b0, 6'(model.size())}, "LOG_STATUS");
    read_expect(ADDR_LOG_HEAD, model.size() > 0 ? head_word(model[0]) : '0, "LOG_HEAD");
    check(req_count[REQ_LOG_POP] <= 1, $sformatf("log_pop_o held for %0d cycles",
                                                 req_count[REQ_LOG_POP]));
    expect_requests(1 << REQ_LOG_POP, "pop");
  endtask

  task automatic case_log();
    foreach (OFFSETS[o]) begin
      log_race(3, OFFSETS[o]);
      log_race(LOG_DEPTH, OFFSETS[o]);
      log_race(0, OFFSETS[o]);
    end
  endtask

  // event counters: one increment of each kind in one cycle
  task automatic pulse_counts(longint at);
    at_cycle(at);
    token_i = 1'b1;
    overrun_i = 1'b1;
    parity_chan_i = M'(1);
    verdict_i.done = 1'b1;
    verdict_i.valid = 1'b0;
    verdict_i.reason = LOG_WINDOW_CLIP;
    step();
    token_i = 1'b0;
    overrun_i = 1'b0;
    parity_chan_i = '0;
    step(4);
    verdict_i = '0;
    step();
  endtask

  localparam int unsigned RACE_COUNTERS[5] = '{
      COUNT_WINDOW, COUNT_INVALID, COUNT_TOKEN, COUNT_OVERRUN, COUNT_PARITY
  };

  function automatic addr_t counter_address(int unsigned index);
    return ADDR_COUNT_FIRST + addr_t'(4 * index);
  endfunction

  task automatic count_clear_race(int offset);
    longint k;
    scene = $sformatf("CMD.COUNT_CLEAR, %s", offset_name(offset));
    reset_dut();
    repeat (3) begin
      pulse_counts(cycle);
    end
    step(2);
    foreach (RACE_COUNTERS[index]) begin
      read_expect(counter_address(RACE_COUNTERS[index]), 32'd3, "counter before the clear");
    end
    k = cycle + 1;
    fork
      begin
        at_cycle(k);
        write_ok(ADDR_CMD, 32'h4);
      end
      pulse_counts(k + offset);
    join
    step(2);
    foreach (RACE_COUNTERS[index]) begin
      read_expect(counter_address(RACE_COUNTERS[index]), offset > 0 ? 32'd1 : 32'd0,
                  $sformatf("counter %0d after the clear", RACE_COUNTERS[index]));
    end
  endtask

  task automatic count_read_race(int unsigned index, int offset);
    longint k;
    result_t result;
    scene = $sformatf("read of counter %0d, %s", index, offset_name(offset));
    reset_dut();
    repeat (2) begin
      pulse_counts(cycle);
    end
    step(2);
    k = cycle + 1;
    fork
      begin
        at_cycle(k);
        access(1'b0, counter_address(index), '0, 1'b0, result);
        check(result.rdata == (offset < 0 ? 32'd3 : 32'd2),
              $sformatf("read at the increment returned %0d", result.rdata));
      end
      pulse_counts(k + offset);
    join
    step(2);
    read_expect(counter_address(index), 32'd3, "counter after the increment");
  endtask

  task automatic ovr_clear_race(int offset);
    longint k;
    logic [NUM_LANES-1:0] lanes;
    scene = $sformatf("CMD.OVR_CLEAR, %s", offset_name(offset));
    reset_dut();
    lanes = '0;
    lanes[0] = 1'b1;
    lanes[NUM_LANES-1] = 1'b1;
    repeat (3) begin
      pulse_overrange(cycle, lanes);
    end
    step(2);
    clear_requests();
    k = cycle + 1;
    fork
      begin
        at_cycle(k);
        write_ok(ADDR_CMD, 32'h8);
      end
      pulse_overrange(k + offset, lanes);
    join
    step(2);
    read_expect(ADDR_OVR_FIRST, offset > 0 ? 32'd1 : 32'd0, "OVR_COUNT lane 0");
    read_expect(ADDR_OVR_FIRST + addr_t'(4 * (NUM_LANES - 1)), offset > 0 ? 32'd1 : 32'd0,
                "OVR_COUNT last lane");
    check(req_count[REQ_OVR_CLEAR] == 1 && req_first[REQ_OVR_CLEAR] == k,
          $sformatf("overrange_clear_o expected once in cycle %0d, seen %0d times from %0d", k,
                    req_count[REQ_OVR_CLEAR], req_first[REQ_OVR_CLEAR]));
    expect_requests(1 << REQ_OVR_CLEAR, "OVR_CLEAR");
  endtask

  task automatic ovr_read_race(int offset);
    longint k;
    result_t result;
    scene = $sformatf("read of OVR_COUNT, %s", offset_name(offset));
    reset_dut();
    pulse_overrange(cycle, NUM_LANES'(1));
    step(2);
    k = cycle + 1;
    fork
      begin
        at_cycle(k);
        access(1'b0, ADDR_OVR_FIRST, '0, 1'b0, result);
        check(result.rdata == (offset < 0 ? 32'd2 : 32'd1),
              $sformatf("read at the increment returned %0d", result.rdata));
      end
      pulse_overrange(k + offset, NUM_LANES'(1));
    join
  endtask

  task automatic case_counters();
    foreach (OFFSETS[o]) begin
      count_clear_race(OFFSETS[o]);
      foreach (RACE_COUNTERS[index]) begin
        count_read_race(RACE_COUNTERS[index], OFFSETS[o]);
      end
      ovr_clear_race(OFFSETS[o]);
      ovr_read_race(OFFSETS[o]);
    end
  endtask

  // CMD.COMMIT and SPARE_CMD.COMMIT at a decision point that ends a check
  function automatic data_t commit_word(bit spare);
    return spare ? data_t'(32'h104) : data_t'(32'h1);
  endfunction

  task automatic commit_check_race(bit spare, bit rollback, int offset);
    longint k;
    req_e request;
    request = spare ? REQ_SPARE_COMMIT : REQ_COMMIT;
    scene = $sformatf("%s at a decision point that %s, %s", spare ? "SPARE_CMD.COMMIT" : "CMD.COMMIT",
                      rollback ? "rolls back" : "confirms", offset_name(offset));
    reset_dut();
    at_cycle(cycle);
    check_event = 1'b1;
    step();
    check_event = 1'b0;
    step(2);
    read_field(ADDR_STATUS, 32'h4, 32'h4, "STATUS.CHECK_PENDING");
    clear_requests();
    k = cycle + 1;
    fork
      begin
        result_t result;
        at_cycle(k);
        access(1'b1, spare ? ADDR_SPARE_CMD : ADDR_CMD, commit_word(spare), offset >= 0, result);
      end
      pulse_decision(k + offset, rollback);
    join
    step(2);
    if (offset < 0) begin
      check(req_count[request] > 0 && req_first[request] == k + 1,
            $sformatf("%s expected from cycle %0d, first seen %0d", request.name(), k + 1,
                      req_first[request]));
      if (spare) begin
        check(sw_req_o.spare_chan == chan_t'(1), "spare_chan is not 1");
      end
      read_field(spare ? ADDR_SPARE_CMD : ADDR_CMD, spare ? 32'h4 : 32'h1, spare ? 32'h4 : 32'h1,
                 "COMMIT bit while waiting");
      pulse_taken(cycle + 1);
      step();
      check(!sw_req_o.commit && !sw_req_o.spare_commit, "request still presented after sw_taken_i");
      read_field(spare ? ADDR_SPARE_CMD : ADDR_CMD, spare ? 32'h4 : 32'h1, 32'h0,
                 "COMMIT bit after the token");
    end else begin
      read_field(spare ? ADDR_SPARE_CMD : ADDR_CMD, spare ? 32'h4 : 32'h1, 32'h0,
                 "COMMIT bit after the refusal");
    end
    expect_requests(offset < 0 ? (1 << request) : 0, "commit");
    read_expect(counter_address(COUNT_ROLLBACK), rollback ? 32'd1 : 32'd0, "ROLLBACK_COUNT");
  endtask

  task automatic case_commit_check();
    for (int spare = 0; spare < 2; spare++) begin
      for (int rollback = 0; rollback < 2; rollback++) begin
        foreach (OFFSETS[o]) begin
          commit_check_race(spare, rollback, OFFSETS[o]);
        end
      end
    end
  endtask

  // a waiting commit: token, cancel, and an access at the same edge
  typedef enum int {
    AT_READ,
    AT_COMMIT,
    AT_SHADOW,
    AT_SPARE_WRITE
  } at_access_e;

  typedef enum int {
    END_TOKEN,
    END_FAULT,
    END_ADAPT
  } end_e;

  task automatic commit_end_race(bit spare, end_e ending, at_access_e kind);
    bit cancel;
    longint k;
    longint t;
    result_t result;
    addr_t address;
    data_t mask;
    cancel = ending != END_TOKEN;
    address = spare ? ADDR_SPARE_CMD : ADDR_CMD;
    mask = spare ? 32'h4 : 32'h1;
    scene = $sformatf("%s ended by %s, %s at the same edge", spare ? "SPARE_CMD.COMMIT" : "CMD.COMMIT",
                      ending.name(), kind.name());
    reset_dut();
    write_ok(ADDR_COEF_SEL, 32'h1);
    write_ok(address, commit_word(spare));
    step(4);
    check(spare ? sw_req_o.spare_commit : sw_req_o.commit, "request not presented");
    if (ending == END_ADAPT) begin
      write_ok(ADDR_CTRL, 32'h1);
    end
    t = cycle + 2;
    clear_requests();
    fork
      begin
        if (ending == END_FAULT) begin
          pulse_fault(t - 1, NUM_FAULTS'(1) << FAULT_VERIFY);
          pulse_cancel(t);
        end else if (ending == END_ADAPT) begin
          pulse_cancel(t);
        end else begin
          pulse_taken(t);
        end
      end
      begin
        at_cycle(t);
        case (kind)
          AT_READ: begin
            access(1'b0, address, '0, 1'b0, result);
            check((result.rdata & mask) == mask, "COMMIT bit read at the token edge is not 1");
          end
          AT_COMMIT: access(1'b1, address, commit_word(spare), 1'b1, result);
          AT_SHADOW: access(1'b1, ADDR_COEF_OFFSET, 32'h21, 1'b1, result);
          default: access(1'b1, ADDR_SPARE_WDATA, 32'h0012_0034, 1'b1, result);
        endcase
      end
    join
    step(2);
    check(!sw_req_o.commit && !sw_req_o.spare_commit, "request still presented after its end");
    read_field(address, mask, 32'h0, "COMMIT bit after its end");
    if (ending == END_FAULT) begin
      read_field(ADDR_FAULT, 32'h3f, 32'h1 << FAULT_VERIFY, "FAULT after the cancel");
      if (spare) begin
        write_ok(ADDR_SPARE_WDATA, 32'h0012_0034);
      end
    end else if (ending == END_ADAPT) begin
      write_err(address, commit_word(spare));
    end else begin
      if (kind != AT_COMMIT) begin
        write_ok(address, commit_word(spare));
      end
    end
    expect_requests((1 << REQ_COMMIT) | (1 << REQ_SPARE_COMMIT) | (1 << REQ_TABLE), "commit end");
  endtask

  task automatic case_commit_end();
    for (int spare = 0; spare < 2; spare++) begin
      for (int ending = 0; ending < 3; ending++) begin
        commit_end_race(spare, end_e'(ending), AT_READ);
        commit_end_race(spare, end_e'(ending), AT_COMMIT);
        commit_end_race(spare, end_e'(ending), spare ? AT_SPARE_WRITE : AT_SHADOW);
      end
    end
  endtask

  // refusals of the two commit requests
  task automatic commit_refused(addr_t address, data_t data, string what);
    sw_req_t waiting;
    waiting = sw_req_o;
    clear_requests();
    scene = what;
    write_err(address, data);
    step(2);
    check(sw_req_o == waiting, "software requests changed by a refused commit");
    expect_requests(waiting.commit << REQ_COMMIT | waiting.spare_commit << REQ_SPARE_COMMIT,
                    "refused commit");
  endtask

  task automatic case_commit_rules();
    scene = "commit refusals";
    reset_dut();
    write_ok(ADDR_CTRL, 32'h1);
    commit_refused(ADDR_CMD, 32'h1, "CMD.COMMIT while adaptation runs");
    commit_refused(ADDR_SPARE_CMD, 32'h104, "SPARE_CMD.COMMIT while adaptation runs");
    write_ok(ADDR_CTRL, 32'h0);
    pulse_fault(cycle, NUM_FAULTS'(1) << FAULT_BOUND);
    step(2);
    commit_refused(ADDR_CMD, 32'h1, "CMD.COMMIT while frozen");
    commit_refused(ADDR_SPARE_CMD, 32'h104, "SPARE_CMD.COMMIT while frozen");
    write_ok(ADDR_FAULT, 32'h3f);
    step(2);
    spare_unverified = 1'b1;
    commit_refused(ADDR_SPARE_CMD, 32'h104, "SPARE_CMD.COMMIT of an unverified spare");
    spare_unverified = 1'b0;
    spare_lock = 1'b1;
    commit_refused(ADDR_SPARE_CMD, 32'h104, "SPARE_CMD.COMMIT of a locked spare");
    spare_lock = 1'b0;
    if (M < 16) begin
      commit_refused(ADDR_SPARE_CMD, data_t'(M << 8 | 4), "SPARE_CMD.COMMIT with CHAN of M");
    end
    commit_refused(ADDR_SPARE_CMD, 32'h105, "SPARE_CMD with VERIFY and COMMIT");
    commit_refused(ADDR_SPARE_CMD, 32'h3, "SPARE_CMD with VERIFY and CLEAR");
    scene = "CMD.COMMIT waiting";
    write_ok(ADDR_CMD, 32'h1);
    commit_refused(ADDR_SPARE_CMD, 32'h104, "SPARE_CMD.COMMIT while CMD.COMMIT is set");
    commit_refused(ADDR_CMD, 32'h1, "CMD.COMMIT while CMD.COMMIT is set");
    pulse_taken(cycle + 1);
    step(2);
    scene = "SPARE_CMD.COMMIT waiting";
    write_ok(ADDR_SPARE_CMD, 32'h104);
    clear_requests();
    write_err(ADDR_SPARE_WDATA, 32'h0001_0001);
    expect_requests(1 << REQ_SPARE_COMMIT, "spare write right after an accepted commit");
    commit_refused(ADDR_CMD, 32'h1, "CMD.COMMIT while SPARE_CMD.COMMIT is set");
    commit_refused(ADDR_SPARE_CMD, 32'h104, "SPARE_CMD.COMMIT while SPARE_CMD.COMMIT is set");
  endtask

  // a write as a token locks the spare: refused by the register or by the port, never half done
  task automatic spare_lock_rise_race(int offset);
    longint k;
    result_t result;
    bit written;
    scene = $sformatf("SPARE_WDATA as a token locks the spare, %s", offset_name(offset));
    reset_dut();
    write_ok(ADDR_SPARE_ADDR, 32'h9);
    spare_mem.delete();
    k = cycle + 1;
    fork
      begin
        at_cycle(k);
        apb(1'b1, ADDR_SPARE_WDATA, 32'h0011_0022, result);
      end
      begin
        at_cycle(k + offset + 1);
        spare_lock = 1'b1;
      end
    join
    step(4);
    written = spare_mem.exists(9);
    if (offset < 0) begin
      check(result.error === 1'b1 && !written, "write after the lock was not refused");
    end else begin
      check(result.error === !written, $sformatf("pslverr %b but the spare was %s", result.error,
                                                 written ? "written" : "not written"));
      $display("note: %s: pslverr %b, written %b", scene, result.error, written);
    end
  endtask

  task automatic case_spare_lock_rise();
    foreach (OFFSETS[o]) begin
      spare_lock_rise_race(OFFSETS[o]);
    end
  endtask

  // solver-owned resources
  typedef enum int {
    OWN_SHADOW_WRITE,
    OWN_SHADOW_READ,
    OWN_SPARE_WRITE,
    OWN_SPARE_READ,
    OWN_VERIFY,
    OWN_CLEAR,
    OWN_SPARE_COMMIT,
    OWN_HIST_START,
    OWN_HIST_READ,
    NUM_OWN
  } own_e;

  task automatic owned_access(own_e kind, logic error, output result_t result);
    case (kind)
      OWN_SHADOW_WRITE: access(1'b1, ADDR_COEF_OFFSET, 32'h15, error, result);
      OWN_SHADOW_READ: access(1'b0, ADDR_COEF_GAIN, '0, error, result);
      OWN_SPARE_WRITE: access(1'b1, ADDR_SPARE_WDATA, 32'h0003_0002, error, result);
      OWN_SPARE_READ: access(1'b0, ADDR_SPARE_RDATA, '0, error, result);
      OWN_VERIFY: access(1'b1, ADDR_SPARE_CMD, 32'h1, error, result);
      OWN_CLEAR: access(1'b1, ADDR_SPARE_CMD, 32'h2, error, result);
      OWN_SPARE_COMMIT: access(1'b1, ADDR_SPARE_CMD, 32'h104, error, result);
      OWN_HIST_START: access(1'b1, ADDR_HIST_CTRL, 32'h101, error, result);
      default: access(1'b0, ADDR_HIST_DATA, '0, error, result);
    endcase
  endtask

  function automatic int unsigned owned_request(own_e kind);
    case (kind)
      OWN_SHADOW_WRITE: return 1 << REQ_SHADOW;
      OWN_SPARE_WRITE, OWN_SPARE_READ: return 1 << REQ_TABLE;
      OWN_VERIFY: return 1 << REQ_VERIFY;
      OWN_CLEAR: return 1 << REQ_SPARE_CLEAR;
      OWN_SPARE_COMMIT: return 1 << REQ_SPARE_COMMIT;
      OWN_HIST_START: return 1 << REQ_CAPTURE;
      OWN_HIST_READ: return 1 << REQ_HIST;
      default: return 0;
    endcase
  endfunction

  task automatic case_ownership();
    result_t result;
    scene = "every solver-owned access while adaptation runs";
    reset_dut();
    write_ok(ADDR_SPARE_ADDR, 32'h5);
    write_ok(ADDR_HIST_ADDR, 32'h7);
    write_ok(ADDR_CTRL, 32'h1);
    step(2);
    read_field(ADDR_STATUS, 32'h1, 32'h1, "STATUS.RUNNING");
    clear_requests();
    for (int kind = 0; kind < NUM_OWN; kind++) begin
      owned_access(own_e'(kind), 1'b1, result);
    end
    step(4);
    expect_requests(0, "refused owned access");
    read_field(ADDR_SPARE_ADDR, 32'h7ff, 32'h5, "SPARE_ADDR.PAIR");
    read_field(ADDR_HIST_ADDR, 32'hfff, 32'h7, "HIST_ADDR.CODE");
    write_ok(ADDR_COEF_SEL, 32'h101);
    read_expect(ADDR_COEF_GAIN, 32'(GAIN_ONE), "active bank read while running");
    write_ok(ADDR_COEF_SEL, 32'h201);
    read_expect(ADDR_COEF_GAIN, 32'(GAIN_ONE), "last-good bank read while running");
  endtask

  // a fault hands the resources to software at the edge of the access
  task automatic ownership_fault_race(own_e kind, int offset);
    longint k;
    result_t result;
    scene = $sformatf("%s as a fault ends adaptation, %s", kind.name(), offset_name(offset));
    reset_dut();
    write_ok(ADDR_COEF_SEL, 32'h1);
    write_ok(ADDR_CTRL, 32'h1);
    hist_busy_i = kind == OWN_HIST_START || kind == OWN_HIST_READ;
    step(2);
    clear_requests();
    k = cycle + 1;
    fork
      begin
        at_cycle(k);
        owned_access(kind, offset >= 0 || hist_busy_i, result);
      end
      pulse_fault(k + offset, NUM_FAULTS'(1) << FAULT_ARITHMETIC);
      begin
        // the abandoned run of the table loop stays busy for the cycle of the ownership change
        at_cycle(k + offset + 2);
        hist_busy_i = 1'b0;
      end
    join
    step(4);
    if (offset < 0 && kind != OWN_HIST_START && kind != OWN_HIST_READ) begin
      check((req_count[REQ_SHADOW] | req_count[REQ_TABLE] | req_count[REQ_CAPTURE]
             | req_count[REQ_HIST]) != 0 || kind == OWN_SHADOW_READ,
            "accepted access issued no request");
      expect_requests(owned_request(kind), "accepted owned access");
    end else begin
      expect_requests(0, "refused owned access");
    end
  endtask

  task automatic case_ownership_fault();
    own_e kinds[5] = '{OWN_SHADOW_WRITE, OWN_SPARE_WRITE, OWN_SPARE_READ, OWN_HIST_START,
                       OWN_HIST_READ};
    foreach (OFFSETS[o]) begin
      foreach (kinds[index]) begin
        ownership_fault_race(kinds[index], OFFSETS[o]);
      end
    end
  endtask

  // CTRL write and a fault at one edge
  task automatic ctrl_fault_race(int offset);
    longint k;
    scene = $sformatf("CTRL.ADAPT_EN write and a fault, %s", offset_name(offset));
    reset_dut();
    write_ok(ADDR_COEF_SEL, 32'h1);
    k = cycle + 1;
    fork
      begin
        at_cycle(k);
        write_ok(ADDR_CTRL, 32'h1);
      end
      pulse_fault(k + offset, NUM_FAULTS'(1) << FAULT_BOUND);
    join
    step(2);
    check(ctrl_o.adapt_en === 1'b1, "ctrl_o.adapt_en not set");
    read_field(ADDR_CTRL, 32'h71, 32'h1, "CTRL");
    read_field(ADDR_STATUS, 32'h3, 32'h2, "STATUS.RUNNING and FROZEN");
    clear_requests();
    write_ok(ADDR_COEF_OFFSET, 32'h33);
    step(2);
    check(req_count[REQ_SHADOW] == 1 && req_value[REQ_SHADOW] == 64'h33,
          "shadow write while frozen did not reach the core");
    write_ok(ADDR_FAULT, 32'h3f);
    step(2);
    read_field(ADDR_STATUS, 32'h3, 32'h1, "STATUS.RUNNING after the fault clear");
    clear_requests();
    write_err(ADDR_COEF_OFFSET, 32'h34);
    step(2);
    expect_requests(0, "shadow write while running");
  endtask

  task automatic case_ctrl_fault();
    foreach (OFFSETS[o]) begin
      ctrl_fault_race(OFFSETS[o]);
    end
  endtask

  // an apply is accepted whatever the token does at its edge
  task automatic map_token_race(int offset);
    longint k;
    result_t result;
    scene = $sformatf("MAP_APPLY and a token, %s", offset_name(offset));
    reset_dut();
    write_ok(ADDR_MAP_SHADOW0, M >= 8 ? 32'h7654_3201 : 32'h0000_3201);
    clear_requests();
    k = cycle + 1;
    fork
      begin
        at_cycle(k);
        access(1'b1, ADDR_MAP_APPLY, 32'h1, 1'b0, result);
      end
      begin
        at_cycle(k + offset);
        token_flight = 1'b1;
        pulse_token(k + offset);
      end
    join
    step(2);
    check(req_count[REQ_MAP_APPLY] > 0 && req_first[REQ_MAP_APPLY] <= k + 1
          && sw_req_o.map_apply === 1'b1 && sw_req_o.map[0] == chan_t'(1),
          "apply not presented from the edge that took it");
    read_expect(ADDR_MAP_ACTIVE0, M >= 8 ? 32'h7654_3210 : 32'h0000_3210,
                "MAP_ACTIVE0 before the software token");
  endtask

  // spare lock after a rollback token
  task automatic spare_locked_accesses(logic error);
    result_t result;
    owned_access(OWN_SPARE_WRITE, error, result);
    owned_access(OWN_SPARE_READ, error, result);
    owned_access(OWN_VERIFY, error, result);
    owned_access(OWN_CLEAR, error, result);
  endtask

  task automatic case_spare_lock();
    longint token_cycle;
    scene = "spare accesses through the lock of a rollback token";
    reset_dut();
    write_ok(ADDR_SPARE_ADDR, 32'h5);
    token_cycle = cycle + 1;
    fork
      pulse_token(token_cycle);
      begin
        at_cycle(token_cycle);
        spare_lock = 1'b1;
        at_cycle(token_cycle + LOCK_HOLD + 1);
        spare_lock = 1'b0;
      end
      begin
        at_cycle(token_cycle + 1);
        clear_requests();
        spare_locked_accesses(1'b1);
        read_field(ADDR_SPARE_STATUS, 32'h1, 32'h1, "SPARE_STATUS.LOCKED");
        read_field(ADDR_SPARE_ADDR, 32'h7ff, 32'h5, "SPARE_ADDR.PAIR while locked");
        expect_requests(0, "locked spare");
      end
    join
    check(cycle <= token_cycle + LOCK_HOLD + 1, "locked accesses outlasted the lock");
    at_cycle(token_cycle + LOCK_HOLD + 3);
    clear_requests();
    spare_locked_accesses(1'b0);
    step(2);
    check(req_count[REQ_TABLE] > 0 && req_count[REQ_VERIFY] == 1 && req_count[REQ_SPARE_CLEAR] == 1,
          "spare accesses after the lock issued no request");
    read_field(ADDR_SPARE_ADDR, 32'h7ff, 32'h7, "SPARE_ADDR.PAIR after a write and a read");
  endtask

  task automatic spare_unlock_race(own_e kind, int offset);
    longint k;
    result_t result;
    scene = $sformatf("%s as the lock ends, %s", kind.name(), offset_name(offset));
    reset_dut();
    spare_lock = 1'b1;
    step(2);
    clear_requests();
    k = cycle + 1;
    fork
      begin
        at_cycle(k);
        owned_access(kind, offset >= 0, result);
      end
      begin
        at_cycle(k + offset + 1);
        spare_lock = 1'b0;
      end
    join
    step(4);
    expect_requests(offset < 0 ? owned_request(kind) : 0, "access at the end of the lock");
    if (offset < 0) begin
      check((req_count[REQ_TABLE] | req_count[REQ_VERIFY] | req_count[REQ_SPARE_CLEAR]) != 0,
            "accepted access issued no request");
    end
  endtask

  task automatic case_spare_unlock();
    own_e kinds[4] = '{OWN_SPARE_WRITE, OWN_SPARE_READ, OWN_VERIFY, OWN_CLEAR};
    foreach (OFFSETS[o]) begin
      foreach (kinds[index]) begin
        spare_unlock_race(kinds[index], OFFSETS[o]);
      end
    end
  endtask

  // a verify pass: CLEAR at once, VERIFY refused, a write waits
  task automatic case_spare_verify();
    result_t result;
    longint pass_end;
    scene = "spare accesses during a verify pass";
    reset_dut();
    spare_busy = 1'b1;
    step(2);
    clear_requests();
    owned_access(OWN_VERIFY, 1'b1, result);
    expect_requests(0, "VERIFY during a pass");
    owned_access(OWN_CLEAR, 1'b0, result);
    check(req_count[REQ_SPARE_CLEAR] == 1 && req_first[REQ_SPARE_CLEAR] == result.taken,
          $sformatf("spare_clear_o expected once in cycle %0d, seen %0d times from %0d",
                    result.taken, req_count[REQ_SPARE_CLEAR], req_first[REQ_SPARE_CLEAR]));
    pass_end = cycle + 20;
    fork
      owned_access(OWN_SPARE_WRITE, 1'b0, result);
      begin
        at_cycle(pass_end);
        spare_busy = 1'b0;
      end
    join
    check(result.waits >= 18 && result.waits <= 28,
          $sformatf("write during the pass took %0d wait states", result.waits));
  endtask

  // a write presented in the first cycle of a verify pass waits for the whole pass
  task automatic case_spare_hold();
    result_t result;
    longint first;
    scene = "SPARE_WDATA held through a whole verify pass";
    reset_dut();
    spare_busy = 1'b1;
    step(2);
    clear_requests();
    first = cycle;
    fork
      owned_access(OWN_SPARE_WRITE, 1'b0, result);
      begin
        at_cycle(first + NUM_PAIRS + 3);
        spare_busy = 1'b0;
      end
    join
    check(result.taken == first && req_first[REQ_TABLE] == first,
          $sformatf("write set up in cycle %0d, request from cycle %0d", result.taken,
                    req_first[REQ_TABLE]));
    check(result.waits >= NUM_PAIRS + 2 && result.waits <= NUM_PAIRS + 8,
          $sformatf("write held by the pass took %0d wait states", result.waits));
    // presented from the setup cycle through the pass and in the cycle the port takes it
    check(req_count[REQ_TABLE] == NUM_PAIRS + 4,
          $sformatf("table request presented for %0d cycles", req_count[REQ_TABLE]));
  endtask

  // MAP_APPLY taken at the edge of a software token that carries a waiting commit
  task automatic taken_apply_race(int offset);
    longint k;
    longint t;
    bit kept;
    result_t result;
    scene = $sformatf("MAP_APPLY and sw_taken_i with CMD.COMMIT waiting, %s", offset_name(offset));
    reset_dut();
    write_ok(ADDR_MAP_SHADOW0, M >= 8 ? 32'h7654_3201 : 32'h0000_3201);
    write_ok(ADDR_COEF_SEL, 32'h1);
    write_ok(ADDR_CMD, commit_word(1'b0));
    step(4);
    check(sw_req_o.commit, "commit not presented");
    clear_requests();
    k = cycle + 1;
    t = k + 1 + offset;
    fork
      begin
        at_cycle(k);
        access(1'b1, ADDR_MAP_APPLY, 32'h1, 1'b0, result);
      end
      pulse_taken(t);
    join
    step(2);
    check(!sw_req_o.commit, "commit still presented after the token");
    check(req_count[REQ_MAP_APPLY] > 0, "apply never presented");

    // the token clears the apply only when it already waited in the cycle before the pulse
    kept = req_first[REQ_MAP_APPLY] > t - 1;
    check(sw_req_o.map_apply === kept,
          $sformatf("apply first presented in cycle %0d, token in cycle %0d, apply %s",
                    req_first[REQ_MAP_APPLY], t, sw_req_o.map_apply ? "kept" : "cleared"));
  endtask

  task automatic case_taken_apply();
    foreach (OFFSETS[o]) begin
      taken_apply_race(OFFSETS[o]);
    end
  endtask

  // MAP_APPLY with a token in flight and a decision point while it waits
  task automatic case_map_apply();
    data_t swapped;
    longint k;
    foreach (OFFSETS[o]) begin
      map_token_race(OFFSETS[o]);
    end
    scene = "MAP_APPLY with a token in flight";
    reset_dut();
    swapped = M >= 8 ? 32'h7654_3201 : 32'h0000_3201;
    write_ok(ADDR_MAP_SHADOW0, swapped);
    token_flight = 1'b1;
    pulse_token(cycle + 1);
    clear_requests();
    write_ok(ADDR_MAP_APPLY, 32'h1);
    step();
    check(sw_req_o.map_apply === 1'b1 && sw_req_o.map[0] == chan_t'(1) && sw_req_o.map[1] == chan_t'(0),
          "map apply not presented with the shadow map");
    write_err(ADDR_MAP_APPLY, 32'h1);
    write_ok(ADDR_MAP_SHADOW0, M >= 8 ? 32'h7654_3210 : 32'h0000_3210);
    token_flight = 1'b0;
    pulse_decision(cycle + 1, 1'b1);
    step(2);
    check(sw_req_o.map_apply === 1'b1 && sw_req_o.map[0] == chan_t'(1),
          "waiting apply lost at a decision point");
    k = cycle + 2;
    fork
      pulse_taken(k);
      begin
        result_t result;
        at_cycle(k);
        access(1'b1, ADDR_MAP_APPLY, 32'h1, 1'b1, result);
      end
    join
    check(sw_req_o.map_apply === 1'b0, "map apply still presented after sw_taken_i");
    write_ok(ADDR_MAP_APPLY, 32'h1);
    step();
    check(sw_req_o.map_apply === 1'b1 && sw_req_o.map[0] == chan_t'(0), "second apply not presented");
    write_ok(ADDR_MAP_SHADOW0, M >= 8 ? 32'h7654_3200 : 32'h0000_3200);
    pulse_taken(cycle + 1);
    write_err(ADDR_MAP_APPLY, 32'h1);
  endtask

  // a bank read at the edge of a commit
  task automatic coef_read_race(int bank, int offset);
    longint k;
    result_t result;
    gain_t old_gain;
    gain_t new_gain;
    scene = $sformatf("read of bank %0d at a commit, %s", bank, offset_name(offset));
    reset_dut();
    old_gain = GAIN_ONE;
    new_gain = GAIN_ONE + gain_t'(77);
    write_ok(ADDR_COEF_SEL, data_t'(bank << 8 | 1));
    k = cycle + 1;
    fork
      begin
        at_cycle(k);
        access(1'b0, ADDR_COEF_GAIN, '0, 1'b0, result);
        check(result.rdata == 32'(offset < 0 ? new_gain : old_gain),
              $sformatf("COEF_GAIN read %h", result.rdata));
      end
      begin
        at_cycle(k + offset + 1);
        if (bank == 1) begin
          active_i[1].gain = new_gain;
        end else begin
          lastgood_i[1].gain = new_gain;
        end
      end
    join
  endtask

  task automatic case_coef_read();
    foreach (OFFSETS[o]) begin
      coef_read_race(1, OFFSETS[o]);
      coef_read_race(2, OFFSETS[o]);
    end
  endtask

  // SNAP_LO granted around a snapshot copy
  task automatic snap_race(int offset);
    longint k;
    longint grant;
    result_t result;
    stats_req_t request;
    logic signed [STAT_W-1:0] expected;
    scene = $sformatf("SNAP_LO granted at a snapshot copy, %s", offset_name(offset));
    reset_dut();
    write_ok(ADDR_SNAP_SEL, 32'h0201);
    request = '0;
    request.valid = 1'b1;
    request.snap = SNAP_FULL;
    request.slot = chan_t'(1);
    request.stat = STAT_DIFF;
    snap_hold = 1'b1;
    clear_requests();
    k = cycle + 1;
    grant = k + 4;
    expected = snap_value(offset < 0 ? 1 : 0, request);
    fork
      begin
        at_cycle(k);
        access(1'b0, ADDR_SNAP_LO, '0, 1'b0, result);
        check(result.rdata == expected[31:0], $sformatf("SNAP_LO %h expected %h", result.rdata,
                                                        expected[31:0]));
      end
      begin
        at_cycle(grant);
        snap_hold = 1'b0;
      end
      pulse_copy(grant + offset, 2'b10);
    join
    check(req_count[REQ_SNAP] == grant - k + 1,
          $sformatf("snap_req_o held %0d cycles, expected %0d", req_count[REQ_SNAP], grant - k + 1));
    read_expect(ADDR_SNAP_HI, 32'(signed'(expected[STAT_W-1:32])), "SNAP_HI");
  endtask

  task automatic snap_window_race(int offset);
    longint k;
    result_t result;
    scene = $sformatf("SNAP_WINDOW read at a snapshot copy, %s", offset_name(offset));
    reset_dut();
    k = cycle + 1;
    fork
      begin
        at_cycle(k);
        access(1'b0, ADDR_SNAP_WINDOW, '0, 1'b0, result);
        check(result.rdata[31:30] == (offset < 0 ? 2'b11 : 2'b00),
              $sformatf("SNAP_WINDOW %h", result.rdata));
      end
      pulse_copy(k + offset, 2'b11);
    join
    read_field(ADDR_SNAP_WINDOW, 32'hc000_0000, 32'hc000_0000, "SNAP_WINDOW after the copy");
  endtask

  task automatic case_snap();
    foreach (OFFSETS[o]) begin
      snap_race(OFFSETS[o]);
      snap_window_race(OFFSETS[o]);
    end
  endtask

  // histogram capture in progress: the capture ends with its done pulse, busy high up to it
  task automatic hist_end_race(int offset);
    longint k;
    result_t result;
    scene = $sformatf("HIST_DATA as a capture ends, %s", offset_name(offset));
    reset_dut();
    write_ok(ADDR_HIST_ADDR, 32'h5);
    clear_requests();
    owned_access(OWN_HIST_START, 1'b0, result);
    check(req_count[REQ_CAPTURE] == 1, "capture start not presented");
    hist_busy_i = 1'b1;
    step(4);
    clear_requests();
    k = cycle + 1;
    fork
      begin
        at_cycle(k);
        access(1'b0, ADDR_HIST_DATA, '0, offset >= 0, result);
        if (offset < 0) begin
          logic [HIST_WORD_W-1:0] word;
          word = hist_word(0, pair_t'(2));
          check(result.rdata == word[63:32], $sformatf("HIST_DATA %h", result.rdata));
        end
      end
      begin
        at_cycle(k + offset);
        hist_run_i.done = 1'b1;
        hist_run_i.capture = 1'b1;
        hist_run_i.chan = chan_t'(1);
        step();
        hist_run_i.done = 1'b0;
        hist_busy_i = 1'b0;
      end
    join
    step(2);
    expect_requests(offset < 0 ? (1 << REQ_HIST) : 0, "HIST_DATA");
    read_field(ADDR_HIST_ADDR, 32'hfff, offset < 0 ? 32'h6 : 32'h5, "HIST_ADDR.CODE");
  endtask

  // a table loop run still abandoning when a fault hands the RAMs to software
  task automatic hist_abandon_read();
    result_t result;
    scene = "HIST_DATA while the hist unit is busy with a run software did not start";
    reset_dut();
    hist_busy_i = 1'b1;
    step(2);
    clear_requests();
    fork
      access(1'b0, ADDR_HIST_DATA, '0, 1'b1, result);
      begin
        step(3);
        hist_busy_i = 1'b0;
      end
    join
    expect_requests(0, "HIST_DATA while busy");
  endtask

  task automatic case_hist();
    result_t result;
    scene = "HIST_CTRL.START";
    reset_dut();
    clear_requests();
    owned_access(OWN_HIST_START, 1'b0, result);
    step(2);
    check(req_count[REQ_CAPTURE] == 1 && req_value[REQ_CAPTURE] == 64'h1,
          "capture start not presented once with channel 1");
    hist_busy_i = 1'b1;
    step(2);
    clear_requests();
    owned_access(OWN_HIST_START, 1'b1, result);
    expect_requests(0, "START during a capture");
    foreach (OFFSETS[o]) begin
      hist_end_race(OFFSETS[o]);
    end
    hist_abandon_read();
  endtask

  // step schedule and check registers, and the per-kind fields of MU_SHIFT_MAX
  typedef struct {
    addr_t address;
    int unsigned width;
    data_t reset;
  } cfg_reg_t;

  function automatic data_t cfg_field(cal_cfg_t cfg, addr_t address);
    case (address)
      16'h0088: return data_t'(cfg.mu_shift_max);
      16'h0120: return data_t'(cfg.check_shift);
      16'h0124: return data_t'(cfg.restart_shift);
      16'h0128: return data_t'(cfg.restart_offset);
      16'h012C: return data_t'(cfg.restart_gain);
      default: return data_t'(cfg.restart_skew);
    endcase
  endfunction

  task automatic case_config();
    cfg_reg_t regs[6];
    regs = '{
        '{16'h0088, 12, 32'hAA7},
        '{16'h0120, 4, 32'd5},
        '{16'h0124, 3, 32'd4},
        '{16'h0128, 15, 32'd0},
        '{16'h012C, 15, 32'd512},
        '{16'h0130, 15, 32'd512}
    };
    scene = "reset values";
    reset_dut();
    foreach (regs[index]) begin
      read_expect(regs[index].address, regs[index].reset, "reset value");
      check(cfg_field(cfg_o, regs[index].address) === regs[index].reset,
            $sformatf("configuration port %h after reset", regs[index].address));
    end
    check(cfg_o.mu_shift_max[0] == 4'd7 && cfg_o.mu_shift_max[1] == 4'd10
          && cfg_o.mu_shift_max[2] == 4'd10, "MU_SHIFT_MAX fields by kind after reset");
    read_expect(16'h0004, 32'h0000_0101, "register map version 1.1");

    // any value of the field width, the bits above it read zero
    scene = "writes of every value width";
    foreach (regs[index]) begin
      data_t mask;
      data_t value;
      mask = data_t'((64'd1 << regs[index].width) - 1);
      for (int trial = 0; trial < 4; trial++) begin
        value = (trial == 0) ? '1 : (trial == 1) ? '0 : (trial == 2) ? 32'hA5A5_5A5A : 32'h3C96_E187;
        write_ok(regs[index].address, value);
        read_expect(regs[index].address, value & mask, "value written");
        check(cfg_field(cfg_o, regs[index].address) === (value & mask),
              $sformatf("configuration port %h after a write", regs[index].address));
      end
    end
    write_ok(16'h0088, 32'h0000_0A53);
    check(cfg_o.mu_shift_max[0] == 4'd3 && cfg_o.mu_shift_max[1] == 4'd5
          && cfg_o.mu_shift_max[2] == 4'd10, "MU_SHIFT_MAX fields by kind after a write");

    // errors: byte strobes, misaligned and unmapped addresses around the group
    scene = "refused accesses";
    write_ok(16'h0128, 32'd77);
    write_strobe(16'h0128, 32'hFFFF, 4'b0001);
    write_strobe(16'h0088, 32'hFFF, 4'b0011);
    read_expect(16'h0128, 32'd77, "value after a refused write");
    write_err(16'h0122, 32'd1);
    write_err(16'h0134, 32'd1);
    write_err(16'h00F8, 32'd1);
    begin
      result_t result;
      access(1'b0, 16'h0134, '0, 1'b1, result);
      access(1'b0, 16'h00F8, '0, 1'b1, result);
    end
    reset_dut();
    foreach (regs[index]) begin
      read_expect(regs[index].address, regs[index].reset, "reset value after writes");
    end

    // STATUS.DEGRADED follows the core
    scene = "STATUS.DEGRADED";
    read_field(ADDR_STATUS, 32'h800, 32'h0, "STATUS.DEGRADED clear");
    degraded = 1'b1;
    step();
    read_field(ADDR_STATUS, 32'h800, 32'h800, "STATUS.DEGRADED set");
    write_err(ADDR_STATUS, 32'h0);
    degraded = 1'b0;
    step();
    read_field(ADDR_STATUS, 32'h800, 32'h0, "STATUS.DEGRADED cleared");
  endtask

  task automatic run_cases(string only);
    string names[$];
    names = '{"w1c", "fault_clear", "log", "counters", "commit_check", "commit_end", "commit_rules", "ownership",
              "ownership_fault", "spare_lock_rise", "ctrl_fault", "spare_lock", "spare_unlock", "spare_verify",
              "spare_hold", "map_apply", "taken_apply", "coef_read", "snap", "hist", "config"};
    foreach (names[index]) begin
      if (only != "" && only != names[index]) begin
        continue;
      end
      case_name = names[index];
      $display("case %s at cycle %0d", case_name, cycle);
      case (case_name)
        "w1c": case_w1c();
        "fault_clear": case_fault_clear();
        "log": case_log();
        "counters": case_counters();
        "commit_check": case_commit_check();
        "commit_end": case_commit_end();
        "commit_rules": case_commit_rules();
        "spare_lock_rise": case_spare_lock_rise();
        "ownership": case_ownership();
        "ownership_fault": case_ownership_fault();
        "ctrl_fault": case_ctrl_fault();
        "spare_lock": case_spare_lock();
        "spare_unlock": case_spare_unlock();
        "spare_verify": case_spare_verify();
        "spare_hold": case_spare_hold();
        "map_apply": case_map_apply();
        "taken_apply": case_taken_apply();
        "coef_read": case_coef_read();
        "snap": case_snap();
        "config": case_config();
        default: case_hist();
      endcase
    end
  endtask
