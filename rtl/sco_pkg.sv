`ifndef SCO_NUM_LANES
`define SCO_NUM_LANES 32
`endif
`ifndef SCO_NUM_CHANNELS
`define SCO_NUM_CHANNELS 16
`endif
`ifndef SCO_CODE_WIDTH
`define SCO_CODE_WIDTH 12
`endif

package sco_pkg;

  // build
  localparam int unsigned NUM_LANES = `SCO_NUM_LANES;
  localparam int unsigned NUM_CHANNELS = `SCO_NUM_CHANNELS;
  localparam int unsigned CODE_WIDTH = `SCO_CODE_WIDTH;
  localparam int unsigned LANES_PER_CHANNEL = NUM_LANES / NUM_CHANNELS;
  localparam int unsigned NUM_SETS = NUM_CHANNELS + 1;
  localparam int unsigned NUM_TABLES = NUM_LANES + LANES_PER_CHANNEL;
  localparam int unsigned NUM_CODES = 1 << CODE_WIDTH;
  localparam int unsigned NUM_PAIRS = NUM_CODES / 2;

  // index widths
  localparam int unsigned LANE_W = $clog2(NUM_LANES);
  localparam int unsigned CHAN_W = $clog2(NUM_CHANNELS);
  localparam int unsigned SET_W = $clog2(NUM_SETS);
  localparam int unsigned TABLE_W = $clog2(NUM_TABLES);
  localparam int unsigned COPY_W = (LANES_PER_CHANNEL > 1) ? $clog2(LANES_PER_CHANNEL) : 1;
  localparam int unsigned PAIR_W = CODE_WIDTH - 1;

  // sample formats
  localparam int unsigned FRAC_BITS = 4;
  localparam int unsigned DELTA_W = 8;
  localparam int unsigned ENTRY_W = DELTA_W + 1;
  localparam int unsigned FINE_W = CODE_WIDTH + FRAC_BITS + 1;
  localparam int unsigned GAIN_W = 18;
  localparam int unsigned GAIN_FRAC = 17;
  localparam int unsigned SKEW_W = 16;
  localparam int unsigned SKEW_FRAC = 16;
  localparam int unsigned SAMPLE_W = 16;
  localparam int unsigned PASS_W = SAMPLE_W + 2;
  localparam int unsigned GAIN_SHIFT = CODE_WIDTH + FRAC_BITS + 1;

  // latency in cycles, per unit and end to end
  localparam int unsigned INGRESS_LATENCY = 2;
  localparam int unsigned LUTPOOL_LATENCY = 4;
  localparam int unsigned OGAIN_LATENCY = 4;
  localparam int unsigned SKEW_LATENCY = 18;
  localparam int unsigned EGRESS_LATENCY = 1;
  localparam int unsigned DATAPATH_LATENCY = INGRESS_LATENCY + LUTPOOL_LATENCY + OGAIN_LATENCY
      + SKEW_LATENCY + EGRESS_LATENCY;

  // ingress counters
  localparam int unsigned RUN_W = 16;
  localparam int unsigned COUNT_W = 32;

  // apb
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;

  // stream
  localparam int unsigned TDATA_W = NUM_LANES * SAMPLE_W;
  localparam int unsigned TUSER_W = 2 * NUM_LANES;

  typedef logic [LANE_W-1:0] lane_t;
  typedef logic [CHAN_W-1:0] chan_t;
  typedef logic [SET_W-1:0] set_t;
  typedef logic [COPY_W-1:0] copy_t;
  typedef logic [PAIR_W-1:0] pair_t;
  typedef logic [CODE_WIDTH-1:0] code_t;
  typedef logic signed [DELTA_W-1:0] delta_t;
  typedef logic signed [FINE_W-1:0] fine_t;
  typedef logic [GAIN_W-1:0] gain_t;
  typedef logic signed [SKEW_W-1:0] skew_t;
  typedef logic signed [SAMPLE_W-1:0] sample_t;

  // table entry: even parity over the delta
  typedef struct packed {
    logic   parity;
    delta_t delta;
  } entry_t;

  // frame control, travels with the data through every stage
  typedef struct packed {
    logic                  valid;
    logic                  token;
    logic [NUM_LANES-1:0]  overrange;
    logic [NUM_LANES-1:0]  parity_error;
    chan_t [NUM_LANES-1:0] chan;
  } frame_ctl_t;

  typedef struct packed {
    frame_ctl_t            ctl;
    code_t [NUM_LANES-1:0] code;
  } code_frame_t;

  typedef struct packed {
    frame_ctl_t            ctl;
    fine_t [NUM_LANES-1:0] fine;
  } fine_frame_t;

  typedef struct packed {
    frame_ctl_t                      ctl;
    sample_t [NUM_LANES-1:0] sample;
  } sample_frame_t;

  // coefficients of one channel
  typedef struct packed {
    fine_t offset;
    gain_t gain;
    skew_t skew;
  } coef_t;

  typedef coef_t [NUM_CHANNELS-1:0] coef_bank_t;

  typedef struct packed {
    logic lut;
    logic ogain;
    logic skew;
  } bypass_t;

  // channel of each time slot
  typedef chan_t [NUM_CHANNELS-1:0] lanemap_t;

  // table set of each channel, the spare set and the set valid bits
  typedef struct packed {
    logic [NUM_SETS-1:0]     valid;
    set_t                    spare;
    set_t [NUM_CHANNELS-1:0] set_of;
  } tblmap_t;

  // everything a generation token loads
  typedef struct packed {
    lanemap_t   lanemap;
    tblmap_t    tblmap;
    coef_bank_t coef;
    bypass_t    bypass;
  } generation_t;

  localparam gain_t GAIN_ONE = gain_t'(1 << GAIN_FRAC);

  // spare set access
  typedef enum logic [1:0] {
    WRITER_NONE   = 2'd0,
    WRITER_SOLVER = 2'd1,
    WRITER_APB    = 2'd2,
    WRITER_MIXED  = 2'd3
  } writer_e;

  typedef enum logic [2:0] {
    VERIFY_PASS     = 3'd0,
    VERIFY_WRITER   = 3'd1,
    VERIFY_PARITY   = 3'd2,
    VERIFY_MISMATCH = 3'd3,
    VERIFY_MONOTONE = 3'd4
  } verify_e;

  typedef struct packed {
    logic         valid;
    logic         write;
    writer_e      writer;
    copy_t        copy;
    pair_t        pair;
    entry_t [1:0] data;
  } tbl_req_t;

  typedef struct packed {
    logic         valid;
    entry_t [1:0] data;
  } tbl_rsp_t;

  typedef struct packed {
    logic    locked;
    logic    busy;
    writer_e tag;
    logic    verified;
    logic    done;
    verify_e result;
  } spare_status_t;

  // statistics snapshot
  localparam int unsigned STAT_W = 48;

  typedef enum logic [3:0] {
    STAT_SUM       = 4'd0,
    STAT_SQUARE    = 4'd1,
    STAT_DIFF      = 4'd2,
    STAT_LAG1      = 4'd3,
    STAT_LAG2      = 4'd4,
    STAT_DIFF2     = 4'd5,
    STAT_OVERRANGE = 4'd6,
    STAT_FLAGS     = 4'd7
  } stat_e;

  localparam int unsigned NUM_STATS = 8;

  // stat flags, full snapshot only
  localparam int unsigned FLAG_VAR_MEAN = 0;
  localparam int unsigned FLAG_VAR_POWER = 1;
  localparam int unsigned FLAG_SATURATED = 2;

  typedef enum logic {
    SNAP_FULL = 1'b0,
    SNAP_HALF = 1'b1
  } snap_e;

  typedef struct packed {
    logic  valid;
    snap_e snap;
    chan_t slot;
    stat_e stat;
  } stats_req_t;

  typedef struct packed {
    logic                     valid;
    logic signed [STAT_W-1:0] data;
  } stats_rsp_t;

  // fault log
  typedef enum logic [5:0] {
    LOG_WINDOW_OUT_OF_BAND = 6'h01,
    LOG_WINDOW_CLIP        = 6'h02,
    LOG_WINDOW_SILENT      = 6'h03,
    LOG_WINDOW_DC          = 6'h04,
    LOG_WINDOW_SATURATION  = 6'h05,
    LOG_WINDOW_PARITY      = 6'h06,
    LOG_WINDOW_GAP         = 6'h07,
    LOG_WINDOW_BYPASS      = 6'h08,
    LOG_WINDOW_TOKEN       = 6'h09,
    LOG_WINDOW_EXCLUSION   = 6'h0a,
    LOG_WINDOW_SPREAD      = 6'h0b,
    LOG_RUN_FEW_CODES      = 6'h10,
    LOG_RUN_RAIL           = 6'h11,
    LOG_RUN_EXCLUSION      = 6'h12,
    LOG_RUN_GAP            = 6'h13,
    LOG_RUN_ABANDONED      = 6'h14,
    LOG_EXCLUDE_STUCK      = 6'h18,
    LOG_EXCLUDE_DEAD       = 6'h19,
    LOG_KIND_HOLD          = 6'h1a,
    LOG_KIND_BOUND         = 6'h1b,
    LOG_KIND_DEGRADED      = 6'h1c,
    LOG_RESTART            = 6'h1d,
    LOG_ROLLBACK_METRIC    = 6'h20,
    LOG_ROLLBACK_TIMEOUT   = 6'h21,
    LOG_ROLLBACK_CANCEL    = 6'h22,
    LOG_TABLE_RETIRE       = 6'h23,
    LOG_CHECK_REPEAT       = 6'h24,
    LOG_FAULT_ROLLBACKS    = 6'h30,
    LOG_FAULT_BOUND        = 6'h31,
    LOG_FAULT_ARITHMETIC   = 6'h32,
    LOG_FAULT_VERIFY       = 6'h33,
    LOG_FAULT_EXCLUSION    = 6'h34,
    LOG_FAULT_OVERRUN      = 6'h35
  } log_code_e;

  localparam int unsigned WINDOW_INDEX_W = 16;
  localparam int unsigned LOG_DEPTH = 32;

  // calibration period and commit rules
  localparam int unsigned STATS_TAP_LATENCY = DATAPATH_LATENCY - EGRESS_LATENCY;
  localparam int unsigned TRANSIT_FRAMES = STATS_TAP_LATENCY - 1;
  localparam int unsigned SETTLE_FRAMES = 2;
  localparam int unsigned SOLVE_FRAMES = 4096;
  localparam int unsigned CHUNK_CYCLES = 512;
  localparam int unsigned CHECK_TIMEOUT = 4;
  localparam int unsigned HALVINGS_MAX = 4;
  localparam int unsigned FREEZE_BOUND = 3;
  localparam int unsigned TAPER_BLOCKS = 128;

  typedef struct packed {
    log_code_e                 code;
    chan_t                     chan;
    logic [WINDOW_INDEX_W-1:0] window;
  } log_entry_t;

  // calibration period, as seen at the statistics tap
  localparam int unsigned WINDOW_LOG2_MIN = 10;
  localparam int unsigned WINDOW_LOG2_MAX = 18;
  localparam int unsigned COUNT_FRAME_W = WINDOW_LOG2_MAX;
  localparam int unsigned SNAP_READY_CYCLE = 128;
  localparam int unsigned SNAP_READ_LATENCY = 2;
  localparam int unsigned VERDICT_BUDGET = 1024;
  localparam int unsigned METRIC_BUDGET = 1024;
  localparam int unsigned WINDOW_PROGRAM_START = 128;
  localparam int unsigned WINDOW_PROGRAM_END = SOLVE_FRAMES - CHUNK_CYCLES;
  localparam int unsigned LIMITS_START = SOLVE_FRAMES - CHUNK_CYCLES;
  localparam int unsigned SW_TOKEN_GUARD = DATAPATH_LATENCY;

  typedef enum logic [2:0] {
    PHASE_TRANSIT = 3'd0,
    PHASE_WAIT    = 3'd1,
    PHASE_SETTLE  = 3'd2,
    PHASE_ACCUM   = 3'd3,
    PHASE_SOLVE   = 3'd4
  } phase_e;

  typedef struct packed {
    phase_e                    phase;
    logic [COUNT_FRAME_W-1:0]  count;
    logic                      settle0;
    logic                      half_last;
    logic                      window_last;
    logic                      decision;
    logic [4:0]                window_log2;
    logic [WINDOW_INDEX_W-1:0] window_index;
  } period_t;

  // calibration configuration
  typedef struct packed {
    logic [3:0] kind_en;
    logic [4:0] window_log2;
    logic [2:0][3:0] mu_shift_max;
    logic [15:0] offset_limit;
    logic [15:0] offset_step;
    logic [15:0] gain_limit;
    logic [15:0] gain_step;
    logic [14:0] skew_limit;
    logic [14:0] skew_step;
    logic [15:0] plaus_offset;
    logic [15:0] plaus_gain;
    logic [15:0] plaus_skew;
    logic [7:0] half_k;
    logic [7:0] var_k;
    logic [15:0] noise_cap;
    logic [9:0] oob_ratio;
    logic [4:0] clip_shift;
    logic [15:0] silent_limit;
    logic [15:0] stuck_threshold;
    logic [3:0] dead_shift;
    logic [3:0] metric_margin;
    logic [15:0] metric_floor;
    logic [3:0] fault_rollbacks;
    logic [3:0] fault_bounds;
    logic [4:0] run_log2;
    logic [15:0] exc_min;
    logic [15:0] ens_min;
    logic [2:0] smooth_shift;
    logic [14:0] distinct_min;
    logic [4:0] rail_shift;
    logic [3:0] check_shift;
    logic [2:0] restart_shift;
    logic [14:0] restart_offset;
    logic [14:0] restart_gain;
    logic [14:0] restart_skew;
  } cal_cfg_t;

  // loop settings whose reset values the long model runs still size
  localparam logic [2:0][3:0] MU_SHIFT_MAX_RESET = 12'hAA7;
  localparam logic [3:0] CHECK_SHIFT_RESET = 4'd5;
  localparam logic [2:0] RESTART_SHIFT_RESET = 3'd4;
  localparam logic [14:0] RESTART_OFFSET_RESET = 15'd0;
  localparam logic [14:0] RESTART_GAIN_RESET = 15'd512;
  localparam logic [14:0] RESTART_SKEW_RESET = 15'd512;

  typedef struct packed {
    logic    adapt_en;
    bypass_t bypass;
  } ctrl_t;

  // statistics snapshot readers, highest priority first
  typedef enum logic [1:0] {
    READER_HEALTH = 2'd0,
    READER_COEF   = 2'd1,
    READER_SOLVER = 2'd2,
    READER_SW     = 2'd3
  } reader_e;

  localparam int unsigned NUM_READERS = 4;

  // coefficient kinds
  typedef enum logic [1:0] {
    KIND_OFFSET = 2'd0,
    KIND_GAIN   = 2'd1,
    KIND_SKEW   = 2'd2,
    KIND_TABLE  = 2'd3
  } kind_e;

  localparam int unsigned NUM_COEF_KINDS = 3;
  localparam int unsigned RESID_W = 52;

  typedef logic signed [RESID_W-1:0] resid_t;
  typedef resid_t [NUM_CHANNELS-1:0] resid_vec_t;

  // window program result, stable from done to the decision point
  typedef struct packed {
    logic                            done;
    logic [NUM_COEF_KINDS-1:0]       held;
    resid_vec_t [NUM_COEF_KINDS-1:0] resid;
  } proposal_t;

  // window verdict, stable from done to the decision point but for a late software token
  typedef struct packed {
    logic      done;
    logic      valid;
    log_code_e reason;
    chan_t     chan;
  } verdict_t;

  // decision taken at a decision point or by a software token
  typedef enum logic [2:0] {
    ACTION_NONE     = 3'd0,
    ACTION_COMMIT   = 3'd1,
    ACTION_TABLE    = 3'd2,
    ACTION_ROLLBACK = 3'd3,
    ACTION_RETIRE   = 3'd4,
    ACTION_SOFTWARE = 3'd5
  } action_e;

  // events of the coefficient unit, one cycle, logged by the health unit
  typedef struct packed {
    logic                      decision;
    logic [3:0]                row;
    action_e                   action;
    logic                      token;
    logic                      token_sw;
    logic                      confirm;
    logic [NUM_COEF_KINDS-1:0] kind_hold;
    logic [NUM_COEF_KINDS-1:0] kind_degraded;
    logic [NUM_COEF_KINDS-1:0] bound_hit;
    logic [NUM_COEF_KINDS-1:0] restart;
    logic                      check_repeat;
    logic                      rollback;
    log_code_e                 rollback_code;
    chan_t                     rollback_chan;
    logic [NUM_CHANNELS-1:0]   retire;
    logic                      fault_rollbacks;
    logic                      fault_bound;
    logic [1:0]                fault_bound_kind;
  } coef_event_t;

  // fault bits
  localparam int unsigned NUM_FAULTS = 6;
  localparam int unsigned FAULT_ROLLBACKS = 0;
  localparam int unsigned FAULT_BOUND = 1;
  localparam int unsigned FAULT_ARITHMETIC = 2;
  localparam int unsigned FAULT_VERIFY = 3;
  localparam int unsigned FAULT_EXCLUSION = 4;
  localparam int unsigned FAULT_OVERRUN = 5;

  typedef struct packed {
    logic      valid;
    log_code_e code;
    chan_t     chan;
  } log_event_t;

  // software requests that travel by token
  typedef struct packed {
    logic     map_apply;
    lanemap_t map;
    logic     commit;
    logic     spare_commit;
    chan_t    spare_chan;
  } sw_req_t;

  typedef struct packed {
    logic valid;
    kind_e kind;
    chan_t chan;
    logic [31:0] value;
  } shadow_wr_t;

  typedef struct packed {
    phase_e                    phase;
    logic [WINDOW_INDEX_W-1:0] window_index;
    logic                      running;
    logic                      frozen;
    logic                      check_pending;
    logic                      degraded;
    logic                      token_flight;
    logic                      token_wait;
    logic                      solver_busy;
    logic [NUM_FAULTS-1:0]     fault;
    logic [NUM_CHANNELS-1:0]   excluded;
    logic [NUM_CHANNELS-1:0]   included_slots;
  } core_status_t;

  // histogram RAMs: P lane RAMs and the ensemble RAM, two 32-bit counters per word
  localparam int unsigned NUM_HIST_RAMS = LANES_PER_CHANNEL + 1;
  localparam int unsigned HIST_RAM_W = $clog2(NUM_HIST_RAMS + 1);
  localparam int unsigned HIST_COUNT_W = 32;
  localparam int unsigned HIST_WORD_W = 2 * HIST_COUNT_W;
  localparam int unsigned HIST_LEAD = LUTPOOL_LATENCY + OGAIN_LATENCY + SKEW_LATENCY;
  localparam int unsigned HIST_CLEAR_CYCLES = NUM_PAIRS;
  localparam int unsigned HIST_END_DELAY = 4;
  localparam int unsigned HIST_READ_LATENCY = 2;

  typedef logic [HIST_RAM_W-1:0] hist_ram_t;
  typedef logic [HIST_COUNT_W-1:0] hist_count_t;

  // word access to one histogram RAM: code 2p in bits 31:0, code 2p + 1 in bits 63:32
  typedef struct packed {
    logic                   valid;
    logic                   write;
    hist_ram_t              ram;
    pair_t                  pair;
    logic [HIST_WORD_W-1:0] wdata;
  } hist_req_t;

  typedef struct packed {
    logic                   valid;
    logic [HIST_WORD_W-1:0] rdata;
  } hist_rsp_t;

  // start of a table loop run or a software capture
  typedef struct packed {
    logic       valid;
    logic       capture;
    chan_t      chan;
    logic [4:0] run_log2;
  } hist_start_t;

  // the last run that ended; done pulses for one cycle, the records hold until the next end
  typedef struct packed {
    logic        done;
    logic        capture;
    logic        abandoned;
    log_code_e   cause;
    chan_t       chan;
    hist_count_t samples;
    hist_count_t rail_low;
    hist_count_t rail_high;
    hist_count_t overrange;
    hist_count_t distinct;
  } hist_run_t;

  // table program parameters, those in effect when its run was armed
  typedef struct packed {
    chan_t       chan;
    logic [4:0]  run_log2;
    logic [15:0] exc_min;
    logic [15:0] ens_min;
    logic [2:0]  smooth_shift;
  } table_job_t;

  // fault log readout
  localparam int unsigned LOG_COUNT_W = $clog2(LOG_DEPTH + 1);

  // interrupt events, one bit per IRQ_RAW bit
  localparam int unsigned IRQ_FAULT = 0;
  localparam int unsigned IRQ_LOG = 1;
  localparam int unsigned IRQ_LOG_OVERFLOW = 2;
  localparam int unsigned IRQ_WINDOW = 3;
  localparam int unsigned IRQ_COMMIT = 4;
  localparam int unsigned IRQ_ROLLBACK = 5;
  localparam int unsigned IRQ_CONFIRM = 6;
  localparam int unsigned IRQ_EXCLUDE = 7;
  localparam int unsigned IRQ_PARITY = 8;
  localparam int unsigned IRQ_VERIFY_DONE = 9;
  localparam int unsigned IRQ_HIST_DONE = 10;
  localparam int unsigned IRQ_APPLIED = 11;
  localparam int unsigned IRQ_OVERRUN = 12;
  localparam int unsigned NUM_IRQ = 13;

  // table loop bound: table program and verify pass, in cycles of solver time
  localparam int unsigned TABLE_PROGRAM_CYCLES = 1 << (CODE_WIDTH + 6);
  localparam int unsigned TABLE_BOUND = TABLE_PROGRAM_CYCLES + NUM_PAIRS + 8;
  localparam int unsigned PERIOD_CREDIT_EXTRA = SETTLE_FRAMES + TRANSIT_FRAMES;

  // reset values
  function automatic lanemap_t lanemap_identity();
    lanemap_t map;
    for (int slot = 0; slot < NUM_CHANNELS; slot++) begin
      map[slot] = chan_t'(slot);
    end
    return map;
  endfunction

  function automatic tblmap_t tblmap_reset();
    tblmap_t map;
    for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
      map.set_of[chan] = set_t'(chan);
    end
    map.spare = set_t'(NUM_CHANNELS);
    map.valid = '0;
    return map;
  endfunction

  function automatic coef_t coef_identity();
    coef_t coef;
    coef.offset = '0;
    coef.gain   = GAIN_ONE;
    coef.skew   = '0;
    return coef;
  endfunction

  function automatic generation_t generation_reset();
    generation_t gen;
    gen.lanemap = lanemap_identity();
    gen.tblmap  = tblmap_reset();
    for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
      gen.coef[chan] = coef_identity();
    end
    gen.bypass = '0;
    return gen;
  endfunction

  function automatic cal_cfg_t cal_cfg_reset();
    cal_cfg_t cfg;
    cfg.kind_en         = 4'hf;
    cfg.window_log2     = 5'd16;
    cfg.mu_shift_max    = MU_SHIFT_MAX_RESET;
    cfg.offset_limit    = 16'd512;
    cfg.offset_step     = 16'd256;
    cfg.gain_limit      = 16'd8192;
    cfg.gain_step       = 16'd4096;
    cfg.skew_limit      = 15'd8192;
    cfg.skew_step       = 15'd4096;
    cfg.plaus_offset    = 16'd256;
    cfg.plaus_gain      = 16'd8192;
    cfg.plaus_skew      = 16'd6554;
    cfg.half_k          = 8'd48;
    cfg.var_k           = 8'd8;
    cfg.noise_cap       = 16'd1024;
    cfg.oob_ratio       = 10'd256;
    cfg.clip_shift      = 5'd12;
    cfg.silent_limit    = 16'd4096;
    cfg.stuck_threshold = 16'd1024;
    cfg.dead_shift      = 4'd6;
    cfg.metric_margin   = 4'd3;
    cfg.metric_floor    = 16'd256;
    cfg.fault_rollbacks = 4'd4;
    cfg.fault_bounds    = 4'd4;
    cfg.run_log2        = 5'(CODE_WIDTH + 8);
    cfg.exc_min         = 16'd64;
    cfg.ens_min         = 16'd8;
    cfg.smooth_shift    = 3'd2;
    cfg.distinct_min    = 15'(1 << (CODE_WIDTH - 1));
    cfg.rail_shift      = 5'd6;
    cfg.check_shift     = CHECK_SHIFT_RESET;
    cfg.restart_shift   = RESTART_SHIFT_RESET;
    cfg.restart_offset  = RESTART_OFFSET_RESET;
    cfg.restart_gain    = RESTART_GAIN_RESET;
    cfg.restart_skew    = RESTART_SKEW_RESET;
    return cfg;
  endfunction

  function automatic logic entry_parity(delta_t delta);
    return ^delta;
  endfunction

endpackage
