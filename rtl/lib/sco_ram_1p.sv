module sco_ram_1p #(
    parameter  int unsigned DEPTH  = 2048,
    parameter  int unsigned WIDTH  = 18,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              en_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  logic [WIDTH-1:0] mem_q[DEPTH];

  // read first, the port returns the old word on a write
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      rdata_o <= mem_q[addr_i];
      if (we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
    end
  end

`ifndef SYNTHESIS
  // test access, simulation only
  function automatic logic [WIDTH-1:0] peek(logic [ADDR_W-1:0] addr);
    return mem_q[addr];
  endfunction

  function automatic void poke(logic [ADDR_W-1:0] addr, logic [WIDTH-1:0] value);
    mem_q[addr] = value;
  endfunction

  function automatic void flip(logic [ADDR_W-1:0] addr, logic [$clog2(WIDTH)-1:0] bit_index);
    mem_q[addr][bit_index] = ~mem_q[addr][bit_index];
  endfunction
`endif

endmodule
