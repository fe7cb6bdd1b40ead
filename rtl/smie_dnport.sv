module smie_dnport
  import smie_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // axi4 master
    output logic [  ID_W-1:0] m_axi_awid,
    output logic [ADDR_W-1:0] m_axi_awaddr,
    output logic [ LEN_W-1:0] m_axi_awlen,
    output logic [       2:0] m_axi_awsize,
    output logic [       1:0] m_axi_awburst,
    output logic              m_axi_awvalid,
    input  logic              m_axi_awready,
    output logic [DATA_W-1:0] m_axi_wdata,
    output logic [STRB_W-1:0] m_axi_wstrb,
    output logic              m_axi_wlast,
    output logic [ TAG_W-1:0] m_axi_wuser,
    output logic              m_axi_wvalid,
    input  logic              m_axi_wready,
    input  logic [  ID_W-1:0] m_axi_bid,
    input  logic [RESP_W-1:0] m_axi_bresp,
    input  logic              m_axi_bvalid,
    output logic              m_axi_bready,
    output logic [  ID_W-1:0] m_axi_arid,
    output logic [ADDR_W-1:0] m_axi_araddr,
    output logic [ LEN_W-1:0] m_axi_arlen,
    output logic [       2:0] m_axi_arsize,
    output logic [       1:0] m_axi_arburst,
    output logic              m_axi_arvalid,
    input  logic              m_axi_arready,
    input  logic [  ID_W-1:0] m_axi_rid,
    input  logic [DATA_W-1:0] m_axi_rdata,
    input  logic [RESP_W-1:0] m_axi_rresp,
    input  logic              m_axi_rlast,
    input  logic [ TAG_W-1:0] m_axi_ruser,
    input  logic              m_axi_rvalid,
    output logic              m_axi_rready,

    // read requests after the tweak pipeline
    input  logic      tweak_dnport_ar_valid,
    input  smie_ctx_t tweak_dnport_ar,
    output logic      dnport_arb_ar_credit,

    // tagged lines
    input  logic        wpath_dnport_wline_valid,
    input  smie_wline_t wpath_dnport_wline,
    output logic        dnport_wpath_wline_ready,

    // returned lines
    output logic         dnport_mac_rline_valid,
    output smie_mac_in_t dnport_mac_rline,
    input  logic         mac_dnport_rline_ready,

    // completions
    output logic            dnport_optable_cpl_rd_valid,
    output logic [OP_W-1:0] dnport_optable_cpl_rd_op,
    output logic            dnport_optable_cpl_wr_valid,
    output logic [OP_W-1:0] dnport_optable_cpl_wr_op,

    // downstream write errors
    output logic                       dnport_faultq_valid,
    output logic        [DOMAIN_W-1:0] dnport_faultq_domain,
    output smie_fault_t                dnport_faultq_record,

    // maintenance writes in memory
    output logic          dnport_maint_bdone_valid,
    output smie_op_kind_e dnport_maint_bdone_kind
);
  localparam int unsigned AR_FIFO_DEPTH = 32;
  localparam int unsigned AR_CNT_W = $clog2(AR_FIFO_DEPTH + 1);
  localparam int unsigned SLICE_DEPTH = 2;
  localparam int unsigned SLICE_CNT_W = $clog2(SLICE_DEPTH + 1);
  localparam int unsigned RD_INFLIGHT_W = $clog2(DN_RD_MAX + 1);
  localparam int unsigned WR_INFLIGHT_W = $clog2(DN_WR_MAX + 1);
  localparam logic [2:0] AXI_SIZE_LINE = 3'd6;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;

  typedef struct packed {
    logic [OP_W-1:0]   op;
    logic [LINE_W-1:0] line;
    logic [SLOT_W-1:0] slot;
    logic              completes;
  } ar_entry_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [TAG_W-1:0]  stored_tag;
    logic              dn_err;
    logic [OP_W-1:0]   op;
    logic [SLOT_W-1:0] slot;
    logic              completes;
  } r_entry_t;

  typedef struct packed {
    logic [OP_W-1:0]   op;
    logic [LINE_W-1:0] line;
  } aw_entry_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [TAG_W-1:0]  tag;
  } w_entry_t;

  typedef struct packed {
    smie_op_kind_e       kind;
    logic [SLOT_W-1:0]   slot;
    logic [DOMAIN_W-1:0] domain;
    logic [LINE_W-1:0]   line;
  } wr_info_t;

  // read side
  ar_entry_t                                 ar_push_entry;
  ar_entry_t                                 ar_head;
  logic                                      ar_head_valid;
  logic                                      ar_fire;
  logic                                      r_fire;
  logic      [RD_INFLIGHT_W-1:0]             rd_inflight_q;
  logic      [      NUM_OPS-1:0][SLOT_W-1:0] rd_slot_q;
  logic      [      NUM_OPS-1:0]             rd_completes_q;
  r_entry_t                                  r_push_entry;
  r_entry_t                                  r_head;
  logic                                      rline_fire;

  logic                                      port_open_q;
  logic                                      r_push_ready;

  // write side
  aw_entry_t                                 aw_push_entry;
  aw_entry_t                                 aw_head;
  w_entry_t                                  w_push_entry;
  w_entry_t                                  w_head;
  wr_info_t                                  wr_info_push;
  wr_info_t                                  wr_info_s2;
  logic                                      aw_push_ready;
  logic                                      w_push_ready;
  logic                                      wline_fire;
  logic                                      b_fire;
  logic      [WR_INFLIGHT_W-1:0]             wr_inflight_q;
  logic                                      b_valid_s1_q;
  logic      [         OP_W-1:0]             b_op_s1_q;
  logic                                      b_err_s1_q;
  logic                                      b_valid_s2_q;
  logic      [         OP_W-1:0]             b_op_s2_q;
  logic                                      b_err_s2_q;

  // fifo status, read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                      ar_push_ready;
  logic      [     AR_CNT_W-1:0]             ar_count;
  logic      [  SLICE_CNT_W-1:0]             r_count;
  logic      [  SLICE_CNT_W-1:0]             aw_count;
  logic      [  SLICE_CNT_W-1:0]             w_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // rlast is set on every single-beat read, and only some context fields are used here
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                      unused_inputs;
  assign unused_inputs = ^{m_axi_rlast, tweak_dnport_ar.src, tweak_dnport_ar.trk,
                           tweak_dnport_ar.domain, tweak_dnport_ar.gen,
                           wpath_dnport_wline.ctx.src,
                           wpath_dnport_wline.ctx.trk, wpath_dnport_wline.ctx.gen};
  /* verilator lint_on UNUSEDSIGNAL */

  // r, b and the write line input stay closed while the block is in reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_open_q <= 1'b0;
    end else begin
      port_open_q <= 1'b1;
    end
  end

  // read request queue, the arbiter holds its credit
  always_comb begin
    ar_push_entry           = '0;
    ar_push_entry.op        = tweak_dnport_ar.op;
    ar_push_entry.line      = tweak_dnport_ar.line;
    ar_push_entry.slot      = tweak_dnport_ar.slot;
    ar_push_entry.completes = (tweak_dnport_ar.kind != OP_PWRITE);
  end

  smie_fifo #(
      .DEPTH(AR_FIFO_DEPTH),
      .WIDTH($bits(ar_entry_t))
  ) u_ar_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(tweak_dnport_ar_valid),
      .push_ready(ar_push_ready),
      .push_data (ar_push_entry),
      .pop_valid (ar_head_valid),
      .pop_ready (ar_fire),
      .pop_data  (ar_head),
      .count     (ar_count)
  );

  // ar issue
  assign m_axi_arvalid = ar_head_valid && (rd_inflight_q < RD_INFLIGHT_W'(DN_RD_MAX));
  assign m_axi_arid    = ar_head.op;
  assign m_axi_araddr  = {ar_head.line, LINE_OFFSET_W'(0)};
  assign m_axi_arlen   = '0;
  assign m_axi_arsize  = AXI_SIZE_LINE;
  assign m_axi_arburst = AXI_BURST_INCR;
  assign ar_fire       = m_axi_arvalid && m_axi_arready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dnport_arb_ar_credit <= 1'b0;
    end else begin
      dnport_arb_ar_credit <= ar_fire;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_inflight_q <= '0;
    end else if (ar_fire != r_fire) begin
      rd_inflight_q <= ar_fire ? rd_inflight_q + 1'b1 : rd_inflight_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_fire) begin
      rd_slot_q[ar_head.op]      <= ar_head.slot;
      rd_completes_q[ar_head.op] <= ar_head.completes;
    end
  end

  // r register slice to the mac input
  assign m_axi_rready = port_open_q && r_push_ready;
  assign r_fire       = m_axi_rvalid && m_axi_rready;

  always_comb begin
    r_push_entry            = '0;
    r_push_entry.data       = m_axi_rdata;
    r_push_entry.stored_tag = m_axi_ruser;
    r_push_entry.dn_err     = (m_axi_rresp != RESP_OKAY);
    r_push_entry.op         = m_axi_rid;
    r_push_entry.slot       = rd_slot_q[m_axi_rid];
    r_push_entry.completes  = rd_completes_q[m_axi_rid];
  end

  smie_fifo #(
      .DEPTH(SLICE_DEPTH),
      .WIDTH($bits(r_entry_t))
  ) u_r_slice (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(m_axi_rvalid && port_open_q),
      .push_ready(r_push_ready),
      .push_data (r_push_entry),
      .pop_valid (dnport_mac_rline_valid),
      .pop_ready (mac_dnport_rline_ready),
      .pop_data  (r_head),
      .count     (r_count)
  );

  always_comb begin
    dnport_mac_rline            = '0;
    dnport_mac_rline.data       = r_head.data;
    dnport_mac_rline.stored_tag = r_head.stored_tag;
    dnport_mac_rline.dn_err     = r_head.dn_err;
    dnport_mac_rline.merged     = 1'b0;
    dnport_mac_rline.op         = r_head.op;
    dnport_mac_rline.slot       = r_head.slot;
  end

  assign rline_fire = dnport_mac_rline_valid && mac_dnport_rline_ready;
  assign dnport_optable_cpl_rd_valid = rline_fire && r_head.completes;
  assign dnport_optable_cpl_rd_op = r_head.op;

  // tagged lines into independent aw and w queues
  assign dnport_wpath_wline_ready = port_open_q && aw_push_ready && w_push_ready
                                    && (wr_inflight_q < WR_INFLIGHT_W'(DN_WR_MAX));
  assign wline_fire = wpath_dnport_wline_valid && dnport_wpath_wline_ready;

  always_comb begin
    aw_push_entry       = '0;
    aw_push_entry.op    = wpath_dnport_wline.ctx.op;
    aw_push_entry.line  = wpath_dnport_wline.ctx.line;
    w_push_entry        = '0;
    w_push_entry.data   = wpath_dnport_wline.data;
    w_push_entry.tag    = wpath_dnport_wline.tag;
    wr_info_push        = '0;
    wr_info_push.kind   = wpath_dnport_wline.ctx.kind;
    wr_info_push.slot   = wpath_dnport_wline.ctx.slot;
    wr_info_push.domain = wpath_dnport_wline.ctx.domain;
    wr_info_push.line   = wpath_dnport_wline.ctx.line;
  end

  smie_fifo #(
      .DEPTH(SLICE_DEPTH),
      .WIDTH($bits(aw_entry_t))
  ) u_aw_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(wline_fire),
      .push_ready(aw_push_ready),
      .push_data (aw_push_entry),
      .pop_valid (m_axi_awvalid),
      .pop_ready (m_axi_awready),
      .pop_data  (aw_head),
      .count     (aw_count)
  );

  smie_fifo #(
      .DEPTH(SLICE_DEPTH),
      .WIDTH($bits(w_entry_t))
  ) u_w_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(wline_fire),
      .push_ready(w_push_ready),
      .push_data (w_push_entry),
      .pop_valid (m_axi_wvalid),
      .pop_ready (m_axi_wready),
      .pop_data  (w_head),
      .count     (w_count)
  );

  assign m_axi_awid    = aw_head.op;
  assign m_axi_awaddr  = {aw_head.line, LINE_OFFSET_W'(0)};
  assign m_axi_awlen   = '0;
  assign m_axi_awsize  = AXI_SIZE_LINE;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_wdata   = w_head.data;
  assign m_axi_wuser   = w_head.tag;
  assign m_axi_wstrb   = '1;
  assign m_axi_wlast   = 1'b1;

  // write limit counted from acceptance to b
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_inflight_q <= '0;
    end else if (wline_fire != b_fire) begin
      wr_inflight_q <= wline_fire ? wr_inflight_q + 1'b1 : wr_inflight_q - 1'b1;
    end
  end

  // slot, domain and line of each write op
  smie_ram_1r1w #(
      .DEPTH(NUM_OPS),
      .WIDTH($bits(wr_info_t))
  ) u_wr_info (
      .clk    (clk),
      .wr_en  (wline_fire),
      .wr_addr(wpath_dnport_wline.ctx.op),
      .wr_data(wr_info_push),
      .rd_en  (b_valid_s1_q),
      .rd_addr(b_op_s1_q),
      .rd_data(wr_info_s2)
  );

  // b register slice, every response is taken once out of reset
  assign m_axi_bready = port_open_q;
  assign b_fire       = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_s1_q <= 1'b0;
      b_valid_s2_q <= 1'b0;
    end else begin
      b_valid_s1_q <= b_fire;
      b_valid_s2_q <= b_valid_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (b_fire) begin
      b_op_s1_q  <= m_axi_bid;
      b_err_s1_q <= (m_axi_bresp != RESP_OKAY);
    end
  end

  always_ff @(posedge clk) begin
    if (b_valid_s1_q) begin
      b_op_s2_q  <= b_op_s1_q;
      b_err_s2_q <= b_err_s1_q;
    end
  end

  // completion and write fault
  assign dnport_optable_cpl_wr_valid = b_valid_s2_q;
  assign dnport_optable_cpl_wr_op    = b_op_s2_q;

  always_comb begin
    dnport_faultq_valid           = b_valid_s2_q && b_err_s2_q;
    dnport_faultq_domain          = wr_info_s2.domain;
    dnport_faultq_record          = '0;
    dnport_faultq_record.kind     = FAULT_DN_WRITE;
    dnport_faultq_record.syndrome = '0;
    dnport_faultq_record.slot     = wr_info_s2.slot;
    dnport_faultq_record.line     = wr_info_s2.line;
  end

  assign dnport_maint_bdone_valid = b_valid_s2_q && (wr_info_s2.kind inside {OP_INIT, OP_WBACK});
  assign dnport_maint_bdone_kind  = wr_info_s2.kind;

endmodule
