module smie_optable_lists
  import smie_pkg::*;
  import smie_list_pkg::*;
#(
    // smaller sizes serve the formal proof only
    parameter  int unsigned LISTS   = NUM_LISTS,
    parameter  int unsigned ENTRIES = NUM_OPS,
    localparam int unsigned INDEX_W = $clog2(LISTS),
    localparam int unsigned ENTRY_W = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    // lane w, from wake stage w2
    input logic               wake_append_valid_w2,
    input logic [ENTRY_W-1:0] wake_append_op_w2,
    input logic [INDEX_W-1:0] wake_append_index_w2,

    // lanes m0 and m1, from merge stage 1, never on one list
    input logic [1:0]              merge_append_valid_m1,
    input logic [1:0][ENTRY_W-1:0] merge_append_op_m1,
    input logic [1:0][INDEX_W-1:0] merge_append_index_m1,

    // pick in g0
    input  logic [INDEX_W-1:0] pick_index_g0,
    output logic [ENTRY_W-1:0] pick_op_g0,

    // pop in g1
    input logic               grant_valid_g1_q,
    input logic [ENTRY_W-1:0] grant_op_g1_q,
    input logic [INDEX_W-1:0] grant_index_g1_q
);

  logic [ENTRY_W-1:0]              list_head_q          [  LISTS];
  logic [ENTRY_W-1:0]              list_tail_q          [  LISTS];
  logic [  LISTS-1:0]              list_nonempty_q;
  logic [  LISTS-1:0]              list_nonempty_d;
  logic [ENTRY_W-1:0]              entry_next_q         [ENTRIES];

  logic [INDEX_W-1:0]              wake_index_w2;
  logic [INDEX_W-1:0]              grant_index_g1;
  logic                            pop_last_g1;
  logic [ENTRY_W-1:0]              pop_next_g1;
  logic                            wake_empty_w2;
  logic [ENTRY_W-1:0]              wake_tail_w2;
  logic [        1:0]              merge_behind_wake_m1;
  logic [        1:0]              merge_empty_m1;
  logic [        1:0][ENTRY_W-1:0] merge_tail_m1;

  assign wake_index_w2 = wake_append_index_w2;
  assign grant_index_g1 = grant_index_g1_q;

  // pop in g1
  assign pop_last_g1 = list_tail_q[grant_index_g1] == grant_op_g1_q;
  assign pop_next_g1 = entry_next_q[grant_op_g1_q];

  // g1 is still writing the head of the list it pops
  assign pick_op_g0 = (grant_valid_g1_q && (grant_index_g1 == pick_index_g0)) ? pop_next_g1 :
      list_head_q[pick_index_g0];

  // lane w goes first, and an append to a list emptied by g1 starts it again
  assign wake_empty_w2 = !list_nonempty_q[wake_index_w2] ||
      (grant_valid_g1_q && (grant_index_g1 == wake_index_w2) && pop_last_g1);
  assign wake_tail_w2 = list_tail_q[wake_index_w2];

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      merge_behind_wake_m1[k] = wake_append_valid_w2 && (wake_index_w2 == merge_append_index_m1[k]);
      merge_empty_m1[k] = !merge_behind_wake_m1[k] &&
          (!list_nonempty_q[merge_append_index_m1[k]] || (grant_valid_g1_q &&
          (grant_index_g1 == merge_append_index_m1[k]) && pop_last_g1));
      merge_tail_m1[k] = merge_behind_wake_m1[k] ? wake_append_op_w2 :
          list_tail_q[merge_append_index_m1[k]];
    end
  end

  always_ff @(posedge clk) begin
    if (grant_valid_g1_q && !pop_last_g1) begin
      list_head_q[grant_index_g1] <= pop_next_g1;
    end
    if (wake_append_valid_w2 && wake_empty_w2) begin
      list_head_q[wake_index_w2] <= wake_append_op_w2;
    end
    for (int k = 0; k < 2; k++) begin
      if (merge_append_valid_m1[k] && merge_empty_m1[k]) begin
        list_head_q[merge_append_index_m1[k]] <= merge_append_op_m1[k];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wake_append_valid_w2) begin
      list_tail_q[wake_index_w2] <= wake_append_op_w2;
    end
    for (int k = 0; k < 2; k++) begin
      if (merge_append_valid_m1[k]) begin
        list_tail_q[merge_append_index_m1[k]] <= merge_append_op_m1[k];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wake_append_valid_w2 && !wake_empty_w2) begin
      entry_next_q[wake_tail_w2] <= wake_append_op_w2;
    end
    for (int k = 0; k < 2; k++) begin
      if (merge_append_valid_m1[k] && !merge_empty_m1[k]) begin
        entry_next_q[merge_tail_m1[k]] <= merge_append_op_m1[k];
      end
    end
  end

  always_comb begin
    list_nonempty_d = list_nonempty_q;
    if (grant_valid_g1_q && pop_last_g1) begin
      list_nonempty_d[grant_index_g1] = 1'b0;
    end
    if (wake_append_valid_w2) begin
      list_nonempty_d[wake_index_w2] = 1'b1;
    end
    for (int k = 0; k < 2; k++) begin
      if (merge_append_valid_m1[k]) begin
        list_nonempty_d[merge_append_index_m1[k]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_nonempty_q <= '0;
    end else begin
      list_nonempty_q <= list_nonempty_d;
    end
  end

endmodule
