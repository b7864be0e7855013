`include "sco_assert.svh"

module sco_stats_port
  import sco_pkg::*;
  import sco_stats_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  stats_req_t [NUM_READERS-1:0] req_i,
    output logic       [NUM_READERS-1:0] gnt_o,
    output stats_req_t                   selected_o
);

  logic                   ready_q;
  logic [SNAP_WAIT_W-1:0] sw_wait_q;
  logic [NUM_READERS-1:0] request;
  logic                   promote;

  always_comb begin
    for (int unsigned reader = 0; reader < NUM_READERS; reader++) begin
      request[reader] = req_i[reader].valid;
    end
  end

  // fixed priority, except that a software request held for SNAP_GRANT_MAX cycles goes first
  assign promote = request[READER_SW] && sw_wait_q == SNAP_WAIT_W'(SNAP_GRANT_MAX);

  always_comb begin
    gnt_o = '0;
    if (ready_q) begin
      if (promote) begin
        gnt_o[READER_SW] = 1'b1;
      end else begin
        gnt_o = request & ~(request - 1'b1);
      end
    end
    selected_o = '0;
    for (int unsigned reader = 0; reader < NUM_READERS; reader++) begin
      if (gnt_o[reader]) begin
        selected_o = req_i[reader];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q   <= 1'b0;
      sw_wait_q <= '0;
    end else begin
      ready_q <= 1'b1;
      if (request[READER_SW] && !gnt_o[READER_SW]) begin
        sw_wait_q <= sw_wait_q + 1'b1;
      end else begin
        sw_wait_q <= '0;
      end
    end
  end

  `SCO_ASSERT(software_grant_bound_a,
              request[READER_SW] && sw_wait_q >= SNAP_WAIT_W'(SNAP_GRANT_MAX) |-> gnt_o[READER_SW])
  `SCO_ASSERT(one_grant_a, $onehot0(gnt_o))
  `SCO_ASSERT_KNOWN(grant_known_a, gnt_o)
  `SCO_COVER(read_contention, $countones(request) > 1)

endmodule
