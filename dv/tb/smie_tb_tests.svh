class smie_model_vectors_test extends smie_test;
  function new(string name);
    super.new(name);
    uses_dut = 1'b0;
  endfunction

  function int open_vectors(string file_name);
    string dir = "dv/tests/cases";
    void'($value$plusargs("VECTORS=%s", dir));
    return $fopen({dir, "/", file_name}, "r");
  endfunction

  task run();
    int fd;
    string text;
    int checked = 0;

    // aes
    fd = open_vectors("aes_vectors.txt");
    if (fd == 0) begin
      env.error("aes_vectors.txt not found");
      return;
    end
    while ($fgets(
        text, fd
    ) != 0) begin
      smie_blk_t key, plain, cipher, seen;
      if (text.len() < 2 || text[0] == "#") continue;
      if ($sscanf(text, "%h %h %h", key, plain, cipher) != 3) begin
        env.error($sformatf("bad aes vector line: %s", text));
        continue;
      end
      seen = smie_aes::encrypt(key, plain);
      if (seen != cipher)
        env.error($sformatf("aes key %h plain %h: %h, expected %h", key, plain, seen, cipher));
      checked++;
    end
    $fclose(fd);
    $display("model_vectors: %0d aes vectors", checked);
    if (checked == 0) env.error("no aes vectors");

    // tweak and tag
    checked = 0;
    fd = open_vectors("tag_vectors.txt");
    if (fd == 0) begin
      env.error("tag_vectors.txt not found");
      return;
    end
    while ($fgets(
        text, fd
    ) != 0) begin
      smie_blk_t k1, k2, tweak, rk1[11], rk2[11];
      bit [35:0] line;
      bit [63:0] tag, seen;
      bit [511:0] data;
      if (text.len() < 2 || text[0] == "#") continue;
      if ($sscanf(text, "%h %h %h %h %h %h", k1, k2, line, tweak, tag, data) != 6) begin
        env.error($sformatf("bad tag vector line: %s", text));
        continue;
      end
      smie_aes::expand(k1, rk1);
      smie_aes::expand(k2, rk2);
      if (smie_aes::encrypt_rk(rk1, smie_blk_t'({line[33:0], 6'b0})) != tweak)
        env.error($sformatf("tweak of line %h differs", line));
      seen = smie_aes::line_tag(rk1, rk2, line[33:0], data);
      if (seen != tag) env.error($sformatf("tag of line %h: %h, expected %h", line, seen, tag));
      checked++;
    end
    $fclose(fd);
    $display("model_vectors: %0d tag vectors", checked);
    if (checked == 0) env.error("no tag vectors");

    check_model_rules();
  endtask

  // outcome rules of the model itself
  function void check_model_rules();
    smie_model m = new();
    smie_expect e;
    bit [511:0] data = smie_rand512();
    m.bind_slot(3, 2, 1, 1, 1);
    e = m.read(3, 34'h10);
    if (!e.refused) env.error("keyless slot not refused");
    m.load_key(3, 128'h1, 128'h2);
    e = m.write(3, 34'h10, data, '1);
    if (e.resp != 0) env.error("full write refused");
    e = m.read(3, 34'h10);
    if (e.resp != 0 || e.data != data) env.error("read after write differs");
    e = m.write(3, 34'h10, '1, 64'h1);
    data[7:0] = 8'hff;
    e = m.read(3, 34'h10);
    if (e.resp != 0 || e.data != data) env.error("partial write did not merge");
    m.mem[34'h10].tag[5] ^= 1'b1;
    e = m.read(3, 34'h10);
    if (e.resp != 2 || !e.poison || e.fault == null || e.fault.syndrome != 1 || e.fault.kind != KIND_READ)
      env.error("tag flip not seen");
    e = m.write(3, 34'h10, '0, 64'h2);
    if (e.resp != 2 || e.fault == null || e.fault.kind != KIND_PWRITE)
      env.error("partial write to a bad line accepted");
    for (int i = 0; i < 20; i++) void'(m.read(3, 34'h10));
    if (m.drops[2] != 22 - 16 || !m.overflow[2])
      env.error($sformatf("fault queue overflow: %0d drops", m.drops[2]));
  endfunction
endclass

class smie_top_test extends smie_test;
  smie_line_addr_t       pools[int]     [$];
  bit              [7:0] keys_seen[int];
  bit                    feeding  [4];
  int                    feed_limit = 8;
  // a request is taken in a few cycles, and in 25 with four ports at the line rate, 8x margin
  int                    take_bound = 200;

  function new(string name);
    super.new(name);
  endfunction

  function smie_line_addr_t region(int slot, int index);
    return (34'(slot + 1) << 20) | 34'(index);
  endfunction

  // lines of a slot, placed with valid tags
  function void make_pool(int slot, int size);
    void'($value$plusargs("POOL=%d", size));
    pools[slot].delete();
    for (int i = 0; i < size; i++) begin
      smie_line_addr_t line = region(slot, i);
      env.preload(slot, line, smie_rand512());
      pools[slot].push_back(line);
    end
  endfunction

  function smie_line_addr_t pick_line(int slot);
    return pools[slot][$urandom_range(pools[slot].size()-1)];
  endfunction

  // 2^24 lines of a slot above the pools, read before any write as lines with valid tags
  function smie_line_addr_t wide_base(int slot);
    return (34'(slot) + 34'd64) << 24;
  endfunction

  function void back_wide(int slot);
    env.model.back_range(slot, wide_base(slot), longint'(1) << 24);
    env.ddr.backing = env.model;
  endfunction

  function smie_line_addr_t wide_line(int slot);
    return wide_base(slot) | 34'($urandom_range((1 << 24) - 1));
  endfunction

  // a feeder keeps feed_limit requests of its port waiting for their address handshake
  virtual function void offer(int port);
  endfunction

  task feed(int port);
    feeding[port] = 1'b1;
    while (feeding[port]) begin
      while (env.agents[port].ar_q.size() + env.agents[port].aw_q.size() < feed_limit) offer(port);
      env.cycles(1);
    end
  endtask

  function bit [63:0] random_strobe();
    bit [63:0] strb = {$urandom(), $urandom()};
    if (strb == '1) strb[0] = 1'b0;
    if (strb == '0) strb[1] = 1'b1;
    return strb;
  endfunction

  // random single-line traffic on one port
  function void traffic(int port, int count, int slots[$], int write_pct = 50, int partial_pct = 10,
                        int ids = 4, int gap_max = 2);
    for (int i = 0; i < count; i++) begin
      int slot = slots[$urandom_range(slots.size()-1)];
      int id = $urandom_range(ids - 1);
      int gap = $urandom_range(gap_max);
      smie_line_addr_t line = pick_line(slot);
      if ($urandom_range(99) < write_pct) begin
        bit [63:0] strb = $urandom_range(99) < partial_pct ? random_strobe() : '1;
        void'(env.write(port, slot, line, id, gap, strb));
      end else begin
        void'(env.read(port, slot, line, id, gap));
      end
    end
  endfunction

  function void back_pressure(int upstream_pct, int downstream_pct);
    for (int p = 0; p < 4; p++) begin
      env.agents[p].rready_pct = upstream_pct;
      env.agents[p].bready_pct = upstream_pct;
    end
    env.ddr.arready_pct = downstream_pct;
    env.ddr.awready_pct = downstream_pct;
    env.ddr.wready_pct  = downstream_pct;
  endfunction

  task finish();
    env.wait_idle();
    env.sb.check_closed();
    env.sb.check_memory();
    env.drain_faults();
  endtask

  // a wait that passed its bound
  function void wait_failed(string what, longint bound, longint start);
    env.error($sformatf(
              "%s: not over within its bound of %0d cycles from cycle %0d", what, bound, start));
  endfunction

  task wait_taken(smie_axi_item item, longint bound, string what);
    longint start = env.ctl.cycle;
    while (!item.addr_done && env.ctl.cycle - start < bound) env.cycles(1);
    if (!item.addr_done) wait_failed(what, bound, start);
  endtask

  task wait_answered(smie_axi_item item, longint bound, string what);
    longint start = env.ctl.cycle;
    while (!item.resp_done && env.ctl.cycle - start < bound) env.cycles(1);
    if (!item.resp_done) wait_failed(what, bound, start);
  endtask
endclass

class smie_port_alone_test extends smie_top_test;
  int port;

  function new(string name, int index);
    super.new(name);
    port = index;
  endfunction

  task run();
    env.setup_slot(1, 1);
    env.setup_slot(2, 2, 2, 4, 2);
    make_pool(1, 24);
    make_pool(2, 24);
    env.ddr.read_latency = 40;
    env.ddr.write_latency = 30;
    env.ddr.jitter = 30;
    back_pressure(70, 80);
    traffic(port, 300, '{1, 2});
    finish();
    if (env.sb.port_answers[port] != 300)
      env.error($sformatf("%0d answers on port %0d", env.sb.port_answers[port], port));
  endtask
endclass

class smie_random_mixed_test extends smie_top_test;
  int upstream_pct   = 80;
  int downstream_pct = 85;

  function new(string name);
    super.new(name);
  endfunction

  task run();
    int slots[$] = '{1, 2, 3, 4, 5, 6, 7, 8};
    foreach (slots[i]) begin
      env.setup_slot(slots[i], 1 + i % 3, 1 + i % 4, 2 + 3 * i, 1 + i);
      make_pool(slots[i], 16);
    end
    env.ddr.read_latency = 60;
    env.ddr.write_latency = 40;
    env.ddr.jitter = 60;
    back_pressure(upstream_pct, downstream_pct);

    // a few damaged lines, healed again by full writes
    for (int i = 0; i < 4; i++) begin
      int slot = slots[$urandom_range(slots.size()-1)];
      if (i % 2 == 0) env.flip(pick_line(slot), '{$urandom_range(511)}, '{});
      else env.flip(pick_line(slot), '{}, '{$urandom_range(63)});
    end
    // an unbound slot mixed in, refused without touching memory
    make_pool(40, 4);
    slots.push_back(40);
    for (int p = 0; p < 4; p++) traffic(p, 400, slots, 45, 15, 6, 3);
    finish();
    foreach (env.ddr.touched[l])
      if (l >= region(40, 0) && l < region(41, 0))
        env.error($sformatf("line %0h of slot 40 reached memory", l));
    $display("%s: %0d answers, %0d poisoned, %0d refused", name, env.sb.answered, env.sb.poisoned,
             env.sb.refusals);
  endtask
endclass

class smie_read_after_write_test extends smie_top_test;
  function new(string name);
    super.new(name);
  endfunction

  task run();
    env.setup_slot(1, 1);
    make_pool(1, 8);
    env.ddr.read_latency  = 50;
    env.ddr.write_latency = 50;
    for (int p = 0; p < 4; p++) begin
      smie_line_addr_t line = region(1, 100 + p);
      smie_axi_item w = env.write(p, 1, line, 1);
      smie_axi_item r = env.read(p, 1, line, 2);
      smie_axi_item r2 = env.read((p + 1) % 4, 1, line, 3, 2);
    end
    finish();

    // back to back on one id
    for (int i = 0; i < 8; i++) begin
      void'(env.write(i % 4, 1, region(1, 200), 0));
      void'(env.read(i % 4, 1, region(1, 200), 0));
    end
    finish();
  endtask
endclass

class smie_read_behind_write_test extends smie_top_test;
  function new(string name);
    super.new(name);
  endfunction

  task run();
    env.setup_slot(1, 1);
    env.setup_slot(2, 1);
    make_pool(1, 8);
    env.ddr.read_latency  = 40;
    env.ddr.write_latency = 300;
    for (int i = 0; i < 4; i++) begin
      smie_line_addr_t line = pools[1][i];
      void'(env.write(i, 1, line, 4));
      void'(env.read((i + 1) % 4, 1, line, 4, 3));
      void'(env.read(i, 1, line, 5, 6));
      void'(env.write((i + 2) % 4, 1, line, 6, 10));
      void'(env.read((i + 3) % 4, 1, line, 7, 12));
    end
    finish();
  endtask
endclass

class smie_bit_flip_test extends smie_top_test;
  function new(string name);
    super.new(name);
  endfunction

  task run();
    env.setup_slot(1, 3);
    env.setup_slot(2, 4);
    make_pool(1, 8);
    make_pool(2, 8);
    env.flip(pools[1][0], '{17}, '{});
    env.flip(pools[1][1], '{}, '{40});
    env.flip(pools[1][2], '{3, 300}, '{});
    env.flip(pools[1][3], '{511}, '{0, 63});
    env.flip(pools[2][0], '{0, 1, 2, 3}, '{});
    for (int i = 0; i < 5; i++) void'(env.read(i % 4, 1, pools[1][i], i));
    void'(env.read(1, 2, pools[2][0], 1));
    void'(env.read(2, 2, pools[2][1], 1));
    finish();
    if (env.sb.poisoned != 5)
      env.error($sformatf("%0d poisoned answers, expected 5", env.sb.poisoned));
  endtask
endclass

class smie_fault_overflow_test extends smie_top_test;
  function new(string name);
    super.new(name);
  endfunction

  task run();
    bit [31:0] value;
    env.setup_slot(5, 2);
    env.setup_slot(6, 6);
    make_pool(5, 24);
    make_pool(6, 4);
    for (int i = 0; i < 24; i++) env.flip(pools[5][i], '{i}, '{});
    env.flip(pools[6][0], '{1}, '{});
    env.apb.write(2, REG_IRQ_ENABLE, 32'h1);

    // a few records, popped one by one
    for (int i = 0; i < 3; i++) void'(env.read(0, 5, pools[5][i], 0));
    env.wait_idle();
    env.cycles(4);
    if (env.apb.vif.irq[2] !== 1'b1) env.error("irq of domain 2 not raised");
    env.drain_faults();
    env.cycles(4);
    if (env.apb.vif.irq[2] !== 1'b0)
      env.error("irq of domain 2 still raised after the queue emptied");

    // 21 records into 16 places, and one for another domain
    for (int i = 3; i < 24; i++) void'(env.read(i % 4, 5, pools[5][i], i % 3));
    void'(env.read(1, 6, pools[6][0], 7));
    env.wait_idle();
    env.apb.read(2, REG_FAULT_STATUS, value);
    if (value[4:0] != 16 || !value[8])
      env.error($sformatf("domain 2 fault status %h, expected 16 queued and overflow", value));
    env.apb.read(2, REG_FAULT_DROPS, value);
    if (value[15:0] != 5) env.error($sformatf("domain 2 drops %0d, expected 5", value[15:0]));
    env.apb.read(6, REG_FAULT_STATUS, value);
    if (value[4:0] != 1 || value[8]) env.error($sformatf("domain 6 fault status %h", value));
    finish();
    env.apb.read(2, REG_FAULT_STATUS, value);
    if (value != 0) env.error($sformatf("domain 2 fault status %h after clearing", value));
  endtask
endclass

class smie_unbound_slot_test extends smie_top_test;
  function new(string name);
    super.new(name);
  endfunction

  task run();
    env.setup_slot(1, 1);
    env.bind_slot(10, 1);
    make_pool(1, 8);
    for (int i = 0; i < 40; i++) begin
      int p = i % 4;
      case (i % 5)
        0: void'(env.read(p, 9, region(9, i), 1));
        1: void'(env.write(p, 9, region(9, i), 1));
        2: void'(env.read(p, 10, region(10, i), 1));
        3: void'(env.write(p, 10, region(10, i), 1, 0, random_strobe()));
        default: void'(env.read(p, 1, pick_line(1), 1));
      endcase
      void'(env.write(p, 1, pick_line(1), 1));
    end
    finish();
    foreach (env.ddr.touched[l])
      if (l >= region(9, 0) && l < region(11, 0))
        env.error($sformatf("line %0h of an unusable slot reached memory", l));
  endtask
endclass

class smie_burst_test extends smie_top_test;
  function new(string name);
    super.new(name);
  endfunction

  task run();
    env.setup_slot(1, 1);
    make_pool(1, 8);
    for (int i = 0; i < 24; i++) begin
      smie_axi_item item = new();
      int p = i % 4;
      item.is_write = 1'(i % 2);
      item.id = 8'(i % 3);
      item.addr = {region(1, 64 + i), 6'b0};
      item.len = 8'($urandom_range(1, 7));
      item.slot = 1;
      env.agents[p].push(item);
      void'(env.read(p, 1, pick_line(1), i % 3));
      void'(env.write(p, 1, pick_line(1), i % 3));
    end
    finish();
    foreach (env.ddr.touched[l])
      if (l >= region(1, 64) && l < region(1, 128))
        env.error($sformatf("burst line %0h reached memory", l));
  endtask
endclass

class smie_key_reload_test extends smie_top_test;
  function new(string name);
    super.new(name);
  endfunction

  task run();
    smie_axi_item reads[$];
    smie_line_addr_t fresh = region(4, 500);
    int in_flight;
    env.setup_slot(4, 1);
    make_pool(4, 32);
    env.ddr.read_latency  = 250;
    env.ddr.write_latency = 40;
    for (int p = 0; p < 4; p++)
      for (int i = 0; i < 5; i++) reads.push_back(env.read(p, 4, pools[4][8*p+i], i % 2));
    foreach (reads[i]) wait_taken(reads[i], take_bound, $sformatf("AR of read %0d", i));
    env.cycles(16);
    in_flight = 0;
    foreach (reads[i]) if (!reads[i].resp_done) in_flight++;
    $display("top_key_reload: %0d of %0d reads in flight when the key load starts", in_flight,
             reads.size());
    if (in_flight < 16) env.error("too few reads in flight for the key load");
    env.load_key(4, smie_blk_t'({$urandom(), $urandom(), $urandom(), $urandom()}), smie_blk_t'({
                 $urandom(), $urandom(), $urandom(), $urandom()}));
    foreach (reads[i])
      if (reads[i].resp_done && reads[i].resp != 0) env.error("read in flight not clean");
    env.wait_idle();
    foreach (reads[i])
      if (reads[i].resp != 0)
        env.error($sformatf("read %0d in flight returned resp %0d", i, reads[i].resp));

    // under the new key: a fresh line is clean, an old one faults
    env.ddr.read_latency = 40;
    void'(env.write(0, 4, fresh, 0));
    void'(env.read(1, 4, fresh, 0, 20));
    void'(env.read(2, 4, pools[4][0], 0, 20));
    finish();
  endtask
endclass

class smie_partial_write_test extends smie_top_test;
  function new(string name);
    super.new(name);
  endfunction

  task run();
    env.setup_slot(1, 2);
    make_pool(1, 16);
    env.flip(pools[1][8], '{99}, '{});
    env.flip(pools[1][9], '{}, '{7});
    for (int i = 0; i < 8; i++) begin
      void'(env.write(i % 4, 1, pools[1][i], 1, 0, random_strobe()));
      void'(env.write((i + 1) % 4, 1, pools[1][i], 1, 2, random_strobe()));
      void'(env.read((i + 2) % 4, 1, pools[1][i], 2, 4));
    end
    void'(env.write(0, 1, pools[1][8], 3, 0, 64'h00ff));
    void'(env.write(1, 1, pools[1][9], 3, 0, 64'hff00));
    void'(env.read(2, 1, pools[1][8], 3, 30));
    finish();
  endtask
endclass

class smie_w_dep_test extends smie_top_test;
  function new(string name);
    super.new(name);
  endfunction

  task run();
    env.setup_slot(1, 1);
    env.setup_slot(2, 1);
    make_pool(1, 16);
    make_pool(2, 16);
    env.ddr.read_latency = 80;
    for (int p = 0; p < 4; p++) begin
      smie_axi_item w_other, r_other, w_same, r_same;

      // different lines, same slot
      w_other = new();
      w_other.is_write = 1'b1;
      w_other.id = 8'(1);
      w_other.addr = {pools[1][p], 6'b0};
      w_other.slot = 1;
      r_other = new();
      r_other.id = 8'(2);
      r_other.addr = {pools[1][p+4], 6'b0};
      r_other.slot = 1;
      w_other.dep = r_other;
      w_other.dep_mask = smie_rand512();
      env.agents[p].push(w_other);
      env.agents[p].push(r_other);

      // same line
      w_same = new();
      w_same.is_write = 1'b1;
      w_same.id = 8'(3);
      w_same.addr = {pools[2][p], 6'b0};
      w_same.slot = 2;
      r_same = new();
      r_same.id = 8'(3);
      r_same.addr = {pools[2][p], 6'b0};
      r_same.slot = 2;
      w_same.dep = r_same;
      w_same.dep_mask = smie_rand512();
      env.agents[p].push(w_same);
      env.agents[p].push(r_same);

      // read of the line written through another port's dependency
      void'(env.read((p + 1) % 4, 2, pools[2][p], 4, 200));
    end
    finish();
  endtask
endclass

class smie_unbound_first_cycle_test extends smie_top_test;
  function new(string name);
    super.new(name);
  endfunction

  task run();
    smie_line_addr_t line = region(1, 7);
    env.reset();
    void'(env.read(0, 5, line, 1));
    void'(env.read(0, 5, line, 1));
    void'(env.write(0, 5, line, 1));
    void'(env.read(1, 5, line, 2));
    void'(env.write(2, 1, line, 2));
    void'(env.read(3, 0, line, 0));
    env.wait_idle();

    env.setup_slot(1, 1);
    env.preload(1, line, smie_rand512());
    for (int i = 0; i < 6; i++) begin
      void'(env.read(i % 4, 5, line, 1));
      void'(env.read(i % 4, 1, line, 1));
      void'(env.write(i % 4, 5, line, 1));
      void'(env.write(i % 4, 1, line, 1));
      void'(env.read((i + 1) % 4, 1, line, 1));
    end
    finish();
  endtask
endclass

class smie_bind_refused_test extends smie_top_test;
  function new(string name);
    super.new(name);
  endfunction

  task run();
    bit [31:0] value;
    env.bind_slot(20, 1, 0, 4, 4);
    env.bind_slot(21, 1, 4, 0, 4);
    env.bind_slot(22, 1, 4, 4, 0);
    env.bind_slot(23, 1, 4, 4, 4, 3);
    env.setup_slot(24, 2);
    env.bind_slot(24, 3);
    env.bind_slot(24, 2, 7, 5, 5);
    env.port_weight(2, 0);
    env.port_weight(5, 1);
    env.port_weight(2, 3);
    for (int s = 20; s < 24; s++) begin
      env.apb.write(0, REG_ARG_SLOT, 32'(s));
      env.apb.read(0, REG_SLOT_STATUS, value);
      if (value[0]) env.error($sformatf("refused slot %0d reads bound", s));
    end
    env.apb.write(0, REG_ARG_SLOT, 32'd24);
    env.apb.read(0, REG_SLOT_STATUS, value);
    if (!value[0] || value[10:8] != 2) env.error($sformatf("slot 24 status %h", value));

    // only the owner page sees the binding
    for (int d = 1; d < 8; d++) begin
      env.apb.write(d, REG_ARG_SLOT, 32'd24);
      env.apb.read(d, REG_SLOT_STATUS, value);
      if (d == 2 && (!value[0] || value[10:8] != 2))
        env.error($sformatf("owner page sees slot 24 as %h", value));
      if (d != 2 && value != 0) env.error($sformatf("page %0d sees slot 24 as %h", d, value));
    end
    env.apb.read(0, REG_PORT_WEIGHT_2, value);
    if (value != 3) env.error($sformatf("port 2 weight %0d", value));
    make_pool(24, 4);
    for (int s = 20; s < 25; s++) begin
      void'(env.read(s % 4, s, s == 24 ? pools[24][0] : region(s, 0), 0));
      void'(env.write((s + 1) % 4, s, s == 24 ? pools[24][1] : region(s, 1), 0));
    end
    finish();
  endtask
endclass

class smie_release_rebind_test extends smie_top_test;
  function new(string name);
    super.new(name);
  endfunction

  task run();
    int open_requests;
    env.setup_slot(12, 3, 1, 1, 1);
    env.setup_slot(13, 3);
    make_pool(12, 16);
    make_pool(13, 4);
    env.ddr.read_latency  = 100;
    env.ddr.write_latency = 60;
    for (int i = 0; i < 16; i++) begin
      void'(env.read(i % 2, 12, pools[12][i], i % 3));
      if (i % 2 == 0) void'(env.write(1 - i % 2, 12, pools[12][i], i % 3));
      void'(env.read(2, 13, pick_line(13), i % 3));
    end
    env.cycles(30);
    open_requests = env.sb.open_for_slot(12);
    $display("top_release_rebind: %0d requests of slot 12 open at the release", open_requests);
    if (open_requests < 8) env.error("too few requests queued for the release");
    env.release_slot(12, 3);
    env.wait_idle();
    env.sb.resolve();
    env.sb.unfuzz_slot(12);

    // the new owner sees nothing of the old one
    env.setup_slot(12, 5);
    for (int i = 0; i < 4; i++) void'(env.read(i, 12, pools[12][i], 0));
    void'(env.write(0, 12, region(12, 100), 1));
    void'(env.read(1, 12, region(12, 100), 1, 10));
    finish();
  endtask
endclass

class smie_refused_between_test extends smie_top_test;
  function new(string name);
    super.new(name);
  endfunction

  task run();
    env.setup_slot(1, 1);
    env.bind_slot(3, 1);
    make_pool(1, 8);
    for (int i = 0; i < 8; i++) begin
      smie_line_addr_t line = pools[1][i];
      void'(env.write(i % 4, 1, line, 0));
      void'(env.write((i + 1) % 4, 9, line, 0, 1));
      void'(env.write((i + 2) % 4, 3, line, 0, 1, 64'hf0));
      void'(env.read((i + 3) % 4, 9, line, 0, 1));
      void'(env.read((i + 1) % 4, 1, line, 1, 3));
    end
    finish();
  endtask
endclass

class smie_release_busy_test extends smie_top_test;
  function new(string name);
    super.new(name);
  endfunction

  task run();
    longint start;
    env.setup_slot(7, 2, 3, 8, 4);
    env.setup_slot(8, 2);
    make_pool(7, 32);
    make_pool(8, 8);
    env.ddr.read_latency = 80;
    traffic(2, 600, '{7}, 40, 10, 4, 0);
    traffic(3, 200, '{8}, 40, 0, 4, 1);
    env.cycles(150);
    start = env.ctl.cycle;
    env.release_slot(7, 2);
    $display("top_release_busy: release took %0d cycles with the master still issuing",
             env.ctl.cycle - start);
    env.cycles(8);
    env.sb.unfuzz_slot(7);
    finish();
    if (env.sb.refusals == 0) env.error("no request of the released slot was refused");
  endtask
endclass

class smie_pwrite_progress_test extends smie_top_test;
  function new(string name);
    super.new(name);
  endfunction

  task run();
    longint others_done;
    for (int s = 1; s < 5; s++) begin
      env.setup_slot(s, s);
      make_pool(s, 64);
    end
    env.ddr.read_latency  = 120;
    env.ddr.write_latency = 120;
    traffic(0, 150, '{1}, 100, 100, 4, 0);
    for (int p = 1; p < 4; p++) traffic(p, 800, '{p + 1}, 50, 0, 8, 0);
    while (!(env.agents[1].idle_now() && env.agents[2].idle_now() && env.agents[3].idle_now()) &&
           env.ctl.cycle - env.sb.last_progress < longint'(env.hang_limit))
      env.cycles(1);
    others_done = env.sb.port_answers[0];
    $display(
        "top_pwrite_progress: %0d of 150 partial writes answered while the other ports saturated",
        others_done);
    if (others_done < 40) env.error("partial writes starved");
    finish();
  endtask
endclass

class smie_reset_mid_test extends smie_top_test;
  smie_blk_t k1[int];
  smie_blk_t k2[int];
  bit        apb_stop;
  bit        apb_running;
  int        apb_page;
  longint    reset_end;

  function new(string name);
    super.new(name);
  endfunction

  // firmware reloads the same keys and polls, so the register interface is always busy
  task apb_traffic();
    int status;
    bit [31:0] value;
    apb_running = 1'b1;
    while (!apb_stop) begin
      int slot = 1 + $urandom_range(3);
      apb_page = slot;
      env.apb.key_load(slot, slot, k1[slot], k2[slot], status);
      if (env.apb.aborted) break;
      if (status != int'(STATUS_OK)) env.error($sformatf("key_load(%0d) status %0d", slot, status));
      env.apb.read(0, REG_SLOT_STATUS, value);
    end
    apb_running = 1'b0;
  endtask

  function int open_on_port(int p);
    int n = 0;
    foreach (env.sb.rd_pend[p][id]) n += env.sb.rd_pend[p][id].size();
    foreach (env.sb.wr_pend[p][id]) n += env.sb.wr_pend[p][id].size();
    return n;
  endfunction

  // no port ready and no valid out until reset and zeroization end, then every offered transfer
  task watch_reset_end();
    bit seen_low = 1'b0;
    reset_end = -1;
    forever begin
      bit any_ready;
      bit any_valid;
      @(negedge env.ctl.clk);
      any_ready = env.apb.vif.pready === 1'b1;
      any_valid = env.apb.vif.irq !== '0 || env.ddr.vif.arvalid !== 1'b0 ||
          env.ddr.vif.awvalid !== 1'b0 || env.ddr.vif.wvalid !== 1'b0;
      for (int p = 0; p < 4; p++) begin
        if (env.up_vif[p].arready === 1'b1 || env.up_vif[p].awready === 1'b1 ||
            env.up_vif[p].wready === 1'b1)
          any_ready = 1'b1;
        if (env.up_vif[p].rvalid !== 1'b0 || env.up_vif[p].bvalid !== 1'b0) any_valid = 1'b1;
      end
      if (env.ctl.rst_n === 1'b0) seen_low = 1'b1;
      if (any_ready && env.ctl.rst_n !== 1'b1)
        env.error("a port is ready while rst_n is low");
      if (any_ready && env.ctl.rst_n === 1'b1 && seen_low) begin
        reset_end = env.ctl.cycle;
        break;
      end
      if (any_valid) env.error("a valid or irq output is high during reset or zeroization");
    end
  endtask

  task run();
    int slots[$] = '{1, 2, 3, 4};
    smie_axi_item first_requests[$];
    longint released;
    longint apb_first;
    longint start;
    bit [31:0] value;
    foreach (slots[i]) begin
      k1[slots[i]] = smie_blk_t'({$urandom(), $urandom(), $urandom(), $urandom()});
      k2[slots[i]] = smie_blk_t'({$urandom(), $urandom(), $urandom(), $urandom()});
      env.bind_slot(slots[i], slots[i]);
      env.load_key(slots[i], k1[slots[i]], k2[slots[i]]);
      make_pool(slots[i], 16);
    end
    env.ddr.read_latency = 60;
    env.ddr.jitter = 40;
    for (int p = 0; p < 4; p++) traffic(p, 300, slots, 50, 15, 4, 1);
    apb_stop = 1'b0;
    fork
      apb_traffic();
    join_none
    env.cycles(700);

    // reset in the middle of an apb access, with requests open on every port
    start = env.ctl.cycle;
    while (env.apb.vif.psel !== 1'b1 && env.ctl.cycle - start < 1000) @(negedge env.ctl.clk);
    if (env.apb.vif.psel !== 1'b1) env.error("no apb access in progress at the reset");
    for (int p = 0; p < 4; p++)
      if (open_on_port(p) == 0) env.error($sformatf("port %0d has nothing open at the reset", p));
    if (env.ddr.rd_inflight == 0 && env.ddr.wr_inflight == 0)
      env.error("nothing in flight downstream at the reset");
    $display("top_reset_mid: reset with %0d, %0d, %0d and %0d requests open, page %0d busy",
             open_on_port(0), open_on_port(1), open_on_port(2), open_on_port(3), apb_page);
    apb_stop = 1'b1;

    // the masters and the controller drop everything open
    #1;
    env.ctl.rst_n = 1'b0;
    fork
      watch_reset_end();
    join_none
    @(negedge env.ctl.clk);
    env.sb.reset_flush();
    env.model.reset_state();
    env.cycles(5);
    #1;
    env.ctl.rst_n = 1'b1;
    released = env.ctl.cycle;

    // an access of every port and of the apb waits for the first ready cycle
    env.cycles(1);
    for (int p = 0; p < 4; p++) begin
      env.agents[p].first_ar_hs = -1;
      env.agents[p].first_aw_hs = -1;
      first_requests.push_back(env.read(p, 1 + p, pools[1+p][0], p));
      first_requests.push_back(env.write(p, 1 + (p + 1) % 4, pools[1+(p+1)%4][1], p));
    end
    start = env.ctl.cycle;
    while (apb_running && env.ctl.cycle - start < 40) env.cycles(1);
    if (apb_running) env.error("the apb traffic did not stop at the reset");
    env.apb.aborted = 1'b0;
    env.apb.read(apb_page, REG_CMD_STATUS, value);
    apb_first = env.apb.done_cycle;
    if (value != 0) env.error($sformatf("CMD_STATUS %h after reset, expected the reset value", value));
    env.wait_idle();
    if (reset_end < 0) begin
      env.error("no port became ready after the reset");
    end else begin
      $display("top_reset_mid: ports ready %0d cycles after rst_n rose", reset_end - released);
      for (int p = 0; p < 4; p++)
        if (env.agents[p].first_ar_hs != reset_end || env.agents[p].first_aw_hs != reset_end)
          env.error($sformatf(
                    "port %0d: first AR at +%0d and AW at +%0d, ready from +%0d",
                    p,
                    env.agents[p].first_ar_hs - released,
                    env.agents[p].first_aw_hs - released,
                    reset_end - released
                    ));
      if (apb_first != reset_end)
        env.error($sformatf(
                  "apb access offered in zeroization done at +%0d, ready from +%0d",
                  apb_first - released,
                  reset_end - released
                  ));
    end
    foreach (first_requests[i])
      if (first_requests[i].resp != 2'b10)
        env.error("a request after the reset was not refused, although its slot is free");

    foreach (slots[i]) begin
      env.bind_slot(slots[i], slots[i]);
      env.load_key(slots[i], k1[slots[i]], k2[slots[i]]);
    end
    for (int p = 0; p < 4; p++) traffic(p, 150, slots, 50, 15, 4, 1);
    finish();
  endtask
endclass

class smie_first_cycle_test extends smie_top_test;
  function new(string name);
    super.new(name);
  endfunction

  task run();
    bit [31:0] value;
    longint released;
    bit ready_in_reset = 1'b0;
    longint apb_done;

    // readiness while in reset
    @(posedge env.ctl.clk);
    #1;
    env.ctl.rst_n = 1'b0;
    repeat (6) begin
      @(negedge env.ctl.clk);
      for (int p = 0; p < 4; p++)
      if (env.up_vif[p].arready === 1'b1 || env.up_vif[p].awready === 1'b1 || env.up_vif[p].wready === 1'b1)
        ready_in_reset = 1'b1;
      if (env.apb.vif.pready === 1'b1) ready_in_reset = 1'b1;
    end
    if (ready_in_reset) env.error("a port is ready while in reset");
    @(posedge env.ctl.clk);
    #1;
    env.ctl.rst_n = 1'b1;
    released = env.ctl.cycle;
    for (int p = 0; p < 4; p++) begin
      env.agents[p].first_ar_hs = -1;
      env.agents[p].first_aw_hs = -1;
      env.agents[p].first_w_hs  = -1;
      void'(env.read(p, p, region(p, 0), p));
      void'(env.write(p, p, region(p, 1), p));
    end
    env.apb.read(0, REG_ID, value);
    apb_done = env.ctl.cycle;
    if (value != ID_VALUE) env.error($sformatf("id register %h", value));
    env.wait_idle();
    for (int p = 0; p < 4; p++) begin
      $display("top_first_cycle: port %0d first AR at +%0d, AW at +%0d, W at +%0d cycles", p,
               env.agents[p].first_ar_hs - released, env.agents[p].first_aw_hs - released,
               env.agents[p].first_w_hs - released);
      if (env.agents[p].first_ar_hs - released < 64) env.error("AR accepted during zeroization");
      if (env.agents[p].first_aw_hs - released < 64) env.error("AW accepted during zeroization");
    end
    $display("top_first_cycle: first APB access done at +%0d cycles", apb_done - released);

    env.setup_slot(1, 1);
    make_pool(1, 4);
    for (int p = 0; p < 4; p++) begin
      void'(env.read(p, 1, pools[1][p], 0));
      void'(env.write(p, 1, region(1, 50 + p), 0));
    end
    finish();
  endtask
endclass

class smie_dn_error_test extends smie_top_test;
  function new(string name);
    super.new(name);
  endfunction

  task run();
    env.setup_slot(1, 1);
    env.setup_slot(2, 2);
    make_pool(1, 16);
    make_pool(2, 8);
    for (int i = 0; i < 3; i++) begin
      env.ddr.rd_error_lines[pools[1][i]] = 1;
      env.sb.dn_rd_error[pools[1][i]] = 1'b1;
    end
    for (int i = 4; i < 6; i++) begin
      env.ddr.wr_error_lines[pools[1][i]] = 1;
      env.sb.dn_wr_error[pools[1][i]] = 1'b1;
    end
    for (int i = 0; i < 8; i++) begin
      if (i < 4) void'(env.read(i % 4, 1, pools[1][i], 0));
      else void'(env.write(i % 4, 1, pools[1][i], 0));
      void'(env.read((i + 1) % 4, 2, pick_line(2), 1));
    end
    finish();
  endtask
endclass

class smie_throughput_test extends smie_top_test;
  function new(string name);
    super.new(name);
    max_cycles = 400000;
  endfunction

  task run();
    real rate;
    longint span;
    for (int s = 1; s < 9; s++) begin
      env.setup_slot(s, s % 8, 4, 24, 12);
      make_pool(s, 1024);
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
    for (int p = 0; p < 4; p++) traffic(p, 5000, '{2 * p + 1, 2 * p + 2}, 50, 0, 32, 0);
    env.wait_idle();
    span = env.sb.last_answer - env.sb.first_arrival + 1;
    $display("%s: requests accepted at %0.3f per cycle", name,
             real'(env.sb.arrivals) / real'(env.sb.last_arrival - env.sb.first_arrival + 1));
    rate = 20000.0 / real'(span);

    // the target holds for random addresses (top_throughput), this pooled run has no target
    $display("%s: 20000 lines in %0d cycles, %0.3f lines per cycle with 1024-line pools", name,
             span, rate);
    $display("%s: downstream peak %0d reads and %0d writes in flight", name,
             env.ddr.max_rd_inflight, env.ddr.max_wr_inflight);
    env.print_turnaround(name);
    finish();
  endtask
endclass

class smie_latency_test extends smie_top_test;
  function new(string name);
    super.new(name);
    max_cycles = 400000;
  endfunction

  function void restart();
    env.ddr.r_hs_cycle.delete();
    env.ddr.r_offer_cycle.delete();
    env.sb.timings.delete();
  endfunction

  // the limit applies to the added latency, the figure from the handshake is shown beside it
  function void figures(string label, int limit);
    smie_sb_timing worst;
    longint worst_hs = 0;
    longint worst_offer = 0;
    real sum = 0.0;
    real sum_hs = 0.0;
    int count = env.sb.timings.size();
    int over = 0;
    int held = 0;
    int waited = 0;
    if (count == 0) begin
      env.error($sformatf("%s: no reads measured", label));
      return;
    end
    foreach (env.sb.timings[i]) begin
      smie_sb_timing timing = env.sb.timings[i];
      longint added = timing.added();
      if (worst == null || added > worst.added()) worst = timing;
      if (timing.from_handshake() > worst_hs) worst_hs = timing.from_handshake();
      if (timing.valid - timing.offer > worst_offer) worst_offer = timing.valid - timing.offer;
      sum += real'(added);
      sum_hs += real'(timing.from_handshake());
      if (added > longint'(limit)) over++;
      if (timing.offer != timing.handshake) held++;
      if (timing.turn > timing.offer) waited++;
    end
    $display("%s: %s, %0d reads, added latency worst %0d cycles, mean %0.1f, %0d above the target of at most %0d",
             name, label, count, worst.added(), sum / real'(count), over, limit);
    $display("%s: %s, from the downstream R handshake worst %0d cycles, mean %0.1f, %0d reads offered while RREADY was low",
             name, label, worst_hs, sum_hs / real'(count), held);
    $display("%s: %s, %0d reads counted from the release of their same-ID predecessor, worst %0d cycles from the first downstream RVALID alone",
             name, label, waited, worst_offer);
    $display("%s: %s, worst read port %0d id %0d line %0h, first downstream RVALID @%0d, downstream R handshake @%0d, predecessor released %s, upstream RVALID @%0d",
             name, label, worst.port, worst.id, worst.line, worst.offer, worst.handshake,
             worst.turn < 0 ? "never" : $sformatf("@%0d", worst.turn - 1), worst.valid);
    if (worst.added() > longint'(limit))
      env.error($sformatf("%s latency %0d above %0d, %0d of %0d reads", label, worst.added(), limit,
                          over, count));
  endfunction

  function void slow_memory();
    env.ddr.read_latency = 120;
    env.ddr.write_latency = 120;
    env.ddr.jitter = 0;
    env.ddr.out_of_order = 1'b0;
    back_pressure(100, 100);
  endfunction

  function void start_load();
    restart();
    env.sb.measure_latency = 1'b1;
    env.sb.turnaround_count = '{0, 0};
    env.sb.turnaround_sum = '{0, 0};
    env.sb.turnaround_max = '{0, 0};
    env.sb.first_arrival = -1;
    env.sb.arrivals = 0;
    for (int p = 0; p < 4; p++) begin
      env.sb.port_arrivals[p] = '{0, 0};
      env.sb.port_last_arrival[p] = '{0, 0};
    end
  endfunction

  // the engine must accept the load for the figure to count
  function void end_load(string label = "90% load", real offered = 0.9);
    real load;
    for (int p = 0; p < 4; p++)
      $display("%s: port %0d %0d reads until +%0d, %0d writes until +%0d", name, p,
               env.sb.port_arrivals[p][0],
               env.sb.port_last_arrival[p][0] - env.sb.first_arrival,
               env.sb.port_arrivals[p][1],
               env.sb.port_last_arrival[p][1] - env.sb.first_arrival);
    env.print_turnaround(name);
    load = real'(env.sb.arrivals) / real'(env.sb.last_arrival - env.sb.first_arrival + 1);
    $display("%s: %s, accepted load %0.3f lines per cycle of %0.3f offered (target at least %0.3f)",
             name, label, load, offered, offered - 0.02);
    if (load < offered - 0.02)
      env.error($sformatf("%s: load of %0.3f lines per cycle accepted, %0.3f offered", label, load,
                          offered));
    figures(label, 40);
  endfunction

  task run();
    int  slots[4][$];
    real start;
    slow_memory();

    // unloaded, one read at a time
    env.setup_slot(1, 1);
    make_pool(1, 64);
    restart();
    env.sb.measure_latency = 1'b1;
    for (int i = 0; i < 40; i++) begin
      smie_axi_item item = env.read(i % 4, 1, pools[1][i], i % 3);
      // memory latency, the 26-cycle release budget and 50 cycles to the downstream AR, 2x margin
      wait_answered(item, 2 * (env.ddr.read_latency + 26 + 50), $sformatf("lone read %0d", i));
      env.cycles(3);
    end
    figures("unloaded", 26);

    // about 90% load, three slots of different weights per port sharing ids
    env.sb.measure_latency = 1'b0;
    for (int p = 0; p < 4; p++) begin
      for (int k = 0; k < 3; k++) begin
        int s = 10 + 3 * p + k;
        env.setup_slot(s, 1 + p, k == 0 ? 1 : (k == 1 ? 3 : 7), 24, 12);
        back_wide(s);
        slots[p].push_back(s);
      end
    end
    env.wait_idle();
    start_load();

    // each port offers exactly 0.225 lines per cycle, one request at a random time in every 40/9
    // cycles, at random addresses
    start = real'(env.ctl.cycle + 4);
    for (int p = 0; p < 4; p++) begin
      for (int i = 0; i < 2000; i++) begin
        smie_axi_item item;
        int slot = slots[p][$urandom_range(2)];
        real due = start + 40.0 / 9.0 * (real'(i) + real'($urandom_range(999)) / 1000.0);
        if ($urandom_range(1) != 0) item = env.write(p, slot, wide_line(slot), $urandom_range(3));
        else item = env.read(p, slot, wide_line(slot), $urandom_range(3));
        item.not_before = longint'(due);
      end
    end
    env.wait_idle();
    end_load();
    finish();
  endtask
endclass

// reads in the first half of every 200 cycles and full writes in the second, so that the
// returned lines of one half meet the write tags of the next
class smie_latency_mixed_test extends smie_latency_test;
  int period          = 200;
  int requests        = 2000;
  int slots       [4] = '{1, 2, 3, 4};
  int ids             = 4;
  int phase_reads [4];
  int phase_writes[4];

  function new(string name);
    super.new(name);
  endfunction

  virtual task setup();
    slow_memory();
    for (int p = 0; p < 4; p++) begin
      env.setup_slot(slots[p], 1 + p, 4, 32, 16);
      back_wide(slots[p]);
    end
  endtask

  function void place(int port, longint base, longint due);
    smie_axi_item item;
    if ((due - base) % longint'(period) < longint'(period / 2)) begin
      item = env.read(port, slots[port], wide_line(slots[port]), $urandom_range(ids - 1));
      phase_reads[port]++;
    end else begin
      item = env.write(port, slots[port], wide_line(slots[port]), $urandom_range(ids - 1));
      phase_writes[port]++;
    end
    item.not_before = due;
  endfunction

  // each port places one request at a random cycle in every 40/9 cycles, and the span of the
  // load in cycles is returned
  virtual function real schedule(longint base);
    for (int p = 0; p < 4; p++)
      for (int i = 0; i < requests; i++) begin
        real offset = 40.0 / 9.0 * (real'(i) + real'($urandom_range(999)) / 1000.0);
        place(p, base, base + longint'(offset));
      end
    return 40.0 / 9.0 * real'(requests);
  endfunction

  task measure(string label);
    longint base;
    real span;
    int placed = 0;
    env.wait_idle();
    start_load();
    phase_reads = '{0, 0, 0, 0};
    phase_writes = '{0, 0, 0, 0};
    base = env.ctl.cycle + 4;
    span = schedule(base);
    for (int p = 0; p < 4; p++) begin
      $display("%s: %s, port %0d offers %0d reads and %0d full writes over %0d periods of %0d cycles",
               name, label, p, phase_reads[p], phase_writes[p],
               int'($ceil(span / real'(period))), period);
      placed += phase_reads[p] + phase_writes[p];
    end
    env.wait_idle();
    end_load(label, real'(placed) / span);
  endtask

  task run();
    setup();
    measure("90% load");
    finish();
  endtask
endclass

// the mixed load on slots of weight 1 with caps of 255 and 16 IDs, first with a memory that
// returns its due lines in a random order and then with one that returns them in order
class smie_latency_reorder_test extends smie_latency_mixed_test;
  int span_cycles = 6000;
  int permille    = 225;
  int reorder_runs = 4;

  function new(string name);
    super.new(name);
    slots = '{9, 18, 27, 36};
    ids   = 16;
  endfunction

  task setup();
    slow_memory();
    for (int p = 0; p < 4; p++) begin
      env.port_weight(p, 1);
      env.setup_slot(slots[p], p, 1, 255, 255);
      back_wide(slots[p]);
    end
  endtask

  function real schedule(longint base);
    for (int p = 0; p < 4; p++)
      for (int c = 0; c < span_cycles; c++)
        if ($urandom_range(999) < permille) place(p, base, base + longint'(c));
    return real'(span_cycles);
  endfunction

  task run();
    setup();
    env.ddr.out_of_order = 1'b1;
    for (int run_index = 1; run_index <= reorder_runs; run_index++)
      measure($sformatf("reordering memory, run %0d", run_index));
    env.ddr.out_of_order = 1'b0;
    measure("memory in order");
    finish();
  endtask
endclass

class smie_maint_cmds_test extends smie_top_test;
  function new(string name);
    super.new(name);
  endfunction

  task run();
    bit [31:0] value;
    int status;
    int result;
    env.setup_slot(1, 2);
    make_pool(1, 4);

    env.apb.read(0, REG_CONFIG, value);
    if (value[0] != env.has_search || value[1] != env.has_scrub)
      env.error($sformatf(
                "config %h, build has search %0d scrub %0d", value, env.has_search, env.has_scrub));
    for (int d = 0; d < 8; d++) begin
      env.apb.read(d, REG_ID, value);
      if (value != ID_VALUE) env.error($sformatf("page %0d id %h", d, value));
    end

    // init runs in both builds, correction and scrub answer unsupported without their unit
    env.apb.init_range(2, 1, {region(1, 64), 6'b0}, 16, status);
    if (status != int'(STATUS_OK)) env.error($sformatf("init_range status %0d", status));
    for (int i = 0; i < 16; i++) env.model.init_line(1, region(1, 64 + i));
    if (!env.has_search) begin
      env.apb.correct(2, 1, {pools[1][0], 6'b0}, 2, status, result);
      if (status != int'(STATUS_UNSUPPORTED) || result != int'(CORRECT_UNSUPPORTED))
        env.error($sformatf("correct status %0d result %0d", status, result));
    end
    env.apb.scrub_region(2, 1, {pools[1][0], 6'b0}, 4, status);
    if (status != int'(env.has_scrub ? STATUS_OK : STATUS_UNSUPPORTED))
      env.error($sformatf("scrub_region status %0d", status));
    env.apb.scrub_region(2, 1, {pools[1][0], 6'b0}, 0, status);
    if (status != int'(env.has_scrub ? STATUS_OK : STATUS_UNSUPPORTED))
      env.error($sformatf("scrub_region status %0d removing the region", status));

    // a command naming a slot of another domain is refused
    env.load_key(1, '1, '1, 5);
    env.release_slot(1, 6);
    env.apb.command(2, int'(CMD_NONE), status);
    if (status != int'(STATUS_BAD_ARG)) env.error($sformatf("opcode 0 status %0d", status));

    // keys never read back
    env.apb.read(2, REG_KEY1_0, value);
    if (value != 0) env.error("key register reads back");
    for (int i = 0; i < 4; i++) void'(env.read(i, 1, pools[1][i], 0));
    for (int i = 0; i < 4; i++) void'(env.read(i, 1, region(1, 64 + 5 * i), 1));
    finish();
  endtask
endclass
