// share tests measured both by the grant monitor and at the ports
class smie_arbiter_test extends smie_rate_test;
  function new(string name);
    super.new(name);
  endfunction

  function void show_monitor(int src, string what, longint from, longint to);
    $display("%s: %s, source %0d: grant monitor owed %0.1f, received %0d, share %0.3f, backlogged %0d of %0d cycles",
             name, what, src, smie_tb_grant_pkg::owed_in(src, from, to),
             smie_tb_grant_pkg::received_in(src, from, to),
             smie_tb_grant_pkg::share(src, from, to), smie_tb_grant_pkg::backlog_in(src, from, to),
             to - from);
  endfunction

  // lowest share of the grant monitor over the windows in [from, to)
  function real monitor_lowest(int src, longint from, longint to, output longint at);
    real low = smie_tb_grant_pkg::lowest_share(src, from, to, meter.window, at);
    show_monitor(src, $sformatf("lowest window at +%0d", at - from), at, at + meter.window);
    return low;
  endfunction

  // lowest share at the ports over every window of the analysed span
  function real port_lowest(int p, output int at);
    int seen;
    real owed;
    real low = meter.lowest(p, at, owed, seen);
    show_port(p, "port-level lowest share", at, owed, seen, low);
    return low;
  endfunction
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
    longint from, switched, to, at;
    int port_at;
    real low, after_switch, port_low, port_after;
    int switch_index;
    for (int p = 0; p < 3; p++) begin
      env.setup_slot(slots[p], p + 1, 1, 255, 255);
      back_wide(slots[p]);
    end
    latency(8, 16);
    start_meter();
    meter.charge_refusals = 1'b1;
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

    meter.clear();
    meter.recording = 1'b1;
    smie_tb_grant_pkg::start();
    start_supply();
    env.cycles(warm);
    from = env.ctl.cycle;
    env.cycles(refused_span);

    // port 1 turns to reads of its own bound slot
    switched = env.ctl.cycle;
    read_slot[1] = slots[1];
    env.cycles(served_span);
    to = env.ctl.cycle;
    env.cycles(2);
    smie_tb_grant_pkg::stop();
    stop_supply();
    env.wait_idle();
    meter.analyse(from, to);
    meter.recording = 1'b0;
    if (meter.unmatched != 0)
      env.error($sformatf("%0d requests without a first handshake", meter.unmatched));
    switch_index = int'(switched - from);

    $display("%s: port 1 had %0d reads refused before the switch at +%0d", name,
             meter.refused_in(1, 0, switch_index), switch_index);
    for (int p = 0; p < 3; p += 2) begin
      int at_port;
      void'(port_lowest(p, at_port));
    end
    port_low = port_lowest(1, port_at);
    port_after = real'(meter.received(1, switch_index, meter.window)) /
        meter.owed_in(1, switch_index, meter.window);
    $display("%s: port 1 at the ports, window after the switch: share %0.3f", name, port_after);

    if (smie_grant_check(env, name, from, to)) begin
      for (int s = 0; s < 3; s++) show_monitor(s, "before the switch", from, switched);
      for (int s = 0; s < 3; s++) show_monitor(s, "window after the switch", switched,
                                               switched + meter.window);
      for (int s = 0; s < 3; s += 2) void'(monitor_lowest(s, from, to, at));
      low = monitor_lowest(1, from, to, at);
      after_switch = smie_tb_grant_pkg::share(1, switched, switched + meter.window);
      $display("%s: port 1 lowest share %0.3f (window at +%0d, switch at +%0d), %0.3f in the window after the switch, %0.3f at the ports, target at least 0.90",
               name, low, at - from, switch_index, after_switch, port_low);
      if (low < 0.9)
        env.error($sformatf("port 1 got %0.3f of its weighted share in the window at +%0d, the switch at +%0d, below 0.90",
                            low, at - from, switch_index));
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
    longint from, to, at;
    real lowest = 1.0e9;
    real port_lowest_seen = 1.0e9;
    int lowest_port = 1;
    longint lowest_at;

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

    meter.clear();
    meter.recording = 1'b1;
    smie_tb_grant_pkg::start();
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
    env.cycles(2);
    smie_tb_grant_pkg::stop();
    running = 1'b0;
    while (!cycling_done) env.cycles(1);
    stop_supply();
    env.agents[0].drop_unsent();
    env.wait_idle();
    meter.analyse(from, to);
    meter.recording = 1'b0;
    if (meter.unmatched != 0)
      env.error($sformatf("%0d requests without a first handshake", meter.unmatched));

    $display("%s: slot %0d released %0d times, port 0 refused %0d writes in %0d cycles", name,
             closing, releases, meter.refused_in(0, 0, int'(to - from)), to - from);
    for (int p = 0; p < 4; p++) begin
      int port_at;
      real low = port_lowest(p, port_at);
      if (p != 0 && low < port_lowest_seen) port_lowest_seen = low;
    end
    if (releases < 2) env.error($sformatf("slot %0d released %0d times, fewer than 2", closing,
                                          releases));

    if (smie_grant_check(env, name, from, to)) begin
      for (int s = 0; s < 4; s++) show_monitor(s, "whole span", from, to);
      for (int p = 0; p < 4; p++) begin
        real low = monitor_lowest(p, from, to, at);
        if (p != 0 && low < lowest) begin
          lowest = low;
          lowest_port = p;
          lowest_at = at;
        end
      end
      $display("%s: lowest share of ports 1 to 3 %0.3f (port %0d, window at +%0d), %0.3f at the ports, target at least 0.90",
               name, lowest, lowest_port, lowest_at - from, port_lowest_seen);
      if (lowest < 0.9)
        env.error($sformatf("port %0d got %0.3f of its weighted share in the window at +%0d, below 0.90",
                            lowest_port, lowest, lowest_at - from));
    end
    env.sb.hook = null;
    finish();
  endtask
endclass

// Port 1 reads through several slots with a read cap of 1 each, and is owed its share while one
// of them has room and a read waiting.
class smie_cap_slots_test extends smie_arbiter_test;
  int span        = 20000;
  int weights [4] = '{1, 4, 1, 1};
  int counts  [2] = '{2, 8};

  function new(string name);
    super.new(name);
  endfunction

  // cycles from the R handshake of a slot's read to the grant of its next read, when that read
  // was already waiting
  function void return_gap(int count);
    longint last[int];
    longint total = 0;
    int gaps = 0;
    int least = 1 << 30;
    foreach (meter.ops[n]) begin
      smie_rate_op op = meter.ops[n];
      if (op.port != 1 || op.kind != smie_rate_meter::READ || op.answer < 0) continue;
      if (last.exists(op.slot) && op.arrival + longint'(ARRIVAL_TO_GRANT) <= last[op.slot] &&
          op.grant < longint'(1) << 40) begin
        int gap = int'(op.grant - last[op.slot]);
        total += longint'(gap);
        gaps++;
        if (gap < least) least = gap;
      end
      last[op.slot] = op.answer;
    end
    $display("%s: %0d slots, a read waiting when its slot's room returned was granted %0.1f cycles after the R handshake on average, %0d at the least, over %0d reads",
             name, count, gaps > 0 ? real'(total) / real'(gaps) : 0.0, least, gaps);
  endfunction

  task run();
    int slots[4] = '{32, 33, 41, 42};
    real worst = 1.0e9;
    string worst_case;
    for (int p = 0; p < 4; p++) if (p != 1) begin
      env.setup_slot(slots[p], p + 1, 1, 255, 255);
      back_wide(slots[p]);
    end
    for (int s = 33; s < 41; s++) begin
      env.setup_slot(s, 2, 1, 1, 255);
      back_wide(s);
    end
    for (int p = 0; p < 4; p++) env.port_weight(p, weights[p]);
    latency(8, 16);
    start_meter();
    meter.weights = weights;
    calibrate(smie_rate_meter::READ, 1, 33);
    calibrate(smie_rate_meter::PARTIAL, 0, slots[0]);

    // port 0 partial writes, ports 2 and 3 reads, port 1 reads over its capped slots
    reads_only(slots);
    read_count[0] = 0;
    write_slot[0] = slots[0];
    write_count[0] = 3;
    partial[0] = 1'b1;
    foreach (counts[c]) begin
      longint from;
      longint at;
      int port_at, pick_at, seen, lag_least, lag_most;
      real owed, port_low, pick_low;
      real monitor_low = 0.0;
      meter.slot_cap.delete();
      read_slots[1].delete();
      for (int k = 0; k < counts[c]; k++) begin
        read_slots[1].push_back(33 + k);
        meter.cap_slot(1, 33 + k, 1);
      end
      smie_tb_grant_pkg::start();
      load(span, from);
      smie_tb_grant_pkg::stop();

      // grants placed from the downstream AR
      for (int p = 0; p < 4; p++) if (p != 1) void'(port_lowest(p, port_at));
      port_low = port_lowest(1, port_at);
      $display("%s: %0d slots, port 1 had a slot with room and a read waiting in %0d of %0d cycles and received %0d reads",
               name, counts[c], meter.ready_cycles(1, 1'b1), span, meter.received(1, 0, span));

      // the same with the grants of port 1 two cycles after their picks
      for (int k = 0; k < counts[c]; k++)
        meter.slot_grants[33+k] = smie_tb_grant_pkg::read_picks[33+k];
      meter.analyse(from, from + span);
      lag_least = 1 << 30;
      lag_most = 0;
      foreach (meter.ops[n])
        if (meter.ops[n].port == 1 && meter.ops[n].kind == smie_rate_meter::READ &&
            meter.ops[n].first >= 0 && meter.ops[n].grant < longint'(1) << 40) begin
          int lag = int'(meter.ops[n].first - meter.ops[n].grant);
          if (lag < lag_least) lag_least = lag;
          if (lag > lag_most) lag_most = lag;
        end
      pick_low = meter.lowest(1, pick_at, owed, seen);
      show_port(1, "share with grants from the picks", pick_at, owed, seen, pick_low);
      $display("%s: %0d slots, port 1 had a slot with room and a read waiting in %0d cycles with grants from the picks, downstream AR %0d to %0d cycles after the grant",
               name, counts[c], meter.ready_cycles(1, 1'b1), lag_least, lag_most);
      return_gap(counts[c]);
      if (lag_least < meter.lag[smie_rate_meter::READ])
        env.error($sformatf("a read of port 1 reached the downstream AR %0d cycles after its placed grant, before the %0d of the specification",
                            lag_least, meter.lag[smie_rate_meter::READ]));
      meter.slot_grants.delete();

      if (smie_grant_check(env, name, from, from + span))
        monitor_low = monitor_lowest(1, from, from + span, at);
      $display("%s: %0d slots at a read cap of 1, port 1 lowest share %0.3f with grants from the picks (window at +%0d), %0.3f with grants from the downstream AR, %0.3f by the grant monitor, target at least 0.90",
               name, counts[c], pick_low, pick_at, port_low, monitor_low);
      if (pick_low < worst) begin
        worst = pick_low;
        worst_case = $sformatf("%0d slots", counts[c]);
      end
      if (pick_low < 0.9)
        env.error($sformatf("%0d slots at a read cap of 1: port 1 got %0.3f of the share owed while a slot had room, below 0.90",
                            counts[c], pick_low));
    end
    $display("%s: lowest share of port 1 %0.3f (%s)", name, worst, worst_case);
    env.sb.hook = null;
    finish();
  endtask
endclass
