`include "sco_assert.svh"

module sco_regs_events
  import sco_pkg::*;
  import sco_regs_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    // software
    input  logic                                          count_clear_i,
    input  logic        [       NUM_IRQ-1:0]              irq_clear_i,
    input  logic                                          irq_enable_write_i,
    input  logic        [       NUM_IRQ-1:0]              irq_enable_i,
    input  logic        [  NUM_CHANNELS-1:0]              parity_clear_i,
    input  logic                                          capture_start_i,
    // core events
    input  verdict_t                                      verdict_i,
    input  coef_event_t                                   event_i,
    input  logic                                          sw_commit_i,
    input  logic                                          sw_spare_i,
    input  logic                                          token_i,
    input  logic                                          overrun_i,
    input  logic        [  NUM_CHANNELS-1:0]              parity_chan_i,
    input  logic        [       NUM_IRQ-1:0]              irq_event_i,
    input  hist_run_t                                     hist_run_i,
    input  logic        [               1:0]              snap_copy_i,
    input  logic        [WINDOW_INDEX_W-1:0]              window_index_i,
    // registers
    output logic        [  NUM_COUNTERS-1:0][COUNT_W-1:0] count_o,
    output logic        [       NUM_IRQ-1:0]              irq_raw_o,
    output logic        [       NUM_IRQ-1:0]              irq_enable_o,
    output logic        [  NUM_CHANNELS-1:0]              parity_o,
    output logic                                          capture_busy_o,
    output logic                                          run_table_loop_o,
    output chan_t                                         run_chan_o,
    output logic                                          run_abandoned_o,
    output logic                                          run_done_o,
    output logic                                          snap_full_valid_o,
    output logic                                          snap_half_valid_o,
    output logic        [WINDOW_INDEX_W-1:0]              snap_index_o,
    output logic                                          irq_o
);

  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  logic [NUM_COUNTERS-1:0][COUNT_W-1:0] count_q;
  logic [NUM_COUNTERS-1:0]              increment;
  logic                                 verdict_done_q;
  logic [     NUM_IRQ-1:0]              irq_raw_q;
  logic [     NUM_IRQ-1:0]              irq_enable_q;
  logic [NUM_CHANNELS-1:0]              parity_q;
  logic                                 irq_q;

  // event counters
  logic                                 verdict_rise;
  logic                                 token_commit;

  assign verdict_rise = verdict_i.done && !verdict_done_q;
  assign token_commit = event_i.token && !event_i.token_sw;

  always_comb begin
    increment                 = '0;
    increment[COUNT_WINDOW]   = verdict_rise;
    increment[COUNT_INVALID]  = verdict_rise && !verdict_i.valid;
    increment[COUNT_COMMIT]   = (token_commit && event_i.action == ACTION_COMMIT) || sw_commit_i;
    increment[COUNT_TABLE]    = (token_commit && event_i.action == ACTION_TABLE) || sw_spare_i;
    increment[COUNT_ROLLBACK] = event_i.rollback;
    increment[COUNT_TOKEN]    = token_i;
    increment[COUNT_OVERRUN]  = overrun_i;
    increment[COUNT_PARITY]   = parity_chan_i != '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q        <= '0;
      verdict_done_q <= 1'b0;
    end else begin
      verdict_done_q <= verdict_i.done;
      for (int unsigned counter = 0; counter < NUM_COUNTERS; counter++) begin
        if (count_clear_i) begin
          count_q[counter] <= '0;
        end else if (increment[counter] && count_q[counter] != COUNT_MAX) begin
          count_q[counter] <= count_q[counter] + 1'b1;
        end
      end
    end
  end

  // raw interrupts and parity, a set wins over a clear at the same edge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_raw_q    <= '0;
      irq_enable_q <= '0;
      parity_q     <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_raw_q <= (irq_raw_q & ~irq_clear_i) | irq_event_i;
      if (irq_enable_write_i) begin
        irq_enable_q <= irq_enable_i;
      end
      parity_q <= (parity_q & ~parity_clear_i) | parity_chan_i;
      irq_q    <= (irq_raw_q & irq_enable_q) != '0;
    end
  end

  // last histogram run and the capture in progress
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_busy_o   <= 1'b0;
      run_table_loop_o <= 1'b0;
      run_chan_o       <= '0;
      run_abandoned_o  <= 1'b0;
      run_done_o       <= 1'b0;
    end else begin
      if (capture_start_i) begin
        capture_busy_o <= 1'b1;
      end else if (hist_run_i.done && hist_run_i.capture) begin
        capture_busy_o <= 1'b0;
      end
      if (hist_run_i.done) begin
        run_table_loop_o <= !hist_run_i.capture;
        run_chan_o       <= hist_run_i.chan;
        run_abandoned_o  <= hist_run_i.abandoned;
        run_done_o       <= !hist_run_i.abandoned;
      end
    end
  end

  // snapshots taken since reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_half_valid_o <= 1'b0;
      snap_full_valid_o <= 1'b0;
      snap_index_o      <= '0;
    end else begin
      if (snap_copy_i[0]) begin
        snap_half_valid_o <= 1'b1;
      end
      if (snap_copy_i[1]) begin
        snap_full_valid_o <= 1'b1;
        snap_index_o      <= window_index_i;
      end
    end
  end

  assign count_o      = count_q;
  assign irq_raw_o    = irq_raw_q;
  assign irq_enable_o = irq_enable_q;
  assign parity_o     = parity_q;
  assign irq_o        = irq_q;

  `SCO_ASSERT(no_capture_overlap, capture_start_i |-> !capture_busy_o)
  `SCO_ASSERT_KNOWN(irq_known, irq_o)
  `SCO_COVER(counter_clear_meets_count, count_clear_i && increment != '0)
  `SCO_COVER(irq_clear_meets_set, (irq_clear_i & irq_event_i) != '0)

endmodule
