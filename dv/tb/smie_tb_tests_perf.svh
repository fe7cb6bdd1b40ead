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
