module tb_regs;

  import sco_pkg::*;
  import sco_regs_pkg::*;
  import sco_tb_pkg::*;

  localparam int unsigned HALF_PERIOD = 1250;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned M = NUM_CHANNELS;
  localparam int unsigned LOCK_HOLD = 32;
  localparam longint WATCHDOG_DEFAULT = 200000;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #(HALF_PERIOD) clk_i = ~clk_i;

  // apb
  logic psel_i;
  logic penable_i;
  logic pwrite_i;
  addr_t paddr_i;
  data_t pwdata_i;
  logic [APB_DATA_W/8-1:0] pstrb_i;
  logic [2:0] pprot_i;
  logic pready_o;
  data_t prdata_o;
  logic pslverr_o;
  logic irq_o;

  // core side
  cal_cfg_t cfg_o;
  ctrl_t ctrl_o;
  sw_req_t sw_req_o;
  logic sw_taken_i;
  logic sw_cancel_i;
  shadow_wr_t shadow_wr_o;
  logic [NUM_FAULTS-1:0] fault_clear_o;
  logic overrange_clear_o;
  logic [M-1:0] exclude_clear_o;
  stats_req_t snap_req_o;
  logic snap_gnt_i;
  stats_rsp_t snap_rsp_i;
  logic [1:0] snap_copy_i;
  tbl_req_t tbl_req_o;
  logic tbl_ready_i;
  tbl_rsp_t tbl_rsp_i;
  logic tbl_refused_i;
  logic spare_clear_o;
  logic verify_start_o;
  spare_status_t spare_status_i;
  hist_start_t hist_capture_o;
  hist_req_t hist_req_o;
  hist_rsp_t hist_rsp_i;
  hist_run_t hist_run_i;
  logic hist_busy_i;
  logic table_busy_i;
  logic log_pop_o;
  logic log_overflow_clear_o;
  log_entry_t log_head_i;
  logic [LOG_COUNT_W-1:0] log_count_i;
  logic log_overflow_i;
  logic [NUM_LANES-1:0] stuck_i;
  logic [NUM_LANES-1:0][COUNT_W-1:0] overrange_count_i;
  logic [M-1:0] parity_chan_i;
  logic overrun_i;
  core_status_t status_i;
  generation_t generation_i;
  coef_bank_t shadow_i;
  coef_bank_t active_i;
  coef_bank_t lastgood_i;
  logic token_i;
  verdict_t verdict_i;
  coef_event_t event_i;
  logic [NUM_IRQ-1:0] irq_event_i;

  sco_regs dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .psel_i              (psel_i),
      .penable_i           (penable_i),
      .pwrite_i            (pwrite_i),
      .paddr_i             (paddr_i),
      .pwdata_i            (pwdata_i),
      .pstrb_i             (pstrb_i),
      .pprot_i             (pprot_i),
      .pready_o            (pready_o),
      .prdata_o            (prdata_o),
      .pslverr_o           (pslverr_o),
      .irq_o               (irq_o),
      .cfg_o               (cfg_o),
      .ctrl_o              (ctrl_o),
      .sw_req_o            (sw_req_o),
      .sw_taken_i          (sw_taken_i),
      .sw_cancel_i         (sw_cancel_i),
      .shadow_wr_o         (shadow_wr_o),
      .fault_clear_o       (fault_clear_o),
      .overrange_clear_o   (overrange_clear_o),
      .exclude_clear_o     (exclude_clear_o),
      .snap_req_o          (snap_req_o),
      .snap_gnt_i          (snap_gnt_i),
      .snap_rsp_i          (snap_rsp_i),
      .snap_copy_i         (snap_copy_i),
      .tbl_req_o           (tbl_req_o),
      .tbl_ready_i         (tbl_ready_i),
      .tbl_rsp_i           (tbl_rsp_i),
      .tbl_refused_i       (tbl_refused_i),
      .spare_clear_o       (spare_clear_o),
      .verify_start_o      (verify_start_o),
      .spare_status_i      (spare_status_i),
      .hist_capture_o      (hist_capture_o),
      .hist_req_o          (hist_req_o),
      .hist_rsp_i          (hist_rsp_i),
      .hist_run_i          (hist_run_i),
      .hist_busy_i         (hist_busy_i),
      .table_busy_i        (table_busy_i),
      .log_pop_o           (log_pop_o),
      .log_overflow_clear_o(log_overflow_clear_o),
      .log_head_i          (log_head_i),
      .log_count_i         (log_count_i),
      .log_overflow_i      (log_overflow_i),
      .stuck_i             (stuck_i),
      .overrange_count_i   (overrange_count_i),
      .parity_chan_i       (parity_chan_i),
      .overrun_i           (overrun_i),
      .status_i            (status_i),
      .generation_i        (generation_i),
      .shadow_i            (shadow_i),
      .active_i            (active_i),
      .lastgood_i          (lastgood_i),
      .token_i             (token_i),
      .verdict_i           (verdict_i),
      .event_i             (event_i),
      .irq_event_i         (irq_event_i)
  );

  // bookkeeping
  sco_tally tally = new();
  longint cycle;
  string case_name;
  string scene;
  int shown;
  int unsigned SHOW_LIMIT = 400;
  bit trace = 1'b0;

  always @(posedge clk_i) cycle <= cycle + 1;

  function automatic void check(bit ok, string text);
    tally.record(ok);
    if (!ok && shown < SHOW_LIMIT) begin
      shown++;
      $display("FAIL %s: %s: %s (cycle %0d)", case_name, scene, text, cycle);
    end
  endfunction

  // core-side requests seen, counted per cycle
  typedef enum int {
    REQ_FAULT_CLEAR,
    REQ_EXCLUDE_CLEAR,
    REQ_OVR_CLEAR,
    REQ_LOG_POP,
    REQ_OVERFLOW_CLEAR,
    REQ_SPARE_CLEAR,
    REQ_VERIFY,
    REQ_CAPTURE,
    REQ_SHADOW,
    REQ_TABLE,
    REQ_HIST,
    REQ_SNAP,
    REQ_COMMIT,
    REQ_SPARE_COMMIT,
    REQ_MAP_APPLY,
    REQ_CONFIG,
    NUM_REQ
  } req_e;

  cal_cfg_t cfg_last;
  ctrl_t ctrl_last;
  int req_count[NUM_REQ];
  longint req_first[NUM_REQ];
  logic [63:0] req_value[NUM_REQ];

  function automatic void clear_requests();
    foreach (req_count[kind]) begin
      req_count[kind] = 0;
      req_first[kind] = -1;
      req_value[kind] = '0;
    end
  endfunction

  function automatic void note(req_e kind, bit active, logic [63:0] value);
    if (active) begin
      if (req_count[kind] == 0) begin
        req_first[kind] = cycle;
      end
      req_count[kind]++;
      req_value[kind] = req_value[kind] | value;
    end
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni) begin
      note(REQ_FAULT_CLEAR, |fault_clear_o, 64'(fault_clear_o));
      note(REQ_EXCLUDE_CLEAR, |exclude_clear_o, 64'(exclude_clear_o));
      note(REQ_OVR_CLEAR, overrange_clear_o, 1);
      note(REQ_LOG_POP, log_pop_o, 1);
      note(REQ_OVERFLOW_CLEAR, log_overflow_clear_o, 1);
      note(REQ_SPARE_CLEAR, spare_clear_o, 1);
      note(REQ_VERIFY, verify_start_o, 1);
      note(REQ_CAPTURE, hist_capture_o.valid, 64'(hist_capture_o.chan));
      note(REQ_SHADOW, shadow_wr_o.valid, 64'(shadow_wr_o.value));
      note(REQ_TABLE, tbl_req_o.valid, 64'(tbl_req_o.pair));
      note(REQ_HIST, hist_req_o.valid, 64'(hist_req_o.pair));
      note(REQ_SNAP, snap_req_o.valid, 64'(snap_req_o.slot));
      note(REQ_COMMIT, sw_req_o.commit, 1);
      note(REQ_SPARE_COMMIT, sw_req_o.spare_commit, 64'(sw_req_o.spare_chan));
      note(REQ_MAP_APPLY, sw_req_o.map_apply, 64'(sw_req_o.map));
      note(REQ_CONFIG, cfg_o != cfg_last || ctrl_o != ctrl_last, 1);
    end
    cfg_last <= cfg_o;
    ctrl_last <= ctrl_o;
  end

  // apb outputs outside the completing cycle
  always @(posedge clk_i) begin
    if (rst_ni && !(psel_i && penable_i && pready_o)) begin
      if (prdata_o !== '0 || pslverr_o !== 1'b0) begin
        check(1'b0, $sformatf("prdata %h pslverr %b in a cycle that completes no access", prdata_o,
                              pslverr_o));
      end
    end
    if (rst_ni && pready_o && !(psel_i && penable_i)) begin
      check(1'b0, "pready outside an access phase");
    end
  end

  function automatic void expect_requests(int unsigned allowed, string what);
    for (int kind = 0; kind < NUM_REQ; kind++) begin
      req_e request;
      request = req_e'(kind);
      if (!allowed[kind]) begin
        check(req_count[kind] == 0, $sformatf("%s issued %s in %0d cycles from cycle %0d", what,
                                              request.name(), req_count[kind], req_first[kind]));
      end
    end
  endfunction

  // the histogram unit takes no start and no port request while it is busy
  always @(posedge clk_i) begin
    if (rst_ni && hist_busy_i && (hist_req_o.valid || hist_capture_o.valid)) begin
      check(1'b0, "hist_req_o or hist_capture_o presented while hist_busy_i is high");
    end
  end

  // irq_o, one bit per cycle
  bit irq_seen[longint];

  always @(posedge clk_i) irq_seen[cycle] = irq_o;

  always @(posedge clk_i) begin
    if (trace) begin
      $display("trace %0d psel %b en %b wr %b addr %h rdy %b err %b fclr %h pop %b sw %b", cycle, psel_i,
               penable_i, pwrite_i, paddr_i, pready_o, pslverr_o, fault_clear_o, log_pop_o,
               sw_req_o.commit);
    end
  end

  // core model: events presented in a cycle take effect at the edge that ends it
  logic [NUM_FAULTS-1:0] fault_event;
  logic [M-1:0] exclude_event;
  logic overflow_event;
  logic log_push;
  log_entry_t log_push_entry;
  logic [NUM_LANES-1:0] overrange_event;
  logic decision_event;
  logic spare_lock;
  logic spare_busy;
  logic spare_unverified;
  logic snap_hold;
  logic [M-1:0] excluded_q;
  logic [NUM_FAULTS-1:0] fault_q;
  logic check_q;
  logic overflow_q;
  logic [NUM_LANES-1:0][COUNT_W-1:0] overrange_q;
  log_entry_t log_q[$];
  logic check_event;
  logic lock_q;
  logic token_flight;
  logic degraded;
  int snap_generation;
  stats_req_t snap_granted;
  logic snap_granted_valid;
  int snap_granted_generation;
  tbl_rsp_t tbl_pipe;
  entry_t [1:0] spare_mem[int];
  hist_rsp_t hist_pipe;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_q <= '0;
      excluded_q <= '0;
      overrange_q <= '0;
      check_q <= 1'b0;
      lock_q <= 1'b0;
    end else begin
      fault_q <= (fault_q & ~fault_clear_o) | fault_event;
      excluded_q <= (excluded_q & ~exclude_clear_o) | exclude_event;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (overrange_clear_o) begin
          overrange_q[lane] <= '0;
        end else if (overrange_event[lane]) begin
          overrange_q[lane] <= overrange_q[lane] + 1;
        end
      end
      if (decision_event) begin
        check_q <= 1'b0;
      end else if (check_event) begin
        check_q <= 1'b1;
      end
      lock_q <= sw_req_o.spare_commit;
    end
  end

  // fault log
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_q.delete();
      log_head_i <= '0;
      log_count_i <= '0;
      overflow_q <= 1'b0;
    end else begin
      bit pop;
      bit lost;
      pop = log_pop_o && log_q.size() > 0;
      lost = 1'b0;
      if (pop) begin
        void'(log_q.pop_front());
      end
      if (log_push) begin
        if (log_q.size() < LOG_DEPTH) begin
          log_q.push_back(log_push_entry);
        end else begin
          lost = 1'b1;
        end
      end
      overflow_q <= (overflow_q & ~log_overflow_clear_o) | overflow_event | lost;
      log_head_i <= log_q.size() > 0 ? log_q[0] : '0;
      log_count_i <= LOG_COUNT_W'(log_q.size());
    end
  end

  // log overflow flag
  always_comb begin
    log_overflow_i = overflow_q;
  end

  // snapshot port: grant unless held, response two cycles after the grant
  assign snap_gnt_i = snap_req_o.valid && !snap_hold;

  function automatic logic signed [STAT_W-1:0] snap_value(int generation, stats_req_t request);
    return STAT_W'({8'(generation), 8'(request.stat), 8'(request.slot), 8'(request.snap),
                    16'h5a00 + 16'(generation)});
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_generation <= 0;
      snap_granted_valid <= 1'b0;
      snap_rsp_i <= '0;
    end else begin
      if (|snap_copy_i) begin
        snap_generation <= snap_generation + 1;
      end
      snap_granted_valid <= snap_gnt_i;
      snap_granted <= snap_req_o;
      snap_granted_generation <= snap_generation;
      snap_rsp_i.valid <= snap_granted_valid;
      snap_rsp_i.data <= snap_granted_valid ? snap_value(snap_granted_generation, snap_granted)
          : '0;
    end
  end

  // spare port: ready unless a verify pass runs, read data two cycles after the take
  assign tbl_ready_i = !spare_busy;

  function automatic entry_t [1:0] spare_default(pair_t pair);
    entry_t [1:0] data;
    data[0] = entry_t'(9'(pair) ^ 9'h0a5);
    data[1] = entry_t'(9'(pair) ^ 9'h15a);
    return data;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tbl_pipe <= '0;
      tbl_rsp_i <= '0;
      tbl_refused_i <= 1'b0;
    end else begin
      tbl_pipe <= '0;
      tbl_refused_i <= 1'b0;
      if (tbl_req_o.valid && tbl_ready_i) begin
        if (tbl_req_o.write) begin
          if (spare_status_i.locked) begin
            tbl_refused_i <= 1'b1;
          end else begin
            spare_mem[int'(tbl_req_o.pair)] = tbl_req_o.data;
          end
        end else begin
          tbl_pipe.valid <= 1'b1;
          tbl_pipe.data <= spare_mem.exists(int'(tbl_req_o.pair)) ?
              spare_mem[int'(tbl_req_o.pair)] : spare_default(tbl_req_o.pair);
        end
      end
      tbl_rsp_i <= tbl_pipe;
    end
  end

  always_comb begin
    spare_status_i = '0;
    spare_status_i.locked = spare_lock || lock_q;
    spare_status_i.busy = spare_busy;
    spare_status_i.tag = WRITER_APB;
    spare_status_i.verified = !spare_unverified;
    spare_status_i.result = VERIFY_PASS;
  end

  // histogram port: one word two cycles after each request
  function automatic logic [HIST_WORD_W-1:0] hist_word(hist_ram_t ram, pair_t pair);
    return {16'(ram), 16'(pair) | 16'h8000, 16'(ram) | 16'h4000, 16'(pair)};
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_pipe <= '0;
      hist_rsp_i <= '0;
    end else begin
      hist_pipe.valid <= hist_req_o.valid && !hist_req_o.write;
      hist_pipe.rdata <= hist_word(hist_req_o.ram, hist_req_o.pair);
      hist_rsp_i <= hist_pipe;
    end
  end

  // status as the core presents it
  always_comb begin
    status_i = '0;
    status_i.phase = PHASE_WAIT;
    status_i.fault = fault_q;
    status_i.frozen = |fault_q;
    status_i.running = ctrl_o.adapt_en && ctrl_o.bypass == '0 && !(|fault_q);
    status_i.check_pending = check_q;
    status_i.token_flight = token_flight;
    status_i.degraded = degraded;
    status_i.excluded = excluded_q;
    status_i.included_slots = ~excluded_q;
  end

  assign overrange_count_i = overrange_q;

  // stimulus defaults
  task automatic drive_idle();
    psel_i = 1'b0;
    penable_i = 1'b0;
    pwrite_i = 1'b0;
    paddr_i = '0;
    pwdata_i = '0;
    pstrb_i = '0;
    pprot_i = '0;
    sw_taken_i = 1'b0;
    sw_cancel_i = 1'b0;
    snap_copy_i = '0;
    hist_run_i = '0;
    hist_busy_i = 1'b0;
    table_busy_i = 1'b0;
    stuck_i = '0;
    parity_chan_i = '0;
    overrun_i = 1'b0;
    generation_i = generation_reset();
    for (int chan = 0; chan < M; chan++) begin
      shadow_i[chan] = coef_identity();
      active_i[chan] = coef_identity();
      lastgood_i[chan] = coef_identity();
    end
    token_i = 1'b0;
    verdict_i = '0;
    event_i = '0;
    irq_event_i = '0;
    fault_event = '0;
    exclude_event = '0;
    overflow_event = 1'b0;
    log_push = 1'b0;
    log_push_entry = '0;
    overrange_event = '0;
    decision_event = 1'b0;
    check_event = 1'b0;
    token_flight = 1'b0;
    degraded = 1'b0;
    spare_lock = 1'b0;
    spare_busy = 1'b0;
    spare_unverified = 1'b0;
    snap_hold = 1'b0;
  endtask

  task automatic step(int unsigned count = 1);
    repeat (count) @(negedge clk_i);
  endtask

  task automatic at_cycle(longint target);
    while (cycle < target) begin
      @(negedge clk_i);
    end
  endtask

  task automatic reset_dut();
    drive_idle();
    rst_ni = 1'b0;
    step(RESET_CYCLES);
    rst_ni = 1'b1;
    step(2);
    clear_requests();
  endtask

  // apb access started in the current cycle, so the edge that ends it takes the access
  typedef struct {
    data_t  rdata;
    logic   error;
    longint taken;
    int     waits;
  } result_t;

  task automatic apb(input bit write, input addr_t address, input data_t data,
                     output result_t result, input logic [APB_DATA_W/8-1:0] strobe = '1);
    psel_i = 1'b1;
    penable_i = 1'b0;
    pwrite_i = write;
    paddr_i = address;
    pwdata_i = write ? data : '0;
    pstrb_i = write ? strobe : '0;
    result.taken = cycle;
    result.waits = 0;
    step();
    penable_i = 1'b1;
    while (pready_o !== 1'b1) begin
      if (result.waits == 20000) begin
        $fatal(1, "%s: %s: no pready for %h", case_name, scene, address);
      end
      result.waits++;
      step();
    end
    result.rdata = prdata_o;
    result.error = pslverr_o;
    step();
    psel_i = 1'b0;
    penable_i = 1'b0;
    pwrite_i = 1'b0;
    pstrb_i = '0;
  endtask

  task automatic access(input bit write, input addr_t address, input data_t data,
                        input logic error, output result_t result);
    apb(write, address, data, result);
    check(result.error === error, $sformatf("%s %h pslverr expected %b seen %b",
                                            write ? "write" : "read", address, error,
                                            result.error));
    if (error && !write) begin
      check(result.rdata === '0, $sformatf("refused read %h returned %h", address,
                                           result.rdata));
    end
  endtask

  // a write with some byte strobes low, which the register file refuses
  task automatic write_strobe(addr_t address, data_t data, logic [APB_DATA_W/8-1:0] strobe);
    result_t result;
    apb(1'b1, address, data, result, strobe);
    check(result.error === 1'b1, $sformatf("write %h strobe %b not refused", address, strobe));
  endtask

  task automatic write_ok(addr_t address, data_t data);
    result_t result;
    access(1'b1, address, data, 1'b0, result);
  endtask

  task automatic write_err(addr_t address, data_t data);
    result_t result;
    access(1'b1, address, data, 1'b1, result);
  endtask

  task automatic read_reg(input addr_t address, output data_t data);
    result_t result;
    access(1'b0, address, '0, 1'b0, result);
    data = result.rdata;
  endtask

  task automatic read_expect(addr_t address, data_t expected, string what);
    data_t data;
    read_reg(address, data);
    check(data === expected, $sformatf("%s read %h expected %h seen %h", what, address,
                                       expected, data));
  endtask

  task automatic read_field(addr_t address, data_t mask, data_t expected, string what);
    data_t data;
    read_reg(address, data);
    check((data & mask) === expected, $sformatf("%s read %h mask %h expected %h seen %h", what,
                                                address, mask, expected, data & mask));
  endtask

  // one-cycle pulses of the core
  task automatic pulse_fault(longint at, logic [NUM_FAULTS-1:0] mask);
    at_cycle(at);
    fault_event = mask;
    step();
    fault_event = '0;
  endtask

  task automatic pulse_exclude(longint at, logic [M-1:0] mask);
    at_cycle(at);
    exclude_event = mask;
    step();
    exclude_event = '0;
  endtask

  task automatic pulse_overflow(longint at);
    at_cycle(at);
    overflow_event = 1'b1;
    step();
    overflow_event = 1'b0;
  endtask

  task automatic pulse_irq(longint at, int unsigned index);
    at_cycle(at);
    irq_event_i[index] = 1'b1;
    step();
    irq_event_i = '0;
  endtask

  task automatic pulse_parity(longint at, logic [M-1:0] mask);
    at_cycle(at);
    parity_chan_i = mask;
    step();
    parity_chan_i = '0;
  endtask

  task automatic pulse_push(longint at, log_entry_t entry);
    at_cycle(at);
    log_push = 1'b1;
    log_push_entry = entry;
    step();
    log_push = 1'b0;
  endtask

  task automatic pulse_token(longint at);
    at_cycle(at);
    token_i = 1'b1;
    step();
    token_i = 1'b0;
  endtask

  task automatic pulse_overrun(longint at);
    at_cycle(at);
    overrun_i = 1'b1;
    step();
    overrun_i = 1'b0;
  endtask

  task automatic pulse_overrange(longint at, logic [NUM_LANES-1:0] lanes);
    at_cycle(at);
    overrange_event = lanes;
    step();
    overrange_event = '0;
  endtask

  task automatic pulse_taken(longint at);
    at_cycle(at);
    sw_taken_i = 1'b1;
    step();
    sw_taken_i = 1'b0;
  endtask

  task automatic pulse_cancel(longint at);
    at_cycle(at);
    sw_cancel_i = 1'b1;
    step();
    sw_cancel_i = 1'b0;
  endtask

  task automatic pulse_copy(longint at, logic [1:0] which);
    at_cycle(at);
    snap_copy_i = which;
    step();
    snap_copy_i = '0;
  endtask

  // a decision point: the check state falls at the edge, the event follows in the next cycle
  task automatic pulse_decision(longint at, bit rollback);
    at_cycle(at);
    decision_event = 1'b1;
    step();
    decision_event = 1'b0;
    event_i = '0;
    event_i.decision = 1'b1;
    event_i.confirm = !rollback;
    event_i.rollback = rollback;
    event_i.token = rollback;
    event_i.action = rollback ? ACTION_ROLLBACK : ACTION_NONE;
    event_i.rollback_code = LOG_ROLLBACK_METRIC;
    token_i = rollback;
    step();
    event_i = '0;
    token_i = 1'b0;
  endtask

  localparam int OFFSETS[3] = '{-1, 0, 1};

  function automatic string offset_name(int offset);
    return offset < 0 ? "event one cycle before the take edge"
        : offset == 0 ? "event at the take edge" : "event one cycle after the take edge";
  endfunction

  `include "tb_regs_cases.svh"

  // cycle watchdog
  longint watchdog = WATCHDOG_DEFAULT;

  always @(posedge clk_i) begin
    if (cycle > watchdog) begin
      tally.summary();
      $fatal(1, "watchdog: %0d cycles in case %s", watchdog, case_name);
    end
  end

  initial begin
    string only;
    only = "";
    cycle = 0;
    clear_requests();
    drive_idle();
    void'($value$plusargs("case=%s", only));
    void'($value$plusargs("watchdog=%d", watchdog));
    trace = $test$plusargs("trace");
    $display("tb_regs: %0d channels, %0d-bit codes", NUM_CHANNELS, CODE_WIDTH);
    run_cases(only);
    if (tally.passed == 0) begin
      tally.fail($sformatf("no case named %s", only));
    end
    tally.summary();
    if (tally.failed != 0) begin
      $fatal(1, "tb_regs failed");
    end
    $finish;
  end

endmodule
