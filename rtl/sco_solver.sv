`include "sco_assert.svh"

module sco_solver
  import sco_pkg::*;
  import sco_solver_pkg::*;
  import sco_solver_ucode_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  period_t                       period_i,
    input  cal_cfg_t                      cfg_i,
    input  logic       [NUM_CHANNELS-1:0] included_i,
    input  logic                          running_i,
    input  lanemap_t                      lanemap_i,
    input  coef_bank_t                    gain_i,
    output stats_req_t                    snap_req_o,
    input  logic                          snap_gnt_i,
    input  stats_rsp_t                    snap_rsp_i,
    output proposal_t                     proposal_o,
    output logic                          busy_o,
    output logic                          arith_fault_o,
    input  logic                          table_start_i,
    input  table_job_t                    table_job_i,
    input  logic                          table_abort_i,
    output logic                          table_done_o,
    output hist_req_t                     hist_req_o,
    input  hist_rsp_t                     hist_rsp_i,
    output tbl_req_t                      tbl_req_o,
    input  logic                          tbl_ready_i,
    input  logic                          tbl_refused_i,
    input  logic                          spare_lock_i,
    output logic                          verify_start_o,
    output logic                          table_busy_o
);

  localparam int unsigned LOG_LANES_PER_CHANNEL = $clog2(LANES_PER_CHANNEL);
  localparam int unsigned SET_COUNT_W = $clog2(NUM_CHANNELS + 1);

  // the health and coefficient readers hold the port for at most 8 M cycles of a solve slot,
  // and twice that is budgeted
  localparam int unsigned STALL_MAX = 2 * NUM_STATS * NUM_CHANNELS;
  localparam int unsigned DONE_CYCLE = WINDOW_PROGRAM_START + 1 + WORST_CYCLES + STALL_MAX;
  localparam int unsigned CYCLE_W = $clog2(SOLVE_FRAMES + 1);
  localparam int unsigned LG_W = $bits(period_i.window_log2);

  if ($bits(ucode_t) != UCODE_W) begin : g_rom_layout
    $error("micro-instruction layout differs from the generated ROM");
  end

  if (DONE_CYCLE > WINDOW_PROGRAM_END - 1) begin : g_budget
    $error("window program exceeds its budget");
  end

  if (TABLE_WORST_CYCLES > TABLE_PROGRAM_CYCLES) begin : g_table_budget
    $error("table program exceeds its budget");
  end

  // a chunk ends this many cycles before solve slot cycle 128 at the latest, which covers the
  // longest divide still in flight after its last issue
  localparam int unsigned CHUNK_DRAIN = 32;
  localparam int unsigned CHUNK_LEAD = CHUNK_CYCLES + CHUNK_DRAIN - WINDOW_PROGRAM_START;
  localparam int unsigned TABLE_COUNT_W = $clog2(TABLE_PROGRAM_CYCLES + 1) + 1;

  // program start, abort and fault
  logic busy_q;
  logic excepted_q;
  logic start;
  logic program_end;
  logic stop;
  logic exception;
  logic abort;
  logic fault_event;
  logic exec_fault;
  logic exec_end;

  assign start = !busy_q && running_i && period_i.phase == PHASE_SOLVE
      && period_i.count == COUNT_FRAME_W'(WINDOW_PROGRAM_START);
  assign program_end = period_i.phase == PHASE_SOLVE
      && period_i.count == COUNT_FRAME_W'(WINDOW_PROGRAM_END);
  assign stop = !running_i && period_i.phase == PHASE_SOLVE
      && period_i.count < COUNT_FRAME_W'(WINDOW_PROGRAM_END);
  assign exception = busy_q && exec_fault;
  assign abort = busy_q && (stop || exception || program_end);
  assign fault_event = program_end && (busy_q || excepted_q);

  // an exception stops the program at once, and the fault waits for the end of the budget
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      excepted_q <= 1'b0;
    end else if (start || stop || program_end) begin
      excepted_q <= 1'b0;
    end else if (exception) begin
      excepted_q <= 1'b1;
    end
  end

  // table program job and ownership
  logic running_q;
  logic table_abort;
  logic [2:0] smooth_q;
  logic [4:0] weight_shift_q;
  word_t exc_min_q;
  word_t ens_min_q;

  assign table_abort = table_abort_i || (running_i != running_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q      <= 1'b0;
      smooth_q       <= '0;
      weight_shift_q <= '0;
      exc_min_q      <= '0;
      ens_min_q      <= '0;
    end else begin
      running_q <= running_i;
      if (table_start_i) begin
        smooth_q       <= table_job_i.smooth_shift;
        // the weight is fY >> (RUN_LOG2 - N - 4), taken from a field that holds fY << 8
        weight_shift_q <= table_job_i.run_log2 - 5'(CODE_WIDTH) + 5'd4;
        exc_min_q      <= word_t'(table_job_i.exc_min) <<< 8;
        ens_min_q      <= word_t'(table_job_i.ens_min);
      end
    end
  end

  // room for a chunk: the window program idle and solve slot cycle 128 far enough away
  logic chunk_room;
  logic [COUNT_FRAME_W:0] frames_left;

  assign frames_left = ({1'b0, COUNT_FRAME_W'(1)} << period_i.window_log2) - {1'b0, period_i.count};

  always_comb begin
    case (period_i.phase)
      PHASE_SOLVE: begin
        chunk_room = period_i.count >= COUNT_FRAME_W'(WINDOW_PROGRAM_START) && !busy_q && !start;
      end
      PHASE_ACCUM: chunk_room = frames_left >= (COUNT_FRAME_W + 1)'(CHUNK_LEAD);
      default: chunk_room = 1'b1;
    endcase
    if (spare_lock_i || table_abort) begin
      chunk_room = 1'b0;
    end
  end

  // inputs held for the program
  logic [NUM_CHANNELS-1:0] included_q;
  lanemap_t lanemap_q;
  gain_t [NUM_CHANNELS-1:0] gain_q;
  word_t [NUM_CHANNELS-1:0] gain_word;
  logic [LG_W-1:0] lg_q;
  logic [$bits(cfg_i.half_k)-1:0] half_k_q;
  logic [$bits(cfg_i.plaus_offset)-1:0] plaus_offset_q;
  logic [$bits(cfg_i.plaus_gain)-1:0] plaus_gain_q;
  logic [$bits(cfg_i.plaus_skew)-1:0] plaus_skew_q;
  logic [$bits(cfg_i.noise_cap)-1:0] noise_cap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      included_q     <= '0;
      lanemap_q      <= lanemap_identity();
      gain_q         <= '0;
      lg_q           <= '0;
      half_k_q       <= '0;
      plaus_offset_q <= '0;
      plaus_gain_q   <= '0;
      plaus_skew_q   <= '0;
      noise_cap_q    <= '0;
    end else if (start) begin
      included_q     <= included_i;
      lanemap_q      <= lanemap_i;
      lg_q           <= LG_W'(LOG_LANES_PER_CHANNEL) + period_i.window_log2;
      half_k_q       <= cfg_i.half_k;
      plaus_offset_q <= cfg_i.plaus_offset;
      plaus_gain_q   <= cfg_i.plaus_gain;
      plaus_skew_q   <= cfg_i.plaus_skew;
      noise_cap_q    <= cfg_i.noise_cap;
      for (int slot = 0; slot < NUM_CHANNELS; slot++) begin
        gain_q[slot] <= gain_i[lanemap_i[slot]].gain;
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < NUM_CHANNELS; slot++) begin
      gain_word[slot] = word_t'(gain_q[slot]);
    end
  end

  // slot sets
  logic [NUM_CHANNELS-1:0] set_p1;
  logic [NUM_CHANNELS-1:0] set_p2;
  logic [NUM_CHANNELS-1:0] set_p3;
  logic [SET_COUNT_W-1:0] count_i;
  logic [SET_COUNT_W-1:0] count_p1;
  logic [SET_COUNT_W-1:0] count_p2;
  logic [SET_COUNT_W-1:0] count_p3;
  chan_t rotate;

  always_comb begin
    rotate = '0;
    for (int slot = NUM_CHANNELS - 1; slot >= 0; slot--) begin
      if (!included_q[slot]) begin
        rotate = chan_t'(slot + 1);
      end
    end
  end

  always_comb begin
    count_i  = '0;
    count_p1 = '0;
    count_p2 = '0;
    count_p3 = '0;
    for (int slot = 0; slot < NUM_CHANNELS; slot++) begin
      set_p1[slot] = included_q[slot] && included_q[(slot+NUM_CHANNELS-1)%NUM_CHANNELS];
      set_p2[slot] = included_q[slot] && included_q[(slot+NUM_CHANNELS-2)%NUM_CHANNELS];
      set_p3[slot] = set_p1[slot] && set_p2[slot];
      count_i      = count_i + SET_COUNT_W'(included_q[slot]);
      count_p1     = count_p1 + SET_COUNT_W'(set_p1[slot]);
      count_p2     = count_p2 + SET_COUNT_W'(set_p2[slot]);
      count_p3     = count_p3 + SET_COUNT_W'(set_p3[slot]);
    end
  end

  word_t [HW_SOURCES-1:0] hw;

  always_comb begin
    hw               = '0;
    hw[HW_COUNT_I]   = word_t'(count_i);
    hw[HW_COUNT_P1]  = word_t'(count_p1);
    hw[HW_COUNT_P2]  = word_t'(count_p2);
    hw[HW_COUNT_P3]  = word_t'(count_p3);
    hw[HW_EXCLUDED]  = word_t'(NUM_CHANNELS) - word_t'(count_i);
    hw[HW_HALF_K]    = word_t'(half_k_q);
    hw[HW_PLAUS_OFF] = word_t'(plaus_offset_q);
    hw[HW_PLAUS_GN]  = word_t'(plaus_gain_q);
    hw[HW_PLAUS_SK]  = word_t'(plaus_skew_q);
    hw[HW_NOISE_CAP] = word_t'(noise_cap_q);
  end

  // engine
  logic issue;
  logic enable;
  ucode_t uop;
  addr_t addr_d;
  addr_t addr_a;
  addr_t addr_b;
  chan_t issue_slot;
  logic read_a;
  logic read_b;
  logic seq_running;
  logic [NUM_COEF_KINDS-1:0] held;
  logic cf;
  logic [NUM_COEF_KINDS:0] flags_pending;
  addr_t [HAZARD_STAGES-1:0] write_addr;
  logic [HAZARD_STAGES-1:0] write_pending;
  logic div_busy;
  logic sqrt_busy;
  logic out_valid;
  kind_e out_kind;
  chan_t out_slot;
  resid_t out_value;
  logic pred_ok;
  logic in_table;
  pair_t issue_pair;
  hist_req_t hist_read;
  hist_req_t hist_write;
  logic hist_write_x1;
  hist_ram_t hist_write_x1_ram;
  pair_t hist_write_x1_pair;
  logic macc_busy;
  logic tbl_push;
  pair_t tbl_push_pair;
  entry_t [1:0] tbl_push_data;
  logic tbl_write_x1;
  logic table_running;
  logic chunk;
  logic table_fault;
  tbl_req_t tbl_q;

  sco_solver_seq u_seq (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .start_i             (start),
      .abort_i             (abort),
      .table_start_i       (table_start_i),
      .table_abort_i       (table_abort),
      .chunk_room_i        (chunk_room),
      .spare_lock_i        (spare_lock_i),
      .tbl_ready_i         (tbl_ready_i),
      .tbl_full_i          (tbl_q.valid),
      .tbl_write_x1_i      (tbl_write_x1),
      .hist_write_x1_i     (hist_write_x1),
      .hist_write_x1_ram_i (hist_write_x1_ram),
      .hist_write_x1_pair_i(hist_write_x1_pair),
      .hist_write_x2_i     (hist_write.valid),
      .macc_busy_i         (macc_busy),
      .included_i          (included_q),
      .set_p1_i            (set_p1),
      .set_p2_i            (set_p2),
      .set_p3_i            (set_p3),
      .rotate_i            (rotate),
      .held_i              (held),
      .cf_i                (cf),
      .flags_pending_i     (flags_pending),
      .write_addr_i        (write_addr),
      .write_pending_i     (write_pending),
      .div_busy_i          (div_busy),
      .sqrt_busy_i         (sqrt_busy),
      .snap_gnt_i          (snap_gnt_i),
      .snap_req_o          (snap_req_o),
      .hist_read_o         (hist_read),
      .verify_start_o      (verify_start_o),
      .issue_o             (issue),
      .enable_o            (enable),
      .pred_ok_o           (pred_ok),
      .table_o             (in_table),
      .pair_o              (issue_pair),
      .uop_o               (uop),
      .addr_d_o            (addr_d),
      .addr_a_o            (addr_a),
      .addr_b_o            (addr_b),
      .slot_o              (issue_slot),
      .read_a_o            (read_a),
      .read_b_o            (read_b),
      .running_o           (seq_running),
      .table_running_o     (table_running),
      .chunk_o             (chunk)
  );

  sco_solver_exec u_exec (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .start_i             (start),
      .abort_i             (abort),
      .table_abort_i       (table_abort),
      .issue_i             (issue),
      .enable_i            (enable),
      .pred_ok_i           (pred_ok),
      .table_i             (in_table),
      .pair_i              (issue_pair),
      .uop_i               (uop),
      .addr_d_i            (addr_d),
      .addr_a_i            (addr_a),
      .addr_b_i            (addr_b),
      .slot_i              (issue_slot),
      .read_a_i            (read_a),
      .read_b_i            (read_b),
      .gain_i              (gain_word),
      .hw_i                (hw),
      .lg_i                (lg_q),
      .smooth_i            (smooth_q),
      .weight_shift_i      (weight_shift_q),
      .exc_min_i           (exc_min_q),
      .ens_min_i           (ens_min_q),
      .snap_rsp_i          (snap_rsp_i),
      .hist_rsp_i          (hist_rsp_i),
      .held_o              (held),
      .cf_o                (cf),
      .flags_pending_o     (flags_pending),
      .write_addr_o        (write_addr),
      .write_pending_o     (write_pending),
      .div_busy_o          (div_busy),
      .sqrt_busy_o         (sqrt_busy),
      .macc_busy_o         (macc_busy),
      .hist_write_o        (hist_write),
      .hist_write_x1_o     (hist_write_x1),
      .hist_write_x1_ram_o (hist_write_x1_ram),
      .hist_write_x1_pair_o(hist_write_x1_pair),
      .tbl_push_o          (tbl_push),
      .tbl_push_pair_o     (tbl_push_pair),
      .tbl_push_data_o     (tbl_push_data),
      .tbl_write_x1_o      (tbl_write_x1),
      .out_valid_o         (out_valid),
      .out_kind_o          (out_kind),
      .out_slot_o          (out_slot),
      .out_value_o         (out_value),
      .end_o               (exec_end),
      .fault_o             (exec_fault),
      .table_fault_o       (table_fault)
  );

  // nothing is written from the cycle of an abort on
  always_comb begin
    hist_req_o = hist_write.valid ? hist_write : hist_read;
    if (table_abort) begin
      hist_req_o.valid = 1'b0;
    end
  end

  // spare writes wait in one register while the spare is locked or a verify pass runs
  logic tbl_taken;

  assign tbl_taken = tbl_q.valid && tbl_ready_i && !spare_lock_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tbl_q <= '0;
    end else if (table_abort) begin
      tbl_q <= '0;
    end else if (tbl_push) begin
      tbl_q.valid  <= 1'b1;
      tbl_q.write  <= 1'b1;
      tbl_q.writer <= WRITER_SOLVER;
      tbl_q.copy   <= '0;
      tbl_q.pair   <= tbl_push_pair;
      tbl_q.data   <= tbl_push_data;
    end else if (tbl_taken) begin
      tbl_q.valid <= 1'b0;
    end
  end

  always_comb begin
    tbl_req_o = tbl_q;
    tbl_req_o.valid = tbl_q.valid && !spare_lock_i && !table_abort;
  end

  assign table_done_o = verify_start_o;
  assign table_busy_o = table_running;

  // proposal
  logic done_q;
  logic [NUM_COEF_KINDS-1:0] held_q;
  resid_vec_t [NUM_COEF_KINDS-1:0] resid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      done_q  <= 1'b0;
      held_q  <= '0;
      resid_q <= '0;
    end else if (start) begin
      busy_q  <= 1'b1;
      done_q  <= 1'b0;
      held_q  <= '0;
      resid_q <= '0;
    end else if (stop) begin
      busy_q  <= 1'b0;
      done_q  <= 1'b0;
      held_q  <= '0;
      resid_q <= '0;
    end else if (abort) begin
      busy_q <= 1'b0;
    end else begin
      if (out_valid) begin
        resid_q[out_kind][lanemap_q[out_slot]] <= out_value;
      end
      if (busy_q && exec_end) begin
        busy_q <= 1'b0;
        done_q <= 1'b1;
        held_q <= held;
      end else if (period_i.decision) begin
        done_q <= 1'b0;
      end
    end
  end

  // a held kind proposes no change
  always_comb begin
    proposal_o.done = done_q;
    proposal_o.held = held_q;
    for (int kind = 0; kind < NUM_COEF_KINDS; kind++) begin
      proposal_o.resid[kind] = held_q[kind] ? '0 : resid_q[kind];
    end
  end

  assign busy_o = busy_q;
  assign arith_fault_o = fault_event;

  // cycle budget
  logic [CYCLE_W-1:0] cycles_q;
  logic [CYCLE_W-1:0] stalls_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycles_q <= '0;
      stalls_q <= '0;
    end else if (start) begin
      cycles_q <= '0;
      stalls_q <= '0;
    end else if (busy_q) begin
      cycles_q <= cycles_q + 1'b1;
      if (snap_req_o.valid && !snap_gnt_i) begin
        stalls_q <= stalls_q + 1'b1;
      end
    end
  end

  // table program time, less the cycles it waits for the spare
  logic [TABLE_COUNT_W-1:0] table_cycles_q;
  logic [TABLE_COUNT_W-1:0] table_waits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_cycles_q <= '0;
      table_waits_q  <= '0;
    end else if (table_start_i) begin
      table_cycles_q <= '0;
      table_waits_q  <= '0;
    end else if (in_table) begin
      table_cycles_q <= table_cycles_q + 1'b1;
      if (spare_lock_i || !tbl_ready_i || tbl_q.valid && !tbl_taken) begin
        table_waits_q <= table_waits_q + 1'b1;
      end
    end
  end

  `SCO_ASSERT(solver_table_in_budget,
              in_table |-> table_cycles_q <= TABLE_COUNT_W'(TABLE_WORST_CYCLES) + table_waits_q)
  `SCO_ASSERT(solver_table_no_fault, !table_fault)
  `SCO_ASSERT(solver_table_not_refused, $past(tbl_req_o.valid && tbl_ready_i) |-> !tbl_refused_i)
  `SCO_ASSERT(solver_table_port_alone, hist_write.valid |-> !hist_read.valid)
  // the window program starts at cycle 128 with the engine to itself
  `SCO_ASSERT(
      solver_starts_at_128,
      $rose(busy_q) |-> $past
      (period_i.phase == PHASE_SOLVE && period_i.count == COUNT_FRAME_W'(WINDOW_PROGRAM_START)))
  `SCO_ASSERT(solver_chunk_yields, start |-> !chunk || spare_lock_i)
  `SCO_COVER(solver_table_yields, $fell(chunk) && table_running)
  `SCO_COVER(solver_table_after_window, in_table && period_i.phase == PHASE_SOLVE)
  `SCO_COVER(solver_table_lock_wait, table_running && spare_lock_i)
  `SCO_COVER(solver_table_verify, verify_start_o)
  `SCO_ASSERT(solver_cycles_in_budget, busy_q |-> cycles_q <= CYCLE_W'(WORST_CYCLES) + stalls_q)
  `SCO_ASSERT(solver_stalls_in_bound, busy_q |-> stalls_q <= CYCLE_W'(STALL_MAX))
  `SCO_ASSERT(
      solver_done_in_time,
      exec_end && busy_q |-> period_i.phase == PHASE_SOLVE && period_i.count <= COUNT_FRAME_W'(WINDOW_PROGRAM_END - 1))
  `SCO_ASSERT(solver_seq_idle, !busy_q |-> !seq_running)
  `SCO_ASSERT(solver_done_without_exception, done_q |-> !excepted_q && !busy_q)
  `SCO_ASSERT_KNOWN(solver_done_known, done_q)
  `SCO_ASSERT_KNOWN(solver_fault_known, arith_fault_o)

  // a table write between the execution stage and the port as ownership changes
  `SCO_COVER(solver_owner_change_write,
             running_i != running_q && (tbl_q.valid || tbl_push || tbl_write_x1))

endmodule
