module smie_regs_cmd
  import smie_pkg::*;
  import smie_regs_pkg::*;
#(
    parameter bit SMIE_HAS_SEARCH = 1'b1,
    parameter bit SMIE_HAS_SCRUB  = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // register accesses of the page registers
    input  logic [    DOMAIN_W-1:0] regs_cmd_page,
    input  logic [REG_OFFSET_W-1:0] regs_cmd_offset,
    input  logic                    regs_cmd_host,
    input  logic                    regs_cmd_reg_write,
    input  logic [  APB_DATA_W-1:0] regs_cmd_wdata,
    output logic [  APB_DATA_W-1:0] cmd_regs_rdata_s0,

    // page results
    input  smie_regs_correct_e [     NUM_PAGES-1:0] regs_cmd_correct,
    output logic                                    cmd_regs_correct_start,
    output logic                                    cmd_regs_correct_unsupported,
    output logic               [      DOMAIN_W-1:0] cmd_regs_correct_page,
    output logic                                    cmd_regs_pop,
    output logic               [      DOMAIN_W-1:0] cmd_regs_pop_page,
    output logic                                    cmd_regs_weight_write,
    output logic               [ARG_PORT_WIDTH-1:0] cmd_regs_weight_port,
    output logic               [      WEIGHT_W-1:0] cmd_regs_weight,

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

    // initializer jobs
    output logic                             regs_init_cmd_valid,
    output smie_range_cmd_t                  regs_init_cmd,
    input  logic                             init_regs_cmd_ready,
    input  logic                             init_regs_done_valid,
    input  logic              [DOMAIN_W-1:0] init_regs_done_page,
    input  smie_regs_status_e                init_regs_done_status,

    // scrub regions and correction jobs
    output logic             regs_scrub_cmd_valid,
    output smie_range_cmd_t  regs_scrub_cmd,
    output logic             regs_search_cmd_valid,
    output smie_search_cmd_t regs_search_cmd,

    // fault queue pops
    output logic                                 regs_faultq_pop_valid,
    output logic [   DOMAIN_W-1:0]               regs_faultq_pop_domain,
    input  logic [NUM_DOMAINS-1:0][FQ_CNT_W-1:0] faultq_regs_count
);

  localparam int unsigned KEY_WORDS = KEY_W / APB_DATA_W;
  localparam int unsigned BASE_LO_W = ARG_BASE_LO_WIDTH;
  localparam int unsigned BASE_HI_W = ARG_BASE_HI_WIDTH;
  localparam int unsigned PORT_ARG_W = ARG_PORT_WIDTH;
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

  // per page state
  smie_regs_args_t   [   NUM_PAGES-1:0]                                args_q;
  logic              [   NUM_PAGES-1:0][KEY_WORDS-1:0][APB_DATA_W-1:0] key1_q;
  logic              [   NUM_PAGES-1:0][KEY_WORDS-1:0][APB_DATA_W-1:0] key2_q;
  logic              [   NUM_PAGES-1:0]                                busy_q;
  smie_regs_cmd_e    [   NUM_PAGES-1:0]                                opcode_q;
  smie_regs_status_e [   NUM_PAGES-1:0]                                code_q;
  logic              [   NUM_PAGES-1:0]                                ks_pending_q;
  logic              [   NUM_PAGES-1:0]                                local_pending_q;
  logic              [   NUM_PAGES-1:0]                                init_active_q;
  logic                                                                page_write;

  // read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic              [   NUM_PAGES-1:0]                                job_pending_q;
  logic                                                                job_push_ready;
  logic              [   JOB_CNT_W-1:0]                                job_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // command write
  logic                                                                cmd_write;
  smie_regs_cmd_e                                                      cmd_write_opcode;
  logic                                                                cmd_write_ks;
  logic                                                                cmd_write_job;

  // key store commands, at most one in progress per page
  logic              [   NUM_PAGES-1:0]                                ks_active_q;
  logic                                                                ks_issue;
  logic              [    DOMAIN_W-1:0]                                ks_issue_page;
  logic              [    DOMAIN_W-1:0]                                ks_rr_q;
  logic                                                                ks_cmd_valid_q;
  smie_ks_cmd_t                                                        ks_cmd_q;
  smie_ks_cmd_t                                                        ks_issue_cmd;
  logic                                                                ks_done;
  smie_regs_status_e                                                   ks_done_code;

  // local engine
  logic                                                                local_active_q;
  logic              [    DOMAIN_W-1:0]                                local_page_q;
  logic              [LOCAL_WAIT_W-1:0]                                local_wait_q;
  smie_regs_status_e                                                   local_code_q;
  logic                                                                local_issue;
  logic              [    DOMAIN_W-1:0]                                local_issue_page;
  logic              [    DOMAIN_W-1:0]                                local_rr_q;
  smie_regs_status_e                                                   local_issue_code;
  logic              [  PORT_ARG_W-1:0]                                local_port;
  logic              [    WEIGHT_W-1:0]                                local_weight;
  logic                                                                local_done;
  logic                                                                weight_write;
  logic                                                                pop_issue;
  logic                                                                pop_valid_q;
  logic              [    DOMAIN_W-1:0]                                pop_domain_q;

  // maintenance jobs, checked in the order of their command writes
  logic                                                                job_head_valid;
  logic              [    DOMAIN_W-1:0]                                job_head_page;
  logic                                                                job_issue;
  smie_regs_status_e                                                   job_code;
  logic                                                                job_done;
  logic                                                                job_slot_owned;
  logic                                                                job_slot_usable;
  logic                                                                job_past_top;
  logic                                                                job_lines_zero;
  logic              [      LINE_W-1:0]                                job_line;
  logic                                                                init_handover;
  logic                                                                scrub_issue;
  logic                                                                search_issue;
  logic                                                                init_cmd_valid_q;
  smie_range_cmd_t                                                     init_cmd_q;
  logic                                                                scrub_cmd_valid_q;
  smie_range_cmd_t                                                     scrub_cmd_q;
  logic                                                                search_cmd_valid_q;
  smie_search_cmd_t                                                    search_cmd_q;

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

  // read data of the command, argument and slot status registers
  always_comb begin
    logic [  SLOT_W-1:0] slot;
    logic [DOMAIN_W-1:0] slot_domain;
    logic                slot_seen;

    slot = args_q[regs_cmd_page].slot;
    slot_domain = keystore_regs_slot_domain[slot];
    slot_seen = keystore_regs_slot_bound[slot] && (regs_cmd_host || (slot_domain == regs_cmd_page));
    cmd_regs_rdata_s0 = '0;

    case (regs_cmd_offset)
      REG_CMD_STATUS: begin
        cmd_regs_rdata_s0[CMD_STATUS_CODE_SHIFT+:CMD_STATUS_CODE_WIDTH] = code_q[regs_cmd_page];
        cmd_regs_rdata_s0[CMD_STATUS_BUSY_SHIFT]                        = busy_q[regs_cmd_page];
      end
      REG_ARG_SLOT: begin
        cmd_regs_rdata_s0[ARG_SLOT_SHIFT+:ARG_SLOT_WIDTH] = args_q[regs_cmd_page].slot;
      end
      REG_ARG_DOMAIN: begin
        cmd_regs_rdata_s0[ARG_DOMAIN_SHIFT+:ARG_DOMAIN_WIDTH] = args_q[regs_cmd_page].domain;
      end
      REG_ARG_WEIGHT: begin
        cmd_regs_rdata_s0[ARG_WEIGHT_SHIFT+:ARG_WEIGHT_WIDTH] = args_q[regs_cmd_page].weight;
      end
      REG_ARG_MAX_RD: begin
        cmd_regs_rdata_s0[ARG_MAX_RD_SHIFT+:ARG_MAX_RD_WIDTH] = args_q[regs_cmd_page].max_rd;
      end
      REG_ARG_MAX_WR: begin
        cmd_regs_rdata_s0[ARG_MAX_WR_SHIFT+:ARG_MAX_WR_WIDTH] = args_q[regs_cmd_page].max_wr;
      end
      REG_ARG_BASE_LO: begin
        cmd_regs_rdata_s0[ARG_BASE_LO_SHIFT+:ARG_BASE_LO_WIDTH] = args_q[regs_cmd_page].base_lo;
      end
      REG_ARG_BASE_HI: begin
        cmd_regs_rdata_s0[ARG_BASE_HI_SHIFT+:ARG_BASE_HI_WIDTH] = args_q[regs_cmd_page].base_hi;
      end
      REG_ARG_LINES: begin
        cmd_regs_rdata_s0[ARG_LINES_SHIFT+:ARG_LINES_WIDTH] = args_q[regs_cmd_page].lines;
      end
      REG_ARG_MAX_WEIGHT: begin
        cmd_regs_rdata_s0[ARG_MAX_WEIGHT_SHIFT+:ARG_MAX_WEIGHT_WIDTH] =
            args_q[regs_cmd_page].max_weight;
      end
      REG_ARG_PORT: begin
        cmd_regs_rdata_s0[ARG_PORT_SHIFT+:ARG_PORT_WIDTH] = args_q[regs_cmd_page].port;
      end
      REG_SLOT_STATUS: begin
        cmd_regs_rdata_s0[SLOT_STATUS_BOUND_SHIFT] = slot_seen;
        if (slot_seen) begin
          cmd_regs_rdata_s0[SLOT_STATUS_DOMAIN_SHIFT+:SLOT_STATUS_DOMAIN_WIDTH] = slot_domain;
        end
      end
      default: cmd_regs_rdata_s0 = '0;
    endcase
  end

  // a busy page keeps its arguments, keys and command
  assign page_write       = regs_cmd_reg_write && !busy_q[regs_cmd_page];

  // command write
  assign cmd_write        = page_write && (regs_cmd_offset == REG_CMD);
  assign cmd_write_opcode = smie_regs_cmd_e'(regs_cmd_wdata[CMD_OPCODE_SHIFT+:CMD_OPCODE_WIDTH]);
  assign cmd_write_ks     = cmd_write_opcode inside {CMD_KEY_LOAD, CMD_SLOT_BIND, CMD_SLOT_RELEASE};
  assign cmd_write_job    = cmd_write_opcode inside {CMD_INIT_RANGE, CMD_CORRECT, CMD_SCRUB_REGION};

  // argument registers
  for (genvar p = 0; p < NUM_PAGES; p++) begin : g_page
    logic arg_write;
    logic key_clear;

    assign arg_write = page_write && (regs_cmd_page == DOMAIN_W'(p));
    assign key_clear = ks_issue && (ks_issue_page == DOMAIN_W'(p));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        args_q[p] <= '0;
      end else if (arg_write) begin
        case (regs_cmd_offset)
          REG_ARG_SLOT: args_q[p].slot <= regs_cmd_wdata[ARG_SLOT_SHIFT+:ARG_SLOT_WIDTH];
          REG_ARG_DOMAIN: args_q[p].domain <= regs_cmd_wdata[ARG_DOMAIN_SHIFT+:ARG_DOMAIN_WIDTH];
          REG_ARG_WEIGHT: args_q[p].weight <= regs_cmd_wdata[ARG_WEIGHT_SHIFT+:ARG_WEIGHT_WIDTH];
          REG_ARG_MAX_RD: args_q[p].max_rd <= regs_cmd_wdata[ARG_MAX_RD_SHIFT+:ARG_MAX_RD_WIDTH];
          REG_ARG_MAX_WR: args_q[p].max_wr <= regs_cmd_wdata[ARG_MAX_WR_SHIFT+:ARG_MAX_WR_WIDTH];
          REG_ARG_BASE_LO: begin
            args_q[p].base_lo <= regs_cmd_wdata[ARG_BASE_LO_SHIFT+:ARG_BASE_LO_WIDTH];
          end
          REG_ARG_BASE_HI: begin
            args_q[p].base_hi <= regs_cmd_wdata[ARG_BASE_HI_SHIFT+:ARG_BASE_HI_WIDTH];
          end
          REG_ARG_LINES: args_q[p].lines <= regs_cmd_wdata[ARG_LINES_SHIFT+:ARG_LINES_WIDTH];
          REG_ARG_MAX_WEIGHT: begin
            args_q[p].max_weight <= regs_cmd_wdata[ARG_MAX_WEIGHT_SHIFT+:ARG_MAX_WEIGHT_WIDTH];
          end
          REG_ARG_PORT: args_q[p].port <= regs_cmd_wdata[ARG_PORT_SHIFT+:ARG_PORT_WIDTH];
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
          if (regs_cmd_offset == REG_KEY1_0 + REG_OFFSET_W'(4 * w)) begin
            key1_q[p][w] <= regs_cmd_wdata;
          end
          if (regs_cmd_offset == REG_KEY2_0 + REG_OFFSET_W'(4 * w)) begin
            key2_q[p][w] <= regs_cmd_wdata;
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
        if (cmd_write && (regs_cmd_page == DOMAIN_W'(p))) begin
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
  end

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
  assign cmd_regs_pop = pop_issue;
  assign cmd_regs_pop_page = local_issue_page;
  assign cmd_regs_weight_write = weight_write;
  assign cmd_regs_weight_port = local_port;
  assign cmd_regs_weight = local_weight;

  // maintenance jobs, one checked per cycle in the order of their command writes
  smie_fifo #(
      .DEPTH(NUM_PAGES),
      .WIDTH(DOMAIN_W)
  ) u_job_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(cmd_write && cmd_write_job),
      .push_ready(job_push_ready),
      .push_data (regs_cmd_page),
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
        end else if (regs_cmd_correct[job_head_page] == CORRECT_RUNNING) begin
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

  assign regs_init_cmd_valid = init_cmd_valid_q;
  assign regs_init_cmd = init_cmd_q;
  assign regs_scrub_cmd_valid = scrub_cmd_valid_q;
  assign regs_scrub_cmd = scrub_cmd_q;
  assign regs_search_cmd_valid = search_cmd_valid_q;
  assign regs_search_cmd = search_cmd_q;

  // correction results
  assign cmd_regs_correct_start = job_issue && search_issue;
  assign cmd_regs_correct_unsupported = !SMIE_HAS_SEARCH && job_issue
      && (opcode_q[job_head_page] == CMD_CORRECT);
  assign cmd_regs_correct_page = job_head_page;

endmodule
