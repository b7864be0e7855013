`include "sco_assert.svh"

module sco_ogain
  import sco_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  fine_frame_t   frame_i,
    // skew coefficients are used further down the pipeline
    // verilator lint_off UNUSEDSIGNAL
    input  coef_bank_t    coef_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic          bypass_i,
    output sample_frame_t frame_o
);

  localparam int unsigned DIFF_W = FINE_W + 1;
  localparam int unsigned GAIN_LO_W = GAIN_W / 2;
  localparam int unsigned GAIN_HI_W = GAIN_W - GAIN_LO_W;
  localparam int unsigned PART_W = DIFF_W + GAIN_HI_W;
  localparam int unsigned PROD_W = DIFF_W + GAIN_W;
  localparam int unsigned SCALED_W = PROD_W - GAIN_SHIFT + 1;

  localparam sample_t SAMPLE_MAX = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
  localparam sample_t SAMPLE_MIN = {1'b1, {(SAMPLE_W - 1) {1'b0}}};

  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [PART_W-1:0] part_t;
  typedef logic signed [SCALED_W-1:0] scaled_t;

  // active coefficients
  fine_t [NUM_CHANNELS-1:0] offset_q;
  gain_t [NUM_CHANNELS-1:0] gain_q;
  logic                     bypass_q;
  fine_t [NUM_CHANNELS-1:0] offset_sel;
  gain_t [NUM_CHANNELS-1:0] gain_sel;
  logic                     bypass_sel;

  always_comb begin
    for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
      offset_sel[chan] = frame_i.ctl.token ? coef_i[chan].offset : offset_q[chan];
      gain_sel[chan]   = frame_i.ctl.token ? coef_i[chan].gain : gain_q[chan];
    end
    bypass_sel = frame_i.ctl.token ? bypass_i : bypass_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
        offset_q[chan] <= '0;
        gain_q[chan]   <= GAIN_ONE;
      end
      bypass_q <= 1'b0;
    end else begin
      offset_q <= offset_sel;
      gain_q   <= gain_sel;
      bypass_q <= bypass_sel;
    end
  end

  // frame control
  typedef struct packed {
    logic [NUM_LANES-1:0]  overrange;
    logic [NUM_LANES-1:0]  parity_error;
    chan_t [NUM_LANES-1:0] chan;
  } side_t;

  logic  [OGAIN_LATENCY-1:0] valid_q;
  logic  [OGAIN_LATENCY-1:0] token_q;
  side_t [OGAIN_LATENCY-1:0] side_q;
  side_t                     side_in;

  assign side_in.overrange    = frame_i.ctl.overrange;
  assign side_in.parity_error = frame_i.ctl.parity_error;
  assign side_in.chan         = frame_i.ctl.chan;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      token_q <= '0;
    end else begin
      valid_q <= {valid_q[OGAIN_LATENCY-2:0], frame_i.ctl.valid};
      token_q <= {token_q[OGAIN_LATENCY-2:0], frame_i.ctl.token};
    end
  end

  always_ff @(posedge clk_i) begin
    if (frame_i.ctl.valid) begin
      side_q[0] <= side_in;
    end
    for (int stage = 1; stage < OGAIN_LATENCY; stage++) begin
      if (valid_q[stage-1]) begin
        side_q[stage] <= side_q[stage-1];
      end
    end
  end

  // stage 1: subtract offset, select gain
  diff_t [NUM_LANES-1:0] diff_d;
  diff_t [NUM_LANES-1:0] diff_q;
  gain_t [NUM_LANES-1:0] lane_gain_d;
  gain_t [NUM_LANES-1:0] lane_gain_q;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (bypass_sel) begin
        diff_d[lane]      = DIFF_W'($signed(frame_i.fine[lane]));
        lane_gain_d[lane] = GAIN_ONE;
      end else begin
        diff_d[lane] = DIFF_W'($signed(frame_i.fine[lane])) -
            DIFF_W'($signed(offset_sel[frame_i.ctl.chan[lane]]));
        lane_gain_d[lane] = gain_sel[frame_i.ctl.chan[lane]];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (frame_i.ctl.valid) begin
      diff_q      <= diff_d;
      lane_gain_q <= lane_gain_d;
    end
  end

  // stage 2: partial products
  part_t [NUM_LANES-1:0] part_hi_d;
  part_t [NUM_LANES-1:0] part_hi_q;
  part_t [NUM_LANES-1:0] part_lo_d;
  part_t [NUM_LANES-1:0] part_lo_q;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      part_hi_d[lane] =
          PART_W'($signed(diff_q[lane]) * $signed({1'b0, lane_gain_q[lane][GAIN_W-1:GAIN_LO_W]}));
      part_lo_d[lane] =
          PART_W'($signed(diff_q[lane]) * $signed({1'b0, lane_gain_q[lane][GAIN_LO_W-1:0]}));
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      part_hi_q <= part_hi_d;
      part_lo_q <= part_lo_d;
    end
  end

  // stage 3: sum partial products, keep one bit below the output lsb for rounding
  scaled_t [NUM_LANES-1:0] scaled_d;
  scaled_t [NUM_LANES-1:0] scaled_q;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      scaled_d[lane] = SCALED_W'(((PROD_W'($signed(part_hi_q[lane])) <<< GAIN_LO_W) +
                                  PROD_W'($signed(part_lo_q[lane]))) >>> (GAIN_SHIFT - 1));
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      scaled_q <= scaled_d;
    end
  end

  // stage 4: round and saturate
  sample_t [NUM_LANES-1:0] sample_d;
  sample_t [NUM_LANES-1:0] sample_q;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      logic signed [SCALED_W-1:0] rounded;
      rounded = ($signed(scaled_q[lane]) + SCALED_W'(1)) >>> 1;
      if (rounded[SCALED_W-1:SAMPLE_W-1] == '0 || rounded[SCALED_W-1:SAMPLE_W-1] == '1) begin
        sample_d[lane] = rounded[SAMPLE_W-1:0];
      end else begin
        sample_d[lane] = {rounded[SCALED_W-1], {(SAMPLE_W - 1) {~rounded[SCALED_W-1]}}};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      sample_q <= sample_d;
    end
  end

  always_comb begin
    frame_o.ctl.valid        = valid_q[OGAIN_LATENCY-1];
    frame_o.ctl.token        = token_q[OGAIN_LATENCY-1];
    frame_o.ctl.overrange    = side_q[OGAIN_LATENCY-1].overrange;
    frame_o.ctl.parity_error = side_q[OGAIN_LATENCY-1].parity_error;
    frame_o.ctl.chan         = side_q[OGAIN_LATENCY-1].chan;
    frame_o.sample           = sample_q;
  end

`ifndef SYNTHESIS
  `SCO_ASSERT_KNOWN(valid_known_a, frame_o.ctl.valid)
  `SCO_ASSERT_KNOWN(token_known_a, frame_o.ctl.token)
  `SCO_ASSERT(token_coef_known_a, frame_i.ctl.token |-> !$isunknown({coef_i, bypass_i}))
  `SCO_ASSERT(sample_known_a, frame_o.ctl.valid |-> !$isunknown(frame_o.sample))
  `SCO_COVER(saturate_high_c, frame_o.ctl.valid && frame_o.sample[0] == SAMPLE_MAX)
  `SCO_COVER(saturate_low_c, frame_o.ctl.valid && frame_o.sample[0] == SAMPLE_MIN)
  `SCO_COVER(token_c, frame_i.ctl.token && frame_i.ctl.valid)
`endif

endmodule
