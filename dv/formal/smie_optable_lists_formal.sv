// Every pick of a ready list returns the oldest entry appended to that list and not yet picked
// (smie_optable_chk a_pick_in_list_order). The harness keeps the place of each queued entry in
// its list, lane W appending ahead of lanes M0 and M1, and a pick must return the entry at place
// 0. The harness drives the lists the way the op table does: an appended entry is in no list and
// not in g1, the three lanes append different entries, M0 and M1 never append to one list, only a
// list with an entry is picked, and g1 is the pick of the cycle before. smie_optable_chk checks
// these as a_append_not_queued, a_lanes_differ, a_merge_lists_differ and a_pick_queued.
module smie_optable_lists_formal #(
    parameter  int unsigned LISTS   = 4,
    parameter  int unsigned ENTRIES = 4,
    localparam int unsigned INDEX_W = $clog2(LISTS),
    localparam int unsigned ENTRY_W = $clog2(ENTRIES)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               wake_valid,
    input logic [ENTRY_W-1:0] wake_op,
    input logic [INDEX_W-1:0] wake_index,
    input logic [1:0]              merge_valid,
    input logic [1:0][ENTRY_W-1:0] merge_op,
    input logic [1:0][INDEX_W-1:0] merge_index,
    input logic               pick_valid,
    input logic [INDEX_W-1:0] pick_index
);

  logic               reset_q = 1'b1;
  logic [ENTRY_W-1:0] pick_op;
  logic               grant_valid_q;
  logic [ENTRY_W-1:0] grant_op_q;
  logic [INDEX_W-1:0] grant_index_q;

  smie_optable_lists #(
      .LISTS  (LISTS),
      .ENTRIES(ENTRIES)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .wake_append_valid_w2 (wake_valid),
      .wake_append_op_w2    (wake_op),
      .wake_append_index_w2 (wake_index),
      .merge_append_valid_m1(merge_valid),
      .merge_append_op_m1   (merge_op),
      .merge_append_index_m1(merge_index),
      .pick_index_g0        (pick_index),
      .pick_op_g0           (pick_op),
      .grant_valid_g1_q     (grant_valid_q),
      .grant_op_g1_q        (grant_op_q),
      .grant_index_g1_q     (grant_index_q)
  );

  // reset in the first cycle, and again whenever the solver likes
  always_ff @(posedge clk) begin
    reset_q <= 1'b0;
  end

  // grant stage g1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_valid_q <= 1'b0;
      grant_op_q    <= '0;
      grant_index_q <= '0;
    end else begin
      grant_valid_q <= pick_valid;
      grant_op_q    <= pick_op;
      grant_index_q <= pick_index;
    end
  end

  // entries in a list with their place in it, and the length of every list
  logic [ENTRIES-1:0]              queued_q;
  logic [ENTRIES-1:0][INDEX_W-1:0] entry_list_q;
  logic [ENTRIES-1:0][ENTRY_W-1:0] entry_place_q;
  logic [  LISTS-1:0][  ENTRY_W:0] list_length;
  logic [  LISTS-1:0][  ENTRY_W:0] length_after_pick;

  always_comb begin
    for (int l = 0; l < LISTS; l++) begin
      list_length[l] = '0;
      for (int e = 0; e < ENTRIES; e++) begin
        list_length[l] += (ENTRY_W + 1)'(queued_q[e] && (entry_list_q[e] == INDEX_W'(l)));
      end
      length_after_pick[l] = list_length[l] - (ENTRY_W + 1)'(pick_valid && (pick_index == INDEX_W'(l)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_q      <= '0;
      entry_list_q  <= '0;
      entry_place_q <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (pick_valid && (pick_op == ENTRY_W'(e))) begin
          queued_q[e] <= 1'b0;
        end else if (pick_valid && queued_q[e] && (entry_list_q[e] == pick_index)) begin
          entry_place_q[e] <= entry_place_q[e] - 1'b1;
        end
        if (wake_valid && (wake_op == ENTRY_W'(e))) begin
          queued_q[e]      <= 1'b1;
          entry_list_q[e]  <= wake_index;
          entry_place_q[e] <= ENTRY_W'(length_after_pick[wake_index]);
        end
        for (int k = 0; k < 2; k++) begin
          if (merge_valid[k] && (merge_op[k] == ENTRY_W'(e))) begin
            queued_q[e] <= 1'b1;
            entry_list_q[e] <= merge_index[k];
            entry_place_q[e] <= ENTRY_W'(length_after_pick[merge_index[k]])
                + ENTRY_W'(wake_valid && (wake_index == merge_index[k]));
          end
        end
      end
    end
  end

  always_comb begin
    if (reset_q) begin
      assume (!rst_n);
    end
    if (wake_valid) begin
      assume (!queued_q[wake_op] && !(grant_valid_q && (grant_op_q == wake_op)));
    end
    for (int k = 0; k < 2; k++) begin
      if (merge_valid[k]) begin
        assume (!queued_q[merge_op[k]] && !(grant_valid_q && (grant_op_q == merge_op[k])));
        assume (!(wake_valid && (wake_op == merge_op[k])));
      end
    end
    if (merge_valid == 2'b11) begin
      assume ((merge_op[0] != merge_op[1]) && (merge_index[0] != merge_index[1]));
    end
    if (pick_valid) begin
      assume (list_length[pick_index] != '0);
    end
  end

  // the pick takes the first entry of its list
  always_comb begin
    if (rst_n && pick_valid) begin
      assert (queued_q[pick_op]);
      assert (entry_list_q[pick_op] == pick_index);
      assert (entry_place_q[pick_op] == '0);
    end
  end

  // The head, tail, next and nonempty tables hold the lists in that order, behind the entry
  // that g1 pops. This invariant makes the proof inductive.
  always_comb begin
    if (rst_n) begin
      if (grant_valid_q) begin
        assert (!queued_q[grant_op_q]);
      end
      for (int l = 0; l < LISTS; l++) begin
        logic popped;
        popped = grant_valid_q && (grant_index_q == INDEX_W'(l));
        assert (u_dut.list_nonempty_q[l] == (popped || (list_length[l] != '0)));
        if (popped) begin
          assert (u_dut.list_head_q[l] == grant_op_q);
          if (list_length[l] == '0) begin
            assert (u_dut.list_tail_q[l] == grant_op_q);
          end
        end
      end
      for (int e = 0; e < ENTRIES; e++) begin
        if (queued_q[e]) begin
          logic popped;
          popped = grant_valid_q && (grant_index_q == entry_list_q[e]);
          assert ((ENTRY_W + 1)'(entry_place_q[e]) < list_length[entry_list_q[e]]);
          if (entry_place_q[e] == '0) begin
            if (popped) begin
              assert (u_dut.entry_next_q[grant_op_q] == ENTRY_W'(e));
            end else begin
              assert (u_dut.list_head_q[entry_list_q[e]] == ENTRY_W'(e));
            end
          end
          if ((ENTRY_W + 1)'(entry_place_q[e]) == list_length[entry_list_q[e]] - 1'b1) begin
            assert (u_dut.list_tail_q[entry_list_q[e]] == ENTRY_W'(e));
          end
          for (int f = 0; f < ENTRIES; f++) begin
            if (queued_q[f] && (f != e) && (entry_list_q[f] == entry_list_q[e])) begin
              assert (entry_place_q[f] != entry_place_q[e]);
              if ((ENTRY_W + 1)'(entry_place_q[f]) == (ENTRY_W + 1)'(entry_place_q[e]) + 1'b1) begin
                assert (u_dut.entry_next_q[e] == ENTRY_W'(f));
              end
            end
          end
        end
      end
    end
  end

endmodule
