package sco_core_tb_pkg;

  import sco_pkg::*;
  import sco_tb_pkg::*;

  localparam int unsigned GRANT_TIMEOUT = 2 * SOLVE_FRAMES;
  localparam int unsigned GENERATION_FIELDS = 5 * NUM_CHANNELS + 5;

  typedef enum {
    CORE_CFG,
    CORE_CTRL,
    CORE_SWREQ,
    CORE_SHADOW,
    CORE_FCLEAR,
    CORE_XCLEAR,
    CORE_LPOP,
    CORE_LCLEAR,
    CORE_CAPTURE,
    CORE_HREAD,
    CORE_HWRITE
  } core_command_e;

  typedef enum {
    EVENT_TOKEN,
    EVENT_DECISION,
    EVENT_VERDICT,
    EVENT_LOG,
    EVENT_SNAP,
    EVENT_BANK,
    EVENT_STATUS,
    EVENT_RUN,
    EVENT_FIFO,
    EVENT_LOST,
    EVENT_EXCLUDE,
    EVENT_DONE,
    EVENT_IRQ
  } event_e;

  typedef enum logic [1:0] {
    BANK_SHADOW   = 2'd0,
    BANK_ACTIVE   = 2'd1,
    BANK_LASTGOOD = 2'd2
  } bank_e;

  // stim.txt lines that exist at the core level only
  class sco_core_command extends sco_command;
    core_command_e core_kind;
    string         name;
    longint        value;
    ctrl_t         ctrl;
    sw_req_t       request;
    shadow_wr_t    shadow;
    logic [NUM_FAULTS-1:0] mask;
    logic [NUM_CHANNELS-1:0] exclude;
    chan_t         chan;
    hist_req_t     hist;
    bit            has_word;
    logic [HIST_WORD_W-1:0] word;
  endclass

  // one events.txt line
  class sco_core_event;
    event_e      kind;
    int          line;
    longint      cycle;
    logic        token_sw;
    generation_t generation;
    logic [3:0]  row;
    action_e     action;
    logic        confirm;
    logic        valid;
    log_code_e   code;
    chan_t       chan;
    logic [WINDOW_INDEX_W-1:0] window;
    stats_req_t  request;
    logic signed [STAT_W-1:0] data;
    bank_e       bank;
    coef_t       coef;
    phase_e      phase;
    logic        running;
    logic        frozen;
    logic        check;
    logic [NUM_FAULTS-1:0] fault;
    hist_run_t   run;
    int          count;
    logic        overflow;
    log_entry_t  head;
    logic [NUM_CHANNELS-1:0] excluded;
    logic [NUM_IRQ-1:0] irq;
  endclass

  // sets one field of the configuration by its lower-case name
  function automatic bit set_cfg_field(ref cal_cfg_t cfg, input string name, input longint value);
    int unsigned width;
    case (name)
      "kind_en":         width = $bits(cfg.kind_en);
      "window_log2":     width = $bits(cfg.window_log2);
      "mu_shift_max":    width = $bits(cfg.mu_shift_max);
      "offset_limit":    width = $bits(cfg.offset_limit);
      "offset_step":     width = $bits(cfg.offset_step);
      "gain_limit":      width = $bits(cfg.gain_limit);
      "gain_step":       width = $bits(cfg.gain_step);
      "skew_limit":      width = $bits(cfg.skew_limit);
      "skew_step":       width = $bits(cfg.skew_step);
      "plaus_offset":    width = $bits(cfg.plaus_offset);
      "plaus_gain":      width = $bits(cfg.plaus_gain);
      "plaus_skew":      width = $bits(cfg.plaus_skew);
      "half_k":          width = $bits(cfg.half_k);
      "var_k":           width = $bits(cfg.var_k);
      "noise_cap":       width = $bits(cfg.noise_cap);
      "oob_ratio":       width = $bits(cfg.oob_ratio);
      "clip_shift":      width = $bits(cfg.clip_shift);
      "silent_limit":    width = $bits(cfg.silent_limit);
      "stuck_threshold": width = $bits(cfg.stuck_threshold);
      "dead_shift":      width = $bits(cfg.dead_shift);
      "metric_margin":   width = $bits(cfg.metric_margin);
      "metric_floor":    width = $bits(cfg.metric_floor);
      "fault_rollbacks": width = $bits(cfg.fault_rollbacks);
      "fault_bounds":    width = $bits(cfg.fault_bounds);
      "run_log2":        width = $bits(cfg.run_log2);
      "exc_min":         width = $bits(cfg.exc_min);
      "ens_min":         width = $bits(cfg.ens_min);
      "smooth_shift":    width = $bits(cfg.smooth_shift);
      "distinct_min":    width = $bits(cfg.distinct_min);
      "rail_shift":      width = $bits(cfg.rail_shift);
      "check_shift":     width = $bits(cfg.check_shift);
      "restart_shift":   width = $bits(cfg.restart_shift);
      "restart_offset":  width = $bits(cfg.restart_offset);
      "restart_gain":    width = $bits(cfg.restart_gain);
      "restart_skew":    width = $bits(cfg.restart_skew);
      default:           return 1'b0;
    endcase
    if (value < 0 || value >= (longint'(1) << width)) begin
      return 1'b0;
    end
    case (name)
      "kind_en":         cfg.kind_en = 4'(value);
      "window_log2":     cfg.window_log2 = 5'(value);
      "mu_shift_max":    cfg.mu_shift_max = 12'(value);
      "offset_limit":    cfg.offset_limit = 16'(value);
      "offset_step":     cfg.offset_step = 16'(value);
      "gain_limit":      cfg.gain_limit = 16'(value);
      "gain_step":       cfg.gain_step = 16'(value);
      "skew_limit":      cfg.skew_limit = 15'(value);
      "skew_step":       cfg.skew_step = 15'(value);
      "plaus_offset":    cfg.plaus_offset = 16'(value);
      "plaus_gain":      cfg.plaus_gain = 16'(value);
      "plaus_skew":      cfg.plaus_skew = 16'(value);
      "half_k":          cfg.half_k = 8'(value);
      "var_k":           cfg.var_k = 8'(value);
      "noise_cap":       cfg.noise_cap = 16'(value);
      "oob_ratio":       cfg.oob_ratio = 10'(value);
      "clip_shift":      cfg.clip_shift = 5'(value);
      "silent_limit":    cfg.silent_limit = 16'(value);
      "stuck_threshold": cfg.stuck_threshold = 16'(value);
      "dead_shift":      cfg.dead_shift = 4'(value);
      "metric_margin":   cfg.metric_margin = 4'(value);
      "metric_floor":    cfg.metric_floor = 16'(value);
      "fault_rollbacks": cfg.fault_rollbacks = 4'(value);
      "fault_bounds":    cfg.fault_bounds = 4'(value);
      "run_log2":        cfg.run_log2 = 5'(value);
      "exc_min":         cfg.exc_min = 16'(value);
      "ens_min":         cfg.ens_min = 16'(value);
      "smooth_shift":    cfg.smooth_shift = 3'(value);
      "distinct_min":    cfg.distinct_min = 15'(value);
      "rail_shift":      cfg.rail_shift = 5'(value);
      "check_shift":     cfg.check_shift = 4'(value);
      "restart_shift":   cfg.restart_shift = 3'(value);
      "restart_offset":  cfg.restart_offset = 15'(value);
      "restart_gain":    cfg.restart_gain = 15'(value);
      "restart_skew":    cfg.restart_skew = 15'(value);
      default:           return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // fields are copied out first, because a signed field of a packed struct printed in place
  // shows the neighboring bits in Verilator
  function automatic string coef_text(coef_t coef);
    fine_t offset;
    gain_t gain;
    skew_t skew;
    offset = coef.offset;
    gain = coef.gain;
    skew = coef.skew;
    return $sformatf("%0d %0d %0d", offset, gain, skew);
  endfunction

  function automatic string generation_difference(generation_t expected, generation_t seen);
    string text;
    text = "";
    if (seen.lanemap !== expected.lanemap) begin
      text = {text, " lanemap"};
    end
    if (seen.tblmap !== expected.tblmap) begin
      text = {text, $sformatf(" tblmap valid %h/%h spare %0d/%0d", expected.tblmap.valid,
                              seen.tblmap.valid, expected.tblmap.spare, seen.tblmap.spare)};
    end
    for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
      if (seen.coef[chan] !== expected.coef[chan]) begin
        text = {text, $sformatf(" chan %0d expected %s seen %s", chan,
                                coef_text(expected.coef[chan]), coef_text(seen.coef[chan]))};
      end
    end
    if (seen.bypass !== expected.bypass) begin
      text = {text, $sformatf(" bypass expected %b seen %b", expected.bypass, seen.bypass)};
    end
    return text;
  endfunction

  // stim.txt with the core lines, and events.txt
  class sco_core_reader extends sco_vector_reader;
    int events_file;
    int events_line;

    function new(string directory, sco_tally tally);
      super.new(directory, tally);
    endfunction

    function bit open_events();
      events_file = $fopen({directory, "/events.txt"}, "r");
      if (events_file == 0) begin
        $display("ERROR cannot open %s/events.txt", directory);
      end
      return events_file != 0;
    endfunction

    function void close_events();
      if (events_file != 0) begin
        $fclose(events_file);
      end
    endfunction

    virtual function sco_command parse_line(string tokens[$]);
      if (tokens[0] inside {"cfg", "ctrl", "swreq", "shadow", "fclear", "xclear", "lpop",
                            "lclear", "capture", "hread", "hwrite"}) begin
        return parse_core_command(tokens);
      end
      return parse_command(tokens);
    endfunction

    function sco_command parse_core_command(string tokens[$]);
      sco_core_command command;
      logic [63:0] value[$];
      longint number;
      int count;
      string reason;
      command = new();
      command.kind = COMMAND_CORE;
      command.line = stim_line;
      count = tokens.size() - 1;
      reason = "";
      case (tokens[0])
        "cfg": begin
          cal_cfg_t probe;
          command.core_kind = CORE_CFG;
          probe = cal_cfg_reset();
          if (count != 2 || !parse_decimal(tokens[2], number)
              || !set_cfg_field(probe, tokens[1], number)) begin
            reason = "bad cfg line";
          end else begin
            command.name = tokens[1];
            command.value = number;
          end
        end
        "ctrl": begin
          command.core_kind = CORE_CTRL;
          if (count != 4 || !hex_fields(tokens, 1, 4, 1, value)) begin
            reason = "bad ctrl line";
          end else begin
            command.ctrl.adapt_en = value[0][0];
            command.ctrl.bypass.lut = value[1][0];
            command.ctrl.bypass.ogain = value[2][0];
            command.ctrl.bypass.skew = value[3][0];
          end
        end
        "swreq": begin
          command.core_kind = CORE_SWREQ;
          if (count != 4 + NUM_CHANNELS || !hex_fields(tokens, 1, 3, 1, value)
              || !hex_fields(tokens, 4, 1 + NUM_CHANNELS, CHAN_W, value)) begin
            reason = "bad swreq line";
          end else begin
            command.request = '0;
            command.request.map_apply = value[0][0];
            command.request.commit = value[1][0];
            command.request.spare_commit = value[2][0];
            command.request.spare_chan = chan_t'(value[3]);
            for (int slot = 0; slot < NUM_CHANNELS; slot++) begin
              command.request.map[slot] = chan_t'(value[4 + slot]);
            end
          end
        end
        "shadow": begin
          command.core_kind = CORE_SHADOW;
          if (count != 3 || !parse_decimal(tokens[1], number) || number < 0 || number > 2) begin
            reason = "bad shadow line";
          end else begin
            command.shadow.valid = 1'b1;
            command.shadow.kind = kind_e'(number);
            if (!hex_fields(tokens, 2, 1, CHAN_W, value)) begin
              reason = "bad shadow channel";
            end else begin
              command.shadow.chan = chan_t'(value[0]);
              if (!parse_decimal(tokens[3], number) || !signed_fits(number, 32)) begin
                reason = "bad shadow value";
              end else begin
                command.shadow.value = 32'(number);
              end
            end
          end
        end
        "fclear": begin
          command.core_kind = CORE_FCLEAR;
          if (count != 1 || !hex_fields(tokens, 1, 1, NUM_FAULTS, value)) begin
            reason = "bad fclear line";
          end else begin
            command.mask = value[0][NUM_FAULTS-1:0];
          end
        end
        "xclear": begin
          command.core_kind = CORE_XCLEAR;
          if (count != 1 || !hex_fields(tokens, 1, 1, NUM_CHANNELS, value)) begin
            reason = "bad xclear line";
          end else begin
            command.exclude = value[0][NUM_CHANNELS-1:0];
          end
        end
        "lpop": begin
          command.core_kind = CORE_LPOP;
          if (count != 0) begin
            reason = "bad lpop line";
          end
        end
        "lclear": begin
          command.core_kind = CORE_LCLEAR;
          if (count != 0) begin
            reason = "bad lclear line";
          end
        end
        "capture": begin
          command.core_kind = CORE_CAPTURE;
          if (count != 1 || !hex_fields(tokens, 1, 1, CHAN_W, value)) begin
            reason = "bad capture line";
          end else begin
            command.chan = chan_t'(value[0]);
          end
        end
        "hread", "hwrite": begin
          bit write;
          write = tokens[0] == "hwrite";
          command.core_kind = write ? CORE_HWRITE : CORE_HREAD;
          if (!(count == 3 || (!write && count == 2))
              || !hex_fields(tokens, 1, 1, HIST_RAM_W, value)
              || !hex_fields(tokens, 2, 1, PAIR_W, value)
              || (count == 3 && !hex_fields(tokens, 3, 1, HIST_WORD_W, value))
              || value[0] >= NUM_HIST_RAMS) begin
            reason = $sformatf("bad %s line", tokens[0]);
          end else begin
            command.hist = '0;
            command.hist.valid = 1'b1;
            command.hist.write = write;
            command.hist.ram = hist_ram_t'(value[0]);
            command.hist.pair = pair_t'(value[1]);
            command.has_word = count == 3;
            if (count == 3) begin
              command.word = value[2][HIST_WORD_W-1:0];
              if (write) begin
                command.hist.wdata = value[2][HIST_WORD_W-1:0];
              end
            end
          end
        end
        default: begin
          reason = $sformatf("unknown command %s", tokens[0]);
        end
      endcase
      if (reason != "") begin
        bad_line("stim.txt", stim_line, reason);
        return null;
      end
      return command;
    endfunction

    // next event, or null at the end of the file
    function sco_core_event next_event();
      string text;
      string tokens[$];
      sco_core_event item;
      if (events_file == 0) begin
        return null;
      end
      while ($fgets(text, events_file) != 0) begin
        events_line++;
        split(text, tokens);
        if (tokens.size() == 0 || tokens[0].getc(0) == "#") begin
          continue;
        end
        item = parse_event(tokens);
        if (item != null) begin
          return item;
        end
      end
      return null;
    endfunction

    function bit decimal_field(string text, longint low, longint high, output longint number);
      return parse_decimal(text, number) && number >= low && number <= high;
    endfunction

    function sco_core_event parse_event(string tokens[$]);
      sco_core_event item;
      logic [63:0] value[$];
      longint number;
      longint fields[$];
      int count;
      bit ok;
      item = new();
      item.line = events_line;
      count = tokens.size() - 2;
      ok = count >= 0 && decimal_field(tokens[1], 0, longint'(1) << 40, number);
      item.cycle = number;
      case (tokens[0])
        "token": begin
          string generation[$];
          item.kind = EVENT_TOKEN;
          ok = ok && count == 1 + GENERATION_FIELDS && hex_fields(tokens, 2, 1, 1, value);
          if (ok) begin
            item.token_sw = value[0][0];
            generation.push_back("gen");
            for (int index = 3; index < tokens.size(); index++) begin
              generation.push_back(tokens[index]);
            end
            ok = parse_generation(generation, item.generation);
          end
        end
        "decision": begin
          item.kind = EVENT_DECISION;
          ok = ok && count == 3 && decimal_field(tokens[2], 0, 15, number);
          item.row = 4'(number);
          ok = ok && decimal_field(tokens[3], 0, 7, number);
          item.action = action_e'(number);
          ok = ok && decimal_field(tokens[4], 0, 1, number);
          item.confirm = number[0];
        end
        "verdict": begin
          item.kind = EVENT_VERDICT;
          ok = ok && count == 3 && decimal_field(tokens[2], 0, 1, number);
          item.valid = number[0];
          ok = ok && hex_fields(tokens, 3, 1, $bits(log_code_e), value)
              && hex_fields(tokens, 4, 1, CHAN_W, value);
          if (ok) begin
            item.code = log_code_e'(value[0]);
            item.chan = chan_t'(value[1]);
          end
        end
        "log": begin
          item.kind = EVENT_LOG;
          ok = ok && count == 3 && hex_fields(tokens, 2, 1, $bits(log_code_e), value)
              && hex_fields(tokens, 3, 1, CHAN_W, value);
          ok = ok && decimal_field(tokens[4], 0, (longint'(1) << WINDOW_INDEX_W) - 1, number);
          if (ok) begin
            item.code = log_code_e'(value[0]);
            item.chan = chan_t'(value[1]);
            item.window = WINDOW_INDEX_W'(number);
          end
        end
        "snap": begin
          item.kind = EVENT_SNAP;
          ok = ok && count == 4 && hex_fields(tokens, 2, 1, 1, value)
              && hex_fields(tokens, 3, 1, CHAN_W, value) && hex_fields(tokens, 4, 1, 3, value)
              && hex_fields(tokens, 5, 1, STAT_W, value);
          if (ok) begin
            item.request.valid = 1'b1;
            item.request.snap = snap_e'(value[0][0]);
            item.request.slot = chan_t'(value[1]);
            item.request.stat = stat_e'(value[2]);
            item.data = value[3][STAT_W-1:0];
          end
        end
        "bank": begin
          item.kind = EVENT_BANK;
          fields.delete();
          ok = ok && count == 5 && hex_fields(tokens, 3, 1, CHAN_W, value);
          for (int index = 2; ok && index < 7; index++) begin
            if (index != 3) begin
              ok = parse_decimal(tokens[index], number);
              fields.push_back(number);
            end
          end
          ok = ok && fields[0] >= 0 && fields[0] <= 2 && signed_fits(fields[1], FINE_W)
              && fields[2] >= 0 && fields[2] < (longint'(1) << GAIN_W)
              && signed_fits(fields[3], SKEW_W);
          if (ok) begin
            item.bank = bank_e'(fields[0]);
            item.chan = chan_t'(value[0]);
            item.coef.offset = fine_t'(fields[1]);
            item.coef.gain = gain_t'(fields[2]);
            item.coef.skew = skew_t'(fields[3]);
          end
        end
        "status": begin
          item.kind = EVENT_STATUS;
          ok = ok && count == 6 && decimal_field(tokens[2], 0, 7, number);
          item.phase = phase_e'(number);
          ok = ok && decimal_field(tokens[3], 0, (longint'(1) << WINDOW_INDEX_W) - 1, number);
          item.window = WINDOW_INDEX_W'(number);
          ok = ok && hex_fields(tokens, 4, 3, 1, value)
              && hex_fields(tokens, 7, 1, NUM_FAULTS, value);
          if (ok) begin
            item.running = value[0][0];
            item.frozen = value[1][0];
            item.check = value[2][0];
            item.fault = value[3][NUM_FAULTS-1:0];
          end
        end
        "run": begin
          item.kind = EVENT_RUN;
          ok = ok && count == 9 && hex_fields(tokens, 2, 2, 1, value)
              && hex_fields(tokens, 4, 1, $bits(log_code_e), value)
              && hex_fields(tokens, 5, 1, CHAN_W, value)
              && hex_fields(tokens, 6, 5, HIST_COUNT_W, value);
          if (ok) begin
            item.run = '0;
            item.run.done = 1'b1;
            item.run.capture = value[0][0];
            item.run.abandoned = value[1][0];
            item.run.cause = log_code_e'(value[2]);
            item.run.chan = chan_t'(value[3]);
            item.run.samples = hist_count_t'(value[4]);
            item.run.rail_low = hist_count_t'(value[5]);
            item.run.rail_high = hist_count_t'(value[6]);
            item.run.overrange = hist_count_t'(value[7]);
            item.run.distinct = hist_count_t'(value[8]);
          end
        end
        "fifo": begin
          item.kind = EVENT_FIFO;
          ok = ok && (count == 2 || count == 5) && decimal_field(tokens[2], 0, LOG_DEPTH, number);
          item.count = int'(number);
          ok = ok && hex_fields(tokens, 3, 1, 1, value);
          if (ok) begin
            item.overflow = value[0][0];
            item.head = '0;
          end
          if (ok && count == 5) begin
            ok = hex_fields(tokens, 4, 1, $bits(log_code_e), value)
                && hex_fields(tokens, 5, 1, CHAN_W, value)
                && decimal_field(tokens[6], 0, (longint'(1) << WINDOW_INDEX_W) - 1, number);
            if (ok) begin
              item.head.code = log_code_e'(value[1]);
              item.head.chan = chan_t'(value[2]);
              item.head.window = WINDOW_INDEX_W'(number);
            end
          end
          ok = ok && (count == 5) == (item.count != 0);
        end
        "lost": begin
          item.kind = EVENT_LOST;
          ok = ok && count == 0;
        end
        "done": begin
          item.kind = EVENT_DONE;
          ok = ok && count == 0;
        end
        "exclude": begin
          item.kind = EVENT_EXCLUDE;
          ok = ok && count == 1 && hex_fields(tokens, 2, 1, NUM_CHANNELS, value);
          if (ok) begin
            item.excluded = value[0][NUM_CHANNELS-1:0];
          end
        end
        "irq": begin
          item.kind = EVENT_IRQ;
          ok = ok && count == 1 && hex_fields(tokens, 2, 1, NUM_IRQ, value);
          if (ok) begin
            item.irq = value[0][NUM_IRQ-1:0];
          end
        end
        default: begin
          bad_line("events.txt", events_line, $sformatf("unknown event %s", tokens[0]));
          return null;
        end
      endcase
      if (!ok) begin
        bad_line("events.txt", events_line, $sformatf("bad %s line", tokens[0]));
        return null;
      end
      return item;
    endfunction
  endclass

  // software reader of the snapshot port, one read at a time in events.txt order
  class sco_snap_reader;
    typedef struct {
      longint        cycle;
      sco_core_event item;
    } due_t;

    string         directory;
    sco_tally      tally;
    sco_core_event queue[$];
    sco_core_event presented;
    longint        raised_cycle;
    longint        origin;
    due_t          responses[$];
    int            compared;

    function new(string directory, sco_tally tally);
      this.directory = directory;
      this.tally = tally;
    endfunction

    function void push(sco_core_event item, longint cycle);
      if (queue.size() == 0 && presented == null) begin
        raised_cycle = cycle;
      end
      queue.push_back(item);
    endfunction

    function bit idle();
      return queue.size() == 0 && presented == null && responses.size() == 0;
    endfunction

    function void abort();
      queue.delete();
      presented = null;
      responses.delete();
    endfunction

    function stats_req_t drive(bit enable);
      if (!enable) begin
        abort();
        return '0;
      end
      if (presented == null && queue.size() > 0) begin
        presented = queue.pop_front();
      end
      return presented == null ? stats_req_t'('0) : presented.request;
    endfunction

    function string where(sco_core_event item, longint cycle);
      return $sformatf("%s events.txt:%0d snap %0d %0d %0d raised in cycle %0d, at cycle %0d",
                       directory, item.line, item.request.snap, item.request.slot,
                       item.request.stat, item.cycle, cycle - origin);
    endfunction

    function void sample(longint cycle, logic grant, stats_rsp_t response, bit skip);
      due_t due;
      if (skip) begin
        return;
      end
      if (grant === 1'b1 && presented != null) begin
        due.cycle = cycle + longint'(SNAP_READ_LATENCY);
        due.item = presented;
        responses.push_back(due);
        presented = null;
        raised_cycle = cycle + 1;
      end else if (grant !== 1'b0 && grant !== 1'b1) begin
        tally.fail($sformatf("%s cycle %0d snap_gnt_o %b", directory, cycle, grant));
      end else if (grant === 1'b1) begin
        tally.fail($sformatf("%s cycle %0d snap_gnt_o with no request", directory, cycle));
      end else if (presented != null && cycle - raised_cycle > longint'(GRANT_TIMEOUT)) begin
        tally.fail($sformatf("%s not granted within %0d cycles", where(presented, cycle),
                             GRANT_TIMEOUT));
        presented = null;
        raised_cycle = cycle + 1;
      end
      if (responses.size() > 0 && responses[0].cycle == cycle) begin
        bit ok;
        due = responses.pop_front();
        ok = response.valid === 1'b1 && response.data === due.item.data;
        if (!ok) begin
          tally.report($sformatf("%s expected %h seen valid %b data %h", where(due.item, cycle),
                                 due.item.data, response.valid, response.data));
        end
        compared++;
        tally.record(ok);
      end
    endfunction
  endclass

  // outputs of sco_core sampled in one cycle
  typedef struct {
    logic          token;
    generation_t   generation;
    coef_event_t   event_seen;
    verdict_t      verdict;
    log_event_t    log_entry;
    core_status_t  status;
    coef_bank_t    shadow;
    coef_bank_t    active;
    coef_bank_t    lastgood;
    logic          taken;
    logic          cancel;
    hist_run_t     hist_run;
    log_entry_t    log_head;
    logic [LOG_COUNT_W-1:0] log_count;
    logic          log_overflow;
    logic [NUM_IRQ-1:0] irq;
    spare_status_t spare_status;
  } core_outputs_t;

  // checks every events.txt line in its cycle, and the absence of the pulsed events elsewhere
  class sco_event_checker;
    string          directory;
    sco_tally       tally;
    sco_core_reader reader;
    sco_core_event  lookahead;
    sco_core_event  current[$];
    bit             exhausted;
    int             checked;
    int             tokens;
    int             decisions;
    int             log_entries;
    int             runs;
    int             state_checks;

    // the extended format starts with its state lines after the power-on reset
    bit             extended;
    sco_core_event  fifo_state;
    sco_core_event  exclude_state;
    logic           verdict_done_q;

    function new(string directory, sco_tally tally, sco_core_reader reader);
      this.directory = directory;
      this.tally = tally;
      this.reader = reader;
    endfunction

    function bit idle();
      return exhausted && lookahead == null && current.size() == 0;
    endfunction

    function string where(sco_core_event item, longint cycle);
      return $sformatf("%s events.txt:%0d %s cycle %0d", directory, item.line, item.kind.name(),
                       cycle);
    endfunction

    // collects the events of one cycle, counted from the first frame line
    function void collect(longint cycle, longint absolute, sco_snap_reader snaps);
      current.delete();
      forever begin
        if (lookahead == null && !exhausted) begin
          lookahead = reader.next_event();
          exhausted = lookahead == null;
        end
        if (lookahead == null || lookahead.cycle > cycle) begin
          break;
        end
        if (lookahead.cycle < cycle) begin
          tally.fail($sformatf("%s is out of cycle order", where(lookahead, cycle)));
        end else if (lookahead.kind == EVENT_SNAP) begin
          snaps.push(lookahead, absolute);
        end else if (lookahead.kind == EVENT_FIFO) begin
          fifo_state = lookahead;
          extended = 1'b1;
        end else if (lookahead.kind == EVENT_EXCLUDE) begin
          exclude_state = lookahead;
          extended = 1'b1;
        end else begin
          current.push_back(lookahead);
        end
        lookahead = null;
      end
    endfunction

    function bit check_one(sco_core_event item, core_outputs_t seen, longint cycle);
      coef_t coef;
      case (item.kind)
        EVENT_TOKEN: begin
          tokens++;
          if (seen.token !== 1'b1 || seen.event_seen.token_sw !== item.token_sw) begin
            tally.report($sformatf("%s token_o %b token_sw expected %b seen %b",
                                   where(item, cycle), seen.token, item.token_sw,
                                   seen.event_seen.token_sw));
            return 1'b0;
          end
          if (seen.generation !== item.generation) begin
            tally.report($sformatf("%s generation_o differs:%s", where(item, cycle),
                                   generation_difference(item.generation, seen.generation)));
            return 1'b0;
          end
        end
        EVENT_DECISION: begin
          decisions++;
          if (seen.event_seen.decision !== 1'b1 || seen.event_seen.row !== item.row
              || seen.event_seen.action !== item.action
              || seen.event_seen.confirm !== item.confirm) begin
            tally.report($sformatf("%s expected row %0d action %0d confirm %b seen decision %b row %0d action %0d confirm %b",
                                   where(item, cycle), item.row, item.action, item.confirm,
                                   seen.event_seen.decision, seen.event_seen.row,
                                   seen.event_seen.action, seen.event_seen.confirm));
            return 1'b0;
          end
        end
        EVENT_VERDICT: begin
          if (seen.verdict.done !== 1'b1 || seen.verdict.valid !== item.valid
              || seen.verdict.reason !== item.code || seen.verdict.chan !== item.chan) begin
            tally.report($sformatf("%s expected valid %b reason %h chan %0d seen done %b valid %b reason %h chan %0d",
                                   where(item, cycle), item.valid, item.code, item.chan,
                                   seen.verdict.done, seen.verdict.valid, seen.verdict.reason,
                                   seen.verdict.chan));
            return 1'b0;
          end
        end
        EVENT_LOG: begin
          log_entries++;
          if (seen.log_entry.valid !== 1'b1 || seen.log_entry.code !== item.code
              || seen.log_entry.chan !== item.chan
              || seen.status.window_index !== item.window) begin
            tally.report($sformatf("%s expected %h chan %0d window %0d seen valid %b %h chan %0d window %0d",
                                   where(item, cycle), item.code, item.chan, item.window,
                                   seen.log_entry.valid, seen.log_entry.code,
                                   seen.log_entry.chan, seen.status.window_index));
            return 1'b0;
          end
        end
        EVENT_BANK: begin
          case (item.bank)
            BANK_SHADOW: coef = seen.shadow[item.chan];
            BANK_ACTIVE: coef = seen.active[item.chan];
            default:     coef = seen.lastgood[item.chan];
          endcase
          if (coef !== item.coef) begin
            tally.report($sformatf("%s bank %0d chan %0d expected %s seen %s", where(item, cycle),
                                   item.bank, item.chan, coef_text(item.coef), coef_text(coef)));
            return 1'b0;
          end
        end
        EVENT_STATUS: begin
          if (seen.status.phase !== item.phase || seen.status.window_index !== item.window
              || seen.status.running !== item.running || seen.status.frozen !== item.frozen
              || seen.status.check_pending !== item.check || seen.status.fault !== item.fault) begin
            tally.report($sformatf("%s expected %0d %0d %b %b %b %h seen %0d %0d %b %b %b %h",
                                   where(item, cycle), item.phase, item.window, item.running,
                                   item.frozen, item.check, item.fault, seen.status.phase,
                                   seen.status.window_index, seen.status.running,
                                   seen.status.frozen, seen.status.check_pending,
                                   seen.status.fault));
            return 1'b0;
          end
        end
        EVENT_RUN: begin
          runs++;
          if (seen.hist_run !== item.run) begin
            tally.report($sformatf("%s expected %s seen %s", where(item, cycle),
                                   run_text(item.run), run_text(seen.hist_run)));
            return 1'b0;
          end
        end
        EVENT_DONE: begin
          if (seen.verdict.done !== 1'b1 || verdict_done_q !== 1'b0) begin
            tally.report($sformatf("%s verdict_o.done %b, %b in the cycle before", where(item, cycle),
                                   seen.verdict.done, verdict_done_q));
            return 1'b0;
          end
        end
        EVENT_LOST: begin
          // the core shows a dropped entry through its interrupt event only
          if (seen.irq[IRQ_LOG_OVERFLOW] !== 1'b1) begin
            tally.report($sformatf("%s irq_event_o %b without the overflow bit", where(item, cycle),
                                   seen.irq));
            return 1'b0;
          end
        end
        default: begin
        end
      endcase
      return 1'b1;
    endfunction

    function string run_text(hist_run_t run);
      return $sformatf("done %b capture %b abandoned %b cause %h chan %0d totals %h %h %h %h %h",
                       run.done, run.capture, run.abandoned, run.cause, run.chan, run.samples,
                       run.rail_low, run.rail_high, run.overrange, run.distinct);
    endfunction

    // fifo and exclude lines hold until the next line of their kind
    function void check_states(core_outputs_t seen, longint cycle);
      bit ok;
      if (fifo_state != null) begin
        ok = seen.log_count === LOG_COUNT_W'(fifo_state.count)
            && seen.log_overflow === fifo_state.overflow
            && (fifo_state.count == 0 || seen.log_head === fifo_state.head);
        if (!ok) begin
          tally.report($sformatf("%s expected count %0d overflow %b head %h %0d %0d seen count %0d overflow %b head %h %0d %0d",
                                 where(fifo_state, cycle), fifo_state.count, fifo_state.overflow,
                                 fifo_state.head.code, fifo_state.head.chan,
                                 fifo_state.head.window, seen.log_count, seen.log_overflow,
                                 seen.log_head.code, seen.log_head.chan, seen.log_head.window));
        end
        state_checks++;
        tally.record(ok);
      end
      if (exclude_state != null) begin
        ok = seen.status.excluded === exclude_state.excluded;
        if (!ok) begin
          tally.report($sformatf("%s expected mask %h seen %h", where(exclude_state, cycle),
                                 exclude_state.excluded, seen.status.excluded));
        end
        state_checks++;
        tally.record(ok);
      end
    endfunction

    function void restart();
      fifo_state = null;
      exclude_state = null;
      verdict_done_q = 1'b0;
    endfunction

    // events due in a reset cycle cannot be seen
    function void drop(longint cycle);
      foreach (current[index]) begin
        tally.fail($sformatf("%s falls in a reset cycle", where(current[index], cycle)));
      end
      current.delete();
    endfunction

    function void sample(longint cycle, core_outputs_t seen);
      bit has_token;
      bit has_decision;
      bit has_log;
      bit has_run;
      bit has_done;
      logic [NUM_IRQ-1:0] irq_expected;
      logic [NUM_IRQ-1:0] irq_other;
      logic window_rise;
      has_token = 1'b0;
      has_decision = 1'b0;
      has_log = 1'b0;
      has_run = 1'b0;
      has_done = 1'b0;
      irq_expected = '0;
      foreach (current[index]) begin
        has_token |= current[index].kind == EVENT_TOKEN;
        has_decision |= current[index].kind == EVENT_DECISION;
        has_log |= current[index].kind == EVENT_LOG;
        has_run |= current[index].kind == EVENT_RUN;
        has_done |= current[index].kind == EVENT_DONE;
        if (current[index].kind == EVENT_IRQ) begin
          irq_expected |= current[index].irq;
          continue;
        end
        checked++;
        tally.record(check_one(current[index], seen, cycle));
      end
      current.delete();

      // histogram runs, the log readout, the mask and the interrupt events
      window_rise = seen.verdict.done === 1'b1 && verdict_done_q !== 1'b1;
      verdict_done_q = seen.verdict.done;
      if (extended) begin
        check_states(seen, cycle);
        if (!has_run && seen.hist_run.done !== 1'b0) begin
          tally.fail($sformatf("%s cycle %0d hist_run_o.done %b with no run event", directory,
                               cycle, seen.hist_run.done));
        end
        irq_expected[IRQ_WINDOW] = has_done;
        irq_other = irq_expected;
        if (seen.irq !== irq_other) begin
          tally.report($sformatf("%s cycle %0d irq_event_o expected %b seen %b", directory, cycle,
                                 irq_other, seen.irq));
          tally.record(1'b0);
        end else if (irq_other != '0) begin
          tally.record(1'b1);
        end
      end
      if (!has_done && window_rise) begin
        tally.fail($sformatf("%s cycle %0d verdict_o.done rises with no done event", directory,
                             cycle));
      end
      if (!has_token && seen.token !== 1'b0) begin
        tally.fail($sformatf("%s cycle %0d token_o %b with no token event", directory, cycle,
                             seen.token));
      end
      if (!has_decision && seen.event_seen.decision !== 1'b0) begin
        tally.fail($sformatf("%s cycle %0d decision %b (row %0d action %0d) with no decision event",
                             directory, cycle, seen.event_seen.decision, seen.event_seen.row,
                             seen.event_seen.action));
      end
      if (!has_log && seen.log_entry.valid !== 1'b0) begin
        tally.fail($sformatf("%s cycle %0d log_o %b (code %h chan %0d) with no log event",
                             directory, cycle, seen.log_entry.valid, seen.log_entry.code,
                             seen.log_entry.chan));
      end
    endfunction
  endclass

  // the lines of tb_core
  class sco_core_bench extends sco_replay_bench;
    sco_core_reader     core_reader;
    sco_snap_reader     snaps;
    sco_event_checker   events;

    // inputs of the current cycle
    longint             origin;
    cal_cfg_t           cfg;
    ctrl_t              ctrl;
    sw_req_t            request;
    shadow_wr_t         shadow;
    logic [NUM_FAULTS-1:0] fault_clear;
    stats_req_t         snap_request;
    logic [NUM_CHANNELS-1:0] exclude_clear;
    logic               log_pop;
    logic               log_clear;
    hist_start_t        capture_start;
    hist_req_t          hist_request;

    int                 taken;
    int                 cancelled;
    int                 invariant_checks;
    longint             offset_bound;
    longint             gain_bound;
    longint             skew_bound;

    // histogram port reads and the verified spare behind every table that becomes valid
    typedef struct {
      longint                 cycle;
      int                     line;
      logic [HIST_WORD_W-1:0] word;
    } hist_due_t;
    hist_due_t          hist_reads[$];
    int                 hist_compared;
    generation_t        newest;
    spare_status_t      spare_status_q;
    int                 swap_checks;

    function new(string directory);
      super.new(directory);
      core_reader = new(directory, tally);
      reader = core_reader;
      snaps = new(directory, tally);
      events = new(directory, tally, core_reader);
      origin = -1;
      cfg = cal_cfg_reset();
      ctrl = '0;
      request = '0;
      shadow = '0;
      fault_clear = '0;
      newest = generation_reset();
      widen_bounds();
    endfunction

    // a lowered limit takes effect only at a decision point, so the widest one written is used
    function void widen_bounds();
      offset_bound = cfg.offset_limit > offset_bound ? cfg.offset_limit : offset_bound;
      gain_bound = cfg.gain_limit > gain_bound ? cfg.gain_limit : gain_bound;
      skew_bound = cfg.skew_limit > skew_bound ? cfg.skew_limit : skew_bound;
    endfunction

    // every update sums to zero, so the sums keep their reset values after every token
    function void check_invariants(generation_t generation);
      longint offset_sum;
      longint gain_sum;
      longint skew_sum;
      longint value;
      bit ok;
      offset_sum = 0;
      gain_sum = 0;
      skew_sum = 0;
      ok = 1'b1;
      for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
        value = longint'(generation.coef[chan].offset);
        offset_sum += value;
        ok &= value <= offset_bound && value >= -offset_bound;
        value = longint'(generation.coef[chan].gain);
        gain_sum += value;
        ok &= value - longint'(GAIN_ONE) <= gain_bound && longint'(GAIN_ONE) - value <= gain_bound;
        value = longint'(generation.coef[chan].skew);
        skew_sum += value;
        ok &= value <= skew_bound && value >= -skew_bound;
      end
      ok &= offset_sum == 0 && skew_sum == 0
          && gain_sum == longint'(NUM_CHANNELS) * longint'(GAIN_ONE);
      if (!ok) begin
        tally.report($sformatf("%s cycle %0d token generation breaks an invariant: offset sum %0d, gain sum %0d, skew sum %0d, bounds %0d %0d %0d",
                               directory, relative_cycle(), offset_sum, gain_sum, skew_sum,
                               offset_bound, gain_bound, skew_bound));
      end
      invariant_checks++;
      tally.record(ok);
    endfunction

    virtual function bit open(string capture_path);
      if (!super.open(capture_path) || !core_reader.open_events()) begin
        return 1'b0;
      end
      counters.enabled = reader.open_counters();
      return 1'b1;
    endfunction

    // the register file resets with the core, so waiting requests are dropped, while the
    // configuration and control inputs keep their levels like the stuck threshold does
    virtual function void begin_reset(int cycles);
      super.begin_reset(cycles);
      snaps.abort();
      request = '0;
      newest = generation_reset();
      hist_reads.delete();
      events.restart();
    endfunction

    virtual function bit allowed(sco_command command);
      if (command.kind inside {COMMAND_GEN, COMMAND_TLOCK, COMMAND_STUCK}) begin
        reader.bad_line("stim.txt", command.line, "line not valid in core vectors");
        return 1'b0;
      end
      if (command.kind == COMMAND_FRAME && command.frame.token) begin
        reader.bad_line("stim.txt", command.line, "token set in core vectors");
        command.frame.token = 1'b0;
      end
      return 1'b1;
    endfunction

    function longint relative_cycle();
      return origin < 0 ? -1 : cycle - origin;
    endfunction

    virtual function void plan();
      shadow = '0;
      fault_clear = '0;
      exclude_clear = '0;
      log_pop = 1'b0;
      log_clear = 1'b0;
      capture_start = '0;
      hist_request = '0;
      super.plan();

      // events of this cycle, and the snapshot read to present
      if (origin >= 0) begin
        events.collect(relative_cycle(), cycle, snaps);
        if (!events.idle()) begin
          progress_cycle = cycle;
        end
      end
      snap_request = snaps.drive(!in_reset);
    endfunction

    virtual function void add_frame(sco_command command);
      if (origin < 0) begin
        origin = cycle;
        snaps.origin = cycle;
      end
      super.add_frame(command);
    endfunction

    virtual function void apply(sco_command command);
      sco_core_command core;
      if (command.kind == COMMAND_CORE && $cast(core, command)) begin
        apply_core(core);
      end else begin
        super.apply(command);
      end
    endfunction

    function void apply_core(sco_core_command command);
      case (command.core_kind)
        CORE_CFG: begin
          void'(set_cfg_field(cfg, command.name, command.value));
          widen_bounds();
        end
        CORE_CTRL: begin
          ctrl = command.ctrl;
        end
        CORE_SWREQ: begin
          if (command.request.map_apply) begin
            request.map_apply = 1'b1;
            request.map = command.request.map;
          end
          if (command.request.commit) begin
            request.commit = 1'b1;
          end
          if (command.request.spare_commit) begin
            request.spare_commit = 1'b1;
            request.spare_chan = command.request.spare_chan;
          end
        end
        CORE_SHADOW: begin
          shadow = command.shadow;
        end
        CORE_FCLEAR: begin
          fault_clear = command.mask;
        end
        CORE_XCLEAR: begin
          exclude_clear = command.exclude;
        end
        CORE_LPOP: begin
          log_pop = 1'b1;
        end
        CORE_LCLEAR: begin
          log_clear = 1'b1;
        end
        CORE_CAPTURE: begin
          capture_start.valid = 1'b1;
          capture_start.capture = 1'b1;
          capture_start.chan = command.chan;
          capture_start.run_log2 = cfg.run_log2;
        end
        CORE_HREAD, CORE_HWRITE: begin
          hist_due_t due;
          if (hist_request.valid) begin
            reader.bad_line("stim.txt", command.line, "second histogram request before a frame");
          end
          hist_request = command.hist;
          if (command.core_kind == CORE_HREAD && command.has_word) begin
            due.cycle = cycle + longint'(HIST_READ_LATENCY);
            due.line = command.line;
            due.word = command.word;
            hist_reads.push_back(due);
          end
        end
        default: begin
        end
      endcase
    endfunction

    function void sample_hist(logic busy, hist_rsp_t response);
      bit ok;
      hist_due_t due;
      if (hist_reads.size() == 0 || hist_reads[0].cycle != cycle) begin
        return;
      end
      due = hist_reads.pop_front();
      ok = response.valid === 1'b1 && response.rdata === due.word;
      if (!ok) begin
        tally.report($sformatf("%s stim.txt:%0d hread cycle %0d expected %h seen valid %b %h (busy %b)",
                               directory, due.line, relative_cycle(), due.word, response.valid,
                               response.rdata, busy));
      end
      hist_compared++;
      tally.record(ok);
    endfunction

    // a set that a token makes valid must have been the verified spare, or come back by rollback
    function void check_swap(core_outputs_t seen);
      logic [NUM_SETS-1:0] raised;
      bit rollback;
      bit ok;
      raised = seen.generation.tblmap.valid & ~newest.tblmap.valid;
      rollback = seen.event_seen.rollback === 1'b1 || (seen.event_seen.decision === 1'b1
                                                       && seen.event_seen.action == ACTION_ROLLBACK);
      if (raised == '0 || rollback) begin
        return;
      end
      ok = raised == (NUM_SETS'(1) << newest.tblmap.spare) && spare_status_q.verified === 1'b1
          && spare_status_q.result === VERIFY_PASS;
      if (!ok) begin
        tally.report($sformatf("%s cycle %0d token makes sets %b valid from spare %0d with spare verified %b result %0d the cycle before",
                               directory, relative_cycle(), raised, newest.tblmap.spare,
                               spare_status_q.verified, spare_status_q.result));
      end
      swap_checks++;
      tally.record(ok);
    endfunction

    // a token moves the lane map of later frames and may change the spare's verified bit
    function void sample_outputs(core_outputs_t seen);
      if (in_reset && origin >= 0) begin
        events.drop(relative_cycle());
      end
      if (reset_start) begin
        return;
      end
      if (in_reset) begin
        check_low("token_o", seen.token);
        check_low("event_o.decision", seen.event_seen.decision);
        check_low("log_o.valid", seen.log_entry.valid);
        check_low("sw_taken_o", seen.taken);
        check_low("sw_cancel_o", seen.cancel);
        return;
      end
      if (seen.token === 1'b1) begin
        lanemap = seen.generation.lanemap;
        spare.disturb(cycle);
        check_invariants(seen.generation);
        check_swap(seen);
        newest = seen.generation;
      end
      spare_status_q = seen.spare_status;
      if (seen.taken === 1'b1 || seen.cancel === 1'b1) begin
        request = '0;
        taken += seen.taken === 1'b1;
        cancelled += seen.cancel === 1'b1;
      end
      if (origin >= 0) begin
        events.sample(relative_cycle(), seen);
      end
    endfunction

    function void check_low(string name, logic value);
      if (value !== 1'b0) begin
        tally.fail($sformatf("%s cycle %0d %s %b during reset", directory, cycle, name, value));
      end
    endfunction

    virtual function bit finished();
      return super.finished() && snaps.idle() && events.idle() && hist_reads.size() == 0;
    endfunction

    function bit summary();
      close_vectors();
      core_reader.close_events();
      $display("%s: %0d frames, %0d compared, %0d counter checks, %0d resets, %0d events (%0d tokens, %0d decisions, %0d log entries, %0d runs), %0d state checks, %0d snapshot reads, %0d histogram reads, %0d requests taken, %0d cancelled, %0d invariant checks, %0d table swaps checked",
               directory, frames, stream.compared, counters.compared, resets, events.checked,
               events.tokens, events.decisions, events.log_entries, events.runs,
               events.state_checks, snaps.compared, hist_compared, taken, cancelled,
               invariant_checks, swap_checks);
      tally.summary();
      return tally.failed == 0;
    endfunction
  endclass

  // a core scenario at sco_top: apb lines drive the bus, and the core lines give the values that
  // the register file must present at the core's inputs
  class sco_core_top_bench extends sco_core_bench;
    sco_apb_master apb;
    int            port_checks;
    int            port_failures;

    function new(string directory, int apb_max_wait);
      super.new(directory);
      apb = new(directory, tally, apb_max_wait);
    endfunction

    virtual function void apply(sco_command command);
      if (command.kind == COMMAND_APB) begin
        apb.push(command);
      end else begin
        super.apply(command);
      end
    endfunction

    virtual function bit finished();
      return super.finished() && apb.idle();
    endfunction

    // one core input against the port lines, every cycle of a mismatch counted
    function void check_port(string name, logic [1023:0] expected, logic [1023:0] seen);
      port_checks++;
      if (seen !== expected) begin
        port_failures++;
        if (port_failures <= PRINT_LIMIT) begin
          $display("FAIL %s cycle %0d core input %s expected %0h seen %0h", directory,
                   relative_cycle(), name, expected, seen);
        end
        tally.record(1'b0);
      end
    endfunction
  endclass

endpackage
