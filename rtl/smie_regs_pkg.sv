// scripts/check_regs_header.py keeps sw/smie_regs.h in step with this package
// units use different subsets of the register map
/* verilator lint_off UNUSEDPARAM */
package smie_regs_pkg;

  // pages
  localparam int unsigned NUM_PAGES = 8;
  localparam int unsigned PAGE_SHIFT = 12;
  localparam int unsigned PAGE_SIZE = 4096;
  localparam int unsigned HOST_PAGE = 0;
  localparam int unsigned REG_OFFSET_W = 12;
  localparam logic [31:0] ID_VALUE = 32'h534D_4945;

  // registers of every page
  localparam logic [REG_OFFSET_W-1:0] REG_ID = 12'h000;
  localparam logic [REG_OFFSET_W-1:0] REG_CONFIG = 12'h004;
  localparam logic [REG_OFFSET_W-1:0] REG_CMD = 12'h010;
  localparam logic [REG_OFFSET_W-1:0] REG_CMD_STATUS = 12'h014;
  localparam logic [REG_OFFSET_W-1:0] REG_ARG_SLOT = 12'h020;
  localparam logic [REG_OFFSET_W-1:0] REG_ARG_DOMAIN = 12'h024;
  localparam logic [REG_OFFSET_W-1:0] REG_ARG_WEIGHT = 12'h028;
  localparam logic [REG_OFFSET_W-1:0] REG_ARG_MAX_RD = 12'h02C;
  localparam logic [REG_OFFSET_W-1:0] REG_ARG_MAX_WR = 12'h030;
  localparam logic [REG_OFFSET_W-1:0] REG_ARG_BASE_LO = 12'h034;
  localparam logic [REG_OFFSET_W-1:0] REG_ARG_BASE_HI = 12'h038;
  localparam logic [REG_OFFSET_W-1:0] REG_ARG_LINES = 12'h03C;
  localparam logic [REG_OFFSET_W-1:0] REG_ARG_MAX_WEIGHT = 12'h040;
  localparam logic [REG_OFFSET_W-1:0] REG_ARG_PORT = 12'h044;
  localparam logic [REG_OFFSET_W-1:0] REG_KEY1_0 = 12'h060;
  localparam logic [REG_OFFSET_W-1:0] REG_KEY1_1 = 12'h064;
  localparam logic [REG_OFFSET_W-1:0] REG_KEY1_2 = 12'h068;
  localparam logic [REG_OFFSET_W-1:0] REG_KEY1_3 = 12'h06C;
  localparam logic [REG_OFFSET_W-1:0] REG_KEY2_0 = 12'h070;
  localparam logic [REG_OFFSET_W-1:0] REG_KEY2_1 = 12'h074;
  localparam logic [REG_OFFSET_W-1:0] REG_KEY2_2 = 12'h078;
  localparam logic [REG_OFFSET_W-1:0] REG_KEY2_3 = 12'h07C;
  localparam logic [REG_OFFSET_W-1:0] REG_SLOT_STATUS = 12'h080;
  localparam logic [REG_OFFSET_W-1:0] REG_FAULT_STATUS = 12'h100;
  localparam logic [REG_OFFSET_W-1:0] REG_FAULT_DROPS = 12'h104;
  localparam logic [REG_OFFSET_W-1:0] REG_IRQ_ENABLE = 12'h108;
  localparam logic [REG_OFFSET_W-1:0] REG_IRQ_STATUS = 12'h10C;
  localparam logic [REG_OFFSET_W-1:0] REG_FAULT_ADDR_LO = 12'h110;
  localparam logic [REG_OFFSET_W-1:0] REG_FAULT_ADDR_HI = 12'h114;
  localparam logic [REG_OFFSET_W-1:0] REG_FAULT_INFO = 12'h118;
  localparam logic [REG_OFFSET_W-1:0] REG_CORRECT_RESULT = 12'h140;
  localparam logic [REG_OFFSET_W-1:0] REG_CORRECT_FLIP_0 = 12'h144;
  localparam logic [REG_OFFSET_W-1:0] REG_CORRECT_FLIP_1 = 12'h148;
  localparam logic [REG_OFFSET_W-1:0] REG_CORRECT_FLIP_2 = 12'h14C;

  // registers of the host page only
  localparam logic [REG_OFFSET_W-1:0] REG_PORT_WEIGHT_0 = 12'h800;
  localparam logic [REG_OFFSET_W-1:0] REG_PORT_WEIGHT_1 = 12'h804;
  localparam logic [REG_OFFSET_W-1:0] REG_PORT_WEIGHT_2 = 12'h808;
  localparam logic [REG_OFFSET_W-1:0] REG_PORT_WEIGHT_3 = 12'h80C;
  localparam logic [REG_OFFSET_W-1:0] REG_MAINT_WEIGHT = 12'h810;
  localparam logic [REG_OFFSET_W-1:0] REG_SCRUB_CTRL = 12'h820;
  localparam logic [REG_OFFSET_W-1:0] REG_SCRUB_INTERVAL = 12'h824;

  // CONFIG
  localparam int unsigned CONFIG_HAS_SEARCH_SHIFT = 0;
  localparam int unsigned CONFIG_HAS_SEARCH_WIDTH = 1;
  localparam logic [31:0] CONFIG_HAS_SEARCH_MASK = 32'h0000_0001;
  localparam int unsigned CONFIG_HAS_SCRUB_SHIFT = 1;
  localparam int unsigned CONFIG_HAS_SCRUB_WIDTH = 1;
  localparam logic [31:0] CONFIG_HAS_SCRUB_MASK = 32'h0000_0002;

  // CMD
  localparam int unsigned CMD_OPCODE_SHIFT = 0;
  localparam int unsigned CMD_OPCODE_WIDTH = 4;
  localparam logic [31:0] CMD_OPCODE_MASK = 32'h0000_000F;

  // CMD_STATUS
  localparam int unsigned CMD_STATUS_CODE_SHIFT = 0;
  localparam int unsigned CMD_STATUS_CODE_WIDTH = 4;
  localparam logic [31:0] CMD_STATUS_CODE_MASK = 32'h0000_000F;
  localparam int unsigned CMD_STATUS_BUSY_SHIFT = 8;
  localparam int unsigned CMD_STATUS_BUSY_WIDTH = 1;
  localparam logic [31:0] CMD_STATUS_BUSY_MASK = 32'h0000_0100;

  // argument registers
  localparam int unsigned ARG_SLOT_SHIFT = 0;
  localparam int unsigned ARG_SLOT_WIDTH = 6;
  localparam logic [31:0] ARG_SLOT_MASK = 32'h0000_003F;
  localparam int unsigned ARG_DOMAIN_SHIFT = 0;
  localparam int unsigned ARG_DOMAIN_WIDTH = 3;
  localparam logic [31:0] ARG_DOMAIN_MASK = 32'h0000_0007;
  localparam int unsigned ARG_WEIGHT_SHIFT = 0;
  localparam int unsigned ARG_WEIGHT_WIDTH = 8;
  localparam logic [31:0] ARG_WEIGHT_MASK = 32'h0000_00FF;
  localparam int unsigned ARG_MAX_RD_SHIFT = 0;
  localparam int unsigned ARG_MAX_RD_WIDTH = 8;
  localparam logic [31:0] ARG_MAX_RD_MASK = 32'h0000_00FF;
  localparam int unsigned ARG_MAX_WR_SHIFT = 0;
  localparam int unsigned ARG_MAX_WR_WIDTH = 8;
  localparam logic [31:0] ARG_MAX_WR_MASK = 32'h0000_00FF;
  localparam int unsigned ARG_BASE_LO_SHIFT = 6;
  localparam int unsigned ARG_BASE_LO_WIDTH = 26;
  localparam logic [31:0] ARG_BASE_LO_MASK = 32'hFFFF_FFC0;
  localparam int unsigned ARG_BASE_HI_SHIFT = 0;
  localparam int unsigned ARG_BASE_HI_WIDTH = 8;
  localparam logic [31:0] ARG_BASE_HI_MASK = 32'h0000_00FF;
  localparam int unsigned ARG_LINES_SHIFT = 0;
  localparam int unsigned ARG_LINES_WIDTH = 32;
  localparam logic [31:0] ARG_LINES_MASK = 32'hFFFF_FFFF;
  localparam int unsigned ARG_MAX_WEIGHT_SHIFT = 0;
  localparam int unsigned ARG_MAX_WEIGHT_WIDTH = 2;
  localparam logic [31:0] ARG_MAX_WEIGHT_MASK = 32'h0000_0003;
  localparam int unsigned ARG_PORT_SHIFT = 0;
  localparam int unsigned ARG_PORT_WIDTH = 3;
  localparam logic [31:0] ARG_PORT_MASK = 32'h0000_0007;
  localparam int unsigned ARG_PORT_MAINT = 4;

  // SLOT_STATUS
  localparam int unsigned SLOT_STATUS_BOUND_SHIFT = 0;
  localparam int unsigned SLOT_STATUS_BOUND_WIDTH = 1;
  localparam logic [31:0] SLOT_STATUS_BOUND_MASK = 32'h0000_0001;
  localparam int unsigned SLOT_STATUS_DOMAIN_SHIFT = 8;
  localparam int unsigned SLOT_STATUS_DOMAIN_WIDTH = 3;
  localparam logic [31:0] SLOT_STATUS_DOMAIN_MASK = 32'h0000_0700;

  // FAULT_STATUS, FAULT_DROPS
  localparam int unsigned FAULT_STATUS_COUNT_SHIFT = 0;
  localparam int unsigned FAULT_STATUS_COUNT_WIDTH = 5;
  localparam logic [31:0] FAULT_STATUS_COUNT_MASK = 32'h0000_001F;
  localparam int unsigned FAULT_STATUS_OVERFLOW_SHIFT = 8;
  localparam int unsigned FAULT_STATUS_OVERFLOW_WIDTH = 1;
  localparam logic [31:0] FAULT_STATUS_OVERFLOW_MASK = 32'h0000_0100;
  localparam int unsigned FAULT_DROPS_COUNT_SHIFT = 0;
  localparam int unsigned FAULT_DROPS_COUNT_WIDTH = 16;
  localparam logic [31:0] FAULT_DROPS_COUNT_MASK = 32'h0000_FFFF;

  // IRQ_ENABLE, IRQ_STATUS
  localparam int unsigned IRQ_ENABLE_FAULT_SHIFT = 0;
  localparam int unsigned IRQ_ENABLE_FAULT_WIDTH = 1;
  localparam logic [31:0] IRQ_ENABLE_FAULT_MASK = 32'h0000_0001;
  localparam int unsigned IRQ_STATUS_FAULT_SHIFT = 0;
  localparam int unsigned IRQ_STATUS_FAULT_WIDTH = 1;
  localparam logic [31:0] IRQ_STATUS_FAULT_MASK = 32'h0000_0001;

  // fault record popped by FAULT_POP
  localparam int unsigned FAULT_ADDR_LO_SHIFT = 0;
  localparam int unsigned FAULT_ADDR_LO_WIDTH = 32;
  localparam logic [31:0] FAULT_ADDR_LO_MASK = 32'hFFFF_FFFF;
  localparam int unsigned FAULT_ADDR_HI_SHIFT = 0;
  localparam int unsigned FAULT_ADDR_HI_WIDTH = 8;
  localparam logic [31:0] FAULT_ADDR_HI_MASK = 32'h0000_00FF;
  localparam int unsigned FAULT_INFO_SLOT_SHIFT = 0;
  localparam int unsigned FAULT_INFO_SLOT_WIDTH = 6;
  localparam logic [31:0] FAULT_INFO_SLOT_MASK = 32'h0000_003F;
  localparam int unsigned FAULT_INFO_SYNDROME_SHIFT = 8;
  localparam int unsigned FAULT_INFO_SYNDROME_WIDTH = 7;
  localparam logic [31:0] FAULT_INFO_SYNDROME_MASK = 32'h0000_7F00;
  localparam int unsigned FAULT_INFO_KIND_SHIFT = 16;
  localparam int unsigned FAULT_INFO_KIND_WIDTH = 3;
  localparam logic [31:0] FAULT_INFO_KIND_MASK = 32'h0007_0000;
  localparam int unsigned FAULT_INFO_VALID_SHIFT = 31;
  localparam int unsigned FAULT_INFO_VALID_WIDTH = 1;
  localparam logic [31:0] FAULT_INFO_VALID_MASK = 32'h8000_0000;

  // correction result
  localparam int unsigned CORRECT_RESULT_CODE_SHIFT = 0;
  localparam int unsigned CORRECT_RESULT_CODE_WIDTH = 3;
  localparam logic [31:0] CORRECT_RESULT_CODE_MASK = 32'h0000_0007;
  localparam int unsigned CORRECT_RESULT_DATA_WEIGHT_SHIFT = 8;
  localparam int unsigned CORRECT_RESULT_DATA_WEIGHT_WIDTH = 2;
  localparam logic [31:0] CORRECT_RESULT_DATA_WEIGHT_MASK = 32'h0000_0300;
  localparam int unsigned CORRECT_FLIP_BIT_SHIFT = 0;
  localparam int unsigned CORRECT_FLIP_BIT_WIDTH = 9;
  localparam logic [31:0] CORRECT_FLIP_BIT_MASK = 32'h0000_01FF;
  localparam int unsigned CORRECT_FLIP_VALID_SHIFT = 31;
  localparam int unsigned CORRECT_FLIP_VALID_WIDTH = 1;
  localparam logic [31:0] CORRECT_FLIP_VALID_MASK = 32'h8000_0000;

  // weights and scrubber
  localparam int unsigned WEIGHT_VALUE_SHIFT = 0;
  localparam int unsigned WEIGHT_VALUE_WIDTH = 8;
  localparam logic [31:0] WEIGHT_VALUE_MASK = 32'h0000_00FF;
  localparam int unsigned WEIGHT_RESET = 1;
  localparam int unsigned SCRUB_CTRL_ENABLE_SHIFT = 0;
  localparam int unsigned SCRUB_CTRL_ENABLE_WIDTH = 1;
  localparam logic [31:0] SCRUB_CTRL_ENABLE_MASK = 32'h0000_0001;
  localparam int unsigned SCRUB_INTERVAL_CYCLES_SHIFT = 0;
  localparam int unsigned SCRUB_INTERVAL_CYCLES_WIDTH = 24;
  localparam logic [31:0] SCRUB_INTERVAL_CYCLES_MASK = 32'h00FF_FFFF;
  localparam int unsigned SCRUB_INTERVAL_RESET = 1024;

  // command opcodes
  typedef enum logic [3:0] {
    CMD_NONE         = 4'd0,
    CMD_KEY_LOAD     = 4'd1,
    CMD_SLOT_BIND    = 4'd2,
    CMD_SLOT_RELEASE = 4'd3,
    CMD_PORT_WEIGHT  = 4'd4,
    CMD_INIT_RANGE   = 4'd5,
    CMD_FAULT_POP    = 4'd6,
    CMD_CORRECT      = 4'd7,
    CMD_SCRUB_REGION = 4'd8
  } smie_regs_cmd_e;

  // command status codes
  typedef enum logic [3:0] {
    STATUS_OK          = 4'd0,
    STATUS_NOT_OWNER   = 4'd1,
    STATUS_BAD_ARG     = 4'd2,
    STATUS_BUSY        = 4'd3,
    STATUS_NOT_BOUND   = 4'd4,
    STATUS_UNSUPPORTED = 4'd5
  } smie_regs_status_e;

  // fault record kinds, the values of smie_fault_kind_e
  typedef enum logic [2:0] {
    FAULT_KIND_NONE     = 3'd0,
    FAULT_KIND_READ     = 3'd1,
    FAULT_KIND_PWRITE   = 3'd2,
    FAULT_KIND_SCRUB    = 3'd3,
    FAULT_KIND_DN_READ  = 3'd4,
    FAULT_KIND_DN_WRITE = 3'd5
  } smie_regs_fault_kind_e;

  // correction results
  typedef enum logic [2:0] {
    CORRECT_IDLE        = 3'd0,
    CORRECT_RUNNING     = 3'd1,
    CORRECT_FIXED       = 3'd2,
    CORRECT_NONE        = 3'd3,
    CORRECT_AMBIGUOUS   = 3'd4,
    CORRECT_STALE       = 3'd5,
    CORRECT_UNSUPPORTED = 3'd6
  } smie_regs_correct_e;

endpackage
/* verilator lint_on UNUSEDPARAM */
