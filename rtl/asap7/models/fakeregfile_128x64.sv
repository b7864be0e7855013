`include "sco_assert.svh"

module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  logic [63:0] mem_q[128];

  // read port, holds while ren_in is low
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem_q[raddr_in];
    end
  end

  // write port, a set mask bit writes that bit
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_q[waddr_in] <= (mem_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

`ifndef SYNTHESIS
  function automatic logic [63:0] peek(logic [6:0] addr);
    return mem_q[addr];
  endfunction

  function automatic void poke(logic [6:0] addr, logic [63:0] value);
    mem_q[addr] = value;
  endfunction
`endif

  `SCO_ASSERT(read_known_a, ren_in |-> !$isunknown(raddr_in), rclk, 1'b1)
  `SCO_ASSERT(write_known_a, wen_in |-> !$isunknown({waddr_in, wmask_in}), wclk, 1'b1)

endmodule
