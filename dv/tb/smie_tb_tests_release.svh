// All four ports read on 16 IDs, a quarter of the reads on two hot IDs, over a memory that
// returns due lines in a random order. A round has a stress phase, which ends with every port
// stalled until its trackers are full, and two measured phases without bursts or RREADY stretches
// on the measured ports, first all four and then one port of each bank beside a stressed partner.
class smie_release_test extends smie_protocol_test;
  // cycles from the release of a verified line to that of its waiting same-ID successor, at most
  localparam int WaitBound = 189;

  int              own_slots [4]          = '{9, 18, 27, 36};
  int              shared_slot            = 45;
  int              closing_slot           = 50;
  int              closing_domain         = 5;
  int              unbound_slot           = 60;
  int              ids                    = 16;
  int              hot_ids                = 2;
  int              rounds                 = 3;
  int              stress_span            = 4000;
  int              measure_span           = 3000;
  int              latency_budget         = 40;

  // requests per port and cycle, and the shares of kinds, all in permille
  int              permille               = 225;
  int              stressed_permille      = 150;
  int              hot_permille           = 250;
  int              burst_permille         = 50;
  int              refusal_permille       = 50;
  int              closing_permille       = 80;
  int              shared_permille        = 200;
  int              poison_permille        = 30;
  int              burst_beats_max        = 8;

  // one burst of 64 to 256 beats at a random cycle in every period of this many cycles, 0 for none
  int              long_burst_period;

  // RREADY stretches of the stress phase
  bit [3:0]        stall_ports            = 4'hf;
  int              stall_min              = 20;
  int              stall_max              = 400;
  int              ready_min              = 20;
  int              ready_max              = 300;
  int              pile_cycles            = 300;

  bit              stalling;
  bit              stall_done;
  bit              release_done;
  int              refusal_count;
  int              placed [4];
  int              bursts_placed [4];
  longint          worst_measured [4];
  longint          measured_reads [4];
  longint          drain_worst [4];
  int              releases;
  int              closing_served;
  int              closing_refused;
  int              burst_total;
  int              refusal_total;
  int              damaged;
  longint          burst_beats_seen;
  bit              used [smie_line_addr_t];
  bit              in_burst [4];
  bit [7:0]        burst_id [4];
  smie_axi_item    burst_items [$];
  smie_axi_item    refusal_items [$];
  smie_axi_item    closing_items [$];
  smie_line_addr_t quiet_lines [$];

  function new(string name);
    super.new(name);
    max_cycles = 400000;
  endfunction

  function smie_line_addr_t fresh(int slot);
    smie_line_addr_t line;
    do line = wide_line(slot); while (used.exists(line));
    used[line] = 1'b1;
    return line;
  endfunction

  // a new line of the slot, now and then with flipped data or tag bits
  function smie_line_addr_t read_line(int slot);
    smie_line_addr_t line = fresh(slot);
    if ($urandom_range(999) < poison_permille) begin
      if ($urandom_range(3) == 0) env.flip(line, '{}, '{$urandom_range(63)});
      else env.flip(line, '{$urandom_range(511), $urandom_range(511)}, '{});
      damaged++;
    end
    return line;
  endfunction

  function void burst_read(int port, int id, int len, longint due);
    smie_axi_item item = request(1'b0, own_slots[port], fresh(own_slots[port]), id, len);
    item.not_before = due;
    env.agents[port].push(item);
    burst_items.push_back(item);
    quiet_lines.push_back(item.line());
    bursts_placed[port]++;
  endfunction

  function int draw_id();
    if ($urandom_range(999) < hot_permille) return $urandom_range(hot_ids - 1);
    return $urandom_range(ids - 1);
  endfunction

  function void place(int port, longint due, bit bursts);
    smie_axi_item item;
    int id = draw_id();
    int draw = $urandom_range(999);
    placed[port]++;
    if (bursts && draw < burst_permille) begin
      burst_read(port, id, $urandom_range(burst_beats_max - 1, 1), due);
      return;
    end
    draw = $urandom_range(999);
    if (draw < refusal_permille) begin
      item = env.read(port, unbound_slot, region(unbound_slot, refusal_count), id);
      quiet_lines.push_back(item.line());
      refusal_items.push_back(item);
      refusal_count++;
    end else if (draw < refusal_permille + closing_permille) begin
      item = env.read(port, closing_slot, read_line(closing_slot), id);
      closing_items.push_back(item);
    end else if (draw < refusal_permille + closing_permille + shared_permille) begin
      item = env.read(port, shared_slot, read_line(shared_slot), id);
    end else begin
      item = env.read(port, own_slots[port], read_line(own_slots[port]), id);
    end
    item.not_before = due;
  endfunction

  // requests placed ahead, each port with its own rate and with or without bursts
  function void schedule(longint base, int span, int rates[4], bit [3:0] bursts);
    placed = '{0, 0, 0, 0};
    bursts_placed = '{0, 0, 0, 0};
    for (int p = 0; p < 4; p++) begin
      int long_at = -1;
      for (int c = 0; c < span; c++) begin
        if (bursts[p] && long_burst_period > 0 && c % long_burst_period == 0)
          long_at = c + $urandom_range(long_burst_period - 1);
        if (c == long_at) begin
          burst_read(p, $urandom_range(ids - 1), $urandom_range(255, 63), base + longint'(c));
          placed[p]++;
        end
        if ($urandom_range(999) < rates[p]) place(p, base + longint'(c), bursts[p]);
      end
    end
  endfunction

  // stretches of RREADY low (or at 20%) on a random subset of the ports, between stretches of
  // RREADY high on all of them
  task stall_stretches(bit [3:0] ports);
    while (stalling) begin
      bit [3:0] low = 4'($urandom()) & ports;
      int pct = $urandom_range(3) == 0 ? 20 : 0;
      int n = $urandom_range(stall_max, stall_min);
      for (int p = 0; p < 4; p++) env.agents[p].rready_pct = low[p] ? pct : 100;
      for (int i = 0; i < n && stalling; i++) env.cycles(1);
      for (int p = 0; p < 4; p++) env.agents[p].rready_pct = 100;
      n = $urandom_range(ready_max, ready_min);
      for (int i = 0; i < n && stalling; i++) env.cycles(1);
    end
    stall_done = 1'b1;
  endtask

  task start_stalls(bit [3:0] ports);
    stalling   = 1'b1;
    stall_done = 1'b0;
    fork
      stall_stretches(ports);
    join_none
  endtask

  task stop_stalls();
    stalling = 1'b0;
    while (!stall_done) env.cycles(1);
  endtask

  // every beat of a read burst is SLVERR with zero data and RUSER 0, and nothing else of the port
  // comes between its beats
  task watch_bursts();
    forever begin
      @(negedge env.ctl.clk);
      if (env.ctl.rst_n !== 1'b1) continue;
      for (int p = 0; p < 4; p++) begin
        virtual smie_tb_up_if vif = env.up_vif[p];
        if (vif.rvalid === 1'b1 && vif.rready === 1'b1 && (in_burst[p] || vif.rlast !== 1'b1)) begin
          burst_beats_seen++;
          if (in_burst[p] && vif.rid !== burst_id[p])
            violation($sformatf("burst_between_%0d", p), $sformatf(
                      "port %0d: beat of id %0d inside the burst of id %0d", p, vif.rid, burst_id[p]));
          if (vif.rresp !== 2'b10 || vif.ruser !== 1'b0 || vif.rdata !== '0)
            violation($sformatf("burst_beat_%0d", p), $sformatf(
                      "port %0d: burst beat of id %0d with resp %0d ruser %0d%s", p, vif.rid,
                      vif.rresp, vif.ruser, vif.rdata === '0 ? "" : " and data"));
          if (!in_burst[p]) burst_id[p] = vif.rid;
          in_burst[p] = vif.rlast !== 1'b1;
        end
      end
    end
  endtask

  function void restart();
    env.ddr.r_hs_cycle.delete();
    env.ddr.r_offer_cycle.delete();
    env.sb.timings.delete();
    for (int p = 0; p < 4; p++) begin
      env.sb.port_arrivals[p] = '{0, 0};
      env.sb.port_last_arrival[p] = '{0, 0};
    end
  endfunction

  // beats still to come on a port, counted from its bursts not yet answered
  function int burst_beats_open(int port);
    int beats = 0;
    foreach (env.agents[port].ar_q[i]) beats += int'(env.agents[port].ar_q[i].len);
    foreach (env.agents[port].rd_out[id])
      foreach (env.agents[port].rd_out[id][i]) beats += int'(env.agents[port].rd_out[id][i].len);
    return beats;
  endfunction

  // Every port holds RREADY low until its 32 trackers are taken or nothing waits at its AR, and
  // for pile_cycles more, so that the verified lines of both ports of a bank wait together. All
  // ports then take responses again. A chain of n reads of one ID drains within n times the wait
  // bound of a line behind its predecessor, after the memory latency and the request path.
  task drain(string label);
    longint start;
    longint bound [4];
    longint done  [4];
    int     open  [4];
    int     queued[4];
    longint limit = 0;
    bit     full;
    stop_stalls();
    for (int p = 0; p < 4; p++) env.agents[p].rready_pct = 0;
    start = env.ctl.cycle;
    do begin
      env.cycles(1);
      full = 1'b1;
      for (int p = 0; p < 4; p++)
        if (rd_open[p] < 32 && env.agents[p].ar_q.size() > 0) full = 1'b0;
    end while (!full && env.ctl.cycle - start < 5000);
    env.cycles(pile_cycles);

    start = env.ctl.cycle;
    for (int p = 0; p < 4; p++) begin
      open[p] = rd_open[p];
      queued[p] = env.agents[p].ar_q.size();
      bound[p] = longint'(env.ddr.read_latency + env.ddr.jitter + 200 + burst_beats_open(p)) +
          longint'(WaitBound) * longint'(open[p] + queued[p]);
      done[p] = -1;
      if (bound[p] > limit) limit = bound[p];
      env.agents[p].rready_pct = 100;
    end
    while (env.ctl.cycle - start <= limit) begin
      bit all_done = 1'b1;
      for (int p = 0; p < 4; p++) begin
        if (done[p] < 0 && env.agents[p].idle_now()) done[p] = env.ctl.cycle - start;
        if (done[p] < 0) all_done = 1'b0;
      end
      if (all_done) break;
      env.cycles(1);
    end
    for (int p = 0; p < 4; p++) begin
      $display("%s: %s, port %0d had %0d reads open and %0d waiting at AR when RREADY rose, drained in %0d cycles (bound %0d)",
               name, label, p, open[p], queued[p], done[p], bound[p]);
      if (done[p] < 0 || done[p] > bound[p])
        env.error($sformatf("%s: port %0d not drained within %0d cycles after RREADY rose", label,
                            p, bound[p]));
      if (done[p] > drain_worst[p]) drain_worst[p] = done[p];
    end
  endtask

  task release_closing(longint at);
    release_done = 1'b0;
    fork
      begin
        while (env.ctl.cycle < at) env.cycles(1);
        env.release_slot(closing_slot, 0);
        releases++;
        release_done = 1'b1;
      end
    join_none
  endtask

  // added latency per port of the reads measured since the last restart, held to the budget on
  // the ports in budget
  function void port_figures(string label, bit [3:0] budget);
    for (int p = 0; p < 4; p++) begin
      smie_sb_timing worst;
      int count = 0;
      int over = 0;
      int waited = 0;
      longint waited_worst = 0;
      real sum = 0.0;
      worst = null;
      foreach (env.sb.timings[i]) begin
        smie_sb_timing timing = env.sb.timings[i];
        if (timing.port != p) continue;
        count++;
        sum += real'(timing.added());
        if (timing.turn > timing.offer) begin
          waited++;
          if (timing.added() > waited_worst) waited_worst = timing.added();
        end
        if (timing.added() > longint'(latency_budget)) over++;
        if (worst == null || timing.added() > worst.added()) worst = timing;
      end
      if (count == 0) begin
        if (budget[p]) env.error($sformatf("%s: no reads of port %0d measured", label, p));
        continue;
      end
      if (!budget[p]) begin
        $display("%s: %s, port %0d, %0d reads, added latency worst %0d cycles, mean %0.1f, no target",
                 name, label, p, count, worst.added(), sum / real'(count));
        continue;
      end
      $display("%s: %s, port %0d, %0d reads, added latency worst %0d cycles, mean %0.1f, %0d above the target of at most %0d, %0d counted from their predecessor with a worst of %0d",
               name, label, p, count, worst.added(), sum / real'(count), over, latency_budget,
               waited, waited_worst);
      $display("%s: %s, port %0d, worst read id %0d line %0h, first downstream RVALID @%0d, predecessor released %s, upstream RVALID @%0d",
               name, label, p, worst.id, worst.line, worst.offer,
               worst.turn < 0 ? "never" : $sformatf("@%0d", worst.turn - 1), worst.valid);
      if (worst.added() > worst_measured[p]) worst_measured[p] = worst.added();
      measured_reads[p] += count;
      if (worst.added() > longint'(latency_budget))
        env.error($sformatf("%s: port %0d latency %0d above %0d, %0d of %0d reads", label, p,
                            worst.added(), latency_budget, over, count));
    end
  endfunction

  // the ports in budget must take their load as placed
  function void port_load(string label, bit [3:0] budget, longint base, int span);
    for (int p = 0; p < 4; p++) begin
      real offered = real'(placed[p]) / real'(span);
      real accepted;
      if (!budget[p]) continue;
      accepted = real'(env.sb.port_arrivals[p][0]) /
          real'(env.sb.port_last_arrival[p][0] - base + 1);
      $display("%s: %s, port %0d accepted %0.3f reads per cycle of %0.3f offered (target at least %0.3f)",
               name, label, p, accepted, offered, offered - 0.005);
      if (accepted < offered - 0.005)
        env.error($sformatf("%s: port %0d accepted %0.3f reads per cycle, %0.3f offered", label, p,
                            accepted, offered));
    end
  endfunction

  // bursts and refusals carry no data and no poison, and so does a refused read of the slot that
  // is released
  function void check_items(string label);
    foreach (burst_items[i])
      if (!burst_items[i].resp_done || burst_items[i].resp != 2'b10 || burst_items[i].poison ||
          burst_items[i].rdata != '0)
        env.error($sformatf("%s: burst of %0d beats on id %0d answered resp %0d poison %0d", label,
                            burst_items[i].len + 1, burst_items[i].id, burst_items[i].resp,
                            burst_items[i].poison));
    foreach (refusal_items[i])
      expect_refused(refusal_items[i], $sformatf("%s: read of unbound slot %0d", label,
                                                 unbound_slot));
    foreach (closing_items[i]) begin
      smie_axi_item item = closing_items[i];
      if (item.resp == 2'b10 && !item.poison) begin
        closing_refused++;
        quiet_lines.push_back(item.line());
        if (item.rdata != '0)
          env.error($sformatf("%s: refused read of slot %0d carries data", label, closing_slot));
      end else begin
        closing_served++;
      end
    end
    burst_total += burst_items.size();
    refusal_total += refusal_items.size();
    burst_items.delete();
    refusal_items.delete();
    closing_items.delete();
  endfunction

  task stress(int round);
    string label = $sformatf("round %0d stress", round);
    longint base;
    int rates[4] = '{permille, permille, permille, permille};
    env.wait_idle();
    restart();
    base = env.ctl.cycle + 4;
    schedule(base, stress_span, rates, 4'hf);
    start_stalls(stall_ports);
    release_closing(base + longint'(stress_span / 2));
    while (env.ctl.cycle < base + longint'(stress_span)) env.cycles(1);
    drain(label);
    while (!release_done && env.ctl.cycle - base < longint'(stress_span + 20000)) env.cycles(1);
    if (!release_done) env.error($sformatf("%s: slot_release(%0d) never completed", label,
                                           closing_slot));
    env.wait_idle();
    port_figures(label, 4'h0);
    for (int p = 0; p < 4; p++)
      $display("%s: %s, port %0d placed %0d requests with %0d bursts", name, label, p, placed[p],
               bursts_placed[p]);
    check_items(label);

    // the released slot is bound again with new keys for the next phases
    if (env.sb.open_for_slot(closing_slot) != 0)
      env.error($sformatf("%s: requests of slot %0d still open", label, closing_slot));
    env.sb.unfuzz_slot(closing_slot);
    env.setup_slot(closing_slot, closing_domain, 1, 255, 255);
  endtask

  task measure(string label, bit [3:0] budget);
    longint base;
    int rates[4];
    for (int p = 0; p < 4; p++) rates[p] = budget[p] ? permille : stressed_permille;
    env.wait_idle();
    restart();
    base = env.ctl.cycle + 4;
    schedule(base, measure_span, rates, ~budget);
    if (budget != 4'hf) start_stalls(~budget & stall_ports);
    while (env.ctl.cycle < base + longint'(measure_span)) env.cycles(1);
    if (budget != 4'hf) stop_stalls();
    env.wait_idle();
    port_load(label, budget, base, measure_span);
    port_figures(label, budget);
    check_items(label);
  endtask

  task setup();
    env.ddr.read_latency = 10;
    env.ddr.write_latency = 10;
    env.ddr.jitter = 30;
    env.ddr.out_of_order = 1'b1;
    back_pressure(100, 100);
    for (int p = 0; p < 4; p++) begin
      env.port_weight(p, 1);
      env.setup_slot(own_slots[p], p, 1, 255, 255);
      back_wide(own_slots[p]);
    end
    env.setup_slot(shared_slot, 4, 1, 255, 255);
    back_wide(shared_slot);
    env.setup_slot(closing_slot, closing_domain, 1, 255, 255);
    back_wide(closing_slot);
    env.sb.measure_latency = 1'b1;
  endtask

  task run_protocol();
    setup();
    fork
      watch_bursts();
    join_none
    for (int r = 0; r < rounds; r++) begin
      bit [3:0] pair = r % 2 == 0 ? 4'b1001 : 4'b0110;
      stress(r);
      measure($sformatf("round %0d, all ports", r), 4'hf);
      measure($sformatf("round %0d, ports %0d and %0d beside stressed partners", r,
                        r % 2 == 0 ? 0 : 1, r % 2 == 0 ? 3 : 2), pair);
    end
    finish();
    foreach (quiet_lines[i])
      if (env.ddr.touched.exists(quiet_lines[i]))
        env.error($sformatf("line %0h of a burst or a refused read reached the memory",
                            quiet_lines[i]));
    for (int p = 0; p < 4; p++)
      $display("%s: port %0d, %0d reads measured, added latency worst %0d cycles (target at most %0d), R held %0d cycles, drained in at most %0d cycles",
               name, p, measured_reads[p], worst_measured[p], latency_budget, r_stalled[p],
               drain_worst[p]);
    $display("%s: %0d answers, %0d poisoned of %0d damaged lines, %0d bursts of %0d beats, %0d refusals of slot %0d",
             name, env.sb.answered, env.sb.poisoned, damaged, burst_total, burst_beats_seen,
             refusal_total, unbound_slot);
    $display("%s: slot %0d released %0d times, %0d of its reads served and %0d refused", name,
             closing_slot, releases, closing_served, closing_refused);
    if (releases != rounds)
      env.error($sformatf("slot %0d released %0d times of %0d", closing_slot, releases, rounds));
    if (closing_refused == 0) env.error($sformatf("no read of slot %0d refused", closing_slot));
  endtask
endclass
