// disable iff samples the asynchronous reset, which is expected for assertions
/* verilator lint_off SYNCASYNCNET */
module smie_regs_chk
  import smie_pkg::*;
  import smie_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic keystore_regs_ready,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic pready,
    input logic pslverr,
    input logic [NUM_SRCS-1:0][WEIGHT_W-1:0] regs_arb_src_weight,
    input logic regs_faultq_clear_valid,
    input logic [DOMAIN_W-1:0] regs_faultq_clear_domain,
    input logic [NUM_DOMAINS-1:0][FQ_CNT_W-1:0] faultq_regs_count,
    input logic [NUM_DOMAINS-1:0] faultq_regs_overflow,
    input logic [NUM_DOMAINS-1:0] irq,
    input logic [NUM_PAGES-1:0] irq_enable_q,
    input logic search_regs_done_valid,
    input logic [DOMAIN_W-1:0] search_regs_done_page,
    input smie_regs_correct_e [NUM_PAGES-1:0] correct_q
);

  // apb
  a_pready_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    pready |-> psel && penable && keystore_regs_ready);

  a_pslverr_with_pready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  cov_apb_wait :
  cover property (@(posedge clk) disable iff (!rst_n) psel && penable && !pready);

  // a W1C of OVERFLOW reaches the fault queue in its own access phase, before the next setup
  logic clear_write;

  assign clear_write = pready && pwrite && pwdata[FAULT_STATUS_OVERFLOW_SHIFT]
      && ({paddr[PAGE_SHIFT-1:2], 2'b00} == REG_FAULT_STATUS);

  a_clear_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) regs_faultq_clear_valid == clear_write);

  a_clear_page :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_faultq_clear_valid |-> regs_faultq_clear_domain == paddr[PAGE_SHIFT+:DOMAIN_W]);

  cov_read_after_clear :
  cover property (@(posedge clk) disable iff (!rst_n)
    regs_faultq_clear_valid ##1 psel && !penable && !pwrite);

  for (genvar p = 0; p < NUM_PAGES; p++) begin : g_page
    a_irq_level :
    assert property (@(posedge clk) disable iff (!rst_n) irq[p] == $past(
        irq_enable_q[p] && ((faultq_regs_count[p] != '0) || faultq_regs_overflow[p])
    ));
  end

  for (genvar s = 0; s < NUM_SRCS; s++) begin : g_src
    a_weight_nonzero :
    assert property (@(posedge clk) disable iff (!rst_n) regs_arb_src_weight[s] != '0);
  end

  a_search_done_running :
  assert property (@(posedge clk) disable iff (!rst_n)
    search_regs_done_valid |-> correct_q[search_regs_done_page] == CORRECT_RUNNING);

endmodule
/* verilator lint_on SYNCASYNCNET */
