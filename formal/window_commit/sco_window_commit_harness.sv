module sco_window_commit_harness
  import sco_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          ahead_valid_i,
    input cal_cfg_t                      cfg_i,
    input ctrl_t                         ctrl_i,
    input logic                          running_i,
    input logic                          frozen_i,
    input logic       [NUM_CHANNELS-1:0] included_i,
    input logic       [NUM_CHANNELS-1:0] excluded_i,
    input proposal_t                     proposal_i,
    input verdict_t                      verdict_i,
    input logic       [NUM_CHANNELS-1:0] parity_chan_i,
    input logic                          table_ready_i,
    input chan_t                         table_chan_i,
    input sw_req_t                       sw_req_i,
    input shadow_wr_t                    shadow_wr_i,
    input logic                          snap_gnt_i,
    input stats_rsp_t                    snap_rsp_i
);

  cal_cfg_t    cfg;
  period_t     period;
  logic        sw_taken;
  logic        sw_cancel;
  stats_req_t  snap_req;
  logic        token;
  generation_t pending;
  logic        spare_lock;
  coef_bank_t  shadow;
  coef_bank_t  active;
  coef_bank_t  lastgood;
  coef_event_t event_o;
  logic        check_pending;
  logic        token_flight;
  logic        token_wait;

  // the tap sees the ingress output's valid bits HIST_LEAD cycles later
  logic [HIST_LEAD-1:0] valid_pipe_q;
  logic                 tap_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_pipe_q <= '0;
    end else begin
      valid_pipe_q <= {valid_pipe_q[HIST_LEAD-2:0], ahead_valid_i};
    end
  end

  assign tap_valid = valid_pipe_q[HIST_LEAD-1];

  sco_period u_period (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tap_valid_i  (tap_valid),
      .ahead_valid_i(ahead_valid_i),
      .cfg_i        (cfg_i),
      .cfg_o        (cfg),
      .period_o     (period),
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
      .parity_chan_i  (parity_chan_i),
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

  // register file side of a commit request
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

  // A commit request is accepted only while adaptation does not run and no check is pending.
  // Freeze is judged in the cycle before, so it may rise at the edge that accepts the request.
  // The request stays set until its cancellation or a token that carried it, which is a token
  // whose sw_taken_o pulse follows a cycle in which the request was set.
  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (request && !request_q) assume (!running_i && !frozen_q && !check_pending);
    if (sw_done_q) assume (!request);
    if (request_q && !sw_done_q) assume (request);
    assume (!(sw_req_i.commit && sw_req_i.spare_commit));
  end

  // state of cycle d - 1
  logic window_ok_q;
  logic pending_q;
  logic carried_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_ok_q <= 1'b0;
      pending_q   <= 1'b0;
      carried_q   <= 1'b0;
    end else begin
      window_ok_q <= verdict_i.done && verdict_i.valid;
      pending_q   <= check_pending;
      carried_q   <= u_coef.commit_waiting || u_coef.spare_waiting;
    end
  end

  logic waiting;
  logic decision_commit;
  logic software_commit;

  assign waiting = u_coef.commit_waiting || u_coef.spare_waiting;
  assign decision_commit = token
      && (event_o.action == ACTION_COMMIT || event_o.action == ACTION_TABLE);
  assign software_commit = token && event_o.action == ACTION_SOFTWARE && carried_q;

  always_comb begin
    if (rst_ni) begin
      // commit_valid_window_a
      assert (!decision_commit || (period.decision && window_ok_q));

      // commit_after_check_a and commit_without_check_a
      assert (!decision_commit || !pending_q || event_o.confirm);
      assert (!software_commit || !pending_q);

      // a waiting request never meets a running adaptation or a pending check
      assert (!(waiting && request_q && running_q));
      assert (!(waiting && !sw_taken && check_pending));
    end
  end

endmodule
