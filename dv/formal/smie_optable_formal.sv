// The whole op table at the sizes set by the defines of its sby file, from free inputs. The
// harness keeps its own record of every merged operation (fields, merge order, list, place in the
// list, answer) and checks each grant and refusal against it. The invariants at the end tie the
// state of the op table to that record and make the proof inductive. smie_optable_chk states the
// same properties at full size.
module smie_optable_formal
  import smie_pkg::*;
  import smie_list_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    input logic       [ NUM_SRCS-1:0]               src_valid,
    input smie_req_t  [ NUM_SRCS-1:0]               src_req,
    input logic       [ NUM_SRCS-1:0]               src_next_valid,
    input logic       [ NUM_SRCS-1:0][  TIME_W-1:0] src_next_time,
    input logic       [NUM_SLOTS-1:0]               slot_closing,
    input logic       [NUM_SLOTS-1:0][DOMAIN_W-1:0] slot_domain,
    input logic       [NUM_SLOTS-1:0][   GEN_W-1:0] slot_gen,
    input logic                                     pick_valid,
    input smie_list_t                               pick_list,
    input logic                                     pick_refuse,
    input logic       [          2:0]               cpl_valid,
    input logic       [          2:0][    OP_W-1:0] cpl_op,
    input logic       [   SLOT_W-1:0]               query_slot,
    input logic                                     follow
);

  localparam int unsigned ID_KEY_W = SRC_W + 1 + ID_W;
  localparam int unsigned PLACE_W = OP_W + 1;
  localparam int unsigned WAIT_W = OP_W + 2;

  // last cycle of the followed operation's wait, see below
  localparam int unsigned LIST_BOUND = NUM_OPS + 1;

  logic                       reset_q = 1'b1;
  logic       [ NUM_SRCS-1:0] src_ready;
  logic                       grant_valid;
  smie_ctx_t                  grant;
  logic                       refuse_valid;
  smie_ctx_t                  refuse;
  logic       [          2:0] append_valid;
  smie_list_t [          2:0] append_list;
  logic       [NUM_DOMAINS-1:0] job_stale;
  logic       [NUM_SLOTS-1:0] maint_pending;
  logic                       slot_live;
  logic       [   TIME_W-1:0] ingress_time;

  // The stale levels only pick the refusal of a write-back and the pending maintenance slots only
  // feed the release query, so both are tied off and kept out of the proof.
  assign job_stale = '0;
  assign maint_pending = '0;

  smie_optable u_dut (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .optable_ingress_time         (ingress_time),
      .src_optable_req_valid        (src_valid),
      .src_optable_req              (src_req),
      .optable_src_req_ready        (src_ready),
      .src_optable_next_valid       (src_next_valid),
      .src_optable_next_time        (src_next_time),
      .keystore_optable_slot_closing(slot_closing),
      .keystore_optable_slot_domain (slot_domain),
      .keystore_optable_slot_gen    (slot_gen),
      .search_optable_job_stale     (job_stale),
      .optable_arb_wback_stale      (),
      .optable_arb_append_valid     (append_valid),
      .optable_arb_append_list      (append_list),
      .arb_optable_pick_valid       (pick_valid),
      .arb_optable_pick_list        (pick_list),
      .arb_optable_pick_refuse      (pick_refuse),
      .optable_tweak_grant_valid    (grant_valid),
      .optable_tweak_grant          (grant),
      .optable_refuse_valid         (refuse_valid),
      .optable_refuse               (refuse),
      .dnport_optable_cpl_rd_valid  (cpl_valid[0]),
      .dnport_optable_cpl_rd_op     (cpl_op[0]),
      .dnport_optable_cpl_wr_valid  (cpl_valid[1]),
      .dnport_optable_cpl_wr_op     (cpl_op[1]),
      .wpath_optable_cpl_valid      (cpl_valid[2]),
      .wpath_optable_cpl_op         (cpl_op[2]),
      .maint_optable_slot_pending   (maint_pending),
      .keystore_optable_query_slot  (query_slot),
      .optable_keystore_slot_live   (slot_live)
  );

  always_ff @(posedge clk) begin
    reset_q <= 1'b0;
  end

  // Arrivals taken in this cycle on lanes 0 and 1, into the entries held for them. Lane 0 takes
  // the older arrival and merges ahead of lane 1.
  logic      [          1:0]               take_valid;
  smie_req_t [          1:0]               take_req;
  logic      [          1:0][    OP_W-1:0] take_op;
  logic      [          1:0][ID_KEY_W-1:0] take_key;
  logic      [          1:0]               take_keyed;

  assign take_valid = {u_dut.u_merge.second_take, u_dut.u_merge.first_take};
  assign take_req   = {u_dut.u_merge.second_req, u_dut.u_merge.first_req};
  assign take_op[0] = u_dut.alloc_valid_q[0] ? u_dut.alloc_op_q[0] : u_dut.alloc_op_q[1];
  assign take_op[1] = u_dut.alloc_op_q[1];

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      take_keyed[l] = (take_req[l].src != SRC_W'(SRC_MAINT)) &&
          (take_req[l].kind inside {OP_READ, OP_WRITE, OP_PWRITE});
      take_key[l] = {take_req[l].src, take_req[l].kind == OP_READ, take_req[l].axi_id};
    end
  end

  // grant or refusal at the outputs
  logic      answer_valid;
  smie_ctx_t answer;

  assign answer_valid = grant_valid || refuse_valid;
  assign answer       = grant_valid ? grant : refuse;

  // appends and picks by entry
  logic            pick_valid_g0;
  logic [OP_W-1:0] pick_op_g0;
  logic [OP_W-1:0] wake_op_w2;
  logic [1:0][OP_W-1:0] merge_op_m1;
  logic [1:0][OP_W-1:0] merge_op_m0;
  logic [2:0][OP_W-1:0] append_op;

  assign pick_valid_g0 = pick_valid;
  assign pick_op_g0    = u_dut.pick_op_g0;
  assign wake_op_w2    = u_dut.wake_op_w2_q;
  assign merge_op_m1   = u_dut.merge_op_m1_q;
  assign merge_op_m0   = u_dut.merge_op_m0_q;
  assign append_op     = {merge_op_m1[1], merge_op_m1[0], wake_op_w2};

  // record of every operation by entry, live from its take to its completion (a refusal completes
  // at its output)
  logic          [  NUM_OPS-1:0]               live_q;
  logic          [  NUM_OPS-1:0]               answered_q;
  logic          [  NUM_OPS-1:0]               granted_q;
  logic          [  NUM_OPS-1:0][ NUM_OPS-1:0] older_q;
  logic          [  NUM_OPS-1:0][  LINE_W-1:0] line_q;
  logic          [  NUM_OPS-1:0][ID_KEY_W-1:0] key_q;
  logic          [  NUM_OPS-1:0]               keyed_q;
  logic          [  NUM_OPS-1:0][   SRC_W-1:0] src_q;
  logic          [  NUM_OPS-1:0][   TRK_W-1:0] trk_q;
  logic          [  NUM_OPS-1:0][  SLOT_W-1:0] slot_q;
  smie_op_kind_e [  NUM_OPS-1:0]               kind_q;
  smie_list_t    [  NUM_OPS-1:0]               list_q;
  logic          [NUM_SLOTS-1:0][DOMAIN_W-1:0] domain_q;
  logic          [NUM_SLOTS-1:0][   GEN_W-1:0] gen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q     <= '0;
      answered_q <= '0;
      granted_q  <= '0;
      older_q    <= '0;
    end else begin
      for (int i = 0; i < NUM_OPS; i++) begin
        if (answer_valid && (answer.op == OP_W'(i))) begin
          answered_q[i] <= 1'b1;
          granted_q[i]  <= grant_valid;
          if (refuse_valid) begin
            live_q[i] <= 1'b0;
          end
        end
        for (int k = 0; k < 3; k++) begin
          if (cpl_valid[k] && (cpl_op[k] == OP_W'(i))) begin
            live_q[i]    <= 1'b0;
            granted_q[i] <= 1'b0;
          end
        end
        for (int l = 0; l < 2; l++) begin
          if (take_valid[l] && (take_op[l] == OP_W'(i))) begin
            live_q[i]     <= 1'b1;
            answered_q[i] <= 1'b0;
            granted_q[i]  <= 1'b0;
            for (int k = 0; k < NUM_OPS; k++) begin
              older_q[k][i] <= live_q[k] || ((l == 1) && (take_op[0] == OP_W'(k)));
              older_q[i][k] <= (l == 0) && take_valid[1] && (take_op[1] == OP_W'(k));
            end
          end
        end
      end
    end
  end

  // the list follows from the closing bit of the slot in m0
  always_ff @(posedge clk) begin
    domain_q <= slot_domain;
    gen_q    <= slot_gen;
    for (int i = 0; i < NUM_OPS; i++) begin
      for (int l = 0; l < 2; l++) begin
        if (take_valid[l] && (take_op[l] == OP_W'(i))) begin
          line_q[i]  <= take_req[l].line;
          key_q[i]   <= take_key[l];
          keyed_q[i] <= take_keyed[l];
          src_q[i]   <= take_req[l].src;
          trk_q[i]   <= take_req[l].trk;
          slot_q[i]  <= take_req[l].slot;
          kind_q[i]  <= take_req[l].kind;
        end
        if (u_dut.merge_valid_m0_q[l] && (merge_op_m0[l] == OP_W'(i))) begin
          list_q[i] <= slot_closing[slot_q[i]] ? refuse_list(src_q[i]) : '{
              refuse: 1'b0,
              class_index: op_class(kind_q[i]),
              src: src_q[i],
              slot: slot_q[i]
          };
        end
      end
    end
  end

  // queued entries with their place in their list, and the count of every list as the arbiter
  // keeps it
  logic [     NUM_OPS-1:0]              queued_q;
  logic [     NUM_OPS-1:0][PLACE_W-1:0] place_q;
  logic [     PLACE_W-1:0]              list_count_q     [NUM_LISTS];
  logic [     PLACE_W-1:0]              list_length      [NUM_LISTS];
  logic [     PLACE_W-1:0]              length_after_pick[NUM_LISTS];
  logic [LIST_INDEX_W-1:0]              pick_index;
  logic [LIST_INDEX_W-1:0]              entry_index      [  NUM_OPS];

  assign pick_index = list_index(pick_list);

  always_comb begin
    for (int i = 0; i < NUM_OPS; i++) begin
      entry_index[i] = list_index(list_q[i]);
    end
    for (int l = 0; l < NUM_LISTS; l++) begin
      list_length[l] = '0;
      for (int i = 0; i < NUM_OPS; i++) begin
        list_length[l] += PLACE_W'(queued_q[i] && (entry_index[i] == LIST_INDEX_W'(l)));
      end
      length_after_pick[l] = list_length[l] -
          PLACE_W'(pick_valid && (pick_index == LIST_INDEX_W'(l)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_q     <= '0;
      place_q      <= '0;
      list_count_q <= '{default: '0};
    end else begin
      for (int l = 0; l < NUM_LISTS; l++) begin
        list_count_q[l] <= list_count_q[l] +
            PLACE_W'(append_valid[0] && (list_index(append_list[0]) == LIST_INDEX_W'(l))) +
            PLACE_W'(append_valid[1] && (list_index(append_list[1]) == LIST_INDEX_W'(l))) +
            PLACE_W'(append_valid[2] && (list_index(append_list[2]) == LIST_INDEX_W'(l))) -
            PLACE_W'(pick_valid && (pick_index == LIST_INDEX_W'(l)));
      end
      for (int i = 0; i < NUM_OPS; i++) begin
        if (pick_valid && (pick_op_g0 == OP_W'(i))) begin
          queued_q[i] <= 1'b0;
        end else if (pick_valid && queued_q[i] && (entry_index[i] == pick_index)) begin
          place_q[i] <= place_q[i] - 1'b1;
        end
        if (append_valid[0] && (wake_op_w2 == OP_W'(i))) begin
          queued_q[i] <= 1'b1;
          place_q[i]  <= length_after_pick[list_index(append_list[0])];
        end
        for (int k = 1; k < 3; k++) begin
          if (append_valid[k] && (append_op[k] == OP_W'(i))) begin
            queued_q[i] <= 1'b1;
            place_q[i] <= length_after_pick[list_index(append_list[k])] +
                PLACE_W'(append_valid[0] && (list_index(append_list[0]) ==
                                             list_index(append_list[k])));
          end
        end
      end
    end
  end

  // One operation, chosen when it is taken, is followed from its append to its answer. Its list
  // is picked in every cycle in which the list holds an entry. At most NUM_OPS - 1 entries are
  // ahead of it, so it is picked within NUM_OPS cycles of the append and answered two cycles
  // after the pick.
  logic                    follow_q;
  logic       [  OP_W-1:0] follow_op_q;
  logic                    follow_queued_q;
  smie_list_t              follow_list_q;
  logic       [WAIT_W-1:0] follow_wait_q;
  logic                    follow_append_w;
  logic       [       1:0] follow_append_m;
  logic                    follow_answer;

  assign follow_append_w = append_valid[0] && (wake_op_w2 == follow_op_q);
  assign follow_append_m = {
    append_valid[2] && (merge_op_m1[1] == follow_op_q),
    append_valid[1] && (merge_op_m1[0] == follow_op_q)
  };
  assign follow_answer   = follow_q && answer_valid && (answer.op == follow_op_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      follow_q        <= 1'b0;
      follow_op_q     <= '0;
      follow_queued_q <= 1'b0;
      follow_list_q   <= '0;
      follow_wait_q   <= '0;
    end else begin
      if (take_valid[0] && follow && !follow_q) begin
        follow_q    <= 1'b1;
        follow_op_q <= take_op[0];
      end
      if (follow_q && !follow_queued_q && (follow_append_w || (|follow_append_m))) begin
        follow_queued_q <= 1'b1;
        follow_list_q   <= follow_append_w ? append_list[0] :
            follow_append_m[0] ? append_list[1] : append_list[2];
        follow_wait_q   <= '0;
      end else if (follow_queued_q && (follow_wait_q != '1)) begin
        follow_wait_q <= follow_wait_q + 1'b1;
      end
      if (follow_answer) begin
        follow_q        <= 1'b0;
        follow_queued_q <= 1'b0;
      end
    end
  end

  // a completion in c1 while no entry is held for the next arrival
  logic [1:0] full_freed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_freed_q <= '0;
    end else begin
      full_freed_q <= {full_freed_q[0], (u_dut.alloc_valid_q == '0) && (u_dut.cpl_valid_c1_q != '0)};
    end
  end

  // inputs as the surrounding units deliver them
  always_comb begin
    if (reset_q) begin
      assume (!rst_n);
    end

    // An ingress builds OP_READ, OP_WRITE and OP_PWRITE and smie_maint the other kinds, each with
    // its own source number.
    for (int s = 0; s < NUM_SRCS; s++) begin
      if (src_valid[s]) begin
        assume (src_req[s].src == SRC_W'(s));
        if (s == SRC_MAINT) begin
          assume (src_req[s].kind inside {OP_INIT, OP_SCRUB, OP_RAW, OP_WBACK});
        end else begin
          assume (src_req[s].kind inside {OP_READ, OP_WRITE, OP_PWRITE});
        end
      end
    end

    // a2 picks a list only while its count less the picks in flight is above zero, builds the
    // list from its source, class and slot, and picks the refusal list as a refusal.
    if (pick_valid) begin
      assume (list_count_q[pick_index] != '0);
      if (pick_list.refuse) begin
        assume ((pick_list.src < SRC_W'(NUM_SRCS)) && (pick_list == refuse_list(pick_list.src)));
        assume (pick_refuse);
      end else begin
        assume (pick_list.src < SRC_W'(NUM_SRCS));
        if (pick_list.class_index == CLASS_WBACK) begin
          assume (pick_list.src == SRC_W'(SRC_MAINT));
        end
      end
    end

    // picks keep coming for the followed list, for (d) only
    if (follow_queued_q && (list_count_q[list_index(follow_list_q)] != '0)) begin
      assume (pick_valid && (pick_list == follow_list_q));
    end

    // The downstream port and the write path complete an operation once, after its grant, and
    // a refusal completes inside the op table.
    for (int k = 0; k < 3; k++) begin
      if (cpl_valid[k]) begin
        assume (granted_q[cpl_op[k]]);
        for (int j = k + 1; j < 3; j++) begin
          assume (!(cpl_valid[j] && (cpl_op[j] == cpl_op[k])));
        end
      end
    end
  end

  // properties
  always_comb begin
    if (rst_n && !reset_q) begin
      for (int l = 0; l < 2; l++) begin
        if (take_valid[l]) begin
          assert (!live_q[take_op[l]]);
        end
      end
      if (take_valid[1]) begin
        assert (take_valid[0] && (take_op[0] != take_op[1]));
        assert (take_req[0].line != take_req[1].line);
        assert (take_req[0].src != take_req[1].src);
      end

      // (c) an operation is answered once, with its own fields
      assert (!(grant_valid && refuse_valid));
      if (answer_valid) begin
        assert (live_q[answer.op] && !answered_q[answer.op]);
        assert (answer.line == line_q[answer.op]);
        assert (answer.src == src_q[answer.op]);
        assert (answer.trk == trk_q[answer.op]);
        assert (answer.slot == slot_q[answer.op]);
        assert (answer.kind == kind_q[answer.op]);
        assert (answer.domain == domain_q[answer.slot]);
        assert (answer.gen == gen_q[answer.slot]);
      end

      // (a) an operation is answered once every older operation of its line has completed, and
      // (b) once every older operation of its port, channel and ID has been answered
      if (answer_valid) begin
        for (int i = 0; i < NUM_OPS; i++) begin
          if (live_q[i] && older_q[i][answer.op]) begin
            assert (line_q[i] != line_q[answer.op]);
            if (keyed_q[i] && keyed_q[answer.op] && (key_q[i] == key_q[answer.op])) begin
              assert (answered_q[i]);
            end
          end
        end
      end

      // a full table takes a waiting arrival two cycles after an entry frees in c1
      if (full_freed_q[1]) begin
        assert ((u_dut.alloc_valid_q != '0) && ((src_valid == '0) || take_valid[0]));
      end

      // (d) the followed operation is answered in time
      if (follow_queued_q) begin
        assert (follow_wait_q <= WAIT_W'(LIST_BOUND));
      end
    end
  end

  // design state by entry
  logic [NUM_OPS-1:0] valid;
  logic [NUM_OPS-1:0] parked;
  logic [NUM_OPS-1:0] in_m0;
  logic [NUM_OPS-1:0] in_m1;
  logic [NUM_OPS-1:0] in_w1;
  logic [NUM_OPS-1:0] in_w2;
  logic [NUM_OPS-1:0] in_g1;
  logic [NUM_OPS-1:0] in_out;
  logic [NUM_OPS-1:0] done_c1;
  logic [NUM_OPS-1:0][2:0] rank;

  always_comb begin
    valid = u_dut.entry_valid_q;
    parked = u_dut.entry_hazard_wait_q | u_dut.entry_id_wait_q;
    in_m0 = '0;
    in_m1 = '0;
    in_w1 = '0;
    in_w2 = '0;
    in_g1 = '0;
    in_out = '0;
    done_c1 = '0;
    for (int l = 0; l < 2; l++) begin
      if (u_dut.merge_valid_m0_q[l]) begin
        in_m0[merge_op_m0[l]] = 1'b1;
      end
      if (u_dut.merge_valid_m1_q[l]) begin
        in_m1[merge_op_m1[l]] = 1'b1;
      end
    end
    in_w1[u_dut.wake_op_w1_q] = u_dut.wake_valid_w1_q;
    in_w2[wake_op_w2] = u_dut.wake_valid_w2_q;
    in_g1[u_dut.grant_op_g1_q] = u_dut.grant_valid_g1_q;
    in_out[answer.op] = answer_valid;
    for (int k = 0; k < 3; k++) begin
      if (u_dut.cpl_valid_c1_q[k]) begin
        done_c1[u_dut.cpl_op_c1_q[k]] = 1'b1;
      end
    end
    for (int i = 0; i < NUM_OPS; i++) begin
      if (u_dut.entry_pending_q[i]) begin
        rank[i] = 3'd1;
      end else if (in_w1[i]) begin
        rank[i] = 3'd2;
      end else if (in_w2[i]) begin
        rank[i] = 3'd3;
      end else if (queued_q[i]) begin
        rank[i] = 3'd4;
      end else if (in_g1[i]) begin
        rank[i] = 3'd5;
      end else if (in_out[i]) begin
        rank[i] = 3'd6;
      end else begin
        rank[i] = '0;
      end
    end
  end

  logic [NUM_OPS-1:0] granted;

  assign granted = u_dut.entry_granted_q;

  function automatic logic same_key(int i, int j);
    return keyed_q[i] && keyed_q[j] && (key_q[i] == key_q[j]);
  endfunction

  // an id predecessor that has not yet released its successor
  function automatic logic id_holds(int i, int j);
    if (list_q[i] == list_q[j]) begin
      return !in_w2[i] && !queued_q[i] && !granted[i];
    end
    return !granted[i] || in_g1[i];
  endfunction

  // invariants
  always_comb begin
    if (rst_n && !reset_q) begin
      // merge order and the record
      for (int i = 0; i < NUM_OPS; i++) begin
        assert (granted_q[i] == (live_q[i] && answered_q[i]));
        if (live_q[i]) begin
          if (src_q[i] == SRC_W'(SRC_MAINT)) begin
            assert (kind_q[i] inside {OP_INIT, OP_SCRUB, OP_RAW, OP_WBACK});
          end else begin
            assert (kind_q[i] inside {OP_READ, OP_WRITE, OP_PWRITE});
          end
          assert (keyed_q[i] == ((src_q[i] != SRC_W'(SRC_MAINT)) &&
                                 (kind_q[i] inside {OP_READ, OP_WRITE, OP_PWRITE})));
          assert (key_q[i][ID_KEY_W-1-:SRC_W+1] == {src_q[i], kind_q[i] == OP_READ});
          if (!in_m0[i]) begin
            if (list_q[i].refuse) begin
              assert (list_q[i] == refuse_list(src_q[i]));
            end else begin
              assert (list_q[i].class_index == op_class(kind_q[i]));
              assert (list_q[i].src == src_q[i]);
              assert (list_q[i].slot == slot_q[i]);
            end
          end
        end
        if (live_q[i]) begin
          assert (!older_q[i][i]);
        end
        for (int j = 0; j < NUM_OPS; j++) begin
          if (live_q[i] && live_q[j] && (i != j)) begin
            assert (older_q[i][j] != older_q[j][i]);
            for (int k = 0; k < NUM_OPS; k++) begin
              if (live_q[k] && older_q[i][j] && older_q[j][k]) begin
                assert (older_q[i][k]);
              end
            end
          end
        end
      end

      // merge stages, lane 1 only beside lane 0 and on another entry, line and source
      for (int l = 0; l < 2; l++) begin
        if (u_dut.alloc_valid_q[l]) begin
          assert (!live_q[u_dut.alloc_op_q[l]] && !valid[u_dut.alloc_op_q[l]]);
          assert (!in_m0[u_dut.alloc_op_q[l]] && !in_m1[u_dut.alloc_op_q[l]]);
        end
      end
      if (u_dut.alloc_valid_q == 2'b11) begin
        assert (u_dut.alloc_op_q[0] != u_dut.alloc_op_q[1]);
      end
      if (u_dut.merge_valid_m0_q[1]) begin
        assert (u_dut.merge_valid_m0_q[0] && (merge_op_m0[0] != merge_op_m0[1]));
        assert (line_q[merge_op_m0[0]] != line_q[merge_op_m0[1]]);
        assert (src_q[merge_op_m0[0]] != src_q[merge_op_m0[1]]);
        assert (older_q[merge_op_m0[0]][merge_op_m0[1]]);
      end
      if (u_dut.merge_valid_m1_q[1]) begin
        assert (u_dut.merge_valid_m1_q[0] && (merge_op_m1[0] != merge_op_m1[1]));
        assert (line_q[merge_op_m1[0]] != line_q[merge_op_m1[1]]);
        assert (src_q[merge_op_m1[0]] != src_q[merge_op_m1[1]]);
        assert (older_q[merge_op_m1[0]][merge_op_m1[1]]);
      end
      for (int l = 0; l < 2; l++) begin
        if (u_dut.merge_valid_m0_q[l]) begin
          logic [OP_W-1:0] op;
          op = merge_op_m0[l];
          assert (live_q[op] && !answered_q[op] && !in_m1[op]);
          assert (u_dut.merge_req_m0_q[l].line == line_q[op]);
          assert (u_dut.merge_req_m0_q[l].src == src_q[op]);
          assert (u_dut.merge_req_m0_q[l].trk == trk_q[op]);
          assert (u_dut.merge_req_m0_q[l].slot == slot_q[op]);
          assert (u_dut.merge_req_m0_q[l].kind == kind_q[op]);
          assert (u_dut.merge_id_key_m0[l] == key_q[op]);
          for (int k = 0; k < NUM_OPS; k++) begin
            if (!in_m0[k]) begin
              assert (!(live_q[k] && older_q[op][k]));
            end
          end
        end
        if (u_dut.merge_valid_m1_q[l]) begin
          logic [OP_W-1:0] op;
          op = merge_op_m1[l];
          assert (live_q[op] && !answered_q[op]);
          assert (u_dut.merge_line_m1_q[l] == line_q[op]);
          assert (u_dut.merge_src_m1_q[l] == src_q[op]);
          assert (u_dut.merge_trk_m1_q[l] == trk_q[op]);
          assert (u_dut.merge_slot_m1_q[l] == slot_q[op]);
          assert (u_dut.merge_kind_m1_q[l] == kind_q[op]);
          assert (u_dut.merge_id_key_m1_q[l] == key_q[op]);
          assert (u_dut.merge_id_linked_m1_q[l] == keyed_q[op]);
          assert (u_dut.merge_list_m1_q[l] == list_q[op]);
          assert (u_dut.merge_refuse_m1_q[l] == list_q[op].refuse);
          assert (u_dut.merge_index_m1_q[l] == entry_index[op]);
          for (int k = 0; k < NUM_OPS; k++) begin
            if (!in_m0[k] && !in_m1[k]) begin
              assert (!(live_q[k] && older_q[op][k]));
            end
          end

          // the hazard predecessor is the youngest older operation of the line
          if (u_dut.merge_hazard_pred_valid_m1_q[l]) begin
            assert (valid[u_dut.merge_hazard_pred_m1_q[l]]);
            assert (line_q[u_dut.merge_hazard_pred_m1_q[l]] == line_q[op]);
            assert (older_q[u_dut.merge_hazard_pred_m1_q[l]][op]);
          end
          for (int k = 0; k < NUM_OPS; k++) begin
            if (valid[k] && (line_q[k] == line_q[op]) && older_q[k][op]) begin
              assert (u_dut.merge_hazard_pred_valid_m1_q[l]);
              if (u_dut.merge_hazard_pred_m1_q[l] != OP_W'(k)) begin
                assert (older_q[k][u_dut.merge_hazard_pred_m1_q[l]]);
              end
            end
          end

          // the id predecessor is the youngest older operation of the key, ungranted in m0
          if (u_dut.merge_id_pred_valid_m1_q[l]) begin
            assert (keyed_q[op]);
            assert (valid[u_dut.merge_id_pred_m1_q[l]]);
            assert (same_key(u_dut.merge_id_pred_m1_q[l], op));
            assert (older_q[u_dut.merge_id_pred_m1_q[l]][op]);
          end
          for (int k = 0; k < NUM_OPS; k++) begin
            if (valid[k] && same_key(k, op) && older_q[k][op]) begin
              if (u_dut.merge_id_pred_valid_m1_q[l]) begin
                if (u_dut.merge_id_pred_m1_q[l] != OP_W'(k)) begin
                  assert (older_q[k][u_dut.merge_id_pred_m1_q[l]]);
                end
              end else begin
                assert (u_dut.entry_granted_q[k]);
              end
            end
          end
        end
      end

      // completions and the grant stages
      for (int k = 0; k < 3; k++) begin
        if (u_dut.cpl_valid_c1_q[k]) begin
          assert (!live_q[u_dut.cpl_op_c1_q[k]] && valid[u_dut.cpl_op_c1_q[k]]);
          assert (u_dut.entry_granted_q[u_dut.cpl_op_c1_q[k]]);
          assert (!in_out[u_dut.cpl_op_c1_q[k]] && !in_g1[u_dut.cpl_op_c1_q[k]]);
          for (int j = k + 1; j < 3; j++) begin
            assert (!(u_dut.cpl_valid_c1_q[j] && (u_dut.cpl_op_c1_q[j] == u_dut.cpl_op_c1_q[k])));
          end
        end
      end
      assert (u_dut.cpl_valid_c1_q[3] == refuse_valid);
      if (refuse_valid) begin
        assert (u_dut.cpl_op_c1_q[3] == refuse.op);
      end
      if (u_dut.grant_valid_g1_q) begin
        assert (live_q[u_dut.grant_op_g1_q] && valid[u_dut.grant_op_g1_q]);
        assert (!answered_q[u_dut.grant_op_g1_q] && !in_out[u_dut.grant_op_g1_q]);
        assert (u_dut.grant_index_g1_q == entry_index[u_dut.grant_op_g1_q]);
        if (list_q[u_dut.grant_op_g1_q].refuse) begin
          assert (u_dut.grant_refuse_g1_q);
        end
      end
      if (answer_valid) begin
        assert (valid[answer.op] && u_dut.entry_granted_q[answer.op]);
      end
      if (u_dut.wake_valid_w2_q) begin
        assert (u_dut.wake_list_w2_q == list_q[wake_op_w2]);
        assert (u_dut.wake_index_w2_q == entry_index[wake_op_w2]);
      end

      // entries
      for (int j = 0; j < NUM_OPS; j++) begin
        assert (valid[j] == ((live_q[j] && !in_m0[j] && !in_m1[j]) || done_c1[j]));
        assert (u_dut.entry_queued_q[j] == queued_q[j]);
        if (!valid[j]) begin
          assert (!parked[j] && !u_dut.entry_pending_q[j] && !in_w1[j] && !in_w2[j]);
          assert (!queued_q[j] && !u_dut.entry_granted_q[j] && !in_g1[j]);
          assert (!u_dut.entry_line_tail_q[j] && !u_dut.entry_id_tail_q[j]);
          assert (!u_dut.entry_hazard_succ_valid_q[j] && !u_dut.entry_id_succ_valid_q[j]);
        end else begin
          assert (3'(parked[j]) + 3'(u_dut.entry_pending_q[j]) + 3'(in_w1[j] || in_w2[j]) +
                  3'(queued_q[j]) + 3'(granted[j]) == 3'd1);
          assert (!(in_w1[j] && in_w2[j]));
          assert (u_dut.entry_granted_q[j] == (answered_q[j] || in_g1[j] || in_out[j]));
          assert (!(in_g1[j] && in_out[j]));
          assert (u_dut.entry_line_q[j] == line_q[j]);
          assert (u_dut.entry_src_q[j] == src_q[j]);
          assert (u_dut.entry_trk_q[j] == trk_q[j]);
          assert (u_dut.entry_slot_q[j] == slot_q[j]);
          assert (u_dut.entry_kind_q[j] == kind_q[j]);
          assert (u_dut.entry_id_key_q[j] == key_q[j]);
          assert (u_dut.entry_list_q[j] == list_q[j]);
          assert (u_dut.entry_refuse_q[j] == list_q[j].refuse);
        end
      end

      // links, tails and the order of same-key operations
      for (int j = 0; j < NUM_OPS; j++) begin
        if (valid[j]) begin
          logic hazard_older;
          logic hazard_younger;
          logic key_younger;
          logic id_held;
          hazard_older   = 1'b0;
          hazard_younger = 1'b0;
          key_younger    = 1'b0;
          id_held        = 1'b0;
          for (int i = 0; i < NUM_OPS; i++) begin
            if (valid[i] && (i != j)) begin
              hazard_older |= older_q[i][j] && (line_q[i] == line_q[j]);
              hazard_younger |= older_q[j][i] && (line_q[i] == line_q[j]);
              key_younger |= older_q[j][i] && same_key(i, j);
              id_held |= older_q[i][j] && same_key(i, j) && id_holds(i, j);
            end
          end
          assert (u_dut.entry_hazard_wait_q[j] == hazard_older);
          assert (u_dut.entry_line_tail_q[j] == !hazard_younger);
          assert (u_dut.entry_hazard_succ_valid_q[j] == hazard_younger);
          assert (u_dut.entry_id_wait_q[j] == id_held);
          assert (u_dut.entry_id_tail_q[j] ==
                  (keyed_q[j] && !u_dut.entry_granted_q[j] && !key_younger));

          // successors are the next younger operation of the line or key
          for (int i = 0; i < NUM_OPS; i++) begin
            if (valid[i] && (i != j)) begin
              logic between_line;
              logic between_key;
              between_line = 1'b0;
              between_key  = 1'b0;
              for (int k = 0; k < NUM_OPS; k++) begin
                if (valid[k]) begin
                  between_line |= older_q[j][k] && older_q[k][i] && (line_q[k] == line_q[j]);
                  between_key |= older_q[j][k] && older_q[k][i] && same_key(k, j);
                end
              end
              if (older_q[j][i] && (line_q[i] == line_q[j]) && !between_line) begin
                assert (u_dut.entry_hazard_succ_q[j] == OP_W'(i));
              end
              if (older_q[j][i] && same_key(i, j) && !between_key) begin
                assert (u_dut.entry_id_succ_valid_q[j] == id_holds(j, i));
                if (id_holds(j, i)) begin
                  assert (u_dut.entry_id_succ_q[j] == OP_W'(i));
                  assert (u_dut.entry_id_append_q[i] == (list_q[i] == list_q[j]));
                end
              end
            end
          end
          if (!key_younger) begin
            assert (!u_dut.entry_id_succ_valid_q[j]);
          end

          // answers follow the merge order of a key
          for (int i = 0; i < NUM_OPS; i++) begin
            if (valid[i] && (i != j) && older_q[i][j] && same_key(i, j) && answered_q[j]) begin
              assert (answered_q[i]);
            end
          end

          // an operation that no longer waits is behind every older one of its key
          if (!parked[j] && !answered_q[j]) begin
            for (int i = 0; i < NUM_OPS; i++) begin
              if (valid[i] && (i != j) && older_q[i][j] && same_key(i, j) && !answered_q[i]) begin
                assert ((rank[i] > rank[j]) ||
                        (queued_q[i] && queued_q[j] && (place_q[i] < place_q[j])));
                if (list_q[i] != list_q[j]) begin
                  assert (in_out[i]);
                end
              end
            end
          end
        end
      end

      // lists
      for (int l = 0; l < NUM_LISTS; l++) begin
        logic popped;
        popped = u_dut.grant_valid_g1_q && (u_dut.grant_index_g1_q == LIST_INDEX_W'(l));
        assert (list_count_q[l] == list_length[l]);
        assert (u_dut.u_lists.list_nonempty_q[l] == (popped || (list_length[l] != '0)));
        if (popped) begin
          assert (u_dut.u_lists.list_head_q[l] == u_dut.grant_op_g1_q);
          if (list_length[l] == '0) begin
            assert (u_dut.u_lists.list_tail_q[l] == u_dut.grant_op_g1_q);
          end
        end
      end
      if (u_dut.grant_valid_g1_q) begin
        assert (!queued_q[u_dut.grant_op_g1_q]);
      end
      for (int e = 0; e < NUM_OPS; e++) begin
        if (queued_q[e]) begin
          logic popped;
          popped = u_dut.grant_valid_g1_q && (u_dut.grant_index_g1_q == entry_index[e]);
          assert (place_q[e] < list_length[entry_index[e]]);
          if (place_q[e] == '0) begin
            if (popped) begin
              assert (u_dut.u_lists.entry_next_q[u_dut.grant_op_g1_q] == OP_W'(e));
            end else begin
              assert (u_dut.u_lists.list_head_q[entry_index[e]] == OP_W'(e));
            end
          end
          if (place_q[e] == list_length[entry_index[e]] - 1'b1) begin
            assert (u_dut.u_lists.list_tail_q[entry_index[e]] == OP_W'(e));
          end
          for (int f = 0; f < NUM_OPS; f++) begin
            if (queued_q[f] && (f != e) && (entry_index[f] == entry_index[e])) begin
              assert (place_q[f] != place_q[e]);
              if (place_q[f] == place_q[e] + 1'b1) begin
                assert (u_dut.u_lists.entry_next_q[e] == OP_W'(f));
              end
            end
          end
        end
      end

      // the followed operation
      if (follow_q) begin
        assert (live_q[follow_op_q] && !answered_q[follow_op_q]);
      end
      if (follow_queued_q) begin
        assert (follow_q && (follow_list_q == list_q[follow_op_q]));
        assert (queued_q[follow_op_q] || in_g1[follow_op_q] || in_out[follow_op_q]);
        if (queued_q[follow_op_q]) begin
          assert (follow_wait_q + WAIT_W'(place_q[follow_op_q]) <= WAIT_W'(NUM_OPS - 1));
        end
        if (in_g1[follow_op_q]) begin
          assert (follow_wait_q <= WAIT_W'(NUM_OPS));
        end
      end else if (follow_q) begin
        assert (!queued_q[follow_op_q] && !in_g1[follow_op_q] && !in_out[follow_op_q]);
      end
    end
  end

endmodule
