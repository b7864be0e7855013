`include "sco_assert.svh"

module sco_regs_config
  import sco_pkg::*;
  import sco_regs_pkg::*;
#(
    localparam int unsigned INDEX_W = $clog2(NUM_CFG)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic     [INDEX_W-1:0] index_i,
    input  data_t                  wdata_i,
    input  logic                   write_i,
    output data_t                  rdata_o,
    output logic                   legal_o,
    output cal_cfg_t               cfg_o
);

  // field widths in the order of cal_cfg_t, which is the order of the register map
  localparam int unsigned CFG_W = $bits(cal_cfg_t);
  localparam int unsigned FIELD_W[NUM_CFG] = '{
      4,
      5,
      12,
      16,
      16,
      16,
      16,
      15,
      15,
      16,
      16,
      16,
      8,
      8,
      16,
      10,
      5,
      16,
      16,
      4,
      4,
      16,
      4,
      4,
      5,
      16,
      16,
      3,
      15,
      5,
      4,
      3,
      15,
      15,
      15
  };
  localparam int unsigned INDEX_WINDOW_LOG2 = 1;
  localparam int unsigned INDEX_FAULT_ROLLBACKS = 22;
  localparam int unsigned INDEX_FAULT_BOUNDS = 23;
  localparam int unsigned INDEX_RUN_LOG2 = 24;
  localparam int unsigned INDEX_SMOOTH_SHIFT = 27;
  localparam int unsigned RUN_LOG2_MIN = CODE_WIDTH + 4;
  localparam int unsigned RUN_LOG2_MAX = 22;

  function automatic int unsigned field_lsb(int unsigned index);
    int unsigned lsb = 0;
    for (int unsigned field = index + 1; field < NUM_CFG; field++) begin
      lsb += FIELD_W[field];
    end
    return lsb;
  endfunction

  function automatic logic [CFG_W-1:0] field_mask(int unsigned index);
    return ((CFG_W'(1) << FIELD_W[index]) - CFG_W'(1)) << field_lsb(index);
  endfunction

  function automatic logic field_legal(int unsigned index, data_t value);
    case (index)
      INDEX_WINDOW_LOG2: return value >= WINDOW_LOG2_MIN && value <= WINDOW_LOG2_MAX;
      INDEX_FAULT_ROLLBACKS, INDEX_FAULT_BOUNDS, INDEX_SMOOTH_SHIFT: return value != '0;
      INDEX_RUN_LOG2: return value >= RUN_LOG2_MIN && value <= RUN_LOG2_MAX;
      default: return 1'b1;
    endcase
  endfunction

  cal_cfg_t cfg_q;

  // value and legality of the selected register, only the field bits count
  always_comb begin
    rdata_o = '0;
    legal_o = 1'b1;
    for (int unsigned index = 0; index < NUM_CFG; index++) begin
      if (index_i == INDEX_W'(index)) begin
        rdata_o = data_t'((cfg_q & field_mask(index)) >> field_lsb(index));
        legal_o = field_legal(index, wdata_i & data_t'((64'd1 << FIELD_W[index]) - 64'd1));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= cal_cfg_reset();
    end else if (write_i) begin
      for (int unsigned index = 0; index < NUM_CFG; index++) begin
        if (index_i == INDEX_W'(index)) begin
          cfg_q <= (cfg_q & ~field_mask(index)) |
              ((CFG_W'(wdata_i) << field_lsb(index)) & field_mask(index));
        end
      end
    end
  end

  assign cfg_o = cfg_q;

  `SCO_ASSERT(legal_window,
              cfg_o.window_log2 >= 5'(WINDOW_LOG2_MIN) && cfg_o.window_log2 <= 5'(WINDOW_LOG2_MAX))
  `SCO_ASSERT(legal_run, cfg_o.run_log2 >= 5'(RUN_LOG2_MIN) && cfg_o.run_log2 <= 5'(RUN_LOG2_MAX))
  `SCO_ASSERT(legal_counts,
              cfg_o.fault_rollbacks != '0 && cfg_o.fault_bounds != '0 && cfg_o.smooth_shift != '0)

endmodule
