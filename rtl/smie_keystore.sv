module smie_keystore
  import smie_pkg::*;
#(
    parameter bit SMIE_HAS_SEARCH = 1'b1
) (
    input  logic clk,
    input  logic rst_n,
    output logic keystore_top_ready,

    // commands
    input  logic                           regs_keystore_cmd_valid,
    input  smie_ks_cmd_t                   regs_keystore_cmd,
    output logic                           keystore_regs_cmd_ready,
    output logic                           keystore_regs_done_valid,
    output smie_ks_status_e                keystore_regs_done_status,
    output logic            [DOMAIN_W-1:0] keystore_regs_done_page,

    // slot table
    output logic [NUM_SLOTS-1:0]               keystore_slot_bound,
    output logic [NUM_SLOTS-1:0]               keystore_slot_usable,
    output logic [NUM_SLOTS-1:0]               keystore_slot_hold,
    output logic [NUM_SLOTS-1:0]               keystore_slot_closing,
    output logic [NUM_SLOTS-1:0][DOMAIN_W-1:0] keystore_slot_domain,
    output logic [NUM_SLOTS-1:0][   GEN_W-1:0] keystore_slot_gen,
    output logic [NUM_SLOTS-1:0][WEIGHT_W-1:0] keystore_slot_weight,
    output logic [NUM_SLOTS-1:0][   CAP_W-1:0] keystore_slot_max_rd,
    output logic [NUM_SLOTS-1:0][   CAP_W-1:0] keystore_slot_max_wr,

    // key use events
    input logic                                      arb_keystore_pick_valid,
    input logic          [   SLOT_W-1:0]             arb_keystore_pick_slot,
    input logic                                      arb_keystore_pick_refuse,
    input logic                                      mac_keystore_out_valid,
    input smie_mac_out_t                             mac_keystore_out,
    input logic          [NUM_PORTS-1:0]             ingress_keystore_rdone_valid,
    input logic          [NUM_PORTS-1:0][SLOT_W-1:0] ingress_keystore_rdone_slot,

    // release query
    output logic [SLOT_W-1:0] keystore_optable_query_slot,
    input  logic              optable_keystore_slot_live,

    // key copy for the tweak pipeline
    input  logic                  tweak_keystore_rd_en,
    input  logic [    SLOT_W-1:0] tweak_keystore_rd_slot,
    output logic [KEY_PAIR_W-1:0] keystore_tweak_rd_key,
    output logic                  keystore_tweak_block,

    // key copy for the mac pipeline
    input  logic                  mac_keystore_rd_en,
    input  logic [    SLOT_W-1:0] mac_keystore_rd_slot,
    output logic [KEY_PAIR_W-1:0] keystore_mac_rd_key,
    output logic                  keystore_mac_block,

    // key copy for the correction search
    input  logic                  search_keystore_rd_en,
    input  logic [    SLOT_W-1:0] search_keystore_rd_slot,
    output logic [KEY_PAIR_W-1:0] keystore_search_rd_key,
    output logic                  keystore_search_block
);

  localparam int unsigned KEYUSE_W = 10;
  localparam int unsigned NUM_COPIES = 3;
  localparam int unsigned COPY_TWEAK = 0;
  localparam int unsigned COPY_MAC = 1;
  localparam int unsigned COPY_SEARCH = 2;
  localparam int unsigned NUM_PAGES = NUM_DOMAINS;
  localparam int unsigned QUEUE_CNT_W = $clog2(NUM_PAGES + 1);
  localparam int unsigned SETTLE_W = 3;

  // A pick can still reach the key store two cycles after hold or closing is seen by the
  // arbiter, and the use counters add one register, so the drain looks at the count only
  // after four cycles.
  localparam logic [SETTLE_W-1:0] DRAIN_SETTLE_CYCLES = SETTLE_W'(4);

  // the op table answers the query one or two cycles after the slot is set
  localparam logic [SETTLE_W-1:0] LIVE_SETTLE_CYCLES = SETTLE_W'(3);

  // page states, rtl/chk/smie_keystore_chk.sv uses the same values
  localparam int unsigned PAGE_STATE_W = 3;
  localparam logic [PAGE_STATE_W-1:0] PAGE_IDLE = 3'd0;
  localparam logic [PAGE_STATE_W-1:0] PAGE_CHECK = 3'd1;
  localparam logic [PAGE_STATE_W-1:0] PAGE_DRAIN = 3'd2;
  localparam logic [PAGE_STATE_W-1:0] PAGE_QUEUED = 3'd3;
  localparam logic [PAGE_STATE_W-1:0] PAGE_LIVE = 3'd4;
  localparam logic [PAGE_STATE_W-1:0] PAGE_DONE = 3'd5;

  typedef struct packed {
    logic                bound;
    logic                key_valid;
    logic                closing;
    logic                hold;
    logic [DOMAIN_W-1:0] domain;
    logic [GEN_W-1:0]    gen;
    logic [WEIGHT_W-1:0] weight;
    logic [CAP_W-1:0]    max_rd;
    logic [CAP_W-1:0]    max_wr;
  } smie_ks_slot_t;

  typedef struct packed {
    smie_ks_op_e         op;
    logic [DOMAIN_W-1:0] page;
    logic [SLOT_W-1:0]   slot;
    logic [DOMAIN_W-1:0] domain;
    logic [WEIGHT_W-1:0] weight;
    logic [CAP_W-1:0]    max_rd;
    logic [CAP_W-1:0]    max_wr;
  } smie_ks_check_t;

  // command intake and check
  logic                                                cmd_fire;
  logic                                                check_valid_q;
  smie_ks_check_t                                      check_q;
  logic                                                check_bound;
  logic                                                check_closing;
  logic                                                check_hold;
  logic            [   DOMAIN_W-1:0]                   check_domain;
  smie_ks_status_e                                     check_status;
  logic                                                check_ok;
  logic                                                ready_q;

  // pages, one command in progress each
  logic            [  NUM_PAGES-1:0][PAGE_STATE_W-1:0] page_state_q;
  logic            [  NUM_PAGES-1:0][PAGE_STATE_W-1:0] page_state_d;
  smie_ks_op_e     [  NUM_PAGES-1:0]                   page_op_q;
  logic            [  NUM_PAGES-1:0][      SLOT_W-1:0] page_slot_q;
  logic            [  NUM_PAGES-1:0][    SETTLE_W-1:0] page_settle_q;
  smie_ks_status_e [  NUM_PAGES-1:0]                   page_status_q;
  smie_ks_status_e [  NUM_PAGES-1:0]                   page_status_d;
  logic            [  NUM_PAGES-1:0][  KEY_PAIR_W-1:0] page_key_q;
  logic            [  NUM_PAGES-1:0]                   page_drained;

  // slot table
  smie_ks_slot_t   [  NUM_SLOTS-1:0]                   slot_q;
  logic            [  NUM_SLOTS-1:0][    KEYUSE_W-1:0] keyuse_count;
  logic            [  NUM_SLOTS-1:0]                   keyuse_zero;

  // drained pages wait here for the key write port
  logic                                                drain_push;
  logic            [   DOMAIN_W-1:0]                   drain_page;
  logic                                                write_queue_ready;
  logic                                                write_queue_valid;
  logic            [   DOMAIN_W-1:0]                   write_queue_page;
  // the queue holds at most one entry per page and never fills, so its count goes unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [QUEUE_CNT_W-1:0]                   write_queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // key writes
  logic                                                write_start;
  logic                                                write_pending_q;
  logic                                                write_block_q;
  logic                                                write_zeroize_q;
  logic                                                write_keyload_q;
  logic            [   DOMAIN_W-1:0]                   write_page_q;
  logic            [     SLOT_W-1:0]                   write_slot_q;
  logic            [ KEY_PAIR_W-1:0]                   write_key_q;
  logic                                                write_free;
  logic                                                write_fire;
  logic                                                write_done;
  logic                                                write_apply;
  logic            [ NUM_COPIES-1:0]                   copy_present;
  logic            [ NUM_COPIES-1:0]                   reader_rd_en;
  // the search slot goes unread in a build without the search
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [ NUM_COPIES-1:0][      SLOT_W-1:0] reader_rd_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [ NUM_COPIES-1:0]                   reader_rd_en_q;
  logic            [ NUM_COPIES-1:0][  KEY_PAIR_W-1:0] copy_rd_key;

  // op table query for releases
  logic            [  NUM_PAGES-1:0]                   live_request;
  logic                                                live_start;
  logic            [   DOMAIN_W-1:0]                   live_pick;
  logic                                                live_active_q;
  logic            [   DOMAIN_W-1:0]                   live_page_q;
  logic            [     SLOT_W-1:0]                   live_slot_q;
  logic            [   SETTLE_W-1:0]                   live_settle_q;
  logic            [   DOMAIN_W-1:0]                   live_rr_q;
  logic                                                live_answer;
  logic                                                live_free;

  // done reports
  logic            [  NUM_PAGES-1:0]                   done_request;
  logic                                                done_fire;
  logic            [   DOMAIN_W-1:0]                   done_pick;
  logic            [   DOMAIN_W-1:0]                   done_rr_q;
  logic                                                done_valid_q;
  smie_ks_status_e                                     done_status_q;
  logic            [   DOMAIN_W-1:0]                   done_page_q;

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

  // key use counters
  smie_keystore_keyuse #(
      .KEYUSE_W(KEYUSE_W)
  ) u_keyuse (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .arb_keyuse_pick_valid     (arb_keystore_pick_valid),
      .arb_keyuse_pick_slot      (arb_keystore_pick_slot),
      .arb_keyuse_pick_refuse    (arb_keystore_pick_refuse),
      .mac_keyuse_out_valid      (mac_keystore_out_valid),
      .mac_keyuse_out            (mac_keystore_out),
      .ingress_keyuse_rdone_valid(ingress_keystore_rdone_valid),
      .ingress_keyuse_rdone_slot (ingress_keystore_rdone_slot),
      .keyuse_keystore_count     (keyuse_count)
  );

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_keyuse_zero
    assign keyuse_zero[s] = (keyuse_count[s] == '0);
  end

  // command intake
  // Every page has at most one command in the key store, and a page is idle again before
  // the register block can send its next one, so a command is taken in any cycle.
  assign keystore_regs_cmd_ready = ready_q;
  assign cmd_fire = regs_keystore_cmd_valid && keystore_regs_cmd_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid_q <= 1'b0;
      check_q       <= '0;
    end else begin
      check_valid_q <= cmd_fire;
      if (cmd_fire) begin
        check_q.op     <= regs_keystore_cmd.op;
        check_q.page   <= regs_keystore_cmd.page;
        check_q.slot   <= regs_keystore_cmd.slot;
        check_q.domain <= regs_keystore_cmd.domain;
        check_q.weight <= regs_keystore_cmd.weight;
        check_q.max_rd <= regs_keystore_cmd.max_rd;
        check_q.max_wr <= regs_keystore_cmd.max_wr;
      end
    end
  end

  // command checks, one command per cycle against the slot table
  assign check_bound   = slot_q[check_q.slot].bound;
  assign check_closing = slot_q[check_q.slot].closing;
  assign check_hold    = slot_q[check_q.slot].hold;
  assign check_domain  = slot_q[check_q.slot].domain;

  always_comb begin
    check_status = KS_ST_OK;
    case (check_q.op)
      KS_CMD_BIND: begin
        if (check_q.page != DOMAIN_W'(0)) begin
          check_status = KS_ST_NOT_OWNER;
        end else if ((check_q.weight == '0) || (check_q.max_rd == '0)
                     || (check_q.max_wr == '0)) begin
          check_status = KS_ST_BAD_ARG;
        end else if (check_closing) begin
          check_status = KS_ST_BUSY;
        end else if (check_bound && (check_domain != check_q.domain)) begin
          check_status = KS_ST_NOT_OWNER;
        end
      end
      KS_CMD_RELEASE: begin
        if (!check_bound) begin
          check_status = (check_q.page == DOMAIN_W'(0)) ? KS_ST_NOT_BOUND : KS_ST_NOT_OWNER;
        end else if ((check_q.page != DOMAIN_W'(0)) && (check_domain != check_q.page)) begin
          check_status = KS_ST_NOT_OWNER;
        end else if (check_closing || check_hold) begin
          check_status = KS_ST_BUSY;
        end
      end
      KS_CMD_KEYLOAD: begin
        if (!check_bound || (check_domain != check_q.page)) begin
          check_status = KS_ST_NOT_OWNER;
        end else if (check_closing || check_hold) begin
          check_status = KS_ST_BUSY;
        end
      end
      default: check_status = KS_ST_BAD_ARG;
    endcase
  end

  assign check_ok = check_valid_q && (check_status == KS_ST_OK);

  // pages
  for (genvar p = 0; p < NUM_PAGES; p++) begin : g_page
    logic page_check;
    logic page_push;
    logic page_apply;
    logic page_free;
    logic page_report;

    assign page_check = check_valid_q && (check_q.page == DOMAIN_W'(p));
    assign page_push = drain_push && (drain_page == DOMAIN_W'(p));
    assign page_apply = write_apply && (write_page_q == DOMAIN_W'(p));
    assign page_free = live_free && (live_page_q == DOMAIN_W'(p));
    assign page_report = done_fire && (done_pick == DOMAIN_W'(p));

    assign page_drained[p] = (page_state_q[p] == PAGE_DRAIN)
        && (page_settle_q[p] >= DRAIN_SETTLE_CYCLES) && keyuse_zero[page_slot_q[p]];
    assign live_request[p] = (page_state_q[p] == PAGE_LIVE);
    assign done_request[p] = (page_state_q[p] == PAGE_DONE);

    always_comb begin
      page_state_d[p]  = page_state_q[p];
      page_status_d[p] = page_status_q[p];
      case (page_state_q[p])
        PAGE_IDLE: begin
          if (cmd_fire && (regs_keystore_cmd.page == DOMAIN_W'(p))) begin
            page_state_d[p] = PAGE_CHECK;
          end
        end
        PAGE_CHECK: begin
          if (page_check) begin
            page_status_d[p] = check_status;
            if ((check_status == KS_ST_OK) && (check_q.op != KS_CMD_BIND)) begin
              page_state_d[p] = PAGE_DRAIN;
            end else begin
              page_state_d[p] = PAGE_DONE;
            end
          end
        end
        PAGE_DRAIN: begin
          if (page_push) begin
            page_state_d[p] = PAGE_QUEUED;
          end
        end
        PAGE_QUEUED: begin
          if (page_apply) begin
            page_state_d[p] = (page_op_q[p] == KS_CMD_KEYLOAD) ? PAGE_DONE : PAGE_LIVE;
          end
        end
        PAGE_LIVE: begin
          if (page_free) begin
            page_state_d[p] = PAGE_DONE;
          end
        end
        PAGE_DONE: begin
          if (page_report) begin
            page_state_d[p] = PAGE_IDLE;
          end
        end
        default: page_state_d[p] = PAGE_IDLE;
      endcase
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        page_state_q[p]  <= PAGE_IDLE;
        page_status_q[p] <= KS_ST_OK;
        page_op_q[p]     <= KS_CMD_BIND;
        page_slot_q[p]   <= '0;
        page_settle_q[p] <= '0;
      end else begin
        page_state_q[p]  <= page_state_d[p];
        page_status_q[p] <= page_status_d[p];
        if (page_check) begin
          page_op_q[p]   <= check_q.op;
          page_slot_q[p] <= check_q.slot;
        end
        if (page_check) begin
          page_settle_q[p] <= '0;
        end else if ((page_state_q[p] == PAGE_DRAIN)
                     && (page_settle_q[p] < DRAIN_SETTLE_CYCLES)) begin
          page_settle_q[p] <= page_settle_q[p] + SETTLE_W'(1);
        end
      end
    end

    // staged keys of the page, kept only until they are written or the load is refused
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        page_key_q[p] <= '0;
      end else if (cmd_fire && (regs_keystore_cmd.page == DOMAIN_W'(p))
                   && (regs_keystore_cmd.op == KS_CMD_KEYLOAD)) begin
        page_key_q[p] <= {regs_keystore_cmd.k2, regs_keystore_cmd.k1};
      end else if (page_state_d[p] == PAGE_DONE) begin
        page_key_q[p] <= '0;
      end
    end
  end

  // slot table
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    logic          slot_check;
    logic          slot_apply;
    logic          slot_free;
    smie_ks_slot_t slot_d;

    assign slot_check = check_ok && (check_q.slot == SLOT_W'(s));
    assign slot_apply = write_apply && (write_slot_q == SLOT_W'(s));
    assign slot_free  = live_free && (live_slot_q == SLOT_W'(s));

    // a slot with a load or release in progress refuses every command that touches the
    // fields its load or release changes, so the three updates never collide
    always_comb begin
      slot_d = slot_q[s];
      if (slot_check) begin
        case (check_q.op)
          KS_CMD_BIND: begin
            if (!slot_q[s].bound) begin
              slot_d.bound     = 1'b1;
              slot_d.key_valid = 1'b0;
              slot_d.domain    = check_q.domain;
            end
            slot_d.weight = check_q.weight;
            slot_d.max_rd = check_q.max_rd;
            slot_d.max_wr = check_q.max_wr;
          end
          KS_CMD_RELEASE: slot_d.closing = 1'b1;
          default:        slot_d.hold = 1'b1;
        endcase
      end
      if (slot_apply) begin
        if (write_keyload_q) begin
          slot_d.gen       = slot_q[s].gen + GEN_W'(1);
          slot_d.key_valid = 1'b1;
          slot_d.hold      = 1'b0;
        end else begin
          slot_d.key_valid = 1'b0;
        end
      end
      if (slot_free) begin
        slot_d.bound   = 1'b0;
        slot_d.closing = 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_q[s] <= '0;
      end else if (slot_check || slot_apply || slot_free) begin
        slot_q[s] <= slot_d;
      end
    end

    assign keystore_slot_bound[s]   = slot_q[s].bound;
    assign keystore_slot_usable[s]  = slot_q[s].bound && slot_q[s].key_valid && !slot_q[s].closing;
    assign keystore_slot_hold[s]    = slot_q[s].hold;
    assign keystore_slot_closing[s] = slot_q[s].closing;
    assign keystore_slot_domain[s]  = slot_q[s].domain;
    assign keystore_slot_gen[s]     = slot_q[s].gen;
    assign keystore_slot_weight[s]  = slot_q[s].weight;
    assign keystore_slot_max_rd[s]  = slot_q[s].max_rd;
    assign keystore_slot_max_wr[s]  = slot_q[s].max_wr;
  end

  // drain completion
  // A drained count stays at zero, because the slot is held or closed, so pages that drain
  // in the same cycle enter the write queue one per cycle, lowest page first.
  always_comb begin
    drain_page = '0;
    for (int p = NUM_PAGES - 1; p >= 0; p--) begin
      if (page_drained[p]) begin
        drain_page = DOMAIN_W'(p);
      end
    end
  end

  assign drain_push = (page_drained != '0) && write_queue_ready;

  smie_fifo #(
      .DEPTH(NUM_PAGES),
      .WIDTH(DOMAIN_W)
  ) u_write_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(drain_push),
      .push_ready(write_queue_ready),
      .push_data (drain_page),
      .pop_valid (write_queue_valid),
      .pop_ready (write_start),
      .pop_data  (write_queue_page),
      .count     (write_queue_count)
  );

  // key writes, one slot at a time in drain order
  // Every copy is written in the same cycle, once block has been up for a cycle and no reader
  // has read in this cycle or the one before, so a read in flight keeps its data.
  assign copy_present = {SMIE_HAS_SEARCH, 1'b1, 1'b1};
  assign reader_rd_en = {search_keystore_rd_en, mac_keystore_rd_en, tweak_keystore_rd_en};
  assign reader_rd_slot = {search_keystore_rd_slot, mac_keystore_rd_slot, tweak_keystore_rd_slot};

  assign write_start = !write_pending_q && write_queue_valid;
  assign write_free = write_block_q && !(|(copy_present & (reader_rd_en | reader_rd_en_q)));
  assign write_fire = write_pending_q && write_free;
  assign write_done = write_fire && (!write_zeroize_q || (write_slot_q == SLOT_W'(NUM_SLOTS - 1)));
  assign write_apply = write_done && !write_zeroize_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pending_q <= 1'b1;
      write_block_q   <= 1'b1;
      write_zeroize_q <= 1'b1;
      write_keyload_q <= 1'b0;
      write_page_q    <= '0;
      write_slot_q    <= '0;
      reader_rd_en_q  <= '0;
      ready_q         <= 1'b0;
    end else begin
      reader_rd_en_q <= reader_rd_en & copy_present;
      write_block_q  <= write_pending_q && !write_done;
      if (write_start) begin
        write_pending_q <= 1'b1;
        write_keyload_q <= (page_op_q[write_queue_page] == KS_CMD_KEYLOAD);
        write_page_q    <= write_queue_page;
        write_slot_q    <= page_slot_q[write_queue_page];
      end else if (write_done) begin
        write_pending_q <= 1'b0;
        write_zeroize_q <= 1'b0;
      end else if (write_fire) begin
        write_slot_q <= write_slot_q + SLOT_W'(1);
      end
      if (write_done && write_zeroize_q) begin
        ready_q <= 1'b1;
      end
    end
  end

  // zeroization and release write zeros
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_key_q <= '0;
    end else if (write_start) begin
      write_key_q <= (page_op_q[write_queue_page] == KS_CMD_KEYLOAD)
          ? page_key_q[write_queue_page] : '0;
    end else if (write_done) begin
      write_key_q <= '0;
    end
  end

  // ram copies
  for (genvar c = 0; c < NUM_COPIES; c++) begin : g_copy
    if ((c != COPY_SEARCH) || SMIE_HAS_SEARCH) begin : g_ram
      smie_ram_1p #(
          .DEPTH(NUM_SLOTS),
          .WIDTH(KEY_PAIR_W)
      ) u_ram (
          .clk    (clk),
          .en     (reader_rd_en[c] || write_fire),
          .wr_en  (write_fire),
          .addr   (write_fire ? write_slot_q : reader_rd_slot[c]),
          .wr_data(write_key_q),
          .rd_data(copy_rd_key[c])
      );
    end else begin : g_none
      assign copy_rd_key[c] = '0;
    end
  end

  assign keystore_tweak_rd_key  = copy_rd_key[COPY_TWEAK];
  assign keystore_mac_rd_key    = copy_rd_key[COPY_MAC];
  assign keystore_search_rd_key = copy_rd_key[COPY_SEARCH];
  assign keystore_tweak_block   = write_block_q;
  assign keystore_mac_block     = write_block_q;
  assign keystore_search_block  = write_block_q && SMIE_HAS_SEARCH;

  // op table query, one releasing slot at a time in turn
  // A slot that still has live entries goes to the back of the turn, so one busy slot does
  // not hold up the release of another.
  assign live_start             = !live_active_q && (live_request != '0);
  assign live_pick              = rr_pick(live_request, live_rr_q);
  assign live_answer            = live_active_q && (live_settle_q >= LIVE_SETTLE_CYCLES);
  assign live_free              = live_answer && !optable_keystore_slot_live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_active_q <= 1'b0;
      live_page_q   <= '0;
      live_slot_q   <= '0;
      live_settle_q <= '0;
      live_rr_q     <= '0;
    end else begin
      if (live_start) begin
        live_active_q <= 1'b1;
        live_page_q   <= live_pick;
        live_slot_q   <= page_slot_q[live_pick];
        live_settle_q <= '0;
      end else if (live_answer) begin
        live_active_q <= 1'b0;
        live_rr_q     <= live_page_q + DOMAIN_W'(1);
      end else if (live_active_q) begin
        live_settle_q <= live_settle_q + SETTLE_W'(1);
      end
    end
  end

  assign keystore_optable_query_slot = live_slot_q;

  // done reports, one per cycle
  assign done_fire = (done_request != '0);
  assign done_pick = rr_pick(done_request, done_rr_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q  <= 1'b0;
      done_status_q <= KS_ST_OK;
      done_page_q   <= '0;
      done_rr_q     <= '0;
    end else begin
      done_valid_q <= done_fire;
      if (done_fire) begin
        done_status_q <= page_status_q[done_pick];
        done_page_q   <= done_pick;
        done_rr_q     <= done_pick + DOMAIN_W'(1);
      end
    end
  end

  assign keystore_regs_done_valid  = done_valid_q;
  assign keystore_regs_done_status = done_status_q;
  assign keystore_regs_done_page   = done_page_q;
  assign keystore_top_ready        = ready_q;

endmodule
