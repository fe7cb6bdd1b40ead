class smie_keyload_queued_test extends smie_order_test;
  longint far_cycle = longint'(1) << 40;

  function new(string name);
    super.new(name);
  endfunction

  function int dn_reads(smie_line_addr_t line);
    return env.ddr.ar_count.exists(line) ? env.ddr.ar_count[line] : 0;
  endfunction

  function longint read_start(smie_line_addr_t line);
    foreach (env.ddr.rd_trace[i]) if (env.ddr.rd_trace[i].line == line) return env.ddr.rd_trace[i].start_cycle;
    return -1;
  endfunction

  // a read that arrived under the old key and is granted under the new one fails on a line
  // tagged under the old key. Its expectation is set from the keys before the load starts
  task expect_new_key(int port, smie_axi_item item, int slot, smie_blk_t k1, smie_blk_t k2);
    smie_line_addr_t line = item.line();
    longint start = env.ctl.cycle;
    while (!item.addr_done && env.ctl.cycle - start < 2000) env.cycles(1);
    env.cycles(1);
    foreach (env.sb.rd_pend[port][id])
      foreach (env.sb.rd_pend[port][id][i]) begin
        smie_sb_txn t = env.sb.rd_pend[port][id][i];
        if (t.line == line) begin
          smie_mem_line_t l = env.model.peek(line);
          smie_expect e = new();
          e.resp = 2'b10;
          e.poison = 1'b1;
          e.data = l.data;
          e.fault = env.model.file_fault(slot, line, $countones(tag_under(k1, k2, line, l.data) ^ l.tag),
                                         KIND_READ);
          t.exp = e;
          return;
        end
      end
    env.error($sformatf("no open read of line %0h on port %0d", line, port));
  endtask

  function void expect_failed(smie_axi_item item, bit [511:0] data, string what);
    if (!item.resp_done) env.error($sformatf("%s not answered", what));
    else if (item.resp != 2'b10 || !item.poison || item.rdata != data)
      env.error($sformatf("%s: resp %0d poison %0d data %s, expected SLVERR, poison and the line as read",
                          what, item.resp, item.poison, item.rdata == data ? "as read" : "differs"));
  endfunction

  task run();
    smie_axi_item held, queued[$], w, r;
    smie_blk_t n1 = random_key(), n2 = random_key(), m1 = random_key(), m2 = random_key();
    smie_line_addr_t x;
    longint start;
    env.ddr.trace = 1'b1;
    env.setup_slot(5, 2, 4, 1, 4);
    env.setup_slot(6, 3);
    make_pool(5, 8);
    make_pool(6, 8);
    env.ddr.read_latency = 60;
    env.ddr.write_latency = 40;

    // a verified read of slot 5 held by its master takes the slot's one read place, and three
    // more reads of the slot wait at the cap
    env.agents[1].rready_pct = 0;
    held = env.read(1, 5, pools[5][0], 1);
    start = env.ctl.cycle;
    while (env.up_vif[1].rvalid !== 1'b1 && env.ctl.cycle - start < 2000) env.cycles(1);
    if (env.up_vif[1].rvalid !== 1'b1) env.error("the read of slot 5 is never offered on port 1");
    for (int i = 1; i < 4; i++) begin
      queued.push_back(env.read(2, 5, pools[5][i], i));
      expect_new_key(2, queued[$], 5, n1, n2);
    end
    env.cycles(200);
    foreach (queued[i])
      if (dn_reads(pools[5][1+i]) != 0) env.error("a read of slot 5 was granted above its cap of 1");

    // the load waits for the held read, and the queued reads run under the new key
    command_done = -1;
    fork
      begin
        env.load_key(5, n1, n2);
        command_done = env.ctl.cycle;
      end
    join_none
    env.cycles(100);

    // FAULT_POP and PORT_WEIGHT do not wait for the key store
    begin
      int status, slot, syndrome, kind;
      bit valid;
      smie_line_addr_t line;
      longint issued = env.ctl.cycle;
      env.apb.fault_pop(4, status, valid, line, slot, syndrome, kind);
      if (status != int'(STATUS_OK) || valid)
        env.error($sformatf("FAULT_POP during the key load: status %0d valid %0d", status, valid));
      env.port_weight(2, 3);
      env.port_weight(2, 1);
      $display("top_keyload_queued: FAULT_POP and two PORT_WEIGHT done in %0d cycles during the key load",
               env.ctl.cycle - issued);
    end
    env.cycles(200);
    if (command_done >= 0)
      env.error("key_load of slot 5 completed while a verified read of the slot waits for RREADY");
    foreach (queued[i])
      if (dn_reads(pools[5][1+i]) != 0)
        env.error("a queued read of slot 5 was granted while its key load waits");
    env.agents[1].rready_pct = 100;
    wait_answer(held, "the held read of slot 5");
    wait_command("key_load of slot 5");
    expect_okay(held, "read of slot 5 verified before the key load");
    foreach (queued[i]) begin
      wait_answer(queued[i], "a queued read of slot 5");
      expect_failed(queued[i], env.model.peek(pools[5][1+i]).data,
                    $sformatf("read %0d of slot 5 queued at the cap across the key load", i));
      if (read_start(pools[5][1+i]) >= 0 && read_start(pools[5][1+i]) <= held.resp_cycle)
        env.error("a queued read of slot 5 reached the memory before the held read was taken");
    end
    $display("top_keyload_queued: held read taken at +%0d, key_load done at +%0d, queued reads answered at +%0d, +%0d, +%0d",
             held.resp_cycle - start, command_done - start, queued[0].resp_cycle - start,
             queued[1].resp_cycle - start, queued[2].resp_cycle - start);

    // a read of slot 6 behind a same-line write whose downstream B the memory holds
    x = pools[6][0];
    env.ddr.hold_until[x] = far_cycle;
    w = env.write(0, 6, x, 5);
    wait_answer(w, "the write of line x");
    expect_okay(w, "the write of line x, answered once queued");
    wait_landed(x, "the write of line x");
    r = env.read(2, 6, x, 6);
    expect_new_key(2, r, 6, m1, m2);
    env.cycles(300);
    if (dn_reads(x) != 0)
      env.error("the read of line x reached the memory before the write's downstream B");
    if (written(x, 0) >= 0) env.error("the memory did not hold the write's downstream B");
    command_done = -1;
    fork
      begin
        env.load_key(6, m1, m2);
        command_done = env.ctl.cycle;
      end
    join_none
    env.cycles(200);
    $display("top_keyload_queued: key_load of slot 6 %s while the write's downstream B is held",
             command_done >= 0 ? "completed" : "waits");
    if (dn_reads(x) != 0)
      env.error("the read of line x reached the memory before the write's downstream B");
    env.ddr.hold_until[x] = env.ctl.cycle;
    wait_command("key_load of slot 6");
    wait_answer(r, "the read of line x");
    expect_failed(r, w.data[0], "read of line x queued behind its write across the key load");
    if (read_start(x) <= written(x, 0))
      env.error($sformatf("the read of line x reached the memory at %0d, the write's downstream B at %0d",
                          read_start(x), written(x, 0)));

    // lines written under the new keys pass
    void'(env.write(0, 5, region(5, 100), 2));
    void'(env.read(3, 5, region(5, 100), 2, 30));
    void'(env.write(1, 6, region(6, 100), 2));
    void'(env.read(3, 6, region(6, 100), 3, 30));
    finish();
  endtask
endclass

class smie_dn_resp_codes_test extends smie_rules_test;
  int next_index;

  function new(string name);
    super.new(name);
  endfunction

  function smie_line_addr_t intact_line();
    smie_line_addr_t line = region(1, next_index);
    next_index++;
    env.preload(1, line, smie_rand512());
    return line;
  endfunction

  function void read_error(smie_line_addr_t line, bit [1:0] code, bit upstream = 1'b1);
    env.ddr.rd_error_lines[line] = 1;
    env.ddr.rd_error_resp[line] = code;
    if (upstream) env.sb.dn_rd_error[line] = 1'b1;
  endfunction

  function void write_error(smie_line_addr_t line, bit [1:0] code, bit upstream = 1'b1);
    env.ddr.wr_error_lines[line] = 1;
    env.ddr.wr_error_resp[line] = code;
    if (upstream) env.sb.dn_wr_error[line] = 1'b1;
  endfunction

  function int syndrome_of(smie_line_addr_t line);
    smie_mem_line_t l = env.model.peek(line);
    return $countones(env.model.tag_of(1, line, l.data) ^ l.tag);
  endfunction

  function int writes_of(smie_line_addr_t line);
    return env.ddr.aw_count.exists(line) ? env.ddr.aw_count[line] : 0;
  endfunction

  function void expect_answer(smie_axi_item item, bit [1:0] resp, bit poison,
                              bit [511:0] data, string what);
    if (!item.resp_done) env.error($sformatf("%s not answered", what));
    else if (item.resp != resp || (!item.is_write && (item.poison != poison || item.rdata != data)))
      env.error($sformatf("%s: resp %0d poison %0d data %s, expected resp %0d poison %0d and the line as read",
                          what, item.resp, item.poison,
                          item.is_write || item.rdata == data ? "as read" : "differs", resp, poison));
  endfunction

  // every response other than OKAY is an error, and RLAST is not checked
  task run_code(bit [1:0] code);
    string label = code == 2'b01 ? "EXOKAY" : (code == 2'b11 ? "DECERR" : "SLVERR");
    smie_line_addr_t intact_read = intact_line();
    smie_line_addr_t tag_read = intact_line();
    smie_line_addr_t partial_read = intact_line();
    smie_line_addr_t full_bresp = intact_line();
    smie_line_addr_t partial_bresp = intact_line();
    smie_line_addr_t rlast_okay = intact_line();
    smie_line_addr_t rlast_error = intact_line();
    smie_line_addr_t init_base;
    smie_mem_line_t original[smie_line_addr_t];
    smie_fault_rec wanted[$];
    smie_fault_rec found[$];
    smie_axi_item items[$];
    longint written, done;
    env.flip(tag_read, '{}, '{2, 50});
    foreach (env.model.mem[l]) original[l] = env.model.mem[l];

    // upstream requests meeting the error on their read or write
    read_error(intact_read, code);
    read_error(tag_read, code);
    read_error(partial_read, code);
    write_error(full_bresp, code);
    write_error(partial_bresp, code);
    env.ddr.rlast_low[rlast_okay] = 1'b1;
    env.ddr.rlast_low[rlast_error] = 1'b1;
    read_error(rlast_error, code);
    wanted.push_back(record(intact_read, 1, 0, KIND_DN_READ));
    wanted.push_back(record(tag_read, 1, 2, KIND_DN_READ));
    wanted.push_back(record(partial_read, 1, 0, KIND_DN_READ));
    wanted.push_back(record(full_bresp, 1, 0, KIND_DN_WRITE));
    wanted.push_back(record(partial_bresp, 1, 0, KIND_DN_WRITE));
    wanted.push_back(record(rlast_error, 1, 0, KIND_DN_READ));
    items.push_back(env.read(0, 1, intact_read, 1));
    items.push_back(env.read(1, 1, tag_read, 1));
    items.push_back(env.write(2, 1, partial_read, 1, 0, 64'h0000_0000_0000_ff00));
    items.push_back(env.write(3, 1, full_bresp, 1));
    items.push_back(env.write(0, 1, partial_bresp, 2, 0, 64'h00ff_0000_0000_0000));
    items.push_back(env.read(1, 1, rlast_okay, 2));
    items.push_back(env.read(2, 1, rlast_error, 2));
    env.wait_idle();
    expect_answer(items[0], 2'b10, 1'b0, original[intact_read].data,
                  {label, " on the read of an intact line"});
    expect_answer(items[1], 2'b10, 1'b1, original[tag_read].data,
                  {label, " on the read of a line with two tag flips"});
    expect_answer(items[2], 2'b10, 1'b0, '0, {label, " on the read of a partial write"});
    expect_answer(items[3], 2'b00, 1'b0, '0, {label, " on the write of a full write"});
    expect_answer(items[4], 2'b00, 1'b0, '0, {label, " on the write of a partial write"});
    expect_answer(items[5], 2'b00, 1'b0, original[rlast_okay].data, "read answered without RLAST");
    expect_answer(items[6], 2'b10, 1'b0, original[rlast_error].data,
                  {label, " on a read answered without RLAST"});
    if (writes_of(partial_read) != 0)
      env.error($sformatf("%s: a partial write whose read failed reached the memory", label));

    // an init line, a scrub read and a raw read meeting the error
    init_base = region(1, next_index);
    next_index += 2;
    env.preload(1, init_base, smie_rand512());
    env.preload(1, init_base + 1, smie_rand512());
    write_error(init_base, code, 1'b0);
    init_range(2, 1, init_base, 2, written, done, 1'b0);
    env.model.init_line(1, init_base + 1);
    wanted.push_back(record(init_base, 1, 0, KIND_DN_WRITE));
    if (env.has_scrub) begin
      smie_line_addr_t scrub_line = intact_line();
      smie_ddr_op ops[$];
      longint from, stopped;
      int failed = 0;
      read_error(scrub_line, code, 1'b0);
      scrub_region(2, 1, scrub_line, 1, done);
      from = env.ctl.cycle;
      scrub_enable(1'b1, 40);
      wait_scrub_reads(3, from, {label, " scrub"});
      scrub_stop(stopped);
      scrub_region(2, 1, scrub_line, 0, done);
      scrub_reads(from, env.ctl.cycle, ops);
      foreach (ops[i]) if (ops[i].error) failed++;
      if (failed != 1)
        env.error($sformatf("%s: %0d scrub reads answered with the error, expected 1", label, failed));
      wanted.push_back(record(scrub_line, 1, 0, KIND_DN_READ));
    end
    if (env.has_search) begin
      smie_line_addr_t raw_line = intact_line();
      int status, result;
      int lands;
      bit [31:0] value;
      longint start;
      env.flip(raw_line, '{300}, '{});
      read_error(raw_line, code, 1'b0);
      wanted.push_back(record(raw_line, 1, syndrome_of(raw_line), KIND_DN_READ));
      lands = writes_of(raw_line);
      env.apb.correct(2, 1, {raw_line, 6'b0}, 1, status, result);
      if (status != int'(STATUS_OK)) env.error($sformatf("%s: correct status %0d", label, status));
      start = env.ctl.cycle;
      do env.apb.read(2, REG_CORRECT_RESULT, value);
      while (value == 32'(CORRECT_RUNNING) && env.ctl.cycle - start < 20000);
      if (value != 32'(CORRECT_NONE))
        env.error($sformatf("%s on the raw read: CORRECT_RESULT %h, expected NONE", label, value));
      for (int k = 0; k < 3; k++) expect_reg(2, REG_CORRECT_FLIP_0 + 12'(4 * k), 0, "CORRECT_FLIP");
      env.cycles(200);
      if (writes_of(raw_line) != lands)
        env.error($sformatf("%s: the line of a job whose raw read failed was written", label));
    end

    // the records, as a set
    pop_records(2, found);
    foreach (found[i]) begin
      bit matched = 1'b0;
      foreach (wanted[k])
        if (wanted[k].is_match(found[i].line, found[i].slot, found[i].syndrome, int'(found[i].kind))) begin
          wanted.delete(k);
          matched = 1'b1;
          break;
        end
      if (!matched) env.error($sformatf("%s: unexpected record %s", label, found[i].show()));
    end
    foreach (wanted[i]) env.error($sformatf("%s: record missing: %s", label, wanted[i].show()));
    forget_records(2);
    $display("top_dn_resp_codes: %s, %0d records", label, found.size());
  endtask

  task run();
    env.ddr.trace = 1'b1;
    env.setup_slot(1, 2);
    env.ddr.read_latency = 30;
    env.ddr.write_latency = 30;
    run_code(2'b10);
    run_code(2'b01);
    run_code(2'b11);
    finish();
  endtask
endclass

class smie_search_stale_sources_test extends smie_search_test;
  function new(string name);
    super.new(name);
  endfunction

  task run_search();
    smie_line_addr_t l, m, h;
    smie_blk_t k1 = random_key(), k2 = random_key();
    smie_axi_item held, zero_read;
    int status;
    longint start;
    env.ddr.trace = 1'b1;
    env.setup_slot(4, 2);
    env.bind_slot(10, 5);
    env.load_key(10, k1, k2);
    env.bind_slot(11, 6);
    env.load_key(11, k1, k2);
    env.setup_slot(12, 7);
    page_result[7] = 32'(CORRECT_IDLE);

    // an init line of the job's line, granted behind the raw read and long before the search ends
    env.ddr.read_latency = 200;
    l = damaged(4, 0, '{200}, '{});
    start_job(2, 4, l, 1, '{200});
    if (expected[2].code != int'(CORRECT_FIXED))
      env.error($sformatf("model predicts %s for the job", expected[2].show()));
    wait_raw_read(2, "job raced by an init line");
    env.apb.init_range(2, 4, {l, 6'b0}, 1, status);
    if (status != int'(STATUS_OK)) env.error($sformatf("init_range status %0d", status));
    expect_code(2, int'(CORRECT_STALE));
    wait_job(2);
    check_job(2, "job raced by an init line", 1, 1);
    env.model.init_line(4, l);
    env.ddr.read_latency = 40;
    zero_read = env.read(0, 4, l, 1);
    wait_answer(zero_read, "read of the initialized line");
    expect_okay(zero_read, "read of the initialized line");
    if (zero_read.rdata != '0) env.error("the initialized line does not read zero");

    // two domains correct one line through slots with the same keys. The first job's write-back
    // is granted while the second one searches
    m = damaged(10, 0, '{77}, '{});
    start_job(5, 10, m, 1, '{77});
    start_job(6, 11, m, 1, '{77});
    if (expected[5].code != int'(CORRECT_FIXED) || expected[6].code != int'(CORRECT_FIXED))
      env.error("the model does not predict FIXED for both jobs on the line");
    expect_code(6, int'(CORRECT_STALE));
    reads_before[6] = reads_before[5];
    lands_before[6] = lands_before[5];
    wait_jobs('{5, 6}, 20000);
    check_job(5, "first job on the shared line", 2, 0);
    check_job(6, "second job on the shared line", 2, 1);
    $display("top_search_stale_sources: jobs of domains 5 and 6 ended at +%0d and +%0d", 
             job_end[5] - job_start[5], job_end[6] - job_start[5]);

    // correct while a release of the slot is in progress, and after it
    h = region(12, 0);
    env.preload(12, h, smie_rand512());
    env.agents[3].rready_pct = 0;
    held = env.read(3, 12, h, 9);
    start = env.ctl.cycle;
    while (env.up_vif[3].rvalid !== 1'b1 && env.ctl.cycle - start < 2000) env.cycles(1);
    if (env.up_vif[3].rvalid !== 1'b1) env.error("the read of slot 12 is never offered");
    command_done = -1;
    fork
      begin
        env.release_slot(12, 0);
        command_done = env.ctl.cycle;
      end
    join_none
    env.cycles(50);
    if (command_done >= 0) env.error("the release completed while a read of its slot was held");
    start_job(7, 12, h, 1, '{}, int'(STATUS_BAD_ARG));
    expect_page(7, "correct refused during a release");
    env.agents[3].rready_pct = 100;
    wait_answer(held, "the held read of slot 12");
    wait_command("slot_release of slot 12");
    env.sb.unfuzz_slot(12);
    start_job(7, 12, h, 1, '{}, int'(STATUS_NOT_OWNER));
    expect_page(7, "correct of a released slot");
    read_back('{m});
  endtask
endclass

class smie_refuse_mark_test extends smie_order_test;
  localparam int Slot = 14;
  localparam int Other = 15;
  longint far_cycle = longint'(1) << 40;

  function new(string name);
    super.new(name);
  endfunction

  function smie_sb_txn open_txn(int port, bit is_write, smie_line_addr_t line, int id);
    if (is_write && env.sb.wr_pend[port].exists(id))
      foreach (env.sb.wr_pend[port][id][i])
        if (env.sb.wr_pend[port][id][i].line == line) return env.sb.wr_pend[port][id][i];
    if (!is_write && env.sb.rd_pend[port].exists(id))
      foreach (env.sb.rd_pend[port][id][i])
        if (env.sb.rd_pend[port][id][i].line == line) return env.sb.rd_pend[port][id][i];
    env.error($sformatf("no open request of line %0h with id %0d on port %0d", line, id, port));
    return null;
  endfunction

  task wait_arrivals(smie_line_addr_t line, int count);
    longint start = env.ctl.cycle;
    while (arrival_of(line, count - 1) < 0 && env.ctl.cycle - start < 2000) env.cycles(1);
    if (arrival_of(line, count - 1) < 0)
      env.error($sformatf("%0d requests of line %0h never arrived", count, line));
  endtask

  task run();
    smie_blk_t k1 = random_key(), k2 = random_key();
    smie_line_addr_t x = region(Other, 0);
    smie_line_addr_t y = region(Slot, 0);
    smie_line_addr_t z = region(Slot, 1);
    smie_line_addr_t z2 = region(Slot, 2);
    smie_line_addr_t z3 = region(Slot, 3);
    smie_axi_item other_write, held, marked_read, closing_read, closing_write, free_read;
    smie_axi_item later_read, later_write, last_read;
    smie_sb_txn t;
    longint start;
    env.setup_slot(Slot, 1);
    env.bind_slot(Other, 3);
    env.load_key(Other, k1, k2);
    env.preload(Slot, y, smie_rand512());
    env.preload(Slot, z, smie_rand512());
    env.preload(Slot, z2, smie_rand512());
    env.preload(Slot, z3, smie_rand512());
    env.ddr.read_latency = 40;
    env.ddr.write_latency = 40;

    // a write of another slot keeps line x at the memory
    env.ddr.hold_until[x] = far_cycle;
    other_write = env.write(0, Other, x, 1);
    wait_landed(x, "the write of the other slot");

    // a release of the slot kept in progress by a read that its master holds
    env.agents[3].rready_pct = 0;
    held = env.read(3, Slot, y, 9);
    start = env.ctl.cycle;
    while (env.up_vif[3].rvalid !== 1'b1 && env.ctl.cycle - start < 2000) env.cycles(1);
    if (env.up_vif[3].rvalid !== 1'b1) env.error("the held read is never offered");
    command_done = -1;
    fork
      begin
        env.release_slot(Slot, 0);
        command_done = env.ctl.cycle;
      end
    join_none
    env.cycles(50);
    if (command_done >= 0) env.error("the release completed while a read of its slot was held");

    // requests merged while the release is in progress, one of them behind line x
    marked_read = env.read(1, Slot, x, 4);
    closing_read = env.read(2, Slot, z, 4);
    closing_write = env.write(2, Slot, z3, 5);
    wait_arrivals(x, 2);
    env.cycles(50);
    env.agents[3].rready_pct = 100;
    wait_answer(held, "the held read");
    wait_command("slot_release, which does not wait for requests merged after it began");
    expect_okay(held, "read granted before the release");
    env.sb.unfuzz_slot(Slot);
    if (written(x, 0) >= 0) env.error("the memory did not hold the write of line x");
    wait_answer(closing_read, "read merged during the release");
    expect_refused(closing_read, "read merged during the release");
    wait_answer(closing_write, "write merged during the release");
    if (closing_write.resp != 2'b10) env.error("write merged during the release not refused");
    if (marked_read.resp_done) env.error("the read behind line x was answered before the line's write");

    // requests arriving while the slot is free carry no mark
    free_read = env.read(0, Slot, z2, 6);
    wait_answer(free_read, "read granted while the slot is free");
    expect_refused(free_read, "read granted while the slot is free");
    later_read = env.read(1, Slot, x, 7);
    wait_arrivals(x, 3);
    later_write = env.write(2, Slot, x, 7);
    wait_arrivals(x, 4);
    last_read = env.read(3, Slot, x, 8);
    wait_arrivals(x, 5);
    env.cycles(20);

    // bound to another domain with the keys of the other slot, then line x is let go. The
    // requests that arrived while the slot was free run under the new binding, in arrival order
    env.bind_slot(Slot, 2);
    env.load_key(Slot, k1, k2, 2);
    t = open_txn(1, 1'b0, x, 7);
    if (t != null) t.exp = env.model.read(Slot, x);
    t = open_txn(2, 1'b1, x, 7);
    if (t != null) begin
      t.old_line = env.model.peek(x);
      t.exp = env.model.write(Slot, x, t.data, t.strb);
      t.new_line = env.model.peek(x);
    end
    t = open_txn(3, 1'b0, x, 8);
    if (t != null) t.exp = env.model.read(Slot, x);
    env.ddr.hold_until[x] = env.ctl.cycle;
    wait_answer(last_read, "the last read of line x");
    env.wait_idle();
    expect_refused(marked_read, "read merged during the release and granted after the rebind");
    expect_okay(later_read, "read that arrived while the slot was free");
    if (later_read.rdata != other_write.data[0])
      env.error("the read that arrived while the slot was free does not return the other slot's data");
    expect_okay(later_write, "write that arrived while the slot was free");
    expect_okay(last_read, "read after the write that arrived while the slot was free");
    if (last_read.rdata != later_write.data[0]) env.error("line x does not hold the later write");
    if (!env.ddr.ar_count.exists(x) || env.ddr.ar_count[x] != 2)
      env.error($sformatf("%0d downstream reads of line x, expected 2", 
                          env.ddr.ar_count.exists(x) ? env.ddr.ar_count[x] : 0));
    if (env.ddr.ar_count.exists(z) || env.ddr.ar_count.exists(z2) || env.ddr.aw_count.exists(z3))
      env.error("a refused request reached the memory");
    finish();
  endtask
endclass
