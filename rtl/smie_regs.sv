module smie_regs
  import smie_pkg::*;
  import smie_regs_pkg::*;
#(
    parameter bit SMIE_HAS_SEARCH = 1'b1,
    parameter bit SMIE_HAS_SCRUB  = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic keystore_regs_ready,

    // apb slave
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    // registers are whole words, so the byte offset is ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [APB_ADDR_W-1:0] paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [APB_DATA_W-1:0] pwdata,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    // key store commands
    output logic                           regs_keystore_cmd_valid,
    output smie_ks_cmd_t                   regs_keystore_cmd,
    input  logic                           keystore_regs_cmd_ready,
    input  logic                           keystore_regs_done_valid,
    input  smie_ks_status_e                keystore_regs_done_status,
    input  logic            [DOMAIN_W-1:0] keystore_regs_done_page,

    // slot table, for owner checks and status
    input logic [NUM_SLOTS-1:0]               keystore_regs_slot_bound,
    input logic [NUM_SLOTS-1:0][DOMAIN_W-1:0] keystore_regs_slot_domain,
    input logic [NUM_SLOTS-1:0]               keystore_regs_slot_usable,

    // arbitration weights
    output logic [NUM_SRCS-1:0][WEIGHT_W-1:0] regs_arb_src_weight,

    // initializer jobs
    output logic                             regs_init_cmd_valid,
    output smie_range_cmd_t                  regs_init_cmd,
    input  logic                             init_regs_cmd_ready,
    input  logic                             init_regs_done_valid,
    input  logic              [DOMAIN_W-1:0] init_regs_done_page,
    input  smie_regs_status_e                init_regs_done_status,

    // scrub regions and patrol control
    output logic                                   regs_scrub_cmd_valid,
    output smie_range_cmd_t                        regs_scrub_cmd,
    output logic                                   regs_scrub_enable,
    output logic            [SCRUB_INTERVAL_W-1:0] regs_scrub_interval,

    // correction jobs
    output logic                               regs_search_cmd_valid,
    output smie_search_cmd_t                   regs_search_cmd,
    input  logic                               search_regs_done_valid,
    input  logic                [DOMAIN_W-1:0] search_regs_done_page,
    input  smie_search_result_t                search_regs_done_result,

    // fault queues
    output logic                                        regs_faultq_pop_valid,
    output logic        [   DOMAIN_W-1:0]               regs_faultq_pop_domain,
    output logic                                        regs_faultq_clear_valid,
    output logic        [   DOMAIN_W-1:0]               regs_faultq_clear_domain,
    input  logic        [NUM_DOMAINS-1:0][FQ_CNT_W-1:0] faultq_regs_count,
    input  smie_fault_t [NUM_DOMAINS-1:0]               faultq_regs_head,
    input  logic        [NUM_DOMAINS-1:0]               faultq_regs_overflow,
    input  logic        [NUM_DOMAINS-1:0][  DROP_W-1:0] faultq_regs_drops,

    // interrupts
    output logic [NUM_DOMAINS-1:0] irq
);

  localparam int unsigned KEY_WORDS = KEY_W / APB_DATA_W;
  localparam int unsigned BASE_LO_W = ARG_BASE_LO_WIDTH;
  localparam int unsigned BASE_HI_W = ARG_BASE_HI_WIDTH;
  localparam int unsigned PORT_ARG_W = ARG_PORT_WIDTH;
  localparam int unsigned INTERVAL_W = SCRUB_INTERVAL_CYCLES_WIDTH;
  localparam int unsigned ADDR_LO_LINE_W = APB_DATA_W - LINE_OFFSET_W;
  localparam int unsigned ADDR_HI_LINE_W = LINE_W - ADDR_LO_LINE_W;
  localparam int unsigned LOCAL_WAIT_W = 2;
  localparam int unsigned JOB_CNT_W = $clog2(NUM_PAGES + 1);

  // The fault queue shows a pop in its count and head a cycle or two after the pulse, so a
  // local command keeps its page busy for three more cycles before the next one is taken.
  localparam logic [LOCAL_WAIT_W-1:0] LOCAL_WAIT_CYCLES = LOCAL_WAIT_W'(3);

  typedef struct packed {
    logic [SLOT_W-1:0]       slot;
    logic [DOMAIN_W-1:0]     domain;
    logic [WEIGHT_W-1:0]     weight;
    logic [CAP_W-1:0]        max_rd;
    logic [CAP_W-1:0]        max_wr;
    logic [BASE_LO_W-1:0]    base_lo;
    logic [BASE_HI_W-1:0]    base_hi;
    logic [LINES_W-1:0]      lines;
    logic [MAX_WEIGHT_W-1:0] max_weight;
    logic [PORT_ARG_W-1:0]   port;
  } smie_regs_args_t;

  typedef struct packed {
    logic              valid;
    smie_fault_kind_e  kind;
    logic [SYN_W-1:0]  syndrome;
    logic [SLOT_W-1:0] slot;
    logic [LINE_W-1:0] line;
  } smie_regs_fault_t;

  // apb
  logic                                                                    apb_access;
  logic                                                                    apb_write_fire;
  logic               [    DOMAIN_W-1:0]                                   apb_page;
  logic               [REG_OFFSET_W-1:0]                                   apb_offset;
  logic                                                                    apb_host;
  logic                                                                    apb_mapped;
  logic                                                                    apb_host_only;
  logic               [  APB_DATA_W-1:0]                                   apb_rdata_s0;
  logic               [  APB_DATA_W-1:0]                                   apb_rdata_q;
  logic                                                                    apb_error_q;
  logic                                                                    reg_write;
  logic                                                                    page_write;

  // per page state
  smie_regs_args_t    [   NUM_PAGES-1:0]                                   args_q;
  logic               [   NUM_PAGES-1:0][   KEY_WORDS-1:0][APB_DATA_W-1:0] key1_q;
  logic               [   NUM_PAGES-1:0][   KEY_WORDS-1:0][APB_DATA_W-1:0] key2_q;
  logic               [   NUM_PAGES-1:0]                                   busy_q;
  smie_regs_cmd_e     [   NUM_PAGES-1:0]                                   opcode_q;
  smie_regs_status_e  [   NUM_PAGES-1:0]                                   code_q;
  logic               [   NUM_PAGES-1:0]                                   ks_pending_q;
  logic               [   NUM_PAGES-1:0]                                   local_pending_q;
  logic               [   NUM_PAGES-1:0]                                   irq_enable_q;
  logic               [   NUM_PAGES-1:0]                                   irq_q;
  smie_regs_fault_t   [   NUM_PAGES-1:0]                                   fault_q;
  smie_regs_correct_e [   NUM_PAGES-1:0]                                   correct_q;
  logic               [   NUM_PAGES-1:0][MAX_WEIGHT_W-1:0]                 correct_weight_q;
  logic               [   NUM_PAGES-1:0][   MAX_FLIPS-1:0]                 flip_valid_q;
  logic               [   NUM_PAGES-1:0][   MAX_FLIPS-1:0][    FLIP_W-1:0] flip_q;
  logic               [   NUM_PAGES-1:0]                                   init_active_q;

  // read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic               [   NUM_PAGES-1:0]                                   job_pending_q;
  logic                                                                    job_push_ready;
  logic               [   JOB_CNT_W-1:0]                                   job_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // host state
  logic               [    NUM_SRCS-1:0][    WEIGHT_W-1:0]                 src_weight_q;
  logic                                                                    scrub_enable_q;
  logic               [  INTERVAL_W-1:0]                                   scrub_interval_q;

  // command write
  logic                                                                    cmd_write;
  smie_regs_cmd_e                                                          cmd_write_opcode;
  logic                                                                    cmd_write_ks;
  logic                                                                    cmd_write_job;

  // key store commands, at most one in progress per page
  logic               [   NUM_PAGES-1:0]                                   ks_active_q;
  logic                                                                    ks_issue;
  logic               [    DOMAIN_W-1:0]                                   ks_issue_page;
  logic               [    DOMAIN_W-1:0]                                   ks_rr_q;
  logic                                                                    ks_cmd_valid_q;
  smie_ks_cmd_t                                                            ks_cmd_q;
  smie_ks_cmd_t                                                            ks_issue_cmd;
  logic                                                                    ks_done;
  smie_regs_status_e                                                       ks_done_code;

  // local engine
  logic                                                                    local_active_q;
  logic               [    DOMAIN_W-1:0]                                   local_page_q;
  logic               [LOCAL_WAIT_W-1:0]                                   local_wait_q;
  smie_regs_status_e                                                       local_code_q;
  logic                                                                    local_issue;
  logic               [    DOMAIN_W-1:0]                                   local_issue_page;
  logic               [    DOMAIN_W-1:0]                                   local_rr_q;
  smie_regs_status_e                                                       local_issue_code;
  logic               [  PORT_ARG_W-1:0]                                   local_port;
  logic               [    WEIGHT_W-1:0]                                   local_weight;
  logic                                                                    local_done;
  logic                                                                    weight_write;
  logic                                                                    pop_issue;
  logic                                                                    pop_valid_q;
  logic               [    DOMAIN_W-1:0]                                   pop_domain_q;

  // maintenance jobs, checked in the order of their command writes
  logic                                                                    job_head_valid;
  logic               [    DOMAIN_W-1:0]                                   job_head_page;
  logic                                                                    job_issue;
  smie_regs_status_e                                                       job_code;
  logic                                                                    job_done;
  logic                                                                    job_slot_owned;
  logic                                                                    job_slot_usable;
  logic                                                                    job_past_top;
  logic                                                                    job_lines_zero;
  logic               [      LINE_W-1:0]                                   job_line;
  logic                                                                    init_handover;
  logic                                                                    scrub_issue;
  logic                                                                    search_issue;
  logic                                                                    init_cmd_valid_q;
  smie_range_cmd_t                                                         init_cmd_q;
  logic                                                                    scrub_cmd_valid_q;
  smie_range_cmd_t                                                         scrub_cmd_q;
  logic                                                                    search_cmd_valid_q;
  smie_search_cmd_t                                                        search_cmd_q;

  // round robin over pages, first request at or after the pointer
  function automatic logic [DOMAIN_W-1:0] rr_pick(logic [NUM_PAGES-1:0] request,
                                                  logic [DOMAIN_W-1:0] pointer);
    logic [DOMAIN_W-1:0] pick;
    pick = pointer;
    for (int i = NUM_PAGES - 1; i >= 0; i--) begin
      if (request[pointer+DOMAIN_W'(i)]) begin
        pick = pointer + DOMAIN_W'(i);
      end
    end
    return pick;
  endfunction

  function automatic smie_regs_status_e ks_status_code(smie_ks_status_e status);
    case (status)
      KS_ST_OK:        return STATUS_OK;
      KS_ST_NOT_OWNER: return STATUS_NOT_OWNER;
      KS_ST_BAD_ARG:   return STATUS_BAD_ARG;
      KS_ST_BUSY:      return STATUS_BUSY;
      KS_ST_NOT_BOUND: return STATUS_NOT_BOUND;
      default:         return STATUS_BAD_ARG;
    endcase
  endfunction

  // apb decode
  assign apb_page   = paddr[PAGE_SHIFT+:DOMAIN_W];
  assign apb_offset = {paddr[PAGE_SHIFT-1:2], 2'b00};
  assign apb_host   = (apb_page == DOMAIN_W'(HOST_PAGE));

  always_comb begin
    apb_mapped    = 1'b1;
    apb_host_only = 1'b0;
    case (apb_offset)
      REG_ID, REG_CONFIG, REG_CMD, REG_CMD_STATUS, REG_ARG_SLOT, REG_ARG_DOMAIN, REG_ARG_WEIGHT,
      REG_ARG_MAX_RD, REG_ARG_MAX_WR, REG_ARG_BASE_LO, REG_ARG_BASE_HI, REG_ARG_LINES,
      REG_ARG_MAX_WEIGHT, REG_ARG_PORT, REG_KEY1_0, REG_KEY1_1, REG_KEY1_2, REG_KEY1_3,
      REG_KEY2_0, REG_KEY2_1, REG_KEY2_2, REG_KEY2_3, REG_SLOT_STATUS, REG_FAULT_STATUS,
      REG_FAULT_DROPS, REG_IRQ_ENABLE, REG_IRQ_STATUS, REG_FAULT_ADDR_LO, REG_FAULT_ADDR_HI,
      REG_FAULT_INFO, REG_CORRECT_RESULT, REG_CORRECT_FLIP_0, REG_CORRECT_FLIP_1,
      REG_CORRECT_FLIP_2: begin
        apb_mapped = 1'b1;
      end
      REG_PORT_WEIGHT_0, REG_PORT_WEIGHT_1, REG_PORT_WEIGHT_2, REG_PORT_WEIGHT_3,
      REG_MAINT_WEIGHT, REG_SCRUB_CTRL, REG_SCRUB_INTERVAL: begin
        apb_host_only = 1'b1;
      end
      default: apb_mapped = 1'b0;
    endcase
  end

  // read data
  always_comb begin
    logic             [  SLOT_W-1:0] slot;
    logic             [DOMAIN_W-1:0] slot_domain;
    logic                            slot_seen;
    smie_regs_fault_t                fault;

    slot         = args_q[apb_page].slot;
    slot_domain  = keystore_regs_slot_domain[slot];
    slot_seen    = keystore_regs_slot_bound[slot] && (apb_host || (slot_domain == apb_page));
    fault        = fault_q[apb_page];
    apb_rdata_s0 = '0;

    case (apb_offset)
      REG_ID:            apb_rdata_s0 = ID_VALUE;
      REG_CONFIG: begin
        apb_rdata_s0[CONFIG_HAS_SEARCH_SHIFT] = SMIE_HAS_SEARCH;
        apb_rdata_s0[CONFIG_HAS_SCRUB_SHIFT]  = SMIE_HAS_SCRUB;
      end
      REG_CMD_STATUS: begin
        apb_rdata_s0[CMD_STATUS_CODE_SHIFT+:CMD_STATUS_CODE_WIDTH] = code_q[apb_page];
        apb_rdata_s0[CMD_STATUS_BUSY_SHIFT]                        = busy_q[apb_page];
      end
      REG_ARG_SLOT:      apb_rdata_s0[ARG_SLOT_SHIFT+:ARG_SLOT_WIDTH] = args_q[apb_page].slot;
      REG_ARG_DOMAIN:    apb_rdata_s0[ARG_DOMAIN_SHIFT+:ARG_DOMAIN_WIDTH] = args_q[apb_page].domain;
      REG_ARG_WEIGHT:    apb_rdata_s0[ARG_WEIGHT_SHIFT+:ARG_WEIGHT_WIDTH] = args_q[apb_page].weight;
      REG_ARG_MAX_RD:    apb_rdata_s0[ARG_MAX_RD_SHIFT+:ARG_MAX_RD_WIDTH] = args_q[apb_page].max_rd;
      REG_ARG_MAX_WR:    apb_rdata_s0[ARG_MAX_WR_SHIFT+:ARG_MAX_WR_WIDTH] = args_q[apb_page].max_wr;
      REG_ARG_BASE_LO: begin
        apb_rdata_s0[ARG_BASE_LO_SHIFT+:ARG_BASE_LO_WIDTH] = args_q[apb_page].base_lo;
      end
      REG_ARG_BASE_HI: begin
        apb_rdata_s0[ARG_BASE_HI_SHIFT+:ARG_BASE_HI_WIDTH] = args_q[apb_page].base_hi;
      end
      REG_ARG_LINES:     apb_rdata_s0[ARG_LINES_SHIFT+:ARG_LINES_WIDTH] = args_q[apb_page].lines;
      REG_ARG_MAX_WEIGHT: begin
        apb_rdata_s0[ARG_MAX_WEIGHT_SHIFT+:ARG_MAX_WEIGHT_WIDTH] = args_q[apb_page].max_weight;
      end
      REG_ARG_PORT:      apb_rdata_s0[ARG_PORT_SHIFT+:ARG_PORT_WIDTH] = args_q[apb_page].port;
      REG_SLOT_STATUS: begin
        apb_rdata_s0[SLOT_STATUS_BOUND_SHIFT] = slot_seen;
        if (slot_seen) begin
          apb_rdata_s0[SLOT_STATUS_DOMAIN_SHIFT+:SLOT_STATUS_DOMAIN_WIDTH] = slot_domain;
        end
      end
      REG_FAULT_STATUS: begin
        apb_rdata_s0[FAULT_STATUS_COUNT_SHIFT+:FAULT_STATUS_COUNT_WIDTH] =
            faultq_regs_count[apb_page];
        apb_rdata_s0[FAULT_STATUS_OVERFLOW_SHIFT] = faultq_regs_overflow[apb_page];
      end
      REG_FAULT_DROPS: begin
        apb_rdata_s0[FAULT_DROPS_COUNT_SHIFT+:FAULT_DROPS_COUNT_WIDTH] =
            faultq_regs_drops[apb_page];
      end
      REG_IRQ_ENABLE:    apb_rdata_s0[IRQ_ENABLE_FAULT_SHIFT] = irq_enable_q[apb_page];
      REG_IRQ_STATUS: begin
        apb_rdata_s0[IRQ_STATUS_FAULT_SHIFT] = (faultq_regs_count[apb_page] != '0)
            || faultq_regs_overflow[apb_page];
      end
      REG_FAULT_ADDR_LO: apb_rdata_s0 = {fault.line[ADDR_LO_LINE_W-1:0], LINE_OFFSET_W'(0)};
      REG_FAULT_ADDR_HI: begin
        apb_rdata_s0[FAULT_ADDR_HI_SHIFT+:ADDR_HI_LINE_W] = fault.line[LINE_W-1:ADDR_LO_LINE_W];
      end
      REG_FAULT_INFO: begin
        apb_rdata_s0[FAULT_INFO_SLOT_SHIFT+:FAULT_INFO_SLOT_WIDTH]         = fault.slot;
        apb_rdata_s0[FAULT_INFO_SYNDROME_SHIFT+:FAULT_INFO_SYNDROME_WIDTH] = fault.syndrome;
        apb_rdata_s0[FAULT_INFO_KIND_SHIFT+:FAULT_INFO_KIND_WIDTH]         = fault.kind;
        apb_rdata_s0[FAULT_INFO_VALID_SHIFT]                               = fault.valid;
      end
      REG_CORRECT_RESULT: begin
        apb_rdata_s0[CORRECT_RESULT_CODE_SHIFT+:CORRECT_RESULT_CODE_WIDTH] = correct_q[apb_page];
        apb_rdata_s0[CORRECT_RESULT_DATA_WEIGHT_SHIFT+:CORRECT_RESULT_DATA_WEIGHT_WIDTH] =
            correct_weight_q[apb_page];
      end
      REG_CORRECT_FLIP_0, REG_CORRECT_FLIP_1, REG_CORRECT_FLIP_2: begin
        apb_rdata_s0[CORRECT_FLIP_BIT_SHIFT+:CORRECT_FLIP_BIT_WIDTH] =
            flip_q[apb_page][apb_offset[3:2]-2'd1];
        apb_rdata_s0[CORRECT_FLIP_VALID_SHIFT] = flip_valid_q[apb_page][apb_offset[3:2]-2'd1];
      end
      REG_PORT_WEIGHT_0, REG_PORT_WEIGHT_1, REG_PORT_WEIGHT_2, REG_PORT_WEIGHT_3,
      REG_MAINT_WEIGHT: begin
        if (apb_host) begin
          apb_rdata_s0[WEIGHT_VALUE_SHIFT+:WEIGHT_VALUE_WIDTH] = src_weight_q[apb_offset[2+:SRC_W]];
        end
      end
      REG_SCRUB_CTRL: begin
        apb_rdata_s0[SCRUB_CTRL_ENABLE_SHIFT] = SMIE_HAS_SCRUB && apb_host && scrub_enable_q;
      end
      REG_SCRUB_INTERVAL: begin
        if (SMIE_HAS_SCRUB && apb_host) begin
          apb_rdata_s0[SCRUB_INTERVAL_CYCLES_SHIFT+:SCRUB_INTERVAL_CYCLES_WIDTH] = scrub_interval_q;
        end
      end
      default:           apb_rdata_s0 = '0;
    endcase
  end

  // read data and error are registered a cycle ahead of the access phase
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_rdata_q <= '0;
      apb_error_q <= 1'b0;
    end else if (psel) begin
      apb_rdata_q <= (pwrite || !apb_mapped) ? '0 : apb_rdata_s0;
      apb_error_q <= !apb_mapped;
    end
  end

  assign apb_access       = psel && penable;
  assign pready           = apb_access && keystore_regs_ready;
  assign pslverr          = pready && apb_error_q;
  assign prdata           = pready ? apb_rdata_q : '0;
  assign apb_write_fire   = pready && pwrite && apb_mapped;
  assign reg_write        = apb_write_fire && (!apb_host_only || apb_host);
  assign page_write       = reg_write && !busy_q[apb_page];

  // command write
  assign cmd_write        = page_write && (apb_offset == REG_CMD);
  assign cmd_write_opcode = smie_regs_cmd_e'(pwdata[CMD_OPCODE_SHIFT+:CMD_OPCODE_WIDTH]);
  assign cmd_write_ks     = cmd_write_opcode inside {CMD_KEY_LOAD, CMD_SLOT_BIND, CMD_SLOT_RELEASE};
  assign cmd_write_job    = cmd_write_opcode inside {CMD_INIT_RANGE, CMD_CORRECT, CMD_SCRUB_REGION};

  // argument registers
  for (genvar p = 0; p < NUM_PAGES; p++) begin : g_page
    logic arg_write;
    logic key_clear;

    assign arg_write = page_write && (apb_page == DOMAIN_W'(p));
    assign key_clear = ks_issue && (ks_issue_page == DOMAIN_W'(p));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        args_q[p] <= '0;
      end else if (arg_write) begin
        case (apb_offset)
          REG_ARG_SLOT: args_q[p].slot <= pwdata[ARG_SLOT_SHIFT+:ARG_SLOT_WIDTH];
          REG_ARG_DOMAIN: args_q[p].domain <= pwdata[ARG_DOMAIN_SHIFT+:ARG_DOMAIN_WIDTH];
          REG_ARG_WEIGHT: args_q[p].weight <= pwdata[ARG_WEIGHT_SHIFT+:ARG_WEIGHT_WIDTH];
          REG_ARG_MAX_RD: args_q[p].max_rd <= pwdata[ARG_MAX_RD_SHIFT+:ARG_MAX_RD_WIDTH];
          REG_ARG_MAX_WR: args_q[p].max_wr <= pwdata[ARG_MAX_WR_SHIFT+:ARG_MAX_WR_WIDTH];
          REG_ARG_BASE_LO: args_q[p].base_lo <= pwdata[ARG_BASE_LO_SHIFT+:ARG_BASE_LO_WIDTH];
          REG_ARG_BASE_HI: args_q[p].base_hi <= pwdata[ARG_BASE_HI_SHIFT+:ARG_BASE_HI_WIDTH];
          REG_ARG_LINES: args_q[p].lines <= pwdata[ARG_LINES_SHIFT+:ARG_LINES_WIDTH];
          REG_ARG_MAX_WEIGHT: begin
            args_q[p].max_weight <= pwdata[ARG_MAX_WEIGHT_SHIFT+:ARG_MAX_WEIGHT_WIDTH];
          end
          REG_ARG_PORT: args_q[p].port <= pwdata[ARG_PORT_SHIFT+:ARG_PORT_WIDTH];
          default: ;
        endcase
      end
    end

    // key staging, cleared once the key store has the command
    for (genvar w = 0; w < KEY_WORDS; w++) begin : g_word
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          key1_q[p][w] <= '0;
          key2_q[p][w] <= '0;
        end else if (key_clear) begin
          key1_q[p][w] <= '0;
          key2_q[p][w] <= '0;
        end else if (arg_write) begin
          if (apb_offset == REG_KEY1_0 + REG_OFFSET_W'(4 * w)) begin
            key1_q[p][w] <= pwdata;
          end
          if (apb_offset == REG_KEY2_0 + REG_OFFSET_W'(4 * w)) begin
            key2_q[p][w] <= pwdata;
          end
        end
      end
    end

    // command state
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        busy_q[p]          <= 1'b0;
        opcode_q[p]        <= CMD_NONE;
        code_q[p]          <= STATUS_OK;
        ks_pending_q[p]    <= 1'b0;
        local_pending_q[p] <= 1'b0;
        job_pending_q[p]   <= 1'b0;
        init_active_q[p]   <= 1'b0;
      end else begin
        if (cmd_write && (apb_page == DOMAIN_W'(p))) begin
          busy_q[p]          <= 1'b1;
          opcode_q[p]        <= cmd_write_opcode;
          code_q[p]          <= STATUS_BUSY;
          ks_pending_q[p]    <= cmd_write_ks;
          local_pending_q[p] <= !cmd_write_ks && !cmd_write_job;
          job_pending_q[p]   <= cmd_write_job;
        end else if (ks_done && ks_active_q[p] && (keystore_regs_done_page == DOMAIN_W'(p))) begin
          busy_q[p] <= 1'b0;
          code_q[p] <= ks_done_code;
        end else if (local_done && (local_page_q == DOMAIN_W'(p))) begin
          busy_q[p] <= 1'b0;
          code_q[p] <= local_code_q;
        end else if (job_done && (job_head_page == DOMAIN_W'(p))) begin
          busy_q[p] <= 1'b0;
          code_q[p] <= job_code;
        end else if (init_regs_done_valid && init_active_q[p]
                     && (init_regs_done_page == DOMAIN_W'(p))) begin
          busy_q[p] <= 1'b0;
          code_q[p] <= init_regs_done_status;
        end
        if (ks_issue && (ks_issue_page == DOMAIN_W'(p))) begin
          ks_pending_q[p] <= 1'b0;
        end
        if (local_issue && (local_issue_page == DOMAIN_W'(p))) begin
          local_pending_q[p] <= 1'b0;
        end
        if (job_issue && (job_head_page == DOMAIN_W'(p))) begin
          job_pending_q[p] <= 1'b0;
          init_active_q[p] <= init_handover;
        end else if (init_regs_done_valid && (init_regs_done_page == DOMAIN_W'(p))) begin
          init_active_q[p] <= 1'b0;
        end
      end
    end

    // interrupt enable and line
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        irq_enable_q[p] <= 1'b0;
        irq_q[p]        <= 1'b0;
      end else begin
        if (reg_write && (apb_page == DOMAIN_W'(p)) && (apb_offset == REG_IRQ_ENABLE)) begin
          irq_enable_q[p] <= pwdata[IRQ_ENABLE_FAULT_SHIFT];
        end
        irq_q[p] <= irq_enable_q[p] && ((faultq_regs_count[p] != '0) || faultq_regs_overflow[p]);
      end
    end

    // results
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fault_q[p]          <= '0;
        correct_q[p]        <= CORRECT_IDLE;
        correct_weight_q[p] <= '0;
        flip_valid_q[p]     <= '0;
        flip_q[p]           <= '0;
      end else begin
        if (pop_issue && (local_issue_page == DOMAIN_W'(p))) begin
          fault_q[p] <= '0;
          if (faultq_regs_count[p] != '0) begin
            fault_q[p].valid    <= 1'b1;
            fault_q[p].kind     <= faultq_regs_head[p].kind;
            fault_q[p].syndrome <= faultq_regs_head[p].syndrome;
            fault_q[p].slot     <= faultq_regs_head[p].slot;
            fault_q[p].line     <= faultq_regs_head[p].line;
          end
        end
        // a result and flips are kept only on the page of their job
        if (job_issue && search_issue && (job_head_page == DOMAIN_W'(p))) begin
          correct_q[p]        <= CORRECT_RUNNING;
          correct_weight_q[p] <= '0;
          flip_valid_q[p]     <= '0;
          flip_q[p]           <= '0;
        end else if (search_regs_done_valid && (search_regs_done_page == DOMAIN_W'(p))) begin
          correct_q[p] <= smie_regs_correct_e'(search_regs_done_result.code);
          if (search_regs_done_result.code == CORRECT_FIXED) begin
            correct_weight_q[p] <= search_regs_done_result.data_weight;
            flip_valid_q[p]     <= search_regs_done_result.flip_valid;
            flip_q[p]           <= search_regs_done_result.flip;
          end
        end else if (!SMIE_HAS_SEARCH && job_issue && (job_head_page == DOMAIN_W'(p))
                     && (opcode_q[p] == CMD_CORRECT)) begin
          correct_q[p] <= CORRECT_UNSUPPORTED;
        end
      end
    end
  end

  assign irq           = irq_q;

  // key store commands, handed over one per cycle as the pages issue them
  assign ks_issue      = (ks_pending_q != '0) && (!ks_cmd_valid_q || keystore_regs_cmd_ready);
  assign ks_issue_page = rr_pick(ks_pending_q, ks_rr_q);
  assign ks_done       = keystore_regs_done_valid;
  assign ks_done_code  = ks_status_code(keystore_regs_done_status);

  always_comb begin
    ks_issue_cmd        = '0;
    ks_issue_cmd.page   = ks_issue_page;
    ks_issue_cmd.slot   = args_q[ks_issue_page].slot;
    ks_issue_cmd.domain = args_q[ks_issue_page].domain;
    ks_issue_cmd.weight = args_q[ks_issue_page].weight;
    ks_issue_cmd.max_rd = args_q[ks_issue_page].max_rd;
    ks_issue_cmd.max_wr = args_q[ks_issue_page].max_wr;
    ks_issue_cmd.k1     = key1_q[ks_issue_page];
    ks_issue_cmd.k2     = key2_q[ks_issue_page];
    case (opcode_q[ks_issue_page])
      CMD_SLOT_BIND:    ks_issue_cmd.op = KS_CMD_BIND;
      CMD_SLOT_RELEASE: ks_issue_cmd.op = KS_CMD_RELEASE;
      default:          ks_issue_cmd.op = KS_CMD_KEYLOAD;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ks_rr_q        <= '0;
      ks_cmd_valid_q <= 1'b0;
      ks_cmd_q       <= '0;
    end else begin
      if (ks_issue) begin
        ks_rr_q        <= ks_issue_page + DOMAIN_W'(1);
        ks_cmd_valid_q <= 1'b1;
        ks_cmd_q       <= ks_issue_cmd;
      end else if (ks_cmd_valid_q && keystore_regs_cmd_ready) begin
        ks_cmd_valid_q <= 1'b0;
        ks_cmd_q.k1    <= '0;
        ks_cmd_q.k2    <= '0;
      end
    end
  end

  for (genvar p = 0; p < NUM_PAGES; p++) begin : g_ks_active
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ks_active_q[p] <= 1'b0;
      end else if (ks_issue && (ks_issue_page == DOMAIN_W'(p))) begin
        ks_active_q[p] <= 1'b1;
      end else if (ks_done && (keystore_regs_done_page == DOMAIN_W'(p))) begin
        ks_active_q[p] <= 1'b0;
      end
    end
  end

  assign regs_keystore_cmd_valid = ks_cmd_valid_q;
  assign regs_keystore_cmd       = ks_cmd_q;

  // local engine, fault pop, weights and the commands without an engine
  assign local_issue             = !local_active_q && (local_pending_q != '0);
  assign local_issue_page        = rr_pick(local_pending_q, local_rr_q);
  assign local_port              = args_q[local_issue_page].port;
  assign local_weight            = args_q[local_issue_page].weight;
  assign local_done              = local_active_q && (local_wait_q == '0);

  always_comb begin
    local_issue_code = STATUS_OK;
    weight_write     = 1'b0;
    pop_issue        = 1'b0;
    case (opcode_q[local_issue_page])
      CMD_PORT_WEIGHT: begin
        if (local_issue_page != DOMAIN_W'(HOST_PAGE)) begin
          local_issue_code = STATUS_NOT_OWNER;
        end else if ((local_port > PORT_ARG_W'(ARG_PORT_MAINT)) || (local_weight == '0)) begin
          local_issue_code = STATUS_BAD_ARG;
        end else begin
          weight_write = local_issue;
        end
      end
      CMD_FAULT_POP: pop_issue = local_issue;
      default: local_issue_code = STATUS_BAD_ARG;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_active_q <= 1'b0;
      local_page_q   <= '0;
      local_rr_q     <= '0;
      local_wait_q   <= '0;
      local_code_q   <= STATUS_OK;
      pop_valid_q    <= 1'b0;
      pop_domain_q   <= '0;
    end else begin
      if (local_issue) begin
        local_active_q <= 1'b1;
        local_page_q   <= local_issue_page;
        local_rr_q     <= local_issue_page + DOMAIN_W'(1);
        local_wait_q   <= LOCAL_WAIT_CYCLES;
        local_code_q   <= local_issue_code;
      end else if (local_done) begin
        local_active_q <= 1'b0;
      end else if (local_active_q) begin
        local_wait_q <= local_wait_q - LOCAL_WAIT_W'(1);
      end
      pop_valid_q <= pop_issue && (faultq_regs_count[local_issue_page] != '0);
      if (pop_issue) begin
        pop_domain_q <= local_issue_page;
      end
    end
  end

  assign regs_faultq_pop_valid = pop_valid_q;
  assign regs_faultq_pop_domain = pop_domain_q;

  // The next access captures its read data in its setup phase, so the OVERFLOW clear goes to the
  // fault queue straight from the access phase of its write rather than through a register.
  assign regs_faultq_clear_valid = reg_write && (apb_offset == REG_FAULT_STATUS)
      && pwdata[FAULT_STATUS_OVERFLOW_SHIFT];
  assign regs_faultq_clear_domain = apb_page;

  // host registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      src_weight_q     <= {NUM_SRCS{WEIGHT_W'(WEIGHT_RESET)}};
      scrub_enable_q   <= 1'b0;
      scrub_interval_q <= INTERVAL_W'(SCRUB_INTERVAL_RESET);
    end else begin
      if (weight_write) begin
        src_weight_q[local_port] <= local_weight;
      end
      if (SMIE_HAS_SCRUB && reg_write && apb_host && (apb_offset == REG_SCRUB_CTRL)) begin
        scrub_enable_q <= pwdata[SCRUB_CTRL_ENABLE_SHIFT];
      end
      if (SMIE_HAS_SCRUB && reg_write && apb_host && (apb_offset == REG_SCRUB_INTERVAL)) begin
        scrub_interval_q <= pwdata[SCRUB_INTERVAL_CYCLES_SHIFT+:SCRUB_INTERVAL_CYCLES_WIDTH];
      end
    end
  end

  assign regs_arb_src_weight = src_weight_q;

  // maintenance jobs, one checked per cycle in the order of their command writes
  smie_fifo #(
      .DEPTH(NUM_PAGES),
      .WIDTH(DOMAIN_W)
  ) u_job_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(cmd_write && cmd_write_job),
      .push_ready(job_push_ready),
      .push_data (apb_page),
      .pop_valid (job_head_valid),
      .pop_ready (job_issue),
      .pop_data  (job_head_page),
      .count     (job_count)
  );

  always_comb begin
    logic [SLOT_W-1:0] slot;
    logic [  LINE_W:0] range_end;

    slot = args_q[job_head_page].slot;
    job_line = {args_q[job_head_page].base_hi, args_q[job_head_page].base_lo};
    range_end = {1'b0, job_line} + (LINE_W + 1)'(args_q[job_head_page].lines);
    job_past_top = range_end[LINE_W] && (range_end[LINE_W-1:0] != '0);
    job_lines_zero = (args_q[job_head_page].lines == '0);
    job_slot_owned  = keystore_regs_slot_bound[slot]
        && (keystore_regs_slot_domain[slot] == job_head_page);
    job_slot_usable = keystore_regs_slot_usable[slot];
  end

  always_comb begin
    job_code      = STATUS_OK;
    init_handover = 1'b0;
    scrub_issue   = 1'b0;
    search_issue  = 1'b0;
    case (opcode_q[job_head_page])
      CMD_INIT_RANGE: begin
        if (!job_slot_owned) begin
          job_code = STATUS_NOT_OWNER;
        end else if (job_lines_zero || job_past_top || !job_slot_usable) begin
          job_code = STATUS_BAD_ARG;
        end else begin
          init_handover = 1'b1;
        end
      end
      CMD_SCRUB_REGION: begin
        if (!SMIE_HAS_SCRUB) begin
          job_code = STATUS_UNSUPPORTED;
        end else if (!job_slot_owned) begin
          job_code = STATUS_NOT_OWNER;
        end else if (job_past_top) begin
          job_code = STATUS_BAD_ARG;
        end else begin
          scrub_issue = 1'b1;
        end
      end
      default: begin
        if (!SMIE_HAS_SEARCH) begin
          job_code = STATUS_UNSUPPORTED;
        end else if (!job_slot_owned) begin
          job_code = STATUS_NOT_OWNER;
        end else if (correct_q[job_head_page] == CORRECT_RUNNING) begin
          job_code = STATUS_BUSY;
        end else if (!job_slot_usable) begin
          job_code = STATUS_BAD_ARG;
        end else begin
          search_issue = 1'b1;
        end
      end
    endcase
  end

  // an init job waits for the initializer to take it, the others complete at once
  assign job_issue = job_head_valid && (!init_handover || !init_cmd_valid_q || init_regs_cmd_ready);
  assign job_done = job_issue && !init_handover;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_cmd_valid_q   <= 1'b0;
      init_cmd_q         <= '0;
      scrub_cmd_valid_q  <= 1'b0;
      scrub_cmd_q        <= '0;
      search_cmd_valid_q <= 1'b0;
      search_cmd_q       <= '0;
    end else begin
      if (job_issue && init_handover) begin
        init_cmd_valid_q <= 1'b1;
        init_cmd_q.page  <= job_head_page;
        init_cmd_q.slot  <= args_q[job_head_page].slot;
        init_cmd_q.base  <= job_line;
        init_cmd_q.lines <= args_q[job_head_page].lines;
      end else if (init_regs_cmd_ready) begin
        init_cmd_valid_q <= 1'b0;
      end
      scrub_cmd_valid_q <= job_issue && scrub_issue;
      if (job_issue && scrub_issue) begin
        scrub_cmd_q.page  <= job_head_page;
        scrub_cmd_q.slot  <= args_q[job_head_page].slot;
        scrub_cmd_q.base  <= job_line;
        scrub_cmd_q.lines <= args_q[job_head_page].lines;
      end
      search_cmd_valid_q <= job_issue && search_issue;
      if (job_issue && search_issue) begin
        search_cmd_q.page       <= job_head_page;
        search_cmd_q.slot       <= args_q[job_head_page].slot;
        search_cmd_q.line       <= job_line;
        search_cmd_q.max_weight <= args_q[job_head_page].max_weight;
      end
    end
  end

  assign regs_init_cmd_valid   = init_cmd_valid_q;
  assign regs_init_cmd         = init_cmd_q;
  assign regs_scrub_cmd_valid  = scrub_cmd_valid_q;
  assign regs_scrub_cmd        = scrub_cmd_q;
  assign regs_scrub_enable     = scrub_enable_q;
  assign regs_scrub_interval   = scrub_interval_q;
  assign regs_search_cmd_valid = search_cmd_valid_q;
  assign regs_search_cmd       = search_cmd_q;

endmodule
