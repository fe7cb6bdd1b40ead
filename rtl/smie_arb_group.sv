module smie_arb_group
  import smie_pkg::*;
  import smie_list_pkg::*;
  import smie_arb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // position of the group, tied off by the parent
    input logic [  SRC_W-1:0] group_src,
    input logic [GROUP_W-1:0] group_index,

    // appends of lanes w, m0 and m1
    input logic       [2:0] optable_arb_append_valid,
    input smie_list_t [2:0] optable_arb_append_list,

    // registered pick
    input logic             pick_valid_q,
    input logic             pick_refuse_q,
    input smie_list_t       pick_list_q,
    input logic             pick_refill_q,
    input logic             pick_alone_q,
    input logic       [1:0] pick_cost_q,

    // slots of the group
    input logic [GROUP_SLOTS-1:0]               slot_usable,
    input logic [GROUP_SLOTS-1:0]               slot_hold,
    input logic [GROUP_SLOTS-1:0]               slot_stale,
    input logic [GROUP_SLOTS-1:0][WEIGHT_W-1:0] slot_weight,
    input logic [GROUP_SLOTS-1:0]               cap_rd_room_q,
    input logic [GROUP_SLOTS-1:0]               cap_wr_room_q,

    // credits as registered
    input logic credit_ar_room_q,
    input logic credit_wq_room_q,
    input logic credit_wtag_room_q,

    output smie_arb_cand_t group_cand_a1_q,

    // list counts and write class turn of each slot, for the answer registers
    output logic [GROUP_SLOTS-1:0][CAP_CLASSES-1:0][SAT_COUNT_W-1:0] group_answer_count,
    output logic [GROUP_SLOTS-1:0]                                   group_answer_partial_first
);

  logic           [LIST_COUNT_W-1:0] list_count_q      [GROUP_SLOTS] [NUM_CLASSES];
  logic signed    [   DEFICIT_W-1:0] slot_deficit_q    [GROUP_SLOTS];
  logic           [ NUM_CLASSES-1:0] class_turn_q      [GROUP_SLOTS];
  logic           [ GROUP_SLOTS-1:0] slot_ptr_mask_q;

  logic           [ NUM_CLASSES-1:0] class_nonempty    [GROUP_SLOTS];
  logic           [ NUM_CLASSES-1:0] class_refuse      [GROUP_SLOTS];
  logic           [ NUM_CLASSES-1:0] class_normal      [GROUP_SLOTS];
  logic           [ NUM_CLASSES-1:0] class_late        [GROUP_SLOTS];
  logic           [ NUM_CLASSES-1:0] class_first       [GROUP_SLOTS];
  logic           [ GROUP_SLOTS-1:0] leaf_refuse;
  logic           [ GROUP_SLOTS-1:0] leaf_normal;
  logic           [ GROUP_SLOTS-1:0] leaf_offer;
  logic           [ GROUP_SLOTS-1:0] leaf_late;
  logic           [ GROUP_SLOTS-1:0] leaf_backlog;
  logic           [ GROUP_SLOTS-1:0] slot_positive;
  logic           [ GROUP_SLOTS-1:0] slot_ready;
  logic           [ GROUP_SLOTS-1:0] slot_first;
  logic                              any_offer;
  logic                              any_positive;
  logic                              any_ready;
  smie_arb_cand_t                    cand_a0;
  logic                              pick_here;
  logic                              refill_here;
  logic           [ NUM_CLASSES-1:0] pick_class_onehot;
  logic                              maint;

  function automatic logic [NUM_CLASSES-1:0] lowest_class(logic [NUM_CLASSES-1:0] vec);
    return vec & ~((vec << 1) | (vec << 2) | (vec << 3));
  endfunction

  function automatic logic [GROUP_SLOTS-1:0] lowest_slot(logic [GROUP_SLOTS-1:0] vec);
    logic [GROUP_SLOTS-1:0] below;
    below = vec;
    for (int k = 1; k < GROUP_SLOTS; k = k * 2) begin
      below = below | (below << k);
    end
    return vec & ~(below << 1);
  endfunction

  function automatic logic [GROUP_SLOTS-1:0] rotate_slot(logic [GROUP_SLOTS-1:0] vec,
                                                         logic [GROUP_SLOTS-1:0] from_mask);
    logic [GROUP_SLOTS-1:0] upper;
    upper = vec & from_mask;
    return (|upper) ? lowest_slot(upper) : lowest_slot(vec);
  endfunction

  function automatic logic [NUM_CLASSES-1:0] turn_class(logic [NUM_CLASSES-1:0] vec,
                                                        logic [NUM_CLASSES-1:0] turn_mask);
    return (|(vec & turn_mask)) ? lowest_class(vec & turn_mask) : lowest_class(vec);
  endfunction

  function automatic logic [CLASS_W-1:0] encode_class(logic [NUM_CLASSES-1:0] onehot);
    logic [CLASS_W-1:0] index;
    index = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      index = index | (onehot[c] ? CLASS_W'(c) : '0);
    end
    return index;
  endfunction

  function automatic logic [GROUP_SLOT_W-1:0] encode_slot(logic [GROUP_SLOTS-1:0] onehot);
    logic [GROUP_SLOT_W-1:0] index;
    for (int b = 0; b < GROUP_SLOT_W; b++) begin
      index[b] = 1'b0;
      for (int i = 0; i < GROUP_SLOTS; i++) begin
        if (((i >> b) & 1) == 1) begin
          index[b] = index[b] | onehot[i];
        end
      end
    end
    return index;
  endfunction

  function automatic logic list_here(smie_list_t list, logic [GROUP_SLOT_W-1:0] slot_index,
                                     logic [CLASS_W-1:0] class_index);
    return !list.refuse && (list.src == group_src) &&
        (list.slot == {group_index, slot_index}) &&
        (list.class_index == class_index);
  endfunction

  assign maint = group_src == SRC_W'(SRC_MAINT);

  // List counts, raised at the append and lowered one cycle after the pick. Lane w and one
  // merge lane can append to one list in a cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_count_q <= '{default: '{default: '0}};
    end else begin
      for (int j = 0; j < GROUP_SLOTS; j++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          if (maint || (CLASS_W'(c) != CLASS_WBACK)) begin
            logic [2:0] up;
            logic       down;
            for (int a = 0; a < 3; a++) begin
              up[a] = optable_arb_append_valid[a] &&
                  list_here(optable_arb_append_list[a], GROUP_SLOT_W'(j), CLASS_W'(c));
            end
            down = pick_valid_q && list_here(pick_list_q, GROUP_SLOT_W'(j), CLASS_W'(c));
            list_count_q[j][c] <= list_count_q[j][c] + LIST_COUNT_W'(up[0]) +
                LIST_COUNT_W'(up[1]) + LIST_COUNT_W'(up[2]) - LIST_COUNT_W'(down);
          end
        end
      end
    end
  end

  // slot leaves, refusal and normal classes under one turn, a late class only without them
  always_comb begin
    for (int j = 0; j < GROUP_SLOTS; j++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        logic cap_ok;
        logic credit_ok;
        logic stale;
        logic open;
        class_nonempty[j][c] = list_count_q[j][c] != '0;
        stale = (CLASS_W'(c) == CLASS_WBACK) && slot_stale[j];
        if (maint) begin
          cap_ok = 1'b1;
        end else if (CLASS_W'(c) == CLASS_READ) begin
          cap_ok = cap_rd_room_q[j];
        end else begin
          cap_ok = cap_wr_room_q[j];
        end
        case (CLASS_W'(c))
          CLASS_READ: credit_ok = credit_ar_room_q;
          CLASS_PARTIAL: credit_ok = credit_ar_room_q && (maint || credit_wq_room_q);
          default: credit_ok = credit_wtag_room_q && credit_wq_room_q;
        endcase
        open = class_nonempty[j][c] && slot_usable[j] && !slot_hold[j] && !stale;
        class_refuse[j][c] = class_nonempty[j][c] && (!slot_usable[j] || stale);
        class_normal[j][c] = open && cap_ok && credit_ok;
        class_late[j][c] = open && !(cap_ok && credit_ok);
      end
      leaf_refuse[j] = |class_refuse[j];
      leaf_normal[j] = |class_normal[j];
      leaf_offer[j] = leaf_refuse[j] || leaf_normal[j];
      leaf_late[j] = !leaf_offer[j] && |class_late[j];
      class_first[j] = leaf_offer[j] ? turn_class(class_refuse[j] | class_normal[j], class_turn_q[j]
          ) : turn_class(class_late[j], class_turn_q[j]);
      leaf_backlog[j] = |class_nonempty[j];
      slot_positive[j] = slot_deficit_q[j] > 0;
      slot_ready[j] = refill_positive(slot_deficit_q[j], slot_weight[j]);
    end
  end

  // group choice by tier: positive, positive after a refill, any refusal or normal, late
  assign any_offer = |leaf_offer;
  assign any_positive = |(leaf_offer & slot_positive);
  assign any_ready = |(leaf_offer & slot_ready);

  always_comb begin
    if (any_positive) begin
      slot_first = rotate_slot(leaf_offer & slot_positive, slot_ptr_mask_q);
    end else if (any_ready) begin
      slot_first = rotate_slot(leaf_offer & slot_ready, slot_ptr_mask_q);
    end else if (any_offer) begin
      slot_first = rotate_slot(leaf_offer, slot_ptr_mask_q);
    end else begin
      slot_first = rotate_slot(leaf_late, slot_ptr_mask_q);
    end
  end

  always_comb begin
    logic [GROUP_SLOT_W-1:0] index;
    logic [ NUM_CLASSES-1:0] class_onehot;
    index = encode_slot(slot_first);
    class_onehot = '0;
    for (int j = 0; j < GROUP_SLOTS; j++) begin
      class_onehot |= slot_first[j] ? class_first[j] : '0;
    end
    cand_a0 = '0;
    cand_a0.valid = any_offer || |leaf_late;
    cand_a0.late = !any_offer;
    for (int j = 0; j < GROUP_SLOTS; j++) begin
      cand_a0.refuse |= slot_first[j] && |(class_onehot & class_refuse[j]);
    end
    cand_a0.positive = any_positive;
    cand_a0.ready = any_ready;
    cand_a0.alone = (leaf_offer & (leaf_offer - 1'b1)) == '0;
    cand_a0.class_index = encode_class(class_onehot);
    cand_a0.slot = {group_index, index};
    cand_a0.count = '0;
    for (int j = 0; j < GROUP_SLOTS; j++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (index == GROUP_SLOT_W'(j) && class_onehot[c]) begin
          cand_a0.count = (list_count_q[j][c] > LIST_COUNT_W'((1 << SAT_COUNT_W) - 1)) ?
              '1 : SAT_COUNT_W'(list_count_q[j][c]);
        end
      end
    end
  end

  always_comb begin
    for (int j = 0; j < GROUP_SLOTS; j++) begin
      for (int c = 0; c < CAP_CLASSES; c++) begin
        group_answer_count[j][c] = (list_count_q[j][c] > LIST_COUNT_W'((1 << SAT_COUNT_W) - 1)) ?
            '1 : SAT_COUNT_W'(list_count_q[j][c]);
      end
      group_answer_partial_first[j] = !class_turn_q[j][CLASS_WRITE] &&
          class_turn_q[j][CLASS_PARTIAL];
    end
  end

  // The slot pointer moves at every offer, so an offer that is not picked gives way to the next.
  // The class turn of a slot moves only at its picks, so that its classes share its grants.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_cand_a1_q <= '0;
      slot_ptr_mask_q <= '1;
      class_turn_q    <= '{default: '1};
    end else begin
      group_cand_a1_q <= cand_a0;
      if (cand_a0.valid) begin
        slot_ptr_mask_q <= ~((slot_first - 1'b1) | slot_first);
      end
      for (int j = 0; j < GROUP_SLOTS; j++) begin
        if (pick_here && (pick_list_q.slot[GROUP_SLOT_W-1:0] == GROUP_SLOT_W'(j))) begin
          class_turn_q[j] <= ~((pick_class_onehot - 1'b1) | pick_class_onehot);
        end
      end
    end
  end

  // Slot deficits are charged at the registered pick, one for a refusal, and refilled at a pick
  // of the source that had no positive candidate, also from its refusal list.
  assign pick_class_onehot = NUM_CLASSES'(1) << pick_list_q.class_index;
  assign pick_here = pick_valid_q && !pick_list_q.refuse && (pick_list_q.src == group_src) &&
      (pick_list_q.slot[SLOT_W-1:GROUP_SLOT_W] == group_index);
  assign refill_here = pick_valid_q && pick_refill_q && (pick_list_q.src == group_src);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_deficit_q <= '{default: '0};
    end else begin
      for (int j = 0; j < GROUP_SLOTS; j++) begin
        logic signed [DEFICIT_W-1:0] charged;
        charged = slot_deficit_q[j];
        if (pick_here && (pick_list_q.slot[GROUP_SLOT_W-1:0] == GROUP_SLOT_W'(j))) begin
          charged = charge(slot_deficit_q[j], pick_refuse_q ? 2'd1 : pick_cost_q, pick_alone_q);
        end
        if (refill_here) begin
          slot_deficit_q[j] <= refill(charged, slot_weight[j], leaf_backlog[j]);
        end else begin
          slot_deficit_q[j] <= charged;
        end
      end
    end
  end

endmodule
