// testbench arithmetic mixes int counters with field widths
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
module smie_wrv_tb;
  import smie_pkg::*;

  localparam int unsigned CLK_HALF = 5;
  localparam int unsigned TIMEOUT = 2000;
  // four ports share one beat a cycle round robin, so a beat waits at most 4 cycles, 4x margin
  localparam int unsigned BEAT_WAIT = 16;
  localparam int unsigned BYTE_W = 8;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  // write path ports
  logic          [  NUM_PORTS-1:0]                 wbeat_valid;
  logic          [  NUM_PORTS-1:0][  WR_TRK_W-1:0] wbeat_trk;
  logic          [  NUM_PORTS-1:0][    DATA_W-1:0] wbeat_data;
  logic          [  NUM_PORTS-1:0][    STRB_W-1:0] wbeat_strb;
  logic          [  NUM_PORTS-1:0]                 wbeat_ready;
  logic                                            wtag_valid;
  smie_ctx_t                                       wtag;
  logic                                            wtag_credit;
  logic                                            merge_valid;
  smie_mac_in_t                                    merge;
  logic                                            merge_ready;
  logic                                            wtag_mac_valid;
  smie_mac_in_t                                    wtag_mac;
  logic                                            wtag_mac_ready;
  logic                                            mac_out_valid;
  smie_mac_out_t                                   mac_out;
  logic                                            refuse_valid;
  smie_ctx_t                                       refuse;
  logic                                            wline_valid;
  smie_wline_t                                     wline;
  logic                                            wline_ready;
  logic          [            1:0]                 wq_credit;
  logic          [  NUM_PORTS-1:0]                 bmac_valid;
  smie_bresp_t                                     bmac;
  logic          [  NUM_PORTS-1:0]                 bref_valid;
  smie_bresp_t                                     bref;
  logic                                            wcpl_valid;
  logic          [       OP_W-1:0]                 wcpl_op;

  // read verifier ports
  logic          [  NUM_PORTS-1:0][NUM_RD_TRK-1:0] order_ok;
  logic          [  NUM_PORTS-1:0]                 room;
  logic          [  NUM_PORTS-1:0]                 r_valid;
  smie_rsp_t     [  NUM_PORTS-1:0]                 r;
  logic                                            rv_fault_valid;
  logic          [   DOMAIN_W-1:0]                 rv_fault_domain;
  smie_fault_t                                     rv_fault_record;

  // fault queue ports
  logic                                            fq_a_valid;
  logic          [   DOMAIN_W-1:0]                 fq_a_domain;
  smie_fault_t                                     fq_a_record;
  logic                                            fq_b_valid;
  logic          [   DOMAIN_W-1:0]                 fq_b_domain;
  smie_fault_t                                     fq_b_record;
  logic                                            fq_pop_valid;
  logic          [   DOMAIN_W-1:0]                 fq_pop_domain;
  logic                                            fq_clear_valid;
  logic          [   DOMAIN_W-1:0]                 fq_clear_domain;
  logic          [NUM_DOMAINS-1:0][  FQ_CNT_W-1:0] fq_count;
  smie_fault_t   [NUM_DOMAINS-1:0]                 fq_head;
  logic          [NUM_DOMAINS-1:0]                 fq_overflow;
  logic          [NUM_DOMAINS-1:0][    DROP_W-1:0] fq_drops;

  smie_wpath u_wpath (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .ingress_wpath_wbeat_valid(wbeat_valid),
      .ingress_wpath_wbeat_trk  (wbeat_trk),
      .ingress_wpath_wbeat_data (wbeat_data),
      .ingress_wpath_wbeat_strb (wbeat_strb),
      .wpath_ingress_wbeat_ready(wbeat_ready),
      .tweak_wpath_wtag_valid   (wtag_valid),
      .tweak_wpath_wtag         (wtag),
      .wpath_arb_wtag_credit    (wtag_credit),
      .wpath_mac_merge_valid    (merge_valid),
      .wpath_mac_merge          (merge),
      .mac_wpath_merge_ready    (merge_ready),
      .wpath_mac_wtag_valid     (wtag_mac_valid),
      .wpath_mac_wtag           (wtag_mac),
      .mac_wpath_wtag_ready     (wtag_mac_ready),
      .mac_out_valid            (dut_mac_out_valid),
      .mac_out                  (dut_mac_out),
      .optable_refuse_valid     (refuse_valid),
      .optable_refuse           (refuse),
      .wpath_search_rd_en       (),
      .wpath_search_rd_job      (),
      .search_wpath_rd_data     ('0),
      .wpath_dnport_wline_valid (wline_valid),
      .wpath_dnport_wline       (wline),
      .dnport_wpath_wline_ready (wline_ready),
      .wpath_arb_wq_credit      (wq_credit),
      .wpath_ingress_bmac_valid (bmac_valid),
      .wpath_ingress_bmac       (bmac),
      .wpath_ingress_bref_valid (bref_valid),
      .wpath_ingress_bref       (bref),
      .wpath_optable_cpl_valid  (wcpl_valid),
      .wpath_optable_cpl_op     (wcpl_op)
  );

  smie_rverify u_rverify (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .mac_out_valid           (dut_mac_out_valid),
      .mac_out                 (dut_mac_out),
      .optable_refuse_valid    (refuse_valid),
      .optable_refuse          (refuse),
      .ingress_rverify_order_ok(order_ok),
      .ingress_rverify_room    (room),
      .rverify_ingress_r_valid (r_valid),
      .rverify_ingress_r       (r),
      .rverify_faultq_valid    (rv_fault_valid),
      .rverify_faultq_domain   (rv_fault_domain),
      .rverify_faultq_record   (rv_fault_record)
  );

  smie_faultq u_faultq (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .rverify_faultq_valid    (fq_a_valid),
      .rverify_faultq_domain   (fq_a_domain),
      .rverify_faultq_record   (fq_a_record),
      .dnport_faultq_valid     (fq_b_valid),
      .dnport_faultq_domain    (fq_b_domain),
      .dnport_faultq_record    (fq_b_record),
      .regs_faultq_pop_valid   (fq_pop_valid),
      .regs_faultq_pop_domain  (fq_pop_domain),
      .regs_faultq_clear_valid (fq_clear_valid),
      .regs_faultq_clear_domain(fq_clear_domain),
      .faultq_regs_count       (fq_count),
      .faultq_regs_head        (fq_head),
      .faultq_regs_overflow    (fq_overflow),
      .faultq_regs_drops       (fq_drops)
  );

  // bookkeeping
  int unsigned cycle;
  int unsigned test_errors;
  int unsigned tests_passed;
  int unsigned tests_failed;
  string       test_name;

  always @(posedge clk) cycle <= cycle + 1;

  // +stop_at_failure ends the run at the first failing check, for planted-fault runs
  bit stop_at_failure = $test$plusargs("stop_at_failure");

  function automatic void check(bit condition, string message);
    if (!condition) begin
      test_errors++;
      $display("FAIL %s: %s (cycle %0d)", test_name, message, cycle);
      if (stop_at_failure) $fatal(1, "stopped at the first failing check");
    end
  endfunction

  task automatic start_test(string name);
    test_name   = name;
    test_errors = 0;
  endtask

  task automatic end_test();
    if (test_errors == 0) begin
      tests_passed++;
      $display("pass %s", test_name);
    end else begin
      tests_failed++;
      if (stop_at_failure) $fatal(1, "stopped at the end of the first failing test");
    end
  endtask

  // independent byte merge
  function automatic logic [DATA_W-1:0] merge_bytes(
      logic [DATA_W-1:0] old_data, logic [DATA_W-1:0] new_data, logic [STRB_W-1:0] strb);
    logic [DATA_W-1:0] result;
    for (int k = 0; k < STRB_W; k++) begin
      result[k*BYTE_W+:BYTE_W] = strb[k] ? new_data[k*BYTE_W+:BYTE_W] : old_data[k*BYTE_W+:BYTE_W];
    end
    return result;
  endfunction

  function automatic logic [DATA_W-1:0] random_line();
    logic [DATA_W-1:0] line;
    for (int k = 0; k < DATA_W / 32; k++) begin
      line[k*32+:32] = $urandom;
    end
    return line;
  endfunction

  function automatic logic [STRB_W-1:0] random_strb();
    return {$urandom, $urandom};
  endfunction

  function automatic smie_ctx_t make_ctx(smie_op_kind_e kind, int unsigned src, int unsigned trk,
                                         int unsigned op, int unsigned slot, int unsigned domain);
    smie_ctx_t ctx;
    ctx        = '0;
    ctx.kind   = kind;
    ctx.src    = SRC_W'(src);
    ctx.trk    = TRK_W'(trk);
    ctx.op     = OP_W'(op);
    ctx.slot   = SLOT_W'(slot);
    ctx.domain = DOMAIN_W'(domain);
    ctx.gen    = GEN_W'($urandom);
    ctx.line   = {$urandom, $urandom};
    return ctx;
  endfunction

  function automatic smie_mac_out_t make_out(smie_ctx_t ctx, logic [DATA_W-1:0] data, bit tag_equal,
                                             bit gen_ok, bit dn_err, bit merged);
    smie_mac_out_t out;
    out            = '0;
    out.ctx        = ctx;
    out.data       = data;
    out.tag        = {$urandom, $urandom};
    out.stored_tag = tag_equal ? out.tag : ~out.tag;
    out.tag_equal  = tag_equal;
    out.gen_ok     = gen_ok;
    out.dn_err     = dn_err;
    out.merged     = merged;
    out.syndrome   = tag_equal ? '0 : SYN_W'(1 + ($urandom % TAG_W));
    return out;
  endfunction

  // monitors, sampled before each edge
  typedef struct {
    int unsigned port;
    smie_bresp_t resp;
    int unsigned at;
  } bresp_event_t;

  typedef struct {
    int unsigned port;
    smie_rsp_t   rsp;
    int unsigned at;
  } rsp_event_t;

  typedef struct {
    logic [DOMAIN_W-1:0] domain;
    smie_fault_t         record;
  } fault_event_t;

  smie_mac_in_t  seen_merge[$];
  smie_mac_in_t  seen_wtag[$];
  smie_wline_t   seen_wline[$];
  int unsigned   seen_wline_at[$];
  bresp_event_t  seen_bmac[$];
  bresp_event_t  seen_bref[$];
  logic [OP_W-1:0] seen_cpl[$];
  rsp_event_t    seen_r[$];
  fault_event_t  seen_fault[$];
  int unsigned   wq_credits;
  int unsigned   wtag_credits;
  int unsigned   wbeat_grants[NUM_PORTS];
  int unsigned   mac_out_read_at[RBUF_DEPTH];
  logic [NUM_PORTS-1:0][NUM_RD_TRK-1:0] order_ok_prev;
  logic [NUM_PORTS-1:0] room_prev;

  always @(posedge clk) begin
    if (rst_n) begin
      if (merge_valid && merge_ready) seen_merge.push_back(merge);
      if (wtag_mac_valid && wtag_mac_ready) seen_wtag.push_back(wtag_mac);
      if (wline_valid && wline_ready) begin
        seen_wline.push_back(wline);
        seen_wline_at.push_back(cycle);
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (bmac_valid[p]) seen_bmac.push_back('{p, bmac, cycle});
        if (bref_valid[p]) seen_bref.push_back('{p, bref, cycle});
        if (r_valid[p]) begin
          seen_r.push_back('{p, r[p], cycle});
          if (!order_ok_prev[p][r[p].trk] || !room_prev[p]) begin
            test_errors++;
            $display("FAIL %s: release of port %0d tracker %0d without order or room", test_name,
                     p, r[p].trk);
          end
        end
        if (wbeat_valid[p] && wbeat_ready[p]) wbeat_grants[p]++;
      end
      if (wcpl_valid) seen_cpl.push_back(wcpl_op);
      if (rv_fault_valid) seen_fault.push_back('{rv_fault_domain, rv_fault_record});
      wq_credits += wq_credit;
      if (wtag_credit) wtag_credits++;
      if (dut_mac_out_valid && dut_mac_out.ctx.kind == OP_READ) begin
        mac_out_read_at[{dut_mac_out.ctx.src[PORT_W-1:0], dut_mac_out.ctx.trk}] = cycle;
      end
    end
    order_ok_prev <= order_ok;
    room_prev     <= room;
  end

  task automatic clear_seen();
    seen_merge.delete();
    seen_wtag.delete();
    seen_wline.delete();
    seen_wline_at.delete();
    seen_bmac.delete();
    seen_bref.delete();
    seen_cpl.delete();
    seen_r.delete();
    seen_fault.delete();
    wq_credits   = 0;
    wtag_credits = 0;
    for (int p = 0; p < NUM_PORTS; p++) wbeat_grants[p] = 0;
  endtask

  // inputs change just after an edge, monitors sample at the edge
  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) tick();
  endtask

  // ready modes of the testbench consumers
  localparam int unsigned READY_ALWAYS = 0;
  localparam int unsigned READY_NEVER = 1;
  localparam int unsigned READY_RANDOM = 2;

  int unsigned merge_ready_mode;
  int unsigned wtag_ready_mode;
  int unsigned wline_ready_mode;

  function automatic logic ready_draw(int unsigned mode);
    case (mode)
      READY_NEVER:  return 1'b0;
      READY_RANDOM: return 1'(($urandom % 3) != 0);
      default:      return 1'b1;
    endcase
  endfunction

  logic merge_ready_draw;
  logic wtag_ready_draw;

  always @(posedge clk) begin
    merge_ready_draw <= ready_draw(merge_ready_mode);
    wtag_ready_draw  <= ready_draw(wtag_ready_mode);
    wline_ready      <= ready_draw(wline_ready_mode);
  end

  // mac model for the random write path test, or results and readies straight from the tests
  logic          mac_model_on;
  logic          mac_model_block;
  logic          mac_model_rline_valid;
  logic          mac_model_out_valid;
  smie_mac_out_t mac_model_out;
  logic          dut_mac_out_valid;
  smie_mac_out_t dut_mac_out;

  assign dut_mac_out_valid = mac_model_on ? mac_model_out_valid : mac_out_valid;
  assign dut_mac_out = mac_model_on ? mac_model_out : mac_out;
  assign merge_ready = mac_model_on ? !mac_model_block : merge_ready_draw;
  assign wtag_mac_ready = mac_model_on ? !mac_model_block && !merge_valid && !mac_model_rline_valid
      : wtag_ready_draw;

  task automatic reset_dut();
    merge_ready_mode = READY_ALWAYS;
    wtag_ready_mode  = READY_ALWAYS;
    wline_ready_mode = READY_ALWAYS;
    rst_n            = 1'b0;
    wbeat_valid      = '0;
    wbeat_trk        = '0;
    wbeat_data       = '0;
    wbeat_strb       = '0;
    wtag_valid       = 1'b0;
    wtag             = '0;
    mac_out_valid    = 1'b0;
    mac_out          = '0;
    refuse_valid     = 1'b0;
    refuse           = '0;
    order_ok         = '1;
    room             = '1;
    fq_a_valid       = 1'b0;
    fq_a_domain      = '0;
    fq_a_record      = '0;
    fq_b_valid       = 1'b0;
    fq_b_domain      = '0;
    fq_b_record      = '0;
    fq_pop_valid     = 1'b0;
    fq_pop_domain    = '0;
    fq_clear_valid   = 1'b0;
    fq_clear_domain  = '0;
    idle(4);
    rst_n = 1'b1;
    idle(2);
    clear_seen();
  endtask

  // one mac result for one cycle
  task automatic send_out(smie_mac_out_t out);
    mac_out_valid = 1'b1;
    mac_out       = out;
    tick();
    mac_out_valid = 1'b0;
  endtask

  task automatic send_refuse(smie_ctx_t ctx);
    refuse_valid = 1'b1;
    refuse       = ctx;
    tick();
    refuse_valid = 1'b0;
  endtask

  task automatic send_wtag(smie_ctx_t ctx);
    wtag_valid = 1'b1;
    wtag       = ctx;
    tick();
    wtag_valid = 1'b0;
  endtask

  // beats of one port, in order, each held until taken
  task automatic send_beats(int unsigned port, int unsigned trks[$], logic [DATA_W-1:0] datas[$],
                            logic [STRB_W-1:0] strbs[$]);
    int unsigned start;
    foreach (trks[i]) begin
      wbeat_valid[port] = 1'b1;
      wbeat_trk[port]   = WR_TRK_W'(trks[i]);
      wbeat_data[port]  = datas[i];
      wbeat_strb[port]  = strbs[i];
      start             = cycle;
      do @(posedge clk); while (!wbeat_ready[port] && (cycle - start) < BEAT_WAIT);
      check(wbeat_ready[port], {
            $sformatf("send_beats: wait for wbeat_ready of port %0d: ", port),
            $sformatf("not over within its bound of %0d cycles from cycle %0d", BEAT_WAIT, start)
            });
      #1;
    end
    wbeat_valid[port] = 1'b0;
  endtask


  int unsigned next_op;

  // op numbers wrap, the tests never hold 256 at once
  function automatic int unsigned new_op();
    new_op  = next_op % NUM_OPS;
    next_op = next_op + 1;
  endfunction

  `include "smie_wrv_tests_wpath.svh"
  `include "smie_wrv_tests_rverify.svh"
  `include "smie_wrv_tests_faultq.svh"
  `include "smie_wrv_tests_wrandom.svh"

  // +test=<name> runs one test, named as its task without the test_ prefix
  initial begin
    int unsigned seed;
    string selected;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", selected)) selected = "all";
    void'($urandom(seed));
    cycle        = 0;
    tests_passed = 0;
    tests_failed = 0;
    next_op      = 0;
    test_name    = "reset";
    fq_model_on  = 1'b0;
    mac_model_on = 1'b0;

    if (selected == "all" || selected == "write_to_queue") test_write_to_queue();
    if (selected == "all" || selected == "init_line") test_init_line();
    if (selected == "all" || selected == "merge_by_strobe") test_merge_by_strobe();
    if (selected == "all" || selected == "merge_backpressure") test_merge_backpressure();
    if (selected == "all" || selected == "pwrite_refusal") test_pwrite_refusal();
    if (selected == "all" || selected == "refused_writes") test_refused_writes();
    if (selected == "all" || selected == "write_random") test_write_random();
    if (selected == "all" || selected == "read_bypass_latency") test_read_bypass_latency();
    if (selected == "all" || selected == "read_order_hold") test_read_order_hold();
    if (selected == "all" || selected == "read_parallel_release") test_read_parallel_release();
    if (selected == "all" || selected == "read_release_classes") test_read_release_classes();
    if (selected == "all" || selected == "read_verdicts") test_read_verdicts();
    if (selected == "all" || selected == "refused_reads") test_refused_reads();
    if (selected == "all" || selected == "read_refusal_flood") test_read_refusal_flood();
    if (selected == "all" || selected == "read_marked_turn") test_read_marked_turn();
    if (selected == "all" || selected == "read_pair_latency") test_read_pair_latency();
    if (selected == "all" || selected == "read_random_release") test_read_random_release();
    if (selected == "all" || selected == "fault_filing") test_fault_filing();
    if (selected == "all" || selected == "faultq_two_filings") test_faultq_two_filings();
    if (selected == "all" || selected == "faultq_overflow") test_faultq_overflow();
    if (selected == "all" || selected == "faultq_random") test_faultq_random();
    if (selected == "all" || selected == "faultq_drop_saturation") test_faultq_drop_saturation();

    if (tests_passed + tests_failed == 0) begin
      $display("FAIL %s: no such test", selected);
      tests_failed = 1;
    end
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) begin
      $fatal(1, "unit tests failed");
    end
    $finish;
  end

endmodule
