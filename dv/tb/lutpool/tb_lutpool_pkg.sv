package tb_lutpool_pkg;

  import sco_pkg::*;

  // port timing and stimulus limits
  localparam int unsigned WORD_W = 2 * ENTRY_W;
  localparam int unsigned RESPONSE_LATENCY = 2;
  localparam int unsigned REFUSAL_LIMIT = 2;
  localparam int unsigned VERIFY_LIMIT = NUM_PAIRS + 8;
  localparam int unsigned WRITER_LIMIT = 3;
  localparam int unsigned SETTLE_CYCLES = 3;
  localparam int unsigned TOKEN_SPACING = DATAPATH_LATENCY + 1;
  localparam int unsigned MESSAGE_LIMIT = 12;
  localparam int unsigned FOCUS_SPAN = 8;

  typedef bit [WORD_W-1:0] word_t;

  function automatic entry_t make_entry(delta_t delta);
    entry_t entry;
    entry.delta = delta;
    entry.parity = entry_parity(delta);
    return entry;
  endfunction

  function automatic entry_t word_entry(word_t word, bit odd);
    return odd ? entry_t'(word[WORD_W-1:ENTRY_W]) : entry_t'(word[ENTRY_W-1:0]);
  endfunction

  function automatic bit entry_good(entry_t entry);
    return entry.parity == entry_parity(entry.delta);
  endfunction

  function automatic fine_t fine_of(code_t code, delta_t delta);
    int value;
    value = (int'(code) - (1 << (CODE_WIDTH - 1))) * (1 << FRAC_BITS) + int'(delta);
    return fine_t'(value);
  endfunction

  // splitmix64 finalizer, so the testbench and the RAM fill agree on content
  function automatic word_t initial_word(int unsigned salt, int unsigned table_index,
                                         int unsigned pair);
    bit [63:0] mix;
    mix = {salt, table_index[15:0], pair[15:0]} + 64'h9e3779b97f4a7c15;
    mix = (mix ^ (mix >> 30)) * 64'hbf58476d1ce4e5b9;
    mix = (mix ^ (mix >> 27)) * 64'h94d049bb133111eb;
    mix = mix ^ (mix >> 31);
    return word_t'(mix);
  endfunction

  // xorshift64*, identical stream in every simulator
  class random_source;
    local bit [63:0] state;

    function new(int unsigned seed);
      state = {32'h9e3779b9, seed} ^ 64'h6a09e667f3bcc909;
      if (state == 0) begin
        state = 1;
      end
      void'(next());
    endfunction

    function bit [31:0] next();
      bit [63:0] product;
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      product = state * 64'h2545f4914f6cdd1d;
      return product[63:32];
    endfunction

    function int unsigned below(int unsigned limit);
      return next() % limit;
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction
  endclass

  function automatic tblmap_t swap_map(tblmap_t map, int unsigned chan, bit valid_bit);
    tblmap_t swapped;
    swapped = map;
    swapped.set_of[chan] = map.spare;
    swapped.spare = map.set_of[chan];
    swapped.valid[map.spare] = valid_bit;
    return swapped;
  endfunction

  // the same map with the spare moved back to the given set
  function automatic tblmap_t keep_spare(tblmap_t map, set_t spare);
    tblmap_t kept;
    kept = map;
    for (int unsigned chan = 0; chan < NUM_CHANNELS; chan++) begin
      if (map.set_of[chan] == spare) begin
        kept.set_of[chan] = map.spare;
        kept.spare = spare;
      end
    end
    return kept;
  endfunction

  class frame_source;
    random_source rng;
    int unsigned valid_percent;
    int unsigned focus_percent;
    code_t focus_base;
    bit chan_scramble;
    bit token_invalid;
    lanemap_t lanemap;

    function new(random_source source_rng);
      rng = source_rng;
      valid_percent = 90;
      focus_percent = 0;
      focus_base = '0;
      chan_scramble = 1'b0;
      token_invalid = 1'b0;
      lanemap = lanemap_identity();
    endfunction

    function lanemap_t random_lanemap();
      lanemap_t map;
      int unsigned order [NUM_CHANNELS];
      for (int unsigned slot = 0; slot < NUM_CHANNELS; slot++) begin
        order[slot] = slot;
      end
      for (int unsigned slot = NUM_CHANNELS - 1; slot > 0; slot--) begin
        int unsigned other;
        int unsigned held;
        other = rng.below(slot + 1);
        held = order[slot];
        order[slot] = order[other];
        order[other] = held;
      end
      for (int unsigned slot = 0; slot < NUM_CHANNELS; slot++) begin
        map[slot] = chan_t'(order[slot]);
      end
      return map;
    endfunction

    function tblmap_t random_tblmap(int unsigned valid_chance);
      tblmap_t map;
      int unsigned order [NUM_SETS];
      for (int unsigned set = 0; set < NUM_SETS; set++) begin
        order[set] = set;
      end
      for (int unsigned set = NUM_SETS - 1; set > 0; set--) begin
        int unsigned other;
        int unsigned held;
        other = rng.below(set + 1);
        held = order[set];
        order[set] = order[other];
        order[other] = held;
      end
      for (int unsigned chan = 0; chan < NUM_CHANNELS; chan++) begin
        map.set_of[chan] = set_t'(order[chan]);
      end
      map.spare = set_t'(order[NUM_CHANNELS]);
      for (int unsigned set = 0; set < NUM_SETS; set++) begin
        map.valid[set] = rng.chance(valid_chance);
      end
      return map;
    endfunction

    // channels trade sets among themselves, the spare stays
    function tblmap_t shuffle_map(tblmap_t map);
      tblmap_t shuffled;
      shuffled = map;
      for (int unsigned chan = NUM_CHANNELS - 1; chan > 0; chan--) begin
        int unsigned other;
        set_t held;
        other = rng.below(chan + 1);
        held = shuffled.set_of[chan];
        shuffled.set_of[chan] = shuffled.set_of[other];
        shuffled.set_of[other] = held;
      end
      return shuffled;
    endfunction

    function code_frame_t build_frame(bit token);
      code_frame_t frame;
      lanemap_t map;
      map = chan_scramble ? random_lanemap() : lanemap;
      frame.ctl.valid = (token && token_invalid) ? 1'b0 : rng.chance(valid_percent);
      frame.ctl.token = token;
      frame.ctl.parity_error = '0;
      for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
        frame.ctl.overrange[lane] = rng.chance(5);
        frame.ctl.chan[lane] = map[lane % NUM_CHANNELS];
        if (rng.chance(focus_percent)) begin
          frame.code[lane] = focus_base + code_t'(rng.below(FOCUS_SPAN));
        end else begin
          frame.code[lane] = code_t'(rng.next());
        end
      end
      return frame;
    endfunction

    function entry_t random_entry(int unsigned good_chance);
      if (rng.chance(good_chance)) begin
        return make_entry(delta_t'(rng.next()));
      end
      return entry_t'(rng.next());
    endfunction
  endclass

  class expected_frame;
    int unsigned due;
    fine_frame_t frame;
    logic [NUM_CHANNELS-1:0] parity_chan;
    int unsigned table_index [NUM_LANES];
    int unsigned pair [NUM_LANES];
    code_t code [NUM_LANES];
    bit used [NUM_LANES];
    bit alternate [NUM_LANES];
    fine_t alternate_fine [NUM_LANES];
    logic alternate_flag [NUM_LANES];
  endclass

  class lutpool_scoreboard;

    // shadow of every table and the active generation
    word_t shadow [NUM_TABLES][NUM_PAIRS];
    tblmap_t map;
    logic bypass;

    // spare state
    writer_e tag;
    bit verified;
    bit lock_level;
    bit pass_active;
    bit pass_writer;
    int unsigned pass_start;
    verify_e pass_result;
    int unsigned last_done;
    int unsigned last_event;

    // outstanding responses
    expected_frame frames [$];
    int unsigned read_due [$];
    word_t read_data [$];
    int unsigned refusals [$];

    // results
    int unsigned errors;
    int unsigned messages;
    int unsigned checked_frames;
    int unsigned flagged_lanes;
    int unsigned delta_lanes;
    int unsigned accepted_writes;
    int unsigned refused_writes;
    int unsigned reads;
    int unsigned tokens;
    int unsigned spare_moves;
    int unsigned verify_count [8];

    function new();
      errors = 0;
      checked_frames = 0;
      flagged_lanes = 0;
      delta_lanes = 0;
      accepted_writes = 0;
      refused_writes = 0;
      reads = 0;
      tokens = 0;
      spare_moves = 0;
      foreach (verify_count[index]) begin
        verify_count[index] = 0;
      end
      lock_level = 1'b0;
      reset(0);
    endfunction

    function void error(int unsigned cycle, string text);
      errors++;
      if (messages < MESSAGE_LIMIT) begin
        $display("MISMATCH cycle %0d: %s", cycle, text);
      end else if (messages == MESSAGE_LIMIT) begin
        $display("MISMATCH further messages of this test suppressed");
      end
      messages++;
    endfunction

    function void reset(int unsigned cycle);
      map = tblmap_reset();
      bypass = 1'b0;
      tag = WRITER_NONE;
      verified = 1'b0;
      pass_active = 1'b0;
      pass_writer = 1'b0;
      pass_result = VERIFY_PASS;
      last_done = 0;
      last_event = cycle;
      frames.delete();
      read_due.delete();
      read_data.delete();
      refusals.delete();
    endfunction

    function void fill(int unsigned salt);
      for (int unsigned table_index = 0; table_index < NUM_TABLES; table_index++) begin
        for (int unsigned pair = 0; pair < NUM_PAIRS; pair++) begin
          shadow[table_index][pair] = initial_word(salt, table_index, pair);
        end
      end
    endfunction

    function int unsigned spare_table(int unsigned copy);
      return int'(map.spare) * LANES_PER_CHANNEL + copy;
    endfunction

    // lane lookup
    function void lane_result(chan_t chan, code_t code, word_t word,
                              output fine_t fine, output logic flag, output bit used);
      set_t set;
      entry_t entry;
      set = map.set_of[chan];
      entry = word_entry(word, code[0]);
      used = !bypass && map.valid[set];
      flag = 1'b0;
      fine = fine_of(code, '0);
      if (used) begin
        if (entry_good(entry)) begin
          fine = fine_of(code, entry.delta);
        end else begin
          flag = 1'b1;
        end
      end
    endfunction

    function void take_frame(int unsigned cycle, code_frame_t frame, tblmap_t pending,
                             logic pending_bypass);
      expected_frame item;
      if (frame.ctl.token) begin
        tokens++;
        if (pending.spare != map.spare) begin
          spare_moves++;
          tag = WRITER_NONE;
          verified = 1'b0;
          last_event = cycle + LUTPOOL_LATENCY;
        end
        map = pending;
        bypass = pending_bypass;
      end

      item = new();
      item.due = cycle + LUTPOOL_LATENCY;
      item.frame.ctl = frame.ctl;
      item.frame.ctl.parity_error = '0;
      item.parity_chan = '0;
      for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
        fine_t fine;
        logic flag;
        bit used;
        chan_t chan;
        chan = frame.ctl.chan[lane];
        item.table_index[lane] = int'(map.set_of[chan]) * LANES_PER_CHANNEL
            + lane / NUM_CHANNELS;
        item.pair[lane] = int'(frame.code[lane][CODE_WIDTH-1:1]);
        item.code[lane] = frame.code[lane];
        lane_result(chan, frame.code[lane],
                    shadow[item.table_index[lane]][item.pair[lane]], fine, flag, used);
        item.used[lane] = used;
        item.alternate[lane] = 1'b0;
        item.frame.fine[lane] = fine;
        item.frame.ctl.parity_error[lane] = flag;
        if (flag) begin
          item.parity_chan[chan] = 1'b1;
        end
      end
      frames.push_back(item);
    endfunction

    // a flip lands between a frame's entry and its table read, so frames in flight
    // may see either word
    function void flip(int unsigned table_index, int unsigned pair, int unsigned bit_index);
      shadow[table_index][pair][bit_index] = ~shadow[table_index][pair][bit_index];
      foreach (frames[index]) begin
        for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
          if (frames[index].table_index[lane] == table_index && frames[index].pair[lane] == pair
              && frames[index].used[lane]) begin
            entry_t entry;
            code_t code;
            code = frames[index].code[lane];
            entry = word_entry(shadow[table_index][pair], code[0]);
            frames[index].alternate[lane] = 1'b1;
            frames[index].alternate_flag[lane] = !entry_good(entry);
            frames[index].alternate_fine[lane] = fine_of(code, entry_good(entry) ? entry.delta : '0);
          end
        end
      end
    endfunction

    function void take_write(int unsigned cycle, tbl_req_t request);
      last_event = cycle;
      if (lock_level) begin
        refused_writes++;
        refusals.push_back(cycle);
        return;
      end
      accepted_writes++;
      for (int unsigned copy = 0; copy < LANES_PER_CHANNEL; copy++) begin
        shadow[spare_table(copy)][request.pair] = {request.data[1], request.data[0]};
      end
      if (tag == WRITER_NONE || tag == request.writer) begin
        tag = request.writer;
      end else begin
        tag = WRITER_MIXED;
      end
      verified = 1'b0;
    endfunction

    function void take_read(int unsigned cycle, tbl_req_t request);
      reads++;
      read_due.push_back(cycle + RESPONSE_LATENCY);
      read_data.push_back(shadow[spare_table(int'(request.copy))][request.pair]);
    endfunction

    function verify_e verify_content();
      bit parity_bad;
      bit copies_differ;
      bit falls;
      delta_t previous;
      parity_bad = 1'b0;
      copies_differ = 1'b0;
      falls = 1'b0;
      previous = '0;
      for (int unsigned pair = 0; pair < NUM_PAIRS; pair++) begin
        for (int unsigned copy = 0; copy < LANES_PER_CHANNEL; copy++) begin
          word_t word;
          word = shadow[spare_table(copy)][pair];
          if (!entry_good(word_entry(word, 1'b0)) || !entry_good(word_entry(word, 1'b1))) begin
            parity_bad = 1'b1;
          end
          if (word != shadow[spare_table(0)][pair]) begin
            copies_differ = 1'b1;
          end
        end
        for (int unsigned odd = 0; odd < 2; odd++) begin
          delta_t delta;
          delta = word_entry(shadow[spare_table(0)][pair], odd[0]).delta;
          if ((pair != 0 || odd != 0) && int'(delta) - int'(previous) < -16) begin
            falls = 1'b1;
          end
          previous = delta;
        end
      end
      if (parity_bad) begin
        return VERIFY_PARITY;
      end
      if (copies_differ) begin
        return VERIFY_MISMATCH;
      end
      if (falls) begin
        return VERIFY_MONOTONE;
      end
      return VERIFY_PASS;
    endfunction

    function void take_verify(int unsigned cycle);
      pass_active = 1'b1;
      pass_start = cycle;
      pass_writer = tag == WRITER_NONE || tag == WRITER_MIXED;
      pass_result = pass_writer ? VERIFY_WRITER : verify_content();
      last_event = cycle;
    endfunction

    function void take_clear(int unsigned cycle);
      tag = WRITER_NONE;
      verified = 1'b0;
      if (pass_active) begin
        pass_result = VERIFY_WRITER;
      end
      last_event = cycle;
    endfunction

    function void take_lock(int unsigned cycle, bit level);
      if (level != lock_level) begin
        last_event = cycle;
      end
      lock_level = level;
    endfunction

    // output checks, once a cycle
    function void check_reset(int unsigned cycle, fine_frame_t frame, logic ready,
                              tbl_rsp_t response, logic refused, spare_status_t status);
      if (frame.ctl.valid !== 1'b0 || frame.ctl.token !== 1'b0) begin
        error(cycle, $sformatf("in reset frame_o valid %b token %b, expected 0",
                               frame.ctl.valid, frame.ctl.token));
      end
      if (ready !== 1'b0) begin
        error(cycle, $sformatf("in reset tbl_ready_o %b, expected 0", ready));
      end
      if (response.valid !== 1'b0 || refused !== 1'b0 || status.done !== 1'b0) begin
        error(cycle, $sformatf("in reset rsp valid %b refused %b done %b, expected 0",
                               response.valid, refused, status.done));
      end
      if (status.busy !== 1'b0 || status.tag !== WRITER_NONE || status.verified !== 1'b0) begin
        error(cycle, $sformatf("in reset status busy %b tag %0d verified %b, expected 0 NONE 0",
                               status.busy, status.tag, status.verified));
      end
    endfunction

    function void check_frame(int unsigned cycle, fine_frame_t seen,
                              logic [NUM_CHANNELS-1:0] seen_chan);
      expected_frame item;
      logic [NUM_CHANNELS-1:0] expected_chan;
      if (frames.size() == 0 || frames[0].due != cycle) begin
        if (seen.ctl.valid !== 1'b0 || seen.ctl.token !== 1'b0) begin
          error(cycle, $sformatf("frame_o valid %b token %b with no frame in flight",
                                 seen.ctl.valid, seen.ctl.token));
        end
        return;
      end
      item = frames.pop_front();
      if (seen.ctl.valid !== item.frame.ctl.valid || seen.ctl.token !== item.frame.ctl.token) begin
        error(cycle, $sformatf("frame_o valid %b token %b, expected %b %b", seen.ctl.valid,
                               seen.ctl.token, item.frame.ctl.valid, item.frame.ctl.token));
        return;
      end
      if (!item.frame.ctl.valid) begin
        return;
      end
      checked_frames++;
      if (seen.ctl.overrange !== item.frame.ctl.overrange) begin
        error(cycle, $sformatf("overrange %h, expected %h", seen.ctl.overrange,
                               item.frame.ctl.overrange));
      end
      if (seen.ctl.chan !== item.frame.ctl.chan) begin
        error(cycle, $sformatf("chan %h, expected %h", seen.ctl.chan, item.frame.ctl.chan));
      end
      expected_chan = '0;
      for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
        fine_t fine;
        logic flag;
        fine = item.frame.fine[lane];
        flag = item.frame.ctl.parity_error[lane];
        if (item.alternate[lane] && (seen.fine[lane] !== fine
                                     || seen.ctl.parity_error[lane] !== flag)) begin
          fine = item.alternate_fine[lane];
          flag = item.alternate_flag[lane];
        end
        if (seen.fine[lane] !== fine || seen.ctl.parity_error[lane] !== flag) begin
          error(cycle, $sformatf("lane %0d chan %0d table %0d pair %0d: fine %0d flag %b, expected fine %0d flag %b",
                                 lane, item.frame.ctl.chan[lane], item.table_index[lane],
                                 item.pair[lane], $signed(seen.fine[lane]),
                                 seen.ctl.parity_error[lane], $signed(fine), flag));
        end
        if (flag) begin
          flagged_lanes++;
          expected_chan[item.frame.ctl.chan[lane]] = 1'b1;
        end else if (item.used[lane]) begin
          delta_lanes++;
        end
      end
      if (seen_chan !== expected_chan) begin
        error(cycle, $sformatf("parity_chan_o %b, expected %b", seen_chan, expected_chan));
      end
    endfunction

    function void check_port(int unsigned cycle, logic ready, tbl_rsp_t response, logic refused,
                             spare_status_t status);

      // read data
      if (read_due.size() != 0 && read_due[0] == cycle) begin
        word_t data;
        void'(read_due.pop_front());
        data = read_data.pop_front();
        if (response.valid !== 1'b1 || {response.data[1], response.data[0]} !== data) begin
          error(cycle, $sformatf("tbl_rsp_o valid %b data %h, expected 1 %h", response.valid,
                                 {response.data[1], response.data[0]}, data));
        end
      end else if (response.valid !== 1'b0) begin
        error(cycle, $sformatf("tbl_rsp_o valid %b with no read due", response.valid));
      end

      // refusals
      if (refused === 1'b1) begin
        if (refusals.size() != 0 && cycle - refusals[0] <= REFUSAL_LIMIT) begin
          void'(refusals.pop_front());
        end else begin
          error(cycle, "tbl_refused_o with no refused write");
        end
      end else if (refused !== 1'b0) begin
        error(cycle, $sformatf("tbl_refused_o %b", refused));
      end
      if (refusals.size() != 0 && cycle - refusals[0] >= REFUSAL_LIMIT) begin
        error(cycle, $sformatf("no tbl_refused_o for the write refused in cycle %0d",
                               refusals[0]));
        void'(refusals.pop_front());
      end

      // verify completion
      if (status.done === 1'b1) begin
        if (!pass_active) begin
          error(cycle, "spare_status_o.done with no verify pass");
        end else begin
          verify_count[pass_result]++;
          if (status.result !== pass_result) begin
            error(cycle, $sformatf("verify result %0d, expected %0d (started in cycle %0d)",
                                   status.result, pass_result, pass_start));
          end
          if (cycle - pass_start > (pass_writer ? WRITER_LIMIT : VERIFY_LIMIT)) begin
            error(cycle, $sformatf("verify pass took %0d cycles", cycle - pass_start));
          end
          verified = pass_result == VERIFY_PASS;
          pass_active = 1'b0;
          last_done = cycle;
          last_event = cycle;
        end
      end else if (status.done !== 1'b0) begin
        error(cycle, $sformatf("spare_status_o.done %b", status.done));
      end else if (pass_active && cycle - pass_start > VERIFY_LIMIT) begin
        error(cycle, $sformatf("verify pass started in cycle %0d never ended", pass_start));
        pass_active = 1'b0;
        last_done = cycle;
        last_event = cycle;
      end

      // ready
      if (pass_active && !pass_writer && cycle > pass_start && ready !== 1'b0) begin
        error(cycle, $sformatf("tbl_ready_o %b during a verify pass", ready));
      end
      if (!pass_active && cycle > last_done && ready !== 1'b1) begin
        error(cycle, $sformatf("tbl_ready_o %b with no verify pass", ready));
      end
      if (pass_active && !pass_writer && cycle > pass_start + 1 && status.busy !== 1'b1) begin
        error(cycle, $sformatf("spare_status_o.busy %b during a verify pass", status.busy));
      end

      // settled status
      if (cycle >= last_event + SETTLE_CYCLES) begin
        if (status.tag !== tag || status.verified !== verified || status.locked !== lock_level) begin
          error(cycle, $sformatf("spare status tag %0d verified %b locked %b, expected %0d %b %b",
                                 status.tag, status.verified, status.locked, tag, verified,
                                 lock_level));
        end
        if (!pass_active && status.busy !== 1'b0) begin
          error(cycle, $sformatf("spare_status_o.busy %b with no verify pass", status.busy));
        end
      end
    endfunction

  endclass

endpackage
