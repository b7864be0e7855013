`include "sco_assert.svh"

module sco_solver_exec
  import sco_pkg::*;
  import sco_solver_pkg::*;
  import sco_solver_ucode_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            start_i,
    input  logic                            abort_i,
    input  logic                            table_abort_i,
    input  logic                            issue_i,
    input  logic                            enable_i,
    input  logic                            pred_ok_i,
    input  logic                            table_i,
    input  pair_t                           pair_i,
    input  ucode_t                          uop_i,
    input  addr_t                           addr_d_i,
    input  addr_t                           addr_a_i,
    input  addr_t                           addr_b_i,
    input  chan_t                           slot_i,
    input  logic                            read_a_i,
    input  logic                            read_b_i,
    input  word_t      [  NUM_CHANNELS-1:0] gain_i,
    input  word_t      [    HW_SOURCES-1:0] hw_i,
    input  logic       [               4:0] lg_i,
    input  logic       [               2:0] smooth_i,
    input  logic       [               4:0] weight_shift_i,
    input  word_t                           exc_min_i,
    input  word_t                           ens_min_i,
    input  stats_rsp_t                      snap_rsp_i,
    input  hist_rsp_t                       hist_rsp_i,
    output logic       [NUM_COEF_KINDS-1:0] held_o,
    output logic                            cf_o,
    output logic       [  NUM_COEF_KINDS:0] flags_pending_o,
    output addr_t      [ HAZARD_STAGES-1:0] write_addr_o,
    output logic       [ HAZARD_STAGES-1:0] write_pending_o,
    output logic                            div_busy_o,
    output logic                            sqrt_busy_o,
    output logic                            macc_busy_o,
    output hist_req_t                       hist_write_o,
    output logic                            hist_write_x1_o,
    output hist_ram_t                       hist_write_x1_ram_o,
    output pair_t                           hist_write_x1_pair_o,
    output logic                            tbl_push_o,
    output pair_t                           tbl_push_pair_o,
    output entry_t     [               1:0] tbl_push_data_o,
    output logic                            tbl_write_x1_o,
    output logic                            out_valid_o,
    output kind_e                           out_kind_o,
    output chan_t                           out_slot_o,
    output resid_t                          out_value_o,
    output logic                            end_o,
    output logic                            fault_o,
    output logic                            table_fault_o
);

  localparam int unsigned SUM_W = WORD_W + 1;
  localparam int unsigned K_W = 10;
  localparam int unsigned WIDE_W = 2 * WORD_W;
  localparam int unsigned LOG_CHANNELS = $clog2(NUM_CHANNELS);

  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [K_W-1:0] shift_t;
  typedef logic signed [WIDE_W-1:0] wide_t;

  // stage state
  typedef struct packed {
    logic   valid;
    op_e    op;
    logic   write;
    addr_t  dest;
    chan_t  slot;
    cond_e  cond;
    logic   cmp_abs;
    logic [NUM_COEF_KINDS-1:0] kinds;
    logic   to_cf;
    logic   cf_and;
    logic   table_op;
    logic   pred_ok;
    pair_t  pair;
    logic [SEL_W-1:0] sel;
  } stage_t;

  stage_t x1_q;
  stage_t x2_q;
  stage_t x3_q;
  stage_t wb_q;

  function automatic logic writes(op_e op);
    return op inside {OP_ADD, OP_SUB, OP_SUBMAX, OP_MAX, OP_MIN, OP_SHF, OP_SHR, OP_BITLEN, OP_MOV,
                      OP_MUL, OP_SNAP, OP_PACK, OP_SMOOTH, OP_CSEL, OP_HRD};
  endfunction

  function automatic hist_ram_t ram_of(logic [SEL_W-1:0] sel);
    return (sel == SEL_W'(SEL_ENSEMBLE)) ? hist_ram_t'(LANES_PER_CHANNEL) : hist_ram_t'(sel);
  endfunction

  // issue into x1
  stage_t x1_d;
  ucode_t uop_q;

  always_comb begin
    x1_d          = '0;
    x1_d.valid    = issue_i && enable_i && (uop_i.op != OP_NOP) && (uop_i.op != OP_LOOP);
    x1_d.op       = uop_i.op;
    x1_d.write    = x1_d.valid && writes(uop_i.op);
    x1_d.dest     = addr_d_i;
    x1_d.slot     = slot_i;
    x1_d.cond     = uop_i.cond;
    x1_d.cmp_abs  = uop_i.cmp_abs;
    x1_d.kinds    = uop_i.kinds;
    x1_d.to_cf    = uop_i.to_cf;
    x1_d.cf_and   = uop_i.cf_and;
    x1_d.table_op = table_i;
    x1_d.pred_ok  = pred_ok_i;
    x1_d.pair     = pair_i;
    x1_d.sel      = uop_i.sel;
  end

  function automatic stage_t flush_table(stage_t stage, logic flush);
    stage_t kept;
    kept = stage;
    if (flush && stage.table_op) begin
      kept.valid = 1'b0;
      kept.write = 1'b0;
    end
    return kept;
  endfunction

  stage_t x3_next;
  stage_t wb_next;

  assign x3_next = abort_i ? '0 : flush_table(x2_q, table_abort_i);
  assign wb_next = abort_i ? '0 : flush_table(x3_q, table_abort_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x1_q  <= '0;
      x2_q  <= '0;
      x3_q  <= '0;
      wb_q  <= '0;
      uop_q <= '0;
    end else if (abort_i) begin
      x1_q <= '0;
      x2_q <= '0;
      x3_q <= '0;
      wb_q <= '0;
    end else begin
      x1_q <= flush_table(x1_d, table_abort_i);
      x2_q <= flush_table(x1_q, table_abort_i);
      x3_q <= x3_next;
      wb_q <= wb_next;
      if (issue_i) begin
        uop_q <= uop_i;
      end
    end
  end

  // scratch, two copies for two read ports
  word_t ram_a;
  word_t ram_b;
  word_t write_data;

  sco_ram_1r1w #(
      .DEPTH(SCRATCH_DEPTH),
      .WIDTH(WORD_W)
  ) u_scratch_a (
      .clk_i  (clk_i),
      .re_i   (issue_i && read_a_i),
      .raddr_i(addr_a_i),
      .rdata_o(ram_a),
      .we_i   (wb_q.write),
      .waddr_i(wb_q.dest),
      .wdata_i(write_data)
  );

  sco_ram_1r1w #(
      .DEPTH(SCRATCH_DEPTH),
      .WIDTH(WORD_W)
  ) u_scratch_b (
      .clk_i  (clk_i),
      .re_i   (issue_i && read_b_i),
      .raddr_i(addr_b_i),
      .rdata_o(ram_b),
      .we_i   (wb_q.write),
      .waddr_i(wb_q.dest),
      .wdata_i(write_data)
  );

  // forwarding of results not yet read back from scratch
  addr_t addr_a_q;
  addr_t addr_b_q;
  logic  last_write_q;
  addr_t last_addr_q;
  word_t last_data_q;
  word_t x3_result_q;
  word_t wb_result_q;
  word_t product;

  // The forwarding selects are compared one cycle ahead, on the next state of the stages and
  // read addresses, so the destination compares never sit in front of the x1 adder.
  typedef struct packed {
    logic x3;
    logic product;
    logic result;
    logic last;
  } forward_t;

  logic     x3_forwards;
  addr_t    addr_a_next;
  addr_t    addr_b_next;
  addr_t    last_addr_next;
  forward_t forward_a_d;
  forward_t forward_b_d;
  forward_t forward_a_q;
  forward_t forward_b_q;

  // a product is forwarded from write back only
  function automatic forward_t forward_of(logic x3_write, addr_t x3_dest, logic wb_write,
                                          logic wb_product, addr_t wb_dest, logic last_write,
                                          addr_t last_addr, addr_t addr);
    forward_t hit;
    hit.x3      = x3_write && x3_dest == addr;
    hit.product = wb_write && wb_product && wb_dest == addr;
    hit.result  = wb_write && !wb_product && wb_dest == addr;
    hit.last    = last_write && last_addr == addr;
    return hit;
  endfunction

  always_comb begin
    addr_a_next    = issue_i ? addr_a_i : addr_a_q;
    addr_b_next    = issue_i ? addr_b_i : addr_b_q;
    last_addr_next = wb_q.write ? wb_q.dest : last_addr_q;
    x3_forwards    = x3_next.write && x3_next.op != OP_MUL;
    forward_a_d    = forward_of(x3_forwards, x3_next.dest, wb_next.write, wb_next.op == OP_MUL,
                                wb_next.dest, wb_q.write, last_addr_next, addr_a_next);
    forward_b_d    = forward_of(x3_forwards, x3_next.dest, wb_next.write, wb_next.op == OP_MUL,
                                wb_next.dest, wb_q.write, last_addr_next, addr_b_next);
  end

  // the write back select, decoded a cycle ahead
  logic wb_product_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_a_q  <= '0;
      forward_b_q  <= '0;
      wb_product_q <= 1'b0;
    end else begin
      forward_a_q  <= forward_a_d;
      forward_b_q  <= forward_b_d;
      wb_product_q <= wb_next.op == OP_MUL;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_a_q     <= '0;
      addr_b_q     <= '0;
      last_write_q <= 1'b0;
      last_addr_q  <= '0;
      last_data_q  <= '0;
    end else begin
      last_write_q <= wb_q.write;
      if (wb_q.write) begin
        last_addr_q <= wb_q.dest;
        last_data_q <= write_data;
      end
      if (issue_i) begin
        addr_a_q <= addr_a_i;
        addr_b_q <= addr_b_i;
      end
    end
  end

  word_t read_a;
  word_t read_b;

  always_comb begin
    read_a = ram_a;
    if (forward_a_q.x3) begin
      read_a = x3_result_q;
    end else if (forward_a_q.product) begin
      read_a = product;
    end else if (forward_a_q.result) begin
      read_a = wb_result_q;
    end else if (forward_a_q.last) begin
      read_a = last_data_q;
    end
  end

  always_comb begin
    read_b = ram_b;
    if (forward_b_q.x3) begin
      read_b = x3_result_q;
    end else if (forward_b_q.product) begin
      read_b = product;
    end else if (forward_b_q.result) begin
      read_b = wb_result_q;
    end else if (forward_b_q.last) begin
      read_b = last_data_q;
    end
  end

  // x1 operands
  word_t acc_q;
  word_t div_quotient;
  word_t sqrt_root;
  word_t konst;
  word_t hw_value;
  word_t opa;
  word_t opb;
  word_t [MACC_COUNT-1:0] macc_q;
  word_t code_x;

  assign konst  = UCODE_CONST[uop_q.konst];

  // x of the even code of the pair, code minus half scale
  assign code_x = word_t'({x1_q.pair, 1'b0}) - word_t'(NUM_PAIRS);

  always_comb begin
    case (uop_q.hw)
      HW_GAIN:    hw_value = gain_i[x1_q.slot];
      HW_X_EVEN:  hw_value = code_x;
      HW_X_ODD:   hw_value = code_x + 1'b1;
      HW_EXC_MIN: hw_value = exc_min_i;
      HW_ENS_MIN: hw_value = ens_min_i;
      default:    hw_value = hw_i[uop_q.hw];
    endcase
  end

  function automatic word_t field_of(word_t value, field_e field);
    case (field)
      FIELD_LOW:  return word_t'(value[31:0]);
      FIELD_HIGH: return word_t'(value[63:32]);
      FIELD_LOWS: return word_t'($signed(value[31:0]));
      default:    return value;
    endcase
  endfunction

  always_comb begin
    case (uop_q.asrc)
      ASRC_CONST: opa = konst;
      ASRC_ACC:   opa = acc_q;
      default:    opa = uop_q.a_double ? (read_a <<< 1) : field_of(read_a, uop_q.afield);
    endcase
    case (uop_q.bsrc)
      BSRC_CONST: opb = konst;
      BSRC_HW:    opb = hw_value;
      BSRC_ACC:   opb = acc_q;
      BSRC_DIV:   opb = div_quotient;
      BSRC_SQRT:  opb = sqrt_root;
      BSRC_MACC:  opb = macc_q[uop_q.sel[$clog2(MACC_COUNT)-1:0]];
      default:    opb = field_of(read_b, uop_q.bfield);
    endcase
  end

  // shift amount
  shift_t shift;

  // shift bases of the table program
  shift_t job_shift;

  always_comb begin
    case (uop_q.kbase)
      KBASE_NEG_SMOOTH: job_shift = shift_t'(smooth_i);
      KBASE_NEG_WEIGHT: job_shift = shift_t'(weight_shift_i);
      default:          job_shift = '0;
    endcase
  end

  always_comb begin
    shift = shift_t'(uop_q.kimm);
    case (uop_q.kbase)
      KBASE_NEG_LG:   shift = shift - shift_t'(lg_i);
      KBASE_NEG_N:    shift = shift - shift_t'(CODE_WIDTH);
      KBASE_NEG_2N:   shift = shift - shift_t'(2 * CODE_WIDTH);
      KBASE_NEG_LOGM: shift = shift - shift_t'(LOG_CHANNELS);
      KBASE_B:        shift = shift + shift_t'($signed(opb[K_W-2:0]));
      KBASE_NEG_B:    shift = shift - shift_t'($signed(opb[K_W-2:0]));
      default:        shift = shift - job_shift;
    endcase
  end

  // x1 adder
  sum_t sum;
  sum_t sum_abs;
  sum_t round;

  always_comb begin
    round = '0;
    if ((uop_q.op == OP_SHR || uop_q.op == OP_SMOOTH) && shift < 0) begin
      round = sum_t'(1) <<< (-shift - 1);
    end
  end

  always_comb begin
    case (x1_q.op)
      OP_ADD:  sum = sum_t'(opa) + sum_t'(opb);
      OP_SHR:  sum = sum_t'(opa) + round;
      OP_SHF:  sum = sum_t'(opa);
      default: sum = sum_t'(opa) - sum_t'(opb) + round;
    endcase
  end

  assign sum_abs = sum_t'(opa) + sum_t'(opb);

  // accumulator
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q <= '0;
    end else if (x1_q.valid && x1_q.op == OP_ACCSET) begin
      acc_q <= opa;
    end else if (x1_q.valid && x1_q.op == OP_ACCADD) begin
      acc_q <= opa + acc_q;
    end
  end

  logic acc_overflow;
  sum_t acc_sum;

  assign acc_sum = sum_t'(opa) + sum_t'(acc_q);
  assign acc_overflow = x1_q.valid && x1_q.op == OP_ACCADD && (acc_sum[SUM_W-1] != acc_sum[SUM_W-2]);

  // divider and square root start from x1
  logic div_start;
  logic div_busy;
  logic div_fault;
  logic sqrt_start;
  logic sqrt_busy;
  logic sqrt_fault;
  logic div_table_q;

  // a table abort stops a divide of the table program only
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      div_table_q <= 1'b0;
    end else if (div_start) begin
      div_table_q <= x1_q.table_op;
    end
  end

  assign div_start  = x1_q.valid && (x1_q.op == OP_DIV || x1_q.op == OP_DIVS);
  assign sqrt_start = x1_q.valid && x1_q.op == OP_SQRT;

  sco_solver_div u_div (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .abort_i   (abort_i || (table_abort_i && div_table_q)),
      .start_i   (div_start),
      .saturate_i(x1_q.op == OP_DIVS),
      .dividend_i(opa),
      .divisor_i (opb),
      .width_i   (uop_q.width),
      .busy_o    (div_busy),
      .fault_o   (div_fault),
      .quotient_o(div_quotient)
  );

  sco_solver_sqrt u_sqrt (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .abort_i  (abort_i),
      .start_i  (sqrt_start),
      .operand_i(opb),
      .width_i  (uop_q.width),
      .busy_o   (sqrt_busy),
      .fault_o  (sqrt_fault),
      .root_o   (sqrt_root)
  );

  // x1 to x2
  sum_t sum_q;
  sum_t sum_abs_q;
  word_t opa_q;
  word_t opb_q;
  shift_t shift_q;
  logic x1_fault_q;
  logic and_nonzero_q;
  logic [UNIT_WIDTH_W-1:0] width_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q         <= '0;
      sum_abs_q     <= '0;
      opa_q         <= '0;
      opb_q         <= '0;
      shift_q       <= '0;
      x1_fault_q    <= 1'b0;
      and_nonzero_q <= 1'b0;
      width_q       <= '0;
    end else begin
      x1_fault_q <= !abort_i && (div_fault || sqrt_fault || acc_overflow);
      if (x1_q.valid) begin
        sum_q         <= sum;
        sum_abs_q     <= sum_abs;
        opa_q         <= opa;
        opb_q         <= opb;
        shift_q       <= shift;
        and_nonzero_q <= (opa & opb) != '0;
        width_q       <= uop_q.width;
      end
    end
  end

  // x2 result
  function automatic logic fits_word(sum_t value);
    return value[SUM_W-1] == value[SUM_W-2];
  endfunction

  function automatic word_t bitlen(word_t value);
    int unsigned length;
    length = 0;
    for (int unsigned bit_index = 0; bit_index < WORD_W; bit_index++) begin
      if (value[bit_index]) begin
        length = bit_index + 1;
      end
    end
    return word_t'(length);
  endfunction

  wide_t shifted;
  logic  shift_overflow;

  always_comb begin
    if (shift_q >= 0) begin
      shifted = wide_t'(sum_q) <<< shift_q;
    end else begin
      shifted = wide_t'(sum_q) >>> (-shift_q);
    end
    shift_overflow = shifted != wide_t'($signed(shifted[WORD_W-1:0]));
  end

  // signed saturation to width_q bits
  function automatic word_t saturate(wide_t value, logic [UNIT_WIDTH_W-1:0] width);
    wide_t high;
    wide_t low;
    high = (wide_t'(1) <<< (width - 1)) - 1;
    low  = -(wide_t'(1) <<< (width - 1));
    if (value > high) return word_t'(high);
    if (value < low) return word_t'(low);
    return word_t'(value);
  endfunction

  word_t result;
  logic  x2_fault;
  logic  condition;

  always_comb begin
    result   = '0;
    x2_fault = 1'b0;
    case (x2_q.op)
      OP_ADD, OP_SUB: begin
        result   = word_t'(sum_q);
        x2_fault = !fits_word(sum_q);
      end
      OP_SUBMAX: begin
        result   = sum_q[SUM_W-1] ? '0 : word_t'(sum_q);
        x2_fault = !fits_word(sum_q);
      end
      OP_MAX:  result = sum_q[SUM_W-1] ? opb_q : opa_q;
      OP_MIN:  result = sum_q[SUM_W-1] ? opa_q : opb_q;
      OP_SHF, OP_SHR: begin
        if (x2_q.op == OP_SHR && width_q != '0) begin
          result = saturate(shifted, width_q);
        end else begin
          result   = word_t'(shifted);
          x2_fault = shift_overflow;
        end
      end
      OP_SMOOTH: result = x2_q.pred_ok ? opb_q + word_t'(shifted) : opa_q;
      OP_PACK:   result = word_t'({opa_q[WORD_W-33:0], opb_q[31:0]});
      OP_CSEL:   result = (x2_q.pred_ok && !opb_q[WORD_W-1]) ? opa_q : '0;
      OP_HRD:    result = opa_q + (x2_q.pred_ok ? word_t'(hist_rsp_i.rdata) : '0);
      OP_BITLEN: begin
        result   = bitlen(opa_q);
        x2_fault = opa_q[WORD_W-1];
      end
      OP_MOV:  result = opb_q;
      OP_SNAP: result = word_t'(snap_rsp_i.data);
      OP_OUT:  x2_fault = opa_q != word_t'($signed(opa_q[RESID_W-1:0]));
      default: ;
    endcase
  end

  always_comb begin
    case (x2_q.cond)
      COND_LE:    condition = !(sum_q > 0);
      COND_ANDNZ: condition = and_nonzero_q;
      default:    condition = (sum_q > 0) || (x2_q.cmp_abs && sum_abs_q < 0);
    endcase
  end

  // gating flags
  logic [NUM_COEF_KINDS-1:0] held_q;
  logic cf_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      cf_q   <= 1'b0;
    end else if (start_i) begin
      held_q <= '0;
      cf_q   <= 1'b0;
    end else if (x2_q.valid && x2_q.op == OP_CMP) begin
      if (x2_q.to_cf) begin
        cf_q <= condition && (cf_q || !x2_q.cf_and);
      end else if (condition) begin
        held_q <= held_q | x2_q.kinds;
      end
    end
  end

  // x2 to write back
  logic  x2_fault_q;
  logic  mul_fault;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x3_result_q <= '0;
      wb_result_q <= '0;
      x2_fault_q  <= 1'b0;
    end else begin
      x2_fault_q <= !abort_i && x2_q.valid && x2_fault;
      if (x2_q.valid) begin
        x3_result_q <= result;
      end
      if (x3_q.valid) begin
        wb_result_q <= x3_result_q;
      end
    end
  end

  sco_solver_mul u_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (x2_q.valid && (x2_q.op == OP_MUL || x2_q.op == OP_MACC)),
      .a_i      (opa_q),
      .b_i      (opb_q),
      .product_o(product),
      .fault_o  (mul_fault)
  );

  assign write_data = wb_product_q ? product : wb_result_q;

  // accumulators of the table program, added after the product stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      macc_q <= '0;
    end else if (wb_q.valid && wb_q.op == OP_MCLR) begin
      macc_q <= '0;
    end else if (wb_q.valid && wb_q.op == OP_MACC) begin
      macc_q[wb_q.sel[$clog2(MACC_COUNT)-1:0]] <= macc_q[wb_q.sel[$clog2(MACC_COUNT)-1:0]] +
          product;
    end
  end

  function automatic logic is_macc(stage_t stage);
    return stage.valid && (stage.op == OP_MACC || stage.op == OP_MCLR);
  endfunction

  assign macc_busy_o = is_macc(x1_q) || is_macc(x2_q) || is_macc(x3_q) || is_macc(wb_q);

  // histogram writes leave from x2, after the reads issued before them
  hist_req_t hist_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_write_q <= '0;
    end else begin
      hist_write_q.valid <= x1_q.valid && x1_q.op == OP_HWR && !table_abort_i;
      hist_write_q.write <= 1'b1;
      hist_write_q.ram   <= ram_of(x1_q.sel);
      hist_write_q.pair  <= x1_q.pair;
      hist_write_q.wdata <= opa[HIST_WORD_W-1:0];
    end
  end

  assign hist_write_o = hist_write_q;
  assign hist_write_x1_o = x1_q.valid && x1_q.op == OP_HWR;
  assign hist_write_x1_ram_o = ram_of(x1_q.sel);
  assign hist_write_x1_pair_o = x1_q.pair;

  // spare writes, both entries of a pair with their parity
  delta_t delta_even;
  delta_t delta_odd;

  assign delta_even = delta_t'(opa[DELTA_W-1:0]);
  assign delta_odd = delta_t'(opb[DELTA_W-1:0]);
  assign tbl_push_o = x1_q.valid && x1_q.op == OP_TWR && !table_abort_i;
  assign tbl_push_pair_o = x1_q.pair;
  assign tbl_push_data_o[0] = '{parity: entry_parity(delta_even), delta: delta_even};
  assign tbl_push_data_o[1] = '{parity: entry_parity(delta_odd), delta: delta_odd};
  assign tbl_write_x1_o = x1_q.valid && x1_q.op == OP_TWR;
  // status to the sequencer
  assign held_o = held_q;
  assign cf_o = cf_q;
  function automatic logic [NUM_COEF_KINDS:0] flags_of(stage_t stage);
    if (!stage.valid || stage.op != OP_CMP) begin
      return '0;
    end
    return stage.to_cf ? {1'b1, NUM_COEF_KINDS'(0)} : {1'b0, stage.kinds};
  endfunction

  assign flags_pending_o = flags_of(x1_q) | flags_of(x2_q);
  assign write_addr_o = {x2_q.dest, x1_q.dest};
  assign write_pending_o = {x2_q.write && x2_q.op == OP_MUL, x1_q.write};
  assign div_busy_o = div_busy || div_start;
  assign sqrt_busy_o = sqrt_busy || sqrt_start;

  // residual writes
  assign out_valid_o = x2_q.valid && x2_q.op == OP_OUT && !x2_fault;
  assign out_kind_o = x2_q.kinds[KIND_SKEW] ? KIND_SKEW : (x2_q.kinds[KIND_GAIN] ? KIND_GAIN : KIND_OFFSET);
  assign out_slot_o = x2_q.slot;
  assign out_value_o = resid_t'(opa_q);

  // faults of table instructions are kept apart from the window program
  assign end_o = wb_q.valid && wb_q.op == OP_END && !wb_q.table_op;
  assign fault_o = (x1_fault_q && !x2_q.table_op) || (x2_fault_q && !x3_q.table_op)
      || (mul_fault && !wb_q.table_op);
  assign table_fault_o = (x1_fault_q && x2_q.table_op) || (x2_fault_q && x3_q.table_op)
      || (mul_fault && wb_q.table_op);

  `SCO_ASSERT(exec_snap_response, x2_q.valid && x2_q.op == OP_SNAP |-> snap_rsp_i.valid)
  `SCO_ASSERT(exec_hist_response,
              x2_q.valid && x2_q.op == OP_HRD && x2_q.pred_ok |-> hist_rsp_i.valid)
  `SCO_ASSERT(exec_one_cmp_kind, x2_q.valid && x2_q.op == OP_OUT |-> $onehot(x2_q.kinds))
  `SCO_ASSERT_KNOWN(exec_write_known, wb_q.write)

  logic x3_forwards_q;

  assign x3_forwards_q = x3_q.write && x3_q.op != OP_MUL;

  `SCO_ASSERT(exec_forward_a, forward_a_q == forward_of(x3_forwards_q, x3_q.dest, wb_q.write,
                                                       wb_product_q, wb_q.dest, last_write_q,
                                                       last_addr_q, addr_a_q))
  `SCO_ASSERT(exec_forward_b, forward_b_q == forward_of(x3_forwards_q, x3_q.dest, wb_q.write,
                                                       wb_product_q, wb_q.dest, last_write_q,
                                                       last_addr_q, addr_b_q))
  `SCO_ASSERT(exec_product_select, wb_product_q == (wb_q.op == OP_MUL))

endmodule
