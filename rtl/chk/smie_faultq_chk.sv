module smie_faultq_chk
  import smie_pkg::*;
#(
    parameter int unsigned FQ_PTR_W = 4
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        rverify_faultq_valid,
    input logic        [   DOMAIN_W-1:0]               rverify_faultq_domain,
    input smie_fault_t                                 rverify_faultq_record,
    input logic                                        dnport_faultq_valid,
    input logic        [   DOMAIN_W-1:0]               dnport_faultq_domain,
    input smie_fault_t                                 dnport_faultq_record,
    input logic                                        regs_faultq_pop_valid,
    input logic        [   DOMAIN_W-1:0]               regs_faultq_pop_domain,
    input logic                                        regs_faultq_clear_valid,
    input logic        [   DOMAIN_W-1:0]               regs_faultq_clear_domain,
    input logic        [NUM_DOMAINS-1:0][FQ_CNT_W-1:0] faultq_regs_count,
    input smie_fault_t [NUM_DOMAINS-1:0]               faultq_regs_head,
    input logic        [NUM_DOMAINS-1:0]               faultq_regs_overflow,
    input logic        [NUM_DOMAINS-1:0][  DROP_W-1:0] faultq_regs_drops,
    input logic        [NUM_DOMAINS-1:0][FQ_CNT_W-1:0] count_q,
    input logic        [NUM_DOMAINS-1:0][FQ_PTR_W-1:0] rd_ptr_q,
    input logic        [NUM_DOMAINS-1:0][FQ_PTR_W-1:0] wr_ptr_q,
    input logic                                        rverify_accept,
    input logic                                        rverify_drop,
    input logic                                        dnport_accept,
    input logic                                        dnport_drop,
    input logic                                        pop_fire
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

  // Every domain's queue as the registers describe it: a record is taken while the queue has
  // room, the read verifier's first, and dropped otherwise. A copy of each queue gives the
  // record due at the head.
  localparam logic [FQ_CNT_W-1:0] FQ_FULL = FQ_CNT_W'(FQ_DEPTH);
  localparam logic [DROP_W-1:0] DROP_MAX = '1;

  logic        [NUM_DOMAINS-1:0][FQ_CNT_W-1:0] model_count_q;
  logic        [NUM_DOMAINS-1:0][FQ_PTR_W-1:0] model_rd_q;
  logic        [NUM_DOMAINS-1:0][FQ_PTR_W-1:0] model_wr_q;
  smie_fault_t                                 model_record_q      [NUM_DOMAINS][FQ_DEPTH];
  logic        [NUM_DOMAINS-1:0][  DROP_W-1:0] model_drops_q;
  logic        [NUM_DOMAINS-1:0]               model_overflow_q;
  logic        [NUM_DOMAINS-1:0]               model_taken_rverify;
  logic        [NUM_DOMAINS-1:0]               model_taken_dnport;
  logic        [NUM_DOMAINS-1:0]               model_pop;
  logic        [NUM_DOMAINS-1:0][         1:0] model_dropped;
  logic        [NUM_DOMAINS-1:0]               model_head_bad;

  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      logic rverify_here;
      logic dnport_here;
      rverify_here = rverify_faultq_valid && (rverify_faultq_domain == DOMAIN_W'(d));
      dnport_here = dnport_faultq_valid && (dnport_faultq_domain == DOMAIN_W'(d));
      model_taken_rverify[d] = rverify_here && (model_count_q[d] != FQ_FULL);
      model_taken_dnport[d] = dnport_here
          && ((model_count_q[d] + FQ_CNT_W'(model_taken_rverify[d])) != FQ_FULL);
      model_pop[d] = regs_faultq_pop_valid && (regs_faultq_pop_domain == DOMAIN_W'(d))
          && (model_count_q[d] != '0);
      model_dropped[d] = 2'(rverify_here && !model_taken_rverify[d])
          + 2'(dnport_here && !model_taken_dnport[d]);
      model_head_bad[d] = (model_count_q[d] != '0)
          && (faultq_regs_head[d] != model_record_q[d][model_rd_q[d]]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_count_q    <= '0;
      model_rd_q       <= '0;
      model_wr_q       <= '0;
      model_drops_q    <= '0;
      model_overflow_q <= '0;
    end else begin
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        logic clear_here;
        logic [DROP_W:0] drops_sum;
        clear_here = regs_faultq_clear_valid && (regs_faultq_clear_domain == DOMAIN_W'(d));
        drops_sum = (clear_here ? '0 : (DROP_W + 1)'(model_drops_q[d]))
            + (DROP_W + 1)'(model_dropped[d]);
        model_count_q[d] <= model_count_q[d] - FQ_CNT_W'(model_pop[d])
            + FQ_CNT_W'(model_taken_rverify[d]) + FQ_CNT_W'(model_taken_dnport[d]);
        model_rd_q[d] <= model_rd_q[d] + FQ_PTR_W'(model_pop[d]);
        model_wr_q[d] <= model_wr_q[d] + FQ_PTR_W'(model_taken_rverify[d])
            + FQ_PTR_W'(model_taken_dnport[d]);
        if (clear_here || (model_dropped[d] != '0)) begin
          model_drops_q[d]    <= drops_sum[DROP_W] ? DROP_MAX : drops_sum[DROP_W-1:0];
          model_overflow_q[d] <= model_dropped[d] != '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (model_taken_rverify[d]) begin
        model_record_q[d][model_wr_q[d]] <= rverify_faultq_record;
      end
      if (model_taken_dnport[d]) begin
        model_record_q[d][FQ_PTR_W'(model_wr_q[d] + FQ_PTR_W'(model_taken_rverify[d]))] <=
            dnport_faultq_record;
      end
    end
  end

  a_count_exact :
  assert property (@(posedge clk) disable iff (!rst_n) faultq_regs_count == model_count_q);

  a_head_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) model_head_bad == '0);

  a_drops_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
    (faultq_regs_drops == model_drops_q) && (faultq_regs_overflow == model_overflow_q));

  // pops never underflow
  a_pop_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    pop_fire |-> regs_faultq_pop_valid && count_q[regs_faultq_pop_domain] != '0);

  cov_fault_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) rverify_drop || dnport_drop);

  /* verilator lint_on SYNCASYNCNET */

endmodule
