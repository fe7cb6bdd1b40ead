// requests of the init lines that arrive while the job may run are judged once the job is over,
// against one place of the init line in the line's order
class smie_hot_pool_hook extends smie_sb_hook;
  smie_model  model;
  bit         open;
  bit         lines[smie_line_addr_t];
  smie_sb_txn held [smie_line_addr_t][$];

  function new(smie_model reference_model);
    model = reference_model;
  endfunction

  function void arrived(smie_sb_txn t);
    if (!open || !lines.exists(t.line) || t.len != 0 || t.exp.refused) return;
    if (t.exp.fault != null) model.unfile(model.slots[t.slot].domain, t.exp.fault);
    t.exp.fault = null;
    t.exp.resp = 2'b00;
    t.exp.poison_any = 1'b1;
    t.exp.refuse_ok = 1'b1;
    t.exp.fail_ok = 1'b1;
    t.exp.okay_ok = 1'b1;
    t.exp.check_data = 1'b0;
    held[t.line].push_back(t);
  endfunction
endclass

class smie_order_hot_pool_test extends smie_maint_test;
  int                slot_a            = 10;
  int                slot_b            = 11;
  int                pool_size         = 16;
  int                init_first        = 4;
  int                init_count        = 6;
  int                steady_cycles     = 3000;
  int                rounds            = 80;
  int                flood_cycles      = 24;
  int                drain_cycles      = 360;
  bit                offering;
  bit                in_rounds;
  int                partial_pct       = 30;
  int                late_w_pct        = 15;
  smie_line_addr_t   pool              [$];
  bit                excluded          [smie_line_addr_t];
  bit                running;
  smie_hot_pool_hook hook;
  smie_mem_line_t    pre               [smie_line_addr_t];
  int                free_before;
  int                free_after;
  int                held_total;

  // minimum meetings of one line on two ports, in one cycle and in consecutive cycles
  int                min_same_cycle    = 300;
  int                min_next_cycle    = 600;

  function new(string name);
    super.new(name);
  endfunction

  function smie_line_addr_t pick_pool_line();
    smie_line_addr_t line;
    do line = pool[$urandom_range(pool.size() - 1)]; while (excluded.exists(line));
    return line;
  endfunction

  // even ports favour slot a and odd ports slot b, so that most meetings cross slots
  function int pick_slot(int port);
    bit own = $urandom_range(99) < 75;
    return (own == (port % 2 == 0)) ? slot_a : slot_b;
  endfunction

  task feed_port(int port);
    while (running) begin
      if (offering) begin
        while (env.agents[port].ar_q.size() < 2)
          void'(env.read(port, pick_slot(port), pick_pool_line(), $urandom_range(3)));
        while (env.agents[port].aw_q.size() < 2) begin
          bit [63:0] strb = $urandom_range(99) < partial_pct ? random_strobe() : '1;
          smie_axi_item w = env.write(port, pick_slot(port), pick_pool_line(), $urandom_range(3),
                                      0, strb);
          if ($urandom_range(99) < late_w_pct) w.w_gap = $urandom_range(1, 4);
        end
      end
      env.cycles(1);
    end
  endtask

  // the ports stop offering until many trackers have drained and then offer together, so that
  // requests arrive several per cycle for a few cycles. Requests not yet offered are withdrawn at
  // the end of a flood, to avoid taking the drained trackers one at a time
  task run_rounds();
    for (int r = 0; r < rounds; r++) begin
      offering = 1'b1;
      env.cycles(flood_cycles);
      offering = 1'b0;
      for (int p = 0; p < 4; p++) env.agents[p].drop_unsent();
      env.cycles(drain_cycles);
    end
    in_rounds = 1'b0;
  endtask

  // no request of the init lines is queued, offered or open
  function bit init_lines_quiet();
    for (int p = 0; p < 4; p++) begin
      foreach (env.agents[p].ar_q[i]) if (hook.lines.exists(env.agents[p].ar_q[i].line())) return 0;
      foreach (env.agents[p].aw_q[i]) if (hook.lines.exists(env.agents[p].aw_q[i].line())) return 0;
      foreach (env.agents[p].w_q[i]) if (hook.lines.exists(env.agents[p].w_q[i].line())) return 0;
    end
    foreach (hook.held[l]) foreach (hook.held[l][i]) if (!hook.held[l][i].done) return 0;
    return 1;
  endfunction

  // the line's held requests replayed with the init line placed before request k
  function bit replay(smie_line_addr_t line, smie_sb_txn ops[$], int k, bit file,
                      output smie_mem_line_t value, output int writes_before);
    bit ok = 1'b1;
    value = pre[line];
    writes_before = 0;
    foreach (ops[i]) begin
      smie_sb_txn t = ops[i];
      bit [63:0] calc;
      bit pass;
      if (i == k) value = env.model.init_value(slot_a, line);
      calc = env.model.tag_of(t.slot, line, value.data);
      pass = calc == value.tag;
      if (!t.is_write) begin
        if (t.rdata != value.data || t.rresp != (pass ? 2'b00 : 2'b10) || t.ruser == pass) ok = 0;
        if (!pass && file)
          void'(env.model.file_fault(t.slot, line, $countones(calc ^ value.tag), KIND_READ));
      end else if (t.strb != '1 && !pass) begin
        if (t.bresp != 2'b10) ok = 0;
        if (file)
          void'(env.model.file_fault(t.slot, line, $countones(calc ^ value.tag), KIND_PWRITE));
      end else begin
        for (int b = 0; b < 64; b++) if (t.strb[b]) value.data[8*b+:8] = t.data[8*b+:8];
        value.tag = env.model.tag_of(t.slot, line, value.data);
        if (t.bresp != 2'b00) ok = 0;
        if (i < k) writes_before++;
      end
    end
    if (k == ops.size()) value = env.model.init_value(slot_a, line);
    return ok;
  endfunction

  function void resolve_init_line(smie_line_addr_t line, longint written);
    smie_sb_txn ops[$];
    smie_mem_line_t final_line = env.ddr.peek(line);
    smie_mem_line_t value;
    longint init_aw = -1;
    int landed_before = 0;
    int writes_before_open = 0;
    int earlier;
    int chosen = -1;
    if (hook.held.exists(line)) ops = hook.held[line];
    held_total += ops.size();

    // upstream writes in memory ahead of the zero line, less those that arrived before the window
    foreach (env.ddr.wr_trace[i]) begin
      smie_ddr_op op = env.ddr.wr_trace[i];
      if (op.line != line) continue;
      if (op.start_cycle >= written && is_init(op)) begin
        init_aw = op.start_cycle;
        break;
      end
      landed_before++;
    end
    if (init_aw < 0) begin
      env.error($sformatf("line %0h: no init line written", line));
      return;
    end
    earlier = env.sb.line_arrivals[line].size() - ops.size();
    for (int i = 0; i < earlier; i++) begin
      smie_sb_txn t = env.sb.line_arrivals[line][i];
      if (t.is_write && t.len == 0 && !t.exp.refused && t.exp.resp == 2'b00) writes_before_open++;
    end

    // a request arriving before the CMD write is ahead of the init line, one arriving in or after
    // the cycle of its downstream AW is behind it
    for (int k = 0; k <= ops.size() && chosen < 0; k++) begin
      int writes_before;
      if (k > 0 && ops[k-1].arrival_cycle >= init_aw) break;
      if (k < ops.size() && ops[k].arrival_cycle < written) continue;
      if (replay(line, ops, k, 1'b0, value, writes_before) && value == final_line &&
          writes_before == landed_before - writes_before_open)
        chosen = k;
    end
    if (chosen < 0) begin
      env.error($sformatf("line %0h: no place of the init line explains its %0d requests", line,
                          ops.size()));
      env.sb.show_history(line);
      env.model.mem[line] = final_line;
      return;
    end
    begin
      int writes_before;
      void'(replay(line, ops, chosen, 1'b1, value, writes_before));
    end
    env.model.mem[line] = value;
    foreach (ops[i])
      if (ops[i].arrival_cycle >= written && ops[i].arrival_cycle < init_aw) begin
        if (i < chosen) free_before++;
        else free_after++;
      end
  endfunction

  // init_range over part of the pool while the ports go on
  task race_init();
    smie_line_addr_t base = pool[init_first];
    longint written, done;
    for (int i = 0; i < init_count; i++) begin
      smie_line_addr_t line = pool[init_first+i];
      hook.lines[line] = 1'b1;
      pre[line] = env.model.peek(line);
    end
    hook.open = 1'b1;
    init_range(1, slot_a, base, init_count, written, done, 1'b0);
    check_job("init_range over the pool", base, init_count, written, done, 1'b0);

    // arrivals after completion are held too, then the lines rest until they are resolved
    env.cycles(200);
    foreach (hook.lines[l]) excluded[l] = 1'b1;
    begin
      longint start = env.ctl.cycle;
      while (!init_lines_quiet() && env.ctl.cycle - start < env.hang_limit) env.cycles(1);
      if (!init_lines_quiet()) env.error("requests of the init lines still open");
    end
    env.cycles(300);
    foreach (hook.lines[l]) resolve_init_line(l, written);
    hook.open = 1'b0;
    hook.lines.delete();
    excluded.delete();
    $display("%s: init job done %0d cycles after its CMD write, %0d requests of its lines held",
             name, done - written, held_total);
    $display("%s: %0d of them free to go either side, %0d placed before the init line, %0d after",
             name, free_before + free_after, free_before, free_after);
  endtask

  // same-line arrivals of two ports, counted at the ports
  function void count_meetings();
    longint same_cycle = 0;
    longint same_write_read = 0;
    longint next_cycle = 0;
    longint next_write_read = 0;
    longint one_port = 0;
    longint busy_cycles = 0;
    longint crowded_cycles = 0;
    longint back_to_back = 0;
    longint run_length = 0;
    longint longest_run = 0;
    longint last_busy = -2;
    int per_cycle[longint];
    foreach (pool[n]) begin
      smie_sb_txn q[$];
      if (!env.sb.line_arrivals.exists(pool[n])) continue;
      q = env.sb.line_arrivals[pool[n]];
      foreach (q[i]) begin
        if (!per_cycle.exists(q[i].arrival_cycle)) per_cycle[q[i].arrival_cycle] = 0;
        per_cycle[q[i].arrival_cycle]++;
        for (int j = i + 1; j < q.size() && q[j].arrival_cycle - q[i].arrival_cycle <= 1; j++) begin
          bit write_read = q[i].is_write != q[j].is_write;
          if (q[i].port == q[j].port) begin
            if (q[j].arrival_cycle == q[i].arrival_cycle && write_read) one_port++;
          end else if (q[j].arrival_cycle == q[i].arrival_cycle) begin
            same_cycle++;
            if (write_read) same_write_read++;
          end else begin
            next_cycle++;
            if (write_read) next_write_read++;
          end
        end
      end
    end

    // cycles with more arrivals than one merge takes, and runs of them
    foreach (per_cycle[c]) begin
      if (per_cycle[c] < 2) continue;
      busy_cycles++;
      if (per_cycle[c] >= 3) crowded_cycles++;
      if (c == last_busy + 1) begin
        back_to_back++;
        run_length++;
      end else begin
        run_length = 1;
      end
      if (run_length > longest_run) longest_run = run_length;
      last_busy = c;
    end
    $display("%s: %0d arrivals over %0d lines, %0d answers, %0d poisoned", name, env.sb.arrivals,
             pool.size(), env.sb.answered, env.sb.poisoned);
    $display("%s: same line on two ports in one cycle %0d times (%0d a write and a read)", name,
             same_cycle, same_write_read);
    $display("%s: same line on two ports in consecutive cycles %0d times (%0d a write and a read)",
             name, next_cycle, next_write_read);
    $display("%s: write and read of one line on one port in one cycle %0d times", name, one_port);
    $display("%s: %0d cycles with two or more arrivals, %0d with three or more", name, busy_cycles,
             crowded_cycles);
    $display("%s: %0d of them right after another, longest run %0d cycles", name, back_to_back,
             longest_run);
    if (same_cycle < min_same_cycle)
      env.error($sformatf("%0d same-cycle meetings, at least %0d needed", same_cycle,
                          min_same_cycle));
    if (next_cycle < min_next_cycle)
      env.error($sformatf("%0d consecutive-cycle meetings, at least %0d needed", next_cycle,
                          min_next_cycle));
  endfunction

  task run();
    env.ddr.trace = 1'b1;
    env.setup_slot(slot_a, 1, 4, 128, 64);
    env.setup_slot(slot_b, 2, 4, 128, 64);
    for (int i = 0; i < pool_size; i++) begin
      smie_line_addr_t line = region(slot_a, i);
      env.preload(i % 2 == 0 ? slot_a : slot_b, line, smie_rand512());
      pool.push_back(line);
    end
    env.ddr.read_latency = 4;
    env.ddr.write_latency = 4;
    env.ddr.jitter = 4;
    back_pressure(100, 100);
    hook = new(env.model);
    env.sb.hook = hook;

    running = 1'b1;
    fork
      feed_port(0);
      feed_port(1);
      feed_port(2);
      feed_port(3);
    join_none

    // every cycle offered, then rounds of floods with the init job in the middle
    offering = 1'b1;
    env.cycles(steady_cycles);
    back_pressure(95, 90);
    in_rounds = 1'b1;
    fork
      run_rounds();
    join_none
    env.cycles(rounds * (flood_cycles + drain_cycles) / 3);
    race_init();
    while (in_rounds) env.cycles(1);
    running = 1'b0;
    finish();
    count_meetings();
  endtask
endclass

class smie_order_same_cycle_test extends smie_order_test;
  int slot = 7;
  int next_index;
  int write_first_seen;
  int read_first_seen;

  function new(string name);
    super.new(name);
  endfunction

  // the order the specification gives a write and a read of one line
  function bit write_first(smie_sb_txn w, smie_sb_txn r);
    if (w.arrival_cycle != r.arrival_cycle) return w.arrival_cycle < r.arrival_cycle;
    if (w.port != r.port) return w.port < r.port;
    return 1'b1;
  endfunction

  // a write and a read of a fresh line: AW from cycle due, AR from due + read_at and the W beat
  // held back about w_at cycles after due
  task pair(int write_port, int read_port, int read_at, int w_at, string what,
            output smie_sb_txn w, output smie_sb_txn r);
    smie_line_addr_t line = region(slot, next_index);
    bit [511:0] old_data = smie_rand512();
    smie_axi_item write_item, read_item;
    longint due = env.ctl.cycle + 12;
    bit [511:0] expected;
    next_index++;
    env.preload(slot, line, old_data);
    write_item = env.write(write_port, slot, line, 1);
    read_item = env.read(read_port, slot, line, 2);
    write_item.not_before = due;
    read_item.not_before = due + read_at;
    if (w_at > 0) write_item.w_gap = int'(due - env.ctl.cycle) + w_at;
    wait_answer(write_item, {what, ", write"});
    wait_answer(read_item, {what, ", read"});
    env.cycles(4);
    w = null;
    r = null;
    foreach (env.sb.line_arrivals[line][i]) begin
      if (env.sb.line_arrivals[line][i].is_write) w = env.sb.line_arrivals[line][i];
      else r = env.sb.line_arrivals[line][i];
    end
    if (w == null || r == null) begin
      env.error($sformatf("%s: the write or the read never arrived", what));
      return;
    end
    expected = write_first(w, r) ? write_item.data[0] : old_data;
    if (write_first(w, r)) write_first_seen++;
    else read_first_seen++;
    expect_okay(write_item, {what, ", write"});
    expect_okay(read_item, {what, ", read"});
    if (read_item.rdata != expected)
      env.error($sformatf(
                "%s: write on port %0d arrived at %0d (AW %0d), read on port %0d at %0d, read returned %s data",
                what,
                w.port,
                w.arrival_cycle,
                w.addr_cycle,
                r.port,
                r.arrival_cycle,
                read_item.rdata == old_data ? "the old" :
                (read_item.rdata == write_item.data[0] ? "the new" : "neither")
                ));
  endtask

  // a write and a read arriving in one cycle, with the read offset swept until they do
  task same_cycle(int write_port, int read_port);
    int offsets[4] = '{0, 1, -1, 2};
    string what = $sformatf("write on port %0d, read on port %0d, one cycle", write_port, read_port);
    foreach (offsets[i]) begin
      smie_sb_txn w, r;
      pair(write_port, read_port, offsets[i], 0, what, w, r);
      if (w != null && r != null && w.arrival_cycle == r.arrival_cycle) return;
    end
    env.error($sformatf("%s: never arrived in one cycle", what));
  endtask

  // the write's AW is taken before the read's AR and its W beat after it
  task data_after_read(int write_port, int read_port);
    int w_ats[3] = '{6, 7, 8};
    string what = $sformatf("write on port %0d with late W, read on port %0d", write_port,
                            read_port);
    foreach (w_ats[i]) begin
      smie_sb_txn w, r;
      pair(write_port, read_port, 2, w_ats[i], what, w, r);
      if (w != null && r != null && w.addr_cycle < r.arrival_cycle &&
          r.arrival_cycle < w.arrival_cycle)
        return;
    end
    env.error($sformatf("%s: the read's AR never fell between the write's AW and W", what));
  endtask

  // the write's AW is taken earlier and its W beat in the cycle of the read's AR
  task data_with_read(int write_port, int read_port);
    int read_ats[5] = '{5, 4, 6, 3, 7};
    string what = $sformatf("write on port %0d with W in the AR cycle of a read on port %0d",
                            write_port, read_port);
    foreach (read_ats[i]) begin
      smie_sb_txn w, r;
      pair(write_port, read_port, read_ats[i], 5, what, w, r);
      if (w != null && r != null && w.addr_cycle < r.arrival_cycle &&
          r.arrival_cycle == w.arrival_cycle)
        return;
    end
    env.error($sformatf("%s: the W beat never came in the cycle of the AR", what));
  endtask

  task run();
    env.setup_slot(slot, 1);
    env.ddr.read_latency  = 6;
    env.ddr.write_latency = 6;

    // two ports, both ways round
    for (int p = 0; p < 4; p++)
      for (int q = p + 1; q < 4; q++) begin
        same_cycle(p, q);
        same_cycle(q, p);
      end

    // one port
    for (int p = 0; p < 4; p++) same_cycle(p, p);

    // write data after the read's address
    for (int p = 0; p < 4; p++) data_after_read(p, p);
    data_after_read(0, 3);
    data_after_read(3, 0);
    data_after_read(1, 2);
    data_after_read(2, 1);

    // write data in the read's address cycle
    for (int p = 0; p < 4; p++) data_with_read(p, p);
    data_with_read(0, 3);
    data_with_read(3, 0);
    data_with_read(1, 2);
    data_with_read(2, 1);

    finish();
    $display("%s: %0d pairs with the write first, %0d with the read first", name, write_first_seen,
             read_first_seen);
  endtask
endclass
