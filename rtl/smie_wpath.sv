module smie_wpath
  import smie_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // write data beats
    input  logic [NUM_PORTS-1:0]               ingress_wpath_wbeat_valid,
    input  logic [NUM_PORTS-1:0][WR_TRK_W-1:0] ingress_wpath_wbeat_trk,
    input  logic [NUM_PORTS-1:0][  DATA_W-1:0] ingress_wpath_wbeat_data,
    input  logic [NUM_PORTS-1:0][  STRB_W-1:0] ingress_wpath_wbeat_strb,
    output logic [NUM_PORTS-1:0]               wpath_ingress_wbeat_ready,

    // write-type operations after the tweak pipeline
    input  logic      tweak_wpath_wtag_valid,
    // domain, generation and line are not needed to fetch the data
    /* verilator lint_off UNUSEDSIGNAL */
    input  smie_ctx_t tweak_wpath_wtag,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      wpath_arb_wtag_credit,

    // mac inputs
    output logic         wpath_mac_merge_valid,
    output smie_mac_in_t wpath_mac_merge,
    input  logic         mac_wpath_merge_ready,
    output logic         wpath_mac_wtag_valid,
    output smie_mac_in_t wpath_mac_wtag,
    input  logic         mac_wpath_wtag_ready,

    // mac result
    input logic          mac_out_valid,
    // stored tag, syndrome and most of the context are for the read verifier
    /* verilator lint_off UNUSEDSIGNAL */
    input smie_mac_out_t mac_out,
    /* verilator lint_on UNUSEDSIGNAL */

    // refused writes
    input logic      optable_refuse_valid,
    // only the fields of the write response are used
    /* verilator lint_off UNUSEDSIGNAL */
    input smie_ctx_t optable_refuse,
    /* verilator lint_on UNUSEDSIGNAL */

    // corrected lines of the correction search, one cycle after the read
    output logic                wpath_search_rd_en,
    output logic [DOMAIN_W-1:0] wpath_search_rd_job,
    input  logic [  DATA_W-1:0] search_wpath_rd_data,

    // downstream write queue
    output logic              wpath_dnport_wline_valid,
    output smie_wline_t       wpath_dnport_wline,
    input  logic              dnport_wpath_wline_ready,
    output logic        [1:0] wpath_arb_wq_credit,

    // write responses
    output logic        [NUM_PORTS-1:0] wpath_ingress_bmac_valid,
    output smie_bresp_t                 wpath_ingress_bmac,
    output logic        [NUM_PORTS-1:0] wpath_ingress_bref_valid,
    output smie_bresp_t                 wpath_ingress_bref,

    // partial writes refused after their own read
    output logic            wpath_optable_cpl_valid,
    output logic [OP_W-1:0] wpath_optable_cpl_op
);

  localparam int unsigned WTAG_FIFO_DEPTH = 32;
  localparam int unsigned WTAG_CNT_W = $clog2(WTAG_FIFO_DEPTH + 1);
  localparam int unsigned WTAG_OUT_DEPTH = 3;
  localparam int unsigned WTAG_OUT_CNT_W = $clog2(WTAG_OUT_DEPTH + 1);
  // a merge waits only while the mac refuses it, so the queue holds at most the lines inside
  // the mac and the merge pipeline
  localparam int unsigned MERGE_Q_DEPTH = 32;
  localparam int unsigned MERGE_Q_CNT_W = $clog2(MERGE_Q_DEPTH + 1);
  localparam int unsigned WQ_CNT_W = $clog2(WQ_DEPTH + 1);
  localparam int unsigned MAC_IN_W = $bits(smie_mac_in_t);
  localparam int unsigned WLINE_W = $bits(smie_wline_t);
  localparam int unsigned BYTE_W = 8;

  typedef struct packed {
    logic [STRB_W-1:0] strb;
    logic [DATA_W-1:0] data;
  } wbuf_entry_t;

  localparam int unsigned WBUF_W = $bits(wbuf_entry_t);

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [OP_W-1:0]   op;
    logic [SLOT_W-1:0] slot;
  } merge_line_t;

  typedef struct packed {
    smie_op_kind_e       kind;
    logic [PORT_W-1:0]   port;
    logic [WR_TRK_W-1:0] trk;
    logic [OP_W-1:0]     op;
    logic [SLOT_W-1:0]   slot;
  } wtag_entry_t;

  localparam int unsigned WTAG_W = $bits(wtag_entry_t);

  typedef struct packed {
    smie_op_kind_e     kind;
    logic [OP_W-1:0]   op;
    logic [SLOT_W-1:0] slot;
  } wtag_head_t;

  localparam int unsigned MERGE_W = $bits(merge_line_t);

  // observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            wtag_fifo_push_ready;
  logic        [   WTAG_CNT_W-1:0] wtag_fifo_count;
  logic                            wtag_out_push_ready;
  logic        [MERGE_Q_CNT_W-1:0] merge_q_ram_count;
  logic        [     WQ_CNT_W-1:0] wq_ram_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // write beat arbitration
  logic        [       PORT_W-1:0] wbeat_last_port_q;
  logic                            wbeat_grant_valid;
  logic        [       PORT_W-1:0] wbeat_grant_port;
  logic                            wbuf_wr_valid_s1_q;
  logic        [   WBUF_IDX_W-1:0] wbuf_wr_idx_s1_q;
  wbuf_entry_t                     wbuf_wr_entry_s1_q;

  always_comb begin
    wbeat_grant_valid = 1'b0;
    wbeat_grant_port  = wbeat_last_port_q;
    for (int unsigned offset = 1; offset <= NUM_PORTS; offset++) begin
      if (!wbeat_grant_valid && ingress_wpath_wbeat_valid[PORT_W'(wbeat_last_port_q+offset)]) begin
        wbeat_grant_valid = 1'b1;
        wbeat_grant_port  = PORT_W'(wbeat_last_port_q + offset);
      end
    end
  end

  always_comb begin
    wpath_ingress_wbeat_ready = '0;
    if (wbeat_grant_valid) begin
      wpath_ingress_wbeat_ready[wbeat_grant_port] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbeat_last_port_q <= '0;
    end else if (wbeat_grant_valid) begin
      wbeat_last_port_q <= wbeat_grant_port;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbuf_wr_valid_s1_q <= 1'b0;
    end else begin
      wbuf_wr_valid_s1_q <= wbeat_grant_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (wbeat_grant_valid) begin
      wbuf_wr_idx_s1_q <= {wbeat_grant_port, ingress_wpath_wbeat_trk[wbeat_grant_port]};
      wbuf_wr_entry_s1_q.strb <= ingress_wpath_wbeat_strb[wbeat_grant_port];
      wbuf_wr_entry_s1_q.data <= ingress_wpath_wbeat_data[wbeat_grant_port];
    end
  end

  // write data buffer
  logic                         wbuf_rd_en;
  logic        [WBUF_IDX_W-1:0] wbuf_rd_idx;
  wbuf_entry_t                  wbuf_rd_entry_s1;

  smie_ram_1r1w #(
      .DEPTH(WBUF_DEPTH),
      .WIDTH(WBUF_W)
  ) u_wbuf (
      .clk    (clk),
      .wr_en  (wbuf_wr_valid_s1_q),
      .wr_addr(wbuf_wr_idx_s1_q),
      .wr_data(wbuf_wr_entry_s1_q),
      .rd_en  (wbuf_rd_en),
      .rd_addr(wbuf_rd_idx),
      .rd_data(wbuf_rd_entry_s1)
  );

  // mac result decode
  logic mac_out_verified_s0;
  logic mac_out_wq_push_s0;
  logic mac_out_merge_s0;
  logic mac_out_pwrite_fail_s0;
  logic mac_out_bmac_s0;

  assign mac_out_verified_s0 = mac_out.tag_equal && mac_out.gen_ok && !mac_out.dn_err;
  assign mac_out_wq_push_s0 = mac_out_valid
      && ((mac_out.ctx.kind inside {OP_WRITE, OP_INIT, OP_WBACK})
      || (mac_out.ctx.kind == OP_PWRITE && mac_out.merged));
  assign mac_out_merge_s0 = mac_out_valid && mac_out.ctx.kind == OP_PWRITE && !mac_out.merged
      && mac_out_verified_s0;
  assign mac_out_pwrite_fail_s0 = mac_out_valid && mac_out.ctx.kind == OP_PWRITE
      && !mac_out.merged && !mac_out_verified_s0;
  assign mac_out_bmac_s0 = (mac_out_wq_push_s0 && op_is_upstream_write(
      mac_out.ctx.kind
  )) || mac_out_pwrite_fail_s0;

  // wtag fifo and buffer read
  logic                              wtag_fifo_head_valid;
  wtag_entry_t                       wtag_fifo_entry;
  wtag_entry_t                       wtag_fifo_head;
  logic                              wtag_fifo_pop_s0;
  logic                              wtag_head_needs_wbuf;
  logic                              wtag_valid_s1_q;
  wtag_head_t                        wtag_head_s1_q;
  logic         [WTAG_OUT_CNT_W-1:0] wtag_out_count;
  logic         [  WTAG_OUT_CNT_W:0] wtag_out_used;
  logic                              wtag_out_room;
  smie_mac_in_t                      wtag_mac_in_s1;

  always_comb begin
    wtag_fifo_entry.kind = tweak_wpath_wtag.kind;
    wtag_fifo_entry.port = tweak_wpath_wtag.src[PORT_W-1:0];
    wtag_fifo_entry.trk  = tweak_wpath_wtag.trk[WR_TRK_W-1:0];
    wtag_fifo_entry.op   = tweak_wpath_wtag.op;
    wtag_fifo_entry.slot = tweak_wpath_wtag.slot;
  end

  smie_fifo #(
      .DEPTH(WTAG_FIFO_DEPTH),
      .WIDTH(WTAG_W)
  ) u_wtag_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(tweak_wpath_wtag_valid),
      .push_ready(wtag_fifo_push_ready),
      .push_data (wtag_fifo_entry),
      .pop_valid (wtag_fifo_head_valid),
      .pop_ready (wtag_fifo_pop_s0),
      .pop_data  (wtag_fifo_head),
      .count     (wtag_fifo_count)
  );

  // the merge owns the buffer read port when it needs it, an init head reads nothing and a
  // write-back reads its line from the search
  assign wtag_head_needs_wbuf = !(wtag_fifo_head.kind inside {OP_INIT, OP_WBACK});
  assign wpath_search_rd_en = wtag_fifo_pop_s0 && (wtag_fifo_head.kind == OP_WBACK);
  assign wpath_search_rd_job = wtag_fifo_head.trk[DOMAIN_W-1:0];
  assign wtag_out_used = (WTAG_OUT_CNT_W + 1)'(wtag_out_count)
      + (WTAG_OUT_CNT_W + 1)'(wtag_valid_s1_q);
  assign wtag_out_room = wtag_out_used < (WTAG_OUT_CNT_W + 1)'(WTAG_OUT_DEPTH);
  assign wtag_fifo_pop_s0 = wtag_fifo_head_valid && wtag_out_room
      && !(wtag_head_needs_wbuf && mac_out_merge_s0);

  assign wbuf_rd_en = mac_out_merge_s0 || (wtag_fifo_pop_s0 && wtag_head_needs_wbuf);
  assign wbuf_rd_idx = mac_out_merge_s0
      ? {mac_out.ctx.src[PORT_W-1:0], mac_out.ctx.trk[WR_TRK_W-1:0]}
      : {wtag_fifo_head.port, wtag_fifo_head.trk};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wtag_valid_s1_q <= 1'b0;
    end else begin
      wtag_valid_s1_q <= wtag_fifo_pop_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (wtag_fifo_pop_s0) begin
      wtag_head_s1_q.kind <= wtag_fifo_head.kind;
      wtag_head_s1_q.op   <= wtag_fifo_head.op;
      wtag_head_s1_q.slot <= wtag_fifo_head.slot;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wpath_arb_wtag_credit <= 1'b0;
    end else begin
      wpath_arb_wtag_credit <= wtag_fifo_pop_s0;
    end
  end

  // wtag line to the mac
  always_comb begin
    wtag_mac_in_s1            = '0;
    case (wtag_head_s1_q.kind)
      OP_INIT:  wtag_mac_in_s1.data = '0;
      OP_WBACK: wtag_mac_in_s1.data = search_wpath_rd_data;
      default:  wtag_mac_in_s1.data = wbuf_rd_entry_s1.data;
    endcase
    wtag_mac_in_s1.stored_tag = '0;
    wtag_mac_in_s1.dn_err     = 1'b0;
    wtag_mac_in_s1.merged     = 1'b0;
    wtag_mac_in_s1.op         = wtag_head_s1_q.op;
    wtag_mac_in_s1.slot       = wtag_head_s1_q.slot;
  end

  smie_fifo #(
      .DEPTH(WTAG_OUT_DEPTH),
      .WIDTH(MAC_IN_W)
  ) u_wtag_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(wtag_valid_s1_q),
      .push_ready(wtag_out_push_ready),
      .push_data (wtag_mac_in_s1),
      .pop_valid (wpath_mac_wtag_valid),
      .pop_ready (mac_wpath_wtag_ready),
      .pop_data  (wpath_mac_wtag),
      .count     (wtag_out_count)
  );

  // partial write merge
  logic                     merge_valid_s1_q;
  logic        [DATA_W-1:0] merge_old_data_s1_q;
  logic        [  OP_W-1:0] merge_op_s1_q;
  logic        [SLOT_W-1:0] merge_slot_s1_q;
  merge_line_t              merge_line_s1;
  logic                     merge_q_valid;
  merge_line_t              merge_q_head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_valid_s1_q <= 1'b0;
    end else begin
      merge_valid_s1_q <= mac_out_merge_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (mac_out_merge_s0) begin
      merge_old_data_s1_q <= mac_out.data;
      merge_op_s1_q       <= mac_out.ctx.op;
      merge_slot_s1_q     <= mac_out.ctx.slot;
    end
  end

  always_comb begin
    merge_line_s1.op   = merge_op_s1_q;
    merge_line_s1.slot = merge_slot_s1_q;
    for (int unsigned byte_index = 0; byte_index < STRB_W; byte_index++) begin
      merge_line_s1.data[byte_index*BYTE_W+:BYTE_W] = wbuf_rd_entry_s1.strb[byte_index]
          ? wbuf_rd_entry_s1.data[byte_index*BYTE_W+:BYTE_W]
          : merge_old_data_s1_q[byte_index*BYTE_W+:BYTE_W];
    end
  end

  smie_wpath_lineq #(
      .DEPTH(MERGE_Q_DEPTH),
      .WIDTH(MERGE_W)
  ) u_merge_q (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(merge_valid_s1_q),
      .push_data (merge_line_s1),
      .pop_valid (merge_q_valid),
      .pop_ready (mac_wpath_merge_ready),
      .pop_data  (merge_q_head),
      .ram_count (merge_q_ram_count)
  );

  assign wpath_mac_merge_valid = merge_q_valid;

  always_comb begin
    wpath_mac_merge            = '0;
    wpath_mac_merge.data       = merge_q_head.data;
    wpath_mac_merge.stored_tag = '0;
    wpath_mac_merge.dn_err     = 1'b0;
    wpath_mac_merge.merged     = 1'b1;
    wpath_mac_merge.op         = merge_q_head.op;
    wpath_mac_merge.slot       = merge_q_head.slot;
  end

  // downstream write queue
  smie_wline_t wq_push_line_s0;
  logic        wq_pop;

  always_comb begin
    wq_push_line_s0      = '0;
    wq_push_line_s0.data = mac_out.data;
    wq_push_line_s0.tag  = mac_out.tag;
    wq_push_line_s0.ctx  = mac_out.ctx;
  end

  smie_wpath_lineq #(
      .DEPTH(WQ_DEPTH),
      .WIDTH(WLINE_W)
  ) u_wq (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(mac_out_wq_push_s0),
      .push_data (wq_push_line_s0),
      .pop_valid (wpath_dnport_wline_valid),
      .pop_ready (dnport_wpath_wline_ready),
      .pop_data  (wpath_dnport_wline),
      .ram_count (wq_ram_count)
  );

  assign wq_pop = wpath_dnport_wline_valid && dnport_wpath_wline_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wpath_arb_wq_credit <= '0;
    end else begin
      wpath_arb_wq_credit <= 2'(wq_pop) + 2'(mac_out_pwrite_fail_s0);
    end
  end

  // write responses after the mac
  smie_bresp_t bmac_s0;

  always_comb begin
    bmac_s0         = '0;
    bmac_s0.trk     = mac_out.ctx.trk[WR_TRK_W-1:0];
    bmac_s0.resp    = mac_out_pwrite_fail_s0 ? RESP_SLVERR : RESP_OKAY;
    bmac_s0.slot    = mac_out.ctx.slot;
    bmac_s0.counted = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wpath_ingress_bmac_valid <= '0;
    end else begin
      wpath_ingress_bmac_valid <= '0;
      if (mac_out_bmac_s0) begin
        wpath_ingress_bmac_valid[mac_out.ctx.src[PORT_W-1:0]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wpath_ingress_bmac <= '0;
    end else if (mac_out_bmac_s0) begin
      wpath_ingress_bmac <= bmac_s0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wpath_optable_cpl_valid <= 1'b0;
    end else begin
      wpath_optable_cpl_valid <= mac_out_pwrite_fail_s0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wpath_optable_cpl_op <= '0;
    end else if (mac_out_pwrite_fail_s0) begin
      wpath_optable_cpl_op <= mac_out.ctx.op;
    end
  end

  // refused writes
  logic        bref_s0;
  smie_bresp_t bref_resp_s0;

  assign bref_s0 = optable_refuse_valid && op_is_upstream_write(optable_refuse.kind);

  always_comb begin
    bref_resp_s0         = '0;
    bref_resp_s0.trk     = optable_refuse.trk[WR_TRK_W-1:0];
    bref_resp_s0.resp    = RESP_SLVERR;
    bref_resp_s0.slot    = optable_refuse.slot;
    bref_resp_s0.counted = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wpath_ingress_bref_valid <= '0;
    end else begin
      wpath_ingress_bref_valid <= '0;
      if (bref_s0) begin
        wpath_ingress_bref_valid[optable_refuse.src[PORT_W-1:0]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wpath_ingress_bref <= '0;
    end else if (bref_s0) begin
      wpath_ingress_bref <= bref_resp_s0;
    end
  end

endmodule
