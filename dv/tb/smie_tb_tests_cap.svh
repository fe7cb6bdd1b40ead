// Random slots, caps, port weights and traffic in phases. A cap counts its slot's operations from
// every port, so each port also uses two slots shared with its neighbours.
class smie_cap_random_test extends smie_arbiter_test;
  localparam int PHASES = 3;
  localparam int OWN_SLOTS = 8;

  int     phase_span                  = 12000;
  int     small_pct                   = 80;
  int     used          [$];
  int     port_slots    [4][$];
  int     slot_domain   [64];
  int     slot_weight   [64];
  int     slot_max_rd   [64];
  int     slot_max_wr   [64];
  int     phase_weights [PHASES][4];
  int     upstream_pct  [PHASES];
  longint phase_from    [PHASES];
  longint phase_to      [PHASES];

  // traffic of each port in the current phase
  int     read_depth    [4];
  int     write_depth   [4];
  int     partial_pct   [4];
  int     id_range      [4];

  function new(string name);
    super.new(name);
    warm = 500;
  endfunction

  function int small_cap();
    return 1 + $urandom_range(2);
  endfunction

  // eight slots of each port alone and four shared by ports k and k + 1
  task bind_random();
    int pool[$];
    for (int s = 1; s < 64; s++) pool.push_back(s);
    pool.shuffle();
    for (int k = 0; k < 4 * OWN_SLOTS + 4; k++) used.push_back(pool[k]);
    for (int p = 0; p < 4; p++) begin
      for (int k = 0; k < OWN_SLOTS; k++) port_slots[p].push_back(used[p*OWN_SLOTS+k]);
      port_slots[p].push_back(used[4*OWN_SLOTS+p]);
      port_slots[(p+1)%4].push_back(used[4*OWN_SLOTS+p]);
    end
    foreach (used[k]) begin
      int s = used[k];
      bit capped = $urandom_range(99) < small_pct;
      slot_domain[s] = $urandom_range(7);
      slot_weight[s] = 1 + $urandom_range(3);
      slot_max_rd[s] = capped ? small_cap() : 8 + $urandom_range(24);
      slot_max_wr[s] = capped ? small_cap() : 4 + $urandom_range(12);
      env.setup_slot(s, slot_domain[s], slot_weight[s], slot_max_rd[s], slot_max_wr[s]);
      back_wide(s);
    end
    for (int p = 0; p < 4; p++) begin
      string text = "";
      foreach (port_slots[p][k])
        text = {text, $sformatf(" %0d (domain %0d, weight %0d, caps %0d/%0d)", port_slots[p][k],
                                slot_domain[port_slots[p][k]], slot_weight[port_slots[p][k]],
                                slot_max_rd[port_slots[p][k]], slot_max_wr[port_slots[p][k]])};
      $display("%s: port %0d slots%s", name, p, text);
    end
  endtask

  // Reads wait at AR and writes at AW, each on a fresh line of a random slot of the port and a
  // random ID, so that one ID runs through several slots and classes.
  task offer_random(int port);
    supplying[port] = 1'b1;
    while (supplying[port]) begin
      while (env.agents[port].ar_q.size() < read_depth[port]) begin
        int slot = port_slots[port][$urandom_range(port_slots[port].size() - 1)];
        void'(env.read(port, slot, fresh(slot), $urandom_range(id_range[port] - 1)));
      end
      while (env.agents[port].aw_q.size() < write_depth[port]) begin
        int slot = port_slots[port][$urandom_range(port_slots[port].size() - 1)];
        void'(env.write(port, slot, fresh(slot), $urandom_range(id_range[port] - 1), 0,
                        $urandom_range(99) < partial_pct[port] ? random_strobe() : '1));
      end
      env.cycles(1);
    end
  endtask

  // traffic, memory and backpressure of a phase, and the port weights, set while traffic runs
  task set_phase(int k);
    for (int p = 0; p < 4; p++) begin
      read_depth[p] = 1 + $urandom_range(3);
      write_depth[p] = $urandom_range(3);
      partial_pct[p] = $urandom_range(60);
      id_range[p] = 2 + $urandom_range(14);
      $display("%s: phase %0d port %0d weight %0d, %0d reads and %0d writes waiting, %0d%% of the writes partial, IDs 0 to %0d",
               name, k, p, phase_weights[k][p], read_depth[p], write_depth[p], partial_pct[p],
               id_range[p] - 1);
    end
    env.ddr.read_latency = 4 + $urandom_range(12);
    env.ddr.jitter = 4 + $urandom_range(28);
    env.ddr.write_latency = 10 + $urandom_range(20);
    env.ddr.write_jitter = 10 + $urandom_range(40);
    back_pressure(upstream_pct[k], 100);
    $display("%s: phase %0d memory reads %0d to %0d cycles, writes %0d to %0d cycles after AW, RREADY and BREADY %0d%%",
             name, k, env.ddr.read_latency, env.ddr.read_latency + env.ddr.jitter,
             env.ddr.write_latency, env.ddr.write_latency + env.ddr.write_jitter, upstream_pct[k]);
    for (int p = 0; p < 4; p++) env.port_weight(p, phase_weights[k][p]);
  endtask

  virtual task run_phase(int k);
    env.cycles(phase_span);
  endtask

  // lowest share of every port in each phase, grants from the picks
  function void check_shares(output real worst);
    worst = 1.0e9;
    for (int k = 0; k < PHASES; k++) begin
      int total = 0;
      meter.analyse(phase_from[k], phase_to[k], 1'b0);
      meter.weights = phase_weights[k];
      for (int p = 0; p < 4; p++) total += meter.received(p, 0, meter.span);
      $display("%s: phase %0d, the ports received %0.3f MAC slots per cycle", name, k,
               real'(total) / real'(meter.span));
      for (int p = 0; p < 4; p++) begin
        int at;
        real low;
        if (meter.ready_cycles(p) == 0) begin
          $display("%s: phase %0d port %0d never backlogged", name, k, p);
          continue;
        end
        low = port_lowest(p, $sformatf("phase %0d, lowest share", k), at);
        if (low < worst) worst = low;
        if (low < 0.9)
          env.error($sformatf("phase %0d: port %0d got %0.3f of its weighted share in the window at +%0d, below 0.90",
                              k, p, low, at));
      end
    end
  endfunction

  // cycles from the answer that returned a slot's room to the grant of a request for which that
  // room came last among the events it waited for, with grants from the picks
  function void show_room_waits();
    for (int p = 0; p < 4; p++) begin
      longint total = 0;
      int count = 0;
      int least = 1 << 30;
      int soonest = 0;
      foreach (meter.ops[n]) begin
        smie_rate_op op = meter.ops[n];
        longint since, answer;
        if (op.port != p || op.kind == smie_rate_meter::REFUSED) continue;
        if (op.grant < phase_from[0] || op.grant >= phase_to[PHASES-1]) continue;
        since = meter.room_since(op, op.grant);
        if (since <= smie_rate_meter::NO_ROOM + 1) continue;
        answer = since - 1;
        if (answer < op.arrival ||
            answer + longint'(ROOM_TO_GRANT) < meter.static_earliest(op, 1'b1)) continue;
        total += op.grant - answer;
        count++;
        if (op.grant - answer < longint'(least)) least = int'(op.grant - answer);
        if (op.grant - answer == longint'(ROOM_TO_GRANT)) soonest++;
      end
      if (count != 0)
        $display("%s: port %0d, %0d requests waited last for room under a cap and were granted %0.1f cycles after the answer that returned it on average, %0d at the least, %0d of them at the earliest grant",
                 name, p, count, real'(total) / real'(count), least, soonest);
    end
  endfunction

  task run();
    int at_cap, above_cap, fullest;
    real worst;
    bind_random();
    env.ddr.write_from_aw = 1'b1;
    env.ddr.out_of_order = 1'b1;
    for (int k = 0; k < PHASES; k++) begin
      for (int p = 0; p < 4; p++) phase_weights[k][p] = 1 + $urandom_range(3);
      upstream_pct[k] = k == 1 ? 50 + $urandom_range(35) : 100;
    end
    start_meter();

    start_record();
    for (int k = 0; k < PHASES; k++) begin
      set_phase(k);
      if (k == 0) begin
        for (int p = 0; p < 4; p++) begin
          automatic int port = p;
          fork
            offer_random(port);
          join_none
        end
        env.cycles(warm);
      end
      phase_from[k] = env.ctl.cycle;
      run_phase(k);
      phase_to[k] = env.ctl.cycle;
    end
    stop_supply();
    end_record();

    // the caps and earliest grants at the ports, then the grants from the picks
    meter.from_picks = 1'b0;
    meter.analyse(phase_from[0], phase_to[PHASES-1]);
    if (meter.unmatched != 0)
      env.error($sformatf("%0d requests without their memory transfers", meter.unmatched));
    meter.check_caps(at_cap, above_cap, fullest);
    $display("%s: %0d requests, a slot held exactly its cap at the ports in %0d slot cycles and more than a lowered cap in %0d, at most %0d open at once",
             name, meter.ops.size(), at_cap, above_cap, fullest);
    if (smie_grant_check(env, name, phase_from[0], phase_to[PHASES-1])) begin
      meter.from_picks = 1'b1;
      meter.analyse(phase_from[0], phase_to[PHASES-1]);
      meter.check_picks();
      $display("%s: %0d picks in the cycle in which a new cap reached the arbiter were under the cap before it",
               name, smie_tb_grant_pkg::last_cap_picks);
      show_room_waits();
      check_shares(worst);
      $display("%s: lowest share of any port in any phase %0.3f, target at least 0.90", name,
               worst);
    end
    env.sb.hook = null;
    finish();
  endtask
endclass

// The same with caps of 1 to 3 set again by command on a random slot every 150 to 450 cycles
class smie_cap_random_change_test extends smie_cap_random_test;
  int raises;
  int lowers;

  function new(string name);
    super.new(name);
  endfunction

  function int fresh_cap(int cap);
    int next = small_cap();
    while (next == cap) next = small_cap();
    return next;
  endfunction

  // new caps of a bound slot, which may hold from the CMD write to the read that sees BUSY clear
  task rebind(int s, int max_rd, int max_wr);
    int status;
    longint written, done;
    env.apb.write(HOST_PAGE, REG_ARG_SLOT, 32'(s));
    env.apb.write(HOST_PAGE, REG_ARG_DOMAIN, 32'(slot_domain[s]));
    env.apb.write(HOST_PAGE, REG_ARG_WEIGHT, 32'(slot_weight[s]));
    env.apb.write(HOST_PAGE, REG_ARG_MAX_RD, 32'(max_rd));
    env.apb.write(HOST_PAGE, REG_ARG_MAX_WR, 32'(max_wr));
    run_command(HOST_PAGE, int'(CMD_SLOT_BIND), status, written, done);
    if (status != int'(STATUS_OK))
      env.error($sformatf("slot_bind of slot %0d with caps %0d and %0d: status %0d", s, max_rd,
                          max_wr, status));
    env.model.bind_slot(s, slot_domain[s], slot_weight[s], max_rd, max_wr);
    meter.cap_change(s, 1'b0, slot_max_rd[s], max_rd, written, done);
    meter.cap_change(s, 1'b1, slot_max_wr[s], max_wr, written, done);
  endtask

  task run_phase(int k);
    longint stop = env.ctl.cycle + longint'(phase_span);
    int capped[$];
    foreach (used[n]) if (slot_max_rd[used[n]] <= 3) capped.push_back(used[n]);
    if (capped.size() == 0) begin
      env.cycles(phase_span);
      return;
    end
    while (env.ctl.cycle < stop) begin
      int s = capped[$urandom_range(capped.size() - 1)];
      int max_rd = fresh_cap(slot_max_rd[s]);
      int max_wr = fresh_cap(slot_max_wr[s]);
      env.cycles(150 + $urandom_range(300));
      if (env.ctl.cycle >= stop) break;
      rebind(s, max_rd, max_wr);
      if (max_rd > slot_max_rd[s]) raises++;
      else lowers++;
      if (max_wr > slot_max_wr[s]) raises++;
      else lowers++;
      slot_max_rd[s] = max_rd;
      slot_max_wr[s] = max_wr;
    end
    $display("%s: phase %0d ends with %0d caps raised and %0d lowered by command", name, k,
             raises, lowers);
  endtask
endclass
