module sco_ram_1r1w #(
    parameter  int unsigned DEPTH  = 4096,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i
);

  logic [WIDTH-1:0] mem_q[DEPTH];

  // a read of the address being written returns the old word
  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rdata_o <= mem_q[raddr_i];
    end
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
  end

`ifndef SYNTHESIS
  function automatic logic [WIDTH-1:0] peek(logic [ADDR_W-1:0] addr);
    return mem_q[addr];
  endfunction

  function automatic void poke(logic [ADDR_W-1:0] addr, logic [WIDTH-1:0] value);
    mem_q[addr] = value;
  endfunction
`endif

endmodule
