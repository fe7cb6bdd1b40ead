module smie_dnport_utb
  import smie_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input int unsigned cycle
);

  // a test holds a channel for at most 200 cycles (the write limit), 10x margin
  localparam int unsigned TIMEOUT = 2000;

  int unsigned errors;

  `include "smie_ingress_tb_common.svh"

  typedef struct {
    logic [ID_W-1:0]   id;
    logic [ADDR_W-1:0] addr;
    logic [LEN_W-1:0]  len;
    logic [2:0]        size;
    logic [1:0]        burst;
  } dn_addr_seen_t;

  typedef struct {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    logic              last;
    logic [TAG_W-1:0]  user;
  } dn_w_seen_t;

  typedef struct {
    smie_mac_in_t    line;
    logic            cpl;
    logic [OP_W-1:0] cpl_op;
  } dn_rline_seen_t;

  typedef struct {
    logic [DOMAIN_W-1:0] domain;
    smie_fault_t         record;
  } dn_fault_seen_t;

  localparam int unsigned DN_AR_CREDITS = 16;

  logic         [    ID_W-1:0] m_axi_awid;
  logic         [  ADDR_W-1:0] m_axi_awaddr;
  logic         [   LEN_W-1:0] m_axi_awlen;
  logic         [         2:0] m_axi_awsize;
  logic         [         1:0] m_axi_awburst;
  logic                        m_axi_awvalid;
  logic                        m_axi_awready;
  logic         [  DATA_W-1:0] m_axi_wdata;
  logic         [  STRB_W-1:0] m_axi_wstrb;
  logic                        m_axi_wlast;
  logic         [   TAG_W-1:0] m_axi_wuser;
  logic                        m_axi_wvalid;
  logic                        m_axi_wready;
  logic         [    ID_W-1:0] m_axi_bid;
  logic         [  RESP_W-1:0] m_axi_bresp;
  logic                        m_axi_bvalid;
  logic                        m_axi_bready;
  logic         [    ID_W-1:0] m_axi_arid;
  logic         [  ADDR_W-1:0] m_axi_araddr;
  logic         [   LEN_W-1:0] m_axi_arlen;
  logic         [         2:0] m_axi_arsize;
  logic         [         1:0] m_axi_arburst;
  logic                        m_axi_arvalid;
  logic                        m_axi_arready;
  logic         [    ID_W-1:0] m_axi_rid;
  logic         [  DATA_W-1:0] m_axi_rdata;
  logic         [  RESP_W-1:0] m_axi_rresp;
  logic                        m_axi_rlast;
  logic         [   TAG_W-1:0] m_axi_ruser;
  logic                        m_axi_rvalid;
  logic                        m_axi_rready;
  logic                        tweak_dnport_ar_valid;
  smie_ctx_t                   tweak_dnport_ar;
  logic                        dnport_arb_ar_credit;
  logic                        wpath_dnport_wline_valid;
  smie_wline_t                 wpath_dnport_wline;
  logic                        dnport_wpath_wline_ready;
  logic                        dnport_mac_rline_valid;
  smie_mac_in_t                dnport_mac_rline;
  logic                        mac_dnport_rline_ready;
  logic                        dnport_optable_cpl_rd_valid;
  logic         [    OP_W-1:0] dnport_optable_cpl_rd_op;
  logic                        dnport_optable_cpl_wr_valid;
  logic         [    OP_W-1:0] dnport_optable_cpl_wr_op;
  logic                        dnport_faultq_valid;
  logic         [DOMAIN_W-1:0] dnport_faultq_domain;
  smie_fault_t                 dnport_faultq_record;

  smie_dnport u_dnport (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .m_axi_awid                 (m_axi_awid),
      .m_axi_awaddr               (m_axi_awaddr),
      .m_axi_awlen                (m_axi_awlen),
      .m_axi_awsize               (m_axi_awsize),
      .m_axi_awburst              (m_axi_awburst),
      .m_axi_awvalid              (m_axi_awvalid),
      .m_axi_awready              (m_axi_awready),
      .m_axi_wdata                (m_axi_wdata),
      .m_axi_wstrb                (m_axi_wstrb),
      .m_axi_wlast                (m_axi_wlast),
      .m_axi_wuser                (m_axi_wuser),
      .m_axi_wvalid               (m_axi_wvalid),
      .m_axi_wready               (m_axi_wready),
      .m_axi_bid                  (m_axi_bid),
      .m_axi_bresp                (m_axi_bresp),
      .m_axi_bvalid               (m_axi_bvalid),
      .m_axi_bready               (m_axi_bready),
      .m_axi_arid                 (m_axi_arid),
      .m_axi_araddr               (m_axi_araddr),
      .m_axi_arlen                (m_axi_arlen),
      .m_axi_arsize               (m_axi_arsize),
      .m_axi_arburst              (m_axi_arburst),
      .m_axi_arvalid              (m_axi_arvalid),
      .m_axi_arready              (m_axi_arready),
      .m_axi_rid                  (m_axi_rid),
      .m_axi_rdata                (m_axi_rdata),
      .m_axi_rresp                (m_axi_rresp),
      .m_axi_rlast                (m_axi_rlast),
      .m_axi_ruser                (m_axi_ruser),
      .m_axi_rvalid               (m_axi_rvalid),
      .m_axi_rready               (m_axi_rready),
      .tweak_dnport_ar_valid      (tweak_dnport_ar_valid),
      .tweak_dnport_ar            (tweak_dnport_ar),
      .dnport_arb_ar_credit       (dnport_arb_ar_credit),
      .wpath_dnport_wline_valid   (wpath_dnport_wline_valid),
      .wpath_dnport_wline         (wpath_dnport_wline),
      .dnport_wpath_wline_ready   (dnport_wpath_wline_ready),
      .dnport_mac_rline_valid     (dnport_mac_rline_valid),
      .dnport_mac_rline           (dnport_mac_rline),
      .mac_dnport_rline_ready     (mac_dnport_rline_ready),
      .dnport_optable_cpl_rd_valid(dnport_optable_cpl_rd_valid),
      .dnport_optable_cpl_rd_op   (dnport_optable_cpl_rd_op),
      .dnport_optable_cpl_wr_valid(dnport_optable_cpl_wr_valid),
      .dnport_optable_cpl_wr_op   (dnport_optable_cpl_wr_op),
      .dnport_faultq_valid        (dnport_faultq_valid),
      .dnport_faultq_domain       (dnport_faultq_domain),
      .dnport_faultq_record       (dnport_faultq_record),
      .dnport_maint_bdone_valid   (),
      .dnport_maint_bdone_kind    ()
  );

  ready_mode_e               dn_ar_ready_mode;
  ready_mode_e               dn_aw_ready_mode;
  ready_mode_e               dn_w_ready_mode;
  ready_mode_e               dn_mac_ready_mode;
  dn_addr_seen_t             dn_ar_seen        [$];
  dn_addr_seen_t             dn_aw_seen        [$];
  dn_w_seen_t                dn_w_seen         [$];
  dn_rline_seen_t            dn_rlines         [$];
  logic           [OP_W-1:0] dn_cpl_wr         [$];
  dn_fault_seen_t            dn_faults         [$];
  int unsigned               dn_credits;
  int unsigned               dn_ar_pushed;
  int unsigned               dn_stray_cpl;

  always @(negedge clk) begin
    m_axi_arready          <= ready_value(dn_ar_ready_mode);
    m_axi_awready          <= ready_value(dn_aw_ready_mode);
    m_axi_wready           <= ready_value(dn_w_ready_mode);
    mac_dnport_rline_ready <= ready_value(dn_mac_ready_mode);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (m_axi_arvalid && m_axi_arready) begin
        dn_ar_seen.push_back('{m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst});
      end
      if (m_axi_awvalid && m_axi_awready) begin
        dn_aw_seen.push_back('{m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst});
      end
      if (m_axi_wvalid && m_axi_wready) begin
        dn_w_seen.push_back('{m_axi_wdata, m_axi_wstrb, m_axi_wlast, m_axi_wuser});
      end
      if (dnport_mac_rline_valid && mac_dnport_rline_ready) begin
        dn_rlines.push_back('{dnport_mac_rline, dnport_optable_cpl_rd_valid,
                            dnport_optable_cpl_rd_op});
      end else if (dnport_optable_cpl_rd_valid) begin
        dn_stray_cpl++;
      end
      if (dnport_optable_cpl_wr_valid) begin
        dn_cpl_wr.push_back(dnport_optable_cpl_wr_op);
      end
      if (dnport_faultq_valid) begin
        dn_faults.push_back('{dnport_faultq_domain, dnport_faultq_record});
      end
      if (dnport_arb_ar_credit) begin
        dn_credits++;
      end
    end
  end

  task automatic dn_reset_inputs();
    m_axi_bid                = '0;
    m_axi_bresp              = RESP_OKAY;
    m_axi_bvalid             = 1'b0;
    m_axi_rid                = '0;
    m_axi_rdata              = '0;
    m_axi_rresp              = RESP_OKAY;
    m_axi_rlast              = 1'b1;
    m_axi_ruser              = '0;
    m_axi_rvalid             = 1'b0;
    tweak_dnport_ar_valid    = 1'b0;
    tweak_dnport_ar          = '0;
    wpath_dnport_wline_valid = 1'b0;
    wpath_dnport_wline       = '0;
    dn_ar_ready_mode         = READY_ALWAYS;
    dn_aw_ready_mode         = READY_ALWAYS;
    dn_w_ready_mode          = READY_ALWAYS;
    dn_mac_ready_mode        = READY_ALWAYS;
    dn_ar_seen.delete();
    dn_aw_seen.delete();
    dn_w_seen.delete();
    dn_rlines.delete();
    dn_cpl_wr.delete();
    dn_faults.delete();
    dn_credits   = 0;
    dn_ar_pushed = 0;
    dn_stray_cpl = 0;
  endtask

  function automatic smie_ctx_t dn_ctx(input smie_op_kind_e kind, input int unsigned op,
                                       input int unsigned slot, input int unsigned domain,
                                       input logic [LINE_W-1:0] line);
    smie_ctx_t ctx;
    ctx        = '0;
    ctx.kind   = kind;
    ctx.op     = OP_W'(op);
    ctx.slot   = SLOT_W'(slot);
    ctx.domain = DOMAIN_W'(domain);
    ctx.line   = line;
    return ctx;
  endfunction

  // the arbiter side holds the ar fifo credits
  task automatic dn_ar_push(input smie_ctx_t ctx);
    int unsigned start;
    @(negedge clk);
    start = cycle;
    while (dn_ar_pushed - dn_credits >= DN_AR_CREDITS && (cycle - start) < TIMEOUT) begin
      @(negedge clk);
    end
    check_wait(dn_ar_pushed - dn_credits < DN_AR_CREDITS, "dn_ar_push: wait for an ar credit",
               start);
    tweak_dnport_ar_valid = 1'b1;
    tweak_dnport_ar       = ctx;
    dn_ar_pushed++;
    @(negedge clk);
    tweak_dnport_ar_valid = 1'b0;
  endtask

  task automatic dn_r_send(input int unsigned op, input logic [DATA_W-1:0] data,
                           input logic [TAG_W-1:0] tag, input logic [RESP_W-1:0] resp);
    @(negedge clk);
    m_axi_rid    = OP_W'(op);
    m_axi_rdata  = data;
    m_axi_ruser  = tag;
    m_axi_rresp  = resp;
    m_axi_rlast  = 1'b1;
    m_axi_rvalid = 1'b1;
    handshake(m_axi_rvalid, m_axi_rready, "dn_r_send: wait for rready");
  endtask

  task automatic dn_b_send(input int unsigned op, input logic [RESP_W-1:0] resp);
    @(negedge clk);
    m_axi_bid    = OP_W'(op);
    m_axi_bresp  = resp;
    m_axi_bvalid = 1'b1;
    handshake(m_axi_bvalid, m_axi_bready, "dn_b_send: wait for bready");
  endtask

  task automatic dn_wline_send(input smie_ctx_t ctx, input logic [DATA_W-1:0] data,
                               input logic [TAG_W-1:0] tag);
    @(negedge clk);
    wpath_dnport_wline_valid = 1'b1;
    wpath_dnport_wline.ctx   = ctx;
    wpath_dnport_wline.data  = data;
    wpath_dnport_wline.tag   = tag;
    handshake(wpath_dnport_wline_valid, dnport_wpath_wline_ready,
              "dn_wline_send: wait for the write line ready");
  endtask

  function automatic logic [TAG_W-1:0] dn_tag(input int unsigned seed);
    return {32'(seed) * 32'h85eb_ca6b, ~32'(seed)};
  endfunction

  // ar fields, credits, slot lookup and read completion by kind
  task automatic test_dn_reads();
    smie_op_kind_e kinds[4] = '{OP_READ, OP_PWRITE, OP_SCRUB, OP_RAW};
    int unsigned   order[4] = '{12, 10, 13, 11};
    int unsigned   seen;
    dn_ar_ready_mode = READY_RANDOM;
    for (int k = 0; k < 4; k++) begin
      dn_ar_push(dn_ctx(kinds[k], 10 + k, 3 + k, 1, LINE_W'(34'h3_0000_0000 + k)));
    end
    wait_cycles(30);
    check(dn_ar_seen.size() == 4 && dn_credits == 4, "four ar issued, four credits back");
    for (int k = 0; k < dn_ar_seen.size(); k++) begin
      check(
          dn_ar_seen[k].id == ID_W'(10 + k)
            && dn_ar_seen[k].addr == {LINE_W'(34'h3_0000_0000 + k), 6'd0}
            && dn_ar_seen[k].len == '0 && dn_ar_seen[k].size == 3'd6 && dn_ar_seen[k].burst == 2'b01,
          $sformatf("ar %0d fields", k));
    end
    for (int k = 0; k < 4; k++) begin
      dn_r_send(order[k], pattern(300 + order[k]), dn_tag(order[k]),
                order[k] == 11 ? RESP_SLVERR : RESP_OKAY);
    end
    seen = 0;
    while (dn_rlines.size() < 4 && seen < TIMEOUT) begin
      @(posedge clk);
      seen++;
    end
    wait_cycles(4);
    check(dn_rlines.size() == 4, "four lines to the mac");
    for (int k = 0; k < dn_rlines.size(); k++) begin
      smie_mac_in_t line = dn_rlines[k].line;
      int unsigned  op = order[k];
      check(line.op == OP_W'(op) && line.data == pattern(300 + op) && line.stored_tag == dn_tag(op
            ) && line.slot == SLOT_W'(op - 7) && line.dn_err == (op == 11) && !line.merged,
            $sformatf("line of op %0d", op));
      check(
          dn_rlines[k].cpl == (op != 11) && (!dn_rlines[k].cpl || dn_rlines[k].cpl_op == OP_W'(op)),
          $sformatf("read completion of op %0d", op));
    end
    check(dn_stray_cpl == 0, "no completion without an accepted line");
  endtask

  // at most 128 reads between ar and r
  task automatic test_dn_read_limit();
    int unsigned total = 140;
    int unsigned count;
    fork
      for (int k = 0; k < int'(total); k++) begin
        dn_ar_push(dn_ctx(OP_READ, k, 1, 1, LINE_W'(k)));
      end
      begin
        wait_cycles(400);
        check(dn_ar_seen.size() == DN_RD_MAX, $sformatf(
              "ar stops at the limit, %0d issued", dn_ar_seen.size()));
        check(m_axi_arvalid == 1'b0, "arvalid low at the limit");
        dn_r_send(0, pattern(0), dn_tag(0), RESP_OKAY);
        wait_cycles(10);
        check(dn_ar_seen.size() == DN_RD_MAX + 1, "one more ar after one r");
        for (int k = 1; k < int'(total); k++) begin
          dn_r_send(k, pattern(k), dn_tag(k), RESP_OKAY);
        end
      end
    join
    wait_cycles(10);
    count = dn_ar_seen.size();
    check(count == total && dn_credits == total, "every read issued and credited");
    check(dn_rlines.size() == total, "every line to the mac");
  endtask

  // aw and w fields, independent channels, completions by id
  task automatic test_dn_writes();
    int unsigned order[3] = '{21, 20, 22};
    dn_aw_ready_mode = READY_NEVER;
    dn_wline_send(dn_ctx(OP_WRITE, 20, 2, 3, LINE_W'(34'h1234)), pattern(400), dn_tag(400));
    wait_cycles(6);
    check(dn_w_seen.size() == 1 && dn_aw_seen.size() == 0, "w goes ahead of a stalled aw");
    dn_aw_ready_mode = READY_RANDOM;
    dn_w_ready_mode  = READY_RANDOM;
    dn_wline_send(dn_ctx(OP_PWRITE, 21, 4, 3, LINE_W'(34'h1235)), pattern(401), dn_tag(401));
    dn_wline_send(dn_ctx(OP_WBACK, 22, 5, 3, LINE_W'(34'h1236)), pattern(402), dn_tag(402));
    wait_cycles(30);
    check(dn_aw_seen.size() == 3 && dn_w_seen.size() == 3, "three aw and three w");
    for (int k = 0; k < dn_aw_seen.size(); k++) begin
      check(
          dn_aw_seen[k].id == ID_W'(20 + k) && dn_aw_seen[k].addr == {LINE_W'(34'h1234 + k), 6'd0}
            && dn_aw_seen[k].len == '0 && dn_aw_seen[k].size == 3'd6 && dn_aw_seen[k].burst == 2'b01,
          $sformatf("aw %0d fields", k));
    end
    for (int k = 0; k < dn_w_seen.size(); k++) begin
      check(dn_w_seen[k].data == pattern(400 + k) && dn_w_seen[k].user == dn_tag(400 + k
            ) && dn_w_seen[k].strb == '1 && dn_w_seen[k].last, $sformatf("w %0d fields", k));
    end
    for (int k = 0; k < 3; k++) begin
      dn_b_send(order[k], RESP_OKAY);
    end
    wait_cycles(6);
    check(dn_cpl_wr.size() == 3, "three write completions");
    for (int k = 0; k < dn_cpl_wr.size(); k++) begin
      check(dn_cpl_wr[k] == OP_W'(order[k]), $sformatf("write completion %0d by id", k));
    end
    check(dn_faults.size() == 0, "no fault for okay responses");
  endtask

  // at most 64 writes between acceptance and b
  task automatic test_dn_write_limit();
    int unsigned total = 70;
    fork
      for (int k = 0; k < int'(total); k++) begin
        dn_wline_send(dn_ctx(OP_WRITE, 100 + k, 1, 1, LINE_W'(k)), pattern(k), dn_tag(k));
      end
      begin
        wait_cycles(200);
        check(dn_aw_seen.size() == DN_WR_MAX, $sformatf(
              "aw stops at the limit, %0d issued", dn_aw_seen.size()));
        check(!dnport_wpath_wline_ready, "write line not taken at the limit");
        dn_b_send(100, RESP_OKAY);
        wait_cycles(10);
        check(dn_aw_seen.size() == DN_WR_MAX + 1, "one more aw after one b");
        for (int k = 1; k < int'(total); k++) begin
          dn_b_send(100 + k, RESP_OKAY);
        end
      end
    join
    wait_cycles(10);
    check(dn_aw_seen.size() == total && dn_w_seen.size() == total && dn_cpl_wr.size() == total,
          "every write issued and completed");
  endtask

  // the r slice stops the downstream while the mac input is busy
  task automatic test_dn_mac_stall();
    dn_mac_ready_mode = READY_NEVER;
    for (int k = 0; k < 4; k++) begin
      dn_ar_push(dn_ctx(OP_READ, 50 + k, 7, 1, LINE_W'(50 + k)));
    end
    wait_cycles(20);
    fork
      for (int k = 0; k < 4; k++) begin
        dn_r_send(50 + k, pattern(50 + k), dn_tag(50 + k), RESP_OKAY);
      end
      begin
        wait_cycles(20);
        check(m_axi_rvalid && !m_axi_rready, "rready low while the mac input is busy");
        check(dn_rlines.size() == 0, "no line taken while the mac is busy");
        dn_mac_ready_mode = READY_RANDOM;
      end
    join
    wait_cycles(20);
    check(dn_rlines.size() == 4, "four lines after the stall");
    for (int k = 0; k < dn_rlines.size(); k++) begin
      check(dn_rlines[k].line.op == OP_W'(50 + k) && dn_rlines[k].cpl, $sformatf(
            "line %0d in order", k));
    end
  endtask

  // a downstream write error files a fault record to the slot's domain
  task automatic test_dn_write_error();
    dn_wline_send(dn_ctx(OP_WRITE, 30, 9, 5, LINE_W'(34'h2_abcd_0123)), pattern(30), dn_tag(30));
    dn_wline_send(dn_ctx(OP_INIT, 31, 10, 6, LINE_W'(34'h2_abcd_0124)), pattern(31), dn_tag(31));
    wait_cycles(10);
    dn_b_send(31, RESP_OKAY);
    dn_b_send(30, RESP_SLVERR);
    wait_cycles(6);
    check(dn_cpl_wr.size() == 2 && dn_cpl_wr[0] == 8'd31 && dn_cpl_wr[1] == 8'd30,
          "both writes complete");
    check(dn_faults.size() == 1, "one fault record");
    if (dn_faults.size() == 1) begin
      check(
          dn_faults[0].domain == 3'd5 && dn_faults[0].record.kind == FAULT_DN_WRITE
            && dn_faults[0].record.syndrome == '0 && dn_faults[0].record.slot == 6'd9
            && dn_faults[0].record.line == LINE_W'(34'h2_abcd_0123),
          "fault record fields");
    end
  endtask

endmodule
