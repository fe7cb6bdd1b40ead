class smie_isolation_test extends smie_search_test;
  int owner_a      = 1;
  int owner_b      = 2;
  int reader_c     = 3;
  int traffic_dom  = 4;
  int reader_slot  = 2;
  int first_slot   = 10;
  int first_offset = 0;
  int last_offset  = 200;
  int step         = 20;
  int burst_delay  = 60;
  int burst_reads  = 32;
  int hold         = 20000;

  // how long a release may wait before the held read is let go
  int release_patience = 3000;

  function new(string name);
    super.new(name);
    max_cycles = 600000;
  endfunction

  function int traffic_slot(int port);
    return 56 + port;
  endfunction

  // sweep and backlog can be changed from the command line to look for other timings
  function void read_knobs();
    void'($value$plusargs("OFFSET_FIRST=%d", first_offset));
    void'($value$plusargs("OFFSET_LAST=%d", last_offset));
    void'($value$plusargs("OFFSET_STEP=%d", step));
    void'($value$plusargs("BURST_DELAY=%d", burst_delay));
    void'($value$plusargs("BURST_READS=%d", burst_reads));
    void'($value$plusargs("HOLD=%d", hold));
  endfunction

  task setup_traffic();
    for (int p = 0; p < 4; p++) begin
      env.setup_slot(traffic_slot(p), traffic_dom, 4, 64, 16);
      back_wide(traffic_slot(p));
    end
  endtask

  // every port offers its reads back to back, one ID each, to unrelated lines
  task burst_at(longint cycle, int reads);
    wait_cycle(cycle);
    for (int p = 0; p < 4; p++)
      for (int i = 0; i < reads; i++)
        void'(env.read(p, traffic_slot(p), wide_line(traffic_slot(p)), i));
  endtask

  // CMD written in a chosen cycle, then BUSY polled. The held read is let go once the release
  // has waited release_patience cycles, because a release may have to wait for it
  task release_at(int slot, longint cycle, output longint written, output longint done,
                  output bit waited);
    bit [31:0] value;
    longint start;
    waited = 1'b0;
    done = -1;
    wait_cycle(cycle - 2);
    env.apb.write(0, REG_CMD, 32'(CMD_SLOT_RELEASE));
    written = env.apb.done_cycle;
    start = env.ctl.cycle;
    forever begin
      env.apb.read(0, REG_CMD_STATUS, value);
      if ((value & CMD_STATUS_BUSY_MASK) == 0) break;
      if (!waited && env.ctl.cycle - start > longint'(release_patience)) begin
        waited = 1'b1;
        env.ddr.release_held();
      end
      if (env.ctl.cycle - start > 40000) begin
        env.error($sformatf("slot_release(%0d) still busy after 40000 cycles", slot));
        return;
      end
    end
    done = env.apb.done_cycle;
    if (int'(value & CMD_STATUS_CODE_MASK) != int'(STATUS_OK))
      env.error($sformatf("slot_release(%0d) status %0d", slot, value & CMD_STATUS_CODE_MASK));
    env.model.release_slot(slot);
  endtask

  // a full write whose line gets one data bit flipped as it lands, followed by the model
  task write_flipped(int port, int slot, smie_line_addr_t line, int bit_index);
    smie_ddr_flip flip = new();
    smie_ddr_flip flips[$];
    smie_mem_line_t l;
    smie_axi_item w;
    int lands = dn_lands(line);
    longint start;
    w = env.write(port, slot, line, 2);
    flip.data = w.data[0];
    flip.data_mask[bit_index] = 1'b1;
    if (env.ddr.land_flips.exists(line)) flips = env.ddr.land_flips[line];
    flips.push_back(flip);
    env.ddr.land_flips[line] = flips;
    wait_answer(w, "write of the new owner's line");
    expect_okay(w, "write of the new owner's line");
    start = env.ctl.cycle;
    while (dn_lands(line) == lands && env.ctl.cycle - start < 3000) env.cycles(1);
    if (dn_lands(line) == lands) env.error($sformatf("line %0h never reached the memory", line));
    l = env.model.peek(line);
    clean[line] = l;
    l.data[bit_index] = ~l.data[bit_index];
    env.model.mem[line] = l;
  endtask
endclass

class smie_search_wback_isolation_test extends smie_isolation_test;
  int failed_points;

  function new(string name);
    super.new(name);
  endfunction

  task run_point(int index, int offset);
    int slot = first_slot + index % 40;
    int flip_bit = (37 * index + 11) % 512;
    smie_line_addr_t line_a = region(slot, 0);
    smie_line_addr_t line_b = region(slot, 1);
    string label = $sformatf("offset %0d", offset);
    int errors_before = env.total_errors();
    smie_axi_item parked;
    longint raw_r, written, done;
    bit waited;
    bit [31:0] a_released, a_after, b_result;
    bit [31:0] flips[3];

    // slot S of domain A with its two lines
    env.bind_slot(slot, owner_a);
    env.load_key(slot, random_key(), random_key());
    void'(env.write(0, slot, line_a, 1));
    void'(env.write(3, slot, line_b, 1));
    env.wait_idle();
    env.apb.write(0, REG_ARG_SLOT, 32'(slot));

    // A's job of weight 0 on an intact line, and a read of the line parked behind its raw read
    env.ddr.hold_read(line_a, hold, 1);
    start_job(owner_a, slot, line_a, 0);
    if (expected[owner_a].code != int'(CORRECT_FIXED))
      env.error($sformatf("%s: model predicts %s for A", label, expected[owner_a].show()));
    wait_raw_read(owner_a, label);
    parked = env.read(1, reader_slot, line_a, 7);
    wait_raw_data(owner_a, label);
    raw_r = env.ddr.r_hs_cycle[line_a].cycles[resp_before[owner_a]];
    fork
      burst_at(raw_r + longint'(burst_delay), burst_reads);
    join_none

    // the release ends A's job, whose write-back may never be written
    release_at(slot, raw_r + longint'(offset), written, done, waited);
    expect_code(owner_a, int'(CORRECT_STALE));
    env.apb.read(owner_a, REG_CORRECT_RESULT, a_released);

    // B takes the slot over and corrects a line of its own
    env.bind_slot(slot, owner_b);
    env.load_key(slot, random_key(), random_key());
    write_flipped(2, slot, line_b, flip_bit);
    start_job(owner_b, slot, line_b, 1, '{flip_bit});
    if (expected[owner_b].code != int'(CORRECT_FIXED))
      env.error($sformatf("%s: model predicts %s for B", label, expected[owner_b].show()));
    wait_job(owner_b);
    env.apb.read(owner_b, REG_CORRECT_RESULT, b_result);
    read_page(owner_a, a_after, flips);
    if ((a_after != 32'(CORRECT_RUNNING) && a_after != 32'(CORRECT_STALE)) || any_set(flips))
      env.error($sformatf("%s: page A reads %h %h %h %h while B's job ends", label, a_after,
                          flips[0], flips[1], flips[2]));
    check_job(owner_b, {label, ", job of B"});
    expect_page(reader_c, {label, ", page of C"});
    expect_page(traffic_dom, {label, ", page of the traffic domain"});

    // A's job ends once the held read is answered, without a write of its line
    env.ddr.release_held();
    wait_job(owner_a);
    check_job(owner_a, {label, ", job of A"}, 2, 0);
    expect_page(owner_b, {label, ", page of B after A's job ended"});
    wait_answer(parked, "read parked behind the raw read");

    // a failed job of B leaves its line as written, and the model follows it
    if ((b_result & CORRECT_RESULT_CODE_MASK) == 32'(CORRECT_FIXED)) begin
      read_back('{line_b});
    end else begin
      env.model.mem[line_b] = env.ddr.peek(line_b);
      finish();
    end
    env.release_slot(slot, 0);
    env.sb.unfuzz_slot(slot);

    $display(
        "top_search_wback_isolation: %s: release CMD at raw R +%0d, done +%0d%s, A then %0d, B %0d",
        label, written - raw_r, done - raw_r, waited ? string'(" after the held read") : string'(""),
        a_released & CORRECT_RESULT_CODE_MASK, b_result & CORRECT_RESULT_CODE_MASK);
    if (env.total_errors() != errors_before) failed_points++;
  endtask

  task run_search();
    int points = 0;
    read_knobs();
    env.setup_slot(reader_slot, reader_c);
    setup_traffic();
    page_result[reader_c] = 32'(CORRECT_IDLE);
    page_result[traffic_dom] = 32'(CORRECT_IDLE);
    for (int offset = first_offset; offset <= last_offset; offset += step) begin
      run_point(points, offset);
      points++;
    end
    $display("top_search_wback_isolation: %0d of %0d sweep points failed", failed_points, points);
  endtask
endclass

class smie_search_release_wait_test extends smie_isolation_test;
  // the raw read of a job whose domain has no earlier job that ended before its raw read was
  // answered waits for no earlier job, so it reaches the memory within this bound
  int raw_read_bound = 400;

  int slot_first  = 20;
  int slot_second = 21;
  int writer_slot = 22;

  function new(string name);
    super.new(name);
    max_cycles = 200000;
  endfunction

  // first downstream read of a line that starts in or after a cycle
  function longint read_start(smie_line_addr_t line, longint from);
    foreach (env.ddr.rd_trace[i])
      if (env.ddr.rd_trace[i].line == line && env.ddr.rd_trace[i].start_cycle >= from)
        return env.ddr.rd_trace[i].start_cycle;
    return -1;
  endfunction

  task run_search();
    smie_line_addr_t held_line, next_line;
    smie_axi_item writes[$];
    bit [31:0] value;
    longint start, raw_ar;
    bit release_done = 1'b0;
    env.ddr.trace = 1'b1;
    env.setup_slot(slot_first, owner_a);
    env.setup_slot(slot_second, owner_a);
    env.setup_slot(writer_slot, reader_c);
    setup_traffic();
    held_line = damaged(slot_first, 0, '{140}, '{});
    next_line = damaged(slot_second, 0, '{260}, '{});

    // the first job's raw read is held in memory
    env.ddr.hold_read(held_line, hold);
    start_job(owner_a, slot_first, held_line, 1, '{140});
    wait_raw_read(owner_a, "first job");
    env.cycles(20);

    // the release ends the first job at once, and waits for its raw read to be answered
    fork
      begin
        env.release_slot(slot_first, 0);
        release_done = 1'b1;
      end
    join_none
    start = env.ctl.cycle;
    do env.apb.read(owner_a, REG_CORRECT_RESULT, value);
    while (value == 32'(CORRECT_RUNNING) && env.ctl.cycle - start < 200);
    if (value != 32'(CORRECT_STALE))
      env.error($sformatf("first job reads %h 200 cycles after the release, expected STALE", value));
    if (release_done) env.error("the release completed while the raw read of its slot was held");

    // C writes the held line and the other ports keep busy while A starts again
    for (int i = 0; i < 8; i++) writes.push_back(env.write(3, writer_slot, held_line, i, 6));
    for (int p = 0; p < 3; p++)
      for (int i = 0; i < 24; i++)
        void'(env.read(p, traffic_slot(p), wide_line(traffic_slot(p)), i % 8, $urandom_range(4)));
    start_job(owner_a, slot_second, next_line, 1, '{260});
    start = job_start[owner_a];
    while (dn_reads(next_line) == reads_before[owner_a] &&
           env.ctl.cycle - start < longint'(raw_read_bound) + 2000)
      env.cycles(1);
    raw_ar = read_start(next_line, start);
    if (raw_ar < 0 || raw_ar - start > longint'(raw_read_bound))
      env.error($sformatf("the second job's raw read is not at the memory %0d cycles after its CMD",
                          raw_read_bound));

    // the held read is let go, the release completes and the second job is checked
    env.ddr.release_held();
    wait_job(owner_a);
    raw_ar = read_start(next_line, start);
    $display(
        "top_search_release_wait: second raw read at the memory %0d cycles after its CMD, the held read answered after %0d",
        raw_ar - start, env.ddr.r_hs_cycle[held_line].cycles[0] - start);
    check_job(owner_a, "second job");
    start = env.ctl.cycle;
    while (!release_done && env.ctl.cycle - start < 20000) env.cycles(1);
    if (!release_done) env.error("the release did not complete after the raw read was answered");
    foreach (writes[i]) wait_answer(writes[i], "write of the held line");
    env.sb.unfuzz_slot(slot_first);
    read_back('{next_line});
  endtask
endclass

class smie_release_maint_pending_test extends smie_maint_test;
  typedef enum int {
    PENDING_INIT,
    PENDING_SCRUB,
    PENDING_RAW
  } pending_e;

  int owner_a      = 1;
  int owner_b      = 2;
  int filler_dom   = 5;
  int traffic_dom  = 4;
  int filler_slot  = 29;
  int first_slot   = 30;
  int range_lines  = 64;
  int scrub_lines  = 16;
  int first_offset = 60;
  int last_offset  = 240;
  int step         = 20;
  int burst_reads  = 160;
  int burst_writes = 64;
  int latency      = 10;
  int failed_points;
  int points;

  function new(string name);
    super.new(name);
    max_cycles = 800000;
  endfunction

  function int traffic_slot(int port);
    return 56 + port;
  endfunction

  function void read_knobs();
    void'($value$plusargs("OFFSET_FIRST=%d", first_offset));
    void'($value$plusargs("OFFSET_LAST=%d", last_offset));
    void'($value$plusargs("OFFSET_STEP=%d", step));
    void'($value$plusargs("BURST_READS=%d", burst_reads));
    void'($value$plusargs("BURST_WRITES=%d", burst_writes));
    void'($value$plusargs("LATENCY=%d", latency));
  endfunction

  // every port offers reads on all IDs and full writes to lines of its traffic slot
  function void burst();
    for (int p = 0; p < 4; p++) begin
      for (int i = 0; i < burst_reads; i++)
        void'(env.read(p, traffic_slot(p), wide_line(traffic_slot(p)), i % 32));
      for (int i = 0; i < burst_writes; i++)
        void'(env.write(p, traffic_slot(p), wide_line(traffic_slot(p)), i % 16));
    end
  endfunction

  // a command whose arguments are already in place, started by its CMD write alone
  task command_only(int page, int opcode, string what, output longint done);
    int status;
    longint written;
    run_command(page, opcode, status, written, done);
    if (status != int'(STATUS_OK)) env.error($sformatf("%s status %0d", what, status));
  endtask

  task run_point(pending_e kind, int offset);
    int slot = first_slot + points % 20;
    string label = $sformatf("%s, offset %0d", kind.name(), offset);
    int errors_before = env.total_errors();
    smie_line_addr_t base = region(slot, 0);
    smie_blk_t a1 = random_key(), a2 = random_key(), b1 = random_key(), b2 = random_key();
    longint burst_start, done, released, bound, loaded, init_written;
    int init_status_seen = -1;
    int late = 0, old_key = 0, new_key = 0, kept = 0;
    int lines = kind == PENDING_SCRUB ? scrub_lines : kind == PENDING_RAW ? 1 : range_lines;
    bit [31:0] value;
    smie_axi_item items[$];

    // slot S of A. Init lines go to lines filled under another slot's key, the scrub region and
    // the line to correct hold lines of S, with one flipped data bit in the latter
    env.bind_slot(slot, owner_a);
    env.load_key(slot, a1, a2);
    for (int i = 0; i < lines; i++)
      env.preload(kind == PENDING_INIT ? filler_slot : slot, base + 34'(i), smie_rand512());
    if (kind == PENDING_RAW) env.flip(base, '{77}, '{});
    if (kind == PENDING_SCRUB) begin
      scrub_region(owner_a, slot, base, lines, done);
      scrub_enable(1'b1, 8);
    end

    // the host's bind and B's key load are staged, so that each takes one CMD write
    env.apb.write(0, REG_ARG_SLOT, 32'(slot));
    env.apb.write(0, REG_ARG_DOMAIN, 32'(owner_b));
    env.apb.write(0, REG_ARG_WEIGHT, 32'd4);
    env.apb.write(0, REG_ARG_MAX_RD, 32'd24);
    env.apb.write(0, REG_ARG_MAX_WR, 32'd12);
    for (int w = 0; w < 4; w++) begin
      env.apb.write(owner_b, REG_KEY1_0 + 12'(4 * w), b1[32*w+:32]);
      env.apb.write(owner_b, REG_KEY2_0 + 12'(4 * w), b2[32*w+:32]);
    end
    env.apb.write(owner_b, REG_ARG_SLOT, 32'(slot));
    if (kind == PENDING_INIT)
      env.apb.set_range_args(owner_a, slot, {base, 6'b0}, 32'(range_lines));
    if (kind == PENDING_RAW) begin
      env.apb.write(owner_a, REG_ARG_SLOT, 32'(slot));
      env.apb.write(owner_a, REG_ARG_BASE_LO, 32'({base, 6'b0}));
      env.apb.write(owner_a, REG_ARG_BASE_HI, 32'(base >> 26));
      env.apb.write(owner_a, REG_ARG_MAX_WEIGHT, 32'd1);
    end

    // A's request of S queues behind a backlog of port arrivals
    env.ddr.read_latency = latency;
    env.ddr.write_latency = latency;
    burst_start = env.ctl.cycle;
    burst();
    env.cycles(8);
    if (kind == PENDING_INIT) begin
      env.apb.write(owner_a, REG_CMD, 32'(CMD_INIT_RANGE));
      init_written = env.apb.done_cycle;
    end
    if (kind == PENDING_RAW) begin
      command_only(owner_a, int'(CMD_CORRECT), "correct", done);
    end

    // release, bind to B and B's key load, each as soon as the last one completes
    wait_cycle(burst_start + longint'(offset) - 2);
    command_only(0, int'(CMD_SLOT_RELEASE), "slot_release", released);
    env.model.release_slot(slot);
    command_only(0, int'(CMD_SLOT_BIND), "slot_bind", bound);
    env.model.bind_slot(slot, owner_b, 4, 24, 12);
    command_only(owner_b, int'(CMD_KEY_LOAD), "key_load", loaded);
    env.model.load_key(slot, b1, b2);
    if (kind == PENDING_INIT) begin
      do env.apb.read(owner_a, REG_CMD_STATUS, value);
      while ((value & CMD_STATUS_BUSY_MASK) != 0 && env.ctl.cycle - init_written < 100000);
      init_status_seen = int'(value & CMD_STATUS_CODE_MASK);
      if (init_status_seen != int'(STATUS_NOT_BOUND) && init_status_seen != int'(STATUS_OK))
        env.error($sformatf("%s: init_range status %0d", label, init_status_seen));
    end
    if (kind == PENDING_SCRUB) scrub_enable(1'b0);
    env.wait_idle();
    env.cycles(200);
    env.ddr.read_latency = 40;
    env.ddr.write_latency = 40;

    // nothing of A's jobs reaches the memory after the release completed
    foreach (env.ddr.wr_trace[i])
      if (env.ddr.wr_trace[i].start_cycle > released && in_range(env.ddr.wr_trace[i].line, base, lines))
        late++;
    foreach (env.ddr.rd_trace[i])
      if (env.ddr.rd_trace[i].start_cycle > released && in_range(env.ddr.rd_trace[i].line, base, lines))
        late++;
    if (late != 0)
      env.error($sformatf("%s: %0d accesses of A's lines after the release completed", label, late));

    // each line holds what it held or a zero line under A's key, never a zero line under B's
    for (int i = 0; i < lines; i++) begin
      smie_line_addr_t line = base + 34'(i);
      smie_mem_line_t seen = env.ddr.peek(line);
      if (seen == env.model.peek(line)) begin
        kept++;
      end else if (seen.data == '0 && seen.tag == tag_under(a1, a2, line, '0)) begin
        old_key++;
      end else if (seen.data == '0 && seen.tag == tag_under(b1, b2, line, '0)) begin
        new_key++;
      end else begin
        env.error($sformatf("%s: line %0h holds %h/%h", label, line, seen.data[63:0], seen.tag));
      end
      env.model.mem[line] = seen;
    end
    if (new_key != 0)
      env.error($sformatf("%s: %0d lines hold a zero line under B's key", label, new_key));

    // B's page holds nothing of A's jobs
    if (kind == PENDING_RAW) begin
      env.apb.read(owner_a, REG_CORRECT_RESULT, value);
      if (value != 32'(CORRECT_STALE))
        env.error($sformatf("%s: A's job reads %h, expected STALE", label, value));
    end
    if (env.has_search) begin
      env.apb.read(owner_b, REG_CORRECT_RESULT, value);
      if (value != 32'(CORRECT_IDLE))
        env.error($sformatf("%s: B's page reads CORRECT_RESULT %h", label, value));
    end
    env.drain_faults();

    // every line read under B's key fails
    for (int i = 0; i < lines; i++) items.push_back(env.read(i % 4, slot, base + 34'(i), i % 8));
    env.wait_idle();
    foreach (items[i])
      if (items[i].resp == 2'b00)
        env.error($sformatf("%s: line %0h reads OKAY under B's key, data %h", label,
                            items[i].line(), items[i].rdata[63:0]));
    finish();
    env.release_slot(slot, 0);
    env.sb.unfuzz_slot(slot);
    $display(
        "top_release_maint_pending: %s: release done +%0d, bind +%0d, key +%0d, lines kept %0d, zero under A's key %0d, under B's key %0d",
        label, released - burst_start, bound - burst_start, loaded - burst_start, kept, old_key,
        new_key);
    if (env.total_errors() != errors_before) failed_points++;
    points++;
  endtask

  task run();
    pending_e kinds[$] = '{PENDING_INIT};
    read_knobs();
    if (env.has_scrub) kinds.push_back(PENDING_SCRUB);
    if (env.has_search) kinds.push_back(PENDING_RAW);
    env.ddr.trace = 1'b1;
    env.setup_slot(filler_slot, filler_dom);
    for (int p = 0; p < 4; p++) begin
      env.setup_slot(traffic_slot(p), traffic_dom, 4, 64, 16);
      back_wide(traffic_slot(p));
    end
    foreach (kinds[k])
      for (int offset = first_offset; offset <= last_offset; offset += step)
        run_point(kinds[k], offset);
    $display("top_release_maint_pending: %0d of %0d sweep points failed", failed_points, points);
  endtask
endclass

// requests of the old owner queued at a release, with the new owner's bind and key load right
// after it
class smie_release_rebind_now_test extends smie_maint_test;
  int old_owner   = 3;
  int new_owner   = 5;
  int slot        = 12;
  int read_lines  = 16;
  int write_lines = 8;
  int delays[$]   = '{10, 40, 120, 300};

  function new(string name);
    super.new(name);
    max_cycles = 400000;
  endfunction

  task command_only(int page, int opcode, string what, output longint done);
    int status;
    longint written;
    run_command(page, opcode, status, written, done);
    if (status != int'(STATUS_OK)) env.error($sformatf("%s status %0d", what, status));
  endtask

  task run_round(int round, int delay);
    string label = $sformatf("round %0d, release %0d cycles after the requests", round, delay);
    smie_blk_t old_k1 = random_key(), old_k2 = random_key();
    smie_blk_t new_k1 = random_key(), new_k2 = random_key();
    smie_line_addr_t reads[$], writes[$];
    smie_mem_line_t old_lines[smie_line_addr_t];
    smie_axi_item old_writes[$], new_writes[$];
    int open_requests;
    int late = 0;
    longint released, bound, loaded;

    // the old owner with a weight of 1 and caps of 1, so that its requests queue
    env.bind_slot(slot, old_owner, 1, 1, 1);
    env.load_key(slot, old_k1, old_k2);
    for (int i = 0; i < read_lines; i++) begin
      reads.push_back(region(slot, 64 * round + i));
      env.preload(slot, reads[i], smie_rand512());
    end
    for (int i = 0; i < write_lines; i++) begin
      writes.push_back(region(slot, 64 * round + 32 + i));
      env.preload(slot, writes[i], smie_rand512());
      old_lines[writes[i]] = env.model.peek(writes[i]);
    end

    // the host's bind and the new owner's key load staged, so that each takes one CMD write
    env.apb.write(0, REG_ARG_SLOT, 32'(slot));
    env.apb.write(0, REG_ARG_DOMAIN, 32'(new_owner));
    env.apb.write(0, REG_ARG_WEIGHT, 32'd4);
    env.apb.write(0, REG_ARG_MAX_RD, 32'd24);
    env.apb.write(0, REG_ARG_MAX_WR, 32'd12);
    for (int w = 0; w < 4; w++) begin
      env.apb.write(new_owner, REG_KEY1_0 + 12'(4 * w), new_k1[32*w+:32]);
      env.apb.write(new_owner, REG_KEY2_0 + 12'(4 * w), new_k2[32*w+:32]);
    end
    env.apb.write(new_owner, REG_ARG_SLOT, 32'(slot));

    env.ddr.read_latency = 100;
    env.ddr.write_latency = 60;
    for (int i = 0; i < read_lines; i++) begin
      void'(env.read(i % 2, slot, reads[i], i % 3));
      if (i < write_lines) old_writes.push_back(env.write(2 + i % 2, slot, writes[i], i % 3));
    end
    env.cycles(delay);
    open_requests = env.sb.open_for_slot(slot);
    if (open_requests < 8)
      env.error($sformatf("%s: %0d requests open at the release", label, open_requests));

    // release, bind and key load, each as soon as the last one completes
    env.sb.fuzz_slot(slot);
    command_only(0, int'(CMD_SLOT_RELEASE), "slot_release", released);
    env.model.release_slot(slot);
    command_only(0, int'(CMD_SLOT_BIND), "slot_bind", bound);
    env.model.bind_slot(slot, new_owner, 4, 24, 12);
    command_only(new_owner, int'(CMD_KEY_LOAD), "key_load", loaded);
    env.model.load_key(slot, new_k1, new_k2);

    // the new owner writes the lines the old owner reads
    for (int i = 0; i < read_lines; i++)
      new_writes.push_back(env.write(i % 4, slot, reads[i], 8 + i % 4));
    env.wait_idle();
    env.sb.unfuzz_slot(slot);

    // the old owner's lines are not touched after the release completed
    foreach (env.ddr.rd_trace[i])
      if (env.ddr.rd_trace[i].start_cycle > released)
        foreach (reads[k]) if (env.ddr.rd_trace[i].line == reads[k]) late++;
    foreach (env.ddr.wr_trace[i])
      if (env.ddr.wr_trace[i].start_cycle > released)
        foreach (writes[k]) if (env.ddr.wr_trace[i].line == writes[k]) late++;
    if (late != 0)
      env.error($sformatf("%s: %0d accesses of the old owner's lines after the release", label,
                          late));

    // a written line holds the old owner's data under the old owner's key, or what it held
    foreach (writes[i]) begin
      smie_mem_line_t seen = env.ddr.peek(writes[i]);
      if (seen != old_lines[writes[i]] && !(seen.data == old_writes[i].data[0] &&
                                         seen.tag == tag_under(old_k1, old_k2, writes[i], seen.data)))
        env.error($sformatf("%s: line %0h holds %h/%h, neither its old line nor the old owner's write",
                            label, writes[i], seen.data[63:0], seen.tag));
      if (seen.tag == tag_under(new_k1, new_k2, writes[i], seen.data))
        env.error($sformatf("%s: line %0h is tagged under the new owner's key", label, writes[i]));
    end
    foreach (new_writes[i]) expect_okay(new_writes[i], $sformatf("%s: new owner's write %0d", label, i));

    // the new owner reads its own lines back
    for (int i = 0; i < read_lines; i++) void'(env.read(i % 4, slot, reads[i], 12 + i % 4));
    finish();
    $display("top_release_rebind_now: %s: %0d requests open, bind done +%0d and key load +%0d cycles after the release, %0d refusals so far",
             label, open_requests, bound - released, loaded - released, env.sb.refusals);
    env.release_slot(slot, 0);
    env.sb.unfuzz_slot(slot);
  endtask

  task run();
    env.ddr.trace = 1'b1;
    foreach (delays[i]) run_round(i, delays[i]);
    if (env.sb.refusals == 0) env.error("no queued request of the released slot was refused");
  endtask
endclass
