`include "sco_assert.svh"

module sco_hist_ram
  import sco_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    clear_i,
    input  pair_t                   clear_pair_i,
    input  logic                    incr_i,
    input  code_t                   incr_code_i,
    input  logic                    port_read_i,
    input  logic                    port_write_i,
    input  pair_t                   port_pair_i,
    input  logic  [HIST_WORD_W-1:0] port_wdata_i,
    output logic  [HIST_WORD_W-1:0] rdata_o,
    output logic                    first_o,
    output logic                    busy_o
);

  localparam hist_count_t COUNT_MAX = '1;

  typedef logic [HIST_WORD_W-1:0] word_t;

  // read stage
  logic  ram_re;
  pair_t ram_raddr;
  word_t ram_rdata;

  assign ram_re    = incr_i || port_read_i;
  assign ram_raddr = port_read_i ? port_pair_i : incr_code_i[CODE_WIDTH-1:1];

  logic  read_valid_q;
  pair_t read_pair_q;
  logic  read_high_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= incr_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (incr_i) begin
      read_pair_q <= incr_code_i[CODE_WIDTH-1:1];
      read_high_q <= incr_code_i[0];
    end
  end

  // words in flight
  logic        write_valid_q;
  pair_t       write_pair_q;
  word_t       write_word_q;
  logic        written_valid_q;
  pair_t       written_pair_q;
  word_t       written_word_q;

  // Modify stage. The word written in the cycle before is still old in the read data, because a
  // read of the address being written returns the old word, so both words in flight are
  // forwarded.
  word_t       base_word;
  hist_count_t count_old;
  hist_count_t count_new;
  word_t       word_new;

  logic        forward_one;
  logic        forward_two;

  assign forward_one = write_valid_q && write_pair_q == read_pair_q;
  assign forward_two = written_valid_q && written_pair_q == read_pair_q;

  always_comb begin
    if (forward_one) begin
      base_word = write_word_q;
    end else if (forward_two) begin
      base_word = written_word_q;
    end else begin
      base_word = ram_rdata;
    end

    count_old = read_high_q ? base_word[HIST_WORD_W-1:HIST_COUNT_W] : base_word[HIST_COUNT_W-1:0];
    count_new = (count_old == COUNT_MAX) ? COUNT_MAX : count_old + hist_count_t'(1);

    word_new  = base_word;
    if (read_high_q) begin
      word_new[HIST_WORD_W-1:HIST_COUNT_W] = count_new;
    end else begin
      word_new[HIST_COUNT_W-1:0] = count_new;
    end
  end

  assign first_o = read_valid_q && count_old == '0;

  // write stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q   <= 1'b0;
      written_valid_q <= 1'b0;
    end else begin
      write_valid_q   <= read_valid_q;
      written_valid_q <= write_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_q) begin
      write_pair_q <= read_pair_q;
      write_word_q <= word_new;
    end
    if (write_valid_q) begin
      written_pair_q <= write_pair_q;
      written_word_q <= write_word_q;
    end
  end

  // write port: increments, the clear of a run and the owner never meet
  logic  ram_we;
  pair_t ram_waddr;
  word_t ram_wdata;

  always_comb begin
    ram_we    = write_valid_q || clear_i || port_write_i;
    ram_waddr = port_pair_i;
    ram_wdata = port_wdata_i;
    if (write_valid_q) begin
      ram_waddr = write_pair_q;
      ram_wdata = write_word_q;
    end else if (clear_i) begin
      ram_waddr = clear_pair_i;
      ram_wdata = '0;
    end
  end

  sco_ram_1r1w #(
      .DEPTH(NUM_PAIRS),
      .WIDTH(HIST_WORD_W)
  ) u_ram (
      .clk_i  (clk_i),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata)
  );

  // The write stage alone is not busy, because a start or a port access accepted in its cycle
  // reaches the RAM one cycle later.
  assign rdata_o = ram_rdata;
  assign busy_o  = read_valid_q;

  `SCO_ASSERT(one_writer_a, $onehot0({write_valid_q, clear_i, port_write_i}))
  `SCO_ASSERT(one_reader_a, !(incr_i && port_read_i))
  `SCO_ASSERT(port_idle_a, !((port_read_i || port_write_i) && (read_valid_q || write_valid_q)))
  `SCO_ASSERT(count_no_wrap_a, !read_valid_q || count_new != '0)

  `SCO_COVER(forward_one_c, read_valid_q && forward_one)
  `SCO_COVER(forward_two_c, read_valid_q && forward_two && !forward_one)
  `SCO_COVER(saturated_c, read_valid_q && count_old == COUNT_MAX)

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assert (!(write_valid_q && (clear_i || port_write_i)) && !(clear_i && port_write_i));
      assert (!(incr_i && port_read_i));
      assert (!((port_read_i || port_write_i) && (read_valid_q || write_valid_q)));
      assert (!read_valid_q || count_new != '0);
    end
  end
`endif

`ifndef SYNTHESIS
  // Shadow counters, updated in the order of the increments. Every word that the modify stage
  // produces must hold the shadow counts of both codes, which fails for an increment that is
  // lost or counted twice. A code is checked once a clear or a port write has set it.
  hist_count_t shadow_q      [NUM_CODES];
  logic        shadow_known_q[NUM_CODES];
  logic        shadow_match;
  hist_count_t shadow_next;

  always_comb begin
    logic        [CODE_WIDTH-1:0] low_code;
    logic        [CODE_WIDTH-1:0] high_code;
    hist_count_t                  expect_low;
    hist_count_t                  expect_high;
    low_code    = {read_pair_q, 1'b0};
    high_code   = {read_pair_q, 1'b1};
    expect_low  = shadow_q[low_code];
    expect_high = shadow_q[high_code];
    if (read_high_q) begin
      expect_high = (expect_high == COUNT_MAX) ? COUNT_MAX : expect_high + hist_count_t'(1);
      shadow_next = expect_high;
    end else begin
      expect_low  = (expect_low == COUNT_MAX) ? COUNT_MAX : expect_low + hist_count_t'(1);
      shadow_next = expect_low;
    end
    shadow_match = 1'b1;
    if (shadow_known_q[low_code] && word_new[HIST_COUNT_W-1:0] != expect_low) begin
      shadow_match = 1'b0;
    end
    if (shadow_known_q[high_code] && word_new[HIST_WORD_W-1:HIST_COUNT_W] != expect_high) begin
      shadow_match = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int code = 0; code < NUM_CODES; code++) begin
        shadow_known_q[code] <= 1'b0;
      end
    end else begin
      if (read_valid_q) begin
        shadow_q[{read_pair_q, read_high_q}] <= shadow_next;
      end
      if (clear_i) begin
        shadow_q[{clear_pair_i, 1'b0}]       <= '0;
        shadow_q[{clear_pair_i, 1'b1}]       <= '0;
        shadow_known_q[{clear_pair_i, 1'b0}] <= 1'b1;
        shadow_known_q[{clear_pair_i, 1'b1}] <= 1'b1;
      end
      if (port_write_i) begin
        shadow_q[{port_pair_i, 1'b0}]       <= port_wdata_i[HIST_COUNT_W-1:0];
        shadow_q[{port_pair_i, 1'b1}]       <= port_wdata_i[HIST_WORD_W-1:HIST_COUNT_W];
        shadow_known_q[{port_pair_i, 1'b0}] <= 1'b1;
        shadow_known_q[{port_pair_i, 1'b1}] <= 1'b1;
      end
    end
  end

  `SCO_ASSERT(increment_once_a, !read_valid_q || shadow_match)
`endif

endmodule
