module smie_optable_merge
  import smie_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // arrivals
    input  logic      [NUM_SRCS-1:0] src_optable_req_valid,
    input  smie_req_t [NUM_SRCS-1:0] src_optable_req,
    output logic      [NUM_SRCS-1:0] optable_src_req_ready,

    // entry state
    input logic [NUM_OPS-1:0] entry_valid_q,
    input logic               merge_valid_m1_q,
    input logic [   OP_W-1:0] merge_op_m1_q,

    // merged request
    output logic                 merge_valid_m0_q,
    output smie_req_t            merge_req_m0_q,
    output logic      [OP_W-1:0] merge_op_m0_q,
    output logic                 alloc_valid_q,
    output logic      [OP_W-1:0] alloc_op_q
);

  logic [NUM_SRCS-1:0][NUM_SRCS-1:0] arrival_beats;
  logic [NUM_SRCS-1:0] arrival_win;
  logic [SRC_W-1:0] arrival_src;
  logic arrival_take;
  logic [NUM_OPS-1:0] alloc_vec;
  logic [NUM_OPS-1:0] merge_vec;
  logic [NUM_OPS-1:0] write_vec;
  logic [NUM_OPS-1:0] free_vec;
  logic [NUM_OPS-1:0] free_first;
  logic [OP_W-1:0] free_op;

  function automatic logic time_older(logic [TIME_W-1:0] a, logic [TIME_W-1:0] b);
    logic [TIME_W-1:0] diff;
    diff = a - b;
    return diff[TIME_W-1];
  endfunction

  // oldest arrival, ties to the lower source
  always_comb begin
    for (int i = 0; i < NUM_SRCS; i++) begin
      for (int j = 0; j < NUM_SRCS; j++) begin
        if (i == j) begin
          arrival_beats[i][j] = 1'b1;
        end else if (i < j) begin
          arrival_beats[i][j] = !src_optable_req_valid[j] ||
              !time_older(src_optable_req[j].arrival, src_optable_req[i].arrival);
        end else begin
          arrival_beats[i][j] = !src_optable_req_valid[j] ||
              time_older(src_optable_req[i].arrival, src_optable_req[j].arrival);
        end
      end
      arrival_win[i] = src_optable_req_valid[i] && (&arrival_beats[i]);
    end
  end

  always_comb begin
    arrival_src = '0;
    for (int i = NUM_SRCS - 1; i >= 0; i--) begin
      if (arrival_win[i]) begin
        arrival_src = SRC_W'(i);
      end
    end
  end

  assign arrival_take = (|arrival_win) && alloc_valid_q;
  assign optable_src_req_ready = alloc_valid_q ? arrival_win : '0;

  // entries whose index has bit b set, for a tree encoder
  function automatic logic [NUM_OPS-1:0] op_bit_mask(int b);
    logic [NUM_OPS-1:0] mask;
    for (int i = 0; i < NUM_OPS; i++) begin
      mask[i] = ((i >> b) & 1) == 1;
    end
    return mask;
  endfunction

  // Find the next free entry one cycle ahead of its use. The search leaves out the entry
  // held for the next arrival whether or not it is taken, so it does not wait for the
  // arrival compare, and an entry that is not taken is kept.
  always_comb begin
    alloc_vec = '0;
    merge_vec = '0;
    alloc_vec[alloc_op_q] = alloc_valid_q;
    write_vec = '0;
    merge_vec[merge_op_m0_q] = merge_valid_m0_q;
    write_vec[merge_op_m1_q] = merge_valid_m1_q;
  end

  assign free_vec = ~entry_valid_q & ~alloc_vec & ~merge_vec & ~write_vec;
  // lowest free entry, from a log-depth prefix or rather than a carry chain
  always_comb begin
    logic [NUM_OPS-1:0] below;
    below = free_vec;
    for (int k = 1; k < NUM_OPS; k = k * 2) begin
      below = below | (below << k);
    end
    free_first = free_vec & ~(below << 1);
  end

  always_comb begin
    for (int b = 0; b < OP_W; b++) begin
      free_op[b] = |(free_first & op_bit_mask(b));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_valid_q <= 1'b0;
      alloc_op_q    <= '0;
    end else begin
      if (arrival_take || !alloc_valid_q) begin
        alloc_valid_q <= |free_vec;
        alloc_op_q    <= free_op;
      end
    end
  end

  // merge register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_valid_m0_q <= 1'b0;
    end else begin
      merge_valid_m0_q <= arrival_take;
    end
  end

  always_ff @(posedge clk) begin
    if (arrival_take) begin
      merge_req_m0_q <= src_optable_req[arrival_src];
      merge_op_m0_q  <= alloc_op_q;
    end
  end

endmodule
