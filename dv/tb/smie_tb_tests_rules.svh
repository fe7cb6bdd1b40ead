class smie_rules_test extends smie_maint_test;
  longint far_cycle = longint'(1) << 40;

  function new(string name);
    super.new(name);
  endfunction

  task expect_reg(int page, bit [11:0] offset, bit [31:0] expected, string what);
    bit [31:0] value;
    env.apb.read(page, offset, value);
    if (value != expected) env.error($sformatf("%s: %h, expected %h", what, value, expected));
  endtask

  function smie_fault_rec record(smie_line_addr_t line, int slot, int syndrome, smie_kind_e kind);
    smie_fault_rec r = new();
    r.line = line;
    r.slot = slot;
    r.syndrome = syndrome;
    r.kind = kind;
    return r;
  endfunction

  // the records of a page in pop order, until the queue reads empty
  task pop_records(int page, ref smie_fault_rec found[$]);
    forever begin
      int status, slot, syndrome, kind;
      bit valid;
      smie_line_addr_t line;
      env.apb.fault_pop(page, status, valid, line, slot, syndrome, kind);
      if (status != int'(STATUS_OK))
        env.error($sformatf("fault_pop on page %0d status %0d", page, status));
      if (!valid) break;
      found.push_back(record(line, slot, syndrome, smie_kind_e'(kind)));
      if (found.size() > 16) begin
        env.error($sformatf("page %0d: more than 16 records queued", page));
        break;
      end
    end
  endtask

  // popped records against the expected ones, in order
  function void compare_records(string what, smie_fault_rec found[$], smie_fault_rec wanted[$]);
    if (found.size() != wanted.size())
      env.error($sformatf("%s: %0d records, expected %0d", what, found.size(), wanted.size()));
    foreach (found[i]) begin
      if (i >= wanted.size()) env.error($sformatf("%s: extra record %s", what, found[i].show()));
      else if (!wanted[i].is_match(found[i].line, found[i].slot, found[i].syndrome,
                                   int'(found[i].kind)))
        env.error($sformatf(
                  "%s: record %0d is %s, expected %s", what, i, found[i].show(), wanted[i].show()));
    end
  endfunction

  // the test checks these records itself
  function void forget_records(int domain);
    env.model.faults[domain].delete();
    env.model.queued[domain] = 0;
  endfunction

  task wait_flag(ref longint flag, input string what, input longint limit = 20000);
    longint start = env.ctl.cycle;
    while (flag < 0 && env.ctl.cycle - start < limit) env.cycles(1);
    if (flag < 0) env.error($sformatf("%s did not complete within %0d cycles", what, limit));
  endtask
endclass

class smie_drops_saturate_test extends smie_rules_test;
  localparam int Slot = 12;
  localparam int Domain = 3;
  localparam int Phase1 = 16 + 65530;
  localparam int Phase4 = 2000;

  longint issued;
  longint target;
  int     next_index [4];
  bit     watching;
  int     last_drops;
  int     drop_reads;

  function new(string name);
    super.new(name);
    max_cycles = 160000;
  endfunction

  // a line never written reads as zero data with a zero tag, which fails under any key
  function smie_line_addr_t unwritten(int port, int index);
    return 34'h2_0000_0000 | (34'(port) << 12) | 34'(index % 1024);
  endfunction

  task feed_reads(int port);
    longint progress = env.ctl.cycle;
    while (issued < target && env.ctl.cycle - progress < take_bound) begin
      if (env.agents[port].ar_q.size() < 8) progress = env.ctl.cycle;
      while (issued < target && env.agents[port].ar_q.size() < 8) begin
        void'(env.read(port, Slot, unwritten(port, next_index[port]), next_index[port] % 32));
        next_index[port]++;
        issued++;
      end
      env.cycles(1);
    end
    if (issued < target)
      wait_failed($sformatf("port %0d: wait for an AR to be taken", port), take_bound, progress);
  endtask

  // the drops lie between the failed reads answered and those arrived, less the 16 queued
  task check_drops();
    bit [31:0] value;
    longint low = env.sb.poisoned - 16;
    longint high;
    env.apb.read(Domain, REG_FAULT_DROPS, value);
    high = env.sb.arrivals - 16;
    if (low < 0) low = 0;
    if (low > 65535) low = 65535;
    if (high < 0) high = 0;
    if (high > 65535) high = 65535;
    drop_reads++;
    if (value[31:16] != 0 || int'(value[15:0]) < last_drops || longint'(value) < low ||
        longint'(value) > high)
      env.error($sformatf(
                "FAULT_DROPS %0d after %0d, expected %0d to %0d", value, last_drops, low, high));
    last_drops = int'(value[15:0]);
  endtask

  task watch_drops();
    while (watching) begin
      check_drops();
      env.cycles(1500);
    end
  endtask

  task file_records(longint count);
    target = issued + count;
    fork
      feed_reads(0);
      feed_reads(1);
      feed_reads(2);
      feed_reads(3);
    join
    env.wait_idle();
  endtask

  task run();
    longint start;
    bit [31:0] value;
    smie_fault_rec found[$];
    env.setup_slot(Slot, Domain, 4, 255, 255);
    env.ddr.read_latency = 4;
    env.ddr.write_latency = 4;
    env.apb.write(Domain, REG_IRQ_ENABLE, 32'h1);

    // four ports of failing reads at the line rate, checked while they run
    start = env.ctl.cycle;
    watching = 1'b1;
    fork
      watch_drops();
    join_none
    file_records(Phase1);
    watching = 1'b0;
    $display("top_drops_saturate: %0d records filed in %0d cycles", issued, env.ctl.cycle - start);
    expect_reg(Domain, REG_FAULT_DROPS, 65530, "FAULT_DROPS after 65,546 records");
    expect_reg(Domain, REG_FAULT_STATUS, 32'h110, "FAULT_STATUS after 65,546 records");

    // up to the top, then one past it
    file_records(5);
    expect_reg(Domain, REG_FAULT_DROPS, 65535, "FAULT_DROPS after 65,551 records");
    file_records(1);
    expect_reg(Domain, REG_FAULT_DROPS, 65535, "FAULT_DROPS after one record past saturation");
    expect_reg(Domain, REG_FAULT_STATUS, 32'h110, "FAULT_STATUS after saturation");

    // more records, and the count stays put
    last_drops = 65535;
    watching = 1'b1;
    fork
      watch_drops();
    join_none
    file_records(Phase4);
    watching = 1'b0;
    expect_reg(Domain, REG_FAULT_DROPS, 65535, "FAULT_DROPS after 2,000 more records");
    expect_reg(Domain, REG_IRQ_STATUS, 1, "IRQ_STATUS with the queue full");
    env.cycles(3);
    if (env.apb.vif.irq[Domain] !== 1'b1) env.error("irq of the domain not raised");
    $display("top_drops_saturate: %0d records filed, FAULT_DROPS read %0d times while filing",
             issued, drop_reads);
    if (env.sb.poisoned != issued)
      env.error($sformatf("%0d poisoned answers for %0d failing reads", env.sb.poisoned, issued));

    // only a 1 in bit 8 on the domain's own page clears, and the queue is kept
    env.apb.write(4, REG_FAULT_STATUS, 32'h100);
    env.apb.write(0, REG_FAULT_STATUS, 32'h100);
    env.apb.write(Domain, REG_FAULT_STATUS, 32'h0ff);
    expect_reg(Domain, REG_FAULT_DROPS, 65535, "FAULT_DROPS after writes that do not clear it");
    expect_reg(Domain, REG_FAULT_STATUS, 32'h110, "FAULT_STATUS after writes that do not clear it");
    env.apb.write(Domain, REG_FAULT_STATUS, 32'h100);
    expect_reg(Domain, REG_FAULT_DROPS, 0, "FAULT_DROPS after the clear");
    expect_reg(Domain, REG_FAULT_STATUS, 32'h010, "FAULT_STATUS after the clear");
    expect_reg(Domain, REG_IRQ_STATUS, 1, "IRQ_STATUS after the clear with the queue full");

    // counting starts again from zero
    file_records(1);
    expect_reg(Domain, REG_FAULT_DROPS, 1, "FAULT_DROPS after a record dropped past the clear");
    expect_reg(Domain, REG_FAULT_STATUS, 32'h110, "FAULT_STATUS after a record dropped past the clear");

    // the 16 queued records are the model's, and the queue then reads empty
    pop_records(Domain, found);
    if (found.size() != 16) env.error($sformatf("%0d records popped, expected 16", found.size()));
    foreach (found[i]) begin
      smie_fault_rec match;
      if (!env.model.pop_match(Domain, found[i].line, found[i].slot, found[i].syndrome,
                               int'(found[i].kind), match))
        env.error($sformatf("unexpected record %s", found[i].show()));
    end
    expect_reg(Domain, REG_FAULT_STATUS, 32'h100, "FAULT_STATUS with the queue empty");
    env.apb.write(Domain, REG_FAULT_STATUS, 32'h100);
    expect_reg(Domain, REG_FAULT_STATUS, 0, "FAULT_STATUS after the last clear");
    expect_reg(Domain, REG_FAULT_DROPS, 0, "FAULT_DROPS after the last clear");
    env.cycles(3);
    if (env.apb.vif.irq[Domain] !== 1'b0) env.error("irq of the domain still raised");
    forget_records(Domain);
    finish();
  endtask
endclass

class smie_fault_same_cycle_test extends smie_rules_test;
  localparam int Slot = 7;
  localparam int Domain = 3;

  int            next_index;
  smie_fault_rec mac_record;
  smie_fault_rec write_record;

  // cycles of the downstream R, the downstream B and the rise of irq in the last trial
  longint        r_cycle;
  longint        b_cycle;
  longint        irq_cycle;

  function new(string name);
    super.new(name);
  endfunction

  // a failing read (tag or RRESP) and a full write with a BRESP error, each optional. Both wait
  // at the memory, and the write's B is then given offset cycles after the read's R
  task trial(bit with_read, bit dn_read, bit with_write, int offset, bit watch_irq = 1'b1);
    smie_line_addr_t rline = region(Slot, next_index);
    smie_line_addr_t wline = region(Slot, next_index + 1);
    longint start, base;
    next_index += 2;
    mac_record = null;
    write_record = null;
    r_cycle = -1;
    b_cycle = -1;
    irq_cycle = -1;

    if (with_read) begin
      env.preload(Slot, rline, smie_rand512());
      if (dn_read) begin
        env.ddr.rd_error_lines[rline] = 1;
        env.sb.dn_rd_error[rline] = 1'b1;
        mac_record = record(rline, Slot, 0, KIND_DN_READ);
      end else begin
        env.flip(rline, '{}, '{1, 20, 33});
        mac_record = record(rline, Slot, 3, KIND_READ);
      end
      env.ddr.hold_until[rline] = far_cycle;
      void'(env.read(0, Slot, rline, 1));
    end
    if (with_write) begin
      env.ddr.wr_error_lines[wline] = 1;
      env.sb.dn_wr_error[wline] = 1'b1;
      write_record = record(wline, Slot, 0, KIND_DN_WRITE);
      env.ddr.hold_until[wline] = far_cycle;
      void'(env.write(1, Slot, wline, 1));
    end

    start = env.ctl.cycle;
    while (env.ctl.cycle - start < 2000 && ((with_read && !env.ddr.ar_count.exists(rline)) ||
                                             (with_write && landed(wline, 0) < 0)))
      env.cycles(1);
    if (with_read && !env.ddr.ar_count.exists(rline)) env.error("the read never reached the memory");
    if (with_write && landed(wline, 0) < 0) env.error("the write never reached the memory");
    env.cycles(20);

    base = env.ctl.cycle + 10 + (offset < 0 ? longint'(-offset) : 0);
    if (with_read) env.ddr.hold_until[rline] = base;
    if (with_write) env.ddr.hold_until[wline] = base + longint'(offset);
    while (watch_irq && irq_cycle < 0 && env.ctl.cycle < base + 1000) begin
      @(negedge env.ctl.clk);
      if (env.apb.vif.irq[Domain] === 1'b1) irq_cycle = env.ctl.cycle;
    end
    if (watch_irq && irq_cycle < 0) env.error("irq never rose for the trial's records");
    env.wait_idle();
    if (with_read) r_cycle = env.ddr.r_hs_cycle[rline].cycles[0];
    if (with_write) b_cycle = written(wline, 0);
    if (with_read && with_write && b_cycle - r_cycle != longint'(offset))
      env.error($sformatf(
                "downstream B %0d cycles after R, placed at %0d", b_cycle - r_cycle, offset));
  endtask

  // pop the trial's records and clear the model of them
  task check_order(string what, smie_fault_rec wanted[$]);
    smie_fault_rec found[$];
    pop_records(Domain, found);
    compare_records(what, found, wanted);
    forget_records(Domain);
    env.cycles(3);
  endtask

  task run();
    longint mac_delay[2];
    longint write_delay;
    longint check_delay;
    int coincide;
    string names[2] = '{"READ", "DN_READ"};
    env.setup_slot(Slot, Domain);
    env.ddr.read_latency = 4;
    env.ddr.write_latency = 4;
    env.ddr.out_of_order = 1'b0;
    env.apb.write(Domain, REG_IRQ_ENABLE, 32'h1);

    // filing delay of each kind alone, seen at irq, twice over
    for (int k = 0; k < 2; k++) begin
      trial(1'b1, 1'(k), 1'b0, 0);
      mac_delay[k] = irq_cycle - r_cycle;
      check_order($sformatf("%s alone", names[k]), '{mac_record});
      trial(1'b1, 1'(k), 1'b0, 0);
      check_delay = irq_cycle - r_cycle;
      check_order($sformatf("%s alone", names[k]), '{mac_record});
      if (check_delay != mac_delay[k])
        env.error($sformatf("%s record: irq %0d and %0d cycles after R", names[k], mac_delay[k],
                            check_delay));
    end
    trial(1'b0, 1'b0, 1'b1, 0);
    write_delay = irq_cycle - b_cycle;
    check_order("DN_WRITE alone", '{write_record});
    trial(1'b0, 1'b0, 1'b1, 0);
    check_order("DN_WRITE alone", '{write_record});
    if (irq_cycle - b_cycle != write_delay)
      env.error($sformatf("DN_WRITE record: irq %0d and %0d cycles after B", write_delay,
                          irq_cycle - b_cycle));
    $display("top_fault_same_cycle: irq rises %0d (READ), %0d (DN_READ) cycles after R and %0d (DN_WRITE) after B",
             mac_delay[0], mac_delay[1], write_delay);

    // a B placed so that both records are filed in the same cycle, and one cycle either side
    for (int k = 0; k < 2; k++) begin
      coincide = int'(mac_delay[k] - write_delay);
      for (int offset = coincide - 1; offset <= coincide + 1; offset++) begin
        string what = $sformatf("%s with DN_WRITE, B %0d cycles after R", names[k], offset);
        trial(1'b1, 1'(k), 1'b1, offset);
        if (irq_cycle != r_cycle + mac_delay[k] && irq_cycle != b_cycle + write_delay)
          env.error($sformatf("%s: irq rose at %0d, neither record's filing cycle", what,
                              irq_cycle));
        if (offset == coincide && irq_cycle != r_cycle + mac_delay[k])
          env.error($sformatf("%s: the records were not filed in one cycle", what));
        if (offset < coincide) check_order(what, '{write_record, mac_record});
        else check_order(what, '{mac_record, write_record});
      end
    end

    // one place left: the record queued first takes it and the other is dropped
    begin
      smie_fault_rec fillers[$];
      smie_fault_rec found[$];
      coincide = int'(mac_delay[0] - write_delay);
      for (int i = 0; i < 15; i++) begin
        smie_line_addr_t line = region(Slot, 4096 + i);
        env.preload(Slot, line, smie_rand512());
        env.flip(line, '{i}, '{});
        void'(env.read(i % 4, Slot, line, 2 + i % 3));
      end
      env.wait_idle();
      expect_reg(Domain, REG_FAULT_STATUS, 32'h00f, "FAULT_STATUS with 15 records");
      trial(1'b1, 1'b0, 1'b1, coincide, 1'b0);
      expect_reg(Domain, REG_FAULT_STATUS, 32'h110, "FAULT_STATUS after the pair on 15 records");
      expect_reg(Domain, REG_FAULT_DROPS, 1, "FAULT_DROPS after the pair on 15 records");
      pop_records(Domain, found);
      if (found.size() != 16)
        env.error($sformatf("%0d records popped, expected 16", found.size()));
      else if (!mac_record.is_match(found[15].line, found[15].slot, found[15].syndrome,
                                    int'(found[15].kind)))
        env.error($sformatf("last place taken by %s, expected %s", found[15].show(),
                            mac_record.show()));
      env.apb.write(Domain, REG_FAULT_STATUS, 32'h100);
      forget_records(Domain);
    end
    finish();
  endtask
endclass

class smie_keyload_same_drain_test extends smie_rules_test;
  int slots[2] = '{10, 20};
  int pages[2] = '{1, 2};
  int held_ports[2] = '{1, 2};
  longint done[2];
  int index[2];

  function new(string name);
    super.new(name);
  endfunction

  function smie_line_addr_t fresh(int k);
    index[k]++;
    return region(slots[k], 256 + index[k]);
  endfunction

  function bit issued(smie_axi_item items[$]);
    foreach (items[i]) if (!env.ddr.ar_count.exists(items[i].line())) return 1'b0;
    return 1'b1;
  endfunction

  // the key load, then traffic of the slot under the new key and of the lines written before
  task load_and_use(int k, smie_line_addr_t earlier[$]);
    smie_line_addr_t line = fresh(k);
    env.load_key(slots[k], random_key(), random_key(), pages[k]);
    done[k] = env.ctl.cycle;
    void'(env.write(0, slots[k], line, 7 + k));
    void'(env.read(0, slots[k], line, 7 + k, 2));
    foreach (earlier[i]) void'(env.read(3, slots[k], earlier[i], 7 + k));
  endtask

  task run();
    int offsets[3] = '{0, 1, -1};
    env.setup_slot(slots[0], pages[0], 4, 64, 16);
    env.setup_slot(slots[1], pages[1], 4, 64, 16);
    env.ddr.read_latency = 60;

    foreach (offsets[round]) begin
      smie_axi_item held[2];
      smie_axi_item others[$];
      smie_line_addr_t earlier[2][$];
      longint start;

      // lines written through the engine under the old keys
      for (int k = 0; k < 2; k++)
        for (int i = 0; i < 5; i++) begin
          smie_line_addr_t line = fresh(k);
          void'(env.write(3 - k, slots[k], line, 4));
          earlier[k].push_back(line);
        end
      env.wait_idle();

      // a verified read of each slot held by its master, and more reads in flight
      for (int k = 0; k < 2; k++) begin
        env.agents[held_ports[k]].rready_pct = 0;
        held[k] = env.read(held_ports[k], slots[k], earlier[k][0], 5);
      end
      start = env.ctl.cycle;
      while ((env.up_vif[held_ports[0]].rvalid !== 1'b1 || env.up_vif[held_ports[1]].rvalid !== 1'b1)
             && env.ctl.cycle - start < 2000)
        env.cycles(1);
      if (env.up_vif[held_ports[0]].rvalid !== 1'b1 || env.up_vif[held_ports[1]].rvalid !== 1'b1)
        env.error("the held reads are never offered");
      env.ddr.read_latency = 200;
      for (int i = 0; i < 4; i++) begin
        others.push_back(env.read(0, slots[i % 2], earlier[i % 2][1 + i / 2], 10 + i));
        others.push_back(env.read(3, slots[i % 2], earlier[i % 2][3 + i / 2], 10 + i));
      end
      start = env.ctl.cycle;
      while (!issued(others) && env.ctl.cycle - start < 2000) env.cycles(1);
      if (!issued(others)) env.error("the reads in flight never reached the memory");
      env.ddr.read_latency = 60;

      // both loads wait for their held read
      done[0] = -1;
      done[1] = -1;
      fork
        load_and_use(0, earlier[0]);
        load_and_use(1, earlier[1]);
      join_none
      env.cycles(600);
      foreach (others[i])
        if (!others[i].resp_done || others[i].resp != 2'b00 || others[i].poison)
          env.error($sformatf("round %0d: read %0d granted before the loads not answered OKAY",
                              round, i));
      if (done[0] >= 0 || done[1] >= 0)
        env.error($sformatf("round %0d: a key_load completed while its slot's read is held",
                            round));

      // the two R handshakes, and so the two drains, end offsets[round] cycles apart
      if (offsets[round] >= 0) begin
        env.agents[held_ports[0]].rready_pct = 100;
        env.cycles(offsets[round]);
        env.agents[held_ports[1]].rready_pct = 100;
      end else begin
        env.agents[held_ports[1]].rready_pct = 100;
        env.cycles(-offsets[round]);
        env.agents[held_ports[0]].rready_pct = 100;
      end
      wait_answer(held[0], "the held read of the first slot");
      wait_answer(held[1], "the held read of the second slot");
      expect_okay(held[0], "held read of the first slot");
      expect_okay(held[1], "held read of the second slot");
      if (held[1].resp_cycle - held[0].resp_cycle != longint'(offsets[round]))
        env.error($sformatf("round %0d: held reads taken %0d cycles apart, expected %0d", round,
                            held[1].resp_cycle - held[0].resp_cycle, offsets[round]));
      wait_flag(done[0], $sformatf("round %0d: key_load of slot %0d", round, slots[0]));
      wait_flag(done[1], $sformatf("round %0d: key_load of slot %0d", round, slots[1]));
      $display("top_keyload_same_drain: round %0d, R handshakes at +%0d and +%0d, loads seen done at +%0d and +%0d",
               round, held[0].resp_cycle - start, held[1].resp_cycle - start, done[0] - start,
               done[1] - start);
      if (done[0] >= 0 && done[0] <= held[0].resp_cycle)
        env.error("the first key_load completed before its held read was taken");
      if (done[1] >= 0 && done[1] <= held[1].resp_cycle)
        env.error("the second key_load completed before its held read was taken");
      env.wait_idle();
    end
    finish();
  endtask
endclass

class smie_optable_full_test extends smie_rules_test;
  localparam int Reads = 40;
  localparam int Writes = 60;
  localparam int InitSlot = 44;
  localparam int ScrubSlot = 45;
  localparam longint InitLines = 512;

  int     peak;
  longint peak_cycle;
  longint full_cycles;
  longint init_written;
  longint init_done;
  int     over_trackers [4][2];
  longint over_cycle    [4][2];
  longint first_bvalid  [4]    = '{-1, -1, -1, -1};
  longint first_b_hs    [4]    = '{-1, -1, -1, -1};
  smie_axi_item writes  [4][$];

  function new(string name);
    super.new(name);
  endfunction

  function int outstanding(int port, int is_write);
    int count = 0;
    if (is_write != 0) foreach (env.agents[port].wr_out[id]) count += env.agents[port].wr_out[id].size();
    else foreach (env.agents[port].rd_out[id]) count += env.agents[port].rd_out[id].size();
    return count;
  endfunction

  // live entries, and requests accepted beyond the trackers of a port (32 reads, 16 writes)
  task watch_table();
    forever begin
      @(negedge env.ctl.clk);
      if (env.ctl.optable_live > peak) begin
        peak = env.ctl.optable_live;
        peak_cycle = env.ctl.cycle;
      end
      if (env.ctl.optable_live >= 256) full_cycles++;
      for (int p = 0; p < 4; p++) begin
        if (env.up_vif[p].bvalid === 1'b1 && first_bvalid[p] < 0) first_bvalid[p] = env.ctl.cycle;
        if (env.up_vif[p].bvalid === 1'b1 && env.up_vif[p].bready === 1'b1 && first_b_hs[p] < 0)
          first_b_hs[p] = env.ctl.cycle;
      end
      for (int p = 0; p < 4; p++)
        for (int w = 0; w < 2; w++) begin
          int count = outstanding(p, w);
          if (count > (w != 0 ? 16 : 32) && count > over_trackers[p][w]) begin
            if (over_trackers[p][w] == 0) over_cycle[p][w] = env.ctl.cycle;
            over_trackers[p][w] = count;
          end
        end
    end
  endtask

  function longint arrivals(int port, int is_write);
    return env.sb.port_arrivals[port][is_write];
  endfunction

  task run_init();
    init_range(2, InitSlot, region(InitSlot, 0), InitLines, init_written, init_done);
  endtask

  task wait_full(string what);
    longint start = env.ctl.cycle;
    while (peak < 256 && env.ctl.cycle - start < 3000) env.cycles(1);
    env.cycles(200);
    $display("top_optable_full: %s, %0d entries live, peak %0d", what, env.ctl.optable_live, peak);
  endtask

  task run();
    longint start;
    longint held_arrivals[4][2];
    longint scrub_from;
    longint stopped;
    bit full;
    env.ddr.trace = 1'b1;
    for (int p = 0; p < 4; p++) begin
      env.setup_slot(40 + p, 1, 4, 255, 255);
      back_wide(40 + p);
    end
    env.setup_slot(InitSlot, 2);
    if (env.has_scrub) begin
      longint done;
      env.setup_slot(ScrubSlot, 3);
      make_pool(ScrubSlot, 64);
      scrub_region(3, ScrubSlot, region(ScrubSlot, 0), 64, done);
    end
    env.ddr.read_latency = 20;
    env.ddr.write_latency = 20;
    fork
      watch_table();
    join_none

    // every port tracker taken, with the memory answering nothing and the masters holding B
    env.ddr.hold_reads = 1'b1;
    env.ddr.hold_writes = 1'b1;
    for (int p = 0; p < 4; p++) env.agents[p].bready_pct = 0;
    for (int p = 0; p < 4; p++) begin
      for (int i = 0; i < Writes; i++)
        writes[p].push_back(env.write(p, 40 + p, wide_line(40 + p), i % 16));
      for (int i = 0; i < Reads; i++) void'(env.read(p, 40 + p, wide_line(40 + p), i % 32));
    end
    start = env.ctl.cycle;
    do begin
      full = 1'b1;
      for (int p = 0; p < 4; p++) if (arrivals(p, 0) < 32 || arrivals(p, 1) < 16) full = 1'b0;
      if (!full) env.cycles(1);
    end while (!full && env.ctl.cycle - start < 5000);
    if (!full) env.error("the port trackers never filled");
    env.cycles(200);
    $display("top_optable_full: port trackers full, %0d entries live", env.ctl.optable_live);

    // the maintenance source takes what is left, then the masters take B so that more writes
    // come in
    scrub_from = env.ctl.cycle;
    init_done = -1;
    fork
      run_init();
    join_none
    if (env.has_scrub) scrub_enable(1'b1, 1);
    wait_full("masters holding B");
    for (int p = 0; p < 4; p++) env.agents[p].bready_pct = 100;
    wait_full("masters taking B");
    if (peak < 256) env.error($sformatf("only %0d op table entries live at once", peak));

    // nothing moves while the table is full
    for (int p = 0; p < 4; p++) begin
      held_arrivals[p][0] = arrivals(p, 0);
      held_arrivals[p][1] = arrivals(p, 1);
    end
    env.cycles(400);
    $display("top_optable_full: peak %0d entries live at cycle %0d, %0d cycles full", peak,
             peak_cycle, full_cycles);
    for (int p = 0; p < 4; p++) begin
      if (arrivals(p, 0) != held_arrivals[p][0] || arrivals(p, 1) != held_arrivals[p][1])
        env.error($sformatf("port %0d: requests arrived while the table was full", p));
      if (outstanding(p, 0) != 32 || outstanding(p, 1) != 16)
        env.error($sformatf("port %0d: %0d reads and %0d writes outstanding with the table full",
                            p, outstanding(p, 0), outstanding(p, 1)));
      if (env.up_vif[p].arvalid !== 1'b1 || env.up_vif[p].arready !== 1'b0)
        env.error($sformatf("port %0d: a read is not held at ARREADY", p));
      if (env.up_vif[p].awvalid !== 1'b1 || env.up_vif[p].awready !== 1'b0)
        env.error($sformatf("port %0d: a write is not held at AWREADY", p));
    end
    if (env.ctl.optable_live != 256)
      env.error($sformatf("%0d entries live while nothing can complete", env.ctl.optable_live));
    if (init_done >= 0) env.error("init_range completed while the memory answered nothing");

    // the memory lets go, and the waiting requests arrive
    env.ddr.hold_reads = 1'b0;
    env.ddr.hold_writes = 1'b0;
    wait_flag(init_done, "init_range", 40000);
    if (env.has_scrub) scrub_stop(stopped);
    env.wait_idle();
    for (int p = 0; p < 4; p++) begin
      if (arrivals(p, 0) != Reads || arrivals(p, 1) != Writes)
        env.error($sformatf("port %0d: %0d reads and %0d writes arrived, expected %0d and %0d", p,
                            arrivals(p, 0), arrivals(p, 1), Reads, Writes));
      for (int w = 0; w < 2; w++)
        if (over_trackers[p][w] != 0)
          env.error($sformatf("port %0d: %0d %s accepted without a response, from cycle %0d", p,
                              over_trackers[p][w], w != 0 ? "writes" : "reads",
                              over_cycle[p][w]));
      if (over_trackers[p][1] != 0)
        $display("top_optable_full: port %0d AW handshakes 16 to 18 at %0d, %0d and %0d, BVALID first high at %0d, first B handshake at %0d",
                 p, writes[p][15].addr_cycle, writes[p][16].addr_cycle, writes[p][17].addr_cycle,
                 first_bvalid[p], first_b_hs[p]);
    end
    if (init_done >= 0)
      check_job("init_range", region(InitSlot, 0), InitLines, init_written, init_done);
    if (env.has_scrub) begin
      smie_ddr_op ops[$];
      scrub_reads(scrub_from, env.ctl.cycle, ops);
      if (file_scrub_faults(scrub_from, env.ctl.cycle) != 0)
        env.error("a scrub read of an intact line failed");
      $display("top_optable_full: %0d scrub reads", ops.size());
      if (ops.size() == 0) env.error("no scrub read");
    end
    finish();
  endtask
endclass

class smie_fault_rebind_test extends smie_rules_test;
  localparam int Owner = 5;
  localparam int Other = 6;

  function new(string name);
    super.new(name);
  endfunction

  // a release from the owner's page, which leaves the host page free for the bind
  task start_release(int slot);
    release_done = -1;
    fork
      begin
        env.release_slot(slot, Owner);
        release_done = env.ctl.cycle;
      end
    join_none
  endtask

  task run();
    smie_line_addr_t bad = region(30, 0);
    smie_line_addr_t other_bad = region(30, 1);
    smie_line_addr_t bresp_line = region(31, 0);
    smie_axi_item held, late, write;
    smie_fault_rec found[$];
    longint start;
    int status;
    env.setup_slot(30, Owner);
    env.setup_slot(31, Owner);
    env.ddr.read_latency = 20;
    env.ddr.write_latency = 20;
    env.preload(30, bad, smie_rand512());
    env.flip(bad, '{}, '{4, 9});

    // a read of a damaged line granted and kept at the memory
    env.ddr.hold_until[bad] = far_cycle;
    held = env.read(0, 30, bad, 3);
    start = env.ctl.cycle;
    while (!env.ddr.ar_count.exists(bad) && env.ctl.cycle - start < 2000) env.cycles(1);
    if (!env.ddr.ar_count.exists(bad)) env.error("the read of the damaged line was never issued");

    // release and bind to another domain while it is held
    start_release(30);
    env.cycles(300);
    if (release_done >= 0)
      env.error("slot_release completed while a granted read of its slot waits at the memory");
    env.apb.slot_bind(0, 30, Other, 4, 8, 8, status);
    $display("top_fault_rebind: slot_bind during the release, status %0d", status);
    if (status != int'(STATUS_BUSY) && status != int'(STATUS_NOT_OWNER))
      env.error($sformatf("slot_bind during the release status %0d, expected BUSY", status));
    env.ddr.hold_until[bad] = env.ctl.cycle;
    wait_flag(release_done, "slot_release of slot 30");
    env.sb.unfuzz_slot(30);
    if (!held.resp_done || held.resp != 2'b10 || !held.poison)
      env.error($sformatf("the held read of a damaged line: resp %0d poison %0d, expected SLVERR and poison",
                          held.resp, held.poison));
    env.bind_slot(30, Other);
    env.load_key(30, random_key(), random_key());

    // a failing read of the new owner, for its own queue
    env.preload(30, other_bad, smie_rand512());
    env.flip(other_bad, '{8}, '{});
    late = env.read(1, 30, other_bad, 3);
    env.wait_idle();

    // a BRESP error held at the memory past the release and, where it completes first, the rebind
    env.ddr.wr_error_lines[bresp_line] = 1;
    env.sb.dn_wr_error[bresp_line] = 1'b1;
    env.ddr.hold_until[bresp_line] = far_cycle;
    write = env.write(2, 31, bresp_line, 4);
    wait_landed(bresp_line, "the write with a BRESP error");
    wait_answer(write, "the write with a BRESP error");
    start_release(31);
    start = env.ctl.cycle;
    while (release_done < 0 && env.ctl.cycle - start < 3000) env.cycles(1);
    if (release_done >= 0) begin
      env.bind_slot(31, Other);
      env.load_key(31, random_key(), random_key());
      $display("top_fault_rebind: release done before the downstream B, which follows the rebind");
      env.ddr.hold_until[bresp_line] = env.ctl.cycle;
    end else begin
      $display("top_fault_rebind: release waits for the downstream B");
      env.ddr.hold_until[bresp_line] = env.ctl.cycle;
      wait_flag(release_done, "slot_release of slot 31");
      env.bind_slot(31, Other);
      env.load_key(31, random_key(), random_key());
    end
    env.wait_idle();
    if (written(bresp_line, 0) < 0) env.error("the write with a BRESP error never completed");
    env.sb.unfuzz_slot(31);

    // each record in the queue of the domain that owned the slot at the grant
    pop_records(Other, found);
    compare_records("records of the new owner", found, '{
                    record(other_bad, 30, $countones(
                           env.model.tag_of(30, other_bad, env.model.peek(other_bad).data) ^
                           env.model.peek(other_bad).tag), KIND_READ)});
    found.delete();
    pop_records(Owner, found);
    compare_records("records of the owner at grant", found, '{record(bad, 30, 2, KIND_READ),
                                                              record(bresp_line, 31, 0,
                                                                     KIND_DN_WRITE)});
    forget_records(Owner);
    forget_records(Other);
    finish();
  endtask
endclass
