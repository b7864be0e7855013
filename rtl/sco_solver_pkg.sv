package sco_solver_pkg;

  import sco_pkg::*;

  // scratch word and unit widths
  localparam int unsigned WORD_W = 72;
  localparam int unsigned SCRATCH_DEPTH = 512;
  localparam int unsigned ADDR_W = $clog2(SCRATCH_DEPTH);
  localparam int unsigned ARRAY_LEN = 16;
  localparam int unsigned SLOT_W = $clog2(ARRAY_LEN);
  localparam int unsigned MUL_A_W = 66;
  localparam int unsigned MUL_B_W = 36;
  localparam int unsigned MUL_CHUNK_W = 6;
  localparam int unsigned MUL_CHUNKS = MUL_B_W / MUL_CHUNK_W;
  localparam int unsigned UNIT_WIDTH_W = 7;
  localparam int unsigned SHIFT_W = 8;
  localparam int unsigned CONST_W = 5;
  localparam int unsigned PC_W = 10;
  localparam int unsigned SEL_W = 4;
  localparam int unsigned MACC_COUNT = 8;

  // histogram RAM select of the table program, lane RAMs first
  localparam int unsigned SEL_ENSEMBLE = 8;

  // stages after issue whose results cannot be forwarded yet
  localparam int unsigned HAZARD_STAGES = 2;

  typedef logic signed [WORD_W-1:0] word_t;
  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [PC_W-1:0] pc_t;

  typedef enum logic [4:0] {
    OP_NOP    = 5'd0,
    OP_ADD    = 5'd1,
    OP_SUB    = 5'd2,
    OP_SUBMAX = 5'd3,
    OP_MAX    = 5'd4,
    OP_MIN    = 5'd5,
    OP_SHF    = 5'd6,
    OP_SHR    = 5'd7,
    OP_BITLEN = 5'd8,
    OP_MOV    = 5'd9,
    OP_MUL    = 5'd10,
    OP_ACCSET = 5'd11,
    OP_ACCADD = 5'd12,
    OP_CMP    = 5'd13,
    OP_DIV    = 5'd14,
    OP_SQRT   = 5'd15,
    OP_OUT    = 5'd16,
    OP_SNAP   = 5'd17,
    OP_LOOP   = 5'd18,
    OP_END    = 5'd19,
    OP_PACK   = 5'd20,
    OP_SMOOTH = 5'd21,
    OP_CSEL   = 5'd22,
    OP_DIVS   = 5'd23,
    OP_MACC   = 5'd24,
    OP_MCLR   = 5'd25,
    OP_HRD    = 5'd26,
    OP_HWR    = 5'd27,
    OP_TWR    = 5'd28,
    OP_VSTART = 5'd29
  } op_e;

  typedef enum logic [1:0] {
    ASRC_RAM   = 2'd0,
    ASRC_CONST = 2'd1,
    ASRC_ACC   = 2'd2
  } asrc_e;

  typedef enum logic [2:0] {
    BSRC_RAM   = 3'd0,
    BSRC_CONST = 3'd1,
    BSRC_HW    = 3'd2,
    BSRC_ACC   = 3'd3,
    BSRC_DIV   = 3'd4,
    BSRC_SQRT  = 3'd5,
    BSRC_MACC  = 3'd6
  } bsrc_e;

  // operand field of a scratch read
  typedef enum logic [1:0] {
    FIELD_WORD = 2'd0,
    FIELD_LOW  = 2'd1,
    FIELD_HIGH = 2'd2,
    FIELD_LOWS = 2'd3
  } field_e;

  typedef enum logic [1:0] {
    LMODE_SLOTS = 2'd0,
    LMODE_UP    = 2'd1,
    LMODE_DOWN  = 2'd2
  } lmode_e;

  // slot sets of an instruction predicate
  typedef enum logic [2:0] {
    PRED_ALL = 3'd0,
    PRED_I = 3'd1,
    PRED_P1 = 3'd2,
    PRED_P2 = 3'd3,
    PRED_P3 = 3'd4,
    PRED_LANE = 3'd5,
    PRED_NOT_FIRST = 3'd6,
    PRED_NOT_LAST = 3'd7
  } pred_e;

  typedef enum logic [2:0] {
    GUARD_NONE    = 3'd0,
    GUARD_OFFSET  = 3'd1,
    GUARD_GAIN    = 3'd2,
    GUARD_SKEW    = 3'd3,
    GUARD_CF      = 3'd4,
    GUARD_NOT_CF  = 3'd5,
    GUARD_CF_SKEW = 3'd6
  } guard_e;

  // added to the immediate shift amount
  typedef enum logic [3:0] {
    KBASE_ZERO       = 4'd0,
    KBASE_NEG_LG     = 4'd2,
    KBASE_NEG_N      = 4'd3,
    KBASE_NEG_2N     = 4'd4,
    KBASE_NEG_LOGM   = 4'd5,
    KBASE_B          = 4'd6,
    KBASE_NEG_B      = 4'd7,
    KBASE_NEG_SMOOTH = 4'd8,
    KBASE_NEG_WEIGHT = 4'd9
  } kbase_e;

  typedef enum logic [1:0] {
    COND_GT    = 2'd0,
    COND_LE    = 2'd1,
    COND_ANDNZ = 2'd2
  } cond_e;

  typedef enum logic [3:0] {
    HW_COUNT_I   = 4'd0,
    HW_COUNT_P1  = 4'd1,
    HW_COUNT_P2  = 4'd2,
    HW_COUNT_P3  = 4'd3,
    HW_EXCLUDED  = 4'd4,
    HW_HALF_K    = 4'd5,
    HW_PLAUS_OFF = 4'd6,
    HW_PLAUS_GN  = 4'd7,
    HW_PLAUS_SK  = 4'd8,
    HW_NOISE_CAP = 4'd9,
    HW_GAIN      = 4'd10,
    HW_X_EVEN    = 4'd11,
    HW_X_ODD     = 4'd12,
    HW_EXC_MIN   = 4'd13,
    HW_ENS_MIN   = 4'd14
  } hw_e;

  localparam int unsigned HW_SOURCES = 16;

  typedef struct packed {
    logic              idx;
    logic [SLOT_W-1:0] off;
    addr_t             addr;
  } operand_t;

  typedef struct packed {
    op_e                       op;
    operand_t                  d;
    operand_t                  a;
    operand_t                  b;
    asrc_e                     asrc;
    bsrc_e                     bsrc;
    field_e                    afield;
    field_e                    bfield;
    logic [SEL_W-1:0]          sel;
    lmode_e                    lmode;
    logic                      yield_point;
    logic [CONST_W-1:0]        konst;
    hw_e                       hw;
    pred_e                     pred;
    logic [SLOT_W-1:0]         pred_off;
    logic                      rot;
    guard_e                    guard;
    logic                      loop_end;
    logic                      a_double;
    logic signed [SHIFT_W-1:0] kimm;
    kbase_e                    kbase;
    cond_e                     cond;
    logic                      cmp_abs;
    logic [NUM_COEF_KINDS-1:0] kinds;
    logic                      to_cf;
    logic                      cf_and;
    logic [UNIT_WIDTH_W-1:0]   width;
    snap_e                     snap;
    stat_e                     stat;
  } ucode_t;

endpackage
