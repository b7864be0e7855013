`include "sco_assert.svh"

module sco_health_verdict
  import sco_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    input  period_t                          period_i,
    input  cal_cfg_t                         cfg_i,
    input  sample_frame_t                    frame_i,
    // verilator lint_on UNUSEDSIGNAL
    input  bypass_t                          bypass_i,
    input  logic                             token_issue_i,
    input  logic                             token_software_i,
    input  logic          [NUM_CHANNELS-1:0] included_i,
    input  chan_t         [NUM_CHANNELS-1:0] slot_chan_i,
    input  logic                             mask_change_i,
    output stats_req_t                       snap_req_o,
    input  logic                             snap_gnt_i,
    input  stats_rsp_t                       snap_rsp_i,
    output verdict_t                         verdict_o,
    output logic          [NUM_CHANNELS-1:0] dead_exclude_o
);

  localparam int unsigned SLOTS_W = CHAN_W + 1;
  localparam int unsigned LOG2_P = $clog2(LANES_PER_CHANNEL);
  localparam int unsigned ACC_W = STAT_W + CHAN_W;
  localparam int unsigned ROUND_W = STAT_W + 1;
  localparam int unsigned MAG_W = SAMPLE_W + 8;
  localparam int unsigned HALF_W = MAG_W / 2;
  localparam int unsigned MEAN_SQUARE_W = 2 * MAG_W;
  localparam int unsigned VAR_W = MEAN_SQUARE_W + 2;
  localparam int unsigned RATIO_W = $bits(cfg_i.oob_ratio) + SLOTS_W;
  localparam int unsigned PRODUCT_CYCLES = 2 * RATIO_W;
  localparam int unsigned STEP_W = $clog2(PRODUCT_CYCLES);
  localparam int unsigned LAMBDA_SHIFT = 40 - 2 * CODE_WIDTH;
  localparam int unsigned LAMBDA_W = SLOTS_W + $bits(cfg_i.silent_limit) + LAMBDA_SHIFT;
  localparam int unsigned CLIP_W = SLOTS_W + LOG2_P + WINDOW_LOG2_MAX;
  localparam int unsigned TAIL_FRAMES = 2;
  localparam int unsigned MOMENT_LAST_STEP = 2;
  localparam int unsigned LATE_FIRST_STEP = 3;
  localparam int unsigned LATE_LAST_STEP = 5;
  localparam int unsigned READ_STEP_W = 3;
  localparam int unsigned MEAN_STAGES = 4;
  localparam int unsigned FILL_REACH = 4;
  localparam logic [MAG_W-1:0] MAG_MAX = '1;

  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [ROUND_W-1:0] round_t;
  typedef logic [SLOTS_W-1:0] slots_t;

  typedef enum logic [3:0] {
    STATE_IDLE      = 4'd0,
    STATE_READ      = 4'd1,
    STATE_SCAN      = 4'd2,
    STATE_READ_DIFF = 4'd3,
    STATE_PRODUCT   = 4'd4,
    STATE_DEAD      = 4'd5,
    STATE_JUDGE     = 4'd6,
    STATE_HELD      = 4'd7,
    STATE_DONE      = 4'd8
  } state_e;

  typedef struct packed {
    logic  valid;
    chan_t slot;
    stat_e stat;
  } read_tag_t;

  typedef struct packed {
    logic  valid;
    logic  included;
    chan_t slot;
  } slot_tag_t;

  function automatic stat_e read_stat(logic [READ_STEP_W-1:0] step);
    case (step)
      3'd0:    return STAT_SUM;
      3'd1:    return STAT_FLAGS;
      3'd2:    return STAT_SQUARE;
      3'd3:    return STAT_OVERRANGE;
      3'd4:    return STAT_DIFF;
      default: return STAT_DIFF2;
    endcase
  endfunction

  // frame events of the window
  logic                    solve_head;
  logic                    gap_span;
  logic                    parity_span;
  logic                    token_span;
  logic [NUM_CHANNELS-1:0] frame_parity;
  logic                    gap_q;
  logic                    token_q;
  logic                    bypass_q;
  logic [NUM_CHANNELS-1:0] parity_q;
  logic                    software_q;

  assign solve_head = period_i.phase == PHASE_SOLVE && period_i.count < COUNT_FRAME_W'(TAIL_FRAMES);
  assign gap_span = (period_i.phase == PHASE_SETTLE && !period_i.settle0)
      || period_i.phase == PHASE_ACCUM || solve_head;
  assign parity_span = period_i.phase == PHASE_SETTLE || period_i.phase == PHASE_ACCUM
      || solve_head;
  assign token_span = (period_i.phase == PHASE_SETTLE && !period_i.settle0)
      || period_i.phase == PHASE_ACCUM || (period_i.phase == PHASE_SOLVE && !period_i.decision);

  always_comb begin
    frame_parity = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (frame_i.ctl.parity_error[lane]) begin
        frame_parity[frame_i.ctl.chan[lane]] = 1'b1;
      end
    end
  end

  // Tokens are at least 30 cycles apart and reach the tap 28 cycles after their issue, so a token
  // frame at the tap is always the newest token. Only a software token can be the settle 0 frame
  // and still count, since a decision token lands there by design.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      software_q <= 1'b0;
    end else if (token_issue_i || token_software_i) begin
      software_q <= token_software_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q    <= 1'b0;
      token_q  <= 1'b0;
      bypass_q <= 1'b0;
      parity_q <= '0;
    end else if (period_i.settle0) begin
      gap_q    <= 1'b0;
      token_q  <= frame_i.ctl.token && software_q;
      bypass_q <= |bypass_i;
      parity_q <= frame_parity;
    end else begin
      gap_q   <= gap_q || (gap_span && !frame_i.ctl.valid);
      token_q <= token_q || (token_span && frame_i.ctl.token);
      if (parity_span) begin
        parity_q <= parity_q | frame_parity;
      end
    end
  end

  // slot sets
  slots_t included_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      included_count_q <= '0;
    end else begin
      included_count_q <= slots_t'($countones(included_i));
    end
  end

  // pairs and triples clear of the dead candidates
  // The band is judged on the filled stream, so excluded slots take part. An excluded slot within
  // four places of a candidate is left out with it, because the fill reads the candidate's samples.
  logic   [NUM_CHANNELS-1:0] dead_slot;
  logic   [NUM_CHANNELS-1:0] fill_touched;
  logic   [NUM_CHANNELS-1:0] unclear;
  logic   [NUM_CHANNELS-1:0] pair_touched;
  logic   [NUM_CHANNELS-1:0] triple_touched;
  logic   [NUM_CHANNELS-1:0] band_pair;
  logic   [NUM_CHANNELS-1:0] band_triple;
  logic   [NUM_CHANNELS-1:0] clear_pair_q;
  logic   [NUM_CHANNELS-1:0] clear_triple_q;
  logic   [NUM_CHANNELS-1:0] saturation_slot_q;
  slots_t                    clear_pair_count_q;
  slots_t                    clear_triple_count_q;
  slots_t                    rest_count_q;

  always_comb begin
    for (int s = 0; s < NUM_CHANNELS; s++) begin
      fill_touched[s] = 1'b0;
      for (int k = 1; k <= FILL_REACH; k++) begin
        fill_touched[s] = fill_touched[s] || dead_slot[(s+k)%NUM_CHANNELS]
            || dead_slot[(s+NUM_CHANNELS*FILL_REACH-k)%NUM_CHANNELS];
      end
      unclear[s] = dead_slot[s] || (!included_i[s] && fill_touched[s]);
    end
    for (int s = 0; s < NUM_CHANNELS; s++) begin
      pair_touched[s]   = dead_slot[s] || dead_slot[(s+NUM_CHANNELS-1)%NUM_CHANNELS];
      triple_touched[s] = pair_touched[s] || dead_slot[(s+NUM_CHANNELS-2)%NUM_CHANNELS];
      band_pair[s]      = !unclear[s] && !unclear[(s+NUM_CHANNELS-1)%NUM_CHANNELS];
      band_triple[s]    = band_pair[s] && !unclear[(s+NUM_CHANNELS-2)%NUM_CHANNELS];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_pair_q         <= '0;
      clear_triple_q       <= '0;
      saturation_slot_q    <= '0;
      clear_pair_count_q   <= '0;
      clear_triple_count_q <= '0;
      rest_count_q         <= '0;
    end else begin
      clear_pair_q         <= band_pair;
      clear_triple_q       <= band_triple;
      saturation_slot_q    <= (included_i & ~triple_touched) | (~included_i & ~unclear);
      clear_pair_count_q   <= slots_t'($countones(clear_pair_q));
      clear_triple_count_q <= slots_t'($countones(clear_triple_q));
      rest_count_q         <= slots_t'($countones(included_i & ~dead_slot));
    end
  end

  // sequencer
  state_e                            state_q;
  state_e                            state_d;
  logic                              start;
  logic                              busy;
  chan_t                             read_slot_q;
  logic      [      READ_STEP_W-1:0] read_step_q;
  logic                              issued_q;
  logic                              granted;
  read_tag_t [SNAP_READ_LATENCY-1:0] tag_q;
  logic      [           STEP_W-1:0] product_step_q;
  logic                              reads_drained;
  logic                              last_step;
  logic                              scan_load;
  logic                              diff_load;
  logic                              dead_scanned;
  logic                              dead_done;
  logic                              present;
  logic                              present_q;

  assign start = state_q == STATE_IDLE && period_i.phase == PHASE_SOLVE
      && period_i.count == COUNT_FRAME_W'(SNAP_READY_CYCLE);

  // The finished verdict is held until solve slot cycle VERDICT_BUDGET - 1, so done, a dead
  // channel exclusion and the end of the reason 5 span do not depend on the arithmetic's length.
  assign present = period_i.phase == PHASE_SOLVE
      && period_i.count == COUNT_FRAME_W'(VERDICT_BUDGET - 2);

  assign reads_drained = issued_q && !busy;

  // The slot moments are read first, so the dead candidates are known before the over-range and
  // difference sums that leave them out are added.
  always_comb begin
    state_d = state_q;
    case (state_q)
      STATE_IDLE:      if (start) state_d = STATE_READ;
      STATE_READ:      if (reads_drained) state_d = STATE_SCAN;
      STATE_SCAN:      if (dead_scanned) state_d = STATE_READ_DIFF;
      STATE_READ_DIFF: if (reads_drained) state_d = STATE_PRODUCT;
      STATE_PRODUCT:   if (product_step_q == STEP_W'(PRODUCT_CYCLES - 1)) state_d = STATE_DEAD;
      STATE_DEAD:      if (dead_done) state_d = STATE_JUDGE;
      STATE_JUDGE:     state_d = STATE_HELD;
      STATE_HELD:      if (present) state_d = STATE_DONE;
      default:         ;
    endcase
    if (period_i.decision) begin
      state_d = STATE_IDLE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= STATE_IDLE;
      present_q <= 1'b0;
    end else begin
      state_q   <= state_d;
      present_q <= present;
    end
  end

  // snapshot reads in slot order, the moment sums and flags first and then the sums that are
  // judged without the dead candidates
  assign scan_load = state_q == STATE_READ && state_d == STATE_SCAN;
  assign diff_load = state_q == STATE_SCAN && state_d == STATE_READ_DIFF;
  assign last_step        = state_q == STATE_READ
      ? read_step_q == READ_STEP_W'(MOMENT_LAST_STEP)
      : read_step_q == READ_STEP_W'(LATE_LAST_STEP);
  assign snap_req_o.valid = (state_q == STATE_READ || state_q == STATE_READ_DIFF) && !issued_q;
  assign snap_req_o.snap = SNAP_FULL;
  assign snap_req_o.slot = read_slot_q;
  assign snap_req_o.stat = read_stat(read_step_q);
  assign granted = snap_req_o.valid && snap_gnt_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_slot_q <= '0;
      read_step_q <= '0;
      issued_q    <= 1'b0;
    end else if (start) begin
      read_slot_q <= '0;
      read_step_q <= '0;
      issued_q    <= 1'b0;
    end else if (diff_load) begin
      read_slot_q <= '0;
      read_step_q <= READ_STEP_W'(LATE_FIRST_STEP);
      issued_q    <= 1'b0;
    end else if (granted) begin
      if (last_step) begin
        read_step_q <= state_q == STATE_READ ? '0 : READ_STEP_W'(LATE_FIRST_STEP);
        if (read_slot_q == chan_t'(NUM_CHANNELS - 1)) begin
          issued_q <= 1'b1;
        end else begin
          read_slot_q <= read_slot_q + 1'b1;
        end
      end else begin
        read_step_q <= read_step_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
    end else begin
      tag_q[0] <= '{valid: granted, slot: read_slot_q, stat: snap_req_o.stat};
      for (int i = 1; i < SNAP_READ_LATENCY; i++) begin
        tag_q[i] <= tag_q[i-1];
      end
    end
  end

  // responses
  read_tag_t                      response;
  logic signed [      STAT_W-1:0] data;
  logic                           response_included;
  logic        [NUM_CHANNELS-1:0] saturated_q;
  acc_t                           overrange_sum;
  acc_t                           diff_sum;
  acc_t                           diff2_sum;
  logic                           late_stat;
  logic                           overrange_add;
  logic                           diff_add;
  logic                           diff2_add;
  logic        [             4:0] sum_busy;

  assign response = tag_q[SNAP_READ_LATENCY-1];
  assign data = snap_rsp_i.data;
  assign response_included = included_i[response.slot];
  assign late_stat = response.stat == STAT_OVERRANGE || response.stat == STAT_DIFF
      || response.stat == STAT_DIFF2;
  assign overrange_add = response.valid && response.stat == STAT_OVERRANGE && response_included
      && !dead_slot[response.slot];
  assign diff_add = response.valid && response.stat == STAT_DIFF && clear_pair_q[response.slot];
  assign diff2_add = response.valid && response.stat == STAT_DIFF2 && clear_triple_q[response.slot];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      saturated_q <= '0;
    end else if (start) begin
      saturated_q <= '0;
    end else if (response.valid && response.stat == STAT_FLAGS && data[FLAG_SATURATED]) begin
      saturated_q[response.slot] <= 1'b1;
    end
  end

  sco_health_sum #(
      .WIDTH(ACC_W),
      .LOW_W(ACC_W / 2)
  ) u_overrange_sum (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (start),
      .add_i   (overrange_add),
      .addend_i(acc_t'(data)),
      .sum_o   (overrange_sum),
      .busy_o  (sum_busy[0])
  );

  sco_health_sum #(
      .WIDTH(ACC_W),
      .LOW_W(ACC_W / 2)
  ) u_diff_sum (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (start),
      .add_i   (diff_add),
      .addend_i(acc_t'(data)),
      .sum_o   (diff_sum),
      .busy_o  (sum_busy[1])
  );

  sco_health_sum #(
      .WIDTH(ACC_W),
      .LOW_W(ACC_W / 2)
  ) u_diff2_sum (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (start),
      .add_i   (diff2_add),
      .addend_i(acc_t'(data)),
      .sum_o   (diff2_sum),
      .busy_o  (sum_busy[2])
  );

  // slot mean and its square
  // The square sum is read two cycles after the mean sum, so with three reads per slot it meets
  // the mean of its own slot as the pair of the previous slot leaves.
  // The square of the 24-bit magnitude is taken as three 12 by 12 products, so no stage holds a
  // multiply wider than the 16 by 16 budget.
  slot_tag_t   [  MEAN_STAGES-1:0] mean_tag_q;
  logic        [              5:0] mean_shift_q;
  round_t                          round_q;
  round_t                          mean_q;
  logic        [        MAG_W-1:0] magnitude_q;
  logic        [     2*HALF_W-1:0] high_high_q;
  logic        [     2*HALF_W-1:0] high_low_q;
  logic        [     2*HALF_W-1:0] low_low_q;
  logic        [MEAN_SQUARE_W-1:0] mean_square_q;
  logic                            mean_square_included_q;
  chan_t                           mean_square_slot_q;
  logic                            mean_square_held_q;
  logic signed [       STAT_W-1:0] square_q;
  chan_t                           square_slot_q;
  logic                            square_held_q;
  logic                            mean_out_of_range;
  logic                            mean_load;
  logic                            square_load;
  logic                            pair_ready;

  // range check on the signed mean, in parallel with its negation
  assign mean_out_of_range = mean_q > round_t'(MAG_MAX) || mean_q < -round_t'(MAG_MAX);
  assign mean_load = mean_tag_q[MEAN_STAGES-1].valid;
  assign square_load = response.valid && response.stat == STAT_SQUARE;
  assign pair_ready = mean_square_held_q && square_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mean_tag_q             <= '0;
      mean_shift_q           <= '0;
      round_q                <= '0;
      mean_q                 <= '0;
      magnitude_q            <= '0;
      high_high_q            <= '0;
      high_low_q             <= '0;
      low_low_q              <= '0;
      mean_square_q          <= '0;
      mean_square_included_q <= 1'b0;
      mean_square_slot_q     <= '0;
    end else begin
      mean_tag_q[0] <= '{
          valid: response.valid && response.stat == STAT_SUM,
          included: response_included,
          slot: response.slot
      };
      for (int i = 1; i < MEAN_STAGES; i++) begin
        mean_tag_q[i] <= mean_tag_q[i-1];
      end

      // The rounding add follows the shift, as rnd(x, k) = (floor(x / 2^(k-1)) + 1) >> 1, which
      // keeps it off the path from the response.
      mean_shift_q <= 6'(LOG2_P + 1) + 6'(period_i.window_log2);
      round_q      <= round_t'(data) >>> mean_shift_q;
      mean_q       <= (round_q + round_t'(1)) >>> 1;
      if (mean_out_of_range) begin
        magnitude_q <= MAG_MAX;
      end else if (mean_q < 0) begin
        magnitude_q <= MAG_W'(-mean_q);
      end else begin
        magnitude_q <= MAG_W'(mean_q);
      end
      high_high_q <= magnitude_q[MAG_W-1:HALF_W] * magnitude_q[MAG_W-1:HALF_W];
      high_low_q  <= magnitude_q[MAG_W-1:HALF_W] * magnitude_q[HALF_W-1:0];
      low_low_q   <= magnitude_q[HALF_W-1:0] * magnitude_q[HALF_W-1:0];
      if (mean_load) begin
        mean_square_included_q <= mean_tag_q[MEAN_STAGES-1].included;
        mean_square_slot_q <= mean_tag_q[MEAN_STAGES-1].slot;
        mean_square_q <= (MEAN_SQUARE_W'(high_high_q) << (2 * HALF_W))
            + (MEAN_SQUARE_W'(high_low_q) << (HALF_W + 1)) + MEAN_SQUARE_W'(low_low_q);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mean_square_held_q <= 1'b0;
      square_held_q      <= 1'b0;
      square_q           <= '0;
      square_slot_q      <= '0;
    end else begin
      mean_square_held_q <= mean_load || (mean_square_held_q && !pair_ready);
      square_held_q      <= square_load || (square_held_q && !pair_ready);
      if (square_load) begin
        square_q      <= data;
        square_slot_q <= response.slot;
      end
    end
  end

  // variance and sums over the included slots
  logic                            variance_valid_q;
  logic                            variance_included_q;
  chan_t                           variance_slot_q;
  logic        [       STAT_W-1:0] variance_floor;
  logic signed [        VAR_W-1:0] variance_q;
  logic        [MEAN_SQUARE_W-1:0] variance_mean_square_q;
  logic        [        ACC_W-1:0] variance_sum;
  logic        [        ACC_W-1:0] mean_square_sum;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      variance_valid_q       <= 1'b0;
      variance_included_q    <= 1'b0;
      variance_slot_q        <= '0;
      variance_q             <= '0;
      variance_mean_square_q <= '0;
    end else begin
      variance_valid_q       <= pair_ready;
      variance_included_q    <= mean_square_included_q;
      variance_slot_q        <= mean_square_slot_q;
      variance_q             <= VAR_W'(square_q) - $signed({2'b00, mean_square_q});
      variance_mean_square_q <= mean_square_q;
    end
  end

  assign variance_floor = variance_q > 0 ? variance_q[STAT_W-1:0] : '0;

  sco_health_sum #(
      .WIDTH(ACC_W),
      .LOW_W(ACC_W / 2)
  ) u_variance_sum (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (start),
      .add_i   (variance_valid_q && variance_included_q),
      .addend_i(ACC_W'(variance_floor)),
      .sum_o   (variance_sum),
      .busy_o  (sum_busy[3])
  );

  sco_health_sum #(
      .WIDTH(ACC_W),
      .LOW_W(ACC_W / 2)
  ) u_mean_square_sum (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (start),
      .add_i   (variance_valid_q && variance_included_q),
      .addend_i(ACC_W'(variance_mean_square_q)),
      .sum_o   (mean_square_sum),
      .busy_o  (sum_busy[4])
  );

  always_comb begin
    busy = mean_square_held_q || square_held_q || variance_valid_q || sum_busy != '0;
    for (int i = 0; i < SNAP_READ_LATENCY; i++) begin
      busy = busy || tag_q[i].valid;
    end
    for (int i = 0; i < MEAN_STAGES; i++) begin
      busy = busy || mean_tag_q[i].valid;
    end
  end

  // out-of-band products
  logic [RATIO_W-1:0] ratio_q;
  logic               product_load;
  logic               above_band;

  assign product_load = state_q == STATE_READ_DIFF && state_d == STATE_PRODUCT;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ratio_q        <= '0;
      product_step_q <= '0;
    end else begin
      ratio_q <= RATIO_W'(cfg_i.oob_ratio * clear_triple_count_q);
      if (product_load) begin
        product_step_q <= '0;
      end else if (state_q == STATE_PRODUCT) begin
        product_step_q <= product_step_q + 1'b1;
      end
    end
  end

  sco_health_band #(
      .ACC_W  (ACC_W),
      .RATIO_W(RATIO_W)
  ) u_band (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .load_i      (product_load),
      .step_i      (state_q == STATE_PRODUCT),
      .pair_count_i(RATIO_W'(clear_pair_count_q)),
      .ratio_i     (ratio_q),
      .diff_sum_i  (diff_sum),
      .diff2_sum_i (diff2_sum),
      .above_o     (above_band)
  );

  // dead channel test on the slot variances
  logic dead_candidate;
  logic dead_agree;

  sco_health_dead u_dead (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .dead_shift_i   (cfg_i.dead_shift),
      .plaus_gain_i   (cfg_i.plaus_gain),
      .start_i        (start),
      .slot_valid_i   (variance_valid_q),
      .slot_i         (variance_slot_q),
      .slot_included_i(variance_included_q),
      .variance_i     (variance_floor),
      .test_i         (scan_load),
      .scanned_o      (dead_scanned),
      .done_o         (dead_done),
      .candidate_o    (dead_candidate),
      .agree_o        (dead_agree),
      .dead_o         (dead_slot)
  );

  // limits of the clipping and silent tests
  logic [  CLIP_W-1:0] clip_limit_q;
  logic [LAMBDA_W-1:0] lambda_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clip_limit_q <= '0;
      lambda_q     <= '0;
    end else begin
      clip_limit_q <= (CLIP_W'(rest_count_q) << (6'(LOG2_P) + 6'(period_i.window_log2)))
          >> cfg_i.clip_shift;
      lambda_q <= LAMBDA_W'(included_count_q * cfg_i.silent_limit) << LAMBDA_SHIFT;
    end
  end

  // judged reasons
  logic sat_done_q;
  logic clip_q;
  logic silent_q;
  logic dc_q;
  logic band_q;
  logic low_variance;
  logic unjudged;

  assign low_variance = variance_sum < ACC_W'(lambda_q);

  // with no pair or no triple clear of the candidates the band cannot be judged
  assign unjudged = dead_candidate && (clear_pair_count_q == '0 || clear_triple_count_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat_done_q <= 1'b0;
      clip_q     <= 1'b0;
      silent_q   <= 1'b0;
      dc_q       <= 1'b0;
      band_q     <= 1'b0;
    end else if (start) begin
      sat_done_q <= 1'b0;
      clip_q     <= 1'b0;
      silent_q   <= 1'b0;
      dc_q       <= 1'b0;
      band_q     <= 1'b0;
    end else if (state_q == STATE_JUDGE) begin
      sat_done_q <= (saturated_q & saturation_slot_q) != '0;
      clip_q     <= overrange_sum > acc_t'(clip_limit_q);
      silent_q   <= low_variance && mean_square_sum < ACC_W'(lambda_q);
      dc_q       <= low_variance && mean_square_sum >= ACC_W'(lambda_q);
      band_q     <= above_band;
    end
  end

  // exclusion mask changes from settle 0 to the cycle before done
  logic mask_changed_q;
  logic exclusion_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_changed_q <= 1'b0;
      exclusion_q    <= 1'b0;
    end else begin
      if (period_i.settle0) begin
        mask_changed_q <= mask_change_i;
      end else if (mask_change_i) begin
        mask_changed_q <= 1'b1;
      end
      if (start) begin
        exclusion_q <= 1'b0;
      end else if (present) begin
        exclusion_q <= mask_changed_q;
      end
    end
  end

  // dead candidates by channel
  logic                     spread_q;
  logic                     dead_found_q;
  logic  [NUM_CHANNELS-1:0] dead_chan_q;
  chan_t                    spread_chan_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spread_q      <= 1'b0;
      dead_found_q  <= 1'b0;
      dead_chan_q   <= '0;
      spread_chan_q <= '0;
    end else begin
      if (start) begin
        spread_q     <= 1'b0;
        dead_found_q <= 1'b0;
      end else if (state_q == STATE_JUDGE) begin
        spread_q     <= dead_candidate && (!dead_agree || unjudged);
        dead_found_q <= dead_candidate && dead_agree && !unjudged;
        dead_chan_q  <= '0;
        for (int s = NUM_CHANNELS - 1; s >= 0; s--) begin
          if (dead_slot[s]) begin
            dead_chan_q[slot_chan_i[s]] <= 1'b1;
            spread_chan_q <= slot_chan_i[s];
          end
        end
      end
    end
  end

  // verdict in the order of the reasons
  chan_t parity_chan;
  logic  dead_exclusion;

  always_comb begin
    parity_chan = '0;
    for (int c = NUM_CHANNELS - 1; c >= 0; c--) begin
      if (parity_q[c]) begin
        parity_chan = chan_t'(c);
      end
    end
  end

  always_comb begin
    verdict_o.done   = state_q == STATE_DONE;
    verdict_o.valid  = 1'b0;
    verdict_o.reason = log_code_e'('0);
    verdict_o.chan   = '0;
    dead_exclusion   = 1'b0;
    if (gap_q) begin
      verdict_o.reason = LOG_WINDOW_GAP;
    end else if (token_q) begin
      verdict_o.reason = LOG_WINDOW_TOKEN;
    end else if (bypass_q) begin
      verdict_o.reason = LOG_WINDOW_BYPASS;
    end else if (parity_q != '0) begin
      verdict_o.reason = LOG_WINDOW_PARITY;
      verdict_o.chan   = parity_chan;
    end else if (exclusion_q) begin
      verdict_o.reason = LOG_WINDOW_EXCLUSION;
    end else if (sat_done_q) begin
      verdict_o.reason = LOG_WINDOW_SATURATION;
    end else if (clip_q) begin
      verdict_o.reason = LOG_WINDOW_CLIP;
    end else if (silent_q) begin
      verdict_o.reason = LOG_WINDOW_SILENT;
    end else if (dc_q) begin
      verdict_o.reason = LOG_WINDOW_DC;
    end else if (band_q) begin
      verdict_o.reason = LOG_WINDOW_OUT_OF_BAND;
    end else if (spread_q) begin
      verdict_o.reason = LOG_WINDOW_SPREAD;
      verdict_o.chan   = spread_chan_q;
    end else if (dead_found_q) begin
      verdict_o.reason = LOG_WINDOW_EXCLUSION;
      dead_exclusion   = 1'b1;
    end else begin
      verdict_o.valid = verdict_o.done;
    end
  end

  // the verdict excludes its dead channels as done rises
  assign dead_exclude_o = present_q && dead_exclusion ? dead_chan_q : '0;

`ifndef SYNTHESIS
  `SCO_ASSERT(
      read_after_snapshot_a,
      snap_req_o.valid |-> period_i.phase == PHASE_SOLVE && period_i.count >= COUNT_FRAME_W'(SNAP_READY_CYCLE))
  `SCO_ASSERT(
      verdict_budget_a,
      period_i.phase == PHASE_SOLVE && period_i.count == COUNT_FRAME_W'(VERDICT_BUDGET - 1) |-> verdict_o.done)
  `SCO_ASSERT(arithmetic_ended_a, present |-> state_q == STATE_HELD)
  `SCO_ASSERT(done_at_budget_a, verdict_o.done && !$past(verdict_o.done) |-> $past(present))
  `SCO_ASSERT(response_present_a, response.valid |-> snap_rsp_i.valid)
  `SCO_ASSERT(square_not_lost_a, square_load |-> !square_held_q || pair_ready)
  `SCO_ASSERT(mean_square_not_lost_a, mean_load |-> !mean_square_held_q || pair_ready)
  `SCO_ASSERT(pair_same_slot_a, pair_ready |-> mean_square_slot_q == square_slot_q)
  `SCO_ASSERT(mean_in_range_a,
              mean_tag_q[2].valid |-> magnitude_q != MAG_MAX || mean_tag_q[2].included == 1'b0)
  `SCO_ASSERT_KNOWN(verdict_known_a, verdict_o)
  `SCO_ASSERT(dead_exclusion_at_done_a, dead_exclude_o != '0 |-> verdict_o.done && !$past
                                        (verdict_o.done))
  `SCO_ASSERT_KNOWN(request_known_a, snap_req_o.valid)
  `SCO_ASSERT(late_after_scan_a, response.valid && late_stat |-> state_q == STATE_READ_DIFF)
  `SCO_ASSERT(moments_before_scan_a, response.valid && !late_stat |-> state_q == STATE_READ)
  `SCO_ASSERT(overrange_clear_of_candidates_a, overrange_add |-> !dead_slot[response.slot])
  `SCO_ASSERT(diff_clear_of_candidates_a, diff_add |-> !pair_touched[response.slot])
  `SCO_ASSERT(diff2_clear_of_candidates_a, diff2_add |-> !triple_touched[response.slot])
  `SCO_ASSERT(triples_within_pairs_a, (clear_triple_q & ~clear_pair_q) == '0)
  `SCO_ASSERT(band_clear_of_fills_a, (clear_pair_q & ~$past(~unclear)) == '0)
  `SCO_ASSERT(product_loaded_a, state_q == STATE_PRODUCT && $past(state_q)
                                != STATE_PRODUCT |-> $past(product_load))
  `SCO_ASSERT(
      candidates_held_a,
      state_q == STATE_READ_DIFF || state_q == STATE_PRODUCT || state_q == STATE_DEAD || state_q == STATE_JUDGE |-> $stable
      (dead_slot))
  `SCO_ASSERT(unjudged_spread_a, state_q == STATE_HELD && unjudged |-> spread_q && !dead_found_q)
  `SCO_ASSERT(saturation_clear_of_candidates_a,
              state_q == STATE_HELD && sat_done_q |-> (saturated_q & ~triple_touched) != '0)
  `SCO_ASSERT(saturation_slots_held_a, state_q == STATE_JUDGE |-> $stable(saturation_slot_q))
  `SCO_ASSERT(rest_within_included_a, rest_count_q <= included_count_q)
  `SCO_ASSERT(no_exclusion_out_of_band_a,
              dead_exclude_o != '0 |-> !band_q && !silent_q && !dc_q && !clip_q && !sat_done_q)
  `SCO_COVER(late_token_c, verdict_o.done && token_q && !$past(token_q))
  `SCO_COVER(band_c, verdict_o.done && verdict_o.reason == LOG_WINDOW_OUT_OF_BAND)
  `SCO_COVER(silent_c, verdict_o.done && verdict_o.reason == LOG_WINDOW_SILENT)
  `SCO_COVER(exclusion_c, verdict_o.done && exclusion_q)
  `SCO_COVER(spread_c, verdict_o.done && verdict_o.reason == LOG_WINDOW_SPREAD)
  `SCO_COVER(dead_exclusion_c, dead_exclude_o != '0)
  `SCO_COVER(band_with_candidate_c,
             verdict_o.done && verdict_o.reason == LOG_WINDOW_OUT_OF_BAND && dead_candidate)
  `SCO_COVER(unjudged_spread_c, verdict_o.done && verdict_o.reason == LOG_WINDOW_SPREAD && unjudged)
  `SCO_COVER(band_with_excluded_c,
             verdict_o.done && verdict_o.reason == LOG_WINDOW_OUT_OF_BAND && included_i != '1)
  `SCO_COVER(band_fill_touched_c,
             verdict_o.done && dead_candidate && (~included_i & fill_touched) != '0)
  `SCO_COVER(saturation_touched_c,
             verdict_o.done && (saturated_q & triple_touched) != '0 && !sat_done_q)
`endif

endmodule
