module sco_hist_once_harness
  import sco_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input code_frame_t                    frame_i,
    input logic                           ahead_accum_i,
    input hist_start_t                    start_i,
    input logic                           frozen_i,
    input logic                           owner_change_i,
    input lanemap_t                       lanemap_i,
    input logic        [NUM_CHANNELS-1:0] excluded_i,
    input hist_req_t                      req_i
);

  localparam hist_count_t COUNT_MAX = '1;

  hist_rsp_t rsp;
  hist_run_t run;
  logic      busy;

  sco_hist u_hist (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .frame_i       (frame_i),
      .ahead_accum_i (ahead_accum_i),
      .start_i       (start_i),
      .frozen_i      (frozen_i),
      .owner_change_i(owner_change_i),
      .lanemap_i     (lanemap_i),
      .excluded_i    (excluded_i),
      .req_i         (req_i),
      .rsp_o         (rsp),
      .run_o         (run),
      .busy_o        (busy)
  );

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  function automatic hist_count_t half(logic [HIST_WORD_W-1:0] word, logic high);
    return high ? word[HIST_WORD_W-1:HIST_COUNT_W] : word[HIST_COUNT_W-1:0];
  endfunction

  function automatic hist_count_t saturate(hist_count_t count, logic add);
    return (add && count != COUNT_MAX) ? count + hist_count_t'(1) : count;
  endfunction

  // Each RAM watches one counter, chosen freely and then held. The reference counts the
  // increments that enter the read stage and follows the clears and port writes of the
  // counter. The RAM and the pipeline hold the counter's value, the write stage word ahead
  // of the RAM word, plus the increment in the read stage.
  for (genvar r = 0; r < NUM_HIST_RAMS; r++) begin : g_watch
    code_t       watch_q;
    hist_count_t reference_q;
    logic        known_q;
    pair_t       watch_pair;
    logic        watch_high;

    always_ff @(posedge clk_i) begin
      watch_q <= watch_q;
    end

    assign watch_pair = watch_q[CODE_WIDTH-1:1];
    assign watch_high = watch_q[0];

    logic                    clear;
    pair_t                   clear_pair;
    logic                    port_write;
    pair_t                   port_pair;
    logic  [HIST_WORD_W-1:0] port_wdata;
    logic                    incr;
    code_t                   incr_code;
    logic                    read_valid;
    pair_t                   read_pair;
    logic                    read_high;
    logic                    write_valid;
    pair_t                   write_pair;
    logic  [HIST_WORD_W-1:0] write_word;
    logic                    written_valid;
    pair_t                   written_pair;
    logic  [HIST_WORD_W-1:0] written_word;
    logic  [HIST_WORD_W-1:0] ram_word;

    assign clear         = u_hist.g_ram[r].u_ram.clear_i;
    assign clear_pair    = u_hist.g_ram[r].u_ram.clear_pair_i;
    assign port_write    = u_hist.g_ram[r].u_ram.port_write_i;
    assign port_pair     = u_hist.g_ram[r].u_ram.port_pair_i;
    assign port_wdata    = u_hist.g_ram[r].u_ram.port_wdata_i;
    assign incr          = u_hist.g_ram[r].u_ram.incr_i;
    assign incr_code     = u_hist.g_ram[r].u_ram.incr_code_i;
    assign read_valid    = u_hist.g_ram[r].u_ram.read_valid_q;
    assign read_pair     = u_hist.g_ram[r].u_ram.read_pair_q;
    assign read_high     = u_hist.g_ram[r].u_ram.read_high_q;
    assign write_valid   = u_hist.g_ram[r].u_ram.write_valid_q;
    assign write_pair    = u_hist.g_ram[r].u_ram.write_pair_q;
    assign write_word    = u_hist.g_ram[r].u_ram.write_word_q;
    assign written_valid = u_hist.g_ram[r].u_ram.written_valid_q;
    assign written_pair  = u_hist.g_ram[r].u_ram.written_pair_q;
    assign written_word  = u_hist.g_ram[r].u_ram.written_word_q;
    assign ram_word      = u_hist.g_ram[r].u_ram.u_ram.mem_q[watch_pair];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        known_q     <= 1'b0;
        reference_q <= '0;
      end else if (clear && clear_pair == watch_pair) begin
        known_q     <= 1'b1;
        reference_q <= '0;
      end else if (port_write && port_pair == watch_pair) begin
        known_q     <= 1'b1;
        reference_q <= half(port_wdata, watch_high);
      end else if (incr && incr_code == watch_q) begin
        reference_q <= saturate(reference_q, 1'b1);
      end
    end

    hist_count_t held;
    logic        waiting;

    always_comb begin
      if (write_valid && write_pair == watch_pair) begin
        held = half(write_word, watch_high);
      end else begin
        held = half(ram_word, watch_high);
      end
    end

    assign waiting = read_valid && read_pair == watch_pair && read_high == watch_high;

    always_comb begin
      if (rst_ni) begin
        // increment_once_a
        if (known_q) assert (reference_q == saturate(held, waiting));

        // the word written at the last edge is the RAM word
        if (written_valid && written_pair == watch_pair) assert (written_word == ram_word);
      end
    end
  end

endmodule
