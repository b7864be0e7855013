`include "sco_assert.svh"

module sco_generation_check
  import sco_pkg::*;
  import sco_skew_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           token_i,
    input generation_t                    pending_i,
    input lanemap_t                       ingress_map_i,
    input tblmap_t                        lutpool_map_i,
    input logic                           lutpool_bypass_i,
    input fine_t       [NUM_CHANNELS-1:0] ogain_offset_i,
    input gain_t       [NUM_CHANNELS-1:0] ogain_gain_i,
    input logic                           ogain_bypass_i,
    input skew_t       [NUM_CHANNELS-1:0] first_skew_i,
    input skew_t       [NUM_CHANNELS-1:0] second_skew_i
);

  // stage loads, in cycles after the token is presented
  localparam int unsigned INGRESS_LOAD = 1;
  localparam int unsigned LUTPOOL_LOAD = INGRESS_LATENCY;
  localparam int unsigned OGAIN_LOAD = INGRESS_LATENCY + LUTPOOL_LATENCY;
  localparam int unsigned FIRST_PASS_LOAD = OGAIN_LOAD + OGAIN_LATENCY + 4;
  localparam int unsigned SECOND_PASS_LOAD = FIRST_PASS_LOAD + PASS_LATENCY;
  localparam int unsigned SINCE_MAX = 31;

  typedef logic [4:0] since_t;

  // generation of the newest token and of the one before
  since_t      since_q;
  generation_t newest_q;
  generation_t previous_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q    <= since_t'(SINCE_MAX);
      newest_q   <= generation_reset();
      previous_q <= generation_reset();
    end else if (token_i) begin
      since_q    <= since_t'(1);
      newest_q   <= pending_i;
      previous_q <= newest_q;
    end else if (since_q != since_t'(SINCE_MAX)) begin
      since_q <= since_q + 1'b1;
    end
  end

  // age of the newest token, zero in the cycle it is presented
  since_t age;

  assign age = token_i ? '0 : since_q;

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

  logic ogain_match;

  always_comb begin
    ogain_match = ogain_bypass_i == ogain_gen.bypass.ogain;
    for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
      ogain_match = ogain_match && ogain_offset_i[chan] == ogain_gen.coef[chan].offset
          && ogain_gain_i[chan] == ogain_gen.coef[chan].gain;
    end
  end

  `SCO_ASSERT(ingress_generation_a, ingress_map_i == ingress_gen.lanemap)
  `SCO_ASSERT(lutpool_generation_a,
              lutpool_map_i == lutpool_gen.tblmap && lutpool_bypass_i == lutpool_gen.bypass.lut)
  `SCO_ASSERT(ogain_generation_a, ogain_match)
  `SCO_ASSERT(first_pass_generation_a, first_skew_i == skews(first_pass_gen))
  `SCO_ASSERT(second_pass_generation_a, second_skew_i == skews(second_pass_gen))

endmodule

bind sco_datapath sco_generation_check u_generation_check (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .token_i         (token_i),
    .pending_i       (pending_i),
    .ingress_map_i   (u_ingress.lanemap_d),
    .lutpool_map_i   (u_lutpool.frame_map),
    .lutpool_bypass_i(u_lutpool.frame_bypass),
    .ogain_offset_i  (u_ogain.offset_sel),
    .ogain_gain_i    (u_ogain.gain_sel),
    .ogain_bypass_i  (u_ogain.bypass_sel),
    .first_skew_i    (u_skew.u_first.active_skew_q),
    .second_skew_i   (u_skew.u_second.active_skew_q)
);
