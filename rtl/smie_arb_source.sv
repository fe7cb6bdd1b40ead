module smie_arb_source
  import smie_pkg::*;
  import smie_list_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // source of this requester, tied off by the parent
    input logic [SRC_W-1:0] source_src,

    // appends of lanes w, m0 and m1
    input logic       [2:0] optable_arb_append_valid,
    input smie_list_t [2:0] optable_arb_append_list,

    // registered pick
    input logic       pick_valid_q,
    input smie_list_t pick_list_q,
    input logic       pick_refill_q,
    input logic       pick_alone_q,

    input  smie_arb_cand_t [NUM_GROUPS-1:0] group_cand_a1_q,
    output smie_arb_cand_t                  source_cand_a2_q
);

  // the refusal list of the source is the last candidate
  localparam int unsigned NUM_CANDS = NUM_GROUPS + 1;
  localparam int unsigned REFUSE_CAND = NUM_GROUPS;

  smie_arb_cand_t [   NUM_CANDS-1:0] cand;
  logic           [   NUM_CANDS-1:0] cand_offer;
  logic           [   NUM_CANDS-1:0] cand_late;
  logic           [   NUM_CANDS-1:0] cand_positive;
  logic           [   NUM_CANDS-1:0] cand_ready;
  logic           [   NUM_CANDS-1:0] cand_first;
  logic           [   NUM_CANDS-1:0] cand_ptr_mask_q;
  logic                              any_offer;
  logic                              any_positive;
  logic                              any_ready;
  smie_arb_cand_t                    cand_a1;
  logic           [LIST_COUNT_W-1:0] refuse_count_q;
  logic signed    [   DEFICIT_W-1:0] refuse_deficit_q;
  logic                              refuse_pick;
  logic                              refuse_refill;

  function automatic logic [NUM_CANDS-1:0] lowest_cand(logic [NUM_CANDS-1:0] vec);
    logic [NUM_CANDS-1:0] below;
    below = vec;
    for (int k = 1; k < NUM_CANDS; k = k * 2) begin
      below = below | (below << k);
    end
    return vec & ~(below << 1);
  endfunction

  function automatic logic [NUM_CANDS-1:0] rotate_cand(logic [NUM_CANDS-1:0] vec,
                                                       logic [NUM_CANDS-1:0] from_mask);
    logic [NUM_CANDS-1:0] upper;
    upper = vec & from_mask;
    return (|upper) ? lowest_cand(upper) : lowest_cand(vec);
  endfunction

  // refusal list count, lanes w, m0 and m1 of the source in one cycle at most two
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refuse_count_q <= '0;
    end else begin
      logic [2:0] up;
      for (int a = 0; a < 3; a++) begin
        up[a] = optable_arb_append_valid[a] && (optable_arb_append_list[a] == refuse_list(source_src));
      end
      refuse_count_q <= refuse_count_q + LIST_COUNT_W'(up[0]) + LIST_COUNT_W'(up[1]) +
          LIST_COUNT_W'(up[2]) - LIST_COUNT_W'(refuse_pick);
    end
  end

  // candidates, eight groups and the refusal list
  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      cand[g] = group_cand_a1_q[g];
    end
    cand[REFUSE_CAND] = '0;
    cand[REFUSE_CAND].valid = refuse_count_q != '0;
    cand[REFUSE_CAND].refuse = 1'b1;
    cand[REFUSE_CAND].refuse_list = 1'b1;
    cand[REFUSE_CAND].positive = refuse_deficit_q > 0;
    cand[REFUSE_CAND].ready = refill_positive(refuse_deficit_q, WEIGHT_W'(1));
    cand[REFUSE_CAND].alone = 1'b1;
    cand[REFUSE_CAND].count = (refuse_count_q > LIST_COUNT_W'((1 << SAT_COUNT_W) - 1)) ?
        '1 : SAT_COUNT_W'(refuse_count_q);
    for (int i = 0; i < NUM_CANDS; i++) begin
      cand_offer[i]    = cand[i].valid && !cand[i].late;
      cand_late[i]     = cand[i].valid && cand[i].late;
      cand_positive[i] = cand_offer[i] && cand[i].positive;
      cand_ready[i]    = cand_offer[i] && cand[i].ready;
    end
  end

  // source choice by the tiers of a0
  assign any_offer = |cand_offer;
  assign any_positive = |cand_positive;
  assign any_ready = |cand_ready;

  always_comb begin
    if (any_positive) begin
      cand_first = rotate_cand(cand_positive, cand_ptr_mask_q);
    end else if (any_ready) begin
      cand_first = rotate_cand(cand_ready, cand_ptr_mask_q);
    end else if (any_offer) begin
      cand_first = rotate_cand(cand_offer, cand_ptr_mask_q);
    end else begin
      cand_first = rotate_cand(cand_late, cand_ptr_mask_q);
    end
  end

  always_comb begin
    cand_a1 = '0;
    for (int i = 0; i < NUM_CANDS; i++) begin
      cand_a1 |= cand_first[i] ? cand[i] : '0;
    end
    cand_a1.positive = any_positive;
    cand_a1.ready = any_ready;
    cand_a1.alone = cand_a1.alone && ((cand_offer & (cand_offer - 1'b1)) == '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      source_cand_a2_q <= '0;
      cand_ptr_mask_q  <= '1;
    end else begin
      source_cand_a2_q <= cand_a1;
      if (cand_a1.valid) begin
        cand_ptr_mask_q <= ~((cand_first - 1'b1) | cand_first);
      end
    end
  end

  // refusal list deficit, quantum one, refilled with the slots of the source
  assign refuse_pick = pick_valid_q && (pick_list_q == refuse_list(source_src));
  assign refuse_refill = pick_valid_q && pick_refill_q && (pick_list_q.src == source_src);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refuse_deficit_q <= '0;
    end else begin
      logic signed [DEFICIT_W-1:0] charged;
      charged = refuse_pick ? charge(refuse_deficit_q, 2'd1, pick_alone_q) : refuse_deficit_q;
      if (refuse_refill) begin
        refuse_deficit_q <= refill(charged, WEIGHT_W'(1), refuse_count_q != '0);
      end else begin
        refuse_deficit_q <= charged;
      end
    end
  end

endmodule
