// the checker samples rst_n synchronously in disable iff
/* verilator lint_off SYNCASYNCNET */
module smie_arb_chk
  import smie_pkg::*;
  import smie_list_pkg::*;
  import smie_arb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic arb_optable_pick_valid,
    input smie_list_t arb_optable_pick_list,
    input logic arb_optable_pick_refuse,
    input logic [2:0] optable_arb_append_valid,
    input smie_list_t [2:0] optable_arb_append_list,
    input logic [NUM_SLOTS-1:0] optable_arb_wback_stale,
    input logic [NUM_SLOTS-1:0] keystore_arb_slot_usable,
    input logic [NUM_SLOTS-1:0] keystore_arb_slot_hold,
    input logic [NUM_SLOTS-1:0][CAP_W-1:0] keystore_arb_slot_max_rd,
    input logic [NUM_SLOTS-1:0][CAP_W-1:0] keystore_arb_slot_max_wr,
    input logic keystore_arb_tweak_block,
    input logic [NUM_SLOTS-1:0][CAP_W-1:0] cap_rd_count_q,
    input logic [NUM_SLOTS-1:0][CAP_W-1:0] cap_wr_count_q,
    input logic [7:0] credit_wq_q,
    input logic [7:0] credit_ar_q,
    input logic [7:0] credit_wtag_q,
    input logic signed [2:0] meter_q,
    input logic [NUM_PORTS-1:0] ingress_arb_rdone_valid,
    input logic [NUM_PORTS-1:0][SLOT_W-1:0] ingress_arb_rdone_slot,
    input logic [NUM_PORTS-1:0] ingress_arb_bdone_valid,
    input logic [NUM_PORTS-1:0][SLOT_W-1:0] ingress_arb_bdone_slot,
    input logic [NUM_SRCS-1:0] req_eligible_a2,
    input logic [NUM_SRCS-1:0] req_backlog_a2,
    // only the validity and tier of the source candidates are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input smie_arb_cand_t [NUM_SRCS-1:0] source_cand_a2_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input smie_arb_answer_t [NUM_SRCS-1:0][ANSWER_KINDS-1:0][ANSWER_ENTRIES-1:0] answer_entry_a2_q,
    input logic [NUM_SRCS-1:0][ANSWER_KINDS-1:0][ANSWER_ENTRIES-1:0] answer_ok_a2,
    input logic meter_reserve_a2,
    input logic [NUM_SRCS-1:0] req_positive_a2,
    input logic [NUM_SRCS-1:0] req_ready_a2,
    input logic [NUM_SRCS-1:0] req_first_a2,
    input logic req_refill_a2,
    input logic req_alone_a2,
    input logic [NUM_SRCS-1:0][WEIGHT_W-1:0] req_weight,
    input logic signed [DEFICIT_W-1:0] req_deficit_q[NUM_SRCS]
);

  // lowest deficit, the largest MAC cost charged just above the floor
  localparam int DEBT_LIMIT = int'(DEFICIT_FLOOR) - 1;

  logic [LIST_COUNT_W-1:0] queued_count_q[NUM_LISTS];
  logic [LIST_INDEX_W-1:0] pick_index;
  logic [LIST_INDEX_W-1:0] append_index[3];
  logic pick_normal;
  logic pick_capped;
  logic pick_read;
  smie_op_kind_e pick_kind;
  logic [NUM_SLOTS-1:0] usable_prev_q;
  logic [NUM_SLOTS-1:0] hold_prev_q;
  logic [NUM_SLOTS-1:0] stale_prev_q;
  logic [NUM_SLOTS-1:0][CAP_W-1:0] max_rd_prev_q;
  logic [NUM_SLOTS-1:0][CAP_W-1:0] max_wr_prev_q;
  logic tweak_block_prev_q;
  logic pick_empty;
  logic [NUM_SRCS-1:0] alone_pick_q;
  logic [NUM_SRCS-1:0] tier_pick_q;
  int alone_low_q[NUM_SRCS];
  int deficit_prev_q[NUM_SRCS];
  int quantum_prev_q[NUM_SRCS];
  logic [NUM_SLOTS-1:0] cap_rd_picked;
  logic [NUM_SLOTS-1:0] cap_wr_picked;
  int cap_rd_answers[NUM_SLOTS];
  int cap_wr_answers[NUM_SLOTS];
  logic [NUM_SRCS-1:0] req_capped;
  logic [NUM_SRCS-1:0] req_one_slot;
  logic [NUM_SRCS-1:0] capped_refill_q;
  int capped_expect_q[NUM_SRCS];
  logic [NUM_SRCS-1:0] req_late;
  logic [NUM_SRCS-1:0] req_tier;
  logic [NUM_SRCS-1:0] answered;
  logic [NUM_SRCS-1:0] answer_room;
  logic [NUM_SRCS-1:0] answer_first_room;
  smie_list_t [NUM_SRCS-1:0] answer_first_list;
  smie_list_t [NUM_SRCS-1:0] offer_list_q;
  logic [NUM_SRCS-1:0] offer_answered_q;
  logic [NUM_SRCS-1:0] offer_late_q;
  logic [NUM_SRCS-1:0] pick_source_q;
  logic reserve_q;
  logic [NUM_SLOTS-1:0] rd_full;
  logic [NUM_SLOTS-1:0] wr_full;
  logic [NUM_SLOTS-1:0] rd_return_q;
  logic [NUM_SLOTS-1:0] wr_return_q;
  smie_arb_answer_t [NUM_SRCS-1:0][ANSWER_KINDS-1:0][ANSWER_ENTRIES-1:0] answer_entry_prev_q;

  assign pick_index = list_index(arb_optable_pick_list);
  assign append_index[0] = list_index(optable_arb_append_list[0]);
  assign append_index[1] = list_index(optable_arb_append_list[1]);
  assign append_index[2] = list_index(optable_arb_append_list[2]);
  assign pick_kind = class_kind(
      arb_optable_pick_list.class_index, arb_optable_pick_list.src == SRC_W'(SRC_MAINT)
  );
  assign pick_normal = arb_optable_pick_valid && !arb_optable_pick_refuse;
  assign pick_read = pick_kind == OP_READ;
  assign pick_capped = pick_normal && (arb_optable_pick_list.src != SRC_W'(SRC_MAINT)) &&
      (pick_kind inside {OP_READ, OP_WRITE, OP_PWRITE});

  // queued entries of every list less the picks made, four updates per cycle in turn
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_count_q <= '{default: '0};
    end else begin
      logic [LIST_COUNT_W-1:0] count[4];
      logic [LIST_INDEX_W-1:0] index[4];
      logic                    up   [4];
      logic                    down [4];
      for (int e = 0; e < 3; e++) begin
        index[e] = append_index[e];
        up[e] = optable_arb_append_valid[e];
        down[e] = 1'b0;
      end
      index[3] = pick_index;
      up[3] = 1'b0;
      down[3] = arb_optable_pick_valid;
      for (int e = 0; e < 4; e++) begin
        count[e] = queued_count_q[index[e]];
        for (int f = 0; f < e; f++) begin
          if (index[f] == index[e]) begin
            count[e] = count[f];
          end
        end
        count[e] = count[e] + LIST_COUNT_W'(up[e]) - LIST_COUNT_W'(down[e]);
      end
      for (int e = 0; e < 4; e++) begin
        if (up[e] || down[e]) begin
          queued_count_q[index[e]] <= count[e];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      usable_prev_q      <= '0;
      hold_prev_q        <= '0;
      stale_prev_q       <= '0;
      max_rd_prev_q      <= '0;
      max_wr_prev_q      <= '0;
      tweak_block_prev_q <= 1'b0;
    end else begin
      usable_prev_q      <= keystore_arb_slot_usable;
      hold_prev_q        <= keystore_arb_slot_hold;
      stale_prev_q       <= optable_arb_wback_stale;
      max_rd_prev_q      <= keystore_arb_slot_max_rd;
      max_wr_prev_q      <= keystore_arb_slot_max_wr;
      tweak_block_prev_q <= keystore_arb_tweak_block;
    end
  end

  // picks and deficits of the last cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alone_pick_q   <= '0;
      tier_pick_q    <= '0;
      alone_low_q    <= '{default: 0};
      deficit_prev_q <= '{default: 0};
      quantum_prev_q <= '{default: 0};
    end else begin
      for (int i = 0; i < NUM_SRCS; i++) begin
        alone_pick_q[i] <= req_first_a2[i] && req_alone_a2;
        tier_pick_q[i] <= req_first_a2[i] && (req_positive_a2[i] ||
            (req_refill_a2 && req_ready_a2[i]));
        alone_low_q[i] <= (req_deficit_q[i] < 0) ? int'(req_deficit_q[i]) : 0;
        deficit_prev_q[i] <= int'(req_deficit_q[i]);
        quantum_prev_q[i] <= int'(quantum(req_weight[i]));
      end
    end
  end

  // a refill pick goes to a requester positive after the refill whenever one is eligible
  a_refill_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_refill_a2 && ((req_eligible_a2 & req_ready_a2) != '0) |->
        (req_first_a2 & req_ready_a2) != '0);

  // Deficits stay between the floor less one charge and one quantum. A pick made alone leaves
  // no new debt, and a pick of a positive requester or of one that a refill makes positive
  // leaves at most one MAC slot of debt.
  for (genvar i = 0; i < NUM_SRCS; i++) begin : g_req
    a_deficit_low :
    assert property (@(posedge clk) disable iff (!rst_n) int'(req_deficit_q[i]) >= DEBT_LIMIT);

    a_deficit_high :
    assert property (@(posedge clk) disable iff (!rst_n)
      int'(req_deficit_q[i]) > deficit_prev_q[i] |-> int'(req_deficit_q[i]) <= quantum_prev_q[i]);

    a_alone_charge :
    assert property (@(posedge clk) disable iff (!rst_n)
      alone_pick_q[i] |-> int'(req_deficit_q[i]) >= alone_low_q[i]);

    a_tier_charge :
    assert property (@(posedge clk) disable iff (!rst_n)
      tier_pick_q[i] |-> int'(req_deficit_q[i]) >= -1);
  end

  // no pick of an empty list
  assign pick_empty = queued_count_q[pick_index] == '0;

  a_pick_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) arb_optable_pick_valid |-> !pick_empty);

  // a refusal list is picked only as the list of its own source
  a_pick_refusal_list :
  assert property (@(posedge clk) disable iff (!rst_n)
    arb_optable_pick_valid && arb_optable_pick_list.refuse |-> arb_optable_pick_refuse &&
        (arb_optable_pick_list == refuse_list(
      arb_optable_pick_list.src
  )));

  // the merge lanes never append to one list in a cycle, so a count rises by two at most
  a_append_merge_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
    optable_arb_append_valid[1] && optable_arb_append_valid[2] |->
        optable_arb_append_list[1] != optable_arb_append_list[2]);

  // a stale write-back is never picked as normal
  a_wback_stale :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_normal && arb_optable_pick_list.class_index == CLASS_WBACK |->
        !stale_prev_q[arb_optable_pick_list.slot]);

  // a normal pick saw its slot usable, unheld and the tweak pipeline open
  a_pick_gates :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_normal |-> usable_prev_q[arb_optable_pick_list.slot] &&
        !hold_prev_q[arb_optable_pick_list.slot] && !tweak_block_prev_q);

  // caps hold at every counted pick, against the cap in force at the pick
  a_cap_rd :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_capped && pick_read |->
        cap_rd_count_q[arb_optable_pick_list.slot] < max_rd_prev_q[arb_optable_pick_list.slot]);

  a_cap_wr :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_capped && !pick_read |->
        cap_wr_count_q[arb_optable_pick_list.slot] < max_wr_prev_q[arb_optable_pick_list.slot]);

  // counted picks in pick_q and answers of this cycle, by slot
  always_comb begin
    for (int t = 0; t < NUM_SLOTS; t++) begin
      cap_rd_picked[t]  = pick_capped && pick_read && (arb_optable_pick_list.slot == SLOT_W'(t));
      cap_wr_picked[t]  = pick_capped && !pick_read && (arb_optable_pick_list.slot == SLOT_W'(t));
      cap_rd_answers[t] = 0;
      cap_wr_answers[t] = 0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (ingress_arb_rdone_valid[p] && (ingress_arb_rdone_slot[p] == SLOT_W'(t))) begin
          cap_rd_answers[t]++;
        end
        if (ingress_arb_bdone_valid[p] && (ingress_arb_bdone_slot[p] == SLOT_W'(t))) begin
          cap_wr_answers[t]++;
        end
      end
    end
  end

  // answers never take a cap count below zero
  for (genvar t = 0; t < NUM_SLOTS; t++) begin : g_cap_floor
    a_cap_rd_floor :
    assert property (@(posedge clk) disable iff (!rst_n)
      cap_rd_answers[t] <= int'(cap_rd_count_q[t]) + int'(cap_rd_picked[t]));

    a_cap_wr_floor :
    assert property (@(posedge clk) disable iff (!rst_n)
      cap_wr_answers[t] <= int'(cap_wr_count_q[t]) + int'(cap_wr_picked[t]));
  end

  // Source candidates without room under their cap in this cycle, counted independently of
  // the arbiter, and whether they cost one MAC slot
  always_comb begin
    for (int i = 0; i < NUM_SRCS; i++) begin
      smie_op_kind_e kind;
      logic [SLOT_W-1:0] slot;
      int next;
      int limit;
      kind = class_kind(source_cand_a2_q[i].class_index, i == SRC_MAINT);
      slot = source_cand_a2_q[i].slot;
      if (kind == OP_READ) begin
        next  = int'(cap_rd_count_q[slot]) + int'(cap_rd_picked[slot]) - cap_rd_answers[slot];
        limit = int'(keystore_arb_slot_max_rd[slot]);
      end else begin
        next  = int'(cap_wr_count_q[slot]) + int'(cap_wr_picked[slot]) - cap_wr_answers[slot];
        limit = int'(keystore_arb_slot_max_wr[slot]);
      end
      req_capped[i] = source_cand_a2_q[i].valid && !source_cand_a2_q[i].refuse &&
          (i != SRC_MAINT) && (kind inside {OP_READ, OP_WRITE, OP_PWRITE}) && (next >= limit) &&
          !answer_room[i];
      req_one_slot[i] = op_mac_cost(kind) == 2'd1;
    end
  end

  // refills seen with a source at its cap, and the deficit its cost gives it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capped_refill_q <= '0;
      capped_expect_q <= '{default: 0};
    end else begin
      for (int i = 0; i < NUM_SRCS; i++) begin
        capped_refill_q[i] <= req_capped[i] && (req_eligible_a2 != '0) && req_refill_a2;
        capped_expect_q[i] <= req_one_slot[i] ? int'(refill(
            req_deficit_q[i], req_weight[i], 1'b1
        )) : int'(req_deficit_q[i]);
      end
    end
  end

  // caps full before the answers of this cycle, counted here
  always_comb begin
    for (int t = 0; t < NUM_SLOTS; t++) begin
      rd_full[t] = int'(cap_rd_count_q[t]) + int'(cap_rd_picked[t]) >=
          int'(keystore_arb_slot_max_rd[t]);
      wr_full[t] = int'(cap_wr_count_q[t]) + int'(cap_wr_picked[t]) >=
          int'(keystore_arb_slot_max_wr[t]);
    end
  end

  // Answer entries with room under their cap and an entry left in their list, and the entry a
  // source offers first: the one in its second cycle, then reads before writes.
  always_comb begin
    for (int i = 0; i < NUM_SRCS; i++) begin
      logic found;
      answered[i] = answer_ok_a2[i] != '0;
      answer_room[i] = 1'b0;
      answer_first_room[i] = 1'b0;
      answer_first_list[i] = '0;
      found = 1'b0;
      for (int k = 0; k < ANSWER_KINDS; k++) begin
        for (int e = 0; e < ANSWER_ENTRIES; e++) begin
          logic       [SLOT_W-1:0] slot;
          smie_list_t              list;
          slot = answer_entry_a2_q[i][k][e].slot;
          list = '{
              refuse: 1'b0,
              class_index: answer_entry_a2_q[i][k][e].class_index,
              src: SRC_W'(i),
              slot: slot
          };
          answer_room[i] |= answer_entry_a2_q[i][k][e].valid &&
              ((k == ANSWER_RD) ? !rd_full[slot] : !wr_full[slot]) &&
              (int'(answer_entry_a2_q[i][k][e].count) >
               int'(arb_optable_pick_valid && (arb_optable_pick_list == list)));
        end
      end
      for (int age = 1; age >= 0; age--) begin
        for (int k = 0; k < ANSWER_KINDS; k++) begin
          for (int e = 0; e < ANSWER_ENTRIES; e++) begin
            logic [SLOT_W-1:0] slot;
            slot = answer_entry_a2_q[i][k][e].slot;
            if (!found && answer_ok_a2[i][k][e] &&
                (answer_entry_a2_q[i][k][e].second == age[0])) begin
              found = 1'b1;
              answer_first_list[i] = '{
                  refuse: 1'b0,
                  class_index: answer_entry_a2_q[i][k][e].class_index,
                  src: SRC_W'(i),
                  slot: slot
              };
              answer_first_room[i] = keystore_arb_slot_usable[slot] &&
                  !keystore_arb_slot_hold[slot] &&
                  ((k == ANSWER_RD) ? !rd_full[slot] : !wr_full[slot]) &&
                  (int'(answer_entry_a2_q[i][k][e].count) >
                   int'(arb_optable_pick_valid && (arb_optable_pick_list == answer_first_list[i])));
            end
          end
        end
      end
    end
  end

  // Every eligible requester counts as a candidate, and one at its cap counts as none. At a
  // refill a capped read or full write is refilled as backlogged and a capped partial write
  // keeps its deficit.
  for (genvar i = 0; i < NUM_SRCS; i++) begin : g_capped
    a_eligible_counted :
    assert property (@(posedge clk) disable iff (!rst_n) req_eligible_a2[i] |-> req_backlog_a2[i]);

    a_capped_none :
    assert property (@(posedge clk) disable iff (!rst_n) req_capped[i] |-> !req_backlog_a2[i]);

    a_capped_refill :
    assert property (@(posedge clk) disable iff (!rst_n)
      capped_refill_q[i] |-> int'(req_deficit_q[i]) == capped_expect_q[i]);
  end

  // tier of the pick, and late candidates first within it
  always_comb begin
    logic [NUM_SRCS-1:0] positive;
    logic [NUM_SRCS-1:0] ready;
    positive = req_eligible_a2 & req_positive_a2;
    ready = req_eligible_a2 & req_ready_a2;
    for (int i = 0; i < NUM_SRCS; i++) req_late[i] = source_cand_a2_q[i].late || answered[i];
    if (positive != '0) begin
      req_tier = positive;
    end else if (((req_backlog_a2 & req_positive_a2) == '0) && (ready != '0)) begin
      req_tier = ready;
    end else begin
      req_tier = req_eligible_a2;
    end
  end

  a_pick_in_tier :
  assert property (@(posedge clk) disable iff (!rst_n) req_eligible_a2 != '0 |-> $onehot(
      req_first_a2
  ) && ((req_first_a2 & ~req_tier) == '0));

  a_late_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    (req_tier & req_late) != '0 |-> (req_first_a2 & req_late) != '0);

  // an answered pick has room under its cap, an entry in its list and its slot open
  for (genvar i = 0; i < NUM_SRCS; i++) begin : g_answer
    a_answer_room :
    assert property (@(posedge clk) disable iff (!rst_n)
      req_first_a2[i] && answered[i] |-> answer_first_room[i]);

    // entries live two cycles, and one class has at most one entry in its first cycle
    for (genvar k = 0; k < ANSWER_KINDS; k++) begin : g_kind
      a_answer_one_new :
      assert property (@(posedge clk) disable iff (!rst_n)
        !(answer_entry_a2_q[i][k][0].valid && !answer_entry_a2_q[i][k][0].second &&
          answer_entry_a2_q[i][k][1].valid && !answer_entry_a2_q[i][k][1].second));

      for (genvar e = 0; e < ANSWER_ENTRIES; e++) begin : g_entry
        a_answer_second :
        assert property (@(posedge clk) disable iff (!rst_n)
          answer_entry_a2_q[i][k][e].valid && answer_entry_a2_q[i][k][e].second |->
              answer_entry_prev_q[i][k][e].valid && !answer_entry_prev_q[i][k][e].second &&
              (answer_entry_prev_q[i][k][e].slot == answer_entry_a2_q[i][k][e].slot));

        // a loaded entry names a usable slot whose cap the answers of the last cycle opened
        a_answer_load :
        assert property (@(posedge clk) disable iff (!rst_n)
          answer_entry_a2_q[i][k][e].valid && !answer_entry_a2_q[i][k][e].second |->
              (answer_entry_a2_q[i][k][e].count != '0) &&
              ((k == ANSWER_RD) ? rd_return_q[answer_entry_a2_q[i][k][e].slot] :
                                  wr_return_q[answer_entry_a2_q[i][k][e].slot]));
      end
    end
  end

  // slots whose answers opened a full cap, and what each source offered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_entry_prev_q <= '0;
      rd_return_q <= '0;
      wr_return_q <= '0;
      offer_list_q <= '0;
      offer_answered_q <= '0;
      offer_late_q <= '0;
      pick_source_q <= '0;
      reserve_q <= 1'b0;
    end else begin
      answer_entry_prev_q <= answer_entry_a2_q;
      for (int t = 0; t < NUM_SLOTS; t++) begin
        rd_return_q[t] <= rd_full[t] && keystore_arb_slot_usable[t] &&
            (int'(cap_rd_count_q[t]) + int'(cap_rd_picked[t]) - cap_rd_answers[t] <
             int'(keystore_arb_slot_max_rd[t]));
        wr_return_q[t] <= wr_full[t] && keystore_arb_slot_usable[t] &&
            (int'(cap_wr_count_q[t]) + int'(cap_wr_picked[t]) - cap_wr_answers[t] <
             int'(keystore_arb_slot_max_wr[t]));
      end
      for (int i = 0; i < NUM_SRCS; i++) begin
        offer_answered_q[i] <= answered[i];
        offer_late_q[i] <= source_cand_a2_q[i].late;
        if (answered[i]) begin
          offer_list_q[i] <= answer_first_list[i];
        end else if (source_cand_a2_q[i].refuse_list) begin
          offer_list_q[i] <= refuse_list(SRC_W'(i));
        end else begin
          offer_list_q[i] <= '{
              refuse: 1'b0,
              class_index: source_cand_a2_q[i].class_index,
              src: SRC_W'(i),
              slot: source_cand_a2_q[i].slot
          };
        end
      end
      pick_source_q <= (req_eligible_a2 != '0) ? req_first_a2 : '0;
      reserve_q <= meter_reserve_a2;
    end
  end

  // A source offers its first answered entry that passes, else the candidate held from a1.
  for (genvar i = 0; i < NUM_SRCS; i++) begin : g_offer
    a_offer_order :
    assert property (@(posedge clk) disable iff (!rst_n)
      pick_source_q[i] |-> arb_optable_pick_list == offer_list_q[i]);
  end

  // a partial write is picked in a reserve cycle only as a late candidate held from a1
  a_meter_reserve :
  assert property (@(posedge clk) disable iff (!rst_n)
    reserve_q && pick_normal && (pick_kind == OP_PWRITE) |->
        ((pick_source_q & offer_late_q & ~offer_answered_q) != '0));

  // credits stay within the fifo depths
  a_credit_wq :
  assert property (@(posedge clk) disable iff (!rst_n) credit_wq_q <= 8'(WQ_DEPTH));

  a_credit_ar :
  assert property (@(posedge clk) disable iff (!rst_n) credit_ar_q <= 8'd32);

  a_credit_wtag :
  assert property (@(posedge clk) disable iff (!rst_n) credit_wtag_q <= 8'd32);

  // meter never overdrawn by more than one partial write
  a_meter :
  assert property (@(posedge clk) disable iff (!rst_n) meter_q >= -3'sd1);

endmodule
/* verilator lint_on SYNCASYNCNET */
