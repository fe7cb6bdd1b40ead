// expectations of the soak traffic that the scoreboard alone does not give: bit flips attached to
// the write that stores them, key loads racing the traffic of their slot, and every outcome of a
// write kept while a reset may cut it short
class smie_soak_hook extends smie_sb_hook;
  smie_model                      model;
  smie_ddr_model                  ddr;
  smie_scoreboard                 sb;
  int                             flip_pct       = 6;
  bit                             keep_outcomes;
  bit                             key_fuzzy      [64];
  bit                             key_done       [64];
  smie_blk_t                      next_rk1       [64] [11];
  smie_blk_t                      next_rk2       [64] [11];
  bit                             fuzzy_lines    [64] [smie_line_addr_t];
  bit                             lines_of       [64] [smie_line_addr_t];
  int                             lands_expected [smie_line_addr_t];
  smie_ddr_flip                   line_flip      [smie_line_addr_t];
  int                             flips_injected;
  int                             fuzzy_answers;

  function new(smie_model reference_model, smie_ddr_model memory_model, smie_scoreboard board);
    model = reference_model;
    ddr   = memory_model;
    sb    = board;
  endfunction

  function void count_land(smie_line_addr_t line);
    if (!lands_expected.exists(line)) lands_expected[line] = 0;
    lands_expected[line]++;
  endfunction

  // the queues of another object are copied out and back, which the simulator needs
  function void add_outcome(smie_line_addr_t line, smie_mem_line_t outcome);
    smie_mem_line_t outcomes[$];
    if (sb.alts.exists(line)) outcomes = sb.alts[line];
    outcomes.push_back(outcome);
    sb.alts[line] = outcomes;
  endfunction

  function int landed(smie_line_addr_t line);
    return ddr.land_cycles.exists(line) ? ddr.land_cycles[line].size() : 0;
  endfunction

  // 1 to 4 bits of the line or its tag flip in the array as this write lands
  function void flip_on_land(smie_sb_txn t);
    smie_ddr_flip flip = new();
    smie_mem_line_t l = model.mem[t.line];
    int bits = $urandom_range(1, 4);
    flip.data = t.data;
    for (int i = 0; i < bits; i++)
    if ($urandom_range(1) != 0) flip.data_mask[$urandom_range(511)] = 1'b1;
    else flip.tag_mask[$urandom_range(63)] = 1'b1;
    l.data ^= flip.data_mask;
    l.tag ^= flip.tag_mask;
    model.mem[t.line] = l;
    t.new_line = l;
    begin
      smie_ddr_flip flips[$];
      if (ddr.land_flips.exists(t.line)) flips = ddr.land_flips[t.line];
      flips.push_back(flip);
      ddr.land_flips[t.line] = flips;
    end
    line_flip[t.line] = flip;
    flips_injected++;
  endfunction

  // the line as its last write left it, tagged under the slot's next key
  function smie_mem_line_t under_next_key(int slot, smie_line_addr_t line, smie_mem_line_t l);
    bit [511:0] clean = l.data;
    bit [ 63:0] tag_mask = '0;
    if (line_flip.exists(line)) begin
      clean ^= line_flip[line].data_mask;
      tag_mask = line_flip[line].tag_mask;
    end
    l.tag = smie_aes::line_tag(next_rk1[slot], next_rk2[slot], line, clean) ^ tag_mask;
    return l;
  endfunction

  // an operation of a slot whose key load is near may run under either key. Its data is exact,
  // because no partial write of the slot runs then, and only the tag check may go either way
  function void fuzz_key(smie_sb_txn t);
    bit either;
    if (t.exp == null || t.exp.refused || t.exp.poison_any || t.len != 0) return;
    if (t.is_write) begin
      if (key_done[t.slot]) begin
        if (fuzzy_lines[t.slot].exists(t.line)) fuzzy_lines[t.slot].delete(t.line);
      end else begin
        fuzzy_lines[t.slot][t.line] = 1'b1;
        if (keep_outcomes) add_outcome(t.line, under_next_key(t.slot, t.line, model.peek(t.line)));
      end
      return;
    end
    if (t.exp.fail_ok) return;
    either = key_done[t.slot] ? fuzzy_lines[t.slot].exists(t.line) : t.exp.resp == 2'b00;
    if (either) begin
      if (t.exp.fault == null) t.exp.fault = model.file_fault(t.slot, t.line, 0, KIND_READ);
      t.exp.fault.optional = 1'b1;
      t.exp.fault.any_syndrome = 1'b1;
      t.exp.resp = 2'b00;
      t.exp.poison = 1'b0;
      t.exp.fail_ok = 1'b1;
      fuzzy_answers++;
    end else if (!key_done[t.slot] && t.exp.fault != null) begin
      t.exp.fault.any_syndrome = 1'b1;
    end
  endfunction

  function void fuzz_key_open(int slot);
    for (int p = 0; p < 4; p++) begin
      foreach (sb.rd_pend[p][id])
      foreach (sb.rd_pend[p][id][i]) if (sb.rd_pend[p][id][i].slot == slot) fuzz_key(sb.rd_pend[p][id][i]);
      foreach (sb.wr_pend[p][id])
      foreach (sb.wr_pend[p][id][i]) if (sb.wr_pend[p][id][i].slot == slot) fuzz_key(sb.wr_pend[p][id][i]);
    end
  endfunction

  function void arrived(smie_sb_txn t);
    if (t.len != 0) return;
    lines_of[t.slot][t.line] = 1'b1;
    if (t.exp.refused) return;
    if (t.is_write && t.exp.resp == 2'b00 && line_flip.exists(t.line)) line_flip.delete(t.line);
    if (t.is_write && t.strb == '1 && t.exp.resp == 2'b00 && !t.exp.okay_ok && !t.exp.refuse_ok &&
        !key_fuzzy[t.slot] && !sb.slot_fuzzy[t.slot] && $urandom_range(99) < flip_pct)
      flip_on_land(t);
    if (key_fuzzy[t.slot]) fuzz_key(t);
    if (t.is_write && !t.exp.refuse_ok && (t.exp.resp == 2'b00 || t.exp.okay_ok)) count_land(t.line);
    if (keep_outcomes && t.is_write) begin
      add_outcome(t.line, t.old_line);
      add_outcome(t.line, model.peek(t.line));
    end
  endfunction

  function void reset_state();
    for (int s = 0; s < 64; s++) begin
      key_fuzzy[s] = 1'b0;
      key_done[s] = 1'b0;
      fuzzy_lines[s].delete();
    end
    // every line that has landed so far, also one that no write of the test has counted yet
    foreach (ddr.land_cycles[l]) lands_expected[l] = landed(l);
  endfunction
endclass

class smie_soak_test extends smie_maint_test;
  smie_soak_hook    hook;
  smie_search_model search;
  int               soak_cycles     = 24000;
  int               resets;
  bit               stopping;
  bit               winding;
  int               live;
  bit               slot_busy       [64];
  bit               paused          [64];
  bit               no_partial      [64];
  semaphore         page_lock       [8];
  int               stable_slots    [$]                    = '{1, 2, 3, 4};
  int               dynamic_slots   [$]                    = '{5, 6, 7, 8};
  int               shared_pool                            = 50;
  int               unbound_slot                           = 40;
  int               fresh_next      [64];
  int               fix_next        [64];
  int               area_next       [64];
  int               scrub_slot      [smie_line_addr_t];
  smie_ddr_op       scrub_pending   [$];
  int               trace_scan;
  bit               ready_seen;
  longint           ready_cycle;

  // what the run did
  int               key_loads;
  int               releases;
  int               rebinds;
  int               inits;
  int               init_lines;
  int               jobs;
  int               job_codes       [8];
  int               stale_races;
  int               pops;
  int               scrub_records;
  int               dn_errors;
  int               bursts;
  int               weights;
  int               resets_done;

  function new(string name, int reset_count = 0);
    super.new(name);
    resets = reset_count;
    max_cycles = 400000;
  endfunction

  task wait_random(int low, int high);
    int n = $urandom_range(low, high);
    for (int i = 0; i < n && !winding; i++) env.cycles(1);
  endtask

  task take_slot(int slot, output bit taken);
    taken = 1'b0;
    while (slot_busy[slot] && !stopping) env.cycles(1);
    if (stopping) return;
    slot_busy[slot] = 1'b1;
    taken = 1'b1;
  endtask

  function bit cut_short();
    return stopping || env.apb.aborted;
  endfunction

  // every request of the slot, from the master's queue to its answer
  function bit slot_open(int slot, bit partial_only = 1'b0);
    for (int p = 0; p < 4; p++) begin
      smie_axi_master a = env.agents[p];
      if (!partial_only) begin
        foreach (a.ar_q[i]) if (a.ar_q[i].slot == slot) return 1'b1;
        foreach (a.rd_out[id]) foreach (a.rd_out[id][i]) if (a.rd_out[id][i].slot == slot) return 1'b1;
      end
      foreach (a.aw_q[i])
      if (a.aw_q[i].slot == slot && (!partial_only || a.aw_q[i].strb != '1)) return 1'b1;
      foreach (a.w_q[i])
      if (a.w_q[i].slot == slot && (!partial_only || a.w_q[i].strb != '1)) return 1'b1;
      foreach (a.wr_out[id])
      foreach (a.wr_out[id][i])
      if (a.wr_out[id][i].slot == slot && (!partial_only || a.wr_out[id][i].strb != '1))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  task wait_slot_quiet(int slot, bit partial_only = 1'b0);
    longint start = env.ctl.cycle;
    while (slot_open(slot, partial_only) && !stopping && env.ctl.cycle - start < 30000)
      env.cycles(1);
    if (!stopping && slot_open(slot, partial_only))
      env.error($sformatf("requests of slot %0d still open after 30000 cycles", slot));
  endtask

  function bit usable(int slot);
    return env.model.usable(slot) && !paused[slot];
  endfunction

  // slots, keys and lines
  task setup();
    env.ddr.trace = 1'b1;
    hook = new(env.model, env.ddr, env.sb);
    env.sb.hook = hook;
    search = new(env.model);
    for (int p = 0; p < 8; p++) page_lock[p] = new(1);
    env.ddr.backing = env.model;
    env.ddr.read_latency = 50;
    env.ddr.write_latency = 40;
    env.ddr.jitter = 60;
    back_pressure(80, 85);
    foreach (stable_slots[i]) env.setup_slot(stable_slots[i], stable_slots[i], 1 + i, 24, 12);
    foreach (dynamic_slots[i]) env.setup_slot(dynamic_slots[i], 5 + i % 3, 2, 16, 8);
    foreach (stable_slots[i]) make_pool(stable_slots[i], 16);
    foreach (dynamic_slots[i]) make_pool(dynamic_slots[i], 16);
    for (int i = 0; i < 8; i++) begin
      smie_line_addr_t line = region(shared_pool, i);
      env.preload(1, line, smie_rand512());
      pools[shared_pool].push_back(line);
    end

    // damaged lines at the start
    for (int s = 1; s <= 8; s++) for (int k = 0; k < 3; k++) flip_some(pools[s][$urandom_range(15)]);

    // scrub lines of the stable slots, three of eight damaged
    foreach (stable_slots[i]) begin
      int s = stable_slots[i];
      for (int k = 0; k < 8; k++) begin
        smie_line_addr_t line = region(s, 12288 + k);
        env.preload(s, line, smie_rand512());
        scrub_slot[line] = s;
        if (k % 3 == 1) flip_some(line);
      end
    end
  endtask

  function void flip_some(smie_line_addr_t line);
    int data_bits[$];
    int tag_bits[$];
    int bits = $urandom_range(1, 4);
    for (int i = 0; i < bits; i++)
    if ($urandom_range(1) != 0) data_bits.push_back($urandom_range(511));
    else tag_bits.push_back($urandom_range(63));
    env.flip(line, data_bits, tag_bits);
  endfunction

  // the feeders
  function int pick_slot();
    int choices[$];
    if ($urandom_range(99) < 3) return unbound_slot;
    for (int s = 1; s <= 8; s++) if (!paused[s]) choices.push_back(s);
    if (choices.size() == 0) return unbound_slot;
    return choices[$urandom_range(choices.size()-1)];
  endfunction

  function smie_line_addr_t pick_soak_line(int slot);
    if ((slot == 1 || slot == 2) && $urandom_range(99) < 20) return pick_line(shared_pool);
    if (slot == unbound_slot) return region(unbound_slot, $urandom_range(7));
    return pick_line(slot);
  endfunction

  function bit [63:0] soak_strobe();
    int roll = $urandom_range(9);
    bit [63:0] strb = '0;
    if (roll == 0) return '0;
    if (roll == 1) begin
      strb[$urandom_range(63)] = 1'b1;
      return strb;
    end
    return random_strobe();
  endfunction

  // a downstream error on a line of its own, so that it meets no other request
  function void offer_error(int port, int slot, int id, int gap);
    smie_line_addr_t line = region(slot, 4096 + fresh_next[slot]);
    int kind = $urandom_range(2);
    fresh_next[slot]++;
    env.preload(slot, line, smie_rand512());
    if ($urandom_range(99) < 30) flip_some(line);
    dn_errors++;
    if (kind < 2) begin
      env.ddr.rd_error_lines[line] = 1;
      env.sb.dn_rd_error[line] = 1'b1;
      if (kind == 0) void'(env.read(port, slot, line, id, gap));
      else void'(env.write(port, slot, line, id, gap, soak_strobe()));
    end else begin
      env.ddr.wr_error_lines[line] = 1;
      env.sb.dn_wr_error[line] = 1'b1;
      void'(env.write(port, slot, line, id, gap));
      void'(env.read((port + 1) % 4, slot, line, id, gap + 4));
    end
  endfunction

  function void ignored_fields(smie_axi_item item);
    if ($urandom_range(99) >= 10) return;
    item.size = 3'($urandom_range(7));
    item.burst = 2'($urandom_range(2));
    item.addr[5:0] = 6'($urandom_range(63));
  endfunction

  function void offer(int port);
    int slot = pick_slot();
    int id = $urandom_range(7);
    int gap = $urandom_range(99) < 70 ? 0 : $urandom_range(1, 6);
    int roll = $urandom_range(999);
    smie_line_addr_t line = pick_soak_line(slot);
    smie_axi_item item;
    if (roll < 25) begin
      item = new();
      item.is_write = 1'($urandom_range(1));
      item.id = 8'(id);
      item.addr = {line, 6'b0};
      item.len = 8'($urandom_range(1, 3));
      item.slot = slot;
      item.gap = gap;
      env.agents[port].push(item);
      bursts++;
      return;
    end
    if (roll < 50 && usable(slot) && !no_partial[slot] && !hook.key_fuzzy[slot] &&
        !env.sb.slot_fuzzy[slot] && slot != unbound_slot) begin
      offer_error(port, slot, id, gap);
      return;
    end
    if (roll < 520) item = env.read(port, slot, line, id, gap);
    else if (roll < 880 || no_partial[slot]) item = env.write(port, slot, line, id, gap);
    else item = env.write(port, slot, line, id, gap, soak_strobe());
    ignored_fields(item);
  endfunction

  task feeder(int port);
    live++;
    while (!winding) begin
      while (!winding && env.agents[port].ar_q.size() + env.agents[port].aw_q.size() < 6)
        offer(port);
      env.cycles(1);
    end
    live--;
  endtask

  // commands, each under the lock of its page
  task key_load_on(int page, int slot, smie_blk_t k1, smie_blk_t k2, output int status);
    page_lock[page].get(1);
    env.apb.key_load(page, slot, k1, k2, status);
    page_lock[page].put(1);
  endtask

  function void expect_status(string what, int status, int expected);
    if (!cut_short() && status != expected)
      env.error($sformatf("%s: status %0d, expected %0d", what, status, expected));
  endfunction

  // the line of an init job or a write-back may or may not be written when a reset cuts it short
  function void keep_outcome(smie_line_addr_t line, smie_mem_line_t outcome);
    if (!hook.keep_outcomes) return;
    if (!env.sb.alts.exists(line)) hook.add_outcome(line, env.model.peek(line));
    hook.add_outcome(line, outcome);
  endfunction

  task init_job(int page, int slot, smie_line_addr_t base, int lines, output bit done_ok);
    int status;
    longint written, done;
    int expected = init_status(page, slot, base, lines);
    done_ok = 1'b0;
    if (expected == int'(STATUS_OK))
      for (int i = 0; i < lines; i++) keep_outcome(base + 34'(i), env.model.init_value(slot, base + 34'(i)));
    page_lock[page].get(1);
    env.apb.set_range_args(page, slot, {base, 6'b0}, 32'(lines));
    run_command(page, int'(CMD_INIT_RANGE), status, written, done);
    page_lock[page].put(1);
    if (cut_short()) return;
    expect_status($sformatf("init_range(slot %0d, %0d lines) on page %0d", slot, lines, page),
                  status, expected);
    if (status != int'(STATUS_OK) || expected != int'(STATUS_OK)) return;
    for (int i = 0; i < lines; i++) begin
      env.model.init_line(slot, base + 34'(i));
      hook.count_land(base + 34'(i));
    end
    check_job($sformatf("init_range of slot %0d", slot), base, lines, written, done);
    inits++;
    init_lines += lines;
    done_ok = 1'b1;
  endtask

  // lines of a drained slot whose writes may have been refused by a release now take what memory
  // holds, which must be one of their outcomes
  task settle_released(int slot);
    env.cycles(50);
    foreach (hook.lines_of[slot][line]) begin
      if (env.sb.alts.exists(line)) begin
        smie_mem_line_t d = env.ddr.peek(line);
        bit ok = 1'b0;
        foreach (env.sb.alts[line][k]) if (env.sb.alts[line][k] == d) ok = 1'b1;
        if (!ok) begin
          env.error($sformatf("line %0h of released slot %0d holds none of its outcomes", line, slot));
          env.sb.show_history(line);
        end
        env.model.mem[line] = d;
        env.sb.alts.delete(line);
      end
      hook.lands_expected[line] = hook.landed(line);
    end
  endtask

  // release, then a new domain and key
  task release_rebind(int slot);
    int status;
    int page;
    int domain;
    bit taken;
    bit ok;
    smie_blk_t k1 = random_key();
    smie_blk_t k2 = random_key();
    if (slot_busy[slot]) return;
    take_slot(slot, taken);
    if (!taken) return;
    if (env.model.slots[slot].bound) begin
      page = $urandom_range(1) != 0 ? 0 : env.model.slots[slot].domain;
      env.sb.fuzz_slot(slot);
      page_lock[page].get(1);
      env.apb.slot_release(page, slot, status);
      page_lock[page].put(1);
      if (cut_short()) begin
        slot_busy[slot] = 1'b0;
        return;
      end
      expect_status($sformatf("slot_release(%0d) on page %0d", slot, page), status,
                    int'(STATUS_OK));
      env.model.release_slot(slot);
      releases++;

      // the masters keep naming the free slot for a while
      wait_random(100, 600);
    end
    paused[slot] = 1'b1;
    wait_slot_quiet(slot);
    if (stopping) return;
    settle_released(slot);
    env.sb.unfuzz_slot(slot);

    domain = $urandom_range(1, 7);
    page_lock[0].get(1);
    env.apb.slot_bind(0, slot, domain, $urandom_range(1, 8), $urandom_range(2, 24),
                      $urandom_range(1, 12), status);
    page_lock[0].put(1);
    if (cut_short()) return;
    expect_status($sformatf("slot_bind(%0d, %0d)", slot, domain), status, int'(STATUS_OK));
    env.model.bind_slot(slot, domain, 1, 1, 1);
    key_load_on(domain, slot, k1, k2, status);
    if (cut_short()) return;
    expect_status($sformatf("key_load(%0d) on page %0d", slot, domain), status, int'(STATUS_OK));
    env.model.load_key(slot, k1, k2);
    rebinds++;

    // the old lines fail under the new key until written again, and half the time they are
    if ($urandom_range(1) != 0) begin
      init_job(domain, slot, region(slot, 0), 16, ok);
      if (cut_short()) return;
    end
    paused[slot] = 1'b0;
    slot_busy[slot] = 1'b0;
  endtask

  // a new key while the slot's reads and full writes run
  task key_load_op(int domain);
    int choices[$];
    int slot;
    int status;
    bit taken;
    smie_blk_t k1 = random_key();
    smie_blk_t k2 = random_key();
    longint start;
    foreach (dynamic_slots[i]) begin
      int s = dynamic_slots[i];
      if (env.model.slots[s].bound && env.model.slots[s].domain == domain && !slot_busy[s])
        choices.push_back(s);
    end
    if (choices.size() == 0) return;
    slot = choices[$urandom_range(choices.size()-1)];
    take_slot(slot, taken);
    if (!taken) return;
    if (!env.model.slots[slot].bound || env.model.slots[slot].domain != domain) begin
      slot_busy[slot] = 1'b0;
      return;
    end

    // no partial write of the slot in flight, so that every line's data is known
    no_partial[slot] = 1'b1;
    wait_slot_quiet(slot, 1'b1);
    if (stopping) return;
    smie_aes::expand(k1, hook.next_rk1[slot]);
    smie_aes::expand(k2, hook.next_rk2[slot]);
    hook.key_fuzzy[slot] = 1'b1;
    hook.fuzz_key_open(slot);
    key_load_on(domain, slot, k1, k2, status);
    if (cut_short()) return;
    expect_status($sformatf("key_load(%0d) on page %0d", slot, domain), status, int'(STATUS_OK));
    env.model.load_key(slot, k1, k2);
    hook.key_done[slot] = 1'b1;
    key_loads++;

    // drain, then each line written near the load holds its data under one of the two keys
    paused[slot] = 1'b1;
    wait_slot_quiet(slot);
    start = env.ctl.cycle;
    foreach (hook.fuzzy_lines[slot][line])
      while (hook.landed(line) < hook.lands_expected[line] && !stopping &&
             env.ctl.cycle - start < 20000)
        env.cycles(1);
    if (stopping) return;
    foreach (hook.fuzzy_lines[slot][line]) begin
      smie_mem_line_t d = env.ddr.peek(line);
      smie_mem_line_t m = env.model.peek(line);
      if (hook.landed(line) != hook.lands_expected[line] || d.data != m.data ||
          (d.tag != m.tag && d != hook.under_next_key(slot, line, m))) begin
        env.error($sformatf(
                  "line %0h written near the key load of slot %0d: %0d of %0d writes landed, %h/%h, model %h/%h",
                  line,
                  slot,
                  hook.landed(line),
                  hook.lands_expected[line],
                  d.data[63:0],
                  d.tag,
                  m.data[63:0],
                  m.tag
                  ));
        env.sb.show_history(line);
      end
      env.model.mem[line] = d;
    end
    hook.fuzzy_lines[slot].delete();
    hook.key_fuzzy[slot] = 1'b0;
    hook.key_done[slot] = 1'b0;
    paused[slot] = 1'b0;
    no_partial[slot] = 1'b0;
    slot_busy[slot] = 1'b0;
  endtask

  // a correction of a damaged line of its own, sometimes raced by a write or failed downstream
  task correct_op(int domain);
    int slot = domain;
    int max_weight = $urandom_range(1);
    int data_bits[$];
    int tag_bits[$];
    int status;
    int code;
    int reads_before;
    bit dn_error;
    bit racing;
    bit [31:0] value;
    smie_line_addr_t line;
    smie_search_expect e;
    smie_axi_item race_write;
    longint start;
    if (!env.has_search || domain > 4) begin
      // a slot of another domain, or a build without the search
      int expected = env.has_search ? int'(STATUS_NOT_OWNER) : int'(STATUS_UNSUPPORTED);
      int other = domain > 4 ? 1 : domain;
      page_lock[domain].get(1);
      env.apb.correct(domain, other, {region(other, 8192), 6'b0}, 1, status, code);
      page_lock[domain].put(1);
      expect_status($sformatf("correct on page %0d", domain), status, expected);
      return;
    end

    line = region(slot, 8192 + fix_next[slot]);
    fix_next[slot]++;
    for (int i = $urandom_range(2); i > 0; i--) data_bits.push_back($urandom_range(511));
    for (int i = $urandom_range(3 - data_bits.size()) % 3; i > 0; i--)
      tag_bits.push_back($urandom_range(63));
    data_bits.sort();
    foreach (data_bits[i]) if (i > 0 && data_bits[i] == data_bits[i-1]) data_bits[i] = data_bits[i] ^ 1;
    data_bits = data_bits.unique();
    tag_bits = tag_bits.unique();
    env.preload(slot, line, smie_rand512());
    env.flip(line, data_bits, tag_bits);
    dn_error = $urandom_range(99) < 10;
    racing = !dn_error && $urandom_range(99) < 15;
    if (dn_error) begin
      env.ddr.rd_error_lines[line] = 1;
      e = new();
      e.code = int'(CORRECT_NONE);
      search.raw_read_error(slot, line);
    end else begin
      e = search.predict(slot, line, max_weight, data_bits);
      if (e.code == int'(CORRECT_FIXED)) begin
        smie_mem_line_t fixed;
        fixed.data = e.raw.data ^ e.mask();
        fixed.tag  = env.model.tag_of(slot, line, fixed.data);
        keep_outcome(line, fixed);
      end
    end
    reads_before = env.ddr.ar_count.exists(line) ? env.ddr.ar_count[line] : 0;

    page_lock[domain].get(1);
    env.apb.write(domain, REG_ARG_SLOT, 32'(slot));
    env.apb.write(domain, REG_ARG_BASE_LO, {line[25:0], 6'b0});
    env.apb.write(domain, REG_ARG_BASE_HI, 32'(line[33:26]));
    env.apb.write(domain, REG_ARG_MAX_WEIGHT, 32'(max_weight));
    env.apb.command(domain, int'(CMD_CORRECT), status);
    page_lock[domain].put(1);
    if (cut_short()) return;
    expect_status($sformatf("correct on page %0d", domain), status, int'(STATUS_OK));
    if (status != int'(STATUS_OK)) return;

    // a write of the line once the raw read is granted
    if (racing) begin
      start = env.ctl.cycle;
      while ((env.ddr.ar_count.exists(line) ? env.ddr.ar_count[line] : 0) == reads_before &&
             !stopping && env.ctl.cycle - start < 5000)
        env.cycles(1);
      race_write = env.write($urandom_range(3), slot, line, $urandom_range(7));
    end

    start = env.ctl.cycle;
    do begin
      env.apb.read(domain, REG_CORRECT_RESULT, value);
      if (cut_short()) return;
      code = int'(value & CORRECT_RESULT_CODE_MASK);
    end while (code == int'(CORRECT_RUNNING) && env.ctl.cycle - start < 40000);
    jobs++;
    job_codes[code]++;
    if (racing && code == int'(CORRECT_STALE)) begin
      stale_races++;
      e.code = code;
      e.bits.delete();
    end
    if (value != e.result_word())
      env.error($sformatf(
                "correct of line %0h on page %0d: CORRECT_RESULT %h, expected %h (%s)%s",
                line,
                domain,
                value,
                e.result_word(),
                e.show(),
                racing ? ", raced by a write" : ""
                ));
    for (int k = 0; k < 3; k++) begin
      env.apb.read(domain, REG_CORRECT_FLIP_0 + 12'(4 * k), value);
      if (cut_short()) return;
      if (value != e.flip_word(k))
        env.error($sformatf("correct of line %0h: CORRECT_FLIP_%0d %h, expected %h", line, k, value,
                            e.flip_word(k)));
    end

    // the raced write comes last in the line's order whatever the result
    if (racing) begin
      start = env.ctl.cycle;
      while (!race_write.resp_done && !stopping && env.ctl.cycle - start < 20000) env.cycles(1);
    end else if (code == int'(CORRECT_FIXED) && e.code == code) begin
      search.apply(slot, line, e);
    end
    if (!stopping) void'(env.read($urandom_range(3), slot, line, $urandom_range(7)));
  endtask

  task init_op(int domain);
    int owned[$];
    int slot;
    bit taken;
    bit ok;
    int lines = $urandom_range(1, 48);
    for (int s = 1; s <= 8; s++)
      if (env.model.slots[s].bound && env.model.slots[s].domain == domain && !slot_busy[s])
        owned.push_back(s);

    // refused jobs write nothing
    if (owned.size() == 0 || $urandom_range(99) < 10) begin
      int other = $urandom_range(1, 8);
      int count = $urandom_range(1) != 0 ? 0 : 4;
      if (slot_busy[other]) return;
      take_slot(other, taken);
      if (!taken) return;
      if (!owns(domain, other) || count == 0)
        init_job(domain, other, region(other, 900000), count, ok);
      slot_busy[other] = 1'b0;
      return;
    end
    slot = owned[$urandom_range(owned.size()-1)];
    take_slot(slot, taken);
    if (!taken) return;
    if (!env.model.slots[slot].bound || env.model.slots[slot].domain != domain) begin
      slot_busy[slot] = 1'b0;
      return;
    end
    init_job(domain, slot, region(slot, 16384 + 64 * area_next[slot]), lines, ok);
    if (cut_short()) return;
    if (ok) begin
      for (int i = 0; i < lines; i++) pools[slot].push_back(region(slot, 16384 + 64 * area_next[slot] + i));
      while (pools[slot].size() > 24) pools[slot].delete($urandom_range(pools[slot].size()-1));
    end
    area_next[slot]++;
    slot_busy[slot] = 1'b0;
  endtask

  task scrub_op(int domain);
    int status;
    longint written, done;
    int slot = domain;
    int lines;
    int expected;
    smie_line_addr_t base = region(slot, 12288);
    if (domain > 4) return;
    case ($urandom_range(9))
      0: lines = 0;
      1, 2: lines = $urandom_range(1, 7);
      default: lines = 8;
    endcase
    if ($urandom_range(99) < 30) begin
      smie_line_addr_t line = base + 34'($urandom_range(7));
      if (!env.ddr.rd_error_lines.exists(line)) env.ddr.rd_error_lines[line] = 1;
    end
    expected = scrub_status(domain, slot, base, lines);
    page_lock[domain].get(1);
    env.apb.set_range_args(domain, slot, {base, 6'b0}, 32'(lines));
    run_command(domain, int'(CMD_SCRUB_REGION), status, written, done);
    page_lock[domain].put(1);
    if (cut_short()) return;
    expect_status($sformatf("scrub_region(slot %0d, %0d lines)", slot, lines), status, expected);
  endtask

  // each scrub read that has returned is checked against the line the memory gave it
  function void account_scrub();
    while (trace_scan < env.ddr.rd_trace.size()) begin
      smie_ddr_op op = env.ddr.rd_trace[trace_scan];
      trace_scan++;
      if (scrub_slot.exists(op.line)) scrub_pending.push_back(op);
    end
    for (int i = scrub_pending.size() - 1; i >= 0; i--) begin
      smie_ddr_op op = scrub_pending[i];
      smie_mem_line_t seen;
      if (op.done_cycle < 0) continue;
      seen.data = op.data;
      seen.tag  = op.tag;
      if (env.model.scrub(scrub_slot[op.line], op.line, seen, op.error) != null) scrub_records++;
      scrub_pending.delete(i);
    end
  endfunction

  task pop_some(int domain);
    for (int k = 0; k < 8; k++) begin
      int status, slot, syndrome, kind;
      bit valid;
      smie_line_addr_t line;
      smie_fault_rec found;
      page_lock[domain].get(1);
      env.apb.fault_pop(domain, status, valid, line, slot, syndrome, kind);
      page_lock[domain].put(1);
      if (cut_short()) return;
      expect_status($sformatf("fault_pop on page %0d", domain), status, int'(STATUS_OK));
      if (!valid) return;
      account_scrub();
      pops++;
      if (!env.model.pop_match(domain, line, slot, syndrome, kind, found)) begin
        env.error($sformatf(
                  "domain %0d: unexpected record line %0h slot %0d syndrome %0d kind %0d",
                  domain,
                  line,
                  slot,
                  syndrome,
                  kind
                  ));
        env.sb.show_history(line);
      end
    end
  endtask

  task domain_firmware(int domain);
    live++;
    if (domain <= 4) scrub_op(domain);
    while (!winding) begin
      int roll = $urandom_range(99);
      wait_random(200, 900);
      if (winding) break;
      if (roll < 35) pop_some(domain);
      else if (roll < 55) key_load_op(domain);
      else if (roll < 72) correct_op(domain);
      else if (roll < 87) init_op(domain);
      else scrub_op(domain);
    end
    live--;
  endtask

  task host_firmware();
    live++;
    if (env.has_scrub) begin
      env.apb.write(0, REG_SCRUB_INTERVAL, 32'($urandom_range(20, 80)));
      env.apb.write(0, REG_SCRUB_CTRL, 32'd1);
    end
    while (!winding) begin
      int roll = $urandom_range(99);
      int status;
      wait_random(300, 1200);
      if (winding) break;
      if (roll < 30) begin
        release_rebind(dynamic_slots[$urandom_range(dynamic_slots.size()-1)]);
      end else if (roll < 45) begin
        // new weight and caps of a bound slot, same domain
        int slot = $urandom_range(1, 8);
        int weight = $urandom_range(1, 16);
        bit taken;
        if (slot_busy[slot]) continue;
        take_slot(slot, taken);
        if (!taken) break;
        if (env.model.slots[slot].bound) begin
          page_lock[0].get(1);
          env.apb.slot_bind(0, slot, env.model.slots[slot].domain, weight, $urandom_range(1, 32),
                            $urandom_range(1, 16), status);
          page_lock[0].put(1);
          expect_status($sformatf("slot_bind(%0d) of its own domain", slot), status,
                        int'(STATUS_OK));
        end
        slot_busy[slot] = 1'b0;
      end else if (roll < 65) begin
        int port = $urandom_range(4);
        int weight = $urandom_range(1, 8);
        page_lock[0].get(1);
        env.apb.port_weight(port, weight, status);
        page_lock[0].put(1);
        expect_status($sformatf("port_weight(%0d, %0d)", port, weight), status, int'(STATUS_OK));
        weights++;
      end else if (roll < 80) begin
        if (env.has_scrub) begin
          env.apb.write(0, REG_SCRUB_INTERVAL, 32'($urandom_range(16, 150)));
          env.apb.write(0, REG_SCRUB_CTRL, 32'($urandom_range(99) < 80));
        end
      end else begin
        for (int p = 0; p < 4; p++) begin
          env.agents[p].rready_pct = $urandom_range(40, 100);
          env.agents[p].bready_pct = $urandom_range(40, 100);
        end
        env.ddr.arready_pct = $urandom_range(60, 100);
        env.ddr.awready_pct = $urandom_range(60, 100);
        env.ddr.wready_pct  = $urandom_range(60, 100);
        env.ddr.read_latency = $urandom_range(20, 150);
        env.ddr.write_latency = $urandom_range(20, 150);
        env.ddr.jitter = $urandom_range(100);
      end
    end
    live--;
  endtask

  // rules of the ports that no single answer shows
  task monitor();
    smie_line_addr_t rd_line[int];
    smie_line_addr_t wr_line[int];
    int w_owed[4][$];
    bit bready_reported;
    forever begin
      bit active = 1'b0;
      @(negedge env.ctl.clk);
      for (int p = 0; p < 4; p++)
      if (env.up_vif[p].arready === 1'b1 || env.up_vif[p].awready === 1'b1 ||
          env.up_vif[p].wready === 1'b1)
        active = 1'b1;
      if (env.ctl.rst_n !== 1'b1) begin
        if (active) env.error("a port is ready while rst_n is low");
        rd_line.delete();
        wr_line.delete();
        for (int p = 0; p < 4; p++) w_owed[p].delete();
        ready_seen = 1'b0;
        continue;
      end
      if (active && !ready_seen) begin
        ready_seen  = 1'b1;
        ready_cycle = env.ctl.cycle;
      end
      if (active && env.ddr.vif.bready !== 1'b1 && !bready_reported) begin
        env.error("m_axi_bready is low");
        bready_reported = 1'b1;
      end

      // downstream, completions of the cycle before its new transfers
      if (env.ddr.vif.rvalid === 1'b1 && env.ddr.vif.rready === 1'b1)
        rd_line.delete(int'(env.ddr.vif.rid));
      if (env.ddr.vif.bvalid === 1'b1 && env.ddr.vif.bready === 1'b1)
        wr_line.delete(int'(env.ddr.vif.bid));
      if (env.ddr.vif.arvalid === 1'b1 && env.ddr.vif.arready === 1'b1)
        check_issue("read", int'(env.ddr.vif.arid), env.ddr.vif.araddr[39:6], rd_line, wr_line);
      if (env.ddr.vif.awvalid === 1'b1 && env.ddr.vif.awready === 1'b1)
        check_issue("write", int'(env.ddr.vif.awid), env.ddr.vif.awaddr[39:6], wr_line, rd_line);

      // upstream W beats only for accepted AWs, an AW of the same cycle first
      for (int p = 0; p < 4; p++) begin
        if (env.up_vif[p].awvalid === 1'b1 && env.up_vif[p].awready === 1'b1)
          w_owed[p].push_back(int'(env.up_vif[p].awlen) + 1);
        if (env.up_vif[p].wvalid === 1'b1 && env.up_vif[p].wready === 1'b1) begin
          if (w_owed[p].size() == 0) begin
            env.error($sformatf("port %0d: W beat accepted before its AW", p));
          end else begin
            w_owed[p][0]--;
            if (w_owed[p][0] == 0) void'(w_owed[p].pop_front());
          end
        end
      end
    end
  endtask

  function void check_issue(string what, int id, smie_line_addr_t line, ref smie_line_addr_t same[int],
                            ref smie_line_addr_t other[int]);
    if (same.exists(id) || other.exists(id))
      env.error($sformatf("downstream %s with id %0d, which is still outstanding", what, id));
    foreach (same[k])
      if (same[k] == line)
        env.error($sformatf("downstream %s of line %0h, which is still outstanding", what, line));
    foreach (other[k])
      if (other[k] == line)
        env.error($sformatf("downstream %s of line %0h, which is still outstanding", what, line));
    same[id] = line;
  endfunction

  task start_epoch();
    stopping = 1'b0;
    winding = 1'b0;
    fork
      feeder(0);
      feeder(1);
      feeder(2);
      feeder(3);
      host_firmware();
      domain_firmware(1);
      domain_firmware(2);
      domain_firmware(3);
      domain_firmware(4);
      domain_firmware(5);
      domain_firmware(6);
      domain_firmware(7);
    join_none
    env.cycles(1);
  endtask

  task wait_live(string what);
    longint start = env.ctl.cycle;
    while (live > 0 && env.ctl.cycle - start < 60000) env.cycles(1);
    if (live > 0) env.error($sformatf("%0d soak processes still running after %s", live, what));
  endtask

  // reset at a random point of the traffic, the model restarted and the slots set up again
  task soak_reset();
    smie_axi_item first[$];
    int domain[64];
    smie_blk_t k1[64];
    smie_blk_t k2[64];
    longint released;
    bit [31:0] value;
    stopping = 1'b1;
    winding  = 1'b1;
    $display("%s: reset at cycle %0d with %0d requests open, %0d reads and %0d writes downstream",
             name, env.ctl.cycle, env.sb.open_count, env.ddr.rd_inflight, env.ddr.wr_inflight);
    @(posedge env.ctl.clk);
    #1;
    env.ctl.rst_n = 1'b0;
    wait_live("the reset");
    @(negedge env.ctl.clk);
    for (int s = 1; s <= 8; s++) begin
      domain[s] = env.model.slots[s].bound ? env.model.slots[s].domain : $urandom_range(1, 7);
      k1[s] = env.model.slots[s].key_valid ? env.model.slots[s].k1 : random_key();
      k2[s] = env.model.slots[s].key_valid ? env.model.slots[s].k2 : random_key();
    end
    env.sb.reset_flush();
    env.model.reset_state();
    hook.reset_state();
    for (int s = 0; s < 64; s++) begin
      slot_busy[s]  = 1'b0;
      paused[s]     = 1'b0;
      no_partial[s] = 1'b0;
      env.sb.slot_fuzzy[s] = 1'b0;
    end
    for (int p = 0; p < 8; p++) page_lock[p] = new(1);
    known_base.delete();
    known_lines.delete();
    known_slot.delete();
    scrub_pending.delete();
    trace_scan = env.ddr.rd_trace.size();
    env.ddr.land_flips.delete();
    env.ddr.rd_error_lines.delete();
    env.ddr.wr_error_lines.delete();
    env.sb.dn_rd_error.delete();
    env.sb.dn_wr_error.delete();
    env.cycles($urandom_range(2, 20));
    #1;
    env.ctl.rst_n = 1'b1;
    released = env.ctl.cycle;
    resets_done++;

    // a request of every port offered in zeroization is taken in the first ready cycle
    env.cycles(1);
    for (int p = 0; p < 4; p++) begin
      env.agents[p].first_ar_hs = -1;
      first.push_back(env.read(p, unbound_slot, region(unbound_slot, p), p));
    end
    env.apb.aborted = 1'b0;
    env.apb.read(0, REG_ID, value);
    if (value != ID_VALUE) env.error($sformatf("ID %h after the reset", value));
    foreach (first[i]) wait_answer(first[i], "a read offered in zeroization");
    if (!ready_seen) env.error("no port ready after the reset");
    for (int p = 0; p < 4; p++) begin
      if (env.agents[p].first_ar_hs != ready_cycle)
        env.error($sformatf("port %0d: first AR after the reset at +%0d, ready from +%0d", p,
                            env.agents[p].first_ar_hs - released, ready_cycle - released));
      expect_refused(first[p], "read offered in zeroization");
    end

    // the same keys again, so that lines written before keep passing
    for (int s = 1; s <= 8; s++) begin
      env.bind_slot(s, domain[s], 4, 24, 12);
      env.load_key(s, k1[s], k2[s]);
    end
  endtask

  task run();
    setup();
    fork
      monitor();
    join_none
    for (int epoch = 0; epoch <= resets; epoch++) begin
      hook.keep_outcomes = epoch < resets;
      start_epoch();
      if (epoch < resets) begin
        env.cycles($urandom_range(soak_cycles / (resets + 1) / 2, soak_cycles / (resets + 1)));
        soak_reset();
      end else begin
        env.cycles(soak_cycles / (resets + 1));
        winding = 1'b1;
        wait_live("the end of the traffic");
      end
    end
    finish_soak();
  endtask

  task finish_soak();
    longint start;
    if (env.has_scrub) env.apb.write(0, REG_SCRUB_CTRL, 32'd0);
    env.cycles(50);
    start = env.ctl.cycle;
    while (env.ddr.rd_inflight != 0 && env.ctl.cycle - start < 5000) env.cycles(1);
    env.wait_idle();
    account_scrub();
    env.sb.check_closed();
    env.sb.check_memory();
    env.drain_faults();
    $display("%s: %0d cycles, %0d answers, %0d refused, %0d poisoned, %0d bursts, %0d downstream errors",
             name, env.ctl.cycle, env.sb.answered, env.sb.refusals, env.sb.poisoned, bursts,
             dn_errors);
    $display("%s: %0d flips on landing writes, %0d key loads (%0d answers under either key), %0d releases, %0d rebinds",
             name, hook.flips_injected, key_loads, hook.fuzzy_answers, releases, rebinds);
    $display("%s: %0d init jobs of %0d lines, %0d scrub records, %0d records popped, %0d weight changes",
             name, inits, init_lines, scrub_records, pops, weights);
    $display("%s: %0d correction jobs, %0d fixed, %0d none, %0d stale (%0d raced), %0d resets",
             name, jobs, job_codes[int'(CORRECT_FIXED)], job_codes[int'(CORRECT_NONE)],
             job_codes[int'(CORRECT_STALE)],
             stale_races, resets_done);

    // a soak that missed a feature has not tested it
    if (hook.flips_injected == 0 || key_loads == 0 || releases == 0 || inits == 0 || bursts == 0 ||
        dn_errors == 0 || pops == 0)
      env.error("the soak did not exercise every feature");
    if (env.has_search && jobs == 0) env.error("no correction job ran");
    if (env.has_scrub && scrub_records == 0) env.error("no scrub record was filed");
    if (resets_done != resets) env.error($sformatf("%0d of %0d resets done", resets_done, resets));
  endtask
endclass

class smie_dn_exact_test extends smie_order_test;
  smie_fault_rec wanted[$];

  function new(string name);
    super.new(name);
  endfunction

  function void want(smie_line_addr_t line, int syndrome, smie_kind_e kind);
    smie_fault_rec r = new();
    r.line = line;
    r.slot = 1;
    r.syndrome = syndrome;
    r.kind = kind;
    wanted.push_back(r);
  endfunction

  function int syndrome_of(smie_line_addr_t line);
    smie_mem_line_t l = env.model.peek(line);
    return $countones(env.model.tag_of(1, line, l.data) ^ l.tag);
  endfunction

  function void read_error(smie_line_addr_t line);
    env.ddr.rd_error_lines[line] = 1;
    env.sb.dn_rd_error[line] = 1'b1;
  endfunction

  function int writes_of(smie_line_addr_t line);
    return env.ddr.aw_count.exists(line) ? env.ddr.aw_count[line] : 0;
  endfunction

  function int reads_of(smie_line_addr_t line);
    return env.ddr.ar_count.exists(line) ? env.ddr.ar_count[line] : 0;
  endfunction

  task run();
    smie_line_addr_t intact_read, tag_read, intact_partial, bad_partial, bresp_partial;
    smie_line_addr_t zero_strobe, zero_bad;
    smie_mem_line_t original[smie_line_addr_t];
    smie_axi_item items[$];
    smie_axi_item again[$];
    int popped = 0;
    env.setup_slot(1, 2);
    make_pool(1, 16);
    intact_read = pools[1][0];
    tag_read = pools[1][1];
    intact_partial = pools[1][2];
    bad_partial = pools[1][3];
    bresp_partial = pools[1][4];
    zero_strobe = pools[1][5];
    zero_bad = pools[1][6];
    env.flip(tag_read, '{}, '{3, 17, 40});
    env.flip(bad_partial, '{5, 300}, '{});
    env.flip(zero_bad, '{77}, '{});
    foreach (pools[1][i]) original[pools[1][i]] = env.model.peek(pools[1][i]);

    // RRESP errors on reads and on the reads of partial writes, BRESP on a merged line
    read_error(intact_read);
    read_error(tag_read);
    read_error(intact_partial);
    read_error(bad_partial);
    env.ddr.wr_error_lines[bresp_partial] = 1;
    env.sb.dn_wr_error[bresp_partial] = 1'b1;
    want(intact_read, 0, KIND_DN_READ);
    want(tag_read, 3, KIND_DN_READ);
    want(intact_partial, 0, KIND_DN_READ);
    want(bad_partial, syndrome_of(bad_partial), KIND_DN_READ);
    want(bresp_partial, 0, KIND_DN_WRITE);
    want(zero_bad, syndrome_of(zero_bad), KIND_PWRITE);
    items.push_back(env.read(0, 1, intact_read, 1));
    items.push_back(env.read(1, 1, tag_read, 1));
    items.push_back(env.write(2, 1, intact_partial, 1, 0, 64'h0000_0000_0000_00ff));
    items.push_back(env.write(3, 1, bad_partial, 1, 0, 64'hff00_0000_0000_0000));
    items.push_back(env.write(0, 1, bresp_partial, 2, 0, 64'h0000_ffff_0000_0000));
    items.push_back(env.write(1, 1, zero_strobe, 2, 0, '0));
    items.push_back(env.write(2, 1, zero_bad, 2, 0, '0));
    env.wait_idle();

    if (items[0].resp != 2'b10 || items[0].poison || items[0].rdata != original[intact_read].data)
      env.error($sformatf("RRESP error on an intact line: resp %0d poison %0d, data %s",
                          items[0].resp, items[0].poison,
                          items[0].rdata == original[intact_read].data ? "as read" : "differs"));
    if (items[1].resp != 2'b10 || !items[1].poison || items[1].rdata != original[tag_read].data)
      env.error($sformatf("RRESP error on a line with a bad tag: resp %0d poison %0d, data %s",
                          items[1].resp, items[1].poison,
                          items[1].rdata == original[tag_read].data ? "as read" : "differs"));
    if (items[2].resp != 2'b10) env.error("partial write with an RRESP error not answered SLVERR");
    if (items[3].resp != 2'b10) env.error("partial write of a damaged line with an RRESP error not answered SLVERR");
    if (items[4].resp != 2'b00) env.error("partial write with a BRESP error not answered OKAY");
    if (items[5].resp != 2'b00) env.error("partial write without strobes not answered OKAY");
    if (items[6].resp != 2'b10) env.error("partial write without strobes of a damaged line not answered SLVERR");
    if (writes_of(intact_partial) != 0 || writes_of(bad_partial) != 0 || writes_of(zero_bad) != 0)
      env.error("a partial write whose old line was not verified reached the memory");
    if (writes_of(bresp_partial) != 1 || reads_of(bresp_partial) != 1)
      env.error("the partial write with a BRESP error did not read and write its line once");

    // a partial write without strobes reads, verifies and writes the same line back
    if (reads_of(zero_strobe) != 1 || writes_of(zero_strobe) != 1)
      env.error($sformatf("partial write without strobes: %0d reads and %0d writes of the line",
                          reads_of(zero_strobe), writes_of(zero_strobe)));
    else if (env.ddr.peek(zero_strobe) != original[zero_strobe])
      env.error("partial write without strobes changed the line or its tag");

    // the records, exactly
    forever begin
      int status, slot, syndrome, kind;
      bit valid;
      smie_line_addr_t line;
      bit found = 1'b0;
      env.apb.fault_pop(2, status, valid, line, slot, syndrome, kind);
      if (!valid) break;
      popped++;
      foreach (wanted[i]) begin
        if (wanted[i].is_match(line, slot, syndrome, kind)) begin
          wanted.delete(i);
          found = 1'b1;
          break;
        end
      end
      if (!found)
        env.error($sformatf("unexpected record line %0h slot %0d syndrome %0d kind %0d", line, slot,
                            syndrome, kind));
      if (popped > 16) break;
    end
    foreach (wanted[i]) env.error($sformatf("record missing: %s", wanted[i].show()));
    env.model.faults[2].delete();
    env.model.queued[2] = 0;

    // the lines stay as they were, the one without strobes included
    foreach (pools[1][i]) again.push_back(env.read(i % 4, 1, pools[1][i], 3));
    finish();
    foreach (again[i])
      if (again[i].rdata != original[pools[1][i]].data)
        env.error($sformatf("line %0h changed", pools[1][i]));
  endtask
endclass

class smie_burst_wire_test extends smie_top_test;
  typedef struct {
    bit [7:0] id;
    bit [1:0] resp;
    bit       last;
    bit       user;
    bit       zero;
  } beat_t;
  beat_t beats[4][$];
  bit    wlast_anywhere;

  function new(string name, bit any_wlast = 1'b0);
    super.new(name);
    wlast_anywhere = any_wlast;
  endfunction

  task record();
    forever begin
      @(negedge env.ctl.clk);
      for (int p = 0; p < 4; p++) begin
        if (env.up_vif[p].rvalid === 1'b1 && env.up_vif[p].rready === 1'b1) begin
          beat_t b;
          b.id = env.up_vif[p].rid;
          b.resp = env.up_vif[p].rresp;
          b.last = env.up_vif[p].rlast;
          b.user = env.up_vif[p].ruser;
          b.zero = env.up_vif[p].rdata == '0;
          beats[p].push_back(b);
        end
      end
    end
  endtask

  function smie_axi_item burst(int port, bit is_write, int id, smie_line_addr_t line, int len,
                               int wlast_beat = -1);
    smie_axi_item item = new();
    item.is_write = is_write;
    item.id = 8'(id);
    item.addr = {line, 6'b0};
    item.len = 8'(len);
    item.slot = 1;
    item.wlast_beat = wlast_beat;
    env.agents[port].push(item);
    return item;
  endfunction

  task run();
    int lens[4][$];
    smie_axi_item odd[$];
    smie_line_addr_t top = '1;
    env.setup_slot(1, 1);
    make_pool(1, 32);
    env.sb.wlast_free = wlast_anywhere;
    back_pressure(60, 80);
    fork
      record();
    join_none

    // read bursts between single reads of the same and of other ids
    for (int p = 0; p < 4; p++) begin
      void'(env.read(p, 1, pools[1][8*p], 5));
      void'(burst(p, 1'b0, 5, region(1, 100 + p), 1 + p));
      void'(env.read(p, 1, pools[1][8*p+1], 6));
      void'(burst(p, 1'b0, 6, region(1, 110 + p), 2));
      void'(env.read(p, 1, pools[1][8*p+2], 5));
      void'(env.read(p, 1, pools[1][8*p+3], 7));
      lens[p].push_back(2 + p);
      lens[p].push_back(3);
    end

    // write bursts, with WLAST anywhere when asked, then writes and reads with the fields the
    // engine ignores
    for (int p = 0; p < 4; p++) begin
      smie_axi_item item;
      void'(burst(p, 1'b1, 1, region(1, 120 + p), 2, wlast_anywhere ? 9 : -1));
      void'(burst(p, 1'b1, 1, region(1, 130 + p), 3, wlast_anywhere ? 0 : -1));
      item = env.write(p, 1, pools[1][8*p+4], 1);
      if (wlast_anywhere) item.wlast_beat = 5;
      item.size = 3'(p);
      item.burst = 2'(p % 3);
      item.addr[5:0] = 6'h3f;
      odd.push_back(item);
      item = env.read(p, 1, pools[1][8*p+4], 2, 8);
      item.size = 3'(7 - p);
      item.burst = 2'((p + 1) % 3);
      item.addr[5:0] = 6'(17 * p + 1);
      odd.push_back(item);
      void'(env.write(p, 1, pools[1][8*p+5], 1, 0, random_strobe()));
    end

    // the first and the last line of the address space
    void'(env.write(0, 1, top, 3));
    void'(env.write(1, 1, '0, 3));
    void'(env.read(2, 1, top, 3, 30));
    void'(env.read(3, 1, '0, 3, 30));
    finish();

    foreach (odd[i])
      if (odd[i].resp != 2'b00)
        env.error($sformatf("request %0d with ignored fields answered %0d", i, odd[i].resp));
    for (int l = 100; l < 140; l++)
      if (env.ddr.touched.exists(region(1, l)))
        env.error($sformatf("burst line %0h reached the memory", region(1, l)));

    // the beats of a read burst follow one another with nothing of the port between them
    for (int p = 0; p < 4; p++) begin
      int i = 0;
      int seen[$];
      while (i < beats[p].size()) begin
        if (beats[p][i].last) begin
          i++;
          continue;
        end
        begin
          int n = 0;
          bit [7:0] id = beats[p][i].id;
          while (i < beats[p].size()) begin
            beat_t b = beats[p][i];
            n++;
            i++;
            if (b.id != id || b.resp != 2'b10 || b.user || !b.zero)
              env.error($sformatf(
                        "port %0d: beat %0d of a read burst has id %0d resp %0d ruser %0d%s",
                        p, n, b.id, b.resp, b.user, b.zero ? "" : " and data"));
            if (b.last) break;
          end
          seen.push_back(n);
        end
      end
      seen.sort();
      lens[p].sort();
      if (seen != lens[p])
        env.error($sformatf("port %0d: read bursts of %p beats, expected %p", p, seen, lens[p]));
    end
  endtask
endclass

class smie_cap_hold_test extends smie_maint_test;
  int read_cap;
  int write_cap;
  bit stop_watch;

  function new(string name);
    super.new(name);
  endfunction

  function int reads_granted(smie_axi_item items[$]);
    int n = 0;
    foreach (items[i]) if (env.ddr.ar_count.exists(items[i].line())) n++;
    return n;
  endfunction

  function int writes_granted(smie_axi_item items[$]);
    int n = 0;
    foreach (items[i]) if (env.ddr.aw_count.exists(items[i].line())) n++;
    return n;
  endfunction

  function longint ar_cycle(smie_line_addr_t line);
    foreach (env.ddr.rd_trace[i]) if (env.ddr.rd_trace[i].line == line) return env.ddr.rd_trace[i].start_cycle;
    return -1;
  endfunction

  function longint aw_cycle(smie_line_addr_t line);
    foreach (env.ddr.wr_trace[i]) if (env.ddr.wr_trace[i].line == line) return env.ddr.wr_trace[i].start_cycle;
    return -1;
  endfunction

  // the answered requests and those granted but not answered, each cycle
  task watch(smie_axi_item items[$], bit is_write);
    while (!stop_watch) begin
      int open = 0;
      int cap = is_write ? write_cap : read_cap;
      @(negedge env.ctl.clk);
      foreach (items[i]) begin
        bit granted = is_write ? env.ddr.aw_count.exists(items[i].line()) :
            env.ddr.ar_count.exists(items[i].line());
        if (granted && !items[i].resp_done) open++;
      end
      if (open > cap)
        env.error($sformatf("%0d %s granted and not answered, cap %0d", open,
                            is_write ? "writes" : "reads", cap));
    end
  endtask

  task run();
    smie_axi_item reads[$];
    smie_axi_item late[$];
    smie_axi_item writes[$];
    smie_axi_item held[$];
    longint done, written;
    read_cap = 2;
    write_cap = 1;
    env.ddr.trace = 1'b1;
    env.ddr.read_latency = 30;
    env.ddr.write_latency = 30;
    env.setup_slot(3, 1, 4, 2, 1);
    make_pool(3, 32);

    // reads held by their master: two granted under a cap of 2
    env.agents[0].rready_pct = 0;
    for (int i = 0; i < 6; i++) reads.push_back(env.read(0, 3, pools[3][i], i));
    fork
      watch(reads, 1'b0);
    join_none
    env.cycles(300);
    if (reads_granted(reads) != 2)
      env.error($sformatf("%0d reads granted under a cap of 2", reads_granted(reads)));

    // a higher cap applies to the next grants
    read_cap = 4;
    env.bind_slot(3, 1, 4, 4, 1);
    env.cycles(300);
    if (reads_granted(reads) != 4)
      env.error($sformatf("%0d reads granted under a cap of 4", reads_granted(reads)));

    // a cap below the outstanding count holds the grants until enough are answered
    env.bind_slot(3, 1, 4, 1, 1);
    for (int i = 0; i < 2; i++) late.push_back(env.read(0, 3, pools[3][6+i], 6 + i));
    env.cycles(300);
    if (reads_granted(reads) + reads_granted(late) != 4)
      env.error($sformatf("%0d reads granted after the cap fell to 1, 4 before",
                          reads_granted(reads) + reads_granted(late)));
    env.agents[0].rready_pct = 100;
    env.wait_idle();
    read_cap = 1;
    held = {reads[4], reads[5], late[0], late[1]};
    reads = {reads, late};
    foreach (held[i]) begin
      longint granted = ar_cycle(held[i].line());
      foreach (reads[j])
        if (reads[j] != held[i] && ar_cycle(reads[j].line()) < granted &&
            reads[j].resp_cycle >= granted)
          env.error($sformatf(
                    "read of line %0h granted under a cap of 1 while the read of line %0h was open",
                    held[i].line(), reads[j].line()));
    end

    // writes held by their master: one granted under a cap of 1, and init lines pass the cap
    env.agents[1].bready_pct = 0;
    for (int i = 0; i < 3; i++) writes.push_back(env.write(1, 3, region(3, 100 + i), i));
    fork
      watch(writes, 1'b1);
    join_none
    env.cycles(300);
    if (writes_granted(writes) != 1)
      env.error($sformatf("%0d writes granted under a cap of 1", writes_granted(writes)));
    init_range(1, 3, region(3, 200), 8, written, done);
    check_job("init_range beside a full write cap", region(3, 200), 8, written, done);
    if (writes_granted(writes) != 1)
      env.error($sformatf("%0d writes granted under a cap of 1", writes_granted(writes)));
    env.agents[1].bready_pct = 100;
    env.wait_idle();
    foreach (writes[i])
      if (i > 0 && aw_cycle(writes[i].line()) <= writes[i-1].resp_cycle)
        env.error($sformatf("write %0d granted at %0d, before write %0d was answered at %0d", i,
                            aw_cycle(writes[i].line()), i - 1, writes[i-1].resp_cycle));
    stop_watch = 1'b1;
    finish();
  endtask
endclass

class smie_cmd_busy_test extends smie_order_test;
  function new(string name);
    super.new(name);
  endfunction

  // a verified read of the slot that its master does not take
  task hold_read(int port, int slot, smie_line_addr_t line, output smie_axi_item held);
    longint start = env.ctl.cycle;
    env.agents[port].rready_pct = 0;
    held = env.read(port, slot, line, 9);
    while (env.up_vif[port].rvalid !== 1'b1 && env.ctl.cycle - start < 2000) env.cycles(1);
    if (env.up_vif[port].rvalid !== 1'b1) env.error("the held read is never offered");
  endtask

  task expect_command(string what, int status, int expected);
    if (status != expected)
      env.error($sformatf("%s: status %0d, expected %0d", what, status, expected));
  endtask

  task release_held(int port, smie_axi_item held, string what);
    env.agents[port].rready_pct = 100;
    wait_answer(held, "the held read");
    wait_command(what);
  endtask

  function bit [63:0] line_tag(smie_line_addr_t line, smie_blk_t k1, smie_blk_t k2);
    return tag_under(k1, k2, line, env.ddr.peek(line).data);
  endfunction

  // one full write of a fresh line, and the tag it lands with
  task tag_check(smie_line_addr_t line, smie_blk_t k1, smie_blk_t k2, string what);
    smie_axi_item item = env.write(0, 5, line, 4);
    wait_answer(item, what);
    wait_landed(line, what);
    env.cycles(20);
    if (env.ddr.peek(line).tag != line_tag(line, k1, k2))
      env.error($sformatf("%s: line tagged %h, expected %h", what, env.ddr.peek(line).tag,
                          line_tag(line, k1, k2)));
  endtask

  task run();
    smie_axi_item held;
    smie_axi_item capped[$];
    smie_blk_t k1 = random_key();
    smie_blk_t k2 = random_key();
    int status;
    int granted;
    env.setup_slot(5, 2);
    make_pool(5, 8);
    env.ddr.read_latency = 40;

    // a release from the host page in progress: the owner's key load and release are BUSY
    hold_read(1, 5, pools[5][0], held);
    command_done = -1;
    fork
      begin
        env.release_slot(5, 0);
        command_done = env.ctl.cycle;
      end
    join_none
    env.cycles(50);
    env.apb.key_load(2, 5, k1, k2, status);
    expect_command("key_load on the owner page during a release", status, int'(STATUS_BUSY));
    env.apb.slot_release(2, 5, status);
    expect_command("slot_release on the owner page during a release", status, int'(STATUS_BUSY));
    if (command_done >= 0) env.error("the release completed while its read was held");
    release_held(1, held, "slot_release from the host page");
    env.sb.unfuzz_slot(5);

    // the staging words went with the refused key load, so a bare KEY_LOAD loads zero keys
    env.bind_slot(5, 2);
    env.apb.write(2, REG_ARG_SLOT, 32'd5);
    env.apb.command(2, int'(CMD_KEY_LOAD), status);
    expect_command("key_load without staging words", status, int'(STATUS_OK));
    env.model.load_key(5, '0, '0);
    tag_check(region(5, 40), '0, '0, "write under a key load without staging words");

    // a release from the owner page in progress: a bind and a release from the host are BUSY
    env.load_key(5, k1, k2);
    hold_read(1, 5, pools[5][1], held);
    command_done = -1;
    fork
      begin
        env.release_slot(5, 2);
        command_done = env.ctl.cycle;
      end
    join_none
    env.cycles(50);
    env.apb.slot_bind(0, 5, 2, 4, 24, 12, status);
    expect_command("slot_bind during a release", status, int'(STATUS_BUSY));
    env.apb.slot_release(0, 5, status);
    expect_command("slot_release from the host during a release", status, int'(STATUS_BUSY));
    if (command_done >= 0) env.error("the release completed while its read was held");
    release_held(1, held, "slot_release from the owner page");
    env.sb.unfuzz_slot(5);

    // a key load in progress: a bind of the same domain updates the caps at once, a release is BUSY
    env.bind_slot(5, 2);
    env.load_key(5, k1, k2);
    void'(env.write(2, 5, pools[5][2], 1));
    env.wait_idle();
    hold_read(1, 5, pools[5][2], held);
    command_done = -1;
    k1 = random_key();
    k2 = random_key();
    fork
      begin
        env.load_key(5, k1, k2);
        command_done = env.ctl.cycle;
      end
    join_none
    env.cycles(50);
    env.apb.slot_bind(0, 5, 2, 3, 1, 1, status);
    expect_command("slot_bind of the same domain during a key load", status, int'(STATUS_OK));
    env.model.bind_slot(5, 2, 3, 1, 1);
    if (command_done >= 0) env.error("the key load completed while its read was held");
    env.apb.slot_release(0, 5, status);
    expect_command("slot_release during a key load", status, int'(STATUS_BUSY));
    env.apb.key_load(3, 5, k1, k2, status);
    expect_command("key_load on another domain's page", status, int'(STATUS_NOT_OWNER));
    release_held(1, held, "key_load");
    expect_okay(held, "read granted before the key load");

    // the read cap of 1 set during the load is in force
    env.agents[3].rready_pct = 0;
    for (int i = 0; i < 3; i++) capped.push_back(env.read(3, 5, pools[5][3+i], i));
    env.cycles(300);
    granted = 0;
    foreach (capped[i]) if (env.ddr.ar_count.exists(capped[i].line())) granted++;
    if (granted != 1) env.error($sformatf("%0d reads granted under a cap of 1", granted));
    env.agents[3].rready_pct = 100;
    env.wait_idle();

    // only K1 staged: K2 loads as zero
    for (int w = 0; w < 4; w++) env.apb.write(2, REG_KEY1_0 + 12'(4 * w), k1[32*w+:32]);
    env.apb.write(2, REG_ARG_SLOT, 32'd5);
    env.apb.command(2, int'(CMD_KEY_LOAD), status);
    expect_command("key_load with only K1 staged", status, int'(STATUS_OK));
    env.model.load_key(5, k1, '0);
    tag_check(region(5, 41), k1, '0, "write under a key load with only K1 staged");
    finish();
  endtask
endclass

class smie_fault_irq_test extends smie_order_test;
  function new(string name);
    super.new(name);
  endfunction

  task expect_reg(int page, bit [11:0] offset, bit [31:0] expected, string what);
    bit [31:0] value;
    env.apb.read(page, offset, value);
    if (value != expected) env.error($sformatf("%s: %h, expected %h", what, value, expected));
  endtask

  // irq follows its register inputs one cycle later, so it is settled three cycles after an access
  task expect_irq(bit [7:0] expected, string what);
    env.cycles(3);
    if (env.apb.vif.irq !== expected)
      env.error($sformatf("%s: irq %b, expected %b", what, env.apb.vif.irq, expected));
  endtask

  task run();
    smie_line_addr_t lines[$];
    smie_axi_item item;
    env.setup_slot(2, 4);
    env.setup_slot(3, 5);
    for (int i = 0; i < 20; i++) begin
      smie_line_addr_t line = 34'h3_c000_0000 + 34'(i);
      env.preload(2, line, smie_rand512());
      env.flip(line, '{i}, '{});
      lines.push_back(line);
    end
    env.apb.write(4, REG_IRQ_ENABLE, 32'h1);
    expect_irq(8'h00, "no record yet");
    expect_reg(4, REG_IRQ_STATUS, 0, "IRQ_STATUS with an empty queue");

    // one record, and the enable gates the line
    item = env.read(0, 2, lines[0], 1);
    env.wait_idle();
    expect_irq(8'h10, "one record queued");
    expect_reg(4, REG_IRQ_STATUS, 1, "IRQ_STATUS with one record");
    expect_reg(5, REG_IRQ_STATUS, 0, "IRQ_STATUS of another domain");
    env.apb.write(4, REG_IRQ_ENABLE, 32'h0);
    expect_irq(8'h00, "interrupt disabled");
    expect_reg(4, REG_IRQ_STATUS, 1, "IRQ_STATUS while disabled");
    env.apb.write(4, REG_IRQ_ENABLE, 32'h1);
    expect_irq(8'h10, "interrupt enabled again");

    // 19 records into 16 places
    for (int i = 1; i < 19; i++) void'(env.read(i % 4, 2, lines[i], i % 3));
    env.wait_idle();
    expect_reg(4, REG_FAULT_STATUS, 32'h110, "FAULT_STATUS after the overflow");
    expect_reg(4, REG_FAULT_DROPS, 3, "FAULT_DROPS after the overflow");

    // the queue empties, and OVERFLOW keeps the interrupt
    for (int i = 0; i < 16; i++) begin
      int status, slot, syndrome, kind;
      bit valid;
      smie_line_addr_t line;
      smie_fault_rec found;
      env.apb.fault_pop(4, status, valid, line, slot, syndrome, kind);
      if (!valid) begin
        env.error($sformatf("record %0d of 16 missing", i));
        break;
      end
      if (!env.model.pop_match(4, line, slot, syndrome, kind, found))
        env.error($sformatf("unexpected record line %0h slot %0d syndrome %0d kind %0d", line, slot,
                            syndrome, kind));
    end
    begin
      int status, slot, syndrome, kind;
      bit valid;
      smie_line_addr_t line;
      env.apb.fault_pop(4, status, valid, line, slot, syndrome, kind);
      if (status != int'(STATUS_OK) || valid) env.error("FAULT_POP of an empty queue gave a record");
      expect_reg(4, REG_FAULT_ADDR_LO, 0, "FAULT_ADDR_LO after a pop of an empty queue");
      expect_reg(4, REG_FAULT_ADDR_HI, 0, "FAULT_ADDR_HI after a pop of an empty queue");
      expect_reg(4, REG_FAULT_INFO, 0, "FAULT_INFO after a pop of an empty queue");
    end
    expect_reg(4, REG_FAULT_STATUS, 32'h100, "FAULT_STATUS with the queue empty");
    expect_reg(4, REG_IRQ_STATUS, 1, "IRQ_STATUS with OVERFLOW set");
    expect_irq(8'h10, "OVERFLOW set and the queue empty");

    // only a 1 in bit 8 of the domain's own page clears OVERFLOW and the drops
    env.apb.write(5, REG_FAULT_STATUS, 32'h100);
    env.apb.write(4, REG_FAULT_STATUS, 32'h0ff);
    expect_reg(4, REG_FAULT_STATUS, 32'h100, "FAULT_STATUS after writes that do not clear it");
    expect_reg(4, REG_FAULT_DROPS, 3, "FAULT_DROPS after writes that do not clear it");
    expect_irq(8'h10, "OVERFLOW not cleared");
    env.apb.write(4, REG_FAULT_STATUS, 32'h100);
    expect_irq(8'h00, "OVERFLOW cleared");
    expect_reg(4, REG_FAULT_STATUS, 0, "FAULT_STATUS after the clear");
    expect_reg(4, REG_FAULT_DROPS, 0, "FAULT_DROPS after the clear");
    expect_reg(4, REG_IRQ_STATUS, 0, "IRQ_STATUS after the clear");
    env.model.faults[4].delete();
    env.model.queued[4] = 0;

    // a record of the other domain's interrupt
    env.apb.write(5, REG_IRQ_ENABLE, 32'h1);
    env.preload(3, 34'h3_c000_0101, smie_rand512());
    env.flip(34'h3_c000_0101, '{}, '{2});
    void'(env.read(1, 3, 34'h3_c000_0101, 1));
    env.wait_idle();
    expect_irq(8'h20, "a record of domain 5");
    finish();
    expect_irq(8'h00, "every queue drained");
  endtask
endclass

class smie_time_wrap_test extends smie_top_test;
  function new(string name);
    super.new(name);
    max_cycles = 200000;
  endfunction

  task run();
    longint start = env.ctl.cycle;
    longint wrap = start + 65536;
    int early = 0;
    env.setup_slot(1, 1);
    env.setup_slot(2, 2);
    make_pool(1, 8);
    make_pool(2, 8);
    env.ddr.read_latency = 30;
    env.ddr.write_latency = 30;
    env.ddr.jitter = 20;
    back_pressure(90, 90);
    while (env.ctl.cycle < wrap - 1500) env.cycles(100);

    // two ports meet on one line in consecutive cycles across the whole span of the counter's wrap
    for (int k = 0; k < 400; k++) begin
      smie_line_addr_t line = region(1, 100 + k);
      smie_axi_item first, second;
      int kind = k % 3;
      env.preload(1, line, smie_rand512());
      first = kind == 1 ? env.read(k % 2, 1, line, 1) : env.write(k % 2, 1, line, 1);
      second = kind == 0 ? env.read(1 - k % 2, 1, line, 2) : env.write(1 - k % 2, 1, line, 2);
      first.not_before = wrap - 200 + k;
      second.not_before = wrap - 200 + k + 1;
    end

    // and hot lines of four ports around it
    traffic(2, 600, '{1, 2}, 50, 15, 4, 3);
    traffic(3, 600, '{1, 2}, 50, 15, 4, 3);
    while (env.ctl.cycle < wrap - 600) env.cycles(10);
    traffic(0, 300, '{1, 2}, 50, 15, 4, 3);
    traffic(1, 300, '{1, 2}, 50, 15, 4, 3);
    finish();
    foreach (env.sb.line_arrivals[l])
      if (env.sb.line_arrivals[l][0].arrival_cycle < wrap) early++;
    $display("%s: %0d answers, %0d lines first used before cycle %0d, the last arrival at %0d", name,
             env.sb.answered, early, wrap, env.sb.last_arrival);
    if (env.sb.last_arrival < wrap + 200) env.error("the traffic ended before the counter wrapped");
  endtask
endclass

class smie_id_spacing_test extends smie_top_test;
  function new(string name);
    super.new(name);
  endfunction

  function longint ar_cycle(smie_line_addr_t line);
    foreach (env.ddr.rd_trace[i]) if (env.ddr.rd_trace[i].line == line) return env.ddr.rd_trace[i].start_cycle;
    return -1;
  endfunction

  task run();
    smie_axi_item mixed[$];
    smie_axi_item stream[$];
    longint shortest = 1000;
    longint span;
    env.ddr.trace = 1'b1;
    env.ddr.read_latency = 40;
    env.ddr.jitter = 0;
    env.ddr.out_of_order = 1'b0;
    back_pressure(100, 100);
    env.setup_slot(1, 1);
    env.setup_slot(2, 1);
    make_pool(1, 32);
    make_pool(2, 32);

    // one id alternating between two slots: each read follows the one before by eight cycles
    for (int i = 0; i < 16; i++) mixed.push_back(env.read(0, 1 + i % 2, pools[1 + i % 2][i], 3));
    env.wait_idle();
    for (int i = 1; i < 16; i++) begin
      longint gap = ar_cycle(mixed[i].line()) - ar_cycle(mixed[i-1].line());
      if (gap < shortest) shortest = gap;
      if (gap < 8)
        env.error($sformatf("read %0d of slot %0d issued %0d cycles after its same-ID predecessor of slot %0d",
                            i, 1 + i % 2, gap, 2 - i % 2));
    end

    // one id and one slot: back to back
    for (int i = 0; i < 16; i++) stream.push_back(env.read(1, 1, pools[1][16+i], 3));
    env.wait_idle();
    span = ar_cycle(stream[15].line()) - ar_cycle(stream[0].line());
    $display("%s: alternating slots at least %0d cycles apart, 16 reads of one slot over %0d cycles",
             name, shortest, span + 1);
    if (span + 1 > 16)
      env.error($sformatf("16 reads of one ID and slot reached the memory over %0d cycles", span + 1));
    finish();
  endtask
endclass
