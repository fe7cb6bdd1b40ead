class smie_apb_access;
  bit        write;
  int        page;
  bit [11:0] offset;
  bit [31:0] wdata;

  // a read of CMD_STATUS repeated until BUSY reads zero
  bit        until_idle;

  bit [31:0] rdata;
  bit [31:0] first_rdata;
  bit        slverr;
  longint    first_cycle;
  longint    cycle;
  int        reads;

  function new(bit is_write, int at_page, bit [11:0] at_offset, bit [31:0] data = '0,
               bit poll = 1'b0);
    write = is_write;
    page = at_page;
    offset = at_offset;
    wdata = data;
    until_idle = poll;
  endfunction
endclass

class smie_apb_driver;
  virtual smie_tb_apb_if vif;
  virtual smie_tb_ctl_if ctl;
  semaphore lock;
  int max_wait_cycles = 5000;
  int max_poll = 5000;
  int errors;
  longint done_cycle;

  // cycles the last access waited for PREADY, and the most since a test cleared it
  int last_wait;
  int most_wait;

  // a reset ends the access in progress and every later one until the caller clears this
  bit aborted;

  function new(virtual smie_tb_apb_if apb_vif, virtual smie_tb_ctl_if ctl_vif);
    vif  = apb_vif;
    ctl  = ctl_vif;
    lock = new(1);
  endfunction

  function void idle();
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = 1'b0;
    vif.paddr = '0;
    vif.pwdata = '0;
  endfunction

  // setup phase at the next edge, access phase until pready
  task access (bit write, int page, bit [11:0] offset, bit [31:0] wdata, output bit [31:0] rdata,
               output bit slverr);
    lock.get();
    @(posedge vif.clk);
    #1;
    phases(write, page, offset, wdata, rdata, slverr);
    if (aborted) return;
    idle();
    lock.put();
  endtask

  // accesses with no idle cycle between them, each setup phase in the cycle after the last
  // access phase
  task back_to_back(smie_apb_access accesses[$]);
    lock.get();
    @(posedge vif.clk);
    #1;
    foreach (accesses[i]) begin
      smie_apb_access a = accesses[i];
      a.reads = 0;
      do begin
        phases(a.write, a.page, a.offset, a.wdata, a.rdata, a.slverr);
        if (aborted) return;
        if (a.reads == 0) begin
          a.first_rdata = a.rdata;
          a.first_cycle = done_cycle;
        end
        a.cycle = done_cycle;
        a.reads++;
      end while (a.until_idle && (a.rdata & CMD_STATUS_BUSY_MASK) != 0 && a.reads < max_poll);
      if (a.until_idle && (a.rdata & CMD_STATUS_BUSY_MASK) != 0) begin
        $display("ERROR apb: page %0d still busy after %0d polls", a.page, max_poll);
        errors++;
      end
    end
    idle();
    lock.put();
  endtask

  // one access from a setup phase driven now, left in its access phase just after the edge
  // that ends it
  task phases(bit write, int page, bit [11:0] offset, bit [31:0] wdata, output bit [31:0] rdata,
              output bit slverr);
    int waited = 0;
    rdata  = '0;
    slverr = 1'b0;
    if (aborted || ctl.rst_n !== 1'b1) begin
      abort();
      return;
    end
    vif.psel = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite = write;
    vif.paddr = {3'(page), offset};
    vif.pwdata = wdata;
    @(posedge vif.clk);
    #1;
    vif.penable = 1'b1;
    forever begin
      @(negedge vif.clk);
      if (ctl.rst_n !== 1'b1) begin
        abort();
        return;
      end
      if (vif.pready === 1'b1) break;
      waited++;
      if (waited == max_wait_cycles) begin
        $display("ERROR apb: no pready after %0d cycles at page %0d offset %03h", waited, page,
                 offset);
        errors++;
        break;
      end
    end
    rdata  = vif.prdata;
    slverr = vif.pslverr;
    done_cycle = ctl.cycle;
    last_wait = waited;
    if (waited > most_wait) most_wait = waited;
    @(posedge vif.clk);
    #1;
  endtask

  function void abort();
    aborted = 1'b1;
    idle();
    lock.put();
  endfunction

  task write(int page, bit [11:0] offset, bit [31:0] data);
    bit [31:0] unused;
    bit slverr;
    access (1'b1, page, offset, data, unused, slverr);
    if (slverr) begin
      $display("ERROR apb: pslverr on write page %0d offset %03h", page, offset);
      errors++;
    end
  endtask

  task read(int page, bit [11:0] offset, output bit [31:0] data);
    bit slverr;
    access (1'b0, page, offset, '0, data, slverr);
    if (slverr) begin
      $display("ERROR apb: pslverr on read page %0d offset %03h", page, offset);
      errors++;
    end
  endtask

  // start a command and poll until busy clears
  task command(int page, int opcode, output int status);
    bit [31:0] value;
    write(page, REG_CMD, 32'(opcode));
    for (int i = 0; i < max_poll; i++) begin
      read(page, REG_CMD_STATUS, value);
      if (aborted) begin
        status = -1;
        return;
      end
      if ((value & CMD_STATUS_BUSY_MASK) == 0) begin
        status = int'(value & CMD_STATUS_CODE_MASK);
        return;
      end
    end
    $display("ERROR apb: command %0d on page %0d still busy after %0d polls", opcode, page,
             max_poll);
    errors++;
    status = -1;
  endtask

  task key_load(int page, int slot, smie_blk_t k1, smie_blk_t k2, output int status);
    for (int w = 0; w < 4; w++) begin
      write(page, REG_KEY1_0 + 12'(4 * w), k1[32*w+:32]);
      write(page, REG_KEY2_0 + 12'(4 * w), k2[32*w+:32]);
    end
    write(page, REG_ARG_SLOT, 32'(slot));
    command(page, int'(CMD_KEY_LOAD), status);
  endtask

  task slot_bind(int page, int slot, int domain, int weight, int max_rd, int max_wr,
                 output int status);
    write(page, REG_ARG_SLOT, 32'(slot));
    write(page, REG_ARG_DOMAIN, 32'(domain));
    write(page, REG_ARG_WEIGHT, 32'(weight));
    write(page, REG_ARG_MAX_RD, 32'(max_rd));
    write(page, REG_ARG_MAX_WR, 32'(max_wr));
    command(page, int'(CMD_SLOT_BIND), status);
  endtask

  task slot_release(int page, int slot, output int status);
    write(page, REG_ARG_SLOT, 32'(slot));
    command(page, int'(CMD_SLOT_RELEASE), status);
  endtask

  task port_weight(int port, int weight, output int status);
    write(HOST_PAGE, REG_ARG_PORT, 32'(port));
    write(HOST_PAGE, REG_ARG_WEIGHT, 32'(weight));
    command(HOST_PAGE, int'(CMD_PORT_WEIGHT), status);
  endtask

  task fault_pop(int page, output int status, output bit valid, output smie_line_addr_t line,
                 output int slot, output int syndrome, output int kind);
    bit [31:0] lo, hi, info;
    command(page, int'(CMD_FAULT_POP), status);
    read(page, REG_FAULT_ADDR_LO, lo);
    read(page, REG_FAULT_ADDR_HI, hi);
    read(page, REG_FAULT_INFO, info);
    valid = info[31];
    line = {hi[7:0], lo[31:6]};
    slot = int'(info[5:0]);
    syndrome = int'(info[14:8]);
    kind = int'(info[18:16]);
  endtask

  task set_range_args(int page, int slot, bit [39:0] base, int unsigned lines);
    write(page, REG_ARG_SLOT, 32'(slot));
    write(page, REG_ARG_BASE_LO, base[31:0]);
    write(page, REG_ARG_BASE_HI, 32'(base[39:32]));
    write(page, REG_ARG_LINES, lines);
  endtask

  task init_range(int page, int slot, bit [39:0] base, int unsigned lines, output int status);
    set_range_args(page, slot, base, lines);
    command(page, int'(CMD_INIT_RANGE), status);
  endtask

  task scrub_region(int page, int slot, bit [39:0] base, int unsigned lines, output int status);
    set_range_args(page, slot, base, lines);
    command(page, int'(CMD_SCRUB_REGION), status);
  endtask

  task correct(int page, int slot, bit [39:0] addr, int max_weight, output int status,
               output int result);
    bit [31:0] value;
    write(page, REG_ARG_SLOT, 32'(slot));
    write(page, REG_ARG_BASE_LO, addr[31:0]);
    write(page, REG_ARG_BASE_HI, 32'(addr[39:32]));
    write(page, REG_ARG_MAX_WEIGHT, 32'(max_weight));
    command(page, int'(CMD_CORRECT), status);
    read(page, REG_CORRECT_RESULT, value);
    result = int'(value & CORRECT_RESULT_CODE_MASK);
  endtask
endclass
