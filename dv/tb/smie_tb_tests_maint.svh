class smie_maint_test extends smie_order_test;
  smie_line_addr_t top_line              = '1;
  int              commands_written;
  longint          release_done;

  // regions ever set, newest last, to tell which reads are scrub reads
  smie_line_addr_t known_base       [$];
  longint          known_lines      [$];
  int              known_slot       [$];

  function new(string name);
    super.new(name);
  endfunction

  // write CMD, then poll until BUSY clears, keeping the cycle of the write and of the read
  // that saw BUSY clear
  task run_command(int page, int opcode, output int status, output longint written,
                   output longint done, input longint limit = 100000);
    bit [31:0] value;
    longint start;
    status = -1;
    done   = -1;
    env.apb.write(page, REG_CMD, 32'(opcode));
    written = env.apb.done_cycle;
    commands_written++;
    start = env.ctl.cycle;
    forever begin
      env.apb.read(page, REG_CMD_STATUS, value);
      if (env.apb.aborted) return;
      if ((value & CMD_STATUS_BUSY_MASK) == 0) begin
        status = int'(value & CMD_STATUS_CODE_MASK);
        done   = env.apb.done_cycle;
        return;
      end
      if ((value & CMD_STATUS_CODE_MASK) != 32'(STATUS_BUSY))
        env.error($sformatf(
                  "page %0d: CMD_STATUS %h, CODE is not BUSY while BUSY is set", page, value));
      if (env.ctl.cycle - start > limit) begin
        env.error($sformatf(
                  "command %0d on page %0d still busy after %0d cycles", opcode, page, limit));
        return;
      end
    end
  endtask

  function bit owns(int page, int slot);
    return env.model.slots[slot].bound && env.model.slots[slot].domain == page;
  endfunction

  function bit past_top(smie_line_addr_t base, longint lines);
    return longint'(base) + lines > (longint'(1) << 34);
  endfunction

  function int init_status(int page, int slot, smie_line_addr_t base, longint lines);
    if (!owns(page, slot)) return int'(STATUS_NOT_OWNER);
    if (lines == 0 || past_top(base, lines) || !env.model.slots[slot].key_valid)
      return int'(STATUS_BAD_ARG);
    return int'(STATUS_OK);
  endfunction

  function int scrub_status(int page, int slot, smie_line_addr_t base, longint lines);
    if (!env.has_scrub) return int'(STATUS_UNSUPPORTED);
    if (!owns(page, slot)) return int'(STATUS_NOT_OWNER);
    if (past_top(base, lines)) return int'(STATUS_BAD_ARG);
    return int'(STATUS_OK);
  endfunction

  // init_range with the status the model predicts, and the init lines in the model on OK
  task init_range(int page, int slot, smie_line_addr_t base, longint lines, output longint written,
                  output longint done, input bit apply = 1'b1, input longint limit = 100000);
    int status;
    int expected = init_status(page, slot, base, lines);
    env.apb.set_range_args(page, slot, {base, 6'b0}, 32'(lines));
    run_command(page, int'(CMD_INIT_RANGE), status, written, done, limit);
    if (status != expected)
      env.error($sformatf(
                "init_range(slot %0d, line %0h, %0d lines) on page %0d status %0d, expected %0d",
                slot,
                base,
                lines,
                page,
                status,
                expected
                ));
    if (apply && expected == int'(STATUS_OK) && status == int'(STATUS_OK))
      for (longint i = 0; i < lines; i++) env.model.init_line(slot, base + 34'(i));
  endtask

  task scrub_region(int page, int slot, smie_line_addr_t base, longint lines, output longint done);
    int status;
    longint written;
    int expected = scrub_status(page, slot, base, lines);
    env.apb.set_range_args(page, slot, {base, 6'b0}, 32'(lines));
    run_command(page, int'(CMD_SCRUB_REGION), status, written, done);
    if (status != expected)
      env.error($sformatf(
                "scrub_region(slot %0d, line %0h, %0d lines) on page %0d status %0d, expected %0d",
                slot,
                base,
                lines,
                page,
                status,
                expected
                ));
    if (status == int'(STATUS_OK) && lines != 0) begin
      known_base.push_back(base);
      known_lines.push_back(lines);
      known_slot.push_back(slot);
    end
  endtask

  function bit in_range(smie_line_addr_t line, smie_line_addr_t base, longint lines);
    return line >= base && longint'(line - base) < lines;
  endfunction

  function int region_of(smie_line_addr_t line);
    for (int i = known_base.size() - 1; i >= 0; i--)
    if (in_range(line, known_base[i], known_lines[i])) return i;
    return -1;
  endfunction

  // a zero line carrying a tag, as upstream data is random and a write not yet landed has none
  function bit is_init(smie_ddr_op op);
    return op.data == '0 && op.tag != '0;
  endfunction

  // the init writes of a range issued from a cycle on, in the order of their AW
  function void init_writes(smie_line_addr_t base, longint lines, longint from,
                            ref smie_ddr_op found[$]);
    foreach (env.ddr.wr_trace[i]) begin
      smie_ddr_op op = env.ddr.wr_trace[i];
      if (op.start_cycle >= from && in_range(op.line, base, lines) && is_init(op))
        found.push_back(op);
    end
  endfunction

  // one zero line per line, all in memory before BUSY cleared. The lines reach memory in
  // ascending order unless same-line traffic holds some of them back, so a raced job is checked
  // as a set
  function void check_job(string what, smie_line_addr_t base, longint lines, longint written,
                          longint done, bit ordered = 1'b1);
    smie_ddr_op ops[$];
    init_writes(base, lines, written, ops);
    if (longint'(ops.size()) != lines) begin
      env.error($sformatf("%s: %0d init lines written for %0d lines", what, ops.size(), lines));
      return;
    end
    if (!ordered) ops.sort(op) with (op.line);
    foreach (ops[i]) begin
      if (ops[i].line != base + 34'(i)) begin
        env.error($sformatf(
                  "%s: init line %0d written to line %0h, expected %0h",
                  what,
                  i,
                  ops[i].line,
                  base + 34'(i)
                  ));
        return;
      end
      if (ops[i].done_cycle < 0 || ops[i].done_cycle >= done) begin
        env.error($sformatf(
                  "%s: BUSY cleared at %0d before line %0h reached memory (B at %0d)",
                  what,
                  done,
                  ops[i].line,
                  ops[i].done_cycle
                  ));
        return;
      end
    end
  endfunction

  // every line of the range reads as OKAY zero
  task read_zero(int slot, smie_line_addr_t base, longint lines, string what);
    smie_axi_item items[$];
    for (longint i = 0; i < lines; i++)
      items.push_back(env.read(int'(i % 4), slot, base + 34'(i), int'(i % 5)));
    env.wait_idle();
    foreach (items[i])
      if (!items[i].resp_done || items[i].resp != 2'b00 || items[i].poison || items[i].rdata != '0)
        env.error($sformatf(
                  "%s: line %0h read resp %0d poison %0d data %h, expected OKAY zero",
                  what,
                  items[i].line(),
                  items[i].resp,
                  items[i].poison,
                  items[i].rdata[63:0]
                  ));
  endtask

  function int writes_to(smie_line_addr_t base, longint lines, longint from);
    int count = 0;
    foreach (env.ddr.wr_trace[i])
    if (env.ddr.wr_trace[i].start_cycle >= from && in_range(env.ddr.wr_trace[i].line, base, lines))
      count++;
    return count;
  endfunction

  task scrub_enable(bit enable, int interval = 0);
    if (interval != 0) env.apb.write(0, REG_SCRUB_INTERVAL, 32'(interval));
    env.apb.write(0, REG_SCRUB_CTRL, 32'(enable));
  endtask

  // scrub reads are the downstream reads of region lines, as no upstream read meets them here
  function void scrub_reads(longint from, longint upto, ref smie_ddr_op found[$]);
    foreach (env.ddr.rd_trace[i]) begin
      smie_ddr_op op = env.ddr.rd_trace[i];
      if (op.start_cycle >= from && op.start_cycle <= upto && region_of(op.line) >= 0)
        found.push_back(op);
    end
  endfunction

  task wait_scrub_reads(int count, longint from, string what, longint limit = 20000);
    smie_ddr_op ops[$];
    longint start = env.ctl.cycle;
    do begin
      env.cycles(10);
      ops.delete();
      scrub_reads(from, env.ctl.cycle, ops);
    end while (ops.size() < count && env.ctl.cycle - start < limit);
    if (ops.size() < count)
      env.error($sformatf(
                "%s: %0d scrub reads in %0d cycles, expected %0d", what, ops.size(), limit, count));
  endtask

  // the scrubber is stopped and its reads in flight return
  task scrub_stop(output longint stopped);
    scrub_enable(1'b0);
    stopped = env.apb.done_cycle;
    env.cycles(40);
    wait_reads_back("reads in flight after the scrubber stopped");
    env.cycles(40);
  endtask

  // at most 128 reads in flight, answered one a cycle after the memory latency, 4x margin
  task wait_reads_back(string what);
    longint start = env.ctl.cycle;
    longint bound = 4 * (env.ddr.read_latency + env.ddr.jitter + 128);
    while (env.ddr.rd_inflight != 0 && env.ctl.cycle - start < bound) env.cycles(1);
    if (env.ddr.rd_inflight != 0) wait_failed(what, bound, start);
  endtask

  // each traced scrub read is checked against the line the memory returned
  function int file_scrub_faults(longint from, longint upto);
    smie_ddr_op ops[$];
    int filed = 0;
    scrub_reads(from, upto, ops);
    foreach (ops[i]) begin
      smie_mem_line_t seen;
      seen.data = ops[i].data;
      seen.tag  = ops[i].tag;
      if (env.model.scrub(
              known_slot[region_of(ops[i].line)], ops[i].line, seen, ops[i].error
          ) != null)
        filed++;
    end
    return filed;
  endfunction

  // a read of the slot held by its master keeps a release of the slot in progress
  task start_held_release(int port, int slot, smie_line_addr_t line, output smie_axi_item held);
    longint start = env.ctl.cycle;
    env.agents[port].rready_pct = 0;
    held = env.read(port, slot, line, 9);
    while (env.up_vif[port].rvalid !== 1'b1 && env.ctl.cycle - start < 2000) env.cycles(1);
    if (env.up_vif[port].rvalid !== 1'b1) env.error("the held read is never offered");
    release_done = -1;
    fork
      begin
        env.release_slot(slot, 0);
        release_done = env.ctl.cycle;
      end
    join_none
    env.cycles(50);
    if (release_done >= 0) env.error("the release completed while a read of its slot was held");
  endtask

  task end_held_release(int port, int slot);
    longint start = env.ctl.cycle;
    env.agents[port].rready_pct = 100;
    while (release_done < 0 && env.ctl.cycle - start < 5000) env.cycles(1);
    if (release_done < 0) env.error("the release did not complete after the read was taken");
    env.sb.unfuzz_slot(slot);
  endtask

  task check_queues_empty(int owner);
    bit [31:0] value;
    for (int d = 0; d < 8; d++) begin
      if (d == owner) continue;
      env.apb.read(d, REG_FAULT_STATUS, value);
      if (value != 0) env.error($sformatf("domain %0d fault status %h, expected empty", d, value));
    end
  endtask
endclass

class smie_init_range_test extends smie_maint_test;
  function new(string name);
    super.new(name);
  endfunction

  task run();
    longint written, done, refused_from;
    smie_line_addr_t base = region(1, 0);
    env.ddr.trace = 1'b1;
    env.setup_slot(1, 1);
    env.setup_slot(2, 0);
    env.setup_slot(6, 2);
    env.bind_slot(3, 1);

    // intact, corrupted, foreign and never written lines
    make_pool(1, 48);
    env.flip(pools[1][3], '{17}, '{});
    env.flip(pools[1][10], '{0, 511}, '{});
    env.flip(pools[1][20], '{}, '{63});
    env.flip(pools[1][30], '{256}, '{1, 2});
    env.preload(6, pools[1][40], smie_rand512());
    init_range(1, 1, base, 64, written, done);
    check_job("64 lines", base, 64, written, done);
    $display("top_init_range: 64 lines written in %0d cycles", done - written);
    read_zero(1, base, 64, "64 lines");

    // a partial write verifies the zero line and merges into it
    void'(env.write(0, 1, base + 5, 1, 0, random_strobe()));
    void'(env.read(1, 1, base + 5, 1, 30));
    env.wait_idle();

    // a downstream write error leaves the line as it was and files DN_WRITE
    env.preload(1, region(1, 120), smie_rand512());
    env.preload(1, region(1, 121), smie_rand512());
    env.ddr.wr_error_lines[region(1, 121)] = 1;
    begin
      smie_mem_line_t kept = env.model.peek(region(1, 121));
      smie_fault_rec  r;
      init_range(1, 1, region(1, 120), 2, written, done);
      check_job("write error", region(1, 120), 2, written, done);
      env.model.mem[region(1, 121)] = kept;
      r = env.model.file_fault(1, region(1, 121), 0, KIND_DN_WRITE);
    end
    void'(env.read(2, 1, region(1, 120), 2));
    void'(env.read(3, 1, region(1, 121), 2));
    env.wait_idle();

    // the host page owns the slots of domain 0
    init_range(0, 2, region(2, 0), 8, written, done);
    check_job("host page", region(2, 0), 8, written, done);
    read_zero(2, region(2, 0), 8, "host page");

    // one line, and ranges that end at the top of the address space
    init_range(1, 1, region(1, 100), 1, written, done);
    check_job("one line", region(1, 100), 1, written, done);
    init_range(1, 1, top_line - 3, 4, written, done);
    check_job("top four lines", top_line - 3, 4, written, done);
    init_range(2, 6, top_line - 8, 1, written, done);
    check_job("one line on page 6", top_line - 8, 1, written, done);
    init_range(2, 6, top_line, 1, written, done);
    check_job("top line", top_line, 1, written, done);
    init_range(1, 1, top_line - 1, 2, written, done);
    check_job("top two lines", top_line - 1, 2, written, done);
    init_range(2, 6, top_line, 1, written, done);
    check_job("top line again", top_line, 1, written, done);
    read_zero(1, top_line - 3, 2, "top lines");
    read_zero(6, top_line - 8, 1, "one line on page 6");
    read_zero(6, top_line, 1, "top line");

    // refused commands write nothing
    refused_from = env.ctl.cycle;
    init_range(1, 1, top_line - 3, 5, written, done);
    init_range(1, 1, top_line, 2, written, done);
    init_range(1, 1, top_line - 63, 64'hFFFF_FFFF, written, done);
    init_range(1, 1, region(1, 200), 0, written, done);
    init_range(2, 1, region(1, 200), 4, written, done);
    init_range(2, 1, region(1, 200), 0, written, done);
    init_range(2, 1, top_line, 2, written, done);
    init_range(0, 1, region(1, 200), 4, written, done);
    init_range(1, 9, region(9, 0), 4, written, done);
    init_range(1, 3, region(3, 0), 4, written, done);
    env.wait_idle();
    if (writes_to(top_line - 3, 4, refused_from) != 0)
      env.error("a refused range at the top was written");
    if (writes_to(region(1, 200), 4, refused_from) != 0) env.error("a refused range was written");
    if (writes_to(region(9, 0), 4, refused_from) + writes_to(region(3, 0), 4, refused_from) != 0)
      env.error("a range of an unbound or keyless slot was written");
    finish();
  endtask
endclass

class smie_init_race_test extends smie_maint_test;
  bit              racing;
  smie_line_addr_t base                            = region(1, 0);
  int              lines                           = 128;
  int              progress;
  int              before_init;
  int              after_init;
  int              free_ops;
  smie_mem_line_t  pre         [smie_line_addr_t];

  function new(string name);
    super.new(name);
  endfunction

  // requests land just around the line the initializer has reached
  task race(int port);
    while (racing) begin
      if ($urandom_range(
              99
          ) < 30 && env.agents[port].ar_q.size() + env.agents[port].aw_q.size() < 2) begin
        int offset = $urandom_range(10) - 3;
        int index = progress + offset;
        smie_line_addr_t line;
        if (index < 0) index = 0;
        if (index >= lines) index = lines - 1;
        line = base + 34'(index);
        if ($urandom_range(1) != 0) void'(env.write(port, 1, line, $urandom_range(3)));
        else void'(env.read(port, 1, line, $urandom_range(3)));
      end
      env.cycles(1);
    end
  endtask

  task track_progress();
    int seen = 0;
    while (racing) begin
      for (int i = seen; i < env.ddr.wr_trace.size(); i++) begin
        smie_ddr_op op = env.ddr.wr_trace[i];
        if (in_range(op.line, base, lines) && is_init(op)) progress = int'(op.line - base) + 1;
      end
      seen = env.ddr.wr_trace.size();
      env.cycles(1);
    end
  endtask

  // the line must match one place of the init line among the same-line requests of the window
  function void resolve_line(smie_line_addr_t line, longint open, longint written);
    smie_sb_txn ops[$];
    smie_ddr_op inits[$];
    smie_mem_line_t final_line = env.ddr.peek(line);
    smie_mem_line_t zero_line = env.model.init_value(1, line);
    longint init_aw;
    int writes_before_open = 0;
    int writes_landed_before = 0;
    int position = -1;
    int found = 0;
    if (env.sb.line_arrivals.exists(line))
      foreach (env.sb.line_arrivals[line][i]) begin
        smie_sb_txn t = env.sb.line_arrivals[line][i];
        if (t.arrival_cycle >= open) ops.push_back(t);
        else if (t.is_write && !t.exp.refused) writes_before_open++;
      end
    foreach (env.ddr.wr_trace[i]) begin
      smie_ddr_op op = env.ddr.wr_trace[i];
      if (op.line != line) continue;
      if (is_init(op)) begin
        inits.push_back(op);
        if (inits.size() == 1) position = writes_landed_before;
      end else if (inits.size() == 0) begin
        writes_landed_before++;
      end
    end
    if (inits.size() != 1) begin
      env.error($sformatf("line %0h: %0d init lines written", line, inits.size()));
      return;
    end
    init_aw = inits[0].start_cycle;
    position -= writes_before_open;

    for (int k = 0; k <= ops.size(); k++) begin
      smie_mem_line_t value = pre[line];
      int writes_before = 0;
      bit ok = 1'b1;

      // a request arriving before the CMD write is before the init line, and one arriving at
      // or after the init line's AW is after it
      if (k > 0 && ops[k-1].arrival_cycle >= init_aw) break;
      if (k < ops.size() && ops[k].arrival_cycle < written) continue;
      foreach (ops[i]) begin
        if (i == k) value = zero_line;
        if (ops[i].is_write) begin
          if (!ops[i].exp.refused) begin
            value.data = ops[i].data;
            value.tag  = env.model.tag_of(1, line, ops[i].data);
            if (i < k) writes_before++;
          end
        end else if (ops[i].rdata != value.data || ops[i].rresp != 2'b00) begin
          ok = 1'b0;
        end
      end
      if (k == ops.size()) value = zero_line;
      if (writes_before != position || value != final_line) ok = 1'b0;
      if (ok) begin
        found++;
        if (found == 1)
          foreach (ops[i])
          if (ops[i].arrival_cycle >= written && ops[i].arrival_cycle < init_aw) begin
            free_ops++;
            if (i < k) before_init++;
            else after_init++;
          end
      end
    end
    if (found == 0) begin
      env.error($sformatf("line %0h: no order of the init line explains the reads and memory", line
                ));
      env.sb.show_history(line);
    end
    env.model.mem[line] = final_line;
    env.model.last_writer[line] = 1;
    env.model.init_open.delete(line);
  endfunction

  task run();
    longint open, written, done;
    env.ddr.trace = 1'b1;
    env.setup_slot(1, 1, 4, 32, 16);
    make_pool(1, lines);
    env.ddr.read_latency = 30;
    env.ddr.write_latency = 30;
    env.ddr.jitter = 20;

    // requests before the command, then during the whole job
    progress = 0;
    racing = 1'b1;
    fork
      race(0);
      race(1);
      race(2);
      race(3);
      track_progress();
    join_none
    env.cycles(40);
    foreach (pools[1][i]) begin
      pre[pools[1][i]] = env.model.peek(pools[1][i]);
      env.model.init_open[pools[1][i]] = 1'b1;
    end
    open = env.ctl.cycle;
    init_range(1, 1, base, lines, written, done, 1'b0);
    racing = 1'b0;
    env.wait_idle();
    check_job("raced job", base, lines, written, done, 1'b0);
    foreach (pools[1][i]) resolve_line(pools[1][i], open, written);
    $display("top_init_race: %0d requests arrived between the CMD write and the init line's AW,",
             free_ops);
    $display("top_init_race: %0d of them ordered before the init line and %0d after it",
             before_init, after_init);
    if (free_ops == 0) env.error("no request raced the init lines");
    finish();
  endtask
endclass

class smie_init_two_pages_test extends smie_maint_test;
  function new(string name);
    super.new(name);
  endfunction

  task run();
    longint written[2], done[2];
    smie_line_addr_t bases[2] = '{region(2, 0), region(3, 0)};
    longint counts[2] = '{256, 64};
    smie_ddr_op first[$], second[$];
    longint first_end = 0;
    env.ddr.trace = 1'b1;
    env.setup_slot(2, 1);
    env.setup_slot(3, 2);
    env.ddr.write_latency = 60;
    commands_written = 0;
    fork
      init_range(1, 2, bases[0], counts[0], written[0], done[0]);
      begin
        while (commands_written == 0) env.cycles(1);
        env.cycles(10);
        init_range(2, 3, bases[1], counts[1], written[1], done[1]);
      end
    join
    check_job("page 1", bases[0], counts[0], written[0], done[0]);
    check_job("page 2", bases[1], counts[1], written[1], done[1]);
    if (written[1] >= done[0]) env.error("the second job was not written while the first ran");
    if (done[0] >= done[1]) env.error("the job written second completed first");

    // the second job starts when the first has all its lines in memory
    init_writes(bases[0], counts[0], written[0], first);
    init_writes(bases[1], counts[1], written[1], second);
    foreach (first[i]) if (first[i].done_cycle > first_end) first_end = first[i].done_cycle;
    if (second.size() > 0 && first.size() > 0) begin
      $display("top_init_two_pages: first job in memory at +%0d, second job's first AW at +%0d",
               first_end - written[0], second[0].start_cycle - written[0]);
      if (second[0].start_cycle <= first[$].start_cycle)
        env.error("the second job wrote a line before the first job's last line");
      else if (second[0].start_cycle <= first_end)
        env.error("the second job started before the first job's lines were all in memory");
    end
    $display("top_init_two_pages: jobs done at +%0d and +%0d cycles after the first CMD write",
             done[0] - written[0], done[1] - written[0]);
    read_zero(2, bases[0] + 34'(counts[0]) - 34'd8, 8, "page 1");
    read_zero(3, bases[1], 8, "page 2");
    finish();
  endtask
endclass

class smie_init_release_test extends smie_maint_test;
  function new(string name);
    super.new(name);
  endfunction

  task run();
    smie_line_addr_t base = region(4, 0);
    longint lines = 4096;
    longint written, done, release_done;
    int status = -1;
    bit job_done = 1'b0;
    smie_blk_t k1, k2;
    smie_ddr_op   ops  [$];
    smie_axi_item held;
    env.ddr.trace = 1'b1;
    env.setup_slot(4, 3);
    env.setup_slot(5, 3);
    k1 = env.model.slots[4].k1;
    k2 = env.model.slots[4].k2;
    env.ddr.write_latency = 100;
    fork
      begin
        env.apb.set_range_args(3, 4, {base, 6'b0}, 32'(lines));
        run_command(3, int'(CMD_INIT_RANGE), status, written, done);
        job_done = 1'b1;
      end
    join_none
    do begin
      env.cycles(10);
      ops.delete();
      init_writes(base, lines, 0, ops);
    end while (ops.size() < 64 && !job_done);
    env.release_slot(4, 0);
    release_done = env.ctl.cycle;
    while (!job_done) env.cycles(1);
    if (status != int'(STATUS_NOT_BOUND))
      env.error($sformatf("init_range status %0d after the release, expected NOT_BOUND", status));
    env.wait_idle();
    if (writes_to(base, lines, release_done) != 0)
      env.error("init lines written after the release completed");

    // the job stopped after a first part of the range, tagged under the old key
    ops.delete();
    init_writes(base, lines, 0, ops);
    $display("top_init_release: %0d of %0d lines written before the release", ops.size(), lines);
    if (longint'(ops.size()) >= lines) env.error("the whole range was written");
    foreach (ops[i]) begin
      smie_mem_line_t seen = env.ddr.peek(ops[i].line);
      if (ops[i].line != base + 34'(i)) env.error("the init lines are not a prefix of the range");
      if (seen.data != '0 || seen.tag != tag_under(k1, k2, ops[i].line, '0))
        env.error($sformatf("line %0h does not hold a zero line under the old key", ops[i].line));
      env.model.mem[ops[i].line] = seen;
      env.model.last_writer[ops[i].line] = 4;
    end
    env.sb.unfuzz_slot(4);

    // slot 5 of the same domain keeps working, slot 4 rebound fails the old lines
    init_range(3, 5, region(5, 0), 16, written, done);
    check_job("after the release", region(5, 0), 16, written, done);

    // a release of the slot of a job still waiting for its turn
    env.setup_slot(6, 2);
    commands_written = 0;
    job_done = 1'b0;
    fork
      begin
        init_range(3, 5, region(5, 100), 1024, written, done);
        job_done = 1'b1;
      end
      begin
        longint waiting_written, waiting_done;
        while (commands_written == 0) env.cycles(1);
        env.cycles(10);
        env.apb.set_range_args(2, 6, {region(6, 0), 6'b0}, 64);
        run_command(2, int'(CMD_INIT_RANGE), status, waiting_written, waiting_done);
        if (status != int'(STATUS_NOT_BOUND))
          env.error($sformatf(
                    "waiting init_range status %0d after the release, expected NOT_BOUND", status));
      end
      begin
        while (commands_written < 2) env.cycles(1);
        env.cycles(20);
        env.release_slot(6, 0);
        if (job_done) env.error("the running job ended before the release of the waiting one");
      end
    join
    check_job("job ahead of a released one", region(5, 100), 1024, written, done);
    if (writes_to(region(6, 0), 64, 0) != 0)
      env.error("a line of the released waiting job was written");
    env.sb.unfuzz_slot(6);

    // while a release of the slot is in progress the slot counts as one without a key
    env.setup_slot(7, 3);
    make_pool(7, 2);
    start_held_release(1, 7, pools[7][0], held);
    env.apb.set_range_args(3, 7, {region(7, 100), 6'b0}, 8);
    run_command(3, int'(CMD_INIT_RANGE), status, written, done);
    if (status != int'(STATUS_BAD_ARG))
      env.error($sformatf(
                "init_range during a release of its slot status %0d, expected BAD_ARG", status));
    end_held_release(1, 7);
    if (writes_to(region(7, 100), 8, 0) != 0)
      env.error("a range of a slot being released was written");
    env.setup_slot(4, 3);
    void'(env.read(0, 4, base, 0));
    void'(env.read(1, 4, base + 34'(lines) - 1, 0));
    read_zero(5, region(5, 0), 16, "slot 5");
    finish();
  endtask
endclass

class smie_init_keyload_test extends smie_maint_test;
  function new(string name);
    super.new(name);
  endfunction

  // the owner page is busy with the job, so a key load of the job's slot cannot start
  task run();
    smie_line_addr_t base = region(4, 0);
    longint lines = 512;
    longint written, done;
    int status = -1;
    bit job_done = 1'b0;
    bit [31:0] value;
    smie_blk_t old1, old2;
    smie_ddr_op ops[$];
    env.ddr.trace = 1'b1;
    env.setup_slot(4, 3);
    old1 = env.model.slots[4].k1;
    old2 = env.model.slots[4].k2;
    env.ddr.write_latency = 60;
    fork
      begin
        env.apb.set_range_args(3, 4, {base, 6'b0}, 32'(lines));
        run_command(3, int'(CMD_INIT_RANGE), status, written, done);
        job_done = 1'b1;
      end
    join_none
    do begin
      env.cycles(10);
      ops.delete();
      init_writes(base, lines, 0, ops);
    end while (ops.size() < 100 && !job_done);

    // the staging words, the slot argument and the command are ignored while BUSY
    for (int w = 0; w < 4; w++) begin
      env.apb.write(3, REG_KEY1_0 + 12'(4 * w), $urandom());
      env.apb.write(3, REG_KEY2_0 + 12'(4 * w), $urandom());
    end
    env.apb.write(3, REG_ARG_SLOT, 32'd4);
    env.apb.write(3, REG_CMD, 32'(CMD_KEY_LOAD));
    env.apb.read(3, REG_CMD_STATUS, value);
    if (job_done) env.error("the job ended before the key load was written");
    else if (value != (CMD_STATUS_BUSY_MASK | 32'(STATUS_BUSY)))
      env.error($sformatf("CMD_STATUS %h after KEY_LOAD during the job, expected BUSY", value));
    while (!job_done) env.cycles(1);
    if (status != int'(STATUS_OK))
      env.error($sformatf("init_range status %0d, expected OK", status));
    env.wait_idle();
    check_job("key load during the job", base, lines, written, done);
    ops.delete();
    init_writes(base, lines, written, ops);
    foreach (ops[i]) begin
      smie_mem_line_t seen = env.ddr.peek(ops[i].line);
      if (seen.tag != tag_under(old1, old2, ops[i].line, '0))
        env.error($sformatf("line %0h not under the slot's key", ops[i].line));
      env.model.mem[ops[i].line] = seen;
      env.model.last_writer[ops[i].line] = 4;
    end
    read_zero(4, base + 34'(lines) - 4, 4, "after the dropped key load");

    // a key load after the job fails the lines until they are initialized again
    env.load_key(4, random_key(), random_key());
    void'(env.read(0, 4, base, 0));
    void'(env.read(1, 4, base + 34'(lines) - 1, 0));
    env.wait_idle();
    init_range(3, 4, base, lines, written, done);
    check_job("second job", base, lines, written, done);
    read_zero(4, base, 16, "second job");
    finish();
  endtask
endclass

class smie_init_rate_test extends smie_maint_test;
  function new(string name);
    super.new(name);
    max_cycles = 400000;
  endfunction

  function void offer(int port);
    int slot = 2 * port + 2 + $urandom_range(1);
    if ($urandom_range(1) != 0) void'(env.read(port, slot, wide_line(slot), $urandom_range(31)));
    else void'(env.write(port, slot, wide_line(slot), $urandom_range(31)));
  endfunction

  function real rate(smie_line_addr_t base, longint lines, longint written, string label);
    smie_ddr_op ops[$];
    longint span;
    init_writes(base, lines, written, ops);
    if (ops.size() < 2) begin
      env.error($sformatf("%s: init lines not seen", label));
      return 0.0;
    end
    span = ops[$].start_cycle - ops[0].start_cycle + 1;
    return real'(ops.size()) / real'(span);
  endfunction

  task run();
    longint lines = 2048;
    longint written, done;
    longint answered;
    real alone, loaded;
    bit [31:0] weight;
    env.ddr.trace = 1'b1;
    env.ddr.read_latency = 120;
    env.ddr.write_latency = 120;
    env.ddr.jitter = 0;
    env.ddr.out_of_order = 1'b0;
    back_pressure(100, 100);
    env.setup_slot(1, 1);
    env.apb.read(0, REG_MAINT_WEIGHT, weight);

    // alone
    init_range(1, 1, region(1, 0), lines, written, done);
    check_job("alone", region(1, 0), lines, written, done);
    alone = rate(region(1, 0), lines, written, "alone");
    $display("top_init_rate: alone, %0d lines at %0.3f lines per cycle, job %0d cycles", lines,
             alone, done - written);

    // four ports backlogged with reads and writes
    for (int p = 0; p < 4; p++) begin
      env.setup_slot(2 * p + 2, p + 2, 4, 24, 12);
      env.setup_slot(2 * p + 3, p + 2, 4, 24, 12);
      back_wide(2 * p + 2);
      back_wide(2 * p + 3);
    end
    fork
      feed(0);
      feed(1);
      feed(2);
      feed(3);
    join_none
    env.cycles(1000);
    answered = env.sb.answered;
    init_range(1, 1, region(1, 8192), lines, written, done);
    answered = env.sb.answered - answered;
    feeding  = '{0, 0, 0, 0};
    for (int p = 0; p < 4; p++) env.agents[p].drop_unsent();
    check_job("under load", region(1, 8192), lines, written, done);
    loaded = rate(region(1, 8192), lines, written, "under load");
    $display(
        "top_init_rate: under full upstream load with maintenance weight %0d, %0.3f lines per cycle, job %0d cycles",
        weight, loaded, done - written);
    $display("top_init_rate: %0d upstream requests answered during the job, %0.3f per cycle",
             answered, real'(answered) / real'(done - written));
    $display(
        "top_init_rate: init lines are %0.3f of the lines during the job, the weight share is %0.3f",
        real'(lines) / real'(lines + answered), real'(weight) / real'(weight + 4));
    finish();
  endtask
endclass

class smie_scrub_fault_test extends smie_maint_test;
  function new(string name);
    super.new(name);
  endfunction

  task run();
    longint done, start, stopped;
    int filed;
    env.ddr.trace = 1'b1;
    env.setup_slot(5, 3);
    env.setup_slot(6, 4);
    env.setup_slot(7, 5);
    make_pool(5, 8);
    make_pool(6, 4);
    make_pool(7, 4);
    env.flip(pools[5][2], '{100}, '{});
    env.flip(pools[5][5], '{}, '{3});
    env.flip(pools[5][7], '{0, 1, 2}, '{60});
    env.ddr.rd_error_lines[pools[5][6]] = 1;
    env.ddr.rd_error_lines[pools[5][7]] = 1;
    env.bind_slot(11, 6);
    scrub_region(3, 5, pools[5][0], 8, done);
    scrub_region(4, 6, pools[6][0], 4, done);
    scrub_region(6, 11, region(11, 0), 4, done);

    // nothing is read while the scrubber is off
    env.cycles(300);
    if (env.ddr.rd_trace.size() != 0) env.error("memory read while the scrubber is disabled");

    start = env.ctl.cycle;
    scrub_enable(1'b1, 24);
    wait_scrub_reads(30, start, "enabled");
    scrub_stop(stopped);
    filed = file_scrub_faults(start, env.ctl.cycle);
    $display("top_scrub_fault: %0d records expected for domain 3", filed);
    if (filed < 4) env.error("the corrupted lines were not all scrubbed");
    if (env.ddr.wr_trace.size() != 0) env.error("the scrubber wrote memory");
    foreach (env.ddr.rd_trace[i])
      if (region_of(env.ddr.rd_trace[i].line) == 2) env.error("a line of a keyless slot was read");
    check_queues_empty(3);

    // records are popped after the scrubber stopped, and the lines are unchanged
    for (int i = 0; i < 4; i++) void'(env.read(i, 7, pools[7][i], 0));
    finish();
  endtask
endclass

class smie_scrub_overflow_test extends smie_maint_test;
  function new(string name);
    super.new(name);
  endfunction

  task run();
    longint done, start, stopped;
    int filed;
    bit [31:0] status_word, drops_word;
    env.ddr.trace = 1'b1;
    env.setup_slot(5, 2);
    env.setup_slot(6, 6);
    make_pool(5, 6);
    for (int i = 0; i < 6; i++) env.flip(pools[5][i], '{3 * i}, '{i});
    env.apb.write(2, REG_IRQ_ENABLE, 32'h1);
    scrub_region(2, 5, pools[5][0], 6, done);
    start = env.ctl.cycle;
    scrub_enable(1'b1, 12);
    wait_scrub_reads(40, start, "overflow");
    scrub_stop(stopped);
    filed = file_scrub_faults(start, env.ctl.cycle);
    env.apb.read(2, REG_FAULT_STATUS, status_word);
    env.apb.read(2, REG_FAULT_DROPS, drops_word);
    $display("top_scrub_overflow: %0d records filed, %0d dropped", filed, drops_word[15:0]);
    if (status_word[4:0] != 16 || !status_word[8])
      env.error($sformatf("fault status %h, expected 16 queued and overflow", status_word));
    if (int'(drops_word[15:0]) != int'(env.model.drops[2]))
      env.error($sformatf("FAULT_DROPS %0d, expected %0d", drops_word[15:0], env.model.drops[2]));
    if (env.apb.vif.irq[2] !== 1'b1) env.error("irq of domain 2 not raised");
    check_queues_empty(2);
    finish();
    env.apb.read(2, REG_FAULT_STATUS, status_word);
    env.apb.read(2, REG_FAULT_DROPS, drops_word);
    if (status_word != 0 || drops_word != 0)
      env.error($sformatf("fault status %h drops %0d after clearing", status_word, drops_word));
  endtask
endclass

class smie_scrub_order_test extends smie_maint_test;
  int domain_of_slot[int];

  function new(string name);
    super.new(name);
  endfunction

  // reads of each region ascend by one and wrap, regions take turns in domain order, and reads
  // keep the interval
  function void check_pattern(string label, longint from, longint upto, int interval,
                              int regions[$], bit check_gaps = 1'b1);
    smie_ddr_op ops[$];
    int turn[$];
    smie_line_addr_t last[int];
    longint gap_sum = 0;
    scrub_reads(from, upto, ops);
    if (ops.size() < 3 * regions.size()) begin
      env.error($sformatf("%s: %0d scrub reads", label, ops.size()));
      return;
    end
    foreach (ops[i]) begin
      int r = region_of(ops[i].line);
      int index = -1;
      foreach (regions[j]) if (regions[j] == r) index = j;
      if (index < 0) begin
        env.error($sformatf(
                  "%s: scrub read of line %0h outside the active regions", label, ops[i].line));
        return;
      end
      if (last.exists(r)) begin
        smie_line_addr_t next = known_base[r] +
            34'((longint'(last[r] - known_base[r]) + 1) % known_lines[r]);
        if (ops[i].line != next)
          env.error($sformatf(
                    "%s: line %0h read after %0h, expected %0h", label, ops[i].line, last[r], next
                    ));
      end
      last[r] = ops[i].line;
      turn.push_back(index);
      if (i > 0 && index != (turn[i-1] + 1) % regions.size())
        env.error($sformatf("%s: read %0d of region %0d breaks the turn", label, i, r));
      if (i > 0 && check_gaps) begin
        longint gap = ops[i].start_cycle - ops[i-1].start_cycle;
        gap_sum += gap;
        if (gap < longint'(interval) - 4 || gap > longint'(interval) + 4)
          env.error($sformatf(
                    "%s: %0d cycles between scrub reads %0d and %0d, interval %0d",
                    label,
                    gap,
                    i - 1,
                    i,
                    interval
                    ));
      end
    end
    gap_sum = ops[$].start_cycle - ops[0].start_cycle;
    $display(
        "top_scrub_order: %s, %0d reads of %0d regions, mean spacing %0.2f cycles (interval %0d)",
        label, ops.size(), regions.size(), real'(gap_sum) / real'(ops.size() - 1), interval);
    if (check_gaps && real'(gap_sum) / real'(ops.size() - 1) > real'(interval) + 0.5 ||
        real'(gap_sum) / real'(ops.size() - 1) < real'(interval) - 0.5)
      env.error($sformatf("%s: mean spacing differs from the interval", label));
  endfunction

  task run();
    longint done, start, stopped, settled;
    bit [31:0] value;
    smie_ddr_op ops[$];
    env.ddr.trace = 1'b1;
    env.setup_slot(1, 1);
    env.setup_slot(2, 2);
    env.setup_slot(3, 3);
    make_pool(1, 64);
    make_pool(2, 16);
    for (int i = 0; i < 4; i++) env.preload(3, top_line - 3 + 34'(i), smie_rand512());
    env.preload(1, region(1, 100), smie_rand512());
    env.preload(1, region(1, 101), smie_rand512());
    scrub_region(1, 1, region(1, 0), 5, done);
    scrub_region(2, 2, region(2, 10), 3, done);
    scrub_region(3, 3, top_line - 3, 4, done);
    scrub_region(3, 3, top_line - 3, 5, done);
    env.apb.read(0, REG_SCRUB_INTERVAL, value);
    if (value != SCRUB_INTERVAL_RESET)
      env.error($sformatf("SCRUB_INTERVAL %0d after reset", value));

    // three regions, the third wraps at the top of the address space
    scrub_enable(1'b1, 40);
    start = env.apb.done_cycle;
    wait_scrub_reads(36, start, "three regions");
    scrub_reads(start, env.ctl.cycle, ops);
    $display("top_scrub_order: first scrub read %0d cycles after ENABLE was written",
             ops[0].start_cycle - start);
    if (ops[0].start_cycle - start < 40 || ops[0].start_cycle - start >= 80)
      env.error("the first scrub read does not follow one interval after ENABLE");
    for (int r = 0; r < 3; r++)
      foreach (ops[i])
        if (region_of(ops[i].line) == r) begin
          if (ops[i].line != known_base[r])
            env.error($sformatf("region %0d is first read at line %0h", r, ops[i].line));
          break;
        end
    check_pattern("three regions", start, env.ctl.cycle, 40, '{0, 1, 2});

    // a new interval while enabled
    env.apb.write(0, REG_SCRUB_INTERVAL, 32'd23);
    settled = env.apb.done_cycle + 60;
    wait_scrub_reads(30, settled, "interval 23");
    check_pattern("interval 23", settled, env.ctl.cycle, 23, '{0, 1, 2});

    // the region of domain 2 removed, then the region of domain 1 replaced
    scrub_region(2, 2, region(2, 10), 0, done);
    settled = done + 60;
    wait_scrub_reads(20, settled, "two regions");
    check_pattern("two regions", settled, env.ctl.cycle, 23, '{0, 2});
    ops.delete();
    scrub_reads(done + 30, env.ctl.cycle, ops);
    foreach (ops[i])
      if (region_of(ops[i].line) == 1) env.error("a removed region is still scrubbed");
    scrub_region(1, 1, region(1, 100), 2, done);
    env.cycles(200);
    ops.delete();
    scrub_reads(done - 10, env.ctl.cycle, ops);
    foreach (ops[i])
      if (region_of(ops[i].line) == 3) begin
        if (ops[i].line != region(1, 100))
          env.error("a replaced region does not start at its first line");
        break;
      end
    settled = done + 60;
    wait_scrub_reads(20, settled, "replaced region");
    check_pattern("replaced region", settled, env.ctl.cycle, 23, '{3, 2});

    // reads overlap when the memory is slower than the interval, up to eight in flight, on
    // regions long enough that a line is not read again while its last read is in flight
    env.ddr.read_latency = 200;
    env.apb.write(0, REG_SCRUB_INTERVAL, 32'd40);
    scrub_region(1, 1, region(1, 0), 64, done);
    settled = done + 300;
    wait_scrub_reads(30, settled, "slow memory");
    check_pattern("slow memory", settled, env.ctl.cycle, 40, '{4, 2});
    scrub_region(3, 3, top_line - 3, 0, done);
    env.apb.write(0, REG_SCRUB_INTERVAL, 32'd5);
    settled = env.apb.done_cycle + 300;
    wait_scrub_reads(30, settled, "at the limit");
    check_pattern("at the limit", settled, env.ctl.cycle, 5, '{4}, 1'b0);
    ops.delete();
    scrub_reads(settled, env.ctl.cycle, ops);
    begin
      int most = 0;
      foreach (ops[i]) begin
        int open = 0;
        foreach (ops[j])
        if (ops[j].start_cycle <= ops[i].start_cycle &&
              (ops[j].done_cycle < 0 || ops[j].done_cycle > ops[i].start_cycle))
          open++;
        if (open > most) most = open;
      end
      $display("top_scrub_order: at most %0d scrub reads in flight at an interval of 5 cycles",
               most);
      if (most > 8) env.error("more than eight scrub reads in flight");
    end

    scrub_stop(stopped);
    env.cycles(600);
    ops.delete();
    scrub_reads(stopped + 30, env.ctl.cycle, ops);
    if (ops.size() != 0) env.error($sformatf("%0d scrub reads after disabling", ops.size()));
    void'(file_scrub_faults(0, env.ctl.cycle));
    finish();
  endtask
endclass

class smie_keyload_scrub_test extends smie_maint_test;
  function new(string name);
    super.new(name);
  endfunction

  task run();
    smie_line_addr_t base = region(8, 0);
    smie_blk_t old1, old2, new1, new2;
    longint done, start, stopped, written, loaded, rewritten;
    int status;
    int in_flight;
    int granted_before = 0, granted_during = 0, granted_after = 0, mandatory = 0;
    smie_ddr_op ops[$];
    smie_axi_item writes[$];
    env.ddr.trace = 1'b1;
    env.setup_slot(8, 2);
    make_pool(8, 16);
    old1 = env.model.slots[8].k1;
    old2 = env.model.slots[8].k2;
    new1 = random_key();
    new2 = random_key();
    env.ddr.read_latency = 200;
    scrub_region(2, 8, base, 16, done);
    start = env.ctl.cycle;
    scrub_enable(1'b1, 10);
    wait_scrub_reads(30, start, "before the key load");

    // key load with scrub reads in flight
    in_flight = env.ddr.rd_inflight;
    $display("top_keyload_scrub: %0d scrub reads in flight at the key load", in_flight);
    if (in_flight < 4) env.error("too few scrub reads in flight for the key load");
    for (int w = 0; w < 4; w++) begin
      env.apb.write(2, REG_KEY1_0 + 12'(4 * w), new1[32*w+:32]);
      env.apb.write(2, REG_KEY2_0 + 12'(4 * w), new2[32*w+:32]);
    end
    env.apb.write(2, REG_ARG_SLOT, 32'd8);
    run_command(2, int'(CMD_KEY_LOAD), status, written, loaded);
    if (status != int'(STATUS_OK)) env.error($sformatf("key_load status %0d", status));
    env.model.load_key(8, new1, new2);

    // half of the lines rewritten under the new key
    env.ddr.read_latency = 40;
    env.apb.write(0, REG_SCRUB_INTERVAL, 32'd30);
    env.cycles(200);
    for (int i = 0; i < 8; i++) writes.push_back(env.write(i % 4, 8, base + 34'(2 * i), i % 4));
    foreach (writes[i]) wait_answer(writes[i], "rewrite");
    rewritten = env.ctl.cycle;
    env.cycles(600);
    scrub_stop(stopped);

    // reads granted before the load pass under the old key and return before it completes,
    // reads after it check the line returned under the new key
    ops.delete();
    scrub_reads(start, env.ctl.cycle, ops);
    foreach (ops[i]) begin
      smie_mem_line_t seen;
      smie_fault_rec  r;
      seen.data = ops[i].data;
      seen.tag  = ops[i].tag;
      if (ops[i].start_cycle < written) begin
        granted_before++;
        if (seen.tag != tag_under(old1, old2, ops[i].line, seen.data))
          env.error($sformatf("line %0h not under the old key", ops[i].line));
        if (ops[i].done_cycle < 0 || ops[i].done_cycle >= loaded)
          env.error($sformatf(
                    "key load completed before the scrub read of line %0h returned", ops[i].line));
      end else if (ops[i].start_cycle <= loaded) begin
        granted_during++;
        r = env.model.scrub(8, ops[i].line, seen, ops[i].error);
        if (r != null) r.optional = 1'b1;
      end else begin
        granted_after++;
        r = env.model.scrub(8, ops[i].line, seen, ops[i].error);
        if (r != null) mandatory++;
        if (r != null && ops[i].start_cycle > rewritten && ops[i].line[0] == 1'b0)
          env.error($sformatf("rewritten line %0h failed its scrub", ops[i].line));
      end
    end
    $display("top_keyload_scrub: %0d scrub reads before the load, %0d during it, %0d after it",
             granted_before, granted_during, granted_after);
    $display("top_keyload_scrub: %0d SCRUB records expected", mandatory);
    if (mandatory == 0) env.error("no scrub read failed under the new key");
    check_queues_empty(2);
    for (int i = 0; i < 4; i++) void'(env.read(i, 8, base + 34'(2 * i + 1), 0));
    finish();
  endtask
endclass

class smie_scrub_race_test extends smie_maint_test;
  function new(string name);
    super.new(name);
  endfunction

  // intact lines stay intact, so a record would come from a scrub read meeting a write
  task run();
    longint done, start, stopped;
    smie_ddr_op ops[$];
    int upstream_reads = 0;
    env.ddr.trace = 1'b1;
    env.setup_slot(1, 1, 4, 32, 16);
    make_pool(1, 8);
    env.ddr.read_latency = 40;
    env.ddr.write_latency = 40;
    env.ddr.jitter = 30;
    scrub_region(1, 1, pools[1][0], 8, done);
    start = env.ctl.cycle;
    scrub_enable(1'b1, 6);
    for (int p = 0; p < 4; p++) traffic(p, 100, '{1}, 60, 10, 4, 12);
    while (!(env.agents[0].idle_now() && env.agents[1].idle_now() && env.agents[2].idle_now() &&
             env.agents[3].idle_now()) && env.ctl.cycle - start < 40000)
      env.cycles(10);
    scrub_stop(stopped);
    scrub_reads(start, env.ctl.cycle, ops);
    foreach (env.sb.line_arrivals[line])
      foreach (env.sb.line_arrivals[line][i])
        if (!env.sb.line_arrivals[line][i].is_write || env.sb.line_arrivals[line][i].strb != '1)
          upstream_reads++;
    $display("top_scrub_race: %0d scrub reads beside %0d upstream requests",
             ops.size() - upstream_reads, env.sb.arrivals);
    if (ops.size() - upstream_reads < 20) env.error("too few scrub reads beside the traffic");
    finish();
  endtask
endclass

class smie_scrub_release_test extends smie_maint_test;
  function new(string name);
    super.new(name);
  endfunction

  task run();
    longint done, start, stopped, released, removed;
    int reads_kept;
    smie_axi_item held;
    smie_ddr_op ops[$];
    env.ddr.trace = 1'b1;
    env.setup_slot(9, 4);
    env.setup_slot(10, 5);
    make_pool(9, 8);
    make_pool(10, 8);
    env.ddr.read_latency = 150;
    scrub_region(4, 9, pools[9][0], 8, done);
    scrub_region(5, 10, pools[10][0], 8, done);
    start = env.ctl.cycle;
    scrub_enable(1'b1, 12);
    wait_scrub_reads(30, start, "two regions");

    // release of a slot whose region is scrubbed
    env.release_slot(9, 0);
    released = env.ctl.cycle;
    env.cycles(800);
    ops.delete();
    scrub_reads(start, env.ctl.cycle, ops);
    reads_kept = 0;
    foreach (ops[i]) begin
      if (region_of(ops[i].line) == 0 && ops[i].start_cycle > released)
        env.error($sformatf("line %0h of the released slot read after the release", ops[i].line));
      if (region_of(
              ops[i].line
          ) == 0 && ops[i].start_cycle < released &&
              (ops[i].done_cycle < 0 || ops[i].done_cycle > released))
        env.error("the release completed before a scrub read of its slot returned");
      if (region_of(ops[i].line) == 1 && ops[i].start_cycle > released) reads_kept++;
    end
    $display("top_scrub_release: %0d scrub reads of the other region after the release",
             reads_kept);
    if (reads_kept < 30) env.error("the other region is no longer scrubbed at the interval");
    scrub_region(4, 9, pools[9][0], 8, done);

    // zero lines remove the region
    scrub_region(5, 10, pools[10][0], 0, removed);
    env.cycles(800);
    ops.delete();
    scrub_reads(removed + 30, env.ctl.cycle, ops);
    if (ops.size() != 0) env.error($sformatf("%0d scrub reads of a removed region", ops.size()));
    scrub_region(5, 10, pools[10][2], 3, done);
    wait_scrub_reads(10, done, "region set again");

    // a region set while a release of its slot is in progress goes with the release
    env.setup_slot(12, 6);
    make_pool(12, 4);
    start_held_release(2, 12, pools[12][0], held);
    begin
      int status;
      longint written;
      env.apb.set_range_args(6, 12, {pools[12][0], 6'b0}, 4);
      run_command(6, int'(CMD_SCRUB_REGION), status, written, done);
      $display("top_scrub_release: scrub_region during the release of its slot, status %0d",
               status);
    end
    end_held_release(2, 12);
    env.cycles(600);
    foreach (env.ddr.rd_trace[i])
      if (env.ddr.rd_trace[i].start_cycle > release_done &&
          env.ddr.rd_trace[i].line >= pools[12][0] && env.ddr.rd_trace[i].line <= pools[12][3])
        env.error($sformatf("line %0h read after the release of its slot", env.ddr.rd_trace[i].line
                  ));
    scrub_stop(stopped);
    env.sb.unfuzz_slot(9);
    void'(file_scrub_faults(0, env.ctl.cycle));
    finish();
  endtask
endclass

class smie_scrub_regs_test extends smie_maint_test;
  function new(string name);
    super.new(name);
  endfunction

  task expect_reg(int page, bit [11:0] offset, bit [31:0] expected, string what);
    bit [31:0] value;
    env.apb.read(page, offset, value);
    if (value != expected)
      env.error(
          $sformatf(
          "%s: page %0d offset %03h reads %h, expected %h", what, page, offset, value, expected));
  endtask

  task run();
    longint done, start;
    bit [31:0] interval = env.has_scrub ? 32'(SCRUB_INTERVAL_RESET) : 32'd0;
    env.ddr.trace = 1'b1;
    env.setup_slot(1, 1);
    make_pool(1, 4);
    expect_reg(0, REG_CONFIG, {30'd0, env.has_scrub, env.has_search}, "CONFIG");
    expect_reg(0, REG_SCRUB_CTRL, 32'd0, "SCRUB_CTRL at reset");
    expect_reg(0, REG_SCRUB_INTERVAL, interval, "SCRUB_INTERVAL at reset");

    // field widths, and the host-only registers on other pages
    env.apb.write(0, REG_SCRUB_INTERVAL, 32'hFFFF_FFFF);
    expect_reg(0, REG_SCRUB_INTERVAL, env.has_scrub ? 32'h00FF_FFFF : 32'd0,
               "SCRUB_INTERVAL field");
    env.apb.write(0, REG_SCRUB_INTERVAL, 32'd50);
    for (int d = 1; d < 8; d++) begin
      env.apb.write(d, REG_SCRUB_INTERVAL, 32'd7);
      env.apb.write(d, REG_SCRUB_CTRL, 32'd1);
      expect_reg(d, REG_SCRUB_INTERVAL, 32'd0, "SCRUB_INTERVAL off the host page");
      expect_reg(d, REG_SCRUB_CTRL, 32'd0, "SCRUB_CTRL off the host page");
    end
    expect_reg(0, REG_SCRUB_INTERVAL, env.has_scrub ? 32'd50 : 32'd0, "SCRUB_INTERVAL kept");
    expect_reg(0, REG_SCRUB_CTRL, 32'd0, "SCRUB_CTRL kept");

    // region commands, then an enabled scrubber
    scrub_region(2, 1, pools[1][0], 4, done);
    scrub_region(2, 1, top_line - 2, 4, done);
    scrub_region(1, 1, top_line - 2, 4, done);
    scrub_region(1, 1, pools[1][0], 4, done);
    env.apb.write(0, REG_SCRUB_CTRL, 32'hFFFF_FFFF);
    expect_reg(0, REG_SCRUB_CTRL, env.has_scrub ? 32'd1 : 32'd0, "SCRUB_CTRL field");
    start = env.ctl.cycle;
    env.cycles(500);
    if (env.has_scrub) wait_scrub_reads(6, start, "enabled");
    else if (env.ddr.rd_trace.size() != 0) env.error("memory read by a build without scrubber");
    // an interval of zero acts as one
    env.apb.write(0, REG_SCRUB_INTERVAL, 32'd0);
    start = env.ctl.cycle;
    env.cycles(100);
    if (env.has_scrub) wait_scrub_reads(20, start, "interval 0");
    env.apb.write(0, REG_SCRUB_CTRL, 32'd0);
    env.cycles(40);
    wait_reads_back("reads in flight after the scrubber was disabled");
    env.cycles(40);
    for (int i = 0; i < 4; i++) void'(env.read(i, 1, pools[1][i], 0));
    finish();
  endtask
endclass

class smie_reset_maint_test extends smie_reset_mid_test;
  longint released;

  function new(string name);
    super.new(name);
  endfunction

  // reset with an access of every port and of the register interface offered in zeroization
  task reset_and_first_access(string label, bit [11:0] offset, bit [31:0] expected);
    smie_axi_item first_requests[$];
    longint apb_first;
    bit [31:0] value;
    #1;
    env.ctl.rst_n = 1'b0;
    fork
      watch_reset_end();
    join_none
    @(negedge env.ctl.clk);
    env.sb.reset_flush();
    env.model.reset_state();
    env.cycles(5);
    #1;
    env.ctl.rst_n = 1'b1;
    released = env.ctl.cycle;
    env.cycles(1);
    for (int p = 0; p < 4; p++) begin
      env.agents[p].first_ar_hs = -1;
      env.agents[p].first_aw_hs = -1;
      first_requests.push_back(env.read(p, 1, region(1, 300 + p), p));
      first_requests.push_back(env.write(p, 2, region(2, 300 + p), p));
    end
    env.cycles(2);
    env.apb.aborted = 1'b0;
    env.apb.read(0, offset, value);
    apb_first = env.apb.done_cycle;
    if (value != expected)
      env.error($sformatf("%s: first register read %h, expected %h", label, value, expected));
    env.wait_idle();
    if (reset_end < 0) begin
      env.error($sformatf("%s: no port became ready after the reset", label));
    end else begin
      $display("top_reset_maint: %s, ports ready %0d cycles after rst_n rose", label,
               reset_end - released);
      for (int p = 0; p < 4; p++)
      if (env.agents[p].first_ar_hs != reset_end || env.agents[p].first_aw_hs != reset_end)
        env.error($sformatf(
                  "%s: port %0d first AR at +%0d and AW at +%0d, ready from +%0d",
                  label,
                  p,
                  env.agents[p].first_ar_hs - released,
                  env.agents[p].first_aw_hs - released,
                  reset_end - released
                  ));
      if (apb_first != reset_end)
        env.error($sformatf(
                  "%s: register access done at +%0d, ready from +%0d",
                  label,
                  apb_first - released,
                  reset_end - released
                  ));
    end
    foreach (first_requests[i])
      if (first_requests[i].resp != 2'b10)
        env.error($sformatf("%s: a request after the reset was not refused", label));
  endtask

  function int scrub_reads_from(smie_line_addr_t base, int lines, longint from);
    int count = 0;
    foreach (env.ddr.rd_trace[i])
    if (env.ddr.rd_trace[i].start_cycle >= from && env.ddr.rd_trace[i].line >= base &&
          env.ddr.rd_trace[i].line < base + 34'(lines))
      count++;
    return count;
  endfunction

  task run();
    smie_line_addr_t base = region(1, 0);
    int lines = 4096;
    int written = 0;
    int status;
    longint after;
    bit [31:0] value;
    env.ddr.trace = 1'b1;
    env.setup_slot(1, 1);
    env.setup_slot(2, 2);
    env.ddr.write_latency = 80;

    // mid-init
    fork
      begin
        env.apb.set_range_args(1, 1, {base, 6'b0}, 32'(lines));
        env.apb.command(1, int'(CMD_INIT_RANGE), status);
      end
    join_none
    while (written < 100 && env.ctl.cycle < 20000) begin
      env.cycles(1);
      written = 0;
      foreach (env.ddr.wr_trace[i])
      if (env.ddr.wr_trace[i].line >= base && env.ddr.wr_trace[i].line < base + 34'(lines))
        written++;
    end
    if (env.ddr.wr_inflight == 0) env.error("no init line in flight at the reset");
    $display("top_reset_maint: reset after %0d init lines, %0d writes in flight", written,
             env.ddr.wr_inflight);
    for (int i = 0; i < written + 64; i++) begin
      smie_line_addr_t line = base + 34'(i);
      smie_mem_line_t outcomes[$];
      outcomes.push_back(env.model.peek(line));
      outcomes.push_back(env.model.init_value(1, line));
      env.sb.alts[line] = outcomes;
    end
    @(negedge env.ctl.clk);
    reset_and_first_access("mid-init", REG_CMD_STATUS, 32'd0);
    env.cycles(1000);
    foreach (env.ddr.wr_trace[i])
      if (env.ddr.wr_trace[i].start_cycle >= released && env.ddr.wr_trace[i].line >= base &&
          env.ddr.wr_trace[i].line < base + 34'(lines) && env.ddr.wr_trace[i].data == '0)
        env.error("an init line written after the reset");
    env.apb.read(1, REG_CMD_STATUS, value);
    if (value != 0) env.error($sformatf("CMD_STATUS of page 1 %h after the reset", value));

    // mid-scrub
    env.setup_slot(1, 1);
    env.setup_slot(2, 2);
    make_pool(1, 16);
    env.ddr.read_latency = 100;
    env.apb.set_range_args(1, 1, {pools[1][0], 6'b0}, 16);
    env.apb.command(1, int'(CMD_SCRUB_REGION), status);
    if (status != int'(STATUS_OK)) env.error($sformatf("scrub_region status %0d", status));
    env.apb.write(0, REG_SCRUB_INTERVAL, 32'd8);
    env.apb.write(0, REG_SCRUB_CTRL, 32'd1);
    after = env.ctl.cycle;
    while (scrub_reads_from(
        pools[1][0], 16, after
    ) < 20 && env.ctl.cycle - after < 5000)
      env.cycles(1);
    if (env.ddr.rd_inflight == 0) env.error("no scrub read in flight at the reset");
    @(negedge env.ctl.clk);
    reset_and_first_access("mid-scrub", REG_SCRUB_CTRL, 32'd0);
    env.apb.read(0, REG_SCRUB_INTERVAL, value);
    if (value != SCRUB_INTERVAL_RESET)
      env.error($sformatf("SCRUB_INTERVAL %0d after the reset", value));

    // no region survives the reset
    env.apb.write(0, REG_SCRUB_INTERVAL, 32'd8);
    env.apb.write(0, REG_SCRUB_CTRL, 32'd1);
    env.cycles(800);
    if (scrub_reads_from(pools[1][0], 16, released) != 0)
      env.error("a region was scrubbed after the reset");
    env.apb.write(0, REG_SCRUB_CTRL, 32'd0);
    env.setup_slot(1, 1);
    env.setup_slot(2, 2);
    for (int p = 0; p < 4; p++) begin
      void'(env.write(p, 1, region(1, 400 + p), 0));
      void'(env.read(p, 1, region(1, 400 + p), 0, 30));
    end
    finish();
  endtask
endclass
