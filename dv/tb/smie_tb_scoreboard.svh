class smie_sb_txn;
  int                      port;
  bit                      is_write;
  bit              [  7:0] id;
  bit              [ 39:0] addr;
  smie_line_addr_t         line;
  bit              [  7:0] len;
  int                      slot;
  bit              [ 63:0] strb;
  bit              [511:0] data;
  int                      wbeats;
  bit                      data_done;
  bit                      arrived;
  bit                      fuzzy;
  longint                  addr_cycle;
  longint                  arrival_cycle;
  int                      beats;
  smie_expect              exp;
  smie_mem_line_t          old_line;
  smie_mem_line_t          new_line;
  bit              [511:0] rdata;
  bit              [  1:0] rresp;
  bit                      ruser;
  bit              [  1:0] bresp;
  bit                      done;

  function string show();
    return $sformatf(
        "port %0d %s id %0d line %0h len %0d slot %0d",
        port,
        is_write ? string'("write") : string'("read"),
        id,
        line,
        len,
        slot
    );
  endfunction
endclass

// cycles of one measured read. A read that the memory returns before an earlier read of its port
// and ID waits for that read's release, and its count starts at the later of offer and turn
class smie_sb_timing;
  int                      port;
  bit              [  7:0] id;
  smie_line_addr_t         line;
  longint                  offer;
  longint                  handshake;
  longint                  turn;
  longint                  valid;

  function longint start();
    return offer > turn ? offer : turn;
  endfunction

  function longint added();
    return valid - start();
  endfunction

  function longint from_handshake();
    return valid - (handshake > turn ? handshake : turn);
  endfunction
endclass

// tests that change expectations at arrival extend this
class smie_sb_hook;
  virtual function void arrived(smie_sb_txn t);
  endfunction
endclass

class smie_scoreboard;
  smie_model                     model;
  smie_ddr_model                 ddr;
  virtual smie_tb_up_if          vif              [               4];
  virtual smie_tb_ctl_if         ctl;
  smie_sb_txn                    rd_pend          [               4][int]    [$];
  smie_sb_txn                    wr_pend          [               4][int]    [$];
  smie_sb_txn                    aw_wait          [               4]     [$];
  bit                    [511:0] early_data       [               4]     [$];
  bit                    [ 63:0] early_strb       [               4]     [$];
  bit                            early_last       [               4]     [$];
  bit                            slot_fuzzy       [              64];
  bit                            dn_rd_error      [smie_line_addr_t];
  bit                            dn_wr_error      [smie_line_addr_t];
  smie_mem_line_t                alts             [smie_line_addr_t]     [$];
  // Data of every write that arrived since the last reset. A reset can lose a later write of
  // the line after an earlier one has landed, and that earlier line may carry a tag of a key the
  // slot has had since, so only its data is compared.
  bit [511:0]                    written          [smie_line_addr_t]     [$];
  longint                        r_start          [               4];
  int                            errors;
  int                            open_count;
  longint                        last_progress;
  longint                        answered;
  longint                        first_arrival                                    = -1;
  longint                        last_arrival;
  longint                        port_arrivals    [               4]     [2];
  longint                        turnaround_sum   [               2];
  longint                        turnaround_count [               2];
  longint                        turnaround_max   [               2];
  longint                        port_last_arrival[               4]     [2];
  longint                        arrivals;
  longint                        last_answer;
  int                            max_errors_shown                                 = 20;
  string                         history          [smie_line_addr_t]     [$];
  smie_sb_hook                   hook;

  // WLAST is not checked by the engine, so a test may drive it anywhere
  bit                            wlast_free;

  // read timing while measuring, and the last upstream R handshake of every port and read ID
  bit                            measure_latency;
  smie_sb_timing                 timings          [               $];
  longint                        rd_release       [               4][int];

  // responses seen per port, and refusals, for tests that look at them
  longint                        port_answers     [               4];
  longint                        refusals;
  longint                        poisoned;

  // arrivals of each line in order, and mac slots of the answers while counting
  smie_sb_txn                    line_arrivals    [smie_line_addr_t]     [$];
  bit                            count_cost;
  longint                        port_cost        [               4];
  longint                        port_read_wait   [               4];
  longint                        port_reads       [               4];

  function new(smie_model reference_model, smie_ddr_model memory_model,
               virtual smie_tb_ctl_if ctl_vif);
    model = reference_model;
    ddr   = memory_model;
    ctl   = ctl_vif;
    for (int p = 0; p < 4; p++) r_start[p] = -1;
  endfunction

  function void error(string text);
    errors++;
    if (errors <= max_errors_shown) $display("ERROR sb @%0d: %s", ctl.cycle, text);
  endfunction

  function void show_history(smie_line_addr_t line);
    if (errors > max_errors_shown) return;
    if (history.exists(line)) foreach (history[line][i]) $display("    %s", history[line][i]);
    if (ddr.history.exists(line))
      foreach (ddr.history[line][i]) $display("    %s", ddr.history[line][i]);
  endfunction

  function void make_fuzzy(smie_sb_txn t);
    if (t.fuzzy) return;
    t.fuzzy = 1'b1;
    if (t.exp != null) fuzz_expect(t);
  endfunction

  // a write whose address came before the release but its data after is fuzzed on arrival
  function void fuzz_expect(smie_sb_txn t);
    t.exp.refuse_ok = 1'b1;
    if (t.exp.fault != null) t.exp.fault.optional = 1'b1;
    if (t.is_write && !t.exp.refused) begin
      alts[t.line].push_back(t.old_line);
      alts[t.line].push_back(t.new_line);
    end
  endfunction

  // every request of the slot still open may now be refused
  function void fuzz_slot(int slot);
    slot_fuzzy[slot] = 1'b1;
    for (int p = 0; p < 4; p++) begin
      foreach (rd_pend[p][id])
      foreach (rd_pend[p][id][i]) if (rd_pend[p][id][i].slot == slot) make_fuzzy(rd_pend[p][id][i]);
      foreach (wr_pend[p][id])
      foreach (wr_pend[p][id][i]) if (wr_pend[p][id][i].slot == slot) make_fuzzy(wr_pend[p][id][i]);
    end
  endfunction

  function int open_for_slot(int slot);
    int count = 0;
    for (int p = 0; p < 4; p++) begin
      foreach (rd_pend[p][id])
      foreach (rd_pend[p][id][i]) if (rd_pend[p][id][i].slot == slot) count++;
      foreach (wr_pend[p][id])
      foreach (wr_pend[p][id][i]) if (wr_pend[p][id][i].slot == slot) count++;
    end
    return count;
  endfunction

  function void unfuzz_slot(int slot);
    slot_fuzzy[slot] = 1'b0;
  endfunction

  function void arrive(smie_sb_txn t);
    t.arrived = 1'b1;
    t.arrival_cycle = ctl.cycle;
    if (first_arrival < 0) first_arrival = ctl.cycle;
    last_arrival = ctl.cycle;
    arrivals++;
    port_arrivals[t.port][t.is_write]++;
    port_last_arrival[t.port][t.is_write] = ctl.cycle;
    line_arrivals[t.line].push_back(t);
    if (t.len != 0) begin
      t.exp = model.burst();
    end else if (t.is_write) begin
      t.old_line = model.peek(t.line);
      t.exp = model.write(t.slot, t.line, t.data, t.strb);
      t.new_line = model.peek(t.line);
      written[t.line].push_back(t.new_line.data);
    end else begin
      t.exp = model.read(t.slot, t.line);
    end
    if (t.fuzzy) fuzz_expect(t);
    else if (slot_fuzzy[t.slot]) make_fuzzy(t);
    history[t.line].push_back($sformatf(
                              "@%0d arrival %s strb %h data %h -> resp %0d data %h",
                              ctl.cycle,
                              t.show(),
                              t.strb,
                              t.data[63:0],
                              t.exp.resp,
                              t.is_write ? t.new_line.data[63:0] : t.exp.data[63:0]
                              ));

    // downstream error injection on this line, one shot
    if (t.len == 0 && !t.exp.refused && !t.is_write && dn_rd_error.exists(t.line)) begin
      smie_fault_rec r;
      dn_rd_error.delete(t.line);
      if (t.exp.fault != null) t.exp.fault.optional = 1'b1;
      t.exp.resp = 2'b10;
      t.exp.check_data = 1'b0;
      t.exp.poison_any = 1'b1;
      r = model.file_fault(t.slot, t.line, 0, KIND_DN_READ);
      r.any_syndrome = 1'b1;
      t.exp.fault = r;
    end

    // a partial write whose own read fails downstream writes nothing and files DN_READ alone
    if (t.len == 0 && !t.exp.refused && t.is_write && t.strb != '1 && dn_rd_error.exists(t.line))
    begin
      bit [63:0] calc = model.tag_of(t.slot, t.line, t.old_line.data);
      dn_rd_error.delete(t.line);
      if (t.exp.fault != null) model.unfile(model.slots[t.slot].domain, t.exp.fault);
      t.exp.resp = 2'b10;
      model.mem[t.line] = t.old_line;
      t.new_line = t.old_line;
      t.exp.fault = model.file_fault(t.slot, t.line, $countones(calc ^ t.old_line.tag), KIND_DN_READ);
    end
    if (t.len == 0 && !t.exp.refused && t.is_write && t.exp.resp == 2'b00 && dn_wr_error.exists(
            t.line
        )) begin
      smie_fault_rec r;
      dn_wr_error.delete(t.line);
      t.exp.okay_ok = 1'b1;
      t.exp.resp = 2'b10;
      alts[t.line].push_back(t.old_line);
      model.mem[t.line] = t.old_line;
      r = model.file_fault(t.slot, t.line, 0, KIND_DN_WRITE);
      r.any_syndrome = 1'b1;
      t.exp.fault = r;
    end
    if (t.exp.refuse_ok && t.exp.fault != null) t.exp.fault.optional = 1'b1;
    if (hook != null) hook.arrived(t);
  endfunction

  function void add_wbeat(smie_sb_txn t, bit [511:0] data, bit [63:0] strb, bit last);
    if (t.wbeats == 0) begin
      t.data = data;
      t.strb = strb;
    end
    t.wbeats++;
    if (!wlast_free && last != (t.wbeats == int'(t.len) + 1))
      error($sformatf("wlast %0d on beat %0d of %s", last, t.wbeats, t.show()));
    if ((last && !wlast_free) || t.wbeats == int'(t.len) + 1) t.data_done = 1'b1;
  endfunction

  function void answered_one(smie_sb_txn t);
    if (t.arrived) begin
      longint cycles = ctl.cycle - t.arrival_cycle;
      turnaround_sum[t.is_write] += cycles;
      turnaround_count[t.is_write]++;
      if (cycles > turnaround_max[t.is_write]) turnaround_max[t.is_write] = cycles;
    end
    if (count_cost && t.exp != null && !t.exp.refused)
    begin
      port_cost[t.port] += (t.is_write && t.strb != '1) ? 2 : 1;
      if (!t.is_write) begin
        port_read_wait[t.port] += ctl.cycle - t.arrival_cycle;
        port_reads[t.port]++;
      end
    end
    t.done = 1'b1;
    open_count--;
    answered++;
    port_answers[t.port]++;
    last_progress = ctl.cycle;
    last_answer   = ctl.cycle;
  endfunction

  function void check_r(int p, bit [7:0] rid, bit [511:0] rdata, bit [1:0] rresp, bit rlast,
                        bit ruser);
    smie_sb_txn t;
    smie_expect e;
    if (!rd_pend[p].exists(int'(rid)) || rd_pend[p][int'(rid)].size() == 0) begin
      error($sformatf("port %0d: R with id %0d and no read open", p, rid));
      return;
    end
    t = rd_pend[p][int'(rid)][0];
    e = t.exp;
    t.beats++;
    if (t.beats == 1) begin
      t.rdata = rdata;
      t.rresp = rresp;
      t.ruser = ruser;
    end
    if (rlast != (t.beats == int'(t.len) + 1))
      error($sformatf("rlast %0d on beat %0d of %s", rlast, t.beats, t.show()));
    if (e.refused) begin
      if (rresp != 2'b10)
        error($sformatf("%s: expected a refusal, seen resp %0d", t.show(), rresp));
      refusals++;
    end else if (e.refuse_ok && rresp == 2'b10 && ruser == 1'b0) begin
      refusals++;
    end else if (e.fail_ok && rresp == 2'b10 && ruser == 1'b1) begin
      if (e.check_data && rdata != e.data)
        error($sformatf("%s: data differs, seen %h expected %h", t.show(), rdata[63:0], e.data[63:0]
              ));
      poisoned++;
    end else begin
      if (rresp != e.resp) error($sformatf("%s: resp %0d, expected %0d", t.show(), rresp, e.resp));
      if (!e.poison_any && ruser != e.poison)
        error($sformatf("%s: poison %0d, expected %0d", t.show(), ruser, e.poison));
      if (e.check_data && rdata != e.data) begin
        error($sformatf("%s: data differs, seen %h expected %h", t.show(), rdata[63:0], e.data[63:0]
              ));
        show_history(t.line);
      end
      if (ruser) poisoned++;
    end
    if (measure_latency && t.len == 0 && ddr.r_hs_cycle.exists(t.line)) begin
      smie_cycle_list list = ddr.r_hs_cycle[t.line];
      smie_cycle_list offers = ddr.r_offer_cycle[t.line];
      if (list.cycles.size() > 0) begin
        smie_sb_timing timing = new();
        timing.port = p;
        timing.id = rid;
        timing.line = t.line;
        timing.offer = offers.cycles.pop_front();
        timing.handshake = list.cycles.pop_front();
        timing.turn = rd_release[p].exists(int'(rid)) ? rd_release[p][int'(rid)] + 1 : -1;
        timing.valid = r_start[p];
        timings.push_back(timing);
      end
    end
    if (t.beats > int'(t.len)) begin
      void'(rd_pend[p][int'(rid)].pop_front());
      rd_release[p][int'(rid)] = ctl.cycle;
      answered_one(t);
    end
  endfunction

  function void check_b(int p, bit [7:0] bid, bit [1:0] bresp);
    smie_sb_txn t;
    smie_expect e;
    if (!wr_pend[p].exists(int'(bid)) || wr_pend[p][int'(bid)].size() == 0) begin
      error($sformatf("port %0d: B with id %0d and no write open", p, bid));
      return;
    end
    t = wr_pend[p][int'(bid)].pop_front();
    t.bresp = bresp;
    if (!t.arrived) begin
      error($sformatf("%s: B before its data was accepted", t.show()));
      answered_one(t);
      return;
    end
    e = t.exp;
    if (e.refused) begin
      if (bresp != 2'b10)
        error($sformatf("%s: expected a refusal, seen resp %0d", t.show(), bresp));
      refusals++;
    end else if (e.refuse_ok && bresp == 2'b10) begin
      refusals++;
    end else if (!(e.okay_ok && bresp == 2'b00) && bresp != e.resp) begin
      error($sformatf("%s: bresp %0d, expected %0d", t.show(), bresp, e.resp));
    end
    answered_one(t);
  endfunction

  // one cycle of all ports, sampled before the edge
  function void sample ();
    for (int p = 0; p < 4; p++) begin
      bit aw_hs = vif[p].awvalid === 1'b1 && vif[p].awready === 1'b1;
      bit w_hs = vif[p].wvalid === 1'b1 && vif[p].wready === 1'b1;
      bit ar_hs = vif[p].arvalid === 1'b1 && vif[p].arready === 1'b1;
      bit r_hs = vif[p].rvalid === 1'b1 && vif[p].rready === 1'b1;
      bit b_hs = vif[p].bvalid === 1'b1 && vif[p].bready === 1'b1;
      if (vif[p].rvalid === 1'b1 && r_start[p] < 0) r_start[p] = ctl.cycle;

      // writes arrive before reads of the same port and cycle
      if (aw_hs) begin
        smie_sb_txn t = new();
        t.port = p;
        t.is_write = 1'b1;
        t.id = vif[p].awid;
        t.addr = vif[p].awaddr;
        t.line = t.addr[39:6];
        t.len = vif[p].awlen;
        t.slot = int'(vif[p].awuser);
        t.addr_cycle = ctl.cycle;
        wr_pend[p][int'(t.id)].push_back(t);
        open_count++;
        while (early_data[p].size() > 0 && !t.data_done)
        add_wbeat(t, early_data[p].pop_front(), early_strb[p].pop_front(),
                  early_last[p].pop_front());
        if (t.data_done) arrive(t);
        else aw_wait[p].push_back(t);
      end
      if (w_hs) begin
        if (aw_wait[p].size() > 0) begin
          smie_sb_txn t = aw_wait[p][0];
          add_wbeat(t, vif[p].wdata, vif[p].wstrb, vif[p].wlast);
          if (t.data_done) begin
            void'(aw_wait[p].pop_front());
            arrive(t);
          end
        end else begin
          early_data[p].push_back(vif[p].wdata);
          early_strb[p].push_back(vif[p].wstrb);
          early_last[p].push_back(vif[p].wlast);
        end
      end
      if (ar_hs) begin
        smie_sb_txn t = new();
        t.port = p;
        t.id = vif[p].arid;
        t.addr = vif[p].araddr;
        t.line = t.addr[39:6];
        t.len = vif[p].arlen;
        t.slot = int'(vif[p].aruser);
        t.addr_cycle = ctl.cycle;
        rd_pend[p][int'(t.id)].push_back(t);
        open_count++;
        arrive(t);
      end

      if (r_hs) begin
        check_r(p, vif[p].rid, vif[p].rdata, vif[p].rresp, vif[p].rlast, vif[p].ruser);
        r_start[p] = -1;
      end
      if (b_hs) check_b(p, vif[p].bid, vif[p].bresp);
    end
  endfunction

  task run();
    forever begin
      @(negedge ctl.clk);
      if (ctl.rst_n === 1'b1) sample ();
    end
  endtask

  // open requests die with a reset, and memory is taken over from the controller after checking
  // that every line that differs carries a valid tag of its last writer
  function void reset_flush();
    smie_line_addr_t lines[$];
    for (int p = 0; p < 4; p++) begin
      rd_pend[p].delete();
      wr_pend[p].delete();
      aw_wait[p].delete();
      early_data[p].delete();
      early_strb[p].delete();
      early_last[p].delete();
      rd_release[p].delete();
      r_start[p] = -1;
    end
    open_count = 0;
    foreach (ddr.mem[l]) lines.push_back(l);
    foreach (model.mem[l]) if (!ddr.mem.exists(l)) lines.push_back(l);
    foreach (lines[i]) begin
      smie_mem_line_t m = model.peek(lines[i]);
      smie_mem_line_t d = ddr.peek(lines[i]);
      if (m != d) begin
        bit ok = 1'b0;
        if (alts.exists(lines[i]))
          foreach (alts[lines[i]][k]) if (alts[lines[i]][k] == d) ok = 1'b1;
        if (written.exists(lines[i]))
          foreach (written[lines[i]][k]) if (written[lines[i]][k] == d.data) ok = 1'b1;
        if (!ok && model.last_writer.exists(lines[i])) begin
          int s = model.last_writer[lines[i]];
          ok = model.usable(s) && model.tag_of(s, lines[i], d.data) == d.tag;
        end
        if (!ok)
          error($sformatf("line %0h after reset holds data not tagged by its writer", lines[i]));
        model.mem[lines[i]] = d;
      end
    end
    alts.delete();
    written.delete();
  endfunction

  // a fuzzy line must hold one of its outcomes, and the model then follows memory
  function void resolve();
    foreach (alts[l]) begin
      smie_mem_line_t d = ddr.peek(l);
      bit ok = 1'b0;
      foreach (alts[l][k]) if (alts[l][k] == d) ok = 1'b1;
      if (!ok) error($sformatf("line %0h holds none of its possible outcomes", l));
      model.mem[l] = d;
    end
    alts.delete();
  endfunction

  function void check_memory();
    resolve();
    foreach (model.mem[l]) begin
      smie_mem_line_t d = ddr.peek(l);
      if (d != model.mem[l]) begin
        error($sformatf(
              "line %0h: memory %h/%h, model %h/%h",
              l,
              d.data[63:0],
              d.tag,
              model.mem[l].data[63:0],
              model.mem[l].tag
              ));
        show_history(l);
      end
    end
    foreach (ddr.mem[l])
    if (!model.mem.exists(l)) error($sformatf("line %0h written but not by the model", l));
  endfunction

  function void check_closed();
    for (int p = 0; p < 4; p++) begin
      foreach (rd_pend[p][id])
      foreach (rd_pend[p][id][i]) error($sformatf("never answered: %s", rd_pend[p][id][i].show()));
      foreach (wr_pend[p][id])
      foreach (wr_pend[p][id][i]) error($sformatf("never answered: %s", wr_pend[p][id][i].show()));
      if (early_data[p].size() > 0)
        error($sformatf("port %0d: %0d write beats without address", p, early_data[p].size()));
    end
  endfunction
endclass
