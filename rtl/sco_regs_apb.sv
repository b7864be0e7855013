`include "sco_assert.svh"

module sco_regs_apb
  import sco_pkg::*;
  import sco_regs_pkg::*;
(
    input  logic  clk_i,
    input  logic  rst_ni,
    // bus
    input  logic  psel_i,
    input  logic  pwrite_i,
    output logic  pready_o,
    output data_t prdata_o,
    output logic  pslverr_o,
    // access taken at the edge that ends this cycle
    output logic  take_o,
    input  logic  error_i,
    input  data_t rdata_i,
    input  logic  port_i,
    // port accesses
    input  logic  port_done_i,
    input  logic  port_error_i,
    input  data_t port_rdata_i
);

  logic  busy_q;
  logic  waiting_q;
  logic  done_q;
  logic  error_q;
  data_t rdata_q;

  // The access stays in progress through its completing cycle, so the psel_i of that cycle is
  // not taken as a new access.
  assign take_o = psel_i && !busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q    <= 1'b0;
      waiting_q <= 1'b0;
      done_q    <= 1'b0;
      error_q   <= 1'b0;
      rdata_q   <= '0;
    end else begin
      done_q  <= 1'b0;
      error_q <= 1'b0;
      rdata_q <= '0;

      if (take_o) begin
        busy_q <= 1'b1;
        if (port_i && !error_i) begin
          waiting_q <= 1'b1;
        end else begin
          done_q  <= 1'b1;
          error_q <= error_i;
          if (!pwrite_i && !error_i) begin
            rdata_q <= rdata_i;
          end
        end
      end else if (waiting_q && port_done_i) begin
        waiting_q <= 1'b0;
        done_q    <= 1'b1;
        error_q   <= port_error_i;
        if (!port_error_i) begin
          rdata_q <= port_rdata_i;
        end
      end else if (done_q) begin
        busy_q <= 1'b0;
      end
    end
  end

  assign pready_o  = done_q;
  assign prdata_o  = rdata_q;
  assign pslverr_o = error_q;

  `SCO_ASSERT(done_in_access, done_q |-> busy_q)
  `SCO_ASSERT(port_done_waits, port_done_i |-> waiting_q)
  `SCO_ASSERT(data_only_on_done, !done_q |-> rdata_q == '0 && !error_q)
  `SCO_ASSERT_KNOWN(pready_known, pready_o)
  `SCO_ASSERT_KNOWN(pslverr_known, pslverr_o)
  `SCO_COVER(wait_state, busy_q && !done_q)

`ifndef SYNTHESIS
  // access taken at the first edge after reset
  logic started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  `SCO_COVER(take_after_reset, take_o && !started_q)
`endif

endmodule
