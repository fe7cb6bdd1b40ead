// directed and random tests, included into the testbench module

task automatic expect_order(int ids[$], string what);
  for (int i = 1; i < ids.size(); i++) begin
    if (!reqs[ids[i]].picked || !reqs[ids[i-1]].picked ||
        reqs[ids[i]].t_pick <= reqs[ids[i-1]].t_pick) begin
      fail($sformatf("%s: request %0d not picked after request %0d", what, ids[i], ids[i-1]));
    end
  end
endtask

function automatic real share(longint part, longint whole);
  return (whole == 0) ? 0.0 : real'(part) / real'(whole);
endfunction

// mixed traffic with hazards, shared ids, small caps and slot changes
task automatic test_random();
  int slot_pool[6] = '{1, 2, 3, 4, 5, 6};
  cpl_max = 80;
  credit_rate = 3;
  slot_max_rd[2] = 3;
  slot_max_wr[2] = 2;
  slot_max_rd[3] = 1;
  slot_max_wr[3] = 1;
  slot_usable[7] = 1'b0;
  for (int s = 0; s < NUM_SRCS; s++) begin
    cfg[s].enable = 1'b1;
    cfg[s].rate = 40;
    cfg[s].backlog = 12;
    cfg[s].slots = '{slot_pool[s], slot_pool[s+1], 7};
    cfg[s].line_pool = 24;
    cfg[s].id_pool = 3;
    src_weight[s] = WEIGHT_W'(s + 1);
  end
  for (int i = 0; i < 8000; i++) begin
    step();
    if ($urandom_range(199) == 0) begin
      int t;
      t = $urandom_range(6, 1);
      slot_hold[t] = !slot_hold[t];
    end
    tweak_block = ($urandom_range(49) == 0);
    if (i % 1500 == 700) begin
      slot_closing[6] = 1'b1;
      slot_usable[6]  = 1'b0;
    end
    if (i % 1500 == 1100) begin
      slot_closing[6] = 1'b0;
      slot_usable[6] = 1'b1;
      slot_gen[6] = slot_gen[6] + 1'b1;
    end
  end
  slot_hold   = '0;
  tweak_block = 1'b0;
  drain(20000);
endtask

// same-line chain across sources and kinds, consecutive merges
task automatic test_same_line();
  int ids[$];
  longint line;
  line = 64'h3_1234_5678;
  cpl_min = 40;
  cpl_max = 40;
  ids.push_back(add_request(0, OP_WRITE, 1, line, 1));
  ids.push_back(add_request(1, OP_READ, 2, line, 1));
  ids.push_back(add_request(2, OP_PWRITE, 3, line, 1));
  ids.push_back(add_request(4, OP_INIT, 4, line, 0));
  step();
  ids.push_back(add_request(3, OP_READ, 5, line, 2));
  step();
  ids.push_back(add_request(3, OP_WRITE, 5, line, 2));
  ids.push_back(add_request(0, OP_READ, 1, line + 1, 3));
  step();
  ids.push_back(add_request(1, OP_READ, 2, line, 4));
  drain(3000);
  expect_order('{ids[0], ids[1], ids[2], ids[3], ids[4], ids[5], ids[7]}, "same line");
  for (int i = 1; i < 6; i++) begin
    if (reqs[ids[i]].t_pick <= reqs[ids[i-1]].t_cpl) begin
      fail($sformatf("request %0d picked before its predecessor completed", ids[i]));
    end
  end
  if (reqs[ids[6]].t_pick >= reqs[ids[1]].t_pick) begin
    fail("a different line waited behind the chain");
  end
endtask

// same id over slots of different weight
task automatic test_same_id();
  int reads [$];
  int writes[$];
  slot_weight[10] = WEIGHT_W'(1);
  slot_weight[11] = WEIGHT_W'(8);
  cpl_min = 10;
  cpl_max = 50;
  for (int i = 0; i < 24; i++) begin
    reads.push_back(add_request(1, OP_READ, (i % 3 == 0) ? 10 : 11, 64'h100 + i, 7));
    if (i % 4 == 0) writes.push_back(add_request(1, OP_WRITE, 11 - (i % 2), 64'h200 + i, 7));
    step();
  end
  drain(4000);
  expect_order(reads, "same id reads");
  expect_order(writes, "same id writes");
endtask

// a refusal between a write and a read of the same line keeps its place
task automatic test_refuse_chain();
  int write_id;
  int refused_id;
  int read_id;
  longint line;
  line = 64'h77_0000;
  slot_usable[40] = 1'b0;
  cpl_min = 300;
  cpl_max = 300;
  write_id = add_request(0, OP_WRITE, 5, line, 1);
  step();
  refused_id = add_request(1, OP_READ, 40, line, 1);
  step();
  read_id = add_request(2, OP_READ, 5, line, 1);
  run_cycles(200);
  if (reqs[refused_id].picked) fail("refusal overtook the same-line write");
  if (reqs[read_id].picked) fail("read overtook the same-line write");
  cpl_min = 5;
  cpl_max = 5;
  drain(2000);
  if (!reqs[refused_id].refused) fail("request on an unusable slot was not refused");
  if (reqs[refused_id].t_pick <= reqs[write_id].t_cpl) fail("refusal before write completed");
  if (reqs[read_id].t_pick <= reqs[refused_id].t_cpl) fail("read before refusal completed");
endtask

// a refusal waits for its older same-id request
task automatic test_refuse_id();
  int held_id;
  int refused_id;
  slot_usable[40] = 1'b0;
  slot_hold[5] = 1'b1;
  held_id = add_request(0, OP_READ, 5, 64'h10, 9);
  step();
  refused_id = add_request(0, OP_READ, 40, 64'h20, 9);
  run_cycles(200);
  if (reqs[refused_id].picked) fail("refusal overtook an older same-id read");
  slot_hold[5] = 1'b0;
  drain(2000);
  expect_order('{held_id, refused_id}, "same id refusal");
endtask

// partial writes keep their share against a saturating stream of cost-1 reads
task automatic test_pwrite_meter();
  longint total;
  credit_rate = 1;
  cpl_min = 10;
  cpl_max = 30;
  done_max = 10;
  for (int t = 0; t < NUM_SLOTS; t++) begin
    slot_max_rd[t] = CAP_W'(255);
    slot_max_wr[t] = CAP_W'(255);
  end
  for (int s = 0; s < NUM_PORTS; s++) begin
    cfg[s].enable = 1'b1;
    cfg[s].rate = 100;
    cfg[s].backlog = 20;
    cfg[s].slots = '{2 * s + 1, 2 * s + 2};
    cfg[s].kinds = (s == 0) ? '{OP_PWRITE} : '{OP_READ};
  end
  run_cycles(1000);
  stat_on = 1'b1;
  run_cycles(8000);
  stat_on = 1'b0;
  total   = 0;
  for (int s = 0; s < NUM_SRCS; s++) total += src_cost[s];
  $display("  pwrite_meter: %0d mac slots in 8000 cycles, partial-write share %0.3f", total, share(
           src_cost[0], total));
  if (share(src_cost[0], total) < 0.9 * 0.25) fail("partial writes starved");
  if (total < 7000) fail("mac slots left idle under saturation");
  drain(20000);
endtask

// continuous traffic to a closing slot does not hold its release
task automatic test_release_live();
  int blocker_id;
  int late_id;
  int live_seen;
  cpl_min = 5;
  cpl_max = 40;
  query_slot = SLOT_W'(20);
  cfg[0].enable = 1'b1;
  cfg[0].rate = 100;
  cfg[0].slots = '{20};
  cfg[1].enable = 1'b1;
  cfg[1].rate = 100;
  cfg[1].slots = '{20, 21};
  run_cycles(400);
  if (!slot_live) fail("slot with traffic not reported live");
  slot_closing[20] = 1'b1;
  slot_usable[20] = 1'b0;
  blocker_id = add_request(2, OP_WRITE, 21, 64'h5555, 3);
  wait_picked(blocker_id, 100);
  delay_completion(blocker_id, 800);
  late_id   = add_request(3, OP_READ, 20, 64'h5555, 3);
  live_seen = -1;
  for (int i = 0; i < 600; i++) begin
    step();
    if (!slot_live && live_seen < 0) live_seen = i;
  end
  if (live_seen < 0) fail("release never saw the slot idle under continuous traffic");
  else $display("  release_live: slot idle %0d cycles after closing", live_seen);
  if (reqs[late_id].picked) fail("request behind the long write was picked early");
  slot_closing[20] = 1'b0;
  slot_usable[20] = 1'b1;
  slot_gen[20] = slot_gen[20] + 1'b1;
  drain(5000);
  if (!reqs[late_id].refused) fail("request merged while closing was granted after rebind");
endtask

// table full: the merge waits and nothing is lost
task automatic test_table_full();
  int ids[$];
  completions_on = 1'b0;
  trk_share = 1'b1;
  for (int i = 0; i < 320; i++) begin
    ids.push_back(add_request(
                  i % NUM_PORTS, (i % 2) ? OP_READ : OP_WRITE, (i % 8) + 1, 64'h9000 + i, i % 16));
    if (i % 2) step();
  end
  run_cycles(800);
  if (max_live != NUM_OPS) fail($sformatf("table held at most %0d operations", max_live));
  if (live_count != NUM_OPS) fail($sformatf("%0d operations live while full", live_count));
  drain(20000);
endtask

// shares of mac slots by source weight and slot weight
task automatic test_drr_shares();
  longint total;
  longint source1;
  int weights[NUM_SRCS] = '{1, 2, 3, 4, 2};
  int slot_weights[3] = '{1, 2, 5};
  credit_rate = 1;
  cpl_min = 5;
  cpl_max = 20;
  done_max = 10;
  for (int t = 0; t < NUM_SLOTS; t++) begin
    slot_max_rd[t] = CAP_W'(255);
    slot_max_wr[t] = CAP_W'(255);
  end
  for (int s = 0; s < NUM_SRCS; s++) begin
    cfg[s].enable = 1'b1;
    cfg[s].rate = 100;
    cfg[s].backlog = 24;
    cfg[s].id_pool = -1;
    cfg[s].slots = '{3 * s + 12, 3 * s + 13, 3 * s + 14};
    if (s == SRC_MAINT) cfg[s].kinds = '{OP_INIT, OP_SCRUB, OP_WBACK};
    src_weight[s] = WEIGHT_W'(weights[s]);
  end
  for (int i = 0; i < 3; i++) slot_weight[15+i] = WEIGHT_W'(slot_weights[i]);
  run_cycles(2000);
  stat_on = 1'b1;
  run_cycles(12000);
  stat_on = 1'b0;
  total   = 0;
  for (int s = 0; s < NUM_SRCS; s++) total += src_cost[s];
  for (int s = 0; s < NUM_SRCS; s++) begin
    real expected;
    expected = real'(weights[s]) / 12.0;
    $display("  drr_shares: source %0d share %0.3f, weight share %0.3f", s, share(
             src_cost[s], total), expected);
    if (share(
            src_cost[s], total
        ) < 0.9 * expected || share(
            src_cost[s], total
        ) > 1.1 * expected) begin
      fail($sformatf("source %0d share off its weight", s));
    end
  end
  source1 = src_cost[1];
  for (int i = 0; i < 3; i++) begin
    real expected;
    expected = real'(slot_weights[i]) / 8.0;
    $display("  drr_shares: source 1 slot %0d share %0.3f, weight share %0.3f", 15 + i, share(
             slot_cost[1][15+i], source1), expected);
    if (share(
            slot_cost[1][15+i], source1
        ) < 0.85 * expected || share(
            slot_cost[1][15+i], source1
        ) > 1.15 * expected) begin
      fail($sformatf("slot %0d share off its weight", 15 + i));
    end
  end
  if (total < 11000) fail("mac slots left idle under saturation");
  drain(20000);
endtask

// tight caps and slow credits
task automatic test_caps_credits();
  credit_rate = 7;
  done_max = 80;
  for (int t = 1; t <= 4; t++) begin
    slot_max_rd[t] = CAP_W'(2);
    slot_max_wr[t] = CAP_W'(1);
  end
  for (int s = 0; s < NUM_SRCS; s++) begin
    cfg[s].enable = 1'b1;
    cfg[s].rate = 80;
    cfg[s].backlog = 16;
    cfg[s].slots = '{1, 2, 3, 4};
    cfg[s].line_pool = 0;
  end
  run_cycles(6000);
  drain(20000);
  for (int s = 0; s < NUM_SRCS; s++) begin
    if (kind_count[s][OP_READ] + kind_count[s][OP_WRITE] + kind_count[s][OP_INIT] == 0) begin
      fail($sformatf("source %0d made no progress", s));
    end
  end
endtask

// one slot per port still fills every mac slot
task automatic test_port_rate();
  longint total;
  credit_rate = 1;
  cpl_min = 40;
  cpl_max = 60;
  done_max = 20;
  for (int s = 0; s < NUM_PORTS; s++) begin
    cfg[s].enable = 1'b1;
    cfg[s].rate = 100;
    cfg[s].backlog = 8;
    cfg[s].id_pool = -1;
    cfg[s].slots = '{s + 1};
    cfg[s].kinds = '{OP_READ, OP_WRITE};
  end
  run_cycles(1000);
  stat_on = 1'b1;
  run_cycles(5000);
  stat_on = 1'b0;
  total   = 0;
  for (int s = 0; s < NUM_SRCS; s++) total += src_cost[s];
  $display("  port_rate: %0d mac slots in 5000 cycles", total);
  if (total < 4750) fail("fewer than 0.95 grants per cycle with one slot per port");
  drain(20000);
endtask

// unloaded delays through merge, pick and wake
task automatic test_latency();
  int first_id;
  int second_id;
  int merge_to_grant;
  int cpl_to_grant;
  cpl_min  = 30;
  cpl_max  = 30;
  first_id = add_request(0, OP_READ, 1, 64'h4000, 1);
  step();
  second_id = add_request(1, OP_WRITE, 2, 64'h4000, 1);
  drain(500);
  merge_to_grant = int'(reqs[first_id].t_pick - reqs[first_id].t_merge);
  cpl_to_grant   = int'(reqs[second_id].t_pick - reqs[first_id].t_cpl);
  $display("  latency: merge to grant %0d cycles, completion to successor grant %0d cycles",
           merge_to_grant, cpl_to_grant);
  if (merge_to_grant > MERGE_TO_GRANT_MAX) fail("merge to grant slower than the pipeline depth");
  if (cpl_to_grant > CPL_TO_GRANT_MAX)
    fail("completion to successor grant slower than the pipeline");
endtask

// reads of a queue go on while the write ahead of them waits for a write queue credit
task automatic test_channel_split();
  int write_id;
  int reads[$];
  cpl_min   = 5;
  cpl_max   = 10;
  trk_share = 1'b1;
  wq_hold   = 1'b1;
  for (int t = 0; t < NUM_SLOTS; t++) begin
    slot_max_rd[t] = CAP_W'(255);
    slot_max_wr[t] = CAP_W'(255);
  end
  for (int i = 0; i < WQ_DEPTH; i++) begin
    void'(add_request(1, OP_WRITE, 9, 64'h8000 + i, i % 16));
    step();
  end
  // one queue takes a pick every few cycles, the time the new head needs to show
  run_cycles(400);
  if (wq_occ != WQ_DEPTH) fail($sformatf("%0d write queue credits in use, not all", wq_occ));
  write_id = add_request(0, OP_WRITE, 5, 64'hA000, 1);
  step();
  for (int i = 0; i < 8; i++) begin
    reads.push_back(add_request(0, OP_READ, 5, 64'hB000 + i, 2));
    step();
  end
  run_cycles(100);
  if (reqs[write_id].picked) fail("write picked without a write queue credit");
  foreach (reads[i]) begin
    if (!reqs[reads[i]].picked) fail($sformatf("read %0d waited behind the write", i));
  end
  wq_hold = 1'b0;
  drain(5000);
  if (!reqs[write_id].picked) fail("write never picked after the credits came back");
endtask

// empty table after reset, then the answer two cycles after the query slot changes
task automatic test_release_reset();
  int held_id;
  rst_n = 1'b0;
  query_slot = SLOT_W'(5);
  repeat (3) begin
    @(negedge clk);
    if (slot_live !== 1'b0) fail("slot reported live during reset");
  end
  rst_n = 1'b1;
  if (slot_live !== 1'b0) fail("slot reported live at reset release");
  for (int i = 0; i < 4; i++) begin
    step();
    if (slot_live !== 1'b0) fail($sformatf("slot reported live %0d cycles after reset", i + 1));
  end
  slot_hold[5] = 1'b1;
  held_id = add_request(0, OP_READ, 5, 64'h6000, 1);
  run_cycles(20);
  if (!reqs[held_id].merged) fail("held request never merged");
  query_slot = SLOT_W'(6);
  run_cycles(2);
  if (slot_live !== 1'b0) fail("empty slot reported live two cycles after the query");
  query_slot = SLOT_W'(5);
  run_cycles(2);
  if (slot_live !== 1'b1) fail("slot with a waiting request not live two cycles after the query");
  query_slot = SLOT_W'(6);
  run_cycles(2);
  if (slot_live !== 1'b0) fail("query answer did not follow the slot within two cycles");
  slot_hold[5] = 1'b0;
  drain(2000);
endtask

// refusals of all sources at once take turns
task automatic test_refuse_rotation();
  int order[$];
  int count[NUM_SRCS];
  trk_share = 1'b1;
  for (int s = 0; s < NUM_SRCS; s++) slot_hold[s+1] = 1'b1;
  for (int i = 0; i < 8; i++) begin
    for (int s = 0; s < NUM_SRCS; s++) begin
      void'(add_request(s, (s == SRC_MAINT) ? OP_SCRUB : OP_READ, s + 1, 64'hC000 + 16 * s + i, i));
    end
  end
  run_cycles(100);
  foreach (reqs[i]) begin
    if (!reqs[i].merged || reqs[i].picked)
      fail($sformatf("request %0d not waiting at its slot", i));
  end
  for (int s = 0; s < NUM_SRCS; s++) slot_usable[s+1] = 1'b0;
  drain(2000);
  order = reqs.find_index() with (item.refused);
  order.sort() with (reqs[item].t_pick);
  if (order.size() != reqs.size())
    fail($sformatf("%0d of %0d requests refused", order.size(), reqs.size()));
  for (int s = 0; s < NUM_SRCS; s++) count[s] = 0;
  for (int i = 0; i < 2 * NUM_SRCS && i < order.size(); i++) count[reqs[order[i]].src]++;
  for (int s = 0; s < NUM_SRCS; s++) begin
    if (count[s] != 2)
      fail($sformatf("source %0d took %0d of the first %0d refusals", s, count[s], 2 * NUM_SRCS));
  end
endtask

// reads of other ports on uncapped slots, enough to pick in every cycle
task automatic background_reads();
  for (int s = 1; s < NUM_PORTS; s++) begin
    cfg[s].enable = 1'b1;
    cfg[s].rate = 100;
    cfg[s].backlog = 24;
    cfg[s].id_pool = -1;
    cfg[s].kinds = '{OP_READ};
    cfg[s].slots = '{4 * s + 36, 4 * s + 37, 4 * s + 38, 4 * s + 39};
    for (int i = 0; i < 4; i++) slot_max_rd[4*s+36+i] = CAP_W'(255);
  end
endtask

// a read cap is filled exactly while a backlog of other slots is picked in every cycle
task automatic test_read_cap_reach();
  int caps  [2] = '{1, 3};
  int picks;
  credit_rate = 1;
  cpl_min = 5;
  cpl_max = 10;
  done_max = 10;
  for (int k = 0; k < 2; k++) begin
    slot_max_rd[30+k] = CAP_W'(caps[k]);
    rdone_hold[30+k]  = 1'b1;
    slot_hold[30+k]   = 1'b1;
    for (int i = 0; i < caps[k] + 3; i++) begin
      void'(add_request(0, OP_READ, 30 + k, 64'hD000 + 16 * k + i, 8 * k + i));
    end
  end
  for (int s = 1; s < NUM_PORTS; s++) begin
    for (int i = 0; i < 24; i++) begin
      int slot;
      slot = 4 * s + 36 + i % 4;
      slot_max_rd[slot] = CAP_W'(255);
      slot_hold[slot] = 1'b1;
      void'(add_request(s, OP_READ, slot, 64'hD100 + 32 * s + i, i));
    end
  end
  run_cycles(150);
  for (int t = 40; t < 52; t++) slot_hold[t] = 1'b0;
  run_cycles(6);
  slot_hold[30] = 1'b0;
  slot_hold[31] = 1'b0;
  run_cycles(50);
  picks = 0;
  foreach (reqs[i]) picks += reqs[i].picked;
  $display("  read_cap_reach: %0d picks, slot 30 holds %0d reads, slot 31 holds %0d", picks,
           rd_out[30], rd_out[31]);
  for (int k = 0; k < 2; k++) begin
    if (rd_out[30+k] != caps[k]) begin
      fail($sformatf("slot %0d holds %0d reads out, cap %0d", 30 + k, rd_out[30+k], caps[k]));
    end
    rdone_hold[30+k] = 1'b0;
  end
  drain(20000);
endtask

// the last write tag credit is used while reads are picked in every cycle
task automatic test_wtag_last();
  int writes  [$];
  int last_id;
  credit_rate = 1;
  cpl_min = 5;
  cpl_max = 10;
  done_max = 10;
  wtag_hold = 1'b1;
  for (int i = 0; i < WTAG_DEPTH - 1; i++) begin
    writes.push_back(add_request(0, OP_WRITE, 1 + i % 5, 64'hE000 + i, i));
    step();
  end
  foreach (writes[i]) wait_picked(writes[i], 200);
  if (wtag_occ != WTAG_DEPTH - 1) fail($sformatf("%0d write tag credits in use", wtag_occ));
  background_reads();
  run_cycles(100);
  last_id = add_request(0, OP_WRITE, 6, 64'hE100, 20);
  run_cycles(150);
  if (!reqs[last_id].picked) fail("write not picked with one write tag credit left");
  wtag_hold = 1'b0;
  drain(20000);
endtask

// the same id on another channel never waits, on the same channel it keeps its order
task automatic test_id_channels();
  int blocked_id;
  int free_id;
  int reads[$];
  slot_hold[8] = 1'b1;
  blocked_id   = add_request(0, OP_WRITE, 8, 64'hF000, 5);
  step();
  free_id = add_request(0, OP_READ, 9, 64'hF001, 5);
  wait_picked(free_id, 100);
  if (reqs[blocked_id].picked) fail("write picked on a held slot");
  slot_hold[8] = 1'b0;
  wait_picked(blocked_id, 100);
  slot_hold[8] = 1'b1;
  blocked_id   = add_request(1, OP_READ, 8, 64'hF002, 6);
  step();
  free_id = add_request(1, OP_WRITE, 9, 64'hF003, 6);
  wait_picked(free_id, 100);
  if (reqs[blocked_id].picked) fail("read picked on a held slot");
  step();
  reads.push_back(add_request(1, OP_READ, 10, 64'hF004, 6));
  run_cycles(100);
  if (reqs[reads[0]].picked) fail("read overtook an older same-id read of another slot");
  slot_hold[8] = 1'b0;
  drain(2000);
  expect_order('{blocked_id, reads[0]}, "same id reads over two slots");
endtask

task automatic run_test(string name);
  case (name)
    "random": test_random();
    "same_line": test_same_line();
    "same_id": test_same_id();
    "refuse_chain": test_refuse_chain();
    "refuse_id": test_refuse_id();
    "pwrite_meter": test_pwrite_meter();
    "release_live": test_release_live();
    "table_full": test_table_full();
    "drr_shares": test_drr_shares();
    "caps_credits": test_caps_credits();
    "latency": test_latency();
    "port_rate": test_port_rate();
    "channel_split": test_channel_split();
    "release_reset": test_release_reset();
    "refuse_rotation": test_refuse_rotation();
    "read_cap_reach": test_read_cap_reach();
    "wtag_last": test_wtag_last();
    "id_channels": test_id_channels();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
