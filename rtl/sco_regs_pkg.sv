package sco_regs_pkg;

  import sco_pkg::*;

  typedef logic [APB_ADDR_W-1:0] addr_t;
  typedef logic [APB_DATA_W-1:0] data_t;

  // identification, control and status
  localparam addr_t ADDR_ID = 16'h0000;
  localparam addr_t ADDR_VERSION = 16'h0004;
  localparam addr_t ADDR_BUILD = 16'h0008;
  localparam addr_t ADDR_CTRL = 16'h0010;
  localparam addr_t ADDR_CMD = 16'h0014;
  localparam addr_t ADDR_STATUS = 16'h0018;
  localparam addr_t ADDR_FAULT = 16'h001C;
  localparam addr_t ADDR_EXCLUDE = 16'h0020;
  localparam addr_t ADDR_STUCK = 16'h0024;
  localparam addr_t ADDR_PARITY = 16'h0028;
  localparam addr_t ADDR_TABLE_VALID = 16'h002C;

  // interrupt
  localparam addr_t ADDR_IRQ_RAW = 16'h0040;
  localparam addr_t ADDR_IRQ_ENABLE = 16'h0044;
  localparam addr_t ADDR_IRQ_STATUS = 16'h0048;

  // lane map
  localparam addr_t ADDR_MAP_SHADOW0 = 16'h0060;
  localparam addr_t ADDR_MAP_SHADOW1 = 16'h0064;
  localparam addr_t ADDR_MAP_ACTIVE0 = 16'h0068;
  localparam addr_t ADDR_MAP_ACTIVE1 = 16'h006C;
  localparam addr_t ADDR_MAP_APPLY = 16'h0070;

  // calibration configuration, one register a value from 0x080 to 0x0F4 and from 0x120 to 0x130
  localparam addr_t ADDR_CFG_FIRST = 16'h0080;
  localparam addr_t ADDR_CFG_HIGH_FIRST = 16'h0120;
  localparam int unsigned NUM_CFG_LOW = 30;
  localparam int unsigned NUM_CFG = 35;

  // event counters
  localparam addr_t ADDR_COUNT_FIRST = 16'h0100;
  localparam int unsigned NUM_COUNTERS = 8;
  localparam int unsigned COUNT_WINDOW = 0;
  localparam int unsigned COUNT_INVALID = 1;
  localparam int unsigned COUNT_COMMIT = 2;
  localparam int unsigned COUNT_TABLE = 3;
  localparam int unsigned COUNT_ROLLBACK = 4;
  localparam int unsigned COUNT_TOKEN = 5;
  localparam int unsigned COUNT_OVERRUN = 6;
  localparam int unsigned COUNT_PARITY = 7;

  // over-range counters, one a lane of the widest build
  localparam addr_t ADDR_OVR_FIRST = 16'h0180;
  localparam int unsigned NUM_OVR_REGS = 32;

  // coefficient banks
  localparam addr_t ADDR_COEF_SEL = 16'h0200;
  localparam addr_t ADDR_COEF_OFFSET = 16'h0204;
  localparam addr_t ADDR_COEF_GAIN = 16'h0208;
  localparam addr_t ADDR_COEF_SKEW = 16'h020C;

  // statistics snapshot
  localparam addr_t ADDR_SNAP_SEL = 16'h0220;
  localparam addr_t ADDR_SNAP_LO = 16'h0224;
  localparam addr_t ADDR_SNAP_HI = 16'h0228;
  localparam addr_t ADDR_SNAP_WINDOW = 16'h022C;

  // spare table set
  localparam addr_t ADDR_SPARE_ADDR = 16'h0240;
  localparam addr_t ADDR_SPARE_WDATA = 16'h0244;
  localparam addr_t ADDR_SPARE_RDATA = 16'h0248;
  localparam addr_t ADDR_SPARE_CMD = 16'h024C;
  localparam addr_t ADDR_SPARE_STATUS = 16'h0250;

  // histogram
  localparam addr_t ADDR_HIST_CTRL = 16'h0280;
  localparam addr_t ADDR_HIST_STATUS = 16'h0284;
  localparam addr_t ADDR_HIST_ADDR = 16'h0288;
  localparam addr_t ADDR_HIST_DATA = 16'h028C;
  localparam addr_t ADDR_HIST_TOTAL = 16'h0290;
  localparam addr_t ADDR_HIST_RAIL_LOW = 16'h0294;
  localparam addr_t ADDR_HIST_RAIL_HIGH = 16'h0298;
  localparam addr_t ADDR_HIST_OVR = 16'h029C;
  localparam addr_t ADDR_HIST_DISTINCT = 16'h02A0;

  // fault log
  localparam addr_t ADDR_LOG_HEAD = 16'h02C0;
  localparam addr_t ADDR_LOG_STATUS = 16'h02C4;
  localparam addr_t ADDR_LOG_POP = 16'h02C8;

  // register values
  localparam data_t ID_VALUE = 32'h5343_4F52;
  localparam logic [7:0] VERSION_MAJOR = 8'h01;
  localparam logic [7:0] VERSION_MINOR = 8'h01;
  localparam int unsigned SLOT_FIELD_W = 4;
  localparam int unsigned SLOTS_PER_REG = APB_DATA_W / SLOT_FIELD_W;

  // accesses that wait for a port of the core
  typedef enum logic [1:0] {
    PORT_SPARE_WRITE = 2'd0,
    PORT_SPARE_READ  = 2'd1,
    PORT_HIST_READ   = 2'd2,
    PORT_SNAP_READ   = 2'd3
  } port_e;

  // selected entry of the coefficient banks
  typedef enum logic [1:0] {
    BANK_SHADOW   = 2'd0,
    BANK_ACTIVE   = 2'd1,
    BANK_LASTGOOD = 2'd2
  } bank_e;

endpackage
