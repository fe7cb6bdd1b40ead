// A slot of an a0 group that has a refusal candidate in every cycle is offered within
// GROUP_SLOTS cycles (smie_arb_group_chk a_refuse_offered). A slot that has a normal candidate
// with a positive deficit is offered within GROUP_SLOTS cycles in which the group offers no
// refusal (a_positive_offered). Source, group, appends, picks, slot state, caps and credits are
// free, and a pick lowers only a list that has an entry, which smie_arb_chk checks as
// a_pick_nonempty.
module smie_arb_group_formal
  import smie_pkg::*;
  import smie_list_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input logic       [            1:0]               append_valid,
    input smie_list_t [            1:0]               append_list,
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
      .group_cand_a1_q         (group_cand)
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
    if (pick_valid && !pick_list.refuse && (pick_list.src == group_src)
        && (pick_list.slot[SLOT_W-1:GROUP_SLOT_W] == group_index)) begin
      assume (u_dut.list_count_q[pick_list.slot[GROUP_SLOT_W-1:0]][pick_list.class_index] != '0);
    end
  end

  // offers that passed over each waiting slot
  logic [GROUP_SLOTS-1:0][GROUP_SLOT_W:0] refuse_passed_q;
  logic [GROUP_SLOTS-1:0][GROUP_SLOT_W:0] positive_passed_q;
  logic [GROUP_SLOTS-1:0]                 offered;
  logic                                   any_refuse;

  assign any_refuse = u_dut.leaf_refuse != '0;

  always_comb begin
    for (int j = 0; j < GROUP_SLOTS; j++) begin
      offered[j] = u_dut.cand_a0.valid && (u_dut.cand_a0.slot[GROUP_SLOT_W-1:0] == GROUP_SLOT_W'(j));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refuse_passed_q   <= '0;
      positive_passed_q <= '0;
    end else begin
      for (int j = 0; j < GROUP_SLOTS; j++) begin
        if (!u_dut.leaf_refuse[j] || offered[j]) begin
          refuse_passed_q[j] <= '0;
        end else begin
          refuse_passed_q[j] <= refuse_passed_q[j] + 1'b1;
        end
        if (!u_dut.leaf_normal[j] || !u_dut.slot_positive[j] || (!any_refuse && offered[j])) begin
          positive_passed_q[j] <= '0;
        end else if (!any_refuse) begin
          positive_passed_q[j] <= positive_passed_q[j] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int j = 0; j < GROUP_SLOTS; j++) begin
        assert (refuse_passed_q[j] < (GROUP_SLOT_W + 1)'(GROUP_SLOTS));
        assert (positive_passed_q[j] < (GROUP_SLOT_W + 1)'(GROUP_SLOTS));
      end
    end
  end

endmodule
