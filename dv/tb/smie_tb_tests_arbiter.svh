// share tests with the grant monitor recording, whose picks place the grants that decide
class smie_arbiter_test extends smie_rate_test;
  function new(string name);
    super.new(name);
  endfunction

  function real port_lowest(int p, string what, output int at);
    int seen;
    real owed;
    real low = meter.lowest(p, at, owed, seen);
    show_port(p, what, at, owed, seen, low);
    return low;
  endfunction

  // grants from the handshakes for comparison, then from the picks, checked against the
  // handshakes, for the verdict
  function bit analyse_both(longint from, longint to);
    int at;
    meter.from_picks = 1'b0;
    meter.analyse(from, to);
    if (meter.unmatched != 0)
      env.error($sformatf("%0d requests without their memory transfers", meter.unmatched));
    for (int p = 0; p < 4; p++)
      if (meter.ready_cycles(p) != 0)
        void'(port_lowest(p, "grants from the handshakes, lowest share", at));
    if (!smie_grant_check(env, name, from, to)) return 1'b0;
    meter.from_picks = 1'b1;
    meter.analyse(from, to);
    meter.check_picks();
    return 1'b1;
  endfunction

  // the meter and the grant monitor record from the first request to the last answer
  task start_record();
    meter.clear();
    meter.recording = 1'b1;
    smie_tb_grant_pkg::start();
  endtask

  task end_record();
    env.wait_idle();
    smie_tb_grant_pkg::stop();
    meter.recording = 1'b0;
  endtask
endclass

// A port whose reads are all refused is charged one MAC slot for each refusal, so it is served
// throughout and is owed its full share once its reads are served.
class smie_refusal_debt_test extends smie_arbiter_test;
  int refused_span = 20000;
  int served_span  = 20000;
  int unbound_slot = 62;

  function new(string name);
    super.new(name);
  endfunction

  task run();
    int slots[4] = '{24, 25, 26, 27};
    longint from, switched, to;
    int at, switch_index;
    real low, after_switch;
    for (int p = 0; p < 3; p++) begin
      env.setup_slot(slots[p], p + 1, 1, 255, 255);
      back_wide(slots[p]);
    end
    latency(8, 16);
    start_meter();
    calibrate(smie_rate_meter::READ, 1, slots[1]);
    calibrate(smie_rate_meter::PARTIAL, 0, slots[0]);
    calibrate(smie_rate_meter::REFUSED, 1, unbound_slot);

    // ports 0 and 2 partial writes, port 1 reads of the unbound slot
    for (int p = 0; p < 4; p++) begin
      read_count[p] = 0;
      write_count[p] = 0;
    end
    for (int p = 0; p < 3; p += 2) begin
      write_slot[p] = slots[p];
      write_count[p] = 3;
      partial[p] = 1'b1;
    end
    read_slot[1] = unbound_slot;
    read_count[1] = 3;

    start_record();
    start_supply();
    env.cycles(warm);
    from = env.ctl.cycle;
    env.cycles(refused_span);

    // port 1 turns to reads of its own bound slot
    switched = env.ctl.cycle;
    read_slot[1] = slots[1];
    env.cycles(served_span);
    to = env.ctl.cycle;
    stop_supply();
    end_record();
    switch_index = int'(switched - from);

    if (analyse_both(from, to)) begin
      $display("%s: port 1 had %0d reads refused before the switch at +%0d", name,
               meter.refused_in(1, 0, switch_index), switch_index);
      for (int p = 0; p < 3; p++)
        $display("%s: before the switch, port %0d owed %0.1f, received %0d, backlogged %0d cycles",
                 name, p, meter.owed_in(p, 0, switch_index), meter.received(p, 0, switch_index),
                 meter.ready_cycles(p));
      for (int p = 0; p < 3; p += 2) void'(port_lowest(p, "lowest share", at));
      low = port_lowest(1, "lowest share", at);
      after_switch = real'(meter.received(1, switch_index, meter.window)) /
          meter.owed_in(1, switch_index, meter.window);
      $display("%s: port 1 lowest share %0.3f (window at +%0d, switch at +%0d), %0.3f in the window after the switch, target at least 0.90",
               name, low, at, switch_index, after_switch);
      if (low < 0.9)
        env.error($sformatf("port 1 got %0.3f of its weighted share in the window at +%0d, the switch at +%0d, below 0.90",
                            low, at, switch_index));
    end
    env.sb.hook = null;
    finish();
  endtask
endclass

// Port 0 keeps one of its slots closing while it floods full writes to another. The refusals
// of the closing slot are charged to port 0 alone.
class smie_refusal_closing_test extends smie_arbiter_test;
  int           span          = 30000;
  int           closing       = 27;
  int           flooded       = 28;
  int           closing_open  = 8;
  int           waiting_least = 5;
  int           free_cycles   = 300;
  int           bound         = 5000;
  bit           running;
  bit           closing_on;
  bit           cycling_done;
  int           releases;
  smie_axi_item closing_items[$];
  smie_axi_item flood_items  [$];

  function new(string name);
    super.new(name);
  endfunction

  function int count_open(ref smie_axi_item items[$], input bit accepted_only);
    int n = 0;
    foreach (items[i])
      if (!items[i].resp_done && (!accepted_only || items[i].addr_done)) n++;
    return n;
  endfunction

  function void prune(ref smie_axi_item items[$]);
    while (items.size() > 0 && items[0].resp_done) void'(items.pop_front());
  endfunction

  // full writes of the flooded slot always wait at AW, and writes of the closing slot up to a
  // number open, on an ID of their own
  task port_zero();
    int issued_flood = 0;
    while (running) begin
      int unsent = 0;
      prune(closing_items);
      prune(flood_items);
      if (closing_on && count_open(closing_items, 1'b0) < closing_open)
        closing_items.push_back(env.write(0, closing, fresh(closing), 0));
      foreach (flood_items[i]) if (!flood_items[i].addr_done) unsent++;
      while (unsent < 3) begin
        flood_items.push_back(env.write(0, flooded, fresh(flooded), 1 + issued_flood % 8));
        issued_flood++;
        unsent++;
      end
      env.cycles(1);
    end
  endtask

  // release with writes of the slot waiting, refuse more while it closes and while it is free,
  // then bind it again once its writes are answered
  task cycle_slot();
    while (running) begin
      longint start = env.ctl.cycle;
      closing_on = 1'b1;
      while (count_open(closing_items, 1'b1) < waiting_least && env.ctl.cycle - start < bound)
        env.cycles(1);
      if (count_open(closing_items, 1'b1) < waiting_least) begin
        env.error($sformatf("fewer than %0d writes of slot %0d accepted and open after %0d cycles",
                            waiting_least, closing, bound));
        break;
      end
      env.release_slot(closing, 0);
      releases++;
      env.cycles(free_cycles);
      closing_on = 1'b0;
      start = env.ctl.cycle;
      while (count_open(closing_items, 1'b0) != 0 && env.ctl.cycle - start < bound) env.cycles(1);
      if (count_open(closing_items, 1'b0) != 0) begin
        env.error($sformatf("writes of the released slot %0d not answered within %0d cycles",
                            closing, bound));
        break;
      end
      env.sb.unfuzz_slot(closing);
      env.setup_slot(closing, 1, 1, 255, 1);
    end
    closing_on = 1'b0;
    cycling_done = 1'b1;
  endtask

  task run();
    int slots[4] = '{28, 29, 30, 31};
    longint from, to;
    real lowest = 1.0e9;
    int lowest_port = 1;
    int lowest_at;

    // a write cap of 1 keeps writes of the closing slot waiting on their trackers
    env.setup_slot(closing, 1, 1, 255, 1);
    env.setup_slot(flooded, 1, 1, 255, 255);
    for (int p = 1; p < 4; p++) begin
      env.setup_slot(slots[p], p + 1, 1, 255, 255);
      back_wide(slots[p]);
    end
    latency(8, 16);
    start_meter();
    calibrate(smie_rate_meter::READ, 1, slots[1]);
    calibrate(smie_rate_meter::WRITE, 0, flooded);

    // ports 1 to 3 read their own slots
    reads_only(slots);
    read_count[0] = 0;

    start_record();
    running = 1'b1;
    start_supply();
    fork
      port_zero();
      cycle_slot();
    join_none
    env.cycles(warm);
    from = env.ctl.cycle;
    env.cycles(span);
    to = env.ctl.cycle;
    running = 1'b0;
    while (!cycling_done) env.cycles(1);
    stop_supply();
    env.agents[0].drop_unsent();
    end_record();

    if (releases < 2) env.error($sformatf("slot %0d released %0d times, fewer than 2", closing,
                                          releases));
    if (analyse_both(from, to)) begin
      $display("%s: slot %0d released %0d times, port 0 refused %0d writes in %0d cycles", name,
               closing, releases, meter.refused_in(0, 0, int'(to - from)), to - from);
      for (int p = 0; p < 4; p++) begin
        int at;
        real low = port_lowest(p, "lowest share", at);
        if (p != 0 && low < lowest) begin
          lowest = low;
          lowest_port = p;
          lowest_at = at;
        end
      end
      $display("%s: lowest share of ports 1 to 3 %0.3f (port %0d, window at +%0d), target at least 0.90",
               name, lowest, lowest_port, lowest_at);
      if (lowest < 0.9)
        env.error($sformatf("port %0d got %0.3f of its weighted share in the window at +%0d, below 0.90",
                            lowest_port, lowest, lowest_at));
    end
    env.sb.hook = null;
    finish();
  endtask
endclass

// Port 1 reads through several slots with a read cap of 1 each, and is backlogged while one of
// them has room and a read past its earliest grant.
class smie_cap_slots_test extends smie_arbiter_test;
  int span        = 20000;
  int weights [4] = '{1, 4, 1, 1};
  int counts  [$] = '{2, 8};
  int slots   [4] = '{32, 33, 41, 42};
  int first_capped = 33;

  function new(string name);
    super.new(name);
  endfunction

  // cycles from the R handshake that returned a slot's room to the grant of a read that was
  // waiting for it
  function void return_gap(int count, longint from, longint to, bit histogram);
    int gaps[$];
    int tally[int];
    longint total = 0;
    int least = 1 << 30;
    meter.room_waits(1, from, to, gaps);
    foreach (gaps[k]) begin
      total += longint'(gaps[k]);
      if (gaps[k] < least) least = gaps[k];
      tally[gaps[k] < 20 ? gaps[k] : 20]++;
    end
    $display("%s: %0d slots, a read waiting when its slot's room returned was granted %0.1f cycles after the R handshake on average, %0d at the least, over %0d reads",
             name, count, gaps.size() > 0 ? real'(total) / real'(gaps.size()) : 0.0,
             gaps.size() > 0 ? least : -1, gaps.size());
    if (histogram)
      foreach (tally[gap])
        $display("%s: grant %s%0d cycles after the R handshake that returned the room: %0d reads",
                 name, gap == 20 ? string'("at least ") : string'(""), gap, tally[gap]);
  endfunction

  // the ports other than port 1 use one slot each at caps of 255
  task bind_slots();
    for (int p = 0; p < 4; p++) if (p != 1) begin
      env.setup_slot(slots[p], p + 1, 1, 255, 255);
      back_wide(slots[p]);
    end
    for (int s = first_capped; s < first_capped + counts[counts.size()-1]; s++) begin
      env.setup_slot(s, 2, 1, 1, 255);
      back_wide(s);
    end
    for (int p = 0; p < 4; p++) env.port_weight(p, weights[p]);
    latency(8, 16);
  endtask

  // one recorded run of port 1 over count capped slots, and the lowest share of any port
  task measure(int count, output real worst);
    longint from;
    int lag_least = 1 << 30;
    int lag_most = 0;
    read_slots[1].delete();
    for (int k = 0; k < count; k++) read_slots[1].push_back(first_capped + k);
    issued[1] = 0;
    meter.from_picks = 1'b0;
    load(span, from);
    worst = 0.0;
    for (int p = 0; p < 4; p++) begin
      int at;
      void'(port_lowest(p, "grants from the handshakes, lowest share", at));
    end
    if (!smie_grant_check(env, name, from, from + span)) return;

    meter.from_picks = 1'b1;
    meter.analyse(from, from + span);
    meter.check_picks();
    foreach (meter.ops[n])
      if (meter.ops[n].port == 1 && meter.ops[n].kind == smie_rate_meter::READ &&
          meter.ops[n].first >= 0 && meter.ops[n].grant < longint'(1) << 40) begin
        int lag = int'(meter.ops[n].first - meter.ops[n].grant);
        if (lag < lag_least) lag_least = lag;
        if (lag > lag_most) lag_most = lag;
      end
    $display("%s: %0d slots, port 1 backlogged in %0d and with work in %0d of %0d cycles, received %0d reads, downstream AR %0d to %0d cycles after the grant",
             name, count, meter.ready_cycles(1), meter.work_cycles(1), span,
             meter.received(1, 0, span), lag_least, lag_most);
    return_gap(count, from, from + span, 1'b1);
    worst = 1.0e9;
    for (int p = 0; p < 4; p++) begin
      int at;
      real low = port_lowest(p, $sformatf("%0d slots, lowest share", count), at);
      if (low < worst) worst = low;
      if (low < 0.9)
        env.error($sformatf("%0d slots at a read cap of 1: port %0d got %0.3f of its weighted share in the window at +%0d, below 0.90",
                            count, p, low, at));
    end
  endtask

  task run();
    real worst = 1.0e9;
    string worst_case;
    bind_slots();
    start_meter();
    meter.weights = weights;
    calibrate(smie_rate_meter::READ, 1, first_capped);
    calibrate(smie_rate_meter::PARTIAL, 0, slots[0]);

    // port 0 partial writes, ports 2 and 3 reads, port 1 reads over its capped slots
    reads_only(slots);
    read_count[0] = 0;
    write_slot[0] = slots[0];
    write_count[0] = 3;
    partial[0] = 1'b1;
    foreach (counts[c]) begin
      real low;
      measure(counts[c], low);
      if (low < worst) begin
        worst = low;
        worst_case = $sformatf("%0d slots", counts[c]);
      end
    end
    $display("%s: lowest share of any port %0.3f (%s), target at least 0.90", name, worst,
             worst_case);
    env.sb.hook = null;
    finish();
  endtask
endclass

// Eight capped slots of port 1 beside three ports at caps of 255, on slots 5 to 8 and 40 to 47
class smie_cap_slots_return_test extends smie_cap_slots_test;
  function new(string name);
    super.new(name);
    span = 14000;
    warm = 500;
    counts = '{8};
    slots = '{5, 6, 7, 8};
    first_capped = 40;
  endfunction

  task run();
    real worst;
    int aw_to_b[$];
    for (int p = 0; p < 4; p++) begin
      env.setup_slot(slots[p], p, 1, 255, 255);
      back_wide(slots[p]);
    end
    for (int s = first_capped; s < first_capped + 8; s++) begin
      env.setup_slot(s, 1, 1, 1, 255);
      back_wide(s);
    end
    for (int p = 0; p < 4; p++) env.port_weight(p, weights[p]);

    // reads answered 8 to 16 cycles after AR, writes 10 to 40 cycles after AW
    env.ddr.read_latency = 8;
    env.ddr.jitter = 8;
    env.ddr.write_latency = 10;
    env.ddr.write_jitter = 30;
    env.ddr.write_from_aw = 1'b1;
    env.ddr.out_of_order = 1'b1;
    back_pressure(100, 100);
    start_meter();
    meter.weights = weights;

    // port 0 partial writes of slot 5, ports 2 and 3 reads, port 1 reads over slots 40 to 47
    reads_only(slots);
    read_count[0] = 0;
    write_slot[0] = slots[0];
    write_count[0] = 3;
    partial[0] = 1'b1;
    measure(8, worst);
    foreach (env.ddr.wr_trace[i])
      if (env.ddr.wr_trace[i].done_cycle >= 0)
        aw_to_b.push_back(int'(env.ddr.wr_trace[i].done_cycle - env.ddr.wr_trace[i].start_cycle));
    aw_to_b.sort();
    if (aw_to_b.size() > 0)
      $display("%s: downstream AW to B %0d to %0d cycles over %0d writes", name, aw_to_b[0],
               aw_to_b[$], aw_to_b.size());
    $display("%s: lowest share of any port %0.3f, target at least 0.90", name, worst);
    env.sb.hook = null;
    finish();
  endtask
endclass
