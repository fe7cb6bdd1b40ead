// write-back of a job that ends stale across a release, rebind and a second domain's job
class smie_model_m8_test extends smie_search_test;
  localparam int SlotJobs = 20;
  localparam int SlotOther = 21;
  localparam int PageA = 2;
  localparam int PageB = 3;
  localparam int PageOther = 4;
  localparam int Offsets = 160;

  function new(string name);
    super.new(name);
    max_cycles = 2000000;
  endfunction

  task run_search();
    smie_blk_t k1 = random_key();
    smie_blk_t k2 = random_key();
    bit [31:0] value;
    int hits = 0;
    bit bound_to_a = 1'b0;
    smie_axi_item hazards[$];

    // the other slot shares the keys, so its read of a job line verifies
    env.bind_slot(SlotOther, PageOther, 4, 64, 12);
    env.load_key(SlotOther, k1, k2);
    env.ddr.read_latency = 40;

    for (int offset = 0; offset < Offsets && hits == 0; offset++) begin
      smie_line_addr_t x;
      smie_axi_item hazard;
      longint raw_back, release_start, released;
      if (!bound_to_a) begin
        env.bind_slot(SlotJobs, PageA);
        env.load_key(SlotJobs, k1, k2);
        bound_to_a = 1'b1;
      end

      // an intact line, so a weight 0 job issues a write-back
      x = damaged(SlotJobs, 10 + offset, '{}, '{});
      start_job(PageA, SlotJobs, x, 0);
      wait_raw_data(PageA, "job of domain A");
      raw_back = env.ctl.cycle;

      // a slow read of x on the other slot, merged ahead of the write-back
      env.ddr.read_latency = 6000;
      hazard = env.read(3, SlotOther, x, 7);
      hazards.push_back(hazard);
      while (dn_reads(x) < reads_before[PageA] + 2 && env.ctl.cycle - raw_back < 500)
        env.cycles(1);
      env.ddr.read_latency = 40;
      if (dn_reads(x) < reads_before[PageA] + 2) begin
        env.error("the read of line x on the other slot never reached the memory");
        break;
      end

      // the release swept over the cycles around the end of the search
      wait_cycle(raw_back + offset);
      release_start = env.ctl.cycle;
      env.release_slot(SlotJobs, 0);
      released = env.ctl.cycle;
      bound_to_a = 1'b0;
      env.sb.unfuzz_slot(SlotJobs);
      env.apb.read(PageA, REG_CORRECT_RESULT, value);
      expect_code(PageA, int'(CORRECT_STALE));

      if ((value & CORRECT_RESULT_CODE_MASK) == 32'(CORRECT_RUNNING)
          && released - release_start < 1000) begin
        smie_line_addr_t y;

        // a release must wait for a write-back issued before it, so ending with A still running
        // is an error, and B's job is checked as well
        hits++;
        env.error($sformatf(
                  "the release at offset %0d ended while A's write-back was still in flight", offset));
        env.bind_slot(SlotJobs, PageB);
        env.load_key(SlotJobs, random_key(), random_key());
        y = damaged(SlotJobs, 300, '{}, '{});
        start_job(PageB, SlotJobs, y, 0);
        wait_job(PageB);
        check_job(PageB, "job of domain B after the rebind");
        env.apb.read(PageA, REG_CORRECT_RESULT, value);
        if ((value & CORRECT_RESULT_CODE_MASK) != 32'(CORRECT_RUNNING))
          env.error("A's job ended before its write-back could be refused");
      end
      wait_job(PageA, 20000);
      check_job(PageA, "job of domain A ended by the release", 2);
      if (released - release_start >= 1000) begin
        $display("top_model_m8: the release at offset %0d waited for the write-back", offset);
        break;
      end
    end
    $display("top_model_m8: %0d releases ended with A's write-back in flight", hits);
    finish();
    foreach (hazards[i]) expect_okay(hazards[i], "read of a job line on the other slot");
  endtask
endclass

// same-ID reads of one list, the older one parked on a line
class smie_model_m10_test extends smie_order_test;
  function new(string name);
    super.new(name);
  endfunction

  task run();
    smie_line_addr_t x = region(6, 40);
    smie_line_addr_t y = region(6, 41);
    smie_axi_item w, first, second;
    longint first_ar, second_ar;
    smie_blk_t k1 = random_key();
    smie_blk_t k2 = random_key();

    // same keys in both slots, so line x written through slot 7 verifies through slot 6
    env.bind_slot(6, 3);
    env.load_key(6, k1, k2);
    env.bind_slot(7, 3);
    env.load_key(7, k1, k2);
    env.preload(6, y, smie_rand512());
    env.ddr.trace = 1'b1;

    // a write of slot 7 keeps line x busy downstream
    env.ddr.write_latency = 600;
    w = env.write(1, 7, x, 2);
    wait_landed(x, "the write of line x");
    first  = env.read(0, 6, x, 5);
    second = env.read(0, 6, y, 5);
    env.wait_idle();
    expect_okay(w, "write of line x");
    expect_okay(first, "ID 5 read of line x");
    expect_okay(second, "ID 5 read of line y");
    first_ar  = -1;
    second_ar = -1;
    foreach (env.ddr.rd_trace[i]) begin
      if (env.ddr.rd_trace[i].line == x && first_ar < 0) first_ar = env.ddr.rd_trace[i].start_cycle;
      if (env.ddr.rd_trace[i].line == y && second_ar < 0) second_ar = env.ddr.rd_trace[i].start_cycle;
    end
    if (first_ar < 0 || second_ar < 0) env.error("a read of the pair never reached the memory");
    else if (second_ar < first_ar)
      env.error($sformatf(
                "the younger ID 5 read was granted first (downstream AR at %0d, older at %0d)",
                second_ar,
                first_ar
                ));
    if (first_ar >= 0 && written(x, 0) >= 0 && first_ar < written(x, 0))
      env.error("the read of line x went downstream before the write's B");
    if (first.resp_cycle >= second.resp_cycle) env.error("the two ID 5 reads returned out of order");
    $display("top_model_m10: younger read downstream %0d cycles after the older",
             second_ar - first_ar);
    finish();
  endtask
endclass

// raw read of a job held in the search's request register across a release, rebind and key load
class smie_model_m7_test extends smie_search_test;
  localparam int SlotJobs = 24;
  localparam int SlotOther = 25;
  localparam int SlotFlood = 26;
  localparam int PageOther = 1;
  localparam int PageA = 5;
  localparam int PageFlood = 6;
  localparam int PageB = 7;

  function new(string name);
    super.new(name);
  endfunction

  // arguments of a correct, written ahead so that only CMD is left
  task stage_correct(int page, int slot, smie_line_addr_t line);
    bit [39:0] addr = {line, 6'b0};
    expected[page] = search.predict(slot, line, 0, '{});
    job_slot[page] = slot;
    job_line[page] = line;
    reads_before[page] = dn_reads(line);
    lands_before[page] = dn_lands(line);
    resp_before[page] = dn_responses(line);
    env.apb.write(page, REG_ARG_SLOT, 32'(slot));
    env.apb.write(page, REG_ARG_BASE_LO, addr[31:0]);
    env.apb.write(page, REG_ARG_BASE_HI, 32'(addr[39:32]));
    env.apb.write(page, REG_ARG_MAX_WEIGHT, 0);
  endtask

  task issue(int page, int opcode, string what);
    int status;
    env.apb.command(page, opcode, status);
    if (status != int'(STATUS_OK)) env.error($sformatf("%s: status %0d", what, status));
  endtask

  task run_search();
    smie_blk_t k1 = random_key();
    smie_blk_t k2 = random_key();
    smie_blk_t new_k1 = random_key();
    smie_blk_t new_k2 = random_key();
    smie_line_addr_t x, y;
    longint start, release_start, key_done, other_raw;

    env.setup_slot(SlotOther, PageOther);
    env.setup_slot(SlotFlood, PageFlood, 4, 64, 32);
    env.bind_slot(SlotJobs, PageA);
    env.load_key(SlotJobs, k1, k2);
    x = damaged(SlotJobs, 0, '{}, '{});
    y = damaged(SlotOther, 0, '{}, '{});
    for (int i = 0; i < 128; i++) env.preload(SlotFlood, region(SlotFlood, i), smie_rand512());

    // every command argument in place before the flood
    stage_correct(PageOther, SlotOther, y);
    stage_correct(PageA, SlotJobs, x);
    expect_code(PageA, int'(CORRECT_STALE));
    env.apb.write(0, REG_ARG_SLOT, 32'(SlotJobs));
    env.apb.write(0, REG_ARG_DOMAIN, 32'(PageB));
    env.apb.write(0, REG_ARG_WEIGHT, 4);
    env.apb.write(0, REG_ARG_MAX_RD, 24);
    env.apb.write(0, REG_ARG_MAX_WR, 12);
    for (int w = 0; w < 4; w++) begin
      env.apb.write(PageB, REG_KEY1_0 + 12'(4 * w), new_k1[32*w+:32]);
      env.apb.write(PageB, REG_KEY2_0 + 12'(4 * w), new_k2[32*w+:32]);
    end
    env.apb.write(PageB, REG_ARG_SLOT, 32'(SlotJobs));

    // a flood on all ports builds a merge backlog that holds the maintenance register
    env.ddr.read_latency = 3000;
    start = env.ctl.cycle;
    for (int p = 0; p < 4; p++) begin
      for (int i = 0; i < 32; i++)
        void'(env.read(p, SlotFlood, region(SlotFlood, 32 * p + i), i % 4));
      for (int j = 0; j < 16; j++)
        void'(env.write(p, SlotFlood, region(SlotFlood, 200 + 16 * p + j), j % 4));
    end

    // the other domain's raw read takes the maintenance register, A's waits in the search's
    wait_cycle(start + 45);
    issue(PageOther, int'(CMD_CORRECT), "correct of the other domain");
    issue(PageA, int'(CMD_CORRECT), "correct of domain A");
    release_start = env.ctl.cycle;
    if (dn_reads(x) != reads_before[PageA]) env.error("A's raw read merged before the release");
    env.sb.fuzz_slot(SlotJobs);
    issue(0, int'(CMD_SLOT_RELEASE), "slot_release");
    env.model.release_slot(SlotJobs);
    env.sb.unfuzz_slot(SlotJobs);
    issue(0, int'(CMD_SLOT_BIND), "slot_bind to domain B");
    env.model.bind_slot(SlotJobs, PageB, 4, 24, 12);
    issue(PageB, int'(CMD_KEY_LOAD), "key_load of domain B");
    env.model.load_key(SlotJobs, new_k1, new_k2);
    key_done = env.ctl.cycle;
    $display("top_model_m7: release, bind and key load took %0d cycles", key_done - release_start);

    // A release that waits for A's raw read ends only after the maintenance register is free, so
    // the order of the other raw read and the key load is reported, not checked
    while (dn_reads(y) == reads_before[PageOther] && env.ctl.cycle - start < 20000) env.cycles(1);
    other_raw = env.ctl.cycle;
    $display("top_model_m7: the other raw read reached the memory at %0d, the key load ended at %0d",
             other_raw, key_done);
    env.ddr.read_latency = 40;
    env.cycles(2000);
    if (dn_reads(x) != reads_before[PageA])
      env.error("A's raw read reached the memory after its slot was bound to domain B");

    wait_job(PageOther, 20000);
    check_job(PageOther, "job of the other domain");
    wait_job(PageA, 20000);
    check_job(PageA, "job of domain A ended by the release", 0);
    finish();
  endtask
endclass
