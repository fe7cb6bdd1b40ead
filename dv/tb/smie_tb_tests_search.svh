class smie_search_test extends smie_order_test;
  smie_search_model  search;
  smie_search_expect expected     [8];
  int                job_slot     [8];
  smie_line_addr_t   job_line     [8];
  longint            job_start    [8];
  longint            job_end      [8];
  int                reads_before [8];
  int                lands_before [8];
  int                resp_before  [8];
  bit        [31:0]  page_result  [8];
  bit        [31:0]  page_flip    [8] [3];
  smie_mem_line_t    clean        [smie_line_addr_t];

  function new(string name);
    super.new(name);
  endfunction

  function bit differs(bit [31:0] a[3], bit [31:0] b[3]);
    foreach (a[k]) if (a[k] != b[k]) return 1'b1;
    return 1'b0;
  endfunction

  function bit any_set(bit [31:0] a[3]);
    foreach (a[k]) if (a[k] != 0) return 1'b1;
    return 1'b0;
  endfunction

  function int dn_reads(smie_line_addr_t line);
    return env.ddr.ar_count.exists(line) ? env.ddr.ar_count[line] : 0;
  endfunction

  function int dn_lands(smie_line_addr_t line);
    return env.ddr.land_cycles.exists(line) ? env.ddr.land_cycles[line].size() : 0;
  endfunction

  function int dn_responses(smie_line_addr_t line);
    if (!env.ddr.r_hs_cycle.exists(line)) return 0;
    return env.ddr.r_hs_cycle[line].cycles.size();
  endfunction

  // a line with a valid tag, then the injected flips
  function smie_line_addr_t damaged(int slot, int index, int data_bits[$], int tag_bits[$]);
    smie_line_addr_t line = region(slot, index);
    env.preload(slot, line, smie_rand512());
    clean[line] = env.model.peek(line);
    env.flip(line, data_bits, tag_bits);
    return line;
  endfunction

  function void expect_code(int page, int code);
    expected[page].code = code;
    expected[page].bits.delete();
  endfunction

  // arguments, CMD and the status poll, then the RUNNING result of an accepted job
  task start_job(int page, int slot, smie_line_addr_t line, int max_weight, int hint[$] = '{},
                 int expected_status = int'(STATUS_OK));
    bit [39:0] addr = {line, 6'b0};
    bit [31:0] value;
    int status = -1;
    if (expected_status == int'(STATUS_OK)) begin
      expected[page] = search.predict(slot, line, max_weight, hint);
      job_slot[page] = slot;
      job_line[page] = line;
      reads_before[page] = dn_reads(line);
      lands_before[page] = dn_lands(line);
      resp_before[page] = dn_responses(line);
    end
    env.apb.write(page, REG_ARG_SLOT, 32'(slot));
    env.apb.write(page, REG_ARG_BASE_LO, addr[31:0]);
    env.apb.write(page, REG_ARG_BASE_HI, 32'(addr[39:32]));
    env.apb.write(page, REG_ARG_MAX_WEIGHT, 32'(max_weight));
    env.apb.write(page, REG_CMD, 32'(CMD_CORRECT));
    if (expected_status == int'(STATUS_OK)) job_start[page] = env.apb.done_cycle;
    for (int i = 0; i < 200 && status < 0; i++) begin
      env.apb.read(page, REG_CMD_STATUS, value);
      if ((value & CMD_STATUS_BUSY_MASK) == 0) status = int'(value & CMD_STATUS_CODE_MASK);
    end
    if (status != expected_status)
      env.error($sformatf(
                "correct on page %0d slot %0d line %0h: status %0d, expected %0d",
                page,
                slot,
                line,
                status,
                expected_status
                ));
    if (expected_status != int'(STATUS_OK) || status != int'(STATUS_OK)) return;
    env.apb.read(page, REG_CORRECT_RESULT, value);
    if (value != 32'(CORRECT_RUNNING))
      env.error($sformatf("page %0d: CORRECT_RESULT %h after an accepted correct, expected RUNNING",
                          page, value));
    for (int k = 0; k < 3; k++) begin
      env.apb.read(page, REG_CORRECT_FLIP_0 + 12'(4 * k), value);
      if (value != 0)
        env.error($sformatf("page %0d: CORRECT_FLIP_%0d %h while RUNNING", page, k, value));
    end
  endtask

  task wait_jobs(int pages[$], longint limit);
    bit [31:0] value;
    bit done[8];
    int left = pages.size();
    longint start = env.ctl.cycle;
    while (left > 0 && env.ctl.cycle - start < limit) begin
      foreach (pages[i]) begin
        if (done[pages[i]]) continue;
        env.apb.read(pages[i], REG_CORRECT_RESULT, value);
        if ((value & CORRECT_RESULT_CODE_MASK) != 32'(CORRECT_RUNNING)) begin
          done[pages[i]] = 1'b1;
          job_end[pages[i]] = env.apb.done_cycle;
          left--;
        end
      end
    end
    foreach (pages[i])
      if (!done[pages[i]])
        env.error($sformatf("page %0d: job still RUNNING after %0d cycles", pages[i], limit));
  endtask

  task wait_job(int page, longint limit = 20000);
    wait_jobs('{page}, limit);
  endtask

  task wait_raw_read(int page, string what);
    longint start = env.ctl.cycle;
    while (dn_reads(job_line[page]) == reads_before[page] && env.ctl.cycle - start < 3000)
      env.cycles(1);
    if (dn_reads(job_line[page]) == reads_before[page])
      env.error($sformatf("%s: no raw read of line %0h", what, job_line[page]));
  endtask

  task wait_raw_data(int page, string what);
    longint start = env.ctl.cycle;
    wait_raw_read(page, what);
    while (dn_responses(job_line[page]) == resp_before[page] && env.ctl.cycle - start < 3000)
      env.cycles(1);
  endtask

  task read_page(int page, output bit [31:0] result, output bit [31:0] flips[3]);
    env.apb.read(page, REG_CORRECT_RESULT, result);
    for (int k = 0; k < 3; k++) env.apb.read(page, REG_CORRECT_FLIP_0 + 12'(4 * k), flips[k]);
  endtask

  // the page still reads what it read last
  task expect_page(int page, string what);
    bit [31:0] result;
    bit [31:0] flips[3];
    read_page(page, result, flips);
    if (result != page_result[page] || differs(flips, page_flip[page]))
      env.error($sformatf(
                "%s: page %0d reads %h %h %h %h, before %h %h %h %h",
                what,
                page,
                result,
                flips[0],
                flips[1],
                flips[2],
                page_result[page],
                page_flip[page][0],
                page_flip[page][1],
                page_flip[page][2]
                ));
  endtask

  // result, flips, downstream reads of the line and the write-back of a fixed line
  task check_job(int page, string what, int line_reads = 1, int line_writes = 0);
    smie_search_expect e = expected[page];
    smie_line_addr_t line = job_line[page];
    bit [31:0] result;
    bit [31:0] flips[3];
    int writes = line_writes + (e.code == int'(CORRECT_FIXED) ? 1 : 0);
    longint start = env.ctl.cycle;
    read_page(page, result, flips);
    page_result[page] = result;
    page_flip[page] = flips;
    if (result != e.result_word())
      env.error($sformatf(
                "%s: CORRECT_RESULT %h, expected %h (%s)", what, result, e.result_word(), e.show()));
    for (int k = 0; k < 3; k++)
      if (flips[k] != e.flip_word(k))
        env.error($sformatf("%s: CORRECT_FLIP_%0d %h, expected %h", what, k, flips[k], e.flip_word(k)
                  ));

    while (dn_lands(line) < lands_before[page] + writes && env.ctl.cycle - start < 3000)
      env.cycles(1);
    env.cycles(200);
    if (dn_lands(line) != lands_before[page] + writes)
      env.error($sformatf(
                "%s: %0d downstream writes of line %0h, expected %0d",
                what,
                dn_lands(line) - lands_before[page],
                line,
                writes
                ));
    if (dn_reads(line) != reads_before[page] + line_reads)
      env.error($sformatf(
                "%s: %0d downstream reads of line %0h, expected %0d",
                what,
                dn_reads(line) - reads_before[page],
                line,
                line_reads
                ));
    if (e.code == int'(CORRECT_FIXED)) begin
      smie_mem_line_t written = env.ddr.peek(line);
      bit [511:0] data = e.raw.data ^ e.mask();
      bit [63:0] tag = env.model.tag_of(job_slot[page], line, data);
      if (written.data != data || written.tag != tag)
        env.error($sformatf(
                  "%s: write-back %h/%h, expected %h/%h",
                  what,
                  written.data[63:0],
                  written.tag,
                  data[63:0],
                  tag
                  ));
      search.apply(job_slot[page], line, e);
    end
  endtask

  task run_case(int page, int slot, int index, int max_weight, int data_bits[$], int tag_bits[$],
                string what);
    smie_line_addr_t line = damaged(slot, index, data_bits, tag_bits);
    int intended = data_bits.size() + tag_bits.size() <= max_weight ? int'(CORRECT_FIXED) :
        int'(CORRECT_NONE);
    start_job(page, slot, line, max_weight, data_bits);

    // any other acceptance is a model fault or a near-collision of the odds in the collision analysis
    if (expected[page].code != intended)
      env.error($sformatf("%s: model predicts %s", what, expected[page].show()));
    wait_job(page);
    check_job(page, what);
  endtask

  // later reads of fixed lines return the clean data
  task read_back(smie_line_addr_t lines[$]);
    smie_axi_item items[$];
    foreach (lines[i]) items.push_back(env.read(i % 4, env.model.last_writer[lines[i]], lines[i], i % 3));
    finish();
    foreach (items[i]) begin
      expect_okay(items[i], $sformatf("read of fixed line %0h", lines[i]));
      if (items[i].rdata != clean[lines[i]].data)
        env.error($sformatf("fixed line %0h reads %h, clean %h", lines[i], items[i].rdata[63:0],
                            clean[lines[i]].data[63:0]));
    end
  endtask

  task run();
    search = new(env.model);
    run_search();
  endtask

  virtual task run_search();
  endtask
endclass

class smie_search_fix_test extends smie_search_test;
  function new(string name);
    super.new(name);
  endfunction

  task run_search();
    smie_line_addr_t fixed[$];
    smie_line_addr_t line;
    env.setup_slot(12, 3);
    run_case(3, 12, 0, 0, '{}, '{}, "intact line, limit 0");
    run_case(3, 12, 1, 1, '{0}, '{}, "bit 0");
    run_case(3, 12, 2, 1, '{127}, '{}, "bit 127");
    run_case(3, 12, 3, 1, '{128}, '{}, "bit 128");
    run_case(3, 12, 4, 1, '{511}, '{}, "bit 511");
    run_case(3, 12, 5, 1, '{}, '{63}, "tag bit 63");
    run_case(3, 12, 6, 0, '{}, '{5}, "tag bit 5, limit 0");
    run_case(3, 12, 7, 1, '{300}, '{7}, "bit 300 and tag bit 7, limit 1");
    run_case(3, 12, 8, 0, '{42}, '{}, "bit 42, limit 0");
    run_case(3, 12, 9, 1, '{17, 400}, '{}, "bits 17 and 400, limit 1");
    for (int i = 0; i < 6; i++) fixed.push_back(region(12, i));

    // unfixed lines still fail
    for (int i = 6; i < 10; i++) void'(env.read(i % 4, 12, region(12, i), 5));
    read_back(fixed);
  endtask
endclass

class smie_search_dn_error_test extends smie_search_test;
  function new(string name);
    super.new(name);
  endfunction

  task run_search();
    smie_line_addr_t line;
    env.setup_slot(5, 2);
    line = damaged(5, 0, '{77}, '{});
    env.ddr.rd_error_lines[line] = 1;
    start_job(2, 5, line, 1, '{77});
    expect_code(2, int'(CORRECT_NONE));
    search.raw_read_error(5, line);
    wait_job(2);
    check_job(2, "raw read with a downstream error");

    // the error was one shot, so a second job fixes the line
    start_job(2, 5, line, 1, '{77});
    wait_job(2);
    check_job(2, "second job");
    read_back('{line});
  endtask
endclass

class smie_search_time_test extends smie_search_test;
  int     max_weight;
  int     data_bits  [$];
  int     tag_bits   [$];
  longint target;

  function new(string name, int weight, int data[$], int tag[$], longint limit, longint cycles);
    super.new(name);
    max_weight = weight;
    data_bits = data;
    tag_bits = tag;
    target = limit;
    max_cycles = cycles;
  endfunction

  task run_search();
    smie_line_addr_t line;
    longint taken;
    env.ddr.read_latency = 120;
    env.ddr.write_latency = 120;
    env.setup_slot(20, 4);
    line = damaged(20, 0, data_bits, tag_bits);
    start_job(4, 20, line, max_weight, data_bits);
    if (expected[4].code != int'(CORRECT_FIXED))
      env.error($sformatf("model predicts %s", expected[4].show()));
    wait_job(4, max_cycles);
    taken = job_end[4] - job_start[4];
    if (target > 0) $display("%s: %0d cycles, target %0d", name, taken, target);
    else $display("%s: %0d cycles", name, taken);
    if (target > 0 && taken > target)
      env.error($sformatf("weight %0d search took %0d cycles, above %0d", max_weight, taken, target));
    check_job(4, $sformatf("weight %0d search", max_weight));
    read_back('{line});
  endtask
endclass

class smie_search_w2_none_test extends smie_search_test;
  function new(string name);
    super.new(name);
    max_cycles = 400000;
  endfunction

  task run_search();
    smie_line_addr_t line;
    env.setup_slot(22, 6);
    line = damaged(22, 0, '{11, 200, 201, 390}, '{});
    start_job(6, 22, line, 2, '{11, 200, 201, 390});
    if (expected[6].code != int'(CORRECT_NONE))
      env.error($sformatf("model predicts %s", expected[6].show()));
    wait_job(6, 300000);
    check_job(6, "four flips, limit 2");
    void'(env.read(0, 22, line, 0));
    finish();
  endtask
endclass

class smie_search_two_domains_test extends smie_search_test;
  function new(string name);
    super.new(name);
    max_cycles = 700000;
  endfunction

  task run_search();
    smie_line_addr_t a, b;
    longint taken[2];
    longint apart;
    env.setup_slot(1, 1);
    env.setup_slot(2, 2);
    a = damaged(1, 0, '{0, 127}, '{});
    b = damaged(2, 0, '{200}, '{9});
    start_job(1, 1, a, 2, '{0, 127});
    start_job(2, 2, b, 2, '{200});
    foreach (expected[d])
      if (expected[d] != null && expected[d].code != int'(CORRECT_FIXED))
        env.error($sformatf("model predicts %s on page %0d", expected[d].show(), d));
    wait_jobs('{1, 2}, 600000);
    check_job(1, "bits 0 and 127, limit 2");
    check_job(2, "bit 200 and tag bit 9, limit 2");

    // 131,329 candidates each in turns of 4,096, so 32 full turns of each job alternate and the last
    // 257 candidates of the later job follow those of the earlier one
    taken[0] = job_end[1] - job_start[1];
    taken[1] = job_end[2] - job_start[2];
    apart = job_end[2] - job_end[1];
    $display("top_search_two_domains: jobs took %0d and %0d cycles, the second ended %0d cycles after the first",
             taken[0], taken[1], apart);
    for (int i = 0; i < 2; i++)
      if (taken[i] < 255000 || taken[i] > 270000)
        env.error($sformatf("job %0d took %0d cycles, expected 255,000 to 270,000 when shared", i + 1,
                            taken[i]));
    if (apart < 200 || apart > 4096 + 1000)
      env.error($sformatf("the jobs ended %0d cycles apart, expected one short last turn", apart));
    read_back('{a, b});
  endtask
endclass

class smie_search_eight_domains_test extends smie_search_test;
  function new(string name);
    super.new(name);
  endfunction

  task run_search();
    int data_bits[8][$];
    int tag_bits[8][$];
    int weights[8] = '{1, 1, 1, 1, 1, 0, 1, 1};
    int pages[$];
    smie_line_addr_t lines[8];
    smie_line_addr_t fixed[$];
    data_bits[0].push_back(0);
    data_bits[1].push_back(511);
    tag_bits[2].push_back(3);
    data_bits[3].push_back(10);
    data_bits[3].push_back(20);
    data_bits[4].push_back(128);
    data_bits[6].push_back(127);
    tag_bits[6].push_back(1);
    data_bits[7].push_back(300);
    for (int d = 0; d < 8; d++) begin
      env.setup_slot(8 + d, d);
      lines[d] = damaged(8 + d, 0, data_bits[d], tag_bits[d]);
      pages.push_back(d);
      page_result[d] = 32'(CORRECT_IDLE);
      expect_page(d, "before any job");
    end

    // all eight queued at once
    for (int d = 0; d < 8; d++) start_job(d, 8 + d, lines[d], weights[d], data_bits[d]);
    wait_jobs(pages, 40000);
    for (int d = 0; d < 8; d++) begin
      check_job(d, $sformatf("domain %0d", d));
      if (expected[d].code == int'(CORRECT_FIXED)) fixed.push_back(lines[d]);
    end
    for (int d = 0; d < 8; d++) expect_page(d, "after all jobs");

    // one job at a time, while the other pages keep their results
    for (int d = 0; d < 8; d++) begin
      smie_line_addr_t line = damaged(8 + d, 1, '{61 * d + 5}, '{});
      start_job(d, 8 + d, line, 1, '{61 * d + 5});
      wait_job(d);
      check_job(d, $sformatf("second job of domain %0d", d));
      for (int other = 0; other < 8; other++)
        if (other != d) expect_page(other, $sformatf("after the second job of domain %0d", d));
      fixed.push_back(line);
    end
    read_back(fixed);
  endtask
endclass

class smie_search_cmd_status_test extends smie_search_test;
  function new(string name);
    super.new(name);
  endfunction

  task run_search();
    smie_line_addr_t line, other;
    env.setup_slot(4, 2);
    env.setup_slot(6, 3);
    env.bind_slot(7, 2);
    line = damaged(4, 0, '{250}, '{});
    other = damaged(6, 0, '{251}, '{});
    page_result[2] = 32'(CORRECT_IDLE);
    page_result[3] = 32'(CORRECT_IDLE);

    // refused before any job
    start_job(2, 6, other, 1, '{}, int'(STATUS_NOT_OWNER));
    start_job(2, 7, region(7, 0), 1, '{}, int'(STATUS_BAD_ARG));
    start_job(2, 30, region(30, 0), 1, '{}, int'(STATUS_NOT_OWNER));
    start_job(0, 4, line, 1, '{}, int'(STATUS_NOT_OWNER));
    expect_page(2, "refused commands before any job");
    expect_page(3, "commands on page 2");

    // a second correct while the job runs
    start_job(2, 4, line, 1, '{250});
    start_job(2, 4, line, 0, '{}, int'(STATUS_BUSY));
    wait_job(2);
    check_job(2, "job with a refused second correct");
    expect_page(3, "job on page 2");

    // refused after a result, which stays
    start_job(2, 6, other, 1, '{}, int'(STATUS_NOT_OWNER));
    start_job(2, 7, region(7, 0), 1, '{}, int'(STATUS_BAD_ARG));
    expect_page(2, "refused commands after a result");
    read_back('{line});
  endtask
endclass

class smie_search_ambiguous_test extends smie_search_test;
  function new(string name);
    super.new(name);
  endfunction

  task run_search();
    smie_line_addr_t line;
    bit [31:0] value;
    longint start;
    env.setup_slot(9, 5);
    line = damaged(9, 0, '{3}, '{});
    start_job(5, 9, line, 1, '{3});
    wait_raw_data(5, "ambiguous job");
    env.cycles(200);

    // a second acceptance forced in the middle of the candidates
    env.ctl.force_accept = 1'b1;
    start = env.ctl.cycle;
    while (env.ctl.force_accept && env.ctl.cycle - start < 20) env.cycles(1);
    if (env.ctl.force_accept) env.error("the acceptance was not forced");
    env.apb.read(5, REG_CORRECT_RESULT, value);
    if (value != 32'(CORRECT_RUNNING))
      env.error($sformatf("result %h right after the forced acceptance, expected RUNNING", value));
    expect_code(5, int'(CORRECT_AMBIGUOUS));
    wait_job(5);
    check_job(5, "two acceptances");

    // nothing was written, so the line is fixed by a second job
    start_job(5, 9, line, 1, '{3});
    wait_job(5);
    check_job(5, "second job");
    read_back('{line});
  endtask
endclass

class smie_model_m5_test extends smie_search_test;
  function new(string name);
    super.new(name);
  endfunction

  task run_search();
    smie_line_addr_t x;
    smie_axi_item w;
    env.setup_slot(1, 1);
    x = damaged(1, 0, '{99}, '{});
    env.ddr.read_latency = 200;
    start_job(1, 1, x, 1, '{99});

    // the write arrives behind the granted raw read, hundreds of cycles before the search can end
    wait_raw_read(1, "m5");
    w = env.write(1, 1, x, 3);
    wait_answer(w, "full write during the search");
    expect_okay(w, "full write during the search");
    expect_code(1, int'(CORRECT_STALE));
    wait_job(1);
    check_job(1, "full write during the search", 1, 1);
    if (env.ddr.peek(x).data != w.data[0]) env.error("line x does not hold the written data");
    finish();
  endtask
endclass

class smie_model_m6_test extends smie_search_test;
  function new(string name);
    super.new(name);
  endfunction

  task run_search();
    smie_line_addr_t x, y;
    smie_axi_item w;
    env.setup_slot(1, 1);
    env.ddr.read_latency = 200;

    // a partial write whose old line verifies
    x = damaged(1, 0, '{}, '{});
    start_job(1, 1, x, 1);
    wait_raw_read(1, "m6 intact line");
    w = env.write(2, 1, x, 3, 0, random_strobe());
    wait_answer(w, "partial write during the search");
    expect_okay(w, "partial write during the search");
    expect_code(1, int'(CORRECT_STALE));
    wait_job(1);
    check_job(1, "passing partial write during the search", 2, 1);

    // a partial write that fails its check
    y = damaged(1, 1, '{260}, '{});
    start_job(1, 1, y, 1, '{260});
    wait_raw_read(1, "m6 damaged line");
    w = env.write(2, 1, y, 3, 0, random_strobe());
    wait_answer(w, "failing partial write during the search");
    if (w.resp != 2'b10) env.error("the partial write of a damaged line was not answered SLVERR");
    wait_job(1);
    check_job(1, "failing partial write during the search", 2, 0);
    read_back('{y});
  endtask
endclass

class smie_search_stale_test extends smie_search_test;
  function new(string name);
    super.new(name);
    max_cycles = 400000;
  endfunction

  task run_search();
    smie_line_addr_t x;
    smie_axi_item w;
    bit [31:0] value;
    env.setup_slot(3, 6);
    x = damaged(3, 0, '{310}, '{});
    start_job(6, 3, x, 2, '{310});
    wait_raw_data(6, "stale job");
    env.cycles(2000);
    env.apb.read(6, REG_CORRECT_RESULT, value);
    if (value != 32'(CORRECT_RUNNING))
      env.error($sformatf("result %h 2000 cycles into a weight 2 search", value));
    w = env.write(2, 3, x, 1);
    wait_answer(w, "full write during the search");
    expect_okay(w, "full write during the search");
    expect_code(6, int'(CORRECT_STALE));
    wait_job(6, 300000);
    check_job(6, "full write during a weight 2 search", 1, 1);

    // firmware runs correct again on the rewritten line, which is intact
    start_job(6, 3, x, 0);
    wait_job(6);
    check_job(6, "second job on the rewritten line");
    finish();
  endtask
endclass

class smie_search_stale_key_test extends smie_search_test;
  function new(string name);
    super.new(name);
  endfunction

  task run_search();
    smie_line_addr_t x;
    smie_blk_t k1 = random_key();
    smie_blk_t k2 = random_key();
    int status;
    env.setup_slot(14, 7);
    x = damaged(14, 0, '{450}, '{});
    env.ddr.read_latency = 200;

    // keys staged first, so that the load starts one APB write after the raw read
    for (int w = 0; w < 4; w++) begin
      env.apb.write(7, REG_KEY1_0 + 12'(4 * w), k1[32*w+:32]);
      env.apb.write(7, REG_KEY2_0 + 12'(4 * w), k2[32*w+:32]);
    end
    start_job(7, 14, x, 1, '{450});
    wait_raw_read(7, "key load job");
    env.apb.command(7, int'(CMD_KEY_LOAD), status);
    if (status != int'(STATUS_OK)) env.error($sformatf("key_load status %0d", status));
    env.model.load_key(14, k1, k2);
    expect_code(7, int'(CORRECT_STALE));
    wait_job(7);
    check_job(7, "key load during the search");

    // the line keeps its old tag and fails under the new key
    void'(env.read(1, 14, x, 0));
    finish();
  endtask
endclass

class smie_search_stale_release_test extends smie_search_test;
  function new(string name);
    super.new(name);
  endfunction

  task run_search();
    smie_line_addr_t x;
    smie_blk_t k1 = random_key();
    smie_blk_t k2 = random_key();
    smie_axi_item w;
    bit [31:0] value;
    longint released;
    env.bind_slot(16, 1);
    env.load_key(16, k1, k2);
    x = damaged(16, 0, '{33}, '{});

    // a weight 3 job, ended by the release of its slot
    start_job(1, 16, x, 3, '{33});
    wait_raw_data(1, "weight 3 job");
    env.cycles(500);
    env.apb.read(1, REG_CORRECT_RESULT, value);
    if (value != 32'(CORRECT_RUNNING))
      env.error($sformatf("result %h 500 cycles into a weight 3 search", value));
    env.release_slot(16, 1);
    released = env.ctl.cycle;
    expect_code(1, int'(CORRECT_STALE));
    wait_job(1, 2000);
    $display("top_search_stale_release: result read %0d cycles after the release completed",
             job_end[1] - released);
    if (job_end[1] - released > 20) env.error("the job did not end with the release");
    check_job(1, "release during a weight 3 search");

    // a write of the released slot is refused and leaves the line as it was
    w = env.write(0, 16, x, 2);
    wait_answer(w, "write on the released slot");
    expect_refused(w, "write on the released slot");
    start_job(1, 16, x, 1, '{}, int'(STATUS_NOT_OWNER));
    env.sb.unfuzz_slot(16);

    // bound again with the same keys, the line is fixed by a new job
    env.bind_slot(16, 1);
    env.load_key(16, k1, k2);
    start_job(1, 16, x, 1, '{33});
    wait_job(1);
    check_job(1, "job after the rebind");
    read_back('{x});
  endtask
endclass

class smie_search_not_stale_test extends smie_search_test;
  function new(string name);
    super.new(name);
  endfunction

  task run_search();
    smie_line_addr_t x, y;
    smie_axi_item writes[$];
    smie_axi_item w;
    int pending;
    longint start;
    env.setup_slot(10, 2);
    env.setup_slot(11, 2);
    env.release_slot(11, 2);
    env.sb.unfuzz_slot(11);
    env.ddr.read_latency = 200;

    // a failing partial write and refused writes during the search
    x = damaged(10, 0, '{222}, '{});
    start_job(2, 10, x, 1, '{222});
    wait_raw_read(2, "job beside refused writes");
    writes.push_back(env.write(1, 10, x, 1, 0, random_strobe()));
    writes.push_back(env.write(2, 40, x, 1));
    writes.push_back(env.write(3, 11, x, 1));
    foreach (writes[i]) wait_answer(writes[i], $sformatf("write %0d during the search", i));
    foreach (writes[i])
      if (writes[i].resp != 2'b10)
        env.error($sformatf("write %0d during the search answered %0d, expected SLVERR", i,
                            writes[i].resp));
    wait_job(2);
    check_job(2, "failing and refused writes during the search", 2, 0);

    // a write that arrives before the CMD write leaves an intact line to the job
    env.ddr.read_latency = 40;
    y = damaged(10, 1, '{50}, '{});
    w = env.write(0, 10, y, 4);
    start = env.ctl.cycle;
    while (!env.sb.line_arrivals.exists(y) && env.ctl.cycle - start < take_bound) env.cycles(1);
    if (!env.sb.line_arrivals.exists(y))
      wait_failed("arrival of the write of line y", take_bound, start);
    pending = dn_lands(y) == 0 ? 1 : 0;
    start_job(2, 10, y, 1, '{50});
    wait_job(2);
    check_job(2, "write before the CMD write", 1, pending);
    if (env.ddr.peek(y).data != w.data[0]) env.error("line y does not hold the written data");
    read_back('{x});
  endtask
endclass

class smie_search_reset_test extends smie_search_test;
  function new(string name);
    super.new(name);
  endfunction

  task run_search();
    smie_reset_mid_test watch = new(name);
    smie_line_addr_t x;
    smie_blk_t k1 = random_key();
    smie_blk_t k2 = random_key();
    smie_axi_item first_requests[$];
    bit [31:0] value;
    bit [31:0] flips[3];
    longint released;
    longint apb_first;
    watch.env = env;
    env.bind_slot(2, 2);
    env.load_key(2, k1, k2);
    x = damaged(2, 0, '{64}, '{});
    start_job(2, 2, x, 3, '{64});
    wait_raw_data(2, "weight 3 job");
    env.cycles(300);

    // reset in the search, with the masters and the controller reset too
    @(negedge env.ctl.clk);
    #1;
    env.ctl.rst_n = 1'b0;
    fork
      watch.watch_reset_end();
    join_none
    @(negedge env.ctl.clk);
    env.sb.reset_flush();
    env.model.reset_state();
    env.cycles(5);
    #1;
    env.ctl.rst_n = 1'b1;
    released = env.ctl.cycle;

    // accesses offered in zeroization are taken in the first ready cycle
    env.cycles(1);
    for (int p = 0; p < 4; p++) begin
      env.agents[p].first_ar_hs = -1;
      env.agents[p].first_aw_hs = -1;
      first_requests.push_back(env.read(p, 2, x, p));
      first_requests.push_back(env.write(p, 2, region(2, 8 + p), p));
    end
    env.apb.aborted = 1'b0;
    env.apb.read(2, REG_CORRECT_RESULT, value);
    apb_first = env.apb.done_cycle;
    if (value != 32'(CORRECT_IDLE)) env.error($sformatf("CORRECT_RESULT %h after reset", value));
    env.wait_idle();
    if (watch.reset_end < 0) begin
      env.error("no port became ready after the reset");
    end else begin
      $display("top_search_reset: ready %0d cycles after rst_n rose", watch.reset_end - released);
      if (apb_first != watch.reset_end)
        env.error($sformatf("APB read done at +%0d, ready from +%0d", apb_first - released,
                            watch.reset_end - released));
      for (int p = 0; p < 4; p++)
        if (env.agents[p].first_ar_hs != watch.reset_end ||
            env.agents[p].first_aw_hs != watch.reset_end)
          env.error($sformatf("port %0d: first AR at +%0d and AW at +%0d, ready from +%0d", p,
                              env.agents[p].first_ar_hs - released,
                              env.agents[p].first_aw_hs - released, watch.reset_end - released));
    end
    foreach (first_requests[i])
      if (first_requests[i].resp != 2'b10)
        env.error("a request after the reset was not refused, although its slot is free");
    for (int d = 0; d < 8; d++) begin
      read_page(d, value, flips);
      if (value != 32'(CORRECT_IDLE) || any_set(flips))
        env.error($sformatf("page %0d reads %h %h %h %h after reset", d, value, flips[0], flips[1],
                            flips[2]));
    end
    if (dn_lands(x) != lands_before[2]) env.error("line x was written by the job cut by reset");

    // the same keys again, and the line is still there to fix
    env.bind_slot(2, 2);
    env.load_key(2, k1, k2);
    start_job(2, 2, x, 1, '{64});
    wait_job(2);
    check_job(2, "job after the reset");
    read_back('{x});
  endtask
endclass

class smie_search_unsupported_test extends smie_search_test;
  function new(string name);
    super.new(name);
  endfunction

  task run_search();
    smie_line_addr_t line;
    bit [31:0] value;
    bit [31:0] flips[3];
    int status, result;
    if (env.has_search) begin
      env.error("this test needs the build without the search");
      return;
    end
    env.apb.read(0, REG_CONFIG, value);
    if ((value & CONFIG_HAS_SEARCH_MASK) != 0) env.error($sformatf("CONFIG %h", value));
    env.setup_slot(1, 2);
    line = damaged(1, 0, '{5}, '{});
    env.apb.correct(2, 1, {line, 6'b0}, 1, status, result);
    if (status != int'(STATUS_UNSUPPORTED) || result != int'(CORRECT_UNSUPPORTED))
      env.error($sformatf("correct status %0d result %0d", status, result));
    env.cycles(300);

    // the page that asked reads UNSUPPORTED, the others keep the reset value
    for (int d = 0; d < 8; d++) begin
      bit [31:0] code = d == 2 ? 32'(CORRECT_UNSUPPORTED) : 32'(CORRECT_IDLE);
      read_page(d, value, flips);
      if (value != code || any_set(flips))
        env.error($sformatf("page %0d reads %h %h %h %h", d, value, flips[0], flips[1], flips[2]));
    end
    if (dn_reads(line) != 0 || dn_lands(line) != 0) env.error("the line reached the memory");
    finish();
  endtask
endclass

class smie_search_fixed_wait_test extends smie_search_test;
  typedef struct {
    string name;
    int    read_gap;
    bit    key_loads;
    bit    key_burst;
    int    latency;
  } load_t;

  typedef struct {
    longint written;
    longint done;
  } key_load_t;

  int        owner           = 1;
  int        job_slot_a      = 12;
  int        traffic_dom     = 4;
  int        key_pages   [3] = '{5, 6, 7};
  int        key_slots   [3] = '{45, 46, 47};
  int        rounds          = 4;
  int        wait_bound      = 140;
  int        key_cycles      = 5;

  // the raw read's own way from the end of the wait to the memory, as top_search_release_wait
  // allows a raw read that waits for nothing
  int        raw_read_bound  = 400;

  // reads counted from this many cycles before the last RUNNING read, for the result register
  int        grant_margin    = 8;

  load_t     loads       [$];
  int        read_gap;
  bit        key_loading;
  bit        key_loader_done;
  key_load_t key_history [$];
  int        round_index;
  longint    worst_wait  [$];
  longint    worst_cmd   [$];
  longint    worst_bound [$];

  function new(string name);
    super.new(name);
    max_cycles = 300000;
    loads = '{
        '{"idle", -1, 1'b0, 1'b0, 40},
        '{"key loads", -1, 1'b1, 1'b0, 40},
        '{"key bursts", -1, 1'b0, 1'b1, 40},
        '{"reads gap 7 and key loads", 7, 1'b1, 1'b0, 40},
        '{"reads gap 3 and key loads", 3, 1'b1, 1'b0, 40},
        '{"read flood and key loads", 0, 1'b1, 1'b0, 40},
        '{"read flood and key bursts", 0, 1'b0, 1'b1, 40},
        '{"read flood", 0, 1'b0, 1'b0, 40},
        '{"read flood and key bursts, latency 10", 0, 1'b0, 1'b1, 10},
        '{"read flood and key loads, latency 120", 0, 1'b1, 1'b0, 120}
    };
  endfunction

  function int traffic_slot(int port);
    return 56 + port;
  endfunction

  function void offer(int port);
    void'(env.read(port, traffic_slot(port), wide_line(traffic_slot(port)), $urandom_range(31),
                   $urandom_range(2 * read_gap)));
  endfunction

  function smie_ddr_op first_read(smie_line_addr_t line, longint from);
    foreach (env.ddr.rd_trace[i])
      if (env.ddr.rd_trace[i].line == line && env.ddr.rd_trace[i].start_cycle >= from)
        return env.ddr.rd_trace[i];
    return null;
  endfunction

  function longint first_write(smie_line_addr_t line, longint from);
    foreach (env.ddr.wr_trace[i])
      if (env.ddr.wr_trace[i].line == line && env.ddr.wr_trace[i].start_cycle >= from)
        return env.ddr.wr_trace[i].start_cycle;
    return -1;
  endfunction

  // downstream reads sent from one cycle on and answered before another, from the end of the trace
  function int reads_between(longint from_cycle, longint end_cycle);
    int count = 0;
    for (int i = env.ddr.rd_trace.size() - 1; i >= 0; i--) begin
      smie_ddr_op op = env.ddr.rd_trace[i];
      if (op.start_cycle < from_cycle) break;
      if (op.done_cycle >= 0 && op.done_cycle < end_cycle) count++;
    end
    return count;
  endfunction

  function int key_loads_between(longint from_cycle, longint end_cycle);
    int count = 0;
    foreach (key_history[i])
      if (key_history[i].written <= end_cycle &&
          (key_history[i].done < 0 || key_history[i].done >= from_cycle))
        count++;
    return count;
  endfunction

  // each page loads fresh keys into its own idle slot, one command after the other
  task key_loader();
    int k = 0;
    key_loader_done = 1'b0;
    while (key_loading) begin
      int page = key_pages[k%3];
      int slot = key_slots[k%3];
      smie_blk_t k1 = random_key();
      smie_blk_t k2 = random_key();
      key_load_t entry;
      bit [31:0] value;
      longint start;
      for (int w = 0; w < 4; w++) begin
        env.apb.write(page, REG_KEY1_0 + 12'(4 * w), k1[32*w+:32]);
        env.apb.write(page, REG_KEY2_0 + 12'(4 * w), k2[32*w+:32]);
      end
      env.apb.write(page, REG_CMD, 32'(CMD_KEY_LOAD));
      entry.written = env.apb.done_cycle;
      entry.done = -1;
      key_history.push_back(entry);
      start = env.ctl.cycle;
      do env.apb.read(page, REG_CMD_STATUS, value);
      while ((value & CMD_STATUS_BUSY_MASK) != 0 && env.ctl.cycle - start < 5000);
      key_history[$].done = env.apb.done_cycle;
      if (value != 32'(STATUS_OK))
        env.error($sformatf("key_load of slot %0d on page %0d reads CMD_STATUS %h", slot, page,
                            value));
      else env.model.load_key(slot, k1, k2);
      k++;
    end
    key_loader_done = 1'b1;
  endtask

  task stage_keys(output smie_blk_t k1[3], output smie_blk_t k2[3]);
    for (int k = 0; k < 3; k++) begin
      k1[k] = random_key();
      k2[k] = random_key();
      for (int w = 0; w < 4; w++) begin
        env.apb.write(key_pages[k], REG_KEY1_0 + 12'(4 * w), k1[k][32*w+:32]);
        env.apb.write(key_pages[k], REG_KEY2_0 + 12'(4 * w), k2[k][32*w+:32]);
      end
    end
  endtask

  // three key loads started back to back, then each polled to its end
  task key_burst(smie_blk_t k1[3], smie_blk_t k2[3]);
    int first = key_history.size();
    for (int k = 0; k < 3; k++) begin
      key_load_t entry;
      env.apb.write(key_pages[k], REG_CMD, 32'(CMD_KEY_LOAD));
      entry.written = env.apb.done_cycle;
      entry.done = -1;
      key_history.push_back(entry);
    end
    for (int k = 0; k < 3; k++) begin
      bit [31:0] value;
      longint start = env.ctl.cycle;
      do env.apb.read(key_pages[k], REG_CMD_STATUS, value);
      while ((value & CMD_STATUS_BUSY_MASK) != 0 && env.ctl.cycle - start < 5000);
      key_history[first+k].done = env.apb.done_cycle;
      if (value != 32'(STATUS_OK))
        env.error($sformatf("key_load of slot %0d reads CMD_STATUS %h", key_slots[k], value));
      else env.model.load_key(key_slots[k], k1[k], k2[k]);
    end
  endtask

  task stage_job(int page, int slot, smie_line_addr_t line, int max_weight, int hint[$]);
    bit [39:0] addr = {line, 6'b0};
    expected[page] = search.predict(slot, line, max_weight, hint);
    job_slot[page] = slot;
    job_line[page] = line;
    reads_before[page] = dn_reads(line);
    lands_before[page] = dn_lands(line);
    resp_before[page] = dn_responses(line);
    env.apb.write(page, REG_ARG_SLOT, 32'(slot));
    env.apb.write(page, REG_ARG_BASE_LO, addr[31:0]);
    env.apb.write(page, REG_ARG_BASE_HI, 32'(addr[39:32]));
    env.apb.write(page, REG_ARG_MAX_WEIGHT, 32'(max_weight));
  endtask

  // the first job's write-back, whose flips the second job's CMD has already cleared
  task check_first(smie_search_expect e, smie_line_addr_t line, int lands, int reads, string what);
    smie_mem_line_t written = env.ddr.peek(line);
    bit [511:0] data = e.raw.data ^ e.mask();
    bit [63:0] tag = env.model.tag_of(job_slot_a, line, data);
    if (dn_lands(line) != lands + 1 || dn_reads(line) != reads + 1)
      env.error($sformatf("%s: %0d downstream writes and %0d reads of line %0h, expected 1 and 1",
                          what, dn_lands(line) - lands, dn_reads(line) - reads, line));
    if (written.data != data || written.tag != tag)
      env.error($sformatf("%s: write-back %h/%h, expected %h/%h", what, written.data[63:0],
                          written.tag, data[63:0], tag));
    search.apply(job_slot_a, line, e);
  endtask

  task run_round(int level, ref smie_line_addr_t fixed[$]);
    string label = $sformatf("%s, round %0d", loads[level].name, round_index);
    int bit_first = $urandom_range(511);
    int bit_second = $urandom_range(511);
    smie_line_addr_t first = damaged(job_slot_a, 2 * round_index, '{bit_first}, '{});
    smie_line_addr_t second = damaged(job_slot_a, 2 * round_index + 1, '{bit_second}, '{});
    smie_search_expect e;
    smie_ddr_op raw_first, raw_second;
    smie_blk_t k1[3], k2[3];
    int lands_first, reads_first, status = -1, reads_counted, keys_counted;
    bit [31:0] value;
    longint first_cmd, last_running = -1, fixed_seen, second_cmd, wback_aw, grant_latest, start;
    longint counted_from, bound, waited, from_cmd, allowed;
    round_index++;
    env.cycles($urandom_range(63));

    // the first job, then the second one's arguments while it runs
    start_job(owner, job_slot_a, first, 1, '{bit_first});
    first_cmd = job_start[owner];
    e = expected[owner];
    lands_first = lands_before[owner];
    reads_first = reads_before[owner];
    if (e.code != int'(CORRECT_FIXED)) env.error($sformatf("%s: model predicts %s", label, e.show()));
    stage_job(owner, job_slot_a, second, 1, '{bit_second});
    if (expected[owner].code != int'(CORRECT_FIXED))
      env.error($sformatf("%s: model predicts %s for the second job", label,
                          expected[owner].show()));
    if (loads[level].key_burst) stage_keys(k1, k2);

    // the result polled without pause, and the next CMD written right after FIXED
    start = env.ctl.cycle;
    forever begin
      env.apb.read(owner, REG_CORRECT_RESULT, value);
      if (value != 32'(CORRECT_RUNNING) || env.ctl.cycle - start > 20000) break;
      last_running = env.apb.done_cycle;
    end
    fixed_seen = env.apb.done_cycle;
    if (value != e.result_word()) begin
      env.error($sformatf("%s: first job reads %h, expected %h", label, value, e.result_word()));
      return;
    end
    env.apb.write(owner, REG_CMD, 32'(CMD_CORRECT));
    second_cmd = env.apb.done_cycle;
    job_start[owner] = second_cmd;
    if (loads[level].key_burst) key_burst(k1, k2);
    for (int i = 0; i < 200 && status < 0; i++) begin
      env.apb.read(owner, REG_CMD_STATUS, value);
      if ((value & CMD_STATUS_BUSY_MASK) == 0) status = int'(value & CMD_STATUS_CODE_MASK);
    end
    if (status != int'(STATUS_OK)) begin
      env.error($sformatf("%s: second correct status %0d", label, status));
      return;
    end
    env.apb.read(owner, REG_CORRECT_RESULT, value);
    if (value != 32'(CORRECT_RUNNING))
      env.error($sformatf("%s: CORRECT_RESULT %h after the second correct", label, value));
    for (int k = 0; k < 3; k++) begin
      env.apb.read(owner, REG_CORRECT_FLIP_0 + 12'(4 * k), value);
      if (value != 0) env.error($sformatf("%s: CORRECT_FLIP_%0d %h while RUNNING", label, k, value));
    end

    wait_job(owner);
    check_job(owner, {label, ", second job"});
    check_first(e, first, lands_first, reads_first, {label, ", first job"});
    fixed.push_back(first);
    fixed.push_back(second);

    // the wait ends inside the engine, so the raw read's AR is held to the latest end the bound
    // allows plus raw_read_bound. The grant comes no later than the FIXED read or the write-back's
    // AW, and every read answered and key load running from just before the last RUNNING read on
    // is counted
    raw_first = first_read(first, first_cmd);
    raw_second = first_read(second, second_cmd);
    wback_aw = first_write(first, raw_first == null ? first_cmd : raw_first.start_cycle);
    if (raw_first == null || raw_second == null || wback_aw < 0) begin
      env.error($sformatf("%s: raw reads or write-back missing from the downstream trace", label));
      return;
    end
    grant_latest = wback_aw < fixed_seen ? wback_aw : fixed_seen;
    counted_from = last_running - longint'(grant_margin);
    if (counted_from < raw_first.done_cycle) counted_from = raw_first.done_cycle;
    reads_counted = reads_between(counted_from, raw_second.start_cycle);
    keys_counted = 2 * key_loads_between(counted_from, raw_second.start_cycle);
    // the traffic of this test has no partial writes, so no merge adds to the bound
    bound = longint'(wait_bound + key_cycles * keys_counted);
    allowed = grant_latest + bound > second_cmd ? grant_latest + bound : second_cmd;
    waited = raw_second.start_cycle - grant_latest;
    from_cmd = raw_second.start_cycle - second_cmd;
    $display(
        "top_search_fixed_wait_load: %s: raw read %0d cycles after the write-back's grant at the latest, %0d after its CMD, bound %0d (%0d reads, %0d keys), FIXED read +%0d, CMD +%0d, write-back AW +%0d, unwaited raw read %0d after its CMD",
        label, waited, from_cmd, bound, reads_counted, keys_counted, fixed_seen - grant_latest,
        second_cmd - grant_latest, wback_aw - grant_latest, raw_first.start_cycle - first_cmd);
    if (raw_second.start_cycle > allowed + longint'(raw_read_bound))
      env.error($sformatf("%s: raw read at the memory %0d cycles after the write-back's grant, bound %0d plus %0d",
                          label, waited, bound, raw_read_bound));
    if (waited > worst_wait[level]) begin
      worst_wait[level] = waited;
      worst_bound[level] = bound;
    end
    if (from_cmd > worst_cmd[level]) worst_cmd[level] = from_cmd;
  endtask

  task run_search();
    smie_line_addr_t fixed[$];
    void'($value$plusargs("ROUNDS=%d", rounds));
    env.ddr.trace = 1'b1;
    env.setup_slot(job_slot_a, owner);
    for (int p = 0; p < 4; p++) begin
      env.setup_slot(traffic_slot(p), traffic_dom, 4, 64, 16);
      back_wide(traffic_slot(p));
    end
    for (int k = 0; k < 3; k++) begin
      env.setup_slot(key_slots[k], key_pages[k]);
      env.apb.write(key_pages[k], REG_ARG_SLOT, 32'(key_slots[k]));
    end

    foreach (loads[level]) begin
      longint reads_start = env.ddr.reads_done;
      longint level_start = env.ctl.cycle;
      int loads_start = key_history.size();
      worst_wait.push_back(-1);
      worst_cmd.push_back(-1);
      worst_bound.push_back(0);
      read_gap = loads[level].read_gap;
      env.ddr.read_latency = loads[level].latency;
      env.ddr.write_latency = loads[level].latency;
      env.ddr.jitter = loads[level].latency / 4;
      feed_limit = read_gap == 0 ? 8 : 2;
      if (read_gap >= 0)
        for (int p = 0; p < 4; p++)
          fork
            automatic int port = p;
            feed(port);
          join_none
      key_loading = loads[level].key_loads;
      if (key_loading)
        fork
          key_loader();
        join_none
      env.cycles(500);
      for (int r = 0; r < rounds; r++) run_round(level, fixed);
      feeding = '{0, 0, 0, 0};
      if (key_loading) begin
        key_loading = 1'b0;
        while (!key_loader_done) env.cycles(1);
      end
      $display(
          "top_search_fixed_wait_load: %s: %0.2f downstream reads and %0.4f key loads per cycle, worst %0d cycles after the grant (bound %0d), worst %0d after the CMD",
          loads[level].name, real'(env.ddr.reads_done - reads_start) /
          real'(env.ctl.cycle - level_start), real'(key_history.size() - loads_start) /
          real'(env.ctl.cycle - level_start), worst_wait[level], worst_bound[level],
          worst_cmd[level]);
      finish();
    end
    read_back(fixed);
  endtask
endclass

// a key load of the job's slot swept over the cycles around the pick of its write-back
class smie_search_wback_keyload_test extends smie_search_test;
  int page     = 3;
  int slot     = 18;
  int flip_bit = 200;
  int lead     = 100;
  int lag      = 10;

  function new(string name);
    super.new(name);
    max_cycles = 800000;
  endfunction

  function longint first_write(smie_line_addr_t line, longint from);
    foreach (env.ddr.wr_trace[i])
      if (env.ddr.wr_trace[i].line == line && env.ddr.wr_trace[i].start_cycle >= from)
        return env.ddr.wr_trace[i].start_cycle;
    return -1;
  endfunction

  task run_search();
    smie_blk_t k1 = random_key();
    smie_blk_t k2 = random_key();
    smie_line_addr_t x;
    longint aw_offset;
    longint last_stale = -1;
    longint first_fixed = -1;
    int fixed_count = 0;
    int stale_count = 0;
    int index = 0;
    void'($value$plusargs("OFFSET_LEAD=%d", lead));
    void'($value$plusargs("OFFSET_LAG=%d", lag));
    env.ddr.trace = 1'b1;
    env.bind_slot(slot, page);
    env.load_key(slot, k1, k2);

    // the write-back of an undisturbed job, in cycles after its CMD
    x = damaged(slot, index++, '{flip_bit}, '{});
    start_job(page, slot, x, 1, '{flip_bit});
    wait_job(page);
    check_job(page, "undisturbed job");
    aw_offset = first_write(x, job_start[page]) - job_start[page];
    $display("top_search_wback_keyload: write-back AW %0d cycles after the CMD", aw_offset);

    for (longint offset = aw_offset - longint'(lead); offset <= aw_offset + longint'(lag);
         offset++) begin
      smie_blk_t n1 = random_key();
      smie_blk_t n2 = random_key();
      smie_search_expect e;
      smie_mem_line_t seen;
      bit [31:0] value;
      bit [31:0] flips[3];
      longint written, start;
      string label;

      // the keys staged, so that the load starts with its CMD write
      for (int w = 0; w < 4; w++) begin
        env.apb.write(page, REG_KEY1_0 + 12'(4 * w), n1[32*w+:32]);
        env.apb.write(page, REG_KEY2_0 + 12'(4 * w), n2[32*w+:32]);
      end
      x = damaged(slot, index++, '{flip_bit}, '{});
      start_job(page, slot, x, 1, '{flip_bit});
      e = expected[page];
      wait_cycle(job_start[page] + offset - 2);
      env.apb.write(page, REG_CMD, 32'(CMD_KEY_LOAD));
      written = env.apb.done_cycle;
      label = $sformatf("key load CMD %0d cycles after the correct CMD", written - job_start[page]);
      start = env.ctl.cycle;
      do env.apb.read(page, REG_CMD_STATUS, value);
      while ((value & CMD_STATUS_BUSY_MASK) != 0 && env.ctl.cycle - start < 5000);
      if (value != 32'(STATUS_OK)) env.error($sformatf("%s: CMD_STATUS %h", label, value));
      else env.model.load_key(slot, n1, n2);
      wait_job(page);
      read_page(page, value, flips);

      // FIXED only with the line written under the keys before the load, STALE only without
      if (value == e.result_word() && e.code == int'(CORRECT_FIXED)) begin
        fixed_count++;
        if (first_fixed < 0) first_fixed = written - job_start[page];
        for (int k = 0; k < 3; k++)
          if (flips[k] != e.flip_word(k))
            env.error($sformatf("%s: CORRECT_FLIP_%0d %h, expected %h", label, k, flips[k],
                                e.flip_word(k)));
        start = env.ctl.cycle;
        while (dn_lands(x) == lands_before[page] && env.ctl.cycle - start < 3000) env.cycles(1);
        env.cycles(100);
        seen = env.ddr.peek(x);
        if (dn_lands(x) != lands_before[page] + 1)
          env.error($sformatf("%s: FIXED with %0d writes of the line", label,
                              dn_lands(x) - lands_before[page]));
        else if (seen.data != (e.raw.data ^ e.mask()) ||
                 seen.tag != tag_under(k1, k2, x, e.raw.data ^ e.mask()))
          env.error($sformatf("%s: FIXED, line holds %h/%h, expected the corrected line under the old key",
                              label, seen.data[63:0], seen.tag));
        env.model.mem[x] = seen;
      end else if (value == 32'(CORRECT_STALE)) begin
        stale_count++;
        last_stale = written - job_start[page];
        if (any_set(flips)) env.error($sformatf("%s: flips set with STALE", label));
        env.cycles(200);
        if (dn_lands(x) != lands_before[page])
          env.error($sformatf("%s: STALE, but the line was written", label));
      end else begin
        env.error($sformatf("%s: CORRECT_RESULT %h, expected STALE or %h", label, value,
                            e.result_word()));
      end
      k1 = n1;
      k2 = n2;
    end
    $display("top_search_wback_keyload: %0d STALE, %0d FIXED, last STALE at +%0d, first FIXED at +%0d",
             stale_count, fixed_count, last_stale, first_fixed);
    if (stale_count == 0 || fixed_count == 0)
      env.error("the sweep did not cross the pick of the write-back");
    finish();
  endtask
endclass

// write-backs of one domain's jobs on one slot while the earlier ones wait for their downstream B
class smie_search_wback_b_held_test extends smie_search_test;
  int page = 4;
  int slot = 19;
  int jobs = 3;

  function new(string name);
    super.new(name);
  endfunction

  task run_search();
    smie_line_addr_t lines[$];
    longint far_cycle = longint'(1) << 40;
    env.setup_slot(slot, page);
    for (int j = 0; j < jobs; j++) begin
      int flip_bit = 40 + 90 * j;
      string label = $sformatf("job %0d, %0d write-backs waiting for B", j, j);
      smie_line_addr_t x = damaged(slot, j, '{flip_bit}, '{});
      if (env.ctl.optable_live != j)
        env.error($sformatf("%s: %0d op table entries live", label, env.ctl.optable_live));
      lines.push_back(x);
      start_job(page, slot, x, 1, '{flip_bit});

      // the memory holds the B of the line from after the raw read on, which also holds any R
      wait_raw_data(page, label);
      env.ddr.hold_until[x] = far_cycle;
      wait_job(page);
      check_job(page, label);
    end
    foreach (lines[j])
      if (written(lines[j], 0) >= 0) env.error($sformatf("B of write-back %0d given while held", j));
    if (env.ctl.optable_live != jobs)
      env.error($sformatf("%0d op table entries live with %0d write-backs held", env.ctl.optable_live,
                          jobs));
    foreach (lines[j]) env.ddr.hold_until[lines[j]] = env.ctl.cycle;
    read_back(lines);
  endtask
endclass
