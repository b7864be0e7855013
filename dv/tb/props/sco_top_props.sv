`include "sco_assert.svh"

module sco_top_props
  import sco_pkg::*;
  import sco_coef_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input sw_req_t     sw_req_i,
    input logic        sw_taken_i,
    input logic        sw_cancel_i,
    input logic        running_i,
    input logic        frozen_i,
    input logic        token_i,
    input coef_event_t event_i,
    input logic        check_pending_i,
    input logic        commit_waiting_i,
    input logic        spare_waiting_i,
    input coef_bank_t  active_i,
    input coef_bank_t  lastgood_i
);

  // state of the cycle before
  logic       request;
  logic       request_q;
  logic       done_q;
  logic       running_q;
  logic       frozen_q;
  logic       pending_q;
  logic       shadow_q;
  logic       spare_q;
  coef_bank_t active_q;
  coef_bank_t before_commit_q;

  logic       waiting;
  logic       software_commit;
  logic       commit_token;
  coef_bank_t before_commit;

  assign request = sw_req_i.commit || sw_req_i.spare_commit;
  assign waiting = commit_waiting_i || spare_waiting_i;
  assign software_commit = token_i && event_i.action == ACTION_SOFTWARE && (shadow_q || spare_q);
  assign commit_token = token_i && (event_i.action == ACTION_COMMIT
      || event_i.action == ACTION_TABLE || (event_i.action == ACTION_SOFTWARE
      && (shadow_q || spare_q)));
  assign before_commit = commit_token ? active_q : before_commit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q       <= 1'b0;
      done_q          <= 1'b0;
      running_q       <= 1'b0;
      frozen_q        <= 1'b0;
      pending_q       <= 1'b0;
      shadow_q        <= 1'b0;
      spare_q         <= 1'b0;
      active_q        <= generation_reset().coef;
      before_commit_q <= generation_reset().coef;
    end else begin
      request_q       <= request;
      done_q          <= (sw_taken_i && request_q) || sw_cancel_i;
      running_q       <= running_i;
      frozen_q        <= frozen_i;
      pending_q       <= check_pending_i;
      shadow_q        <= commit_waiting_i;
      spare_q         <= spare_waiting_i;
      active_q        <= active_i;
      before_commit_q <= before_commit;
    end
  end

  // the register file's rules for commit requests, assumed by the generation and window proofs
  `SCO_ASSERT(request_accepted_a,
              !(request && !request_q) || (!running_i && !frozen_q && !check_pending_i))
  `SCO_ASSERT(request_kept_a, !request_q || done_q || request)
  `SCO_ASSERT(request_cleared_a, !done_q || !request)
  `SCO_ASSERT(request_alone_a, !(sw_req_i.commit && sw_req_i.spare_commit))

  // These hold only with the register file's rules for commit requests, so they are checked
  // at the top level alone.
  `SCO_ASSERT(commit_without_check_a, !software_commit || !pending_q)
  `SCO_ASSERT(waiting_not_running_a, !(waiting && request_q && running_q))
  `SCO_ASSERT(waiting_not_checked_a, !(waiting && !sw_taken_i && check_pending_i))
  `SCO_ASSERT(lastgood_active_a, check_pending_i || lastgood_i == active_i)
  `SCO_ASSERT(lastgood_before_commit_a, !check_pending_i || lastgood_i == before_commit)

endmodule

// a misspelt port of the bound unit must not become an implicit net
`default_nettype none

bind sco_top sco_top_props u_top_props (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .sw_req_i        (u_core.u_coef.sw_req_i),
    .sw_taken_i      (u_core.u_coef.sw_taken_o),
    .sw_cancel_i     (u_core.u_coef.sw_cancel_o),
    .running_i       (u_core.u_coef.running_i),
    .frozen_i        (u_core.u_coef.frozen_i),
    .token_i         (u_core.u_coef.token_o),
    .event_i         (u_core.u_coef.event_o),
    .check_pending_i (u_core.u_coef.check_pending_o),
    .commit_waiting_i(u_core.u_coef.commit_waiting),
    .spare_waiting_i (u_core.u_coef.spare_waiting),
    .active_i        (u_core.u_coef.active_o),
    .lastgood_i      (u_core.u_coef.lastgood_o)
);

`default_nettype wire
