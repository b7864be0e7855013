package sco_tb_pkg;

  import sco_pkg::*;

  localparam int unsigned PRINT_LIMIT = 10;
  localparam int unsigned POWER_ON_CYCLES = 4;
  localparam int unsigned SYNC_CYCLES = 2;
  localparam int unsigned READ_LATENCY = 2;
  localparam int unsigned REFUSED_WINDOW = 2;
  localparam int unsigned VERIFY_LIMIT = NUM_PAIRS + 8;
  localparam int unsigned APB_TIMEOUT = 64;
  localparam int unsigned HISTORY_DEPTH = 64;
  localparam int unsigned PARITY_LATENCY = INGRESS_LATENCY + LUTPOOL_LATENCY;
  localparam int unsigned MAX_HYPOTHESES = 32;
  localparam int unsigned LATENCY_LIMIT = 32;

  typedef struct packed {
    logic                  valid;
    logic                  token;
    logic [NUM_LANES-1:0]  overrange;
    code_t [NUM_LANES-1:0] code;
  } frame_t;

  typedef struct packed {
    logic               valid;
    logic [TUSER_W-1:0] user;
    logic [TDATA_W-1:0] data;
  } beat_t;

  typedef struct packed {
    logic [NUM_LANES-1:0]              stuck;
    logic [NUM_LANES-1:0][COUNT_W-1:0] count;
  } counters_t;

  typedef struct packed {
    logic                    psel;
    logic                    penable;
    logic                    pwrite;
    logic [APB_ADDR_W-1:0]   paddr;
    logic [APB_DATA_W-1:0]   pwdata;
    logic [APB_DATA_W/8-1:0] pstrb;
    logic [2:0]              pprot;
  } apb_req_t;

  typedef struct packed {
    logic                  pready;
    logic [APB_DATA_W-1:0] prdata;
    logic                  pslverr;
  } apb_rsp_t;

  // one apb.txt line, with the outcomes that each timing hypothesis of the model allows
  typedef struct {
    logic [APB_DATA_W/8-1:0] strobe;
    logic [APB_DATA_W-1:0]   mask;
    int                      min_wait;
    int                      max_wait;
    bit                      early;
    int                      count;
    logic [APB_DATA_W-1:0]   data[MAX_HYPOTHESES];
    logic [APB_DATA_W-1:0]   data_mask[MAX_HYPOTHESES];
    logic                    error[MAX_HYPOTHESES];
  } apb_extra_t;

  typedef enum {
    COMMAND_FRAME,
    COMMAND_GEN,
    COMMAND_TWRITE,
    COMMAND_TREAD,
    COMMAND_TCLEAR,
    COMMAND_TVERIFY,
    COMMAND_TLOCK,
    COMMAND_FLIP,
    COMMAND_READY,
    COMMAND_RESET,
    COMMAND_APB,
    COMMAND_STUCK,
    COMMAND_OCLEAR,
    COMMAND_EXCLUDE,
    COMMAND_CORE
  } command_e;

  // one stim.txt line
  class sco_command;
    command_e     kind;
    int           line;
    frame_t       frame;
    generation_t  generation;
    writer_e      writer;
    copy_t        copy;
    pair_t        pair;
    entry_t [1:0] data;
    bit           has_expected;
    bit           refused;
    verify_e      result;
    logic         level;
    int           table_index;
    int           entry;
    int           bit_index;
    int           cycles;
    logic         write;
    logic [APB_ADDR_W-1:0] address;
    logic [APB_DATA_W-1:0] apb_data;
    logic         error;
    logic [RUN_W-1:0] threshold;
    logic [NUM_CHANNELS-1:0] excluded;
  endclass

  // expected output of one frame line
  class sco_expected_frame;
    beat_t    expected;
    longint   drive_cycle;
    longint   due_cycle;
    int       frame_index;
    int       line;
    bit       lost;
    bit       first_after_reset;
    frame_t   frame;
    lanemap_t lanemap;
  endclass

  class sco_tally;
    int passed;
    int failed;
    int printed;
    int reports;

    function void report(string message);
      reports++;
      if (printed < PRINT_LIMIT) begin
        $display("FAIL %s", message);
        printed++;
      end
    endfunction

    function void record(bit ok);
      if (ok) begin
        passed++;
      end else begin
        failed++;
      end
    endfunction

    function void fail(string message);
      report(message);
      record(1'b0);
    endfunction

    function void summary();
      if (reports > printed) begin
        $display("%0d further failure lines not shown", reports - printed);
      end
      $display("%0d passed, %0d failed", passed, failed);
    endfunction
  endclass

  // parity_chan_o of every cycle, checked when the frame it belongs to leaves
  class sco_parity_checker;
    string                   directory;
    sco_tally                tally;
    logic [NUM_CHANNELS-1:0] history[HISTORY_DEPTH];

    function new(string directory, sco_tally tally);
      this.directory = directory;
      this.tally = tally;
    endfunction

    function void record(longint cycle, logic [NUM_CHANNELS-1:0] parity);
      history[int'(cycle % longint'(HISTORY_DEPTH))] = parity;
    endfunction

    // the channels of the lanes whose parity flag is set in the expected TUSER
    function void check(sco_expected_frame entry, logic ready);
      logic [NUM_CHANNELS-1:0] expected;
      logic [NUM_CHANNELS-1:0] seen;
      longint cycle;
      if (entry == null || entry.lost || !entry.expected.valid || !ready) begin
        return;
      end
      expected = '0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (entry.expected.user[NUM_LANES + lane]) begin
          expected[entry.lanemap[lane % NUM_CHANNELS]] = 1'b1;
        end
      end
      cycle = entry.drive_cycle + longint'(PARITY_LATENCY);
      seen = history[int'(cycle % longint'(HISTORY_DEPTH))];
      if (seen !== expected) begin
        tally.fail($sformatf("%s frame %0d (stim.txt:%0d) cycle %0d parity_chan_o expected %h seen %h",
                             directory, entry.frame_index, entry.line, cycle, expected, seen));
      end
    endfunction
  endclass

  // text parsing
  function automatic void split(string text, ref string tokens[$]);
    int start;
    tokens.delete();
    start = -1;
    for (int index = 0; index <= text.len(); index++) begin
      byte character;
      bit blank;
      character = (index < text.len()) ? text.getc(index) : 8'd32;
      blank = character == 8'd32 || character == 8'd9 || character == 8'd10 || character == 8'd13;
      if (blank && start >= 0) begin
        tokens.push_back(text.substr(start, index - 1));
        start = -1;
      end else if (!blank && start < 0) begin
        start = index;
      end
    end
  endfunction

  // +vectors, +capture and +watchdog of the replay testbenches
  function automatic void replay_plusargs(output string directory, output string capture_path,
                                          output int watchdog);
    if (!$value$plusargs("vectors=%s", directory)) begin
      $fatal(1, "missing +vectors=DIR");
    end
    if (!$value$plusargs("capture=%s", capture_path)) begin
      capture_path = "";
    end
    if (!$value$plusargs("watchdog=%d", watchdog)) begin
      watchdog = 100000;
    end
  endfunction

  // the lines of a file without comments and blank lines
  function automatic bit read_lines(string path, ref string lines[$]);
    int file;
    string line;
    file = $fopen(path, "r");
    if (file == 0) begin
      return 1'b0;
    end
    while ($fgets(line, file)) begin
      if (line.len() > 0 && line[line.len()-1] == "\n") begin
        line = line.substr(0, line.len() - 2);
      end
      if (line.len() == 0 || line[0] == "#") begin
        continue;
      end
      lines.push_back(line);
    end
    $fclose(file);
    return 1'b1;
  endfunction

  function automatic bit parse_hex(string text, int unsigned width, output logic [63:0] value);
    value = '0;
    if (text.len() == 0 || text.len() > 16) begin
      return 1'b0;
    end
    for (int index = 0; index < text.len(); index++) begin
      byte character;
      logic [3:0] digit;
      character = text.getc(index);
      if (character >= "0" && character <= "9") begin
        digit = 4'(int'(character) - int'("0"));
      end else if (character >= "a" && character <= "f") begin
        digit = 4'(int'(character) - int'("a") + 10);
      end else if (character >= "A" && character <= "F") begin
        digit = 4'(int'(character) - int'("A") + 10);
      end else begin
        return 1'b0;
      end
      value = {value[59:0], digit};
    end
    if (width < 64 && (value >> width) != 0) begin
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit parse_decimal(string text, output longint value);
    int start;
    bit negative;
    value = 0;
    negative = 1'b0;
    start = 0;
    if (text.len() > 0 && (text.getc(0) == "-" || text.getc(0) == "+")) begin
      negative = text.getc(0) == "-";
      start = 1;
    end
    if (text.len() <= start || text.len() > start + 18) begin
      return 1'b0;
    end
    for (int index = start; index < text.len(); index++) begin
      byte character;
      character = text.getc(index);
      if (character < "0" || character > "9") begin
        return 1'b0;
      end
      value = value * 10 + longint'(character) - longint'("0");
    end
    if (negative) begin
      value = -value;
    end
    return 1'b1;
  endfunction

  function automatic bit signed_fits(longint value, int unsigned width);
    longint limit;
    limit = longint'(1) << (width - 1);
    return value >= -limit && value < limit;
  endfunction

  class sco_vector_reader;
    string    directory;
    sco_tally tally;
    int       stim_file;
    int       expect_file;
    int       counters_file;
    int       stim_line;
    int       expect_line;
    int       counters_line;

    function new(string directory, sco_tally tally);
      this.directory = directory;
      this.tally = tally;
    endfunction

    function bit open();
      stim_file = $fopen({directory, "/stim.txt"}, "r");
      expect_file = $fopen({directory, "/expect.txt"}, "r");
      if (stim_file == 0) begin
        $display("ERROR cannot open %s/stim.txt", directory);
      end
      if (expect_file == 0) begin
        $display("ERROR cannot open %s/expect.txt", directory);
      end
      return stim_file != 0 && expect_file != 0;
    endfunction

    // a folder without counters.txt is not checked for the ingress counters
    function bit open_counters();
      counters_file = $fopen({directory, "/counters.txt"}, "r");
      return counters_file != 0;
    endfunction

    function void close();
      $fclose(stim_file);
      $fclose(expect_file);
      if (counters_file != 0) begin
        $fclose(counters_file);
      end
    endfunction

    function void bad_line(string file, int line, string reason);
      tally.fail($sformatf("%s %s:%0d: %s", directory, file, line, reason));
    endfunction

    // next command, or null at the end of the file
    function sco_command next_command();
      string text;
      string tokens[$];
      sco_command command;
      while ($fgets(text, stim_file) != 0) begin
        stim_line++;
        split(text, tokens);
        if (tokens.size() == 0 || tokens[0].getc(0) == "#") begin
          continue;
        end
        command = parse_line(tokens);
        if (command != null) begin
          return command;
        end
      end
      return null;
    endfunction

    // a reader of further line kinds extends this
    virtual function sco_command parse_line(string tokens[$]);
      return parse_command(tokens);
    endfunction

    function sco_command parse_command(string tokens[$]);
      sco_command command;
      logic [63:0] value [$];
      longint number;
      int count;
      string reason;
      command = new();
      command.line = stim_line;
      count = tokens.size() - 1;
      reason = "";
      value.delete();
      case (tokens[0])
        "frame": begin
          command.kind = COMMAND_FRAME;
          if (count != 3 + NUM_LANES || !hex_fields(tokens, 1, 2, 1, value)
              || !hex_fields(tokens, 3, 1, NUM_LANES, value)
              || !hex_fields(tokens, 4, NUM_LANES, CODE_WIDTH, value)) begin
            reason = "bad frame line";
          end else begin
            command.frame.valid = value[0][0];
            command.frame.token = value[1][0];
            command.frame.overrange = value[2][NUM_LANES-1:0];
            for (int lane = 0; lane < NUM_LANES; lane++) begin
              command.frame.code[lane] = code_t'(value[3 + lane]);
            end
          end
        end
        "gen": begin
          command.kind = COMMAND_GEN;
          if (count != 5 * NUM_CHANNELS + 5 || !parse_generation(tokens, command.generation)) begin
            reason = "bad gen line";
          end
        end
        "twrite": begin
          command.kind = COMMAND_TWRITE;
          if ((count != 4 && count != 5) || !hex_fields(tokens, 1, 1, 2, value)
              || !hex_fields(tokens, 2, 1, PAIR_W, value)
              || !hex_fields(tokens, 3, 2, ENTRY_W, value)
              || (count == 5 && !hex_fields(tokens, 5, 1, 1, value))) begin
            reason = "bad twrite line";
          end else begin
            command.writer = writer_e'(value[0][1:0]);
            command.pair = pair_t'(value[1]);
            command.data[0] = entry_t'(value[2]);
            command.data[1] = entry_t'(value[3]);
            command.has_expected = count == 5;
            command.refused = count == 5 && value[4][0];
          end
        end
        "tread": begin
          command.kind = COMMAND_TREAD;
          if ((count != 2 && count != 4) || !hex_fields(tokens, 1, 1, COPY_W, value)
              || !hex_fields(tokens, 2, 1, PAIR_W, value)
              || (count == 4 && !hex_fields(tokens, 3, 2, ENTRY_W, value))) begin
            reason = "bad tread line";
          end else begin
            command.copy = copy_t'(value[0]);
            command.pair = pair_t'(value[1]);
            command.has_expected = count == 4;
            if (count == 4) begin
              command.data[0] = entry_t'(value[2]);
              command.data[1] = entry_t'(value[3]);
            end
          end
        end
        "tclear": begin
          command.kind = COMMAND_TCLEAR;
          if (count != 0) begin
            reason = "bad tclear line";
          end
        end
        "tverify": begin
          command.kind = COMMAND_TVERIFY;
          if (count > 1 || (count == 1 && !hex_fields(tokens, 1, 1, 3, value))) begin
            reason = "bad tverify line";
          end else begin
            command.has_expected = count == 1;
            if (count == 1) begin
              command.result = verify_e'(value[0][2:0]);
            end
          end
        end
        "tlock": begin
          command.kind = COMMAND_TLOCK;
          if (count != 1 || !hex_fields(tokens, 1, 1, 1, value)) begin
            reason = "bad tlock line";
          end else begin
            command.level = value[0][0];
          end
        end
        "flip": begin
          command.kind = COMMAND_FLIP;
          if (count != 3 || !hex_fields(tokens, 1, 1, TABLE_W, value)
              || !hex_fields(tokens, 2, 1, CODE_WIDTH, value)
              || !hex_fields(tokens, 3, 1, 4, value)
              || value[0] >= 64'(NUM_TABLES) || value[2] >= 64'(ENTRY_W)) begin
            reason = "bad flip line";
          end else begin
            command.table_index = int'(value[0]);
            command.entry = int'(value[1]);
            command.bit_index = int'(value[2]);
          end
        end
        "ready": begin
          command.kind = COMMAND_READY;
          if (count != 1 || !hex_fields(tokens, 1, 1, 1, value)) begin
            reason = "bad ready line";
          end else begin
            command.level = value[0][0];
          end
        end
        "reset": begin
          command.kind = COMMAND_RESET;
          if (count != 1 || !parse_decimal(tokens[1], number) || number < 1 || number > 1000000) begin
            reason = "bad reset line";
          end else begin
            command.cycles = int'(number);
          end
        end
        "stuck": begin
          command.kind = COMMAND_STUCK;
          if (count != 1 || !parse_decimal(tokens[1], number) || number < 0
              || number >= (longint'(1) << RUN_W)) begin
            reason = "bad stuck line";
          end else begin
            command.threshold = RUN_W'(number);
          end
        end
        "oclear": begin
          command.kind = COMMAND_OCLEAR;
          if (count != 0) begin
            reason = "bad oclear line";
          end
        end
        "exclude": begin
          command.kind = COMMAND_EXCLUDE;
          if (count != 1 || !hex_fields(tokens, 1, 1, NUM_CHANNELS, value)) begin
            reason = "bad exclude line";
          end else begin
            command.excluded = value[0][NUM_CHANNELS-1:0];
          end
        end
        "apb": begin
          command.kind = COMMAND_APB;
          if (count != 4 || !hex_fields(tokens, 1, 1, 1, value)
              || !hex_fields(tokens, 2, 1, APB_ADDR_W, value)
              || !hex_fields(tokens, 3, 1, APB_DATA_W, value)
              || !hex_fields(tokens, 4, 1, 1, value)) begin
            reason = "bad apb line";
          end else begin
            command.write = value[0][0];
            command.address = value[1][APB_ADDR_W-1:0];
            command.apb_data = value[2][APB_DATA_W-1:0];
            command.error = value[3][0];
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

    // appends count hex fields starting at token first, each at most width bits
    function bit hex_fields(string tokens[$], int first, int count, int unsigned width,
                            ref logic [63:0] value[$]);
      logic [63:0] field;
      for (int index = first; index < first + count; index++) begin
        if (index >= tokens.size() || !parse_hex(tokens[index], width, field)) begin
          return 1'b0;
        end
        value.push_back(field);
      end
      return 1'b1;
    endfunction

    function bit parse_generation(string tokens[$], output generation_t generation);
      logic [63:0] value[$];
      longint number;
      int position;
      generation = generation_reset();
      if (!hex_fields(tokens, 1, NUM_CHANNELS, CHAN_W, value)
          || !hex_fields(tokens, 1 + NUM_CHANNELS, NUM_CHANNELS, SET_W, value)
          || !hex_fields(tokens, 1 + 2 * NUM_CHANNELS, 1, SET_W, value)
          || !hex_fields(tokens, 2 + 2 * NUM_CHANNELS, 1, NUM_SETS, value)) begin
        return 1'b0;
      end
      for (int slot = 0; slot < NUM_CHANNELS; slot++) begin
        generation.lanemap[slot] = chan_t'(value[slot]);
        generation.tblmap.set_of[slot] = set_t'(value[NUM_CHANNELS + slot]);
      end
      generation.tblmap.spare = set_t'(value[2 * NUM_CHANNELS]);
      generation.tblmap.valid = value[2 * NUM_CHANNELS + 1][NUM_SETS-1:0];
      position = 3 + 2 * NUM_CHANNELS;
      for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
        if (!parse_decimal(tokens[position], number) || !signed_fits(number, FINE_W)) begin
          return 1'b0;
        end
        generation.coef[chan].offset = fine_t'(number);
        if (!parse_decimal(tokens[position + 1], number) || number < 0
            || number >= (longint'(1) << GAIN_W)) begin
          return 1'b0;
        end
        generation.coef[chan].gain = gain_t'(number);
        if (!parse_decimal(tokens[position + 2], number) || !signed_fits(number, SKEW_W)) begin
          return 1'b0;
        end
        generation.coef[chan].skew = skew_t'(number);
        position += 3;
      end
      if (!hex_fields(tokens, position, 3, 1, value)) begin
        return 1'b0;
      end
      generation.bypass.lut = value[value.size() - 3][0];
      generation.bypass.ogain = value[value.size() - 2][0];
      generation.bypass.skew = value[value.size() - 1][0];
      return 1'b1;
    endfunction

    // next expect.txt line, 0 at the end of the file
    function bit next_expect(output beat_t beat);
      string text;
      string tokens[$];
      logic [63:0] field;
      beat = '0;
      while ($fgets(text, expect_file) != 0) begin
        expect_line++;
        split(text, tokens);
        if (tokens.size() == 0 || tokens[0].getc(0) == "#") begin
          continue;
        end
        if (tokens.size() != 2 + NUM_LANES || !parse_hex(tokens[0], 1, field)) begin
          bad_line("expect.txt", expect_line, "bad expect line");
          return 1'b1;
        end
        beat.valid = field[0];
        if (!parse_hex(tokens[1], TUSER_W, field)) begin
          bad_line("expect.txt", expect_line, "bad TUSER field");
          return 1'b1;
        end
        beat.user = field[TUSER_W-1:0];
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          if (!parse_hex(tokens[2 + lane], SAMPLE_W, field)) begin
            bad_line("expect.txt", expect_line, "bad sample field");
            return 1'b1;
          end
          beat.data[lane*SAMPLE_W+:SAMPLE_W] = field[SAMPLE_W-1:0];
        end
        return 1'b1;
      end
      return 1'b0;
    endfunction

    // next counters.txt line, 0 at the end of the file
    function bit next_counters(output counters_t counters);
      string text;
      string tokens[$];
      logic [63:0] field;
      counters = '0;
      while ($fgets(text, counters_file) != 0) begin
        counters_line++;
        split(text, tokens);
        if (tokens.size() == 0 || tokens[0].getc(0) == "#") begin
          continue;
        end
        if (tokens.size() != 1 + NUM_LANES || !parse_hex(tokens[0], NUM_LANES, field)) begin
          bad_line("counters.txt", counters_line, "bad counters line");
          return 1'b1;
        end
        counters.stuck = field[NUM_LANES-1:0];
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          if (!parse_hex(tokens[1 + lane], COUNT_W, field)) begin
            bad_line("counters.txt", counters_line, "bad count field");
            return 1'b1;
          end
          counters.count[lane] = field[COUNT_W-1:0];
        end
        return 1'b1;
      end
      return 1'b0;
    endfunction
  endclass

  class sco_capture_writer;
    int file;

    function bit open(string path);
      file = $fopen(path, "w");
      return file != 0;
    endfunction

    function void write(beat_t beat);
      string text;
      if (file == 0) begin
        return;
      end
      text = $sformatf("%0d %h", beat.valid, beat.user);
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        text = {text, $sformatf(" %h", beat.data[lane*SAMPLE_W+:SAMPLE_W])};
      end
      $fdisplay(file, "%s", text);
    endfunction

    function void close();
      if (file != 0) begin
        $fclose(file);
      end
    endfunction
  endclass

  // compares TVALID, TUSER and TDATA with expect.txt at the model's latency
  class sco_stream_checker;
    string             directory;
    sco_tally          tally;
    sco_capture_writer capture;
    sco_expected_frame due[$];
    int                compared;
    int                first_frames;
    int unsigned       latency;

    function new(string directory, sco_tally tally, sco_capture_writer capture);
      this.directory = directory;
      this.tally = tally;
      this.capture = capture;

      // the expected latency is the model's, so a latency that changes in the package and the
      // RTL together still fails
      if (!$value$plusargs("latency=%d", latency)) begin
        tally.fail($sformatf("%s: no +latency=N from the model, checked at %0d", directory,
                             DATAPATH_LATENCY));
        latency = DATAPATH_LATENCY;
      end
      if (latency > LATENCY_LIMIT) begin
        tally.fail($sformatf("%s: the model's latency %0d exceeds the limit of %0d cycles",
                             directory, latency, LATENCY_LIMIT));
      end
      if (latency != DATAPATH_LATENCY) begin
        tally.fail($sformatf("%s: DATAPATH_LATENCY %0d differs from the model's latency %0d",
                             directory, DATAPATH_LATENCY, latency));
      end
    endfunction

    function void push(sco_expected_frame entry);
      entry.due_cycle = entry.drive_cycle + longint'(latency);
      due.push_back(entry);
    endfunction

    // every frame in flight when a reset begins is lost
    function void reset_began();
      foreach (due[index]) begin
        due[index].lost = 1'b1;
      end
    endfunction

    function bit idle();
      return due.size() == 0;
    endfunction

    function string where(sco_expected_frame entry, longint cycle);
      return $sformatf("%s frame %0d (stim.txt:%0d) cycle %0d", directory, entry.frame_index,
                       entry.line, cycle);
    endfunction

    // checks one output cycle and returns the frame line due in it, if any
    // the reset cycle itself is not checked because TVALID may fall one cycle late
    function sco_expected_frame sample(longint cycle, beat_t seen, logic ready, bit has_overrun,
                                       logic overrun, bit skip);
      sco_expected_frame entry;
      logic expected_valid;
      logic expected_overrun;
      bit ok;
      entry = null;
      if (due.size() > 0 && due[0].due_cycle == cycle) begin
        entry = due.pop_front();
        capture.write(seen);
      end
      if (skip) begin
        return entry;
      end

      // idle cycle
      if (entry == null) begin
        if (seen.valid !== 1'b0 || seen.user !== '0 || seen.data !== '0) begin
          tally.fail($sformatf("%s cycle %0d no frame due: TVALID %b TUSER %h", directory, cycle,
                               seen.valid, seen.user));
        end
        if (has_overrun && overrun !== 1'b0) begin
          tally.fail($sformatf("%s cycle %0d no frame due: overrun %b", directory, cycle, overrun));
        end
        return entry;
      end

      // frame line due
      ok = 1'b1;
      if (entry.lost && entry.expected.valid) begin
        tally.report($sformatf("%s: expect.txt has TVALID 1 for a frame lost to reset",
                               where(entry, cycle)));
        ok = 1'b0;
      end
      expected_valid = entry.expected.valid && !entry.lost;
      expected_overrun = expected_valid && !ready;
      if (seen.valid !== expected_valid) begin
        tally.report($sformatf("%s lane tvalid expected %b seen %b", where(entry, cycle),
                               expected_valid, seen.valid));
        ok = 1'b0;
      end
      if (has_overrun && overrun !== expected_overrun) begin
        tally.report($sformatf("%s lane overrun expected %b seen %b", where(entry, cycle),
                               expected_overrun, overrun));
        ok = 1'b0;
      end
      if (!expected_overrun) begin
        beat_t expected;
        expected = expected_valid ? entry.expected : '0;
        if (seen.user !== expected.user) begin
          tally.report($sformatf("%s lane tuser expected %h seen %h", where(entry, cycle),
                                 expected.user, seen.user));
          ok = 1'b0;
        end
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          if (seen.data[lane*SAMPLE_W+:SAMPLE_W] !== expected.data[lane*SAMPLE_W+:SAMPLE_W]) begin
            tally.report($sformatf("%s lane %0d expected %h seen %h", where(entry, cycle), lane,
                                   expected.data[lane*SAMPLE_W+:SAMPLE_W],
                                   seen.data[lane*SAMPLE_W+:SAMPLE_W]));
            ok = 1'b0;
          end
        end
      end
      compared++;
      if (ok && entry.first_after_reset && expected_valid) begin
        first_frames++;
      end
      tally.record(ok);
      return entry;
    endfunction
  endclass

  // stuck_o and overrange_count_o two cycles after each frame line
  class sco_counter_checker;
    typedef struct {
      longint    cycle;
      int        frame_index;
      int        line;
      counters_t expected;
    } due_t;

    string     directory;
    sco_tally  tally;
    bit        enabled;
    due_t      due[$];
    counters_t held;
    int        compared;

    function new(string directory, sco_tally tally);
      this.directory = directory;
      this.tally = tally;
      held = '0;
    endfunction

    function void push(sco_expected_frame entry, counters_t expected);
      due_t item;
      item.cycle = entry.drive_cycle + longint'(INGRESS_LATENCY);
      item.frame_index = entry.frame_index;
      item.line = entry.line;
      item.expected = expected;
      due.push_back(item);
    endfunction

    function bit idle();
      return due.size() == 0;
    endfunction

    // a cycle without a line due follows a reset or the end of the stimulus, and in both the
    // counters keep the values of the last line, which are zero after a reset
    function void sample(longint cycle, logic [NUM_LANES-1:0] stuck,
                         logic [NUM_LANES-1:0][COUNT_W-1:0] count);
      due_t item;
      counters_t expected;
      string where;
      bit ok;
      if (!enabled) begin
        return;
      end
      expected = held;
      where = $sformatf("%s cycle %0d (no frame line due)", directory, cycle);
      if (due.size() > 0 && due[0].cycle == cycle) begin
        item = due.pop_front();
        expected = item.expected;
        held = item.expected;
        where = $sformatf("%s frame %0d (stim.txt:%0d) cycle %0d", directory, item.frame_index,
                          item.line, cycle);
      end
      ok = 1'b1;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (stuck[lane] !== expected.stuck[lane]) begin
          tally.report($sformatf("%s lane %0d stuck_o expected %b seen %b", where, lane,
                                 expected.stuck[lane], stuck[lane]));
          ok = 1'b0;
        end
        if (count[lane] !== expected.count[lane]) begin
          tally.report($sformatf("%s lane %0d overrange_count_o expected %h seen %h", where, lane,
                                 expected.count[lane], count[lane]));
          ok = 1'b0;
        end
      end
      compared++;
      tally.record(ok);
    endfunction
  endclass

  class sco_apb_access;
    logic                  write;
    logic [APB_ADDR_W-1:0] address;
    logic [APB_DATA_W-1:0] data;
    logic                  error;
    int                    line;
    bit                    first_after_reset;
  endclass

  // APB4 master, one access at a time, back to back when queued
  class sco_apb_master;
    typedef enum {
      PHASE_IDLE,
      PHASE_SETUP,
      PHASE_ACCESS
    } phase_e;

    string         directory;
    sco_tally      tally;
    sco_apb_access queue[$];
    sco_apb_access current;
    phase_e        phase;
    int            wait_cycles;
    int            max_wait;
    int            completed;
    int            first_accesses;

    function new(string directory, sco_tally tally, int max_wait);
      this.directory = directory;
      this.tally = tally;
      this.max_wait = max_wait;
      phase = PHASE_IDLE;
    endfunction

    function void push(sco_command command);
      sco_apb_access access;
      access = new();
      access.write = command.write;
      access.address = command.address;
      access.data = command.apb_data;
      access.error = command.error;
      access.line = command.line;
      queue.push_back(access);
    endfunction

    function bit idle();
      return phase == PHASE_IDLE && queue.size() == 0;
    endfunction

    // a reset drops the access on the bus, queued ones start after it
    function void abort();
      current = null;
      phase = PHASE_IDLE;
    endfunction

    function apb_req_t drive(bit enable, bit first_after_reset);
      apb_req_t request;
      request = '0;
      if (!enable) begin
        abort();
        return request;
      end
      if (phase == PHASE_IDLE && queue.size() > 0) begin
        current = queue.pop_front();
        current.first_after_reset = first_after_reset;
        phase = PHASE_SETUP;
        wait_cycles = 0;
      end
      if (phase != PHASE_IDLE) begin
        request.psel = 1'b1;
        request.penable = phase == PHASE_ACCESS;
        request.pwrite = current.write;
        request.paddr = current.address;
        request.pwdata = current.write ? current.data : '0;
        request.pstrb = current.write ? '1 : '0;
        request.pprot = 3'b000;
      end
      return request;
    endfunction

    function string where();
      string kind;
      kind = current.write ? "write" : "read";
      return $sformatf("%s apb (stim.txt:%0d) %s %h", directory, current.line, kind,
                       current.address);
    endfunction

    function void sample(apb_rsp_t response);
      bit ok;
      case (phase)
        PHASE_SETUP: begin
          phase = PHASE_ACCESS;
        end
        PHASE_ACCESS: begin
          if (response.pready === 1'b1) begin
            ok = 1'b1;
            if (wait_cycles > max_wait) begin
              tally.report($sformatf("%s completed after %0d wait states, at most %0d", where(),
                                     wait_cycles, max_wait));
              ok = 1'b0;
            end
            if (response.pslverr !== current.error) begin
              tally.report($sformatf("%s pslverr expected %b seen %b", where(), current.error,
                                     response.pslverr));
              ok = 1'b0;
            end
            if (!current.write && response.prdata !== current.data) begin
              tally.report($sformatf("%s prdata expected %h seen %h", where(), current.data,
                                     response.prdata));
              ok = 1'b0;
            end
            tally.record(ok);
            completed++;
            if (ok && current.first_after_reset) begin
              first_accesses++;
            end
            abort();
          end else if (response.pready !== 1'b0) begin
            tally.fail($sformatf("%s pready %b", where(), response.pready));
            abort();
          end else if (wait_cycles == max_wait + APB_TIMEOUT) begin
            tally.fail($sformatf("%s no pready after %0d cycles", where(), wait_cycles));
            abort();
          end else begin
            wait_cycles++;
          end
        end
        default: begin
        end
      endcase
    endfunction
  endclass

  // the strobe, early PENABLE and wait bounds of apb.txt, and PRDATA and PSLVERR kept at zero
  // outside the cycle that completes an access
  class sco_apb_extras;
    string         directory;
    sco_tally      tally;
    bit            present;
    apb_extra_t    lines[$];
    apb_extra_t    current;
    sco_apb_access started;
    int            waits;

    function new(string directory, sco_tally tally);
      this.directory = directory;
      this.tally = tally;
    endfunction

    function bit read();
      string text[$];
      string tokens[$];
      apb_extra_t extra;
      int strobe;
      int mask;
      int early;
      int data;
      int error;
      present = read_lines({directory, "/apb.txt"}, text);
      foreach (text[index]) begin
        split(text[index], tokens);
        if (tokens.size() < 5 || tokens.size() > 5 + MAX_HYPOTHESES
            || $sscanf(text[index], "%h %h %d %d %d", strobe, mask, extra.min_wait,
                       extra.max_wait, early) != 5) begin
          $fatal(1, "bad apb.txt line %0d", index);
        end
        extra.strobe = strobe[APB_DATA_W/8-1:0];
        extra.mask = mask;
        extra.early = early != 0;
        extra.count = tokens.size() - 5;
        for (int hypothesis = 0; hypothesis < extra.count; hypothesis++) begin
          if ($sscanf(tokens[5 + hypothesis], "%h/%h/%d", data, mask, error) != 3) begin
            $fatal(1, "bad apb.txt line %0d", index);
          end
          extra.data[hypothesis] = data;
          extra.data_mask[hypothesis] = mask;
          extra.error[hypothesis] = error[0];
        end
        lines.push_back(extra);
      end
      return present;
    endfunction

    // the next line belongs to the next access the master starts
    function apb_req_t drive(sco_apb_master apb, apb_req_t request);
      if (!present) begin
        return request;
      end
      if (apb.current != null && apb.current != started) begin
        started = apb.current;
        waits = 0;
        if (lines.size() == 0) begin
          tally.fail($sformatf("%s apb.txt ends before %s", directory, apb.where()));
          current.strobe = '1;
          current.mask = '1;
          current.min_wait = 0;
          current.max_wait = 0;
          current.early = 1'b0;
          current.count = 0;
        end else begin
          current = lines.pop_front();
        end
      end
      if (request.psel) begin
        request.pstrb = current.strobe;
        if (current.early) begin
          request.penable = 1'b1;
        end
      end
      return request;
    endfunction

    // the response as the master judges it, with the bits outside the read mask taken as
    // expected
    function apb_rsp_t sample(sco_apb_master apb, apb_rsp_t response, bit in_reset,
                              longint cycle);
      bit completing;
      bit reading;
      completing = apb.phase == sco_apb_master::PHASE_ACCESS && response.pready === 1'b1;
      reading = completing && !apb.current.write;
      if (!in_reset) begin
        if (!reading && response.prdata !== '0) begin
          tally.fail($sformatf("%s cycle %0d prdata %h outside a completing read", directory,
                               cycle, response.prdata));
        end
        if (!completing && response.pslverr !== 1'b0) begin
          tally.fail($sformatf("%s cycle %0d pslverr %b outside a completing access", directory,
                               cycle, response.pslverr));
        end
      end
      if (!present || apb.phase != sco_apb_master::PHASE_ACCESS) begin
        return response;
      end
      if (!completing) begin
        waits++;
        return response;
      end
      if (waits < current.min_wait || waits > current.max_wait) begin
        tally.fail($sformatf("%s cycle %0d %s completed after %0d wait states, expected %0d to %0d",
                             directory, cycle, apb.where(), waits, current.min_wait,
                             current.max_wait));
      end
      if (reading && current.count == 0) begin
        response.prdata = (response.prdata & current.mask) | (apb.current.data & ~current.mask);
      end
      return response;
    endfunction

    // the hypotheses that allow a completed access
    function logic [MAX_HYPOTHESES-1:0] allowed(apb_rsp_t response, bit reading);
      logic [MAX_HYPOTHESES-1:0] result;
      result = '0;
      for (int hypothesis = 0; hypothesis < current.count; hypothesis++) begin
        result[hypothesis] = response.pslverr === current.error[hypothesis]
            && (!reading || (response.prdata & current.data_mask[hypothesis])
                === (current.data[hypothesis] & current.data_mask[hypothesis]));
      end
      return result;
    endfunction

    function void finish();
      if (present && lines.size() != 0) begin
        tally.fail($sformatf("%s %0d apb.txt lines left over", directory, lines.size()));
      end
    endfunction
  endclass

  // spare set port: requests and verify starts in stim order, each held until the port is ready
  class sco_spare_driver;
    typedef struct {
      longint     cycle;
      sco_command command;
    } timed_t;

    string      directory;
    sco_tally   tally;
    sco_command queue[$];
    sco_command presented;
    timed_t     reads[$];
    timed_t     refusals[$];
    timed_t     passes[$];
    longint     verified_cycle;
    logic       verified_expected;
    longint     disturbed_cycle;

    function new(string directory, sco_tally tally);
      this.directory = directory;
      this.tally = tally;
      verified_cycle = -1;
      disturbed_cycle = -1;
    endfunction

    function void push(sco_command command);
      queue.push_back(command);
    endfunction

    function bit idle();
      return queue.size() == 0 && reads.size() == 0 && refusals.size() == 0
          && passes.size() == 0 && verified_cycle < 0;
    endfunction

    // a clear, a token or an accepted write may change the verified bit
    function void disturb(longint cycle);
      disturbed_cycle = cycle;
    endfunction

    function void abort();
      presented = null;
      reads.delete();
      refusals.delete();
      passes.delete();
      verified_cycle = -1;
    endfunction

    function void drive(bit enable, output tbl_req_t request, output logic verify_start);
      request = '0;
      verify_start = 1'b0;
      presented = null;
      if (!enable || queue.size() == 0) begin
        return;
      end
      presented = queue[0];
      case (presented.kind)
        COMMAND_TWRITE: begin
          request.valid = 1'b1;
          request.write = 1'b1;
          request.writer = presented.writer;
          request.pair = presented.pair;
          request.data = presented.data;
        end
        COMMAND_TREAD: begin
          request.valid = 1'b1;
          request.copy = presented.copy;
          request.pair = presented.pair;
        end
        default: begin
          verify_start = 1'b1;
        end
      endcase
    endfunction

    function string where(sco_command command, longint cycle);
      return $sformatf("%s stim.txt:%0d cycle %0d", directory, command.line, cycle);
    endfunction

    // the reset cycle itself is skipped, as for the stream
    function void sample(longint cycle, logic ready, tbl_rsp_t response, logic refused,
                         spare_status_t status, logic lock, bit skip);
      timed_t item;
      if (skip) begin
        return;
      end

      // request taken
      if (presented != null && ready === 1'b1) begin
        void'(queue.pop_front());
        item.cycle = cycle;
        item.command = presented;
        case (presented.kind)
          COMMAND_TWRITE: begin
            if (presented.has_expected ? presented.refused : lock === 1'b1) begin
              refusals.push_back(item);
            end else begin
              disturb(cycle);
            end
          end
          COMMAND_TREAD: begin
            item.cycle = cycle + longint'(READ_LATENCY);
            reads.push_back(item);
          end
          default: begin
            passes.push_back(item);
          end
        endcase
      end

      // read data
      if (reads.size() > 0 && reads[0].cycle == cycle) begin
        bit ok;
        item = reads.pop_front();
        ok = response.valid === 1'b1;
        if (!ok) begin
          tally.report($sformatf("%s tread rsp.valid expected 1 seen %b",
                                 where(item.command, cycle), response.valid));
        end else if (item.command.has_expected && response.data !== item.command.data) begin
          tally.report($sformatf("%s tread copy %0d pair %h expected %h %h seen %h %h",
                                 where(item.command, cycle), item.command.copy, item.command.pair,
                                 item.command.data[0], item.command.data[1], response.data[0],
                                 response.data[1]));
          ok = 1'b0;
        end
        tally.record(ok);
      end else if (response.valid !== 1'b0) begin
        tally.fail($sformatf("%s cycle %0d tbl_rsp_o.valid %b with no read due", directory, cycle,
                             response.valid));
      end

      // refused writes
      if (refusals.size() > 0 && refusals[0].cycle + longint'(REFUSED_WINDOW) < cycle) begin
        item = refusals.pop_front();
        tally.fail($sformatf("%s twrite while locked, no tbl_refused_o within %0d cycles",
                             where(item.command, cycle), REFUSED_WINDOW));
      end
      if (refused === 1'b1) begin
        if (refusals.size() > 0) begin
          void'(refusals.pop_front());
          tally.record(1'b1);
        end else begin
          tally.fail($sformatf("%s cycle %0d tbl_refused_o with no refused write", directory,
                               cycle));
        end
      end else if (refused !== 1'b0) begin
        tally.fail($sformatf("%s cycle %0d tbl_refused_o %b", directory, cycle, refused));
      end

      // verified bit, one cycle after done
      if (verified_cycle == cycle) begin
        if (disturbed_cycle < cycle - 1) begin
          if (status.verified !== verified_expected) begin
            tally.fail($sformatf("%s cycle %0d spare verified expected %b seen %b", directory,
                                 cycle, verified_expected, status.verified));
          end
        end
        verified_cycle = -1;
      end

      // verify pass end
      if (status.done === 1'b1) begin
        if (passes.size() > 0) begin
          bit ok;
          verify_e result;
          item = passes.pop_front();
          ok = 1'b1;
          result = status.result;
          if (item.command.has_expected) begin
            if (status.result !== item.command.result) begin
              result = status.result;
              tally.report($sformatf("%s tverify result expected %s seen %s",
                                     where(item.command, cycle), item.command.result.name(),
                                     result.name()));
              ok = 1'b0;
            end
            result = item.command.result;
          end
          tally.record(ok);
          verified_cycle = cycle + 1;
          verified_expected = result == VERIFY_PASS;
        end else begin
          tally.fail($sformatf("%s cycle %0d spare done with no verify pass", directory, cycle));
        end
      end else if (status.done !== 1'b0) begin
        tally.fail($sformatf("%s cycle %0d spare done %b", directory, cycle, status.done));
      end
      if (passes.size() > 0 && passes[0].cycle + longint'(VERIFY_LIMIT) < cycle) begin
        item = passes.pop_front();
        tally.fail($sformatf("%s tverify no done within %0d cycles", where(item.command, cycle),
                             VERIFY_LIMIT));
      end
    endfunction
  endclass

  // stimulus sequencing of the replay testbenches, one call of plan() per cycle
  class sco_replay_bench;
    string              directory;
    sco_tally           tally;
    sco_vector_reader   reader;
    sco_capture_writer  capture;
    sco_stream_checker  stream;
    sco_spare_driver    spare;
    sco_counter_checker counters;

    // state of the current cycle
    longint            cycle;
    logic              rst_n;
    frame_t            frame;
    bit                in_reset;
    bit                reset_start;
    bit                first_after_reset;
    logic              ready;
    logic              clear;
    logic              overrange_clear;
    lanemap_t          lanemap;
    sco_command        flips[$];
    sco_expected_frame entry;

    int                reset_remaining;
    int                sync_remaining;
    bit                next_is_first;
    bit                stim_done;
    longint            progress_cycle;
    int                frames;
    int                resets;

    // the reader is made by the subclass, which knows its line kinds
    function new(string directory);
      this.directory = directory;
      tally = new();
      capture = new();
      stream = new(directory, tally, capture);
      spare = new(directory, tally);
      counters = new(directory, tally);
      cycle = -1;
      ready = 1'b1;
      clear = 1'b0;
      overrange_clear = 1'b0;
      lanemap = lanemap_identity();
    endfunction

    virtual function bit open(string capture_path);
      if (capture_path != "" && !capture.open(capture_path)) begin
        $display("ERROR cannot write %s", capture_path);
        return 1'b0;
      end
      return reader.open();
    endfunction

    virtual function void begin_reset(int cycles);
      reset_remaining = cycles;
      reset_start = 1'b1;
      stream.reset_began();
      spare.abort();
      lanemap = lanemap_identity();
    endfunction

    virtual function bit allowed(sco_command command);
      return 1'b1;
    endfunction

    // reads stim.txt up to the next frame or reset line and sets this cycle's inputs
    virtual function void plan();
      sco_command command;
      cycle++;
      reset_start = 1'b0;
      frame = '0;
      clear = 1'b0;
      overrange_clear = 1'b0;
      flips.delete();
      entry = null;
      first_after_reset = 1'b0;
      if (cycle == 0) begin
        begin_reset(POWER_ON_CYCLES);
      end
      if (reset_remaining == 0 && sync_remaining == 0) begin
        while (!stim_done) begin
          command = reader.next_command();
          if (command == null) begin
            stim_done = 1'b1;
            break;
          end
          progress_cycle = cycle;
          if (!allowed(command)) begin
            continue;
          end
          if (command.kind == COMMAND_RESET) begin
            begin_reset(command.cycles);
            break;
          end
          if (command.kind == COMMAND_FRAME) begin
            add_frame(command);
            break;
          end
          apply(command);
        end
      end

      // reset and synchronizer cycles
      if (reset_remaining > 0) begin
        rst_n = 1'b0;
        in_reset = 1'b1;
        progress_cycle = cycle;
        reset_remaining--;
        if (reset_remaining == 0) begin
          sync_remaining = SYNC_CYCLES;
          resets++;
        end
      end else if (sync_remaining > 0) begin
        rst_n = 1'b1;
        in_reset = 1'b1;
        progress_cycle = cycle;
        sync_remaining--;
        next_is_first = sync_remaining == 0;
      end else begin
        rst_n = 1'b1;
        in_reset = 1'b0;
        first_after_reset = next_is_first;
        next_is_first = 1'b0;
        if (entry != null) begin
          entry.first_after_reset = first_after_reset;
        end
      end
    endfunction

    virtual function void add_frame(sco_command command);
      beat_t expected;
      counters_t expected_counters;
      frame = command.frame;
      entry = new();
      entry.drive_cycle = cycle;
      entry.frame_index = frames;
      entry.line = command.line;
      entry.frame = frame;
      entry.lanemap = lanemap;
      if (!reader.next_expect(expected)) begin
        tally.fail($sformatf("%s expect.txt ends before frame %0d (stim.txt:%0d)", directory, frames,
                             command.line));
        expected = '0;
      end
      entry.expected = expected;
      stream.push(entry);
      if (counters.enabled) begin
        if (!reader.next_counters(expected_counters)) begin
          tally.fail($sformatf("%s counters.txt ends before frame %0d (stim.txt:%0d)", directory,
                               frames, command.line));
          expected_counters = '0;
        end
        counters.push(entry, expected_counters);
      end
      frames++;
    endfunction

    // lines that every replay testbench takes
    virtual function void apply(sco_command command);
      case (command.kind)
        COMMAND_TWRITE, COMMAND_TREAD, COMMAND_TVERIFY: begin
          spare.push(command);
        end
        COMMAND_TCLEAR: begin
          clear = 1'b1;
          spare.disturb(cycle);
        end
        COMMAND_FLIP: begin
          flips.push_back(command);
        end
        COMMAND_READY: begin
          ready = command.level;
        end
        COMMAND_OCLEAR: begin
          overrange_clear = 1'b1;
        end
        default: begin
        end
      endcase
    endfunction

    // transfers are presented only while the internal reset is released
    function bit port_enable();
      return !in_reset;
    endfunction

    virtual function bit finished();
      return stim_done && reset_remaining == 0 && sync_remaining == 0 && stream.idle()
          && spare.idle() && counters.idle();
    endfunction

    function bit stalled(int unsigned limit);
      return cycle - progress_cycle > longint'(limit);
    endfunction

    // end of the run, with a failure when the watchdog expires first
    function bit stop(int watchdog);
      if (finished()) begin
        return 1'b1;
      end
      if (stalled(watchdog)) begin
        $display("FAIL %s watchdog expired after %0d cycles without progress", directory,
                 watchdog);
        tally.record(1'b0);
        return 1'b1;
      end
      return 1'b0;
    endfunction

    // the counters may hold any value until the first edge of the power-on reset
    function void sample_counters(logic [NUM_LANES-1:0] stuck,
                                  logic [NUM_LANES-1:0][COUNT_W-1:0] count);
      if (cycle > 0) begin
        counters.sample(cycle, stuck, count);
      end
    endfunction

    // lines left in expect.txt or counters.txt fail
    function void close_vectors();
      beat_t unused;
      counters_t unused_counters;
      if (reader.next_expect(unused)) begin
        tally.fail($sformatf("%s expect.txt has more lines than stim.txt has frames", directory));
      end
      if (counters.enabled && reader.next_counters(unused_counters)) begin
        tally.fail($sformatf("%s counters.txt has more lines than stim.txt has frames", directory));
      end
      reader.close();
      capture.close();
    endfunction
  endclass

  // the lines of tb_top and tb_datapath
  class sco_bench extends sco_replay_bench;
    bit                      datapath;
    sco_apb_master           apb;
    logic                    lock;
    logic [RUN_W-1:0]        threshold;
    logic [NUM_CHANNELS-1:0] excluded;
    generation_t             pending;

    function new(string directory, bit datapath, int apb_max_wait);
      super.new(directory);
      this.datapath = datapath;
      reader = new(directory, tally);
      apb = new(directory, tally, apb_max_wait);
      lock = 1'b0;
      threshold = '0;
      excluded = '0;
      pending = generation_reset();
    endfunction

    virtual function bit open(string capture_path);
      if (!super.open(capture_path)) begin
        return 1'b0;
      end
      counters.enabled = datapath && reader.open_counters();
      return 1'b1;
    endfunction

    virtual function void begin_reset(int cycles);
      super.begin_reset(cycles);
      apb.abort();
    endfunction

    virtual function bit allowed(sco_command command);
      if (!datapath && command.kind inside {COMMAND_GEN, COMMAND_TWRITE, COMMAND_TREAD,
          COMMAND_TCLEAR, COMMAND_TVERIFY, COMMAND_TLOCK, COMMAND_FLIP, COMMAND_STUCK,
          COMMAND_OCLEAR, COMMAND_EXCLUDE}) begin
        reader.bad_line("stim.txt", command.line, "line only valid in datapath vectors");
        return 1'b0;
      end
      if (datapath && command.kind == COMMAND_APB) begin
        reader.bad_line("stim.txt", command.line, "line only valid in top-level vectors");
        return 1'b0;
      end
      if (!datapath && command.kind == COMMAND_FRAME && command.frame.token) begin
        reader.bad_line("stim.txt", command.line, "token set in top-level vectors");
        command.frame.token = 1'b0;
      end
      return 1'b1;
    endfunction

    virtual function void add_frame(sco_command command);
      if (command.frame.token) begin
        lanemap = pending.lanemap;
        spare.disturb(cycle);
      end
      super.add_frame(command);
    endfunction

    virtual function void apply(sco_command command);
      case (command.kind)
        COMMAND_GEN: begin
          pending = command.generation;
        end
        COMMAND_TLOCK: begin
          lock = command.level;
        end
        COMMAND_STUCK: begin
          threshold = command.threshold;
        end
        COMMAND_EXCLUDE: begin
          excluded = command.excluded;
        end
        COMMAND_APB: begin
          apb.push(command);
        end
        default: begin
          super.apply(command);
        end
      endcase
    endfunction

    virtual function bit finished();
      return super.finished() && apb.idle();
    endfunction

    // outputs that must be low while the internal reset is asserted
    function void check_low(string name, logic value);
      if (in_reset && !reset_start && value !== 1'b0) begin
        tally.fail($sformatf("%s cycle %0d %s %b during reset", directory, cycle, name, value));
      end
    endfunction

    function bit summary();
      close_vectors();
      $display("%s: %0d frames, %0d compared, %0d counter checks, %0d resets, first cycle after reset: %0d valid frames, %0d apb accesses",
               directory, frames, stream.compared, counters.compared, resets, stream.first_frames,
               apb.first_accesses);
      tally.summary();
      return tally.failed == 0;
    endfunction
  endclass

endpackage
