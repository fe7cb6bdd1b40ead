// An a1 candidate that is a refusal or normal candidate with a positive deficit in every cycle is
// offered within NUM_GROUPS + 1 cycles, the refusal list of the source among them. The choice
// takes the first nonempty tier (positive, positive after a refill, any refusal or normal, late)
// and a late candidate only when the source has no other. The refusal list deficit stays between
// the floor less one and its quantum of one, and a pick made alone leaves it no new debt. Group
// candidates, appends and picks are free, and a pick lowers only a list that has an entry.
module smie_arb_source_formal
  import smie_pkg::*;
  import smie_list_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic           [            2:0] append_valid,
    input smie_list_t     [            2:0] append_list,
    input logic                             pick_valid,
    input smie_list_t                       pick_list,
    input logic                             pick_refill,
    input logic                             pick_alone,
    input smie_arb_cand_t [ NUM_GROUPS-1:0] group_cand
);

  localparam int unsigned NUM_CANDS = NUM_GROUPS + 1;
  localparam int unsigned PASSED_W = $clog2(NUM_CANDS + 1);
  localparam int DEBT_LIMIT = int'(DEFICIT_FLOOR) - 1;

  logic                       reset_q = 1'b1;
  logic           [SRC_W-1:0] source_src;
  smie_arb_cand_t             source_cand;

  // free constant, the register starts at any value and keeps it
  always_ff @(posedge clk) begin
    source_src <= source_src;
  end

  smie_arb_source u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .source_src              (source_src),
      .optable_arb_append_valid(append_valid),
      .optable_arb_append_list (append_list),
      .pick_valid_q            (pick_valid),
      .pick_list_q             (pick_list),
      .pick_refill_q           (pick_refill),
      .pick_alone_q            (pick_alone),
      .group_cand_a1_q         (group_cand),
      .source_cand_a2_q        (source_cand)
  );

  always_ff @(posedge clk) begin
    reset_q <= 1'b0;
  end

  always_comb begin
    if (reset_q) begin
      assume (!rst_n);
    end
    assume (source_src < SRC_W'(NUM_SRCS));
    if (append_valid[1] && append_valid[2]) begin
      assume (append_list[1] != append_list[2]);
    end
    if (pick_valid && (pick_list == refuse_list(source_src))) begin
      assume (u_dut.refuse_count_q != '0);
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      assume (!group_cand[g].refuse_list);
    end
  end

  // offers that passed over each waiting candidate
  logic [NUM_CANDS-1:0][PASSED_W-1:0] positive_passed_q;
  logic signed [DEFICIT_W-1:0] deficit_prev_q;
  logic signed [DEFICIT_W-1:0] alone_low_q;
  logic alone_pick_q;
  logic check_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      positive_passed_q <= '0;
      deficit_prev_q <= '0;
      alone_low_q <= '0;
      alone_pick_q <= 1'b0;
      check_q <= 1'b0;
    end else begin
      for (int i = 0; i < NUM_CANDS; i++) begin
        if (!u_dut.cand_positive[i] || u_dut.cand_first[i]) begin
          positive_passed_q[i] <= '0;
        end else begin
          positive_passed_q[i] <= positive_passed_q[i] + 1'b1;
        end
      end
      deficit_prev_q <= u_dut.refuse_deficit_q;
      alone_low_q <= (u_dut.refuse_deficit_q < 0) ? u_dut.refuse_deficit_q : '0;
      alone_pick_q <= u_dut.refuse_pick && pick_alone;
      check_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int i = 0; i < NUM_CANDS; i++) begin
        assert (positive_passed_q[i] < PASSED_W'(NUM_CANDS));
      end
      assert ((u_dut.cand_first & (u_dut.cand_first - 1'b1)) == '0);
      assert (u_dut.cand_a1.valid == ((u_dut.cand_offer | u_dut.cand_late) != '0));
      if (u_dut.any_positive) begin
        assert ((u_dut.cand_first & ~u_dut.cand_positive) == '0);
      end else if (u_dut.any_ready) begin
        assert ((u_dut.cand_first & ~u_dut.cand_ready) == '0);
      end else if (u_dut.any_offer) begin
        assert ((u_dut.cand_first & ~u_dut.cand_offer) == '0);
      end else begin
        assert ((u_dut.cand_first & ~u_dut.cand_late) == '0);
      end
      assert (int'(u_dut.refuse_deficit_q) >= DEBT_LIMIT);
      assert (u_dut.refuse_deficit_q <= deficit_prev_q || u_dut.refuse_deficit_q <= 1);
      if (check_q && alone_pick_q) begin
        assert (u_dut.refuse_deficit_q >= alone_low_q);
      end
    end
  end

endmodule
