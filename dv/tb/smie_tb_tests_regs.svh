// register map of one page, with the reset value and the writable bits of each register
class smie_reg_entry;
  bit    [11:0] offset;
  string        name;
  bit    [31:0] reset;
  bit    [31:0] writable;
  bit           write_only;

  function new(bit [11:0] at, string called, bit [31:0] reset_value, bit [31:0] rw_bits = '0,
               bit wo = 1'b0);
    offset = at;
    name = called;
    reset = reset_value;
    writable = rw_bits;
    write_only = wo;
  endfunction
endclass

class smie_regs_test extends smie_rules_test;
  smie_reg_entry page_regs[$];
  smie_reg_entry host_regs[$];

  // offsets that no register decodes, on every page
  bit [11:0] unmapped[$] = '{
      12'h008, 12'h00C, 12'h018, 12'h01C, 12'h048, 12'h04C, 12'h05C, 12'h084, 12'h0FC, 12'h11C,
      12'h13C, 12'h150, 12'h7FC, 12'h814, 12'h818, 12'h81C, 12'h828, 12'hFFC
  };

  function new(string name);
    super.new(name);
  endfunction

  function smie_reg_entry entry(bit [11:0] at, string called, bit [31:0] reset_value,
                               bit [31:0] rw_bits = '0, bit wo = 1'b0);
    smie_reg_entry e = new(at, called, reset_value, rw_bits, wo);
    return e;
  endfunction

  function void build_map();
    page_regs.delete();
    host_regs.delete();
    page_regs.push_back(entry(REG_ID, "ID", ID_VALUE));
    page_regs.push_back(entry(REG_CONFIG, "CONFIG", {30'd0, env.has_scrub, env.has_search}));
    page_regs.push_back(entry(REG_CMD, "CMD", 0, '0, 1'b1));
    page_regs.push_back(entry(REG_CMD_STATUS, "CMD_STATUS", 0));
    page_regs.push_back(entry(REG_ARG_SLOT, "ARG_SLOT", 0, ARG_SLOT_MASK));
    page_regs.push_back(entry(REG_ARG_DOMAIN, "ARG_DOMAIN", 0, ARG_DOMAIN_MASK));
    page_regs.push_back(entry(REG_ARG_WEIGHT, "ARG_WEIGHT", 0, ARG_WEIGHT_MASK));
    page_regs.push_back(entry(REG_ARG_MAX_RD, "ARG_MAX_RD", 0, ARG_MAX_RD_MASK));
    page_regs.push_back(entry(REG_ARG_MAX_WR, "ARG_MAX_WR", 0, ARG_MAX_WR_MASK));
    page_regs.push_back(entry(REG_ARG_BASE_LO, "ARG_BASE_LO", 0, ARG_BASE_LO_MASK));
    page_regs.push_back(entry(REG_ARG_BASE_HI, "ARG_BASE_HI", 0, ARG_BASE_HI_MASK));
    page_regs.push_back(entry(REG_ARG_LINES, "ARG_LINES", 0, ARG_LINES_MASK));
    page_regs.push_back(entry(REG_ARG_MAX_WEIGHT, "ARG_MAX_WEIGHT", 0, ARG_MAX_WEIGHT_MASK));
    page_regs.push_back(entry(REG_ARG_PORT, "ARG_PORT", 0, ARG_PORT_MASK));
    for (int w = 0; w < 4; w++) begin
      page_regs.push_back(entry(REG_KEY1_0 + 12'(4 * w), $sformatf("KEY1_%0d", w), 0, '0, 1'b1));
      page_regs.push_back(entry(REG_KEY2_0 + 12'(4 * w), $sformatf("KEY2_%0d", w), 0, '0, 1'b1));
    end
    page_regs.push_back(entry(REG_SLOT_STATUS, "SLOT_STATUS", 0));
    page_regs.push_back(entry(REG_FAULT_STATUS, "FAULT_STATUS", 0));
    page_regs.push_back(entry(REG_FAULT_DROPS, "FAULT_DROPS", 0));
    page_regs.push_back(entry(REG_IRQ_ENABLE, "IRQ_ENABLE", 0, IRQ_ENABLE_FAULT_MASK));
    page_regs.push_back(entry(REG_IRQ_STATUS, "IRQ_STATUS", 0));
    page_regs.push_back(entry(REG_FAULT_ADDR_LO, "FAULT_ADDR_LO", 0));
    page_regs.push_back(entry(REG_FAULT_ADDR_HI, "FAULT_ADDR_HI", 0));
    page_regs.push_back(entry(REG_FAULT_INFO, "FAULT_INFO", 0));
    page_regs.push_back(entry(REG_CORRECT_RESULT, "CORRECT_RESULT", 0));
    for (int k = 0; k < 3; k++)
      page_regs.push_back(entry(REG_CORRECT_FLIP_0 + 12'(4 * k), $sformatf("CORRECT_FLIP_%0d", k), 0));
    for (int p = 0; p < 4; p++)
      host_regs.push_back(entry(REG_PORT_WEIGHT_0 + 12'(4 * p), $sformatf("PORT_WEIGHT_%0d", p),
                              WEIGHT_RESET));
    host_regs.push_back(entry(REG_MAINT_WEIGHT, "MAINT_WEIGHT", WEIGHT_RESET));
    host_regs.push_back(entry(REG_SCRUB_CTRL, "SCRUB_CTRL", 0,
                            env.has_scrub ? SCRUB_CTRL_ENABLE_MASK : 32'd0));
    host_regs.push_back(entry(REG_SCRUB_INTERVAL, "SCRUB_INTERVAL",
                            env.has_scrub ? 32'(SCRUB_INTERVAL_RESET) : 32'd0,
                            env.has_scrub ? SCRUB_INTERVAL_CYCLES_MASK : 32'd0));
  endfunction

  // a mapped register answers without PSLVERR, an unmapped one with PSLVERR and zero data
  task access_check(bit write, int page, bit [11:0] offset, bit [31:0] wdata, bit expect_error,
                    output bit [31:0] rdata, input string what);
    bit slverr;
    env.apb.access(write, page, offset, wdata, rdata, slverr);
    if (slverr != expect_error)
      env.error($sformatf("%s: page %0d offset %03h %s with PSLVERR %0d, expected %0d", what, page,
                          offset, write ? "write" : "read", slverr, expect_error));
    if (!write && expect_error && rdata != 0)
      env.error($sformatf("%s: page %0d unmapped offset %03h reads %h, expected zero", what, page,
                          offset, rdata));
  endtask

  task expect_page_reg(int page, bit [11:0] offset, bit [31:0] expected, string what);
    bit [31:0] value;
    access_check(1'b0, page, offset, '0, 1'b0, value, what);
    if (value != expected)
      env.error($sformatf("%s: page %0d offset %03h reads %h, expected %h", what, page, offset,
                          value, expected));
  endtask

  // every register of every page at its reset value, the host-only ones reading zero off page 0
  task expect_reset_values(string what, int skip_page = -1, bit [11:0] skip_offset = '1);
    for (int page = 0; page < 8; page++) begin
      foreach (page_regs[i])
        if (!(page == skip_page && page_regs[i].offset == skip_offset))
          expect_page_reg(page, page_regs[i].offset, page_regs[i].reset,
                          {what, ", ", page_regs[i].name});
      foreach (host_regs[i])
        expect_page_reg(page, host_regs[i].offset, page == 0 ? host_regs[i].reset : 32'd0,
                        {what, ", ", host_regs[i].name});
    end
  endtask
endclass

class smie_reg_map_test extends smie_regs_test;
  function new(string name);
    super.new(name);
  endfunction

  task run();
    bit [31:0] value;
    int status;
    build_map();
    env.apb.read(0, REG_ID, value);
    env.apb.most_wait = 0;

    // reset values, and the host-only registers reading zero without PSLVERR off the host page
    expect_reset_values("reset value");

    // paddr[1:0] are ignored
    for (int low = 1; low < 4; low++) begin
      expect_page_reg(0, REG_ID | 12'(low), ID_VALUE, "ID at an unaligned address");
      expect_page_reg(5, REG_ID | 12'(low), ID_VALUE, "ID at an unaligned address");
    end
    env.apb.write(5, REG_ARG_LINES | 12'h3, 32'h1234_5678);
    expect_page_reg(5, REG_ARG_LINES, 32'h1234_5678, "ARG_LINES written at offset 03F");
    expect_page_reg(5, REG_ARG_LINES | 12'h1, 32'h1234_5678, "ARG_LINES read at offset 03D");
    env.apb.write(5, REG_ARG_LINES, 32'd0);

    // the fields of the read-write registers, each page on its own
    for (int page = 0; page < 8; page++)
      foreach (page_regs[i])
        if (page_regs[i].writable != 0) begin
          env.apb.write(page, page_regs[i].offset, 32'hFFFF_FFFF);
          expect_page_reg(page, page_regs[i].offset, page_regs[i].writable,
                          {page_regs[i].name, " field"});
        end
    for (int page = 0; page < 8; page++) begin
      foreach (page_regs[i])
        if (page_regs[i].writable != 0) env.apb.write(page, page_regs[i].offset, 32'd0);
      foreach (page_regs[i])
        if (page_regs[i].writable != 0) begin
          expect_page_reg(page, page_regs[i].offset, 32'd0, {page_regs[i].name, " cleared"});
          if (page < 7)
            expect_page_reg(page + 1, page_regs[i].offset, page_regs[i].writable,
                            {page_regs[i].name, " of the next page, not yet cleared"});
        end
    end

    // write-only registers read zero after a write, read-only registers ignore writes
    for (int w = 0; w < 4; w++) begin
      env.apb.write(3, REG_KEY1_0 + 12'(4 * w), 32'hA5A5_0000 | 32'(w));
      env.apb.write(3, REG_KEY2_0 + 12'(4 * w), 32'h5A5A_0000 | 32'(w));
    end
    foreach (page_regs[i])
      if (page_regs[i].write_only)
        expect_page_reg(3, page_regs[i].offset, 32'd0, {page_regs[i].name, " after a write"});
    for (int w = 0; w < 4; w++) begin
      env.apb.write(3, REG_KEY1_0 + 12'(4 * w), 32'd0);
      env.apb.write(3, REG_KEY2_0 + 12'(4 * w), 32'd0);
    end
    foreach (page_regs[i])
      if (page_regs[i].writable == 0 && !page_regs[i].write_only) begin
        env.apb.write(0, page_regs[i].offset, 32'hFFFF_FFFF);
        env.apb.write(6, page_regs[i].offset, 32'hFFFF_FFFF);
      end
    for (int i = 0; i < 5; i++) env.apb.write(0, host_regs[i].offset, 32'h0000_0055);
    for (int i = 0; i < 5; i++) env.apb.write(4, host_regs[i].offset, 32'h0000_0009);
    expect_reset_values("after writes to read-only registers");

    // unmapped offsets answer PSLVERR, read zero and change nothing
    foreach (unmapped[i]) begin
      access_check(1'b0, 0, unmapped[i], '0, 1'b1, value, "unmapped read");
      access_check(1'b0, 6, unmapped[i], '0, 1'b1, value, "unmapped read");
      access_check(1'b1, 0, unmapped[i], 32'hFFFF_FFFF, 1'b1, value, "unmapped write");
      access_check(1'b1, 6, unmapped[i], 32'hFFFF_FFFF, 1'b1, value, "unmapped write");
    end
    expect_reset_values("after writes to unmapped offsets");

    // opcodes 0 and 9 to 15 complete with BAD_ARG on any page
    for (int opcode = 0; opcode < 16; opcode++) begin
      if (opcode >= 1 && opcode <= 8) continue;
      env.apb.command(0, opcode, status);
      if (status != int'(STATUS_BAD_ARG))
        env.error($sformatf("opcode %0d on the host page: status %0d, expected BAD_ARG", opcode,
                            status));
      env.apb.command(7, opcode, status);
      if (status != int'(STATUS_BAD_ARG))
        env.error($sformatf("opcode %0d on page 7: status %0d, expected BAD_ARG", opcode, status));
    end
    expect_page_reg(0, REG_CMD, 32'd0, "CMD after commands");
    expect_page_reg(7, REG_CMD_STATUS, 32'(STATUS_BAD_ARG), "CMD_STATUS after opcode 15");

    // port_weight only from the host page, port 4 names the maintenance source
    env.apb.write(2, REG_ARG_PORT, 32'd1);
    env.apb.write(2, REG_ARG_WEIGHT, 32'd7);
    env.apb.command(2, int'(CMD_PORT_WEIGHT), status);
    if (status != int'(STATUS_NOT_OWNER))
      env.error($sformatf("port_weight on page 2: status %0d, expected NOT_OWNER", status));
    expect_page_reg(0, REG_PORT_WEIGHT_1, WEIGHT_RESET, "PORT_WEIGHT_1 after a refused command");
    env.apb.write(2, REG_ARG_PORT, 32'd0);
    env.apb.write(2, REG_ARG_WEIGHT, 32'd0);
    for (int p = 0; p < 5; p++) env.port_weight(p, 2 + 3 * p);
    for (int p = 0; p < 4; p++)
      expect_page_reg(0, REG_PORT_WEIGHT_0 + 12'(4 * p), 32'(2 + 3 * p), "PORT_WEIGHT after port_weight");
    expect_page_reg(0, REG_MAINT_WEIGHT, 32'd14, "MAINT_WEIGHT after port_weight of port 4");
    for (int p = 5; p < 8; p++) env.port_weight(p, 9);
    env.port_weight(3, 0);
    for (int p = 0; p < 4; p++)
      expect_page_reg(0, REG_PORT_WEIGHT_0 + 12'(4 * p), 32'(2 + 3 * p),
                      "PORT_WEIGHT after refused port_weight");
    expect_page_reg(0, REG_MAINT_WEIGHT, 32'd14, "MAINT_WEIGHT after refused port_weight");
    for (int page = 1; page < 8; page++)
      for (int i = 0; i < 5; i++) expect_page_reg(page, host_regs[i].offset, 32'd0, host_regs[i].name);
    for (int p = 0; p < 5; p++) env.port_weight(p, 1);
    env.apb.write(0, REG_ARG_PORT, 32'd0);
    env.apb.write(0, REG_ARG_WEIGHT, 32'd0);

    // key store commands on a free slot
    env.release_slot(33, 0);
    env.release_slot(33, 4);
    env.load_key(33, '1, '1, 4);

    // every access completed in its first access cycle
    $display("top_reg_map: longest wait for PREADY %0d cycles", env.apb.most_wait);
    if (env.apb.most_wait != 0)
      env.error($sformatf("an access waited %0d cycles for PREADY outside reset",
                          env.apb.most_wait));

    // the block still works
    env.setup_slot(1, 1);
    make_pool(1, 4);
    for (int p = 0; p < 4; p++) begin
      void'(env.read(p, 1, pools[1][p], 0));
      void'(env.write(p, 1, region(1, 20 + p), 1));
    end
    finish();
  endtask
endclass

class smie_page_isolation_test extends smie_regs_test;
  function new(string name);
    super.new(name);
  endfunction

  // each page's value of the argument registers, distinct from every other page's
  function bit [31:0] arg_value(int page, int index);
    bit [31:0] value = 32'h9E37_79B9 * 32'(8 * index + page + 1);
    return value & page_regs[4+index].writable;
  endfunction

  // KEY_LOAD with the staging words the page holds, whatever they are
  task bare_key_load(int page, int slot, smie_blk_t k1, smie_blk_t k2, string what);
    int status;
    env.apb.write(page, REG_ARG_SLOT, 32'(slot));
    env.apb.command(page, int'(CMD_KEY_LOAD), status);
    if (status != int'(STATUS_OK)) env.error($sformatf("%s: status %0d", what, status));
    env.model.load_key(slot, k1, k2);
  endtask

  task stage(int page, smie_blk_t k1, smie_blk_t k2);
    for (int w = 0; w < 4; w++) begin
      env.apb.write(page, REG_KEY1_0 + 12'(4 * w), k1[32*w+:32]);
      env.apb.write(page, REG_KEY2_0 + 12'(4 * w), k2[32*w+:32]);
    end
  endtask

  // a line written and read under the slot's key, whose landed tag names the keys used
  task use_key(int slot, smie_line_addr_t line, smie_blk_t k1, smie_blk_t k2, string what);
    smie_axi_item w, r;
    smie_mem_line_t landed;
    w = env.write(0, slot, line, 1);
    env.wait_idle();
    r = env.read(1, slot, line, 1);
    env.wait_idle();
    landed = env.ddr.peek(line);
    if (landed.data != w.data[0] || landed.tag != tag_under(k1, k2, line, w.data[0]))
      env.error($sformatf("%s: line %0h landed with tag %h, expected %h under the page's own keys",
                          what, line, landed.tag, tag_under(k1, k2, line, w.data[0])));
    expect_okay(r, what);
  endtask

  task record_regs(int page, output bit [31:0] regs[3]);
    env.apb.read(page, REG_FAULT_ADDR_LO, regs[0]);
    env.apb.read(page, REG_FAULT_ADDR_HI, regs[1]);
    env.apb.read(page, REG_FAULT_INFO, regs[2]);
  endtask

  task expect_record_regs(int page, bit [31:0] wanted[3], string what);
    bit [31:0] seen[3];
    bit same = 1'b1;
    record_regs(page, seen);
    foreach (seen[k]) if (seen[k] != wanted[k]) same = 1'b0;
    if (!same)
      env.error($sformatf("%s: page %0d FAULT_ADDR_LO/HI/INFO %h %h %h, expected %h %h %h", what,
                          page, seen[0], seen[1], seen[2], wanted[0], wanted[1], wanted[2]));
  endtask

  task run();
    smie_blk_t zero = '0;
    smie_blk_t a1 = random_key(), a2 = random_key(), b1 = random_key(), b2 = random_key();
    bit [31:0] none[3] = '{0, 0, 0};
    bit [31:0] popped3[3], popped5[3];
    smie_line_addr_t bad3, bad5;
    int status, slot, syndrome, kind;
    bit valid;
    smie_line_addr_t line;
    smie_fault_rec found;
    longint written, done;
    bit [31:0] value;
    build_map();
    env.ddr.trace = 1'b1;
    env.bind_slot(20, 3);
    env.bind_slot(21, 4);
    env.setup_slot(22, 5);

    // the argument registers of each page are its own
    for (int page = 0; page < 8; page++)
      for (int i = 0; i < 10; i++) env.apb.write(page, page_regs[4+i].offset, arg_value(page, i));
    for (int page = 0; page < 8; page++)
      for (int i = 0; i < 10; i++)
        expect_page_reg(page, page_regs[4+i].offset, arg_value(page, i),
                        {page_regs[4+i].name, " of its own page"});

    // a page's staged keys are used by its own KEY_LOAD only, and go with its own hand-over
    stage(3, a1, a2);
    bare_key_load(4, 21, zero, zero, "KEY_LOAD on page 4 while page 3 holds staged keys");
    use_key(21, region(21, 0), zero, zero, "slot 21 loaded on page 4 without staging");
    bare_key_load(3, 20, a1, a2, "KEY_LOAD on page 3 after page 4 handed over its own");
    use_key(20, region(20, 0), a1, a2, "slot 20 loaded from the keys page 3 staged");
    stage(4, b1, b2);
    bare_key_load(3, 20, zero, zero, "second KEY_LOAD on page 3 while page 4 holds staged keys");
    use_key(20, region(20, 1), zero, zero, "slot 20 loaded again on page 3 without staging");
    bare_key_load(4, 21, b1, b2, "KEY_LOAD on page 4 after page 3 handed over its own");
    use_key(21, region(21, 1), b1, b2, "slot 21 loaded from the keys page 4 staged");

    // a command runs on the arguments of its own page: page 4's slot with zero lines is BAD_ARG,
    // where page 3's arguments would have given NOT_OWNER
    env.apb.set_range_args(3, 20, {region(20, 8), 6'b0}, 16);
    env.apb.write(4, REG_ARG_SLOT, 32'd21);
    env.apb.write(4, REG_ARG_BASE_LO, 32'({region(21, 8), 6'b0}));
    env.apb.write(4, REG_ARG_BASE_HI, 32'd0);
    env.apb.write(4, REG_ARG_LINES, 32'd0);
    env.apb.command(4, int'(CMD_INIT_RANGE), status);
    if (status != int'(STATUS_BAD_ARG))
      env.error($sformatf("INIT_RANGE on page 4 with its own zero lines: status %0d, expected BAD_ARG",
                          status));
    env.cycles(200);
    for (int i = 0; i < 16; i++)
      if (env.ddr.aw_count.exists(region(20, 8 + i)) || env.ddr.aw_count.exists(region(21, 8 + i)))
        env.error($sformatf("line %0d of a range was written by a refused INIT_RANGE", i));

    // the page's own job, whose arguments are written again while it is BUSY and must stay
    env.apb.write(3, REG_CMD, 32'(CMD_INIT_RANGE));
    written = env.apb.done_cycle;
    env.apb.write(3, REG_ARG_LINES, 32'd2);
    env.apb.write(3, REG_ARG_SLOT, 32'd21);
    env.apb.write(3, REG_ARG_BASE_LO, 32'd0);
    env.apb.read(3, REG_CMD_STATUS, value);
    if ((value & CMD_STATUS_BUSY_MASK) == 0)
      env.error("INIT_RANGE on page 3 completed before its arguments were written again");
    do env.apb.read(3, REG_CMD_STATUS, value);
    while ((value & CMD_STATUS_BUSY_MASK) != 0 && env.ctl.cycle - written < 20000);
    done = env.apb.done_cycle;
    if (value != 32'(STATUS_OK))
      env.error($sformatf("INIT_RANGE on page 3 with its own arguments: CMD_STATUS %h", value));
    for (int i = 0; i < 16; i++) env.model.init_line(20, region(20, 8 + i));
    check_job("init_range of page 3", region(20, 8), 16, written, done);
    expect_page_reg(3, REG_ARG_LINES, 32'd16, "ARG_LINES written while BUSY");
    expect_page_reg(3, REG_ARG_SLOT, 32'd20, "ARG_SLOT written while BUSY");
    expect_page_reg(3, REG_ARG_BASE_LO, 32'({region(20, 8), 6'b0}), "ARG_BASE_LO written while BUSY");

    // interrupts and the registers of the last popped record belong to one page
    bad3 = region(20, 40);
    bad5 = region(22, 40);
    env.preload(20, bad3, smie_rand512());
    env.preload(22, bad5, smie_rand512());
    env.flip(bad3, '{33}, '{});
    env.flip(bad5, '{}, '{5, 6});
    env.apb.write(3, REG_IRQ_ENABLE, 32'd1);
    env.apb.write(6, REG_IRQ_ENABLE, 32'd1);
    void'(env.read(2, 20, bad3, 3));
    void'(env.read(3, 22, bad5, 3));
    env.wait_idle();
    env.cycles(4);
    if (env.apb.vif.irq !== 8'b0000_1000)
      env.error($sformatf("irq %b with records of domains 3 and 5 and enables on pages 3 and 6",
                          env.apb.vif.irq));
    for (int page = 0; page < 8; page++)
      expect_page_reg(page, REG_IRQ_STATUS, 32'(page == 3 || page == 5), "IRQ_STATUS");
    for (int page = 0; page < 8; page++)
      expect_page_reg(page, REG_FAULT_STATUS, 32'(page == 3 || page == 5), "FAULT_STATUS");
    env.apb.fault_pop(3, status, valid, line, slot, syndrome, kind);
    if (!valid || !env.model.pop_match(3, line, slot, syndrome, kind, found))
      env.error($sformatf("page 3 popped valid %0d line %0h slot %0d syndrome %0d kind %0d", valid,
                          line, slot, syndrome, kind));
    record_regs(3, popped3);
    if (popped3[0][5:0] != 0 || popped3[1][31:8] != 0 ||
        (popped3[2] & ~(FAULT_INFO_SLOT_MASK | FAULT_INFO_SYNDROME_MASK | FAULT_INFO_KIND_MASK |
                        FAULT_INFO_VALID_MASK)) != 0)
      env.error($sformatf("popped record %h %h %h has bits set outside its fields", popped3[0],
                          popped3[1], popped3[2]));
    for (int page = 0; page < 8; page++)
      if (page != 3) expect_record_regs(page, none, "after a pop on page 3");
    env.apb.fault_pop(6, status, valid, line, slot, syndrome, kind);
    if (valid) env.error("page 6 popped a record from an empty queue");
    expect_record_regs(3, popped3, "after a pop of an empty queue on page 6");
    env.apb.fault_pop(5, status, valid, line, slot, syndrome, kind);
    if (!valid || !env.model.pop_match(5, line, slot, syndrome, kind, found))
      env.error($sformatf("page 5 popped valid %0d line %0h slot %0d syndrome %0d kind %0d", valid,
                          line, slot, syndrome, kind));
    record_regs(5, popped5);
    expect_record_regs(3, popped3, "after a pop on page 5");
    for (int page = 0; page < 8; page++)
      if (page != 3 && page != 5) expect_record_regs(page, none, "after pops on pages 3 and 5");
    env.cycles(4);
    if (env.apb.vif.irq !== 8'd0)
      env.error($sformatf("irq %b after the queues were popped empty", env.apb.vif.irq));
    finish();
  endtask
endclass

class smie_reset_state_test extends smie_reset_mid_test;
  smie_regs_test map;
  bit            watching;

  function new(string name);
    super.new(name);
    max_cycles = 300000;
  endfunction

  // m_axi_rready and m_axi_bready are low while rst_n is low
  task watch_dn_ready();
    while (watching) begin
      @(negedge env.ctl.clk);
      if (env.ctl.rst_n === 1'b0 &&
          (env.ddr.vif.rready !== 1'b0 || env.ddr.vif.bready !== 1'b0))
        env.error($sformatf("m_axi_rready %b and m_axi_bready %b while rst_n is low",
                            env.ddr.vif.rready, env.ddr.vif.bready));
    end
  endtask

  // every kind of state the reset must clear: weights, enables, records, a popped record, a
  // correction result, arguments, staged keys, a scrub interval and bound slots
  task dirty(bit full);
    int status, result;
    bit valid;
    int slot, syndrome, kind;
    smie_line_addr_t line;
    for (int p = 0; p < 5; p++) env.port_weight(p, 2 + p);
    for (int page = 0; page < 8; page++) env.apb.write(page, REG_IRQ_ENABLE, 32'd1);
    for (int page = 0; page < 8; page++) begin
      env.apb.write(page, REG_ARG_DOMAIN, 32'(page));
      env.apb.write(page, REG_ARG_LINES, 32'h0001_0000 + 32'(page));
      env.apb.write(page, REG_ARG_MAX_WEIGHT, 32'd1);
      env.apb.write(page, REG_ARG_PORT, 32'd3);
    end
    if (env.has_scrub) env.apb.write(0, REG_SCRUB_INTERVAL, 32'd77);
    env.bind_slot(9, 6);
    for (int i = 0; i < (full ? 18 : 3); i++) begin
      smie_line_addr_t bad = region(2, 200 + i);
      env.preload(2, bad, smie_rand512());
      env.flip(bad, '{i}, '{});
      void'(env.read(i % 4, 2, bad, 7));
    end
    begin
      smie_line_addr_t bad = region(3, 200);
      env.preload(3, bad, smie_rand512());
      env.flip(bad, '{}, '{9});
      void'(env.read(1, 3, bad, 7));
    end
    env.wait_idle();
    env.apb.fault_pop(3, status, valid, line, slot, syndrome, kind);
    if (!valid) env.error("no record to pop on page 3 before the reset");
    env.model.faults[3].delete();
    env.model.queued[3] = 0;
    if (full) begin
      smie_line_addr_t bad = region(4, 200);
      longint start = env.ctl.cycle;
      bit [31:0] value;
      env.preload(4, bad, smie_rand512());
      env.flip(bad, '{100}, '{});
      env.apb.correct(4, 4, {bad, 6'b0}, 1, status, result);
      do env.apb.read(4, REG_CORRECT_RESULT, value);
      while (value == 32'(CORRECT_RUNNING) && env.ctl.cycle - start < 20000);
      $display("top_reset_state: CORRECT_RESULT of page 4 reads %h before the reset", value);
      env.cycles(300);
      env.model.mem[bad] = env.ddr.peek(bad);
    end
    for (int w = 0; w < 4; w++) begin
      env.apb.write(1, REG_KEY1_0 + 12'(4 * w), $urandom());
      env.apb.write(1, REG_KEY2_0 + 12'(4 * w), $urandom());
    end
  endtask

  // reset in mid-traffic, an APB write and an AR and AW of every port offered in zeroization,
  // then every register and slot at its reset value
  task reset_and_check(string label, bit short_pulse);
    smie_axi_item first[$];
    longint released;
    longint start;
    bit [31:0] value;
    int status;
    for (int p = 0; p < 4; p++) traffic(p, 200, '{1, 2, 3, 4}, 50, 15, 4, 1);
    for (int p = 0; p < 4; p++) begin
      env.agents[p].rready_pct = 60;
      env.agents[p].bready_pct = 60;
    end
    env.cycles(300 + $urandom_range(200));
    for (int p = 0; p < 4; p++)
      if (open_on_port(p) == 0) env.error($sformatf("%s: port %0d has nothing open at the reset",
                                                    label, p));
    $display("top_reset_state: %s with %0d, %0d, %0d and %0d requests open, %0d reads and %0d writes downstream",
             label, open_on_port(0), open_on_port(1), open_on_port(2), open_on_port(3),
             env.ddr.rd_inflight, env.ddr.wr_inflight);

    // rst_n falls between two edges, and for the short pulse rises again before the next one
    @(posedge env.ctl.clk);
    #3;
    env.ctl.rst_n = 1'b0;
    fork
      watch_reset_end();
    join_none
    if (short_pulse) begin
      #4;
      env.ctl.rst_n = 1'b1;
    end else begin
      @(negedge env.ctl.clk);
      env.cycles(6);
      #3;
      env.ctl.rst_n = 1'b1;
    end
    released = env.ctl.cycle;
    env.sb.reset_flush();
    env.model.reset_state();
    for (int p = 0; p < 4; p++) begin
      env.agents[p].rready_pct = 100;
      env.agents[p].bready_pct = 100;
    end

    // offered in zeroization, taken in the first ready cycle
    env.cycles(1);
    for (int p = 0; p < 4; p++) begin
      env.agents[p].first_ar_hs = -1;
      env.agents[p].first_aw_hs = -1;
      first.push_back(env.read(p, 1 + p, region(1 + p, 300), p));
      first.push_back(env.write(p, 1 + (p + 1) % 4, region(1 + (p + 1) % 4, 301), p));
    end
    env.apb.aborted = 1'b0;
    env.apb.write(6, REG_IRQ_ENABLE, 32'd1);
    start = env.apb.done_cycle;
    foreach (first[i]) wait_answer(first[i], $sformatf("%s: request offered in zeroization", label));
    env.wait_idle();
    if (reset_end < 0) begin
      env.error($sformatf("%s: no port became ready after the reset", label));
    end else begin
      $display("top_reset_state: %s, ports ready %0d cycles after rst_n rose", label,
               reset_end - released);
      if (reset_end - released < 64)
        env.error($sformatf("%s: ports ready %0d cycles after the reset, before 64 key rows were zeroized",
                            label, reset_end - released));
      for (int p = 0; p < 4; p++)
        if (env.agents[p].first_ar_hs != reset_end || env.agents[p].first_aw_hs != reset_end)
          env.error($sformatf("%s: port %0d first AR at +%0d and AW at +%0d, ready from +%0d",
                              label, p, env.agents[p].first_ar_hs - released,
                              env.agents[p].first_aw_hs - released, reset_end - released));
      if (start != reset_end)
        env.error($sformatf("%s: APB write offered in zeroization done at +%0d, ready from +%0d",
                            label, start - released, reset_end - released));
    end
    foreach (first[i])
      expect_refused(first[i], $sformatf("%s: request offered in zeroization", label));

    // every register of every page, every slot and every queue as after reset
    map.expect_reset_values(label, 6, REG_IRQ_ENABLE);
    map.expect_page_reg(6, REG_IRQ_ENABLE, 32'd1, {label, ", IRQ_ENABLE written in the first cycle"});
    for (int s = 0; s < 64; s++) begin
      env.apb.write(0, REG_ARG_SLOT, 32'(s));
      map.expect_page_reg(0, REG_SLOT_STATUS, 32'd0, $sformatf("%s, SLOT_STATUS of slot %0d",
                                                               label, s));
    end
    env.apb.write(0, REG_ARG_SLOT, 32'd0);
    for (int page = 0; page < 8; page++) begin
      bit valid;
      int slot, syndrome, kind;
      smie_line_addr_t line;
      env.apb.fault_pop(page, status, valid, line, slot, syndrome, kind);
      if (valid) env.error($sformatf("%s: page %0d pops a record filed before the reset", label, page));
    end
    env.cycles(4);
    if (env.apb.vif.irq !== 8'd0) env.error($sformatf("%s: irq %b after the reset", label,
                                                      env.apb.vif.irq));

    // the staging words were cleared too, so a KEY_LOAD without staging loads zero keys
    env.bind_slot(1, 1);
    env.apb.write(1, REG_ARG_SLOT, 32'd1);
    env.apb.command(1, int'(CMD_KEY_LOAD), status);
    if (status != int'(STATUS_OK)) env.error($sformatf("%s: bare KEY_LOAD status %0d", label, status));
    env.model.load_key(1, '0, '0);
    begin
      smie_line_addr_t fresh = region(1, 400);
      smie_axi_item w = env.write(0, 1, fresh, 2);
      smie_mem_line_t landed;
      env.wait_idle();
      landed = env.ddr.peek(fresh);
      if (landed.tag != tag_under('0, '0, fresh, w.data[0]))
        env.error($sformatf("%s: KEY_LOAD without staging after the reset did not load zero keys",
                            label));
    end
    env.release_slot(1, 0);
    env.sb.unfuzz_slot(1);
  endtask

  task run();
    int slots[$] = '{1, 2, 3, 4};
    map = new(name);
    map.env = env;
    map.build_map();
    watching = 1'b1;
    fork
      watch_dn_ready();
    join_none
    foreach (slots[i]) begin
      k1[slots[i]] = random_key();
      k2[slots[i]] = random_key();
      env.bind_slot(slots[i], slots[i]);
      env.load_key(slots[i], k1[slots[i]], k2[slots[i]]);
      make_pool(slots[i], 16);
    end
    env.ddr.read_latency = 60;
    env.ddr.jitter = 40;
    dirty(1'b1);
    reset_and_check("reset of 8 cycles", 1'b0);

    // the same keys again, so that the lines written before pass
    foreach (slots[i]) begin
      env.bind_slot(slots[i], slots[i]);
      env.load_key(slots[i], k1[slots[i]], k2[slots[i]]);
    end
    dirty(1'b0);
    reset_and_check("reset pulse of 4 ns between two clock edges", 1'b1);
    foreach (slots[i]) begin
      env.bind_slot(slots[i], slots[i]);
      env.load_key(slots[i], k1[slots[i]], k2[slots[i]]);
    end
    for (int p = 0; p < 4; p++) traffic(p, 100, slots, 50, 15, 4, 1);
    finish();
    watching = 1'b0;
  endtask

  function smie_blk_t random_key();
    return smie_blk_t'({$urandom(), $urandom(), $urandom(), $urandom()});
  endfunction

  function bit [63:0] tag_under(smie_blk_t k1, smie_blk_t k2, smie_line_addr_t line,
                                bit [511:0] data);
    smie_blk_t rk1[11], rk2[11];
    smie_aes::expand(k1, rk1);
    smie_aes::expand(k2, rk2);
    return smie_aes::line_tag(rk1, rk2, line, data);
  endfunction

  task wait_answer(smie_axi_item item, string what);
    longint start = env.ctl.cycle;
    while (!item.resp_done && env.ctl.cycle - start < longint'(env.hang_limit)) env.cycles(1);
    if (!item.resp_done) env.error($sformatf("%s never answered", what));
  endtask

  function void expect_refused(smie_axi_item item, string what);
    if (!item.resp_done) env.error($sformatf("%s not answered", what));
    else if (item.resp != 2'b10 || (!item.is_write && (item.rdata != '0 || item.poison)))
      env.error($sformatf("%s: resp %0d poison %0d, expected a refusal (SLVERR, zero data, poison 0)",
                          what, item.resp, item.poison));
  endfunction
endclass

// every register write seen by a read whose setup phase is the next cycle
class smie_back_to_back_test extends smie_regs_test;
  smie_apb_access chain[$];

  function new(string name);
    super.new(name);
  endfunction

  function void add_write(int page, bit [11:0] offset, bit [31:0] data);
    smie_apb_access a = new(1'b1, page, offset, data);
    chain.push_back(a);
  endfunction

  function smie_apb_access add_read(int page, bit [11:0] offset);
    smie_apb_access a = new(1'b0, page, offset);
    chain.push_back(a);
    return a;
  endfunction

  function smie_apb_access add_poll(int page);
    smie_apb_access a = new(1'b0, page, REG_CMD_STATUS, '0, 1'b1);
    chain.push_back(a);
    return a;
  endfunction

  // runs the chain, and fails it unless every access phase is two cycles after the last one
  task run_chain(string what);
    env.apb.back_to_back(chain);
    foreach (chain[i]) begin
      if (chain[i].slverr)
        env.error($sformatf("%s: PSLVERR at page %0d offset %03h", what, chain[i].page,
                            chain[i].offset));
      if (i > 0 && chain[i].first_cycle != chain[i-1].cycle + 2)
        env.error($sformatf("%s: access %0d in cycle %0d, the one before in %0d", what, i,
                            chain[i].first_cycle, chain[i-1].cycle));
    end
    chain.delete();
  endtask

  function void expect_data(smie_apb_access a, bit [31:0] expected, string what);
    if (a.rdata != expected)
      env.error($sformatf("%s: page %0d offset %03h reads %h, expected %h", what, a.page, a.offset,
                          a.rdata, expected));
  endfunction

  // the command was seen BUSY by the read just after its write, and completed with the code
  function void expect_command(smie_apb_access poll, int code, string what);
    bit [31:0] busy = CMD_STATUS_BUSY_MASK | 32'(STATUS_BUSY);
    if (poll.first_rdata != busy)
      env.error($sformatf("%s: CMD_STATUS reads %h just after CMD, expected %h", what,
                          poll.first_rdata, busy));
    expect_data(poll, 32'(code), what);
  endfunction

  task check_clear(int dropped);
    smie_apb_access status, drops;
    add_write(1, REG_FAULT_STATUS, FAULT_STATUS_OVERFLOW_MASK);
    status = add_read(1, REG_FAULT_STATUS);
    drops = add_read(1, REG_FAULT_DROPS);
    run_chain("overflow clear");
    $display("top_back_to_back: %0d drops, FAULT_STATUS %h and FAULT_DROPS %h after the clear",
             dropped, status.rdata, drops.rdata);
    expect_data(status, 32'd16, "overflow clear");
    expect_data(drops, 32'd0, "overflow clear");
  endtask

  // each pop seen in the status and record registers by the reads just after BUSY clears
  task check_pops(int queued);
    for (int left = queued - 1; left >= 0; left--) begin
      smie_apb_access poll, status, info, addr_lo, addr_hi;
      smie_fault_rec found;
      smie_line_addr_t line;
      add_write(1, REG_CMD, 32'(CMD_FAULT_POP));
      poll = add_poll(1);
      status = add_read(1, REG_FAULT_STATUS);
      info = add_read(1, REG_FAULT_INFO);
      addr_lo = add_read(1, REG_FAULT_ADDR_LO);
      addr_hi = add_read(1, REG_FAULT_ADDR_HI);
      run_chain("fault_pop");
      expect_command(poll, int'(STATUS_OK), "fault_pop");
      expect_data(status, FAULT_STATUS_OVERFLOW_MASK | 32'(left), "fault_pop");
      line = {addr_hi.rdata[7:0], addr_lo.rdata[31:6]};
      if (!info.rdata[31])
        env.error($sformatf("fault_pop: no valid record with %0d left", left));
      else if (!env.model.pop_match(1, line, int'(info.rdata[5:0]), int'(info.rdata[14:8]),
                                    int'(info.rdata[18:16]), found))
        env.error($sformatf("fault_pop: unexpected record line %0h info %h", line, info.rdata));
    end
  endtask

  task check_irq_clear();
    smie_apb_access enable, raised, cleared, status, drops;
    add_write(1, REG_IRQ_ENABLE, IRQ_ENABLE_FAULT_MASK);
    enable = add_read(1, REG_IRQ_ENABLE);
    raised = add_read(1, REG_IRQ_STATUS);
    add_write(1, REG_FAULT_STATUS, FAULT_STATUS_OVERFLOW_MASK);
    cleared = add_read(1, REG_IRQ_STATUS);
    status = add_read(1, REG_FAULT_STATUS);
    drops = add_read(1, REG_FAULT_DROPS);
    run_chain("interrupt clear");
    expect_data(enable, IRQ_ENABLE_FAULT_MASK, "interrupt clear");
    expect_data(raised, IRQ_STATUS_FAULT_MASK, "interrupt clear");
    expect_data(cleared, 32'd0, "interrupt clear");
    expect_data(status, 32'd0, "interrupt clear");
    expect_data(drops, 32'd0, "interrupt clear");
    env.cycles(2);
    if (env.apb.vif.irq[1] !== 1'b0) env.error("irq of domain 1 still raised after the clear");
    add_write(1, REG_IRQ_ENABLE, 32'd0);
    enable = add_read(1, REG_IRQ_ENABLE);
    run_chain("interrupt disable");
    expect_data(enable, 32'd0, "interrupt disable");
  endtask

  // every writable bit toggled, each write read back at once
  task check_writable(int page, smie_reg_entry regs[$]);
    bit [31:0] values[int];
    smie_apb_access reads[int];
    for (int round = 0; round < 2; round++) begin
      foreach (regs[i]) begin
        if (regs[i].writable == 0) continue;
        if (round == 0) values[i] = $urandom();
        else values[i] = ~values[i];
        add_write(page, regs[i].offset, values[i]);
        reads[i] = add_read(page, regs[i].offset);
      end
      run_chain($sformatf("writable registers of page %0d", page));
      foreach (regs[i])
        if (regs[i].writable != 0)
          expect_data(reads[i], values[i] & regs[i].writable, regs[i].name);
    end
  endtask

  task check_slot_status();
    smie_apb_access own, other, host;
    add_write(1, REG_ARG_SLOT, 32'd1);
    own = add_read(1, REG_SLOT_STATUS);
    add_write(1, REG_ARG_SLOT, 32'd2);
    other = add_read(1, REG_SLOT_STATUS);
    add_write(HOST_PAGE, REG_ARG_SLOT, 32'd1);
    host = add_read(HOST_PAGE, REG_SLOT_STATUS);
    run_chain("SLOT_STATUS");
    expect_data(own, 32'h101, "SLOT_STATUS of slot 1 on page 1");
    expect_data(other, 32'd0, "SLOT_STATUS of unbound slot 2");
    expect_data(host, 32'h101, "SLOT_STATUS of slot 1 on the host page");
  endtask

  task check_port_weight();
    smie_apb_access port_poll, port_weight, maint_poll, maint_weight;
    int weight = $urandom_range(2, 255);
    int maint = $urandom_range(2, 255);
    add_write(HOST_PAGE, REG_ARG_PORT, 32'd2);
    add_write(HOST_PAGE, REG_ARG_WEIGHT, 32'(weight));
    add_write(HOST_PAGE, REG_CMD, 32'(CMD_PORT_WEIGHT));
    port_poll = add_poll(HOST_PAGE);
    port_weight = add_read(HOST_PAGE, REG_PORT_WEIGHT_2);
    add_write(HOST_PAGE, REG_ARG_PORT, 32'(ARG_PORT_MAINT));
    add_write(HOST_PAGE, REG_ARG_WEIGHT, 32'(maint));
    add_write(HOST_PAGE, REG_CMD, 32'(CMD_PORT_WEIGHT));
    maint_poll = add_poll(HOST_PAGE);
    maint_weight = add_read(HOST_PAGE, REG_MAINT_WEIGHT);
    run_chain("port_weight");
    expect_command(port_poll, int'(STATUS_OK), "port_weight of port 2");
    expect_data(port_weight, 32'(weight), "PORT_WEIGHT_2");
    expect_command(maint_poll, int'(STATUS_OK), "port_weight of the maintenance source");
    expect_data(maint_weight, 32'(maint), "MAINT_WEIGHT");
    env.port_weight(2, WEIGHT_RESET);
    env.port_weight(ARG_PORT_MAINT, WEIGHT_RESET);
  endtask

  // a bound slot seen at once, a loaded key usable by the next command, a release seen at once
  task check_key_commands();
    int slot = 9;
    int domain = 2;
    smie_apb_access bind_poll, bound, load_poll, init_poll, release_poll, released;
    smie_line_addr_t line = region(slot, 0);
    smie_blk_t k1 = smie_blk_t'({$urandom(), $urandom(), $urandom(), $urandom()});
    smie_blk_t k2 = smie_blk_t'({$urandom(), $urandom(), $urandom(), $urandom()});

    add_write(HOST_PAGE, REG_ARG_SLOT, 32'(slot));
    add_write(HOST_PAGE, REG_ARG_DOMAIN, 32'(domain));
    add_write(HOST_PAGE, REG_ARG_WEIGHT, 32'd4);
    add_write(HOST_PAGE, REG_ARG_MAX_RD, 32'd24);
    add_write(HOST_PAGE, REG_ARG_MAX_WR, 32'd12);
    add_write(HOST_PAGE, REG_CMD, 32'(CMD_SLOT_BIND));
    bind_poll = add_poll(HOST_PAGE);
    bound = add_read(HOST_PAGE, REG_SLOT_STATUS);
    run_chain("slot_bind");
    expect_command(bind_poll, int'(STATUS_OK), "slot_bind");
    expect_data(bound, 32'h201, "SLOT_STATUS after slot_bind");
    env.model.bind_slot(slot, domain, 4, 24, 12);

    add_write(domain, REG_ARG_SLOT, 32'(slot));
    add_write(domain, REG_ARG_BASE_LO, {line[25:0], 6'b0});
    add_write(domain, REG_ARG_BASE_HI, 32'(line[33:26]));
    add_write(domain, REG_ARG_LINES, 32'd1);
    for (int w = 0; w < 4; w++) begin
      add_write(domain, REG_KEY1_0 + 12'(4 * w), k1[32*w+:32]);
      add_write(domain, REG_KEY2_0 + 12'(4 * w), k2[32*w+:32]);
    end
    add_write(domain, REG_CMD, 32'(CMD_KEY_LOAD));
    load_poll = add_poll(domain);
    add_write(domain, REG_CMD, 32'(CMD_INIT_RANGE));
    init_poll = add_poll(domain);
    run_chain("key_load and init_range");
    expect_command(load_poll, int'(STATUS_OK), "key_load");
    expect_command(init_poll, int'(STATUS_OK), "init_range just after key_load");
    env.model.load_key(slot, k1, k2);
    if (init_poll.rdata == 32'(STATUS_OK)) env.model.init_line(slot, line);
    void'(env.read(0, slot, line, 1));
    env.wait_idle();

    env.sb.fuzz_slot(slot);
    add_write(HOST_PAGE, REG_CMD, 32'(CMD_SLOT_RELEASE));
    release_poll = add_poll(HOST_PAGE);
    released = add_read(HOST_PAGE, REG_SLOT_STATUS);
    run_chain("slot_release");
    expect_command(release_poll, int'(STATUS_OK), "slot_release");
    expect_data(released, 32'd0, "SLOT_STATUS after slot_release");
    env.model.release_slot(slot);
  endtask

  task run();
    int dropped;
    build_map();
    env.setup_slot(1, 1);
    make_pool(1, 20);
    foreach (pools[1][i]) env.flip(pools[1][i], '{25 * i}, '{});

    // 18 records for 16 places, nothing popped
    for (int i = 0; i < 18; i++) void'(env.read(i % 4, 1, pools[1][i], i % 3));
    env.wait_idle();
    dropped = int'(env.model.drops[1]);
    if (dropped != 2) env.error($sformatf("the model dropped %0d records, expected 2", dropped));
    expect_reg(1, REG_FAULT_STATUS, FAULT_STATUS_OVERFLOW_MASK | 32'd16, "full queue");
    expect_reg(1, REG_FAULT_DROPS, 32'(dropped), "drops before the clear");
    check_clear(dropped);

    // two more drops, then the queue popped empty and the overflow cleared
    for (int i = 18; i < 20; i++) void'(env.read(i % 4, 1, pools[1][i], 0));
    env.wait_idle();
    expect_reg(1, REG_FAULT_DROPS, 32'(int'(env.model.drops[1]) - dropped), "drops after the clear");
    check_pops(16);
    check_irq_clear();
    if (env.model.faults[1].size() != int'(env.model.drops[1]))
      env.error($sformatf("%0d records neither popped nor dropped, expected %0d",
                          env.model.faults[1].size(), env.model.drops[1]));
    forget_records(1);

    check_writable(1, page_regs);
    check_writable(HOST_PAGE, page_regs);
    check_writable(HOST_PAGE, host_regs);
    add_write(HOST_PAGE, REG_SCRUB_CTRL, 32'd0);
    run_chain("scrubber off");
    check_slot_status();
    check_port_weight();
    check_key_commands();
    finish();
  endtask
endclass
