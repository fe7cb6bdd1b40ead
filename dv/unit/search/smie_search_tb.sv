module smie_search_tb;
  import smie_pkg::*;
  import smie_regs_pkg::*;
  import smie_search_pkg::smie_search_pos_t;
  import smie_search_tb_pkg::*;

  import "DPI-C" function void smie_search_exit(input int code);

  localparam int unsigned MAX_REPORTS = 30;
  localparam int unsigned LINE_BITS = 512;
  localparam logic [SRC_W-1:0] MAINT = SRC_W'(SRC_MAINT);

  // clock, reset, counters
  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // +stop_at_failure ends the run at the first failing check, for planted-fault runs
  bit stop_at_failure = $test$plusargs("stop_at_failure");

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MAX_REPORTS) begin
        $display("FAIL cycle %0d: %s", cycle, what);
      end
      if (stop_at_failure) $fatal(1, "stopped at the first failing check");
    end
  endfunction

  // per-candidate checks count only their failures
  function automatic void check_quiet(bit ok, string what);
    if (!ok) begin
      check(1'b0, what);
    end
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic logic [LINE_BITS-1:0] random_line();
    logic [LINE_BITS-1:0] line;
    for (int i = 0; i < LINE_BITS / 32; i++) begin
      line[32*i+:32] = $urandom;
    end
    return line;
  endfunction

  function automatic int popcount64(logic [63:0] bits);
    int count = 0;
    for (int i = 0; i < 64; i++) begin
      count += int'(bits[i]);
    end
    return count;
  endfunction

  // device under test
  logic                                  cmd_valid = 1'b0;
  smie_search_cmd_t                      cmd = '0;
  logic                                  done_valid;
  logic                 [  DOMAIN_W-1:0] done_page;
  smie_search_result_t                   done_result;
  logic                                  key_rd_en;
  logic                 [    SLOT_W-1:0] key_rd_slot;
  logic                 [KEY_PAIR_W-1:0] key_rd_key = '0;
  logic                                  key_block = 1'b0;
  logic                 [ NUM_SLOTS-1:0] slot_hold = '0;
  logic                 [ NUM_SLOTS-1:0] slot_closing = '0;
  logic                                  req_valid;
  smie_req_t                             req;
  logic                                  req_ready = 1'b0;
  logic                                  grant_valid = 1'b0;
  smie_ctx_t                             grant = '0;
  logic                                  refuse_valid = 1'b0;
  smie_ctx_t                             refuse = '0;
  logic                                  mac_valid = 1'b0;
  smie_mac_out_t                         mac = '0;
  logic                 [NUM_DOMAINS-1:0] job_stale;
  logic                                  wpath_rd_en = 1'b0;
  logic                 [  DOMAIN_W-1:0] wpath_rd_job = '0;
  logic                 [    DATA_W-1:0] wpath_rd_data;

  smie_search u_dut (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .regs_search_cmd_valid       (cmd_valid),
      .regs_search_cmd             (cmd),
      .search_regs_done_valid      (done_valid),
      .search_regs_done_page       (done_page),
      .search_regs_done_result     (done_result),
      .search_keystore_rd_en       (key_rd_en),
      .search_keystore_rd_slot     (key_rd_slot),
      .keystore_search_rd_key      (key_rd_key),
      .keystore_search_block       (key_block),
      .keystore_search_slot_hold   (slot_hold),
      .keystore_search_slot_closing(slot_closing),
      .search_maint_req_valid      (req_valid),
      .search_maint_req            (req),
      .maint_search_req_ready      (req_ready),
      .optable_tweak_grant_valid   (grant_valid),
      .optable_tweak_grant         (grant),
      .optable_refuse_valid        (refuse_valid),
      .optable_refuse              (refuse),
      .mac_out_valid               (mac_valid),
      .mac_out                     (mac),
      .search_optable_job_stale    (job_stale),
      .wpath_search_rd_en          (wpath_rd_en),
      .wpath_search_rd_job         (wpath_rd_job),
      .search_wpath_rd_data        (wpath_rd_data)
  );

  // key store, a row one cycle after the read, and write windows that block reads
  logic [KEY_PAIR_W-1:0] keys        [NUM_SLOTS];
  smie_blk_t             round_k1    [NUM_SLOTS]   [11];
  smie_blk_t             round_k2    [NUM_SLOTS]   [11];
  int unsigned           block_pct = 0;
  int unsigned           block_left = 0;

  function automatic void set_key(int slot);
    smie_blk_t rk[11];
    keys[slot] = {random_line()[255:0]};
    smie_aes::expand(keys[slot][127:0], rk);
    round_k1[slot] = rk;
    smie_aes::expand(keys[slot][255:128], rk);
    round_k2[slot] = rk;
  endfunction

  always @(posedge clk) begin
    if (key_rd_en) begin
      key_rd_key <= keys[key_rd_slot];
    end
    if (block_left != 0) begin
      block_left <= block_left - 1;
      key_block  <= 1'b1;
    end else if (chance(block_pct)) begin
      block_left <= 3;
      key_block  <= 1'b1;
    end else begin
      key_block <= 1'b0;
    end
  end

  function automatic logic [63:0] tag_of(int slot, logic [LINE_W-1:0] line,
                                         logic [LINE_BITS-1:0] data);
    return smie_aes::line_tag(round_k1[slot], round_k2[slot], line, data);
  endfunction

  // jobs as the testbench sees them
  bit                      job_live       [NUM_DOMAINS];
  bit                      job_done       [NUM_DOMAINS];
  int                      job_slot       [NUM_DOMAINS];
  logic [    LINE_W-1:0]   job_line       [NUM_DOMAINS];
  int                      job_limit      [NUM_DOMAINS];
  logic [ LINE_BITS-1:0]   job_good       [NUM_DOMAINS];
  logic [ LINE_BITS-1:0]   job_raw        [NUM_DOMAINS];
  logic [          63:0]   job_stored     [NUM_DOMAINS];
  bit                      job_dn_err     [NUM_DOMAINS];
  bit                      job_refuse_raw [NUM_DOMAINS];
  int                      job_cmd_cycle  [NUM_DOMAINS];
  int                      job_done_cycle [NUM_DOMAINS];
  smie_search_result_t     job_result     [NUM_DOMAINS];
  int                      job_candidates [NUM_DOMAINS];
  int                      job_accepts    [NUM_DOMAINS];
  int                      job_wb_reqs    [NUM_DOMAINS];
  int                      job_raw_reqs   [NUM_DOMAINS];
  int                      job_raw_cycle  [NUM_DOMAINS];
  int                      job_wb_reads   [NUM_DOMAINS];
  int                      job_tag_every  [NUM_DOMAINS];
  int                      job_true_weight[NUM_DOMAINS];
  int                      job_true_index [NUM_DOMAINS]   [3];
  int                      job_tag_flips  [NUM_DOMAINS];

  // independent enumeration, the next combination of j indices out of 512
  int                      model_weight   [NUM_DOMAINS];
  int                      model_index    [NUM_DOMAINS]   [3];
  bit                      model_end      [NUM_DOMAINS];

  function automatic void model_advance(int d);
    int j = model_weight[d];
    int i;
    if (j == 0) begin
      if (job_limit[d] >= 1) begin
        model_weight[d] = 1;
        model_index[d][0] = 0;
      end else begin
        model_end[d] = 1'b1;
      end
      return;
    end
    i = j - 1;
    while (i >= 0 && model_index[d][i] == LINE_BITS - j + i) i--;
    if (i < 0) begin
      if (j < job_limit[d]) begin
        model_weight[d] = j + 1;
        for (int k = 0; k <= j; k++) model_index[d][k] = k;
      end else begin
        model_end[d] = 1'b1;
      end
    end else begin
      model_index[d][i]++;
      for (int k = i + 1; k < j; k++) model_index[d][k] = model_index[d][k-1] + 1;
    end
  endfunction

  function automatic int candidates_of(int limit);
    int count = 1;
    if (limit >= 1) count += 512;
    if (limit >= 2) count += 130816;
    if (limit >= 3) count += 22238720;
    return count;
  endfunction

  // checks every compared candidate against the model
  bit force_window = 1'b0;

  always @(posedge clk) begin
    if (rst_n && u_dut.cmp_valid_q) begin
      int                   d;
      smie_search_pos_t     pos;
      logic [LINE_BITS-1:0] mask;
      bit                   is_true;
      bit                   expect_accept;
      d = int'(u_dut.ctrl_jobs_active);
      pos = u_dut.cmp_pos_q;
      mask = '0;
      check_quiet(job_live[d] && !model_end[d], $sformatf(
                  "candidate of job %0d without one expected", d));
      if (!model_end[d]) begin
        int j;
        bit same;
        j = model_weight[d];
        same = (int'(pos.weight) == j);
        if (j == 1) same &= int'(pos.inner) == model_index[d][0];
        if (j == 2) same &= int'(pos.first) == model_index[d][0] && int'(pos.inner) == model_index[d][1];
        if (j == 3) begin
          same &= int'(pos.first) == model_index[d][0] && int'(pos.second) == model_index[d][1]
              && int'(pos.inner) == model_index[d][2];
        end
        if (!same || job_candidates[d] < 3) begin
          check(same, $sformatf("job %0d candidate %0d order: weight %0d %0d %0d %0d, expected weight %0d %0d %0d %0d",
                                d, job_candidates[d], pos.weight, pos.first, pos.second, pos.inner, j,
                                model_index[d][0], model_index[d][1], model_index[d][2]));
        end
        for (int k = 0; k < j; k++) mask[model_index[d][k]] = 1'b1;
        is_true = (j == job_true_weight[d]);
        for (int k = 0; k < j && is_true; k++) is_true = model_index[d][k] == job_true_index[d][k];
        expect_accept = is_true && (job_true_weight[d] + job_tag_flips[d] <= job_limit[d]);
        if (is_true || (job_tag_every[d] != 0 && job_candidates[d] % job_tag_every[d] == 0)) begin
          logic [63:0] tag;
          logic [63:0] diff;
          tag = tag_of(job_slot[d], job_line[d], job_raw[d] ^ mask);
          diff = tag ^ job_stored[d];
          check_quiet(u_dut.cmp_diff_q == diff, $sformatf(
                "job %0d candidate %0d tag distance bits %016x, expected %016x", d,
                job_candidates[d], u_dut.cmp_diff_q, diff));
          expect_accept = popcount64(diff) <= job_limit[d] - j;
        end
        if (!force_window) begin
          if (u_dut.cand_accept != expect_accept) begin
            check(1'b0, $sformatf("job %0d candidate %0d accept %0b, expected %0b", d,
                                  job_candidates[d], u_dut.cand_accept, expect_accept));
          end
        end
        model_advance(d);
      end
      job_candidates[d]++;
      if (u_dut.cand_accept) job_accepts[d]++;
    end
  end

  // op table, maintenance source and mac pipeline as the search sees them
  typedef struct packed {
    int        due;
    smie_ctx_t ctx;
  } timed_ctx_t;

  typedef struct packed {
    int            due;
    smie_mac_out_t out;
  } timed_mac_t;

  typedef struct packed {
    int due;
    int job;
  } timed_read_t;

  timed_ctx_t  op_queue  [$];
  timed_ctx_t  ext_grants[$];
  timed_ctx_t  ext_refuse[$];
  timed_mac_t  mac_queue [$];
  timed_read_t read_queue[$];
  int unsigned ready_pct = 70;
  int unsigned grant_min = 3;
  int unsigned grant_max = 12;
  int unsigned wback_min = 3;
  int unsigned wback_max = 12;
  int unsigned raw_latency = 125;
  bit          read_check_q = 1'b0;
  int          read_check_job = 0;

  function automatic smie_ctx_t ctx_of(smie_req_t request);
    smie_ctx_t ctx;
    ctx = '0;
    ctx.kind = request.kind;
    ctx.src = MAINT;
    ctx.trk = request.trk;
    ctx.slot = request.slot;
    ctx.domain = request.trk[DOMAIN_W-1:0];
    ctx.line = request.line;
    ctx.op = OP_W'($urandom);
    return ctx;
  endfunction

  function automatic void insert_mac(timed_mac_t event_mac);
    int at = mac_queue.size();
    while (at > 0 && mac_queue[at-1].due > event_mac.due) at--;
    mac_queue.insert(at, event_mac);
  endfunction

  always @(posedge clk) begin
    grant_valid  <= 1'b0;
    refuse_valid <= 1'b0;
    mac_valid    <= 1'b0;
    wpath_rd_en  <= 1'b0;
    req_ready    <= chance(ready_pct);

    if (!rst_n) begin
      op_queue.delete();
      mac_queue.delete();
      read_queue.delete();
      read_check_q <= 1'b0;
    end else begin
      int d;
      int op_due;

      // request taken by the maintenance source
      if (req_valid && req_ready) begin
        timed_ctx_t entry;
        d = int'(req.trk[DOMAIN_W-1:0]);
        entry.ctx = ctx_of(req);
        if (req.kind == OP_WBACK) begin
          entry.due = cycle + $urandom_range(wback_max, wback_min);
          job_wb_reqs[d]++;
          check(req.line == job_line[d] && int'(req.slot) == job_slot[d],
                $sformatf("job %0d write-back names slot %0d line %09x", d, req.slot, req.line));
        end else begin
          entry.due = cycle + $urandom_range(grant_max, grant_min);
          if (job_raw_reqs[d] == 0) job_raw_cycle[d] = cycle;
          job_raw_reqs[d]++;
          check(req.line == job_line[d] && int'(req.slot) == job_slot[d],
                $sformatf("job %0d raw read names slot %0d line %09x", d, req.slot, req.line));
        end
        op_queue.push_back(entry);
      end

      // one grant or refusal per cycle, maintenance first, the first one due
      op_due = -1;
      foreach (op_queue[i]) begin
        if (op_due < 0 && op_queue[i].due <= int'(cycle)) op_due = i;
      end
      if (op_due >= 0) begin
        timed_ctx_t entry;
        entry = op_queue[op_due];
        op_queue.delete(op_due);
        d = int'(entry.ctx.trk[DOMAIN_W-1:0]);
        if (slot_closing[entry.ctx.slot] || (entry.ctx.kind == OP_WBACK && job_stale[d])
            || (entry.ctx.kind == OP_RAW && job_refuse_raw[d])) begin
          refuse_valid <= 1'b1;
          refuse       <= entry.ctx;
        end else begin
          grant_valid <= 1'b1;
          grant       <= entry.ctx;
          if (entry.ctx.kind == OP_RAW) begin
            timed_mac_t line_back;
            line_back.due = cycle + raw_latency;
            line_back.out = '0;
            line_back.out.ctx = entry.ctx;
            line_back.out.data = job_raw[d];
            line_back.out.stored_tag = job_stored[d];
            line_back.out.dn_err = job_dn_err[d];
            line_back.out.tag_equal = 1'b0;
            line_back.out.gen_ok = 1'b1;
            insert_mac(line_back);
          end else begin
            timed_read_t read;
            read.due = cycle + $urandom_range(30, 2);
            read.job = d;
            read_queue.push_back(read);
          end
        end
      end else if (ext_grants.size() != 0 && ext_grants[0].due <= int'(cycle)) begin
        grant_valid <= 1'b1;
        grant       <= ext_grants.pop_front().ctx;
      end else if (ext_refuse.size() != 0 && ext_refuse[0].due <= int'(cycle)) begin
        refuse_valid <= 1'b1;
        refuse       <= ext_refuse.pop_front().ctx;
      end

      if (mac_queue.size() != 0 && mac_queue[0].due <= int'(cycle)) begin
        mac_valid <= 1'b1;
        mac       <= mac_queue.pop_front().out;
      end

      // write path reads the corrected line
      if (read_queue.size() != 0 && read_queue[0].due <= int'(cycle)) begin
        timed_read_t read;
        read = read_queue.pop_front();
        wpath_rd_en  <= 1'b1;
        wpath_rd_job <= DOMAIN_W'(read.job);
      end
      read_check_q <= wpath_rd_en;
      read_check_job <= int'(wpath_rd_job);
      if (read_check_q) begin
        check(wpath_rd_data == job_good[read_check_job], $sformatf(
              "job %0d write-back line differs from the good line", read_check_job));
        job_wb_reads[read_check_job]++;
      end
    end
  end

  // event trace for debugging
  bit trace = 1'b0;

  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (grant_valid) $display("%0d grant kind %0d src %0d trk %0d line %09x", cycle, grant.kind, grant.src, grant.trk, grant.line);
      if (refuse_valid) $display("%0d refuse kind %0d trk %0d", cycle, refuse.kind, refuse.trk);
      if (mac_valid) $display("%0d mac kind %0d trk %0d", cycle, mac.ctx.kind, mac.ctx.trk);
      if (done_valid) $display("%0d done page %0d code %0d", cycle, done_page, done_result.code);
      if (req_valid && req_ready) $display("%0d req kind %0d trk %0d", cycle, req.kind, req.trk);
    end
  end

  // results
  always @(posedge clk) begin
    if (rst_n && done_valid) begin
      int d;
      d = int'(done_page);
      check(job_live[d], $sformatf("result for page %0d without a job", d));
      job_live[d] = 1'b0;
      job_done[d] = 1'b1;
      job_done_cycle[d] = cycle;
      job_result[d] = done_result;
    end
  end

  // injected events of other operations
  function automatic smie_ctx_t other_ctx(smie_op_kind_e kind, logic [LINE_W-1:0] line,
                                          int src, int trk);
    smie_ctx_t ctx;
    ctx = '0;
    ctx.kind = kind;
    ctx.src = SRC_W'(src);
    ctx.trk = TRK_W'(trk);
    ctx.slot = SLOT_W'($urandom);
    ctx.line = line;
    return ctx;
  endfunction

  task automatic inject_grant(smie_op_kind_e kind, logic [LINE_W-1:0] line, int src = 0,
                              int trk = 0);
    timed_ctx_t entry;
    entry.due = 0;
    entry.ctx = other_ctx(kind, line, src, trk);
    ext_grants.push_back(entry);
  endtask

  task automatic inject_refuse(smie_op_kind_e kind, logic [LINE_W-1:0] line);
    timed_ctx_t entry;
    entry.due = 0;
    entry.ctx = other_ctx(kind, line, 1, 0);
    ext_refuse.push_back(entry);
  endtask

  task automatic inject_pwrite(logic [LINE_W-1:0] line, bit pass);
    timed_mac_t entry;
    entry.due = 0;
    entry.out = '0;
    entry.out.ctx = other_ctx(OP_PWRITE, line, 2, 3);
    entry.out.tag_equal = pass;
    entry.out.gen_ok = 1'b1;
    insert_mac(entry);
  endtask

  // jobs
  task automatic start_job(int d, int slot, logic [LINE_W-1:0] line, int limit,
                           int flips[$], int tag_flips = 0, bit dn_err = 0, int tag_every = 0);
    logic [63:0] good_tag;
    logic [63:0] tag_mask;
    int sorted[$];
    job_slot[d] = slot;
    job_line[d] = line;
    job_limit[d] = limit;
    job_good[d] = random_line();
    job_raw[d] = job_good[d];
    foreach (flips[k]) job_raw[d][flips[k]] = ~job_raw[d][flips[k]];
    good_tag = tag_of(slot, line, job_good[d]);
    tag_mask = '0;
    while (popcount64(tag_mask) < tag_flips) tag_mask[$urandom_range(63)] = 1'b1;
    job_stored[d] = good_tag ^ tag_mask;
    job_dn_err[d] = dn_err;
    job_refuse_raw[d] = 1'b0;
    job_tag_flips[d] = tag_flips;
    sorted = flips;
    sorted.sort();
    job_true_weight[d] = sorted.size();
    for (int k = 0; k < 3; k++) job_true_index[d][k] = (k < sorted.size()) ? sorted[k] : -1;
    job_tag_every[d] = tag_every;
    job_candidates[d] = 0;
    job_accepts[d] = 0;
    job_wb_reqs[d] = 0;
    job_raw_reqs[d] = 0;
    job_raw_cycle[d] = 0;
    job_wb_reads[d] = 0;
    job_done[d] = 1'b0;
    job_live[d] = 1'b1;
    model_weight[d] = 0;
    model_end[d] = 1'b0;
    for (int k = 0; k < 3; k++) model_index[d][k] = 0;
    @(posedge clk);
    cmd_valid <= 1'b1;
    cmd <= '{
        page: DOMAIN_W'(d),
        slot: SLOT_W'(slot),
        line: line,
        max_weight: MAX_WEIGHT_W'(limit)
    };
    job_cmd_cycle[d] = cycle;
    @(posedge clk);
    cmd_valid <= 1'b0;
  endtask

  task automatic wait_done(int d, int limit_cycles);
    int start = cycle;
    while (!job_done[d] && (cycle - start) < limit_cycles) @(posedge clk);
    check(job_done[d], $sformatf("job %0d has no result after %0d cycles", d, limit_cycles));
    // the write path reads a fixed line after the write-back's grant
    wait_cycles(40);
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // a bounded wait that ran out names itself, its bound and the cycle it began
  function automatic void check_wait(bit ended, string name, int bound, int start);
    check(ended, $sformatf(
          "%s: not over within its bound of %0d cycles from cycle %0d", name, bound, start));
  endfunction

  // one candidate a cycle, halved by one other job's turns, 2x margin, and 2,000 cycles to start
  task automatic wait_candidates(int d, int count);
    int start = cycle;
    int bound = 4 * count + 2000;
    while (job_candidates[d] < count && job_live[d] && (cycle - start) < bound) @(posedge clk);
    check_wait(job_candidates[d] >= count || !job_live[d], $sformatf(
               "wait for %0d candidates of job %0d", count, d), bound, start);
  endtask

  function automatic void expect_code(int d, smie_regs_correct_e code, string name,
                                      bit wrote_back = 0);
    check(job_result[d].code == code, $sformatf("%s: job %0d result %0d, expected %0d", name, d,
                                                job_result[d].code, code));
    if (code != CORRECT_FIXED && !wrote_back) begin
      check(job_wb_reqs[d] == 0, $sformatf("%s: job %0d wrote back", name, d));
    end
  endfunction

  function automatic void expect_fixed(int d, string name);
    int weight = job_true_weight[d];
    expect_code(d, CORRECT_FIXED, name);
    check(int'(job_result[d].data_weight) == weight, $sformatf(
          "%s: data weight %0d, expected %0d", name, job_result[d].data_weight, weight));
    check(job_result[d].flip_valid == 3'((1 << weight) - 1), $sformatf(
          "%s: flip valid %03b", name, job_result[d].flip_valid));
    for (int k = 0; k < weight; k++) begin
      check(int'(job_result[d].flip[k]) == job_true_index[d][k], $sformatf(
            "%s: flip %0d is %0d, expected %0d", name, k, job_result[d].flip[k],
            job_true_index[d][k]));
    end
    check(job_wb_reqs[d] == 1 && job_wb_reads[d] == 1, $sformatf(
          "%s: %0d write-backs and %0d reads", name, job_wb_reqs[d], job_wb_reads[d]));
    check(job_candidates[d] == candidates_of(job_limit[d]), $sformatf(
          "%s: %0d candidates, expected %0d", name, job_candidates[d],
          candidates_of(job_limit[d])));
    check(job_accepts[d] == 1, $sformatf("%s: %0d acceptances", name, job_accepts[d]));
  endfunction

  function automatic void expect_stale(int d, string name);
    expect_code(d, CORRECT_STALE, name);
    check(job_result[d].flip_valid == '0, $sformatf("%s: flips on a stale result", name));
  endfunction

  task automatic reset_dut();
    rst_n <= 1'b0;
    wait_cycles(3);
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      job_live[d] = 1'b0;
      job_done[d] = 1'b0;
    end
    ext_grants.delete();
    ext_refuse.delete();
    slot_hold    <= '0;
    slot_closing <= '0;
    rst_n <= 1'b1;
    wait_cycles(1);
  endtask

  function automatic logic [LINE_W-1:0] random_address();
    return {$urandom, 2'($urandom_range(3))};
  endfunction

  // tests
  `include "smie_search_tests.svh"

  string       test_name;
  int unsigned watchdog_cycles;

  // cycle watchdog, so that a hung job ends the run as a failure
  always @(posedge clk) begin
    if (cycle == watchdog_cycles) begin
      check(1'b0, $sformatf("watchdog, no end after %0d cycles", watchdog_cycles));
      $display("%0d passed, %0d failed", passed, failed);
      smie_search_exit(1);
    end
  end

  initial begin
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 4_000_000;
    for (int s = 0; s < NUM_SLOTS; s++) set_key(s);
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    trace = $test$plusargs("trace");
    reset_dut();
    run_tests(test_name);
    $display("%0d passed, %0d failed", passed, failed);
    smie_search_exit((failed == 0) ? 0 : 1);
  end

endmodule
