// bounds of the waits on the engine and the maintenance requests
localparam int unsigned COMPARE_DEPTH = 22;
// limit 1 has 513 candidates, one turn of 4,096, so the next is one pipeline depth away, 4x margin
localparam int unsigned COMPARE_WAIT = 4 * COMPARE_DEPTH;
// no candidate or other request goes first, so 3 cycles then 45 draws of the 70% ready (0.3^45)
localparam int unsigned RAW_REQ_WAIT = 48;
// limit 1 alone takes 724 cycles from command to result, so the write-back asks sooner, 2x margin
localparam int unsigned WBACK_REQ_WAIT = 2 * 724;
// three limit 2 jobs of 131,842 engine cycles, a 50-cycle switch per 4,096 candidates, 2x margin
localparam int unsigned TURNS_WAIT = 2 * (3 * 131_842 + 50 * 3 * 131_329 / 4096);

// prologue values and every candidate's tag against the reference
task automatic test_prologue();
  int d = 2;
  smie_blk_t tweak;
  smie_blk_t sum;
  int start;
  start_job(d, 9, random_address(), 1, '{200}, 0, 0, 1);
  start = cycle;
  while (!u_dut.ctrl_feed_start && job_live[d] && (cycle - start) < 5000) @(posedge clk);
  check((cycle - start) < 5000, "prologue: no feed start after 5000 cycles");
  @(posedge clk);
  tweak = smie_aes::encrypt_rk(round_k1[9], smie_blk_t'({job_line[d], 6'b0}));
  sum = '0;
  for (int i = 0; i < NUM_BLOCKS; i++) begin
    smie_blk_t block;
    check(u_dut.ctrl_tweak[i] == tweak, $sformatf("prologue: tweak power %0d", i));
    block = smie_aes::encrypt_rk(round_k1[9], job_raw[d][128*i+:128] ^ tweak);
    check(u_dut.ctrl_block[i] == block, $sformatf("prologue: block %0d output", i));
    sum ^= block;
    tweak = smie_aes::double_tweak(tweak);
  end
  check(u_dut.ctrl_block_sum == sum, "prologue: block sum");
  wait_done(d, 5000);
  expect_fixed(d, "prologue");
endtask

// single flips at the block edges, eight domains at once
task automatic test_bits();
  int bits[8] = '{0, 127, 128, 511, 255, 256, 383, 384};
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    start_job(d, 8 * d + 1, random_address(), 1, '{bits[d]}, 0, 0, 5);
  end
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    wait_done(d, 20000);
    expect_fixed(d, $sformatf("bit %0d", bits[d]));
  end
endtask

// weight 0, and flips in the tag only
task automatic test_weight0();
  start_job(0, 4, random_address(), 0, '{}, 0, 0, 1);
  wait_done(0, 2000);
  expect_fixed(0, "clean line at weight 0");
  start_job(1, 5, random_address(), 0, '{77}, 0, 0, 1);
  wait_done(1, 2000);
  expect_code(1, CORRECT_NONE, "one flip at weight 0");
  check(job_candidates[1] == 1, "one flip at weight 0: one candidate");
  start_job(2, 6, random_address(), 1, '{}, 1, 0, 3);
  wait_done(2, 5000);
  expect_fixed(2, "one tag flip at weight 1");
endtask

// a forced second acceptance
task automatic test_ambiguous();
  int d = 6;
  int start;
  start_job(d, 50, random_address(), 1, '{301}, 0, 0, 0);
  wait_candidates(d, 200);
  force_window = 1'b1;
  start = cycle;
  while (!u_dut.cmp_valid_q && (cycle - start) < COMPARE_WAIT) @(posedge clk);
  check_wait(u_dut.cmp_valid_q, "ambiguous: wait for the compare stage", COMPARE_WAIT, start);
  force u_dut.cand_accept = 1'b1;
  @(posedge clk);
  release u_dut.cand_accept;
  @(posedge clk);
  force_window = 1'b0;
  wait_done(d, 5000);
  expect_code(d, CORRECT_AMBIGUOUS, "forced second acceptance");
  check(job_accepts[d] == 2, $sformatf("forced second acceptance: %0d acceptances seen",
                                       job_accepts[d]));
  check(job_candidates[d] == candidates_of(1), "forced second acceptance: whole space");
endtask

// downstream error of the raw read
task automatic test_dn_err();
  start_job(4, 33, random_address(), 1, '{5}, 0, 1);
  wait_done(4, 3000);
  expect_code(4, CORRECT_NONE, "raw read error");
  check(job_candidates[4] == 0, "raw read error: no candidate tested");
endtask

// stale events during the search, each ends the job at once
task automatic stale_case(string name, int kind_case, bit expect_stale_result);
  int d = $urandom_range(7);
  int slot = 2 + d;
  int event_cycle;
  start_job(d, slot, random_address(), 1, '{$urandom_range(511)}, 0, 0, 0);
  wait_candidates(d, 100);
  event_cycle = cycle;
  case (kind_case)
    0: inject_grant(OP_WRITE, job_line[d], 1, 7);
    1: inject_grant(OP_INIT, job_line[d], SRC_MAINT, 0);
    2: inject_grant(OP_WBACK, job_line[d], SRC_MAINT, (d + 1) % NUM_DOMAINS);
    3: inject_pwrite(job_line[d], 1'b1);
    4: begin
      slot_hold[slot] <= 1'b1;
      wait_cycles(6);
      slot_hold[slot] <= 1'b0;
    end
    5: begin
      slot_closing[slot] <= 1'b1;
      wait_cycles(6);
      slot_closing[slot] <= 1'b0;
    end
    6: inject_grant(OP_WRITE, job_line[d] ^ LINE_W'(1), 0, 3);
    7: inject_refuse(OP_WRITE, job_line[d]);
    8: inject_pwrite(job_line[d], 1'b0);
    9: inject_grant(OP_READ, job_line[d], 2, 4);
    10: inject_grant(OP_SCRUB, job_line[d], SRC_MAINT, 0);
    11: begin
      slot_hold[(slot + 1) % NUM_SLOTS] <= 1'b1;
      wait_cycles(6);
      slot_hold[(slot + 1) % NUM_SLOTS] <= 1'b0;
    end
    default: ;
  endcase
  wait_done(d, 5000);
  if (expect_stale_result) begin
    expect_stale(d, name);
    check(job_done_cycle[d] - event_cycle <= 8, $sformatf(
          "%s: ended %0d cycles after the event", name, job_done_cycle[d] - event_cycle));
  end else begin
    expect_fixed(d, name);
  end
endtask

task automatic test_stale_search();
  stale_case("full write of the line", 0, 1);
  stale_case("init of the line", 1, 1);
  stale_case("write-back of another job", 2, 1);
  stale_case("passing partial write", 3, 1);
  stale_case("key load of the slot", 4, 1);
  stale_case("release of the slot", 5, 1);
  stale_case("write of another line", 6, 0);
  stale_case("refused write", 7, 0);
  stale_case("failing partial write", 8, 0);
  stale_case("read of the line", 9, 0);
  stale_case("scrub of the line", 10, 0);
  stale_case("key load of another slot", 11, 0);
endtask

// events around the raw read
task automatic test_stale_raw();
  int d = 3;
  int start;

  // a write granted before the raw read does not count
  grant_min = 40;
  grant_max = 40;
  start_job(d, 12, random_address(), 1, '{64}, 0, 0, 0);
  inject_grant(OP_WRITE, job_line[d], 0, 2);
  wait_done(d, 5000);
  expect_fixed(d, "write before the raw read's grant");

  // a release before the grant ends the job, and the raw read is refused later
  start_job(d, 12, random_address(), 1, '{65}, 0, 0, 0);
  wait_cycles(8);
  slot_closing[12] <= 1'b1;
  wait_cycles(5);
  check(job_done[d], "release before the raw read's grant ends the job at once");
  wait_cycles(60);
  slot_closing[12] <= 1'b0;
  expect_stale(d, "release before the raw read's grant");
  grant_min = 3;
  grant_max = 12;
  wait_cycles(4);
  start_job(d, 12, random_address(), 1, '{66}, 0, 0, 0);
  wait_done(d, 5000);
  expect_fixed(d, "job after a refused raw read of an ended job");

  // a refused raw read
  start_job(d, 13, random_address(), 1, '{67}, 0, 0, 0);
  job_refuse_raw[d] = 1'b1;
  wait_done(d, 3000);
  expect_stale(d, "refused raw read");
  check(job_candidates[d] == 0, "refused raw read: no candidate tested");
  job_refuse_raw[d] = 1'b0;

  // a write granted between the raw grant and its line
  raw_latency = 200;
  start_job(d, 14, random_address(), 1, '{68}, 0, 0, 0);
  start = cycle;
  while (job_raw_reqs[d] == 0 && (cycle - start) < RAW_REQ_WAIT) @(posedge clk);
  check_wait(job_raw_reqs[d] != 0, "stale_raw: wait for the raw read request", RAW_REQ_WAIT, start);
  wait_cycles(40);
  inject_grant(OP_WRITE, job_line[d], 0, 1);
  wait_done(d, 3000);
  expect_stale(d, "write while the raw line is on its way");
  raw_latency = 125;
  wait_cycles(250);
endtask

// events while the write-back waits in the op table
task automatic test_stale_wback();
  int d = 5;
  int slot = 21;
  int start;
  bit seen;

  wback_min = 120;
  wback_max = 120;
  start_job(d, slot, random_address(), 1, '{321}, 0, 0, 0);
  start = cycle;
  while (job_wb_reqs[d] == 0 && job_live[d] && (cycle - start) < WBACK_REQ_WAIT) @(posedge clk);
  check_wait(job_wb_reqs[d] != 0 || !job_live[d], "stale_wback: wait for the write-back request",
             WBACK_REQ_WAIT, start);
  wait_cycles(10);
  check(!job_stale[d], "write-back of a fresh job is not marked stale");
  inject_grant(OP_WRITE, job_line[d], 0, 5);
  seen = 1'b0;
  for (int k = 0; k < 10; k++) begin
    @(posedge clk);
    seen |= job_stale[d];
  end
  check(seen, "write during the write-back marks it stale");
  wait_done(d, 3000);
  expect_code(d, CORRECT_STALE, "write during the write-back", 1);
  check(job_wb_reads[d] == 0, "write during the write-back: refused, nothing read");
  wait_cycles(150);
  check(!job_stale[d], "stale mark dropped after the refusal");

  // a release marks the write-back stale, and the refusal ends the job
  start_job(d, slot, random_address(), 1, '{322}, 0, 0, 0);
  start = cycle;
  while (job_wb_reqs[d] == 0 && job_live[d] && (cycle - start) < WBACK_REQ_WAIT) @(posedge clk);
  check_wait(job_wb_reqs[d] != 0 || !job_live[d],
             "stale_wback: wait for the write-back request of the released job", WBACK_REQ_WAIT,
             start);
  wait_cycles(10);
  slot_closing[slot] <= 1'b1;
  wait_cycles(8);
  check(job_stale[d] && !job_done[d], "release keeps the write-back marked stale");
  wait_done(d, 3000);
  check(!job_stale[d], "stale mark dropped after the refusal of the released job");
  slot_closing[slot] <= 1'b0;
  expect_code(d, CORRECT_STALE, "release during the write-back", 1);
  check(job_wb_reads[d] == 0, "release during the write-back: refused, nothing read");
  wback_min = 3;
  wback_max = 12;
endtask

// raw reads of ended jobs keep their epoch, so the next jobs of the domain issue at once and
// take no event of them
task automatic test_epoch();
  int d = 1;
  int start;

  // a released job whose raw read is refused long after its end
  grant_min = 500;
  grant_max = 500;
  slot_closing[30] <= 1'b0;
  start_job(d, 30, random_address(), 1, '{70}, 0, 0, 0);
  start = cycle;
  while (job_raw_reqs[d] == 0 && (cycle - start) < RAW_REQ_WAIT) @(posedge clk);
  check_wait(job_raw_reqs[d] != 0, "epoch: wait for the raw read of the released job", RAW_REQ_WAIT,
             start);
  slot_closing[30] <= 1'b1;
  wait_cycles(6);
  check(job_done[d], "epoch: release ends the job before its raw read is answered");
  expect_stale(d, "epoch: released job");
  grant_min = 3;
  grant_max = 12;
  for (int k = 0; k < 2; k++) begin
    start_job(d, 31 + k, random_address(), 1, '{71 + k}, 0, 0, 0);
    start = cycle;
    while (job_raw_reqs[d] == 0 && job_live[d] && (cycle - start) < RAW_REQ_WAIT) begin
      @(posedge clk);
    end
    check_wait(job_raw_reqs[d] != 0 || !job_live[d], $sformatf(
               "epoch: wait for the raw read of job %0d after the release", k + 2), RAW_REQ_WAIT,
               start);
    check(job_raw_cycle[d] - job_cmd_cycle[d] <= 12, $sformatf(
          "epoch: job %0d after the release issued its raw read %0d cycles after the command",
          k + 2, job_raw_cycle[d] - job_cmd_cycle[d]));
    wait_done(d, 5000);
    expect_fixed(d, $sformatf("epoch: job %0d after the release", k + 2));
  end
  wait_cycles(500);
  slot_closing[30] <= 1'b0;

  // a released job whose raw read is granted, and whose line comes back during the next job
  grant_min = 150;
  grant_max = 150;
  raw_latency = 200;
  start_job(d, 33, random_address(), 1, '{80}, 0, 0, 0);
  start = cycle;
  while (job_raw_reqs[d] == 0 && (cycle - start) < RAW_REQ_WAIT) @(posedge clk);
  check_wait(job_raw_reqs[d] != 0, "epoch: wait for the raw read of the granted released job",
             RAW_REQ_WAIT, start);
  slot_closing[33] <= 1'b1;
  wait_cycles(6);
  slot_closing[33] <= 1'b0;
  expect_stale(d, "epoch: released job with a granted raw read");
  grant_min = 3;
  grant_max = 12;
  raw_latency = 100;
  start_job(d, 34, random_address(), 1, '{81}, 0, 0, 0);
  wait_done(d, 5000);
  expect_fixed(d, "epoch: job searching while the old line comes back");
  raw_latency = 125;
  wait_cycles(400);
endtask

// two weight-2 jobs and a four-flip job share the engine in turns
task automatic test_turns();
  int switches = 0;
  int last = -1;
  int start;
  start_job(1, 17, random_address(), 2, '{5, 300}, 0, 0, 509);
  start_job(5, 41, random_address(), 2, '{130, 200}, 0, 0, 509);
  start_job(3, 27, random_address(), 2, '{11, 140, 270, 400}, 0, 0, 509);
  start = cycle;
  while ((job_live[1] || job_live[5] || job_live[3]) && (cycle - start) < TURNS_WAIT) begin
    @(posedge clk);
    if (u_dut.ctrl_jobs_busy && int'(u_dut.ctrl_jobs_active) != last) begin
      switches++;
      last = int'(u_dut.ctrl_jobs_active);
    end
  end
  check_wait(!job_live[1] && !job_live[5] && !job_live[3], "turns: wait for the three results",
             TURNS_WAIT, start);
  wait_cycles(40);
  expect_fixed(1, "weight 2 across blocks");
  expect_fixed(5, "weight 2 in one block");
  expect_code(3, CORRECT_NONE, "four flips at weight 2");
  check(job_candidates[3] == candidates_of(2), "four flips at weight 2: whole space");
  check(switches >= 3 * 131329 / 4096 - 3, $sformatf("turns: %0d switches", switches));
  $display("turns: %0d switches, results at cycles %0d, %0d, %0d after the commands", switches,
           job_done_cycle[1] - job_cmd_cycle[1], job_done_cycle[5] - job_cmd_cycle[5],
           job_done_cycle[3] - job_cmd_cycle[3]);
endtask

// one weight-2 job alone, from command to result
task automatic test_budget();
  int d = 7;
  int took;
  start_job(d, 60, random_address(), 2, '{77}, 1, 0, 997);
  wait_done(d, 140000);
  expect_fixed(d, "weight 2 budget");
  took = job_done_cycle[d] - job_cmd_cycle[d];
  check(took <= 135000, $sformatf("weight 2 took %0d cycles", took));
  $display("weight 2 job: %0d cycles from command to result", took);
  start_job(d, 60, random_address(), 1, '{480}, 0, 0, 0);
  wait_done(d, 5000);
  expect_fixed(d, "weight 1 budget");
  $display("weight 1 job: %0d cycles from command to result",
           job_done_cycle[d] - job_cmd_cycle[d]);
endtask

// reset in mid-search drops the job, and a job right after reset works
task automatic test_reset();
  start_job(4, 44, random_address(), 2, '{3, 9}, 0, 0, 0);
  start_job(6, 45, random_address(), 1, '{10}, 0, 0, 0);
  wait_candidates(4, 3000);
  rst_n <= 1'b0;
  wait_cycles(2);
  check(!req_valid && !done_valid && !key_rd_en, "outputs idle in reset");
  reset_dut();
  check(u_dut.ctrl_key_k1 == '0 && !u_dut.ctrl_jobs_busy, "engine idle after reset");
  start_job(4, 44, random_address(), 1, '{500}, 0, 0, 0);
  wait_done(4, 5000);
  expect_fixed(4, "job right after reset");
  check(!job_done[6], "job dropped by reset has no result");
endtask

// the first weight-3 candidates, tags sampled, then a release ends the job
task automatic test_w3_start();
  int d = 2;
  int slot = 33;
  start_job(d, slot, random_address(), 3, '{6, 90, 300}, 0, 0, 997);
  wait_candidates(d, candidates_of(2) + 20000);
  check(job_live[d] && job_candidates[d] >= candidates_of(2) + 20000,
        $sformatf("weight 3 start: %0d candidates tested", job_candidates[d]));
  slot_closing[slot] <= 1'b1;
  wait_cycles(6);
  slot_closing[slot] <= 1'b0;
  wait_done(d, 5000);
  expect_stale(d, "weight 3 ended by a release");
endtask

// a weight-3 job that shares the engine resumes inside the last block of weight 2, where the
// run-ahead walk starts weight 3 at once
task automatic test_w3_resume();
  int d = 3;
  int slot = 35;
  start_job(d, slot, random_address(), 3, '{6, 90, 300}, 0, 0, 997);
  start_job(6, 52, random_address(), 2, '{10, 420}, 0, 0, 997);
  wait_done(6, 300000);
  expect_fixed(6, "weight 2 beside a weight 3 job");
  wait_candidates(d, candidates_of(2) + 2000);
  check(job_live[d] && job_candidates[d] >= candidates_of(2) + 2000,
        $sformatf("weight 3 resume: %0d candidates tested", job_candidates[d]));
  slot_closing[slot] <= 1'b1;
  wait_cycles(6);
  slot_closing[slot] <= 1'b0;
  wait_done(d, 5000);
  expect_stale(d, "weight 3 resume ended by a release");
endtask

// one full weight-3 fix, outside continuous integration
task automatic test_w3();
  int d = 0;
  start_job(d, 1, random_address(), 3, '{1, 250, 510}, 0, 0, 0);
  wait_done(d, 23_000_000);
  expect_fixed(d, "weight 3");
  $display("weight 3 job: %0d cycles from command to result",
           job_done_cycle[d] - job_cmd_cycle[d]);
endtask

task automatic run_tests(string name);
  block_pct = 5;
  if (name == "w3") begin
    test_w3();
    return;
  end
  if (name == "all" || name == "prologue") test_prologue();
  if (name == "all" || name == "bits") test_bits();
  if (name == "all" || name == "weight0") test_weight0();
  if (name == "all" || name == "ambiguous") test_ambiguous();
  if (name == "all" || name == "dn_err") test_dn_err();
  if (name == "all" || name == "stale_search") test_stale_search();
  if (name == "all" || name == "stale_raw") test_stale_raw();
  if (name == "all" || name == "stale_wback") test_stale_wback();
  if (name == "all" || name == "epoch") test_epoch();
  if (name == "all" || name == "reset") test_reset();
  if (name == "all" || name == "budget") test_budget();
  if (name == "all" || name == "turns") test_turns();
  if (name == "all" || name == "w3_start") test_w3_start();
  if (name == "all" || name == "w3_resume") test_w3_resume();
endtask
