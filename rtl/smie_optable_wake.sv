module smie_optable_wake
  import smie_pkg::*;
  import smie_list_pkg::*;
#(
    // a smaller size serves the formal proof only
    parameter  int unsigned ENTRIES = NUM_OPS,
    localparam int unsigned ENTRY_W = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    // entries whose last wait clears in this cycle
    input logic [ENTRIES-1:0] entry_pending_set,

    // same-list id successor of the entry in w1
    input logic               wake_fast_valid_w0,
    input logic [ENTRY_W-1:0] wake_fast_op_w0,

    // list of every entry
    input smie_list_t entry_list_q[ENTRIES],

    // wake stages
    output logic       [     ENTRIES-1:0] entry_pending_q,
    output logic                          wake_valid_w1_q,
    output logic       [     ENTRY_W-1:0] wake_op_w1_q,
    output logic                          wake_valid_w2_q,
    output logic       [     ENTRY_W-1:0] wake_op_w2_q,
    output smie_list_t                    wake_list_w2_q,
    output logic       [LIST_INDEX_W-1:0] wake_index_w2_q
);

  logic [ENTRIES-1:0] pending_upper_w0;
  logic [ENTRIES-1:0] pending_first_w0;
  logic [ENTRIES-1:0] take_vec_w0;
  logic [ENTRIES-1:0] pending_ptr_mask_q;
  logic [ENTRY_W-1:0] pending_op_w0;
  logic               take_valid_w0;
  logic [ENTRY_W-1:0] take_op_w0;

  function automatic logic [ENTRIES-1:0] lowest_op(logic [ENTRIES-1:0] vec);
    logic [ENTRIES-1:0] below;
    below = vec;
    for (int k = 1; k < ENTRIES; k = k * 2) begin
      below = below | (below << k);
    end
    return vec & ~(below << 1);
  endfunction

  function automatic logic [ENTRIES-1:0] op_bit_mask(int b);
    logic [ENTRIES-1:0] mask;
    for (int i = 0; i < ENTRIES; i++) begin
      mask[i] = ((i >> b) & 1) == 1;
    end
    return mask;
  endfunction

  // w0, round robin over the pending entries, a same-list successor first
  assign pending_upper_w0 = entry_pending_q & pending_ptr_mask_q;
  assign pending_first_w0 = (|pending_upper_w0) ? lowest_op(
      pending_upper_w0
  ) : lowest_op(
      entry_pending_q
  );

  always_comb begin
    for (int b = 0; b < ENTRY_W; b++) begin
      pending_op_w0[b] = |(pending_first_w0 & op_bit_mask(b));
    end
  end

  assign take_valid_w0 = wake_fast_valid_w0 || (|entry_pending_q);
  assign take_op_w0    = wake_fast_valid_w0 ? wake_fast_op_w0 : pending_op_w0;

  always_comb begin
    take_vec_w0 = '0;
    if (!wake_fast_valid_w0) begin
      take_vec_w0 = pending_first_w0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_pending_q    <= '0;
      pending_ptr_mask_q <= '1;
    end else begin
      entry_pending_q <= (entry_pending_q & ~take_vec_w0) | entry_pending_set;
      if (!wake_fast_valid_w0 && (|entry_pending_q)) begin
        pending_ptr_mask_q <= ~((pending_first_w0 - 1'b1) | pending_first_w0);
      end
    end
  end

  // w1 reads the list, w2 appends on lane w
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wake_valid_w1_q <= 1'b0;
      wake_valid_w2_q <= 1'b0;
    end else begin
      wake_valid_w1_q <= take_valid_w0;
      wake_valid_w2_q <= wake_valid_w1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (take_valid_w0) begin
      wake_op_w1_q <= take_op_w0;
    end
    if (wake_valid_w1_q) begin
      wake_op_w2_q <= wake_op_w1_q;
      wake_list_w2_q <= entry_list_q[wake_op_w1_q];
      wake_index_w2_q <= list_index(entry_list_q[wake_op_w1_q]);
    end
  end

endmodule
