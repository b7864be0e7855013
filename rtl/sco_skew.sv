`include "sco_assert.svh"

module sco_skew
  import sco_pkg::*;
  import sco_skew_pkg::*;
(
    input  logic                             clk_i,
    // assertions sample the reset synchronously in their disable condition
    // verilator lint_off SYNCASYNCNET
    input  logic                             rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  sample_frame_t                    frame_i,
    // offset and gain of the bank belong to sco_ogain
    // verilator lint_off UNUSEDSIGNAL
    input  coef_bank_t                       coef_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                             bypass_i,
    input  logic          [NUM_CHANNELS-1:0] excluded_i,
    output sample_frame_t                    frame_o
);

  skew_t [NUM_CHANNELS-1:0] pending_skew;
  logic [SQUARE_PRODUCT_W-1:0] square_product_d[NUM_CHANNELS];
  logic [SQUARE_PRODUCT_W-1:0] square_product_q[NUM_CHANNELS];
  square_t [NUM_CHANNELS-1:0] pending_square;
  sample_t sample[NUM_LANES];
  logic [NUM_CHANNELS-1:0] excluded_q;
  logic [NUM_LANES-1:0] lane_excluded;
  logic [NUM_LANES-1:0] pass_excluded_q[PASS_LATENCY];

  frame_ctl_t first_ctl;
  logic signed [PASS_W-1:0] first_data[NUM_LANES];
  sample_t first_base[NUM_LANES];

  frame_ctl_t second_ctl;
  sample_t second_data[NUM_LANES];
  sample_t second_base_unused[NUM_LANES];

  // pending skew, zero under bypass
  always_comb begin
    for (int unsigned chan = 0; chan < NUM_CHANNELS; chan++) begin
      pending_skew[chan] = bypass_i ? skew_t'(0) : coef_i[chan].skew;
    end
  end

  // Square terms of the pending skews, one cycle behind them. The pending
  // generation holds still from before a token until after the second pass
  // has latched it, so the lag is never seen.
  always_comb begin
    for (int unsigned chan = 0; chan < NUM_CHANNELS; chan++) begin
      square_product_d[chan] = SQUARE_PRODUCT_W'(pending_skew[chan] * pending_skew[chan]);
      pending_square[chan] = square_t'((square_product_q[chan]
          + SQUARE_PRODUCT_W'(1 << (SQUARE_SHIFT - 1))) >> SQUARE_SHIFT);
    end
  end

  always_ff @(posedge clk_i) begin
    square_product_q <= square_product_d;
  end

  always_comb begin
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      sample[lane] = frame_i.sample[lane];
    end
  end

  // exclusion mask, applied from the cycle after it is seen
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      excluded_q <= '0;
    end else begin
      excluded_q <= excluded_i;
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      lane_excluded[lane] = excluded_q[frame_i.ctl.chan[lane]];
    end
  end

  // the second pass fills the same samples as the first
  always_ff @(posedge clk_i) begin
    pass_excluded_q[0] <= lane_excluded;
    for (int unsigned stage = 1; stage < PASS_LATENCY; stage++) begin
      pass_excluded_q[stage] <= pass_excluded_q[stage-1];
    end
  end

  // first pass on the input samples
  sco_skew_pass #(
      .DATA_RANGE(FIRST_RANGE),
      .OUT_W     (PASS_W),
      .FILL_BASE (1'b1),
      .SQUARE    (1'b0)
  ) u_first (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ctl_i(frame_i.ctl),
      .data_i(sample),
      .base_i(sample),
      .excluded_i(lane_excluded),
      .skew_i(pending_skew),
      .square_i('0),
      .ctl_o(first_ctl),
      .data_o(first_data),
      .base_o(first_base)
  );

  // second pass on the once-corrected stream
  sco_skew_pass #(
      .DATA_RANGE(SECOND_RANGE),
      .OUT_W     (SAMPLE_W),
      .FILL_BASE (1'b0),
      .SQUARE    (1'b1)
  ) u_second (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ctl_i(first_ctl),
      .data_i(first_data),
      .base_i(first_base),
      .excluded_i(pass_excluded_q[PASS_LATENCY-1]),
      .skew_i(pending_skew),
      .square_i(pending_square),
      .ctl_o(second_ctl),
      .data_o(second_data),
      .base_o(second_base_unused)
  );

  always_comb begin
    frame_o.ctl = second_ctl;
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      frame_o.sample[lane] = second_data[lane];
    end
  end

  // assertions
`ifndef SYNTHESIS
  property ctl_passed_p;
    frame_ctl_t ctl;
    (frame_i.ctl.valid,
    ctl = frame_i.ctl
    ) |-> ##SKEW_LATENCY frame_o.ctl == ctl;
  endproperty
`endif

  if (signed_width(SECOND_RANGE) != PASS_W) begin : g_pass_width_check
    $error("the first pass result must fit the pass width exactly");
  end

  `SCO_ASSERT(valid_latency, frame_i.ctl.valid |-> ##SKEW_LATENCY frame_o.ctl.valid)
  `SCO_ASSERT(invalid_latency, !frame_i.ctl.valid |-> ##SKEW_LATENCY !frame_o.ctl.valid)
  `SCO_ASSERT(token_latency, frame_i.ctl.token |-> ##SKEW_LATENCY frame_o.ctl.token)
  `SCO_ASSERT(no_token_latency, !frame_i.ctl.token |-> ##SKEW_LATENCY !frame_o.ctl.token)
  `SCO_ASSERT(ctl_passed, ctl_passed_p)
  `SCO_ASSERT_KNOWN(valid_known, frame_o.ctl.valid)
  `SCO_ASSERT(sample_known, frame_o.ctl.valid |-> !$isunknown(frame_o.sample))

  for (genvar chan = 0; chan < NUM_CHANNELS; chan++) begin : g_chan
    `SCO_ASSERT(square_range, pending_square[chan] <= square_t'(SQUARE_MAX))
    `SCO_ASSERT(
        square_follows_skew,
        $stable(pending_skew[chan]) |-> pending_square[chan] == square_of(pending_skew[chan]))
  end

  `SCO_COVER(bypass_token, frame_i.ctl.token && bypass_i)
  `SCO_COVER(excluded_changed, frame_i.ctl.valid && excluded_q != $past(excluded_q))

endmodule
