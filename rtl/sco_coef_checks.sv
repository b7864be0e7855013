`ifndef SCO_COEF_CHECKS_SV
`define SCO_COEF_CHECKS_SV

`ifndef SYNTHESIS
`include "sco_assert.svh"

module sco_coef_checks
  import sco_pkg::*;
  import sco_coef_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input int                              offset_limit_i,
    input int                              gain_limit_i,
    input int                              skew_limit_i,
    input coef_bank_t                      active_i,
    input coef_bank_t                      lastgood_i,
    input logic                            check_pending_i,
    input logic                            token_i,
    input action_e                         action_i,
    input logic                            confirm_i,
    input logic                            token_next_i,
    input action_e                         action_next_i,
    input logic                            commit_waiting_i,
    input logic                            spare_waiting_i,
    input logic                            decide_i,
    input logic                            window_valid_i,
    input value_vec_t [NUM_COEF_KINDS-1:0] limit_result_i
);

  // invariants of the active bank
  function automatic logic sums_hold(input coef_bank_t bank);
    logic signed [31:0] offset_sum;
    logic signed [31:0] gain_sum;
    logic signed [31:0] skew_sum;
    offset_sum = '0;
    gain_sum   = '0;
    skew_sum   = '0;
    for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
      offset_sum += 32'(bank[chan].offset);
      gain_sum += 32'({1'b0, bank[chan].gain});
      skew_sum += 32'(bank[chan].skew);
    end
    return offset_sum == 0 && skew_sum == 0 && gain_sum == NUM_CHANNELS * 32'(GAIN_ONE);
  endfunction

  function automatic logic changes_in_bounds(input coef_bank_t bank, input coef_bank_t previous,
                                             input int offset_limit, input int gain_limit,
                                             input int skew_limit);
    logic ok;
    ok = 1'b1;
    for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
      int offset;
      int gain;
      int skew;
      offset = int'(bank[chan].offset);
      gain   = int'({1'b0, bank[chan].gain}) - int'(GAIN_ONE);
      skew   = int'(bank[chan].skew);
      if (bank[chan].offset != previous[chan].offset && (offset > offset_limit
          || -offset > offset_limit)) begin
        ok = 1'b0;
      end
      if (bank[chan].gain != previous[chan].gain && (gain > gain_limit || -gain > gain_limit)) begin
        ok = 1'b0;
      end
      if (bank[chan].skew != previous[chan].skew && (skew > skew_limit || -skew > skew_limit)) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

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

  // bank of the previous cycle
  coef_bank_t previous_q;

  always_ff @(posedge clk_i) begin
    previous_q <= active_i;
  end

  logic sums_ok;
  logic bounds_ok;
  logic commit_token;

  assign sums_ok = sums_hold(active_i);
  assign bounds_ok = changes_in_bounds(
      active_i, previous_q, offset_limit_i, gain_limit_i, skew_limit_i
  );
  assign commit_token = token_i && (action_i == ACTION_COMMIT || action_i == ACTION_SOFTWARE);

  // commits issued at the next edge, and the bank they replace
  logic                            update_issue;
  logic                            commit_issue;
  coef_bank_t                      before_commit_q;
  value_vec_t [NUM_COEF_KINDS-1:0] update_result_q;

  assign update_issue = token_next_i && (action_next_i == ACTION_COMMIT
      || (action_next_i == ACTION_SOFTWARE && commit_waiting_i));
  assign commit_issue = update_issue || (token_next_i && (action_next_i == ACTION_TABLE
      || (action_next_i == ACTION_SOFTWARE && spare_waiting_i)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      before_commit_q <= generation_reset().coef;
    end else if (commit_issue) begin
      before_commit_q <= active_i;
    end
  end

  always_ff @(posedge clk_i) begin
    update_result_q <= limit_result_i;
  end

  logic decision_commit;
  logic rollback_token;
  logic update_whole;

  assign decision_commit = token_i && (action_i == ACTION_COMMIT || action_i == ACTION_TABLE);
  assign rollback_token = token_i && action_i == ACTION_ROLLBACK;
  assign update_whole = whole_update(active_i, previous_q, update_result_q);

  `SCO_ASSERT(token_sums_a, token_i |-> sums_ok)
  `SCO_ASSERT(token_bounds_a, commit_token |-> bounds_ok)
  `SCO_ASSERT(commit_valid_window_a, decision_commit |-> $past(decide_i && window_valid_i))
  `SCO_ASSERT(commit_after_check_a, decision_commit |-> !$past(check_pending_i) || confirm_i)
  `SCO_ASSERT(bank_update_whole_a, $past(update_issue) |-> update_whole)
  `SCO_ASSERT(bank_rollback_a, rollback_token |-> active_i == $past(lastgood_i)
                               && active_i == before_commit_q)
  `SCO_ASSERT(bank_kept_a, !$past(update_issue) && !rollback_token |-> $stable(active_i))

endmodule

bind sco_coef sco_coef_checks u_checks (
    .clk_i,
    .rst_ni,
    .offset_limit_i  (int'(cfg_i.offset_limit)),
    .gain_limit_i    (int'(cfg_i.gain_limit)),
    .skew_limit_i    (int'(cfg_i.skew_limit)),
    .active_i        (gen_q.coef),
    .lastgood_i      (lastgood_q),
    .check_pending_i (check_q.pending),
    .token_i         (token_q),
    .action_i        (event_q.action),
    .confirm_i       (event_q.confirm),
    .token_next_i    (token_d),
    .action_next_i   (event_d.action),
    .commit_waiting_i(commit_waiting),
    .spare_waiting_i (spare_waiting),
    .decide_i        (decide),
    .window_valid_i  (window_valid),
    .limit_result_i  (limit_result)
);
`endif

`endif
