module sco_snap_grant_harness
  import sco_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input stats_req_t [NUM_READERS-1:0] req_i
);

  // The properties are in sco_stats_port_props, which is bound into sco_stats_port as in
  // simulation. Every reader's request is free, so the hardware readers may keep the port busy.
  logic       [NUM_READERS-1:0] grant;
  stats_req_t                   selected;

  sco_stats_port u_port (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .req_i     (req_i),
      .gnt_o     (grant),
      .selected_o(selected)
  );

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

endmodule
