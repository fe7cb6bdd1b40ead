module smie_arb
  import smie_pkg::*;
  import smie_list_pkg::*;
  import smie_arb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // appends of lanes w, m0 and m1
    input logic       [2:0] optable_arb_append_valid,
    input smie_list_t [2:0] optable_arb_append_list,

    // slot state
    input logic [NUM_SLOTS-1:0]               optable_arb_wback_stale,
    input logic [NUM_SLOTS-1:0]               keystore_arb_slot_usable,
    input logic [NUM_SLOTS-1:0]               keystore_arb_slot_hold,
    input logic [NUM_SLOTS-1:0][WEIGHT_W-1:0] keystore_arb_slot_weight,
    input logic [NUM_SLOTS-1:0][   CAP_W-1:0] keystore_arb_slot_max_rd,
    input logic [NUM_SLOTS-1:0][   CAP_W-1:0] keystore_arb_slot_max_wr,
    input logic                               keystore_arb_tweak_block,
    input logic [ NUM_SRCS-1:0][WEIGHT_W-1:0] regs_arb_src_weight,

    // credit returns
    input logic [1:0] wpath_arb_wq_credit,
    input logic       wpath_arb_wtag_credit,
    input logic       dnport_arb_ar_credit,

    // upstream answers of counted operations
    input logic [NUM_PORTS-1:0]             ingress_arb_rdone_valid,
    input logic [NUM_PORTS-1:0][SLOT_W-1:0] ingress_arb_rdone_slot,
    input logic [NUM_PORTS-1:0]             ingress_arb_bdone_valid,
    input logic [NUM_PORTS-1:0][SLOT_W-1:0] ingress_arb_bdone_slot,

    // pick
    output logic                    arb_optable_pick_valid,
    output smie_list_t              arb_optable_pick_list,
    output logic       [SLOT_W-1:0] arb_optable_pick_slot,
    output logic                    arb_optable_pick_refuse
);

  // a0 needs at least two groups of eight slots, and list indices concatenate the slot
  if ((NUM_SLOTS != 2 ** SLOT_W) || (NUM_GROUPS < 2)) begin : g_size_error
    $error("NUM_SLOTS must be a power of two and at least 16");
  end

  localparam int unsigned NUM_REQS = NUM_SRCS;
  localparam int unsigned CREDIT_W = 8;
  localparam int unsigned AR_FIFO_DEPTH = 32;
  localparam int unsigned WTAG_FIFO_DEPTH = 32;
  localparam int unsigned METER_W = 3;
  localparam logic signed [METER_W-1:0] METER_CAP = 3'sd2;
  localparam int unsigned HISTORY = 3;
  localparam int unsigned ANSWER_W = $clog2(NUM_PORTS + 1);
  localparam int unsigned NEED_W = CAP_W + 2;

  typedef struct packed {
    logic       valid;
    logic       refuse;
    smie_list_t list;
    logic       refill;
    logic       alone_slot;
    logic [1:0] cost;
    logic       capped;
    logic       cap_write;
    logic       needs_ar;
    logic       needs_wq;
    logic       needs_wtag;
  } pick_info_t;

  typedef logic [NUM_SLOTS-1:0][CAP_CLASSES-1:0][SAT_COUNT_W-1:0] slot_counts_t;
  typedef smie_arb_answer_t [ANSWER_KINDS-1:0][ANSWER_ENTRIES-1:0] answer_set_t;
  typedef logic [ANSWER_KINDS-1:0][ANSWER_ENTRIES-1:0] answer_flags_t;

  // a0 room as registered
  logic           [NUM_SLOTS-1:0]                 cap_rd_room_q;
  logic           [NUM_SLOTS-1:0]                 cap_wr_room_q;
  logic                                           credit_ar_room_q;
  logic                                           credit_wq_room_q;
  logic                                           credit_wtag_room_q;

  // a0 and a1 candidates
  smie_arb_cand_t [ NUM_SRCS-1:0][NUM_GROUPS-1:0] group_cand_a1_q;
  smie_arb_cand_t [ NUM_SRCS-1:0]                 source_cand_a2_q;

  // resources
  logic           [NUM_SLOTS-1:0][     CAP_W-1:0] cap_rd_count_q;
  logic           [NUM_SLOTS-1:0][     CAP_W-1:0] cap_wr_count_q;
  logic           [NUM_SLOTS-1:0][       CAP_W:0] cap_rd_base;
  logic           [NUM_SLOTS-1:0][       CAP_W:0] cap_wr_base;
  logic           [NUM_SLOTS-1:0][     CAP_W-1:0] cap_rd_next;
  logic           [NUM_SLOTS-1:0][     CAP_W-1:0] cap_wr_next;
  logic           [NUM_SLOTS-1:0]                 cap_rd_ok_a2;
  logic           [NUM_SLOTS-1:0]                 cap_wr_ok_a2;
  logic           [ NUM_REQS-1:0]                 cap_write_a2;
  logic           [ NUM_REQS-1:0]                 cap_free_a2;
  logic           [ NUM_REQS-1:0]                 cap_reach_a2;
  logic           [ NUM_REQS-1:0][  ANSWER_W-1:0] cap_need_a2;
  logic           [ CREDIT_W-1:0]                 credit_wq_q;
  logic           [ CREDIT_W-1:0]                 credit_ar_q;
  logic           [ CREDIT_W-1:0]                 credit_wtag_q;
  logic                                           credit_wq_ok_a2;
  logic                                           credit_ar_ok_a2;
  logic                                           credit_wtag_ok_a2;
  logic signed    [  METER_W-1:0]                 meter_q;
  logic signed    [  METER_W-1:0]                 meter_now_a2;
  logic signed    [  METER_W-1:0]                 meter_d;
  logic                                           meter_one_q;
  logic                                           meter_two_q;
  logic                                           meter_reserve_a2;
  logic                                           meter_reserve_q;
  logic                                           normal_gate_a2;

  // answer registers of the port sources, loaded from the answers of each cycle
  logic           [          2:0]                 append_valid_prev_q;
  smie_list_t     [          2:0]                 append_list_prev_q;
  logic           [NUM_SLOTS-1:0][  ANSWER_W-1:0] cap_rd_answers;
  logic           [NUM_SLOTS-1:0][  ANSWER_W-1:0] cap_wr_answers;
  logic           [NUM_SLOTS-1:0]                 cap_rd_full_a2;
  logic           [NUM_SLOTS-1:0]                 cap_wr_full_a2;
  logic           [NUM_SLOTS-1:0]                 cap_rd_return_a2;
  logic           [NUM_SLOTS-1:0]                 cap_wr_return_a2;
  logic           [NUM_SLOTS-1:0]                 cap_rd_waiting_a2;
  logic           [NUM_SLOTS-1:0]                 cap_wr_waiting_a2;
  logic           [NUM_SLOTS-1:0]                 cap_rd_open_a2;
  logic           [NUM_SLOTS-1:0]                 cap_wr_open_a2;
  logic           [ NUM_SRCS-1:0][ NUM_SLOTS-1:0] answer_rd_waiting;
  logic           [ NUM_SRCS-1:0][ NUM_SLOTS-1:0] answer_wr_waiting;
  answer_set_t    [ NUM_SRCS-1:0]                 answer_entry_a2_q;
  answer_flags_t  [ NUM_SRCS-1:0]                 answer_room_a2;
  answer_flags_t  [ NUM_SRCS-1:0]                 answer_open_a2;
  answer_flags_t  [ NUM_SRCS-1:0]                 answer_ok_a2;

  // the maintenance source has no answer registers
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [ NUM_SRCS-1:0][ NUM_SLOTS-1:0] source_partial_first;
  slot_counts_t   [ NUM_SRCS-1:0]                 source_answer_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // a2
  pick_info_t                                     pick_q;
  pick_info_t                                     pick_d;
  pick_info_t     [  HISTORY-2:0]                 pick_history_q;
  pick_info_t     [ NUM_REQS-1:0]                 req_info_a2;
  logic           [ NUM_REQS-1:0]                 req_eligible_a2;
  logic           [ NUM_REQS-1:0]                 req_backlog_a2;
  logic           [ NUM_REQS-1:0]                 req_owed_a2;
  logic           [ NUM_REQS-1:0]                 req_frozen_a2;
  logic           [ NUM_REQS-1:0]                 req_late_a2;
  logic           [ NUM_REQS-1:0]                 req_positive_a2;
  logic           [ NUM_REQS-1:0]                 req_ready_a2;
  logic           [ NUM_REQS-1:0]                 req_first_a2;
  logic           [ NUM_REQS-1:0]                 req_ptr_mask_q;
  logic           [ NUM_REQS-1:0][  WEIGHT_W-1:0] req_weight;
  logic                                           req_refill_a2;
  logic                                           req_any_positive_a2;
  logic                                           req_held_back_a2;
  logic                                           req_ready_tier_a2;
  logic                                           req_alone_a2;
  logic signed    [DEFICIT_W-1:0]                 req_deficit_q        [NUM_REQS];

  function automatic logic op_needs_wtag(smie_op_kind_e kind);
    return kind inside {OP_WRITE, OP_INIT, OP_WBACK};
  endfunction

  function automatic logic [NUM_REQS-1:0] lowest_req(logic [NUM_REQS-1:0] vec);
    logic [NUM_REQS-1:0] below;
    below = vec;
    for (int k = 1; k < NUM_REQS; k = k * 2) begin
      below = below | (below << k);
    end
    return vec & ~(below << 1);
  endfunction

  function automatic logic [NUM_REQS-1:0] rotate_req(logic [NUM_REQS-1:0] vec,
                                                     logic [NUM_REQS-1:0] from_mask);
    logic [NUM_REQS-1:0] upper;
    upper = vec & from_mask;
    return (|upper) ? lowest_req(upper) : lowest_req(vec);
  endfunction

  function automatic logic same_list(logic valid, smie_list_t picked, smie_list_t list);
    return valid && (picked == list);
  endfunction

  function automatic pick_info_t answered_pick(logic [CLASS_W-1:0] class_index,
                                               logic [SRC_W-1:0] src, logic [SLOT_W-1:0] slot,
                                               logic cap_write);
    pick_info_t    info;
    smie_op_kind_e kind;
    kind            = class_kind(class_index, 1'b0);
    info            = '0;
    info.valid      = 1'b1;
    info.list       = '{refuse: 1'b0, class_index: class_index, src: src, slot: slot};
    info.cost       = op_mac_cost(kind);
    info.capped     = 1'b1;
    info.cap_write  = cap_write;
    info.needs_ar   = op_is_read_type(kind);
    info.needs_wq   = op_needs_wq(kind);
    info.needs_wtag = op_needs_wtag(kind);
    return info;
  endfunction

  // a0, one candidate per group of eight slots
  for (genvar s = 0; s < NUM_SRCS; s++) begin : g_source
    for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
      smie_arb_group u_group (
          .clk                       (clk),
          .rst_n                     (rst_n),
          .group_src                 (SRC_W'(s)),
          .group_index               (GROUP_W'(g)),
          .optable_arb_append_valid  (optable_arb_append_valid),
          .optable_arb_append_list   (optable_arb_append_list),
          .pick_valid_q              (pick_q.valid),
          .pick_refuse_q             (pick_q.refuse),
          .pick_list_q               (pick_q.list),
          .pick_refill_q             (pick_q.refill),
          .pick_alone_q              (pick_q.alone_slot),
          .pick_cost_q               (pick_q.cost),
          .slot_usable               (keystore_arb_slot_usable[g*GROUP_SLOTS+:GROUP_SLOTS]),
          .slot_hold                 (keystore_arb_slot_hold[g*GROUP_SLOTS+:GROUP_SLOTS]),
          .slot_stale                (optable_arb_wback_stale[g*GROUP_SLOTS+:GROUP_SLOTS]),
          .slot_weight               (keystore_arb_slot_weight[g*GROUP_SLOTS+:GROUP_SLOTS]),
          .cap_rd_room_q             (cap_rd_room_q[g*GROUP_SLOTS+:GROUP_SLOTS]),
          .cap_wr_room_q             (cap_wr_room_q[g*GROUP_SLOTS+:GROUP_SLOTS]),
          .credit_ar_room_q          (credit_ar_room_q),
          .credit_wq_room_q          (credit_wq_room_q),
          .credit_wtag_room_q        (credit_wtag_room_q),
          .group_cand_a1_q           (group_cand_a1_q[s][g]),
          .group_answer_count        (source_answer_count[s][g*GROUP_SLOTS+:GROUP_SLOTS]),
          .group_answer_partial_first(source_partial_first[s][g*GROUP_SLOTS+:GROUP_SLOTS])
      );
    end

    // a1, one candidate per source
    smie_arb_source u_source (
        .clk                     (clk),
        .rst_n                   (rst_n),
        .source_src              (SRC_W'(s)),
        .optable_arb_append_valid(optable_arb_append_valid),
        .optable_arb_append_list (optable_arb_append_list),
        .pick_valid_q            (pick_q.valid),
        .pick_list_q             (pick_q.list),
        .pick_refill_q           (pick_q.refill),
        .pick_alone_q            (pick_q.alone_slot),
        .group_cand_a1_q         (group_cand_a1_q[s]),
        .source_cand_a2_q        (source_cand_a2_q[s])
    );

    // answer registers, for port sources only
    if (s < NUM_PORTS) begin : g_answer
      smie_arb_answer u_answer (
          .clk                       (clk),
          .rst_n                     (rst_n),
          .answer_src                (SRC_W'(s)),
          .ingress_arb_rdone_valid   (ingress_arb_rdone_valid),
          .ingress_arb_rdone_slot    (ingress_arb_rdone_slot),
          .ingress_arb_bdone_valid   (ingress_arb_bdone_valid),
          .ingress_arb_bdone_slot    (ingress_arb_bdone_slot),
          .cap_rd_return             (cap_rd_return_a2),
          .cap_wr_return             (cap_wr_return_a2),
          .cap_rd_full               (cap_rd_full_a2),
          .cap_wr_full               (cap_wr_full_a2),
          .cap_rd_open               (cap_rd_open_a2),
          .cap_wr_open               (cap_wr_open_a2),
          .group_answer_count        (source_answer_count[s]),
          .group_answer_partial_first(source_partial_first[s]),
          .append_valid_prev_q       (append_valid_prev_q),
          .append_list_prev_q        (append_list_prev_q),
          .pick_valid_q              (pick_q.valid),
          .pick_list_q               (pick_q.list),
          .answer_rd_waiting         (answer_rd_waiting[s]),
          .answer_wr_waiting         (answer_wr_waiting[s]),
          .answer_entry_a2_q         (answer_entry_a2_q[s]),
          .answer_room_a2            (answer_room_a2[s]),
          .answer_open_a2            (answer_open_a2[s])
      );
    end else begin : g_no_answer
      assign answer_rd_waiting[s] = '0;
      assign answer_wr_waiting[s] = '0;
      assign answer_entry_a2_q[s] = '0;
      assign answer_room_a2[s]    = '0;
      assign answer_open_a2[s]    = '0;
    end
  end

  // next cap counts with the answers of this cycle, for the count registers and the a0 room
  always_comb begin
    for (int t = 0; t < NUM_SLOTS; t++) begin
      cap_rd_base[t] = {1'b0, cap_rd_count_q[t]} + (CAP_W + 1)'(pick_q.valid && pick_q.capped &&
          !pick_q.cap_write && (pick_q.list.slot == SLOT_W'(t)));
      cap_wr_base[t] = {1'b0, cap_wr_count_q[t]} + (CAP_W + 1)'(pick_q.valid && pick_q.capped &&
          pick_q.cap_write && (pick_q.list.slot == SLOT_W'(t)));
      cap_rd_answers[t] = '0;
      cap_wr_answers[t] = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (ingress_arb_rdone_valid[p] && ingress_arb_rdone_slot[p] == SLOT_W'(t)) begin
          cap_rd_answers[t] = cap_rd_answers[t] + 1'b1;
        end
        if (ingress_arb_bdone_valid[p] && ingress_arb_bdone_slot[p] == SLOT_W'(t)) begin
          cap_wr_answers[t] = cap_wr_answers[t] + 1'b1;
        end
      end
      cap_rd_next[t]  = cap_rd_base[t][CAP_W-1:0] - CAP_W'(cap_rd_answers[t]);
      cap_wr_next[t]  = cap_wr_base[t][CAP_W-1:0] - CAP_W'(cap_wr_answers[t]);
      cap_rd_ok_a2[t] = cap_rd_next[t] < keystore_arb_slot_max_rd[t];
      cap_wr_ok_a2[t] = cap_wr_next[t] < keystore_arb_slot_max_wr[t];
    end
  end

  // caps full before the answers of this cycle, and the slots whose answers open one
  always_comb begin
    for (int t = 0; t < NUM_SLOTS; t++) begin
      logic rd_waiting;
      logic wr_waiting;
      cap_rd_full_a2[t] = cap_rd_base[t] >= (CAP_W + 1)'(keystore_arb_slot_max_rd[t]);
      cap_wr_full_a2[t] = cap_wr_base[t] >= (CAP_W + 1)'(keystore_arb_slot_max_wr[t]);
      cap_rd_open_a2[t] = !cap_rd_full_a2[t] && keystore_arb_slot_usable[t] &&
          !keystore_arb_slot_hold[t];
      cap_wr_open_a2[t] = !cap_wr_full_a2[t] && keystore_arb_slot_usable[t] &&
          !keystore_arb_slot_hold[t];
      cap_rd_return_a2[t] = cap_rd_full_a2[t] && cap_rd_ok_a2[t] && keystore_arb_slot_usable[t];
      cap_wr_return_a2[t] = cap_wr_full_a2[t] && cap_wr_ok_a2[t] && keystore_arb_slot_usable[t];
      rd_waiting = 1'b0;
      wr_waiting = 1'b0;
      for (int s = 0; s < NUM_PORTS; s++) begin
        rd_waiting |= answer_rd_waiting[s][t];
        wr_waiting |= answer_wr_waiting[s][t];
      end
      cap_rd_waiting_a2[t] = cap_rd_full_a2[t] && keystore_arb_slot_usable[t] && rd_waiting;
      cap_wr_waiting_a2[t] = cap_wr_full_a2[t] && keystore_arb_slot_usable[t] && wr_waiting;
    end
  end

  // The a2 cap check takes from registers the number of answers that the candidate's slot
  // needs for room, so that only a short compare follows the answer inputs.
  always_comb begin
    for (int s = 0; s < NUM_REQS; s++) begin
      logic [SLOT_W-1:0] slot;
      logic [ CAP_W-1:0] count;
      logic [ CAP_W-1:0] limit;
      logic              picked;
      logic [NEED_W-1:0] need;
      slot = source_cand_a2_q[s].slot;
      cap_write_a2[s] = class_kind(source_cand_a2_q[s].class_index, s == SRC_MAINT) != OP_READ;
      count = cap_write_a2[s] ? cap_wr_count_q[slot] : cap_rd_count_q[slot];
      limit = cap_write_a2[s] ? keystore_arb_slot_max_wr[slot] : keystore_arb_slot_max_rd[slot];
      picked = pick_q.valid && pick_q.capped && (pick_q.cap_write == cap_write_a2[s]) &&
          (pick_q.list.slot == slot);
      need = NEED_W'(count) + NEED_W'(picked) - NEED_W'(limit) + NEED_W'(1);
      cap_free_a2[s] = need[NEED_W-1] || (need == '0);
      cap_reach_a2[s] = !cap_free_a2[s] && (need <= NEED_W'(NUM_PORTS));
      cap_need_a2[s] = ANSWER_W'(need);
    end
  end

  assign credit_wq_ok_a2   = credit_wq_q > CREDIT_W'(pick_q.valid && pick_q.needs_wq);
  assign credit_ar_ok_a2   = credit_ar_q > CREDIT_W'(pick_q.valid && pick_q.needs_ar);
  assign credit_wtag_ok_a2 = credit_wtag_q > CREDIT_W'(pick_q.valid && pick_q.needs_wtag);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_rd_room_q      <= '0;
      cap_wr_room_q      <= '0;
      credit_ar_room_q   <= 1'b0;
      credit_wq_room_q   <= 1'b0;
      credit_wtag_room_q <= 1'b0;
    end else begin
      cap_rd_room_q      <= cap_rd_ok_a2;
      cap_wr_room_q      <= cap_wr_ok_a2;
      credit_ar_room_q   <= credit_ar_ok_a2;
      credit_wq_room_q   <= credit_wq_ok_a2;
      credit_wtag_room_q <= credit_wtag_ok_a2;
    end
  end

  // a2, the meter test as meter_now_a2 >= 1 from flags kept beside the meter
  assign meter_now_a2 = meter_q - ((pick_q.valid && !pick_q.refuse) ? $signed(
      {{(METER_W - 2) {1'b0}}, pick_q.cost}
  ) : '0);

  always_comb begin
    logic meter_ok;
    if (!pick_q.valid || pick_q.refuse || pick_q.cost == 2'd0) begin
      meter_ok = meter_one_q;
    end else if (pick_q.cost == 2'd1) begin
      meter_ok = meter_two_q;
    end else begin
      meter_ok = 1'b0;
    end
    normal_gate_a2 = meter_ok && !keystore_arb_tweak_block;
  end

  // A partial write picked while an answer loads a register would leave no token for the answered
  // pick of the next cycle, so partial writes wait in that cycle, but never two cycles in a row.
  // The answer counts are left out for a short path, so a lowered cap can reserve for nothing.
  always_comb begin
    logic returned;
    returned = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      returned |= ingress_arb_rdone_valid[p] && cap_rd_waiting_a2[ingress_arb_rdone_slot[p]];
      returned |= ingress_arb_bdone_valid[p] && cap_wr_waiting_a2[ingress_arb_bdone_slot[p]];
    end
    meter_reserve_a2 = returned && !meter_reserve_q;
  end

  // a2, exact checks of every source candidate
  always_comb begin
    for (int s = 0; s < NUM_SRCS; s++) begin
      // a2 tiers its refill pick on its own requester deficits, not on the ready bit
      /* verilator lint_off UNUSEDSIGNAL */
      smie_arb_cand_t cand;
      /* verilator lint_on UNUSEDSIGNAL */
      smie_op_kind_e kind;
      logic [SLOT_W-1:0] slot;
      logic [1:0] in_flight;
      logic [ANSWER_W-1:0] answers;
      logic count_ok;
      logic stale;
      logic cap_ok;
      logic credit_ok;
      logic normal_ok;
      logic refuse_ok;
      logic answer_any;
      logic answer_backlog;
      logic answer_owed;
      pick_info_t answer_info;
      cand = source_cand_a2_q[s];
      slot = cand.slot;
      kind = class_kind(cand.class_index, s == SRC_MAINT);
      req_info_a2[s] = '0;
      if (cand.refuse_list) begin
        req_info_a2[s].list = refuse_list(SRC_W'(s));
      end else begin
        req_info_a2[s].list = '{
            refuse: 1'b0,
            class_index: cand.class_index,
            src: SRC_W'(s),
            slot: slot
        };
      end
      req_info_a2[s].cost = cand.refuse ? 2'd1 : op_mac_cost(kind);
      req_info_a2[s].capped = !cand.refuse && (s != SRC_MAINT) &&
          (kind inside {OP_READ, OP_WRITE, OP_PWRITE});
      req_info_a2[s].cap_write = cap_write_a2[s];
      req_info_a2[s].needs_ar = !cand.refuse && op_is_read_type(kind);
      req_info_a2[s].needs_wq = !cand.refuse && op_needs_wq(kind);
      req_info_a2[s].needs_wtag = !cand.refuse && op_needs_wtag(kind);
      req_info_a2[s].refill = !cand.positive;
      req_info_a2[s].alone_slot = cand.alone;
      in_flight = 2'(same_list(pick_q.valid, pick_q.list, req_info_a2[s].list)) +
          2'(same_list(pick_history_q[0].valid, pick_history_q[0].list, req_info_a2[s].list)) +
          2'(same_list(pick_history_q[1].valid, pick_history_q[1].list, req_info_a2[s].list));
      count_ok = cand.count > SAT_COUNT_W'(in_flight);
      stale = (cand.class_index == CLASS_WBACK) && optable_arb_wback_stale[slot];

      // answers of the slot in this cycle, last in the cap check
      answers = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (cap_write_a2[s] ? (ingress_arb_bdone_valid[p] && (ingress_arb_bdone_slot[p] == slot)) :
            (ingress_arb_rdone_valid[p] && (ingress_arb_rdone_slot[p] == slot))) begin
          answers = answers + 1'b1;
        end
      end
      cap_ok = !req_info_a2[s].capped || cap_free_a2[s] ||
          (cap_reach_a2[s] && (answers >= cap_need_a2[s]));
      credit_ok = (!req_info_a2[s].needs_ar || credit_ar_ok_a2) &&
          (!req_info_a2[s].needs_wq || credit_wq_ok_a2) &&
          (!req_info_a2[s].needs_wtag || credit_wtag_ok_a2);
      normal_ok = cand.valid && !cand.refuse && count_ok && keystore_arb_slot_usable[slot] &&
          !keystore_arb_slot_hold[slot] && !stale && cap_ok && credit_ok && normal_gate_a2 &&
          !(meter_reserve_a2 && (req_info_a2[s].cost == 2'd2) && !cand.late);
      refuse_ok = cand.valid && cand.refuse && count_ok &&
          (cand.refuse_list || !keystore_arb_slot_usable[slot] || stale);
      req_info_a2[s].valid = normal_ok || refuse_ok;
      req_info_a2[s].refuse = refuse_ok;

      // answered entries, checked from registers
      answer_backlog = 1'b0;
      answer_owed = 1'b0;
      for (int k = 0; k < ANSWER_KINDS; k++) begin
        for (int e = 0; e < ANSWER_ENTRIES; e++) begin
          smie_op_kind_e answer_kind;
          logic          answer_credit;
          answer_kind = class_kind(answer_entry_a2_q[s][k][e].class_index, 1'b0);
          answer_credit = (!op_is_read_type(answer_kind) || credit_ar_ok_a2) &&
              (!op_needs_wq(answer_kind) || credit_wq_ok_a2) &&
              (!op_needs_wtag(answer_kind) || credit_wtag_ok_a2);
          answer_ok_a2[s][k][e] = answer_open_a2[s][k][e] && answer_credit && normal_gate_a2 &&
              !(meter_reserve_a2 && (op_mac_cost(answer_kind) == 2'd2));
          answer_backlog |= answer_room_a2[s][k][e] && answer_credit;
          answer_owed |= answer_room_a2[s][k][e];
        end
      end

      // the entry in its second cycle first, then reads before writes
      answer_any  = 1'b0;
      answer_info = '0;
      for (int age = 1; age >= 0; age--) begin
        for (int k = 0; k < ANSWER_KINDS; k++) begin
          for (int e = 0; e < ANSWER_ENTRIES; e++) begin
            if (!answer_any && answer_ok_a2[s][k][e] &&
                (answer_entry_a2_q[s][k][e].second == age[0])) begin
              answer_any = 1'b1;
              answer_info = answered_pick(
                answer_entry_a2_q[s][k][e].class_index,
                SRC_W'(s),
                answer_entry_a2_q[s][k][e].slot,
                k == ANSWER_WR
              );
            end
          end
        end
      end
      req_eligible_a2[s] = normal_ok || refuse_ok || answer_any;

      // A normal or late candidate counts as a candidate of its source only with cap and
      // credit room by the checks above, and a late one also needs an entry left in its list,
      // because a1 offers it only when its source has nothing else.
      req_backlog_a2[s] = (cand.valid &&
          (cand.refuse || (cap_ok && credit_ok && (!cand.late || count_ok)))) || answer_backlog;

      // At a refill a source without cap room is refilled by the cost of its candidate. A read
      // or full write keeps its balance and gains its quantum, so that it is picked when its
      // room returns. A partial write keeps its deficit as it is, because its two MAC slots
      // exceed the share owed to it between the answer and the grant. A source that waits only
      // for credits is owed its share and keeps its balance.
      req_owed_a2[s] = req_backlog_a2[s] || answer_owed || (cand.valid && !cand.refuse &&
          (cap_ok ? !credit_ok : (req_info_a2[s].cost == 2'd1)));
      req_frozen_a2[s] = cand.valid && !cand.refuse && !cap_ok && (req_info_a2[s].cost != 2'd1) &&
          !answer_owed;
      req_late_a2[s] = cand.late || answer_any;

      // An answered candidate goes ahead of the one held from a1, whose slot a0 and a1 offer
      // again. It takes from the held one whether its source had a positive candidate, and
      // its slot is charged only down to zero when the source had no refusal or normal one.
      if (answer_any) begin
        answer_info.refill = !cand.positive;
        answer_info.alone_slot = !cand.valid || cand.late;
        req_info_a2[s] = answer_info;
      end
    end
  end

  // five-way deficit round robin, refusals charged one slot
  always_comb begin
    for (int i = 0; i < NUM_REQS; i++) begin
      req_weight[i] = regs_arb_src_weight[i];
      req_positive_a2[i] = req_deficit_q[i] > 0;
      req_ready_a2[i] = refill_positive(req_deficit_q[i], req_weight[i]);
    end
  end

  // A requester with a candidate that fails a check in this cycle holds the refill back, and
  // the others borrow meanwhile, so that a short miss does not cost it its share.
  assign req_any_positive_a2 = |(req_eligible_a2 & req_positive_a2);
  assign req_held_back_a2 = |(req_backlog_a2 & req_positive_a2);
  assign req_refill_a2 = !req_any_positive_a2 && !req_held_back_a2;

  // At a refill the pick goes first to a requester that the refill makes positive, so that a
  // requester charged more than its quantum per pick does not run into lasting debt.
  assign req_ready_tier_a2 = !req_held_back_a2 && |(req_eligible_a2 & req_ready_a2);

  always_comb begin
    logic [NUM_REQS-1:0] tier;
    if (req_any_positive_a2) begin
      tier = req_eligible_a2 & req_positive_a2;
    end else if (req_ready_tier_a2) begin
      tier = req_eligible_a2 & req_ready_a2;
    end else begin
      tier = req_eligible_a2;
    end
    // late candidates first, they have waited for their room
    if (|(tier & req_late_a2)) begin
      tier = tier & req_late_a2;
    end
    req_first_a2 = rotate_req(tier, req_ptr_mask_q);
  end

  always_comb begin
    pick_d = '0;
    for (int i = 0; i < NUM_REQS; i++) begin
      pick_d |= req_first_a2[i] ? req_info_a2[i] : '0;
    end
    pick_d.valid = |req_eligible_a2;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_q         <= '0;
      pick_history_q <= '0;
      req_ptr_mask_q <= '1;
    end else begin
      pick_q         <= pick_d;
      pick_history_q <= {pick_history_q[HISTORY-3:0], pick_q};
      if (|req_eligible_a2) begin
        req_ptr_mask_q <= ~((req_first_a2 - 1'b1) | req_first_a2);
      end
    end
  end

  assign arb_optable_pick_valid = pick_q.valid;
  assign arb_optable_pick_list = pick_q.list;
  assign arb_optable_pick_slot = pick_q.list.slot;
  assign arb_optable_pick_refuse = pick_q.refuse;

  // requester deficits, charged at the pick
  assign req_alone_a2 = (req_backlog_a2 & (req_backlog_a2 - 1'b1)) == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_deficit_q <= '{default: '0};
    end else begin
      for (int i = 0; i < NUM_REQS; i++) begin
        logic signed [DEFICIT_W-1:0] charged;
        charged = req_deficit_q[i];
        if (req_first_a2[i]) begin
          charged = charge(req_deficit_q[i], req_info_a2[i].cost, req_alone_a2);
        end
        if (|req_eligible_a2 && req_refill_a2 && !req_frozen_a2[i]) begin
          req_deficit_q[i] <= refill(charged, req_weight[i], req_owed_a2[i]);
        end else begin
          req_deficit_q[i] <= charged;
        end
      end
    end
  end

  // per-slot caps from pick to the upstream answer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_rd_count_q <= '0;
      cap_wr_count_q <= '0;
    end else begin
      cap_rd_count_q <= cap_rd_next;
      cap_wr_count_q <= cap_wr_next;
    end
  end

  // credits, taken when pick_q is valid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_wq_q   <= CREDIT_W'(WQ_DEPTH);
      credit_ar_q   <= CREDIT_W'(AR_FIFO_DEPTH);
      credit_wtag_q <= CREDIT_W'(WTAG_FIFO_DEPTH);
    end else begin
      credit_wq_q <= credit_wq_q + CREDIT_W'(wpath_arb_wq_credit) -
          CREDIT_W'(pick_q.valid && pick_q.needs_wq);
      credit_ar_q <= credit_ar_q + CREDIT_W'(dnport_arb_ar_credit) -
          CREDIT_W'(pick_q.valid && pick_q.needs_ar);
      credit_wtag_q <= credit_wtag_q + CREDIT_W'(wpath_arb_wtag_credit) -
          CREDIT_W'(pick_q.valid && pick_q.needs_wtag);
    end
  end

  // appends of the previous cycle, which the answer registers leave out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      append_valid_prev_q <= '0;
      append_list_prev_q  <= '0;
    end else begin
      append_valid_prev_q <= optable_arb_append_valid;
      append_list_prev_q  <= optable_arb_append_list;
    end
  end

  // meter refill
  assign meter_d = (meter_now_a2 >= METER_CAP) ? METER_CAP : meter_now_a2 + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meter_q         <= METER_CAP;
      meter_one_q     <= 1'b1;
      meter_two_q     <= 1'b1;
      meter_reserve_q <= 1'b0;
    end else begin
      meter_q         <= meter_d;
      meter_one_q     <= meter_d >= METER_W'(1);
      meter_two_q     <= meter_d >= METER_W'(2);
      meter_reserve_q <= meter_reserve_a2;
    end
  end

endmodule
