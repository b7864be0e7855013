`include "sco_assert.svh"

module sco_regs_ports
  import sco_pkg::*;
  import sco_regs_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    // access taken at the edge that ends this cycle
    input  logic       start_i,
    input  port_e      kind_i,
    input  tbl_req_t   tbl_req_i,
    input  hist_req_t  hist_req_i,
    input  logic       hist_upper_i,
    input  stats_req_t snap_req_i,
    // completion
    output logic       done_o,
    output logic       error_o,
    output data_t      rdata_o,
    output data_t      snap_hi_o,
    // spare set port
    output tbl_req_t   tbl_req_o,
    input  logic       tbl_ready_i,
    input  tbl_rsp_t   tbl_rsp_i,
    input  logic       tbl_refused_i,
    // histogram RAM port
    output hist_req_t  hist_req_o,
    input  hist_rsp_t  hist_rsp_i,
    // snapshot read port
    output stats_req_t snap_req_o,
    input  logic       snap_gnt_i,
    input  stats_rsp_t snap_rsp_i
);

  localparam int unsigned READ_DONE_AGE = SNAP_READ_LATENCY + 1;
  localparam int unsigned AGE_W = $clog2(READ_DONE_AGE + 1);

  logic                   waiting_q;
  port_e                  kind_q;
  tbl_req_t               tbl_req_q;
  stats_req_t             snap_req_q;
  logic                   upper_q;
  logic                   sent_q;
  port_e                  sent_kind_q;
  logic       [AGE_W-1:0] age_q;
  data_t                  rsp_q;
  data_t                  snap_hi_q;

  logic                   request;
  port_e                  kind;
  logic                   taken;
  logic                   spare;
  data_t                  rsp_word;

  // request of this cycle, new or held
  assign request = start_i || waiting_q;
  assign kind    = waiting_q ? kind_q : kind_i;
  assign spare   = kind == PORT_SPARE_WRITE || kind == PORT_SPARE_READ;

  always_comb begin
    tbl_req_o  = '0;
    hist_req_o = '0;
    snap_req_o = '0;
    taken      = 1'b0;
    if (request) begin
      case (kind)
        PORT_SPARE_WRITE, PORT_SPARE_READ: begin
          tbl_req_o = waiting_q ? tbl_req_q : tbl_req_i;
          taken     = tbl_ready_i;
        end
        PORT_HIST_READ: begin
          hist_req_o = hist_req_i;
          taken      = 1'b1;
        end
        PORT_SNAP_READ: begin
          snap_req_o = waiting_q ? snap_req_q : snap_req_i;
          taken      = snap_gnt_i;
        end
        default: ;
      endcase
    end
  end

  // response word of each read
  always_comb begin
    rsp_word = '0;
    case (sent_kind_q)
      PORT_SPARE_READ: begin
        rsp_word[16+:ENTRY_W] = tbl_rsp_i.data[1];
        rsp_word[0+:ENTRY_W]  = tbl_rsp_i.data[0];
      end
      PORT_HIST_READ:
      rsp_word = upper_q ? hist_rsp_i.rdata[HIST_COUNT_W+:HIST_COUNT_W]
                                         : hist_rsp_i.rdata[0+:HIST_COUNT_W];
      PORT_SNAP_READ: rsp_word = snap_rsp_i.data[APB_DATA_W-1:0];
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q   <= 1'b0;
      kind_q      <= PORT_SPARE_WRITE;
      tbl_req_q   <= '0;
      snap_req_q  <= '0;
      upper_q     <= 1'b0;
      sent_q      <= 1'b0;
      sent_kind_q <= PORT_SPARE_WRITE;
      age_q       <= '0;
      rsp_q       <= '0;
      snap_hi_q   <= '0;
    end else begin
      if (start_i) begin
        kind_q     <= kind_i;
        tbl_req_q  <= tbl_req_i;
        snap_req_q <= snap_req_i;
        upper_q    <= hist_upper_i;
      end
      waiting_q <= request && !taken;

      if (request && taken) begin
        sent_q      <= 1'b1;
        sent_kind_q <= kind;
        age_q       <= AGE_W'(1);
      end else if (sent_q) begin
        if (done_o) begin
          sent_q <= 1'b0;
          age_q  <= '0;
        end else begin
          age_q <= age_q + 1'b1;
        end
      end

      if (sent_q && age_q == AGE_W'(SNAP_READ_LATENCY)) begin
        rsp_q <= rsp_word;
        if (sent_kind_q == PORT_SNAP_READ) begin
          snap_hi_q <= APB_DATA_W'($signed(snap_rsp_i.data[STAT_W-1:APB_DATA_W]));
        end
      end
    end
  end

  // a write is done once the refusal of the table port is known, a read once its word is held
  always_comb begin
    done_o  = 1'b0;
    error_o = 1'b0;
    rdata_o = '0;
    if (sent_q) begin
      if (sent_kind_q == PORT_SPARE_WRITE) begin
        done_o  = age_q == AGE_W'(1);
        error_o = tbl_refused_i;
      end else if (age_q == AGE_W'(READ_DONE_AGE)) begin
        done_o  = 1'b1;
        rdata_o = rsp_q;
      end
    end
  end

  assign snap_hi_o = snap_hi_q;

  `SCO_ASSERT(one_access, start_i |-> !waiting_q && !sent_q)
  `SCO_ASSERT(held_request, waiting_q && spare |-> $stable(tbl_req_o))
  `SCO_ASSERT(spare_response,
              sent_q && sent_kind_q == PORT_SPARE_READ && age_q == AGE_W'(2) |-> tbl_rsp_i.valid)
  `SCO_ASSERT(hist_response,
              sent_q && sent_kind_q == PORT_HIST_READ && age_q == AGE_W'(2) |-> hist_rsp_i.valid)
  `SCO_ASSERT(snap_response,
              sent_q && sent_kind_q == PORT_SNAP_READ && age_q == AGE_W'(2) |-> snap_rsp_i.valid)
  `SCO_COVER(spare_wait, waiting_q && spare)
  `SCO_COVER(snap_wait, waiting_q && kind_q == PORT_SNAP_READ)

endmodule
