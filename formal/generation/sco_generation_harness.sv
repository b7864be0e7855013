module sco_generation_harness
  import sco_pkg::*;
  import sco_coef_pkg::*;
  import sco_skew_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          adc_valid_i,
    input code_t      [   NUM_LANES-1:0] adc_code_i,
    input logic       [   NUM_LANES-1:0] adc_ovr_i,
    input logic       [       RUN_W-1:0] stuck_threshold_i,
    input logic                          overrange_clear_i,
    input tbl_req_t                      tbl_req_i,
    input logic                          spare_clear_i,
    input logic                          verify_start_i,
    input logic                          m_axis_tready_i,
    input cal_cfg_t                      cfg_i,
    input ctrl_t                         ctrl_i,
    input logic                          running_i,
    input logic                          frozen_i,
    input logic       [NUM_CHANNELS-1:0] included_i,
    input logic       [NUM_CHANNELS-1:0] excluded_i,
    input proposal_t                     proposal_i,
    input verdict_t                      verdict_i,
    input logic                          table_ready_i,
    input chan_t                         table_chan_i,
    input sw_req_t                       sw_req_i,
    input shadow_wr_t                    shadow_wr_i,
    input logic                          snap_gnt_i,
    input stats_rsp_t                    snap_rsp_i
);

  // stage loads, in cycles after the token is presented
  localparam int unsigned INGRESS_LOAD = 1;
  localparam int unsigned LUTPOOL_LOAD = INGRESS_LATENCY;
  localparam int unsigned OGAIN_LOAD = INGRESS_LATENCY + LUTPOOL_LATENCY;
  localparam int unsigned FIRST_PASS_LOAD = OGAIN_LOAD + OGAIN_LATENCY + 4;
  localparam int unsigned SECOND_PASS_LOAD = FIRST_PASS_LOAD + PASS_LATENCY;
  localparam int unsigned SINCE_MAX = 31;

  typedef logic [4:0] since_t;

  // calibration side
  cal_cfg_t                                      cfg;
  period_t                                       period;
  logic                                          sw_taken;
  logic                                          sw_cancel;
  stats_req_t                                    snap_req;
  logic                                          token;
  generation_t                                   pending;
  logic                                          spare_lock;
  coef_bank_t                                    shadow;
  coef_bank_t                                    active;
  coef_bank_t                                    lastgood;
  coef_event_t                                   event_o;
  logic                                          check_pending;
  logic                                          token_flight;
  logic                                          token_wait;

  // datapath side
  logic          [   NUM_LANES-1:0]              stuck;
  logic          [   NUM_LANES-1:0][COUNT_W-1:0] overrange_count;
  code_frame_t                                   code_frame;
  logic          [NUM_CHANNELS-1:0]              parity_chan;
  sample_frame_t                                 sample_frame;
  logic                                          tbl_ready;
  tbl_rsp_t                                      tbl_rsp;
  logic                                          tbl_refused;
  spare_status_t                                 spare_status;
  logic                                          m_axis_tvalid;
  logic          [     TDATA_W-1:0]              m_axis_tdata;
  logic          [     TUSER_W-1:0]              m_axis_tuser;
  logic                                          overrun;

  sco_period u_period (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .tap_valid_i(sample_frame.ctl.valid),
      .ahead_valid_i(code_frame.ctl.valid),
      .cfg_i      (cfg_i),
      .cfg_o      (cfg),
      .period_o   (period),
      .ahead_accum_o()
  );

  sco_coef u_coef (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .period_i       (period),
      .cfg_i          (cfg),
      .ctrl_i         (ctrl_i),
      .running_i      (running_i),
      .frozen_i       (frozen_i),
      .included_i     (included_i),
      .excluded_i     (excluded_i),
      .proposal_i     (proposal_i),
      .verdict_i      (verdict_i),
      .parity_chan_i  (parity_chan),
      .table_ready_i  (table_ready_i),
      .table_chan_i   (table_chan_i),
      .sw_req_i       (sw_req_i),
      .shadow_wr_i    (shadow_wr_i),
      .sw_taken_o     (sw_taken),
      .sw_cancel_o    (sw_cancel),
      .snap_req_o     (snap_req),
      .snap_gnt_i     (snap_gnt_i),
      .snap_rsp_i     (snap_rsp_i),
      .token_o        (token),
      .pending_o      (pending),
      .spare_lock_o   (spare_lock),
      .shadow_o       (shadow),
      .active_o       (active),
      .lastgood_o     (lastgood),
      .event_o        (event_o),
      .check_pending_o(check_pending),
      .token_flight_o (token_flight),
      .token_wait_o   (token_wait)
  );

  sco_datapath u_datapath (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .adc_valid_i      (adc_valid_i),
      .adc_code_i       (adc_code_i),
      .adc_ovr_i        (adc_ovr_i),
      .token_i          (token),
      .pending_i        (pending),
      .stuck_threshold_i(stuck_threshold_i),
      .overrange_clear_i(overrange_clear_i),
      .excluded_i       (excluded_i),
      .stuck_o          (stuck),
      .overrange_count_o(overrange_count),
      .code_frame_o     (code_frame),
      .parity_chan_o    (parity_chan),
      .sample_frame_o   (sample_frame),
      .tbl_req_i        (tbl_req_i),
      .tbl_ready_o      (tbl_ready),
      .tbl_rsp_o        (tbl_rsp),
      .tbl_refused_o    (tbl_refused),
      .spare_lock_i     (spare_lock),
      .spare_clear_i    (spare_clear_i),
      .verify_start_i   (verify_start_i),
      .spare_status_o   (spare_status),
      .m_axis_tvalid_o  (m_axis_tvalid),
      .m_axis_tready_i  (m_axis_tready_i),
      .m_axis_tdata_o   (m_axis_tdata),
      .m_axis_tuser_o   (m_axis_tuser),
      .overrun_o        (overrun)
  );

  // register file side of a commit request, as in window_commit
  logic request;
  logic request_q;
  logic sw_done_q;
  logic running_q;
  logic frozen_q;
  logic started_q = 1'b0;

  assign request = sw_req_i.commit || sw_req_i.spare_commit;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q <= 1'b0;
      sw_done_q <= 1'b0;
      running_q <= 1'b0;
      frozen_q  <= 1'b0;
    end else begin
      request_q <= request;
      sw_done_q <= (sw_taken && request_q) || sw_cancel;
      running_q <= running_i;
      frozen_q  <= frozen_i;
    end
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (request && !request_q) assume (!running_i && !frozen_q && !check_pending);
    if (sw_done_q) assume (!request);
    if (request_q && !sw_done_q) assume (request);
    assume (!(sw_req_i.commit && sw_req_i.spare_commit));
  end

  // generation of the newest token and of the one before
  since_t      since_q;
  generation_t newest_q;
  generation_t previous_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q    <= since_t'(SINCE_MAX);
      newest_q   <= generation_reset();
      previous_q <= generation_reset();
    end else if (token) begin
      since_q    <= since_t'(1);
      newest_q   <= pending;
      previous_q <= newest_q;
    end else if (since_q != since_t'(SINCE_MAX)) begin
      since_q <= since_q + 1'b1;
    end
  end

  // age of the newest token, zero in the cycle it is presented
  since_t age;

  assign age = token ? '0 : since_q;

  // generation that a stage loading at a given age applies
  function automatic generation_t applied(input since_t age, input int unsigned load,
                                          input generation_t newest, input generation_t previous);
    return (age == '0 || age >= since_t'(load)) ? newest : previous;
  endfunction

  function automatic skew_t [NUM_CHANNELS-1:0] skews(input generation_t gen);
    skew_t [NUM_CHANNELS-1:0] skew;
    for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
      skew[chan] = gen.bypass.skew ? skew_t'(0) : gen.coef[chan].skew;
    end
    return skew;
  endfunction

  // token position in a stage pipeline
  function automatic logic [31:0] token_pipe(input since_t age, input int unsigned first,
                                             input int unsigned length);
    logic [31:0] pipe;
    pipe = '0;
    for (int stage = 0; stage < length; stage++) begin
      pipe[stage] = age == since_t'(first + stage);
    end
    return pipe;
  endfunction

  generation_t ingress_gen;
  generation_t lutpool_gen;
  generation_t ogain_gen;
  generation_t first_pass_gen;
  generation_t second_pass_gen;

  assign ingress_gen     = applied(age, INGRESS_LOAD, newest_q, previous_q);
  assign lutpool_gen     = applied(age, LUTPOOL_LOAD, newest_q, previous_q);
  assign ogain_gen       = applied(age, OGAIN_LOAD, newest_q, previous_q);
  assign first_pass_gen  = applied(age, FIRST_PASS_LOAD, newest_q, previous_q);
  assign second_pass_gen = applied(age, SECOND_PASS_LOAD, newest_q, previous_q);

  logic [NUM_CHANNELS-1:0][FINE_W-1:0] ogain_offset;
  logic [NUM_CHANNELS-1:0][GAIN_W-1:0] ogain_gain;

  always_comb begin
    for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
      ogain_offset[chan] = ogain_gen.coef[chan].offset;
      ogain_gain[chan]   = ogain_gen.coef[chan].gain;
    end
  end

  // state of the cycle before a token
  logic                            commit_token;
  logic                            update_token;
  logic                            rollback_token;
  coef_bank_t                      active_q;
  coef_bank_t                      lastgood_q;
  coef_bank_t                      before_commit_q;
  coef_bank_t                      before_commit;
  value_vec_t [NUM_COEF_KINDS-1:0] result_q;
  logic                            shadow_commit_q;
  logic                            spare_commit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q        <= generation_reset().coef;
      lastgood_q      <= generation_reset().coef;
      before_commit_q <= generation_reset().coef;
      result_q        <= '0;
      shadow_commit_q <= 1'b0;
      spare_commit_q  <= 1'b0;
    end else begin
      active_q        <= active;
      lastgood_q      <= lastgood;
      result_q        <= u_coef.limit_result;
      shadow_commit_q <= u_coef.commit_waiting;
      spare_commit_q  <= u_coef.spare_waiting;
      before_commit_q <= before_commit;
    end
  end

  // every channel of a kind takes the limited update, or none does
  function automatic logic whole_update(input coef_bank_t bank, input coef_bank_t previous,
                                        input value_vec_t [NUM_COEF_KINDS-1:0] result);
    logic [NUM_COEF_KINDS-1:0] taken;
    logic [NUM_COEF_KINDS-1:0] kept;
    taken = '1;
    kept  = '1;
    for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
      taken[KIND_OFFSET] = taken[KIND_OFFSET]
          && bank[chan].offset == fine_t'(result[KIND_OFFSET][chan]);
      taken[KIND_GAIN] = taken[KIND_GAIN]
          && bank[chan].gain == gain_t'(result[KIND_GAIN][chan] + value_t'(GAIN_ONE));
      taken[KIND_SKEW] = taken[KIND_SKEW] && bank[chan].skew == skew_t'(result[KIND_SKEW][chan]);
      kept[KIND_OFFSET] = kept[KIND_OFFSET] && bank[chan].offset == previous[chan].offset;
      kept[KIND_GAIN] = kept[KIND_GAIN] && bank[chan].gain == previous[chan].gain;
      kept[KIND_SKEW] = kept[KIND_SKEW] && bank[chan].skew == previous[chan].skew;
    end
    return &(taken | kept);
  endfunction

  assign update_token = token && (event_o.action == ACTION_COMMIT
      || (event_o.action == ACTION_SOFTWARE && shadow_commit_q));
  assign commit_token = update_token || (token && event_o.action == ACTION_TABLE)
      || (token && event_o.action == ACTION_SOFTWARE && spare_commit_q);
  assign rollback_token = token && event_o.action == ACTION_ROLLBACK;
  assign before_commit = commit_token ? active_q : before_commit_q;

  // legal table maps
  function automatic logic map_legal(input tblmap_t map);
    logic [NUM_SETS-1:0] seen;
    seen = '0;
    seen[map.spare] = 1'b1;
    for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
      seen[map.set_of[chan]] = 1'b1;
    end
    return &seen;
  endfunction

  // flight counter of the coefficient unit, for the induction
  since_t flight_expected;

  assign flight_expected = (since_q != '0 && since_q <= since_t'(SW_TOKEN_GUARD))
      ? since_t'(SW_TOKEN_GUARD + 1) - since_q : '0;

  always_comb begin
    if (rst_ni) begin
      // token_spacing_a
      assert (!token || since_q > since_t'(DATAPATH_LATENCY));

      // pending_stable_a
      assert (token || since_q > since_t'(DATAPATH_LATENCY) || pending == newest_q);

      // bank_update_whole_a, bank_rollback_a, bank_kept_a
      assert (!update_token || whole_update(active, active_q, result_q));
      assert (!rollback_token || (active == lastgood_q && active == before_commit));
      assert (update_token || rollback_token || active == active_q);

      // ingress_generation_a to second_pass_generation_a
      assert (u_datapath.u_ingress.lanemap_d == ingress_gen.lanemap);
      assert (u_datapath.u_lutpool.frame_map == lutpool_gen.tblmap);
      assert (u_datapath.u_lutpool.frame_bypass == lutpool_gen.bypass.lut);
      assert (u_datapath.u_ogain.offset_sel == ogain_offset);
      assert (u_datapath.u_ogain.gain_sel == ogain_gain);
      assert (u_datapath.u_ogain.bypass_sel == ogain_gen.bypass.ogain);
      assert (u_datapath.u_skew.u_first.active_skew_q == skews(first_pass_gen));
      assert (u_datapath.u_skew.u_second.active_skew_q == skews(second_pass_gen));

      // invariants for the induction
      assert (u_datapath.u_ingress.in_token_q == (age == since_t'(INGRESS_LOAD)));
      assert (u_datapath.u_ingress.out_token_q == (age == since_t'(2)));
      assert (u_datapath.u_lutpool.addr_ctl_q.token == (age == since_t'(3)));
      assert (u_datapath.u_lutpool.read_ctl_q.token == (age == since_t'(4)));
      assert (u_datapath.u_lutpool.data_ctl_q.token == (age == since_t'(5)));
      assert (u_datapath.u_ogain.frame_i.ctl.token == (age == since_t'(OGAIN_LOAD)));
      assert (u_datapath.u_ogain.token_q == token_pipe(age, OGAIN_LOAD + 1, OGAIN_LATENCY));
      assert (u_datapath.u_skew.u_first.token_q == token_pipe(
          age, OGAIN_LOAD + OGAIN_LATENCY + 1, PASS_LATENCY
      ));
      assert (u_datapath.u_skew.u_second.token_q == token_pipe(
          age, OGAIN_LOAD + OGAIN_LATENCY + PASS_LATENCY + 1, PASS_LATENCY
      ));
      assert (!token || since_q != '0);
      assert (period.phase != PHASE_SOLVE || 32'(period.count) <= SOLVE_FRAMES - 1);
      assert (period.phase != PHASE_SOLVE || u_coef.flight_q == '0
          || 32'(period.count) + 32'(u_coef.flight_q) <= SOLVE_FRAMES - 1);
      assert (!token || period.phase != PHASE_SOLVE
          || 32'(period.count) <= SOLVE_FRAMES - SW_TOKEN_GUARD - 2
          || 32'(period.count) == SOLVE_FRAMES - 1);
      assert (u_coef.flight_q == flight_expected);
      assert (check_pending || lastgood == active);
      assert (!check_pending || lastgood == before_commit);
      assert (map_legal(pending.tblmap) && map_legal(u_coef.lastgood_map_q));
      assert (!(u_coef.commit_waiting || u_coef.spare_waiting) || !request_q || !running_q);
      assert (!(u_coef.commit_waiting || u_coef.spare_waiting) || sw_taken || !check_pending);
    end
  end

endmodule
