`include "sco_assert.svh"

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

  localparam int unsigned REG_MAX_BITS = 4096;
  localparam int unsigned MACRO_DEPTH = 128;
  localparam int unsigned MACRO_ADDR_W = 7;
  localparam int unsigned MACRO_WIDTH = 64;

  if (DEPTH * WIDTH <= REG_MAX_BITS) begin : g_flops

    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_o <= mem_q[raddr_i];
      end
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

  end else begin : g_macros

    // Narrow words are packed into a macro row and written through the bit mask. The packing
    // factor is a power of two, so the word position is the low address bits.
    localparam int unsigned PER_ROW = MACRO_WIDTH / WIDTH;
    localparam int unsigned PACK = (PER_ROW > 1) ? 2 ** ($clog2(PER_ROW + 1) - 1) : 1;
    localparam int unsigned PACK_SHIFT = $clog2(PACK);
    localparam int unsigned LINE_W = ADDR_W - PACK_SHIFT;
    localparam int unsigned ROWS = (DEPTH + PACK - 1) / PACK;
    localparam int unsigned BANKS = (ROWS + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned SLICES = (WIDTH * PACK + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned BANK_W = (BANKS > 1) ? LINE_W - MACRO_ADDR_W : 1;
    localparam int unsigned ROW_W = SLICES * MACRO_WIDTH;

    logic [      LINE_W-1:0]            write_line;
    logic [      LINE_W-1:0]            read_line;
    logic [MACRO_ADDR_W-1:0]            write_row;
    logic [MACRO_ADDR_W-1:0]            read_row;
    logic [      BANK_W-1:0]            write_bank;
    logic [      BANK_W-1:0]            read_bank;
    logic [       ROW_W-1:0]            row_wdata;
    logic [       ROW_W-1:0]            row_wmask;
    // macro bits above WIDTH * PACK are padding
    // verilator lint_off UNUSEDSIGNAL
    logic [       ROW_W-1:0]            read_data;
    logic [       BANKS-1:0][ROW_W-1:0] bank_rdata;
    // verilator lint_on UNUSEDSIGNAL

    // address split
    assign write_line = waddr_i[ADDR_W-1:PACK_SHIFT];
    assign read_line  = raddr_i[ADDR_W-1:PACK_SHIFT];

    if (LINE_W >= MACRO_ADDR_W) begin : g_full_row
      assign write_row = write_line[MACRO_ADDR_W-1:0];
      assign read_row  = read_line[MACRO_ADDR_W-1:0];
    end else begin : g_short_row
      assign write_row = {{(MACRO_ADDR_W - LINE_W) {1'b0}}, write_line};
      assign read_row  = {{(MACRO_ADDR_W - LINE_W) {1'b0}}, read_line};
    end

    if (BANKS > 1) begin : g_bank_address
      assign write_bank = write_line[LINE_W-1:MACRO_ADDR_W];
      assign read_bank  = read_line[LINE_W-1:MACRO_ADDR_W];
    end else begin : g_one_bank
      assign write_bank = '0;
      assign read_bank  = '0;
    end

    // write word and mask
    if (PACK > 1) begin : g_packed_write
      logic [PACK_SHIFT-1:0] write_pos;

      assign write_pos = waddr_i[PACK_SHIFT-1:0];

      always_comb begin
        row_wdata = '0;
        row_wmask = '0;
        for (int pos = 0; pos < PACK; pos++) begin
          row_wdata[pos*WIDTH+:WIDTH] = wdata_i;
          if (write_pos == PACK_SHIFT'(pos)) begin
            row_wmask[pos*WIDTH+:WIDTH] = '1;
          end
        end
      end
    end else begin : g_row_write
      always_comb begin
        row_wdata            = '0;
        row_wmask            = '0;
        row_wdata[WIDTH-1:0] = wdata_i;
        row_wmask[WIDTH-1:0] = '1;
      end
    end

    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      logic bank_re;
      logic bank_we;

      assign bank_re = re_i && (read_bank == BANK_W'(b));
      assign bank_we = we_i && (write_bank == BANK_W'(b));

      for (genvar s = 0; s < SLICES; s++) begin : g_slice
        fakeregfile_128x64 u_macro (
            .rclk     (clk_i),
            .ren_in   (bank_re),
            .raddr_in (read_row),
            .rdata_out(bank_rdata[b][s*MACRO_WIDTH+:MACRO_WIDTH]),
            .wclk     (clk_i),
            .wen_in   (bank_we),
            .waddr_in (write_row),
            .wdata_in (row_wdata[s*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in (row_wmask[s*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // output select, follows the enabled read
    if (BANKS > 1) begin : g_bank_select
      logic [BANK_W-1:0] read_bank_q;

      always_ff @(posedge clk_i) begin
        if (re_i) begin
          read_bank_q <= read_bank;
        end
      end

      assign read_data = bank_rdata[read_bank_q];
    end else begin : g_one_bank_select
      assign read_data = bank_rdata[0];
    end

    if (PACK > 1) begin : g_word_select
      logic [PACK_SHIFT-1:0] read_pos_q;

      always_ff @(posedge clk_i) begin
        if (re_i) begin
          read_pos_q <= raddr_i[PACK_SHIFT-1:0];
        end
      end

      assign rdata_o = read_data[read_pos_q*WIDTH+:WIDTH];
    end else begin : g_row_select
      assign rdata_o = read_data[WIDTH-1:0];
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

    // word position, bank and row of an address, as in the address split above
    function automatic int unsigned word_position(logic [ADDR_W-1:0] addr);
      return 32'(addr) & (PACK - 1);
    endfunction

    function automatic int unsigned first_macro(logic [ADDR_W-1:0] addr);
      return (32'(addr) >> (PACK_SHIFT + MACRO_ADDR_W)) * SLICES;
    endfunction

    function automatic logic [MACRO_ADDR_W-1:0] macro_row(logic [ADDR_W-1:0] addr);
      return MACRO_ADDR_W'(32'(addr) >> PACK_SHIFT);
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
      logic [ROW_W-1:0] data;
      data = read_macros(addr);
      return data[word_position(addr)*WIDTH+:WIDTH];
    endfunction

    // the other words and the padding bits of the macro row are kept
    function automatic void write_word(logic [ADDR_W-1:0] addr, logic [WIDTH-1:0] value);
      logic [ROW_W-1:0] data;
      data = read_macros(addr);
      data[word_position(addr)*WIDTH+:WIDTH] = value;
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
`endif

  `SCO_ASSERT(read_known_a, re_i |-> !$isunknown(raddr_i), clk_i, 1'b1)
  `SCO_ASSERT(write_known_a, we_i |-> !$isunknown(waddr_i), clk_i, 1'b1)
  `SCO_ASSERT(read_range_a, re_i |-> 32'(raddr_i) < DEPTH, clk_i, 1'b1)
  `SCO_ASSERT(write_range_a, we_i |-> 32'(waddr_i) < DEPTH, clk_i, 1'b1)

endmodule
