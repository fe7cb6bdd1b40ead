module smie_keystore_tb #(
    parameter bit HAS_SEARCH = 1'b1
);
  import smie_pkg::*;

  localparam int unsigned NUM_COPIES = 3;
  localparam bit [NUM_COPIES-1:0] COPY_PRESENT = {HAS_SEARCH, 2'b11};
  localparam int unsigned KEYUSE_W = 10;
  localparam int unsigned MAX_READER_LAG = 3;
  localparam int unsigned TIMEOUT_CYCLES = 2000;
  // a command is taken in any cycle once the 64 rows are zeroized, 4x margin
  localparam int unsigned CMD_WAIT = 4 * (NUM_SLOTS + 8);

  logic                                             clk;
  logic                                             rst_n;
  logic                                             keystore_top_ready;
  logic                                             cmd_valid;
  smie_ks_cmd_t                                     cmd;
  logic                                             cmd_ready;
  logic                                             done_valid;
  smie_ks_status_e                                  done_status;
  logic            [  DOMAIN_W-1:0]                 done_page;
  logic            [ NUM_SLOTS-1:0]                 slot_bound;
  logic            [ NUM_SLOTS-1:0]                 slot_usable;
  logic            [ NUM_SLOTS-1:0]                 slot_hold;
  logic            [ NUM_SLOTS-1:0]                 slot_closing;
  logic            [ NUM_SLOTS-1:0][  DOMAIN_W-1:0] slot_domain;
  logic            [ NUM_SLOTS-1:0][     GEN_W-1:0] slot_gen;
  logic            [ NUM_SLOTS-1:0][  WEIGHT_W-1:0] slot_weight;
  logic            [ NUM_SLOTS-1:0][     CAP_W-1:0] slot_max_rd;
  logic            [ NUM_SLOTS-1:0][     CAP_W-1:0] slot_max_wr;
  logic                                             pick_valid;
  logic            [    SLOT_W-1:0]                 pick_slot;
  logic                                             pick_refuse;
  logic                                             mac_valid;
  smie_mac_out_t                                    mac_out;
  logic            [ NUM_PORTS-1:0]                 rdone_valid;
  logic            [ NUM_PORTS-1:0][    SLOT_W-1:0] rdone_slot;
  logic            [    SLOT_W-1:0]                 query_slot;
  logic                                             slot_live;
  logic            [NUM_COPIES-1:0]                 rd_en;
  logic            [NUM_COPIES-1:0][    SLOT_W-1:0] rd_slot;
  logic            [NUM_COPIES-1:0][KEY_PAIR_W-1:0] rd_key;
  logic            [NUM_COPIES-1:0]                 block;

  smie_keystore #(
      .SMIE_HAS_SEARCH(HAS_SEARCH)
  ) dut (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .keystore_top_ready          (keystore_top_ready),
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
      .arb_keystore_pick_refuse    (pick_refuse),
      .mac_keystore_out_valid      (mac_valid),
      .mac_keystore_out            (mac_out),
      .ingress_keystore_rdone_valid(rdone_valid),
      .ingress_keystore_rdone_slot (rdone_slot),
      .keystore_optable_query_slot (query_slot),
      .optable_keystore_slot_live  (slot_live),
      .tweak_keystore_rd_en        (rd_en[0]),
      .tweak_keystore_rd_slot      (rd_slot[0]),
      .keystore_tweak_rd_key       (rd_key[0]),
      .keystore_tweak_block        (block[0]),
      .mac_keystore_rd_en          (rd_en[1]),
      .mac_keystore_rd_slot        (rd_slot[1]),
      .keystore_mac_rd_key         (rd_key[1]),
      .keystore_mac_block          (block[1]),
      .search_keystore_rd_en       (rd_en[2]),
      .search_keystore_rd_slot     (rd_slot[2]),
      .keystore_search_rd_key      (rd_key[2]),
      .keystore_search_block       (block[2])
  );

  // results
  int unsigned passed;
  int unsigned failed;
  longint unsigned cycle;

  // +stop_at_failure ends the run at the first failing check, for planted-fault runs
  bit stop_at_failure = $test$plusargs("stop_at_failure");

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL cycle %0d: %s", cycle, what);
      if (stop_at_failure) $fatal(1, "stopped at the first failing check");
    end
  endfunction

  // reference model
  typedef struct {
    bit                  bound;
    bit                  key_valid;
    bit                  closing;
    bit                  hold;
    bit [DOMAIN_W-1:0]   domain;
    bit [GEN_W-1:0]      gen;
    bit [WEIGHT_W-1:0]   weight;
    bit [CAP_W-1:0]      max_rd;
    bit [CAP_W-1:0]      max_wr;
    bit [KEY_PAIR_W-1:0] key;
  } model_slot_t;

  model_slot_t     model         [NUM_SLOTS];
  int              model_keyuse  [NUM_SLOTS];
  bit              live_slots    [NUM_SLOTS];
  longint unsigned last_dec_cycle[NUM_SLOTS];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // op table query answered one cycle later
  always_ff @(posedge clk) begin
    slot_live <= live_slots[query_slot];
  end

  // readers keep reading for a few cycles after block rises, as the pipelines may
  int unsigned                              reader_lag    [NUM_COPIES];
  int unsigned                              reader_blocked[NUM_COPIES];
  bit                                       reader_enable;
  bit          [NUM_COPIES-1:0]             check_pending;
  bit          [NUM_COPIES-1:0][SLOT_W-1:0] read_slot;
  int unsigned                              reads_checked;
  int unsigned                              lag_reads;

  always @(negedge clk) begin
    for (int c = 0; c < NUM_COPIES; c++) begin
      if (!reader_enable || !COPY_PRESENT[c]) continue;
      if (block[c]) begin
        reader_blocked[c]++;
      end else begin
        reader_blocked[c] = 0;
        reader_lag[c]     = $urandom_range(MAX_READER_LAG, 0);
      end
      rd_en[c] <= 1'b0;
      if ((!block[c] || (reader_blocked[c] <= reader_lag[c])) && ($urandom_range(3, 0) != 0)) begin
        rd_en[c]   <= 1'b1;
        rd_slot[c] <= SLOT_W'($urandom_range(NUM_SLOTS - 1, 0));
        if (block[c]) lag_reads++;
      end
    end
  end

  // read data against the model, written keys become visible when block falls
  // With several key writes pending, the one written is not known until its command
  // completes, so until then a read of either pending slot may return the old or new key.
  bit [NUM_COPIES-1:0] block_q;
  bit [KEY_PAIR_W-1:0] pending_keys[int];

  function automatic void expect_write(int slot, bit [KEY_PAIR_W-1:0] key);
    pending_keys[slot] = key;
  endfunction

  function automatic void written(int slot);
    if (pending_keys.exists(slot)) begin
      model[slot].key = pending_keys[slot];
      pending_keys.delete(slot);
    end
  endfunction

  always @(posedge clk) begin
    for (int c = 0; c < NUM_COPIES; c++) begin
      if (check_pending[c]) begin
        check((rd_key[c] == model[read_slot[c]].key) || (pending_keys.exists(read_slot[c]
              ) && (rd_key[c] == pending_keys[read_slot[c]])), $sformatf(
              "copy %0d slot %0d read %h, model %h",
              c,
              read_slot[c],
              rd_key[c],
              model[read_slot[c]].key
              ));
        reads_checked++;
      end
      check_pending[c] = rd_en[c];
      read_slot[c]    = rd_slot[c];
    end
    if (keystore_top_ready && block_q[0] && !block[0] && (pending_keys.num() == 1)) begin
      int slot;
      void'(pending_keys.first(slot));
      written(slot);
    end
    block_q = block;
  end

  // key writes only in a cycle with no read now or one cycle before
  bit [NUM_COPIES-1:0] rd_en_q;
  int unsigned ram_writes;

  always @(posedge clk) begin
    if (rst_n && dut.write_fire) begin
      ram_writes++;
      if ((rd_en | rd_en_q) != '0) begin
        check(0, "key ram written while a reader reads");
      end
    end
    rd_en_q <= rd_en;
  end

  // drivers
  task automatic idle_inputs();
    cmd_valid   = 1'b0;
    cmd         = '0;
    pick_valid  = 1'b0;
    pick_slot   = '0;
    pick_refuse = 1'b0;
    mac_valid   = 1'b0;
    mac_out     = '0;
    rdone_valid = '0;
    rdone_slot  = '0;
  endtask

  task automatic step(int unsigned cycles = 1);
    repeat (cycles) @(negedge clk);
  endtask

  // one cycle of key use events
  task automatic events(bit do_pick, int pslot, bit refuse, bit [NUM_PORTS-1:0] rvalid,
                        int rslot[NUM_PORTS], bit do_mac, smie_op_kind_e kind, int mslot,
                        bit merged = 1'b0, bit pass = 1'b1);
    pick_valid  = do_pick;
    pick_slot   = SLOT_W'(pslot);
    pick_refuse = refuse;
    if (do_pick && !refuse) model_keyuse[pslot]++;
    for (int p = 0; p < NUM_PORTS; p++) begin
      rdone_valid[p] = rvalid[p];
      rdone_slot[p]  = SLOT_W'(rslot[p]);
      if (rvalid[p]) begin
        model_keyuse[rslot[p]]--;
        last_dec_cycle[rslot[p]] = cycle;
      end
    end
    mac_valid         = do_mac;
    mac_out           = '0;
    mac_out.ctx.kind  = kind;
    mac_out.ctx.slot  = SLOT_W'(mslot);
    mac_out.merged    = merged;
    mac_out.tag_equal = pass;
    mac_out.gen_ok    = 1'b1;
    mac_out.data      = {16{$urandom()}};
    if (do_mac && ((kind != OP_READ) && ((kind != OP_PWRITE) || merged || !pass))) begin
      model_keyuse[mslot]--;
      last_dec_cycle[mslot] = cycle;
    end
    step();
    pick_valid  = 1'b0;
    rdone_valid = '0;
    mac_valid   = 1'b0;
  endtask

  task automatic pick(int slot, bit refuse = 1'b0);
    int none[NUM_PORTS] = '{default: 0};
    events(1'b1, slot, refuse, '0, none, 1'b0, OP_READ, 0);
  endtask

  task automatic rdone(int slot, int port = 0);
    int slots[NUM_PORTS] = '{default: 0};
    bit [NUM_PORTS-1:0] valid = '0;
    valid[port] = 1'b1;
    slots[port] = slot;
    events(1'b0, 0, 1'b0, valid, slots, 1'b0, OP_READ, 0);
  endtask

  task automatic macout(int slot, smie_op_kind_e kind, bit merged = 1'b0, bit pass = 1'b1);
    int none[NUM_PORTS] = '{default: 0};
    events(1'b0, 0, 1'b0, '0, none, 1'b1, kind, slot, merged, pass);
  endtask

  // command issue, returns once accepted
  task automatic issue(smie_ks_op_e op, int page, int slot, int domain = 0, int weight = 1,
                       int max_rd = 1, int max_wr = 1, bit [KEY_W-1:0] k1 = '0,
                       bit [KEY_W-1:0] k2 = '0);
    longint unsigned start;
    cmd_valid  = 1'b1;
    cmd        = '0;
    cmd.op     = op;
    cmd.page   = DOMAIN_W'(page);
    cmd.slot   = SLOT_W'(slot);
    cmd.domain = DOMAIN_W'(domain);
    cmd.weight = WEIGHT_W'(weight);
    cmd.max_rd = CAP_W'(max_rd);
    cmd.max_wr = CAP_W'(max_wr);
    cmd.k1     = k1;
    cmd.k2     = k2;
    check(!page_busy[page], $sformatf("page %0d issues with no command in progress", page));
    page_busy[page] = 1'b1;
    @(posedge clk);
    start = cycle;
    while (!cmd_ready && (cycle - start) < CMD_WAIT) @(posedge clk);
    check(cmd_ready, $sformatf(
          "issue: wait for cmd_ready: not over within its bound of %0d cycles from cycle %0d",
          CMD_WAIT,
          start
          ));
    @(negedge clk);
    cmd_valid = 1'b0;
    cmd       = '0;
  endtask

  // done reports by page
  typedef struct {
    smie_ks_status_e status;
    longint unsigned at;
  } done_t;

  done_t done_log [NUM_DOMAINS][$];
  bit    page_busy[NUM_DOMAINS];

  always @(posedge clk) begin
    if (rst_n && done_valid) begin
      check(page_busy[done_page], $sformatf("done for page %0d with a command", done_page));
      page_busy[done_page] = 1'b0;
      done_log[done_page].push_back('{done_status, cycle});
    end
  end

  function automatic bit is_done(int page);
    return done_log[page].size() != 0;
  endfunction

  task automatic wait_done(int page, output smie_ks_status_e status, output longint unsigned at);
    int unsigned waited = 0;
    while (!is_done(
        page
    ) && (waited < TIMEOUT_CYCLES)) begin
      step();
      waited++;
    end
    check(is_done(page), $sformatf("command of page %0d completes", page));
    status = KS_ST_BAD_ARG;
    at     = cycle;
    if (is_done(page)) begin
      done_t done = done_log[page].pop_front();
      status = done.status;
      at     = done.at;
    end
  endtask

  // expected status from the model
  function automatic smie_ks_status_e model_status(smie_ks_op_e op, int page, int slot, int domain,
                                                   int weight, int max_rd, int max_wr);
    case (op)
      KS_CMD_BIND: begin
        if (page != 0) return KS_ST_NOT_OWNER;
        if ((weight == 0) || (max_rd == 0) || (max_wr == 0)) return KS_ST_BAD_ARG;
        if (model[slot].closing) return KS_ST_BUSY;
        if (model[slot].bound && (model[slot].domain != domain)) return KS_ST_NOT_OWNER;
        return KS_ST_OK;
      end
      KS_CMD_RELEASE: begin
        if (!model[slot].bound) return (page == 0) ? KS_ST_NOT_BOUND : KS_ST_NOT_OWNER;
        if ((page != 0) && (model[slot].domain != page)) return KS_ST_NOT_OWNER;
        if (model[slot].closing || model[slot].hold) return KS_ST_BUSY;
        return KS_ST_OK;
      end
      default: begin
        if (!model[slot].bound || (model[slot].domain != page)) return KS_ST_NOT_OWNER;
        if (model[slot].closing || model[slot].hold) return KS_ST_BUSY;
        return KS_ST_OK;
      end
    endcase
  endfunction

  task automatic check_slot(int slot, string what);
    check(slot_bound[slot] == model[slot].bound, $sformatf("%s: slot %0d bound", what, slot));
    check(slot_usable[slot] == (model[slot].bound && model[slot].key_valid && !model[slot].closing),
          $sformatf("%s: slot %0d usable", what, slot));
    check(slot_gen[slot] == model[slot].gen, $sformatf("%s: slot %0d gen", what, slot));
    check((slot_hold[slot] == model[slot].hold) && (slot_closing[slot] == model[slot].closing),
          $sformatf("%s: slot %0d hold and closing", what, slot));
    if (model[slot].bound) begin
      check(slot_domain[slot] == model[slot].domain, $sformatf("%s: slot %0d domain", what, slot));
      check(
          (slot_weight[slot] == model[slot].weight) && (slot_max_rd[slot] == model[slot].max_rd)
            && (slot_max_wr[slot] == model[slot].max_wr),
          $sformatf("%s: slot %0d weight and caps", what, slot));
    end
  endtask

  task automatic check_counts(string what);
    int bad = 0;
    step(3);
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (int'(dut.keyuse_count[s]) != model_keyuse[s]) begin
        bad++;
        $display("  slot %0d count %0d, model %0d", s, dut.keyuse_count[s], model_keyuse[s]);
      end
    end
    check(bad == 0, $sformatf("%s: key use counts", what));
  endtask

  // bind, a refused bind leaves the slot as it was
  task automatic do_bind(int page, int slot, int domain, int weight, int max_rd, int max_wr);
    smie_ks_status_e status;
    smie_ks_status_e expected;
    longint unsigned at;
    expected = model_status(KS_CMD_BIND, page, slot, domain, weight, max_rd, max_wr);
    issue(KS_CMD_BIND, page, slot, domain, weight, max_rd, max_wr);
    wait_done(page, status, at);
    check(status == expected, $sformatf(
          "bind slot %0d page %0d: status %s, model %s", slot, page, status.name(), expected.name()
          ));
    if (expected == KS_ST_OK) begin
      if (!model[slot].bound) begin
        model[slot].bound     = 1'b1;
        model[slot].key_valid = 1'b0;
        model[slot].domain    = DOMAIN_W'(domain);
      end
      model[slot].weight = WEIGHT_W'(weight);
      model[slot].max_rd = CAP_W'(max_rd);
      model[slot].max_wr = CAP_W'(max_wr);
    end
    check_slot(slot, "bind");
  endtask

  // key load, returns the completion cycle
  task automatic do_keyload(int page, int slot, bit [KEY_W-1:0] k1, bit [KEY_W-1:0] k2,
                            output longint unsigned at);
    smie_ks_status_e status;
    smie_ks_status_e expected;
    expected = model_status(KS_CMD_KEYLOAD, page, slot, 0, 1, 1, 1);
    if (expected == KS_ST_OK) expect_write(slot, {k2, k1});
    issue(KS_CMD_KEYLOAD, page, slot, 0, 1, 1, 1, k1, k2);
    wait_done(page, status, at);
    written(slot);
    check(
        status == expected, $sformatf(
        "keyload slot %0d page %0d: status %s, model %s", slot, page, status.name(), expected.name()
        ));
    if (expected == KS_ST_OK) begin
      model[slot].gen++;
      model[slot].key_valid = 1'b1;
      model[slot].key       = {k2, k1};
    end
    check_slot(slot, "keyload");
  endtask

  function automatic bit [KEY_W-1:0] random_key();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  // every row of every copy through the tweak, mac and search read ports
  task automatic read_all_rows(string what);
    int unsigned bad = 0;
    reader_enable = 1'b0;
    step(2);
    for (int s = 0; s < NUM_SLOTS; s++) begin
      rd_en   = COPY_PRESENT;
      rd_slot = {NUM_COPIES{SLOT_W'(s)}};
      step();
      rd_en = '0;
      #1;
      for (int c = 0; c < NUM_COPIES; c++) begin
        if (COPY_PRESENT[c] && (rd_key[c] != model[s].key)) bad++;
      end
    end
    rd_en = '0;
    check(bad == 0, $sformatf("%s: %0d rows differ from the model", what, bad));
    reader_enable = 1'b1;
  endtask

  // tests
  task automatic test_reset();
    int unsigned ready_cycle = 0;
    longint unsigned start;
    check(!keystore_top_ready && (block == COPY_PRESENT) && !cmd_ready,
          "reset: blocked and not ready");
    start = cycle;
    while (!keystore_top_ready && (ready_cycle < 200)) begin
      check((block == COPY_PRESENT) && !cmd_ready, "zeroize: blocked");
      step();
      ready_cycle++;
    end
    check(keystore_top_ready, "ready rises after zeroization");
    check((ready_cycle >= NUM_SLOTS - 1) && (ready_cycle <= NUM_SLOTS + 8), $sformatf(
          "zeroization took %0d cycles", ready_cycle));
    step();
    check(block == '0, "block falls after zeroization");
    read_all_rows("zeroized");
    for (int s = 0; s < NUM_SLOTS; s++) check_slot(s, "after reset");
    $display("reset: ready after %0d cycles from cycle %0d", ready_cycle, start);
  endtask

  task automatic test_bind();
    do_bind(1, 5, 1, 2, 3, 4);
    do_bind(0, 5, 1, 0, 3, 4);
    do_bind(0, 5, 1, 2, 0, 4);
    do_bind(0, 5, 1, 2, 3, 0);
    do_bind(0, 5, 3, 4, 24, 12);
    do_bind(0, 5, 3, 7, 20, 10);
    do_bind(0, 5, 4, 1, 1, 1);
    do_bind(0, 6, 0, 1, 255, 255);
    do_bind(0, 7, 2, 255, 1, 1);
    for (int i = 0; i < 40; i++) begin
      do_bind($urandom_range(1, 0) ? 0 : $urandom_range(7, 0), $urandom_range(NUM_SLOTS - 1, 8),
              $urandom_range(7, 0), $urandom_range(3, 0), $urandom_range(3, 0), $urandom_range(3, 0
              ));
    end
  endtask

  task automatic test_keyload_simple();
    longint unsigned at;
    do_keyload(0, 5, random_key(), random_key(), at);
    do_keyload(4, 5, random_key(), random_key(), at);
    do_keyload(3, 40, random_key(), random_key(), at);
    do_keyload(3, 5, random_key(), random_key(), at);
    do_keyload(0, 6, random_key(), random_key(), at);
    do_keyload(2, 7, random_key(), random_key(), at);
    do_keyload(3, 5, random_key(), random_key(), at);
    check(slot_gen[5] == 8'd2, "two loads bump the generation twice");
    read_all_rows("after key loads");
  endtask

  // key load on slot 5 while reads and writes of slots 5, 6 and 7 are in flight
  task automatic test_keyload_in_flight();
    smie_ks_status_e status;
    longint unsigned at;
    longint unsigned issued;
    bit [KEY_W-1:0] k1 = random_key();
    bit [KEY_W-1:0] k2 = random_key();
    int ports[NUM_PORTS];
    int reads5 = 0;
    int writes5 = 0;

    for (int i = 0; i < 12; i++) begin
      pick(5);
      reads5++;
      pick(6);
      pick(7);
      pick(5, 1'b1);
    end
    for (int i = 0; i < 6; i++) begin
      pick(5);
      writes5++;
    end
    pick(5);
    check_counts("before the load");

    expect_write(5, {k2, k1});
    issue(KS_CMD_KEYLOAD, 3, 5, 0, 1, 1, 1, k1, k2);
    issued = cycle;
    step();
    check(slot_hold[5] && !slot_hold[6], "hold raised on the loaded slot only");

    // the arbiter may still pick within its pipeline
    pick(5);
    reads5++;
    pick(6);

    // the pwrite read that passes keeps its key use
    macout(5, OP_PWRITE, 1'b0, 1'b1);
    check(!done_valid, "load waits for the pwrite");
    for (int i = 0; i < 20; i++) begin
      check(!done_valid && slot_hold[5], "load waits while key use is not zero");
      check(model[5].key != {k2, k1}, "old key kept while waiting");
      pick(6);
    end

    macout(5, OP_PWRITE, 1'b1, 1'b1);
    for (int i = 1; i <= writes5; i++) begin
      macout(5, (i % 2) ? OP_WRITE : OP_WBACK);
      check(!done_valid, "load waits for the writes");
    end
    while (reads5 > 1) begin
      bit [NUM_PORTS-1:0] valid = '0;
      for (int p = 0; p < NUM_PORTS && reads5 > 1; p++) begin
        valid[p] = 1'b1;
        ports[p] = 5;
        reads5--;
      end
      events(1'b0, 0, 1'b0, valid, ports, 1'b1, OP_READ, 5);
      check(!done_valid, "load waits for the reads");
    end
    check_counts("one read left");
    check(!done_valid && slot_hold[5], "still waiting for the last read");
    step(10);
    check(!done_valid, "no completion with one read left");
    rdone(5, 3);
    wait_done(3, status, at);
    written(5);
    check(status == KS_ST_OK, $sformatf("in-flight load status %s", status.name()));
    check(at > last_dec_cycle[5], "load completes after the last key use");
    check(!slot_hold[5], "hold released");
    model[5].gen++;
    model[5].key = {k2, k1};
    check_slot(5, "in-flight load");
    $display("keyload in flight: issued %0d, done %0d, last use %0d", issued, at,
             last_dec_cycle[5]);

    // the other slots drain afterwards
    for (int i = 0; i < 12; i++) rdone(6, i % NUM_PORTS);
    for (int i = 0; i < 12; i++) macout(7, OP_SCRUB);
    for (int i = 0; i < 21; i++) macout(6, OP_RAW);
    check_counts("after the in-flight load");
    read_all_rows("after the in-flight load");
  endtask

  // picks that were already in the arbiter pipeline when hold rose are waited for
  task automatic test_keyload_pipeline_pick(int lag);
    smie_ks_status_e status;
    longint unsigned at;
    bit [KEY_W-1:0] k1 = random_key();
    bit [KEY_W-1:0] k2 = random_key();

    check(model_keyuse[5] == 0, "slot 5 idle before the load");
    expect_write(5, {k2, k1});
    issue(KS_CMD_KEYLOAD, 3, 5, 0, 1, 1, 1, k1, k2);
    step(1 + lag);
    pick(5);
    for (int i = 0; i < 10; i++) begin
      check(!done_valid && slot_hold[5], $sformatf("load waits for a pick %0d cycles late", lag));
      step();
    end
    macout(5, OP_WRITE);
    wait_done(3, status, at);
    written(5);
    check(status == KS_ST_OK, "pipeline pick load status");
    check(at > last_dec_cycle[5], "load completes after the late pick's use");
    model[5].gen++;
    model[5].key = {k2, k1};
    check_slot(5, "pipeline pick load");
  endtask

  // release of slot 7 with operations in flight and entries still in the op table
  task automatic test_release();
    smie_ks_status_e status;
    longint unsigned at;

    if (model[60].bound) begin
      issue(KS_CMD_RELEASE, 0, 60, 0);
      wait_done(0, status, at);
      check(status == KS_ST_OK, $sformatf("release of slot 60 from host: %s", status.name()));
      model[60].bound = 1'b0;
    end
    issue(KS_CMD_RELEASE, 0, 60, 0);
    wait_done(0, status, at);
    check(status == KS_ST_NOT_BOUND, $sformatf("host release of a free slot: %s", status.name()));
    issue(KS_CMD_RELEASE, 3, 60, 0);
    wait_done(3, status, at);
    check(status == KS_ST_NOT_OWNER, $sformatf("domain release of a free slot: %s", status.name()));
    issue(KS_CMD_RELEASE, 5, 7, 0);
    wait_done(5, status, at);
    check(status == KS_ST_NOT_OWNER, "release by another domain refused");
    check_slot(7, "refused release");

    for (int i = 0; i < 5; i++) pick(7);
    live_slots[7] = 1'b1;
    expect_write(7, '0);
    issue(KS_CMD_RELEASE, 2, 7, 0);
    step();
    check(slot_closing[7] && !slot_usable[7] && slot_bound[7], "release closes the slot");
    check(cmd_ready, "commands are taken while the release runs");
    pick(7, 1'b1);
    for (int i = 0; i < 4; i++) begin
      macout(7, OP_INIT);
      check(!done_valid, "release waits for key use");
    end
    step(5);
    check(block == '0, "key not written while key use is not zero");
    macout(7, OP_WRITE);
    step(12);
    check(!done_valid && slot_bound[7], "release waits for the op table");
    check(model[7].key == '0, "key zeroized before the op table drains");
    live_slots[7] = 1'b0;
    wait_done(2, status, at);
    written(7);
    check(status == KS_ST_OK, $sformatf("release status %s", status.name()));
    model[7].bound     = 1'b0;
    model[7].key_valid = 1'b0;
    check_slot(7, "released");
    check(!slot_closing[7], "closing cleared");
    read_all_rows("after release");

    // the slot can be bound again, without a key
    do_bind(0, 7, 6, 3, 3, 3);
    check(!slot_usable[7], "rebound slot has no key");
    do_keyload(6, 7, random_key(), random_key(), at);
    check(slot_usable[7], "rebound slot usable after a load");
  endtask

  // commands of several pages at once

  // a host release of the slot if another domain holds it, then a bind and a key load
  task automatic fresh_slot(int slot, int domain);
    smie_ks_status_e status;
    longint unsigned at;
    check(model_keyuse[slot] == 0, $sformatf("slot %0d has no key use", slot));
    if (model[slot].bound && (model[slot].domain != domain)) begin
      expect_write(slot, '0);
      issue(KS_CMD_RELEASE, 0, slot);
      wait_done(0, status, at);
      written(slot);
      check(status == KS_ST_OK, $sformatf("host release of slot %0d: %s", slot, status.name()));
      model[slot].bound     = 1'b0;
      model[slot].key_valid = 1'b0;
    end
    do_bind(0, slot, domain, 2, 8, 8);
    do_keyload(domain, slot, random_key(), random_key(), at);
  endtask

  // start a key load or release that the model expects to pass its check
  task automatic start_keyload(int page, int slot, bit [KEY_PAIR_W-1:0] key);
    check(model_status(KS_CMD_KEYLOAD, page, slot, 0, 1, 1, 1) == KS_ST_OK, $sformatf(
          "model takes the load of slot %0d", slot));
    expect_write(slot, key);
    model[slot].hold = 1'b1;
    issue(KS_CMD_KEYLOAD, page, slot, 0, 1, 1, 1, key[KEY_W-1:0], key[KEY_PAIR_W-1:KEY_W]);
  endtask

  task automatic start_release(int page, int slot);
    check(model_status(KS_CMD_RELEASE, page, slot, 0, 1, 1, 1) == KS_ST_OK, $sformatf(
          "model takes the release of slot %0d", slot));
    expect_write(slot, '0);
    model[slot].closing = 1'b1;
    issue(KS_CMD_RELEASE, page, slot);
  endtask

  // a load or a release that ends after the last key use of its slot
  task automatic finish_command(int page, int slot, string what, output longint unsigned at);
    smie_ks_status_e status;
    wait_done(page, status, at);
    check(status == KS_ST_OK, $sformatf("%s: status %s", what, status.name()));
    check(at > last_dec_cycle[slot], $sformatf("%s: done after the last key use", what));
    written(slot);
  endtask

  task automatic finish_keyload(int page, int slot, string what, output longint unsigned at);
    finish_command(page, slot, what, at);
    model[slot].hold      = 1'b0;
    model[slot].key_valid = 1'b1;
    model[slot].gen++;
    check_slot(slot, what);
  endtask

  task automatic finish_release(int page, int slot, string what, output longint unsigned at);
    finish_command(page, slot, what, at);
    model[slot].closing   = 1'b0;
    model[slot].bound     = 1'b0;
    model[slot].key_valid = 1'b0;
    check_slot(slot, what);
  endtask

  // a command refused at its check, the slot unchanged
  task automatic refused(smie_ks_op_e op, int page, int slot, smie_ks_status_e expected,
                         string what);
    smie_ks_status_e status;
    longint unsigned at;
    check(model_status(op, page, slot, model[slot].domain, 1, 1, 1) == expected, $sformatf(
          "%s: model status", what));
    issue(op, page, slot, model[slot].domain, 1, 1, 1, random_key(), random_key());
    wait_done(page, status, at);
    check(status == expected, $sformatf(
          "%s: status %s, expected %s", what, status.name(), expected.name()));
    check_slot(slot, what);
  endtask

  // the load of slot 50 waits for a read whose R is not taken, the load of slot 51 does not
  task automatic test_keyload_independent();
    longint unsigned at_a;
    longint unsigned at_b;
    longint unsigned at;
    bit [KEY_PAIR_W-1:0] key_a = {random_key(), random_key()};
    bit [KEY_PAIR_W-1:0] key_b = {random_key(), random_key()};
    bit [KEY_PAIR_W-1:0] old_a;
    bit [GEN_W-1:0] gen_a;

    fresh_slot(50, 2);
    fresh_slot(51, 4);
    fresh_slot(54, 6);
    old_a = model[50].key;
    gen_a = model[50].gen;

    pick(50);
    pick(51);
    pick(51);
    start_keyload(2, 50, key_a);
    start_keyload(4, 51, key_b);
    step();
    check(slot_hold[50] && slot_hold[51] && !slot_hold[54], "both loads hold their own slots");
    check_counts("two loads waiting");

    rdone(51, 1);
    macout(51, OP_WRITE);
    finish_keyload(4, 51, "load of slot 51 beside a stuck read", at_b);
    check(!is_done(2) && slot_hold[50], "load of slot 50 still waits");

    // other pages keep going while slot 50 waits
    do_bind(0, 51, 4, 5, 9, 9);
    do_bind(0, 50, 2, 3, 7, 7);
    do_keyload(4, 51, random_key(), random_key(), at);
    pick(54);
    start_release(6, 54);
    macout(54, OP_WBACK);
    finish_release(6, 54, "release beside a stuck read", at);
    for (int i = 0; i < 300; i++) begin
      pick(51);
      rdone(51, i % NUM_PORTS);
    end
    check(!is_done(2) && slot_hold[50], "load of slot 50 waits while its read is not answered");
    check((slot_gen[50] == gen_a) && (model[50].key == old_a), "slot 50 keeps its old key");
    check_slot(50, "slot 50 waiting");

    rdone(50, 2);
    finish_keyload(2, 50, "load of slot 50 after its read", at_a);
    check(at_b < at_a, "slot 51 loaded before slot 50");
    $display("independent loads: slot 51 done %0d, slot 50 done %0d", at_b, at_a);
    check_counts("independent loads");
    read_all_rows("independent loads");
  endtask

  // two releases at once, the second drains first and its slot frees while the first
  // still has entries in the op table
  task automatic test_release_two();
    longint unsigned at_a;
    longint unsigned at_b;

    fresh_slot(52, 5);
    fresh_slot(53, 6);
    pick(52);
    pick(52);
    pick(53);
    live_slots[52] = 1'b1;
    live_slots[53] = 1'b1;
    start_release(5, 52);
    start_release(0, 53);
    step();
    check_slot(52, "two releases");
    check_slot(53, "two releases");
    pick(52, 1'b1);
    pick(53, 1'b1);

    macout(52, OP_WRITE);
    macout(52, OP_SCRUB);
    step(15);
    check(!is_done(5) && !is_done(0), "both releases wait");
    macout(53, OP_RAW);
    step(15);
    check(!is_done(0) && slot_bound[53], "release of slot 53 waits for the op table");
    live_slots[53] = 1'b0;
    finish_release(0, 53, "release of slot 53", at_b);
    check(!is_done(5) && slot_bound[52] && slot_closing[52], "release of slot 52 still waits");
    step(20);
    check(!is_done(5), "release of slot 52 waits for the op table");
    live_slots[52] = 1'b0;
    finish_release(5, 52, "release of slot 52", at_a);
    check(at_b < at_a, "slot 53 freed before slot 52");
    check_counts("two releases");
    read_all_rows("two releases");
  endtask

  // a load and a release of different slots at once, the release finishes first
  task automatic test_keyload_and_release();
    longint unsigned at_a;
    longint unsigned at_b;
    bit [KEY_PAIR_W-1:0] key = {random_key(), random_key()};

    fresh_slot(50, 2);
    fresh_slot(51, 4);
    pick(50);
    pick(51);
    live_slots[51] = 1'b1;
    start_keyload(2, 50, key);
    start_release(4, 51);
    step();
    check_slot(50, "load beside a release");
    check_slot(51, "release beside a load");

    rdone(51, 0);
    step(10);
    check(!is_done(4) && !is_done(2), "release waits for the op table, load for its key use");
    live_slots[51] = 1'b0;
    finish_release(4, 51, "release beside a load", at_b);
    check(!is_done(2) && slot_hold[50], "load still waits");
    macout(50, OP_PWRITE, 1'b1, 1'b1);
    finish_keyload(2, 50, "load beside a release", at_a);
    check(at_b < at_a, "release done before the load");
    check_counts("load and release");
    read_all_rows("load and release");
  endtask

  // a slot with a load or release in progress refuses a second one with BUSY
  task automatic test_busy_slot();
    longint unsigned at;

    fresh_slot(50, 2);
    pick(50);
    start_keyload(2, 50, {random_key(), random_key()});
    step();
    refused(KS_CMD_RELEASE, 0, 50, KS_ST_BUSY, "host release during a load");
    refused(KS_CMD_KEYLOAD, 3, 50, KS_ST_NOT_OWNER, "load by another domain during a load");
    do_bind(0, 50, 2, 4, 6, 6);
    check(slot_hold[50] && !is_done(2), "bind of the same domain leaves the load waiting");
    macout(50, OP_INIT);
    finish_keyload(2, 50, "load with refused commands beside it", at);

    pick(50);
    pick(50);
    start_release(0, 50);
    step();
    refused(KS_CMD_KEYLOAD, 2, 50, KS_ST_BUSY, "owner load during a release");
    refused(KS_CMD_RELEASE, 2, 50, KS_ST_BUSY, "owner release during a release");
    macout(50, OP_WRITE);
    rdone(50, 3);
    finish_release(0, 50, "release with refused commands beside it", at);

    fresh_slot(50, 2);
    pick(50);
    start_release(2, 50);
    step();
    refused(KS_CMD_BIND, 0, 50, KS_ST_BUSY, "bind during a release");
    refused(KS_CMD_RELEASE, 0, 50, KS_ST_BUSY, "host release during a release");
    rdone(50, 1);
    finish_release(2, 50, "owner release with refused commands beside it", at);
    check_counts("busy slot");
    read_all_rows("busy slot");
  endtask

  // random events against the model counts
  task automatic test_counters();
    int reads [$];
    int writes[$];
    for (int i = 0; i < 3000; i++) begin
      bit do_pick = ($urandom_range(2, 0) == 0);
      int pslot = $urandom_range(NUM_SLOTS - 1, 0);
      bit refuse = ($urandom_range(5, 0) == 0);
      bit [NUM_PORTS-1:0] valid = '0;
      int ports[NUM_PORTS] = '{default: 0};
      bit do_mac = 1'b0;
      smie_op_kind_e kind = OP_READ;
      int mslot = 0;
      bit merged = 1'b0;
      bit pass = 1'b1;

      if (do_pick && !refuse) begin
        if ($urandom_range(1, 0)) reads.push_back(pslot);
        else writes.push_back(pslot);
      end

      for (int p = 0; p < NUM_PORTS; p++) begin
        if ((reads.size() > 0) && ($urandom_range(3, 0) == 0)) begin
          int k = $urandom_range(reads.size() - 1, 0);
          valid[p] = 1'b1;
          ports[p] = reads[k];
          reads.delete(k);
        end
      end

      if ((writes.size() > 0) && ($urandom_range(2, 0) == 0)) begin
        int k = $urandom_range(writes.size() - 1, 0);
        do_mac = 1'b1;
        mslot  = writes[k];
        case ($urandom_range(
            5, 0
        ))
          0: kind = OP_WRITE;
          1: kind = OP_INIT;
          2: kind = OP_SCRUB;
          3: kind = OP_RAW;
          4: kind = OP_WBACK;
          default: kind = OP_PWRITE;
        endcase
        merged = $urandom_range(1, 0);
        pass   = $urandom_range(1, 0);
        if ((kind != OP_PWRITE) || merged || !pass) writes.delete(k);
      end else if ($urandom_range(4, 0) == 0) begin
        do_mac = 1'b1;
        mslot  = $urandom_range(NUM_SLOTS - 1, 0);
      end

      events(do_pick, pslot, refuse, valid, ports, do_mac, kind, mslot, merged, pass);
      if ((i % 500) == 499) check_counts($sformatf("random events %0d", i));
    end
    check_counts("random events");
  endtask

  initial begin
    passed        = 0;
    failed        = 0;
    cycle         = 0;
    reader_enable = 1'b0;
    rd_en         = '0;
    rd_slot       = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      model[s]          = '{default: '0};
      model_keyuse[s]   = 0;
      live_slots[s]     = 1'b0;
      last_dec_cycle[s] = 0;
    end
    idle_inputs();
    rst_n = 1'b0;
    step(3);
    rst_n = 1'b1;
    step();

    test_reset();
    reader_enable = 1'b1;
    test_bind();
    test_keyload_simple();
    test_keyload_in_flight();
    test_keyload_pipeline_pick(0);
    test_keyload_pipeline_pick(1);
    test_release();
    test_keyload_independent();
    test_release_two();
    test_keyload_and_release();
    test_busy_slot();
    test_counters();
    step(5);

    check(lag_reads > 0, $sformatf("readers read while blocked (%0d reads)", lag_reads));
    $display("%0d reads checked, %0d key ram write cycles", reads_checked, ram_writes);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule
