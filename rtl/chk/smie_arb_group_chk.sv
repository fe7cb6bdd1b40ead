// disable iff samples the asynchronous reset, which is harmless in assertions
/* verilator lint_off SYNCASYNCNET */
module smie_arb_group_chk
  import smie_pkg::*;
  import smie_list_pkg::*;
(
    input logic                                           clk,
    input logic                                           rst_n,
    input logic           [GROUP_SLOTS-1:0]               leaf_offer,
    input logic           [GROUP_SLOTS-1:0]               leaf_late,
    input logic           [GROUP_SLOTS-1:0]               slot_positive,
    input logic           [GROUP_SLOTS-1:0]               slot_ready,
    input logic           [GROUP_SLOTS-1:0][WEIGHT_W-1:0] slot_weight,
    input logic signed    [  DEFICIT_W-1:0]               slot_deficit_q[GROUP_SLOTS],
    input logic                                           pick_here,
    input logic                                           pick_alone_q,
    // only the slot of the pick is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input smie_list_t                                     pick_list_q,
    /* verilator lint_on UNUSEDSIGNAL */
    // only the validity, tier and slot of the candidate are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input smie_arb_cand_t                                 cand_a0
    /* verilator lint_on UNUSEDSIGNAL */
);

  // lowest deficit, the largest MAC cost charged just above the floor
  localparam int DEBT_LIMIT = int'(DEFICIT_FLOOR) - 1;

  // offers that passed over each waiting slot
  logic [GROUP_SLOTS-1:0][GROUP_SLOT_W:0] positive_passed_q;
  logic [GROUP_SLOTS-1:0]                 offered;
  logic                                   any_offer;
  logic                                   any_positive;
  logic [GROUP_SLOTS-1:0]                 alone_pick_q;
  int                                     alone_low_q       [GROUP_SLOTS];
  int                                     deficit_prev_q    [GROUP_SLOTS];
  int                                     quantum_prev_q    [GROUP_SLOTS];

  assign any_offer    = leaf_offer != '0;
  assign any_positive = (leaf_offer & slot_positive) != '0;

  always_comb begin
    for (int j = 0; j < GROUP_SLOTS; j++) begin
      offered[j] = cand_a0.valid && (cand_a0.slot[GROUP_SLOT_W-1:0] == GROUP_SLOT_W'(j));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      positive_passed_q <= '0;
    end else begin
      for (int j = 0; j < GROUP_SLOTS; j++) begin
        if (!leaf_offer[j] || !slot_positive[j] || offered[j]) begin
          positive_passed_q[j] <= '0;
        end else begin
          positive_passed_q[j] <= positive_passed_q[j] + 1'b1;
        end
      end
    end
  end

  // a slot with a refusal or normal candidate and a positive deficit is offered within
  // GROUP_SLOTS cycles
  for (genvar j = 0; j < GROUP_SLOTS; j++) begin : g_slot
    a_positive_offered :
    assert property (@(posedge clk) disable iff (!rst_n)
      leaf_offer[j] && slot_positive[j]
        && (positive_passed_q[j] == (GROUP_SLOT_W + 1)'(GROUP_SLOTS - 1)) |-> offered[j]);
  end

  // a late candidate only when the group has no other, and never in place of one
  a_late_tier :
  assert property (@(posedge clk) disable iff (!rst_n)
    cand_a0.valid |-> (cand_a0.late == !any_offer) &&
        ((cand_a0.late ? leaf_late : leaf_offer) & offered) != '0);

  a_offer_any :
  assert property (@(posedge clk) disable iff (!rst_n)
    cand_a0.valid == (any_offer || (leaf_late != '0)));

  // picks and deficits of the last cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alone_pick_q   <= '0;
      alone_low_q    <= '{default: 0};
      deficit_prev_q <= '{default: 0};
      quantum_prev_q <= '{default: 0};
    end else begin
      for (int j = 0; j < GROUP_SLOTS; j++) begin
        alone_pick_q[j] <= pick_here && pick_alone_q &&
            (pick_list_q.slot[GROUP_SLOT_W-1:0] == GROUP_SLOT_W'(j));
        alone_low_q[j] <= (slot_deficit_q[j] < 0) ? int'(slot_deficit_q[j]) : 0;
        deficit_prev_q[j] <= int'(slot_deficit_q[j]);
        quantum_prev_q[j] <= int'(quantum(slot_weight[j]));
      end
    end
  end

  // without a positive slot the offer goes to a slot that a refill makes positive, if any
  a_ready_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
    !any_positive && ((leaf_offer & slot_ready) != '0) |-> (offered & leaf_offer & slot_ready) != '0);

  // slot deficits stay between the floor less one charge and one quantum, and a pick whose
  // slot was the only refusal or normal candidate of its source leaves no new debt
  for (genvar j = 0; j < GROUP_SLOTS; j++) begin : g_deficit
    a_deficit_low :
    assert property (@(posedge clk) disable iff (!rst_n) int'(slot_deficit_q[j]) >= DEBT_LIMIT);

    a_deficit_high :
    assert property (@(posedge clk) disable iff (!rst_n)
      int'(slot_deficit_q[j]) > deficit_prev_q[j] |->
          int'(slot_deficit_q[j]) <= quantum_prev_q[j]);

    a_alone_charge :
    assert property (@(posedge clk) disable iff (!rst_n)
      alone_pick_q[j] |-> int'(slot_deficit_q[j]) >= alone_low_q[j]);
  end

endmodule
/* verilator lint_on SYNCASYNCNET */
