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

// count grants of one list in consecutive cycles
function automatic int longest_run(int ids[$]);
  longint times[$];
  int run;
  int best;
  foreach (ids[i]) times.push_back(reqs[ids[i]].t_pick);
  times.sort();
  run  = 1;
  best = (times.size() > 0) ? 1 : 0;
  for (int i = 1; i < times.size(); i++) begin
    run  = (times[i] == times[i-1] + 1) ? run + 1 : 1;
    best = (run > best) ? run : best;
  end
  return best;
endfunction

// model counterexample P7: the second g0 pop of one list in consecutive cycles
task automatic test_p7_consecutive();
  int same [$];
  int other[$];
  cpl_min = 20;
  cpl_max = 40;
  slot_hold[1] = 1'b1;
  for (int i = 0; i < 6; i++) begin
    same.push_back(add_request(0, OP_WRITE, 1, 64'h7_0000 + i, 5));
    other.push_back(add_request(0, OP_WRITE, 1, 64'h7_0100 + i, 16 + i));
  end
  run_cycles(60);
  slot_hold[1] = 1'b0;
  drain(3000);
  expect_order(same, "same id writes of one list");
  begin
    int all[$];
    all = {same, other};
    $display("  p7_consecutive: longest run of consecutive grants %0d", longest_run(all));
    if (longest_run(all) < 4) fail("one list not granted in consecutive cycles");
  end
endtask

// model counterexample P8: same-id reads of one list merged back to back and with a gap
task automatic test_p8_same_id_burst();
  int burst [$];
  int gapped[$];
  cpl_min = 10;
  cpl_max = 30;
  for (int i = 0; i < 16; i++) begin
    burst.push_back(add_request(0, OP_READ, 0, 64'h8_0000 + i, 3));
  end
  drain(3000);
  expect_order(burst, "same id read burst");
  for (int i = 0; i < 12; i++) begin
    gapped.push_back(add_request(0, OP_READ, 0, 64'h8_0100 + i, 3));
    run_cycles(2);
  end
  drain(3000);
  expect_order(gapped, "same id reads with gaps");
  // the same chain behind one hazard drains at one entry per cycle
  begin
    int head_id;
    int chain[$];
    cpl_min = 200;
    cpl_max = 200;
    head_id = add_request(1, OP_WRITE, 2, 64'h8_0200, 9);
    step();
    chain.push_back(add_request(0, OP_READ, 0, 64'h8_0200, 4));
    for (int i = 1; i < 12; i++) chain.push_back(add_request(0, OP_READ, 0, 64'h8_0300 + i, 4));
    run_cycles(60);
    foreach (chain[i]) begin
      if (reqs[chain[i]].picked) fail("same-id read overtook its parked predecessor");
    end
    complete_now(head_id);
    cpl_min = 10;
    cpl_max = 30;
    drain(3000);
    expect_order(chain, "same id chain behind a hazard");
    $display("  p8_same_id_burst: chain of %0d granted in %0d cycles", chain.size(),
             reqs[chain[chain.size()-1]].t_pick - reqs[chain[0]].t_pick);
    if (reqs[chain[chain.size()-1]].t_pick - reqs[chain[0]].t_pick > 2 * chain.size())
      fail("same-id chain drained slower than one entry per two cycles");
  end
endtask

// hand a waiting completion to another port
function automatic void move_completion(int id, int port);
  for (int p = 0; p < NUM_CPL_PORTS; p++) begin
    for (int i = cpl_req[p].size() - 1; i >= 0; i--) begin
      if (p != port && cpl_req[p][i] == id) begin
        cpl_due[port].push_back(cpl_due[p][i]);
        cpl_req[port].push_back(id);
        cpl_due[p].delete(i);
        cpl_req[p].delete(i);
      end
    end
  end
endfunction

// four completions, a merge and a pick on one list in one cycle
task automatic test_four_cpl_merge();
  int preds[4];
  int parked[4];
  int stream[$];
  int hits;
  int all_four;
  cpl_min = 400;
  cpl_max = 400;
  hits = 0;
  all_four = 0;
  slot_usable[40] = 1'b0;
  // predecessors on four lines, one per completion path
  preds[0] = add_request(2, OP_READ, 5, 64'h9_0000, 1);
  preds[1] = add_request(2, OP_WRITE, 5, 64'h9_0001, 2);
  preds[2] = add_request(3, OP_PWRITE, 6, 64'h9_0002, 3);
  preds[3] = add_request(3, OP_WRITE, 6, 64'h9_0003, 4);
  run_cycles(30);
  foreach (preds[k]) wait_picked(preds[k], 100);
  // the partial write takes the write path's port, which the model may have given to B
  move_completion(preds[2], 2);
  // the fourth line gets a refusal behind its write
  begin
    int refusal;
    refusal = add_request(2, OP_READ, 40, 64'h9_0003, 7);
    run_cycles(10);
    for (int k = 0; k < 4; k++) parked[k] = add_request(1, OP_READ, 3, 64'h9_0000 + k, 10 + k);
    run_cycles(20);
    foreach (parked[k]) if (reqs[parked[k]].picked) fail("parked read granted early");
    // release the write behind the refusal, then time the other three to the refusal
    complete_now(preds[3]);
    for (int i = 0; i < 40 && !reqs[refusal].picked; i++) begin
      if (arb_optable_pick_valid && arb_optable_pick_refuse) begin
        for (int k = 0; k < 3; k++) begin
          for (int p = 0; p < NUM_CPL_PORTS; p++) begin
            foreach (cpl_req[p][j]) begin
              if (cpl_req[p][j] == preds[k]) cpl_due[p][j] = cycle + 1;
            end
          end
        end
      end
      stream.push_back(add_request(1, OP_READ, 3, 64'h9_1000 + i, 32 + i % 32));
      step();
      if (u_optable.cpl_valid_c1_q == 4'b1111) begin
        all_four++;
        if (u_optable.merge_valid_m1_q && u_optable.grant_valid_g1_q) hits++;
      end
    end
  end
  for (int i = 0; i < 40; i++) begin
    stream.push_back(add_request(1, OP_READ, 3, 64'h9_2000 + i, 32 + i % 32));
    step();
    if (u_optable.cpl_valid_c1_q == 4'b1111) all_four++;
  end
  cpl_min = 5;
  cpl_max = 20;
  drain(5000);
  $display("  four_cpl_merge: %0d cycles with four completions, %0d with a merge and a pop beside",
           all_four, hits);
  if (all_four == 0) fail("four completions never met in one cycle");
endtask

// a wake appends to a list in the cycle its only entry is popped
task automatic test_wake_at_pick();
  int hits;
  hits = 0;
  for (int offset = 0; offset < 8; offset++) begin
    int pred;
    int first;
    int second;
    cpl_min = 1000;
    cpl_max = 1000;
    pred = add_request(0, OP_WRITE, 7, 64'hA_0000 + 16 * offset, 1);
    run_cycles(15);
    cpl_min = 5;
    cpl_max = 5;
    second  = add_request(2, OP_READ, 4, 64'hA_0000 + 16 * offset, 2);
    run_cycles(8);
    // the ready read is popped about as long after its arrival as the parked one takes to
    // append after its predecessor completes
    first = add_request(2, OP_READ, 4, 64'hA_0001 + 16 * offset, 3 + offset);
    run_cycles(offset);
    complete_now(pred);
    for (int i = 0; i < 30; i++) begin
      step();
      if (u_optable.wake_valid_w2_q && u_optable.grant_valid_g1_q &&
          (u_optable.wake_index_w2_q == u_optable.grant_index_g1_q)) begin
        hits++;
      end
    end
    drain(500);
    if (!reqs[first].picked || !reqs[second].picked) fail("read of the list not granted");
  end
  $display("  wake_at_pick: %0d appends beside a pop of the same list", hits);
  if (hits == 0) fail("no append met a pop of its list");
endtask

// entries released below and above the wake pointer leave w0 in round-robin order
task automatic test_wake_rotate();
  localparam int unsigned COUNT = 24;
  localparam int unsigned PIVOT = 12;
  int preds[COUNT];
  int parked[COUNT];
  bit listed[COUNT];
  int granted[$];
  int expected[$];
  bit waiting[NUM_OPS];
  int pointer;
  int turns;
  int left;
  longint start;
  cpl_min = 3000;
  cpl_max = 3000;
  trk_share = 1'b1;
  slot_hold[30] = 1'b1;
  for (int t = 28; t <= 30; t++) begin
    slot_max_rd[t] = CAP_W'(255);
    slot_max_wr[t] = CAP_W'(255);
  end

  // reads below the pivot complete on port 0, writes from the pivot on port 1
  for (int i = 0; i < COUNT; i++) begin
    if (i < PIVOT) preds[i] = add_request(0, OP_READ, 28, 64'h6_0000 + 16 * i, i);
    else preds[i] = add_request(2, OP_WRITE, 29, 64'h6_0000 + 16 * i, i);
  end
  foreach (preds[i]) wait_picked(preds[i], 200);

  // one list of reads, each parked behind its predecessor's line
  for (int i = 0; i < COUNT; i++) parked[i] = add_request(1, OP_READ, 30, 64'h6_0000 + 16 * i, i);
  for (int i = 0; i < 60 && !reqs[parked[COUNT-1]].merged; i++) step();
  foreach (parked[i]) begin
    if (!reqs[parked[i]].merged) fail($sformatf("parked read %0d never merged", i));
    else if (reqs[parked[i]].ready_at_merge) fail($sformatf("read %0d merged ready", i));
  end

  // the pivot alone sets the pointer, then one entry below and one above it in each cycle
  delay_completion(preds[PIVOT], 1);
  for (int j = 0; j < PIVOT - 1; j++) begin
    delay_completion(preds[j], 12 + j);
    delay_completion(preds[PIVOT+1+j], 12 + j);
  end
  delay_completion(preds[PIVOT-1], 40);
  run_cycles(80);
  foreach (parked[i]) if (reqs[parked[i]].picked) fail("read of a held slot granted");
  cpl_min = 5;
  cpl_max = 20;
  slot_hold[30] = 1'b0;
  drain(5000);

  // the list grants in append order, which is the order the entries left w0
  foreach (listed[k]) listed[k] = 1'b0;
  for (int i = 0; i < COUNT; i++) begin
    int next;
    next = -1;
    foreach (parked[k]) begin
      if (reqs[parked[k]].picked && !listed[k] &&
          (next < 0 || reqs[parked[k]].t_pick < reqs[parked[next]].t_pick)) begin
        next = k;
      end
    end
    if (next < 0) begin
      fail("read of the list never granted");
      return;
    end
    listed[next] = 1'b1;
    granted.push_back(parked[next]);
  end

  // round robin over the entries pending in each cycle, from the release of their predecessors
  start = reqs[preds[0]].t_cpl;
  foreach (preds[i]) if (reqs[preds[i]].t_cpl < start) start = reqs[preds[i]].t_cpl;
  foreach (waiting[e]) waiting[e] = 1'b0;
  pointer = -1;
  turns = 0;
  left = COUNT;
  for (longint t = start; left > 0 && t < start + 200; t++) begin
    int take;
    int lowest;
    int count;
    foreach (preds[i]) if (reqs[preds[i]].t_cpl == t) waiting[reqs[parked[i]].op] = 1'b1;
    take = -1;
    lowest = -1;
    count = 0;
    for (int e = 0; e < NUM_OPS; e++) begin
      if (waiting[e]) begin
        count++;
        if (lowest < 0) lowest = e;
        if (take < 0 && e > pointer) take = e;
      end
    end
    if (take < 0) take = lowest;
    if (take < 0) continue;
    if (pointer < 0 && count != 1) fail("first wake not alone, pointer unknown");
    if (take != lowest) turns++;
    waiting[take] = 1'b0;
    expected.push_back(take);
    pointer = take;
    left--;
  end

  foreach (granted[k]) begin
    if (k >= expected.size()) begin
      fail("round robin model took fewer entries than the list granted");
      break;
    end
    if (reqs[granted[k]].op != expected[k]) begin
      fail($sformatf("wake %0d took op %0d, round robin gives op %0d", k, reqs[granted[k]].op,
                     expected[k]));
      break;
    end
  end
  $display("  wake_rotate: %0d wakes, %0d taken above the pointer past a lower pending entry",
           expected.size(), turns);
  if (turns == 0) fail("pointer never stood above a pending entry");
endtask

// the initializer's single list takes a grant in consecutive cycles
task automatic test_list_back_to_back();
  int ids[$];
  credit_rate = 1;
  cpl_min = 5;
  cpl_max = 10;
  slot_hold[9] = 1'b1;
  trk_share = 1'b1;
  for (int i = 0; i < 40; i++) ids.push_back(add_request(SRC_MAINT, OP_INIT, 9, 64'hB_0000 + i, 0));
  run_cycles(60);
  slot_hold[9] = 1'b0;
  drain(3000);
  expect_order(ids, "init lines");
  $display("  list_back_to_back: %0d lines in %0d cycles, longest run %0d", ids.size(),
           reqs[ids[ids.size()-1]].t_pick - reqs[ids[0]].t_pick + 1, longest_run(ids));
  if (reqs[ids[ids.size()-1]].t_pick - reqs[ids[0]].t_pick + 1 > 50)
    fail("one list granted below 0.8 lines per cycle");
endtask

// a stale write-back is refused, and one made stale around its pick is never granted stale
task automatic test_stale_wback();
  int stale_id;
  int fresh_id;
  int refused;
  int granted;
  job_stale[4] = 1'b1;
  stale_id = add_request(SRC_MAINT, OP_WBACK, 12, 64'hC_0000, 0, 4);
  wait_picked(stale_id, 100);
  if (!reqs[stale_id].refused) fail("stale write-back granted");
  job_stale[4] = 1'b0;
  fresh_id = add_request(SRC_MAINT, OP_WBACK, 12, 64'hC_0001, 0, 4);
  wait_picked(fresh_id, 100);
  if (reqs[fresh_id].refused) fail("write-back refused without a stale level");

  // the level of one job does not refuse the write-back of another job of the same slot
  job_stale[4] = 1'b1;
  fresh_id = add_request(SRC_MAINT, OP_WBACK, 12, 64'hC_0002, 0, 2);
  stale_id = add_request(SRC_MAINT, OP_WBACK, 14, 64'hC_0003, 0, 4);
  wait_picked(fresh_id, 100);
  wait_picked(stale_id, 100);
  if (reqs[fresh_id].refused) fail("write-back refused for the stale level of another job");
  if (!reqs[stale_id].refused) fail("stale write-back of another slot granted");
  job_stale[4] = 1'b0;

  // toggle the level while write-backs pass
  refused = 0;
  granted = 0;
  for (int i = 0; i < 40; i++) begin
    int id;
    id = add_request(SRC_MAINT, OP_WBACK, 13, 64'hC_0100 + i, 0, 8 + i % NUM_DOMAINS);
    for (int j = 0; j < 12 && !reqs[id].picked; j++) begin
      job_stale[i%NUM_DOMAINS] = $urandom_range(1);
      step();
    end
    wait_picked(id, 50);
    if (reqs[id].refused) refused++;
    else granted++;
  end
  job_stale = '0;
  drain(2000);
  $display("  stale_wback: %0d refused, %0d granted while the level toggled", refused, granted);
  if (refused == 0 || granted == 0) fail("toggling stale level gave only one outcome");
endtask

// refusal floods beside a release and beside normal traffic
task automatic test_refusal_flood();
  int write_id;
  int held_id;
  longint normal_before[NUM_SRCS];
  longint normal_after;
  cpl_min = 10;
  cpl_max = 30;
  done_max = 10;
  credit_rate = 1;
  trk_share = 1'b1;
  query_slot = SLOT_W'(20);
  // an unmarked read of slot 20 parked behind a write of slot 7
  write_id = add_request(1, OP_WRITE, 7, 64'hD_0000, 1);
  step();
  held_id = add_request(1, OP_READ, 20, 64'hD_0000, 2);
  wait_picked(write_id, 50);
  delay_completion(write_id, 300);
  run_cycles(10);
  slot_closing[20] = 1'b1;
  slot_usable[20] = 1'b0;
  // port 0 floods the closing slot, ports 2 and 3 stream normal reads
  cfg[0].enable = 1'b1;
  cfg[0].rate = 100;
  cfg[0].backlog = 32;
  cfg[0].slots = '{20};
  cfg[0].kinds = '{OP_READ};
  for (int s = 2; s < NUM_PORTS; s++) begin
    cfg[s].enable = 1'b1;
    cfg[s].rate = 100;
    cfg[s].backlog = 24;
    cfg[s].id_pool = -1;
    cfg[s].kinds = '{OP_READ};
    cfg[s].slots = '{4 * s + 36, 4 * s + 37};
    for (int i = 0; i < 2; i++) slot_max_rd[4*s+36+i] = CAP_W'(255);
  end
  run_cycles(200);
  for (int s = 0; s < NUM_SRCS; s++) normal_before[s] = kind_count[s][OP_READ];
  stat_on = 1'b1;
  run_cycles(400);
  stat_on = 1'b0;
  normal_after = 0;
  for (int s = 2; s < NUM_PORTS; s++) normal_after += src_cost[s];
  $display("  refusal_flood: ports 2 and 3 took %0d mac slots in 400 cycles beside the flood",
           normal_after);
  if (normal_after < 400 * 2 / 3 * 9 / 10) fail("normal picks starved by refusals");
  // the held read becomes ready and is refused although the refusal list stays full
  begin
    longint ready_at;
    ready_at = reqs[write_id].t_cpl;
    for (int i = 0; i < 400 && !reqs[held_id].picked; i++) step();
    if (!reqs[held_id].picked) fail("refusal candidate starved by the refusal list");
    else if (!reqs[held_id].refused) fail("read of a closing slot granted");
    else
      $display(
          "  refusal_flood: held read refused %0d cycles after its write completed",
          reqs[held_id].t_pick - reqs[write_id].t_cpl
      );
  end
  begin
    int live_free;
    live_free = -1;
    for (int i = 0; i < 100 && live_free < 0; i++) begin
      step();
      if (!slot_live) live_free = i;
    end
    if (live_free < 0) fail("release never saw the slot idle beside the flood");
  end
  // an unbound slot flooded without a release
  slot_closing[20] = 1'b0;
  cfg[0].slots = '{21};
  slot_usable[21] = 1'b0;
  run_cycles(200);
  for (int s = 0; s < NUM_SRCS; s++) src_cost[s] = 0;
  stat_on = 1'b1;
  run_cycles(400);
  stat_on = 1'b0;
  normal_after = 0;
  for (int s = 2; s < NUM_PORTS; s++) normal_after += src_cost[s];
  $display(
      "  refusal_flood: ports 2 and 3 took %0d mac slots in 400 cycles beside an unbound flood",
      normal_after);
  if (normal_after < 400 * 2 / 3 * 9 / 10) fail("normal picks starved by class-list refusals");
  drain(20000);
endtask

// a cap lowered below the outstanding count holds the slot until enough are answered
task automatic test_cap_lowered();
  int ids[$];
  credit_rate = 1;
  cpl_min = 5;
  cpl_max = 10;
  done_max = 5;
  slot_max_rd[25] = CAP_W'(24);
  rdone_hold[25] = 1'b1;
  trk_share = 1'b1;
  for (int i = 0; i < 20; i++) ids.push_back(add_request(1, OP_READ, 25, 64'hE_0000 + i, i));
  foreach (ids[i]) wait_picked(ids[i], 200);
  if (rd_out[25] != 20) fail($sformatf("%0d reads out before the cap change", rd_out[25]));
  background_reads();
  for (int i = 0; i < 12; i++) void'(add_request(1, OP_READ, 25, 64'hE_0100 + i, 32 + i));
  step();
  slot_max_rd[25] = CAP_W'(4);
  run_cycles(100);
  if (rd_out[25] > 20) fail("grants of a slot above its lowered cap");
  rdone_hold[25] = 1'b0;
  drain(20000);
endtask

// a maintenance line waiting for a free entry holds the release of its slot
task automatic test_release_maint_wait();
  int maint_id;
  completions_on = 1'b0;
  trk_share = 1'b1;
  for (int i = 0; i < NUM_OPS; i++) begin
    void'(add_request(i % NUM_PORTS, OP_READ, 1 + i % 4, 64'hF_1000 + i, i % 16));
    if (i % 2) step();
  end
  run_cycles(300);
  if (live_count != NUM_OPS) fail($sformatf("%0d operations live, table not full", live_count));
  maint_id   = add_request(SRC_MAINT, OP_INIT, 22, 64'hF_2000, 0);
  query_slot = SLOT_W'(22);
  run_cycles(20);
  if (reqs[maint_id].merged) fail("maintenance line merged into a full table");
  if (!slot_live) fail("waiting maintenance line of the queried slot not reported live");
  slot_closing[22] = 1'b1;
  slot_usable[22]  = 1'b0;
  run_cycles(4);
  completions_on = 1'b1;
  wait_picked(maint_id, 3000);
  if (!reqs[maint_id].refused) fail("maintenance line merged while closing was not refused");
  run_cycles(10);
  if (slot_live) fail("slot still live after its maintenance line was refused");
  drain(20000);
endtask

// a maintenance line merged with the refused mark holds the release until it completes
task automatic test_release_maint_marked();
  int blocker_id;
  int maint_id;
  cpl_min = 5;
  cpl_max = 40;
  query_slot = SLOT_W'(23);
  blocker_id = add_request(1, OP_WRITE, 24, 64'hF_3000, 2);
  wait_picked(blocker_id, 100);
  delay_completion(blocker_id, 600);
  slot_closing[23] = 1'b1;
  slot_usable[23]  = 1'b0;
  run_cycles(4);
  maint_id = add_request(SRC_MAINT, OP_INIT, 23, 64'hF_3000, 0);
  run_cycles(100);
  if (!reqs[maint_id].merged) fail("maintenance line of a closing slot not merged");
  if (reqs[maint_id].picked) fail("maintenance line picked ahead of its same-line write");
  if (!slot_live) fail("marked maintenance line behind a write of another slot not reported live");
  wait_picked(maint_id, 2000);
  if (!reqs[maint_id].refused) fail("maintenance line of a closing slot was not refused");
  run_cycles(10);
  if (slot_live) fail("slot still live after its marked maintenance line was refused");
  slot_closing[23] = 1'b0;
  slot_usable[23]  = 1'b1;
  drain(5000);
endtask

// ports saturated with one slot each, partial writes on the listed ports and reads elsewhere
task automatic saturate_ports(int pwrite_ports[$]);
  credit_rate = 1;
  cpl_min = 10;
  cpl_max = 30;
  done_max = 10;
  for (int t = 0; t < NUM_SLOTS; t++) begin
    slot_max_rd[t] = CAP_W'(255);
    slot_max_wr[t] = CAP_W'(255);
  end
  for (int s = 0; s < NUM_PORTS; s++) begin
    cfg[s].rate = 100;
    cfg[s].backlog = 24;
    cfg[s].id_pool = -1;
    cfg[s].slots = '{8 * s + 1};
    cfg[s].kinds = (s inside {pwrite_ports}) ? '{OP_PWRITE} : '{OP_READ};
  end
endtask

// A weight-1 port of partial writes alone carries no debt into the time when the others join.
task automatic test_pwrite_alone();
  longint total;
  int lowest_src;
  int lowest_slot;
  real received;
  saturate_ports('{1});
  cfg[1].enable = 1'b1;
  lowest_src = 0;
  lowest_slot = 0;
  for (int i = 0; i < 4000; i++) begin
    step();
    if (int'(u_arb.req_deficit_q[1]) < lowest_src) lowest_src = int'(u_arb.req_deficit_q[1]);
    if (int'(u_arb.g_source[1].g_group[1].u_group.slot_deficit_q[1]) < lowest_slot) begin
      lowest_slot = int'(u_arb.g_source[1].g_group[1].u_group.slot_deficit_q[1]);
    end
  end
  $display("  pwrite_alone: lowest deficit alone, port 1 %0d, slot 9 %0d", lowest_src,
           lowest_slot);
  if (lowest_src < 0) fail("port 1 ran into debt while alone");
  if (lowest_slot < 0) fail("slot 9 ran into debt while alone");
  for (int s = 0; s < NUM_PORTS; s++) cfg[s].enable = 1'b1;
  stat_on = 1'b1;
  run_cycles(10000);
  stat_on = 1'b0;
  total = 0;
  for (int s = 0; s < NUM_SRCS; s++) total += src_cost[s];
  received = share(src_cost[1], total) / 0.25;
  $display("  pwrite_alone: %0d mac slots in the next 10000 cycles, port 1 received over owed %0.3f",
           total, received);
  if (received < 0.9) fail("port 1 below 0.9 of its share after the others joined");
  drain(20000);
endtask

// At a refill the pick respects the refilled deficits, so partial writes and reads at equal
// weights receive equal MAC slots.
task automatic test_pwrite_vs_read();
  real ratio;
  saturate_ports('{0});
  cfg[0].enable = 1'b1;
  cfg[1].enable = 1'b1;
  run_cycles(1000);
  stat_on = 1'b1;
  run_cycles(10000);
  stat_on = 1'b0;
  ratio = share(src_cost[0], src_cost[1]);
  $display("  pwrite_vs_read: mac slots, partial writes %0d, reads %0d, ratio %0.3f", src_cost[0],
           src_cost[1], ratio);
  if (ratio < 0.95 || ratio > 1.05) fail("partial writes and reads off equal shares");
  drain(20000);
endtask

// A port alone whose slots sit in three groups is picked in nearly every cycle, about 0.95
// against 0.99 with one slot.
task automatic test_groups_alone();
  real rate;
  saturate_ports('{3});
  cfg[0].slots = '{1, 17, 41};
  cfg[0].enable = 1'b1;
  run_cycles(1000);
  stat_on = 1'b1;
  run_cycles(4000);
  stat_on = 1'b0;
  rate = share(src_cost[0], 4000);
  $display("  groups_alone: %0d mac slots in 4000 cycles, rate %0.3f", src_cost[0], rate);
  if (rate < 0.9) fail("a port alone with slots in three groups below 0.9 picks per cycle");
  drain(20000);
endtask

// two arrivals of different sources and lines merge in one cycle
task automatic test_two_merges();
  int first;
  int second;
  first  = add_request(0, OP_READ, 1, 64'hA000, 1);
  second = add_request(1, OP_WRITE, 2, 64'hA001, 1);
  run_cycles(6);
  if (!reqs[first].merged || !reqs[second].merged) fail("arrivals not merged");
  else if (reqs[first].t_merge != reqs[second].t_merge) fail("two ready arrivals merged apart");
  if (reqs[first].seq > reqs[second].seq) fail("lane 1 took the older arrival");
  for (int s = 0; s < NUM_PORTS; s++) begin
    cfg[s].enable = 1'b1;
    cfg[s].rate = 90;
    cfg[s].backlog = 16;
    cfg[s].id_pool = -1;
  end
  run_cycles(3000);
  $display("  two_merges: %0d cycles with two merges", merge_two_count);
  if (merge_two_count < 100) fail("two merges in a cycle too rare under load");
  drain(20000);
endtask

// lane 1 idles on a head of lane 0's line, and does not skip to a younger head
task automatic test_lane1_line();
  int first;
  int same;
  int other;
  first = add_request(0, OP_WRITE, 1, 64'hB000, 1);
  same  = add_request(1, OP_READ, 2, 64'hB000, 1);
  other = add_request(2, OP_READ, 3, 64'hB001, 1);
  run_cycles(8);
  if (!reqs[first].merged || !reqs[same].merged || !reqs[other].merged) begin
    fail("arrivals not merged");
  end else begin
    if (reqs[same].t_merge != reqs[first].t_merge + 1) fail("same-line head not merged next");
    if (reqs[other].t_merge != reqs[same].t_merge) fail("third head not merged beside it");
  end
  if (merge_lane1_idle_line == 0) fail("lane 1 never idled on a same-line head");
  drain(2000);
  expect_order('{first, same}, "same line over two lanes");
endtask

// lane 1 idles while lane 0's source shows an arrival as old as the other head
task automatic test_lane1_next();
  int head;
  int behind;
  int other;
  head   = add_request(0, OP_READ, 1, 64'hC000, 1);
  behind = add_request(0, OP_WRITE, 1, 64'hC001, 2);
  other  = add_request(1, OP_READ, 2, 64'hC002, 1);
  run_cycles(8);
  if (!reqs[head].merged || !reqs[behind].merged || !reqs[other].merged) begin
    fail("arrivals not merged");
  end else begin
    if (reqs[other].t_merge == reqs[head].t_merge) fail("lane 1 overtook the next of lane 0");
    if (reqs[other].t_merge != reqs[behind].t_merge) fail("lane 1 idle after the next merged");
    if (reqs[other].seq < reqs[behind].seq) fail("tie not given to the lower source");
  end
  if (merge_lane1_idle_next == 0) fail("lane 1 never idled on the next arrival");
  drain(2000);
endtask

// lane W and both merge lanes append in one cycle, W ahead in a shared list
task automatic test_three_appends();
  int three;
  int shared;
  three  = 0;
  shared = 0;
  cfg[0].enable = 1'b1;
  cfg[0].rate = 90;
  cfg[0].backlog = 16;
  cfg[0].kinds = '{OP_READ};
  cfg[0].line_pool = 3;
  cfg[0].id_pool = -1;
  for (int s = 1; s < NUM_PORTS; s++) begin
    cfg[s].enable = 1'b1;
    cfg[s].rate = 70;
    cfg[s].backlog = 16;
    cfg[s].id_pool = -1;
  end
  cpl_min = 2;
  cpl_max = 12;
  // W and a merge lane meet in one list a few times in 6,000 cycles, so the run goes on until once
  for (int i = 0; i < 6000 || (shared == 0 && i < 60000); i++) begin
    step();
    if (optable_arb_append_valid == 3'b111) three++;
    for (int k = 1; k < 3; k++) begin
      if (optable_arb_append_valid[0] && optable_arb_append_valid[k] &&
          optable_arb_append_list[0] == optable_arb_append_list[k]) begin
        shared++;
      end
    end
  end
  $display("  three_appends: %0d cycles with three appends, %0d with W and a merge lane on one list",
           three, shared);
  if (three == 0) fail("three lanes never appended in one cycle");
  if (shared == 0) fail("lane W and a merge lane never appended to one list");
  drain(20000);
endtask

// A maintenance head stamped in the previous cycle is left to lane 0, and lane 1 takes it
// once it is two cycles old.
task automatic test_maint_fresh();
  int port;
  int maint;
  int head;
  int behind;
  port  = add_request(0, OP_READ, 1, 64'hD000, 1);
  maint = add_request(SRC_MAINT, OP_SCRUB, 2, 64'hD001, 0);
  run_cycles(6);
  if (!reqs[port].merged || !reqs[maint].merged) begin
    fail("arrivals not merged");
  end else if (reqs[maint].t_merge != reqs[port].t_merge + 1) begin
    fail("fresh maintenance head not merged alone in the next cycle");
  end
  if (merge_lane1_idle_fresh == 0) fail("lane 1 never idled on a fresh maintenance head");
  head   = add_request(0, OP_READ, 1, 64'hD010, 2);
  behind = add_request(0, OP_READ, 1, 64'hD011, 3);
  maint  = add_request(SRC_MAINT, OP_SCRUB, 2, 64'hD012, 0);
  run_cycles(6);
  if (!reqs[head].merged || !reqs[behind].merged || !reqs[maint].merged) begin
    fail("arrivals not merged");
  end else begin
    if (reqs[behind].t_merge != reqs[head].t_merge + 1) fail("port arrivals not merged in turn");
    if (reqs[maint].t_merge != reqs[behind].t_merge) begin
      fail("maintenance head two cycles old not taken by lane 1");
    end
  end
  drain(2000);
endtask

// exactly two free entries take two arrivals in one cycle, and a full table takes none
task automatic test_alloc_two();
  int ids[$];
  int first;
  int second;
  int late;
  completions_on = 1'b0;
  trk_share = 1'b1;
  for (int i = 0; i < NUM_OPS - 2; i++) begin
    ids.push_back(add_request(i % NUM_PORTS, OP_READ, (i % 8) + 1, 64'hE000 + i, i % 16));
    if (i % 2) step();
  end
  run_cycles(300);
  if (live_count != NUM_OPS - 2) fail($sformatf("%0d operations live, not all but two", live_count));
  first  = add_request(0, OP_READ, 1, 64'hE800, 20);
  second = add_request(1, OP_WRITE, 2, 64'hE801, 20);
  late   = add_request(2, OP_READ, 3, 64'hE802, 20);
  run_cycles(20);
  if (!reqs[first].merged || !reqs[second].merged) begin
    fail("arrivals not merged into the last two entries");
  end else begin
    if (reqs[first].t_merge != reqs[second].t_merge) fail("last two entries taken apart");
  end
  if (reqs[late].merged) fail("arrival merged into a full table");
  drain(20000);
endtask

// one free entry takes one of two waiting arrivals, the older one
task automatic test_alloc_one();
  int first;
  int second;
  completions_on = 1'b0;
  trk_share = 1'b1;
  for (int i = 0; i < NUM_OPS; i++) begin
    void'(add_request(i % NUM_PORTS, OP_READ, (i % 8) + 1, 64'hE000 + i, i % 16));
    if (i % 2) step();
  end
  run_cycles(300);
  if (live_count != NUM_OPS) fail($sformatf("%0d operations live, not all", live_count));
  first  = add_request(0, OP_READ, 1, 64'hE900, 20);
  second = add_request(1, OP_WRITE, 2, 64'hE901, 20);
  run_cycles(20);
  if (reqs[first].merged || reqs[second].merged) fail("arrival merged into a full table");

  // reads complete on one port, so one cycle of completions frees exactly one entry
  completions_on = 1'b1;
  step();
  completions_on = 1'b0;
  if (live_count != NUM_OPS - 1) fail($sformatf("%0d operations live, not all but one", live_count));
  run_cycles(20);
  if (!reqs[first].merged) fail("older arrival not merged into the free entry");
  if (reqs[second].merged) fail("two arrivals merged into one free entry");
  drain(20000);
endtask

// refusals of port 0 pass a write-back of slot 0 that the keystore holds
task automatic test_refuse_wback();
  int wback;
  int refused[$];
  slot_hold[0] = 1'b1;
  wback = add_request(SRC_MAINT, OP_WBACK, 0, 64'hF000, 0, 1);
  run_cycles(10);
  if (!reqs[wback].merged) fail("write-back not merged");
  slot_closing[5] = 1'b1;
  slot_usable[5]  = 1'b0;
  for (int i = 0; i < 4; i++) begin
    refused.push_back(add_request(0, OP_READ, 5, 64'hF100 + i, i));
    step();
  end
  foreach (refused[i]) wait_picked(refused[i], 100);
  foreach (refused[i]) begin
    if (reqs[refused[i]].picked && !reqs[refused[i]].refused) begin
      fail($sformatf("request %0d of a closing slot granted", refused[i]));
    end
  end
  if (reqs[wback].picked) fail("held write-back picked");
  slot_hold[0]    = 1'b0;
  slot_closing[5] = 1'b0;
  slot_usable[5]  = 1'b1;
  wait_picked(wback, 100);
  if (reqs[wback].refused) fail("write-back refused on a usable slot");
  drain(2000);
endtask

// A port's refusals and its normal work share its grants by slot. Refusals of an unbound slot
// take the turns of that slot, and refusals on the refusal list take turns with a quantum of one.
task automatic test_refuse_share();
  longint refused_before;
  longint refused;
  longint normal;
  real port_ratio;
  real slot_ratio;
  saturate_ports('{});
  cfg[1].slots = '{10, 11};
  cfg[1].backlog = 32;
  cfg[1].enable = 1'b1;
  cfg[2].enable = 1'b1;
  slot_usable[10] = 1'b0;
  run_cycles(1000);
  refused_before = kind_count[1][OP_READ] - src_cost[1];
  stat_on = 1'b1;
  run_cycles(4000);
  stat_on = 1'b0;
  refused = kind_count[1][OP_READ] - src_cost[1] - refused_before;
  normal = src_cost[1];
  port_ratio = share(refused + normal, src_cost[2]);
  slot_ratio = share(refused, normal);
  $display("  refuse_share: unbound slot, port 1 refused %0d and granted %0d, port 2 granted %0d",
           refused, normal, src_cost[2]);
  if (port_ratio < 0.9 || port_ratio > 1.1) fail("port 1 with refusals off its share");
  if (slot_ratio < 0.85 || slot_ratio > 1.15) fail("refusals and grants of port 1 off equal shares");

  // Entries merged while the slot closes join the refusal list of port 1. The slot and list
  // deficits reach a0 and a1 a pick late, so the weights are measured with port 1 alone.
  cfg[2].enable = 1'b0;
  slot_closing[10] = 1'b1;
  slot_weight[11] = WEIGHT_W'(3);
  run_cycles(1000);
  for (int s = 0; s < NUM_SRCS; s++) src_cost[s] = 0;
  refused_before = kind_count[1][OP_READ];
  stat_on = 1'b1;
  run_cycles(4000);
  stat_on = 1'b0;
  refused = kind_count[1][OP_READ] - src_cost[1] - refused_before;
  normal = src_cost[1];
  slot_ratio = share(normal, refused);
  $display("  refuse_share: refusal list, port 1 alone refused %0d and granted %0d", refused, normal);
  if (slot_ratio < 2.5 || slot_ratio > 3.5) fail("slot of weight 3 beside the refusal list off 3:1");
  slot_closing[10] = 1'b0;
  slot_usable[10] = 1'b1;
  drain(20000);
endtask

// A slot at its cap stays in the candidate registers as a late candidate and is picked in the
// cycle of the registered answer that returns its room, so pick_q follows one cycle later.
task automatic test_cap_room_pick();
  int gaps[$];
  saturate_ports('{});
  cfg[0].slots = '{5};
  cfg[0].enable = 1'b1;
  slot_max_rd[5] = CAP_W'(1);
  run_cycles(200);
  for (int k = 0; k < 10; k++) begin
    longint done_at;
    rdone_hold[5] = 1'b1;
    run_cycles(30);
    rdone_hold[5] = 1'b0;
    done_at = -1;
    for (int i = 0; i < 100; i++) begin
      step();
      if (done_at < 0 && rdone_valid[0] && rdone_slot[0] == SLOT_W'(5)) done_at = cycle;
      if (done_at >= 0 && arb_optable_pick_valid && !arb_optable_pick_refuse &&
          arb_optable_pick_list.slot == SLOT_W'(5)) begin
        gaps.push_back(int'(cycle - done_at));
        break;
      end
    end
  end
  if (gaps.size() != 10) begin
    fail("capped slot not picked after its room returned");
  end else begin
    int longest;
    longest = 0;
    foreach (gaps[i]) if (gaps[i] > longest) longest = gaps[i];
    $display("  cap_room_pick: answer to pick at most %0d cycles in 10 returns", longest);
    foreach (gaps[i]) if (gaps[i] != 1) fail("capped slot not picked in the cycle its room returned");
  end
  drain(20000);
endtask

// A late candidate that has room again but fails on the meter or the tweak block still counts
// as a candidate of its source, and one without cap room counts as none.
task automatic test_late_meter();
  int meter_held;
  int block_held;
  int no_room;
  saturate_ports('{1});
  cfg[0].slots = '{5};
  cfg[0].enable = 1'b1;
  cfg[1].enable = 1'b1;
  slot_max_rd[5] = CAP_W'(1);
  done_max = 3;
  meter_held = 0;
  block_held = 0;
  no_room = 0;
  for (int i = 0; i < 6000; i++) begin
    smie_arb_cand_t cand;
    bit room;
    tweak_block = ($urandom_range(9) == 0);
    step();
    cand = u_arb.source_cand_a2_q[0];
    if (!cand.valid || !cand.late) continue;
    room = u_arb.cap_rd_ok_a2[5] && u_arb.credit_ar_ok_a2;
    if (!room) begin
      no_room++;
      if (u_arb.req_backlog_a2[0]) fail("late candidate without room counted as a candidate");
    end else if (!u_arb.normal_gate_a2) begin
      if (tweak_block) block_held++;
      else meter_held++;
      if (!u_arb.req_backlog_a2[0]) fail("late candidate held by the meter counted as none");
      if (u_arb.req_eligible_a2[0]) fail("late candidate eligible while the meter is empty");
    end
  end
  tweak_block = 1'b0;
  $display("  late_meter: late with room held by the meter %0d, by the tweak block %0d, without room %0d cycles",
           meter_held, block_held, no_room);
  if (meter_held < 5) fail("too few late candidates held by the meter");
  if (no_room < 100) fail("too few late candidates without room");
  drain(20000);
endtask

// One port of reads alone is picked in nearly every cycle while each AR credit takes 24 cycles
// from the grant to its return, which needs more than 16 credits.
task automatic test_credit_alone();
  real rate;
  saturate_ports('{});
  ar_credit_delay = 24;
  cfg[0].enable = 1'b1;
  run_cycles(1000);
  stat_on = 1'b1;
  run_cycles(4000);
  stat_on = 1'b0;
  rate = share(src_cost[0], 4000);
  $display("  credit_alone: %0d reads in 4000 cycles, rate %0.3f", src_cost[0], rate);
  if (rate < 0.95) fail("reads alone below 0.95 picks per cycle with 32 AR credits");
  drain(20000);
endtask

// Two answers of one slot in one cycle, from two ports, return two places under its cap. The
// late candidates of both ports are picked in that cycle and the next.
task automatic test_cap_answers_pick();
  int first[2];
  int second[2];
  longint done_at;
  int picks[$];
  saturate_ports('{});
  slot_max_rd[5] = CAP_W'(2);
  rdone_hold[5] = 1'b1;
  for (int p = 0; p < 2; p++) first[p] = add_request(p, OP_READ, 5, 64'hA000 + p, 1);
  step();
  for (int p = 0; p < 2; p++) second[p] = add_request(p, OP_READ, 5, 64'hA100 + p, 2);
  run_cycles(40);
  if (!reqs[first[0]].picked || !reqs[first[1]].picked || reqs[second[0]].picked ||
      reqs[second[1]].picked) begin
    fail("the first read of each port did not fill the cap of 2");
  end
  rdone_hold[5] = 1'b0;
  done_at = -1;
  for (int i = 0; i < 40 && picks.size() < 2; i++) begin
    step();
    if (done_at < 0 && rdone_valid[0] && rdone_valid[1] && rdone_slot[0] == SLOT_W'(5) &&
        rdone_slot[1] == SLOT_W'(5)) begin
      done_at = cycle;
    end
    if (done_at >= 0 && arb_optable_pick_valid && !arb_optable_pick_refuse &&
        arb_optable_pick_list.slot == SLOT_W'(5)) begin
      picks.push_back(int'(cycle - done_at));
    end
  end
  if (done_at < 0) fail("the two answers did not come in one cycle");
  $display("  cap_answers_pick: picks %0d and %0d cycles after the two answers",
           picks.size() > 0 ? picks[0] : -1, picks.size() > 1 ? picks[1] : -1);
  if (picks.size() != 2 || picks[0] != 1 || picks[1] != 2) begin
    fail("the two returned places not picked in the cycle of the answers and the next");
  end
  drain(2000);
endtask

// At a refill a source stopped only by its cap is refilled by the cost of its candidate: a read
// keeps its balance and gains its quantum, a partial write keeps its deficit.
task automatic test_capped_refill();
  int refills;
  int read_low;
  int pwrite_start;
  bit pwrite_moved;
  saturate_ports('{2});
  cfg[1].slots = '{9};
  cfg[2].slots = '{17};
  slot_max_rd[9] = CAP_W'(1);
  slot_max_wr[17] = CAP_W'(1);
  for (int s = 0; s < NUM_PORTS; s++) cfg[s].enable = 1'b1;
  run_cycles(200);
  rdone_hold[9]  = 1'b1;
  bdone_hold[17] = 1'b1;
  run_cycles(40);
  refills = 0;
  read_low = 1;
  pwrite_start = int'(u_arb.req_deficit_q[2]);
  pwrite_moved = 1'b0;
  for (int i = 0; i < 400; i++) begin
    step();
    for (int s = 1; s < 3; s++) begin
      if (u_arb.req_backlog_a2[s] || u_arb.req_eligible_a2[s]) begin
        fail($sformatf("port %0d at its cap counted as a candidate", s));
      end
    end
    if (u_arb.req_refill_a2 && |u_arb.req_eligible_a2) refills++;
    if (refills >= 3 && int'(u_arb.req_deficit_q[1]) < read_low) begin
      read_low = int'(u_arb.req_deficit_q[1]);
    end
    if (int'(u_arb.req_deficit_q[2]) != pwrite_start) pwrite_moved = 1'b1;
  end
  $display("  capped_refill: %0d refills, capped read deficit at least %0d, capped partial write deficit %0d %s",
           refills, read_low, pwrite_start, pwrite_moved ? string'("moved") : string'("kept"));
  if (refills < 20) fail("too few refills while ports 1 and 2 were at their caps");
  if (read_low != 1) fail("port 1 at its read cap not kept at its quantum by the refills");
  if (pwrite_moved) fail("port 2 at its write cap changed its deficit");
  rdone_hold[9]  = 1'b0;
  bdone_hold[17] = 1'b0;
  drain(20000);
endtask

// Ports 0, 2 and 3 read without caps while port 1 works under a small cap with long answers.
// Every port is owed w / (sum of w) of a MAC slot per cycle over the backlogged ports, port 1
// only while its slot has room. A pick is placed as a grant two cycles after pick_q, and an
// answer returns its room in the cycle that the arbiter registers it.
task automatic capped_share(string what, int weights[NUM_PORTS], smie_op_kind_e kind, int cap,
                            int answer_min, int answer_max, real others_floor);
  real owed[NUM_PORTS];
  real low;
  real capped_ratio;
  int backlogged;
  int outstanding;
  longint placed[$];
  saturate_ports(kind == OP_PWRITE ? '{1} : '{});
  done_min = answer_min;
  done_max = answer_max;
  cfg[1].slots = '{9};
  if (kind == OP_PWRITE) slot_max_wr[9] = CAP_W'(cap);
  else slot_max_rd[9] = CAP_W'(cap);
  for (int s = 0; s < NUM_PORTS; s++) begin
    src_weight[s] = WEIGHT_W'(weights[s]);
    cfg[s].enable = 1'b1;
    owed[s] = 0.0;
  end
  outstanding = 0;
  backlogged = 0;
  for (int i = 0; i < 9000; i++) begin
    bit room;
    int total;
    step();
    if (i == 1000) begin
      for (int s = 0; s < NUM_SRCS; s++) src_cost[s] = 0;
      stat_on = 1'b1;
    end
    if (arb_optable_pick_valid && !arb_optable_pick_refuse && arb_optable_pick_list.src == 1) begin
      placed.push_back(cycle + 2);
    end
    while (placed.size() > 0 && placed[0] <= cycle) begin
      void'(placed.pop_front());
      outstanding++;
    end
    if ((kind == OP_PWRITE) ? bdone_valid[1] : rdone_valid[1]) outstanding--;
    if (i < 1000) continue;
    room = (ungranted_slot[1][9] > 0) && (outstanding < cap);
    total = 0;
    for (int s = 0; s < NUM_PORTS; s++) if (s != 1 || room) total += weights[s];
    for (int s = 0; s < NUM_PORTS; s++) begin
      if (s != 1 || room) owed[s] += real'(weights[s]) / real'(total);
    end
    if (room) backlogged++;
  end
  stat_on = 1'b0;
  low = 1.0e9;
  for (int s = 0; s < NUM_PORTS; s++) begin
    if (s != 1 && real'(src_cost[s]) / owed[s] < low) low = real'(src_cost[s]) / owed[s];
  end
  capped_ratio = (owed[1] > 0.0) ? real'(src_cost[1]) / owed[1] : 0.0;
  $display("  %s: port 1 backlogged %0d of 8000 cycles, received %0d, owed %0.1f (%0.3f), lowest other port %0.3f",
           what, backlogged, src_cost[1], owed[1], capped_ratio, low);
  if (low < others_floor) fail($sformatf("%s: another port below %0.2f of its share", what, others_floor));
  for (int s = 0; s < NUM_PORTS; s++) src_weight[s] = WEIGHT_W'(1);
  drain(20000);
endtask

// In step with the refills, a capped partial write picked at every return would leave the
// other ports 0.87 of their share.
task automatic test_cap_partial_share();
  capped_share("cap_partial_share", '{1, 1, 1, 1}, OP_PWRITE, 8, 80, 80, 0.90);
endtask

// reads of a port of weight 1 of 6 answered at about its share, the worst case for the others
task automatic test_cap_read_share();
  capped_share("cap_read_share", '{2, 1, 2, 1}, OP_READ, 8, 52, 52, 0.90);
endtask

// answer of a held read of port 1 presented on its own port in the next cycle, and the cycle
task automatic release_answer(int slot, output longint done_at);
  rdone_hold[slot] = 1'b0;
  step();
  rdone_hold[slot] = 1'b1;
  done_at = cycle;
  if (!rdone_valid[1] || rdone_slot[1] != SLOT_W'(slot)) begin
    fail($sformatf("answer of slot %0d not presented", slot));
    done_at = -1;
  end
endtask

// cycles from an answer to pick_q of the next normal pick of its slot by port 1, -1 for none
task automatic answer_gap(int slot, longint done_at, int limit, output int gap);
  gap = -1;
  for (int i = 0; i < limit && gap < 0; i++) begin
    step();
    if (arb_optable_pick_valid && !arb_optable_pick_refuse && arb_optable_pick_list.src == 1 &&
        arb_optable_pick_list.class_index == CLASS_READ &&
        arb_optable_pick_list.slot == SLOT_W'(slot)) begin
      gap = int'(cycle - done_at);
    end
  end
endtask

// the read slot that a1 of port 1 registers at the next edge while it is a late candidate
function automatic int late_slot_next();
  smie_arb_cand_t cand;
  cand = u_arb.g_source[1].u_source.cand_a1;
  return (cand.valid && cand.late && cand.class_index == CLASS_READ) ? int'(cand.slot) : -1;
endfunction

// a read answer of port 1 for the slot that the next cycle can present
function automatic bit answer_due(int slot);
  foreach (done_slot[1][0][i]) begin
    if (done_slot[1][0][i] == slot && done_due[1][0][i] <= cycle + 1) return 1'b1;
  end
  return 1'b0;
endfunction

// the first of slots 40 to 47 from start on with a read waiting and its answer due, -1 for none
function automatic int answer_slot(int start, int avoid_a, int avoid_b);
  for (int i = 0; i < 8; i++) begin
    int slot;
    slot = 40 + (start - 40 + i) % 8;
    if (slot != avoid_a && slot != avoid_b && waiting_reads(slot) > 0 && answer_due(slot)) begin
      return slot;
    end
  end
  return -1;
endfunction

function automatic int longest(int gaps[$]);
  int most;
  most = -1;
  foreach (gaps[i]) if (gaps[i] > most) most = gaps[i];
  return most;
endfunction

// reads of port 1 waiting in the lists long enough for any path of the arbiter
function automatic int waiting_reads(int slot);
  int count;
  count = 0;
  foreach (active[i]) begin
    if (reqs[i].src == 1 && reqs[i].slot == slot && reqs[i].kind == OP_READ && reqs[i].merged &&
        !reqs[i].picked && reqs[i].t_merge + 10 <= cycle) begin
      count++;
    end
  end
  return count;
endfunction

// Port 1 reads through eight slots at a read cap of 1, answered in turn. The slot held late in
// a2 is picked in the cycle of its answer, so pick_q follows one cycle after the answer, and
// every other slot is picked from its answer register one cycle later.
task automatic answer_turns(string what, int rounds, bit prefer_held, int min_held,
                            int min_answered);
  int held_gaps[$];
  int answered_gaps[$];
  for (int k = 0; k < rounds; k++) begin
    int slot;
    int gap;
    int late;
    longint done_at;
    run_cycles($urandom_range(6, 3));
    late = late_slot_next();
    slot = 40 + k % 8;
    if (prefer_held && k % 3 == 2 && late >= 0) slot = late;
    if (waiting_reads(slot) == 0 || !answer_due(slot)) continue;
    release_answer(slot, done_at);
    if (done_at < 0) continue;
    answer_gap(slot, done_at, 20, gap);
    if (slot == late) held_gaps.push_back(gap);
    else answered_gaps.push_back(gap);
  end
  $display("  %s: held slot picked %0d cycles after %0d answers, others %0d cycles after %0d",
           what, longest(held_gaps), held_gaps.size(), longest(answered_gaps),
           answered_gaps.size());
  if (held_gaps.size() < min_held || answered_gaps.size() < min_answered) begin
    fail($sformatf("%s: too few answers of a slot with a read waiting", what));
  end
  foreach (held_gaps[i]) begin
    if (held_gaps[i] != 1) fail($sformatf("%s: held slot picked %0d cycles after its answer", what,
                                          held_gaps[i]));
  end
  foreach (answered_gaps[i]) begin
    if (answered_gaps[i] != 2) begin
      fail($sformatf("%s: answered slot picked %0d cycles after its answer", what,
                     answered_gaps[i]));
    end
  end
endtask

task automatic answer_slots_setup(int backlog);
  saturate_ports('{});
  cfg[1].slots = '{40, 41, 42, 43, 44, 45, 46, 47};
  cfg[1].backlog = backlog;
  cfg[1].enable = 1'b1;
  for (int t = 40; t < 48; t++) begin
    slot_max_rd[t] = CAP_W'(1);
    rdone_hold[t]  = 1'b1;
  end
endtask

task automatic answer_slots_end();
  for (int t = 40; t < 48; t++) rdone_hold[t] = 1'b0;
  drain(20000);
endtask

// eight capped slots of one port answered in turn, the port alone
task automatic test_answer_slots();
  answer_slots_setup(24);
  run_cycles(100);
  answer_turns("answer_slots", 48, 1'b1, 8, 24);
  answer_slots_end();
endtask

// Port 1 of weight 255 beside three ports of partial writes, which leave the meter empty about
// every other cycle. The cycle of an answer that loads a register keeps a token for the
// answered pick.
task automatic test_answer_meter();
  answer_slots_setup(7);
  src_weight[1] = WEIGHT_W'(255);
  for (int s = 0; s < NUM_PORTS; s++) begin
    if (s != 1) begin
      cfg[s].kinds = '{OP_PWRITE};
      cfg[s].backlog = 3;
      cfg[s].enable = 1'b1;
    end
  end
  run_cycles(200);
  answer_turns("answer_meter", 64, 1'b0, 0, 24);
  src_weight[1] = WEIGHT_W'(1);
  answer_slots_end();
endtask

// Answers of two slots in consecutive cycles, first with picks open and then with the tweak
// block raised in the cycle after the first answer. The two entries of the read register keep
// both places, the older one offered first.
task automatic test_answer_consecutive();
  int done_gaps[2][$];
  int blocked_gaps[2][$];
  answer_slots_setup(24);
  run_cycles(100);
  for (int k = 0; k < 32; k++) begin
    int slots[2];
    int gaps[2];
    longint done_at[2];
    bit block;
    block = k % 2;
    run_cycles($urandom_range(8, 4));
    slots[0] = answer_slot(40 + k % 8, late_slot_next(), -1);
    if (slots[0] < 0 || answer_slot(slots[0] + 3, slots[0], -1) < 0) continue;
    rdone_hold[slots[0]] = 1'b0;
    step();
    rdone_hold[slots[0]] = 1'b1;
    done_at[0] = cycle;
    slots[1] = answer_slot(slots[0] + 3, slots[0], late_slot_next());
    if (slots[1] < 0) continue;
    rdone_hold[slots[1]] = 1'b0;
    step();
    rdone_hold[slots[1]] = 1'b1;
    done_at[1] = cycle;
    if (!rdone_valid[1] || rdone_slot[1] != SLOT_W'(slots[1])) begin
      fail("second answer not presented");
      continue;
    end
    // no pick at all in the cycle after the first answer
    tweak_block = block;
    gaps = '{-1, -1};
    for (int i = 0; i < 20 && (gaps[0] < 0 || gaps[1] < 0); i++) begin
      step();
      tweak_block = 1'b0;
      for (int j = 0; j < 2; j++) begin
        if (gaps[j] < 0 && arb_optable_pick_valid && !arb_optable_pick_refuse &&
            arb_optable_pick_list.src == 1 && arb_optable_pick_list.slot == SLOT_W'(slots[j])) begin
          gaps[j] = int'(cycle - done_at[j]);
        end
      end
    end
    for (int j = 0; j < 2; j++) begin
      if (block) blocked_gaps[j].push_back(gaps[j]);
      else done_gaps[j].push_back(gaps[j]);
    end
  end
  $display("  answer_consecutive: picks %0d and %0d cycles after the answers, %0d and %0d with a blocked cycle",
           longest(done_gaps[0]), longest(done_gaps[1]), longest(blocked_gaps[0]),
           longest(blocked_gaps[1]));
  if (done_gaps[0].size() < 4 || blocked_gaps[0].size() < 4) fail("too few answer pairs");
  for (int j = 0; j < 2; j++) begin
    foreach (done_gaps[j][i]) begin
      if (done_gaps[j][i] != 2) fail($sformatf("answer %0d of a pair picked %0d cycles after it", j,
                                               done_gaps[j][i]));
    end
    foreach (blocked_gaps[j][i]) begin
      if (blocked_gaps[j][i] != 3) begin
        fail($sformatf("answer %0d of a blocked pair picked %0d cycles after it", j,
                       blocked_gaps[j][i]));
      end
    end
  end
  answer_slots_end();
endtask

// Slot 40 at a read cap of 2 and slots 41 to 47 at a cap of 1, every place taken. The two
// answers of slot 40 come in consecutive cycles. The first is picked late from a2, which sets
// the registered room of the slot, and the second, which finds the count raised by that pick,
// is picked from its answer register while a2 holds another late slot.
task automatic test_answer_stale_room();
  int tries;
  int done;
  answer_slots_setup(24);
  slot_max_rd[40] = CAP_W'(2);
  run_cycles(100);
  done = 0;
  tries = 0;
  while (done < 6 && tries < 400) begin
    longint done_at[2];
    int gaps[2];
    int held_second;
    bit loaded;
    tries++;
    step();
    if (late_slot_next() != 40 || waiting_reads(40) < 2 || rd_out[40] != 2) continue;
    rdone_hold[40] = 1'b0;
    step();
    done_at[0] = cycle;
    step();
    rdone_hold[40] = 1'b1;
    done_at[1] = cycle;
    held_second = int'(u_arb.source_cand_a2_q[1].slot);
    if (!rdone_valid[1] || rdone_slot[1] != SLOT_W'(40)) begin
      fail("second answer of slot 40 not presented");
      continue;
    end
    gaps = '{-1, -1};
    loaded = 1'b0;
    for (int i = 0; i < 20 && gaps[1] < 0; i++) begin
      if (arb_optable_pick_valid && !arb_optable_pick_refuse && arb_optable_pick_list.src == 1 &&
          arb_optable_pick_list.slot == SLOT_W'(40)) begin
        gaps[gaps[0] < 0 ? 0 : 1] = int'(cycle - done_at[gaps[0] < 0 ? 0 : 1]);
      end
      // the register entry that the second answer loads
      if (cycle == done_at[1] + 1) begin
        foreach (u_arb.answer_entry_a2_q[1][ANSWER_RD][e]) begin
          smie_arb_answer_t entry;
          entry = u_arb.answer_entry_a2_q[1][ANSWER_RD][e];
          if (entry.valid && !entry.second && entry.slot == SLOT_W'(40)) loaded = 1'b1;
        end
      end
      if (gaps[1] < 0) step();
    end
    done++;
    $display("  answer_stale_room: picks %0d and %0d cycles after the two answers, slot %0d held, second answer %s",
             gaps[0], gaps[1], held_second, loaded ? "loaded" : "not loaded");
    if (gaps[0] != 1 || gaps[1] != 2) fail("slot 40 not picked one and two cycles after its answers");
    if (!loaded) fail("second answer of slot 40 loaded no answer register");
    run_cycles(20);
  end
  if (done < 6) fail("too few answer pairs of slot 40");
  answer_slots_end();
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
    "p7_consecutive": test_p7_consecutive();
    "p8_same_id_burst": test_p8_same_id_burst();
    "four_cpl_merge": test_four_cpl_merge();
    "wake_at_pick": test_wake_at_pick();
    "wake_rotate": test_wake_rotate();
    "list_back_to_back": test_list_back_to_back();
    "stale_wback": test_stale_wback();
    "refusal_flood": test_refusal_flood();
    "cap_lowered": test_cap_lowered();
    "release_maint_wait": test_release_maint_wait();
    "release_maint_marked": test_release_maint_marked();
    "pwrite_alone": test_pwrite_alone();
    "groups_alone": test_groups_alone();
    "pwrite_vs_read": test_pwrite_vs_read();
    "refuse_share": test_refuse_share();
    "cap_room_pick": test_cap_room_pick();
    "late_meter": test_late_meter();
    "credit_alone": test_credit_alone();
    "cap_answers_pick": test_cap_answers_pick();
    "capped_refill": test_capped_refill();
    "cap_partial_share": test_cap_partial_share();
    "cap_read_share": test_cap_read_share();
    "answer_slots": test_answer_slots();
    "answer_meter": test_answer_meter();
    "answer_consecutive": test_answer_consecutive();
    "answer_stale_room": test_answer_stale_room();
    "two_merges": test_two_merges();
    "lane1_line": test_lane1_line();
    "lane1_next": test_lane1_next();
    "three_appends": test_three_appends();
    "maint_fresh": test_maint_fresh();
    "alloc_two": test_alloc_two();
    "alloc_one": test_alloc_one();
    "refuse_wback": test_refuse_wback();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
