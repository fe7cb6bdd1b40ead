class smie_order_test extends smie_top_test;
  longint command_done;

  function new(string name);
    super.new(name);
  endfunction

  function smie_blk_t random_key();
    return smie_blk_t'({$urandom(), $urandom(), $urandom(), $urandom()});
  endfunction

  function bit [63:0] tag_under(smie_blk_t k1, smie_blk_t k2, smie_line_addr_t line,
                                bit [511:0] data);
    smie_blk_t rk1[11], rk2[11];
    smie_aes::expand(k1, rk1);
    smie_aes::expand(k2, rk2);
    return smie_aes::line_tag(rk1, rk2, line, data);
  endfunction

  task wait_cycle(longint cycle);
    while (env.ctl.cycle < cycle) env.cycles(1);
  endtask

  task wait_answer(smie_axi_item item, string what);
    longint start = env.ctl.cycle;
    while (!item.resp_done && env.ctl.cycle - start < longint'(env.hang_limit)) env.cycles(1);
    if (!item.resp_done) env.error($sformatf("%s never answered", what));
  endtask

  task wait_command(string what, int limit = 20000);
    longint start = env.ctl.cycle;
    while (command_done < 0 && env.ctl.cycle - start < longint'(limit)) env.cycles(1);
    if (command_done < 0) env.error($sformatf("%s did not complete", what));
  endtask

  // granted once the memory has seen the line
  task wait_downstream(smie_axi_item items[$], string what);
    longint start = env.ctl.cycle;
    bit all_seen;
    do begin
      all_seen = 1'b1;
      foreach (items[i]) if (!env.ddr.touched.exists(items[i].line())) all_seen = 1'b0;
      if (!all_seen) env.cycles(1);
    end while (!all_seen && env.ctl.cycle - start < 3000);
    if (!all_seen) env.error($sformatf("%s never reached the memory", what));
  endtask

  task wait_landed(smie_line_addr_t line, string what);
    longint start = env.ctl.cycle;
    while (landed(line, 0) < 0 && env.ctl.cycle - start < 3000) env.cycles(1);
    if (landed(line, 0) < 0) env.error($sformatf("%s never reached the memory", what));
  endtask

  // cycle of the line's n-th write into memory and of its n-th downstream B
  function longint landed(smie_line_addr_t line, int n);
    if (!env.ddr.land_cycles.exists(line) || env.ddr.land_cycles[line].size() <= n) return -1;
    return env.ddr.land_cycles[line][n];
  endfunction

  function longint written(smie_line_addr_t line, int n);
    if (!env.ddr.b_cycles.exists(line) || env.ddr.b_cycles[line].size() <= n) return -1;
    return env.ddr.b_cycles[line][n];
  endfunction

  function longint arrival_of(smie_line_addr_t line, int index);
    if (!env.sb.line_arrivals.exists(line) || env.sb.line_arrivals[line].size() <= index) return -1;
    return env.sb.line_arrivals[line][index].arrival_cycle;
  endfunction

  function void expect_refused(smie_axi_item item, string what);
    if (!item.resp_done) env.error($sformatf("%s not answered", what));
    else if (item.resp != 2'b10 || (!item.is_write && (item.rdata != '0 || item.poison)))
      env.error($sformatf(
                "%s: resp %0d poison %0d, expected a refusal (SLVERR, zero data, poison 0)",
                what,
                item.resp,
                item.poison
                ));
  endfunction

  function void expect_okay(smie_axi_item item, string what);
    if (!item.resp_done) env.error($sformatf("%s not answered", what));
    else if (item.resp != 2'b00 || item.poison)
      env.error($sformatf("%s: resp %0d poison %0d, expected OKAY", what, item.resp, item.poison));
  endfunction
endclass

class smie_keyload_rready_stall_test extends smie_order_test;
  function new(string name);
    super.new(name);
  endfunction

  task hold_read(smie_axi_item item);
    longint start = env.ctl.cycle;
    while (env.up_vif[1].rvalid !== 1'b1 && env.ctl.cycle - start < 2000) env.cycles(1);
    if (env.up_vif[1].rvalid !== 1'b1) env.error("the read of slot 5 is never offered on port 1");
  endtask

  task run();
    smie_axi_item held;
    smie_axi_item others[$];
    smie_line_addr_t fresh = region(5, 300);
    longint start;
    longint other_done;
    env.setup_slot(5, 2);
    env.setup_slot(6, 3);
    make_pool(5, 8);
    make_pool(6, 16);
    env.ddr.read_latency = 60;

    // port 1 keeps a verified read of slot 5 waiting
    env.agents[1].rready_pct = 0;
    held = env.read(1, 5, pools[5][0], 3);
    hold_read(held);
    start = env.ctl.cycle;

    // reads of slot 6 in flight on other ports
    env.ddr.read_latency = 300;
    for (int i = 0; i < 8; i++) others.push_back(env.read(2 + i % 2, 6, pools[6][i], i % 4));
    wait_downstream(others, "the reads of slot 6");

    command_done = -1;
    fork
      begin
        env.load_key(5, random_key(), random_key());
        command_done = env.ctl.cycle;
      end
    join_none
    env.cycles(100);
    env.load_key(6, random_key(), random_key(), 3);
    other_done = env.ctl.cycle;
    $display("top_keyload_rready_stall: key_load of slot 6 done +%0d cycles after the hold began",
             other_done - start);
    foreach (others[i])
      if (!others[i].resp_done)
        env.error("key_load of slot 6 completed before a read granted before it was answered");
    if (command_done >= 0)
      env.error("key_load of slot 5 completed while its verified read waits for RREADY");

    // rready stays low a while longer
    wait_cycle(start + 3000);
    if (command_done >= 0)
      env.error("key_load of slot 5 completed while its verified read waits for RREADY");
    if (env.up_vif[1].rvalid !== 1'b1 || held.resp_done)
      env.error("the held read is no longer offered on port 1");
    env.agents[1].rready_pct = 100;
    wait_answer(held, "the held read of slot 5");
    wait_command("key_load of slot 5");
    expect_okay(held, "read of slot 5 verified before key_load");
    if (command_done >= 0 && command_done <= held.resp_cycle)
      env.error("key_load of slot 5 did not wait for the R handshake of the held read");
    $display(
        "top_keyload_rready_stall: held read taken at +%0d, key_load of slot 5 done at +%0d cycles",
        held.resp_cycle - start, command_done - start);

    // the old line now fails under the new key
    env.ddr.read_latency = 60;
    void'(env.read(1, 5, pools[5][0], 3));
    void'(env.write(0, 5, fresh, 1));
    env.wait_idle();

    // the same for a release of the slot
    env.agents[1].rready_pct = 0;
    held = env.read(1, 5, fresh, 4);
    hold_read(held);
    start = env.ctl.cycle;
    command_done = -1;
    fork
      begin
        env.release_slot(5, 2);
        command_done = env.ctl.cycle;
      end
    join_none
    env.cycles(1500);
    if (command_done >= 0)
      env.error("slot_release of slot 5 completed while a granted read waits for RREADY");
    env.agents[1].rready_pct = 100;
    wait_answer(held, "the held read of slot 5");
    wait_command("slot_release of slot 5");
    expect_okay(held, "read of slot 5 granted before slot_release");
    if (command_done >= 0 && command_done <= held.resp_cycle)
      env.error("slot_release of slot 5 did not wait for the R handshake of the held read");
    $display("top_keyload_rready_stall: slot_release of slot 5 done at +%0d cycles",
             command_done - start);
    env.sb.unfuzz_slot(5);
    finish();
  endtask
endclass

// ordering cases of the protocol models, named after their rows in the ordering document

class smie_model_m1_test extends smie_order_test;
  function new(string name);
    super.new(name);
  endfunction

  task run();
    smie_blk_t k1 = random_key();
    smie_blk_t k2 = random_key();
    smie_line_addr_t x = region(0, 10);
    smie_line_addr_t y = region(0, 11);
    smie_axi_item reads[$];
    smie_axi_item w;

    // same keys in both slots, so every line passes under either generation
    env.bind_slot(0, 1);
    env.load_key(0, k1, k2);
    env.bind_slot(1, 1);
    env.load_key(1, k1, k2);
    env.preload(0, x, smie_rand512());
    env.preload(0, y, smie_rand512());

    // a write keeps line x busy downstream
    env.ddr.write_latency = 800;
    w = env.write(2, 1, x, 7);
    wait_landed(x, "the write of line x");
    reads.push_back(env.read(1, 0, x, 0));
    reads.push_back(env.read(0, 1, x, 5));
    reads.push_back(env.read(0, 0, y, 5));
    foreach (reads[i]) wait_taken(reads[i], take_bound, $sformatf("AR of read %0d", i));
    env.cycles(4);

    env.load_key(0, k1, k2);
    command_done = env.ctl.cycle;
    foreach (reads[i])
      if (reads[i].resp_done)
        env.error($sformatf("read %0d answered before the key load, none could be granted", i));
    env.wait_idle();
    foreach (reads[i]) expect_okay(reads[i], $sformatf("read %0d", i));
    if (reads[1].resp_cycle >= reads[2].resp_cycle)
      env.error("the two ID 5 reads of port 0 returned out of order");
    $display("top_model_m1: key load done +%0d cycles before the first read was answered",
             reads[0].resp_cycle - command_done);
    finish();
  endtask
endclass

class smie_model_m2_test extends smie_order_test;
  function new(string name);
    super.new(name);
  endfunction

  task run();
    smie_axi_item writes[4], reads[4];
    env.setup_slot(1, 1);
    env.ddr.write_latency = 500;
    for (int p = 0; p < 4; p++) writes[p] = env.write(p, 1, region(1, 20 + p), 1);
    foreach (writes[p]) wait_answer(writes[p], "write");
    for (int p = 0; p < 4; p++) reads[p] = env.read((p + 1) % 4, 1, region(1, 20 + p), 2);
    finish();
    for (int p = 0; p < 4; p++) begin
      smie_line_addr_t line = region(1, 20 + p);
      expect_okay(reads[p], "read behind a write");
      if (written(line, 0) < 0) begin
        env.error($sformatf("no downstream B for line %0h", line));
      end else begin
        if (writes[p].resp_cycle >= written(line, 0))
          env.error("the upstream B was not sent before the write reached the memory");
        if (reads[p].resp_cycle <= written(line, 0))
          env.error("the read was answered before the write's downstream B");
      end
    end
  endtask
endclass

class smie_model_m3_test extends smie_order_test;
  function new(string name);
    super.new(name);
  endfunction

  task run();
    smie_axi_item reads[$];
    smie_axi_item writes[$];
    smie_axi_item all[$];
    env.setup_slot(3, 2, 4, 64, 32);
    make_pool(3, 64);
    env.ddr.read_latency  = 400;
    env.ddr.write_latency = 60;
    for (int p = 0; p < 4; p++) env.agents[p].bready_pct = 0;
    for (int p = 0; p < 4; p++) begin
      for (int i = 0; i < 4; i++) reads.push_back(env.read(p, 3, pools[3][8*p+i], i % 2));
      for (int j = 0; j < 2; j++) writes.push_back(env.write(p, 3, region(3, 200 + 2 * p + j), 2 + j));
    end
    all = {reads, writes};
    wait_downstream(all, "the operations of slot 3");
    foreach (reads[i]) if (reads[i].resp_done) env.error("a read returned before the key load");

    command_done = -1;
    fork
      begin
        env.load_key(3, random_key(), random_key());
        command_done = env.ctl.cycle;
      end
    join_none
    env.cycles(60);
    for (int p = 0; p < 4; p++) env.agents[p].bready_pct = 100;
    wait_command("key_load of slot 3");
    foreach (reads[i])
      if (!reads[i].resp_done)
        env.error($sformatf("key load completed before read %0d, granted before it, returned", i));
    env.wait_idle();
    foreach (reads[i]) expect_okay(reads[i], $sformatf("read %0d granted before the key load", i));
    foreach (writes[i]) expect_okay(writes[i], $sformatf("write %0d granted before the key load", i));

    // lines tagged under the old key fail, a fresh line passes
    foreach (writes[i]) void'(env.read(i % 4, 3, writes[i].line(), 1));
    void'(env.read(0, 3, pools[3][0], 1));
    void'(env.write(1, 3, region(3, 300), 1));
    void'(env.read(2, 3, region(3, 300), 1, 40));
    finish();
  endtask
endclass

class smie_model_m4_test extends smie_order_test;
  function new(string name);
    super.new(name);
  endfunction

  task run();
    smie_line_addr_t x = region(2, 30);
    smie_axi_item other, queued_read, queued_write;
    longint start;
    env.setup_slot(2, 2);
    env.setup_slot(4, 4);
    env.ddr.write_latency = 800;

    // a write of slot 4 holds line x, and slot 2's requests queue behind it
    other = env.write(0, 4, x, 1);
    wait_landed(x, "the write of slot 4");
    queued_read  = env.read(1, 2, x, 3);
    queued_write = env.write(2, 2, x, 3);
    start = env.ctl.cycle;
    while (arrival_of(x, 2) < 0 && env.ctl.cycle - start < take_bound) env.cycles(1);
    if (arrival_of(x, 2) < 0) wait_failed("arrival of the queued write", take_bound, start);
    env.cycles(10);

    start = env.ctl.cycle;
    env.release_slot(2, 2);
    command_done = env.ctl.cycle;
    expect_refused(queued_read, "queued read of the released slot");
    expect_refused(queued_write, "queued write of the released slot");
    if (written(x, 0) < 0 || written(x, 0) > command_done)
      env.error("the release completed before its queued read could be answered");
    $display("top_model_m4: release took %0d cycles", command_done - start);
    env.wait_idle();
    env.sb.resolve();
    env.sb.unfuzz_slot(2);

    // a new owner with a new key
    env.setup_slot(2, 5);
    env.wait_idle();
    if (env.ddr.peek(x).data != other.data[0]) env.error("line x does not hold the slot 4 write");
    if (env.ddr.aw_count[x] != 1 || env.ddr.ar_count.exists(x))
      env.error("a request of the old queue reached the memory");
    void'(env.read(3, 2, x, 1));
    void'(env.write(0, 2, region(2, 31), 1));
    void'(env.read(1, 2, region(2, 31), 1, 20));
    finish();
  endtask
endclass

class smie_model_p1_test extends smie_order_test;
  function new(string name);
    super.new(name);
  endfunction

  task run();
    string names[3] = '{"write 0 read 1", "read 0 write 1", "write 0 write 1"};
    int same_cycle[3] = '{0, 0, 0};
    int next_cycle[3] = '{0, 0, 0};
    env.setup_slot(1, 1);
    env.ddr.read_latency  = 40;
    env.ddr.write_latency = 60;
    for (int pattern = 0; pattern < 3; pattern++) begin
      for (int d = -3; d <= 3; d++) begin
        smie_line_addr_t line = region(1, 100 + 10 * pattern + d + 3);
        smie_axi_item first, second;
        longint due = env.ctl.cycle + 10;
        env.preload(1, line, smie_rand512());
        if (pattern == 1) first = env.read(0, 1, line, 1);
        else first = env.write(0, 1, line, 1);
        if (pattern == 0) second = env.read(1, 1, line, 1);
        else second = env.write(1, 1, line, 1);
        first.not_before  = due;
        second.not_before = due + d;
        env.wait_idle();
        if (arrival_of(line, 0) >= 0 && arrival_of(line, 0) == arrival_of(line, 1))
          same_cycle[pattern]++;
        if (arrival_of(line, 0) >= 0 && arrival_of(line, 0) + 1 == arrival_of(line, 1))
          next_cycle[pattern]++;
      end
      $display("top_model_p1: %s, %0d of 7 offsets arrived in one cycle, %0d in consecutive cycles",
               names[pattern], same_cycle[pattern], next_cycle[pattern]);

      // the W beats of two ports may be taken in different cycles, so a write pair counts when
      // it arrives in consecutive cycles
      if (pattern < 2 && same_cycle[pattern] == 0)
        env.error($sformatf("%s never arrived in one cycle", names[pattern]));
      if (same_cycle[pattern] + next_cycle[pattern] == 0)
        env.error($sformatf("%s never arrived in one or consecutive cycles", names[pattern]));
    end
    finish();
  endtask
endclass

class smie_model_p2_test extends smie_order_test;
  function new(string name);
    super.new(name);
  endfunction

  task run();
    bit seen[int];
    int lowest, highest;
    env.setup_slot(1, 1);
    env.ddr.read_latency = 40;
    env.ddr.write_latency = 100;
    env.ddr.jitter = 0;
    for (int k = -8; k <= 8; k++) begin
      smie_line_addr_t line = region(1, 300 + k + 8);
      smie_axi_item partial, read;
      longint due;
      env.preload(1, line, smie_rand512());
      void'(env.write(0, 1, line, 1));
      wait_landed(line, "the first write");
      due = landed(line, 0) + 100;
      partial = env.write(1, 1, line, 2, 0, random_strobe());
      partial.not_before = due + k - 1;
      read = env.read(2, 1, line, 3);
      read.not_before = due + k + 3;
      env.wait_idle();
      if (written(line, 0) >= 0 && arrival_of(line, 1) >= 0)
        seen[int'(arrival_of(line, 1) - written(line, 0))] = 1'b1;
    end
    for (int offset = -2; offset <= 2; offset++)
      if (!seen.exists(offset))
        env.error($sformatf("no arrival %0d cycles from the downstream B", offset));
    lowest  = 1000;
    highest = -1000;
    foreach (seen[offset]) begin
      if (offset < lowest) lowest = offset;
      if (offset > highest) highest = offset;
    end
    $display("top_model_p2: arrivals from %0d to %0d cycles around the downstream B", lowest,
             highest);
    finish();
  endtask
endclass

class smie_model_p3_test extends smie_order_test;
  function new(string name);
    super.new(name);
  endfunction

  task run();
    bit seen[int];
    int lowest, highest;
    env.setup_slot(1, 1);
    env.ddr.read_latency  = 60;
    env.ddr.write_latency = 40;
    for (int k = 0; k < 16; k++) begin
      smie_line_addr_t first_line = region(1, 400 + k);
      smie_line_addr_t second_line = region(1, 450 + k);
      smie_axi_item first, second;
      longint due = env.ctl.cycle + 4;
      env.preload(1, first_line, smie_rand512());

      // every other partial write meets a corrupted line, so that its B differs
      if (k % 2 == 1) env.flip(first_line, '{5, 77, 300, 511}, '{});
      first = env.write(0, 1, first_line, 5, 0, random_strobe());
      second = env.write(0, 1, second_line, 5);
      first.not_before  = due;
      second.not_before = due + k;
      env.wait_idle();
      if (first.resp_done && second.resp_done && first.resp_cycle >= second.resp_cycle)
        env.error($sformatf("same-ID writes answered out of order at offset %0d", k));
      if (arrival_of(first_line, 0) >= 0 && arrival_of(second_line, 0) >= 0)
        seen[int'(arrival_of(second_line, 0) - arrival_of(first_line, 0))] = 1'b1;
    end
    lowest  = 1000;
    highest = -1000;
    foreach (seen[offset]) begin
      if (offset < lowest) lowest = offset;
      if (offset > highest) highest = offset;
    end
    $display("top_model_p3: second write arrived %0d to %0d cycles after the first", lowest,
             highest);
    if (seen.num() < 10) env.error("too few arrival offsets covered");
    finish();
  endtask
endclass

class smie_model_p4_test extends smie_order_test;
  function new(string name);
    super.new(name);
  endfunction

  task run();
    int under_old = 0;
    int under_new = 0;
    env.setup_slot(0, 1);
    env.ddr.write_latency = 40;
    for (int k = -8; k <= 8; k++) begin
      smie_line_addr_t line = region(0, 500 + k + 8);
      smie_blk_t old1 = env.model.slots[0].k1;
      smie_blk_t old2 = env.model.slots[0].k2;
      smie_blk_t new1 = random_key();
      smie_blk_t new2 = random_key();
      smie_axi_item w, r;
      smie_mem_line_t seen;
      longint due;
      int status;
      for (int i = 0; i < 4; i++) begin
        env.apb.write(1, REG_KEY1_0 + 12'(4 * i), new1[32*i+:32]);
        env.apb.write(1, REG_KEY2_0 + 12'(4 * i), new2[32*i+:32]);
      end
      env.apb.write(1, REG_ARG_SLOT, 32'd0);
      due = env.ctl.cycle + 8;
      w = env.write(0, 0, line, 1);
      w.not_before = due + k;
      wait_cycle(due);
      env.apb.command(1, int'(CMD_KEY_LOAD), status);
      if (status != int'(STATUS_OK)) env.error($sformatf("key_load status %0d", status));
      env.model.load_key(0, new1, new2);
      wait_landed(line, "the swept write");
      env.wait_idle();

      // the write may be tagged under either key, never under a mix
      seen = env.ddr.peek(line);
      if (seen.data != w.data[0]) env.error($sformatf("line %0h does not hold the write", line));
      if (seen.tag == tag_under(old1, old2, line, seen.data)) under_old++;
      else if (seen.tag == tag_under(new1, new2, line, seen.data)) under_new++;
      else env.error($sformatf("line %0h tagged under neither key", line));
      env.model.mem[line] = seen;
      r = env.read(1, 0, line, 2);
      env.wait_idle();
    end
    $display("top_model_p4: %0d writes tagged under the old key, %0d under the new", under_old,
             under_new);
    if (under_old == 0 || under_new == 0) env.error("the sweep did not cross the key load");
    finish();
  endtask
endclass

class smie_model_p5_test extends smie_order_test;
  function new(string name);
    super.new(name);
  endfunction

  task run();
    env.setup_slot(1, 1);
    for (int p = 0; p < 4; p++) begin
      smie_line_addr_t read_line = region(1, 600 + p);
      smie_line_addr_t write_line = region(1, 610 + p);
      longint answers = env.sb.port_answers[p];
      env.preload(1, read_line, smie_rand512());
      void'(env.read(p, 1, read_line, p));
      env.wait_idle();
      void'(env.write(p, 1, write_line, p));
      wait_landed(write_line, $sformatf("the lone write of port %0d", p));
      $display("top_model_p5: port %0d lone write in memory %0d cycles after its arrival", p,
               landed(write_line, 0) - arrival_of(write_line, 0));
      env.wait_idle();
      if (env.sb.port_answers[p] - answers != 2)
        env.error($sformatf("port %0d: %0d answers to two requests", p,
                            env.sb.port_answers[p] - answers));
      if (!env.ddr.ar_count.exists(read_line) || env.ddr.ar_count[read_line] != 1)
        env.error($sformatf("port %0d: the lone read did not make exactly one AR", p));
      if (!env.ddr.aw_count.exists(write_line) || env.ddr.aw_count[write_line] != 1)
        env.error($sformatf("port %0d: the lone write did not make exactly one AW", p));
    end
    finish();
  endtask
endclass

class smie_model_p6_test extends smie_order_test;
  function new(string name);
    super.new(name);
  endfunction

  task run();
    smie_axi_item holders[smie_line_addr_t];
    smie_axi_item window[$];
    smie_axi_item late[$];
    smie_line_addr_t lines[$];
    longint due, start, rebound;
    int status;
    env.setup_slot(0, 1);
    env.setup_slot(9, 4);

    // slot 9 writes hold every line downstream, the late lines longer
    env.ddr.write_latency = 600;
    for (int k = 0; k < 17; k++) begin
      smie_line_addr_t line = region(0, 700 + k);
      holders[line] = env.write(3, 9, line, k % 4);
      lines.push_back(line);
    end
    foreach (lines[i]) wait_landed(lines[i], "a slot 9 write");
    env.ddr.write_latency = 2500;
    for (int j = 0; j < 6; j++) begin
      smie_line_addr_t line = region(0, 800 + j);
      holders[line] = env.write(3, 9, line, j % 4);
      wait_landed(line, "a slot 9 write");
      lines.push_back(line);
    end
    env.ddr.write_latency = 40;

    // slot 0 writes around the start of its release, and well after it
    env.sb.fuzz_slot(0);
    env.apb.write(1, REG_ARG_SLOT, 32'd0);
    due = env.ctl.cycle + 30;
    for (int k = 0; k < 17; k++) begin
      smie_axi_item w = env.write(k % 3, 0, region(0, 700 + k), 1);
      w.not_before = due + k - 8;
      window.push_back(w);
    end
    for (int j = 0; j < 6; j++) begin
      smie_axi_item w = env.write(j % 3, 0, region(0, 800 + j), 2);
      w.not_before = due + 60 + j;
      late.push_back(w);
    end
    wait_cycle(due);
    start = env.ctl.cycle;
    env.apb.command(1, int'(CMD_SLOT_RELEASE), status);
    command_done = env.ctl.cycle;
    if (status != int'(STATUS_OK)) env.error($sformatf("slot_release status %0d", status));
    env.model.release_slot(0);
    foreach (late[j])
      if (late[j].resp_done)
        env.error("a write merged after the release began was answered before the release ended");
    $display("top_model_p6: release took %0d cycles", command_done - start);

    // rebound and loaded while the late writes still wait
    env.setup_slot(0, 5);
    rebound = env.ctl.cycle;
    if (late[0].resp_done) env.error("the late writes no longer wait at the rebind");
    env.wait_idle();
    foreach (window[k]) expect_refused(window[k], $sformatf("write %0d of the window", k));
    foreach (late[j]) expect_refused(late[j], $sformatf("late write %0d", j));
    foreach (lines[i]) begin
      if (env.ddr.peek(lines[i]).data != holders[lines[i]].data[0])
        env.error($sformatf("line %0h does not hold the slot 9 write", lines[i]));
      if (env.ddr.aw_count[lines[i]] != 1)
        env.error($sformatf("a slot 0 write of line %0h reached the memory", lines[i]));
    end
    $display("top_model_p6: late writes answered %0d cycles after the rebind",
             late[$].resp_cycle - rebound);
    env.sb.unfuzz_slot(0);
    finish();
  endtask
endclass
