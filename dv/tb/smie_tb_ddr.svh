function automatic bit [511:0] smie_rand512();
  bit [511:0] v;
  for (int w = 0; w < 16; w++) v[32*w+:32] = $urandom();
  return v;
endfunction

class smie_cycle_list;
  longint cycles[$];
endclass

class smie_ddr_op;
  bit              [7:0] id;
  smie_line_addr_t       line;
  longint                due;
  bit                    error;
  bit            [  1:0] resp;
  longint                start_cycle;
  longint                offer_cycle  = -1;
  longint                done_cycle   = -1;
  bit            [511:0] data;
  bit            [ 63:0] tag;
endclass

// bits flipped in the array as a chosen write lands, told from other writes by its data
class smie_ddr_flip;
  bit [511:0] data;
  bit [511:0] data_mask;
  bit [ 63:0] tag_mask;
endclass

class smie_ddr_model;
  virtual smie_tb_dn_if          vif;
  virtual smie_tb_ctl_if         ctl;
  smie_mem_line_t                mem             [smie_line_addr_t];
  bit                            touched         [smie_line_addr_t];
  int                            read_latency                            = 40;
  int                            write_latency                           = 40;
  int                            jitter                                  = 0;

  // spread of the write latency, -1 taking the read spread, and a write latency counted from
  // the AW handshake rather than from the cycle in which address and data are both in
  int                            write_jitter                            = -1;
  bit                            write_from_aw;

  bit                            out_of_order                            = 1'b1;
  int                            arready_pct                             = 100;
  int                            awready_pct                             = 100;
  int                            wready_pct                              = 100;
  smie_model                     backing;

  // responses a test holds back, all reads or writes, or those of a line until a cycle
  bit                            hold_reads;
  bit                            hold_writes;
  longint                        hold_until      [smie_line_addr_t];

  // Reads of the lines in return_order are answered in that order, each also after its own hold.
  // The head is answered ahead of every other due read, so that a test sets the pace.
  smie_line_addr_t               return_order    [               $];
  int                            ordered         [smie_line_addr_t];

  // error injection on chosen lines, one shot each
  int                            rd_error_lines  [smie_line_addr_t];
  int                            wr_error_lines  [smie_line_addr_t];

  // response code of an injected error (SLVERR unless set), and an R beat without RLAST, one shot
  bit                    [  1:0] rd_error_resp   [smie_line_addr_t];
  bit                    [  1:0] wr_error_resp   [smie_line_addr_t];
  bit                            rlast_low       [smie_line_addr_t];
  smie_ddr_flip                  land_flips      [smie_line_addr_t] [$];

  // one-shot hold of the R of a chosen read of a line, after hold_skip reads of it pass
  int                            hold_skip       [smie_line_addr_t];
  int                            hold_cycles     [smie_line_addr_t];
  smie_ddr_op                    held            [               $];

  smie_ddr_op                    reads           [               $];
  smie_ddr_op                    aws             [               $];
  bit                    [511:0] wdata_q         [               $];
  bit                    [ 63:0] wtag_q          [               $];
  bit                    [ 63:0] wstrb_q         [               $];
  smie_ddr_op                    writes          [               $];
  smie_ddr_op                    r_cur;
  smie_ddr_op                    b_cur;
  int                            rd_inflight;
  int                            wr_inflight;
  int                            max_rd_inflight;
  int                            max_wr_inflight;
  int                            errors;
  smie_cycle_list                r_hs_cycle      [smie_line_addr_t];
  smie_cycle_list                r_offer_cycle   [smie_line_addr_t];
  longint                        reads_done;
  longint                        last_activity;
  string                         history         [smie_line_addr_t] [$];
  longint                        writes_done;
  int                            ar_count        [smie_line_addr_t];
  int                            aw_count        [smie_line_addr_t];
  longint                        land_cycles     [smie_line_addr_t] [$];
  longint                        b_cycles        [smie_line_addr_t] [$];

  // every downstream read and write in handshake order, while trace is set
  bit                            trace;
  smie_ddr_op                    rd_trace        [               $];
  smie_ddr_op                    wr_trace        [               $];

  function new(virtual smie_tb_dn_if dn_vif, virtual smie_tb_ctl_if ctl_vif);
    vif = dn_vif;
    ctl = ctl_vif;
  endfunction

  function void error(string text);
    $display("ERROR ddr @%0d: %s", ctl.cycle, text);
    errors++;
  endfunction

  function smie_mem_line_t peek(smie_line_addr_t line);
    smie_mem_line_t l;
    if (mem.exists(line)) return mem[line];
    if (backing != null) return backing.backing(line);
    l.data = '0;
    l.tag  = '0;
    return l;
  endfunction

  function void flip(smie_line_addr_t line, int data_bits[$], int tag_bits[$]);
    smie_mem_line_t l = peek(line);
    foreach (data_bits[i]) l.data[data_bits[i]] = ~l.data[data_bits[i]];
    foreach (tag_bits[i]) l.tag[tag_bits[i]] = ~l.tag[tag_bits[i]];
    mem[line] = l;
  endfunction

  function void idle();
    vif.arready = 1'b0;
    vif.awready = 1'b0;
    vif.wready = 1'b0;
    vif.rvalid = 1'b0;
    vif.bvalid = 1'b0;
    vif.rid = '0;
    vif.rdata = '0;
    vif.rresp = '0;
    vif.rlast = 1'b0;
    vif.ruser = '0;
    vif.bid = '0;
    vif.bresp = '0;
  endfunction

  // the controller is reset with the block, its array keeps its contents
  function void flush();
    reads.delete();
    aws.delete();
    wdata_q.delete();
    wtag_q.delete();
    wstrb_q.delete();
    writes.delete();
    r_cur = null;
    b_cur = null;
    rd_inflight = 0;
    wr_inflight = 0;
    hold_skip.delete();
    hold_cycles.delete();
    held.delete();
  endfunction

  function void hold_read(smie_line_addr_t line, int cycles, int skip = 0);
    hold_cycles[line] = cycles;
    hold_skip[line] = skip;
  endfunction

  // held reads are answered from now on, in any order with the others
  function void release_held();
    foreach (held[i]) if (held[i].done_cycle < 0 && held[i].due > ctl.cycle) held[i].due = ctl.cycle;
    held.delete();
  endfunction

  function int held_open();
    int count = 0;
    foreach (held[i]) if (held[i].done_cycle < 0) count++;
    return count;
  endfunction

  function bit held_line(smie_line_addr_t line);
    return hold_until.exists(line) && hold_until[line] > ctl.cycle;
  endfunction

  function void order_read(smie_line_addr_t line);
    return_order.push_back(line);
    ordered[line]++;
  endfunction

  function bit in_turn(smie_line_addr_t line);
    return !ordered.exists(line) || return_order[0] == line;
  endfunction

  function int pick(ref smie_ddr_op q[$], input bit hold, input bit is_read = 1'b0);
    int ready[$];
    if (hold) return -1;
    foreach (q[i])
      if (q[i].due <= ctl.cycle && !held_line(q[i].line) && (!is_read || in_turn(q[i].line)))
      begin
        if (is_read && ordered.exists(q[i].line)) return i;
        ready.push_back(i);
      end
    if (ready.size() == 0) return -1;
    if (!out_of_order) return ready[0];
    return ready[$urandom_range(ready.size()-1)];
  endfunction

  function longint delay(int latency, int spread);
    return ctl.cycle + longint'(latency) + (spread > 0 ? longint'($urandom_range(spread)) : 0);
  endfunction

  task run();
    bit ar_hs, aw_hs, w_hs, r_hs, b_hs;
    idle();
    forever begin
      @(negedge vif.clk);
      if (ctl.rst_n !== 1'b1) begin
        flush();
        @(posedge vif.clk);
        #1;
        idle();
        continue;
      end
      ar_hs = vif.arvalid === 1'b1 && vif.arready;
      aw_hs = vif.awvalid === 1'b1 && vif.awready;
      w_hs  = vif.wvalid === 1'b1 && vif.wready;
      r_hs  = vif.rvalid && vif.rready === 1'b1;
      b_hs  = vif.bvalid && vif.bready === 1'b1;

      if (ar_hs || aw_hs || w_hs || r_hs || b_hs) last_activity = ctl.cycle;
      if (vif.rvalid && r_cur != null && r_cur.offer_cycle < 0) r_cur.offer_cycle = ctl.cycle;
      if (ar_hs) begin
        smie_ddr_op op = new();
        op.id   = vif.arid;
        op.line = vif.araddr[39:6];
        op.due  = delay(read_latency, jitter);
        op.start_cycle = ctl.cycle;
        if (hold_cycles.exists(op.line)) begin
          if (hold_skip[op.line] > 0) begin
            hold_skip[op.line]--;
          end else begin
            op.due = ctl.cycle + longint'(hold_cycles[op.line]);
            held.push_back(op);
            hold_cycles.delete(op.line);
            hold_skip.delete(op.line);
          end
        end
        if (trace) rd_trace.push_back(op);
        if (vif.arlen != 0 || vif.arsize != 3'd6 || vif.araddr[5:0] != 0)
          error($sformatf("read len %0d size %0d addr %0h", vif.arlen, vif.arsize, vif.araddr));
        touched[op.line] = 1'b1;
        ar_count[op.line]++;
        history[op.line].push_back($sformatf("@%0d dn AR id %0d", ctl.cycle, op.id));
        reads.push_back(op);
        rd_inflight++;
        if (rd_inflight > 128) error("more than 128 reads in flight");
        if (rd_inflight > max_rd_inflight) max_rd_inflight = rd_inflight;
      end
      if (aw_hs) begin
        smie_ddr_op op = new();
        op.id   = vif.awid;
        op.line = vif.awaddr[39:6];
        if (vif.awlen != 0 || vif.awsize != 3'd6 || vif.awaddr[5:0] != 0)
          error($sformatf("write len %0d size %0d addr %0h", vif.awlen, vif.awsize, vif.awaddr));
        op.start_cycle = ctl.cycle;
        if (trace) wr_trace.push_back(op);
        touched[op.line] = 1'b1;
        aw_count[op.line]++;
        aws.push_back(op);
        wr_inflight++;
        if (wr_inflight > 64) error("more than 64 writes in flight");
        if (wr_inflight > max_wr_inflight) max_wr_inflight = wr_inflight;
      end
      if (w_hs) begin
        if (!vif.wlast) error("write data without wlast");
        wdata_q.push_back(vif.wdata);
        wtag_q.push_back(vif.wuser);
        wstrb_q.push_back(vif.wstrb);
      end
      if (r_hs) begin
        if (!r_hs_cycle.exists(r_cur.line)) r_hs_cycle[r_cur.line] = new();
        r_hs_cycle[r_cur.line].cycles.push_back(ctl.cycle);
        if (!r_offer_cycle.exists(r_cur.line)) r_offer_cycle[r_cur.line] = new();
        r_offer_cycle[r_cur.line].cycles.push_back(r_cur.offer_cycle);
        history[r_cur.line].push_back(
            $sformatf("@%0d dn R id %0d data %h", ctl.cycle, r_cur.id, vif.rdata[63:0]));
        r_cur.done_cycle = ctl.cycle;
        r_cur = null;
        rd_inflight--;
        reads_done++;
      end
      if (b_hs) begin
        b_cycles[b_cur.line].push_back(ctl.cycle);
        history[b_cur.line].push_back($sformatf("@%0d dn B id %0d", ctl.cycle, b_cur.id));
        b_cur.done_cycle = ctl.cycle;
        b_cur = null;
        wr_inflight--;
        writes_done++;
      end

      // a write lands once address and data are both in
      while (aws.size() > 0 && wdata_q.size() > 0) begin
        smie_ddr_op op = aws.pop_front();
        smie_mem_line_t l;
        bit [63:0] strb = wstrb_q.pop_front();
        l.data = wdata_q.pop_front();
        l.tag  = wtag_q.pop_front();
        op.data = l.data;
        op.tag = l.tag;
        if (strb != '1) error($sformatf("partial strobe %h on line %0h", strb, op.line));
        if (land_flips.exists(op.line))
          foreach (land_flips[op.line][k])
            if (land_flips[op.line][k].data == l.data) begin
              l.data ^= land_flips[op.line][k].data_mask;
              l.tag ^= land_flips[op.line][k].tag_mask;
              land_flips[op.line].delete(k);
              break;
            end
        if (wr_error_lines.exists(op.line)) begin
          op.error = 1'b1;
          op.resp  = wr_error_resp.exists(op.line) ? wr_error_resp[op.line] : 2'b10;
          wr_error_lines.delete(op.line);
          wr_error_resp.delete(op.line);
        end else begin
          mem[op.line] = l;
        end
        history[op.line].push_back(
            $sformatf("@%0d dn write lands id %0d data %h", ctl.cycle, op.id, l.data[63:0]));
        land_cycles[op.line].push_back(ctl.cycle);
        op.due = delay(write_latency, write_jitter >= 0 ? write_jitter : jitter);
        if (write_from_aw) op.due -= ctl.cycle - op.start_cycle;
        writes.push_back(op);
      end

      @(posedge vif.clk);
      #1;
      if (ctl.rst_n !== 1'b1) continue;

      if (r_hs) vif.rvalid = 1'b0;
      if (r_cur == null) begin
        int i = pick(reads, hold_reads, 1'b1);
        if (i >= 0) begin
          smie_mem_line_t l;
          r_cur = reads[i];
          reads.delete(i);
          if (ordered.exists(r_cur.line)) begin
            void'(return_order.pop_front());
            ordered[r_cur.line]--;
            if (ordered[r_cur.line] == 0) ordered.delete(r_cur.line);
          end
          l = peek(r_cur.line);
          if (rd_error_lines.exists(r_cur.line)) begin
            r_cur.error = 1'b1;
            r_cur.resp  = rd_error_resp.exists(r_cur.line) ? rd_error_resp[r_cur.line] : 2'b10;
            rd_error_lines.delete(r_cur.line);
            rd_error_resp.delete(r_cur.line);
          end
          r_cur.data = l.data;
          r_cur.tag = l.tag;
          vif.rvalid = 1'b1;
          vif.rid = r_cur.id;
          vif.rdata = l.data;
          vif.ruser = l.tag;
          vif.rresp = r_cur.error ? r_cur.resp : 2'b00;
          vif.rlast = !rlast_low.exists(r_cur.line);
          rlast_low.delete(r_cur.line);
        end
      end

      if (b_hs) vif.bvalid = 1'b0;
      if (b_cur == null) begin
        int i = pick(writes, hold_writes);
        if (i >= 0) begin
          b_cur = writes[i];
          writes.delete(i);
          vif.bvalid = 1'b1;
          vif.bid = b_cur.id;
          vif.bresp = b_cur.error ? b_cur.resp : 2'b00;
        end
      end

      vif.arready = $urandom_range(99) < arready_pct;
      vif.awready = $urandom_range(99) < awready_pct;
      vif.wready  = $urandom_range(99) < wready_pct;
    end
  endtask
endclass
