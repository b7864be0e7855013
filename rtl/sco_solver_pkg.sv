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
  localparam int unsigned PC_W = 9;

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
    OP_END    = 5'd19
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
    BSRC_SQRT  = 3'd5
  } bsrc_e;

  // slot sets of an instruction predicate
  typedef enum logic [2:0] {
    PRED_ALL = 3'd0,
    PRED_I   = 3'd1,
    PRED_P1  = 3'd2,
    PRED_P2  = 3'd3,
    PRED_P3  = 3'd4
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
  typedef enum logic [2:0] {
    KBASE_ZERO     = 3'd0,
    KBASE_LG       = 3'd1,
    KBASE_NEG_LG   = 3'd2,
    KBASE_NEG_N    = 3'd3,
    KBASE_NEG_2N   = 3'd4,
    KBASE_NEG_LOGM = 3'd5,
    KBASE_B        = 3'd6,
    KBASE_NEG_B    = 3'd7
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
    HW_GAIN      = 4'd10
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
