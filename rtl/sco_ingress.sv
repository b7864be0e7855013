`include "sco_assert.svh"

module sco_ingress
  import sco_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     adc_valid_i,
    input  code_t       [NUM_LANES-1:0]              adc_code_i,
    input  logic        [NUM_LANES-1:0]              adc_ovr_i,
    input  logic                                     token_i,
    input  lanemap_t                                 lanemap_i,
    input  logic        [    RUN_W-1:0]              stuck_threshold_i,
    input  logic                                     overrange_clear_i,
    output code_frame_t                              frame_o,
    output logic        [NUM_LANES-1:0]              stuck_o,
    output logic        [NUM_LANES-1:0][COUNT_W-1:0] overrange_count_o
);

  localparam logic [RUN_W-1:0] RUN_MAX = '1;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;
  localparam logic [RUN_W-1:0] RUN_ONE = 1;
  localparam logic [COUNT_W-1:0] COUNT_ONE = 1;

  // input register
  logic                  in_valid_q;
  logic                  in_token_q;
  code_t [NUM_LANES-1:0] in_code_q;
  logic  [NUM_LANES-1:0] in_ovr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_token_q <= 1'b0;
    end else begin
      in_valid_q <= adc_valid_i;
      in_token_q <= token_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (adc_valid_i) begin
      in_code_q <= adc_code_i;
      in_ovr_q  <= adc_ovr_i;
    end
  end

  // active lane map
  lanemap_t lanemap_q;
  lanemap_t lanemap_d;

  assign lanemap_d = in_token_q ? lanemap_i : lanemap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lanemap_q <= lanemap_identity();
    end else begin
      lanemap_q <= lanemap_d;
    end
  end

  // output frame
  logic                  out_valid_q;
  logic                  out_token_q;
  logic  [NUM_LANES-1:0] out_ovr_q;
  chan_t [NUM_LANES-1:0] out_chan_d;
  chan_t [NUM_LANES-1:0] out_chan_q;
  code_t [NUM_LANES-1:0] out_code_q;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      out_chan_d[lane] = lanemap_d[lane%NUM_CHANNELS];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_token_q <= 1'b0;
    end else begin
      out_valid_q <= in_valid_q;
      out_token_q <= in_token_q;
    end
  end

  // The frame's control fields are reset, so no unknown channel or flag reaches the units behind
  // before the first valid frame. The code register also holds the previous valid code for the
  // run counters, so these registers load on valid frames only.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_ovr_q <= '0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        out_chan_q[lane] <= chan_t'(lane % NUM_CHANNELS);
      end
    end else if (in_valid_q) begin
      out_ovr_q  <= in_ovr_q;
      out_chan_q <= out_chan_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_q) begin
      out_code_q <= in_code_q;
    end
  end

  always_comb begin
    frame_o.ctl.valid        = out_valid_q;
    frame_o.ctl.token        = out_token_q;
    frame_o.ctl.overrange    = out_ovr_q;
    frame_o.ctl.parity_error = '0;
    frame_o.ctl.chan         = out_chan_q;
    frame_o.code             = out_code_q;
  end

  // stuck run length
  logic                            seen_q;
  logic [NUM_LANES-1:0][RUN_W-1:0] run_q;
  logic [NUM_LANES-1:0][RUN_W-1:0] run_d;

  always_comb begin
    run_d = run_q;
    if (in_valid_q) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (!seen_q || in_code_q[lane] != out_code_q[lane]) begin
          run_d[lane] = '0;
        end else if (run_q[lane] != RUN_MAX) begin
          run_d[lane] = run_q[lane] + RUN_ONE;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= 1'b0;
      run_q  <= '0;
    end else begin
      seen_q <= seen_q | in_valid_q;
      run_q  <= run_d;
    end
  end

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      stuck_o[lane] = (stuck_threshold_i != '0) && (run_q[lane] >= stuck_threshold_i);
    end
  end

  // over-range counters
  logic [NUM_LANES-1:0][COUNT_W-1:0] count_q;
  logic [NUM_LANES-1:0][COUNT_W-1:0] count_d;

  always_comb begin
    count_d = count_q;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (overrange_clear_i) begin
        count_d[lane] = '0;
      end else if (in_valid_q && in_ovr_q[lane] && count_q[lane] != COUNT_MAX) begin
        count_d[lane] = count_q[lane] + COUNT_ONE;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  assign overrange_count_o = count_q;

`ifndef SYNTHESIS
  function automatic logic lanemap_is_permutation(lanemap_t map);
    logic [NUM_CHANNELS-1:0] hit;
    hit = '0;
    for (int slot = 0; slot < NUM_CHANNELS; slot++) begin
      hit[map[slot]] = 1'b1;
    end
    return &hit;
  endfunction

  logic clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= overrange_clear_i;
    end
  end

  `SCO_ASSERT(lanemap_permutation_a, in_token_q |-> lanemap_is_permutation(lanemap_i))
  `SCO_ASSERT(active_lanemap_permutation_a, lanemap_is_permutation(lanemap_q))
  `SCO_ASSERT_KNOWN(valid_known_a, frame_o.ctl.valid)
  `SCO_ASSERT_KNOWN(token_known_a, frame_o.ctl.token)
  `SCO_ASSERT(code_known_a, frame_o.ctl.valid |-> !$isunknown(frame_o.code))
  `SCO_ASSERT(chan_known_a, frame_o.ctl.valid |-> !$isunknown(frame_o.ctl.chan))
  `SCO_ASSERT(parity_clear_a, frame_o.ctl.parity_error == '0)
  `SCO_ASSERT(count_cleared_a, clear_q |-> overrange_count_o == '0)
  `SCO_COVER(stuck_c, |stuck_o)
  `SCO_COVER(run_saturated_c, run_q[0] == RUN_MAX)
  `SCO_COVER(token_gap_c, frame_o.ctl.token && !frame_o.ctl.valid)
`endif

endmodule
