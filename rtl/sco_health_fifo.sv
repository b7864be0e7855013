`include "sco_assert.svh"

module sco_health_fifo
  import sco_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         push_i,
    input  log_entry_t                   entry_i,
    input  logic                         pop_i,
    input  logic                         overflow_clear_i,
    output log_entry_t                   head_o,
    output logic       [LOG_COUNT_W-1:0] count_o,
    output logic                         overflow_o,
    output logic                         lost_o
);

  localparam int unsigned ADDR_W = $clog2(LOG_DEPTH);
  localparam int unsigned WORD_W = $bits(log_entry_t);

  typedef logic [ADDR_W-1:0] addr_t;

  logic  [LOG_COUNT_W-1:0] count_q;
  addr_t                   read_q;
  addr_t                   write_q;
  logic                    empty;
  logic                    full;
  logic                    pop;
  logic                    push;
  addr_t                   read_d;

  assign empty  = count_q == '0;
  assign full   = count_q == LOG_COUNT_W'(LOG_DEPTH);
  assign pop    = pop_i && !empty;
  assign push   = push_i && (!full || pop);
  assign lost_o = push_i && !push;
  assign read_d = pop ? read_q + 1'b1 : read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      read_q  <= '0;
      write_q <= '0;
    end else begin
      read_q <= read_d;
      if (push) begin
        write_q <= write_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // overflow flag, a set wins over a clear at the same edge
  logic overflow_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_q <= 1'b0;
    end else begin
      overflow_q <= (overflow_q && !overflow_clear_i) || lost_o;
    end
  end

  // entry store, read ahead at the next head
  // The memory returns the old word when the head is written in the cycle of its read, so that
  // entry is taken from a bypass register instead.
  logic       [WORD_W-1:0] read_data;
  logic                    bypass_q;
  log_entry_t              bypass_entry_q;

  sco_ram_1r1w #(
      .DEPTH(LOG_DEPTH),
      .WIDTH(WORD_W)
  ) u_store (
      .clk_i  (clk_i),
      .re_i   (1'b1),
      .raddr_i(read_d),
      .rdata_o(read_data),
      .we_i   (push),
      .waddr_i(write_q),
      .wdata_i(entry_i)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bypass_q       <= 1'b0;
      bypass_entry_q <= '0;
    end else begin
      bypass_q       <= push && write_q == read_d;
      bypass_entry_q <= entry_i;
    end
  end

  always_comb begin
    head_o = '0;
    if (!empty) begin
      head_o = bypass_q ? bypass_entry_q : log_entry_t'(read_data);
    end
  end

  assign count_o    = count_q;
  assign overflow_o = overflow_q;

`ifndef SYNTHESIS
  `SCO_ASSERT(count_in_range_a, count_q <= LOG_COUNT_W'(LOG_DEPTH))
  `SCO_ASSERT(pointers_agree_a, write_q - read_q == count_q[ADDR_W-1:0])
  `SCO_ASSERT(lost_only_when_full_a, lost_o |-> full && !pop_i)
  `SCO_ASSERT(lost_sets_overflow_a, lost_o |=> overflow_o)
  `SCO_ASSERT_KNOWN(head_known_a, head_o)
  `SCO_ASSERT_KNOWN(count_known_a, count_o)
  `SCO_COVER(full_c, full)
  `SCO_COVER(push_pop_full_c, full && push_i && pop_i)
  `SCO_COVER(lost_c, lost_o)
  `SCO_COVER(bypass_c, bypass_q && !empty)
`endif

endmodule
