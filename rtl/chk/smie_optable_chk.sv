// the checker samples rst_n synchronously in disable iff
/* verilator lint_off SYNCASYNCNET */
module smie_optable_chk
  import smie_pkg::*;
#(
    localparam int unsigned NUM_CHANNELS = 2
) (
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic [ NUM_OPS-1:0]                                  entry_valid_q,
    input logic [ NUM_OPS-1:0]                                  entry_hazard_wait_q,
    input logic [ NUM_OPS-1:0]                                  entry_id_wait_q,
    input logic [ NUM_OPS-1:0]                                  entry_granted_q,
    input logic [ NUM_OPS-1:0]                                  entry_head_q,
    input logic                                                 alloc_valid_q,
    input logic [    OP_W-1:0]                                  alloc_op_q,
    input logic                                                 merge_valid_m1_q,
    input logic [    OP_W-1:0]                                  merge_op_m1_q,
    input logic                                                 pick_valid_g0,
    input logic [    OP_W-1:0]                                  pick_op_g0,
    input logic [   SRC_W-1:0]                                  arb_optable_pick_src,
    input logic [  SLOT_W-1:0]                                  arb_optable_pick_slot,
    input logic                                                 arb_optable_pick_channel,
    input logic [NUM_SRCS-1:0][NUM_SLOTS-1:0][NUM_CHANNELS-1:0] optable_arb_head_ready,
    input logic [         3:0]                                  cpl_valid_c1_q,
    input logic [         3:0][     OP_W-1:0]                   cpl_op_c1_q,
    input logic [NUM_SRCS-1:0]                                  src_optable_req_valid,
    input logic [NUM_SRCS-1:0]                                  optable_src_req_ready
);

  // allocation only of free entries
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid_q |-> !entry_valid_q[alloc_op_q]);

  a_merge_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    merge_valid_m1_q |-> !entry_valid_q[merge_op_m1_q]);

  a_merge_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      src_optable_req_valid & optable_src_req_ready
  ));

  // picks only of ready heads
  a_pick_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_valid_g0 |->
        optable_arb_head_ready[arb_optable_pick_src][arb_optable_pick_slot][arb_optable_pick_channel]);

  a_pick_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_valid_g0 |-> entry_valid_q[pick_op_g0] && entry_head_q[pick_op_g0] &&
        !entry_granted_q[pick_op_g0]);

  // no pick ahead of a hazard or id predecessor
  a_pick_unblocked :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_valid_g0 |-> !entry_hazard_wait_q[pick_op_g0] && !entry_id_wait_q[pick_op_g0]);

  // every entry completes once, after its grant
  for (genvar k = 0; k < 4; k++) begin : g_cpl
    a_cpl_live :
    assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid_c1_q[k] |-> entry_valid_q[cpl_op_c1_q[k]] && entry_granted_q[cpl_op_c1_q[k]]);

    for (genvar j = k + 1; j < 4; j++) begin : g_pair
      a_cpl_distinct :
      assert property (@(posedge clk) disable iff (!rst_n)
        cpl_valid_c1_q[k] && cpl_valid_c1_q[j] |-> cpl_op_c1_q[k] != cpl_op_c1_q[j]);
    end
  end

  // a waiting entry is live
  a_wait_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((entry_hazard_wait_q | entry_id_wait_q | entry_head_q) & ~entry_valid_q) == '0);

endmodule
/* verilator lint_on SYNCASYNCNET */
