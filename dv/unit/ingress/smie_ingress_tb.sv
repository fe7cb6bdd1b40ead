module smie_ingress_tb;
  import smie_pkg::*;

  import "DPI-C" function void smie_tb_status(input int failed);

  localparam int unsigned PORT = 2;
  // a test holds a channel or an arrival for at most 40 cycles, 50x margin
  localparam int unsigned TIMEOUT = 2000;
  localparam int unsigned WATCHDOG = 50000;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [2:0] SIZE_LINE = 3'd6;

  typedef struct {
    logic [ID_W-1:0]   id;
    logic [DATA_W-1:0] data;
    logic [RESP_W-1:0] resp;
    logic              last;
    logic              poison;
  } r_seen_t;

  typedef struct {
    logic [ID_W-1:0]   id;
    logic [RESP_W-1:0] resp;
  } b_seen_t;

  typedef struct {
    logic [WR_TRK_W-1:0] trk;
    logic [DATA_W-1:0]   data;
    logic [STRB_W-1:0]   strb;
  } wbeat_seen_t;

  logic clk = 1'b0;
  logic rst_n;
  int unsigned cycle;
  int unsigned errors;
  int unsigned passed;
  int unsigned failed;
  int unsigned test_start;
  string test_name;

  `include "smie_ingress_tb_common.svh"

  always #5 clk = ~clk;

  // ingress ports
  logic                         top_ingress_enable;
  logic        [    TIME_W-1:0] optable_ingress_time;
  logic        [      ID_W-1:0] s_axi_awid;
  logic        [    ADDR_W-1:0] s_axi_awaddr;
  logic        [     LEN_W-1:0] s_axi_awlen;
  logic        [           2:0] s_axi_awsize;
  logic        [           1:0] s_axi_awburst;
  logic        [    SLOT_W-1:0] s_axi_awuser;
  logic                         s_axi_awvalid;
  logic                         s_axi_awready;
  logic        [    DATA_W-1:0] s_axi_wdata;
  logic        [    STRB_W-1:0] s_axi_wstrb;
  logic                         s_axi_wlast;
  logic                         s_axi_wvalid;
  logic                         s_axi_wready;
  logic        [      ID_W-1:0] s_axi_bid;
  logic        [    RESP_W-1:0] s_axi_bresp;
  logic                         s_axi_bvalid;
  logic                         s_axi_bready;
  logic        [      ID_W-1:0] s_axi_arid;
  logic        [    ADDR_W-1:0] s_axi_araddr;
  logic        [     LEN_W-1:0] s_axi_arlen;
  logic        [           2:0] s_axi_arsize;
  logic        [           1:0] s_axi_arburst;
  logic        [    SLOT_W-1:0] s_axi_aruser;
  logic                         s_axi_arvalid;
  logic                         s_axi_arready;
  logic        [      ID_W-1:0] s_axi_rid;
  logic        [    DATA_W-1:0] s_axi_rdata;
  logic        [    RESP_W-1:0] s_axi_rresp;
  logic                         s_axi_rlast;
  logic                         s_axi_ruser;
  logic                         s_axi_rvalid;
  logic                         s_axi_rready;
  logic                         ingress_optable_req_valid;
  smie_req_t                    ingress_optable_req;
  logic                         optable_ingress_req_ready;
  logic                         ingress_optable_next_valid;
  logic        [    TIME_W-1:0] ingress_optable_next_time;
  logic                         next_shown_q;
  logic        [    TIME_W-1:0] next_shown_time_q;
  logic                         ingress_wpath_wbeat_valid;
  logic        [  WR_TRK_W-1:0] ingress_wpath_wbeat_trk;
  logic        [    DATA_W-1:0] ingress_wpath_wbeat_data;
  logic        [    STRB_W-1:0] ingress_wpath_wbeat_strb;
  logic                         wpath_ingress_wbeat_ready;
  logic        [NUM_RD_TRK-1:0] ingress_rverify_order_ok;
  logic                         ingress_rverify_room;
  logic                         rverify_ingress_r_valid;
  smie_rsp_t                    rverify_ingress_r;
  logic                         wpath_ingress_bmac_valid;
  smie_bresp_t                  wpath_ingress_bmac;
  logic                         wpath_ingress_bref_valid;
  smie_bresp_t                  wpath_ingress_bref;
  logic                         ingress_top_rdone_valid;
  logic        [    SLOT_W-1:0] ingress_top_rdone_slot;
  logic                         ingress_top_bdone_valid;
  logic        [    SLOT_W-1:0] ingress_top_bdone_slot;

  smie_ingress #(
      .PORT(PORT)
  ) u_ingress (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .top_ingress_enable       (top_ingress_enable),
      .optable_ingress_time     (optable_ingress_time),
      .s_axi_awid               (s_axi_awid),
      .s_axi_awaddr             (s_axi_awaddr),
      .s_axi_awlen              (s_axi_awlen),
      .s_axi_awsize             (s_axi_awsize),
      .s_axi_awburst            (s_axi_awburst),
      .s_axi_awuser             (s_axi_awuser),
      .s_axi_awvalid            (s_axi_awvalid),
      .s_axi_awready            (s_axi_awready),
      .s_axi_wdata              (s_axi_wdata),
      .s_axi_wstrb              (s_axi_wstrb),
      .s_axi_wlast              (s_axi_wlast),
      .s_axi_wvalid             (s_axi_wvalid),
      .s_axi_wready             (s_axi_wready),
      .s_axi_bid                (s_axi_bid),
      .s_axi_bresp              (s_axi_bresp),
      .s_axi_bvalid             (s_axi_bvalid),
      .s_axi_bready             (s_axi_bready),
      .s_axi_arid               (s_axi_arid),
      .s_axi_araddr             (s_axi_araddr),
      .s_axi_arlen              (s_axi_arlen),
      .s_axi_arsize             (s_axi_arsize),
      .s_axi_arburst            (s_axi_arburst),
      .s_axi_aruser             (s_axi_aruser),
      .s_axi_arvalid            (s_axi_arvalid),
      .s_axi_arready            (s_axi_arready),
      .s_axi_rid                (s_axi_rid),
      .s_axi_rdata              (s_axi_rdata),
      .s_axi_rresp              (s_axi_rresp),
      .s_axi_rlast              (s_axi_rlast),
      .s_axi_ruser              (s_axi_ruser),
      .s_axi_rvalid             (s_axi_rvalid),
      .s_axi_rready             (s_axi_rready),
      .ingress_optable_req_valid(ingress_optable_req_valid),
      .ingress_optable_req      (ingress_optable_req),
      .optable_ingress_req_ready(optable_ingress_req_ready),
      .ingress_optable_next_valid(ingress_optable_next_valid),
      .ingress_optable_next_time(ingress_optable_next_time),
      .ingress_wpath_wbeat_valid(ingress_wpath_wbeat_valid),
      .ingress_wpath_wbeat_trk  (ingress_wpath_wbeat_trk),
      .ingress_wpath_wbeat_data (ingress_wpath_wbeat_data),
      .ingress_wpath_wbeat_strb (ingress_wpath_wbeat_strb),
      .wpath_ingress_wbeat_ready(wpath_ingress_wbeat_ready),
      .ingress_rverify_order_ok (ingress_rverify_order_ok),
      .ingress_rverify_room     (ingress_rverify_room),
      .rverify_ingress_r_valid  (rverify_ingress_r_valid),
      .rverify_ingress_r        (rverify_ingress_r),
      .wpath_ingress_bmac_valid (wpath_ingress_bmac_valid),
      .wpath_ingress_bmac       (wpath_ingress_bmac),
      .wpath_ingress_bref_valid (wpath_ingress_bref_valid),
      .wpath_ingress_bref       (wpath_ingress_bref),
      .ingress_top_rdone_valid  (ingress_top_rdone_valid),
      .ingress_top_rdone_slot   (ingress_top_rdone_slot),
      .ingress_top_bdone_valid  (ingress_top_bdone_valid),
      .ingress_top_bdone_slot   (ingress_top_bdone_slot)
  );

  // test environment state
  ready_mode_e              r_ready_mode;
  ready_mode_e              b_ready_mode;
  ready_mode_e              arrival_ready_mode;
  ready_mode_e              wbeat_ready_mode;
  r_seen_t                  r_seen             [$];
  b_seen_t                  b_seen             [$];
  smie_req_t                arrivals           [$];
  int unsigned              arrival_cycles     [$];
  wbeat_seen_t              wbeats             [$];
  logic        [SLOT_W-1:0] rdone_slots        [$];
  logic        [SLOT_W-1:0] bdone_slots        [$];
  smie_rsp_t                verified           [$];

  function automatic logic [ADDR_W-1:0] line_addr(input logic [LINE_W-1:0] line,
                                                  input int unsigned offset);
    return {line, LINE_OFFSET_W'(offset)};
  endfunction

  // time base and random readies
  always @(posedge clk) begin
    cycle <= cycle + 1;
    optable_ingress_time <= optable_ingress_time + 1'b1;
  end

  always @(negedge clk) begin
    s_axi_rready              <= ready_value(r_ready_mode);
    s_axi_bready              <= ready_value(b_ready_mode);
    optable_ingress_req_ready <= ready_value(arrival_ready_mode);
    wpath_ingress_wbeat_ready <= ready_value(wbeat_ready_mode);
  end

  // monitors
  always @(posedge clk) begin
    if (rst_n) begin
      if (s_axi_rvalid && s_axi_rready) begin
        r_seen.push_back('{s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast, s_axi_ruser});
      end
      if (s_axi_bvalid && s_axi_bready) begin
        b_seen.push_back('{s_axi_bid, s_axi_bresp});
      end
      if (ingress_optable_req_valid && optable_ingress_req_ready) begin
        arrivals.push_back(ingress_optable_req);
        arrival_cycles.push_back(cycle);
        if (next_shown_q && ingress_optable_req.arrival != next_shown_time_q) begin
          check(1'b0, $sformatf("arrival at %0d handed on, next showed %0d",
                                ingress_optable_req.arrival, next_shown_time_q));
        end
        next_shown_q      <= ingress_optable_next_valid;
        next_shown_time_q <= ingress_optable_next_time;
      end
      if (ingress_wpath_wbeat_valid && wpath_ingress_wbeat_ready) begin
        wbeats.push_back('{ingress_wpath_wbeat_trk, ingress_wpath_wbeat_data,
                         ingress_wpath_wbeat_strb});
      end
      if (ingress_top_rdone_valid) begin
        rdone_slots.push_back(ingress_top_rdone_slot);
      end
      if (ingress_top_bdone_valid) begin
        bdone_slots.push_back(ingress_top_bdone_slot);
      end
    end else begin
      next_shown_q <= 1'b0;
    end
  end

  // read verifier model: releases one verified line per cycle once its tracker is in order and the
  // port has room, one cycle after the pick
  always @(posedge clk) begin
    int pick;
    pick = -1;
    if (rst_n && ingress_rverify_room) begin
      for (int k = 0; k < verified.size(); k++) begin
        if (pick < 0 && ingress_rverify_order_ok[verified[k].trk]) begin
          pick = k;
        end
      end
    end
    if (pick >= 0) begin
      rverify_ingress_r_valid <= 1'b1;
      rverify_ingress_r       <= verified[pick];
      verified.delete(pick);
    end else begin
      rverify_ingress_r_valid <= 1'b0;
    end
  end

  // a hung test ends the run as a failure
  always @(posedge clk) begin
    if (cycle - test_start > WATCHDOG) begin
      $display("FAIL %s (no progress for %0d cycles)", test_name, WATCHDOG);
      $display("%0d passed, %0d failed", passed, failed + 1);
      smie_tb_status(1);
      $finish;
    end
  end

  // master side drivers
  task automatic ar_send(input logic [ID_W-1:0] id, input logic [ADDR_W-1:0] addr,
                         input logic [LEN_W-1:0] len, input logic [SLOT_W-1:0] slot);
    @(negedge clk);
    s_axi_arid    = id;
    s_axi_araddr  = addr;
    s_axi_arlen   = len;
    s_axi_aruser  = slot;
    s_axi_arsize  = SIZE_LINE;
    s_axi_arburst = BURST_INCR;
    s_axi_arvalid = 1'b1;
    handshake(s_axi_arvalid, s_axi_arready, "ar_send: wait for arready");
  endtask

  task automatic aw_send(input logic [ID_W-1:0] id, input logic [ADDR_W-1:0] addr,
                         input logic [LEN_W-1:0] len, input logic [SLOT_W-1:0] slot);
    @(negedge clk);
    s_axi_awid    = id;
    s_axi_awaddr  = addr;
    s_axi_awlen   = len;
    s_axi_awuser  = slot;
    s_axi_awsize  = SIZE_LINE;
    s_axi_awburst = BURST_INCR;
    s_axi_awvalid = 1'b1;
    handshake(s_axi_awvalid, s_axi_awready, "aw_send: wait for awready");
  endtask

  task automatic w_send(input logic [DATA_W-1:0] data, input logic [STRB_W-1:0] strb,
                        input logic last);
    @(negedge clk);
    s_axi_wdata  = data;
    s_axi_wstrb  = strb;
    s_axi_wlast  = last;
    s_axi_wvalid = 1'b1;
    handshake(s_axi_wvalid, s_axi_wready, "w_send: wait for wready");
  endtask

  task automatic write_send(input logic [ID_W-1:0] id, input logic [LINE_W-1:0] line,
                            input logic [SLOT_W-1:0] slot, input logic [DATA_W-1:0] data,
                            input logic [STRB_W-1:0] strb);
    aw_send(id, line_addr(line, 0), '0, slot);
    w_send(data, strb, 1'b1);
  endtask

  // internal response drivers
  task automatic verify_line(input logic [RD_TRK_W-1:0] trk, input logic [DATA_W-1:0] data,
                             input logic [RESP_W-1:0] resp, input logic poison,
                             input logic [SLOT_W-1:0] slot, input logic counted);
    smie_rsp_t rsp;
    rsp.trk     = trk;
    rsp.data    = data;
    rsp.resp    = resp;
    rsp.poison  = poison;
    rsp.slot    = slot;
    rsp.counted = counted;
    verified.push_back(rsp);
  endtask

  task automatic bmac_send(input logic [WR_TRK_W-1:0] trk, input logic [RESP_W-1:0] resp,
                           input logic [SLOT_W-1:0] slot, input logic counted);
    @(negedge clk);
    wpath_ingress_bmac_valid   = 1'b1;
    wpath_ingress_bmac.trk     = trk;
    wpath_ingress_bmac.resp    = resp;
    wpath_ingress_bmac.slot    = slot;
    wpath_ingress_bmac.counted = counted;
    @(negedge clk);
    wpath_ingress_bmac_valid = 1'b0;
  endtask

  task automatic bref_send(input logic [WR_TRK_W-1:0] trk, input logic [SLOT_W-1:0] slot);
    @(negedge clk);
    wpath_ingress_bref_valid   = 1'b1;
    wpath_ingress_bref.trk     = trk;
    wpath_ingress_bref.resp    = RESP_SLVERR;
    wpath_ingress_bref.slot    = slot;
    wpath_ingress_bref.counted = 1'b0;
    @(negedge clk);
    wpath_ingress_bref_valid = 1'b0;
  endtask

  task automatic wait_r(input int unsigned count);
    int unsigned waited = 0;
    while (r_seen.size() < count && waited < TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    check(r_seen.size() >= count, $sformatf("expected %0d r beats, saw %0d", count, r_seen.size()));
  endtask

  task automatic wait_b(input int unsigned count);
    int unsigned waited = 0;
    while (b_seen.size() < count && waited < TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    check(b_seen.size() >= count, $sformatf(
          "expected %0d b responses, saw %0d", count, b_seen.size()));
  endtask

  task automatic wait_arrivals(input int unsigned count);
    int unsigned waited = 0;
    while (arrivals.size() < count && waited < TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    check(arrivals.size() >= count, $sformatf(
          "expected %0d arrivals, saw %0d", count, arrivals.size()));
  endtask

  // index of the first arrival with this id and line, -1 when absent
  function automatic int find_arrival(input logic [ID_W-1:0] id, input logic [LINE_W-1:0] line);
    for (int k = 0; k < arrivals.size(); k++) begin
      if (arrivals[k].axi_id == id && arrivals[k].line == line) begin
        return k;
      end
    end
    return -1;
  endfunction

  task automatic reset_dut(input bit first_cycle_access = 1'b0);
    @(negedge clk);
    rst_n                    = 1'b0;
    top_ingress_enable       = 1'b1;
    s_axi_awvalid            = 1'b0;
    s_axi_wvalid             = 1'b0;
    s_axi_arvalid            = 1'b0;
    s_axi_awid               = '0;
    s_axi_awaddr             = '0;
    s_axi_awlen              = '0;
    s_axi_awsize             = SIZE_LINE;
    s_axi_awburst            = BURST_INCR;
    s_axi_awuser             = '0;
    s_axi_wdata              = '0;
    s_axi_wstrb              = '0;
    s_axi_wlast              = 1'b0;
    s_axi_arid               = '0;
    s_axi_araddr             = '0;
    s_axi_arlen              = '0;
    s_axi_arsize             = SIZE_LINE;
    s_axi_arburst            = BURST_INCR;
    s_axi_aruser             = '0;
    wpath_ingress_bmac_valid = 1'b0;
    wpath_ingress_bmac       = '0;
    wpath_ingress_bref_valid = 1'b0;
    wpath_ingress_bref       = '0;
    r_ready_mode             = READY_ALWAYS;
    b_ready_mode             = READY_ALWAYS;
    arrival_ready_mode       = READY_ALWAYS;
    wbeat_ready_mode         = READY_ALWAYS;
    r_seen.delete();
    b_seen.delete();
    arrivals.delete();
    arrival_cycles.delete();
    wbeats.delete();
    rdone_slots.delete();
    bdone_slots.delete();
    verified.delete();
    u_dn.dn_reset_inputs();
    repeat (3) @(negedge clk);
    if (first_cycle_access) begin
      check(!s_axi_arready && !s_axi_awready && !s_axi_wready, "port closed during reset");
      check(!u_dn.m_axi_rready && !u_dn.m_axi_bready && !u_dn.dnport_wpath_wline_ready,
            "downstream port closed during reset");
    end
    rst_n = 1'b1;
    if (first_cycle_access) begin
      s_axi_arid    = 8'd77;
      s_axi_araddr  = line_addr(34'h7700, 0);
      s_axi_aruser  = 6'd12;
      s_axi_arvalid = 1'b1;
      s_axi_awid    = 8'd78;
      s_axi_awaddr  = line_addr(34'h7800, 0);
      s_axi_awuser  = 6'd12;
      s_axi_awvalid = 1'b1;
      fork
        handshake(s_axi_arvalid, s_axi_arready, "first-cycle read: wait for arready");
        handshake(s_axi_awvalid, s_axi_awready, "first-cycle write: wait for awready");
      join
    end
  endtask

  // single read and its response
  task automatic test_single_read();
    const logic [LINE_W-1:0] line = LINE_W'(34'h1_2345_678);
    logic [DATA_W-1:0] data = pattern(1);
    int k;
    ar_send(8'd3, line_addr(line, 5), '0, 6'd5);
    wait_arrivals(1);
    check(arrivals.size() == 1, "one arrival");
    k = find_arrival(8'd3, line);
    check(k == 0, "read arrival carries id and line");
    if (k == 0) begin
      check(arrivals[0].kind == OP_READ, "arrival kind read");
      check(arrivals[0].src == SRC_W'(PORT), "arrival source is the port");
      check(arrivals[0].slot == 6'd5, "arrival slot from aruser");
      verify_line(RD_TRK_W'(arrivals[0].trk), data, RESP_OKAY, 1'b0, 6'd5, 1'b1);
    end
    wait_r(1);
    wait_cycles(4);
    check(r_seen.size() == 1, "exactly one r beat");
    if (r_seen.size() == 1) begin
      check(
          r_seen[0].id == 8'd3 && r_seen[0].data == data && r_seen[0].resp == RESP_OKAY
            && r_seen[0].last && !r_seen[0].poison,
          "r beat payload");
    end
    check(rdone_slots.size() == 1 && rdone_slots[0] == 6'd5, "one rdone with the slot");
  endtask

  // poisoned read and a refused read
  task automatic test_read_errors();
    const logic [LINE_W-1:0] line = LINE_W'(34'h40);
    logic [DATA_W-1:0] data = pattern(2);
    ar_send(8'd1, line_addr(line, 0), '0, 6'd9);
    ar_send(8'd2, line_addr(line + 1, 0), '0, 6'd9);
    wait_arrivals(2);
    verify_line(RD_TRK_W'(arrivals[0].trk), data, RESP_SLVERR, 1'b1, 6'd9, 1'b1);
    verify_line(RD_TRK_W'(arrivals[1].trk), '0, RESP_SLVERR, 1'b0, 6'd9, 1'b0);
    wait_r(2);
    wait_cycles(4);
    check(r_seen.size() == 2, "two r beats");
    if (r_seen.size() == 2) begin
      check(
          r_seen[0].id == 8'd1 && r_seen[0].resp == RESP_SLVERR && r_seen[0].poison
            && r_seen[0].data == data,
          "poisoned read keeps its data and sets ruser");
      check(r_seen[1].id == 8'd2 && r_seen[1].resp == RESP_SLVERR && !r_seen[1].poison,
            "refused read answered with slverr");
    end
    check(rdone_slots.size() == 1, "only the counted read gives rdone");
  endtask

  // full and partial strobes, b from the mac path and the refusal path
  task automatic test_writes();
    const logic [LINE_W-1:0] line = LINE_W'(34'h2_0000_0001);
    logic [STRB_W-1:0] partial = {32'h0, 32'hffff_ffff};
    write_send(8'd4, line, 6'd7, pattern(3), '1);
    write_send(8'd5, line + 1, 6'd8, pattern(4), partial);
    write_send(8'd6, line + 2, 6'd8, pattern(5), partial);
    wait_arrivals(3);
    check(arrivals.size() == 3 && wbeats.size() == 3, "three arrivals and three beats");
    if (arrivals.size() == 3 && wbeats.size() == 3) begin
      check(
          arrivals[0].kind == OP_WRITE && arrivals[0].axi_id == 8'd4 && arrivals[0].line == line
            && arrivals[0].slot == 6'd7,
          "full write arrival");
      check(arrivals[1].kind == OP_PWRITE && arrivals[1].axi_id == 8'd5, "partial write arrival");
      check(wbeats[0].data == pattern(3
            ) && wbeats[0].strb == '1 && TRK_W'(wbeats[0].trk) == arrivals[0].trk,
            "full beat to the write buffer");
      check(wbeats[1].data == pattern(4
            ) && wbeats[1].strb == partial && TRK_W'(wbeats[1].trk) == arrivals[1].trk,
            "partial beat to the write buffer");
      fork
        bmac_send(WR_TRK_W'(arrivals[0].trk), RESP_OKAY, 6'd7, 1'b1);
        bref_send(WR_TRK_W'(arrivals[1].trk), 6'd8);
      join
      bmac_send(WR_TRK_W'(arrivals[2].trk), RESP_SLVERR, 6'd8, 1'b1);
    end
    wait_b(3);
    wait_cycles(4);
    check(b_seen.size() == 3, "three b responses");
    for (int k = 0; k < b_seen.size(); k++) begin
      case (b_seen[k].id)
        8'd4: check(b_seen[k].resp == RESP_OKAY, "full write okay");
        8'd5: check(b_seen[k].resp == RESP_SLVERR, "refused write slverr");
        8'd6: check(b_seen[k].resp == RESP_SLVERR, "failed partial write slverr");
        default: check(1'b0, "b for an unknown id");
      endcase
    end
    check(bdone_slots.size() == 2, "bdone only for counted responses");
  endtask

  // same-id responses leave in request order whatever the internal order
  task automatic test_read_order();
    int trk[4];
    int seq_a;
    int seq_b;
    ar_send(8'd7, line_addr(34'h100, 0), '0, 6'd1);
    ar_send(8'd7, line_addr(34'h101, 0), '0, 6'd2);
    ar_send(8'd7, line_addr(34'h102, 0), '0, 6'd3);
    ar_send(8'd9, line_addr(34'h103, 0), '0, 6'd4);
    wait_arrivals(4);
    for (int k = 0; k < 4; k++) begin
      trk[k] = int'(arrivals[k].trk);
    end
    verify_line(RD_TRK_W'(trk[2]), pattern(12), RESP_OKAY, 1'b0, 6'd3, 1'b1);
    verify_line(RD_TRK_W'(trk[3]), pattern(13), RESP_OKAY, 1'b0, 6'd4, 1'b1);
    wait_r(1);
    wait_cycles(20);
    check(r_seen.size() == 1 && r_seen[0].id == 8'd9, "other id passes the held one");
    check(
        ingress_rverify_order_ok[trk[0]] && !ingress_rverify_order_ok[trk[1]]
          && !ingress_rverify_order_ok[trk[2]],
        "only the oldest of id 7 is in order");
    verify_line(RD_TRK_W'(trk[1]), pattern(11), RESP_OKAY, 1'b0, 6'd2, 1'b1);
    wait_cycles(20);
    check(r_seen.size() == 1, "id 7 waits for its oldest read");
    verify_line(RD_TRK_W'(trk[0]), pattern(10), RESP_OKAY, 1'b0, 6'd1, 1'b1);
    wait_r(4);
    wait_cycles(4);
    check(r_seen.size() == 4, "four r beats");
    seq_a = 0;
    for (int k = 0; k < r_seen.size(); k++) begin
      if (r_seen[k].id == 8'd7) begin
        check(r_seen[k].data == pattern(10 + seq_a), $sformatf("id 7 response %0d in order", seq_a
              ));
        seq_a++;
      end
    end
    seq_b = rdone_slots.size();
    check(seq_b == 4, "four rdone events");
  endtask

  task automatic test_write_order();
    int trk[3];
    for (int k = 0; k < 3; k++) begin
      write_send(8'd11, 34'h200 + 34'(k), 6'd3, pattern(20 + k), '1);
    end
    write_send(8'd12, 34'h210, 6'd3, pattern(30), '1);
    wait_arrivals(4);
    for (int k = 0; k < 3; k++) begin
      trk[k] = int'(arrivals[k].trk);
    end
    bmac_send(WR_TRK_W'(trk[2]), RESP_OKAY, 6'd3, 1'b1);
    bmac_send(WR_TRK_W'(arrivals[3].trk), RESP_SLVERR, 6'd3, 1'b1);
    bmac_send(WR_TRK_W'(trk[1]), RESP_SLVERR, 6'd3, 1'b1);
    wait_cycles(10);
    check(b_seen.size() == 1 && b_seen[0].id == 8'd12, "other id passes the held writes");
    bmac_send(WR_TRK_W'(trk[0]), RESP_OKAY, 6'd3, 1'b1);
    wait_b(4);
    wait_cycles(4);
    if (b_seen.size() == 4) begin
      check(b_seen[1].id == 8'd11 && b_seen[1].resp == RESP_OKAY, "first id 11 write");
      check(b_seen[2].id == 8'd11 && b_seen[2].resp == RESP_SLVERR, "second id 11 write");
      check(b_seen[3].id == 8'd11 && b_seen[3].resp == RESP_OKAY, "third id 11 write");
    end else begin
      check(1'b0, "four b responses");
    end
  endtask

  // bursts are answered locally, still behind older same-id requests
  task automatic test_bursts();
    int k;
    ar_send(8'd5, line_addr(34'h300, 0), '0, 6'd2);
    ar_send(8'd5, line_addr(34'h301, 0), 8'd3, 6'd2);
    aw_send(8'd6, line_addr(34'h302, 0), 8'd2, 6'd2);
    for (int beat = 0; beat < 3; beat++) begin
      w_send(pattern(40 + beat), '1, beat == 2);
    end
    wait_b(1);
    check(b_seen.size() == 1 && b_seen[0].id == 8'd6 && b_seen[0].resp == RESP_SLVERR,
          "write burst answered with one slverr");
    check(wbeats.size() == 0, "burst beats do not reach the write buffer");
    wait_cycles(20);
    check(arrivals.size() == 1, "bursts make no arrival");
    check(r_seen.size() == 0, "read burst waits for the older same-id read");
    k = find_arrival(8'd5, 34'h300);
    if (k >= 0) begin
      verify_line(RD_TRK_W'(arrivals[k].trk), pattern(50), RESP_OKAY, 1'b0, 6'd2, 1'b1);
    end
    wait_r(5);
    wait_cycles(4);
    check(r_seen.size() == 5, "one single beat and four burst beats");
    if (r_seen.size() == 5) begin
      check(r_seen[0].data == pattern(50) && r_seen[0].last, "single read first");
      for (int beat = 1; beat < 5; beat++) begin
        check(
            r_seen[beat].id == 8'd5 && r_seen[beat].resp == RESP_SLVERR
              && r_seen[beat].last == (beat == 4) && r_seen[beat].data == '0,
            $sformatf("burst beat %0d", beat - 1));
      end
    end
    check(rdone_slots.size() == 1 && bdone_slots.size() == 0, "bursts are not counted");
  endtask

  // burst beats share the r output with verified lines of other ids
  task automatic test_burst_mixed();
    int burst_beats;
    int first_beat;
    ar_send(8'd30, line_addr(34'h380, 0), 8'd15, 6'd2);
    for (int k = 0; k < 8; k++) begin
      ar_send(8'(20 + k), line_addr(34'h390 + 34'(k), 0), '0, 6'd2);
    end
    wait_arrivals(8);
    for (int k = 0; k < arrivals.size(); k++) begin
      verify_line(RD_TRK_W'(arrivals[k].trk), pattern(500 + k), RESP_OKAY, 1'b0, 6'd2, 1'b1);
    end
    wait_r(24);
    wait_cycles(10);
    check(r_seen.size() == 24, "eight lines and sixteen burst beats");
    burst_beats = 0;
    for (int k = 0; k < r_seen.size(); k++) begin
      if (r_seen[k].id == 8'd30) begin
        burst_beats++;
        check(r_seen[k].last == (burst_beats == 16) && r_seen[k].resp == RESP_SLVERR, $sformatf(
              "burst beat %0d", burst_beats));
      end else begin
        check(r_seen[k].data == pattern(500 + int'(r_seen[k].id) - 20) && r_seen[k].last, $sformatf(
              "line of id %0d", r_seen[k].id));
      end
    end
    check(burst_beats == 16, "sixteen burst beats");
    first_beat = -1;
    for (int k = r_seen.size() - 1; k >= 0; k--) begin
      if (r_seen[k].id == 8'd30) begin
        first_beat = k;
      end
    end
    for (int k = first_beat; k >= 0 && k < first_beat + 16 && k < r_seen.size(); k++) begin
      check(r_seen[k].id == 8'd30, "burst beats are not interleaved");
    end
  endtask

  // a stream of one id, so that a release often meets the next allocation of that id
  task automatic test_same_id_stream();
    int unsigned count = 60;
    fork
      for (int k = 0; k < int'(count); k++) begin
        ar_send(8'd3, line_addr(34'h3a0 + 34'(k), 0), '0, 6'd2);
        wait_cycles(k[0] ? 12 : k / 4);
      end
      for (int k = 0; k < int'(count); k++) begin
        int unsigned start = cycle;
        while (arrivals.size() <= k && (cycle - start) < TIMEOUT) begin
          @(posedge clk);
        end
        check_wait(arrivals.size() > k, $sformatf("same_id_stream: wait for arrival %0d", k),
                   start);
        if (arrivals.size() <= k) break;
        verify_line(RD_TRK_W'(arrivals[k].trk), pattern(600 + k), RESP_OKAY, 1'b0, 6'd2, 1'b1);
      end
    join
    wait_r(count);
    wait_cycles(10);
    check(r_seen.size() == count, "every read of the stream answered");
    for (int k = 0; k < r_seen.size(); k++) begin
      check(r_seen[k].data == pattern(600 + k), $sformatf("stream read %0d in order", k));
    end
  endtask

  // reset in the middle of traffic, then requests in the first cycle after it
  task automatic test_reset_mid_traffic();
    r_ready_mode = READY_RANDOM;
    b_ready_mode = READY_RANDOM;
    fork
      for (int k = 0; k < 10; k++) begin
        ar_send(8'(k), line_addr(34'h7000 + 34'(k), 0), '0, 6'd3);
      end
      for (int k = 0; k < 5; k++) begin
        write_send(8'(k), 34'h7100 + 34'(k), 6'd3, pattern(k), '1);
      end
      ar_send(8'd20, line_addr(34'h7200, 0), 8'd7, 6'd3);
    join_none
    wait_cycles(6);
    for (int k = 0; k < arrivals.size(); k++) begin
      if (arrivals[k].kind == OP_READ) begin
        verify_line(RD_TRK_W'(arrivals[k].trk), pattern(k), RESP_OKAY, 1'b0, 6'd3, 1'b1);
      end else begin
        fork
          bmac_send(WR_TRK_W'(arrivals[k].trk), RESP_OKAY, 6'd3, 1'b1);
        join_none
      end
    end
    wait_cycles(2);
    disable fork;
    reset_dut(1'b1);
    w_send(pattern(90), '1, 1'b1);
    wait_arrivals(2);
    wait_cycles(4);
    check(arrivals.size() == 2, "only the new requests arrive");
    if (arrivals.size() == 2) begin
      check(
          arrivals[0].kind == OP_READ && arrivals[0].axi_id == 8'd77 && arrivals[0].line == 34'h7700,
          "read after reset");
      check(
          arrivals[1].kind == OP_WRITE && arrivals[1].axi_id == 8'd78 && arrivals[1].line == 34'h7800,
          "write after reset");
      verify_line(RD_TRK_W'(arrivals[0].trk), pattern(91), RESP_OKAY, 1'b0, 6'd12, 1'b1);
      bmac_send(WR_TRK_W'(arrivals[1].trk), RESP_OKAY, 6'd12, 1'b1);
    end
    wait_r(1);
    wait_b(1);
    wait_cycles(10);
    check(r_seen.size() == 1 && r_seen[0].id == 8'd77 && r_seen[0].data == pattern(91),
          "only the new read is answered");
    check(b_seen.size() == 1 && b_seen[0].id == 8'd78, "only the new write is answered");
  endtask

  // random mix of reads, writes and bursts over a few ids, internal responses in random order, random
  // readies everywhere; per-id order and payloads checked against the request list
  task automatic test_random_traffic();
    localparam int unsigned TOTAL = 400;
    localparam int unsigned IDS = 4;
    bit          is_read      [TOTAL];
    int unsigned id_of        [TOTAL];
    int unsigned len_of       [TOTAL];
    int unsigned read_beats;
    int unsigned writes;
    int unsigned singles;
    int unsigned answered;
    int unsigned next_arrival;
    int unsigned next_wbeat;
    smie_req_t   pending      [    $];
    int          ready_items  [    $];
    wbeat_seen_t taken_beats  [NUM_WR_TRK] [$];
    int unsigned rd_expect    [  IDS] [$];
    int unsigned wr_expect    [  IDS] [$];
    int unsigned burst_left   [  IDS];
    r_ready_mode       = READY_RANDOM;
    b_ready_mode       = READY_RANDOM;
    arrival_ready_mode = READY_RANDOM;
    wbeat_ready_mode   = READY_RANDOM;
    read_beats         = 0;
    writes             = 0;
    singles            = 0;
    for (int seq = 0; seq < int'(TOTAL); seq++) begin
      is_read[seq] = ($urandom_range(0, 1) == 1);
      id_of[seq]   = $urandom_range(0, IDS - 1);
      len_of[seq]  = ($urandom_range(0, 19) == 0) ? $urandom_range(1, 3) : 0;
      if (is_read[seq]) begin
        read_beats += len_of[seq] + 1;
        rd_expect[id_of[seq]].push_back(seq);
      end else begin
        writes++;
        wr_expect[id_of[seq]].push_back(seq);
      end
      if (len_of[seq] == 0) begin
        singles++;
      end
    end
    answered     = 0;
    next_arrival = 0;
    next_wbeat   = 0;
    fork
      for (int seq = 0; seq < int'(TOTAL); seq++) begin
        if (is_read[seq]) begin
          ar_send(8'(id_of[seq]), line_addr(34'h1_0000 + 34'(seq), 0), 8'(len_of[seq]), 6'(seq));
        end
      end
      for (int seq = 0; seq < int'(TOTAL); seq++) begin
        if (!is_read[seq]) begin
          aw_send(8'(id_of[seq]), line_addr(34'h1_0000 + 34'(seq), 0), 8'(len_of[seq]), 6'(seq));
          for (int beat = 0; beat <= int'(len_of[seq]); beat++) begin
            w_send(pattern(seq), (seq % 4 == 1) ? {STRB_W{1'b0}} : '1, beat == int'(len_of[seq]));
          end
        end
      end
      begin
        int unsigned progress = cycle;
        while (answered < singles && (cycle - progress) < TIMEOUT) begin
          ready_items.delete();
          while (next_arrival < arrivals.size()) begin
            pending.push_back(arrivals[next_arrival]);
            next_arrival++;
            progress = cycle;
          end
          while (next_wbeat < wbeats.size()) begin
            taken_beats[wbeats[next_wbeat].trk].push_back(wbeats[next_wbeat]);
            next_wbeat++;
          end

          // a write is answered only once its beat has left the w register
          for (int k = 0; k < pending.size(); k++) begin
            if (pending[k].kind == OP_READ
                || taken_beats[WR_TRK_W'(pending[k].trk)].size() > 0) begin
              ready_items.push_back(k);
            end
          end
          if (ready_items.size() > 0 && $urandom_range(0, 2) != 0) begin
            int pick = ready_items[$urandom_range(0, ready_items.size() - 1)];
            smie_req_t item = pending[pick];
            int seq = int'(item.line - 34'h1_0000);
            pending.delete(pick);
            answered++;
            if (item.kind == OP_READ) begin
              verify_line(RD_TRK_W'(item.trk), pattern(seq), RESP_OKAY, 1'b0, item.slot, 1'b1);
            end else begin
              wbeat_seen_t beat;
              logic [STRB_W-1:0] strb;
              beat = taken_beats[WR_TRK_W'(item.trk)].pop_front();
              strb = (seq % 4 == 1) ? {STRB_W{1'b0}} : '1;
              check(item.kind == ((seq % 4 == 1) ? OP_PWRITE : OP_WRITE),
                    "write kind from strobes");
              check(beat.data == pattern(seq) && beat.strb == strb, $sformatf(
                    "beat of write %0d", seq));
              bmac_send(WR_TRK_W'(item.trk), (seq % 3 == 0) ? RESP_SLVERR : RESP_OKAY, item.slot,
                        1'b1);
            end
          end else begin
            @(posedge clk);
          end
        end
        check_wait(answered >= singles, "random_traffic: wait for the next arrival", progress);
      end
    join
    wait_r(read_beats);
    wait_b(writes);
    wait_cycles(10);
    check(r_seen.size() == read_beats && b_seen.size() == writes, "every request answered once");
    foreach (burst_left[id]) burst_left[id] = 0;
    for (int k = 0; k < r_seen.size(); k++) begin
      int id = int'(r_seen[k].id);
      if (id >= int'(IDS) || (burst_left[id] == 0 && rd_expect[id].size() == 0)) begin
        check(1'b0, $sformatf("unexpected r beat for id %0d", id));
      end else if (burst_left[id] != 0) begin
        burst_left[id]--;
        check(r_seen[k].resp == RESP_SLVERR && r_seen[k].last == (burst_left[id] == 0), $sformatf(
              "burst beat %0d of id %0d", k, id));
      end else begin
        int seq = int'(rd_expect[id].pop_front());
        if (len_of[seq] != 0) begin
          burst_left[id] = len_of[seq];
          check(r_seen[k].resp == RESP_SLVERR && !r_seen[k].last, $sformatf(
                "first burst beat %0d of id %0d", k, id));
        end else begin
          check(r_seen[k].data == pattern(seq) && r_seen[k].resp == RESP_OKAY && r_seen[k].last,
                $sformatf("read %0d of id %0d in order", seq, id));
        end
      end
    end
    for (int k = 0; k < b_seen.size(); k++) begin
      int id = int'(b_seen[k].id);
      if (id >= int'(IDS) || wr_expect[id].size() == 0) begin
        check(1'b0, $sformatf("unexpected b for id %0d", id));
      end else begin
        int seq = int'(wr_expect[id].pop_front());
        check(b_seen[k].resp == ((len_of[seq] != 0 || seq % 3 == 0) ? RESP_SLVERR : RESP_OKAY),
              $sformatf("write %0d of id %0d in order", seq, id));
      end
    end
    check(rdone_slots.size() + bdone_slots.size() == singles,
          "done events for every counted answer");
  endtask

  // downstream port reset in the middle of traffic, then used at once
  task automatic test_dn_reset();
    smie_ctx_t ctx;
    fork
      for (int k = 0; k < 8; k++) begin
        u_dn.dn_ar_push(u_dn.dn_ctx(OP_READ, k, 1, 1, LINE_W'(k)));
      end
      for (int k = 0; k < 4; k++) begin
        u_dn.dn_wline_send(u_dn.dn_ctx(OP_WRITE, 16 + k, 1, 1, LINE_W'(k)), pattern(k), '0);
      end
    join_none
    wait_cycles(5);
    disable fork;
    reset_dut(1'b1);
    ctx = u_dn.dn_ctx(OP_READ, 200, 4, 2, LINE_W'(34'h200));
    u_dn.dn_ar_push(ctx);
    ctx = u_dn.dn_ctx(OP_WRITE, 201, 5, 2, LINE_W'(34'h201));
    u_dn.dn_wline_send(ctx, pattern(201), 64'h1234);
    wait_cycles(10);
    check(u_dn.dn_ar_seen.size() == 1 && u_dn.dn_ar_seen[0].id == 8'd200,
          "only the new read issued");
    check(u_dn.dn_aw_seen.size() == 1 && u_dn.dn_aw_seen[0].id == 8'd201,
          "only the new write issued");
    u_dn.dn_r_send(200, pattern(200), 64'h55, RESP_OKAY);
    u_dn.dn_b_send(201, RESP_OKAY);
    wait_cycles(10);
    check(
        u_dn.dn_rlines.size() == 1 && u_dn.dn_rlines[0].line.slot == 6'd4 && u_dn.dn_rlines[0].cpl,
        "read after reset reaches the mac and completes");
    check(u_dn.dn_cpl_wr.size() == 1 && u_dn.dn_cpl_wr[0] == 8'd201, "write after reset completes");
  endtask

  // w offered before its aw is held off, then taken
  task automatic test_w_before_aw();
    fork
      w_send(pattern(60), '1, 1'b1);
      begin
        wait_cycles(6);
        check(wbeats.size() == 0 && arrivals.size() == 0, "w not taken before aw");
        aw_send(8'd2, line_addr(34'h400, 0), '0, 6'd4);
      end
    join
    wait_arrivals(1);
    check(arrivals.size() == 1 && arrivals[0].kind == OP_WRITE && arrivals[0].line == 34'h400,
          "write arrives after w and aw");
    check(wbeats.size() == 1 && wbeats[0].data == pattern(60), "beat reaches the write buffer");
  endtask

  // a write whose data waits for a later read must not block that read
  task automatic test_w_after_read();
    int k;
    aw_send(8'd1, line_addr(34'h500, 0), '0, 6'd4);
    ar_send(8'd2, line_addr(34'h501, 0), '0, 6'd4);
    wait_arrivals(1);
    check(arrivals.size() == 1 && arrivals[0].kind == OP_READ,
          "read arrives while the write waits");
    k = find_arrival(8'd2, 34'h501);
    if (k >= 0) begin
      verify_line(RD_TRK_W'(arrivals[k].trk), pattern(70), RESP_OKAY, 1'b0, 6'd4, 1'b1);
    end
    wait_r(1);
    w_send(r_seen[0].data, '1, 1'b1);
    wait_arrivals(2);
    check(arrivals.size() == 2 && arrivals[1].kind == OP_WRITE, "write arrives after its data");
    check(wbeats.size() == 1 && wbeats[0].data == pattern(70), "write data from the read");
    if (arrivals.size() == 2) begin
      check($signed(arrivals[1].arrival - arrivals[0].arrival) > 0,
            "write is younger than the read");
    end
  endtask

  // r and b back-pressure with many responses
  task automatic test_backpressure();
    int unsigned seen_id[int];
    r_ready_mode = READY_RANDOM;
    b_ready_mode = READY_RANDOM;
    for (int k = 0; k < 24; k++) begin
      ar_send(8'(k % 5), line_addr(34'h600 + 34'(k), 0), '0, 6'(k));
    end
    for (int k = 0; k < 12; k++) begin
      write_send(8'(k % 3), 34'h700 + 34'(k), 6'(k), pattern(200 + k), '1);
    end
    wait_arrivals(36);
    for (int k = arrivals.size() - 1; k >= 0; k--) begin
      if (arrivals[k].kind == OP_READ) begin
        verify_line(RD_TRK_W'(arrivals[k].trk), pattern(100 + int'(arrivals[k].line - 34'h600)),
                    RESP_OKAY, 1'b0, arrivals[k].slot, 1'b1);
      end
    end
    for (int k = arrivals.size() - 1; k >= 0; k--) begin
      if (arrivals[k].kind != OP_READ) begin
        bmac_send(WR_TRK_W'(arrivals[k].trk), RESP_OKAY, arrivals[k].slot, 1'b1);
      end
    end
    r_ready_mode = READY_NEVER;
    b_ready_mode = READY_NEVER;
    wait_cycles(40);
    check(r_seen.size() < 24 || b_seen.size() < 12, "stall holds responses");
    r_ready_mode = READY_RANDOM;
    b_ready_mode = READY_RANDOM;
    wait_r(24);
    wait_b(12);
    wait_cycles(10);
    check(r_seen.size() == 24 && b_seen.size() == 12, "every response once");
    for (int k = 0; k < r_seen.size(); k++) begin
      int id = int'(r_seen[k].id);
      int expected = seen_id.exists(id) ? seen_id[id] : 0;
      check(r_seen[k].data == pattern(100 + id + 5 * expected), $sformatf(
            "read %0d data and order", k));
      seen_id[id] = expected + 1;
    end
    check(rdone_slots.size() == 24 && bdone_slots.size() == 12, "done events under back-pressure");
  endtask

  // enable low closes the port
  task automatic test_enable();
    @(negedge clk);
    top_ingress_enable = 1'b0;
    fork
      ar_send(8'd1, line_addr(34'h800, 0), '0, 6'd1);
      write_send(8'd1, 34'h801, 6'd1, pattern(80), '1);
      begin
        wait_cycles(30);
        check(arrivals.size() == 0 && wbeats.size() == 0, "nothing accepted while disabled");
        check(!s_axi_arready && !s_axi_awready && !s_axi_wready, "readies low while disabled");
        @(negedge clk);
        top_ingress_enable = 1'b1;
      end
    join
    wait_arrivals(2);
    check(arrivals.size() == 2, "requests accepted once enabled");
  endtask

  // 32 reads and 16 writes fill the trackers
  task automatic test_tracker_limits();
    for (int k = 0; k < NUM_RD_TRK; k++) begin
      ar_send(8'(k), line_addr(34'h900 + 34'(k), 0), '0, 6'd1);
    end
    for (int k = 0; k < NUM_WR_TRK; k++) begin
      write_send(8'(k), 34'ha00 + 34'(k), 6'd1, pattern(k), '1);
    end
    wait_arrivals(NUM_RD_TRK + NUM_WR_TRK);
    fork
      ar_send(8'd99, line_addr(34'h9ff, 0), '0, 6'd1);
      aw_send(8'd99, line_addr(34'haff, 0), '0, 6'd1);
      begin
        wait_cycles(10);
        check(s_axi_arvalid && !s_axi_arready, "33rd read held");
        check(s_axi_awvalid && !s_axi_awready, "17th write held");
        verify_line(RD_TRK_W'(arrivals[0].trk), pattern(1), RESP_OKAY, 1'b0, 6'd1, 1'b1);
        bmac_send(WR_TRK_W'(arrivals[NUM_RD_TRK].trk), RESP_OKAY, 6'd1, 1'b1);
      end
    join
    check(1'b1, "held requests accepted after a release");
    w_send(pattern(99), '1, 1'b1);
    wait_arrivals(NUM_RD_TRK + NUM_WR_TRK + 2);
  endtask

  // answered requests keep their trackers until the response handshake
  task automatic test_tracker_hold();
    r_ready_mode = READY_NEVER;
    b_ready_mode = READY_NEVER;
    for (int k = 0; k < NUM_RD_TRK; k++) begin
      ar_send(8'(k % 4), line_addr(34'hb00 + 34'(k), 0), '0, 6'd2);
    end
    for (int k = 0; k < NUM_WR_TRK; k++) begin
      write_send(8'(k % 4), 34'hc00 + 34'(k), 6'd2, pattern(300 + k), '1);
    end
    wait_arrivals(NUM_RD_TRK + NUM_WR_TRK);
    for (int k = 0; k < arrivals.size(); k++) begin
      if (arrivals[k].kind == OP_READ) begin
        verify_line(RD_TRK_W'(arrivals[k].trk), pattern(400 + k), RESP_OKAY, 1'b0, 6'd2, 1'b1);
      end else begin
        bmac_send(WR_TRK_W'(arrivals[k].trk), RESP_OKAY, 6'd2, 1'b1);
      end
    end
    fork
      ar_send(8'd99, line_addr(34'hbff, 0), '0, 6'd2);
      aw_send(8'd99, line_addr(34'hcff, 0), '0, 6'd2);
      begin
        wait_cycles(40);
        check(s_axi_rvalid && s_axi_bvalid, "responses presented");
        check(s_axi_arvalid && !s_axi_arready, "33rd read held while RREADY is low");
        check(s_axi_awvalid && !s_axi_awready, "17th write held while BREADY is low");
        check(r_seen.size() == 0 && b_seen.size() == 0, "no handshake while readies are low");
        r_ready_mode = READY_ALWAYS;
        b_ready_mode = READY_ALWAYS;
      end
    join
    check(r_seen.size() > 0 && b_seen.size() > 0, "held requests accepted after handshakes");
    w_send(pattern(399), '1, 1'b1);
    wait_r(NUM_RD_TRK);
    wait_b(NUM_WR_TRK);
    wait_arrivals(NUM_RD_TRK + NUM_WR_TRK + 2);
  endtask

  // arrivals queue behind the op table and leave in arrival order, one per cycle
  task automatic test_arrival_order();
    int unsigned write_count;
    arrival_ready_mode = READY_NEVER;
    fork
      for (int k = 0; k < 6; k++) begin
        ar_send(8'(k), line_addr(34'hb00 + 34'(k), 0), '0, 6'd1);
      end
      for (int k = 0; k < 6; k++) begin
        write_send(8'(k), 34'hc00 + 34'(k), 6'd1, pattern(k), k[0] ? '1 : {STRB_W{1'b0}});
      end
    join
    // same cycle: the w of this write and the ar of this read
    fork
      aw_send(8'd40, line_addr(34'hd00, 0), '0, 6'd1);
    join
    fork
      w_send(pattern(1), '1, 1'b1);
      ar_send(8'd41, line_addr(34'hd01, 0), '0, 6'd1);
    join
    wait_cycles(4);
    arrival_ready_mode = READY_ALWAYS;
    wait_arrivals(14);
    check(arrivals.size() == 14, "fourteen arrivals");
    for (int k = 1; k < arrivals.size(); k++) begin
      check($signed(arrivals[k].arrival - arrivals[k-1].arrival) >= 0, "arrivals in time order");
      check(arrival_cycles[k] == arrival_cycles[k-1] + 1, "one arrival per cycle");
    end
    if (arrivals.size() == 14) begin
      check(
          arrivals[12].kind == OP_WRITE && arrivals[13].kind == OP_READ
            && arrivals[12].arrival == arrivals[13].arrival,
          "write ahead of a read of the same cycle");
    end
    write_count = 0;
    for (int k = 0; k < arrivals.size(); k++) begin
      if (arrivals[k].kind != OP_READ) begin
        write_count++;
      end
    end
    check(write_count == 7, "seven write arrivals");
  endtask

  // a port alone takes one line beat per cycle while the write path empties its w register
  task automatic test_w_rate();
    localparam int unsigned BEATS = 8;
    int unsigned taken;
    int unsigned first;
    int unsigned last;
    int unsigned start;
    for (int k = 0; k < int'(BEATS); k++) begin
      aw_send(8'(k), line_addr(34'h2_0000 + 34'(k), 0), '0, 6'd3);
    end

    // w valid held high, a new beat after every handshake
    @(negedge clk);
    s_axi_wdata  = pattern(300);
    s_axi_wstrb  = '1;
    s_axi_wlast  = 1'b1;
    s_axi_wvalid = 1'b1;
    taken = 0;
    first = 0;
    last  = 0;
    start = cycle;
    while (taken < BEATS && (cycle - start) < TIMEOUT) begin
      #1;
      if (s_axi_wready) begin
        if (taken == 0) first = cycle;
        last = cycle;
        taken++;
      end
      @(posedge clk);
      #1;
      s_axi_wdata  = pattern(300 + taken);
      s_axi_wvalid = taken < BEATS;
      @(negedge clk);
    end
    check_wait(taken == BEATS, "w_rate: wait for the beats", start);
    check(last - first == BEATS - 1, $sformatf(
          "%0d beats took %0d cycles, not one per cycle", BEATS, last - first + 1));

    wait_cycles(4);
    check(wbeats.size() == BEATS, $sformatf("%0d beats reached the write path", wbeats.size()));
    for (int k = 0; k < wbeats.size() && k < int'(BEATS); k++) begin
      check(wbeats[k].data == pattern(300 + k), $sformatf("beat %0d data in order", k));
    end
  endtask

  smie_dnport_utb u_dn (
      .clk  (clk),
      .rst_n(rst_n),
      .cycle(cycle)
  );

  // in the order of the full run, +test=<name> runs one of them
  localparam int NUM_TESTS = 25;
  string test_names[NUM_TESTS] = '{
      "single_read",
      "read_errors",
      "writes",
      "read_order",
      "write_order",
      "bursts",
      "w_before_aw",
      "w_after_read",
      "backpressure",
      "enable",
      "tracker_limits",
      "arrival_order",
      "dnport_reads",
      "dnport_read_limit",
      "dnport_writes",
      "dnport_write_limit",
      "dnport_mac_stall",
      "dnport_write_error",
      "burst_mixed",
      "same_id_stream",
      "reset_mid_traffic",
      "random_traffic",
      "tracker_hold",
      "dnport_reset",
      "w_rate"
  };

  initial begin
    string selected;
    passed = 0;
    failed = 0;
    cycle = 0;
    test_start = 0;
    optable_ingress_time = '0;
    rst_n = 1'b0;
    if (!$value$plusargs("test=%s", selected)) selected = "all";
    for (int t = 0; t < NUM_TESTS; t++) begin
      if (selected != "all" && selected != test_names[t]) continue;
      errors = 0;
      test_start = cycle;
      test_name = test_names[t];
      reset_dut();
      case (t)
        0: test_single_read();
        1: test_read_errors();
        2: test_writes();
        3: test_read_order();
        4: test_write_order();
        5: test_bursts();
        6: test_w_before_aw();
        7: test_w_after_read();
        8: test_backpressure();
        9: test_enable();
        10: test_tracker_limits();
        11: test_arrival_order();
        12: u_dn.test_dn_reads();
        13: u_dn.test_dn_read_limit();
        14: u_dn.test_dn_writes();
        15: u_dn.test_dn_write_limit();
        16: u_dn.test_dn_mac_stall();
        17: u_dn.test_dn_write_error();
        18: test_burst_mixed();
        19: test_same_id_stream();
        20: test_reset_mid_traffic();
        21: test_random_traffic();
        22: test_tracker_hold();
        23: test_dn_reset();
        default: test_w_rate();
      endcase
      wait_cycles(5);
      errors += u_dn.errors;
      u_dn.errors = 0;
      if (errors == 0) begin
        passed++;
        $display("PASS %s", test_name);
      end else begin
        failed++;
        $display("FAIL %s (%0d errors)", test_name, errors);
      end
    end
    if (passed + failed == 0) begin
      $display("FAIL %s: no such test", selected);
      failed = 1;
    end
    $display("%0d passed, %0d failed", passed, failed);
    smie_tb_status(int'(failed != 0));
    $finish;
  end

endmodule
