`include "sco_assert.svh"

module sco_hist_ram_props
  import sco_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   written_valid_i,
    input logic [HIST_WORD_W-1:0] written_word_i,
    input logic [HIST_WORD_W-1:0] ram_word_i
);

  // the word forwarded from the write of the last edge is the word the RAM holds
  `SCO_ASSERT(written_is_ram_a, !written_valid_i || written_word_i == ram_word_i)

endmodule

// a misspelt port of the bound unit must not become an implicit net
`default_nettype none

bind sco_hist_ram sco_hist_ram_props u_hist_ram_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .written_valid_i(written_valid_q),
    .written_word_i (written_word_q),
    .ram_word_i     (u_ram.mem_q[written_pair_q])
);

`default_nettype wire
