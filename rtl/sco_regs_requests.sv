`include "sco_assert.svh"

module sco_regs_requests
  import sco_pkg::*;
  import sco_regs_pkg::*;
(
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    // accepted writes
    input  logic                                         map_write_i,
    input  logic                                         map_high_i,
    input  data_t                                        wdata_i,
    input  logic                                         apply_i,
    input  logic                                         commit_i,
    input  logic                                         spare_i,
    input  chan_t                                        spare_chan_i,
    // lane map shadow
    output logic    [NUM_CHANNELS-1:0][SLOT_FIELD_W-1:0] map_o,
    output logic                                         map_legal_o,
    // requests to the core
    output sw_req_t                                      sw_req_o,
    input  logic                                         sw_taken_i,
    input  logic                                         sw_cancel_i,
    output logic                                         sw_commit_o,
    output logic                                         sw_spare_o
);

  localparam logic [SLOT_FIELD_W:0] CHAN_LIMIT = (SLOT_FIELD_W + 1)'(NUM_CHANNELS);

  logic    [NUM_CHANNELS-1:0][SLOT_FIELD_W-1:0] map_q;
  sw_req_t                                      req_q;
  logic    [             2:0]                   carried_q;

  // shadow map
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned slot = 0; slot < NUM_CHANNELS; slot++) begin
        map_q[slot] <= SLOT_FIELD_W'(slot);
      end
    end else if (map_write_i) begin
      for (int unsigned slot = 0; slot < NUM_CHANNELS; slot++) begin
        if (map_high_i == 1'(slot / SLOTS_PER_REG)) begin
          map_q[slot] <= wdata_i[SLOT_FIELD_W*(slot%SLOTS_PER_REG)+:SLOT_FIELD_W];
        end
      end
    end
  end

  // the map is a permutation when its fields are in range and cover every channel
  logic [NUM_CHANNELS-1:0] seen;

  always_comb begin
    seen        = '0;
    map_legal_o = 1'b1;
    for (int unsigned slot = 0; slot < NUM_CHANNELS; slot++) begin
      if ({1'b0, map_q[slot]} >= CHAN_LIMIT) begin
        map_legal_o = 1'b0;
      end else begin
        seen[chan_t'(map_q[slot])] = 1'b1;
      end
    end
    if (seen != '1) begin
      map_legal_o = 1'b0;
    end
  end

  // A token carries what waited in the cycle before its sw_taken_i pulse, so only those bits
  // clear, and a request accepted at the same edge stays.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q     <= '0;
      carried_q <= '0;
    end else begin
      carried_q <= {req_q.map_apply, req_q.commit, req_q.spare_commit};
      if (sw_taken_i) begin
        if (carried_q[2]) begin
          req_q.map_apply <= 1'b0;
        end
        if (carried_q[1]) begin
          req_q.commit <= 1'b0;
        end
        if (carried_q[0]) begin
          req_q.spare_commit <= 1'b0;
        end
      end
      if (sw_cancel_i) begin
        req_q.commit       <= 1'b0;
        req_q.spare_commit <= 1'b0;
      end

      if (apply_i) begin
        req_q.map_apply <= 1'b1;
        for (int unsigned slot = 0; slot < NUM_CHANNELS; slot++) begin
          req_q.map[slot] <= chan_t'(map_q[slot]);
        end
      end
      if (commit_i) begin
        req_q.commit <= 1'b1;
      end
      if (spare_i) begin
        req_q.spare_commit <= 1'b1;
        req_q.spare_chan   <= spare_chan_i;
      end
    end
  end

  // commits carried by the token, for the event counters
  assign sw_commit_o = sw_taken_i && carried_q[1] && !sw_cancel_i;
  assign sw_spare_o  = sw_taken_i && carried_q[0] && !sw_cancel_i;

  assign map_o    = map_q;
  assign sw_req_o = req_q;

  `SCO_ASSERT(apply_legal, apply_i |-> map_legal_o && !req_q.map_apply)
  `SCO_ASSERT(one_commit, !(req_q.commit && req_q.spare_commit))
  `SCO_ASSERT(commit_alone, commit_i || spare_i |-> !req_q.commit && !req_q.spare_commit)
  `SCO_COVER(taken_meets_request, sw_taken_i && (apply_i || commit_i || spare_i))
  `SCO_COVER(cancel, sw_cancel_i)

endmodule
