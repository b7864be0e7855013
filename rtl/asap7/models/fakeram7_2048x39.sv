`include "sco_assert.svh"

module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);

  logic [38:0] mem_q[2048];

  // The read returns the old word on a write, and rd_out holds while ce_in is low. The wrapper
  // relies on both.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      rd_out <= mem_q[addr_in];
      if (we_in) begin
        mem_q[addr_in] <= wd_in;
      end
    end
  end

`ifndef SYNTHESIS
  function automatic logic [38:0] peek(logic [10:0] addr);
    return mem_q[addr];
  endfunction

  function automatic void poke(logic [10:0] addr, logic [38:0] value);
    mem_q[addr] = value;
  endfunction
`endif

  `SCO_ASSERT(access_known_a, ce_in |-> !$isunknown({we_in, addr_in}), clk, 1'b1)

endmodule
