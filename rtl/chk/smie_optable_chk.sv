// the checker samples rst_n synchronously in disable iff
/* verilator lint_off SYNCASYNCNET */
module smie_optable_chk
  import smie_pkg::*;
  import smie_list_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_n,
    input logic          [  NUM_OPS-1:0]               entry_valid_q,
    input logic          [  NUM_OPS-1:0]               entry_hazard_wait_q,
    input logic          [  NUM_OPS-1:0]               entry_id_wait_q,
    input logic          [  NUM_OPS-1:0]               entry_id_append_q,
    input logic          [  NUM_OPS-1:0]               entry_pending_q,
    input logic          [  NUM_OPS-1:0]               entry_pending_set,
    input logic          [  NUM_OPS-1:0]               entry_queued_q,
    input logic          [  NUM_OPS-1:0]               entry_granted_q,
    input logic          [  NUM_OPS-1:0]               entry_line_tail_q,
    input logic          [  NUM_OPS-1:0]               entry_id_tail_q,
    input smie_list_t                                  entry_list_q                [NUM_OPS],
    input logic          [          1:0]               alloc_valid_q,
    input logic          [          1:0][    OP_W-1:0] alloc_op_q,
    input logic          [          1:0]               merge_valid_m0_q,
    input logic          [          1:0][    OP_W-1:0] merge_op_m0_q,
    input logic          [          1:0]               merge_valid_m1_q,
    input logic          [          1:0][    OP_W-1:0] merge_op_m1_q,
    input smie_op_kind_e [          1:0]               merge_kind_m1_q,
    input logic          [          1:0][  LINE_W-1:0] merge_line_m1_q,
    input logic          [          1:0][   SRC_W-1:0] merge_src_m1_q,
    input logic          [          1:0]               merge_hazard_wait_m1,
    input logic          [          1:0][    OP_W-1:0] merge_hazard_pred_m1_q,
    input smie_op_kind_e [  NUM_OPS-1:0]               entry_kind_q,
    input logic                                        pick_valid_g0,
    input logic          [     OP_W-1:0]               pick_op_g0,
    input smie_list_t                                  arb_optable_pick_list,
    input logic                                        wake_valid_w1_q,
    input logic          [     OP_W-1:0]               wake_op_w1_q,
    input logic                                        wake_valid_w2_q,
    input logic          [     OP_W-1:0]               wake_op_w2_q,
    input smie_list_t                                  wake_list_w2_q,
    input logic                                        wake_fast_valid_w0,
    input logic          [     OP_W-1:0]               wake_fast_op_w0,
    input logic                                        grant_valid_g1_q,
    input logic          [     OP_W-1:0]               grant_op_g1_q,
    input logic          [          2:0]               optable_arb_append_valid,
    input smie_list_t    [          2:0]               optable_arb_append_list,
    input logic          [          3:0]               cpl_valid_c1_q,
    input logic          [          3:0][    OP_W-1:0] cpl_op_c1_q,
    input logic          [ NUM_SRCS-1:0]               src_optable_req_valid,
    input smie_req_t     [ NUM_SRCS-1:0]               src_optable_req,
    input logic          [ NUM_SRCS-1:0]               optable_src_req_ready,
    input logic          [ NUM_SRCS-1:0]               src_optable_next_valid,
    input logic          [ NUM_SRCS-1:0][  TIME_W-1:0] src_optable_next_time,
    input logic          [   TIME_W-1:0]               optable_ingress_time,
    input logic                                        optable_tweak_grant_valid,
    input smie_ctx_t                                   optable_tweak_grant,
    input logic                                        optable_refuse_valid,
    input smie_ctx_t                                   optable_refuse,
    input logic          [NUM_SLOTS-1:0][DOMAIN_W-1:0] keystore_optable_slot_domain,
    input logic          [NUM_SLOTS-1:0][   GEN_W-1:0] keystore_optable_slot_gen,
    input logic          [  NUM_OPS-1:0]               entry_refuse_q,
    input logic          [   SLOT_W-1:0]               entry_slot_q                [NUM_OPS],
    input logic          [    TRK_W-1:0]               entry_trk_q                 [NUM_OPS],
    input logic          [NUM_SLOTS-1:0][DOMAIN_W-1:0] wback_job_q
);

  logic [NUM_OPS-1:0] parked;
  logic [NUM_OPS-1:0] waking;
  logic [NUM_OPS-1:0] state_bad;
  logic [LIST_COUNT_W-1:0] list_length_q[NUM_LISTS];
  logic [LIST_INDEX_W-1:0] append_index[3];
  logic [LIST_INDEX_W-1:0] pick_index;
  logic [LIST_COUNT_W-1:0] list_total;
  logic [LIST_COUNT_W-1:0] queued_total;

  // every entry is in exactly one state, a free one in none
  always_comb begin
    parked = entry_hazard_wait_q | entry_id_wait_q;
    waking = '0;
    waking[wake_op_w1_q] = wake_valid_w1_q;
    if (wake_valid_w2_q) begin
      waking[wake_op_w2_q] = 1'b1;
    end
    for (int i = 0; i < NUM_OPS; i++) begin
      logic [4:0] states;
      states = {parked[i], entry_pending_q[i], waking[i], entry_queued_q[i], entry_granted_q[i]};
      state_bad[i] = entry_valid_q[i] ? !$onehot(states) : (states != '0);
    end
  end

  a_one_state :
  assert property (@(posedge clk) disable iff (!rst_n) state_bad == '0);

  a_w1_w2_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
    wake_valid_w1_q && wake_valid_w2_q |-> wake_op_w1_q != wake_op_w2_q);

  // a wake lands on a parked entry and is not lost or repeated
  a_pending_parked :
  assert property (@(posedge clk) disable iff (!rst_n)
    (entry_pending_set & (entry_pending_q | waking | entry_queued_q | entry_granted_q)) == '0);

  a_fast_parked :
  assert property (@(posedge clk) disable iff (!rst_n)
    wake_fast_valid_w0 |-> entry_valid_q[wake_fast_op_w0] && entry_id_wait_q[wake_fast_op_w0] &&
        entry_id_append_q[wake_fast_op_w0] && !entry_pending_set[wake_fast_op_w0]);

  a_append_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    wake_valid_w2_q |-> wake_list_w2_q == entry_list_q[wake_op_w2_q]);

  // list lengths follow the appends and the pops, and sum to the queued entries
  for (genvar k = 0; k < 3; k++) begin : g_append_index
    assign append_index[k] = list_index(optable_arb_append_list[k]);
  end
  assign pick_index = list_index(arb_optable_pick_list);

  // four updates per cycle, applied in turn to one copy of the touched lengths
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_length_q <= '{default: '0};
      list_total    <= '0;
    end else begin
      logic [LIST_COUNT_W-1:0] length[4];
      logic [LIST_INDEX_W-1:0] index [4];
      logic                    up    [4];
      logic                    down  [4];
      for (int e = 0; e < 3; e++) begin
        index[e] = append_index[e];
        up[e]    = optable_arb_append_valid[e];
        down[e]  = 1'b0;
      end
      index[3] = pick_index;
      up[3]    = 1'b0;
      down[3]  = pick_valid_g0;
      for (int e = 0; e < 4; e++) begin
        length[e] = list_length_q[index[e]];
        for (int f = 0; f < e; f++) begin
          if (index[f] == index[e]) begin
            length[e] = length[f];
          end
        end
        length[e] = length[e] + LIST_COUNT_W'(up[e]) - LIST_COUNT_W'(down[e]);
      end
      for (int e = 0; e < 4; e++) begin
        if (up[e] || down[e]) begin
          list_length_q[index[e]] <= length[e];
        end
      end
      list_total <= list_total + LIST_COUNT_W'(up[0]) + LIST_COUNT_W'(up[1]) +
          LIST_COUNT_W'(up[2]) - LIST_COUNT_W'(down[3]);
    end
  end

  always_comb begin
    queued_total = '0;
    for (int i = 0; i < NUM_OPS; i++) begin
      queued_total = queued_total + LIST_COUNT_W'(entry_queued_q[i]);
    end
  end

  a_list_lengths :
  assert property (@(posedge clk) disable iff (!rst_n) list_total == queued_total);

  // picks only of queued entries of the picked list
  a_pick_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_valid_g0 |-> entry_valid_q[pick_op_g0] && entry_queued_q[pick_op_g0] &&
        (entry_list_q[pick_op_g0] == arb_optable_pick_list) && (list_length_q[pick_index] != '0));

  a_pick_not_g1 :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_valid_g0 && grant_valid_g1_q |-> pick_op_g0 != grant_op_g1_q);

  // Each append numbers its entry within the list, lane W ahead of the merge lanes, and a pick
  // must return the number after the last one picked from that list.
  logic [LIST_COUNT_W-1:0]           list_appended_q[NUM_LISTS];
  logic [LIST_COUNT_W-1:0]           list_picked_q  [NUM_LISTS];
  logic [LIST_COUNT_W-1:0]           entry_serial_q [  NUM_OPS];
  logic [LIST_COUNT_W-1:0]           append_serial  [        3];
  logic [             2:0][OP_W-1:0] append_op;

  assign append_op = {merge_op_m1_q[1], merge_op_m1_q[0], wake_op_w2_q};

  always_comb begin
    append_serial[0] = list_appended_q[append_index[0]] + 1'b1;
    for (int k = 1; k < 3; k++) begin
      append_serial[k] = list_appended_q[append_index[k]] + 1'b1 +
          LIST_COUNT_W'(optable_arb_append_valid[0] && (append_index[0] == append_index[k]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_appended_q <= '{default: '0};
      list_picked_q   <= '{default: '0};
    end else begin
      if (pick_valid_g0) begin
        list_picked_q[pick_index] <= list_picked_q[pick_index] + 1'b1;
      end
      for (int k = 0; k < 3; k++) begin
        if (optable_arb_append_valid[k]) begin
          list_appended_q[append_index[k]] <= append_serial[k];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < 3; k++) begin
      if (optable_arb_append_valid[k]) begin
        entry_serial_q[append_op[k]] <= append_serial[k];
      end
    end
  end

  a_pick_in_list_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_valid_g0 |-> entry_serial_q[pick_op_g0] == list_picked_q[pick_index] + 1'b1);

  // an appended entry is in no list and not in g1, and the lanes append different entries
  for (genvar k = 0; k < 3; k++) begin : g_lane
    a_append_not_queued :
    assert property (@(posedge clk) disable iff (!rst_n)
      optable_arb_append_valid[k] |-> !entry_queued_q[append_op[k]] &&
          !(grant_valid_g1_q && (grant_op_g1_q == append_op[k])));

    for (genvar j = k + 1; j < 3; j++) begin : g_pair
      a_lanes_differ :
      assert property (@(posedge clk) disable iff (!rst_n)
        optable_arb_append_valid[k] && optable_arb_append_valid[j] |->
            append_op[k] != append_op[j]);
    end
  end

  // the merge lanes never append to one list
  a_merge_lists_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
    optable_arb_append_valid[1] && optable_arb_append_valid[2] |->
        append_index[1] != append_index[2]);

  // w0 takes a pending entry or the same-list successor, and a pending entry stays pending
  // until it is taken, within NUM_OPS round-robin takes
  logic [NUM_OPS-1:0]         pending_prev_q;
  logic                       fast_prev_q;
  logic [   OP_W-1:0]         fast_op_prev_q;
  logic [NUM_OPS-1:0][OP_W:0] wake_passed_q;
  logic                       wake_round_robin;
  logic [NUM_OPS-1:0]         wake_w1_vec;
  logic                       wake_over;

  assign wake_round_robin = !wake_fast_valid_w0 && (entry_pending_q != '0);

  always_comb begin
    wake_w1_vec = '0;
    wake_w1_vec[wake_op_w1_q] = wake_valid_w1_q;
    wake_over = 1'b0;
    for (int i = 0; i < NUM_OPS; i++) begin
      wake_over |= wake_passed_q[i] > (OP_W + 1)'(NUM_OPS);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_prev_q <= '0;
      fast_prev_q    <= 1'b0;
      fast_op_prev_q <= '0;
      wake_passed_q  <= '0;
    end else begin
      pending_prev_q <= entry_pending_q;
      fast_prev_q    <= wake_fast_valid_w0;
      fast_op_prev_q <= wake_fast_op_w0;
      for (int i = 0; i < NUM_OPS; i++) begin
        if (!entry_pending_q[i]) begin
          wake_passed_q[i] <= '0;
        end else if (wake_round_robin) begin
          wake_passed_q[i] <= wake_passed_q[i] + 1'b1;
        end
      end
    end
  end

  a_take_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    wake_valid_w1_q |-> fast_prev_q ? (wake_op_w1_q == fast_op_prev_q) :
        pending_prev_q[wake_op_w1_q]);

  a_pending_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pending_prev_q & ~entry_pending_q & ~(fast_prev_q ? '0 : wake_w1_vec)) == '0);

  a_wake_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !wake_over);

  // allocation only of free entries, two distinct ones
  for (genvar k = 0; k < 2; k++) begin : g_alloc
    a_alloc_free :
    assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid_q[k] |-> !entry_valid_q[alloc_op_q[k]]);

    a_merge_free :
    assert property (@(posedge clk) disable iff (!rst_n)
      merge_valid_m1_q[k] |-> !entry_valid_q[merge_op_m1_q[k]]);
  end

  a_alloc_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_valid_q == 2'b11 |-> alloc_op_q[0] != alloc_op_q[1]);

  // lane 1 runs only beside lane 0, on another entry, source and line
  a_m0_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
    merge_valid_m0_q[1] |-> merge_valid_m0_q[0] && (merge_op_m0_q[0] != merge_op_m0_q[1]));

  a_m1_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
    merge_valid_m1_q[1] |-> merge_valid_m1_q[0] && (merge_op_m1_q[0] != merge_op_m1_q[1]) &&
        (merge_src_m1_q[0] != merge_src_m1_q[1]) && (merge_line_m1_q[0] != merge_line_m1_q[1]));

  // at most two arrivals per cycle, in arrival order with the next arrival of each source
  logic [NUM_SRCS-1:0] take_vec;
  logic                take_order_bad;
  logic                take_line_same;
  logic [  TIME_W-1:0] time_last;

  assign take_vec  = src_optable_req_valid & optable_src_req_ready;
  assign time_last = optable_ingress_time - 1'b1;

  function automatic logic arrival_before(logic [TIME_W-1:0] a, int a_src, logic [TIME_W-1:0] b,
                                          int b_src);
    logic [TIME_W-1:0] diff;
    diff = a - b;
    return diff[TIME_W-1] || ((a == b) && (a_src < b_src));
  endfunction

  always_comb begin
    take_order_bad = 1'b0;
    take_line_same = 1'b0;
    for (int s = 0; s < NUM_SRCS; s++) begin
      for (int t = 0; t < NUM_SRCS; t++) begin
        if (take_vec[t] && (s != t)) begin
          // a waiting head is never older than a taken one
          take_order_bad |= src_optable_req_valid[s] && !take_vec[s] && arrival_before(
              src_optable_req[s].arrival, s, src_optable_req[t].arrival, t
          );
          // nor is the next arrival of a source older than a taken head of another
          take_order_bad |= take_vec[s] && src_optable_next_valid[s] && arrival_before(
              src_optable_next_time[s], s, src_optable_req[t].arrival, t
          );
          take_line_same |= take_vec[s] && (src_optable_req[s].line == src_optable_req[t].line);
        end
      end
    end
  end

  a_merge_two :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(take_vec) <= 2);

  a_merge_order :
  assert property (@(posedge clk) disable iff (!rst_n) !take_order_bad);

  a_merge_lines_differ :
  assert property (@(posedge clk) disable iff (!rst_n) !take_line_same);

  // a maintenance head stamped in the previous cycle merges only on lane 0
  logic maint_fresh_second;

  always_comb begin
    maint_fresh_second = 1'b0;
    for (int t = 0; t < NUM_SRCS; t++) begin
      maint_fresh_second |= take_vec[SRC_MAINT] && take_vec[t] && (t != SRC_MAINT) &&
          (src_optable_req[SRC_MAINT].arrival == time_last) && arrival_before(
          src_optable_req[t].arrival, t, src_optable_req[SRC_MAINT].arrival, SRC_MAINT);
    end
  end

  a_merge_maint_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) !maint_fresh_second);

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

  // tails are live
  a_tail_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((entry_line_tail_q | entry_id_tail_q) & ~entry_valid_q) == '0);

  // Record of every merged operation by entry, in merge order. An operation is live from the
  // cycle its arrival is taken to its completion in c1 and answered from its grant or refusal.
  localparam int unsigned ORDER_W = 32;
  localparam int unsigned ID_KEY_W = SRC_W + 1 + ID_W;

  logic                                        take_valid;
  logic          [          1:0]               take_lane;
  smie_req_t     [          1:0]               take_req;
  logic          [          1:0][    OP_W-1:0] take_op;
  logic                                        answer_valid;
  smie_ctx_t                                   answer;
  logic          [  NUM_OPS-1:0]               op_live_q;
  logic          [  NUM_OPS-1:0]               op_answered_q;
  logic          [  ORDER_W-1:0]               op_order_q       [NUM_OPS];
  logic          [   LINE_W-1:0]               op_line_q        [NUM_OPS];
  logic          [ ID_KEY_W-1:0]               op_key_q         [NUM_OPS];
  logic          [  NUM_OPS-1:0]               op_keyed_q;
  logic          [    SRC_W-1:0]               op_src_q         [NUM_OPS];
  logic          [    TRK_W-1:0]               op_trk_q         [NUM_OPS];
  logic          [   SLOT_W-1:0]               op_slot_q        [NUM_OPS];
  smie_op_kind_e                               op_kind_q        [NUM_OPS];
  logic          [  ORDER_W-1:0]               merge_order_q;
  logic          [NUM_SLOTS-1:0][DOMAIN_W-1:0] slot_domain_q;
  logic          [NUM_SLOTS-1:0][   GEN_W-1:0] slot_gen_q;
  logic          [  NUM_OPS-1:0]               cpl_done_c1;
  logic                                        answer_fields_ok;
  logic                                        line_older_live;
  logic                                        id_older_open;

  // lane 0 takes the older arrival, on register 0 when it holds an entry
  always_comb begin
    int first;
    int second;
    first  = -1;
    second = -1;
    for (int s = 0; s < NUM_SRCS; s++) begin
      if (take_vec[s]) begin
        if (first < 0) begin
          first = s;
        end else if (arrival_before(
                src_optable_req[s].arrival, s, src_optable_req[first].arrival, first
            )) begin
          second = first;
          first  = s;
        end else begin
          second = s;
        end
      end
    end
    take_lane = {second >= 0, first >= 0};
    take_req  = '0;
    if (first >= 0) begin
      take_req[0] = src_optable_req[first];
    end
    if (second >= 0) begin
      take_req[1] = src_optable_req[second];
    end
    take_op[0]  = alloc_valid_q[0] ? alloc_op_q[0] : alloc_op_q[1];
    take_op[1]  = alloc_op_q[1];
    cpl_done_c1 = '0;
    for (int k = 0; k < 4; k++) begin
      if (cpl_valid_c1_q[k]) begin
        cpl_done_c1[cpl_op_c1_q[k]] = 1'b1;
      end
    end
  end

  assign take_valid   = |(src_optable_req_valid & optable_src_req_ready);
  assign answer_valid = optable_tweak_grant_valid || optable_refuse_valid;
  assign answer       = optable_tweak_grant_valid ? optable_tweak_grant : optable_refuse;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_live_q     <= '0;
      op_answered_q <= '0;
      merge_order_q <= '0;
    end else begin
      op_live_q <= op_live_q & ~cpl_done_c1;
      if (answer_valid) begin
        op_answered_q[answer.op] <= 1'b1;
      end
      for (int l = 0; l < 2; l++) begin
        if (take_lane[l]) begin
          op_live_q[take_op[l]]     <= 1'b1;
          op_answered_q[take_op[l]] <= 1'b0;
        end
      end
      merge_order_q <= merge_order_q + ORDER_W'(take_lane[0]) + ORDER_W'(take_lane[1]);
    end
  end

  always_ff @(posedge clk) begin
    slot_domain_q <= keystore_optable_slot_domain;
    slot_gen_q    <= keystore_optable_slot_gen;
    for (int l = 0; l < 2; l++) begin
      if (take_lane[l]) begin
        op_order_q[take_op[l]] <= merge_order_q + ORDER_W'(l);
        op_line_q[take_op[l]] <= take_req[l].line;
        op_key_q[take_op[l]] <= {take_req[l].src, take_req[l].kind == OP_READ, take_req[l].axi_id};
        op_keyed_q[take_op[l]] <= (take_req[l].src != SRC_W'(SRC_MAINT)) &&
            (take_req[l].kind inside {OP_READ, OP_WRITE, OP_PWRITE});
        op_src_q[take_op[l]] <= take_req[l].src;
        op_trk_q[take_op[l]] <= take_req[l].trk;
        op_slot_q[take_op[l]] <= take_req[l].slot;
        op_kind_q[take_op[l]] <= take_req[l].kind;
      end
    end
  end

  // older operations that still hold the answered one back, compared modulo 2^32
  always_comb begin
    line_older_live = 1'b0;
    id_older_open   = 1'b0;
    for (int i = 0; i < NUM_OPS; i++) begin
      logic [ORDER_W-1:0] distance;
      logic               older;
      distance = op_order_q[i] - op_order_q[answer.op];
      older = op_live_q[i] && distance[ORDER_W-1];
      line_older_live |= older && (op_line_q[i] == op_line_q[answer.op]);
      id_older_open |= older && !op_answered_q[i] && op_keyed_q[i] && op_keyed_q[answer.op] &&
          (op_key_q[i] == op_key_q[answer.op]);
    end
  end

  assign answer_fields_ok = (answer.line == op_line_q[answer.op]) &&
      (answer.src == op_src_q[answer.op]) && (answer.trk == op_trk_q[answer.op]) &&
      (answer.slot == op_slot_q[answer.op]) && (answer.kind == op_kind_q[answer.op]) &&
      (answer.domain == slot_domain_q[answer.slot]) && (answer.gen == slot_gen_q[answer.slot]);

  a_answer_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    answer_valid |-> !(optable_tweak_grant_valid && optable_refuse_valid) &&
        op_live_q[answer.op] && !op_answered_q[answer.op] && answer_fields_ok);

  a_take_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!take_lane[0] || !op_live_q[take_op[0]]) && (!take_lane[1] || !op_live_q[take_op[1]]));

  a_take_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_lane[1] |-> (alloc_valid_q == 2'b11) && (take_op[0] != take_op[1]));

  a_line_order :
  assert property (@(posedge clk) disable iff (!rst_n) answer_valid |-> !line_older_live);

  a_id_order :
  assert property (@(posedge clk) disable iff (!rst_n) answer_valid |-> !id_older_open);

  // A queued entry is picked before NUM_OPS picks of its list have passed it, and answered two
  // cycles after its pick, so it is answered within NUM_OPS + 2 cycles of its append while its
  // list is picked in every cycle.
  logic [NUM_OPS-1:0][  OP_W:0] list_passed_q;
  logic                         list_over;
  logic [        1:0]           pick_pipe_valid_q;
  logic [        1:0][OP_W-1:0] pick_pipe_op_q;

  always_comb begin
    list_over = 1'b0;
    for (int i = 0; i < NUM_OPS; i++) begin
      list_over |= list_passed_q[i] >= (OP_W + 1)'(NUM_OPS);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_passed_q     <= '0;
      pick_pipe_valid_q <= '0;
      pick_pipe_op_q    <= '0;
    end else begin
      for (int i = 0; i < NUM_OPS; i++) begin
        if (!entry_queued_q[i]) begin
          list_passed_q[i] <= '0;
        end else if (pick_valid_g0 && (pick_op_g0 != OP_W'(i)) &&
                     (entry_list_q[i] == arb_optable_pick_list)) begin
          list_passed_q[i] <= list_passed_q[i] + 1'b1;
        end
      end
      pick_pipe_valid_q <= {pick_pipe_valid_q[0], pick_valid_g0};
      pick_pipe_op_q    <= {pick_pipe_op_q[0], pick_op_g0};
    end
  end

  a_list_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !list_over);

  a_answer_after_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
    answer_valid == pick_pipe_valid_q[1] &&
        (!answer_valid || (answer.op == pick_pipe_op_q[1])));

  // An entry freed in c1 is found by the free search in the next cycle and offered to the
  // arrivals in the cycle after, so a full table takes a waiting arrival two cycles after c1.
  logic [1:0] full_freed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_freed_q <= '0;
    end else begin
      full_freed_q <= {full_freed_q[0], (alloc_valid_q == '0) && (cpl_valid_c1_q != '0)};
    end
  end

  a_full_merge :
  assert property (@(posedge clk) disable iff (!rst_n)
    full_freed_q[1] && (src_optable_req_valid != '0) |-> (alloc_valid_q != '0) && take_valid);

  // at most one ungranted unmarked write-back per slot, of the job recorded for the slot
  logic [NUM_SLOTS-1:0] wback_seen;
  logic                 wback_many;
  logic [  NUM_OPS-1:0] wback_job_bad;

  always_comb begin
    wback_seen = '0;
    wback_many = 1'b0;
    for (int i = 0; i < NUM_OPS; i++) begin
      logic wback;
      wback = entry_valid_q[i] && !entry_refuse_q[i] && !entry_granted_q[i] &&
          (entry_kind_q[i] == OP_WBACK);
      wback_many |= wback && wback_seen[entry_slot_q[i]];
      wback_seen[entry_slot_q[i]] |= wback;
      wback_job_bad[i] = wback && (wback_job_q[entry_slot_q[i]] != entry_trk_q[i][DOMAIN_W-1:0]);
    end
  end

  a_wback_one_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !wback_many && (wback_job_bad == '0));

  // arrivals that wait behind an operation of their line
  smie_op_kind_e wait_kind;
  smie_op_kind_e wait_pred_kind;
  logic          wait_m1;

  assign wait_kind      = merge_kind_m1_q[0];
  assign wait_pred_kind = entry_kind_q[merge_hazard_pred_m1_q[0]];
  assign wait_m1        = merge_valid_m1_q[0] && merge_hazard_wait_m1[0];

  cov_two_merges :
  cover property (@(posedge clk) disable iff (!rst_n) merge_valid_m1_q == 2'b11);
  cov_three_appends :
  cover property (@(posedge clk) disable iff (!rst_n) optable_arb_append_valid == 3'b111);

  cov_read_behind_write :
  cover property (@(posedge clk) disable iff (!rst_n)
    wait_m1 && wait_kind == OP_READ && wait_pred_kind inside {OP_WRITE, OP_PWRITE});
  cov_init_behind_write :
  cover property (@(posedge clk) disable iff (!rst_n)
    wait_m1 && wait_kind == OP_INIT && wait_pred_kind inside {OP_WRITE, OP_PWRITE});
  cov_write_behind_init :
  cover property (@(posedge clk) disable iff (!rst_n)
    wait_m1 && wait_kind inside {OP_WRITE, OP_PWRITE} && wait_pred_kind == OP_INIT);
  cov_scrub_behind_write :
  cover property (@(posedge clk) disable iff (!rst_n)
    wait_m1 && wait_kind == OP_SCRUB && wait_pred_kind inside {OP_WRITE, OP_PWRITE});

endmodule
/* verilator lint_on SYNCASYNCNET */
