class smie_throughput_random_test extends smie_top_test;
  function new(string name);
    super.new(name);
    max_cycles = 400000;
  endfunction

  task run();
    real rate;
    longint span;
    for (int s = 1; s < 9; s++) begin
      env.setup_slot(s, s % 8, 4, 24, 12);
      back_wide(s);
    end
    env.ddr.read_latency = 120;
    env.ddr.write_latency = 120;
    env.ddr.jitter = 0;
    env.ddr.out_of_order = 1'b0;
    back_pressure(100, 100);
    env.sb.first_arrival = -1;
    env.sb.arrivals = 0;
    env.sb.turnaround_count = '{0, 0};
    env.sb.turnaround_sum = '{0, 0};
    env.sb.turnaround_max = '{0, 0};

    // half full-line writes, half reads, each port over two slots
    for (int p = 0; p < 4; p++) begin
      for (int i = 0; i < 5000; i++) begin
        int slot = 2 * p + 1 + $urandom_range(1);
        int id = $urandom_range(31);
        if ($urandom_range(1) != 0) void'(env.write(p, slot, wide_line(slot), id));
        else void'(env.read(p, slot, wide_line(slot), id));
      end
    end
    env.wait_idle();

    span = env.sb.last_answer - env.sb.first_arrival + 1;
    rate = 20000.0 / real'(span);
    $display("%s: requests accepted at %0.3f per cycle", name,
             real'(env.sb.arrivals) / real'(env.sb.last_arrival - env.sb.first_arrival + 1));
    $display("%s: downstream peak %0d reads and %0d writes in flight", name,
             env.ddr.max_rd_inflight, env.ddr.max_wr_inflight);
    env.print_turnaround(name);
    $display("%s: 20000 lines in %0d cycles, %0.3f lines per cycle (target at least 0.95)", name,
             span, rate);
    if (rate < 0.95) env.error($sformatf("throughput %0.3f below 0.95 lines per cycle", rate));
    finish();
  endtask
endclass

class smie_hot_line_test extends smie_top_test;
  smie_line_addr_t hot;
  bit              hot_on;
  longint          hot_done;
  int              hot_outstanding = 2;
  int              window = 4000;

  function new(string name);
    super.new(name);
    max_cycles = 100000;
  endfunction

  function void offer(int port);
    smie_line_addr_t line;
    do line = wide_line(1); while (line == hot);
    if ($urandom_range(1) != 0) void'(env.write(port, 1, line, $urandom_range(31)));
    else void'(env.read(port, 1, line, $urandom_range(31)));
  endfunction

  // full writes of one line, each issued as soon as an earlier one is answered, on an id of
  // their own so that no other request waits for them in id order
  task hot_writer();
    smie_axi_item items[$];
    while (hot_on) begin
      while (items.size() > 0 && items[0].resp_done) begin
        void'(items.pop_front());
        hot_done++;
      end
      while (items.size() < hot_outstanding) items.push_back(env.write(0, 1, hot, 255));
      env.cycles(1);
    end
  endtask

  // reads and writes of the other lines answered in one window
  task measure(output longint reads, output longint writes, output longint hot_writes);
    longint read_start = env.sb.turnaround_count[0];
    longint write_start = env.sb.turnaround_count[1];
    longint hot_start = hot_done;
    env.cycles(window);
    hot_writes = hot_done - hot_start;
    reads = env.sb.turnaround_count[0] - read_start;
    writes = env.sb.turnaround_count[1] - write_start - hot_writes;
  endtask

  task run();
    longint reads[2], writes[2], hot_writes[2];
    real rate[2];
    real ratio;
    env.setup_slot(1, 1, 4, 32, 16);
    back_wide(1);
    hot = wide_base(1) | 34'h5a5a5;
    env.ddr.read_latency = 120;
    env.ddr.write_latency = 120;
    env.ddr.jitter = 0;
    env.ddr.out_of_order = 1'b0;
    back_pressure(100, 100);

    // the other lines alone, then with the hot line
    fork
      feed(0);
    join_none
    env.cycles(1000);
    measure(reads[0], writes[0], hot_writes[0]);
    hot_on = 1'b1;
    fork
      hot_writer();
    join_none
    env.cycles(1000);
    measure(reads[1], writes[1], hot_writes[1]);
    hot_on = 1'b0;
    feeding[0] = 1'b0;

    for (int k = 0; k < 2; k++) begin
      rate[k] = real'(reads[k] + writes[k]) / real'(window);
      $display("%s: %s the hot line, %0d reads and %0d writes of other lines, %0d of the hot line in %0d cycles",
               name, k != 0 ? string'("with") : string'("without"), reads[k], writes[k],
               hot_writes[k], window);
    end
    ratio = rate[1] / rate[0];
    $display("%s: other lines at %0.3f lines per cycle with the hot line, %0.3f without, ratio %0.3f (target at least 0.80)",
             name, rate[1], rate[0], ratio);
    if (hot_writes[1] == 0) env.error("the hot line was never written in the window");
    if (ratio < 0.8)
      env.error($sformatf("other lines at %0.3f of their rate without the hot line, below 0.80",
                          ratio));
    finish();
  endtask
endclass

class smie_fairness_test extends smie_order_test;
  int              weights    [4] = '{1, 1, 2, 1};
  int              read_pct   [4] = '{40, 50, 38, 50};
  int              span           = 20000;
  smie_line_addr_t bad        [int]                   [$];
  bit              firmware_on;
  bit              firmware_done;
  int              calls;
  int              unsupported;
  int              completed;
  int              results    [8];
  smie_rate_meter  meter;

  function new(string name);
    super.new(name);
    max_cycles = 400000;
  endfunction

  // port 0 reads damaged lines and writes parts of intact and damaged lines, the others stream
  function void offer(int port);
    int slot = 2 * port + 1 + $urandom_range(1);
    if (port == 0) begin
      int kind = $urandom_range(9);
      int id = $urandom_range(15);
      smie_line_addr_t line = bad[slot][$urandom_range(bad[slot].size()-1)];
      if (kind < read_pct[0] / 10) void'(env.read(0, slot, line, id));
      else if (kind < 7) void'(env.write(0, slot, pick_line(slot), id, 0, random_strobe()));
      else void'(env.write(0, slot, line, id, 0, random_strobe()));
    end else if ($urandom_range(99) < read_pct[port]) begin
      void'(env.read(port, slot, wide_line(slot), $urandom_range(31)));
    end else begin
      void'(env.write(port, slot, wide_line(slot), $urandom_range(31)));
    end
  endfunction

  // the domain of port 0 starts a new correction job whenever none is running
  task firmware();
    while (firmware_on) begin
      int status, result;
      bit [31:0] value;
      smie_line_addr_t line = bad[1][$urandom_range(bad[1].size()-1)];
      env.apb.correct(1, 1, {line, 6'b0}, 1, status, result);
      calls++;
      if (status == int'(STATUS_OK)) begin
        meter.maint_op(smie_rate_meter::PARTIAL, line);
        while (result == int'(CORRECT_RUNNING) && firmware_on) begin
          env.apb.read(1, REG_CORRECT_RESULT, value);
          result = int'(value & CORRECT_RESULT_CODE_MASK);
        end
        if (result == int'(CORRECT_FIXED))
          meter.maint_op(smie_rate_meter::WBACK, line);
        if (result != int'(CORRECT_RUNNING)) begin
          completed++;
          results[result]++;
        end
      end else if (status == int'(STATUS_UNSUPPORTED)) begin
        unsupported++;
      end else begin
        env.error($sformatf("correct on page 1 status %0d", status));
        break;
      end
    end
    firmware_done = 1'b1;
  endtask

  function void show(int p, string what, int at, real owed, int seen, real ratio);
    $display("top_fairness: port %0d weight %0d, %s %0.3f in the window at +%0d: owed %0.1f, received %0d, backlogged %0d and with work %0d of %0d cycles",
             p, weights[p], what, ratio, at, owed, seen, meter.ready_cycles(p),
             meter.work_cycles(p), meter.span);
  endfunction

  // The grants come from the picks, which also tell the raw reads of the correction jobs from
  // the reads of port 0 on the same lines.
  function void decide(longint from, longint to);
    real lowest = 1.0e9;
    int lowest_port = 1;
    int lowest_at = 0;
    if (!smie_grant_check(env, name, from, to)) return;

    meter.from_picks = 1'b1;
    meter.analyse(from, to);
    meter.check_picks();
    for (int p = 0; p < 4; p++) begin
      int at, seen;
      real owed;
      real low = meter.lowest(p, at, owed, seen);
      show(p, "lowest share", at, owed, seen, low);
      if (p != 0 && low < lowest) begin
        lowest = low;
        lowest_port = p;
        lowest_at = at;
      end
    end
    $display("top_fairness: maintenance waiting %0d of %0d cycles, %0d MAC slots received",
             meter.ready_cycles(smie_rate_meter::MAINT), meter.span,
             meter.received(smie_rate_meter::MAINT, 0, meter.span));
    for (int p = 0; p < 4; p++)
      $display("top_fairness: window +%0d, port %0d: owed %0.1f, received %0d", lowest_at, p,
               meter.owed_in(p, lowest_at, meter.window),
               meter.received(p, lowest_at, meter.window));
    $display("top_fairness: lowest share of ports 1 to 3 is %0.3f (port %0d, weight %0d, window at +%0d), target at least 0.90",
             lowest, lowest_port, weights[lowest_port], lowest_at);
    if (lowest < 0.9)
      env.error($sformatf("port %0d got %0.3f of its weighted share, below 0.90", lowest_port,
                          lowest));
  endfunction

  task run();
    int stalled[4] = '{0, 0, 0, 0};
    bit dry[4];
    longint start;
    longint read_wait[4];
    int reads[4];
    bit [31:0] value;
    smie_rate_hook hook = new();

    for (int p = 0; p < 4; p++) begin
      env.setup_slot(2 * p + 1, p + 1, 4, p == 0 ? 32 : 24, p == 0 ? 16 : 12);
      env.setup_slot(2 * p + 2, p + 1, 4, p == 0 ? 32 : 24, p == 0 ? 16 : 12);
      env.port_weight(p, weights[p]);
    end
    for (int s = 3; s < 9; s++) back_wide(s);

    // the tenant of port 0 owns intact lines and lines with four flipped data bits
    for (int s = 1; s < 3; s++) begin
      make_pool(s, 64);
      for (int i = 0; i < 64; i++) begin
        smie_line_addr_t line = region(s, 4096 + i);
        int bits[$];
        bit [511:0] chosen = '0;
        env.preload(s, line, smie_rand512());
        while (bits.size() < 4) begin
          int b = $urandom_range(511);
          if (!chosen[b]) bits.push_back(b);
          chosen[b] = 1'b1;
        end
        env.flip(line, bits, '{});
        bad[s].push_back(line);
      end
    end

    env.ddr.read_latency = 120;
    env.ddr.write_latency = 120;
    env.ddr.jitter = 0;
    env.ddr.out_of_order = 1'b0;
    back_pressure(100, 100);

    // every handshake and pick is recorded from the first request on
    meter = new(env, name);
    meter.weights = weights;
    hook.meter = meter;
    env.sb.hook = hook;
    env.ddr.trace = 1'b1;
    meter.recording = 1'b1;
    smie_tb_grant_pkg::start();

    // every port is offered more than it can be granted, while firmware keeps the correction
    // engine busy
    firmware_on = 1'b1;
    fork
      meter.monitor();
      feed(0);
      feed(1);
      feed(2);
      feed(3);
      firmware();
    join_none
    env.cycles(1000);

    start = env.ctl.cycle;
    repeat (span) begin
      env.cycles(1);
      for (int p = 0; p < 4; p++) begin
        if (env.agents[p].ar_q.size() == 0 && env.agents[p].aw_q.size() == 0) dry[p] = 1'b1;
        if ((env.up_vif[p].arvalid && !env.up_vif[p].arready) ||
            (env.up_vif[p].awvalid && !env.up_vif[p].awready))
          stalled[p]++;
      end
    end
    feeding = '{0, 0, 0, 0};
    firmware_on = 1'b0;

    // the last job ends and every request is answered before the shares are worked out
    while (!firmware_done) env.cycles(1);
    do begin
      env.apb.read(1, REG_CORRECT_RESULT, value);
    end while ((value & CORRECT_RESULT_CODE_MASK) == 32'(CORRECT_RUNNING) &&
               env.ctl.cycle - start < 200000);
    if ((value & CORRECT_RESULT_CODE_MASK) == 32'(CORRECT_RUNNING))
      env.error("the last correction job did not end");
    env.wait_idle();
    smie_tb_grant_pkg::stop();
    meter.recording = 1'b0;

    foreach (meter.ops[n])
      if (!meter.ops[n].is_write && meter.ops[n].answer >= 0 &&
          meter.ops[n].arrival >= start && meter.ops[n].arrival < start + span) begin
        read_wait[meter.ops[n].port] += meter.ops[n].answer - meter.ops[n].arrival;
        reads[meter.ops[n].port]++;
      end
    for (int p = 0; p < 4; p++) begin
      $display("top_fairness: port %0d weight %0d, %0d%% reads, held off %0d cycles, read arrival to R %0.0f cycles",
               p, weights[p], read_pct[p], stalled[p],
               real'(read_wait[p]) / real'(reads[p] > 0 ? reads[p] : 1));
      if (dry[p]) env.error($sformatf("port %0d ran out of requests", p));
    end
    $display("top_fairness: correct called %0d times, %0d jobs completed, %0d UNSUPPORTED",
             calls, completed, unsupported);
    for (int r = 0; r < 8; r++)
      if (results[r] != 0) $display("top_fairness: %0d jobs ended with result %0d", results[r], r);
    decide(start, start + span);
    if (meter.unmatched != 0)
      env.error($sformatf("%0d requests not matched to their memory transfers", meter.unmatched));
    env.sb.hook = null;
    finish();
  endtask
endclass

// a write leaves its slot's cap at its upstream B, whatever the memory does with it
class smie_write_cap_b_test extends smie_order_test;
  int slot   = 3;
  int max_wr = 12;
  int count  = 40;

  function new(string name);
    super.new(name);
  endfunction

  task run();
    smie_axi_item writes[$];
    longint start;
    int answered;
    env.setup_slot(slot, 1, 4, 24, max_wr);
    env.ddr.write_latency = 40;

    // full writes of one port and slot, with every downstream B held
    env.ddr.hold_writes = 1'b1;
    for (int i = 0; i < count; i++) writes.push_back(env.write(0, slot, region(slot, i), i % 16));
    start = env.ctl.cycle;
    do begin
      env.cycles(1);
      answered = 0;
      foreach (writes[i]) if (writes[i].resp_done) answered++;
    end while (answered < count && env.ctl.cycle - start < 5000);
    $display("top_write_cap_b: %0d of %0d writes answered in %0d cycles under a cap of %0d, %0d downstream B given",
             answered, count, env.ctl.cycle - start, max_wr, env.ddr.writes_done);
    if (answered < count)
      env.error($sformatf("%0d of %0d writes answered while the memory holds every B, cap %0d",
                          answered, count, max_wr));
    if (env.ddr.writes_done != 0) env.error("a downstream B was given while held");
    foreach (writes[i])
      if (writes[i].resp_done) expect_okay(writes[i], $sformatf("write %0d", i));
    env.ddr.hold_writes = 1'b0;
    finish();
  endtask
endclass

// Every port reads in same-ID chains at 90% load, and the memory returns the first read of each
// chain late, so that its successors are verified before it and wait in the read verifier. The
// load is cut into periods that start together on all four ports, and the reads of a period take
// the IDs in turn. With together set, the first reads of a period on all four ports are held until
// one cycle and then leave the memory back to back.
class smie_latency_held_test extends smie_latency_test;
  int slots      [4] = '{9, 18, 27, 36};
  int ids            = 4;
  int period         = 128;
  int periods        = 60;
  int permille       = 225;
  int head_delay     = 80;
  bit together;
  int placed     [4];
  int heads      [4];

  function new(string name);
    super.new(name);
  endfunction

  // A memory latency of 10 cycles keeps the 32 read trackers of each port from running out at 90%
  // load while the chains wait for their late first reads.
  task setup();
    env.ddr.read_latency = 10;
    env.ddr.write_latency = 10;
    env.ddr.jitter = 0;
    env.ddr.out_of_order = 1'b1;
    back_pressure(100, 100);
    for (int p = 0; p < 4; p++) begin
      env.port_weight(p, 1);
      env.setup_slot(slots[p], p, 1, 255, 255);
      back_wide(slots[p]);
    end
  endtask

  // a first read is due head_delay cycles after its memory latency, or with together set
  // head_delay cycles after the end of its period
  function void schedule(longint base);
    for (int p = 0; p < 4; p++)
      for (int n = 0; n < periods; n++) begin
        int count = 0;
        longint start = base + longint'(n * period);
        for (int c = 0; c < period; c++)
          if ($urandom_range(999) < permille) begin
            smie_line_addr_t line = wide_line(slots[p]);
            smie_axi_item item = env.read(p, slots[p], line, count % ids);
            item.not_before = start + longint'(c);
            if (count < ids) begin
              if (together) env.ddr.hold_until[line] = start + longint'(period + head_delay);
              else env.ddr.hold_read(line, env.ddr.read_latency + head_delay);
              heads[p]++;
            end
            count++;
            placed[p]++;
          end
      end
  endfunction

  function longint percentile(longint values[$], int percent);
    values.sort();
    return values[(values.size() * percent + 99) / 100 - 1];
  endfunction

  // A read counts as held when its predecessor was answered more than the unloaded 24 cycles
  // after the read's own line was offered, so that it waited verified for the predecessor.
  function void port_figures(string label);
    longint held_valid[$];
    int peak = 0;
    for (int p = 0; p < 4; p++) begin
      longint added[$];
      longint held_added[$];
      foreach (env.sb.timings[i])
        if (env.sb.timings[i].port == p) begin
          smie_sb_timing timing = env.sb.timings[i];
          added.push_back(timing.added());
          if (timing.turn > timing.offer + 25) begin
            held_added.push_back(timing.added());
            held_valid.push_back(timing.valid);
          end
        end
      if (added.size() == 0) begin
        env.error($sformatf("%s: no reads of port %0d measured", label, p));
        continue;
      end
      $display("%s: %s, port %0d placed %0d reads with %0d late first reads, %0d measured, added latency worst %0d cycles, 99th percentile %0d",
               name, label, p, placed[p], heads[p], added.size(), percentile(added, 100),
               percentile(added, 99));
      if (held_added.size() > 0)
        $display("%s: %s, port %0d, %0d reads held for their predecessor, added latency worst %0d cycles, 99th percentile %0d",
                 name, label, p, held_added.size(), percentile(held_added, 100),
                 percentile(held_added, 99));
      if (held_added.size() * 2 < added.size())
        env.error($sformatf("%s: port %0d held %0d of %0d reads for their predecessor, fewer than half",
                            label, p, held_added.size(), added.size()));
    end

    held_valid.sort();
    for (int i = 0, j = 0; i < held_valid.size(); i++) begin
      while (held_valid[i] - held_valid[j] >= 40) j++;
      if (i - j + 1 > peak) peak = i - j + 1;
    end
    $display("%s: %s, at most %0d held reads valid upstream in any 40 cycles, all ports together",
             name, label, peak);
  endfunction

  task run();
    longint base;
    string label = together ? "first reads held together" : "late first reads";
    setup();
    env.wait_idle();
    start_load();
    base = env.ctl.cycle + 4;
    schedule(base);
    env.wait_idle();
    end_load(label, real'(placed.sum()) / real'(period * periods));
    port_figures(label);
    finish();
  endtask
endclass

// Every port keeps 14 pairs of same-ID reads in flight. The memory answers the second read of every
// pair first, so that it waits verified for its first, and then the first reads at 0.9 lines per
// cycle, those of a lead port and then those of the other three ports in turn. The lead port's
// first reads come faster than its R channel can carry its pairs. The lead turns with each round.
class smie_latency_pairs_test extends smie_latency_held_test;
  localparam longint HELD = longint'(1) << 60;

  int     pairs               = 14;
  int     rounds              = 20;
  bit     second   [smie_line_addr_t];
  int     position [smie_line_addr_t];
  int     round_of [smie_line_addr_t];
  real    round_load[$];

  function new(string name);
    super.new(name);
  endfunction

  task round(int number);
    smie_line_addr_t firsts[4][$];
    smie_axi_item items[$];
    int lead = number % 4;
    int open[4];
    int done;
    longint base = env.ctl.cycle + 4;
    longint answered = env.ddr.reads_done;
    longint start;
    longint first_arrival = -1;
    longint last_arrival = -1;

    // each port places one read in every 40/9 cycles, the first and second of a pair in turn
    for (int p = 0; p < 4; p++)
      for (int i = 0; i < 2 * pairs; i++) begin
        smie_line_addr_t line;
        smie_axi_item item;
        real due = real'(base) + 40.0 / 9.0 * (real'(i) + real'($urandom_range(999)) / 1000.0);
        do line = wide_line(slots[p]); while (round_of.exists(line));
        item = env.read(p, slots[p], line, i / 2);
        item.not_before = longint'(due);
        items.push_back(item);
        round_of[line] = number;
        position[line] = (p - lead + 4) % 4;
        second[line] = i % 2 != 0;
        if (i % 2 == 0) begin
          env.ddr.hold_until[line] = HELD;
          firsts[p].push_back(line);
        end
      end

    // second reads are answered as they come due
    start = env.ctl.cycle;
    while (env.ddr.reads_done - answered < longint'(4 * pairs) && env.ctl.cycle - start < 2000)
      env.cycles(1);
    if (env.ddr.reads_done - answered < longint'(4 * pairs))
      env.error($sformatf("round %0d: the memory answered %0d of %0d second reads", number,
                          env.ddr.reads_done - answered, 4 * pairs));
    foreach (items[k]) if (items[k].addr_done && !items[k].resp_done) open[k / (2 * pairs)]++;
    for (int p = 0; p < 4; p++)
      if (open[p] != 2 * pairs)
        env.error($sformatf("round %0d: port %0d has %0d of its %0d reads in flight", number, p,
                            open[p], 2 * pairs));

    // lead port first, then the others in turn, nine lines in every ten cycles
    start = env.ctl.cycle + 2;
    for (int n = 0; n < 4 * pairs; n++) begin
      int p = n < pairs ? lead : (lead + 1 + (n - pairs) % 3) % 4;
      smie_line_addr_t line = firsts[p].pop_front();
      env.ddr.order_read(line);
      env.ddr.hold_until[line] = start + longint'(n + n / 9);
    end

    // the next round starts once every pair is answered
    start = env.ctl.cycle;
    do begin
      env.cycles(1);
      done = 0;
      foreach (items[k]) if (items[k].resp_done) done++;
    end while (done < items.size() && env.ctl.cycle - start < 2000);
    if (done < items.size())
      env.error($sformatf("round %0d: %0d of %0d reads answered", number, done, items.size()));

    foreach (items[k]) begin
      if (first_arrival < 0 || items[k].addr_cycle < first_arrival)
        first_arrival = items[k].addr_cycle;
      if (items[k].addr_cycle > last_arrival) last_arrival = items[k].addr_cycle;
    end
    round_load.push_back(real'(items.size()) / real'(last_arrival - first_arrival + 1));
  endtask

  function void pair_figures();
    string kinds[2] = '{"first", "second"};
    string places[4] = '{"first", "second", "third", "fourth"};
    longint port_worst[4][2];
    longint place_worst[4][2];
    int counted[2];
    int waited = 0;
    longint offer_low[int];
    longint offer_high[int];
    longint span_low = HELD;
    longint span_high = 0;
    longint lead_high[int];
    longint lead_span = 0;
    real load_low = 1.0e9;
    real load_high = 0.0;
    real run_load;

    foreach (env.sb.timings[i]) begin
      smie_sb_timing timing = env.sb.timings[i];
      int kind;
      int number;
      if (!second.exists(timing.line)) continue;
      kind = second[timing.line];
      number = round_of[timing.line];
      counted[kind]++;
      if (timing.added() > port_worst[timing.port][kind])
        port_worst[timing.port][kind] = timing.added();
      if (timing.added() > place_worst[position[timing.line]][kind])
        place_worst[position[timing.line]][kind] = timing.added();
      if (kind != 0 && timing.turn > timing.offer) waited++;
      if (kind == 0) begin
        if (!offer_low.exists(number) || timing.offer < offer_low[number])
          offer_low[number] = timing.offer;
        if (!offer_high.exists(number) || timing.offer > offer_high[number])
          offer_high[number] = timing.offer;
        if (position[timing.line] == 0 &&
            (!lead_high.exists(number) || timing.offer > lead_high[number]))
          lead_high[number] = timing.offer;
      end
    end
    foreach (offer_low[n]) begin
      longint span = offer_high[n] - offer_low[n] + 1;
      if (span < span_low) span_low = span;
      if (span > span_high) span_high = span;
      span = lead_high[n] - offer_low[n] + 1;
      if (span > lead_span) lead_span = span;
    end
    foreach (round_load[n]) begin
      if (round_load[n] < load_low) load_low = round_load[n];
      if (round_load[n] > load_high) load_high = round_load[n];
    end
    run_load = real'(env.sb.arrivals) / real'(env.sb.last_arrival - env.sb.first_arrival + 1);

    $display("%s: %0d rounds of %0d pairs per port, reads of a round accepted at %0.3f to %0.3f lines per cycle of 0.900 offered (target at least 0.880), %0.3f over the run",
             name, rounds, pairs, load_low, load_high, run_load);
    $display("%s: the memory offered the %0d first reads of a round over %0d to %0d cycles and those of the lead port over at most %0d, %0d and %0d at the set pace",
             name, 4 * pairs, span_low, span_high, lead_span, 4 * pairs + (4 * pairs - 1) / 9,
             pairs + (pairs - 1) / 9);
    for (int p = 0; p < 4; p++)
      $display("%s: port %0d, added latency worst %0d cycles for first reads and %0d for second reads",
               name, p, port_worst[p][0], port_worst[p][1]);
    for (int k = 0; k < 4; k++)
      $display("%s: port answered %s in its round, added latency worst %0d cycles for first reads and %0d for second reads",
               name, places[k], place_worst[k][0], place_worst[k][1]);
    $display("%s: %0d of %0d second reads counted from the upstream R of their first",
             name, waited, counted[1]);

    for (int kind = 0; kind < 2; kind++)
      if (counted[kind] != 4 * pairs * rounds)
        env.error($sformatf("%0d of %0d %s reads measured", counted[kind], 4 * pairs * rounds,
                            kinds[kind]));
    if (waited != counted[1])
      env.error($sformatf("%0d of %0d second reads did not wait for their first",
                          counted[1] - waited, counted[1]));
    if (load_low < 0.88)
      env.error($sformatf("reads of a round accepted at %0.3f lines per cycle, 0.900 offered",
                          load_low));
    figures("read pairs", 40);
  endfunction

  task run();
    setup();
    env.wait_idle();
    start_load();
    for (int r = 0; r < rounds; r++) round(r);
    pair_figures();
    finish();
  endtask
endclass
