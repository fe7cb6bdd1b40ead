module smie_optable_queues
  import smie_pkg::*;
#(
    localparam int unsigned NUM_CHANNELS = 2,
    localparam int unsigned NUM_QUEUES   = NUM_SRCS * NUM_SLOTS * NUM_CHANNELS,
    localparam int unsigned QUEUE_W      = SRC_W + SLOT_W + 1,
    localparam int unsigned NUM_WAKES    = 5
) (
    input logic clk,
    input logic rst_n,

    // merged entry
    input logic                        merge_valid_m1_q,
    input logic          [   OP_W-1:0] merge_op_m1_q,
    input logic          [QUEUE_W-1:0] merge_queue_m1,
    input logic                        merge_hazard_wait_m1,
    input logic                        merge_id_wait_m1,
    input smie_op_kind_e               merge_kind_m1,
    input logic                        merge_refuse_m1,

    // pick
    input  logic               pick_valid_g0,
    input  logic [QUEUE_W-1:0] pick_queue_g0,
    output logic [   OP_W-1:0] pick_op_g0,

    // entry waits after this cycle's wakes
    input logic          [NUM_OPS-1:0] entry_hazard_wait_next,
    input logic          [NUM_OPS-1:0] entry_id_wait_next,
    input smie_op_kind_e [NUM_OPS-1:0] entry_kind,
    input logic          [NUM_OPS-1:0] entry_refuse_q,

    // wakes applied this cycle
    input logic [NUM_WAKES-1:0]              wake_valid,
    input logic [NUM_WAKES-1:0]              wake_is_id,
    input logic [NUM_WAKES-1:0][   OP_W-1:0] wake_op,
    input logic [NUM_WAKES-1:0][QUEUE_W-1:0] wake_queue,

    // heads
    output logic          [ NUM_OPS-1:0]                                  entry_head_q,
    output logic          [NUM_SRCS-1:0][NUM_SLOTS-1:0][NUM_CHANNELS-1:0] optable_arb_head_ready,
    output smie_op_kind_e [NUM_SRCS-1:0][NUM_SLOTS-1:0][NUM_CHANNELS-1:0] optable_arb_head_kind,
    output logic          [NUM_SRCS-1:0][NUM_SLOTS-1:0][NUM_CHANNELS-1:0] optable_arb_head_refuse
);

  // queue records, one flop array per field
  logic          [      OP_W-1:0] queue_head_q         [NUM_QUEUES];
  logic          [      OP_W-1:0] queue_second_q       [NUM_QUEUES];
  logic          [      OP_W-1:0] queue_tail_q         [NUM_QUEUES];
  logic          [NUM_QUEUES-1:0] queue_nonempty_q;
  logic          [NUM_QUEUES-1:0] queue_second_valid_q;
  logic          [NUM_QUEUES-1:0] queue_hazard_wait_q;
  logic          [NUM_QUEUES-1:0] queue_id_wait_q;
  logic          [NUM_QUEUES-1:0] queue_refuse_q;
  smie_op_kind_e [NUM_QUEUES-1:0] queue_kind_q;

  // updates of at most the merge queue and the pick queue, and head flags of woken queues
  logic          [NUM_QUEUES-1:0] queue_nonempty_d;
  logic          [NUM_QUEUES-1:0] queue_second_valid_d;
  logic          [NUM_QUEUES-1:0] queue_hazard_wait_d;
  logic          [NUM_QUEUES-1:0] queue_id_wait_d;
  logic          [NUM_QUEUES-1:0] queue_refuse_d;
  smie_op_kind_e [NUM_QUEUES-1:0] queue_kind_d;
  logic                           merge_head_we;
  logic          [      OP_W-1:0] merge_head;
  logic                           merge_second_we;
  logic                           pick_head_we;
  logic          [      OP_W-1:0] pick_head;
  logic                           pick_second_we;
  logic          [      OP_W-1:0] pick_second;

  logic          [      OP_W-1:0] entry_next_q         [   NUM_OPS];
  logic          [   NUM_OPS-1:0] entry_head_d;
  logic                           merge_nonempty;
  logic                           merge_second_valid;
  logic          [      OP_W-1:0] merge_tail;
  logic                           merge_same_queue;
  logic                           pick_second_valid;
  logic          [      OP_W-1:0] advance_op;
  logic                           advance_last;
  logic                           merge_append;

  assign merge_nonempty     = queue_nonempty_q[merge_queue_m1];
  assign merge_second_valid = queue_second_valid_q[merge_queue_m1];
  assign merge_tail         = queue_tail_q[merge_queue_m1];
  assign merge_same_queue   = merge_valid_m1_q && (merge_queue_m1 == pick_queue_g0);
  assign pick_op_g0         = queue_head_q[pick_queue_g0];
  assign pick_second_valid  = queue_second_valid_q[pick_queue_g0];
  assign advance_op         = queue_second_q[pick_queue_g0];
  assign advance_last       = advance_op == queue_tail_q[pick_queue_g0];

  // merge into a queue that already holds the tail
  assign merge_append       = merge_valid_m1_q && merge_nonempty;

  always_ff @(posedge clk) begin
    if (merge_append) begin
      entry_next_q[merge_tail] <= merge_op_m1_q;
    end
  end

  always_comb begin
    queue_nonempty_d     = queue_nonempty_q;
    queue_second_valid_d = queue_second_valid_q;
    queue_hazard_wait_d  = queue_hazard_wait_q;
    queue_id_wait_d      = queue_id_wait_q;
    queue_refuse_d       = queue_refuse_q;
    queue_kind_d         = queue_kind_q;
    entry_head_d         = entry_head_q;
    merge_head_we        = 1'b0;
    merge_head           = merge_op_m1_q;
    merge_second_we      = 1'b0;
    pick_head_we         = 1'b0;
    pick_head            = advance_op;
    pick_second_we       = 1'b0;
    pick_second          = entry_next_q[advance_op];

    // wakes of current heads
    for (int k = 0; k < NUM_WAKES; k++) begin
      if (wake_valid[k] && entry_head_q[wake_op[k]]) begin
        if (wake_is_id[k]) begin
          queue_id_wait_d[wake_queue[k]] = 1'b0;
        end else begin
          queue_hazard_wait_d[wake_queue[k]] = 1'b0;
        end
      end
    end

    // append
    if (merge_valid_m1_q) begin
      if (!merge_nonempty) begin
        merge_head_we                        = 1'b1;
        queue_nonempty_d[merge_queue_m1]     = 1'b1;
        queue_second_valid_d[merge_queue_m1] = 1'b0;
        queue_hazard_wait_d[merge_queue_m1]  = merge_hazard_wait_m1;
        queue_id_wait_d[merge_queue_m1]      = merge_id_wait_m1;
        queue_kind_d[merge_queue_m1]         = merge_kind_m1;
        queue_refuse_d[merge_queue_m1]       = merge_refuse_m1;
        entry_head_d[merge_op_m1_q]          = 1'b1;
      end else if (!merge_second_valid) begin
        merge_second_we                      = 1'b1;
        queue_second_valid_d[merge_queue_m1] = 1'b1;
      end
    end

    // pick, with an append to the same queue in the same cycle
    if (pick_valid_g0) begin
      entry_head_d[pick_op_g0] = 1'b0;
      if (!pick_second_valid) begin
        if (merge_same_queue) begin
          pick_head_we                        = 1'b1;
          pick_head                           = merge_op_m1_q;
          queue_hazard_wait_d[pick_queue_g0]  = merge_hazard_wait_m1;
          queue_id_wait_d[pick_queue_g0]      = merge_id_wait_m1;
          queue_kind_d[pick_queue_g0]         = merge_kind_m1;
          queue_refuse_d[pick_queue_g0]       = merge_refuse_m1;
          queue_second_valid_d[pick_queue_g0] = 1'b0;
          entry_head_d[merge_op_m1_q]         = 1'b1;
        end else begin
          queue_nonempty_d[pick_queue_g0] = 1'b0;
        end
      end else begin
        pick_head_we                       = 1'b1;
        queue_hazard_wait_d[pick_queue_g0] = entry_hazard_wait_next[advance_op];
        queue_id_wait_d[pick_queue_g0]     = entry_id_wait_next[advance_op];
        queue_kind_d[pick_queue_g0]        = entry_kind[advance_op];
        queue_refuse_d[pick_queue_g0]      = entry_refuse_q[advance_op];
        entry_head_d[advance_op]           = 1'b1;
        if (!advance_last) begin
          pick_second_we = 1'b1;
        end else if (merge_same_queue) begin
          pick_second_we = 1'b1;
          pick_second    = merge_op_m1_q;
        end else begin
          queue_second_valid_d[pick_queue_g0] = 1'b0;
        end
      end
    end
  end

  // pointers, the pick wins over an append to the same queue
  always_ff @(posedge clk) begin
    if (merge_head_we) begin
      queue_head_q[merge_queue_m1] <= merge_head;
    end
    if (pick_head_we) begin
      queue_head_q[pick_queue_g0] <= pick_head;
    end
    if (merge_second_we) begin
      queue_second_q[merge_queue_m1] <= merge_op_m1_q;
    end
    if (pick_second_we) begin
      queue_second_q[pick_queue_g0] <= pick_second;
    end
    if (merge_valid_m1_q) begin
      queue_tail_q[merge_queue_m1] <= merge_op_m1_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_nonempty_q     <= '0;
      queue_second_valid_q <= '0;
      queue_hazard_wait_q  <= '0;
      queue_id_wait_q      <= '0;
      queue_refuse_q       <= '0;
      queue_kind_q         <= '0;
      entry_head_q         <= '0;
    end else begin
      queue_nonempty_q     <= queue_nonempty_d;
      queue_second_valid_q <= queue_second_valid_d;
      queue_hazard_wait_q  <= queue_hazard_wait_d;
      queue_id_wait_q      <= queue_id_wait_d;
      queue_refuse_q       <= queue_refuse_d;
      queue_kind_q         <= queue_kind_d;
      entry_head_q         <= entry_head_d;
    end
  end

  // head export
  assign optable_arb_head_ready  = queue_nonempty_q & ~queue_hazard_wait_q & ~queue_id_wait_q;
  assign optable_arb_head_kind   = queue_kind_q;
  assign optable_arb_head_refuse = queue_refuse_q;

endmodule
