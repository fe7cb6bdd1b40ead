// disable iff samples the asynchronous reset, which is harmless in assertions
/* verilator lint_off SYNCASYNCNET */
module smie_arb_group_chk
  import smie_pkg::*;
  import smie_list_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic           [GROUP_SLOTS-1:0] leaf_refuse,
    input logic           [GROUP_SLOTS-1:0] leaf_normal,
    input logic           [GROUP_SLOTS-1:0] slot_positive,
    // only the validity and slot of the candidate are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input smie_arb_cand_t                   cand_a0
    /* verilator lint_on UNUSEDSIGNAL */
);

  // offers that passed over each waiting slot
  logic [GROUP_SLOTS-1:0][GROUP_SLOT_W:0] refuse_passed_q;
  logic [GROUP_SLOTS-1:0][GROUP_SLOT_W:0] positive_passed_q;
  logic [GROUP_SLOTS-1:0]                 offered;
  logic                                   any_refuse;

  assign any_refuse = leaf_refuse != '0;

  always_comb begin
    for (int j = 0; j < GROUP_SLOTS; j++) begin
      offered[j] = cand_a0.valid && (cand_a0.slot[GROUP_SLOT_W-1:0] == GROUP_SLOT_W'(j));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refuse_passed_q   <= '0;
      positive_passed_q <= '0;
    end else begin
      for (int j = 0; j < GROUP_SLOTS; j++) begin
        if (!leaf_refuse[j] || offered[j]) begin
          refuse_passed_q[j] <= '0;
        end else begin
          refuse_passed_q[j] <= refuse_passed_q[j] + 1'b1;
        end
        if (!leaf_normal[j] || !slot_positive[j] || (!any_refuse && offered[j])) begin
          positive_passed_q[j] <= '0;
        end else if (!any_refuse) begin
          positive_passed_q[j] <= positive_passed_q[j] + 1'b1;
        end
      end
    end
  end

  // A slot with a refusal in every cycle is offered within GROUP_SLOTS cycles, and a slot with a
  // positive normal candidate within GROUP_SLOTS cycles in which the group offers no refusal.
  for (genvar j = 0; j < GROUP_SLOTS; j++) begin : g_slot
    a_refuse_offered :
    assert property (@(posedge clk) disable iff (!rst_n)
      leaf_refuse[j] && (refuse_passed_q[j] == (GROUP_SLOT_W + 1)'(GROUP_SLOTS - 1)) |-> offered[j]);

    a_positive_offered :
    assert property (@(posedge clk) disable iff (!rst_n)
      leaf_normal[j] && slot_positive[j] && !any_refuse
        && (positive_passed_q[j] == (GROUP_SLOT_W + 1)'(GROUP_SLOTS - 1)) |-> offered[j]);
  end

endmodule
/* verilator lint_on SYNCASYNCNET */
