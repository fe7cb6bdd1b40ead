class smie_test;
  string   name;
  smie_env env;
  bit      uses_dut   = 1'b1;
  longint  max_cycles = 200000;

  function new(string test_name);
    name = test_name;
  endfunction

  virtual task run();
  endtask
endclass

class smie_env;
  virtual smie_tb_ctl_if ctl;
  virtual smie_tb_up_if  up_vif     [4];
  smie_axi_master        agents     [4];
  smie_ddr_model         ddr;
  smie_apb_driver        apb;
  smie_model             model;
  smie_scoreboard        sb;
  bit                    has_search;
  bit                    has_scrub;
  int                    errors;
  int                    hang_limit      = 20000;
  int                    error_limit     = 50;
  string                 test_name;

  function new(virtual smie_tb_ctl_if ctl_vif, virtual smie_tb_up_if up0, virtual smie_tb_up_if up1,
               virtual smie_tb_up_if up2, virtual smie_tb_up_if up3, virtual smie_tb_dn_if dn,
               virtual smie_tb_apb_if apb_vif);
    ctl = ctl_vif;
    up_vif[0] = up0;
    up_vif[1] = up1;
    up_vif[2] = up2;
    up_vif[3] = up3;
    model = new();
    ddr = new(dn, ctl);
    apb = new(apb_vif, ctl);
    sb = new(model, ddr, ctl);
    for (int p = 0; p < 4; p++) begin
      agents[p] = new(p, up_vif[p], ctl);
      sb.vif[p] = up_vif[p];
    end
    apb.idle();
  endfunction

  function void error(string text);
    errors++;
    $display("ERROR %s @%0d: %s", test_name, ctl.cycle, text);
  endfunction

  function int total_errors();
    return errors + sb.errors + ddr.errors + apb.errors;
  endfunction

  task cycles(int n);
    repeat (n) @(posedge ctl.clk);
  endtask

  // reset low for some cycles, released just after an edge
  task reset(int low_cycles = 8);
    @(posedge ctl.clk);
    #1;
    ctl.rst_n = 1'b0;
    cycles(low_cycles);
    #1;
    ctl.rst_n = 1'b1;
  endtask

  // firmware calls with the status the model predicts
  task bind_slot(int slot, int domain, int weight = 4, int max_rd = 24, int max_wr = 12,
                 int page = 0);
    int status;
    int expected;
    smie_slot_state s = model.slots[slot];
    if (page != 0) expected = int'(STATUS_NOT_OWNER);
    else if (weight == 0 || max_rd == 0 || max_wr == 0) expected = int'(STATUS_BAD_ARG);
    else if (s.bound && s.domain != domain) expected = int'(STATUS_NOT_OWNER);
    else expected = int'(STATUS_OK);
    apb.slot_bind(page, slot, domain, weight, max_rd, max_wr, status);
    if (status != expected)
      error($sformatf(
            "slot_bind(%0d, %0d, %0d, %0d, %0d) status %0d, expected %0d",
            slot,
            domain,
            weight,
            max_rd,
            max_wr,
            status,
            expected
            ));
    if (expected == int'(STATUS_OK)) model.bind_slot(slot, domain, weight, max_rd, max_wr);
  endtask

  task load_key(int slot, smie_blk_t k1, smie_blk_t k2, int page = -1);
    int status;
    int expected;
    if (page < 0) page = model.slots[slot].domain;
    expected = (model.slots[slot].bound && model.slots[slot].domain == page) ? int'(STATUS_OK) : int'(STATUS_NOT_OWNER);
    apb.key_load(page, slot, k1, k2, status);
    if (status != expected)
      error($sformatf(
            "key_load(%0d) on page %0d status %0d, expected %0d", slot, page, status, expected));
    if (expected == int'(STATUS_OK)) model.load_key(slot, k1, k2);
  endtask

  task release_slot(int slot, int page = 0);
    int status;
    int expected;
    smie_slot_state s = model.slots[slot];
    if (page == 0) expected = s.bound ? int'(STATUS_OK) : int'(STATUS_NOT_BOUND);
    else expected = (s.bound && s.domain == page) ? int'(STATUS_OK) : int'(STATUS_NOT_OWNER);
    if (expected == int'(STATUS_OK)) sb.fuzz_slot(slot);
    apb.slot_release(page, slot, status);
    if (status != expected)
      error($sformatf(
            "slot_release(%0d) on page %0d status %0d, expected %0d", slot, page, status, expected
            ));
    if (expected == int'(STATUS_OK)) model.release_slot(slot);
  endtask

  task port_weight(int port, int weight);
    int status;
    int expected = (port > 4 || weight == 0) ? int'(STATUS_BAD_ARG) : int'(STATUS_OK);
    apb.port_weight(port, weight, status);
    if (status != expected)
      error($sformatf(
            "port_weight(%0d, %0d) status %0d, expected %0d", port, weight, status, expected));
  endtask

  task setup_slot(int slot, int domain, int weight = 4, int max_rd = 24, int max_wr = 12);
    bind_slot(slot, domain, weight, max_rd, max_wr);
    load_key(slot, smie_blk_t'({$urandom(), $urandom(), $urandom(), $urandom()}), smie_blk_t'({
             $urandom(), $urandom(), $urandom(), $urandom()}));
  endtask

  // a line placed in memory with a valid tag, behind the engine's back
  function void preload(int slot, smie_line_addr_t line, bit [511:0] data);
    model.store(slot, line, data);
    ddr.mem[line] = model.mem[line];
  endfunction

  function void flip(smie_line_addr_t line, int data_bits[$], int tag_bits[$]);
    smie_mem_line_t l = model.peek(line);
    ddr.flip(line, data_bits, tag_bits);
    foreach (data_bits[i]) l.data[data_bits[i]] = ~l.data[data_bits[i]];
    foreach (tag_bits[i]) l.tag[tag_bits[i]] = ~l.tag[tag_bits[i]];
    model.mem[line] = l;
  endfunction

  function smie_axi_item read(int port, int slot, smie_line_addr_t line, int id = 0, int gap = 0);
    smie_axi_item item = new();
    item.id   = 8'(id);
    item.addr = {line, 6'b0};
    item.slot = slot;
    item.gap  = gap;
    agents[port].push(item);
    return item;
  endfunction

  function smie_axi_item write(int port, int slot, smie_line_addr_t line, int id = 0, int gap = 0,
                               bit [63:0] strb = '1);
    smie_axi_item item = new();
    item.is_write = 1'b1;
    item.id = 8'(id);
    item.addr = {line, 6'b0};
    item.slot = slot;
    item.gap = gap;
    item.strb = strb;
    agents[port].push(item);
    return item;
  endfunction

  function bit all_idle();
    for (int p = 0; p < 4; p++) if (!agents[p].idle_now()) return 1'b0;
    return sb.open_count == 0;
  endfunction

  // wait until every request is answered, and fail on a hang
  task wait_idle(int limit = 0);
    if (limit == 0) limit = hang_limit;
    sb.last_progress = ctl.cycle;
    while (!all_idle()) begin
      @(posedge ctl.clk);
      if (ctl.cycle - sb.last_progress > longint'(limit)) begin
        error($sformatf("hang: %0d requests open, no answer for %0d cycles", sb.open_count, limit));
        sb.check_closed();
        return;
      end
    end

    // a write is answered once queued, so wait for the memory side to go quiet
    while (ddr.rd_inflight != 0 || ddr.wr_inflight != 0 || ctl.cycle - ddr.last_activity < 300 ||
           ctl.cycle - sb.last_answer < 300) begin
      @(posedge ctl.clk);
      if (ctl.cycle - ddr.last_activity > longint'(limit)) begin
        error($sformatf(
              "hang: downstream %0d reads and %0d writes open", ddr.rd_inflight, ddr.wr_inflight));
        return;
      end
    end
  endtask

  // pop every domain's queue and match the records against the model
  task drain_faults();
    for (int d = 0; d < 8; d++) begin
      bit [31:0] status_word, drops_word;
      int count;
      int pops = 0;
      int mandatory = 0;
      int optional = 0;
      apb.read(d, REG_FAULT_STATUS, status_word);
      apb.read(d, REG_FAULT_DROPS, drops_word);
      count = int'(status_word & FAULT_STATUS_COUNT_MASK);
      forever begin
        int cmd_status, slot, syndrome, kind;
        bit valid;
        smie_line_addr_t line;
        smie_fault_rec found;
        apb.fault_pop(d, cmd_status, valid, line, slot, syndrome, kind);
        if (cmd_status != int'(STATUS_OK))
          error($sformatf("fault_pop on page %0d status %0d", d, cmd_status));
        if (!valid) break;
        pops++;
        if (!model.pop_match(d, line, slot, syndrome, kind, found))
          error($sformatf(
                "domain %0d: unexpected record line %0h slot %0d syndrome %0d kind %0d",
                d,
                line,
                slot,
                syndrome,
                kind
                ));
        if (pops > 16) begin
          error($sformatf("domain %0d: more than 16 records queued", d));
          break;
        end
      end
      if (pops != count)
        error($sformatf("domain %0d: status count %0d, popped %0d", d, count, pops));
      foreach (model.faults[d][i])
      if (model.faults[d][i].optional) optional++;
      else mandatory++;
      if (int'(drops_word[15:0]) < mandatory || int'(drops_word[15:0]) > mandatory + optional) begin
        error($sformatf(
              "domain %0d: %0d drops counted, %0d records missing (%0d more optional)",
              d,
              drops_word[15:0],
              mandatory,
              optional
              ));
        foreach (model.faults[d][i]) $display("  missing %s", model.faults[d][i].show());
      end
      if ((status_word[8] != 0) != (drops_word[15:0] != 0))
        error($sformatf(
              "domain %0d: overflow flag %0d with %0d drops", d, status_word[8], drops_word[15:0]));
      if (drops_word[15:0] != 0) apb.write(d, REG_FAULT_STATUS, FAULT_STATUS_OVERFLOW_MASK);
      model.faults[d].delete();
      model.queued[d] = 0;
    end
  endtask

  function void print_turnaround(string label);
    for (int w = 0; w < 2; w++)
    if (sb.turnaround_count[w] > 0)
      $display(
          "%s: %s arrival to answer, mean %0.1f cycles, worst %0d",
          label,
          w != 0 ? string'("write") : string'("read"),
          real'(sb.turnaround_sum[w]) / real'(sb.turnaround_count[w]),
          sb.turnaround_max[w]
      );
  endfunction

  task start_processes();
    fork
      agents[0].run();
      agents[1].run();
      agents[2].run();
      agents[3].run();
      ddr.run();
      sb.run();
    join_none
  endtask

  task main();
    smie_test test;
    int seed = 1;
    longint limit;
    bit timed_out = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "model_vectors";
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));

    // +stop_at_failure ends the test at its first error, for planted-fault runs
    if ($test$plusargs("stop_at_failure")) error_limit = 1;

    test = smie_tests::create(test_name);
    if (test == null) begin
      $display("FAIL %s: no such test", test_name);
      return;
    end
    test.env = this;
    limit = test.max_cycles;
    if (test.uses_dut) begin
      start_processes();
      reset();
    end

    fork
      begin
        fork
          test.run();
          begin
            @(posedge ctl.clk);
            while (ctl.cycle < limit && total_errors() < error_limit && apb.errors == 0) begin
              @(posedge ctl.clk);
            end
            if (apb.errors != 0)
              $display("ERROR %s: stopped, the register interface hangs", test_name);
            else if (total_errors() < error_limit) timed_out = 1'b1;
            else $display("ERROR %s: stopped after %0d errors", test_name, total_errors());
          end
        join_any
        disable fork;
      end
    join
    if (timed_out) error($sformatf("cycle watchdog: test still running after %0d cycles", limit));

    if (total_errors() == 0) $display("PASS %s", test_name);
    else $display("FAIL %s (%0d errors)", test_name, total_errors());
  endtask
endclass
