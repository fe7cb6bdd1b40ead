class smie_protocol_test extends smie_search_test;
  typedef enum int {
    CountAr,
    CountAw,
    CountW,
    CountRBeat,
    CountREnd,
    CountB
  } count_e;

  // with strict_ready set, a request offered while its port has a free tracker must be taken
  bit             strict_ready;
  int             rd_open            [4];
  int             wr_open            [4];
  int             w_owed             [4] [$];
  longint         counts             [4] [6];
  longint         w_first            [4];
  longint         r_stalled          [4];
  longint         b_stalled          [4];
  int             violations[string];

  // responses offered and not yet taken, upstream and downstream
  bit             r_held             [4];
  bit     [  7:0] r_id               [4];
  bit     [511:0] r_data             [4];
  bit     [  1:0] r_resp             [4];
  bit             r_last             [4];
  bit             r_user             [4];
  bit             b_held             [4];
  bit     [  7:0] b_id               [4];
  bit     [  1:0] b_resp             [4];
  bit             dn_ar_held;
  bit     [  7:0] dn_ar_id;
  bit     [ 39:0] dn_ar_addr;
  bit             dn_aw_held;
  bit     [  7:0] dn_aw_id;
  bit     [ 39:0] dn_aw_addr;
  bit             dn_w_held;
  bit     [511:0] dn_w_data;
  bit     [ 63:0] dn_w_user;

  function new(string name);
    super.new(name);
  endfunction

  // each kind of violation is shown three times and counted always
  function void violation(string kind, string text);
    if (!violations.exists(kind)) violations[kind] = 0;
    violations[kind]++;
    if (violations[kind] <= 3) env.error(text);
  endfunction

  function longint count(int port, count_e kind);
    return counts[port][kind];
  endfunction

  function void clear_state();
    for (int p = 0; p < 4; p++) begin
      r_held[p]  = 1'b0;
      b_held[p]  = 1'b0;
      rd_open[p] = 0;
      wr_open[p] = 0;
      w_owed[p].delete();
    end
    dn_ar_held = 1'b0;
    dn_aw_held = 1'b0;
    dn_w_held  = 1'b0;
  endfunction

  function void check_port(int p);
    virtual smie_tb_up_if vif = env.up_vif[p];
    bit ar_hs = vif.arvalid === 1'b1 && vif.arready === 1'b1;
    bit aw_hs = vif.awvalid === 1'b1 && vif.awready === 1'b1;
    bit w_hs = vif.wvalid === 1'b1 && vif.wready === 1'b1;
    bit r_hs = vif.rvalid === 1'b1 && vif.rready === 1'b1;
    bit b_hs = vif.bvalid === 1'b1 && vif.bready === 1'b1;
    bit r_end = r_hs && vif.rlast === 1'b1;

    // an offered response stays unchanged until it is taken
    if (r_held[p] && (vif.rvalid !== 1'b1 || vif.rid !== r_id[p] || vif.rdata !== r_data[p] ||
                      vif.rresp !== r_resp[p] || vif.rlast !== r_last[p] || vif.ruser !== r_user[p]))
      violation($sformatf("r_stable_%0d", p), $sformatf(
                "port %0d: R of id %0d withdrawn or changed before its handshake", p, r_id[p]));
    if (b_held[p] && (vif.bvalid !== 1'b1 || vif.bid !== b_id[p] || vif.bresp !== b_resp[p]))
      violation($sformatf("b_stable_%0d", p), $sformatf(
                "port %0d: B of id %0d withdrawn or changed before its handshake", p, b_id[p]));
    r_held[p] = vif.rvalid === 1'b1 && vif.rready !== 1'b1;
    r_id[p]   = vif.rid;
    r_data[p] = vif.rdata;
    r_resp[p] = vif.rresp;
    r_last[p] = vif.rlast;
    r_user[p] = vif.ruser;
    b_held[p] = vif.bvalid === 1'b1 && vif.bready !== 1'b1;
    b_id[p]   = vif.bid;
    b_resp[p] = vif.bresp;
    if (r_held[p]) r_stalled[p]++;
    if (b_held[p]) b_stalled[p]++;

    // a tracker freed by a response is free from the next cycle on
    if (ar_hs && rd_open[p] >= 32)
      violation($sformatf("ar_over_%0d", p), $sformatf(
                "port %0d: AR taken with %0d reads open", p, rd_open[p]));
    if (aw_hs && wr_open[p] >= 16)
      violation($sformatf("aw_over_%0d", p), $sformatf(
                "port %0d: AW taken with %0d writes open", p, wr_open[p]));
    if (strict_ready && vif.arvalid === 1'b1 && vif.arready !== 1'b1 && rd_open[p] < 32)
      violation($sformatf("ar_free_%0d", p), $sformatf(
                "port %0d: ARREADY low with %0d of 32 reads open", p, rd_open[p]));
    if (strict_ready && vif.awvalid === 1'b1 && vif.awready !== 1'b1 && wr_open[p] < 16)
      violation($sformatf("aw_free_%0d", p), $sformatf(
                "port %0d: AWREADY low with %0d of 16 writes open", p, wr_open[p]));

    // W beats only for accepted AWs, an AW of the same cycle first
    if (aw_hs) w_owed[p].push_back(int'(vif.awlen) + 1);
    if (vif.wvalid === 1'b1 && w_owed[p].size() == 0) w_first[p]++;
    if (w_hs) begin
      if (w_owed[p].size() == 0) begin
        violation($sformatf("w_early_%0d", p), $sformatf("port %0d: W beat taken before its AW", p
                  ));
      end else begin
        w_owed[p][0]--;
        if (w_owed[p][0] == 0) void'(w_owed[p].pop_front());
      end
    end

    rd_open[p] += int'(ar_hs) - int'(r_end);
    wr_open[p] += int'(aw_hs) - int'(b_hs);
    counts[p][CountAr] += longint'(ar_hs);
    counts[p][CountAw] += longint'(aw_hs);
    counts[p][CountW] += longint'(w_hs);
    counts[p][CountRBeat] += longint'(r_hs);
    counts[p][CountREnd] += longint'(r_end);
    counts[p][CountB] += longint'(b_hs);
  endfunction

  // the engine's own requests downstream, one line of INCR, held until taken
  function void check_downstream();
    virtual smie_tb_dn_if dn = env.ddr.vif;
    if (dn_ar_held && (dn.arvalid !== 1'b1 || dn.arid !== dn_ar_id || dn.araddr !== dn_ar_addr))
      violation("dn_ar_stable", "downstream AR withdrawn or changed before its handshake");
    if (dn_aw_held && (dn.awvalid !== 1'b1 || dn.awid !== dn_aw_id || dn.awaddr !== dn_aw_addr))
      violation("dn_aw_stable", "downstream AW withdrawn or changed before its handshake");
    if (dn_w_held && (dn.wvalid !== 1'b1 || dn.wdata !== dn_w_data || dn.wuser !== dn_w_user))
      violation("dn_w_stable", "downstream W withdrawn or changed before its handshake");
    if (dn.arvalid === 1'b1 && (dn.arburst !== 2'd1 || dn.arlen !== 8'd0 || dn.arsize !== 3'd6))
      violation("dn_ar_fields", $sformatf(
                "downstream AR with len %0d size %0d burst %0d", dn.arlen, dn.arsize, dn.arburst));
    if (dn.awvalid === 1'b1 && (dn.awburst !== 2'd1 || dn.awlen !== 8'd0 || dn.awsize !== 3'd6))
      violation("dn_aw_fields", $sformatf(
                "downstream AW with len %0d size %0d burst %0d", dn.awlen, dn.awsize, dn.awburst));
    if (dn.wvalid === 1'b1 && (dn.wlast !== 1'b1 || dn.wstrb !== '1))
      violation("dn_w_fields", $sformatf("downstream W with wlast %0d strobe %h", dn.wlast, dn.wstrb
                ));
    dn_ar_held = dn.arvalid === 1'b1 && dn.arready !== 1'b1;
    dn_ar_id   = dn.arid;
    dn_ar_addr = dn.araddr;
    dn_aw_held = dn.awvalid === 1'b1 && dn.awready !== 1'b1;
    dn_aw_id   = dn.awid;
    dn_aw_addr = dn.awaddr;
    dn_w_held  = dn.wvalid === 1'b1 && dn.wready !== 1'b1;
    dn_w_data  = dn.wdata;
    dn_w_user  = dn.wuser;
  endfunction

  task watch_ports();
    clear_state();
    forever begin
      @(negedge env.ctl.clk);
      if (env.ctl.rst_n !== 1'b1) begin
        clear_state();
        continue;
      end
      for (int p = 0; p < 4; p++) check_port(p);
      check_downstream();
    end
  endtask

  task wait_count(int port, count_e kind, longint target, string what, int limit = 3000);
    longint start = env.ctl.cycle;
    while (count(port, kind) < target && env.ctl.cycle - start < longint'(limit)) env.cycles(1);
    if (count(port, kind) < target)
      env.error($sformatf("%s: %0d of %0d within %0d cycles", what, count(port, kind), target, limit
                ));
  endtask

  function smie_axi_item request(bit is_write, int slot, smie_line_addr_t line, int id,
                                 int len = 0);
    smie_axi_item item = new();
    item.is_write = is_write;
    item.id = 8'(id);
    item.addr = {line, 6'b0};
    item.slot = slot;
    item.len = 8'(len);
    return item;
  endfunction

  function void expect_in_order(smie_axi_item items[$], string what);
    for (int i = 1; i < items.size(); i++)
    if (!items[i].resp_done || !items[i-1].resp_done ||
          items[i].resp_cycle <= items[i-1].resp_cycle)
      env.error($sformatf(
                "%s: response %0d at %0d, not after response %0d at %0d",
                what,
                i,
                items[i].resp_cycle,
                i - 1,
                items[i-1].resp_cycle
                ));
  endfunction

  function void expect_before(smie_axi_item first, smie_axi_item later, string what);
    if (!first.resp_done || !later.resp_done || first.resp_cycle >= later.resp_cycle)
      env.error($sformatf(
                "%s: answered at %0d, the other at %0d", what, first.resp_cycle, later.resp_cycle));
  endfunction

  function void report_violations();
    int total = 0;
    longint seen = 0;
    for (int p = 0; p < 4; p++) begin
      $display("%s: port %0d took %0d AR, %0d AW, %0d W, %0d R and %0d B", name, p,
               counts[p][CountAr], counts[p][CountAw], counts[p][CountW], counts[p][CountRBeat],
               counts[p][CountB]);
      seen += counts[p][CountAr] + counts[p][CountAw];
    end
    if (seen == 0) env.error("the port monitor saw no handshake");
    foreach (violations[kind]) begin
      $display("%s: %0d cycles failed %s", name, violations[kind], kind);
      total += violations[kind];
    end
    $display("%s: %0d protocol checks failed", name, total);
  endfunction

  task run();
    search = new(env.model);
    fork
      watch_ports();
    join_none
    run_protocol();
    report_violations();
  endtask

  virtual task run_protocol();
  endtask
endclass

class smie_axi_bursts_test extends smie_protocol_test;
  typedef struct {
    longint   cycle;
    bit [7:0] id;
    bit [1:0] resp;
    bit       last;
    bit       user;
    bit       zero;
  } beat_t;
  beat_t beats[4][$];
  int    lens [4][$];

  function new(string name);
    super.new(name);
  endfunction

  task record();
    forever begin
      @(negedge env.ctl.clk);
      for (int p = 0; p < 4; p++) begin
        if (env.up_vif[p].rvalid === 1'b1 && env.up_vif[p].rready === 1'b1) begin
          beat_t b;
          b.cycle = env.ctl.cycle;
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

  function smie_axi_item burst(int port, bit is_write, int slot, int id, smie_line_addr_t line,
                               int len, int size = 6, int burst_type = 1, int low = 0);
    smie_axi_item item = request(is_write, slot, line, id, len);
    item.size = 3'(size);
    item.burst = 2'(burst_type);
    item.addr[5:0] = 6'(low);
    env.agents[port].push(item);
    if (!is_write) lens[port].push_back(len + 1);
    return item;
  endfunction

  // the beats of a read burst follow one another with nothing else of the port between them
  function void check_beats();
    for (int p = 0; p < 4; p++) begin
      int i = 0;
      int seen  [$];
      while (i < beats[p].size()) begin
        int n = 0;
        bit [7:0] id = beats[p][i].id;
        if (beats[p][i].last) begin
          i++;
          continue;
        end
        while (i < beats[p].size()) begin
          beat_t b = beats[p][i];
          n++;
          i++;
          if (b.id != id || b.resp != 2'b10 || b.user || !b.zero)
            env.error($sformatf(
                      "port %0d: beat %0d of a read burst of id %0d has id %0d resp %0d ruser %0d%s",
                      p,
                      n,
                      id,
                      b.id,
                      b.resp,
                      b.user,
                      b.zero ? "" : " and data"
                      ));
          if (b.last) break;
        end
        seen.push_back(n);
      end
      seen.sort();
      lens[p].sort();
      if (seen != lens[p])
        env.error($sformatf("port %0d: read bursts of %p beats, expected %p", p, seen, lens[p]));
    end
  endfunction

  task run_protocol();
    int read_lens[12] = '{1, 2, 3, 7, 15, 16, 31, 63, 127, 128, 254, 255};
    int write_lens[8] = '{1, 2, 15, 16, 63, 128, 254, 255};
    smie_axi_item bursts[$];
    smie_axi_item read_order[$];
    smie_axi_item write_order[$];
    smie_axi_item first_write, last_read, early_w;
    smie_line_addr_t held_read, held_write, between;
    env.setup_slot(1, 1, 4, 255, 255);
    make_pool(1, 64);
    back_pressure(50, 80);
    fork
      record();
    join_none

    // read bursts of every size and burst type between single reads of the same id
    for (int i = 0; i < 12; i++) begin
      int p = i % 4;
      void'(env.read(p, 1, pools[1][i], i % 3));
      bursts.push_back(burst(
                       p, 1'b0, 1, i % 3, region(1, 100 + i), read_lens[i], i % 8, i % 4, 13 * i));
      void'(env.read(p, 1, pools[1][12+i], i % 3));
    end

    // write bursts, each W beat taken and answered with one B
    for (int i = 0; i < 8; i++) begin
      int p = i % 4;
      bursts.push_back(
          burst(p, 1'b1, 1, 3, region(1, 120 + i), write_lens[i], (i + 3) % 8, (i + 1) % 4, 7 * i));
      void'(env.write(p, 1, pools[1][24+i], 3));
    end

    // bursts of a slot without a binding
    bursts.push_back(burst(0, 1'b0, 9, 2, region(9, 0), 4));
    bursts.push_back(burst(1, 1'b1, 9, 2, region(9, 1), 4));

    // a read burst waits for a slow read of its id and a write burst for a slow partial write
    held_read = pools[1][40];
    env.ddr.hold_read(held_read, 600);
    read_order.push_back(env.read(2, 1, held_read, 4));
    read_order.push_back(burst(2, 1'b0, 1, 4, region(1, 140), 5));
    read_order.push_back(env.read(2, 1, pools[1][41], 4));
    bursts.push_back(read_order[1]);
    held_write = pools[1][42];
    env.ddr.hold_read(held_write, 600);
    write_order.push_back(env.write(3, 1, held_write, 4, 0, random_strobe()));
    write_order.push_back(burst(3, 1'b1, 1, 4, region(1, 141), 3));
    write_order.push_back(env.write(3, 1, pools[1][43], 4));
    bursts.push_back(write_order[1]);

    // a write burst whose W beats are offered long before its AW
    early_w = burst(0, 1'b1, 1, 8, region(1, 142), 7);
    early_w.gap = 400;
    bursts.push_back(early_w);

    // bursts between a write and a read of one line change nothing
    between = pools[1][44];
    first_write = env.write(1, 1, between, 5);
    bursts.push_back(burst(2, 1'b1, 1, 6, between, 2));
    bursts.push_back(burst(0, 1'b0, 1, 6, between, 1));
    last_read = env.read(3, 1, between, 5, 60);
    finish();

    foreach (bursts[i])
      if (!bursts[i].resp_done || bursts[i].resp != 2'b10)
        env.error(
            $sformatf(
            "burst %0d of len %0d answered %0d, expected SLVERR", i, bursts[i].len, bursts[i].resp
            ));
    for (int l = 100; l <= 142; l++)
      if (env.ddr.touched.exists(region(1, l)))
        env.error($sformatf("burst line %0h reached the memory", region(1, l)));
    for (int l = 0; l < 2; l++)
      if (env.ddr.touched.exists(region(9, l)))
        env.error($sformatf("line %0h of the unbound slot reached the memory", region(9, l)));
    if (env.ddr.aw_count[between] != 1)
      env.error($sformatf("line %0h written %0d times", between, env.ddr.aw_count[between]));
    expect_okay(first_write, "write before the bursts");
    expect_okay(last_read, "read after the bursts");
    expect_in_order(read_order, "id 4 reads and read burst on port 2");
    expect_in_order(write_order, "id 4 writes and write burst on port 3");
    if (w_first[0] < 100)
      env.error($sformatf("W of port 0 waited for its AW only %0d cycles", w_first[0]));
    check_beats();
  endtask
endclass

class smie_axi_fields_test extends smie_protocol_test;
  function new(string name);
    super.new(name);
  endfunction

  task run_protocol();
    smie_axi_item odd[$];
    smie_axi_item partial[$];
    smie_axi_item full[$];
    bit [63:0] patterns[$];
    smie_line_addr_t far_lines[4] = '{'1, '0, 34'h1000_0000, 34'h2_1234_5678};
    int next = 0;
    env.setup_slot(0, 0);
    env.setup_slot(63, 7);
    make_pool(0, 40);
    make_pool(63, 100);
    env.ddr.read_latency  = 30;
    env.ddr.write_latency = 30;
    back_pressure(80, 80);

    // every AxSIZE and AxBURST, and low address bits, on writes and on the reads behind them
    for (int i = 0; i < 32; i++) begin
      smie_axi_item w = env.write(i % 4, 0, pools[0][i], i % 5);
      smie_axi_item r = env.read((i + 1) % 4, 0, pools[0][i], i % 5, 20);
      w.size = 3'(i % 8);
      w.burst = 2'(i / 8);
      w.addr[5:0] = 6'(7 * i + 1);
      r.size = 3'(7 - i % 8);
      r.burst = 2'(3 - i / 8);
      r.addr[5:0] = 6'(63 - 2 * i);
      odd.push_back(w);
      odd.push_back(r);
    end

    // the first and last lines and lines above 4 GB, at unaligned addresses
    foreach (far_lines[i]) begin
      smie_axi_item w = env.write(i, 0, far_lines[i], 7);
      smie_axi_item r = env.read((i + 2) % 4, 0, far_lines[i], 7, 30);
      w.addr[5:0] = 6'(9 * i + 5);
      r.addr[5:0] = 6'(63 - i);
      odd.push_back(w);
      odd.push_back(r);
    end

    // strobes: each byte alone, all but one, none, alternating, halves and scattered
    for (int k = 0; k < 64; k++) patterns.push_back(64'h1 << k);
    patterns.push_back(~64'h1);
    patterns.push_back(~(64'h1 << 63));
    patterns.push_back(~(64'h1 << 31));
    patterns.push_back('0);
    patterns.push_back(64'h5555_5555_5555_5555);
    patterns.push_back(64'hAAAA_AAAA_AAAA_AAAA);
    patterns.push_back(64'h8000_0000_0000_0001);
    patterns.push_back(64'h0000_0000_FFFF_FFFF);
    patterns.push_back(64'hFFFF_FFFF_0000_0000);
    patterns.push_back(64'h0101_0101_0101_0101);
    patterns.push_back(64'h0000_FFFF_0000_FFFF);
    for (int k = 0; k < 8; k++) patterns.push_back(random_strobe());
    foreach (patterns[i]) begin
      smie_axi_item w = env.write(i % 4, 63, pools[63][i], 2 + i % 3, 0, patterns[i]);
      void'(env.read((i + 3) % 4, 63, pools[63][i], 1, 12));

      // a narrow size and an unaligned address move no lane
      if (i % 5 == 0) begin
        w.size = 3'(i % 6);
        w.addr[5:0] = 6'(i);
      end
      partial.push_back(w);
      next = i + 1;
    end
    for (int i = next; i < next + 4; i++) begin
      full.push_back(env.write(i % 4, 63, pools[63][i], 1));
      void'(env.read((i + 1) % 4, 63, pools[63][i], 1, 12));
    end
    finish();

    foreach (odd[i])
      if (!odd[i].resp_done || odd[i].resp != 2'b00 || odd[i].poison)
        env.error($sformatf(
                  "%s of line %0h size %0d burst %0d low bits %0h answered %0d",
                  odd[i].is_write ? "write" : "read",
                  odd[i].line(),
                  odd[i].size,
                  odd[i].burst,
                  odd[i].addr[5:0],
                  odd[i].resp
                  ));

    // a partial write reads and writes its line once, a full write only writes it
    foreach (partial[i]) begin
      smie_line_addr_t l = partial[i].line();
      expect_okay(partial[i], $sformatf("partial write with strobe %h", partial[i].strb));
      if (env.ddr.ar_count[l] != 2 || env.ddr.aw_count[l] != 1)
        env.error($sformatf(
                  "partial write with strobe %h: line read %0d and written %0d times, expected 2 and 1",
                  partial[i].strb,
                  env.ddr.ar_count[l],
                  env.ddr.aw_count[l]
                  ));
    end
    foreach (full[i]) begin
      smie_line_addr_t l = full[i].line();
      expect_okay(full[i], "full write");
      if (env.ddr.ar_count[l] != 1 || env.ddr.aw_count[l] != 1)
        env.error($sformatf(
                  "full write: line read %0d and written %0d times, expected 1 and 1",
                  env.ddr.ar_count[l],
                  env.ddr.aw_count[l]
                  ));
    end
  endtask
endclass

class smie_axi_trackers_test extends smie_protocol_test;
  localparam int Port = 1;
  localparam int Slot = 3;

  function new(string name);
    super.new(name);
  endfunction

  function void expect_waiting(string what, longint taken, longint wanted, logic valid,
                               logic ready);
    if (taken != wanted) env.error($sformatf("%s: %0d taken, expected %0d", what, taken, wanted));
    if (valid !== 1'b1 || ready !== 1'b0)
      env.error($sformatf("%s: the next request is not held (valid %b ready %b)", what, valid, ready
                ));
  endfunction

  // one response taken at a time, each of which must let exactly one waiting request in
  task take_one(bit is_write);
    longint earlier = count(Port, is_write ? CountB : CountREnd);
    if (is_write) env.agents[Port].bready_pct = 100;
    else env.agents[Port].rready_pct = 100;
    wait_count(Port, is_write ? CountB : CountREnd, earlier + 1, "a response taken");
    if (is_write) env.agents[Port].bready_pct = 0;
    else env.agents[Port].rready_pct = 0;
    env.cycles(30);
  endtask

  task reads_at_limit();
    longint base = count(Port, CountAr);
    longint ends = count(Port, CountREnd);
    env.agents[Port].rready_pct = 0;
    for (int i = 0; i < 36; i++) void'(env.read(Port, Slot, pools[Slot][i], i % 8));
    wait_count(Port, CountAr, base + 32, "reads taken with RREADY low");
    env.cycles(300);
    expect_waiting("reads with RREADY low", count(Port, CountAr) - base, 32,
                   env.up_vif[Port].arvalid, env.up_vif[Port].arready);
    for (int k = 0; k < 3; k++) begin
      take_one(1'b0);
      expect_waiting($sformatf("reads after %0d responses", count(Port, CountREnd) - ends), count(
                     Port, CountAr) - base, 32 + (count(Port, CountREnd) - ends),
                     env.up_vif[Port].arvalid, env.up_vif[Port].arready);
    end
    env.agents[Port].rready_pct = 100;
    env.wait_idle();
  endtask

  task writes_at_limit();
    smie_axi_item writes[$];
    smie_axi_item other;
    longint base = count(Port, CountAw);
    longint ends = count(Port, CountB);
    env.agents[Port].bready_pct = 0;
    for (int i = 0; i < 20; i++) writes.push_back(env.write(Port, Slot, pools[Slot][40+i], i % 4));
    wait_count(Port, CountAw, base + 16, "writes taken with BREADY low");
    env.cycles(300);
    expect_waiting("writes with BREADY low", count(Port, CountAw) - base, 16,
                   env.up_vif[Port].awvalid, env.up_vif[Port].awready);

    // the queued lines reach the memory and a read of another port sees the last one
    for (int i = 0; i < 16; i++)
      if (dn_lands(writes[i].line()) != 1)
        env.error($sformatf("write %0d not in memory while its B waits", i));
    other = env.read(2, Slot, writes[15].line(), 9);
    wait_answer(other, "read of a line whose write waits for BREADY");
    expect_okay(other, "read of a line whose write waits for BREADY");
    for (int k = 0; k < 3; k++) begin
      take_one(1'b1);
      expect_waiting($sformatf("writes after %0d responses", count(Port, CountB) - ends), count(
                     Port, CountAw) - base, 16 + (count(Port, CountB) - ends),
                     env.up_vif[Port].awvalid, env.up_vif[Port].awready);
    end
    env.agents[Port].bready_pct = 100;
    env.wait_idle();
  endtask

  // writes whose W has not come in hold their trackers and nothing else
  task writes_without_data();
    smie_axi_item writes[$];
    smie_axi_item reads[$];
    longint base = count(Port, CountAw);
    longint w_base = count(Port, CountW);
    longint arrived = env.sb.port_arrivals[Port][1];
    for (int i = 0; i < 18; i++) writes.push_back(env.write(Port, Slot, pools[Slot][64+i], i % 4));
    writes[0].w_gap = 1500;
    for (int i = 0; i < 8; i++) reads.push_back(env.read(Port, Slot, pools[Slot][90+i], i));
    env.cycles(1000);
    expect_waiting("writes without data", count(Port, CountAw) - base, 16, env.up_vif[Port].awvalid,
                   env.up_vif[Port].awready);
    if (count(Port, CountW) != w_base) env.error("a W beat was taken before its data was offered");
    if (env.sb.port_arrivals[Port][1] != arrived) env.error("a write arrived without its data");
    foreach (reads[i])
      if (!reads[i].resp_done) env.error($sformatf("read %0d waits behind writes without data", i));
    env.wait_idle();
  endtask

  // a burst holds its tracker until its last response beat
  task bursts_at_limit();
    longint base = count(Port, CountAr);
    longint ends = count(Port, CountREnd);
    longint w_base;
    env.agents[Port].rready_pct = 0;
    for (int i = 0; i < 32; i++)
      env.agents[Port].push(request(1'b0, Slot, region(Slot, 300 + i), i % 8, 3));
    for (int i = 0; i < 2; i++) void'(env.read(Port, Slot, pools[Slot][100+i], 9));
    wait_count(Port, CountAr, base + 32, "read bursts taken with RREADY low");
    env.cycles(300);
    expect_waiting("read bursts", count(Port, CountAr) - base, 32, env.up_vif[Port].arvalid,
                   env.up_vif[Port].arready);
    for (int beat = 0; beat < 4; beat++) begin
      longint earlier = count(Port, CountRBeat);
      env.agents[Port].rready_pct = 100;
      wait_count(Port, CountRBeat, earlier + 1, "a burst beat taken");
      env.agents[Port].rready_pct = 0;
      env.cycles(30);
      expect_waiting($sformatf("read bursts after %0d beats", beat + 1), count(Port, CountAr
                     ) - base, count(Port, CountREnd) == ends ? 32 : 33, env.up_vif[Port].arvalid,
                     env.up_vif[Port].arready);
    end
    env.agents[Port].rready_pct = 100;
    env.wait_idle();

    base = count(Port, CountAw);
    w_base = count(Port, CountW);
    env.agents[Port].bready_pct = 0;
    for (int i = 0; i < 16; i++)
      env.agents[Port].push(request(1'b1, Slot, region(Slot, 400 + i), i % 4, 2));
    for (int i = 0; i < 2; i++) void'(env.write(Port, Slot, pools[Slot][110+i], 5));
    wait_count(Port, CountAw, base + 16, "write bursts taken with BREADY low");
    env.cycles(300);
    expect_waiting("write bursts", count(Port, CountAw) - base, 16, env.up_vif[Port].awvalid,
                   env.up_vif[Port].awready);
    if (count(Port, CountW) - w_base != 48)
      env.error($sformatf("%0d W beats of 16 bursts of 3 taken", count(Port, CountW) - w_base));
    env.agents[Port].bready_pct = 100;
    env.wait_idle();
  endtask

  task run_protocol();
    env.setup_slot(Slot, 2, 4, 255, 255);
    make_pool(Slot, 120);
    env.ddr.read_latency = 40;
    env.ddr.write_latency = 40;
    strict_ready = 1'b1;
    reads_at_limit();
    writes_at_limit();
    writes_without_data();
    bursts_at_limit();
    finish();
    for (int i = 400; i < 416; i++)
      if (env.ddr.touched.exists(region(Slot, i))) env.error("a write burst reached the memory");
  endtask
endclass

class smie_axi_id_order_test extends smie_protocol_test;
  localparam int Slot = 2;
  localparam int Unbound = 9;
  localparam int Hold = 800;

  function new(string name);
    super.new(name);
  endfunction

  task run_protocol();
    smie_axi_item reads[4][$];
    smie_axi_item writes[4][$];
    smie_axi_item low_ids[4][$];
    smie_axi_item high_ids[4][$];
    smie_axi_item other_read[4];
    smie_axi_item other_write[4];
    smie_axi_item mixed_read[4];
    smie_axi_item mixed_write[4];
    smie_axi_item refused[$];
    env.setup_slot(Slot, 1, 4, 255, 255);
    make_pool(Slot, 200);
    env.ddr.read_latency  = 40;
    env.ddr.write_latency = 40;
    for (int p = 0; p < 4; p++) begin
      int base = 40 * p;

      // same-ID reads: a slow one, a refusal, a failing line and a quick one
      env.ddr.hold_read(pools[Slot][base], Hold);
      env.flip(pools[Slot][base+2], '{5 + p}, '{});
      reads[p].push_back(env.read(p, Slot, pools[Slot][base], 7));
      reads[p].push_back(env.read(p, Unbound, region(Unbound, base + 1), 7));
      reads[p].push_back(env.read(p, Slot, pools[Slot][base+2], 7));
      reads[p].push_back(env.read(p, Slot, pools[Slot][base+3], 7));
      refused.push_back(reads[p][1]);
      other_read[p] = env.read(p, Slot, pools[Slot][base+4], 8);

      // the lowest and highest id
      env.ddr.hold_read(pools[Slot][base+5], Hold);
      low_ids[p].push_back(env.read(p, Slot, pools[Slot][base+5], 0));
      low_ids[p].push_back(env.read(p, Slot, pools[Slot][base+6], 0));
      env.ddr.hold_read(pools[Slot][base+7], Hold);
      high_ids[p].push_back(env.read(p, Slot, pools[Slot][base+7], 255));
      high_ids[p].push_back(env.read(p, Slot, pools[Slot][base+8], 255));

      // same-ID writes: a slow partial write, a refusal, a full write and a failing partial write
      env.ddr.hold_read(pools[Slot][base+10], Hold);
      env.flip(pools[Slot][base+13], '{}, '{3 + p});
      writes[p].push_back(env.write(p, Slot, pools[Slot][base+10], 7, 0, random_strobe()));
      writes[p].push_back(env.write(p, Unbound, region(Unbound, base + 11), 7));
      writes[p].push_back(env.write(p, Slot, pools[Slot][base+12], 7));
      writes[p].push_back(env.write(p, Slot, pools[Slot][base+13], 7, 0, random_strobe()));
      other_write[p] = env.write(p, Slot, pools[Slot][base+14], 9);

      // a read and a write of one id
      env.ddr.hold_read(pools[Slot][base+20], Hold);
      mixed_read[p]  = env.read(p, Slot, pools[Slot][base+20], 10);
      mixed_write[p] = env.write(p, Slot, pools[Slot][base+21], 10);
    end
    finish();

    for (int p = 0; p < 4; p++) begin
      expect_in_order(reads[p], $sformatf("port %0d: id 7 reads", p));
      expect_in_order(writes[p], $sformatf("port %0d: id 7 writes", p));
      expect_in_order(low_ids[p], $sformatf("port %0d: id 0 reads", p));
      expect_in_order(high_ids[p], $sformatf("port %0d: id 255 reads", p));
      expect_before(other_read[p], reads[p][0], $sformatf(
                    "port %0d: id 8 read behind a slow id 7 read", p));
      expect_before(other_write[p], writes[p][0], $sformatf(
                    "port %0d: id 9 write behind a slow id 7 partial write", p));
      expect_before(mixed_write[p], mixed_read[p], $sformatf(
                    "port %0d: id 10 write behind a slow id 10 read", p));
      if (reads[p][2].resp != 2'b10 || !reads[p][2].poison)
        env.error($sformatf("port %0d: read of a damaged line not poisoned", p));
      if (writes[p][3].resp != 2'b10)
        env.error($sformatf("port %0d: partial write of a damaged line answered OKAY", p));
    end
    foreach (refused[i]) expect_refused(refused[i], $sformatf("read %0d of an unbound slot", i));
    random_streams();
  endtask

  // three ids per port with refusals, failing and passing lines, and a memory answering late and
  // out of order, so that a response out of its id order shows as a wrong answer
  task random_streams();
    smie_axi_item streams[4][2][3][$];
    for (int i = 160; i < 176; i++) env.flip(pools[Slot][i], '{$urandom_range(511)}, '{});
    env.ddr.jitter = 200;
    for (int p = 0; p < 4; p++)
      for (int i = 0; i < 120; i++) begin
        int id = $urandom_range(2);
        int pick = $urandom_range(99);
        smie_line_addr_t damaged_line = pools[Slot][160+$urandom_range(15)];
        smie_line_addr_t good_line = pools[Slot][176+$urandom_range(23)];
        smie_axi_item item;
        if (pick < 15) item = env.read(p, Unbound, region(Unbound, 200 + i), 20 + id);
        else if (pick < 30) item = env.read(p, Slot, damaged_line, 20 + id);
        else if (pick < 50) item = env.read(p, Slot, good_line, 20 + id);
        else if (pick < 62) item = env.write(p, Unbound, region(Unbound, 200 + i), 20 + id);
        else if (pick < 75) item = env.write(p, Slot, damaged_line, 20 + id, 0, random_strobe());
        else if (pick < 88) item = env.write(p, Slot, good_line, 20 + id);
        else item = env.write(p, Slot, good_line, 20 + id, 0, random_strobe());
        streams[p][item.is_write][id].push_back(item);
      end
    finish();
    for (int p = 0; p < 4; p++)
      for (int w = 0; w < 2; w++)
        for (int id = 0; id < 3; id++)
          expect_in_order(streams[p][w][id], $sformatf(
                          "port %0d: id %0d %s", p, 20 + id, w != 0 ? "writes" : "reads"));
  endtask
endclass

class smie_axi_backpressure_test extends smie_protocol_test;
  bit toggling;

  function new(string name);
    super.new(name);
  endfunction

  task toggle_ready();
    int rates[4] = '{0, 5, 30, 100};
    while (toggling) begin
      for (int p = 0; p < 4; p++) begin
        env.agents[p].rready_pct = rates[$urandom_range(3)];
        env.agents[p].bready_pct = rates[$urandom_range(3)];
      end
      env.cycles(150 + $urandom_range(200));
    end
  endtask

  // AW delays let W come first, W delays let AW come first
  function void mixed_traffic(int port, int count, int slots[$]);
    for (int i = 0; i < count; i++) begin
      int slot = slots[$urandom_range(slots.size()-1)];
      smie_line_addr_t line = pick_line(slot);
      int id = $urandom_range(5);
      if ($urandom_range(99) < 45) begin
        bit [63:0] strb = $urandom_range(99) < 20 ? random_strobe() : '1;
        smie_axi_item w = env.write(port, slot, line, id, $urandom_range(8), strb);
        if ($urandom_range(99) < 30) w.w_gap = $urandom_range(12);
      end else begin
        void'(env.read(port, slot, line, id, $urandom_range(4)));
      end
    end
  endfunction

  function bit others_idle(int stalled);
    for (int p = 0; p < 4; p++) if (p != stalled && !env.agents[p].idle_now()) return 1'b0;
    return 1'b1;
  endfunction

  task run_protocol();
    int slots[$] = '{1, 2, 3, 4};
    smie_axi_item held_writes[$];
    smie_axi_item late_read;
    longint start;
    longint ar_base, aw_base, arrived;
    foreach (slots[i]) begin
      env.setup_slot(slots[i], 1 + i % 2, 1 + i, 255, 255);
      make_pool(slots[i], 24);
    end
    env.ddr.read_latency = 60;
    env.ddr.write_latency = 40;
    env.ddr.jitter = 40;
    env.ddr.arready_pct = 75;
    env.ddr.awready_pct = 75;
    env.ddr.wready_pct = 75;

    // ready rates of the masters changed every few hundred cycles, stalls included
    toggling = 1'b1;
    fork
      toggle_ready();
    join_none
    for (int p = 0; p < 4; p++) mixed_traffic(p, 250, slots);
    env.wait_idle();
    toggling = 1'b0;
    back_pressure(100, 100);
    finish();
    for (int p = 0; p < 4; p++) begin
      $display("%s: port %0d held R for %0d cycles and B for %0d, W waited for its AW %0d cycles",
               name, p, r_stalled[p], b_stalled[p], w_first[p]);
      if (r_stalled[p] == 0 || b_stalled[p] == 0 || w_first[p] == 0)
        env.error($sformatf("port %0d: back-pressure or early W never seen", p));
    end

    // one port full and stalled, while the other three go on
    ar_base = count(1, CountAr);
    aw_base = count(1, CountAw);
    arrived = env.sb.port_arrivals[1][1];
    env.agents[1].rready_pct = 0;
    env.agents[1].bready_pct = 0;
    for (int i = 0; i < 40; i++) begin
      env.preload(1, region(1, 200 + i), smie_rand512());
      void'(env.read(1, 1, region(1, 200 + i), i % 4));
    end
    for (int i = 0; i < 20; i++) held_writes.push_back(env.write(1, 2, region(2, 200 + i), i % 4));
    wait_count(1, CountAr, ar_base + 32, "reads of the stalled port");
    wait_count(1, CountAw, aw_base + 16, "writes of the stalled port");
    start = env.ctl.cycle;
    while (env.sb.port_arrivals[1][1] < arrived + 16 && env.ctl.cycle - start < 3000) env.cycles(1);
    env.cycles(100);
    if (rd_open[1] != 32 || wr_open[1] != 16)
      env.error($sformatf("stalled port holds %0d reads and %0d writes", rd_open[1], wr_open[1]));
    late_read = env.read(2, 2, held_writes[15].line(), 3);
    for (int p = 0; p < 4; p++) if (p != 1) mixed_traffic(p, 100, '{1, 3, 4});
    start = env.ctl.cycle;
    while (!others_idle(1) && env.ctl.cycle - start < 20000) env.cycles(1);
    if (!others_idle(1)) env.error("the other ports did not finish while port 1 stalled");
    expect_okay(late_read, "read of a line whose write waits for BREADY on another port");
    if (rd_open[1] != 32 || wr_open[1] != 16)
      env.error($sformatf(
                "stalled port holds %0d reads and %0d writes after the others finished",
                rd_open[1],
                wr_open[1]
                ));
    env.agents[1].rready_pct = 100;
    env.agents[1].bready_pct = 100;
    finish();
  endtask
endclass

class smie_search_lanes_test extends smie_protocol_test;
  localparam int Page = 4;
  localparam int Slot = 30;

  int              index;
  smie_line_addr_t fixed   [$];
  smie_line_addr_t unfixed [$];
  longint          shortest     = -1;

  function new(string name);
    super.new(name);
  endfunction

  function void damage_line(smie_line_addr_t line, int data_bits[$], int tag_bits[$]);
    env.preload(Slot, line, smie_rand512());
    clean[line] = env.model.peek(line);
    env.flip(line, data_bits, tag_bits);
  endfunction

  task lane_case(smie_line_addr_t line, int max_weight, int data_bits[$], int tag_bits[$],
                 string what);
    int intended = data_bits.size() + tag_bits.size() <= max_weight ? int'(CORRECT_FIXED) :
        int'(CORRECT_NONE);
    longint raw_r = -1;
    damage_line(line, data_bits, tag_bits);
    start_job(Page, Slot, line, max_weight, data_bits);
    if (expected[Page].code != intended)
      env.error($sformatf("%s: model predicts %s", what, expected[Page].show()));
    wait_job(Page);

    // all 513 masks of limit 1 are tested, at most one per cycle
    if (env.ddr.r_hs_cycle.exists(
            line
        ) && env.ddr.r_hs_cycle[line].cycles.size() > resp_before[Page])
      raw_r = env.ddr.r_hs_cycle[line].cycles[resp_before[Page]];
    if (raw_r < 0) begin
      env.error($sformatf("%s: no raw read answered", what));
    end else if (max_weight == 1) begin
      longint taken = job_end[Page] - raw_r;
      if (shortest < 0 || taken < shortest) shortest = taken;
      if (taken < 513)
        env.error($sformatf(
                  "%s: result %0d cycles after the raw line, fewer than 513 masks", what, taken));
    end
    check_job(Page, what);
    if (intended == int'(CORRECT_FIXED)) fixed.push_back(line);
    else unfixed.push_back(line);
  endtask

  function smie_line_addr_t next_line();
    index++;
    return region(Slot, index);
  endfunction

  task run_protocol();
    int data_edges[8] = '{7, 8, 63, 64, 255, 256, 383, 384};
    int tag_edges [6] = '{0, 7, 8, 31, 32, 56};
    smie_axi_item merge, after;
    env.setup_slot(Slot, Page);

    // one flip on either side of a byte, word and block edge, and in each tag byte
    foreach (data_edges[i])
      lane_case(next_line(), 1, '{data_edges[i]}, '{}, $sformatf("data bit %0d", data_edges[i]));
    foreach (tag_edges[i])
      lane_case(next_line(), 1, '{}, '{tag_edges[i]}, $sformatf("tag bit %0d", tag_edges[i]));

    // more flips than the limit
    lane_case(next_line(), 1, '{127, 128}, '{}, "data bits 127 and 128, limit 1");
    lane_case(next_line(), 1, '{}, '{0, 63}, "tag bits 0 and 63, limit 1");
    lane_case(next_line(), 0, '{}, '{8, 9}, "tag bits 8 and 9, limit 0");
    lane_case(next_line(), 0, '{256}, '{}, "data bit 256, limit 0");
    lane_case(next_line(), 0, '{}, '{32}, "tag bit 32, limit 0");
    lane_case(next_line(), 1, '{255, 256, 257}, '{}, "data bits 255 to 257, limit 1");
    lane_case(next_line(), 1, '{}, '{1, 2, 3}, "tag bits 1 to 3, limit 1");
    lane_case(next_line(), 1, '{384}, '{0, 1}, "data bit 384 and tag bits 0 and 1, limit 1");
    lane_case(next_line(), 1, '{63, 64}, '{32}, "data bits 63 and 64 and tag bit 32, limit 1");

    // lines named through ARG_BASE_HI, the last line of the address space among them
    lane_case('1, 1, '{200}, '{}, "data bit 200 of the last line");
    lane_case(34'h400_0000, 1, '{}, '{9}, "tag bit 9 of the line at 4 GB");
    lane_case(34'h2_1234_5678, 1, '{511}, '{}, "data bit 511 of a line above 4 GB");
    lane_case('0, 1, '{0}, '{}, "data bit 0 of line 0");
    $display(
        "%s: %0d lines fixed, %0d left, a limit 1 result at least %0d cycles after the raw line",
        name, fixed.size(), unfixed.size(), shortest);

    // lines left as they were still fail, fixed ones read clean
    foreach (unfixed[i]) void'(env.read(i % 4, Slot, unfixed[i], 6));
    read_back(fixed);

    // a partial write merges into the corrected line
    merge = env.write(1, Slot, fixed[0], 2, 0, 64'h0000_00FF_0000_FF00);
    after = env.read(2, Slot, fixed[0], 2, 20);
    finish();
    expect_okay(merge, "partial write of a fixed line");
    expect_okay(after, "read after a partial write of a fixed line");
  endtask
endclass

class smie_key_staging_test extends smie_protocol_test;
  smie_blk_t zero       = '0;
  int        next_line;

  function new(string name);
    super.new(name);
  endfunction

  task stage(int page, smie_blk_t k1, smie_blk_t k2);
    for (int w = 0; w < 4; w++) begin
      env.apb.write(page, REG_KEY1_0 + 12'(4 * w), k1[32*w+:32]);
      env.apb.write(page, REG_KEY2_0 + 12'(4 * w), k2[32*w+:32]);
    end
  endtask

  // KEY_LOAD with whatever the page holds staged, then a line whose landed tag names the keys
  task bare_key_load(int page, int slot, smie_blk_t k1, smie_blk_t k2, string what);
    int status;
    smie_axi_item w, r;
    smie_line_addr_t line = region(slot, next_line++);
    smie_mem_line_t  landed;
    env.apb.write(page, REG_ARG_SLOT, 32'(slot));
    env.apb.command(page, int'(CMD_KEY_LOAD), status);
    if (status != int'(STATUS_OK)) env.error($sformatf("%s: KEY_LOAD status %0d", what, status));
    env.model.load_key(slot, k1, k2);
    w = env.write(0, slot, line, 1);
    env.wait_idle();
    r = env.read(1, slot, line, 1);
    env.wait_idle();
    landed = env.ddr.peek(line);
    if (landed.data != w.data[0] || landed.tag != tag_under(k1, k2, line, w.data[0]))
      env.error($sformatf(
                "%s: line %0h landed with tag %h, expected %h",
                what,
                line,
                landed.tag,
                tag_under(
                    k1, k2, line, w.data[0]
                )
                ));
    expect_okay(r, what);
  endtask

  task expect_command(int page, int opcode, int expected, string what);
    int status;
    env.apb.command(page, opcode, status);
    if (status != expected)
      env.error($sformatf("%s: status %0d, expected %0d", what, status, expected));
  endtask

  task run_protocol();
    smie_blk_t k1 = random_key();
    smie_blk_t k2 = random_key();
    env.bind_slot(5, 0);
    env.bind_slot(6, 3);
    env.bind_slot(7, 3);
    env.setup_slot(8, 4);

    // a SLOT_BIND or SLOT_RELEASE handed to the key store takes the staged keys with it
    stage(0, k1, k2);
    env.bind_slot(5, 0, 2, 8, 8);
    bare_key_load(0, 5, zero, zero, "KEY_LOAD after a SLOT_BIND on the host page");
    stage(3, k1, k2);
    env.bind_slot(6, 3, 4, 24, 12, 3);
    bare_key_load(3, 6, zero, zero, "KEY_LOAD after a SLOT_BIND refused on page 3");
    stage(3, k1, k2);
    env.release_slot(8, 3);
    bare_key_load(3, 7, zero, zero, "KEY_LOAD after a SLOT_RELEASE refused on page 3");
    stage(3, k1, k2);
    env.release_slot(7, 3);
    env.sb.unfuzz_slot(7);
    env.bind_slot(7, 3);
    bare_key_load(3, 7, zero, zero, "KEY_LOAD after a SLOT_RELEASE on page 3");

    // commands that the key store does not run leave them staged
    k1 = random_key();
    k2 = random_key();
    stage(3, k1, k2);
    expect_command(3, int'(CMD_FAULT_POP), int'(STATUS_OK), "FAULT_POP on page 3");
    expect_command(3, int'(CMD_PORT_WEIGHT), int'(STATUS_NOT_OWNER), "PORT_WEIGHT on page 3");
    expect_command(3, 0, int'(STATUS_BAD_ARG), "opcode 0 on page 3");
    env.apb.write(3, REG_ARG_SLOT, 32'd6);
    env.apb.write(3, REG_ARG_LINES, 32'd0);
    expect_command(3, int'(CMD_INIT_RANGE), int'(STATUS_BAD_ARG),
                   "INIT_RANGE of zero lines on page 3");
    if (env.has_search) begin
      env.apb.write(3, REG_ARG_SLOT, 32'd8);
      expect_command(3, int'(CMD_CORRECT), int'(STATUS_NOT_OWNER),
                     "CORRECT of another domain's slot");
    end
    bare_key_load(3, 6, k1, k2, "KEY_LOAD after commands outside the key store");
    finish();
  endtask
endclass
