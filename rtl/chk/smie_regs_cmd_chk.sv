// disable iff samples the asynchronous reset, which is expected for assertions
/* verilator lint_off SYNCASYNCNET */
module smie_regs_cmd_chk
  import smie_pkg::*;
  import smie_regs_pkg::*;
#(
    parameter int unsigned KEY_WORDS = KEY_W / APB_DATA_W
) (
    input logic clk,
    input logic rst_n,
    input logic regs_keystore_cmd_valid,
    input smie_ks_cmd_t regs_keystore_cmd,
    input logic keystore_regs_cmd_ready,
    input logic keystore_regs_done_valid,
    input logic [DOMAIN_W-1:0] keystore_regs_done_page,
    input logic regs_faultq_pop_valid,
    input logic [DOMAIN_W-1:0] regs_faultq_pop_domain,
    input logic [NUM_DOMAINS-1:0][FQ_CNT_W-1:0] faultq_regs_count,
    input logic [NUM_PAGES-1:0] busy_q,
    input logic [NUM_PAGES-1:0] ks_pending_q,
    input logic [NUM_PAGES-1:0] local_pending_q,
    input logic [NUM_PAGES-1:0] ks_active_q,
    input logic local_active_q,
    input logic [DOMAIN_W-1:0] local_page_q,
    input logic ks_issue,
    input logic [DOMAIN_W-1:0] ks_issue_page,
    input logic [NUM_PAGES-1:0][KEY_WORDS-1:0][APB_DATA_W-1:0] key1_q,
    input logic [NUM_PAGES-1:0][KEY_WORDS-1:0][APB_DATA_W-1:0] key2_q,
    input logic [NUM_PAGES-1:0] job_pending_q,
    input logic [NUM_PAGES-1:0] init_active_q,
    input logic job_push_ready,
    input logic cmd_write,
    input logic cmd_write_job,
    input logic regs_init_cmd_valid,
    input smie_range_cmd_t regs_init_cmd,
    input logic init_regs_cmd_ready,
    input logic init_regs_done_valid,
    input logic [DOMAIN_W-1:0] init_regs_done_page
);

  // key store command handshake, at most one command in progress per page
  a_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_keystore_cmd_valid && !keystore_regs_cmd_ready
    |=> regs_keystore_cmd_valid && $stable(
      regs_keystore_cmd
  ));

  a_cmd_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_keystore_cmd_valid |-> ks_active_q[regs_keystore_cmd.page]);

  a_done_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
    keystore_regs_done_valid
    |-> ks_active_q[keystore_regs_done_page]
        && !(regs_keystore_cmd_valid && (regs_keystore_cmd.page == keystore_regs_done_page)));

  a_issue_idle_page :
  assert property (@(posedge clk) disable iff (!rst_n) ks_issue |-> !ks_active_q[ks_issue_page]);

  a_staging_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) ks_issue |=> (key1_q[$past(
      ks_issue_page
  )] == '0) && (key2_q[$past(
      ks_issue_page
  )] == '0));

  // every busy page has its command queued or running
  for (genvar p = 0; p < NUM_PAGES; p++) begin : g_page
    a_busy_tracked :
    assert property (@(posedge clk) disable iff (!rst_n)
      busy_q[p] |-> ks_pending_q[p] || local_pending_q[p] || job_pending_q[p]
          || ks_active_q[p] || init_active_q[p]
          || (local_active_q && (local_page_q == DOMAIN_W'(p))));

    a_pending_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
      ks_pending_q[p] || local_pending_q[p] || job_pending_q[p] || ks_active_q[p]
          || init_active_q[p] |-> busy_q[p]);
  end

  // maintenance jobs
  a_job_order_room :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_write && cmd_write_job |-> job_push_ready);

  a_init_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_init_cmd_valid && !init_regs_cmd_ready |=> regs_init_cmd_valid && $stable(
      regs_init_cmd
  ));

  a_init_cmd_active :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_init_cmd_valid |-> init_active_q[regs_init_cmd.page]);

  a_init_done_active :
  assert property (@(posedge clk) disable iff (!rst_n)
    init_regs_done_valid |-> init_active_q[init_regs_done_page]);

  // a pop is issued only on a queue that held a record
  logic [NUM_DOMAINS-1:0][FQ_CNT_W-1:0] count_q;

  always_ff @(posedge clk) begin
    count_q <= faultq_regs_count;
  end

  a_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_faultq_pop_valid |-> (count_q[regs_faultq_pop_domain] != '0));

endmodule
/* verilator lint_on SYNCASYNCNET */
