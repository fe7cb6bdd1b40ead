// write path tests, included into smie_wrv_tb

task automatic wait_size(string what, int unsigned have_size, int unsigned want);
  check(have_size >= want, $sformatf("timeout waiting for %0d %s, got %0d", want, what, have_size));
endtask

// full writes from all four ports through the buffer, the mac and the write queue
task automatic test_write_to_queue();
  localparam int unsigned TRKS = 2;
  logic          [DATA_W-1:0] data        [NUM_PORTS] [TRKS];
  smie_ctx_t                  ctxs        [        $];
  smie_mac_out_t              outs        [        $];
  int unsigned                out_at      [        $];
  int unsigned                first_cycle;
  int unsigned                last_cycle;
  int unsigned                lines;

  start_test("write_to_queue");
  reset_dut();

  for (int p = 0; p < NUM_PORTS; p++) begin
    for (int t = 0; t < TRKS; t++) begin
      data[p][t] = random_line();
    end
  end

  // beats of every port at once, one taken per cycle in turn
  first_cycle = cycle;
  fork
    send_beats(0, '{3, 7}, '{data[0][0], data[0][1]}, '{'1, '1});
    send_beats(1, '{3, 7}, '{data[1][0], data[1][1]}, '{'1, '1});
    send_beats(2, '{3, 7}, '{data[2][0], data[2][1]}, '{'1, '1});
    send_beats(3, '{3, 7}, '{data[3][0], data[3][1]}, '{'1, '1});
  join
  last_cycle = cycle;
  for (int p = 0; p < NUM_PORTS; p++) begin
    check(wbeat_grants[p] == TRKS, $sformatf("port %0d got %0d beats", p, wbeat_grants[p]));
  end
  check(last_cycle - first_cycle <= NUM_PORTS * TRKS + 1, $sformatf(
        "eight beats took %0d cycles", last_cycle - first_cycle));

  // tags, taken by a stalling mac
  wtag_ready_mode = READY_RANDOM;
  for (int t = 0; t < TRKS; t++) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      ctxs.push_back(make_ctx(OP_WRITE, p, t == 0 ? 3 : 7, new_op(), $urandom % NUM_SLOTS, p));
    end
  end
  foreach (ctxs[i]) send_wtag(ctxs[i]);
  for (int w = 0; w < TIMEOUT && seen_wtag.size() < ctxs.size(); w++) tick();
  wtag_ready_mode = READY_ALWAYS;
  wait_size("wtag lines", seen_wtag.size(), ctxs.size());
  foreach (seen_wtag[i]) begin
    int unsigned p = ctxs[i].src;
    int unsigned t = (ctxs[i].trk == 3) ? 0 : 1;
    check(seen_wtag[i].data == data[p][t], $sformatf("wtag %0d data", i));
    check(seen_wtag[i].op == ctxs[i].op && seen_wtag[i].slot == ctxs[i].slot, $sformatf(
          "wtag %0d op or slot", i));
    check(!seen_wtag[i].merged && !seen_wtag[i].dn_err && seen_wtag[i].stored_tag == '0, $sformatf(
          "wtag %0d flags", i));
  end
  check(wtag_credits == ctxs.size(), $sformatf("wtag credits %0d", wtag_credits));

  // tagged lines into the write queue, dnport stalling
  wline_ready_mode = READY_RANDOM;
  foreach (ctxs[i]) begin
    outs.push_back(make_out(ctxs[i], seen_wtag[i].data, 1'b0, 1'b1, 1'b0, 1'b0));
    out_at.push_back(cycle);
    send_out(outs[i]);
  end
  for (int w = 0; w < TIMEOUT && seen_wline.size() < ctxs.size(); w++) tick();
  wline_ready_mode = READY_ALWAYS;
  idle(4);
  lines = seen_wline.size();
  wait_size("write lines", lines, ctxs.size());
  foreach (seen_wline[i]) begin
    check(
        seen_wline[i].data == outs[i].data && seen_wline[i].tag == outs[i].tag
            && seen_wline[i].ctx == outs[i].ctx,
        $sformatf("write line %0d", i));
  end
  check(seen_bmac.size() == ctxs.size(), $sformatf("%0d write responses", seen_bmac.size()));
  foreach (seen_bmac[i]) begin
    check(
        seen_bmac[i].port == ctxs[i].src && seen_bmac[i].resp.trk == ctxs[i].trk[WR_TRK_W-1:0]
            && seen_bmac[i].resp.resp == RESP_OKAY && seen_bmac[i].resp.counted
            && seen_bmac[i].resp.slot == ctxs[i].slot,
        $sformatf("write response %0d", i));
    check(seen_bmac[i].at == out_at[i] + 1, $sformatf(
          "write response %0d at %0d, result at %0d", i, seen_bmac[i].at, out_at[i]));
  end
  check(wq_credits == ctxs.size(), $sformatf("write queue credits %0d", wq_credits));
  check(seen_bref.size() == 0 && seen_cpl.size() == 0, "no refusal or completion");
  end_test();
endtask

// init lines read no buffer data and get no write response
task automatic test_init_line();
  smie_ctx_t     ctx;
  smie_mac_out_t out;

  start_test("init_line");
  reset_dut();
  ctx = make_ctx(OP_INIT, SRC_MAINT, 0, new_op(), 9, 2);
  send_wtag(ctx);
  for (int w = 0; w < TIMEOUT && seen_wtag.size() < 1; w++) tick();
  wait_size("init line", seen_wtag.size(), 1);
  check(seen_wtag[0].data == '0 && seen_wtag[0].op == ctx.op, "init line is zero");
  out = make_out(ctx, '0, 1'b0, 1'b1, 1'b0, 1'b0);
  send_out(out);
  idle(8);
  check(seen_wline.size() == 1 && seen_wline[0].ctx == ctx && seen_wline[0].tag == out.tag,
        "init line queued");
  check(seen_bmac.size() == 0, "no write response for init");
  check(wq_credits == 1 && wtag_credits == 1, "credits for init");
  end_test();
endtask

// verified partial writes merge the new bytes by strobe and come back as merged writes
task automatic merge_round(int unsigned count, bit stall_merge);
  logic          [DATA_W-1:0] new_data[$];
  logic          [STRB_W-1:0] strb    [$];
  logic          [DATA_W-1:0] old_data[$];
  smie_ctx_t                  ctxs    [$];
  int unsigned                trks    [$];
  int unsigned                port;
  smie_mac_out_t              outs    [$];

  port = $urandom % NUM_PORTS;
  for (int i = 0; i < count; i++) begin
    trks.push_back(i % NUM_WR_TRK);
    new_data.push_back(random_line());
    old_data.push_back(random_line());
    strb.push_back(i == 0 ? '0 : (i == 1 ? '1 : random_strb()));
    ctxs.push_back(make_ctx(OP_PWRITE, port, i % NUM_WR_TRK, new_op(), $urandom % NUM_SLOTS, 1));
  end
  send_beats(port, trks, new_data, strb);

  // first pass results back to back, the mac refusing merges for a while
  if (stall_merge) merge_ready_mode = READY_NEVER;
  foreach (ctxs[i]) send_out(make_out(ctxs[i], old_data[i], 1'b1, 1'b1, 1'b0, 1'b0));
  if (stall_merge) begin
    idle(20);
    check(seen_merge.size() == 0, "merge taken while refused");
    merge_ready_mode = READY_RANDOM;
  end
  for (int w = 0; w < TIMEOUT && seen_merge.size() < count; w++) tick();
  merge_ready_mode = READY_ALWAYS;
  wait_size("merges", seen_merge.size(), count);
  foreach (seen_merge[i]) begin
    check(seen_merge[i].data == merge_bytes(old_data[i], new_data[i], strb[i]), $sformatf(
          "merged data %0d", i));
    check(
        seen_merge[i].merged && seen_merge[i].op == ctxs[i].op && seen_merge[i].slot == ctxs[i].slot
            && !seen_merge[i].dn_err,
        $sformatf("merge %0d fields", i));
  end
  check(seen_bmac.size() == 0 && seen_wline.size() == 0, "nothing answered before the second pass");

  // second pass
  foreach (ctxs[i]) begin
    outs.push_back(make_out(ctxs[i], seen_merge[i].data, 1'b0, 1'b1, 1'b0, 1'b1));
    send_out(outs[i]);
  end
  idle(8);
  check(seen_wline.size() == count, $sformatf("%0d merged lines queued", seen_wline.size()));
  foreach (seen_wline[i]) begin
    check(seen_wline[i].data == outs[i].data && seen_wline[i].tag == outs[i].tag, $sformatf(
          "merged line %0d", i));
  end
  check(seen_bmac.size() == count, "one response per partial write");
  foreach (seen_bmac[i]) begin
    check(
        seen_bmac[i].port == port && seen_bmac[i].resp.resp == RESP_OKAY && seen_bmac[i].resp.counted
            && seen_bmac[i].resp.trk == WR_TRK_W'(trks[i]),
        $sformatf("partial write response %0d", i));
  end
  check(wq_credits == count, $sformatf("write queue credits %0d", wq_credits));
endtask

task automatic test_merge_by_strobe();
  start_test("merge_by_strobe");
  reset_dut();
  merge_round(6, 1'b0);
  end_test();
endtask

// a stalled mac piles up merges beyond the output stage, with tags waiting for the read port
task automatic test_merge_backpressure();
  smie_ctx_t wctx;
  logic [DATA_W-1:0] wdata;

  start_test("merge_backpressure");
  reset_dut();
  merge_round(NUM_WR_TRK, 1'b1);
  clear_seen();

  // a full write waiting while merges hold the buffer read port
  wdata = random_line();
  send_beats(3, '{15}, '{wdata}, '{'1});
  wctx = make_ctx(OP_WRITE, 3, 15, new_op(), 4, 3);
  fork
    merge_round(8, 1'b0);
    begin
      idle(9);
      send_wtag(wctx);
    end
  join
  for (int w = 0; w < TIMEOUT && seen_wtag.size() < 1; w++) tick();
  check(seen_wtag.size() == 1 && seen_wtag[0].data == wdata && seen_wtag[0].op == wctx.op,
        "write data read between merges");
  end_test();
endtask

// partial writes that fail their check: SLVERR, completion, credit back, nothing written
task automatic test_pwrite_refusal();
  smie_ctx_t ctxs[3];

  start_test("pwrite_refusal");
  reset_dut();
  for (int i = 0; i < 3; i++) begin
    ctxs[i] = make_ctx(OP_PWRITE, i, 2 + i, new_op(), 10 + i, 0);
  end
  send_beats(0, '{2}, '{random_line()}, '{random_strb()});
  send_beats(1, '{3}, '{random_line()}, '{random_strb()});
  send_beats(2, '{4}, '{random_line()}, '{random_strb()});
  send_out(make_out(ctxs[0], random_line(), 1'b0, 1'b1, 1'b0, 1'b0));
  send_out(make_out(ctxs[1], random_line(), 1'b1, 1'b0, 1'b0, 1'b0));
  send_out(make_out(ctxs[2], random_line(), 1'b1, 1'b1, 1'b1, 1'b0));
  idle(10);
  check(seen_merge.size() == 0 && seen_wline.size() == 0, "nothing merged or written");
  check(seen_bmac.size() == 3, "three responses");
  foreach (seen_bmac[i]) begin
    check(
        seen_bmac[i].port == ctxs[i].src && seen_bmac[i].resp.resp == RESP_SLVERR
            && seen_bmac[i].resp.counted && seen_bmac[i].resp.trk == ctxs[i].trk[WR_TRK_W-1:0]
            && seen_bmac[i].resp.slot == ctxs[i].slot,
        $sformatf("refusal response %0d", i));
  end
  check(seen_cpl.size() == 3, "three completions");
  foreach (seen_cpl[i]) check(seen_cpl[i] == ctxs[i].op, $sformatf("completion %0d op", i));
  check(wq_credits == 3, $sformatf("write queue credits %0d", wq_credits));
  end_test();
endtask

// refused writes are answered at once, reads go elsewhere
task automatic test_refused_writes();
  smie_ctx_t write_ctx;
  smie_ctx_t pwrite_ctx;
  smie_ctx_t read_ctx;

  start_test("refused_writes");
  reset_dut();
  write_ctx  = make_ctx(OP_WRITE, 2, 5, new_op(), 33, 0);
  pwrite_ctx = make_ctx(OP_PWRITE, 1, 9, new_op(), 34, 0);
  read_ctx   = make_ctx(OP_READ, 0, 17, new_op(), 35, 0);
  send_refuse(write_ctx);
  send_refuse(pwrite_ctx);
  send_refuse(read_ctx);
  idle(4);
  check(seen_bref.size() == 2, $sformatf("%0d refusal responses", seen_bref.size()));
  if (seen_bref.size() == 2) begin
    check(
        seen_bref[0].port == 2 && seen_bref[0].resp.trk == 5 && seen_bref[0].resp.resp == RESP_SLVERR
            && !seen_bref[0].resp.counted && seen_bref[0].resp.slot == 33,
        "refused write");
    check(
        seen_bref[1].port == 1 && seen_bref[1].resp.trk == 9 && seen_bref[1].resp.resp == RESP_SLVERR
            && !seen_bref[1].resp.counted && seen_bref[1].resp.slot == 34,
        "refused partial write");
  end
  check(seen_bmac.size() == 0 && wq_credits == 0 && seen_cpl.size() == 0, "no mac-side effects");
  // the refused read is answered by the read verifier
  check(seen_r.size() == 1 && seen_r[0].port == 0 && seen_r[0].rsp.trk == 17,
        "refused read released");
  end_test();
endtask
