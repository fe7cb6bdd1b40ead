class smie_axi_item;
  bit                   is_write;
  bit           [  7:0] id;
  bit           [ 39:0] addr;
  bit           [  7:0] len;
  int                   slot;
  bit           [ 63:0] strb            = '1;
  bit           [511:0] data       [$];
  int                   gap;
  longint               not_before;
  int                   w_gap;

  // size, burst type and WLAST the engine ignores, and the beat that carries WLAST
  bit           [  2:0] size            = 3'd6;
  bit           [  1:0] burst           = 2'd1;
  int                   wlast_beat      = -1;

  // w data of a write that waits for the answer of a read
  smie_axi_item         dep;
  bit           [511:0] dep_mask;

  bit                   addr_done;
  bit                   resp_done;
  bit           [511:0] rdata;
  bit           [  1:0] resp;
  bit                   poison;
  int                   beats;
  longint               addr_cycle;
  longint               resp_cycle;

  function smie_line_addr_t line();
    return addr[39:6];
  endfunction
endclass

class smie_axi_master;
  virtual smie_tb_up_if  vif;
  virtual smie_tb_ctl_if ctl;
  int                    port;
  smie_axi_item          ar_q        [$];
  smie_axi_item          aw_q        [$];
  smie_axi_item          w_q         [$];
  smie_axi_item          rd_out[int]     [$];
  smie_axi_item          wr_out[int]     [$];
  int                    w_beat;
  int                    rready_pct           = 100;
  int                    bready_pct           = 100;
  int                    outstanding;

  // first ready cycle and first handshake cycle, for the reset tests
  longint                first_ar_hs          = -1;
  longint                first_aw_hs          = -1;
  longint                first_w_hs           = -1;

  function new(int index, virtual smie_tb_up_if port_vif, virtual smie_tb_ctl_if ctl_vif);
    port = index;
    vif  = port_vif;
    ctl  = ctl_vif;
  endfunction

  function void push(smie_axi_item item);
    if (item.data.size() == 0)
      for (int b = 0; b <= int'(item.len); b++) item.data.push_back(smie_rand512());
    if (item.is_write) begin
      aw_q.push_back(item);
      w_q.push_back(item);
    end else begin
      ar_q.push_back(item);
    end
    outstanding++;
  endfunction

  function bit idle_now();
    return outstanding == 0;
  endfunction

  function void idle();
    vif.arvalid = 1'b0;
    vif.awvalid = 1'b0;
    vif.wvalid = 1'b0;
    vif.rready = 1'b0;
    vif.bready = 1'b0;
    vif.arid = '0;
    vif.araddr = '0;
    vif.arlen = '0;
    vif.arsize = 3'd6;
    vif.arburst = 2'd1;
    vif.aruser = '0;
    vif.awid = '0;
    vif.awaddr = '0;
    vif.awlen = '0;
    vif.awsize = 3'd6;
    vif.awburst = 2'd1;
    vif.awuser = '0;
    vif.wdata = '0;
    vif.wstrb = '0;
    vif.wlast = 1'b0;
  endfunction

  // everything in flight is lost with a reset
  function void flush();
    ar_q.delete();
    aw_q.delete();
    w_q.delete();
    rd_out.delete();
    wr_out.delete();
    w_beat = 0;
    outstanding = 0;
  endfunction

  // requests not yet offered are withdrawn, to end a flood
  function void drop_unsent();
    int keep_ar = vif.arvalid ? 1 : 0;
    int keep_aw = vif.awvalid ? 1 : 0;
    while (ar_q.size() > keep_ar) begin
      void'(ar_q.pop_back());
      outstanding--;
    end
    while (aw_q.size() > keep_aw && w_q.size() > 1 && aw_q[$] == w_q[$]) begin
      void'(aw_q.pop_back());
      void'(w_q.pop_back());
      outstanding--;
    end
  endfunction

  function bit w_ready_to_send(smie_axi_item item);
    if (item.w_gap > 0) return 1'b0;
    if (item.dep != null && !item.dep.resp_done) return 1'b0;
    return 1'b1;
  endfunction

  task run();
    bit ar_hs, aw_hs, w_hs, r_hs, b_hs;
    bit [7:0] rid, bid;
    bit [511:0] rdata;
    bit [1:0] rresp, bresp;
    bit rlast;
    bit ruser;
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
      ar_hs = vif.arvalid && vif.arready === 1'b1;
      aw_hs = vif.awvalid && vif.awready === 1'b1;
      w_hs  = vif.wvalid && vif.wready === 1'b1;
      r_hs  = vif.rvalid === 1'b1 && vif.rready;
      b_hs  = vif.bvalid === 1'b1 && vif.bready;
      rid   = vif.rid;
      rdata = vif.rdata;
      rresp = vif.rresp;
      rlast = vif.rlast;
      ruser = vif.ruser;
      bid   = vif.bid;
      bresp = vif.bresp;

      if (ar_hs && first_ar_hs < 0) first_ar_hs = ctl.cycle;
      if (aw_hs && first_aw_hs < 0) first_aw_hs = ctl.cycle;
      if (w_hs && first_w_hs < 0) first_w_hs = ctl.cycle;

      if (r_hs && rd_out.exists(int'(rid)) && rd_out[int'(rid)].size() > 0) begin
        smie_axi_item item = rd_out[int'(rid)][0];
        if (item.beats == 0) begin
          item.rdata  = rdata;
          item.resp   = rresp;
          item.poison = ruser;
        end
        item.beats++;
        if (rlast || item.beats > int'(item.len)) begin
          item.resp_done  = 1'b1;
          item.resp_cycle = ctl.cycle;
          void'(rd_out[int'(rid)].pop_front());
          outstanding--;
        end
      end
      if (b_hs && wr_out.exists(int'(bid)) && wr_out[int'(bid)].size() > 0) begin
        smie_axi_item item = wr_out[int'(bid)].pop_front();
        item.resp = bresp;
        item.resp_done = 1'b1;
        item.resp_cycle = ctl.cycle;
        outstanding--;
      end

      @(posedge vif.clk);
      #1;
      if (ctl.rst_n !== 1'b1) continue;

      // read address
      if (ar_hs) begin
        smie_axi_item item = ar_q.pop_front();
        item.addr_done  = 1'b1;
        item.addr_cycle = ctl.cycle;
        rd_out[int'(item.id)].push_back(item);
        vif.arvalid = 1'b0;
      end
      if (!vif.arvalid && ar_q.size() > 0) begin
        if (ar_q[0].gap > 0) begin
          ar_q[0].gap--;
        end else if (ctl.cycle >= ar_q[0].not_before) begin
          vif.arvalid = 1'b1;
          vif.arid = ar_q[0].id;
          vif.araddr = ar_q[0].addr;
          vif.arlen = ar_q[0].len;
          vif.arsize = ar_q[0].size;
          vif.arburst = ar_q[0].burst;
          vif.aruser = 6'(ar_q[0].slot);
        end
      end

      // write address
      if (aw_hs) begin
        smie_axi_item item = aw_q.pop_front();
        item.addr_done  = 1'b1;
        item.addr_cycle = ctl.cycle;
        wr_out[int'(item.id)].push_back(item);
        vif.awvalid = 1'b0;
      end
      if (!vif.awvalid && aw_q.size() > 0) begin
        if (aw_q[0].gap > 0) begin
          aw_q[0].gap--;
        end else if (ctl.cycle >= aw_q[0].not_before) begin
          vif.awvalid = 1'b1;
          vif.awid = aw_q[0].id;
          vif.awaddr = aw_q[0].addr;
          vif.awlen = aw_q[0].len;
          vif.awsize = aw_q[0].size;
          vif.awburst = aw_q[0].burst;
          vif.awuser = 6'(aw_q[0].slot);
        end
      end

      // write data, in address order
      if (w_hs) begin
        vif.wvalid = 1'b0;
        w_beat++;
        if (w_beat > int'(w_q[0].len)) begin
          void'(w_q.pop_front());
          w_beat = 0;
        end
      end
      if (!vif.wvalid && w_q.size() > 0) begin
        if (w_q[0].w_gap > 0 && w_beat == 0) begin
          w_q[0].w_gap--;
        end else if (w_ready_to_send(w_q[0])) begin
          if (w_q[0].dep != null && w_beat == 0)
            w_q[0].data[0] = w_q[0].dep.rdata ^ w_q[0].dep_mask;
          vif.wvalid = 1'b1;
          vif.wdata  = w_q[0].data[w_beat];
          vif.wstrb  = w_q[0].strb;
          if (w_q[0].wlast_beat < 0) vif.wlast = w_beat == int'(w_q[0].len);
          else vif.wlast = w_beat == w_q[0].wlast_beat;
        end
      end

      vif.rready = $urandom_range(99) < rready_pct;
      vif.bready = $urandom_range(99) < bready_pct;
    end
  endtask
endclass
