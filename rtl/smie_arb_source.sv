module smie_arb_source
  import smie_pkg::*;
  import smie_list_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  smie_arb_cand_t [NUM_GROUPS-1:0] group_cand_a1_q,
    output smie_arb_cand_t                  source_cand_a2_q
);

  logic           [NUM_GROUPS-1:0] group_refuse;
  logic           [NUM_GROUPS-1:0] group_normal;
  logic           [NUM_GROUPS-1:0] group_positive;
  logic           [NUM_GROUPS-1:0] group_ready;
  logic           [NUM_GROUPS-1:0] refuse_first;
  logic           [NUM_GROUPS-1:0] normal_first;
  logic           [NUM_GROUPS-1:0] refuse_ptr_mask_q;
  logic           [NUM_GROUPS-1:0] normal_ptr_mask_q;
  logic                            any_positive;
  logic                            any_ready;
  smie_arb_cand_t                  cand_a1;

  function automatic logic [NUM_GROUPS-1:0] lowest_group(logic [NUM_GROUPS-1:0] vec);
    logic [NUM_GROUPS-1:0] below;
    below = vec;
    for (int k = 1; k < NUM_GROUPS; k = k * 2) begin
      below = below | (below << k);
    end
    return vec & ~(below << 1);
  endfunction

  function automatic logic [NUM_GROUPS-1:0] rotate_group(logic [NUM_GROUPS-1:0] vec,
                                                         logic [NUM_GROUPS-1:0] from_mask);
    logic [NUM_GROUPS-1:0] upper;
    upper = vec & from_mask;
    return (|upper) ? lowest_group(upper) : lowest_group(vec);
  endfunction

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      group_refuse[g]   = group_cand_a1_q[g].valid && group_cand_a1_q[g].refuse;
      group_normal[g]   = group_cand_a1_q[g].valid && !group_cand_a1_q[g].refuse;
      group_positive[g] = group_normal[g] && group_cand_a1_q[g].positive;
      group_ready[g]    = group_normal[g] && group_cand_a1_q[g].ready;
    end
  end

  // refusals first, then groups with a positive slot, then with a slot positive after a refill
  assign refuse_first = rotate_group(group_refuse, refuse_ptr_mask_q);
  assign any_positive = |group_positive;
  assign any_ready = |group_ready;

  always_comb begin
    if (any_positive) begin
      normal_first = rotate_group(group_positive, normal_ptr_mask_q);
    end else if (any_ready) begin
      normal_first = rotate_group(group_ready, normal_ptr_mask_q);
    end else begin
      normal_first = rotate_group(group_normal, normal_ptr_mask_q);
    end
  end

  always_comb begin
    logic [NUM_GROUPS-1:0] take;
    take = (|group_refuse) ? refuse_first : normal_first;
    cand_a1 = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      cand_a1 |= take[g] ? group_cand_a1_q[g] : '0;
    end
    cand_a1.positive = !(|group_refuse) && any_positive;
    cand_a1.ready = !(|group_refuse) && any_ready;
    cand_a1.alone = !(|group_refuse) && cand_a1.alone &&
        ((group_normal & (group_normal - 1'b1)) == '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      source_cand_a2_q  <= '0;
      refuse_ptr_mask_q <= '1;
      normal_ptr_mask_q <= '1;
    end else begin
      source_cand_a2_q <= cand_a1;
      if (|group_refuse) begin
        refuse_ptr_mask_q <= ~((refuse_first - 1'b1) | refuse_first);
      end else if (|group_normal) begin
        normal_ptr_mask_q <= ~((normal_first - 1'b1) | normal_first);
      end
    end
  end

endmodule
