module smie_ingress_order
  import smie_pkg::*;
#(
    parameter  int unsigned NUM   = 32,
    localparam int unsigned IDX_W = $clog2(NUM)
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic [  NUM-1:0]           trk_live,
    input  logic [  NUM-1:0][ID_W-1:0] trk_id,
    input  logic                       alloc_valid,
    input  logic [IDX_W-1:0]           alloc_idx,
    input  logic [ ID_W-1:0]           alloc_id,
    input  logic                       release_valid,
    input  logic [IDX_W-1:0]           release_idx,
    output logic [  NUM-1:0]           trk_blocked
);

  logic [  NUM-1:0]            tail_q;
  logic [  NUM-1:0]            has_pred_q;
  logic [  NUM-1:0][IDX_W-1:0] pred_q;
  logic [  NUM-1:0]            tail_match;
  logic                        tail_any;
  logic [IDX_W-1:0]            tail_idx;
  logic                        link_new;

  function automatic logic [NUM-1:0] index_bit_mask(input int unsigned index_bit);
    logic [NUM-1:0] mask;
    for (int t = 0; t < NUM; t++) begin
      mask[t] = ((t >> index_bit) & 1) != 0;
    end
    return mask;
  endfunction

  // youngest live tracker of the same id, at most one tracker per id is the tail
  always_comb begin
    for (int t = 0; t < NUM; t++) begin
      tail_match[t] = trk_live[t] && tail_q[t] && (trk_id[t] == alloc_id);
    end
    for (int b = 0; b < IDX_W; b++) begin
      tail_idx[b] = |(tail_match & index_bit_mask(b));
    end
    tail_any = |tail_match;
  end

  // a predecessor released in the allocation cycle no longer blocks
  assign link_new = alloc_valid && tail_any && !(release_valid && (release_idx == tail_idx));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q <= '0;
    end else begin
      for (int t = 0; t < NUM; t++) begin
        if (alloc_valid && (alloc_idx == IDX_W'(t))) begin
          tail_q[t] <= 1'b1;
        end else if (alloc_valid && tail_match[t]) begin
          tail_q[t] <= 1'b0;
        end else if (release_valid && (release_idx == IDX_W'(t))) begin
          tail_q[t] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      has_pred_q <= '0;
    end else begin
      for (int t = 0; t < NUM; t++) begin
        if (alloc_valid && (alloc_idx == IDX_W'(t))) begin
          has_pred_q[t] <= link_new;
        end else if (release_valid && has_pred_q[t] && (pred_q[t] == release_idx)) begin
          has_pred_q[t] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < NUM; t++) begin
      if (alloc_valid && (alloc_idx == IDX_W'(t))) begin
        pred_q[t] <= tail_idx;
      end
    end
  end

  assign trk_blocked = has_pred_q;

endmodule
