// Sizes with a default per define. Only the op table and the arbiter are built at other sizes.
`ifndef SMIE_NUM_PORTS
`define SMIE_NUM_PORTS 4
`endif
`ifndef SMIE_ADDR_W
`define SMIE_ADDR_W 40
`endif
`ifndef SMIE_NUM_SLOTS
`define SMIE_NUM_SLOTS 64
`endif
`ifndef SMIE_NUM_OPS
`define SMIE_NUM_OPS 256
`endif

// units use different subsets of the shared constants
/* verilator lint_off UNUSEDPARAM */
package smie_pkg;

  // ports and sources, the maintenance source last
  localparam int unsigned NUM_PORTS = `SMIE_NUM_PORTS;
  localparam int unsigned PORT_W = $clog2(NUM_PORTS);
  localparam int unsigned NUM_SRCS = NUM_PORTS + 1;
  localparam int unsigned SRC_W = $clog2(NUM_SRCS);
  localparam int unsigned SRC_MAINT = NUM_PORTS;

  // axi widths
  localparam int unsigned ADDR_W = `SMIE_ADDR_W;
  localparam int unsigned DATA_W = 512;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned ID_W = 8;
  localparam int unsigned LEN_W = 8;
  localparam int unsigned RESP_W = 2;
  localparam int unsigned LINE_OFFSET_W = 6;
  localparam int unsigned LINE_W = ADDR_W - LINE_OFFSET_W;

  // tag construction
  localparam int unsigned TAG_W = 64;
  localparam int unsigned BLOCK_W = 128;
  localparam int unsigned NUM_BLOCKS = DATA_W / BLOCK_W;
  localparam int unsigned KEY_W = 128;
  localparam int unsigned KEY_PAIR_W = 2 * KEY_W;
  localparam int unsigned AES_ROUNDS = 10;
  localparam int unsigned SYN_W = 7;

  // slots and domains
  localparam int unsigned NUM_SLOTS = `SMIE_NUM_SLOTS;
  localparam int unsigned SLOT_W = $clog2(NUM_SLOTS);
  localparam int unsigned NUM_DOMAINS = 8;
  localparam int unsigned DOMAIN_W = 3;
  localparam int unsigned GEN_W = 8;
  localparam int unsigned WEIGHT_W = 8;
  localparam int unsigned CAP_W = 8;

  // op table, trackers and buffers
  localparam int unsigned NUM_OPS = `SMIE_NUM_OPS;
  localparam int unsigned OP_W = $clog2(NUM_OPS);
  localparam int unsigned NUM_RD_TRK = 32;
  localparam int unsigned RD_TRK_W = 5;
  localparam int unsigned NUM_WR_TRK = 16;
  localparam int unsigned WR_TRK_W = 4;
  localparam int unsigned TRK_W = RD_TRK_W;
  localparam int unsigned WBUF_DEPTH = NUM_PORTS * NUM_WR_TRK;
  localparam int unsigned WBUF_IDX_W = PORT_W + WR_TRK_W;
  localparam int unsigned RBUF_DEPTH = NUM_PORTS * NUM_RD_TRK;
  localparam int unsigned RBUF_IDX_W = PORT_W + RD_TRK_W;
  localparam int unsigned WQ_DEPTH = 64;
  localparam int unsigned DN_RD_MAX = 128;
  localparam int unsigned DN_WR_MAX = 64;
  localparam int unsigned TIME_W = 16;

  // fault queues
  localparam int unsigned FQ_DEPTH = 16;
  localparam int unsigned FQ_CNT_W = 5;
  localparam int unsigned DROP_W = 16;

  // maintenance jobs
  localparam int unsigned LINES_W = 32;
  localparam int unsigned MAX_WEIGHT_W = 2;
  localparam int unsigned MAX_FLIPS = 3;
  localparam int unsigned FLIP_W = 9;
  localparam int unsigned CORRECT_CODE_W = 3;
  localparam int unsigned SCRUB_INTERVAL_W = 24;

  // apb
  localparam int unsigned APB_ADDR_W = 15;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned PAGE_OFFSET_W = 12;

  typedef enum logic [2:0] {
    OP_READ   = 3'd0,
    OP_WRITE  = 3'd1,
    OP_PWRITE = 3'd2,
    OP_INIT   = 3'd3,
    OP_SCRUB  = 3'd4,
    OP_RAW    = 3'd5,
    OP_WBACK  = 3'd6
  } smie_op_kind_e;

  typedef enum logic [2:0] {
    FAULT_NONE     = 3'd0,
    FAULT_READ     = 3'd1,
    FAULT_PWRITE   = 3'd2,
    FAULT_SCRUB    = 3'd3,
    FAULT_DN_READ  = 3'd4,
    FAULT_DN_WRITE = 3'd5
  } smie_fault_kind_e;

  localparam logic [RESP_W-1:0] RESP_OKAY = 2'b00;
  localparam logic [RESP_W-1:0] RESP_SLVERR = 2'b10;

  // arrival at the op table
  typedef struct packed {
    smie_op_kind_e         kind;
    logic [SRC_W-1:0]      src;
    logic [ID_W-1:0]       axi_id;
    logic [TRK_W-1:0]      trk;
    logic [SLOT_W-1:0]     slot;
    logic [LINE_W-1:0]     line;
    logic [TIME_W-1:0]     arrival;
  } smie_req_t;

  // operation context from grant on
  typedef struct packed {
    smie_op_kind_e         kind;
    logic [SRC_W-1:0]      src;
    logic [TRK_W-1:0]      trk;
    logic [SLOT_W-1:0]     slot;
    logic [DOMAIN_W-1:0]   domain;
    logic [GEN_W-1:0]      gen;
    logic [LINE_W-1:0]     line;
    logic [OP_W-1:0]       op;
  } smie_ctx_t;

  // line entering the mac pipeline
  typedef struct packed {
    logic [DATA_W-1:0]     data;
    logic [TAG_W-1:0]      stored_tag;
    logic                  dn_err;
    logic                  merged;
    logic [OP_W-1:0]       op;
    logic [SLOT_W-1:0]     slot;
  } smie_mac_in_t;

  // line leaving the mac pipeline
  typedef struct packed {
    smie_ctx_t             ctx;
    logic [DATA_W-1:0]     data;
    logic [TAG_W-1:0]      tag;
    logic [TAG_W-1:0]      stored_tag;
    logic                  tag_equal;
    logic                  gen_ok;
    logic                  dn_err;
    logic                  merged;
    logic [SYN_W-1:0]      syndrome;
  } smie_mac_out_t;

  // tagged line for the downstream write
  typedef struct packed {
    logic [DATA_W-1:0]     data;
    logic [TAG_W-1:0]      tag;
    smie_ctx_t             ctx;
  } smie_wline_t;

  // read response handed to an ingress
  typedef struct packed {
    logic [RD_TRK_W-1:0]   trk;
    logic [DATA_W-1:0]     data;
    logic [RESP_W-1:0]     resp;
    logic                  poison;
    logic [SLOT_W-1:0]     slot;
    logic                  counted;
  } smie_rsp_t;

  // write response handed to an ingress
  typedef struct packed {
    logic [WR_TRK_W-1:0]   trk;
    logic [RESP_W-1:0]     resp;
    logic [SLOT_W-1:0]     slot;
    logic                  counted;
  } smie_bresp_t;

  // fault record
  typedef struct packed {
    smie_fault_kind_e      kind;
    logic [SYN_W-1:0]      syndrome;
    logic [SLOT_W-1:0]     slot;
    logic [LINE_W-1:0]     line;
  } smie_fault_t;

  // key store commands
  typedef enum logic [1:0] {
    KS_CMD_BIND    = 2'd0,
    KS_CMD_RELEASE = 2'd1,
    KS_CMD_KEYLOAD = 2'd2
  } smie_ks_op_e;

  typedef enum logic [2:0] {
    KS_ST_OK         = 3'd0,
    KS_ST_NOT_OWNER  = 3'd1,
    KS_ST_BAD_ARG    = 3'd2,
    KS_ST_BUSY       = 3'd3,
    KS_ST_NOT_BOUND  = 3'd4
  } smie_ks_status_e;

  typedef struct packed {
    smie_ks_op_e           op;
    logic [DOMAIN_W-1:0]   page;
    logic [SLOT_W-1:0]     slot;
    logic [DOMAIN_W-1:0]   domain;
    logic [WEIGHT_W-1:0]   weight;
    logic [CAP_W-1:0]      max_rd;
    logic [CAP_W-1:0]      max_wr;
    logic [KEY_W-1:0]      k1;
    logic [KEY_W-1:0]      k2;
  } smie_ks_cmd_t;

  // init_range and scrub_region as handed to their unit
  typedef struct packed {
    logic [DOMAIN_W-1:0]   page;
    logic [SLOT_W-1:0]     slot;
    logic [LINE_W-1:0]     base;
    logic [LINES_W-1:0]    lines;
  } smie_range_cmd_t;

  // correct as handed to the search
  typedef struct packed {
    logic [DOMAIN_W-1:0]     page;
    logic [SLOT_W-1:0]       slot;
    logic [LINE_W-1:0]       line;
    logic [MAX_WEIGHT_W-1:0] max_weight;
  } smie_search_cmd_t;

  // end of a correction job, code in the values of smie_regs_correct_e
  typedef struct packed {
    logic [CORRECT_CODE_W-1:0]        code;
    logic [MAX_WEIGHT_W-1:0]          data_weight;
    logic [MAX_FLIPS-1:0]             flip_valid;
    logic [MAX_FLIPS-1:0][FLIP_W-1:0] flip;
  } smie_search_result_t;

  // mac slot cost of an operation
  function automatic logic [1:0] op_mac_cost(smie_op_kind_e kind);
    case (kind)
      OP_PWRITE: return 2'd2;
      OP_RAW:    return 2'd0;
      default:   return 2'd1;
    endcase
  endfunction

  function automatic logic op_is_read_type(smie_op_kind_e kind);
    return kind inside {OP_READ, OP_PWRITE, OP_SCRUB, OP_RAW};
  endfunction

  function automatic logic op_needs_wq(smie_op_kind_e kind);
    return kind inside {OP_WRITE, OP_PWRITE, OP_INIT, OP_WBACK};
  endfunction

  function automatic logic op_is_upstream_write(smie_op_kind_e kind);
    return kind inside {OP_WRITE, OP_PWRITE};
  endfunction

endpackage
/* verilator lint_on UNUSEDPARAM */
