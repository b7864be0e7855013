`include "sco_assert.svh"

module sco_coef_props
  import sco_pkg::*;
  import sco_coef_pkg::*;
#(
    parameter int unsigned FLIGHT_W = $clog2(SW_TOKEN_GUARD + 1)
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input period_t                    period_i,
    input logic                       token_i,
    input generation_t                pending_i,
    input tblmap_t                    lastgood_map_i,
    input logic        [FLIGHT_W-1:0] flight_i
);

  localparam int unsigned SINCE_MAX = 31;

  typedef logic [4:0] since_t;

  since_t since_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q <= since_t'(SINCE_MAX);
    end else if (token_i) begin
      since_q <= since_t'(1);
    end else if (since_q != since_t'(SINCE_MAX)) begin
      since_q <= since_q + 1'b1;
    end
  end

  function automatic logic map_legal(input tblmap_t map);
    logic [NUM_SETS-1:0] seen;
    seen = '0;
    seen[map.spare] = 1'b1;
    for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
      seen[map.set_of[chan]] = 1'b1;
    end
    return &seen;
  endfunction

  // flight counter against the age of the newest token
  since_t flight_expected;

  assign flight_expected = (since_q != '0 && since_q <= since_t'(SW_TOKEN_GUARD))
      ? since_t'(SW_TOKEN_GUARD + 1) - since_q : '0;

  // invariants of the generation proof
  logic [31:0] count;
  logic        solving;
  logic        count_in_slot;
  logic        flight_in_slot;
  logic        token_in_slot;

  assign count = 32'(period_i.count);
  assign solving = period_i.phase == PHASE_SOLVE;
  assign count_in_slot = !solving || count <= SOLVE_FRAMES - 1;
  assign flight_in_slot = !solving || flight_i == '0 || count + 32'(flight_i) <= SOLVE_FRAMES - 1;
  assign token_in_slot = !token_i || !solving || count <= SOLVE_FRAMES - SW_TOKEN_GUARD - 2
      || count == SOLVE_FRAMES - 1;

  `SCO_ASSERT(flight_age_a, since_t'(flight_i) == flight_expected)
  `SCO_ASSERT(solve_count_a, count_in_slot)
  `SCO_ASSERT(solve_flight_a, flight_in_slot)
  `SCO_ASSERT(solve_token_a, token_in_slot)
  `SCO_ASSERT(maps_legal_a, map_legal(pending_i.tblmap) && map_legal(lastgood_map_i))

endmodule

// a misspelt port of the bound unit must not become an implicit net
`default_nettype none

bind sco_coef sco_coef_props u_coef_props (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .period_i      (period_i),
    .token_i       (token_o),
    .pending_i     (pending_o),
    .lastgood_map_i(lastgood_map_q),
    .flight_i      (flight_q)
);

`default_nettype wire
