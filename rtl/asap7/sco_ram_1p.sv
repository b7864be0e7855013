`include "sco_assert.svh"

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

  localparam int unsigned REG_MAX_BITS = 4096;
  localparam int unsigned MACRO_DEPTH = 2048;
  localparam int unsigned MACRO_ADDR_W = 11;
  localparam int unsigned MACRO_WIDTH = 39;

  if (DEPTH * WIDTH <= REG_MAX_BITS) begin : g_flops

    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        rdata_o <= mem_q[addr_i];
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end
      end
    end

  end else begin : g_macros

    localparam int unsigned BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned SLICES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned BANK_W = (BANKS > 1) ? ADDR_W - MACRO_ADDR_W : 1;
    localparam int unsigned ROW_W = SLICES * MACRO_WIDTH;

    logic [MACRO_ADDR_W-1:0]            row;
    logic [      BANK_W-1:0]            bank;
    logic [       ROW_W-1:0]            row_wdata;
    // macro bits above WIDTH are padding
    // verilator lint_off UNUSEDSIGNAL
    logic [       BANKS-1:0][ROW_W-1:0] bank_rdata;
    // verilator lint_on UNUSEDSIGNAL

    always_comb begin
      row_wdata            = '0;
      row_wdata[WIDTH-1:0] = wdata_i;
    end

    // address split
    if (ADDR_W >= MACRO_ADDR_W) begin : g_full_row
      assign row = addr_i[MACRO_ADDR_W-1:0];
    end else begin : g_short_row
      assign row = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, addr_i};
    end

    if (BANKS > 1) begin : g_bank_address
      assign bank = addr_i[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_bank
      assign bank = '0;
    end

    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      logic bank_en;

      assign bank_en = en_i && (bank == BANK_W'(b));

      for (genvar s = 0; s < SLICES; s++) begin : g_slice
        fakeram7_2048x39 u_macro (
            .clk    (clk_i),
            .ce_in  (bank_en),
            .we_in  (we_i),
            .addr_in(row),
            .wd_in  (row_wdata[s*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (bank_rdata[b][s*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // output select, follows the enabled bank
    if (BANKS > 1) begin : g_bank_select
      logic [BANK_W-1:0] read_bank_q;

      always_ff @(posedge clk_i) begin
        if (en_i) begin
          read_bank_q <= bank;
        end
      end

      assign rdata_o = bank_rdata[read_bank_q][WIDTH-1:0];
    end else begin : g_one_bank_select
      assign rdata_o = bank_rdata[0][WIDTH-1:0];
    end

`ifndef SYNTHESIS
    // test access, simulation only
    localparam int unsigned MACROS = BANKS * SLICES;

    // A generate scope takes only a constant index, so each macro hands the call on to the next
    // one until the index matches. Macro b * SLICES + s is slice s of bank b. Every path starts
    // at g_macros because Verilator 5.052 crashes on a relative one from these functions.
    for (genvar m = 0; m < MACROS; m++) begin : g_test_macro
      if (m + 1 < MACROS) begin : g_link
        function automatic logic [MACRO_WIDTH-1:0] peek_macro(int unsigned index,
                                                              logic [MACRO_ADDR_W-1:0] address);
          if (index == m) begin
            return g_macros.g_bank[m/SLICES].g_slice[m%SLICES].u_macro.peek(address);
          end
          return g_macros.g_test_macro[m+1].g_link.peek_macro(index, address);
        endfunction

        function automatic void poke_macro(int unsigned index, logic [MACRO_ADDR_W-1:0] address,
                                           logic [MACRO_WIDTH-1:0] value);
          if (index == m) begin
            g_macros.g_bank[m/SLICES].g_slice[m%SLICES].u_macro.poke(address, value);
          end else begin
            g_macros.g_test_macro[m+1].g_link.poke_macro(index, address, value);
          end
        endfunction
      end else begin : g_link
        function automatic logic [MACRO_WIDTH-1:0] peek_macro(int unsigned index,
                                                              logic [MACRO_ADDR_W-1:0] address);
          if (index == m) begin
            return g_macros.g_bank[m/SLICES].g_slice[m%SLICES].u_macro.peek(address);
          end
          return 'x;
        endfunction

        function automatic void poke_macro(int unsigned index, logic [MACRO_ADDR_W-1:0] address,
                                           logic [MACRO_WIDTH-1:0] value);
          if (index == m) begin
            g_macros.g_bank[m/SLICES].g_slice[m%SLICES].u_macro.poke(address, value);
          end
        endfunction
      end
    end

    // bank and row of an address, as in the address split above
    function automatic int unsigned first_macro(logic [ADDR_W-1:0] addr);
      return (32'(addr) >> MACRO_ADDR_W) * SLICES;
    endfunction

    function automatic logic [MACRO_ADDR_W-1:0] macro_row(logic [ADDR_W-1:0] addr);
      return MACRO_ADDR_W'(32'(addr));
    endfunction

    function automatic logic [ROW_W-1:0] read_macros(logic [ADDR_W-1:0] addr);
      logic [ROW_W-1:0] data;
      for (int unsigned s = 0; s < SLICES; s++) begin
        data[s*MACRO_WIDTH+:MACRO_WIDTH] =
            g_macros.g_test_macro[0].g_link.peek_macro(first_macro(addr) + s, macro_row(addr));
      end
      return data;
    endfunction

    function automatic void write_macros(logic [ADDR_W-1:0] addr, logic [ROW_W-1:0] data);
      for (int unsigned s = 0; s < SLICES; s++) begin
        g_macros.g_test_macro[0].g_link.poke_macro(first_macro(addr) + s, macro_row(addr),
                                                   data[s*MACRO_WIDTH+:MACRO_WIDTH]);
      end
    endfunction

    function automatic logic [WIDTH-1:0] read_word(logic [ADDR_W-1:0] addr);
      return WIDTH'(read_macros(addr));
    endfunction

    // padding bits of the macro row are kept
    function automatic void write_word(logic [ADDR_W-1:0] addr, logic [WIDTH-1:0] value);
      logic [ROW_W-1:0] data;
      data = read_macros(addr);
      data[WIDTH-1:0] = value;
      write_macros(addr, data);
    endfunction
`endif

  end

`ifndef SYNTHESIS
  // test access, simulation only
  if (DEPTH * WIDTH <= REG_MAX_BITS) begin : g_test
    function automatic logic [WIDTH-1:0] read_word(logic [ADDR_W-1:0] addr);
      return g_flops.mem_q[addr];
    endfunction

    function automatic void write_word(logic [ADDR_W-1:0] addr, logic [WIDTH-1:0] value);
      g_flops.mem_q[addr] = value;
    endfunction
  end else begin : g_test
    function automatic logic [WIDTH-1:0] read_word(logic [ADDR_W-1:0] addr);
      return g_macros.read_word(addr);
    endfunction

    function automatic void write_word(logic [ADDR_W-1:0] addr, logic [WIDTH-1:0] value);
      g_macros.write_word(addr, value);
    endfunction
  end

  function automatic logic [WIDTH-1:0] peek(logic [ADDR_W-1:0] addr);
    return g_test.read_word(addr);
  endfunction

  function automatic void poke(logic [ADDR_W-1:0] addr, logic [WIDTH-1:0] value);
    g_test.write_word(addr, value);
  endfunction

  function automatic void flip(logic [ADDR_W-1:0] addr, logic [$clog2(WIDTH)-1:0] bit_index);
    logic [WIDTH-1:0] word;
    word = g_test.read_word(addr);
    word[bit_index] = ~word[bit_index];
    g_test.write_word(addr, word);
  endfunction
`endif

  `SCO_ASSERT(access_known_a, en_i |-> !$isunknown({we_i, addr_i}), clk_i, 1'b1)
  `SCO_ASSERT(addr_range_a, en_i |-> 32'(addr_i) < DEPTH, clk_i, 1'b1)

endmodule
