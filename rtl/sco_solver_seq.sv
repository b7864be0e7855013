`include "sco_assert.svh"

module sco_solver_seq
  import sco_pkg::*;
  import sco_solver_pkg::*;
  import sco_solver_ucode_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            start_i,
    input  logic                            abort_i,
    input  logic                            table_start_i,
    input  logic                            table_abort_i,
    input  logic                            chunk_room_i,
    input  logic                            spare_lock_i,
    input  logic                            tbl_ready_i,
    input  logic                            tbl_full_i,
    input  logic                            tbl_write_x1_i,
    input  logic                            hist_write_x1_i,
    input  hist_ram_t                       hist_write_x1_ram_i,
    input  pair_t                           hist_write_x1_pair_i,
    input  logic                            hist_write_x2_i,
    input  logic                            macc_busy_i,
    input  logic       [  NUM_CHANNELS-1:0] included_i,
    input  logic       [  NUM_CHANNELS-1:0] set_p1_i,
    input  logic       [  NUM_CHANNELS-1:0] set_p2_i,
    input  logic       [  NUM_CHANNELS-1:0] set_p3_i,
    input  chan_t                           rotate_i,
    input  logic       [NUM_COEF_KINDS-1:0] held_i,
    input  logic                            cf_i,
    input  logic       [  NUM_COEF_KINDS:0] flags_pending_i,
    input  addr_t      [ HAZARD_STAGES-1:0] write_addr_i,
    input  logic       [ HAZARD_STAGES-1:0] write_pending_i,
    input  logic                            div_busy_i,
    input  logic                            sqrt_busy_i,
    input  logic                            snap_gnt_i,
    output stats_req_t                      snap_req_o,
    output hist_req_t                       hist_read_o,
    output logic                            verify_start_o,
    output logic                            issue_o,
    output logic                            enable_o,
    output logic                            pred_ok_o,
    output logic                            table_o,
    output pair_t                           pair_o,
    output ucode_t                          uop_o,
    output addr_t                           addr_d_o,
    output addr_t                           addr_a_o,
    output addr_t                           addr_b_o,
    output chan_t                           slot_o,
    output logic                            read_a_o,
    output logic                            read_b_o,
    output logic                            running_o,
    output logic                            table_running_o,
    output logic                            chunk_o
);

  localparam int unsigned LOOP_LAST = NUM_CHANNELS - 1;
  localparam int unsigned PAIR_LAST = NUM_PAIRS - 1;
  localparam int unsigned CHUNK_COUNT_W = $clog2(CHUNK_CYCLES + 1);

  if (TABLE_SEGMENT_CYCLES > CHUNK_CYCLES) begin : g_segment
    $error("table program yield points are further apart than a chunk");
  end

  // window context
  logic running_q;
  pc_t pc_q;
  pc_t loop_pc_q;
  chan_t count_q;

  // table context, held while the window program runs
  logic table_q;
  logic chunk_q;
  logic [CHUNK_COUNT_W-1:0] chunk_cycles_q;
  pc_t table_pc_q;
  pc_t table_loop_pc_q;
  pair_t pair_q;
  lmode_e lmode_q;

  logic in_table;
  ucode_t uop;

  assign in_table = !running_q && table_q && chunk_q;
  assign uop = ucode_fetch(in_table ? table_pc_q : pc_q);

  // slot of an operand
  function automatic chan_t slot_of(chan_t count, chan_t rotate, logic [SLOT_W-1:0] off, logic rot);
    return chan_t'(int'(count) + int'(off) + (rot ? int'(rotate) : 0));
  endfunction

  function automatic addr_t address_of(chan_t count, chan_t rotate, operand_t operand, logic rot);
    addr_t address;
    address = operand.addr;
    if (operand.idx) begin
      address[SLOT_W-1:0] = SLOT_W'(slot_of(count, rotate, operand.off, rot));
    end
    return address;
  endfunction

  // predicate and guard
  chan_t slot;
  logic  in_set;
  logic  guard;

  assign slot = slot_of(count_q, rotate_i, uop.pred_off, uop.rot);

  always_comb begin
    case (uop.pred)
      PRED_I:         in_set = included_i[slot];
      PRED_P1:        in_set = set_p1_i[slot];
      PRED_P2:        in_set = set_p2_i[slot];
      PRED_P3:        in_set = set_p3_i[slot];
      PRED_LANE:      in_set = uop.sel < SEL_W'(LANES_PER_CHANNEL);
      PRED_NOT_FIRST: in_set = pair_q != '0;
      PRED_NOT_LAST:  in_set = pair_q != pair_t'(PAIR_LAST);
      default:        in_set = 1'b1;
    endcase
  end

  always_comb begin
    case (uop.guard)
      GUARD_OFFSET:  guard = !held_i[KIND_OFFSET];
      GUARD_GAIN:    guard = !held_i[KIND_GAIN];
      GUARD_SKEW:    guard = !held_i[KIND_SKEW];
      GUARD_CF:      guard = cf_i;
      GUARD_NOT_CF:  guard = !cf_i;
      GUARD_CF_SKEW: guard = cf_i && !held_i[KIND_SKEW];
      default:       guard = 1'b1;
    endcase
  end

  // these take the predicate as an operand and always execute
  logic pred_operand;

  assign pred_operand = uop.op inside {OP_SMOOTH, OP_CSEL, OP_HRD};
  assign enable_o = (in_set || pred_operand) && guard;
  assign pred_ok_o = in_set;

  // operands in scratch
  addr_t addr_a;
  addr_t addr_b;
  logic  read_a;
  logic  read_b;

  assign addr_a = address_of(count_q, rotate_i, uop.a, uop.rot);
  assign addr_b = address_of(count_q, rotate_i, uop.b, uop.rot);
  assign read_a = (uop.asrc == ASRC_RAM) && (uop.op inside {OP_ADD, OP_SUB, OP_SUBMAX, OP_MAX,
      OP_MIN, OP_SHF, OP_SHR, OP_BITLEN, OP_MUL, OP_ACCSET, OP_ACCADD, OP_CMP, OP_DIV, OP_OUT,
      OP_PACK, OP_SMOOTH, OP_CSEL, OP_DIVS, OP_MACC, OP_HWR, OP_TWR, OP_HRD});
  assign read_b = (uop.bsrc == BSRC_RAM) && (uop.op inside {OP_ADD, OP_SUB, OP_SUBMAX, OP_MAX,
      OP_MIN, OP_MOV, OP_MUL, OP_CMP, OP_DIV, OP_SQRT, OP_PACK, OP_SMOOTH, OP_CSEL, OP_DIVS,
      OP_MACC, OP_TWR}
      || (uop.op inside {OP_SHF, OP_SHR} && uop.kbase inside {KBASE_B, KBASE_NEG_B}));

  // interlocks
  logic raw_hazard;
  logic guard_hazard;
  logic unit_hazard;
  logic snap_wait;
  logic port_hazard;
  logic yield_wait;
  logic stall;

  always_comb begin
    raw_hazard = 1'b0;
    for (int stage = 0; stage < HAZARD_STAGES; stage++) begin
      if (write_pending_i[stage] && ((read_a && write_addr_i[stage] == addr_a)
          || (read_b && write_addr_i[stage] == addr_b))) begin
        raw_hazard = 1'b1;
      end
    end
  end

  // a guard waits for a compare in flight on its own flag
  always_comb begin
    case (uop.guard)
      GUARD_OFFSET: guard_hazard = flags_pending_i[KIND_OFFSET];
      GUARD_GAIN: guard_hazard = flags_pending_i[KIND_GAIN];
      GUARD_SKEW: guard_hazard = flags_pending_i[KIND_SKEW];
      GUARD_CF, GUARD_NOT_CF: guard_hazard = flags_pending_i[NUM_COEF_KINDS];
      GUARD_CF_SKEW: guard_hazard = flags_pending_i[NUM_COEF_KINDS] || flags_pending_i[KIND_SKEW];
      default: guard_hazard = 1'b0;
    endcase
  end

  assign unit_hazard = enable_o && (((uop.op inside {OP_DIV, OP_DIVS} || uop.bsrc == BSRC_DIV)
      && div_busy_i) || ((uop.op == OP_SQRT || uop.bsrc == BSRC_SQRT) && sqrt_busy_i)
      || (uop.bsrc == BSRC_MACC && macc_busy_i));
  assign snap_wait = enable_o && (uop.op == OP_SNAP) && !snap_gnt_i;

  // the histogram port takes a write from x2, and a read must follow every earlier write
  always_comb begin
    port_hazard = 1'b0;
    case (uop.op)
      OP_HRD: begin
        port_hazard = hist_write_x2_i || (hist_write_x1_i
            && hist_write_x1_ram_i == hist_read_o.ram && hist_write_x1_pair_i == pair_q);
      end
      OP_TWR: port_hazard = tbl_write_x1_i || tbl_full_i || spare_lock_i;
      OP_VSTART: port_hazard = tbl_write_x1_i || tbl_full_i || spare_lock_i || !tbl_ready_i;
      default: ;
    endcase
  end

  // a yield point that would let the chunk run past its length ends the chunk
  logic chunk_spent;

  assign chunk_spent = int'(chunk_cycles_q) + TABLE_SEGMENT_CYCLES > CHUNK_CYCLES;
  assign yield_wait = in_table && uop.yield_point && chunk_spent && !chunk_room_i;
  assign stall = raw_hazard || guard_hazard || unit_hazard || snap_wait
      || (in_table && port_hazard) || yield_wait;

  assign issue_o = in_table ? !table_abort_i && !stall : running_q && !abort_i && !stall;

  // snapshot reads
  always_comb begin
    snap_req_o = '0;
    snap_req_o.valid = running_q && !abort_i && (uop.op == OP_SNAP) && enable_o && !raw_hazard
        && !guard_hazard;
    snap_req_o.snap = uop.snap;
    snap_req_o.slot = slot;
    snap_req_o.stat = uop.stat;
  end

  // histogram reads of the table program
  always_comb begin
    hist_read_o = '0;
    hist_read_o.valid = in_table && issue_o && uop.op == OP_HRD && in_set;
    hist_read_o.ram = (uop.sel == SEL_W'(SEL_ENSEMBLE)) ? hist_ram_t'(LANES_PER_CHANNEL)
        : hist_ram_t'(uop.sel);
    hist_read_o.pair = pair_q;
  end

  assign verify_start_o = in_table && issue_o && uop.op == OP_VSTART;

  // table context and chunks
  logic table_issue;

  assign table_issue = in_table && issue_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_q         <= 1'b0;
      chunk_q         <= 1'b0;
      chunk_cycles_q  <= '0;
      table_pc_q      <= '0;
      table_loop_pc_q <= '0;
      pair_q          <= '0;
      lmode_q         <= LMODE_UP;
    end else if (table_abort_i) begin
      table_q <= 1'b0;
      chunk_q <= 1'b0;
    end else if (table_start_i) begin
      table_q        <= 1'b1;
      chunk_q        <= 1'b0;
      chunk_cycles_q <= '0;
      table_pc_q     <= pc_t'(TABLE_PC);
      pair_q         <= '0;
    end else begin
      if (!chunk_q) begin
        if (table_q && !running_q && chunk_room_i) begin
          chunk_q        <= 1'b1;
          chunk_cycles_q <= '0;
        end
      end else if (in_table && uop.yield_point && chunk_spent) begin
        chunk_q        <= chunk_room_i;
        chunk_cycles_q <= '0;
      end else if (chunk_cycles_q != CHUNK_COUNT_W'(CHUNK_CYCLES)) begin
        chunk_cycles_q <= chunk_cycles_q + 1'b1;
      end
      if (table_issue) begin
        if (uop.op == OP_END) begin
          table_q <= 1'b0;
          chunk_q <= 1'b0;
        end else if (uop.op == OP_LOOP) begin
          table_loop_pc_q <= table_pc_q + 1'b1;
          lmode_q         <= uop.lmode;
          pair_q          <= (uop.lmode == LMODE_DOWN) ? pair_t'(PAIR_LAST) : '0;
          table_pc_q      <= table_pc_q + 1'b1;
        end else if (uop.loop_end && lmode_q == LMODE_UP && pair_q != pair_t'(PAIR_LAST)) begin
          pair_q     <= pair_q + 1'b1;
          table_pc_q <= table_loop_pc_q;
        end else if (uop.loop_end && lmode_q == LMODE_DOWN && pair_q != '0) begin
          pair_q     <= pair_q - 1'b1;
          table_pc_q <= table_loop_pc_q;
        end else begin
          table_pc_q <= table_pc_q + 1'b1;
        end
      end
    end
  end

  // program counter and slot loop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      pc_q      <= '0;
      loop_pc_q <= '0;
      count_q   <= '0;
    end else if (abort_i) begin
      running_q <= 1'b0;
      pc_q      <= '0;
      count_q   <= '0;
    end else if (start_i) begin
      running_q <= 1'b1;
      pc_q      <= '0;
      count_q   <= '0;
    end else if (issue_o && !in_table) begin
      if (uop.op == OP_END) begin
        running_q <= 1'b0;
        pc_q      <= '0;
      end else if (uop.op == OP_LOOP) begin
        loop_pc_q <= pc_q + 1'b1;
        count_q   <= '0;
        pc_q      <= pc_q + 1'b1;
      end else if (uop.loop_end && count_q != chan_t'(LOOP_LAST)) begin
        count_q <= count_q + 1'b1;
        pc_q    <= loop_pc_q;
      end else begin
        if (uop.loop_end) begin
          count_q <= '0;
        end
        pc_q <= pc_q + 1'b1;
      end
    end
  end

  assign uop_o = uop;
  assign addr_d_o = address_of(count_q, rotate_i, uop.d, uop.rot);
  assign addr_a_o = addr_a;
  assign addr_b_o = addr_b;
  assign slot_o = slot;
  assign read_a_o = read_a;
  assign read_b_o = read_b;
  assign running_o = running_q;
  assign table_running_o = table_q;
  assign chunk_o = chunk_q;
  assign table_o = in_table;
  assign pair_o = pair_q;

  `SCO_ASSERT(seq_pc_in_rom, running_q |-> pc_q < pc_t'(UCODE_LEN))
  // an abort may withdraw a request that waits
  `SCO_ASSERT(seq_snap_held,
              snap_req_o.valid && !snap_gnt_i && !abort_i |=> abort_i || snap_req_o.valid && $stable
              (snap_req_o))
  `SCO_ASSERT_KNOWN(seq_issue_known, issue_o)
  `SCO_ASSERT(seq_table_pc_in_rom,
              table_q |-> table_pc_q >= pc_t'(TABLE_PC) && table_pc_q < pc_t'(UCODE_LEN))
  `SCO_ASSERT(seq_chunk_length,
              chunk_q && !spare_lock_i |-> chunk_cycles_q <= CHUNK_COUNT_W'(CHUNK_CYCLES))

`ifndef SYNTHESIS
  // skew ring closed across one excluded slot
  logic double_link;

  assign double_link = uop.guard == GUARD_CF_SKEW && uop.op == OP_MOV && uop.bsrc == BSRC_SQRT;

  `SCO_COVER(seq_double_link, !in_table && issue_o && enable_o && double_link)
`endif

endmodule
