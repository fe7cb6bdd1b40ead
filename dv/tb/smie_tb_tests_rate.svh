// ports kept busy with requests of one slot each, on fresh lines
class smie_rate_test extends smie_maint_test;
  smie_rate_meter meter;
  int             read_slot  [4];
  int             read_count [4];
  int             write_slot [4];
  int             write_count[4];
  bit             partial    [4];
  int             read_id    [4]     = '{0, 0, 0, 0};
  int             write_id   [4]     = '{0, 0, 0, 0};
  int             id_count   [4]     = '{8, 8, 8, 8};
  int             read_slots [4][$];
  int             issued     [4];
  longint         next_line  [64];
  bit             supplying  [4];
  int             warm               = 1000;

  function new(string name);
    super.new(name);
    max_cycles = 400000;
  endfunction

  function smie_line_addr_t fresh(int slot);
    return wide_base(slot) | 34'(next_line[slot]++);
  endfunction

  function void latency(int low, int high);
    env.ddr.read_latency = low;
    env.ddr.write_latency = low;
    env.ddr.jitter = high - low;
    back_pressure(100, 100);
  endfunction

  function void start_meter();
    smie_rate_hook hook = new();
    meter = new(env, name);
    hook.meter = meter;
    env.sb.hook = hook;
    env.ddr.trace = 1'b1;
    fork
      meter.monitor();
    join_none
  endfunction

  // one request alone on the idle engine
  task calibrate(int kind, int port, int slot);
    smie_line_addr_t line = fresh(slot);
    meter.clear();
    meter.recording = 1'b1;
    case (kind)
      smie_rate_meter::WRITE: void'(env.write(port, slot, line, 0));
      smie_rate_meter::PARTIAL: void'(env.write(port, slot, line, 0, 0, random_strobe()));
      default: void'(env.read(port, slot, line, 0));
    endcase
    env.wait_idle();
    meter.calibrated(kind);
    $display("%s: request kind %0d alone, first handshake %0d cycles after arrival", name, kind,
             meter.quickest[kind]);
    meter.recording = 1'b0;
    meter.clear();
  endtask

  // Each port keeps its reads and writes waiting at its address channels. Reads spread over
  // several slots give each slot an ID of its own.
  task supply(int port);
    supplying[port] = 1'b1;
    while (supplying[port]) begin
      while (env.agents[port].ar_q.size() < read_count[port]) begin
        if (read_slots[port].size() != 0) begin
          int k = issued[port] % read_slots[port].size();
          void'(env.read(port, read_slots[port][k], fresh(read_slots[port][k]), read_id[port] + k));
        end else begin
          void'(env.read(port, read_slot[port], fresh(read_slot[port]),
                         read_id[port] + issued[port] % id_count[port]));
        end
        issued[port]++;
      end
      while (env.agents[port].aw_q.size() < write_count[port]) begin
        void'(env.write(port, write_slot[port], fresh(write_slot[port]),
                        write_id[port] + issued[port] % id_count[port], 0,
                        partial[port] ? random_strobe() : '1));
        issued[port]++;
      end
      env.cycles(1);
    end
  endtask

  task start_supply();
    for (int p = 0; p < 4; p++) begin
      automatic int port = p;
      fork
        supply(port);
      join_none
    end
  endtask

  task stop_supply();
    supplying = '{0, 0, 0, 0};
    env.cycles(1);
    for (int p = 0; p < 4; p++) env.agents[p].drop_unsent();
  endtask

  // warm up, then record span cycles, and return the first cycle recorded
  task load(int span, output longint from);
    meter.clear();
    meter.recording = 1'b1;
    smie_tb_grant_pkg::start();
    start_supply();
    env.cycles(warm);
    from = env.ctl.cycle;
    env.cycles(span);
    stop_supply();
    env.wait_idle();
    smie_tb_grant_pkg::stop();
    meter.recording = 1'b0;
    meter.analyse(from, from + span);
    if (meter.unmatched != 0)
      env.error($sformatf("%0d requests without their memory transfers", meter.unmatched));
  endtask

  function void reads_only(int slots[4]);
    for (int p = 0; p < 4; p++) begin
      read_slot[p] = slots[p];
      read_count[p] = 3;
      write_count[p] = 0;
    end
  endfunction

  function void writes_only(int slots[4]);
    for (int p = 0; p < 4; p++) begin
      write_slot[p] = slots[p];
      write_count[p] = 3;
      read_count[p] = 0;
      partial[p] = 1'b0;
    end
  endfunction

  function int transfers_in(ref smie_ddr_op trace[$], input longint from, input longint to);
    int n = 0;
    foreach (trace[i]) if (trace[i].start_cycle >= from && trace[i].start_cycle < to) n++;
    return n;
  endfunction

  function void show_port(int p, string what, int at, real owed, int seen, real ratio);
    $display("%s: port %0d weight %0d, %s %0.3f in the window at +%0d: owed %0.1f, received %0d, backlogged %0d and with work %0d of %0d cycles",
             name, p, meter.weights[p], what, ratio, at, owed, seen, meter.ready_cycles(p),
             meter.work_cycles(p), meter.span);
  endfunction
endclass

class smie_rate_one_class_test extends smie_rate_test;
  int span = 5000;

  function new(string name);
    super.new(name);
    warm = 500;
  endfunction

  task run();
    int slots[4] = '{1, 2, 3, 4};
    longint from;
    real rate[2];
    for (int p = 0; p < 4; p++) begin
      env.setup_slot(slots[p], p, 1, 255, 255);
      back_wide(slots[p]);
    end
    latency(4, 8);
    start_meter();

    // reads alone, then full writes alone
    for (int w = 0; w < 2; w++) begin
      int lines;
      if (w == 0) reads_only(slots);
      else writes_only(slots);
      load(span, from);
      lines = w == 0 ? transfers_in(env.ddr.rd_trace, from, from + span) :
          transfers_in(env.ddr.wr_trace, from, from + span);
      rate[w] = real'(lines) / real'(span);
      for (int p = 0; p < 4; p++)
        $display("%s: %s, port %0d received %0d lines", name,
                 w == 0 ? string'("reads") : string'("full writes"), p,
                 meter.received(p, 0, span));
      $display("%s: %s alone, %0d downstream %s in %0d cycles, %0.3f lines per cycle (target at least 0.98)",
               name, w == 0 ? string'("reads") : string'("full writes"), lines,
               w == 0 ? string'("AR") : string'("AW"), span, rate[w]);
    end
    for (int w = 0; w < 2; w++)
      if (rate[w] < 0.98)
        env.error($sformatf("%s alone at %0.3f lines per cycle, below 0.98",
                            w == 0 ? string'("reads") : string'("full writes"), rate[w]));
    env.sb.hook = null;
    finish();
  endtask
endclass

class smie_rate_weights_test extends smie_rate_test;
  int span = 20000;

  function new(string name);
    super.new(name);
  endfunction

  task run();
    int slots[4] = '{1, 2, 3, 4};
    int sets[2][4];
    real worst = 1.0e9;
    for (int p = 0; p < 4; p++) begin
      env.setup_slot(slots[p], p, 1, 255, 255);
      back_wide(slots[p]);
    end
    latency(4, 8);
    start_meter();
    calibrate(smie_rate_meter::READ, 0, slots[0]);
    reads_only(slots);

    // weights 1, 1, 1, 4, then drawn from 1 to 4
    sets[0] = '{1, 1, 1, 4};
    for (int p = 0; p < 4; p++) sets[1][p] = 1 + $urandom_range(3);
    for (int k = 0; k < 2; k++) begin
      longint from;
      int lines;
      for (int p = 0; p < 4; p++) env.port_weight(p, sets[k][p]);
      meter.weights = sets[k];
      load(span, from);
      lines = transfers_in(env.ddr.rd_trace, from, from + span);
      $display("%s: weights %0d %0d %0d %0d, %0.3f downstream reads per cycle", name, sets[k][0],
               sets[k][1], sets[k][2], sets[k][3], real'(lines) / real'(span));
      for (int p = 0; p < 4; p++) begin
        int at, seen;
        real owed;
        real low = meter.lowest(p, at, owed, seen);
        show_port(p, "lowest share", at, owed, seen, low);
        if (low < worst) worst = low;
        if (low < 0.9)
          env.error($sformatf("weights %0d %0d %0d %0d: port %0d got %0.3f of its weighted share in the window at +%0d, below 0.90",
                              sets[k][0], sets[k][1], sets[k][2], sets[k][3], p, low, at));
      end
    end
    $display("%s: lowest share of any port %0.3f, target at least 0.90", name, worst);
    env.sb.hook = null;
    finish();
  endtask
endclass

class smie_refusal_flood_test extends smie_rate_test;
  int span = 24000;

  function new(string name);
    super.new(name);
  endfunction

  task run();
    int slots[4] = '{60, 6, 7, 8};
    int at, seen, fewest_at;
    int fewest;
    real owed, low;
    real lowest = 1.0e9;
    int lowest_port = 1;
    longint from;
    for (int p = 1; p < 4; p++) begin
      env.setup_slot(slots[p], p, 1, 255, 255);
      back_wide(slots[p]);
    end
    env.port_weight(2, 2);
    latency(8, 16);
    start_meter();
    meter.weights = '{1, 1, 2, 1};
    calibrate(smie_rate_meter::READ, 1, slots[1]);
    calibrate(smie_rate_meter::REFUSED, 0, slots[0]);

    // port 0 reads only the unbound slot
    reads_only(slots);
    load(span, from);
    for (int p = 0; p < 4; p++) begin
      low = meter.lowest(p, at, owed, seen);
      show_port(p, "lowest share", at, owed, seen, low);
      if (p != 0 && low < lowest) begin
        lowest = low;
        lowest_port = p;
      end
      if ((p == 1 || p == 3) && low < 0.9)
        env.error($sformatf("port %0d got %0.3f of its weighted share in the window at +%0d, below 0.90",
                            p, low, at));
    end
    $display("%s: port 0 refused %0d reads in %0d cycles, the ports received %0d MAC slots",
             name, meter.refused_in(0, 0, span), span,
             meter.received(1, 0, span) + meter.received(2, 0, span) + meter.received(3, 0, span));
    fewest = meter.fewest(2, fewest_at);
    $display("%s: port 2 received at least %0d lines in every window of %0d cycles, %0.3f per cycle (window at +%0d), target at least 0.36",
             name, fewest, meter.window, real'(fewest) / real'(meter.window), fewest_at);
    $display("%s: lowest share of ports 1 to 3 %0.3f (port %0d)", name, lowest, lowest_port);
    if (real'(fewest) < 0.36 * real'(meter.window))
      env.error($sformatf("port 2 received %0d lines in the window at +%0d, below 3600", fewest,
                          fewest_at));
    env.sb.hook = null;
    finish();
  endtask
endclass

class smie_maint_weight_test extends smie_rate_test;
  int lines = 1500;
  int slot  = 54;
  int page  = 5;

  function new(string name);
    super.new(name);
  endfunction

  task run();
    int slots[4] = '{50, 51, 52, 53};
    longint written, done, from;
    longint answered[4];
    real rate;
    for (int p = 0; p < 4; p++) begin
      env.setup_slot(slots[p], p + 1, 1);
      back_wide(slots[p]);
    end
    env.setup_slot(slot, page, 1);
    env.port_weight(4, 4);
    latency(8, 16);
    env.ddr.trace = 1'b1;

    // port 0 partial writes, the others reads
    reads_only(slots);
    read_count[0] = 0;
    write_slot[0] = slots[0];
    write_count[0] = 3;
    partial[0] = 1'b1;
    start_supply();
    env.cycles(warm);
    for (int p = 0; p < 4; p++) answered[p] = env.sb.port_answers[p];
    init_range(page, slot, region(slot, 0), lines, written, done);
    for (int p = 0; p < 4; p++) answered[p] = env.sb.port_answers[p] - answered[p];
    stop_supply();
    check_job("under load", region(slot, 0), lines, written, done);

    rate = done > written ? real'(lines) / real'(done - written) : 0.0;
    for (int p = 0; p < 4; p++)
      $display("%s: port %0d answered %0d requests during the job, %0.3f per cycle", name, p,
               answered[p], real'(answered[p]) / real'(done - written));
    $display("%s: maintenance weight 4, %0d init lines in %0d cycles from the CMD write to completion, %0.3f lines per cycle (owed 0.500, target at least 0.45)",
             name, lines, done - written, rate);
    if (rate < 0.45)
      env.error($sformatf("init lines at %0.3f per cycle under load, below 0.45", rate));
    finish();
  endtask
endclass

class smie_refusal_share_test extends smie_rate_test;
  int span         = 3000;
  int write_weight = 4;

  function new(string name);
    super.new(name);
    warm = 0;
  endfunction

  task run();
    int slots[4] = '{61, 13, 14, 15};
    int at, seen;
    real owed, low, per_cycle;
    longint from;
    env.setup_slot(12, 1, write_weight, 255, 255);
    back_wide(12);
    for (int p = 1; p < 4; p++) begin
      env.setup_slot(slots[p], p + 1, 1, 255, 255);
      back_wide(slots[p]);
    end
    latency(8, 16);
    start_meter();
    calibrate(smie_rate_meter::WRITE, 0, 12);
    calibrate(smie_rate_meter::READ, 1, slots[1]);
    calibrate(smie_rate_meter::REFUSED, 0, slots[0]);

    // port 0 reads the unbound slot on id 1 and writes slot 12 on id 2
    reads_only(slots);
    read_id[0] = 1;
    id_count[0] = 1;
    write_slot[0] = 12;
    write_count[0] = 2;
    write_id[0] = 2;
    load(span, from);

    // The refusals count as one slot of weight 1 beside slot 12, so the writes are owed
    // write_weight / (write_weight + 1) of port 0's share
    low = meter.lowest(0, at, owed, seen, 1'b1, write_weight, 1);
    per_cycle = owed / real'(meter.ready_cycles(0, 1'b1) > 0 ? meter.ready_cycles(0, 1'b1) : 1);
    for (int p = 1; p < 4; p++)
      $display("%s: port %0d received %0d MAC slots in %0d cycles", name, p,
               meter.received(p, 0, span), span);
    $display("%s: port 0 refused %0d reads and received %0d MAC slots of writes in %0d cycles",
             name, meter.refused_in(0, 0, span), seen, span);
    $display("%s: port 0 writes backlogged %0d of %0d cycles, owed %0.1f MAC slots (%0.3f per backlogged cycle), received %0d, share %0.3f, target at least 0.90",
             name, meter.ready_cycles(0, 1'b1), span, owed, per_cycle, seen, low);
    if (low < 0.9)
      env.error($sformatf("port 0 writes got %0.3f of the share left by its refusals, below 0.90",
                          low));
    env.sb.hook = null;
    finish();
  endtask
endclass

class smie_cap_return_test extends smie_rate_test;
  int span     = 20000;
  int slots[4] = '{20, 21, 22, 23};
  int max_rd   = 4;
  int max_wr   = 255;

  function new(string name);
    super.new(name);
  endfunction

  // port 1 capped, the others at caps of 255
  task bind_slots();
    for (int p = 0; p < 4; p++) begin
      env.setup_slot(slots[p], p + 1, 1, p == 1 ? max_rd : 255, p == 1 ? max_wr : 255);
      back_wide(slots[p]);
    end
    latency(8, 16);
    start_meter();
  endtask

  // one recorded run, with the lowest share of every port
  task record(string phase, output real lows[4]);
    int room = 0;
    int write_room = 0;
    int answers = 0;
    int grants = 0;
    int waited = 0;
    int longest = 0;
    longint from;
    load(span, from);
    room = meter.room_cycles(slots[1], 1'b0, from, from + span);
    write_room = meter.room_cycles(slots[1], 1'b1, from, from + span);

    // backlogged cycles of port 1 just before each of its grants
    foreach (meter.ops[n]) begin
      smie_rate_op op = meter.ops[n];
      if (op.port != 1) continue;
      if (op.answer >= from && op.answer < from + span) answers++;
      if (op.grant > from && op.grant < from + span) begin
        int stretch = 0;
        for (int i = int'(op.grant - from) - 1; i >= 0 && meter.backlog[1][i]; i--) stretch++;
        waited += stretch;
        if (stretch > longest) longest = stretch;
        grants++;
      end
    end
    for (int p = 0; p < 4; p++) begin
      int at, seen;
      real owed;
      lows[p] = meter.lowest(p, at, owed, seen);
      show_port(p, {phase, "lowest share"}, at, owed, seen, lows[p]);
    end
    $display("%s: %sport 1 under caps of %0d reads and %0d writes had read room in %0d and write room in %0d of %0d cycles, received %0d MAC slots and was answered every %0.1f cycles",
             name, phase, max_rd, max_wr, room, write_room, span, meter.received(1, 0, span),
             real'(span) / real'(answers > 0 ? answers : 1));
    $display("%s: %sport 1 was backlogged for %0.1f cycles on average and %0d at the most before a grant",
             name, phase, real'(waited) / real'(grants > 0 ? grants : 1), longest);
  endtask

  task run();
    real lows[4];
    bind_slots();
    calibrate(smie_rate_meter::READ, 1, slots[1]);
    calibrate(smie_rate_meter::PARTIAL, 0, slots[0]);

    // port 0 partial writes, the others reads, port 1 under its read cap
    reads_only(slots);
    read_count[0] = 0;
    write_slot[0] = slots[0];
    write_count[0] = 3;
    partial[0] = 1'b1;
    record("", lows);
    $display("%s: port 1 lowest share %0.3f, target at least 0.90", name, lows[1]);
    for (int p = 0; p < 4; p++)
      if (lows[p] < 0.9)
        env.error($sformatf("port %0d got %0.3f of its weighted share, below 0.90", p, lows[p]));
    env.sb.hook = null;
    finish();
  endtask
endclass

// Port 1 is held by a small cap beside three ports reading at their shares, with partial
// writes at equal weights and then with reads at a sixth of the weight
class smie_cap_partial_share_test extends smie_cap_return_test;
  int weights[2][4] = '{'{1, 1, 1, 1}, '{2, 1, 2, 1}};

  function new(string name);
    super.new(name);
    max_rd = 2;
    max_wr = 9;
  endfunction

  task run();
    real lows[4];
    real worst = 1.0e9;
    bind_slots();
    calibrate(smie_rate_meter::READ, 1, slots[1]);
    calibrate(smie_rate_meter::PARTIAL, 1, slots[1]);
    $display("%s: port 1 alone, read answered %0d cycles and partial write %0d cycles after arrival",
             name, meter.residency[smie_rate_meter::READ],
             meter.residency[smie_rate_meter::PARTIAL]);

    // partial writes under the write cap, then reads under the read cap
    for (int k = 0; k < 2; k++) begin
      string phase = k == 0 ? string'("partial writes, ") : string'("reads, ");
      for (int p = 0; p < 4; p++) env.port_weight(p, weights[k][p]);
      meter.weights = weights[k];
      reads_only(slots);
      if (k == 0) begin
        read_count[1] = 0;
        write_slot[1] = slots[1];
        write_count[1] = 3;
        partial[1] = 1'b1;
      end
      record(phase, lows);
      for (int p = 0; p < 4; p++) begin
        if (lows[p] < worst) worst = lows[p];
        if (lows[p] < 0.9)
          env.error($sformatf("%sport %0d got %0.3f of its share, below 0.90", phase, p,
                              lows[p]));
      end
    end
    $display("%s: lowest share of any port in either run %0.3f, target at least 0.90", name,
             worst);
    env.sb.hook = null;
    finish();
  endtask
endclass

// Port 2 sends full writes beside three ports whose reads and partial writes fill the MAC input
// with returned lines, first with a steady memory and then with a memory that pauses its reads
class smie_write_share_test extends smie_rate_test;
  int weights     [4] = '{1, 1, 2, 1};
  int span            = 15000;
  int pause           = 200;
  int pause_period    = 2000;
  bit pausing;
  int pauses;

  function new(string name);
    super.new(name);
  endfunction

  // no R leaves the memory during a pause, and the reads due meanwhile follow back to back
  task memory_pause();
    while (pausing) begin
      env.ddr.hold_reads = 1'b1;
      env.cycles(pause);
      env.ddr.hold_reads = 1'b0;
      pauses++;
      env.cycles(pause_period - pause);
    end
  endtask

  // By Little's law the trackers of a port carry 32 reads over the read residency and 16
  // partial writes, two MAC slots each, over the partial write residency
  function void ask_of_others(longint from, longint to);
    real lone = 32.0 / real'(meter.residency[smie_rate_meter::READ]) +
        32.0 / real'(meter.residency[smie_rate_meter::PARTIAL]);
    real carried = 0.0;
    for (int p = 0; p < 4; p++) begin
      longint sum[2] = '{0, 0};
      int count[2] = '{0, 0};
      if (p == 2) continue;
      foreach (meter.ops[n])
        if (meter.ops[n].port == p && meter.ops[n].answer >= 0 && meter.ops[n].arrival >= from &&
            meter.ops[n].arrival < to && meter.ops[n].kind != smie_rate_meter::REFUSED) begin
          sum[meter.ops[n].is_write] += meter.ops[n].answer - meter.ops[n].arrival;
          count[meter.ops[n].is_write]++;
        end
      if (sum[0] == 0 || sum[1] == 0) continue;
      carried += 32.0 * real'(count[0]) / real'(sum[0]) + 32.0 * real'(count[1]) / real'(sum[1]);
      $display("%s: port %0d read arrival to R %0.1f cycles, partial write arrival to B %0.1f cycles",
               name, p, real'(sum[0]) / real'(count[0]), real'(sum[1]) / real'(count[1]));
    end
    $display("%s: ports 0, 1 and 3 ask for %0.3f MAC slots per cycle at the residencies of a lone read (%0d cycles) and partial write (%0d), and %0.3f at those of the run",
             name, 3.0 * lone, meter.residency[smie_rate_meter::READ],
             meter.residency[smie_rate_meter::PARTIAL], carried);
  endfunction

  task run();
    int slots[4] = '{30, 31, 32, 33};
    longint from, middle, to;
    longint residency = 0;
    int writes = 0;
    real lowest;
    for (int p = 0; p < 4; p++) begin
      env.setup_slot(slots[p], p + 1, 1, 255, 255);
      back_wide(slots[p]);
      env.port_weight(p, weights[p]);
    end

    // Writes are answered after 60 cycles, so that the 64 downstream writes in flight stay
    // below the write rate of the run and do not hold back the write credits
    env.ddr.read_latency = 120;
    env.ddr.write_latency = 60;
    env.ddr.jitter = 0;
    env.ddr.out_of_order = 1'b0;
    back_pressure(100, 100);
    start_meter();
    meter.weights = weights;
    calibrate(smie_rate_meter::WRITE, 2, slots[2]);
    calibrate(smie_rate_meter::READ, 0, slots[0]);
    calibrate(smie_rate_meter::PARTIAL, 1, slots[1]);

    // ports 0, 1 and 3 keep reads and partial writes waiting, port 2 full writes
    for (int p = 0; p < 4; p++) begin
      read_slot[p] = slots[p];
      write_slot[p] = slots[p];
      read_count[p] = p == 2 ? 0 : 3;
      write_count[p] = p == 2 ? 4 : 3;
      partial[p] = p != 2;
    end
    meter.clear();
    meter.recording = 1'b1;
    smie_tb_grant_pkg::start();
    start_supply();
    env.cycles(warm);
    from = env.ctl.cycle;
    env.cycles(span);

    // the same traffic with the memory pausing
    middle = env.ctl.cycle;
    pausing = 1'b1;
    fork
      memory_pause();
    join_none
    env.cycles(span);
    to = env.ctl.cycle;
    pausing = 1'b0;
    stop_supply();
    env.wait_idle();
    smie_tb_grant_pkg::stop();
    meter.recording = 1'b0;
    meter.analyse(from, to);
    if (meter.unmatched != 0)
      env.error($sformatf("%0d requests without their memory transfers", meter.unmatched));

    // residency of the full writes of port 2, which bounds the rate its trackers carry
    foreach (meter.ops[n])
      if (meter.ops[n].port == 2 && meter.ops[n].answer >= 0 && meter.ops[n].arrival >= from &&
          meter.ops[n].arrival < to) begin
        residency += meter.ops[n].answer - meter.ops[n].arrival;
        writes++;
      end
    $display("%s: %0d memory pauses of %0d cycles, one every %0d cycles from +%0d", name, pauses,
             pause, pause_period, middle - from);
    $display("%s: port 2 full writes arrival to B %0.1f cycles on average, so 16 write trackers carry %0.3f per cycle",
             name, real'(residency) / real'(writes > 0 ? writes : 1),
             16.0 * real'(writes) / real'(residency > 0 ? residency : 1));
    $display("%s: downstream peak %0d reads and %0d writes in flight", name,
             env.ddr.max_rd_inflight, env.ddr.max_wr_inflight);
    ask_of_others(from, to);
    for (int p = 0; p < 4; p++) begin
      int port_at, seen;
      real owed;
      real low = meter.lowest(p, port_at, owed, seen);
      show_port(p, "grants from the handshakes, lowest share", port_at, owed, seen, low);
    end

    // grants from the picks decide
    if (smie_grant_check(env, name, from, to)) begin
      int at, seen;
      real owed;
      meter.from_picks = 1'b1;
      meter.analyse(from, middle, 1'b0);
      for (int p = 0; p < 4; p++) begin
        real low = meter.lowest(p, at, owed, seen);
        show_port(p, "steady memory, lowest share", at, owed, seen, low);
      end
      meter.analyse(middle, to, 1'b0);
      for (int p = 0; p < 4; p++) begin
        real low = meter.lowest(p, at, owed, seen);
        show_port(p, "pausing memory, lowest share", at, owed, seen, low);
      end
      meter.analyse(from, to);
      meter.check_picks();
      lowest = meter.lowest(2, at, owed, seen);
      for (int p = 0; p < 4; p++)
        $display("%s: window +%0d, port %0d: owed %0.1f, received %0d", name, at, p,
                 meter.owed_in(p, at, meter.window), meter.received(p, at, meter.window));
      $display("%s: lowest share of port 2 over %0d windows %0.3f (window at +%0d), target at least 0.90",
               name, meter.span - meter.window + 1, lowest, at);
      if (lowest < 0.9)
        env.error($sformatf("port 2 got %0.3f of its weighted share in the window at +%0d, below 0.90",
                            lowest, at));
    end
    env.sb.hook = null;
    finish();
  endtask
endclass
