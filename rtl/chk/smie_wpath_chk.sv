module smie_wpath_chk
  import smie_pkg::*;
#(
    parameter int unsigned MERGE_Q_DEPTH = 32,
    localparam int unsigned WTAG_FIFO_DEPTH = 32,
    localparam int unsigned WTAG_CNT_W = $clog2(WTAG_FIFO_DEPTH + 1),
    localparam int unsigned MERGE_Q_CNT_W = $clog2(MERGE_Q_DEPTH + 1),
    localparam int unsigned WQ_CNT_W = $clog2(WQ_DEPTH + 1)
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic          [    NUM_PORTS-1:0] ingress_wpath_wbeat_valid,
    input logic          [    NUM_PORTS-1:0][WR_TRK_W-1:0] ingress_wpath_wbeat_trk,
    input logic          [    NUM_PORTS-1:0] wpath_ingress_wbeat_ready,
    input logic                              tweak_wpath_wtag_valid,
    // the checker looks at kinds and ops only
    /* verilator lint_off UNUSEDSIGNAL */
    input smie_ctx_t                         tweak_wpath_wtag,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                              wtag_fifo_push_ready,
    input logic          [   WTAG_CNT_W-1:0] wtag_fifo_count,
    input logic                              wpath_arb_wtag_credit,
    input logic                              wtag_out_push_ready,
    input logic                              wtag_valid_s1_q,
    input logic                              wpath_mac_merge_valid,
    input smie_mac_in_t                      wpath_mac_merge,
    input logic                              mac_wpath_merge_ready,
    input logic                              wpath_mac_wtag_valid,
    input smie_mac_in_t                      wpath_mac_wtag,
    input logic                              mac_wpath_wtag_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input smie_mac_out_t                     mac_out,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                              mac_out_wq_push_s0,
    input logic                              mac_out_merge_s0,
    input logic                              mac_out_pwrite_fail_s0,
    input logic                              merge_valid_s1_q,
    input logic          [MERGE_Q_CNT_W-1:0] merge_q_ram_count,
    input logic          [     WQ_CNT_W-1:0] wq_ram_count,
    input logic                              wpath_dnport_wline_valid,
    input smie_wline_t                       wpath_dnport_wline,
    input logic                              dnport_wpath_wline_ready,
    input logic          [              1:0] wpath_arb_wq_credit,
    input logic          [    NUM_PORTS-1:0] wpath_ingress_bmac_valid,
    input logic          [    NUM_PORTS-1:0] wpath_ingress_bref_valid,
    input logic                              wbuf_rd_en,
    input logic                              wtag_fifo_pop_s0,
    input logic                              wtag_head_needs_wbuf,
    input logic          [   WBUF_IDX_W-1:0] wbuf_rd_idx,
    input logic                              wbuf_wr_valid_s1_q,
    input logic          [   WBUF_IDX_W-1:0] wbuf_wr_idx_s1_q
);

  // disable iff samples the asynchronous reset, which is harmless in assertions
  /* verilator lint_off SYNCASYNCNET */

  // write beats
  a_wbuf_write_from_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      wbuf_wr_valid_s1_q |-> $past(|(ingress_wpath_wbeat_valid & wpath_ingress_wbeat_ready)));
  a_wbeat_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(wpath_ingress_wbeat_ready));
  a_wbeat_grant_has_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    (wpath_ingress_wbeat_ready & ~ingress_wpath_wbeat_valid) == '0);

  // A beat waiting in a port's w register is granted within one round of the ports, and it is in
  // the buffer before its write tag or merge reads the entry.
  logic [NUM_PORTS-1:0][PORT_W:0] wbeat_wait_q;
  logic                           wbuf_rd_waiting;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbeat_wait_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (ingress_wpath_wbeat_valid[p] && !wpath_ingress_wbeat_ready[p]) begin
          wbeat_wait_q[p] <= wbeat_wait_q[p] + 1'b1;
        end else begin
          wbeat_wait_q[p] <= '0;
        end
      end
    end
  end

  always_comb begin
    wbuf_rd_waiting = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (ingress_wpath_wbeat_valid[p]
          && ({PORT_W'(p), ingress_wpath_wbeat_trk[p]} == wbuf_rd_idx)) begin
        wbuf_rd_waiting = 1'b1;
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_wbeat_wait
    a_wbeat_wait_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
      wbeat_wait_q[p] < (PORT_W + 1)'(NUM_PORTS));
  end

  a_wbuf_read_after_beat :
  assert property (@(posedge clk) disable iff (!rst_n) wbuf_rd_en |-> !wbuf_rd_waiting);

  // wtag fifo, its depth is the arbiter credit
  logic [WTAG_CNT_W:0] wtag_outstanding_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wtag_outstanding_q <= '0;
    end else begin
      wtag_outstanding_q <= wtag_outstanding_q + (WTAG_CNT_W + 1)'(tweak_wpath_wtag_valid)
          - (WTAG_CNT_W + 1)'(wpath_arb_wtag_credit);
    end
  end

  a_wtag_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    tweak_wpath_wtag_valid |-> wtag_fifo_push_ready);
  a_wtag_credits_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    wtag_outstanding_q <= (WTAG_CNT_W + 1)'(WTAG_FIFO_DEPTH));
  a_wtag_credit_not_early :
  assert property (@(posedge clk) disable iff (!rst_n)
    wpath_arb_wtag_credit |-> wtag_outstanding_q != '0);
  a_wtag_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
    (WTAG_CNT_W + 1)'(wtag_fifo_count) + (WTAG_CNT_W + 1)'(wpath_arb_wtag_credit)
    == wtag_outstanding_q);
  a_wtag_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    tweak_wpath_wtag_valid |-> tweak_wpath_wtag.kind inside {OP_WRITE, OP_INIT, OP_WBACK});
  a_wtag_out_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) wtag_valid_s1_q |-> wtag_out_push_ready);

  // buffer read port, one reader per cycle
  a_wbuf_merge_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    mac_out_merge_s0 |-> !(wtag_fifo_pop_s0 && wtag_head_needs_wbuf));
  a_wbuf_no_read_of_written_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    wbuf_rd_en && wbuf_wr_valid_s1_q |-> wbuf_rd_idx != wbuf_wr_idx_s1_q);
  a_wbuf_read_has_user :
  assert property (@(posedge clk) disable iff (!rst_n)
    wbuf_rd_en |-> mac_out_merge_s0 || wtag_fifo_pop_s0);

  // merge and write queues
  a_merge_q_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    merge_valid_s1_q |-> merge_q_ram_count != MERGE_Q_CNT_W'(MERGE_Q_DEPTH));
  a_wq_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    mac_out_wq_push_s0 |-> wq_ram_count != WQ_CNT_W'(WQ_DEPTH));

  // held handshakes
  a_merge_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    wpath_mac_merge_valid && !mac_wpath_merge_ready |=> wpath_mac_merge_valid && $stable(
      wpath_mac_merge
  ));
  a_merge_marked :
  assert property (@(posedge clk) disable iff (!rst_n)
    wpath_mac_merge_valid |-> wpath_mac_merge.merged);
  a_wtag_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    wpath_mac_wtag_valid && !mac_wpath_wtag_ready |=> wpath_mac_wtag_valid && $stable(
      wpath_mac_wtag
  ));
  a_wline_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    wpath_dnport_wline_valid && !dnport_wpath_wline_ready
    |=> wpath_dnport_wline_valid && $stable(
      wpath_dnport_wline
  ));

  // one write queue credit back per reserved entry, a partial write that fails its check
  // returns its credit in the cycle it is first seen
  logic [NUM_OPS-1:0] wq_reserved_q;
  logic               wq_reserve_wtag;
  logic               wq_reserve_pwrite;
  logic               wq_release_pop;
  logic [        1:0] wq_release_count;

  assign wq_reserve_wtag = tweak_wpath_wtag_valid;
  assign wq_reserve_pwrite = mac_out_merge_s0;
  assign wq_release_pop = wpath_dnport_wline_valid && dnport_wpath_wline_ready;
  assign wq_release_count = 2'(wq_release_pop) + 2'(mac_out_pwrite_fail_s0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_reserved_q <= '0;
    end else begin
      if (wq_release_pop) begin
        wq_reserved_q[wpath_dnport_wline.ctx.op] <= 1'b0;
      end
      if (wq_reserve_wtag) begin
        wq_reserved_q[tweak_wpath_wtag.op] <= 1'b1;
      end
      if (wq_reserve_pwrite) begin
        wq_reserved_q[mac_out.ctx.op] <= 1'b1;
      end
    end
  end

  a_wq_reserve_once_wtag :
  assert property (@(posedge clk) disable iff (!rst_n)
    wq_reserve_wtag |-> !wq_reserved_q[tweak_wpath_wtag.op]);
  a_wq_reserve_once_pwrite :
  assert property (@(posedge clk) disable iff (!rst_n)
    wq_reserve_pwrite |-> !wq_reserved_q[mac_out.ctx.op]);
  a_wq_release_pop_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    wq_release_pop |-> wq_reserved_q[wpath_dnport_wline.ctx.op]);
  a_wq_release_fail_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    mac_out_pwrite_fail_s0 |-> !wq_reserved_q[mac_out.ctx.op]);
  a_wq_credit_count :
  assert property (@(posedge clk) disable iff (!rst_n) wpath_arb_wq_credit == $past(
      wq_release_count
  ));

  // write responses
  a_bmac_one_port :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(wpath_ingress_bmac_valid));
  a_bref_one_port :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(wpath_ingress_bref_valid));

  // a partial write of a line that fails its check
  cov_pwrite_fail :
  cover property (@(posedge clk) disable iff (!rst_n) mac_out_pwrite_fail_s0);

  /* verilator lint_on SYNCASYNCNET */

endmodule
