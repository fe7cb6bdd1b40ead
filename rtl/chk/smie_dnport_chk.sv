// disable iff samples the asynchronous reset, which is harmless in a checker
/* verilator lint_off SYNCASYNCNET */
module smie_dnport_chk
  import smie_pkg::*;
#(
    localparam int unsigned AR_FIFO_DEPTH = 32,
    localparam int unsigned AR_CNT_W = $clog2(AR_FIFO_DEPTH + 1)
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic         [                 ID_W-1:0] m_axi_awid,
    input logic         [               ADDR_W-1:0] m_axi_awaddr,
    input logic                                     m_axi_awvalid,
    input logic                                     m_axi_awready,
    input logic         [               DATA_W-1:0] m_axi_wdata,
    input logic         [                TAG_W-1:0] m_axi_wuser,
    input logic                                     m_axi_wvalid,
    input logic                                     m_axi_wready,
    input logic         [                 ID_W-1:0] m_axi_bid,
    input logic                                     m_axi_bvalid,
    input logic                                     m_axi_bready,
    input logic         [                 ID_W-1:0] m_axi_arid,
    input logic         [               ADDR_W-1:0] m_axi_araddr,
    input logic                                     m_axi_arvalid,
    input logic                                     m_axi_arready,
    input logic         [                 ID_W-1:0] m_axi_rid,
    input logic                                     m_axi_rvalid,
    input logic                                     m_axi_rready,
    input logic                                     tweak_dnport_ar_valid,
    input logic                                     dnport_arb_ar_credit,
    input logic                                     dnport_mac_rline_valid,
    input smie_mac_in_t                             dnport_mac_rline,
    input logic                                     mac_dnport_rline_ready,
    input logic                                     ar_push_ready,
    input logic         [             AR_CNT_W-1:0] ar_count,
    input logic         [$clog2(DN_RD_MAX + 1)-1:0] rd_inflight_q,
    input logic         [$clog2(DN_WR_MAX + 1)-1:0] wr_inflight_q
);

  localparam int unsigned INFLIGHT_W = 9;

  logic [   NUM_OPS-1:0] rd_pending_q;
  logic [   NUM_OPS-1:0] wr_pending_q;
  logic                  ar_fire;
  logic                  aw_fire;
  logic                  r_fire;
  logic                  b_fire;
  logic [INFLIGHT_W-1:0] rd_inflight;
  logic [INFLIGHT_W-1:0] wr_inflight;

  assign ar_fire     = m_axi_arvalid && m_axi_arready;
  assign aw_fire     = m_axi_awvalid && m_axi_awready;
  assign r_fire      = m_axi_rvalid && m_axi_rready;
  assign b_fire      = m_axi_bvalid && m_axi_bready;
  assign rd_inflight = INFLIGHT_W'(rd_inflight_q);
  assign wr_inflight = INFLIGHT_W'(wr_inflight_q);

  // ops with a downstream request outstanding
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_pending_q <= '0;
      wr_pending_q <= '0;
    end else begin
      for (int op = 0; op < NUM_OPS; op++) begin
        if (ar_fire && (m_axi_arid == OP_W'(op))) begin
          rd_pending_q[op] <= 1'b1;
        end else if (r_fire && (m_axi_rid == OP_W'(op))) begin
          rd_pending_q[op] <= 1'b0;
        end
        if (aw_fire && (m_axi_awid == OP_W'(op))) begin
          wr_pending_q[op] <= 1'b1;
        end else if (b_fire && (m_axi_bid == OP_W'(op))) begin
          wr_pending_q[op] <= 1'b0;
        end
      end
    end
  end

  // downstream handshakes
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr}
  ));

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr}
  ));

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wuser}
  ));

  a_rline_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    dnport_mac_rline_valid && !mac_dnport_rline_ready |=> dnport_mac_rline_valid
      && $stable(
      dnport_mac_rline
  ));

  // limits and credits
  a_ar_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) tweak_dnport_ar_valid |-> ar_push_ready);

  // ar fifo, its depth is the arbiter credit
  logic [AR_CNT_W:0] ar_outstanding_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_outstanding_q <= '0;
    end else begin
      ar_outstanding_q <= ar_outstanding_q + (AR_CNT_W + 1)'(tweak_dnport_ar_valid)
          - (AR_CNT_W + 1)'(dnport_arb_ar_credit);
    end
  end

  a_ar_credits_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    ar_outstanding_q <= (AR_CNT_W + 1)'(AR_FIFO_DEPTH));

  a_ar_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
    (AR_CNT_W + 1)'(ar_count) + (AR_CNT_W + 1)'(dnport_arb_ar_credit) == ar_outstanding_q);

  a_credit_after_issue :
  assert property (@(posedge clk) disable iff (!rst_n) dnport_arb_ar_credit |-> $past(ar_fire));

  a_rd_limit :
  assert property (@(posedge clk) disable iff (!rst_n) rd_inflight <= INFLIGHT_W'(DN_RD_MAX));

  a_wr_limit :
  assert property (@(posedge clk) disable iff (!rst_n) wr_inflight <= INFLIGHT_W'(DN_WR_MAX));

  a_rd_count :
  assert property (@(posedge clk) disable iff (!rst_n) rd_inflight == INFLIGHT_W'($countones(
      rd_pending_q
  )));

  a_wr_count :
  assert property (@(posedge clk) disable iff (!rst_n) wr_inflight >= INFLIGHT_W'($countones(
      wr_pending_q
  )));

  // one request per op, and responses only for requests
  a_ar_op_free :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> !rd_pending_q[m_axi_arid]);

  a_aw_op_free :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> !wr_pending_q[m_axi_awid]);

  a_r_has_request :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |-> rd_pending_q[m_axi_rid]);

  a_b_has_request :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid |-> wr_pending_q[m_axi_bid]);

endmodule
/* verilator lint_on SYNCASYNCNET */
