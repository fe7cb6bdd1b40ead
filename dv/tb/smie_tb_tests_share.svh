// A weight-1 port that is granted partial writes alone is charged two MAC slots a pick and
// refilled one, so a debt may build. Its share once the other sources return shows whether it
// is carried.
class smie_fairness_debt_test extends smie_maint_test;
  int weights  [4] = '{2, 1, 2, 2};
  int alone        = 20000;
  int span         = 20000;
  int window       = 10000;
  int join_limit   = 2000;
  int alone_delay  = 16;
  int maint_slot   = 9;
  int maint_page   = 5;
  int init_lines   = 2048;
  bit maint_on;
  bit maint_done;
  int init_jobs;
  smie_rate_meter meter;

  function new(string name);
    super.new(name);
    max_cycles = 200000;
  endfunction

  // port 1 sends partial writes of intact lines, the others reads and full writes
  function void offer(int port);
    int slot = port + 1;
    if (port == 1) void'(env.write(1, slot, wide_line(slot), $urandom_range(15), 0, random_strobe()));
    else if ($urandom_range(1) != 0) void'(env.read(port, slot, wide_line(slot), $urandom_range(31)));
    else void'(env.write(port, slot, wide_line(slot), $urandom_range(31)));
  endfunction

  // the maintenance source writes init lines for as long as it is asked to
  task maintenance();
    while (maint_on) begin
      longint written, done;
      smie_line_addr_t base = region(maint_slot, init_jobs * init_lines);
      init_range(maint_page, maint_slot, base, init_lines, written, done);
      check_job($sformatf("init job %0d", init_jobs), base, init_lines, written, done);
      init_jobs++;
    end
    maint_done = 1'b1;
  endtask

  function void show(int src, string what, int from_index, int length);
    real owed = meter.owed_in(src, from_index, length);
    int seen = meter.received(src, from_index, length);
    $display("%s: %s, source %0d: owed %0.1f, received %0d, share %0.3f", name, what, src, owed,
             seen, owed > 0.0 ? real'(seen) / owed : 0.0);
  endfunction

  task run();
    longint start, joined, stop;
    int ready;
    bit [31:0] value;
    smie_rate_hook hook = new();
    env.ddr.trace = 1'b1;
    env.ddr.jitter = 0;
    env.ddr.out_of_order = 1'b0;
    back_pressure(100, 100);

    // one slot per port with caps as large as the trackers, so only the trackers hold a port
    for (int p = 0; p < 4; p++) begin
      env.setup_slot(p + 1, p + 1, 4, 32, 16);
      back_wide(p + 1);
      env.port_weight(p, weights[p]);
    end
    env.setup_slot(maint_slot, maint_page);
    env.apb.read(0, REG_MAINT_WEIGHT, value);
    $display("%s: port weights %0d %0d %0d %0d, maintenance weight %0d", name, weights[0],
             weights[1], weights[2], weights[3], value);
    meter = new(env, name);
    meter.weights = weights;
    meter.maint_weight = int'(value);
    meter.from_picks = 1'b1;
    hook.meter = meter;
    env.sb.hook = hook;
    fork
      meter.monitor();
    join_none

    // Port 1 alone, with a short memory latency so that its trackers turn over quickly and it
    // is picked as often as they allow
    env.ddr.read_latency = alone_delay;
    env.ddr.write_latency = alone_delay;
    meter.recording = 1'b1;
    smie_tb_grant_pkg::start();
    env.cycles(1);
    start = env.ctl.cycle;
    fork
      feed(1);
    join_none
    env.cycles(alone);

    // The other ports and the maintenance source join. Writes reach the memory sooner than
    // reads, so that the 64 downstream writes in flight do not hold back the write credits.
    joined = env.ctl.cycle;
    env.ddr.read_latency = 120;
    env.ddr.write_latency = 60;
    maint_on = 1'b1;
    fork
      feed(0);
      feed(2);
      feed(3);
      maintenance();
    join_none
    env.cycles(join_limit + span + 2);
    feeding = '{0, 0, 0, 0};
    maint_on = 1'b0;
    for (int p = 0; p < 4; p++) env.agents[p].drop_unsent();
    stop = env.ctl.cycle;

    // the running init job ends and every request is answered before the shares are worked out
    while (!maint_done && env.ctl.cycle - stop < 100000) env.cycles(1);
    if (!maint_done) env.error("the last init job did not end");
    $display("%s: %0d init jobs of %0d lines", name, init_jobs, init_lines);
    env.wait_idle();
    smie_tb_grant_pkg::stop();
    meter.recording = 1'b0;

    if (smie_grant_check(env, name, start, joined + join_limit + span)) begin
      int alone_cycles = int'(joined - start);
      int alone_backlog = 0;
      int joined_index = int'(joined - start);
      real lowest;
      int at, seen;
      real owed;
      meter.analyse(start, joined + join_limit + span);
      meter.check_picks();
      if (meter.unmatched != 0)
        env.error($sformatf("%0d requests without their memory transfers", meter.unmatched));
      for (int i = 0; i < alone_cycles; i++) if (meter.backlog[1][i]) alone_backlog++;
      $display("%s: alone, port 1 received %0d MAC slots in %0d cycles and was backlogged in %0d",
               name, meter.received(1, 0, alone_cycles), alone_cycles, alone_backlog);
      if (meter.received(1, 0, alone_cycles) < 2000)
        env.error("port 1 was picked for fewer than 1,000 partial writes alone");
      ready = meter.all_backlogged(5'b11101, joined_index, join_limit);
      if (ready < 0) begin
        env.error($sformatf("ports 0, 2 and 3 and the maintenance source were not all backlogged within %0d cycles of joining",
                            join_limit));
      end else begin
        $display("%s: ports 0, 2 and 3 and the maintenance source all backlogged %0d cycles after joining",
                 name, ready - joined_index);
        for (int s = 0; s < 5; s++) show(s, "after joining", ready, span);
        for (int s = 0; s < 5; s++) show(s, "first window", ready, window);
        for (int s = 0; s < 4; s++) begin
          int low_at;
          real low = meter.lowest(s, low_at, owed, seen, 1'b0, 1, 0, ready, ready + span);
          $display("%s: port %0d weight %0d, lowest share %0.3f in the window at +%0d of %0d windows",
                   name, s, weights[s], low, low_at - ready, span - window + 1);
          if (s == 1) begin
            lowest = low;
            at = low_at;
          end
        end
        show(1, $sformatf("lowest window at +%0d", at - ready), at, window);
        $display("%s: lowest share of port 1 after joining %0.3f, target at least 0.90", name,
                 lowest);
        if (lowest < 0.9)
          env.error($sformatf("port 1 got %0.3f of its weighted share in the window at +%0d after the others joined, below 0.90",
                              lowest, at - ready));
      end
    end
    env.sb.hook = null;
    finish();
  endtask
endclass
