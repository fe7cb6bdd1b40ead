// A slot of an a0 group that has a refusal or normal candidate with a positive deficit in every
// cycle is offered within GROUP_SLOTS cycles (smie_arb_group_chk a_positive_offered). A late
// candidate is offered only when the group has no refusal or normal candidate, and always when
// it has nothing else (a_late_tier, a_offer_any). Without a positive slot the offer goes to a
// slot that a refill makes positive, if any (a_ready_offered). Source, group, appends, picks,
// slot state, caps and credits are free. A pick lowers only a list that has an entry, which
// smie_arb_chk checks as a_pick_nonempty, and the merge lanes never append to one list, which it
// checks as a_append_merge_lanes.
module smie_arb_group_formal
  import smie_pkg::*;
  import smie_list_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input logic       [            2:0]               append_valid,
    input smie_list_t [            2:0]               append_list,
    input logic                                       pick_valid,
    input logic                                       pick_refuse,
    input smie_list_t                                 pick_list,
    input logic                                       pick_refill,
    input logic                                       pick_alone,
    input logic       [            1:0]               pick_cost,
    input logic       [GROUP_SLOTS-1:0]               slot_usable,
    input logic       [GROUP_SLOTS-1:0]               slot_hold,
    input logic       [GROUP_SLOTS-1:0]               slot_stale,
    input logic       [GROUP_SLOTS-1:0][WEIGHT_W-1:0] slot_weight,
    input logic       [GROUP_SLOTS-1:0]               cap_rd_room,
    input logic       [GROUP_SLOTS-1:0]               cap_wr_room,
    input logic                                       credit_ar_room,
    input logic                                       credit_wq_room,
    input logic                                       credit_wtag_room
);

  logic                         reset_q = 1'b1;
  logic           [  SRC_W-1:0] group_src;
  logic           [GROUP_W-1:0] group_index;
  smie_arb_cand_t               group_cand;

  // free constants, each register starts at any value and keeps it
  always_ff @(posedge clk) begin
    group_src   <= group_src;
    group_index <= group_index;
  end

  smie_arb_group u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .group_src               (group_src),
      .group_index             (group_index),
      .optable_arb_append_valid(append_valid),
      .optable_arb_append_list (append_list),
      .pick_valid_q            (pick_valid),
      .pick_refuse_q           (pick_refuse),
      .pick_list_q             (pick_list),
      .pick_refill_q           (pick_refill),
      .pick_alone_q            (pick_alone),
      .pick_cost_q             (pick_cost),
      .slot_usable             (slot_usable),
      .slot_hold               (slot_hold),
      .slot_stale              (slot_stale),
      .slot_weight             (slot_weight),
      .cap_rd_room_q           (cap_rd_room),
      .cap_wr_room_q           (cap_wr_room),
      .credit_ar_room_q        (credit_ar_room),
      .credit_wq_room_q        (credit_wq_room),
      .credit_wtag_room_q      (credit_wtag_room),
      .group_cand_a1_q         (group_cand),
      .group_answer_count      (),
      .group_answer_partial_first()
  );

  // reset in the first cycle, and again whenever the solver likes
  always_ff @(posedge clk) begin
    reset_q <= 1'b0;
  end

  always_comb begin
    if (reset_q) begin
      assume (!rst_n);
    end
    assume (group_src < SRC_W'(NUM_SRCS));
    if (append_valid[1] && append_valid[2]) begin
      assume (append_list[1] != append_list[2]);
    end
    if (pick_valid && !pick_list.refuse && (pick_list.src == group_src)
        && (pick_list.slot[SLOT_W-1:GROUP_SLOT_W] == group_index)) begin
      assume (u_dut.list_count_q[pick_list.slot[GROUP_SLOT_W-1:0]][pick_list.class_index] != '0);
    end
  end

  // offers that passed over each waiting slot
  logic [GROUP_SLOTS-1:0][GROUP_SLOT_W:0] positive_passed_q;
  logic [GROUP_SLOTS-1:0]                 offered;
  logic                                   any_offer;
  logic                                   any_positive;

  assign any_offer = u_dut.leaf_offer != '0;
  assign any_positive = (u_dut.leaf_offer & u_dut.slot_positive) != '0;

  always_comb begin
    for (int j = 0; j < GROUP_SLOTS; j++) begin
      offered[j] = u_dut.cand_a0.valid && (u_dut.cand_a0.slot[GROUP_SLOT_W-1:0] == GROUP_SLOT_W'(j));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      positive_passed_q <= '0;
    end else begin
      for (int j = 0; j < GROUP_SLOTS; j++) begin
        if (!u_dut.leaf_offer[j] || !u_dut.slot_positive[j] || offered[j]) begin
          positive_passed_q[j] <= '0;
        end else begin
          positive_passed_q[j] <= positive_passed_q[j] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int j = 0; j < GROUP_SLOTS; j++) begin
        assert (positive_passed_q[j] < (GROUP_SLOT_W + 1)'(GROUP_SLOTS));
      end
      assert (u_dut.cand_a0.valid == (any_offer || (u_dut.leaf_late != '0)));
      if (u_dut.cand_a0.valid) begin
        assert (u_dut.cand_a0.late == !any_offer);
        if (u_dut.cand_a0.late) begin
          assert ((u_dut.leaf_late & offered) != '0);
        end else begin
          assert ((u_dut.leaf_offer & offered) != '0);
        end
      end
      if (!any_positive && ((u_dut.leaf_offer & u_dut.slot_ready) != '0)) begin
        assert ((offered & u_dut.leaf_offer & u_dut.slot_ready) != '0);
      end
    end
  end

endmodule
