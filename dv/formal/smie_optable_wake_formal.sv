// Wake stage w0 takes one pending entry per cycle. A pending entry stays pending until it is
// taken into w1 (smie_optable_chk a_pending_kept), every entry in w1 was pending or came from
// the same-list successor path (a_take_pending), and a pending entry is taken within ENTRIES
// cycles without a same-list successor take (a_wake_bound). The harness raises the pending bit
// only of an entry that is neither pending nor in w1 or w2, and offers a same-list successor
// that is none of these and not made pending in the same cycle, which smie_optable_chk checks
// as a_pending_parked and a_fast_parked.
module smie_optable_wake_formal
  import smie_list_pkg::*;
#(
    parameter  int unsigned ENTRIES = 8,
    localparam int unsigned ENTRY_W = $clog2(ENTRIES)
) (
    input logic               clk,
    input logic               rst_n,
    input logic [ENTRIES-1:0] pending_set,
    input logic               fast_valid,
    input logic [ENTRY_W-1:0] fast_op
);

  logic                          reset_q = 1'b1;
  smie_list_t                    entry_list     [ENTRIES];
  logic       [     ENTRIES-1:0] pending;
  logic                          w1_valid;
  logic       [     ENTRY_W-1:0] w1_op;
  logic                          w2_valid;
  logic       [     ENTRY_W-1:0] w2_op;
  smie_list_t                    w2_list;
  logic       [LIST_INDEX_W-1:0] w2_index;

  // the list fields are not part of this proof
  assign entry_list = '{default: '0};

  smie_optable_wake #(
      .ENTRIES(ENTRIES)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .entry_pending_set (pending_set),
      .wake_fast_valid_w0(fast_valid),
      .wake_fast_op_w0   (fast_op),
      .entry_list_q      (entry_list),
      .entry_pending_q   (pending),
      .wake_valid_w1_q   (w1_valid),
      .wake_op_w1_q      (w1_op),
      .wake_valid_w2_q   (w2_valid),
      .wake_op_w2_q      (w2_op),
      .wake_list_w2_q    (w2_list),
      .wake_index_w2_q   (w2_index)
  );

  // reset in the first cycle, and again whenever the solver likes
  always_ff @(posedge clk) begin
    reset_q <= 1'b0;
  end

  // entries in w1 or w2
  logic [ENTRIES-1:0] waking;

  always_comb begin
    waking = '0;
    if (w1_valid) begin
      waking[w1_op] = 1'b1;
    end
    if (w2_valid) begin
      waking[w2_op] = 1'b1;
    end
  end

  always_comb begin
    if (reset_q) begin
      assume (!rst_n);
    end
    assume ((pending_set & (pending | waking)) == '0);
    if (fast_valid) begin
      assume (!pending[fast_op] && !waking[fast_op] && !pending_set[fast_op]);
    end
  end

  // the take of the previous cycle
  logic               fast_q;
  logic [ENTRY_W-1:0] fast_op_q;
  logic               w1_valid_q;
  logic               round_robin_q;
  logic [ENTRIES-1:0] pending_q;
  logic [ENTRY_W-1:0] w1_op_q;
  logic               round_robin;

  assign round_robin = !fast_valid && (pending != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fast_q        <= 1'b0;
      fast_op_q     <= '0;
      w1_valid_q    <= 1'b0;
      round_robin_q <= 1'b0;
      pending_q     <= '0;
      w1_op_q       <= '0;
    end else begin
      fast_q        <= fast_valid;
      fast_op_q     <= fast_op;
      w1_valid_q    <= w1_valid;
      round_robin_q <= round_robin;
      pending_q     <= pending | pending_set;
      w1_op_q       <= w1_op;
    end
  end

  // round-robin takes seen by each entry while it is pending
  logic [ENTRIES-1:0][ENTRY_W:0] passed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_q <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (round_robin && pending[e]) begin
          passed_q[e] <= passed_q[e] + 1'b1;
        end else if (!pending[e]) begin
          passed_q[e] <= '0;
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (w1_valid == (fast_q || round_robin_q));
      if (w1_valid && fast_q) begin
        assert (w1_op == fast_op_q);
      end
      if (w1_valid && !fast_q) begin
        assert (pending_q[w1_op]);
        assert (pending == (pending_q & ~(ENTRIES'(1) << w1_op)));
      end else begin
        assert (pending == pending_q);
      end
      assert (w2_valid == w1_valid_q);
      if (w2_valid) begin
        assert (w2_op == w1_op_q);
      end
      for (int e = 0; e < ENTRIES; e++) begin
        assert (passed_q[e] <= (ENTRY_W + 1)'(ENTRIES));
      end
    end
  end

endmodule
