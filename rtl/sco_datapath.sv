`include "sco_assert.svh"

module sco_datapath
  import sco_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    // converter
    input  logic                                          adc_valid_i,
    input  code_t         [   NUM_LANES-1:0]              adc_code_i,
    input  logic          [   NUM_LANES-1:0]              adc_ovr_i,
    // generation
    input  logic                                          token_i,
    input  generation_t                                   pending_i,
    // ingress counters
    input  logic          [       RUN_W-1:0]              stuck_threshold_i,
    input  logic                                          overrange_clear_i,
    output logic          [   NUM_LANES-1:0]              stuck_o,
    output logic          [   NUM_LANES-1:0][COUNT_W-1:0] overrange_count_o,
    // exclusion mask of the health unit
    input  logic          [NUM_CHANNELS-1:0]              excluded_i,
    // taps
    output code_frame_t                                   code_frame_o,
    output logic          [NUM_CHANNELS-1:0]              parity_chan_o,
    output sample_frame_t                                 sample_frame_o,
    // spare set
    input  tbl_req_t                                      tbl_req_i,
    output logic                                          tbl_ready_o,
    output tbl_rsp_t                                      tbl_rsp_o,
    output logic                                          tbl_refused_o,
    input  logic                                          spare_lock_i,
    input  logic                                          spare_clear_i,
    input  logic                                          verify_start_i,
    output spare_status_t                                 spare_status_o,
    // stream
    output logic                                          m_axis_tvalid_o,
    input  logic                                          m_axis_tready_i,
    output logic          [     TDATA_W-1:0]              m_axis_tdata_o,
    output logic          [     TUSER_W-1:0]              m_axis_tuser_o,
    output logic                                          overrun_o
);

  fine_frame_t   lut_frame;
  sample_frame_t gain_frame;

  sco_ingress u_ingress (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .adc_valid_i      (adc_valid_i),
      .adc_code_i       (adc_code_i),
      .adc_ovr_i        (adc_ovr_i),
      .token_i          (token_i),
      .lanemap_i        (pending_i.lanemap),
      .stuck_threshold_i(stuck_threshold_i),
      .overrange_clear_i(overrange_clear_i),
      .frame_o          (code_frame_o),
      .stuck_o          (stuck_o),
      .overrange_count_o(overrange_count_o)
  );

  sco_lutpool u_lutpool (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .frame_i       (code_frame_o),
      .tblmap_i      (pending_i.tblmap),
      .bypass_i      (pending_i.bypass.lut),
      .frame_o       (lut_frame),
      .parity_chan_o (parity_chan_o),
      .tbl_req_i     (tbl_req_i),
      .tbl_ready_o   (tbl_ready_o),
      .tbl_rsp_o     (tbl_rsp_o),
      .tbl_refused_o (tbl_refused_o),
      .spare_lock_i  (spare_lock_i),
      .spare_clear_i (spare_clear_i),
      .verify_start_i(verify_start_i),
      .spare_status_o(spare_status_o)
  );

  sco_ogain u_ogain (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .frame_i (lut_frame),
      .coef_i  (pending_i.coef),
      .bypass_i(pending_i.bypass.ogain),
      .frame_o (gain_frame)
  );

  sco_skew u_skew (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .frame_i   (gain_frame),
      .coef_i    (pending_i.coef),
      .bypass_i  (pending_i.bypass.skew),
      .excluded_i(excluded_i),
      .frame_o   (sample_frame_o)
  );

  sco_egress u_egress (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .frame_i        (sample_frame_o),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tuser_o (m_axis_tuser_o),
      .overrun_o      (overrun_o)
  );

`ifndef SYNTHESIS
  // fixed latency from frame valid in to stream valid out
  logic        [DATAPATH_LATENCY-1:0] valid_pipe_q;
  logic        [DATAPATH_LATENCY-1:0] token_pipe_q;
  int unsigned                        token_gap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_pipe_q <= '0;
      token_pipe_q <= '0;
    end else begin
      valid_pipe_q <= {valid_pipe_q[DATAPATH_LATENCY-2:0], adc_valid_i};
      token_pipe_q <= {token_pipe_q[DATAPATH_LATENCY-2:0], token_i};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_gap_q <= DATAPATH_LATENCY;
    end else if (token_i) begin
      token_gap_q <= 0;
    end else if (token_gap_q < DATAPATH_LATENCY) begin
      token_gap_q <= token_gap_q + 1;
    end
  end

  `SCO_ASSERT(latency_fixed_a, m_axis_tvalid_o == valid_pipe_q[DATAPATH_LATENCY-1])
  `SCO_ASSERT(token_reaches_tap_a, sample_frame_o.ctl.token == token_pipe_q[DATAPATH_LATENCY-2])
  `SCO_ASSERT(token_spacing_a, token_i |-> token_gap_q >= DATAPATH_LATENCY)
  `SCO_ASSERT(pending_stable_a, token_gap_q < DATAPATH_LATENCY |-> $stable(pending_i))
`endif

endmodule
