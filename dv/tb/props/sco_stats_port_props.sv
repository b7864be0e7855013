`include "sco_assert.svh"

module sco_stats_port_props
  import sco_pkg::*;
  import sco_stats_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input stats_req_t [NUM_READERS-1:0] req_i,
    input logic       [NUM_READERS-1:0] gnt_i,
    input logic                         ready_i,
    input logic       [SNAP_WAIT_W-1:0] sw_wait_i
);

  localparam int unsigned WAIT_W = SNAP_WAIT_W + 1;

  typedef logic [WAIT_W-1:0] wait_t;

  // own count of the cycles the software request has been held without a grant
  wait_t                   waits_q;
  logic                    started_q;
  logic  [NUM_READERS-1:0] request;
  logic                    sw_waiting;

  always_comb begin
    for (int unsigned reader = 0; reader < NUM_READERS; reader++) begin
      request[reader] = req_i[reader].valid;
    end
  end

  assign sw_waiting = request[READER_SW] && !gnt_i[READER_SW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waits_q   <= '0;
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
      if (sw_waiting && waits_q != '1) begin
        waits_q <= waits_q + 1'b1;
      end else if (!sw_waiting) begin
        waits_q <= '0;
      end
    end
  end

  // properties
  logic grant_bound;
  logic grant_single;
  logic grant_requested;
  logic grant_order;
  logic grant_promoted;
  logic grant_given;
  logic wait_matches;
  logic ready_matches;
  logic [NUM_READERS-1:0] higher;

  always_comb begin
    grant_bound = !(sw_waiting && waits_q >= wait_t'(SNAP_GRANT_MAX));
    grant_single = (gnt_i & (gnt_i - 1'b1)) == '0;
    grant_requested = (gnt_i & ~request) == '0;
    grant_order = 1'b1;
    for (int unsigned reader = 1; reader < READER_SW; reader++) begin
      higher = (NUM_READERS'(1) << reader) - 1'b1;
      if (gnt_i[reader] && (request & higher) != '0) begin
        grant_order = 1'b0;
      end
    end
    grant_promoted = !(gnt_i[READER_SW] && request[READER_SOLVER:READER_HEALTH] != '0
        && waits_q != wait_t'(SNAP_GRANT_MAX));
    grant_given = !(started_q && request != '0 && gnt_i == '0);
    wait_matches = waits_q == wait_t'(sw_wait_i);
    ready_matches = ready_i == started_q;
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assert (grant_bound);
      assert (grant_single);
      assert (grant_requested);
      assert (grant_order);
      assert (grant_promoted);
      assert (grant_given);

      assert (wait_matches);
      assert (ready_matches);

      cover (gnt_i[READER_SW] && request[READER_SOLVER:READER_HEALTH] != '0);
    end
  end
`endif

  `SCO_ASSERT(snap_grant_bound_a, grant_bound)
  `SCO_ASSERT(snap_grant_single_a, grant_single)
  `SCO_ASSERT(snap_grant_requested_a, grant_requested)
  `SCO_ASSERT(snap_grant_order_a, grant_order)
  `SCO_ASSERT(snap_grant_promoted_a, grant_promoted)
  `SCO_ASSERT(snap_grant_given_a, grant_given)

  `SCO_ASSERT(snap_wait_matches_a, wait_matches)
  `SCO_ASSERT(snap_ready_matches_a, ready_matches)

endmodule

// a misspelt port of the bound unit must not become an implicit net
`default_nettype none

bind sco_stats_port sco_stats_port_props u_port_props (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (req_i),
    .gnt_i    (gnt_o),
    .ready_i  (ready_q),
    .sw_wait_i(sw_wait_q)
);

`default_nettype wire
