`include "sco_assert.svh"

module sco_hist
  import sco_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  code_frame_t                    frame_i,
    input  logic                           ahead_accum_i,
    input  hist_start_t                    start_i,
    input  logic                           frozen_i,
    input  logic                           owner_change_i,
    input  lanemap_t                       lanemap_i,
    input  logic        [NUM_CHANNELS-1:0] excluded_i,
    input  hist_req_t                      req_i,
    output hist_rsp_t                      rsp_o,
    output hist_run_t                      run_o,
    output logic                           busy_o
);

  localparam int unsigned P = LANES_PER_CHANNEL;
  localparam int unsigned ENSEMBLE = P;
  localparam int unsigned P_LOG2 = $clog2(P);
  localparam int unsigned TALLY_W = $clog2(P + 1);
  localparam code_t CODE_MAX = '1;
  localparam pair_t PAIR_LAST = '1;

  typedef logic [TALLY_W-1:0] tally_t;

  typedef enum logic [1:0] {
    RUN_IDLE,
    RUN_CLEAR,
    RUN_COUNT
  } run_state_e;

  run_state_e  run_state_q;
  pair_t       clear_pair_q;
  chan_t       run_chan_q;
  logic        run_capture_q;
  hist_count_t frames_left_q;
  lane_t       ensemble_lane_q;
  lanemap_t    lanemap_q;

  // start, accepted only while idle
  logic        start;
  hist_count_t run_frames;

  assign start = start_i.valid && !busy_o;

  always_comb begin
    if (32'(start_i.run_log2) > P_LOG2) begin
      run_frames = hist_count_t'(1) << (32'(start_i.run_log2) - P_LOG2);
    end else begin
      run_frames = hist_count_t'(1);
    end
  end

  // abandon causes, in the order of their log codes
  logic      clearing;
  logic      counting;
  logic      gap;
  logic      excluded;
  logic      disturbed;
  logic      abandon;
  log_code_e abandon_cause;

  assign clearing  = run_state_q == RUN_CLEAR;
  assign counting  = run_state_q == RUN_COUNT;
  assign gap       = counting && ahead_accum_i && !frame_i.ctl.valid;
  assign excluded  = excluded_i[run_chan_q];
  assign disturbed = frozen_i || owner_change_i || lanemap_i != lanemap_q;
  assign abandon   = gap || ((clearing || counting) && (excluded || disturbed));

  always_comb begin
    if (gap) begin
      abandon_cause = LOG_RUN_GAP;
    end else if (excluded) begin
      abandon_cause = LOG_RUN_EXCLUSION;
    end else begin
      abandon_cause = LOG_RUN_ABANDONED;
    end
  end

  // counted frame and the one that finishes the run
  logic count;
  logic finish;

  assign count  = counting && ahead_accum_i && frame_i.ctl.valid && !abandon;
  assign finish = count && frames_left_q == hist_count_t'(1);

  // run sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_state_q     <= RUN_IDLE;
      clear_pair_q    <= '0;
      run_chan_q      <= '0;
      run_capture_q   <= 1'b0;
      frames_left_q   <= '0;
      ensemble_lane_q <= '0;
      lanemap_q       <= lanemap_identity();
    end else begin
      lanemap_q <= lanemap_i;
      if (start) begin
        run_state_q     <= RUN_CLEAR;
        clear_pair_q    <= '0;
        run_chan_q      <= start_i.chan;
        run_capture_q   <= start_i.capture;
        frames_left_q   <= run_frames;
        ensemble_lane_q <= '0;
      end else if (abandon || finish) begin
        run_state_q <= RUN_IDLE;
      end else if (clearing) begin
        clear_pair_q <= clear_pair_q + pair_t'(1);
        if (clear_pair_q == PAIR_LAST) begin
          run_state_q <= RUN_COUNT;
        end
      end
      if (count) begin
        frames_left_q   <= frames_left_q - hist_count_t'(1);
        ensemble_lane_q <= ensemble_lane_q + lane_t'(1);
      end
    end
  end

  // Lane selection. The channel compare takes a stage of its own, on the frame before, so the
  // read address of a counted frame is only a mux away from the ingress output. The channel
  // field holds while a run counts, because a new lane map abandons the run first.
  logic  [ NUM_CHANNELS-1:0] slot_match_q;
  code_t [NUM_HIST_RAMS-1:0] copy_code;
  logic  [            P-1:0] copy_overrange;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_match_q <= '0;
    end else begin
      for (int slot = 0; slot < NUM_CHANNELS; slot++) begin
        slot_match_q[slot] <= frame_i.ctl.chan[slot] == run_chan_q;
      end
    end
  end

  always_comb begin
    for (int copy = 0; copy < P; copy++) begin
      copy_code[copy]      = '0;
      copy_overrange[copy] = 1'b0;
      for (int slot = 0; slot < NUM_CHANNELS; slot++) begin
        if (slot_match_q[slot]) begin
          copy_code[copy] = copy_code[copy] | frame_i.code[slot+copy*NUM_CHANNELS];
          copy_overrange[copy] = copy_overrange[copy]
              | frame_i.ctl.overrange[slot+copy*NUM_CHANNELS];
        end
      end
    end
    copy_code[ENSEMBLE] = frame_i.code[ensemble_lane_q];
  end

  logic          select_valid_q;
  code_t [P-1:0] select_code_q;
  logic  [P-1:0] select_overrange_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_valid_q <= 1'b0;
    end else begin
      select_valid_q <= count;
    end
  end

  always_ff @(posedge clk_i) begin
    if (count) begin
      select_code_q      <= copy_code[P-1:0];
      select_overrange_q <= copy_overrange;
    end
  end

  // run totals
  tally_t rail_low_tally;
  tally_t rail_high_tally;
  tally_t overrange_tally;

  always_comb begin
    rail_low_tally  = '0;
    rail_high_tally = '0;
    overrange_tally = '0;
    for (int copy = 0; copy < P; copy++) begin
      rail_low_tally  = rail_low_tally + tally_t'(select_code_q[copy] == '0);
      rail_high_tally = rail_high_tally + tally_t'(select_code_q[copy] == CODE_MAX);
      overrange_tally = overrange_tally + tally_t'(select_overrange_q[copy]);
    end
  end

  logic        distinct_first;
  hist_count_t samples_q;
  hist_count_t rail_low_q;
  hist_count_t rail_high_q;
  hist_count_t overrange_q;
  hist_count_t distinct_q;
  hist_count_t samples_d;
  hist_count_t rail_low_d;
  hist_count_t rail_high_d;
  hist_count_t overrange_d;
  hist_count_t distinct_d;

  always_comb begin
    samples_d   = samples_q;
    rail_low_d  = rail_low_q;
    rail_high_d = rail_high_q;
    overrange_d = overrange_q;
    distinct_d  = distinct_q;
    if (select_valid_q) begin
      samples_d   = samples_q + hist_count_t'(P);
      rail_low_d  = rail_low_q + hist_count_t'(rail_low_tally);
      rail_high_d = rail_high_q + hist_count_t'(rail_high_tally);
      overrange_d = overrange_q + hist_count_t'(overrange_tally);
    end
    if (distinct_first) begin
      distinct_d = distinct_q + hist_count_t'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      samples_q   <= '0;
      rail_low_q  <= '0;
      rail_high_q <= '0;
      overrange_q <= '0;
      distinct_q  <= '0;
    end else if (start) begin
      samples_q   <= '0;
      rail_low_q  <= '0;
      rail_high_q <= '0;
      overrange_q <= '0;
      distinct_q  <= '0;
    end else begin
      samples_q   <= samples_d;
      rail_low_q  <= rail_low_d;
      rail_high_q <= rail_high_d;
      overrange_q <= overrange_d;
      distinct_q  <= distinct_d;
    end
  end

  // end of a run: an abandon shows in the next cycle, a finish once its last increment is written
  logic      [HIST_END_DELAY-2:0] finish_q;
  logic                           record_load;
  logic                           done_q;
  hist_run_t                      record_q;

  assign record_load = abandon || finish_q[HIST_END_DELAY-2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      finish_q <= '0;
      done_q   <= 1'b0;
      record_q <= '0;
    end else begin
      finish_q <= {finish_q[HIST_END_DELAY-3:0], finish};
      done_q   <= record_load;
      if (record_load) begin
        record_q.capture   <= run_capture_q;
        record_q.abandoned <= abandon;
        record_q.cause     <= abandon ? abandon_cause : log_code_e'('0);
        record_q.chan      <= run_chan_q;
        record_q.samples   <= samples_d;
        record_q.rail_low  <= rail_low_d;
        record_q.rail_high <= rail_high_d;
        record_q.overrange <= overrange_d;
        record_q.distinct  <= distinct_d;
      end
    end
  end

  always_comb begin
    run_o      = record_q;
    run_o.done = done_q;
  end

  // owner's word port, served while no run clears, counts or has increments in flight
  logic                        port_valid_q;
  logic                        port_write_q;
  hist_ram_t                   port_ram_q;
  pair_t                       port_pair_q;
  logic      [HIST_WORD_W-1:0] port_wdata_q;
  logic                        rsp_valid_q;
  logic                        rsp_read_q;
  hist_ram_t                   rsp_ram_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_valid_q <= 1'b0;
      rsp_valid_q  <= 1'b0;
    end else begin
      port_valid_q <= req_i.valid && !busy_o && !start;
      rsp_valid_q  <= port_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_i.valid) begin
      port_write_q <= req_i.write;
      port_ram_q   <= req_i.ram;
      port_pair_q  <= req_i.pair;
      port_wdata_q <= req_i.wdata;
    end
    if (port_valid_q) begin
      rsp_read_q <= !port_write_q;
      rsp_ram_q  <= port_ram_q;
    end
  end

  // RAMs
  logic [NUM_HIST_RAMS-1:0]                  ram_first;
  logic [NUM_HIST_RAMS-1:0]                  ram_busy;
  logic [NUM_HIST_RAMS-1:0][HIST_WORD_W-1:0] ram_rdata;

  for (genvar r = 0; r < NUM_HIST_RAMS; r++) begin : g_ram
    logic port_hit;

    assign port_hit = port_valid_q && port_ram_q == hist_ram_t'(r);

    sco_hist_ram u_ram (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clear_i     (clearing),
        .clear_pair_i(clear_pair_q),
        .incr_i      (count),
        .incr_code_i (copy_code[r]),
        .port_read_i (port_hit && !port_write_q),
        .port_write_i(port_hit && port_write_q),
        .port_pair_i (port_pair_q),
        .port_wdata_i(port_wdata_q),
        .rdata_o     (ram_rdata[r]),
        .first_o     (ram_first[r]),
        .busy_o      (ram_busy[r])
    );
  end

  assign distinct_first = ram_first[0];

  always_comb begin
    rsp_o.valid = rsp_valid_q;
    rsp_o.rdata = '0;
    for (int r = 0; r < NUM_HIST_RAMS; r++) begin
      if (rsp_valid_q && rsp_read_q && rsp_ram_q == hist_ram_t'(r)) begin
        rsp_o.rdata = ram_rdata[r];
      end
    end
  end

  // a finished run stays busy until its records are loaded
  assign busy_o = run_state_q != RUN_IDLE || (|ram_busy) || (|finish_q);

  `SCO_ASSERT(start_idle_a, !(start_i.valid && busy_o))
  `SCO_ASSERT(port_unused_a, !(req_i.valid && busy_o))
  `SCO_ASSERT(start_port_apart_a, !(start_i.valid && req_i.valid))
  `SCO_ASSERT(slot_unique_a, !count || $onehot(slot_match_q))
  `SCO_ASSERT(done_delay_a, finish |-> ##HIST_END_DELAY run_o.done)
  `SCO_ASSERT(abandon_done_a, abandon |=> run_o.done && run_o.abandoned)
  `SCO_ASSERT(drained_at_done_a, run_o.done && !run_o.abandoned |-> !busy_o)
  `SCO_ASSERT_KNOWN(run_known_a, run_o)
  `SCO_ASSERT_KNOWN(busy_known_a, busy_o)
  `SCO_ASSERT_KNOWN(rsp_valid_known_a, rsp_o.valid)
  `SCO_COVER(abandon_gap_c, abandon && abandon_cause == LOG_RUN_GAP)
  `SCO_COVER(abandon_exclusion_c, abandon && abandon_cause == LOG_RUN_EXCLUSION)
  `SCO_COVER(abandon_clear_c, abandon && clearing)
  `SCO_COVER(finish_c, finish)

`ifndef SYNTHESIS
  chan_t [NUM_CHANNELS-1:0] slot_chan_q;

  always_ff @(posedge clk_i) begin
    slot_chan_q <= frame_i.ctl.chan[NUM_CHANNELS-1:0];
  end

  `SCO_ASSERT(slot_channel_held_a, !count || frame_i.ctl.chan[NUM_CHANNELS-1:0] == slot_chan_q)
`endif

endmodule
