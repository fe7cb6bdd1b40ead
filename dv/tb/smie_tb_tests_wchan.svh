class smie_wready_wvalid_test extends smie_protocol_test;
  function new(string name);
    super.new(name);
  endfunction

  // the agent sends the AW and follows the W handshake, the test raises WVALID itself
  function smie_axi_item held_write(int port, int slot, smie_line_addr_t line, int id);
    smie_axi_item item = env.write(port, slot, line, id);
    item.w_gap = 1 << 30;
    return item;
  endfunction

  function void raise_w(int port, smie_axi_item item);
    virtual smie_tb_up_if vif = env.up_vif[port];
    vif.wdata  = item.data[0];
    vif.wstrb  = item.strb;
    vif.wlast  = 1'b1;
    vif.wvalid = 1'b1;
  endfunction

  // W of ports 1 and 3 pending, the W-beat round robin still at its reset state that favours port 1
  task cross_port();
    virtual smie_tb_up_if vif1 = env.up_vif[1];
    virtual smie_tb_up_if vif3 = env.up_vif[3];
    smie_axi_item w1, w3;
    bit aw1, aw3, hs1, hs3;
    bit idle1, idle3, before1, before3, after1, after3;
    longint start, w1_cycle, w3_cycle;

    w1 = held_write(1, 1, pick_line(1), 1);
    w3 = held_write(3, 3, pick_line(3), 3);
    start = env.ctl.cycle;
    do begin
      @(negedge env.ctl.clk);
      aw1 |= vif1.awvalid === 1'b1 && vif1.awready === 1'b1;
      aw3 |= vif3.awvalid === 1'b1 && vif3.awready === 1'b1;
    end while (!(aw1 && aw3) && env.ctl.cycle - start < 100);
    if (!(aw1 && aw3)) begin
      env.error("AW of port 1 or 3 not taken");
      return;
    end

    // cycle after the later AW handshake, WVALID low on both ports
    @(posedge env.ctl.clk);
    #2;
    idle1 = vif1.wready === 1'b1;
    idle3 = vif3.wready === 1'b1;

    // port 3 raises WVALID, then port 1 between the edges
    raise_w(3, w3);
    #0.5;
    before1 = vif1.wready === 1'b1;
    before3 = vif3.wready === 1'b1;
    #0.5;
    raise_w(1, w1);
    #0.5;
    after1 = vif1.wready === 1'b1;
    after3 = vif3.wready === 1'b1;
    $display("%s: WREADY[1] and WREADY[3] %0d %0d with WVALID low, %0d %0d with WVALID[3] high",
             name, idle1, idle3, before1, before3);
    $display("%s: WREADY[1] and WREADY[3] %0d %0d with both high", name, after1, after3);
    if (!idle1 || !idle3)
      env.error($sformatf(
                "WREADY[1] %0d and WREADY[3] %0d in the cycle after the AW handshake, expected 1",
                idle1,
                idle3
                ));
    if (before3 != after3)
      env.error($sformatf(
                "s_axi_wready[3] went from %0d to %0d when s_axi_wvalid[1] rose", before3, after3));
    if (before1 != after1)
      env.error($sformatf(
                "s_axi_wready[1] went from %0d to %0d when s_axi_wvalid[1] rose", before1, after1));

    // a port with an empty W register takes its beat at the next edge
    w1_cycle = -1;
    w3_cycle = -1;
    start = env.ctl.cycle;
    while ((w1_cycle < 0 || w3_cycle < 0) && env.ctl.cycle - start < 100) begin
      @(negedge env.ctl.clk);
      hs1 = vif1.wvalid === 1'b1 && vif1.wready === 1'b1;
      hs3 = vif3.wvalid === 1'b1 && vif3.wready === 1'b1;
      if (hs1 && w1_cycle < 0) w1_cycle = env.ctl.cycle - start;
      if (hs3 && w3_cycle < 0) w3_cycle = env.ctl.cycle - start;
    end
    $display("%s: W of port 1 taken %0d and of port 3 %0d cycles after WVALID", name, w1_cycle,
             w3_cycle);
    if (w1_cycle != 0 || w3_cycle != 0)
      env.error($sformatf(
                "W of port 1 taken after %0d cycles and of port 3 after %0d, expected 0 and 0",
                w1_cycle,
                w3_cycle
                ));
    env.wait_idle();
  endtask

  // every AW of the ports first, then all their W at once
  task burst_of_beats(int ports[$], int per_port, longint span_limit);
    smie_axi_item items[$];
    longint first = -1, last = -1, taken = 0, start;
    foreach (ports[i])
      for (int k = 0; k < per_port; k++) items.push_back(held_write(ports[i], 1, pick_line(1), k));
    start = env.ctl.cycle;
    foreach (items[i]) while (!items[i].addr_done && env.ctl.cycle - start < 2000) env.cycles(1);
    env.cycles(2);
    foreach (items[i]) items[i].w_gap = 0;
    start = env.ctl.cycle;
    while (taken < items.size() && env.ctl.cycle - start < 2000) begin
      @(negedge env.ctl.clk);
      foreach (ports[i]) begin
        virtual smie_tb_up_if vif = env.up_vif[ports[i]];
        if (vif.wvalid === 1'b1 && vif.wready === 1'b1) begin
          if (first < 0) first = env.ctl.cycle;
          last = env.ctl.cycle;
          taken++;
        end
      end
    end
    $display("%s: %0d ports took %0d W beats in %0d cycles", name, ports.size(), taken,
             last - first + 1);
    if (taken != items.size() || last - first > span_limit)
      env.error($sformatf(
                "%0d of %0d W beats over %0d cycles, expected at most %0d",
                taken,
                items.size(),
                last - first + 1,
                span_limit + 1
                ));
    env.wait_idle();
  endtask

  task run_protocol();
    env.setup_slot(1, 1);
    env.setup_slot(3, 3);
    make_pool(1, 24);
    make_pool(3, 24);
    cross_port();
    burst_of_beats('{1}, 16, 15);
    burst_of_beats('{0, 1, 2, 3}, 12, 47);
    finish();
  endtask
endclass

class smie_comb_paths_test extends smie_protocol_test;
  localparam int UpInputs = 20;
  localparam int DnInputs = 12;
  localparam int NumInputs = 4 * UpInputs + DnInputs;
  localparam int UpOutputs = 12;
  localparam int DnOutputs = 19;
  localparam int NumOutputs = 4 * UpOutputs + DnOutputs;

  bit             watching;
  logic   [511:0] settled        [NumOutputs];
  logic   [511:0] saved          [ NumInputs];
  longint         cycles_watched;
  longint         changes;

  function new(string name);
    super.new(name);
  endfunction

  function string input_name(int k);
    string up[UpInputs] = '{
        "awid",
        "awaddr",
        "awlen",
        "awsize",
        "awburst",
        "awuser",
        "awvalid",
        "wdata",
        "wstrb",
        "wlast",
        "wvalid",
        "bready",
        "arid",
        "araddr",
        "arlen",
        "arsize",
        "arburst",
        "aruser",
        "arvalid",
        "rready"
    };
    string dn[DnInputs] = '{
        "awready",
        "wready",
        "bid",
        "bresp",
        "bvalid",
        "arready",
        "rid",
        "rdata",
        "rresp",
        "rlast",
        "ruser",
        "rvalid"
    };
    if (k < 4 * UpInputs) return $sformatf("s_axi_%s[%0d]", up[k%UpInputs], k / UpInputs);
    return $sformatf("m_axi_%s", dn[k-4*UpInputs]);
  endfunction

  function string output_name(int k);
    string up[UpOutputs] = '{
        "awready",
        "wready",
        "bid",
        "bresp",
        "bvalid",
        "arready",
        "rid",
        "rdata",
        "rresp",
        "rlast",
        "ruser",
        "rvalid"
    };
    string dn[DnOutputs] = '{
        "awid",
        "awaddr",
        "awlen",
        "awsize",
        "awburst",
        "awvalid",
        "wdata",
        "wstrb",
        "wlast",
        "wuser",
        "wvalid",
        "bready",
        "arid",
        "araddr",
        "arlen",
        "arsize",
        "arburst",
        "arvalid",
        "rready"
    };
    if (k < 4 * UpOutputs) return $sformatf("s_axi_%s[%0d]", up[k%UpOutputs], k / UpOutputs);
    return $sformatf("m_axi_%s", dn[k-4*UpOutputs]);
  endfunction

  function logic [511:0] get_input(int k);
    if (k < 4 * UpInputs) begin
      virtual smie_tb_up_if vif = env.up_vif[k/UpInputs];
      case (k % UpInputs)
        0: return 512'(vif.awid);
        1: return 512'(vif.awaddr);
        2: return 512'(vif.awlen);
        3: return 512'(vif.awsize);
        4: return 512'(vif.awburst);
        5: return 512'(vif.awuser);
        6: return 512'(vif.awvalid);
        7: return vif.wdata;
        8: return 512'(vif.wstrb);
        9: return 512'(vif.wlast);
        10: return 512'(vif.wvalid);
        11: return 512'(vif.bready);
        12: return 512'(vif.arid);
        13: return 512'(vif.araddr);
        14: return 512'(vif.arlen);
        15: return 512'(vif.arsize);
        16: return 512'(vif.arburst);
        17: return 512'(vif.aruser);
        18: return 512'(vif.arvalid);
        default: return 512'(vif.rready);
      endcase
    end else begin
      virtual smie_tb_dn_if dn = env.ddr.vif;
      case (k - 4 * UpInputs)
        0: return 512'(dn.awready);
        1: return 512'(dn.wready);
        2: return 512'(dn.bid);
        3: return 512'(dn.bresp);
        4: return 512'(dn.bvalid);
        5: return 512'(dn.arready);
        6: return 512'(dn.rid);
        7: return dn.rdata;
        8: return 512'(dn.rresp);
        9: return 512'(dn.rlast);
        10: return 512'(dn.ruser);
        default: return 512'(dn.rvalid);
      endcase
    end
  endfunction

  function void put_input(int k, logic [511:0] value);
    if (k < 4 * UpInputs) begin
      virtual smie_tb_up_if vif = env.up_vif[k/UpInputs];
      case (k % UpInputs)
        0: vif.awid = 8'(value);
        1: vif.awaddr = 40'(value);
        2: vif.awlen = 8'(value);
        3: vif.awsize = 3'(value);
        4: vif.awburst = 2'(value);
        5: vif.awuser = 6'(value);
        6: vif.awvalid = value[0];
        7: vif.wdata = value;
        8: vif.wstrb = 64'(value);
        9: vif.wlast = value[0];
        10: vif.wvalid = value[0];
        11: vif.bready = value[0];
        12: vif.arid = 8'(value);
        13: vif.araddr = 40'(value);
        14: vif.arlen = 8'(value);
        15: vif.arsize = 3'(value);
        16: vif.arburst = 2'(value);
        17: vif.aruser = 6'(value);
        18: vif.arvalid = value[0];
        default: vif.rready = value[0];
      endcase
    end else begin
      virtual smie_tb_dn_if dn = env.ddr.vif;
      case (k - 4 * UpInputs)
        0: dn.awready = value[0];
        1: dn.wready = value[0];
        2: dn.bid = 8'(value);
        3: dn.bresp = 2'(value);
        4: dn.bvalid = value[0];
        5: dn.arready = value[0];
        6: dn.rid = 8'(value);
        7: dn.rdata = value;
        8: dn.rresp = 2'(value);
        9: dn.rlast = value[0];
        10: dn.ruser = 64'(value);
        default: dn.rvalid = value[0];
      endcase
    end
  endfunction

  function logic [511:0] get_output(int k);
    if (k < 4 * UpOutputs) begin
      virtual smie_tb_up_if vif = env.up_vif[k/UpOutputs];
      case (k % UpOutputs)
        0: return 512'(vif.awready);
        1: return 512'(vif.wready);
        2: return 512'(vif.bid);
        3: return 512'(vif.bresp);
        4: return 512'(vif.bvalid);
        5: return 512'(vif.arready);
        6: return 512'(vif.rid);
        7: return vif.rdata;
        8: return 512'(vif.rresp);
        9: return 512'(vif.rlast);
        10: return 512'(vif.ruser);
        default: return 512'(vif.rvalid);
      endcase
    end else begin
      virtual smie_tb_dn_if dn = env.ddr.vif;
      case (k - 4 * UpOutputs)
        0: return 512'(dn.awid);
        1: return 512'(dn.awaddr);
        2: return 512'(dn.awlen);
        3: return 512'(dn.awsize);
        4: return 512'(dn.awburst);
        5: return 512'(dn.awvalid);
        6: return dn.wdata;
        7: return 512'(dn.wstrb);
        8: return 512'(dn.wlast);
        9: return 512'(dn.wuser);
        10: return 512'(dn.wvalid);
        11: return 512'(dn.bready);
        12: return 512'(dn.arid);
        13: return 512'(dn.araddr);
        14: return 512'(dn.arlen);
        15: return 512'(dn.arsize);
        16: return 512'(dn.arburst);
        17: return 512'(dn.arvalid);
        default: return 512'(dn.rready);
      endcase
    end
  endfunction

  function void settle();
    for (int k = 0; k < NumOutputs; k++) settled[k] = get_output(k);
  endfunction

  function void compare(string cause);
    for (int k = 0; k < NumOutputs; k++)
    if (get_output(k) !== settled[k]) begin
      changes++;
      violation($sformatf("%s to %s", cause, output_name(k)), $sformatf(
                "%s changed between clock edges with %s", output_name(k), cause));
    end
  endfunction

  // a random change with bit 0 always flipped, so that a single-bit input always changes
  function logic [511:0] flip_mask();
    logic [511:0] mask;
    for (int i = 0; i < 16; i++) mask[32*i+:32] = $urandom();
    mask[0] = 1'b1;
    return mask;
  endfunction

  // The masters, the memory and the APB driver change their inputs 1 ns after the edge and sample
  // at the falling edge. The outputs are taken before the change and compared after it, and in
  // the second half of the cycle every input is changed and restored again, all together and then
  // one at a time, before the next edge samples anything.
  task watch_paths();
    forever begin
      @(posedge env.ctl.clk);
      #0.5;
      if (env.ctl.rst_n !== 1'b1 || !watching) continue;
      settle();
      #1.5;
      compare("the inputs driven after the edge");
      settle();
      #3.5;

      for (int k = 0; k < NumInputs; k++) begin
        saved[k] = get_input(k);
        put_input(k, saved[k] ^ flip_mask());
      end
      #0.02;
      compare("every input changed");
      for (int k = 0; k < NumInputs; k++) put_input(k, saved[k]);

      for (int k = 0; k < NumInputs; k++) begin
        put_input(k, saved[k] ^ flip_mask());
        #0.02;
        compare(input_name(k));
        put_input(k, saved[k]);
      end
      #0.02;
      compare("every input restored");
      cycles_watched++;
    end
  endtask

  // reads, full and partial writes and a few bursts, W before and after its AW
  function void traffic_with_bursts(int port, int count, int slots[$]);
    for (int i = 0; i < count; i++) begin
      int slot = slots[$urandom_range(slots.size()-1)];
      smie_line_addr_t line = pick_line(slot);
      int id = $urandom_range(3);
      int kind = $urandom_range(99);
      if (kind < 5) begin
        smie_axi_item b = request($urandom_range(1), slot, line, id, 1 + $urandom_range(2));
        env.agents[port].push(b);
      end else if (kind < 50) begin
        bit [63:0] strb = $urandom_range(99) < 25 ? random_strobe() : '1;
        smie_axi_item w = env.write(port, slot, line, id, $urandom_range(4), strb);
        if ($urandom_range(99) < 30) w.w_gap = $urandom_range(6);
      end else begin
        void'(env.read(port, slot, line, id, $urandom_range(3)));
      end
    end
  endfunction

  task run_protocol();
    int slots[$] = '{1, 2, 3, 4};
    int per_port = 150;
    void'($value$plusargs("REQUESTS=%d", per_port));
    foreach (slots[i]) begin
      env.setup_slot(slots[i], 1 + i % 2, 1 + i, 255, 255);
      make_pool(slots[i], 24);
    end
    env.ddr.read_latency = 20;
    env.ddr.write_latency = 20;
    env.ddr.jitter = 20;
    back_pressure(70, 70);

    watching = 1'b1;
    fork
      watch_paths();
    join_none
    for (int p = 0; p < 4; p++) traffic_with_bursts(p, per_port, slots);
    env.wait_idle();
    watching = 1'b0;
    env.cycles(2);

    back_pressure(100, 100);
    finish();
    $display("%s: %0d cycles watched, %0d output changes between edges", name, cycles_watched,
             changes);
    if (cycles_watched < 1000) env.error($sformatf("only %0d cycles watched", cycles_watched));
  endtask
endclass
