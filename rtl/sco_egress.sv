`include "sco_assert.svh"

module sco_egress
  import sco_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // the token and channels end at the stream port
    // verilator lint_off UNUSEDSIGNAL
    input  sample_frame_t               frame_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                        m_axis_tvalid_o,
    input  logic                        m_axis_tready_i,
    output logic          [TDATA_W-1:0] m_axis_tdata_o,
    output logic          [TUSER_W-1:0] m_axis_tuser_o,
    output logic                        overrun_o
);

  logic               tvalid_q;
  logic [TDATA_W-1:0] tdata_d;
  logic [TDATA_W-1:0] tdata_q;
  logic [TUSER_W-1:0] tuser_d;
  logic [TUSER_W-1:0] tuser_q;

  // pack lanes
  always_comb begin
    tdata_d = '0;
    tuser_d = '0;
    if (frame_i.ctl.valid) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        tdata_d[lane*SAMPLE_W+:SAMPLE_W] = frame_i.sample[lane];
        tuser_d[lane]                    = frame_i.ctl.overrange[lane];
        tuser_d[NUM_LANES+lane]          = frame_i.ctl.parity_error[lane];
      end
    end
  end

  // The data registers are reset as well, because TDATA and TUSER must read zero from the moment
  // the reset asserts.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tvalid_q <= 1'b0;
      tdata_q  <= '0;
      tuser_q  <= '0;
    end else begin
      tvalid_q <= frame_i.ctl.valid;
      tdata_q  <= tdata_d;
      tuser_q  <= tuser_d;
    end
  end

  assign m_axis_tvalid_o = tvalid_q;
  assign m_axis_tdata_o  = tdata_q;
  assign m_axis_tuser_o  = tuser_q;
  assign overrun_o       = tvalid_q && !m_axis_tready_i;

`ifndef SYNTHESIS
  `SCO_ASSERT_KNOWN(tvalid_known_a, m_axis_tvalid_o)
  `SCO_ASSERT_KNOWN(tready_known_a, m_axis_tready_i)
  `SCO_ASSERT(tdata_idle_zero_a, !m_axis_tvalid_o |-> m_axis_tdata_o == '0)
  `SCO_ASSERT(tuser_idle_zero_a, !m_axis_tvalid_o |-> m_axis_tuser_o == '0)
  `SCO_ASSERT(tdata_known_a, m_axis_tvalid_o |-> !$isunknown({m_axis_tdata_o, m_axis_tuser_o}))
  `SCO_ASSERT(overrun_needs_valid_a, overrun_o |-> m_axis_tvalid_o)
  `SCO_COVER(overrun_c, overrun_o)
  `SCO_COVER(gap_c, m_axis_tvalid_o && !frame_i.ctl.valid)
`endif

endmodule
