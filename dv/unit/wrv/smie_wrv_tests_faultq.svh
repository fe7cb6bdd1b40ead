// fault queue tests, included into smie_wrv_tb

// reference model, compared before every edge while enabled
smie_fault_t fq_model         [NUM_DOMAINS] [$];
bit          fq_model_overflow[NUM_DOMAINS];
int unsigned fq_model_drops   [NUM_DOMAINS];
bit          fq_model_on;

task automatic fq_model_reset();
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    fq_model[d].delete();
    fq_model_overflow[d] = 1'b0;
    fq_model_drops[d]    = 0;
  end
endtask

always @(posedge clk) begin
  if (rst_n && fq_model_on) begin
    int unsigned size_before[NUM_DOMAINS];
    int unsigned new_drops  [NUM_DOMAINS];

    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (fq_count[d] != FQ_CNT_W'(fq_model[d].size())) begin
        test_errors++;
        $display("FAIL %s: domain %0d count %0d, model %0d (cycle %0d)", test_name, d, fq_count[d],
                 fq_model[d].size(), cycle);
      end
      if (fq_model[d].size() != 0 && fq_head[d] != fq_model[d][0]) begin
        test_errors++;
        $display("FAIL %s: domain %0d head differs (cycle %0d)", test_name, d, cycle);
      end
      if (fq_overflow[d] != fq_model_overflow[d] || fq_drops[d] != DROP_W'(fq_model_drops[d])) begin
        test_errors++;
        $display("FAIL %s: domain %0d overflow %0d drops %0d, model %0d %0d (cycle %0d)", test_name,
                 d, fq_overflow[d], fq_drops[d], fq_model_overflow[d], fq_model_drops[d], cycle);
      end
      size_before[d] = fq_model[d].size();
      new_drops[d]   = 0;
    end

    // filings see the queue before this cycle's pop, the read verifier port first
    if (fq_a_valid) begin
      if (fq_model[fq_a_domain].size() < FQ_DEPTH) fq_model[fq_a_domain].push_back(fq_a_record);
      else new_drops[fq_a_domain]++;
    end
    if (fq_b_valid) begin
      if (fq_model[fq_b_domain].size() < FQ_DEPTH) fq_model[fq_b_domain].push_back(fq_b_record);
      else new_drops[fq_b_domain]++;
    end
    if (fq_pop_valid && size_before[fq_pop_domain] != 0) begin
      void'(fq_model[fq_pop_domain].pop_front());
    end
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (fq_clear_valid && fq_clear_domain == DOMAIN_W'(d)) begin
        fq_model_drops[d]    = 0;
        fq_model_overflow[d] = 1'b0;
      end
      fq_model_drops[d] += new_drops[d];
      if (fq_model_drops[d] > int'(DROP_MAX_VALUE)) fq_model_drops[d] = DROP_MAX_VALUE;
      if (new_drops[d] != 0) fq_model_overflow[d] = 1'b1;
    end
  end
end

localparam int unsigned DROP_MAX_VALUE = (1 << DROP_W) - 1;

function automatic smie_fault_t random_fault();
  smie_fault_t record;
  record          = '0;
  record.kind     = smie_fault_kind_e'(1 + $urandom % 5);
  record.syndrome = SYN_W'($urandom);
  record.slot     = SLOT_W'($urandom);
  record.line     = {$urandom, $urandom};
  return record;
endfunction

task automatic fq_start(string name);
  start_test(name);
  reset_dut();
  fq_model_reset();
  fq_model_on = 1'b1;
endtask

task automatic fq_end();
  fq_a_valid     = 1'b0;
  fq_b_valid     = 1'b0;
  fq_pop_valid   = 1'b0;
  fq_clear_valid = 1'b0;
  idle(2);
  fq_model_on = 1'b0;
  end_test();
endtask

task automatic fq_file(bit a, int unsigned a_domain, bit b, int unsigned b_domain);
  fq_a_valid  = a;
  fq_a_domain = DOMAIN_W'(a_domain);
  fq_a_record = random_fault();
  fq_b_valid  = b;
  fq_b_domain = DOMAIN_W'(b_domain);
  fq_b_record = random_fault();
  tick();
  fq_a_valid = 1'b0;
  fq_b_valid = 1'b0;
endtask

task automatic fq_pop(int unsigned domain);
  fq_pop_valid  = 1'b1;
  fq_pop_domain = DOMAIN_W'(domain);
  tick();
  fq_pop_valid = 1'b0;
endtask

task automatic fq_clear(int unsigned domain);
  fq_clear_valid  = 1'b1;
  fq_clear_domain = DOMAIN_W'(domain);
  tick();
  fq_clear_valid = 1'b0;
endtask

// both ports into one domain in one cycle, and into two domains
task automatic test_faultq_two_filings();
  fq_start("faultq_two_filings");
  fq_file(1'b1, 5, 1'b1, 5);
  tick();
  check(fq_count[5] == 2, "two records in one cycle");
  fq_file(1'b1, 1, 1'b1, 6);
  tick();
  check(fq_count[1] == 1 && fq_count[6] == 1, "two domains in one cycle");
  fq_pop(5);
  fq_pop(5);
  fq_pop(5);
  check(fq_count[5] == 0 && fq_drops[5] == 0, "empty after pops, extra pop ignored");
  // pop of the last record while the next one is filed
  fq_a_valid = 1'b1;
  fq_a_domain = 3'd6;
  fq_a_record = random_fault();
  fq_pop_valid = 1'b1;
  fq_pop_domain = 3'd6;
  tick();
  fq_a_valid   = 1'b0;
  fq_pop_valid = 1'b0;
  fq_pop(6);
  fq_pop(6);
  tick();
  check(fq_count[6] == 0, "domain 6 drained");
  // pops in consecutive cycles refill the head every cycle
  for (int i = 0; i < 3; i++) fq_file(1'b1, 4, 1'b1, 4);
  for (int i = 0; i < 6; i++) fq_pop(4);
  tick();
  check(fq_count[4] == 0, "domain 4 drained");
  fq_end();
endtask

// full queue drops, sticky overflow, drop counter and clear
task automatic test_faultq_overflow();
  fq_start("faultq_overflow");
  for (int i = 0; i < FQ_DEPTH / 2; i++) fq_file(1'b1, 2, 1'b1, 2);
  tick();
  check(fq_count[2] == FQ_DEPTH && !fq_overflow[2], "queue full without overflow");
  fq_file(1'b1, 2, 1'b0, 0);
  fq_file(1'b1, 2, 1'b1, 2);
  tick();
  check(fq_overflow[2] && fq_drops[2] == 3, "three drops");
  // a pop does not make room in its own cycle
  fq_pop_valid  = 1'b1;
  fq_pop_domain = 3'd2;
  fq_a_valid    = 1'b1;
  fq_a_domain   = 3'd2;
  fq_a_record   = random_fault();
  tick();
  fq_pop_valid = 1'b0;
  fq_a_valid   = 1'b0;
  tick();
  check(fq_drops[2] == 4 && fq_count[2] == FQ_DEPTH - 1, "drop beside a pop");
  // one place left, the second filing of the cycle drops
  fq_file(1'b1, 2, 1'b1, 2);
  tick();
  check(fq_drops[2] == 5 && fq_count[2] == FQ_DEPTH, "second filing dropped");
  fq_clear(2);
  tick();
  check(!fq_overflow[2] && fq_drops[2] == 0 && fq_count[2] == FQ_DEPTH, "clear keeps the records");
  // a drop in the cycle of a clear is kept
  fq_clear_valid  = 1'b1;
  fq_clear_domain = 3'd2;
  fq_b_valid      = 1'b1;
  fq_b_domain     = 3'd2;
  fq_b_record     = random_fault();
  tick();
  fq_clear_valid = 1'b0;
  fq_b_valid     = 1'b0;
  tick();
  check(fq_overflow[2] && fq_drops[2] == 1, "drop beside a clear");
  check(fq_drops[0] == 0 && !fq_overflow[0], "other domains untouched");
  for (int i = 0; i < FQ_DEPTH; i++) fq_pop(2);
  tick();
  check(fq_count[2] == 0, "drained");
  fq_end();
endtask

// random filings, pops and clears against the model
task automatic test_faultq_random();
  localparam int unsigned CYCLES = 5000;
  fq_start("faultq_random");
  for (int c = 0; c < CYCLES; c++) begin
    int unsigned hot;
    // a few hot domains fill up, pops come in bursts
    hot             = (c / 500) % NUM_DOMAINS;
    fq_a_valid      = 1'(($urandom % 3) == 0);
    fq_a_domain     = DOMAIN_W'(($urandom % 2) != 0 ? hot : $urandom);
    fq_a_record     = random_fault();
    fq_b_valid      = 1'(($urandom % 4) == 0);
    fq_b_domain     = DOMAIN_W'(($urandom % 2) != 0 ? hot : $urandom);
    fq_b_record     = random_fault();
    fq_pop_valid    = 1'(($urandom % 3) == 0);
    fq_pop_domain   = DOMAIN_W'(($urandom % 3) != 0 ? hot : $urandom);
    fq_clear_valid  = 1'(($urandom % 64) == 0);
    fq_clear_domain = DOMAIN_W'($urandom);
    tick();
  end
  fq_end();
endtask

// the drop counter saturates
task automatic test_faultq_drop_saturation();
  fq_start("faultq_drop_saturation");
  for (int i = 0; i < FQ_DEPTH / 2; i++) fq_file(1'b1, 7, 1'b1, 7);
  fq_a_valid  = 1'b1;
  fq_a_domain = 3'd7;
  fq_b_valid  = 1'b1;
  fq_b_domain = 3'd7;
  repeat ((DROP_MAX_VALUE + 1) / 2 + 4) tick();
  fq_a_valid = 1'b0;
  fq_b_valid = 1'b0;
  tick();
  check(fq_drops[7] == '1 && fq_overflow[7], "drop counter saturated");
  fq_clear(7);
  tick();
  check(fq_drops[7] == 0 && !fq_overflow[7], "cleared");
  fq_end();
endtask
