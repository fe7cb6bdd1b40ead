module smie_regs_tb #(
    parameter bit MINIMAL = 1'b0
);
  import smie_pkg::*;
  import smie_regs_pkg::*;

  localparam int unsigned TIMEOUT_CYCLES = 2000;
  // PREADY is low only in reset and while the 64 key rows are zeroized, 4x margin
  localparam int unsigned PREADY_WAIT = 4 * (NUM_SLOTS + 8);

  logic                                                     clk;
  logic                                                     rst_n;
  logic                                                     keystore_ready;
  logic                                                     psel;
  logic                                                     penable;
  logic                                                     pwrite;
  logic                [      APB_ADDR_W-1:0]               paddr;
  logic                [      APB_DATA_W-1:0]               pwdata;
  logic                [      APB_DATA_W-1:0]               prdata;
  logic                                                     pready;
  logic                                                     pslverr;
  logic                                                     cmd_valid;
  smie_ks_cmd_t                                             cmd;
  logic                                                     cmd_ready;
  logic                                                     done_valid;
  smie_ks_status_e                                          done_status;
  logic                [        DOMAIN_W-1:0]               done_page;
  logic                [       NUM_SLOTS-1:0]               slot_bound;
  logic                [       NUM_SLOTS-1:0]               slot_usable;
  logic                [       NUM_SLOTS-1:0]               slot_hold;
  logic                [       NUM_SLOTS-1:0]               slot_closing;
  logic                [       NUM_SLOTS-1:0][DOMAIN_W-1:0] slot_domain;
  logic                [       NUM_SLOTS-1:0][   GEN_W-1:0] slot_gen;
  logic                [       NUM_SLOTS-1:0][WEIGHT_W-1:0] slot_weight;
  logic                [       NUM_SLOTS-1:0][   CAP_W-1:0] slot_max_rd;
  logic                [       NUM_SLOTS-1:0][   CAP_W-1:0] slot_max_wr;
  logic                [        NUM_SRCS-1:0][WEIGHT_W-1:0] src_weight;
  logic                                                     pop_valid;
  logic                [        DOMAIN_W-1:0]               pop_domain;
  logic                                                     clear_valid;
  logic                [        DOMAIN_W-1:0]               clear_domain;
  logic                [     NUM_DOMAINS-1:0][FQ_CNT_W-1:0] fq_count;
  smie_fault_t         [     NUM_DOMAINS-1:0]               fq_head;
  logic                [     NUM_DOMAINS-1:0]               fq_overflow;
  logic                [     NUM_DOMAINS-1:0][  DROP_W-1:0] fq_drops;
  logic                [     NUM_DOMAINS-1:0]               irq;
  logic                                                     pick_valid;
  logic                [          SLOT_W-1:0]               pick_slot;
  logic                                                     mac_valid;
  smie_mac_out_t                                            mac_out;
  logic                                                     tweak_rd_en;
  logic                [          SLOT_W-1:0]               tweak_rd_slot;
  logic                [      KEY_PAIR_W-1:0]               tweak_rd_key;
  logic                                                     tweak_block;
  logic                                                     mac_block;
  logic                [      KEY_PAIR_W-1:0]               mac_rd_key;
  logic                [      KEY_PAIR_W-1:0]               search_rd_key;
  logic                                                     search_block;
  logic                [          SLOT_W-1:0]               query_slot;
  logic                                                     init_cmd_valid;
  smie_range_cmd_t                                          init_cmd;
  logic                                                     init_ready;
  logic                                                     init_done_valid;
  logic                [        DOMAIN_W-1:0]               init_done_page;
  smie_regs_status_e                                        init_done_status;
  logic                                                     scrub_cmd_valid;
  smie_range_cmd_t                                          scrub_cmd;
  logic                                                     scrub_enable;
  logic                [SCRUB_INTERVAL_W-1:0]               scrub_interval;
  logic                                                     search_cmd_valid;
  smie_search_cmd_t                                         search_cmd;
  logic                                                     search_done_valid;
  logic                [        DOMAIN_W-1:0]               search_done_page;
  smie_search_result_t                                      search_done_result;

  smie_regs #(
      .SMIE_HAS_SEARCH(!MINIMAL),
      .SMIE_HAS_SCRUB (!MINIMAL)
  ) dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .keystore_regs_ready      (keystore_ready),
      .psel                     (psel),
      .penable                  (penable),
      .pwrite                   (pwrite),
      .paddr                    (paddr),
      .pwdata                   (pwdata),
      .prdata                   (prdata),
      .pready                   (pready),
      .pslverr                  (pslverr),
      .regs_keystore_cmd_valid  (cmd_valid),
      .regs_keystore_cmd        (cmd),
      .keystore_regs_cmd_ready  (cmd_ready),
      .keystore_regs_done_valid (done_valid),
      .keystore_regs_done_status(done_status),
      .keystore_regs_done_page  (done_page),
      .keystore_regs_slot_bound (slot_bound),
      .keystore_regs_slot_domain(slot_domain),
      .keystore_regs_slot_usable(slot_usable),
      .regs_arb_src_weight      (src_weight),
      .regs_init_cmd_valid      (init_cmd_valid),
      .regs_init_cmd            (init_cmd),
      .init_regs_cmd_ready      (init_ready),
      .init_regs_done_valid     (init_done_valid),
      .init_regs_done_page      (init_done_page),
      .init_regs_done_status    (init_done_status),
      .regs_scrub_cmd_valid     (scrub_cmd_valid),
      .regs_scrub_cmd           (scrub_cmd),
      .regs_scrub_enable        (scrub_enable),
      .regs_scrub_interval      (scrub_interval),
      .regs_search_cmd_valid    (search_cmd_valid),
      .regs_search_cmd          (search_cmd),
      .search_regs_done_valid   (search_done_valid),
      .search_regs_done_page    (search_done_page),
      .search_regs_done_result  (search_done_result),
      .regs_faultq_pop_valid    (pop_valid),
      .regs_faultq_pop_domain   (pop_domain),
      .regs_faultq_clear_valid  (clear_valid),
      .regs_faultq_clear_domain (clear_domain),
      .faultq_regs_count        (fq_count),
      .faultq_regs_head         (fq_head),
      .faultq_regs_overflow     (fq_overflow),
      .faultq_regs_drops        (fq_drops),
      .irq                      (irq)
  );

  smie_keystore #(
      .SMIE_HAS_SEARCH(1'b1)
  ) u_keystore (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .keystore_top_ready          (keystore_ready),
      .regs_keystore_cmd_valid     (cmd_valid),
      .regs_keystore_cmd           (cmd),
      .keystore_regs_cmd_ready     (cmd_ready),
      .keystore_regs_done_valid    (done_valid),
      .keystore_regs_done_status   (done_status),
      .keystore_regs_done_page     (done_page),
      .keystore_slot_bound         (slot_bound),
      .keystore_slot_usable        (slot_usable),
      .keystore_slot_hold          (slot_hold),
      .keystore_slot_closing       (slot_closing),
      .keystore_slot_domain        (slot_domain),
      .keystore_slot_gen           (slot_gen),
      .keystore_slot_weight        (slot_weight),
      .keystore_slot_max_rd        (slot_max_rd),
      .keystore_slot_max_wr        (slot_max_wr),
      .arb_keystore_pick_valid     (pick_valid),
      .arb_keystore_pick_slot      (pick_slot),
      .arb_keystore_pick_refuse    (1'b0),
      .mac_keystore_out_valid      (mac_valid),
      .mac_keystore_out            (mac_out),
      .ingress_keystore_rdone_valid('0),
      .ingress_keystore_rdone_slot ('0),
      .keystore_optable_query_slot (query_slot),
      .optable_keystore_slot_live  (1'b0),
      .tweak_keystore_rd_en        (tweak_rd_en),
      .tweak_keystore_rd_slot      (tweak_rd_slot),
      .keystore_tweak_rd_key       (tweak_rd_key),
      .keystore_tweak_block        (tweak_block),
      .mac_keystore_rd_en          (1'b0),
      .mac_keystore_rd_slot        ('0),
      .keystore_mac_rd_key         (mac_rd_key),
      .keystore_mac_block          (mac_block),
      .search_keystore_rd_en       (1'b0),
      .search_keystore_rd_slot     ('0),
      .keystore_search_rd_key      (search_rd_key),
      .keystore_search_block       (search_block)
  );

  int unsigned passed;
  int unsigned failed;

  // +stop_at_failure ends the run at the first failing check, for planted-fault runs
  bit stop_at_failure = $test$plusargs("stop_at_failure");

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0t: %s", $time, what);
      if (stop_at_failure) $fatal(1, "stopped at the first failing check");
    end
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  longint unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // fault queue model, one queue of records per domain
  smie_fault_t fault_queue   [NUM_DOMAINS] [$];
  bit          fault_overflow[NUM_DOMAINS];
  int unsigned fault_drops   [NUM_DOMAINS];

  always @(posedge clk) begin
    if (rst_n && pop_valid) begin
      if (fault_queue[pop_domain].size() == 0) check(0, "pop of an empty queue");
      else void'(fault_queue[pop_domain].pop_front());
    end
    if (rst_n && clear_valid) begin
      fault_overflow[clear_domain] = 1'b0;
      fault_drops[clear_domain]    = 0;
    end
  end

  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      fq_count[d]    = FQ_CNT_W'(fault_queue[d].size());
      fq_head[d]     = (fault_queue[d].size() != 0) ? fault_queue[d][0] : '0;
      fq_overflow[d] = fault_overflow[d];
      fq_drops[d]    = DROP_W'(fault_drops[d]);
    end
  end

  task automatic file_fault(int domain, smie_fault_t record);
    @(negedge clk);
    if (fault_queue[domain].size() < FQ_DEPTH) begin
      fault_queue[domain].push_back(record);
    end else begin
      fault_overflow[domain] = 1'b1;
      fault_drops[domain]++;
    end
  endtask

  // apb master
  function automatic logic [APB_ADDR_W-1:0] address(int page, logic [REG_OFFSET_W-1:0] offset);
    return {DOMAIN_W'(page), offset};
  endfunction

  task automatic apb(bit write, int page, logic [REG_OFFSET_W-1:0] offset,
                     logic [APB_DATA_W-1:0] wdata, output logic [APB_DATA_W-1:0] rdata,
                     output bit error, output int waits, input bit hold = 1'b0);
    longint unsigned start;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = address(page, offset);
    pwdata  = wdata;
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    start   = cycle;
    @(posedge clk);
    while (!pready && waits < PREADY_WAIT) begin
      waits++;
      @(posedge clk);
    end
    check(pready, {
          $sformatf("apb: wait for pready at page %0d offset %h: ", page, offset),
          $sformatf("not over within its bound of %0d cycles from cycle %0d", PREADY_WAIT, start)
          });
    rdata = prdata;
    error = pslverr;
    if (hold) return;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  // a write, and a read set up in the cycle after its access phase
  task automatic expect_after_write(int page, logic [REG_OFFSET_W-1:0] offset,
                                    logic [APB_DATA_W-1:0] wdata,
                                    logic [REG_OFFSET_W-1:0] read_offset,
                                    logic [APB_DATA_W-1:0] expected, string what);
    logic [APB_DATA_W-1:0] data;
    bit error;
    int waits;
    apb(1'b1, page, offset, wdata, data, error, waits, 1'b1);
    check(!error, $sformatf("%s: write pslverr", what));
    apb(1'b0, page, read_offset, '0, data, error, waits);
    check(!error && (data == expected), $sformatf(
          "%s: page %0d offset %h read %h just after the write, expected %h", what, page,
          read_offset, data, expected));
  endtask

  task automatic wr(int page, logic [REG_OFFSET_W-1:0] offset, logic [APB_DATA_W-1:0] data,
                    bit expect_error = 1'b0);
    logic [APB_DATA_W-1:0] rdata;
    bit error;
    int waits;
    apb(1'b1, page, offset, data, rdata, error, waits);
    check(error == expect_error, $sformatf(
          "write page %0d offset %h: pslverr %0d", page, offset, error));
  endtask

  task automatic rd(int page, logic [REG_OFFSET_W-1:0] offset, output logic [APB_DATA_W-1:0] data,
                    input bit expect_error = 1'b0);
    bit error;
    int waits;
    apb(1'b0, page, offset, '0, data, error, waits);
    check(error == expect_error, $sformatf(
          "read page %0d offset %h: pslverr %0d", page, offset, error));
  endtask

  task automatic expect_read(int page, logic [REG_OFFSET_W-1:0] offset,
                             logic [APB_DATA_W-1:0] expected, string what);
    logic [APB_DATA_W-1:0] data;
    rd(page, offset, data);
    check(data == expected, $sformatf(
          "%s: page %0d offset %h read %h, expected %h", what, page, offset, data, expected));
  endtask

  // command, then poll CMD_STATUS until BUSY falls
  task automatic command(int page, smie_regs_cmd_e opcode, smie_regs_status_e expected,
                         string what);
    wr(page, REG_CMD, 32'(opcode));
    poll(page, expected, what);
  endtask

  task automatic poll(int page, smie_regs_status_e expected, string what);
    logic [APB_DATA_W-1:0] status;
    int polls = 0;
    do begin
      rd(page, REG_CMD_STATUS, status);
      polls++;
    end while (status[CMD_STATUS_BUSY_SHIFT] && (polls < TIMEOUT_CYCLES));
    check(status[CMD_STATUS_CODE_SHIFT+:CMD_STATUS_CODE_WIDTH] == expected, $sformatf(
          "%s: status %0d, expected %0d",
          what,
          status[CMD_STATUS_CODE_SHIFT+:CMD_STATUS_CODE_WIDTH],
          expected
          ));
  endtask

  task automatic bind_slot(int page, int slot, int domain, int weight, int max_rd, int max_wr,
                           smie_regs_status_e expected, string what);
    wr(page, REG_ARG_SLOT, 32'(slot));
    wr(page, REG_ARG_DOMAIN, 32'(domain));
    wr(page, REG_ARG_WEIGHT, 32'(weight));
    wr(page, REG_ARG_MAX_RD, 32'(max_rd));
    wr(page, REG_ARG_MAX_WR, 32'(max_wr));
    command(page, CMD_SLOT_BIND, expected, what);
  endtask

  task automatic stage_key(int page, logic [KEY_W-1:0] k1, logic [KEY_W-1:0] k2);
    for (int w = 0; w < 4; w++) begin
      wr(page, REG_KEY1_0 + REG_OFFSET_W'(4 * w), k1[32*w+:32]);
      wr(page, REG_KEY2_0 + REG_OFFSET_W'(4 * w), k2[32*w+:32]);
    end
  endtask

  // the key row through the tweak read port
  task automatic read_key(int slot, output logic [KEY_PAIR_W-1:0] key);
    @(negedge clk);
    tweak_rd_en   = 1'b1;
    tweak_rd_slot = SLOT_W'(slot);
    @(negedge clk);
    tweak_rd_en = 1'b0;
    key         = tweak_rd_key;
  endtask

  // initializer, scrubber and search models
  smie_range_cmd_t  init_seen  [$];
  smie_range_cmd_t  scrub_seen [$];
  smie_search_cmd_t search_seen[$];

  always @(posedge clk) begin
    if (rst_n && init_cmd_valid && init_ready) init_seen.push_back(init_cmd);
    if (rst_n && scrub_cmd_valid) scrub_seen.push_back(scrub_cmd);
    if (rst_n && search_cmd_valid) search_seen.push_back(search_cmd);
  end

  task automatic init_done(int page, smie_regs_status_e status);
    @(negedge clk);
    init_done_valid  = 1'b1;
    init_done_page   = DOMAIN_W'(page);
    init_done_status = status;
    @(negedge clk);
    init_done_valid = 1'b0;
  endtask

  task automatic search_done(int page, smie_search_result_t result);
    @(negedge clk);
    search_done_valid  = 1'b1;
    search_done_page   = DOMAIN_W'(page);
    search_done_result = result;
    @(negedge clk);
    search_done_valid = 1'b0;
  endtask

  task automatic range_args(int page, int slot, logic [ADDR_W-1:0] base, logic [31:0] lines);
    wr(page, REG_ARG_SLOT, 32'(slot));
    wr(page, REG_ARG_BASE_LO, base[31:0]);
    wr(page, REG_ARG_BASE_HI, 32'(base[39:32]));
    wr(page, REG_ARG_LINES, lines);
  endtask

  function automatic bit range_is(smie_range_cmd_t cmd, int page, int slot, logic [ADDR_W-1:0] base,
                                  logic [31:0] lines);
    return (cmd.page == DOMAIN_W'(page)) && (cmd.slot == SLOT_W'(slot))
        && (cmd.base == base[ADDR_W-1:LINE_OFFSET_W]) && (cmd.lines == lines);
  endfunction

  // the oldest job or command handed to the initializer or the scrubber
  task automatic expect_range(ref smie_range_cmd_t seen[$], input string name, input int page,
                              input int slot, input logic [ADDR_W-1:0] base,
                              input logic [31:0] lines, input string what);
    if (seen.size() == 0) begin
      check(0, $sformatf("%s: no %s", what, name));
    end else begin
      smie_range_cmd_t cmd = seen.pop_front();
      check(range_is(cmd, page, slot, base, lines), $sformatf("%s: %s %p", what, name, cmd));
    end
  endtask

  // init_range, scrub_region and correct on slot 12 of domain 3 and slot 13 of domain 5
  task automatic test_jobs();
    logic                [APB_DATA_W-1:0] data;
    smie_search_result_t                  result;
    smie_search_cmd_t                     job;
    int                                   waits;

    bind_slot(0, 13, 5, 1, 4, 4, STATUS_OK, "bind slot 13 to domain 5");
    stage_key(5, {4{32'h1313_1313}}, {4{32'h3131_3131}});
    wr(5, REG_ARG_SLOT, 32'd13);
    command(5, CMD_KEY_LOAD, STATUS_OK, "key load slot 13");
    bind_slot(0, 30, 3, 1, 4, 4, STATUS_OK, "bind slot 30 to domain 3 without a key");

    // init_range checks
    range_args(4, 12, 40'h40_0000_0000, 32'd16);
    command(4, CMD_INIT_RANGE, STATUS_NOT_OWNER, "init_range from another domain");
    range_args(3, 12, 40'h40_0000_0000, 32'd0);
    command(3, CMD_INIT_RANGE, STATUS_BAD_ARG, "init_range of zero lines");
    range_args(3, 12, 40'hFF_FFFF_FFC0, 32'd2);
    command(3, CMD_INIT_RANGE, STATUS_BAD_ARG, "init_range past the top");
    range_args(3, 30, 40'h40_0000_0000, 32'd16);
    command(3, CMD_INIT_RANGE, STATUS_BAD_ARG, "init_range of a slot without a key");
    check(init_seen.size() == 0, "refused init jobs are not handed over");

    // a job runs until the initializer reports its end
    range_args(3, 12, 40'hFF_FFFF_FFC0, 32'd1);
    wr(3, REG_CMD, 32'(CMD_INIT_RANGE));
    repeat (20) @(negedge clk);
    expect_read(3, REG_CMD_STATUS, 32'h103, "init_range busy until done");
    expect_range(init_seen, "init job", 3, 12, 40'hFF_FFFF_FFC0, 32'd1,
                 "last line of the address space");
    init_done(3, STATUS_OK);
    poll(3, STATUS_OK, "init_range done");

    // jobs of two pages are handed over in the order of their command writes
    @(negedge clk);
    init_ready = 1'b0;
    range_args(5, 13, 40'h00_0000_1000, 32'd65536);
    range_args(3, 12, 40'h04_0000_0000, 32'd7);
    wr(5, REG_CMD, 32'(CMD_INIT_RANGE));
    wr(3, REG_CMD, 32'(CMD_INIT_RANGE));
    repeat (10) @(negedge clk);
    check(init_seen.size() == 0, "jobs wait for the initializer");
    init_ready = 1'b1;
    repeat (10) @(negedge clk);
    expect_range(init_seen, "init job", 5, 13, 40'h00_0000_1000, 32'd65536, "first job");
    expect_range(init_seen, "init job", 3, 12, 40'h04_0000_0000, 32'd7, "second job");
    init_done(5, STATUS_NOT_BOUND);
    poll(5, STATUS_NOT_BOUND, "first job stopped by a release");
    expect_read(3, REG_CMD_STATUS, 32'h103, "second job still running");
    init_done(3, STATUS_OK);
    poll(3, STATUS_OK, "second job done");

    // scrub_region
    scrub_seen.delete();
    range_args(4, 12, 40'h40_0000_0000, 32'd16);
    command(4, CMD_SCRUB_REGION, MINIMAL ? STATUS_UNSUPPORTED : STATUS_NOT_OWNER,
            "scrub_region from another domain");
    range_args(3, 12, 40'hFF_FFFF_FF80, 32'd3);
    command(3, CMD_SCRUB_REGION, MINIMAL ? STATUS_UNSUPPORTED : STATUS_BAD_ARG,
            "scrub_region past the top");
    check(scrub_seen.size() == 0, "refused regions are not passed on");
    range_args(3, 12, 40'hFF_FFFF_FF80, 32'd2);
    command(3, CMD_SCRUB_REGION, MINIMAL ? STATUS_UNSUPPORTED : STATUS_OK,
            "scrub_region at the top");
    range_args(3, 30, 40'h00_0000_0000, 32'd0);
    command(3, CMD_SCRUB_REGION, MINIMAL ? STATUS_UNSUPPORTED : STATUS_OK,
            "scrub_region removal of a slot without a key");
    if (MINIMAL) begin
      check(scrub_seen.size() == 0, "no scrub command without the scrubber");
    end else begin
      expect_range(scrub_seen, "scrub command", 3, 12, 40'hFF_FFFF_FF80, 32'd2,
                   "region at the top");
      expect_range(scrub_seen, "scrub command", 3, 30, 40'h00_0000_0000, 32'd0, "region removal");
    end

    // correct
    search_seen.delete();
    wr(4, REG_ARG_MAX_WEIGHT, 32'd2);
    command(4, CMD_CORRECT, MINIMAL ? STATUS_UNSUPPORTED : STATUS_NOT_OWNER,
            "correct from another domain");
    range_args(3, 30, 40'h12_3456_7880, 32'd1);
    command(3, CMD_CORRECT, MINIMAL ? STATUS_UNSUPPORTED : STATUS_BAD_ARG,
            "correct of a slot without a key");
    range_args(3, 12, 40'h12_3456_7880, 32'd1);
    wr(3, REG_ARG_MAX_WEIGHT, 32'd2);
    command(3, CMD_CORRECT, MINIMAL ? STATUS_UNSUPPORTED : STATUS_OK, "correct accepted");
    if (MINIMAL) begin
      expect_read(3, REG_CORRECT_RESULT, 32'(CORRECT_UNSUPPORTED), "correct result");
      expect_read(2, REG_CORRECT_RESULT, 32'(CORRECT_IDLE), "correct result of another page");
      check(search_seen.size() == 0, "no search job without the search");
      return;
    end
    check(search_seen.size() == 1, "one search job");
    job = search_seen.pop_front();
    check(
        (job.page == 3) && (job.slot == 12) && (job.line == 34'h0_48D1_59E2)
          && (job.max_weight == 2),
        $sformatf("search job %p", job));
    expect_read(3, REG_CORRECT_RESULT, 32'(CORRECT_RUNNING), "result running");
    expect_read(4, REG_CORRECT_RESULT, 32'(CORRECT_IDLE), "another page stays idle");
    command(3, CMD_CORRECT, STATUS_BUSY, "second correct while running");
    check(search_seen.size() == 0, "busy correct starts no job");

    // a fixed result, seen only on its own page
    result             = '0;
    result.code        = 3'(CORRECT_FIXED);
    result.data_weight = 2'd2;
    result.flip_valid  = 3'b011;
    result.flip[0]     = 9'd17;
    result.flip[1]     = 9'd300;
    search_done(3, result);
    expect_read(3, REG_CORRECT_RESULT, 32'h202, "fixed with data weight 2");
    expect_read(3, REG_CORRECT_FLIP_0, 32'h8000_0011, "flip 0");
    expect_read(3, REG_CORRECT_FLIP_1, 32'h8000_012C, "flip 1");
    expect_read(3, REG_CORRECT_FLIP_2, 32'h0, "flip 2");
    expect_read(4, REG_CORRECT_FLIP_0, 32'h0, "flips of another page");
    expect_read(4, REG_CORRECT_RESULT, 32'(CORRECT_IDLE), "result of another page");

    // a new job clears the flips, and only a fixed result sets them
    command(3, CMD_CORRECT, STATUS_OK, "correct after a result");
    void'(search_seen.pop_front());
    expect_read(3, REG_CORRECT_RESULT, 32'(CORRECT_RUNNING), "running again");
    expect_read(3, REG_CORRECT_FLIP_0, 32'h0, "flips cleared");
    result.code = 3'(CORRECT_AMBIGUOUS);
    search_done(3, result);
    expect_read(3, REG_CORRECT_RESULT, 32'(CORRECT_AMBIGUOUS), "ambiguous");
    expect_read(3, REG_CORRECT_FLIP_1, 32'h0, "no flips on ambiguous");

    // jobs of two domains at once
    wr(5, REG_ARG_SLOT, 32'd13);
    wr(5, REG_ARG_BASE_LO, 32'h40);
    wr(5, REG_ARG_BASE_HI, 32'h0);
    wr(5, REG_CMD, 32'(CMD_CORRECT));
    wr(3, REG_CMD, 32'(CMD_CORRECT));
    poll(5, STATUS_OK, "correct of domain 5");
    poll(3, STATUS_OK, "correct of domain 3 beside it");
    check(search_seen.size() == 2, "two search jobs");
    check((search_seen[0].page == 5) && (search_seen[1].page == 3), "search jobs in order");
    result = '0;
    result.code = 3'(CORRECT_STALE);
    search_done(5, result);
    expect_read(5, REG_CORRECT_RESULT, 32'(CORRECT_STALE), "domain 5 stale");
    expect_read(3, REG_CORRECT_RESULT, 32'(CORRECT_RUNNING), "domain 3 still running");
    result.code = 3'(CORRECT_NONE);
    search_done(3, result);
    expect_read(3, REG_CORRECT_RESULT, 32'(CORRECT_NONE), "domain 3 none");
    search_seen.delete();
  endtask

  task automatic release_job_slots();
    wr(5, REG_ARG_SLOT, 32'd13);
    command(5, CMD_SLOT_RELEASE, STATUS_OK, "release slot 13");
    wr(3, REG_ARG_SLOT, 32'd30);
    command(3, CMD_SLOT_RELEASE, STATUS_OK, "release slot 30");
    wr(5, REG_ARG_SLOT, 32'd12);
  endtask

  // tests
  task automatic test_map();
    logic [APB_DATA_W-1:0] data;
    bit error;
    int waits;

    apb(1'b0, 0, REG_ID, '0, data, error, waits);
    check(waits >= 50, $sformatf("first access waits for zeroization (%0d cycles)", waits));
    check(data == 32'h534D_4945, "ID");
    for (int p = 0; p < NUM_PAGES; p++) expect_read(p, REG_ID, 32'h534D_4945, "ID on every page");
    expect_read(5, REG_CONFIG, MINIMAL ? 32'h0 : 32'h3, "CONFIG");

    for (int s = 0; s < 4; s++) begin
      expect_read(0, REG_PORT_WEIGHT_0 + REG_OFFSET_W'(4 * s), 32'd1, "port weight reset");
    end
    expect_read(0, REG_MAINT_WEIGHT, 32'd1, "maintenance weight reset");
    check(src_weight == {NUM_SRCS{8'd1}}, "weights at the arbiter after reset");
    expect_read(0, REG_SCRUB_INTERVAL, MINIMAL ? 32'd0 : 32'd1024, "scrub interval reset");
    expect_read(0, REG_SCRUB_CTRL, 32'd0, "scrub enable reset");
    expect_read(0, REG_CMD_STATUS, 32'd0, "command status reset");

    // unmapped offsets
    rd(0, 12'h084, data, 1'b1);
    rd(3, 12'hFFC, data, 1'b1);
    rd(0, 12'h900, data, 1'b1);
    wr(2, 12'h050, 32'hFFFF_FFFF, 1'b1);
    wr(0, 12'h828, 32'hFFFF_FFFF, 1'b1);

    // host registers seen from another page
    expect_read(3, REG_PORT_WEIGHT_0, 32'd0, "host register from page 3");
    expect_read(3, REG_SCRUB_INTERVAL, 32'd0, "host register from page 3");
    wr(3, REG_SCRUB_INTERVAL, 32'd77);
    wr(3, REG_SCRUB_CTRL, 32'd1);
    expect_read(0, REG_SCRUB_INTERVAL, MINIMAL ? 32'd0 : 32'd1024, "page 3 write ignored");
    expect_read(0, REG_SCRUB_CTRL, 32'd0, "page 3 write ignored");
    wr(0, REG_SCRUB_INTERVAL, 32'hFFFF_FFFF);
    wr(0, REG_SCRUB_CTRL, 32'hFFFF_FFFF);
    expect_read(0, REG_SCRUB_INTERVAL, MINIMAL ? 32'd0 : 32'h00FF_FFFF, "scrub interval field");
    expect_read(0, REG_SCRUB_CTRL, MINIMAL ? 32'd0 : 32'd1, "scrub enable field");
    if (!MINIMAL) begin
      check(scrub_enable && (scrub_interval == 24'hFF_FFFF), "scrub control at the scrubber");
    end

    // read-only registers ignore writes
    wr(0, REG_PORT_WEIGHT_1, 32'd9);
    expect_read(0, REG_PORT_WEIGHT_1, 32'd1, "port weight is read-only");

    // argument fields and write-only keys
    wr(4, REG_ARG_SLOT, 32'hFFFF_FFFF);
    wr(4, REG_ARG_DOMAIN, 32'hFFFF_FFFF);
    wr(4, REG_ARG_WEIGHT, 32'hFFFF_FFFF);
    wr(4, REG_ARG_MAX_RD, 32'hFFFF_FFFF);
    wr(4, REG_ARG_MAX_WR, 32'hFFFF_FFFF);
    wr(4, REG_ARG_BASE_LO, 32'hFFFF_FFFF);
    wr(4, REG_ARG_BASE_HI, 32'hFFFF_FFFF);
    wr(4, REG_ARG_LINES, 32'hFFFF_FFFF);
    wr(4, REG_ARG_MAX_WEIGHT, 32'hFFFF_FFFF);
    wr(4, REG_ARG_PORT, 32'hFFFF_FFFF);
    wr(4, REG_KEY1_2, 32'h1234_5678);
    expect_read(4, REG_ARG_SLOT, 32'h3F, "ARG_SLOT field");
    expect_read(4, REG_ARG_DOMAIN, 32'h7, "ARG_DOMAIN field");
    expect_read(4, REG_ARG_WEIGHT, 32'hFF, "ARG_WEIGHT field");
    expect_read(4, REG_ARG_MAX_RD, 32'hFF, "ARG_MAX_RD field");
    expect_read(4, REG_ARG_MAX_WR, 32'hFF, "ARG_MAX_WR field");
    expect_read(4, REG_ARG_BASE_LO, 32'hFFFF_FFC0, "ARG_BASE_LO field");
    expect_read(4, REG_ARG_BASE_HI, 32'hFF, "ARG_BASE_HI field");
    expect_read(4, REG_ARG_LINES, 32'hFFFF_FFFF, "ARG_LINES field");
    expect_read(4, REG_ARG_MAX_WEIGHT, 32'h3, "ARG_MAX_WEIGHT field");
    expect_read(4, REG_ARG_PORT, 32'h7, "ARG_PORT field");
    expect_read(4, REG_KEY1_2, 32'h0, "key staging reads zero");
    expect_read(5, REG_ARG_SLOT, 32'h0, "arguments are per page");
  endtask

  task automatic test_commands();
    logic [KEY_W-1:0] k1;
    logic [KEY_W-1:0] k2;
    logic [KEY_PAIR_W-1:0] key;
    logic [APB_DATA_W-1:0] data;

    bind_slot(2, 12, 3, 4, 24, 12, STATUS_NOT_OWNER, "bind from page 2");
    bind_slot(0, 12, 3, 0, 24, 12, STATUS_BAD_ARG, "bind with weight 0");
    bind_slot(0, 12, 3, 4, 24, 12, STATUS_OK, "bind slot 12 to domain 3");
    check(
        slot_bound[12] && (slot_domain[12] == 3) && (slot_weight[12] == 4)
          && (slot_max_rd[12] == 24) && (slot_max_wr[12] == 12),
        "slot 12 table entry");
    bind_slot(0, 12, 5, 4, 24, 12, STATUS_NOT_OWNER, "bind slot 12 to another domain");

    // slot status per page
    wr(0, REG_ARG_SLOT, 32'd12);
    wr(3, REG_ARG_SLOT, 32'd12);
    wr(6, REG_ARG_SLOT, 32'd12);
    expect_read(0, REG_SLOT_STATUS, 32'h301, "host sees slot 12");
    expect_read(3, REG_SLOT_STATUS, 32'h301, "owner sees slot 12");
    expect_read(6, REG_SLOT_STATUS, 32'h0, "other domain does not see slot 12");

    // key load, byte 4w of the key in bits [7:0] of word w
    k1 = 128'h0f0e0d0c_0b0a0908_07060504_03020100;
    k2 = 128'h1f1e1d1c_1b1a1918_17161514_13121110;
    stage_key(4, k1, k2);
    wr(4, REG_ARG_SLOT, 32'd12);
    command(4, CMD_KEY_LOAD, STATUS_NOT_OWNER, "key load from a page that does not own");
    stage_key(3, k1, k2);
    command(3, CMD_KEY_LOAD, STATUS_OK, "key load slot 12");
    read_key(12, key);
    check(key == {k2, k1}, $sformatf("slot 12 key row %h", key));
    for (int b = 0; b < 32; b++) begin
      check(key[8*b+:8] == 8'(b), $sformatf("key byte %0d", b));
    end
    check((slot_gen[12] == 1) && slot_usable[12], "generation and key valid after the load");

    // the staging words were cleared, so the next load writes zeros
    command(3, CMD_KEY_LOAD, STATUS_OK, "key load with cleared staging");
    read_key(12, key);
    check(key == '0, "cleared staging loads a zero key");

    // port weights
    wr(0, REG_ARG_PORT, 32'd2);
    wr(0, REG_ARG_WEIGHT, 32'd2);
    command(0, CMD_PORT_WEIGHT, STATUS_OK, "port 2 weight");
    expect_read(0, REG_PORT_WEIGHT_2, 32'd2, "port 2 weight register");
    check(src_weight[2] == 2, "port 2 weight at the arbiter");
    wr(0, REG_ARG_PORT, 32'd4);
    wr(0, REG_ARG_WEIGHT, 32'd9);
    command(0, CMD_PORT_WEIGHT, STATUS_OK, "maintenance weight");
    expect_read(0, REG_MAINT_WEIGHT, 32'd9, "maintenance weight register");
    check(src_weight[SRC_MAINT] == 9, "maintenance weight at the arbiter");
    wr(0, REG_ARG_PORT, 32'd5);
    command(0, CMD_PORT_WEIGHT, STATUS_BAD_ARG, "port 5");
    wr(0, REG_ARG_PORT, 32'd1);
    wr(0, REG_ARG_WEIGHT, 32'd0);
    command(0, CMD_PORT_WEIGHT, STATUS_BAD_ARG, "weight 0");
    wr(1, REG_ARG_PORT, 32'd1);
    wr(1, REG_ARG_WEIGHT, 32'd3);
    command(1, CMD_PORT_WEIGHT, STATUS_NOT_OWNER, "port weight from page 1");
    expect_read(0, REG_PORT_WEIGHT_1, 32'd1, "refused weights leave port 1");

    // maintenance jobs, then bad opcodes
    test_jobs();
    release_job_slots();
    command(3, CMD_NONE, STATUS_BAD_ARG, "opcode 0");
    command(3, smie_regs_cmd_e'(4'd9), STATUS_BAD_ARG, "opcode 9");

    // release from another domain, then from the owner
    command(5, CMD_SLOT_RELEASE, STATUS_NOT_OWNER, "release from page 5");
    wr(3, REG_ARG_SLOT, 32'd12);
    command(3, CMD_SLOT_RELEASE, STATUS_OK, "release by the owner");
    check(!slot_bound[12], "slot 12 free");
    expect_read(0, REG_SLOT_STATUS, 32'h0, "host sees slot 12 free");
    command(0, CMD_SLOT_RELEASE, STATUS_NOT_BOUND, "host release of a free slot");
  endtask

  // a register-block command holds BUSY for about four cycles, so the status read right
  // after the command write and the one after it both still see it running
  task automatic test_local_busy();
    logic [APB_DATA_W-1:0] status;

    wr(0, REG_ARG_PORT, 32'd3);
    wr(0, REG_ARG_WEIGHT, 32'd5);
    wr(0, REG_CMD, 32'(CMD_PORT_WEIGHT));
    for (int r = 0; r < 2; r++) begin
      rd(0, REG_CMD_STATUS, status);
      check(
          status[CMD_STATUS_BUSY_SHIFT] &&
              (status[CMD_STATUS_CODE_SHIFT+:CMD_STATUS_CODE_WIDTH] == STATUS_BUSY),
          $sformatf("port weight still running at status read %0d: %h", r, status));
    end
    poll(0, STATUS_OK, "port 3 weight");
    expect_read(0, REG_PORT_WEIGHT_3, 32'd5, "port 3 weight register");
  endtask

  // a key load that waits on key use, with commands of other pages running beside it
  task automatic test_busy();
    logic [APB_DATA_W-1:0] data;
    logic [KEY_PAIR_W-1:0] key;

    bind_slot(0, 20, 2, 1, 1, 1, STATUS_OK, "bind slot 20 to domain 2");
    @(negedge clk);
    pick_valid = 1'b1;
    pick_slot  = 6'd20;
    @(negedge clk);
    pick_valid = 1'b0;

    stage_key(2, {4{32'hA5A5_0001}}, {4{32'h5A5A_0002}});
    wr(2, REG_ARG_SLOT, 32'd20);
    wr(2, REG_CMD, 32'(CMD_KEY_LOAD));
    expect_read(2, REG_CMD_STATUS, 32'h103, "key load busy");

    // writes while busy are refused or ignored
    wr(2, REG_CMD, 32'(CMD_FAULT_POP));
    wr(2, REG_ARG_SLOT, 32'd21);
    wr(2, REG_KEY1_0, 32'hDEAD_BEEF);
    expect_read(2, REG_ARG_SLOT, 32'd20, "argument write ignored while busy");

    // other pages bind, load and release beside the waiting load, a third pops its queue
    wr(0, REG_ARG_SLOT, 32'd21);
    wr(0, REG_ARG_DOMAIN, 32'd2);
    wr(0, REG_ARG_WEIGHT, 32'd1);
    wr(0, REG_ARG_MAX_RD, 32'd1);
    wr(0, REG_ARG_MAX_WR, 32'd1);
    wr(0, REG_CMD, 32'(CMD_SLOT_BIND));
    command(6, CMD_FAULT_POP, STATUS_OK, "fault pop while the key store is busy");
    expect_read(0, REG_CMD_STATUS, 32'h000, "bind done beside the key load");
    check(slot_bound[21] && (slot_domain[21] == 2), "slot 21 bound");
    bind_slot(0, 22, 5, 1, 1, 1, STATUS_OK, "bind slot 22 to domain 5");
    stage_key(5, {4{32'h0505_0505}}, {4{32'h5050_5050}});
    wr(5, REG_ARG_SLOT, 32'd22);
    command(5, CMD_KEY_LOAD, STATUS_OK, "key load of slot 22 beside the waiting load");
    read_key(22, key);
    check(key == {{4{32'h5050_5050}}, {4{32'h0505_0505}}}, "slot 22 key row");
    wr(0, REG_ARG_SLOT, 32'd20);
    command(0, CMD_SLOT_RELEASE, STATUS_BUSY, "release of a slot with a load in progress");
    wr(5, REG_CMD, 32'(CMD_SLOT_RELEASE));
    wr(0, REG_ARG_SLOT, 32'd21);
    command(0, CMD_SLOT_RELEASE, STATUS_OK, "host release of slot 21");
    poll(5, STATUS_OK, "release of slot 22 by its owner");
    check(!slot_bound[21] && !slot_bound[22], "slots 21 and 22 free");
    expect_read(2, REG_CMD_STATUS, 32'h103, "key load still waits");
    check(slot_hold[20] && (slot_gen[20] == 0), "slot 20 held under its old generation");

    // the last key use ends the drain
    @(negedge clk);
    mac_valid        = 1'b1;
    mac_out          = '0;
    mac_out.ctx.kind = OP_WRITE;
    mac_out.ctx.slot = 6'd20;
    @(negedge clk);
    mac_valid = 1'b0;
    repeat (20) @(negedge clk);
    expect_read(2, REG_CMD_STATUS, 32'h000, "key load done");
    check(!slot_hold[20] && (slot_gen[20] == 1), "slot 20 loaded");
    read_key(20, key);
    check(key == {{4{32'h5A5A_0002}}, {4{32'hA5A5_0001}}}, "busy-time key write ignored");
  endtask

  task automatic test_faults();
    smie_fault_t record;
    logic [APB_DATA_W-1:0] data;

    expect_read(3, REG_IRQ_STATUS, 32'd0, "no fault pending");
    wr(3, REG_IRQ_ENABLE, 32'd1);
    check(irq == '0, "no interrupt without a record");

    record          = '0;
    record.kind     = FAULT_READ;
    record.syndrome = 7'd5;
    record.slot     = 6'd12;
    record.line     = 34'h2_1234_5678;
    file_fault(3, record);
    record.kind     = FAULT_DN_WRITE;
    record.syndrome = 7'd0;
    record.slot     = 6'd13;
    record.line     = 34'h1;
    file_fault(3, record);
    repeat (2) @(negedge clk);
    check(irq == 8'b0000_1000, "irq of domain 3");
    expect_read(3, REG_FAULT_STATUS, 32'd2, "two records queued");
    expect_read(4, REG_FAULT_STATUS, 32'd0, "domain 4 queue empty");
    expect_read(3, REG_IRQ_STATUS, 32'd1, "interrupt status");

    command(3, CMD_FAULT_POP, STATUS_OK, "pop first record");
    expect_read(3, REG_FAULT_ADDR_LO, 32'h8D15_9E00, "address low");
    expect_read(3, REG_FAULT_ADDR_HI, 32'h84, "address high");
    expect_read(3, REG_FAULT_INFO, 32'h8001_050C, "record fields");
    expect_read(4, REG_FAULT_INFO, 32'h0, "another page sees no record");
    command(3, CMD_FAULT_POP, STATUS_OK, "pop second record");
    expect_read(3, REG_FAULT_ADDR_LO, 32'h40, "address low of line 1");
    expect_read(3, REG_FAULT_INFO, 32'h8005_000D, "second record fields");
    command(3, CMD_FAULT_POP, STATUS_OK, "pop an empty queue");
    expect_read(3, REG_FAULT_INFO, 32'h0, "empty pop is not valid");
    expect_read(3, REG_FAULT_ADDR_LO, 32'h0, "empty pop clears the address");
    repeat (2) @(negedge clk);
    check(irq == '0, "irq falls with the queue empty");

    // overflow and drops
    for (int i = 0; i < FQ_DEPTH + 3; i++) file_fault(5, record);
    expect_read(5, REG_FAULT_STATUS, 32'h110, "full queue with overflow");
    expect_read(5, REG_FAULT_DROPS, 32'd3, "three drops");
    wr(5, REG_IRQ_ENABLE, 32'd1);
    repeat (2) @(negedge clk);
    check(irq == 8'b0010_0000, "irq of domain 5");
    wr(4, REG_FAULT_STATUS, 32'h100);
    expect_read(5, REG_FAULT_STATUS, 32'h110, "page 4 does not clear domain 5");
    wr(5, REG_FAULT_STATUS, 32'h0);
    expect_read(5, REG_FAULT_DROPS, 32'd3, "writing 0 keeps the drops");
    expect_after_write(5, REG_FAULT_STATUS, 32'h100, REG_FAULT_STATUS, 32'h010, "overflow cleared");
    expect_read(5, REG_FAULT_DROPS, 32'd0, "drops cleared");
    for (int i = 0; i < FQ_DEPTH; i++) command(5, CMD_FAULT_POP, STATUS_OK, "drain domain 5");
    expect_read(5, REG_FAULT_STATUS, 32'h0, "domain 5 empty");
    wr(5, REG_IRQ_ENABLE, 32'd0);
    repeat (2) @(negedge clk);
    check(irq == '0, "no interrupt left");
  endtask

  initial begin
    passed             = 0;
    failed             = 0;
    psel               = 1'b0;
    penable            = 1'b0;
    pwrite             = 1'b0;
    paddr              = '0;
    pwdata             = '0;
    pick_valid         = 1'b0;
    pick_slot          = '0;
    mac_valid          = 1'b0;
    mac_out            = '0;
    tweak_rd_en        = 1'b0;
    tweak_rd_slot      = '0;
    init_ready         = 1'b1;
    init_done_valid    = 1'b0;
    init_done_page     = '0;
    init_done_status   = STATUS_OK;
    search_done_valid  = 1'b0;
    search_done_page   = '0;
    search_done_result = '0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      fault_overflow[d] = 1'b0;
      fault_drops[d]    = 0;
    end
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    test_map();
    test_commands();
    test_local_busy();
    test_busy();
    test_faults();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule
