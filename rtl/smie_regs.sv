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

  localparam int unsigned PORT_ARG_W = ARG_PORT_WIDTH;
  localparam int unsigned INTERVAL_W = SCRUB_INTERVAL_CYCLES_WIDTH;
  localparam int unsigned ADDR_LO_LINE_W = APB_DATA_W - LINE_OFFSET_W;
  localparam int unsigned ADDR_HI_LINE_W = LINE_W - ADDR_LO_LINE_W;

  typedef struct packed {
    logic              valid;
    smie_fault_kind_e  kind;
    logic [SYN_W-1:0]  syndrome;
    logic [SLOT_W-1:0] slot;
    logic [LINE_W-1:0] line;
  } smie_regs_fault_t;

  // apb
  logic                                                                apb_access;
  logic                                                                apb_write_fire;
  logic               [    DOMAIN_W-1:0]                               apb_page;
  logic               [REG_OFFSET_W-1:0]                               apb_offset;
  logic                                                                apb_host;
  logic                                                                apb_mapped;
  logic                                                                apb_host_only;
  logic               [  APB_DATA_W-1:0]                               apb_rdata_s0;
  logic               [  APB_DATA_W-1:0]                               apb_rdata_q;
  logic                                                                apb_error_q;
  logic                                                                reg_write;

  // per page state
  logic               [   NUM_PAGES-1:0]                               irq_enable_q;
  logic               [   NUM_PAGES-1:0]                               irq_q;
  smie_regs_fault_t   [   NUM_PAGES-1:0]                               fault_q;
  smie_regs_correct_e [   NUM_PAGES-1:0]                               correct_q;
  logic               [   NUM_PAGES-1:0][MAX_WEIGHT_W-1:0]             correct_weight_q;
  logic               [   NUM_PAGES-1:0][   MAX_FLIPS-1:0]             flip_valid_q;
  logic               [   NUM_PAGES-1:0][   MAX_FLIPS-1:0][FLIP_W-1:0] flip_q;

  // host state
  logic               [    NUM_SRCS-1:0][    WEIGHT_W-1:0]             src_weight_q;
  logic                                                                scrub_enable_q;
  logic               [  INTERVAL_W-1:0]                               scrub_interval_q;

  // command registers and sequencing
  logic               [  APB_DATA_W-1:0]                               cmd_regs_rdata_s0;
  logic                                                                cmd_regs_correct_start;
  logic                                                                cmd_regs_correct_unsupported;
  logic               [    DOMAIN_W-1:0]                               cmd_regs_correct_page;
  logic                                                                cmd_regs_pop;
  logic               [    DOMAIN_W-1:0]                               cmd_regs_pop_page;
  logic                                                                cmd_regs_weight_write;
  logic               [  PORT_ARG_W-1:0]                               cmd_regs_weight_port;
  logic               [    WEIGHT_W-1:0]                               cmd_regs_weight;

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
    smie_regs_fault_t fault;

    fault        = fault_q[apb_page];
    apb_rdata_s0 = '0;

    case (apb_offset)
      REG_ID:            apb_rdata_s0 = ID_VALUE;
      REG_CONFIG: begin
        apb_rdata_s0[CONFIG_HAS_SEARCH_SHIFT] = SMIE_HAS_SEARCH;
        apb_rdata_s0[CONFIG_HAS_SCRUB_SHIFT]  = SMIE_HAS_SCRUB;
      end
      REG_CMD_STATUS, REG_ARG_SLOT, REG_ARG_DOMAIN, REG_ARG_WEIGHT, REG_ARG_MAX_RD, REG_ARG_MAX_WR,
      REG_ARG_BASE_LO, REG_ARG_BASE_HI, REG_ARG_LINES, REG_ARG_MAX_WEIGHT, REG_ARG_PORT,
      REG_SLOT_STATUS: begin
        apb_rdata_s0 = cmd_regs_rdata_s0;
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

  assign apb_access     = psel && penable;
  assign pready         = apb_access && keystore_regs_ready;
  assign pslverr        = pready && apb_error_q;
  assign prdata         = pready ? apb_rdata_q : '0;
  assign apb_write_fire = pready && pwrite && apb_mapped;
  assign reg_write      = apb_write_fire && (!apb_host_only || apb_host);

  // command registers and sequencing
  smie_regs_cmd #(
      .SMIE_HAS_SEARCH(SMIE_HAS_SEARCH),
      .SMIE_HAS_SCRUB (SMIE_HAS_SCRUB)
  ) u_cmd (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .regs_cmd_page               (apb_page),
      .regs_cmd_offset             (apb_offset),
      .regs_cmd_host               (apb_host),
      .regs_cmd_reg_write          (reg_write),
      .regs_cmd_wdata              (pwdata),
      .cmd_regs_rdata_s0           (cmd_regs_rdata_s0),
      .regs_cmd_correct            (correct_q),
      .cmd_regs_correct_start      (cmd_regs_correct_start),
      .cmd_regs_correct_unsupported(cmd_regs_correct_unsupported),
      .cmd_regs_correct_page       (cmd_regs_correct_page),
      .cmd_regs_pop                (cmd_regs_pop),
      .cmd_regs_pop_page           (cmd_regs_pop_page),
      .cmd_regs_weight_write       (cmd_regs_weight_write),
      .cmd_regs_weight_port        (cmd_regs_weight_port),
      .cmd_regs_weight             (cmd_regs_weight),
      .regs_keystore_cmd_valid     (regs_keystore_cmd_valid),
      .regs_keystore_cmd           (regs_keystore_cmd),
      .keystore_regs_cmd_ready     (keystore_regs_cmd_ready),
      .keystore_regs_done_valid    (keystore_regs_done_valid),
      .keystore_regs_done_status   (keystore_regs_done_status),
      .keystore_regs_done_page     (keystore_regs_done_page),
      .keystore_regs_slot_bound    (keystore_regs_slot_bound),
      .keystore_regs_slot_domain   (keystore_regs_slot_domain),
      .keystore_regs_slot_usable   (keystore_regs_slot_usable),
      .regs_init_cmd_valid         (regs_init_cmd_valid),
      .regs_init_cmd               (regs_init_cmd),
      .init_regs_cmd_ready         (init_regs_cmd_ready),
      .init_regs_done_valid        (init_regs_done_valid),
      .init_regs_done_page         (init_regs_done_page),
      .init_regs_done_status       (init_regs_done_status),
      .regs_scrub_cmd_valid        (regs_scrub_cmd_valid),
      .regs_scrub_cmd              (regs_scrub_cmd),
      .regs_search_cmd_valid       (regs_search_cmd_valid),
      .regs_search_cmd             (regs_search_cmd),
      .regs_faultq_pop_valid       (regs_faultq_pop_valid),
      .regs_faultq_pop_domain      (regs_faultq_pop_domain),
      .faultq_regs_count           (faultq_regs_count)
  );

  for (genvar p = 0; p < NUM_PAGES; p++) begin : g_page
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
        if (cmd_regs_pop && (cmd_regs_pop_page == DOMAIN_W'(p))) begin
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
        if (cmd_regs_correct_start && (cmd_regs_correct_page == DOMAIN_W'(p))) begin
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
        end else if (cmd_regs_correct_unsupported && (cmd_regs_correct_page == DOMAIN_W'(p))) begin
          correct_q[p] <= CORRECT_UNSUPPORTED;
        end
      end
    end
  end

  assign irq = irq_q;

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
      if (cmd_regs_weight_write) begin
        src_weight_q[cmd_regs_weight_port] <= cmd_regs_weight;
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
  assign regs_scrub_enable   = scrub_enable_q;
  assign regs_scrub_interval = scrub_interval_q;

endmodule
