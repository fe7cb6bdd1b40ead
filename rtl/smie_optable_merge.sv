module smie_optable_merge
  import smie_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic [TIME_W-1:0] optable_ingress_time,

    // arrivals, with the arrival time of the request behind each head
    input  logic      [NUM_SRCS-1:0]             src_optable_req_valid,
    input  smie_req_t [NUM_SRCS-1:0]             src_optable_req,
    output logic      [NUM_SRCS-1:0]             optable_src_req_ready,
    input  logic      [NUM_SRCS-1:0]             src_optable_next_valid,
    input  logic      [NUM_SRCS-1:0][TIME_W-1:0] src_optable_next_time,

    // entry state
    input logic [NUM_OPS-1:0]           entry_valid_q,
    input logic [        1:0]           merge_valid_m1_q,
    input logic [        1:0][OP_W-1:0] merge_op_m1_q,

    // merged requests, lane 0 older than lane 1
    output logic      [1:0]           merge_valid_m0_q,
    output smie_req_t [1:0]           merge_req_m0_q,
    output logic      [1:0][OP_W-1:0] merge_op_m0_q,
    output logic      [1:0]           alloc_valid_q,
    output logic      [1:0][OP_W-1:0] alloc_op_q
);

  logic [NUM_SRCS-1:0][NUM_SRCS-1:0] arrival_beats;
  logic [NUM_SRCS-1:0][NUM_SRCS-1:0] arrival_beaten;
  logic [NUM_SRCS-1:0][NUM_SRCS-1:0] next_beaten;
  logic [NUM_SRCS-1:0][NUM_SRCS-1:0] line_same;
  logic [NUM_SRCS-1:0] first_win;
  logic [NUM_SRCS-1:0] second_win;
  logic [NUM_SRCS-1:0] second_ok;
  logic maint_fresh;
  logic first_take;
  logic second_take;
  smie_req_t first_req;
  smie_req_t second_req;
  logic [OP_W-1:0] first_op;
  logic [1:0] alloc_used;
  logic [1:0] alloc_load;
  logic [NUM_OPS-1:0] held_vec;
  logic [NUM_OPS-1:0] free_vec;
  logic [NUM_OPS-1:0] free_low;
  logic [NUM_OPS-1:0] free_high;
  logic free_any;
  logic free_many;

  function automatic logic time_older(logic [TIME_W-1:0] a, logic [TIME_W-1:0] b);
    logic [TIME_W-1:0] diff;
    diff = a - b;
    return diff[TIME_W-1];
  endfunction

  // entries whose index has bit b set, for a tree encoder
  function automatic logic [NUM_OPS-1:0] op_bit_mask(int b);
    logic [NUM_OPS-1:0] mask;
    for (int i = 0; i < NUM_OPS; i++) begin
      mask[i] = ((i >> b) & 1) == 1;
    end
    return mask;
  endfunction

  function automatic logic [OP_W-1:0] encode_op(logic [NUM_OPS-1:0] onehot);
    logic [OP_W-1:0] op;
    for (int b = 0; b < OP_W; b++) begin
      op[b] = |(onehot & op_bit_mask(b));
    end
    return op;
  endfunction

  // pairwise compares of the registered heads and nexts, ties to the lower source
  always_comb begin
    for (int i = 0; i < NUM_SRCS; i++) begin
      for (int j = 0; j < NUM_SRCS; j++) begin
        line_same[i][j] = src_optable_req[i].line == src_optable_req[j].line;
        if (i == j) begin
          arrival_beats[i][j] = 1'b1;
          next_beaten[i][j]   = 1'b0;
        end else if (i < j) begin
          arrival_beats[i][j] = !src_optable_req_valid[j] ||
              !time_older(src_optable_req[j].arrival, src_optable_req[i].arrival);
          next_beaten[i][j] = src_optable_next_valid[j] &&
              time_older(src_optable_next_time[j], src_optable_req[i].arrival);
        end else begin
          arrival_beats[i][j] = !src_optable_req_valid[j] ||
              time_older(src_optable_req[i].arrival, src_optable_req[j].arrival);
          next_beaten[i][j] = src_optable_next_valid[j] &&
              !time_older(src_optable_req[i].arrival, src_optable_next_time[j]);
        end
        arrival_beaten[i][j] = !arrival_beats[i][j];
      end
    end
  end

  // lane 0 takes the oldest head, lane 1 the head beaten by exactly one other
  always_comb begin
    for (int i = 0; i < NUM_SRCS; i++) begin
      first_win[i] = src_optable_req_valid[i] && (&arrival_beats[i]);
      second_win[i] = src_optable_req_valid[i] && (|arrival_beaten[i]) &&
          ((arrival_beaten[i] & (arrival_beaten[i] - 1'b1)) == '0);
    end
  end

  // A maintenance head stamped in the previous cycle can tie with a port request that is not
  // yet visible as a next, so lane 1 leaves it to lane 0.
  assign maint_fresh = src_optable_req[SRC_MAINT].arrival == optable_ingress_time - 1'b1;

  always_comb begin
    for (int i = 0; i < NUM_SRCS; i++) begin
      second_ok[i] = 1'b0;
      for (int j = 0; j < NUM_SRCS; j++) begin
        if (i != j) begin
          second_ok[i] |= first_win[j] && !next_beaten[i][j] && !line_same[i][j];
        end
      end
      second_ok[i] &= second_win[i] && !((i == SRC_MAINT) && maint_fresh);
    end
  end

  assign first_take = (|first_win) && (|alloc_valid_q);
  assign second_take = (|second_ok) && (&alloc_valid_q);
  assign optable_src_req_ready = (first_take ? first_win : '0) | (second_take ? second_ok : '0);

  always_comb begin
    first_req  = '0;
    second_req = '0;
    for (int i = 0; i < NUM_SRCS; i++) begin
      first_req |= first_win[i] ? src_optable_req[i] : '0;
      second_req |= second_win[i] ? src_optable_req[i] : '0;
    end
  end

  // lane 0 uses register 0 when it holds an entry, lane 1 always register 1
  assign first_op = alloc_valid_q[0] ? alloc_op_q[0] : alloc_op_q[1];
  assign alloc_used[0] = first_take && alloc_valid_q[0];
  assign alloc_used[1] = (first_take && !alloc_valid_q[0]) || second_take;
  assign alloc_load = alloc_used | ~alloc_valid_q;

  // Free entries one cycle ahead of their use. Held entries are left out whether or not they
  // are taken, so the search does not wait for the arrival compare.
  always_comb begin
    held_vec = '0;
    for (int k = 0; k < 2; k++) begin
      if (alloc_valid_q[k]) begin
        held_vec[alloc_op_q[k]] = 1'b1;
      end
      if (merge_valid_m0_q[k]) begin
        held_vec[merge_op_m0_q[k]] = 1'b1;
      end
      if (merge_valid_m1_q[k]) begin
        held_vec[merge_op_m1_q[k]] = 1'b1;
      end
    end
  end

  assign free_vec = ~entry_valid_q & ~held_vec;

  // lowest and highest free entry, from log-depth prefix ors
  always_comb begin
    logic [NUM_OPS-1:0] below;
    logic [NUM_OPS-1:0] above;
    below = free_vec;
    above = free_vec;
    for (int k = 1; k < NUM_OPS; k = k * 2) begin
      below = below | (below << k);
      above = above | (above >> k);
    end
    free_low  = free_vec & ~(below << 1);
    free_high = free_vec & ~(above >> 1);
  end

  assign free_any  = |free_vec;
  assign free_many = |(free_vec & ~free_low);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_valid_q <= '0;
      alloc_op_q    <= '0;
    end else begin
      if (alloc_load[0]) begin
        alloc_valid_q[0] <= free_any;
        alloc_op_q[0]    <= encode_op(free_low);
      end
      if (alloc_load[1]) begin
        alloc_valid_q[1] <= alloc_load[0] ? free_many : free_any;
        alloc_op_q[1]    <= encode_op(free_high);
      end
    end
  end

  // merge registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_valid_m0_q <= '0;
    end else begin
      merge_valid_m0_q <= {second_take, first_take};
    end
  end

  always_ff @(posedge clk) begin
    if (first_take) begin
      merge_req_m0_q[0] <= first_req;
      merge_op_m0_q[0]  <= first_op;
    end
    if (second_take) begin
      merge_req_m0_q[1] <= second_req;
      merge_op_m0_q[1]  <= alloc_op_q[1];
    end
  end

endmodule
