// read verifier tests, included into smie_wrv_tb

function automatic int unsigned rsp_index(int unsigned port, int unsigned trk);
  return port * NUM_RD_TRK + trk;
endfunction

function automatic bit rsp_matches(smie_rsp_t got, smie_mac_out_t out);
  bit ok;
  ok = out.tag_equal && out.gen_ok && !out.dn_err;
  return got.trk == out.ctx.trk && got.data == out.data && got.slot == out.ctx.slot && got.counted
        && got.resp == (ok ? RESP_OKAY : RESP_SLVERR) && got.poison == (!out.tag_equal || !out.gen_ok);
endfunction

// a verified line leaves one cycle after the mac result when nothing waits
task automatic test_read_bypass_latency();
  smie_mac_out_t outs[$];

  start_test("read_bypass_latency");
  reset_dut();
  for (int i = 0; i < 8; i++) begin
    outs.push_back(make_out(
                   make_ctx(
                       OP_READ, i % NUM_PORTS, (5 * i) % NUM_RD_TRK, new_op(), i + 1, 0
                   ),
                   random_line(),
                   1'b1,
                   1'b1,
                   1'b0,
                   1'b0
                   ));
  end
  foreach (outs[i]) send_out(outs[i]);
  idle(4);
  check(seen_r.size() == outs.size(), $sformatf("%0d releases", seen_r.size()));
  foreach (seen_r[i]) begin
    int unsigned idx;
    idx = {outs[i].ctx.src[PORT_W-1:0], outs[i].ctx.trk};
    check(seen_r[i].port == outs[i].ctx.src && rsp_matches(seen_r[i].rsp, outs[i]), $sformatf(
          "release %0d", i));
    check(seen_r[i].at == mac_out_read_at[idx] + 1, $sformatf(
          "release %0d latency %0d", i, seen_r[i].at - mac_out_read_at[idx]));
  end
  check(seen_fault.size() == 0, "no faults for clean reads");
  end_test();
endtask

// a line without order or room waits in the buffer while others pass
task automatic test_read_order_hold();
  smie_mac_out_t held;
  smie_mac_out_t held_room;
  smie_mac_out_t passing[$];

  start_test("read_order_hold");
  reset_dut();
  held = make_out(make_ctx(OP_READ, 1, 3, new_op(), 7, 0), random_line(), 1'b1, 1'b1, 1'b0, 1'b0);
  held_room =
      make_out(make_ctx(OP_READ, 2, 0, new_op(), 8, 0), random_line(), 1'b1, 1'b1, 1'b0, 1'b0);
  passing.push_back(
      make_out(make_ctx(OP_READ, 1, 4, new_op(), 9, 0), random_line(), 1'b1, 1'b1, 1'b0, 1'b0));
  passing.push_back(
      make_out(make_ctx(OP_READ, 1, 5, new_op(), 9, 0), random_line(), 1'b0, 1'b1, 1'b0, 1'b0));
  order_ok[1][3] = 1'b0;
  room[2]        = 1'b0;
  tick();
  send_out(held);
  send_out(held_room);
  foreach (passing[i]) send_out(passing[i]);
  idle(10);
  check(seen_r.size() == 2, $sformatf("%0d releases while held", seen_r.size()));
  foreach (seen_r[i])
    check(rsp_matches(seen_r[i].rsp, passing[i]), $sformatf("passing read %0d", i));
  clear_seen();
  order_ok[1][3] = 1'b1;
  idle(4);
  check(seen_r.size() == 1 && seen_r[0].port == 1 && rsp_matches(seen_r[0].rsp, held),
        "held read released from the buffer");
  clear_seen();
  room[2] = 1'b1;
  idle(4);
  check(seen_r.size() == 1 && seen_r[0].port == 2 && rsp_matches(seen_r[0].rsp, held_room),
        "read held for room released");
  end_test();
endtask

// each bank reads one entry per cycle, its ports in turn, while the fresh line leaves beside them
task automatic test_read_parallel_release();
  smie_mac_out_t held[NUM_PORTS];
  smie_mac_out_t fresh;
  int unsigned   expect_port [NUM_PORTS + 1];
  int unsigned   expect_cycle[NUM_PORTS + 1];
  int unsigned   first_at;

  start_test("read_parallel_release");
  reset_dut();
  for (int p = 0; p < NUM_PORTS; p++) begin
    held[p] = make_out(make_ctx(OP_READ, p, 2 * p + 1, new_op(), p + 1, 0), random_line(), 1'b1,
                       1'b1, 1'b0, 1'b0);
    order_ok[p][2*p+1] = 1'b0;
  end
  fresh = make_out(make_ctx(OP_READ, 1, 20, new_op(), 9, 0), random_line(), 1'b1, 1'b1, 1'b0, 1'b0);
  tick();
  foreach (held[p]) send_out(held[p]);
  idle(4);
  check(seen_r.size() == 0, $sformatf("%0d releases while held", seen_r.size()));
  for (int p = 0; p < NUM_PORTS; p++) order_ok[p][2*p+1] = 1'b1;
  send_out(fresh);
  idle(4);

  // port 1 takes its fresh line, so port 0 reads bank 0, and port 2 goes first in bank 1
  expect_port  = '{0, 1, 2, 1, 3};
  expect_cycle = '{0, 0, 0, 1, 1};
  check(seen_r.size() == NUM_PORTS + 1, $sformatf("%0d releases", seen_r.size()));
  if (seen_r.size() == NUM_PORTS + 1) begin
    first_at = seen_r[0].at;
    foreach (expect_port[i]) begin
      int unsigned p;
      p = expect_port[i];
      check(seen_r[i].port == p && seen_r[i].at == first_at + expect_cycle[i], $sformatf(
            "release %0d on port %0d in cycle %0d", i, seen_r[i].port, seen_r[i].at - first_at));
      check(rsp_matches(seen_r[i].rsp, (i == 1) ? fresh : held[p]), $sformatf(
            "release %0d of port %0d", i, p));
    end
  end
  end_test();
endtask

// An entry marked while room was low makes the port read the buffer ahead of its fresh line. Entries
// of both marks leave in one turn by tracker, and the fresh line of a grant cycle is marked and
// waits for its turn.
task automatic test_read_release_classes();
  localparam int unsigned PORT = 2;
  smie_mac_out_t room_low;
  smie_mac_out_t room_high;
  smie_mac_out_t order_wait;
  smie_mac_out_t fresh;
  smie_mac_out_t expected[$];

  start_test("read_release_classes");
  reset_dut();
  room_high =
      make_out(make_ctx(OP_READ, PORT, 7, new_op(), 1, 0), random_line(), 1'b1, 1'b1, 1'b0, 1'b0);
  room_low =
      make_out(make_ctx(OP_READ, PORT, 5, new_op(), 2, 0), random_line(), 1'b0, 1'b1, 1'b0, 1'b0);
  order_wait =
      make_out(make_ctx(OP_READ, PORT, 2, new_op(), 3, 0), random_line(), 1'b1, 1'b1, 1'b0, 1'b0);
  fresh =
      make_out(make_ctx(OP_READ, PORT, 9, new_op(), 4, 0), random_line(), 1'b1, 1'b1, 1'b0, 1'b0);
  room[PORT] = 1'b0;
  order_ok[PORT][2] = 1'b0;
  tick();
  send_out(room_high);
  send_out(order_wait);
  send_out(room_low);
  idle(4);
  check(seen_r.size() == 0, $sformatf("%0d releases without room", seen_r.size()));
  room[PORT]        = 1'b1;
  order_ok[PORT][2] = 1'b1;
  send_out(fresh);
  idle(8);
  expected = '{order_wait, room_low, room_high, fresh};
  check(seen_r.size() == expected.size(), $sformatf("%0d releases", seen_r.size()));
  if (seen_r.size() == expected.size()) begin
    foreach (expected[i]) begin
      check(seen_r[i].port == PORT && rsp_matches(seen_r[i].rsp, expected[i]), $sformatf(
            "release %0d is tracker %0d", i, seen_r[i].rsp.trk));
      check(seen_r[i].at == seen_r[0].at + i, $sformatf("release %0d one cycle after the last", i));
    end
  end
  end_test();
endtask

// mismatches answer SLVERR with poison, downstream errors SLVERR without, all with data as read
task automatic test_read_verdicts();
  smie_mac_out_t outs[3];

  start_test("read_verdicts");
  reset_dut();
  outs[0] =
      make_out(make_ctx(OP_READ, 0, 1, new_op(), 20, 3), random_line(), 1'b0, 1'b1, 1'b0, 1'b0);
  outs[1] =
      make_out(make_ctx(OP_READ, 1, 2, new_op(), 21, 4), random_line(), 1'b1, 1'b0, 1'b0, 1'b0);
  outs[2] =
      make_out(make_ctx(OP_READ, 2, 3, new_op(), 22, 5), random_line(), 1'b1, 1'b1, 1'b1, 1'b0);
  foreach (outs[i]) send_out(outs[i]);
  idle(4);
  check(seen_r.size() == 3, "three releases");
  foreach (seen_r[i]) begin
    check(rsp_matches(seen_r[i].rsp, outs[i]) && seen_r[i].rsp.resp == RESP_SLVERR, $sformatf(
          "verdict %0d", i));
  end
  check(seen_r.size() == 3 && seen_r[0].rsp.poison && seen_r[1].rsp.poison && !seen_r[2].rsp.poison,
        "poison only on a mismatch");
  check(seen_fault.size() == 3, "three fault records");
  if (seen_fault.size() == 3) begin
    check(
        seen_fault[0].domain == 3 && seen_fault[0].record.kind == FAULT_READ
            && seen_fault[0].record.syndrome == outs[0].syndrome && seen_fault[0].record.slot == 20
            && seen_fault[0].record.line == outs[0].ctx.line,
        "tag mismatch record");
    check(seen_fault[1].domain == 4 && seen_fault[1].record.kind == FAULT_READ,
          "generation record");
    check(
        seen_fault[2].domain == 5 && seen_fault[2].record.kind == FAULT_DN_READ
            && seen_fault[2].record.syndrome == '0,
        "downstream error record");
  end
  end_test();
endtask

// refused reads answer SLVERR with zero data and are not counted
task automatic test_refused_reads();
  smie_ctx_t     ctx;
  smie_mac_out_t out;

  start_test("refused_reads");
  reset_dut();
  ctx = make_ctx(OP_READ, 3, 31, new_op(), 40, 6);
  out = make_out(make_ctx(OP_READ, 3, 30, new_op(), 41, 6), random_line(), 1'b1, 1'b1, 1'b0, 1'b0);
  order_ok[3][31] = 1'b0;
  tick();
  // refusal and a verified line in the same cycle
  refuse_valid  = 1'b1;
  refuse        = ctx;
  mac_out_valid = 1'b1;
  mac_out       = out;
  tick();
  refuse_valid  = 1'b0;
  mac_out_valid = 1'b0;
  idle(6);
  check(seen_r.size() == 1 && rsp_matches(seen_r[0].rsp, out), "verified line passes the refusal");
  clear_seen();
  order_ok[3][31] = 1'b1;
  idle(4);
  check(seen_r.size() == 1, "refused read released");
  if (seen_r.size() == 1) begin
    check(
        seen_r[0].port == 3 && seen_r[0].rsp.trk == 31 && seen_r[0].rsp.resp == RESP_SLVERR
            && seen_r[0].rsp.data == '0 && !seen_r[0].rsp.counted && !seen_r[0].rsp.poison
            && seen_r[0].rsp.slot == 40,
        "refused read response");
  end
  check(seen_fault.size() == 0, "no fault for a refusal");
  end_test();
endtask

// Refusals on low trackers arrive one per cycle and reuse a tracker as soon as it is released,
// while a verified line on tracker 31 waits for its predecessor and a refusal sits on tracker 30.
// A backlog built while room is low keeps a low refusal eligible in every cycle of the flood.
task automatic test_read_refusal_flood();
  localparam int unsigned PORT = 1;
  localparam int unsigned HELD_TRK = 31;
  localparam int unsigned HIGH_TRK = 30;
  localparam int unsigned FLOOD_TRKS = 20;
  localparam int unsigned BACKLOG = 12;
  localparam int unsigned CYCLES = 400;
  localparam int unsigned OPEN_AT = 40;
  // picked within 187 and 124 cycles of becoming eligible, one more to the release register and
  // one for the sampling of this loop
  localparam int unsigned HELD_WAIT = 189;
  localparam int unsigned REFUSAL_WAIT = 126;
  smie_mac_out_t held;
  smie_ctx_t     high;
  bit            busy       [NUM_RD_TRK];
  int unsigned   sent_at    [NUM_RD_TRK];
  int unsigned   open_cycle;
  int unsigned   held_at;
  int unsigned   high_at;
  int unsigned   high_sent;
  int unsigned   flood_sent;
  int unsigned   refusals;
  int unsigned   worst_wait;
  int unsigned   checked;
  int unsigned   next_trk;

  start_test("read_refusal_flood");
  reset_dut();
  held = make_out(make_ctx(OP_READ, PORT, HELD_TRK, new_op(), 12, 0), random_line(), 1'b1, 1'b1,
                  1'b0, 1'b0);
  for (int t = 0; t < NUM_RD_TRK; t++) busy[t] = 1'b0;
  open_cycle = 0;
  held_at    = 0;
  high_at    = 0;
  flood_sent = BACKLOG;
  refusals   = 0;
  worst_wait = 0;
  checked    = 0;
  next_trk   = 0;

  // held line and backlog without room
  order_ok[PORT][HELD_TRK] = 1'b0;
  room[PORT] = 1'b0;
  tick();
  send_out(held);
  for (int t = 0; t < BACKLOG; t++) begin
    sent_at[t] = cycle;
    busy[t]    = 1'b1;
    send_refuse(make_ctx(OP_READ, PORT, t, new_op(), 13, 0));
  end
  high           = make_ctx(OP_READ, PORT, HIGH_TRK, new_op(), 14, 0);
  high_sent      = cycle;
  busy[HIGH_TRK] = 1'b1;
  send_refuse(high);
  next_trk   = BACKLOG;
  room[PORT] = 1'b1;

  // flood
  for (int c = 0; c < CYCLES + TIMEOUT; c++) begin
    bit flooding;
    flooding = (c < CYCLES);
    if (!flooding && refusals == flood_sent && held_at != 0 && high_at != 0) break;
    if (c == OPEN_AT) begin
      order_ok[PORT][HELD_TRK] = 1'b1;
      open_cycle = cycle;
    end

    while (checked < seen_r.size()) begin
      int unsigned trk;
      trk = seen_r[checked].rsp.trk;
      check(seen_r[checked].port == PORT, $sformatf("release on port %0d", seen_r[checked].port));
      if (trk == HELD_TRK) begin
        held_at = seen_r[checked].at;
        check(rsp_matches(seen_r[checked].rsp, held), "held line");
      end else begin
        check(
            seen_r[checked].rsp.resp == RESP_SLVERR && seen_r[checked].rsp.data == '0
                && !seen_r[checked].rsp.counted && !seen_r[checked].rsp.poison,
            $sformatf("refusal on tracker %0d", trk));
        if (trk == HIGH_TRK) begin
          high_at = seen_r[checked].at;
        end else begin
          if (seen_r[checked].at - sent_at[trk] > worst_wait) begin
            worst_wait = seen_r[checked].at - sent_at[trk];
          end
          refusals++;
        end
        busy[trk] = 1'b0;
      end
      checked++;
    end

    refuse_valid = 1'b0;
    if (flooding) begin
      for (int k = 0; k < FLOOD_TRKS; k++) begin
        int unsigned trk;
        trk = (next_trk + k) % FLOOD_TRKS;
        if (!busy[trk] && !refuse_valid) begin
          refuse_valid = 1'b1;
          refuse       = make_ctx(OP_READ, PORT, trk, new_op(), 13, 0);
          busy[trk]    = 1'b1;
          sent_at[trk] = cycle;
          next_trk     = (trk + 1) % FLOOD_TRKS;
          flood_sent++;
        end
      end
    end
    tick();
  end
  refuse_valid = 1'b0;
  idle(2);

  check(held_at != 0 && held_at - open_cycle <= HELD_WAIT, $sformatf(
        "held line released %0d cycles after its order", held_at - open_cycle));
  check(high_at != 0 && high_at - high_sent <= REFUSAL_WAIT, $sformatf(
        "refusal on tracker %0d released %0d cycles after it", HIGH_TRK, high_at - high_sent));
  check(worst_wait <= REFUSAL_WAIT, $sformatf("flood refusal waited %0d cycles", worst_wait));
  check(refusals == flood_sent && flood_sent > CYCLES, $sformatf(
        "%0d of %0d flood refusals released", refusals, flood_sent));
  end_test();
endtask

// Ports 0 and 1 hold two marked entries each, and port 0 an unmarked entry on tracker 31. Every
// fresh line belongs to the port that bank 0 grants in its cycle, so it is marked and neither port
// ever runs out of marks. The unmarked entry must still leave in its turn.
task automatic test_read_marked_turn();
  localparam int unsigned HELD_TRK = 31;
  localparam int unsigned POOL_TRKS = 30;
  localparam int unsigned RETURN_MIN = 46;
  localparam int unsigned CYCLES = 400;
  localparam int unsigned OPEN_AT = 20;
  // the held-line bound, one more to the release register and one for the sampling of this loop
  localparam int unsigned HELD_WAIT = 189;
  smie_mac_out_t expect_out[2][NUM_RD_TRK];
  bit            busy      [2][NUM_RD_TRK];
  int unsigned   free_at   [2][NUM_RD_TRK];
  int unsigned   next_trk  [2];
  int unsigned   granted;
  int unsigned   open_cycle;
  int unsigned   held_at;
  int unsigned   sent;
  int unsigned   bypassed;
  int unsigned   checked;
  int unsigned   outstanding;

  start_test("read_marked_turn");
  reset_dut();
  for (int p = 0; p < 2; p++) begin
    next_trk[p] = 2;
    for (int t = 0; t < NUM_RD_TRK; t++) begin
      busy[p][t]    = 1'b0;
      free_at[p][t] = 0;
    end
  end
  open_cycle  = 0;
  held_at     = 0;
  sent        = 0;
  bypassed    = 0;
  checked     = 0;
  outstanding = 0;

  // held line and two marked entries per port, written while room is low
  room[0] = 1'b0;
  room[1] = 1'b0;
  order_ok[0][HELD_TRK] = 1'b0;
  tick();
  expect_out[0][HELD_TRK] = make_out(make_ctx(OP_READ, 0, HELD_TRK, new_op(), 5, 0), random_line(),
                                     1'b1, 1'b1, 1'b0, 1'b0);
  busy[0][HELD_TRK] = 1'b1;
  outstanding++;
  send_out(expect_out[0][HELD_TRK]);
  for (int p = 0; p < 2; p++) begin
    for (int t = 0; t < 2; t++) begin
      expect_out[p][t] = make_out(make_ctx(OP_READ, p, t, new_op(), 6, 0), random_line(), 1'b1,
                                  1'b1, 1'b0, 1'b0);
      busy[p][t] = 1'b1;
      outstanding++;
      send_out(expect_out[p][t]);
    end
  end
  room[0] = 1'b1;
  room[1] = 1'b1;

  // both ports ask in every cycle, so bank 0 grants them in turn, port 0 first
  granted = 0;
  for (int c = 0; c < CYCLES + TIMEOUT; c++) begin
    bit pattern;
    pattern = (c < CYCLES);
    if (!pattern && outstanding == 0) break;
    if (c == OPEN_AT) begin
      order_ok[0][HELD_TRK] = 1'b1;
      open_cycle = cycle;
    end

    while (checked < seen_r.size()) begin
      int unsigned p;
      int unsigned trk;
      p   = seen_r[checked].port;
      trk = seen_r[checked].rsp.trk;
      check(p < 2 && busy[p][trk], $sformatf("release of idle port %0d tracker %0d", p, trk));
      if (p < 2 && busy[p][trk]) begin
        check(rsp_matches(seen_r[checked].rsp, expect_out[p][trk]), $sformatf(
              "port %0d tracker %0d", p, trk));
        if (seen_r[checked].at == mac_out_read_at[rsp_index(p, trk)] + 1) bypassed++;
        if (p == 0 && trk == HELD_TRK) held_at = seen_r[checked].at;
        busy[p][trk]    = 1'b0;
        free_at[p][trk] = seen_r[checked].at + RETURN_MIN;
        outstanding--;
      end
      checked++;
    end

    // a fresh line for the granted port on its next tracker that came back long enough ago
    mac_out_valid = 1'b0;
    if (pattern) begin
      for (int k = 0; k < POOL_TRKS; k++) begin
        int unsigned trk;
        trk = (next_trk[granted] + k) % POOL_TRKS;
        if (!mac_out_valid && !busy[granted][trk] && cycle >= free_at[granted][trk]) begin
          expect_out[granted][trk] = make_out(make_ctx(OP_READ, granted, trk, new_op(), 7, 0),
                                              random_line(), 1'b1, 1'b1, 1'b0, 1'b0);
          busy[granted][trk] = 1'b1;
          next_trk[granted] = (trk + 1) % POOL_TRKS;
          outstanding++;
          sent++;
          mac_out_valid = 1'b1;
          mac_out       = expect_out[granted][trk];
        end
      end
    end
    granted = 1 - granted;
    tick();
  end
  mac_out_valid = 1'b0;
  idle(2);

  $display("read_marked_turn: held line released %0d cycles after its order, %0d fresh lines",
           held_at - open_cycle, sent);
  check(held_at != 0 && held_at - open_cycle <= HELD_WAIT, $sformatf(
        "held line released %0d cycles after its order", held_at - open_cycle));
  check(bypassed == 0, $sformatf("%0d fresh lines released at once", bypassed));
  check(sent > CYCLES * 9 / 10, $sformatf("only %0d fresh lines sent", sent));
  check(outstanding == 0, $sformatf("%0d reads never released", outstanding));
  end_test();
endtask

// Every port has 14 read pairs, A on tracker 2i and B on tracker 2i + 1, both of ID i. The memory
// returns every B first, and the A lines then reach the verifier at 0.9 lines per cycle, those of
// port 0 first and then those of ports 1 to 3 in rotation. A B line is counted from the cycle after
// the R handshake of its A, which the ingress makes one cycle after the release register.
task automatic test_read_pair_latency();
  localparam int unsigned PAIRS = 14;
  localparam int unsigned BUDGET = 40;
  smie_mac_out_t a_out   [NUM_PORTS][PAIRS];
  smie_mac_out_t b_out   [NUM_PORTS][PAIRS];
  int unsigned   a_at    [NUM_PORTS][PAIRS];
  int unsigned   b_at    [NUM_PORTS][PAIRS];
  int unsigned   a_port  [$];
  int unsigned   a_pair  [$];
  int unsigned   worst   [NUM_PORTS];
  int unsigned   checked;
  int unsigned   released;

  start_test("read_pair_latency");
  reset_dut();
  checked  = 0;
  released = 0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    worst[p] = 0;
    for (int i = 0; i < PAIRS; i++) begin
      a_out[p][i] = make_out(make_ctx(OP_READ, p, 2 * i, new_op(), 1, 0), random_line(), 1'b1,
                             1'b1, 1'b0, 1'b0);
      b_out[p][i] = make_out(make_ctx(OP_READ, p, 2 * i + 1, new_op(), 2, 0), random_line(), 1'b1,
                             1'b1, 1'b0, 1'b0);
      order_ok[p][2*i+1] = 1'b0;
    end
  end
  tick();
  for (int p = 0; p < NUM_PORTS; p++) begin
    for (int i = 0; i < PAIRS; i++) send_out(b_out[p][i]);
  end
  idle(2);
  check(seen_r.size() == 0, $sformatf("%0d releases before the A lines", seen_r.size()));

  for (int i = 0; i < PAIRS; i++) begin
    a_port.push_back(0);
    a_pair.push_back(i);
  end
  for (int i = 0; i < PAIRS; i++) begin
    for (int p = 1; p < NUM_PORTS; p++) begin
      a_port.push_back(p);
      a_pair.push_back(i);
    end
  end

  // one idle cycle in every ten
  for (int c = 0; c < 10 * PAIRS * NUM_PORTS + TIMEOUT; c++) begin
    if (a_port.size() == 0 && released == 2 * PAIRS * NUM_PORTS) break;
    while (checked < seen_r.size()) begin
      int unsigned p;
      int unsigned trk;
      p   = seen_r[checked].port;
      trk = seen_r[checked].rsp.trk;
      if (trk % 2 == 0) begin
        check(rsp_matches(seen_r[checked].rsp, a_out[p][trk/2]), $sformatf(
              "A line of port %0d tracker %0d", p, trk));
        a_at[p][trk/2] = seen_r[checked].at;
        order_ok[p][trk+1] = 1'b1;
      end else begin
        check(rsp_matches(seen_r[checked].rsp, b_out[p][trk/2]), $sformatf(
              "B line of port %0d tracker %0d", p, trk));
        b_at[p][trk/2] = seen_r[checked].at;
        if (b_at[p][trk/2] - a_at[p][trk/2] - 1 > worst[p]) begin
          worst[p] = b_at[p][trk/2] - a_at[p][trk/2] - 1;
        end
      end
      released++;
      checked++;
    end

    mac_out_valid = 1'b0;
    if (c % 10 != 9 && a_port.size() > 0) begin
      mac_out_valid = 1'b1;
      mac_out       = a_out[a_port[0]][a_pair[0]];
      void'(a_port.pop_front());
      void'(a_pair.pop_front());
    end
    tick();
  end
  mac_out_valid = 1'b0;
  idle(2);

  check(released == 2 * PAIRS * NUM_PORTS, $sformatf("%0d of %0d lines released", released,
                                                     2 * PAIRS * NUM_PORTS));
  $display("read_pair_latency: B line of port 0 pair %0d counted %0d cycles, worst per port %0d %0d %0d %0d",
           PAIRS - 1, b_at[0][PAIRS-1] - a_at[0][PAIRS-1] - 1, worst[0], worst[1], worst[2],
           worst[3]);
  for (int p = 0; p < NUM_PORTS; p++) begin
    check(worst[p] <= BUDGET, $sformatf("a B line of port %0d counted %0d cycles", p, worst[p]));
  end
  end_test();
endtask

// random lines, refusals, order bits and room against a model of the outstanding reads
task automatic test_read_random_release();
  localparam int unsigned CYCLES = 3000;
  bit            busy         [RBUF_DEPTH];
  bit            refused      [RBUF_DEPTH];
  smie_mac_out_t expect_out   [RBUF_DEPTH];
  smie_ctx_t     expect_refuse[RBUF_DEPTH];
  int unsigned   sent;
  int unsigned   checked;
  int unsigned   outstanding;

  start_test("read_random_release");
  reset_dut();
  sent        = 0;
  checked     = 0;
  outstanding = 0;
  for (int i = 0; i < RBUF_DEPTH; i++) busy[i] = 1'b0;

  for (int c = 0; c < CYCLES + TIMEOUT; c++) begin
    bit draining;
    draining = (c >= CYCLES);
    if (draining && outstanding == 0) break;

    // releases seen so far
    while (checked < seen_r.size()) begin
      int unsigned idx;
      idx = rsp_index(seen_r[checked].port, seen_r[checked].rsp.trk);
      check(busy[idx], $sformatf("release of idle entry %0d", idx));
      if (busy[idx]) begin
        if (refused[idx]) begin
          check(
              seen_r[checked].rsp.resp == RESP_SLVERR && seen_r[checked].rsp.data == '0
                  && !seen_r[checked].rsp.counted && seen_r[checked].rsp.slot == expect_refuse[idx].slot,
              $sformatf("refused entry %0d", idx));
        end else begin
          check(rsp_matches(seen_r[checked].rsp, expect_out[idx]), $sformatf("entry %0d", idx));
        end
        busy[idx] = 1'b0;
        outstanding--;
      end
      checked++;
    end

    // order bits and room
    for (int p = 0; p < NUM_PORTS; p++) begin
      order_ok[p] = draining ? '1 : ($urandom | $urandom);
      room[p]     = draining ? 1'b1 : 1'(($urandom % 5) != 0);
    end

    // new line and refusal
    mac_out_valid = 1'b0;
    refuse_valid  = 1'b0;
    if (!draining) begin
      int unsigned idx;
      int unsigned kind_draw;
      idx = $urandom % RBUF_DEPTH;
      kind_draw = $urandom % 10;
      if (!busy[idx] && kind_draw < 7) begin
        smie_mac_out_t out;
        out = make_out(
            make_ctx(
                OP_READ, idx / NUM_RD_TRK, idx % NUM_RD_TRK, new_op(), $urandom % NUM_SLOTS, 0
            ),
            random_line(),
            1'($urandom % 8 != 0),
            1'($urandom % 16 != 0),
            1'($urandom % 16 == 0),
            1'b0
        );
        busy[idx] = 1'b1;
        refused[idx] = 1'b0;
        expect_out[idx] = out;
        outstanding++;
        sent++;
        mac_out_valid = 1'b1;
        mac_out       = out;
      end
      idx = $urandom % RBUF_DEPTH;
      if (!busy[idx] && kind_draw == 9) begin
        smie_ctx_t ctx;
        ctx = make_ctx(OP_READ, idx / NUM_RD_TRK, idx % NUM_RD_TRK, new_op(), $urandom % NUM_SLOTS,
                       0);
        busy[idx] = 1'b1;
        refused[idx] = 1'b1;
        expect_refuse[idx] = ctx;
        outstanding++;
        sent++;
        refuse_valid = 1'b1;
        refuse       = ctx;
      end
    end
    tick();
  end
  mac_out_valid = 1'b0;
  refuse_valid  = 1'b0;
  idle(2);
  check(outstanding == 0, $sformatf("%0d reads never released", outstanding));
  check(sent > 1000, $sformatf("only %0d reads sent", sent));
  order_ok = '1;
  room     = '1;
  end_test();
endtask

typedef struct {
  smie_op_kind_e    kind;
  bit               tag_equal;
  bit               gen_ok;
  bit               dn_err;
  bit               merged;
  smie_fault_kind_e fault;
} fault_case_t;

// fault kinds for every mac result kind
task automatic test_fault_filing();
  fault_case_t cases[$];
  smie_mac_out_t outs[$];
  int unsigned expected[$];
  int unsigned pwrite_op;

  start_test("fault_filing");
  reset_dut();
  cases = '{
      '{OP_READ, 1, 1, 0, 0, FAULT_NONE},
      '{OP_READ, 0, 1, 0, 0, FAULT_READ},
      '{OP_READ, 1, 0, 0, 0, FAULT_READ},
      '{OP_READ, 0, 0, 1, 0, FAULT_DN_READ},
      '{OP_PWRITE, 1, 1, 0, 0, FAULT_NONE},
      '{OP_PWRITE, 0, 1, 0, 1, FAULT_NONE},
      '{OP_PWRITE, 0, 1, 0, 0, FAULT_PWRITE},
      '{OP_PWRITE, 1, 0, 0, 0, FAULT_PWRITE},
      '{OP_PWRITE, 1, 1, 1, 0, FAULT_DN_READ},
      '{OP_SCRUB, 1, 1, 0, 0, FAULT_NONE},
      '{OP_SCRUB, 0, 1, 0, 0, FAULT_SCRUB},
      '{OP_SCRUB, 0, 1, 1, 0, FAULT_DN_READ},
      '{OP_RAW, 0, 1, 0, 0, FAULT_NONE},
      '{OP_RAW, 1, 1, 1, 0, FAULT_DN_READ},
      '{OP_WRITE, 0, 0, 0, 0, FAULT_NONE},
      '{OP_INIT, 0, 1, 0, 0, FAULT_NONE},
      '{OP_WBACK, 0, 1, 0, 0, FAULT_NONE}
  };
  foreach (cases[i]) begin
    smie_ctx_t   ctx;
    int unsigned op;
    // the second pass reuses the op of the verified first pass
    if (cases[i].kind == OP_PWRITE && cases[i].merged) begin
      op = pwrite_op;
    end else begin
      op = next_op;
      next_op++;
    end
    if (cases[i].kind == OP_PWRITE && !cases[i].merged && cases[i].tag_equal && cases[i].gen_ok
          && !cases[i].dn_err) begin
      pwrite_op = op;
    end
    ctx = make_ctx(
        cases[i].kind,
        cases[i].kind inside {OP_INIT, OP_WBACK, OP_SCRUB, OP_RAW} ? SRC_MAINT : i % NUM_PORTS,
        i,
        op,
        i,
        i % NUM_DOMAINS
    );
    if (cases[i].kind inside {OP_WRITE, OP_INIT, OP_WBACK}) send_wtag(ctx);
    outs.push_back(
        make_out(
        ctx, random_line(), cases[i].tag_equal, cases[i].gen_ok, cases[i].dn_err, cases[i].merged));
    if (cases[i].fault != FAULT_NONE) expected.push_back(i);
  end
  foreach (outs[i]) send_out(outs[i]);
  idle(20);
  check(seen_fault.size() == expected.size(), $sformatf(
        "%0d records, %0d expected", seen_fault.size(), expected.size()));
  foreach (seen_fault[j]) begin
    if (j < expected.size()) begin
      int unsigned i;
      i = expected[j];
      check(
          seen_fault[j].domain == outs[i].ctx.domain && seen_fault[j].record.kind == cases[i].fault
              && seen_fault[j].record.slot == outs[i].ctx.slot && seen_fault[j].record.line == outs[i].ctx.line
              && seen_fault[j].record.syndrome == outs[i].syndrome,
          $sformatf("record of case %0d", i));
    end
  end
  end_test();
endtask
