module smie_faultq_chk
  import smie_pkg::*;
#(
    parameter int unsigned FQ_PTR_W = 4
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 rverify_faultq_valid,
    input logic [   DOMAIN_W-1:0]               rverify_faultq_domain,
    input logic                                 dnport_faultq_valid,
    input logic [   DOMAIN_W-1:0]               dnport_faultq_domain,
    input logic                                 regs_faultq_pop_valid,
    input logic [   DOMAIN_W-1:0]               regs_faultq_pop_domain,
    input logic [NUM_DOMAINS-1:0][FQ_CNT_W-1:0] count_q,
    input logic [NUM_DOMAINS-1:0][FQ_PTR_W-1:0] rd_ptr_q,
    input logic [NUM_DOMAINS-1:0][FQ_PTR_W-1:0] wr_ptr_q,
    input logic                                 rverify_accept,
    input logic                                 rverify_drop,
    input logic                                 dnport_accept,
    input logic                                 dnport_drop,
    input logic                                 pop_fire
);

  logic [FQ_CNT_W-1:0] rverify_count;
  logic [FQ_CNT_W-1:0] dnport_count;

  assign rverify_count = count_q[rverify_faultq_domain];
  assign dnport_count  = count_q[dnport_faultq_domain];

  // disable iff samples the asynchronous reset, which is harmless in assertions
  /* verilator lint_off SYNCASYNCNET */

  // queue bounds and pointers
  for (genvar domain = 0; domain < NUM_DOMAINS; domain++) begin : g_domain
    a_count_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) count_q[domain] <= FQ_CNT_W'(FQ_DEPTH));
    a_pointers_match_count :
    assert property (@(posedge clk) disable iff (!rst_n)
      FQ_PTR_W'(rd_ptr_q[domain] + FQ_PTR_W'(count_q[domain])) == wr_ptr_q[domain]);
  end

  // a record is dropped only when its queue is full
  a_rverify_drop_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    rverify_drop |-> rverify_count == FQ_CNT_W'(FQ_DEPTH));
  a_dnport_drop_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    dnport_drop |-> dnport_count
    + FQ_CNT_W'(rverify_accept && rverify_faultq_domain == dnport_faultq_domain)
    == FQ_CNT_W'(FQ_DEPTH));
  a_filing_decided :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rverify_faultq_valid == (rverify_accept || rverify_drop))
    && (dnport_faultq_valid == (dnport_accept || dnport_drop)));

  // pops never underflow
  a_pop_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    pop_fire |-> regs_faultq_pop_valid && count_q[regs_faultq_pop_domain] != '0);

  /* verilator lint_on SYNCASYNCNET */

endmodule
