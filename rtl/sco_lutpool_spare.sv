`include "sco_assert.svh"

module sco_lutpool_spare
  import sco_pkg::*;
(
    input  logic                                                 clk_i,
    // ready is held low while in reset, so the reset also feeds logic
    // verilator lint_off SYNCASYNCNET
    input  logic                                                 rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  tbl_req_t                                             tbl_req_i,
    output logic                                                 tbl_ready_o,
    output tbl_rsp_t                                             tbl_rsp_o,
    output logic                                                 tbl_refused_o,
    input  logic                                                 spare_lock_i,
    input  logic                                                 spare_clear_i,
    input  logic                                                 verify_start_i,
    output spare_status_t                                        spare_status_o,
    input  logic                                                 spare_change_i,
    input  logic          [         NUM_SETS-1:0]                spare_sets_i,
    output logic          [LANES_PER_CHANNEL-1:0]                copies_o,
    output logic          [         NUM_SETS-1:0]                write_sets_o,
    output pair_t                                                pair_o,
    output logic          [         NUM_SETS-1:0][2*ENTRY_W-1:0] data_o,
    input  logic          [       NUM_TABLES-1:0][2*ENTRY_W-1:0] table_data_i
);

  localparam int unsigned WORD_W = 2 * ENTRY_W;
  localparam int unsigned RISE_W = DELTA_W + 2;
  localparam logic signed [RISE_W-1:0] CODE_STEP = RISE_W'(1 << FRAC_BITS);

  typedef logic [WORD_W-1:0] word_t;
  typedef entry_t [1:0] entry_pair_t;

  // the corrected transfer falls when the delta drops by more than one code step
  function automatic logic falls(delta_t previous, delta_t current);
    logic signed [RISE_W-1:0] rise;
    rise = RISE_W'(current) - RISE_W'(previous) + CODE_STEP;
    return rise[RISE_W-1];
  endfunction

  function automatic logic single_writer(writer_e tag);
    return (tag == WRITER_SOLVER) || (tag == WRITER_APB);
  endfunction

  // request handshake
  logic busy_q;
  logic request_taken;
  logic read_taken;
  logic write_taken;
  logic refused;
  logic start;
  logic refused_q;

  assign tbl_ready_o   = rst_ni && !busy_q;
  assign request_taken = tbl_req_i.valid && tbl_ready_o;
  assign read_taken    = request_taken && !tbl_req_i.write;
  assign write_taken   = request_taken && tbl_req_i.write && !spare_lock_i;
  assign refused       = request_taken && tbl_req_i.write && spare_lock_i;
  assign start         = verify_start_i && tbl_ready_o;
  assign tbl_refused_o = refused_q;

  // macro access
  // Every access reaches the macros one cycle after its request, from a command register with a
  // data register for each set, so no request drives the pins of every table. The read data is
  // used as the macros give it, which keeps the response two cycles after the request. An access
  // goes only to the set that is the spare when it reaches the macros, so a write is dropped
  // rather than land in a table that lanes read.
  logic                                reading_q;
  pair_t                               verify_pair_q;
  logic  [LANES_PER_CHANNEL-1:0]       read_copies;
  logic  [LANES_PER_CHANNEL-1:0]       read_copies_q;
  logic  [         NUM_SETS-1:0]       write_sets_q;
  pair_t                               pair_q;
  word_t [         NUM_SETS-1:0]       data_q;

  always_comb begin
    for (int unsigned k = 0; k < LANES_PER_CHANNEL; k++) begin
      read_copies[k] = reading_q || (read_taken && (tbl_req_i.copy == copy_t'(k)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_copies_q <= '0;
      write_sets_q  <= '0;
    end else begin
      read_copies_q <= read_copies;
      write_sets_q  <= write_taken ? spare_sets_i : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (reading_q || request_taken) begin
      pair_q <= reading_q ? verify_pair_q : tbl_req_i.pair;
    end
    for (int unsigned s = 0; s < NUM_SETS; s++) begin
      if (write_taken && spare_sets_i[s]) begin
        data_q[s] <= word_t'(tbl_req_i.data);
      end
    end
  end

  assign copies_o     = read_copies_q;
  assign write_sets_o = write_sets_q & spare_sets_i;
  assign pair_o       = pair_q;
  assign data_o       = data_q;

  // writer tag
  writer_e tag_d;
  writer_e tag_q;
  logic    spare_reset;

  assign spare_reset = spare_clear_i || spare_change_i;

  always_comb begin
    tag_d = tag_q;
    if (write_taken) begin
      tag_d = (tag_q == WRITER_NONE || tag_q == tbl_req_i.writer) ? tbl_req_i.writer : WRITER_MIXED;
    end
    if (spare_reset) begin
      tag_d = WRITER_NONE;
    end
  end

  // read pipeline, shared by port reads and the verify pass
  logic                          read1_q;
  logic                          check1_q;
  logic                          first1_q;
  logic                          last1_q;
  copy_t                         copy1_q;
  logic  [         NUM_SETS-1:0] sets1_q;
  logic                          read2_q;
  logic                          check2_q;
  logic                          first2_q;
  logic                          last2_q;
  copy_t                         copy2_q;
  word_t [LANES_PER_CHANNEL-1:0] spare_word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read1_q  <= 1'b0;
      check1_q <= 1'b0;
      read2_q  <= 1'b0;
      check2_q <= 1'b0;
    end else begin
      read1_q  <= read_taken;
      check1_q <= reading_q;
      read2_q  <= read1_q;
      check2_q <= check1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    first1_q <= verify_pair_q == '0;
    last1_q  <= verify_pair_q == '1;
    copy1_q  <= tbl_req_i.copy;
    sets1_q  <= spare_sets_i;
    first2_q <= first1_q;
    last2_q  <= last1_q;
    copy2_q  <= copy1_q;
  end

  // the macros give the word in the second cycle, from the spare of the cycle before
  always_comb begin
    for (int unsigned k = 0; k < LANES_PER_CHANNEL; k++) begin
      spare_word[k] = '0;
      for (int unsigned s = 0; s < NUM_SETS; s++) begin
        spare_word[k] = spare_word[k]
            | (table_data_i[s*LANES_PER_CHANNEL+k] & {WORD_W{sets1_q[s]}});
      end
    end
  end

  assign tbl_rsp_o.valid = read2_q;
  assign tbl_rsp_o.data  = entry_pair_t'(spare_word[copy2_q]);

  // verify checks on one word of every copy
  entry_pair_t [LANES_PER_CHANNEL-1:0] spare_entry;
  logic                                word_parity;
  logic                                word_mismatch;
  logic                                word_fall;
  delta_t                              previous_q;

  always_comb begin
    for (int unsigned k = 0; k < LANES_PER_CHANNEL; k++) begin
      spare_entry[k] = entry_pair_t'(spare_word[k]);
    end
  end

  always_comb begin
    word_parity   = 1'b0;
    word_mismatch = 1'b0;
    for (int unsigned k = 0; k < LANES_PER_CHANNEL; k++) begin
      for (int unsigned h = 0; h < 2; h++) begin
        word_parity = word_parity ||
            (spare_entry[k][h].parity != entry_parity(spare_entry[k][h].delta));
      end
      word_mismatch = word_mismatch || (spare_word[k] != spare_word[0]);
    end
    word_fall = falls(spare_entry[0][0].delta, spare_entry[0][1].delta) ||
        (!first2_q && falls(previous_q, spare_entry[0][0].delta));
  end

  always_ff @(posedge clk_i) begin
    if (check2_q) begin
      previous_q <= spare_entry[0][1].delta;
    end
  end

  // verify pass
  logic    busy_d;
  logic    reading_d;
  pair_t   verify_pair_d;
  logic    finish;
  logic    parity_seen_d;
  logic    parity_seen_q;
  logic    mismatch_seen_d;
  logic    mismatch_seen_q;
  logic    fall_seen_d;
  logic    fall_seen_q;
  logic    done_d;
  logic    done_q;
  verify_e result_d;
  verify_e result_q;
  logic    verified_d;
  logic    verified_q;

  assign finish = check2_q && last2_q;

  always_comb begin
    busy_d          = busy_q;
    reading_d       = reading_q;
    verify_pair_d   = verify_pair_q;
    parity_seen_d   = parity_seen_q;
    mismatch_seen_d = mismatch_seen_q;
    fall_seen_d     = fall_seen_q;
    done_d          = 1'b0;
    result_d        = result_q;

    if (reading_q) begin
      verify_pair_d = verify_pair_q + 1'b1;
      reading_d     = verify_pair_q != '1;
    end

    if (check2_q) begin
      parity_seen_d   = parity_seen_q || word_parity;
      mismatch_seen_d = mismatch_seen_q || word_mismatch;
      fall_seen_d     = fall_seen_q || word_fall;
    end

    // a clear, a new spare set or a second writer during the pass shows in the tag at its end
    if (finish) begin
      busy_d = 1'b0;
      done_d = 1'b1;
      if (!single_writer(tag_d)) begin
        result_d = VERIFY_WRITER;
      end else if (parity_seen_d) begin
        result_d = VERIFY_PARITY;
      end else if (mismatch_seen_d) begin
        result_d = VERIFY_MISMATCH;
      end else if (fall_seen_d) begin
        result_d = VERIFY_MONOTONE;
      end else begin
        result_d = VERIFY_PASS;
      end
    end

    if (start) begin
      if (single_writer(tag_q)) begin
        busy_d          = 1'b1;
        reading_d       = 1'b1;
        verify_pair_d   = '0;
        parity_seen_d   = 1'b0;
        mismatch_seen_d = 1'b0;
        fall_seen_d     = 1'b0;
      end else begin
        done_d   = 1'b1;
        result_d = VERIFY_WRITER;
      end
    end

    verified_d = done_d ? (result_d == VERIFY_PASS) : verified_q;
    if (write_taken || spare_reset) begin
      verified_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q          <= 1'b0;
      reading_q       <= 1'b0;
      verify_pair_q   <= '0;
      parity_seen_q   <= 1'b0;
      mismatch_seen_q <= 1'b0;
      fall_seen_q     <= 1'b0;
      done_q          <= 1'b0;
      result_q        <= VERIFY_PASS;
      verified_q      <= 1'b0;
      tag_q           <= WRITER_NONE;
      refused_q       <= 1'b0;
    end else begin
      busy_q          <= busy_d;
      reading_q       <= reading_d;
      verify_pair_q   <= verify_pair_d;
      parity_seen_q   <= parity_seen_d;
      mismatch_seen_q <= mismatch_seen_d;
      fall_seen_q     <= fall_seen_d;
      done_q          <= done_d;
      result_q        <= result_d;
      verified_q      <= verified_d;
      tag_q           <= tag_d;
      refused_q       <= refused;
    end
  end

  assign spare_status_o.locked   = spare_lock_i;
  assign spare_status_o.busy     = busy_q;
  assign spare_status_o.tag      = tag_q;
  assign spare_status_o.verified = verified_q;
  assign spare_status_o.done     = done_q;
  assign spare_status_o.result   = result_q;

  // assertions
  logic write_request;

  assign write_request = request_taken && tbl_req_i.write;

  `SCO_ASSERT(write_unlocked, !(write_taken && spare_lock_i))
  `SCO_ASSERT(write_to_spare, (write_sets_q & ~spare_sets_i) == '0)
  `SCO_ASSERT(write_has_writer, !write_request || single_writer(tbl_req_i.writer))
  `SCO_ASSERT(pass_reads_alone, !(reading_q && request_taken))
  `SCO_ASSERT(pass_within_busy, !(reading_q || check1_q || check2_q) || busy_q)
  `SCO_ASSERT(verified_single_writer, !verified_q || single_writer(tag_q))
  `SCO_ASSERT_KNOWN(ready_known, tbl_ready_o)
  `SCO_ASSERT_KNOWN(rsp_valid_known, tbl_rsp_o.valid)
  `SCO_ASSERT_KNOWN(refused_known, tbl_refused_o)
  `SCO_ASSERT_KNOWN(status_known, {busy_q, tag_q, verified_q, done_q, result_q})

  `SCO_COVER(write_refused, refused)
  `SCO_COVER(clear_in_pass, busy_q && spare_clear_i)
  `SCO_COVER(pass_verified, done_q && result_q == VERIFY_PASS)
  `SCO_COVER(pass_parity, done_q && result_q == VERIFY_PARITY)
  `SCO_COVER(pass_mismatch, done_q && result_q == VERIFY_MISMATCH)
  `SCO_COVER(pass_monotone, done_q && result_q == VERIFY_MONOTONE)

endmodule
