`include "sco_assert.svh"

module sco_plan_covers
  import sco_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic [DATAPATH_LATENCY-1:0] valid_pipe_i,
    input logic                        snap_valid_i,
    input logic                        snap_grant_i
);

  // The flag is not reset, so it still holds the last edge before reset when rst_ni falls.
  logic full_q = 1'b0;
  logic reset;

  assign reset = !rst_ni;

  always_ff @(posedge clk_i) begin
    full_q <= &valid_pipe_i;
  end

  // a frame in every datapath stage as reset asserts
  `SCO_COVER(reset_full, full_q, reset, 1'b1)

  // a software snapshot read held while a hardware reader has the port
  `SCO_COVER(snap_held_c, snap_valid_i && !snap_grant_i)

endmodule

// a misspelt port of the bound unit must not become an implicit net
`default_nettype none

bind sco_top sco_plan_covers u_plan_covers (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .valid_pipe_i(u_core.u_datapath.valid_pipe_q),
    .snap_valid_i(u_core.snap_req_i.valid),
    .snap_grant_i(u_core.snap_gnt_o)
);

`default_nettype wire
