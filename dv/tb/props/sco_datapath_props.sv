`include "sco_assert.svh"

module sco_datapath_props
  import sco_pkg::*;
  import sco_skew_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     token_i,
    input logic                     ingress_in_i,
    input logic                     ingress_out_i,
    input logic                     lutpool_addr_i,
    input logic                     lutpool_read_i,
    input logic                     lutpool_data_i,
    input logic                     ogain_frame_i,
    input logic [OGAIN_LATENCY-1:0] ogain_pipe_i,
    input logic [ PASS_LATENCY-1:0] first_pipe_i,
    input logic [ PASS_LATENCY-1:0] second_pipe_i
);

  localparam int unsigned OGAIN_LOAD = INGRESS_LATENCY + LUTPOOL_LATENCY;
  localparam int unsigned FIRST_PASS_FIRST = OGAIN_LOAD + OGAIN_LATENCY + 1;
  localparam int unsigned SECOND_PASS_FIRST = FIRST_PASS_FIRST + PASS_LATENCY;
  localparam int unsigned SINCE_MAX = 31;

  typedef logic [4:0] since_t;

  // cycles since the newest token, zero in the cycle it is presented
  since_t since_q;
  since_t age;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q <= since_t'(SINCE_MAX);
    end else if (token_i) begin
      since_q <= since_t'(1);
    end else if (since_q != since_t'(SINCE_MAX)) begin
      since_q <= since_q + 1'b1;
    end
  end

  assign age = token_i ? '0 : since_q;

  function automatic logic [31:0] token_pipe(input since_t age, input int unsigned first,
                                             input int unsigned length);
    logic [31:0] pipe;
    pipe = '0;
    for (int stage = 0; stage < length; stage++) begin
      pipe[stage] = age == since_t'(first + stage);
    end
    return pipe;
  endfunction

  // token position in every stage pipeline, an invariant of the generation proof
  logic ingress_at;
  logic lutpool_at;
  logic ogain_at;
  logic skew_at;

  assign ingress_at = ingress_in_i == (age == since_t'(1)) && ingress_out_i == (age == since_t'(2));
  assign lutpool_at = lutpool_addr_i == (age == since_t'(3))
      && lutpool_read_i == (age == since_t'(4)) && lutpool_data_i == (age == since_t'(5));
  assign ogain_at = ogain_frame_i == (age == since_t'(OGAIN_LOAD))
      && 32'(ogain_pipe_i) == token_pipe(
      age, OGAIN_LOAD + 1, OGAIN_LATENCY
  );
  assign skew_at = 32'(first_pipe_i) == token_pipe(
      age, FIRST_PASS_FIRST, PASS_LATENCY
  ) && 32'(second_pipe_i) == token_pipe(
      age, SECOND_PASS_FIRST, PASS_LATENCY
  );

  `SCO_ASSERT(ingress_token_a, ingress_at)
  `SCO_ASSERT(lutpool_token_a, lutpool_at)
  `SCO_ASSERT(ogain_token_a, ogain_at)
  `SCO_ASSERT(skew_token_a, skew_at)

endmodule

// a misspelt port of the bound unit must not become an implicit net
`default_nettype none

bind sco_datapath sco_datapath_props u_datapath_props (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .token_i       (token_i),
    .ingress_in_i  (u_ingress.in_token_q),
    .ingress_out_i (u_ingress.out_token_q),
    .lutpool_addr_i(u_lutpool.addr_ctl_q.token),
    .lutpool_read_i(u_lutpool.read_ctl_q.token),
    .lutpool_data_i(u_lutpool.data_ctl_q.token),
    .ogain_frame_i (u_ogain.frame_i.ctl.token),
    .ogain_pipe_i  (u_ogain.token_q),
    .first_pipe_i  (u_skew.u_first.token_q),
    .second_pipe_i (u_skew.u_second.token_q)
);

`default_nettype wire
