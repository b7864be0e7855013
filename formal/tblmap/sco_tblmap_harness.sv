module sco_tblmap_harness
  import sco_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input code_frame_t frame_i,
    input tblmap_t     tblmap_i,
    input logic        bypass_i,
    input tbl_req_t    tbl_req_i,
    input logic        spare_lock_i,
    input logic        spare_clear_i,
    input logic        verify_start_i
);

  fine_frame_t                      frame_o;
  logic          [NUM_CHANNELS-1:0] parity_chan_o;
  logic                             tbl_ready_o;
  tbl_rsp_t                         tbl_rsp_o;
  logic                             tbl_refused_o;
  spare_status_t                    spare_status_o;

  sco_lutpool u_lutpool (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .frame_i       (frame_i),
      .tblmap_i      (tblmap_i),
      .bypass_i      (bypass_i),
      .frame_o       (frame_o),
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

  // pending map legal: every set used once, none beyond the last set
  logic pending_legal;

  always_comb begin
    pending_legal = (tblmap_i.spare <= set_t'(NUM_CHANNELS));
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      pending_legal = pending_legal && (tblmap_i.set_of[c] <= set_t'(NUM_CHANNELS))
          && (tblmap_i.set_of[c] != tblmap_i.spare);
      for (int d = c + 1; d < NUM_CHANNELS; d++) begin
        pending_legal = pending_legal && (tblmap_i.set_of[c] != tblmap_i.set_of[d]);
      end
    end
  end

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (frame_i.ctl.token) assume (pending_legal);
  end

endmodule
