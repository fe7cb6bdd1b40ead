// random write path test with a mac model, included into smie_wrv_tb

localparam int unsigned MAC_LATENCY = 22;
localparam int unsigned WQ_CREDITS = WQ_DEPTH;
localparam int unsigned WTAG_CREDITS = 16;

typedef struct {
  smie_ctx_t         ctx;
  logic [DATA_W-1:0] new_data;
  logic [STRB_W-1:0] strb;
  logic [DATA_W-1:0] old_data;
  bit                verify_ok;
  bit                refused;
  bit                need_b;
  bit                need_wline;
  bit                emitted;
  int unsigned       emit_cycle;
} wr_op_t;

typedef struct {
  int unsigned   due;
  smie_mac_out_t out;
} mac_stage_t;

wr_op_t      wr_ops            [  NUM_OPS];
int unsigned wr_trk_op         [NUM_PORTS] [NUM_WR_TRK];
bit          wr_trk_busy       [NUM_PORTS] [NUM_WR_TRK];
int unsigned mac_rline_q       [        $];
mac_stage_t  mac_pipe          [        $];
smie_wline_t exp_wline         [        $];
logic        grant_rline_valid;
int unsigned grant_rline_op;
int unsigned mac_block_left;

// mac model, one line per cycle in priority order, fixed latency
always @(posedge clk) begin
  if (!rst_n || !mac_model_on) begin
    mac_model_out_valid   <= 1'b0;
    mac_model_block       <= 1'b0;
    mac_model_rline_valid <= 1'b0;
    mac_block_left = 0;
  end else begin
    smie_mac_out_t out;

    // input side, sampled before the edge
    if (!mac_model_block) begin
      if (merge_valid) begin
        wr_op_t op;
        op = wr_ops[merge.op];
        if (merge.data != merge_bytes(
                op.old_data, op.new_data, op.strb
            ) || !merge.merged || merge.slot != op.ctx.slot) begin
          test_errors++;
          $display("FAIL %s: merge of op %0d differs (cycle %0d)", test_name, merge.op, cycle);
        end
        out = make_out(op.ctx, merge.data, 1'($urandom % 2), 1'b1, 1'b0, 1'b1);
        mac_pipe.push_back('{cycle + MAC_LATENCY, out});
      end else if (mac_model_rline_valid) begin
        wr_op_t op;
        op = wr_ops[mac_rline_q.pop_front()];
        out = make_out(
          op.ctx,
          op.old_data,
          op.verify_ok || ($urandom % 2 != 0),
          op.verify_ok || ($urandom % 2 != 0),
          !op.verify_ok && ($urandom % 2 != 0),
          1'b0
        );
        if (!op.verify_ok && out.tag_equal && out.gen_ok) out.dn_err = 1'b1;
        mac_pipe.push_back('{cycle + MAC_LATENCY, out});
      end else if (wtag_mac_valid) begin
        wr_op_t op;
        op = wr_ops[wtag_mac.op];
        if (wtag_mac.data != (op.ctx.kind == OP_INIT ? '0 : op.new_data) || wtag_mac.merged
            || wtag_mac.slot != op.ctx.slot) begin
          test_errors++;
          $display("FAIL %s: write line of op %0d differs (cycle %0d)", test_name, wtag_mac.op,
                   cycle);
        end
        out = make_out(op.ctx, wtag_mac.data, 1'b0, 1'b1, 1'b0, 1'b0);
        mac_pipe.push_back('{cycle + MAC_LATENCY, out});
      end
    end
    if (grant_rline_valid) mac_rline_q.push_back(grant_rline_op);
    mac_model_rline_valid <= (mac_rline_q.size() != 0);

    // output side
    if (mac_pipe.size() != 0 && mac_pipe[0].due <= cycle) begin
      out = mac_pipe.pop_front().out;
      mac_model_out_valid <= 1'b1;
      mac_model_out       <= out;
      if (out.ctx.kind != OP_PWRITE || out.merged) begin
        exp_wline.push_back('{out.data, out.tag, out.ctx});
        wr_ops[out.ctx.op].emitted = 1'b1;
        wr_ops[out.ctx.op].emit_cycle = cycle + 1;
      end
    end else begin
      mac_model_out_valid <= 1'b0;
    end

    // key blocks in bursts
    if (mac_block_left != 0) begin
      mac_block_left--;
    end else if ($urandom % 40 == 0) begin
      mac_block_left = 1 + $urandom % 30;
    end
    mac_model_block <= (mac_block_left != 0);
  end
end

task automatic test_write_random();
  localparam int unsigned CYCLES = 6000;
  int unsigned free_ops        [        $];
  int unsigned grant_q         [        $];
  bit          beat_active     [NUM_PORTS];
  int unsigned beat_op         [NUM_PORTS];
  int unsigned beat_grants_seen[NUM_PORTS];
  int unsigned bmac_checked;
  int unsigned bref_checked;
  int unsigned cpl_checked;
  int unsigned wline_checked;
  int unsigned wq_granted;
  int unsigned wtag_granted;
  int unsigned live;
  int unsigned started;
  int unsigned merged;
  int unsigned failed;
  int unsigned refused;

  start_test("write_random");
  reset_dut();
  mac_pipe.delete();
  mac_rline_q.delete();
  exp_wline.delete();
  grant_rline_valid = 1'b0;
  wline_ready_mode = READY_RANDOM;
  mac_model_on = 1'b1;
  for (int i = 0; i < NUM_OPS; i++) free_ops.push_back(i);
  for (int p = 0; p < NUM_PORTS; p++) begin
    beat_active[p] = 1'b0;
    beat_grants_seen[p] = 0;
    for (int t = 0; t < NUM_WR_TRK; t++) wr_trk_busy[p][t] = 1'b0;
  end
  bmac_checked = 0;
  bref_checked = 0;
  cpl_checked = 0;
  wline_checked = 0;
  wq_granted = 0;
  wtag_granted = 0;
  live = 0;
  started = 0;
  merged = 0;
  failed = 0;
  refused = 0;

  for (int c = 0; c < CYCLES + 20 * TIMEOUT; c++) begin
    bit draining;
    draining = (c >= CYCLES);
    if (draining && live == 0) break;

    // responses
    while (bmac_checked < seen_bmac.size()) begin
      bresp_event_t event_b;
      int unsigned  op;
      event_b = seen_bmac[bmac_checked++];
      op = wr_trk_op[event_b.port][event_b.resp.trk];
      check(wr_trk_busy[event_b.port][event_b.resp.trk] && wr_ops[op].need_b && !wr_ops[op].refused,
            $sformatf("response for idle tracker %0d.%0d", event_b.port, event_b.resp.trk));
      if (wr_ops[op].ctx.kind == OP_WRITE || wr_ops[op].verify_ok) begin
        check(
            event_b.resp.resp == RESP_OKAY && wr_ops[op].emitted
              && event_b.at >= wr_ops[op].emit_cycle,
            $sformatf("okay response of op %0d", op));
      end else begin
        check(event_b.resp.resp == RESP_SLVERR, $sformatf("error response of op %0d", op));
      end
      check(event_b.resp.counted && event_b.resp.slot == wr_ops[op].ctx.slot, $sformatf(
            "response fields of op %0d", op));
      wr_trk_busy[event_b.port][event_b.resp.trk] = 1'b0;
      wr_ops[op].need_b = 1'b0;
      if (!wr_ops[op].need_wline) begin
        free_ops.push_back(op);
        live--;
      end
    end
    while (bref_checked < seen_bref.size()) begin
      bresp_event_t event_b;
      int unsigned  op;
      event_b = seen_bref[bref_checked++];
      op = wr_trk_op[event_b.port][event_b.resp.trk];
      check(
          wr_trk_busy[event_b.port][event_b.resp.trk] && wr_ops[op].refused
            && event_b.resp.resp == RESP_SLVERR && !event_b.resp.counted,
          $sformatf("refusal response of op %0d", op));
      wr_trk_busy[event_b.port][event_b.resp.trk] = 1'b0;
      free_ops.push_back(op);
      live--;
    end
    while (cpl_checked < seen_cpl.size()) begin
      int unsigned op;
      op = seen_cpl[cpl_checked++];
      check(wr_ops[op].ctx.kind == OP_PWRITE && !wr_ops[op].verify_ok, $sformatf(
            "completion of op %0d", op));
      wr_ops[op].need_wline = 1'b0;
      if (!wr_ops[op].need_b) begin
        free_ops.push_back(op);
        live--;
      end
    end
    while (wline_checked < seen_wline.size()) begin
      smie_wline_t line;
      int unsigned op;
      line = seen_wline[wline_checked];
      check(wline_checked < exp_wline.size() && line == exp_wline[wline_checked], $sformatf(
            "write line %0d", wline_checked));
      wline_checked++;
      op = line.ctx.op;
      check(wr_ops[op].need_wline, $sformatf("unexpected line of op %0d", op));
      wr_ops[op].need_wline = 1'b0;
      if (!wr_ops[op].need_b) begin
        free_ops.push_back(op);
        live--;
      end
    end

    // beats, a new write starts on an idle port with a free tracker
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (beat_active[p] && wbeat_grants[p] != beat_grants_seen[p]) begin
        beat_active[p] = 1'b0;
        wbeat_valid[p] = 1'b0;
        grant_q.push_back(beat_op[p]);
      end
      beat_grants_seen[p] = wbeat_grants[p];
      if (!beat_active[p] && !draining && free_ops.size() != 0 && $urandom % 3 == 0) begin
        int unsigned trk;
        trk = $urandom % NUM_WR_TRK;
        if (!wr_trk_busy[p][trk]) begin
          int unsigned op;
          op = free_ops.pop_front();
          wr_ops[op].ctx =
              make_ctx($urandom % 2 ? OP_WRITE : OP_PWRITE, p, trk, op, $urandom % NUM_SLOTS, p);
          wr_ops[op].new_data = random_line();
          wr_ops[op].strb = (wr_ops[op].ctx.kind == OP_WRITE) ? '1 : random_strb();
          wr_ops[op].old_data = random_line();
          wr_ops[op].verify_ok = ($urandom % 4 != 0);
          wr_ops[op].refused = 1'b0;
          wr_ops[op].need_b = 1'b1;
          wr_ops[op].need_wline = 1'b1;
          wr_ops[op].emitted = 1'b0;
          wr_trk_busy[p][trk] = 1'b1;
          wr_trk_op[p][trk] = op;
          beat_active[p] = 1'b1;
          beat_op[p] = op;
          wbeat_valid[p] = 1'b1;
          wbeat_trk[p] = WR_TRK_W'(trk);
          wbeat_data[p] = wr_ops[op].new_data;
          wbeat_strb[p] = wr_ops[op].strb;
          live++;
          started++;
        end
      end
    end

    // init lines of the maintenance source
    if (!draining && free_ops.size() != 0 && $urandom % 10 == 0) begin
      int unsigned op;
      op = free_ops.pop_front();
      wr_ops[op].ctx = make_ctx(OP_INIT, SRC_MAINT, 0, op, $urandom % NUM_SLOTS, 7);
      wr_ops[op].refused = 1'b0;
      wr_ops[op].need_b = 1'b0;
      wr_ops[op].need_wline = 1'b1;
      wr_ops[op].emitted = 1'b0;
      grant_q.push_back(op);
      live++;
      started++;
    end

    // grant, at most one per cycle, within the credits
    wtag_valid = 1'b0;
    refuse_valid = 1'b0;
    grant_rline_valid = 1'b0;
    if (grant_q.size() != 0) begin
      int unsigned op;
      bit          wq_room;
      bit          wtag_room;
      op = grant_q[0];
      wq_room = (wq_granted - wq_credits) < WQ_CREDITS;
      wtag_room = (wtag_granted - wtag_credits) < WTAG_CREDITS;
      if (wr_ops[op].ctx.kind != OP_INIT && $urandom % 10 == 0) begin
        void'(grant_q.pop_front());
        wr_ops[op].refused = 1'b1;
        wr_ops[op].need_b = 1'b0;
        wr_ops[op].need_wline = 1'b0;
        refuse_valid = 1'b1;
        refuse = wr_ops[op].ctx;
        refused++;
      end else if (wr_ops[op].ctx.kind == OP_PWRITE && wq_room) begin
        void'(grant_q.pop_front());
        wq_granted++;
        grant_rline_valid = 1'b1;
        grant_rline_op = op;
        if (wr_ops[op].verify_ok) merged++;
        else failed++;
      end else if (wr_ops[op].ctx.kind != OP_PWRITE && wq_room && wtag_room) begin
        void'(grant_q.pop_front());
        wq_granted++;
        wtag_granted++;
        wtag_valid = 1'b1;
        wtag = wr_ops[op].ctx;
      end
    end
    tick();
  end

  wtag_valid = 1'b0;
  refuse_valid = 1'b0;
  grant_rline_valid = 1'b0;
  idle(4);
  check(live == 0, $sformatf("%0d operations never finished", live));
  check(wline_checked == exp_wline.size(), $sformatf(
        "%0d of %0d lines written", wline_checked, exp_wline.size()));
  check(wq_credits == wq_granted, $sformatf("write queue credits %0d of %0d", wq_credits, wq_granted
        ));
  check(wtag_credits == wtag_granted, $sformatf(
        "wtag credits %0d of %0d", wtag_credits, wtag_granted));
  check(
      merged > 200 && failed > 50 && refused > 50, $sformatf(
      "too few cases: %0d merged, %0d failed, %0d refused of %0d", merged, failed, refused, started
      ));
  $display("write_random: %0d operations, %0d merged, %0d failed, %0d refused", started, merged,
           failed, refused);
  mac_model_on = 1'b0;
  wline_ready_mode = READY_ALWAYS;
  end_test();
endtask
