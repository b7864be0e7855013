`include "sco_assert.svh"

module sco_stats
  import sco_pkg::*;
  import sco_stats_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  sample_frame_t                    frame_i,
    // verilator lint_off UNUSEDSIGNAL
    input  period_t                          period_i,
    input  cal_cfg_t                         cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic          [NUM_CHANNELS-1:0] included_i,
    input  stats_req_t    [ NUM_READERS-1:0] snap_req_i,
    output logic          [ NUM_READERS-1:0] snap_gnt_o,
    output stats_rsp_t                       snap_rsp_o
);

  localparam int unsigned CTL_STAGES = LANES_LATENCY + 1;
  localparam block_t HALF_LAST_BLOCK = block_t'(HALF_BLOCKS - 1);
  localparam block_t LAST_BLOCK = block_t'(TAPER_BLOCKS - 1);

  // frame position at the tap
  stage_ctl_t tap_ctl;
  logic [WINDOW_LOG2_W-1:0] block_log2;
  logic [COUNT_FRAME_W-1:0] frame_in_block;
  logic [COUNT_FRAME_W-1:0] block_mask;
  stage_ctl_t ctl_q[CTL_STAGES];

  // window settings
  logic [WINDOW_LOG2_W-1:0] window_log2_q;
  logic [SHIFT_W-1:0] shift;
  logic [NUM_CHANNELS-1:0] included_q;
  logic [INCLUDED_W-1:0] included_count;

  // slot units
  slot_value_t slot_value[NUM_CHANNELS][NUM_SUMS];
  block_sum_t block_sum[NUM_CHANNELS][NUM_SUMS];
  block_sum_t mean_block[NUM_CHANNELS];
  block_sum_t power_block[NUM_CHANNELS];
  stat_t running_sum[NUM_CHANNELS][NUM_SUMS];
  logic [NUM_CHANNELS-1:0] saturated;
  logic [NUM_CHANNELS-1:0] slot_done;
  block_t slot_done_block[NUM_CHANNELS];

  // block variation
  logic variation_start_q;
  block_t variation_block_q;
  logic variation_last;
  first_moment_t mean_first[NUM_CHANNELS];
  second_moment_t mean_second[NUM_CHANNELS];
  first_moment_t power_first[NUM_CHANNELS];
  second_moment_t power_second[NUM_CHANNELS];
  logic [POWER_TOTAL_W-1:0] power_total;
  logic [SCALE_W-1:0] power_scale;
  logic [SCALE_W-1:0] mean_scale;
  logic [NUM_CHANNELS-1:0] mean_flag;
  logic [NUM_CHANNELS-1:0] power_flag;
  logic flags_done;

  // snapshots
  logic terms_done_q;
  logic half_copy;
  logic full_terms_q;
  stat_t half_q[NUM_CHANNELS][NUM_SUMS];
  stat_t full_q[NUM_CHANNELS][NUM_SUMS];
  logic [2:0] full_flags_q[NUM_CHANNELS];

  // read port
  logic [NUM_READERS-1:0] grant;
  // verilator lint_off UNUSEDSIGNAL
  stats_req_t selected;
  // verilator lint_on UNUSEDSIGNAL
  stat_t word;
  stats_rsp_t read_q;
  stats_rsp_t response_q;

  // position of the tap frame in its block
  assign block_log2 = period_i.window_log2 - WINDOW_LOG2_W'(BLOCK_W);
  assign block_mask = ~(COUNT_FRAME_W'('1) << block_log2);
  assign frame_in_block = period_i.count & block_mask;

  always_comb begin
    tap_ctl.accum = period_i.phase == PHASE_ACCUM;
    tap_ctl.block_first = frame_in_block == '0;
    tap_ctl.block_last = frame_in_block == block_mask;
    tap_ctl.block = block_t'(period_i.count >> block_log2);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = 0; stage < CTL_STAGES; stage++) begin
        ctl_q[stage] <= '0;
      end
    end else begin
      ctl_q[0] <= tap_ctl;
      for (int unsigned stage = 1; stage < CTL_STAGES; stage++) begin
        ctl_q[stage] <= ctl_q[stage-1];
      end
    end
  end

  // W and the included slots hold for the window and its solve slot. The
  // included slots are taken at the first accumulation frame, because the
  // health unit latches them at the edge that ends settle 0.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_log2_q <= WINDOW_LOG2_W'(WINDOW_LOG2_MIN);
      included_q <= '0;
    end else if (tap_ctl.accum) begin
      window_log2_q <= period_i.window_log2;
      if (period_i.count == '0) begin
        included_q <= included_i;
      end
    end
  end

  assign shift = SHIFT_W'(WINDOW_LOG2_W'(COPY_LOG2) + window_log2_q - WINDOW_LOG2_W'(LANE_SHIFT_BIAS));

  always_comb begin
    included_count = '0;
    for (int unsigned slot = 0; slot < NUM_CHANNELS; slot++) begin
      included_count = included_count + INCLUDED_W'(included_q[slot]);
    end
  end

  // lanes and slots
  sco_stats_lanes u_lanes (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .frame_i     (frame_i),
      .shift_i     (shift),
      .slot_value_o(slot_value)
  );

  for (genvar slot = 0; slot < NUM_CHANNELS; slot++) begin : g_slot
    sco_stats_slot u_slot (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .value_i      (slot_value[slot]),
        .ctl_i        (ctl_q[LANES_LATENCY-2]),
        .window_log2_i(window_log2_q),
        .block_sum_o  (block_sum[slot]),
        .sum_o        (running_sum[slot]),
        .saturated_o  (saturated[slot]),
        .done_o       (slot_done[slot]),
        .done_block_o (slot_done_block[slot])
    );

    assign mean_block[slot]  = block_sum[slot][SUM_SAMPLE];
    assign power_block[slot] = block_sum[slot][SUM_SQUARE];
  end

  // block variation, started when the slots hold a block
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      variation_start_q <= 1'b0;
      variation_block_q <= '0;
    end else begin
      variation_start_q <= ctl_q[LANES_LATENCY].accum && ctl_q[LANES_LATENCY].block_last;
      variation_block_q <= ctl_q[LANES_LATENCY].block;
    end
  end

  sco_stats_variation u_variation (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (variation_start_q),
      .block_i         (variation_block_q),
      .mean_i          (mean_block),
      .power_i         (power_block),
      .included_i      (included_q),
      .included_count_i(included_count),
      .shift_i         (shift),
      .last_o          (variation_last),
      .mean_first_o    (mean_first),
      .mean_second_o   (mean_second),
      .power_first_o   (power_first),
      .power_second_o  (power_second),
      .power_total_o   (power_total),
      .power_scale_o   (power_scale),
      .mean_scale_o    (mean_scale)
  );

  sco_stats_flags u_flags (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (variation_last),
      .mean_first_i    (mean_first),
      .mean_second_i   (mean_second),
      .power_first_i   (power_first),
      .power_second_i  (power_second),
      .power_total_i   (power_total),
      .power_scale_i   (power_scale),
      .mean_scale_i    (mean_scale),
      .included_i      (included_q),
      .included_count_i(included_count),
      .shift_i         (shift),
      .window_log2_i   (window_log2_q),
      .var_k_i         (cfg_i.var_k),
      .mean_flag_o     (mean_flag),
      .power_flag_o    (power_flag),
      .done_o          (flags_done)
  );

  // The half snapshot is copied once the terms of block 63 are in, and the
  // full snapshot, flags included, once the flags of the window are done.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      terms_done_q <= 1'b0;
      full_terms_q <= 1'b0;
    end else begin
      terms_done_q <= slot_done[0] && slot_done_block[0] == HALF_LAST_BLOCK;
      if (slot_done[0] && slot_done_block[0] == LAST_BLOCK) begin
        full_terms_q <= 1'b1;
      end else if (flags_done) begin
        full_terms_q <= 1'b0;
      end
    end
  end

  assign half_copy = terms_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned slot = 0; slot < NUM_CHANNELS; slot++) begin
        half_q[slot] <= '{default: '0};
        full_q[slot] <= '{default: '0};
        full_flags_q[slot] <= '0;
      end
    end else begin
      if (half_copy) begin
        half_q <= running_sum;
      end
      if (flags_done) begin
        full_q <= running_sum;
        for (int unsigned slot = 0; slot < NUM_CHANNELS; slot++) begin
          full_flags_q[slot][FLAG_VAR_MEAN]  <= mean_flag[slot];
          full_flags_q[slot][FLAG_VAR_POWER] <= power_flag[slot];
          full_flags_q[slot][FLAG_SATURATED] <= saturated[slot];
        end
      end
    end
  end

  // read port
  sco_stats_port u_port (
      .clk_i,
      .rst_ni,
      .req_i     (snap_req_i),
      .gnt_o     (grant),
      .selected_o(selected)
  );

  // The word is taken in the grant cycle, so every reader sees the snapshot
  // as it is in that cycle.
  always_comb begin
    word = '0;
    if (selected.stat == STAT_FLAGS) begin
      if (selected.snap == SNAP_FULL) begin
        word = stat_t'(full_flags_q[selected.slot]);
      end
    end else if (selected.stat < STAT_FLAGS) begin
      word = (selected.snap == SNAP_FULL) ? full_q[selected.slot][selected.stat[SUM_INDEX_W-1:0]]
          : half_q[selected.slot][selected.stat[SUM_INDEX_W-1:0]];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= '0;
      response_q <= '0;
    end else begin
      read_q.valid <= grant != '0;
      if (grant != '0) begin
        read_q.data <= word;
      end
      response_q <= read_q;
    end
  end

  assign snap_gnt_o = grant;
  assign snap_rsp_o = response_q;

  // assertions
`ifndef SYNTHESIS
  logic half_pending_q;
  logic full_pending_q;
  logic [NUM_CHANNELS*NUM_SUMS*STAT_W-1:0] half_bits;
  logic [NUM_CHANNELS*NUM_SUMS*STAT_W-1:0] full_bits;
  logic [NUM_CHANNELS*$bits(full_flags_q[0])-1:0] flags_bits;
  logic snapshot_hold;

  // snapshots owed since the last frame of each half
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_pending_q <= 1'b0;
      full_pending_q <= 1'b0;
    end else begin
      if (tap_ctl.accum && period_i.half_last) begin
        half_pending_q <= 1'b1;
      end else if (half_copy) begin
        half_pending_q <= 1'b0;
      end
      if (tap_ctl.accum && period_i.window_last) begin
        full_pending_q <= 1'b1;
      end else if (flags_done) begin
        full_pending_q <= 1'b0;
      end
    end
  end

  `SCO_ASSERT(
      full_in_time,
      period_i.phase == PHASE_SOLVE && period_i.count == COUNT_FRAME_W'(SNAP_READY_CYCLE - 1) |-> !full_pending_q || flags_done)
  `SCO_ASSERT(
      half_in_time,
      tap_ctl.accum && period_i.count == (COUNT_FRAME_W'(1) << (period_i.window_log2 - WINDOW_LOG2_W'(1))) + COUNT_FRAME_W'(SNAP_READY_CYCLE - 1) |-> !half_pending_q || half_copy)
  `SCO_ASSERT(one_half_copy, half_copy |-> half_pending_q)
  `SCO_ASSERT(one_full_copy, flags_done |-> full_pending_q)

  // snapshots hold from cycle 128 of the solve slot to the decision point
  always_comb begin
    for (int unsigned slot = 0; slot < NUM_CHANNELS; slot++) begin
      for (int unsigned sum = 0; sum < NUM_SUMS; sum++) begin
        half_bits[(slot*NUM_SUMS+sum)*STAT_W+:STAT_W] = half_q[slot][sum];
        full_bits[(slot*NUM_SUMS+sum)*STAT_W+:STAT_W] = full_q[slot][sum];
      end
      flags_bits[slot*$bits(full_flags_q[0])+:$bits(full_flags_q[0])] = full_flags_q[slot];
    end
  end

  assign snapshot_hold = period_i.phase == PHASE_SOLVE
      && period_i.count > COUNT_FRAME_W'(SNAP_READY_CYCLE);

  `SCO_ASSERT(snapshots_stable, snapshot_hold |-> $stable(half_bits) && $stable(full_bits)
                                && $stable(flags_bits))
`endif

  // readers hold a request unchanged until it is granted, or withdraw it on an abort
  for (genvar reader = 0; reader < NUM_READERS; reader++) begin : g_request_check
    `SCO_ASSERT(request_held,
                snap_req_i[reader].valid && !snap_gnt_o[reader]
                |=> !snap_req_i[reader].valid || $stable(
                    snap_req_i[reader]
                ))
  end

  `SCO_ASSERT(response_latency, grant != '0 |-> ##SNAP_READ_LATENCY snap_rsp_o.valid)
  `SCO_ASSERT(response_only, grant == '0 |-> ##SNAP_READ_LATENCY !snap_rsp_o.valid)
  `SCO_ASSERT(response_word, grant != '0 |-> ##SNAP_READ_LATENCY snap_rsp_o.data == $past
                             (word, SNAP_READ_LATENCY))
  `SCO_ASSERT(slots_together, slot_done == '0 || slot_done == '1)
  `SCO_ASSERT(flags_after_terms, flags_done |-> full_terms_q)
  `SCO_ASSERT(phase_known, !$isunknown(period_i.phase))
  `SCO_ASSERT_KNOWN(response_valid_known, snap_rsp_o.valid)
  `SCO_COVER(half_snapshot, half_copy)
  `SCO_COVER(full_snapshot, flags_done)

endmodule
