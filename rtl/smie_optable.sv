module smie_optable
  import smie_pkg::*;
  import smie_list_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    output logic [TIME_W-1:0] optable_ingress_time,

    // arrivals, ports 0..3 then the maintenance source
    input  logic      [NUM_SRCS-1:0]             src_optable_req_valid,
    input  smie_req_t [NUM_SRCS-1:0]             src_optable_req,
    output logic      [NUM_SRCS-1:0]             optable_src_req_ready,
    input  logic      [NUM_SRCS-1:0]             src_optable_next_valid,
    input  logic      [NUM_SRCS-1:0][TIME_W-1:0] src_optable_next_time,

    // slot state
    input logic [NUM_SLOTS-1:0]               keystore_optable_slot_closing,
    input logic [NUM_SLOTS-1:0][DOMAIN_W-1:0] keystore_optable_slot_domain,
    input logic [NUM_SLOTS-1:0][   GEN_W-1:0] keystore_optable_slot_gen,

    // write-backs of stale correction jobs, by job in and by slot out
    input  logic [NUM_DOMAINS-1:0] search_optable_job_stale,
    output logic [  NUM_SLOTS-1:0] optable_arb_wback_stale,

    // appends of lanes w, m0 and m1
    output logic       [2:0] optable_arb_append_valid,
    output smie_list_t [2:0] optable_arb_append_list,

    // pick from the arbiter
    input logic       arb_optable_pick_valid,
    input smie_list_t arb_optable_pick_list,
    input logic       arb_optable_pick_refuse,

    // granted operations
    output logic      optable_tweak_grant_valid,
    output smie_ctx_t optable_tweak_grant,
    output logic      optable_refuse_valid,
    output smie_ctx_t optable_refuse,

    // completions
    input logic            dnport_optable_cpl_rd_valid,
    input logic [OP_W-1:0] dnport_optable_cpl_rd_op,
    input logic            dnport_optable_cpl_wr_valid,
    input logic [OP_W-1:0] dnport_optable_cpl_wr_op,
    input logic            wpath_optable_cpl_valid,
    input logic [OP_W-1:0] wpath_optable_cpl_op,

    // release query
    input  logic [NUM_SLOTS-1:0] maint_optable_slot_pending,
    input  logic [   SLOT_W-1:0] keystore_optable_query_slot,
    output logic                 optable_keystore_slot_live
);

  // list indices concatenate the source and the slot, and entry indices fill OP_W
  if ((NUM_SLOTS != 2 ** SLOT_W) || (NUM_OPS != 2 ** OP_W)) begin : g_size_error
    $error("NUM_SLOTS and NUM_OPS must be powers of two");
  end

  localparam int unsigned NUM_CPL = 4;
  localparam int unsigned ID_KEY_W = SRC_W + 1 + ID_W;
  localparam int unsigned LANE_WAKE = 0;
  localparam int unsigned NUM_LANES = 2;

  // entry fields
  logic          [      LINE_W-1:0]                   entry_line_q                 [NUM_OPS];
  logic          [       SRC_W-1:0]                   entry_src_q                  [NUM_OPS];
  logic          [       TRK_W-1:0]                   entry_trk_q                  [NUM_OPS];
  logic          [      SLOT_W-1:0]                   entry_slot_q                 [NUM_OPS];
  smie_op_kind_e [     NUM_OPS-1:0]                   entry_kind_q;
  logic          [    ID_KEY_W-1:0]                   entry_id_key_q               [NUM_OPS];
  smie_list_t                                         entry_list_q                 [NUM_OPS];
  logic          [        OP_W-1:0]                   entry_hazard_succ_q          [NUM_OPS];
  logic          [        OP_W-1:0]                   entry_id_succ_q              [NUM_OPS];

  // entry flags
  logic          [     NUM_OPS-1:0]                   entry_valid_q;
  logic          [     NUM_OPS-1:0]                   entry_hazard_wait_q;
  logic          [     NUM_OPS-1:0]                   entry_id_wait_q;
  logic          [     NUM_OPS-1:0]                   entry_id_append_q;
  logic          [     NUM_OPS-1:0]                   entry_queued_q;
  logic          [     NUM_OPS-1:0]                   entry_granted_q;
  logic          [     NUM_OPS-1:0]                   entry_refuse_q;
  logic          [     NUM_OPS-1:0]                   entry_line_tail_q;
  logic          [     NUM_OPS-1:0]                   entry_id_tail_q;
  logic          [     NUM_OPS-1:0]                   entry_hazard_succ_valid_q;
  logic          [     NUM_OPS-1:0]                   entry_id_succ_valid_q;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [     NUM_OPS-1:0]                   entry_pending_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [     NUM_OPS-1:0]                   entry_pending_set;
  logic          [     NUM_OPS-1:0]                   entry_hazard_wait_next;
  logic          [     NUM_OPS-1:0]                   entry_id_wait_next;

  // merge stage 0
  logic          [   NUM_LANES-1:0]                   merge_valid_m0_q;
  // the arrival stamp only orders the merge
  /* verilator lint_off UNUSEDSIGNAL */
  smie_req_t     [   NUM_LANES-1:0]                   merge_req_m0_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [   NUM_LANES-1:0][        OP_W-1:0] merge_op_m0_q;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [   NUM_LANES-1:0]                   alloc_valid_q;
  logic          [   NUM_LANES-1:0][        OP_W-1:0] alloc_op_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [   NUM_LANES-1:0][    ID_KEY_W-1:0] merge_id_key_m0;
  logic          [   NUM_LANES-1:0]                   merge_id_linked_m0;
  logic          [   NUM_LANES-1:0][     NUM_OPS-1:0] merge_line_match_m0;
  logic          [   NUM_LANES-1:0][     NUM_OPS-1:0] merge_id_match_m0;
  logic          [   NUM_LANES-1:0][        OP_W-1:0] merge_line_match_op_m0;
  logic          [   NUM_LANES-1:0][        OP_W-1:0] merge_id_match_op_m0;
  logic          [   NUM_LANES-1:0][   NUM_LANES-1:0] merge_line_forward_m0;
  logic          [   NUM_LANES-1:0][   NUM_LANES-1:0] merge_id_forward_m0;
  logic          [   NUM_LANES-1:0]                   merge_refuse_m0;
  smie_list_t    [   NUM_LANES-1:0]                   merge_list_m0;

  // merge stage 1
  logic          [   NUM_LANES-1:0]                   merge_valid_m1_q;
  logic          [   NUM_LANES-1:0][        OP_W-1:0] merge_op_m1_q;
  smie_op_kind_e [   NUM_LANES-1:0]                   merge_kind_m1_q;
  logic          [   NUM_LANES-1:0][       SRC_W-1:0] merge_src_m1_q;
  logic          [   NUM_LANES-1:0][       TRK_W-1:0] merge_trk_m1_q;
  logic          [   NUM_LANES-1:0][      SLOT_W-1:0] merge_slot_m1_q;
  logic          [   NUM_LANES-1:0][      LINE_W-1:0] merge_line_m1_q;
  logic          [   NUM_LANES-1:0][    ID_KEY_W-1:0] merge_id_key_m1_q;
  logic          [   NUM_LANES-1:0]                   merge_id_linked_m1_q;
  logic          [   NUM_LANES-1:0]                   merge_refuse_m1_q;
  smie_list_t    [   NUM_LANES-1:0]                   merge_list_m1_q;
  logic          [   NUM_LANES-1:0][LIST_INDEX_W-1:0] merge_index_m1_q;
  logic          [   NUM_LANES-1:0]                   merge_hazard_pred_valid_m1_q;
  logic          [   NUM_LANES-1:0][        OP_W-1:0] merge_hazard_pred_m1_q;
  logic          [   NUM_LANES-1:0]                   merge_id_pred_valid_m1_q;
  logic          [   NUM_LANES-1:0][        OP_W-1:0] merge_id_pred_m1_q;
  logic          [   NUM_LANES-1:0]                   merge_hazard_wait_m1;
  logic          [   NUM_LANES-1:0]                   merge_id_wait_m1;
  logic          [   NUM_LANES-1:0]                   merge_id_same_list_m1;
  logic          [   NUM_LANES-1:0]                   merge_id_pending_m1;
  logic          [   NUM_LANES-1:0]                   merge_append_m1;
  logic          [   NUM_LANES-1:0]                   merge_pending_m1;
  logic          [   NUM_LANES-1:0][     NUM_OPS-1:0] merge_vec_m1;
  logic          [     NUM_OPS-1:0]                   merge_written_m1;
  logic          [     NUM_OPS-1:0]                   merge_hazard_set_m1;
  logic          [     NUM_OPS-1:0]                   merge_id_set_m1;
  logic          [     NUM_OPS-1:0]                   merge_id_append_set_m1;
  logic          [     NUM_OPS-1:0]                   merge_queued_set_m1;
  logic          [     NUM_OPS-1:0]                   merge_refuse_set_m1;
  logic          [     NUM_OPS-1:0]                   merge_id_linked_set_m1;
  logic          [     NUM_OPS-1:0]                   merge_line_pred_m1;
  logic          [     NUM_OPS-1:0]                   merge_id_pred_m1;
  logic          [     NUM_OPS-1:0]                   merge_hazard_succ_set_m1;
  logic          [     NUM_OPS-1:0]                   merge_id_succ_set_m1;

  // completions, registered, refusals looped back from g1
  logic          [     NUM_CPL-1:0]                   cpl_valid_c1_q;
  logic          [     NUM_CPL-1:0][        OP_W-1:0] cpl_op_c1_q;
  logic          [     NUM_OPS-1:0]                   cpl_vec_c1;
  logic          [     NUM_OPS-1:0]                   hazard_clear_c1;

  // grant stages
  logic                                               pick_valid_g0;
  logic          [        OP_W-1:0]                   pick_op_g0;
  logic          [     NUM_OPS-1:0]                   pick_vec_g0;
  logic                                               grant_valid_g1_q;
  logic                                               grant_refuse_g1_q;
  logic          [        OP_W-1:0]                   grant_op_g1_q;
  logic          [LIST_INDEX_W-1:0]                   pick_index_g0;
  logic          [LIST_INDEX_W-1:0]                   grant_index_g1_q;
  logic          [     NUM_OPS-1:0]                   id_clear_g1;
  smie_ctx_t                                          grant_ctx_g1;
  logic          [      SLOT_W-1:0]                   grant_slot_g1;

  // wake stages
  logic                                               wake_fast_valid_w0;
  logic          [        OP_W-1:0]                   wake_fast_op_w0;
  logic          [     NUM_OPS-1:0]                   wake_fast_vec_w0;
  logic                                               wake_valid_w1_q;
  logic          [        OP_W-1:0]                   wake_op_w1_q;
  logic                                               wake_valid_w2_q;
  logic          [        OP_W-1:0]                   wake_op_w2_q;
  smie_list_t                                         wake_list_w2_q;
  logic          [LIST_INDEX_W-1:0]                   wake_index_w2_q;
  logic          [     NUM_OPS-1:0]                   id_clear_w1;
  logic                                               id_release_g1;
  logic                                               id_release_w1;
  logic          [     NUM_OPS-1:0]                   wake_vec_w2;

  // release query
  logic          [      SLOT_W-1:0]                   query_slot_q;
  logic          [     NUM_OPS-1:0]                   query_match;
  logic                                               query_maint_merge;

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

  function automatic logic [NUM_OPS-1:0] decode_op(logic valid, logic [OP_W-1:0] op);
    logic [NUM_OPS-1:0] vec;
    vec = '0;
    vec[op] = valid;
    return vec;
  endfunction

  // arrival clock
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      optable_ingress_time <= '0;
    end else begin
      optable_ingress_time <= optable_ingress_time + 1'b1;
    end
  end

  smie_optable_merge u_merge (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .optable_ingress_time  (optable_ingress_time),
      .src_optable_req_valid (src_optable_req_valid),
      .src_optable_req       (src_optable_req),
      .optable_src_req_ready (optable_src_req_ready),
      .src_optable_next_valid(src_optable_next_valid),
      .src_optable_next_time (src_optable_next_time),
      .entry_valid_q         (entry_valid_q),
      .merge_valid_m1_q      (merge_valid_m1_q),
      .merge_op_m1_q         (merge_op_m1_q),
      .merge_valid_m0_q      (merge_valid_m0_q),
      .merge_req_m0_q        (merge_req_m0_q),
      .merge_op_m0_q         (merge_op_m0_q),
      .alloc_valid_q         (alloc_valid_q),
      .alloc_op_q            (alloc_op_q)
  );

  // merge stage 0, compare each lane with the line and id tails
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      merge_id_linked_m0[l] = op_is_upstream_write(merge_req_m0_q[l].kind) ||
          (merge_req_m0_q[l].kind == OP_READ);
      merge_id_key_m0[l] = {
        merge_req_m0_q[l].src, merge_req_m0_q[l].kind == OP_READ, merge_req_m0_q[l].axi_id
      };
      for (int i = 0; i < NUM_OPS; i++) begin
        merge_line_match_m0[l][i] = entry_valid_q[i] && entry_line_tail_q[i] &&
            !cpl_vec_c1[i] && (entry_line_q[i] == merge_req_m0_q[l].line);
        merge_id_match_m0[l][i] = entry_id_tail_q[i] && (entry_id_key_q[i] == merge_id_key_m0[l]);
      end
    end
  end

  // An arrival one stage ahead is younger than every tail of the table. The lanes of stage 1
  // differ in line and source, so at most one of them matches on the line and one on the id.
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      for (int k = 0; k < NUM_LANES; k++) begin
        merge_line_forward_m0[l][k] = merge_valid_m1_q[k] &&
            (merge_line_m1_q[k] == merge_req_m0_q[l].line);
        merge_id_forward_m0[l][k] = merge_valid_m1_q[k] && merge_id_linked_m1_q[k] &&
            (merge_id_key_m1_q[k] == merge_id_key_m0[l]);
      end
    end
  end

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_match_op
    assign merge_line_match_op_m0[l] = encode_op(merge_line_match_m0[l]);
    assign merge_id_match_op_m0[l]   = encode_op(merge_id_match_m0[l]);
  end

  // the refused mark and the list, one cycle after the arrival is accepted
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      merge_refuse_m0[l] = keystore_optable_slot_closing[merge_req_m0_q[l].slot];
      merge_list_m0[l] = merge_refuse_m0[l] ? refuse_list(
        merge_req_m0_q[l].src
      ) :
      '{
          refuse: 1'b0,
          class_index: op_class(merge_req_m0_q[l].kind),
          src: merge_req_m0_q[l].src,
          slot: merge_req_m0_q[l].slot
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_valid_m1_q <= '0;
    end else begin
      merge_valid_m1_q <= merge_valid_m0_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < NUM_LANES; l++) begin
      if (merge_valid_m0_q[l]) begin
        merge_op_m1_q[l] <= merge_op_m0_q[l];
        merge_kind_m1_q[l] <= merge_req_m0_q[l].kind;
        merge_src_m1_q[l] <= merge_req_m0_q[l].src;
        merge_trk_m1_q[l] <= merge_req_m0_q[l].trk;
        merge_slot_m1_q[l] <= merge_req_m0_q[l].slot;
        merge_line_m1_q[l] <= merge_req_m0_q[l].line;
        merge_id_key_m1_q[l] <= merge_id_key_m0[l];
        merge_id_linked_m1_q[l] <= merge_id_linked_m0[l];
        merge_refuse_m1_q[l] <= merge_refuse_m0[l];
        merge_list_m1_q[l] <= merge_list_m0[l];
        merge_index_m1_q[l] <= list_index(merge_list_m0[l]);
        merge_hazard_pred_valid_m1_q[l] <= (|merge_line_forward_m0[l]) || (|merge_line_match_m0[l]);
        merge_hazard_pred_m1_q[l] <= merge_line_forward_m0[l][1] ? merge_op_m1_q[1] :
            merge_line_forward_m0[l][0] ? merge_op_m1_q[0] : merge_line_match_op_m0[l];
        merge_id_pred_valid_m1_q[l] <= merge_id_linked_m0[l] &&
            ((|merge_id_forward_m0[l]) || (|merge_id_match_m0[l]));
        merge_id_pred_m1_q[l] <= merge_id_forward_m0[l][1] ? merge_op_m1_q[1] :
            merge_id_forward_m0[l][0] ? merge_op_m1_q[0] : merge_id_match_op_m0[l];
      end
    end
  end

  // merge stage 1, links from the registered state of the predecessors
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      merge_hazard_wait_m1[l] = merge_hazard_pred_valid_m1_q[l] &&
          !cpl_vec_c1[merge_hazard_pred_m1_q[l]];
      merge_id_same_list_m1[l] = entry_list_q[merge_id_pred_m1_q[l]] == merge_list_m1_q[l];
    end
  end

  // A same-list predecessor in w1 has released its successor already, so the new entry takes
  // no link but goes through the wake stages behind it.
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      logic [OP_W-1:0] pred;
      pred = merge_id_pred_m1_q[l];
      merge_id_wait_m1[l]    = 1'b0;
      merge_id_pending_m1[l] = 1'b0;
      if (merge_id_pred_valid_m1_q[l] && !entry_granted_q[pred]) begin
        if (!merge_id_same_list_m1[l]) begin
          merge_id_wait_m1[l] = 1'b1;
        end else if (entry_queued_q[pred] || (wake_valid_w2_q && (wake_op_w2_q == pred))) begin
          merge_id_wait_m1[l] = 1'b0;
        end else if (wake_valid_w1_q && (wake_op_w1_q == pred)) begin
          merge_id_pending_m1[l] = 1'b1;
        end else begin
          merge_id_wait_m1[l] = 1'b1;
        end
      end
      merge_append_m1[l] = merge_valid_m1_q[l] && !merge_hazard_wait_m1[l] &&
          !merge_id_wait_m1[l] && !merge_id_pending_m1[l];
      merge_pending_m1[l] = merge_valid_m1_q[l] && !merge_hazard_wait_m1[l] &&
          !merge_id_wait_m1[l] && merge_id_pending_m1[l];
      merge_vec_m1[l] = decode_op(merge_valid_m1_q[l], merge_op_m1_q[l]);
    end
  end

  assign merge_written_m1 = merge_vec_m1[0] | merge_vec_m1[1];

  always_ff @(posedge clk) begin
    for (int l = 0; l < NUM_LANES; l++) begin
      if (merge_valid_m1_q[l]) begin
        entry_line_q[merge_op_m1_q[l]]   <= merge_line_m1_q[l];
        entry_src_q[merge_op_m1_q[l]]    <= merge_src_m1_q[l];
        entry_trk_q[merge_op_m1_q[l]]    <= merge_trk_m1_q[l];
        entry_slot_q[merge_op_m1_q[l]]   <= merge_slot_m1_q[l];
        entry_kind_q[merge_op_m1_q[l]]   <= merge_kind_m1_q[l];
        entry_id_key_q[merge_op_m1_q[l]] <= merge_id_key_m1_q[l];
        entry_list_q[merge_op_m1_q[l]]   <= merge_list_m1_q[l];
      end
      if (merge_valid_m1_q[l] && merge_hazard_wait_m1[l]) begin
        entry_hazard_succ_q[merge_hazard_pred_m1_q[l]] <= merge_op_m1_q[l];
      end
      if (merge_valid_m1_q[l] && merge_id_wait_m1[l]) begin
        entry_id_succ_q[merge_id_pred_m1_q[l]] <= merge_op_m1_q[l];
      end
    end
  end

  // completions
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_valid_c1_q <= '0;
    end else begin
      cpl_valid_c1_q <= {
        grant_valid_g1_q && grant_refuse_g1_q,
        wpath_optable_cpl_valid,
        dnport_optable_cpl_wr_valid,
        dnport_optable_cpl_rd_valid
      };
    end
  end

  always_ff @(posedge clk) begin
    cpl_op_c1_q <= {
      grant_op_g1_q, wpath_optable_cpl_op, dnport_optable_cpl_wr_op, dnport_optable_cpl_rd_op
    };
  end

  always_comb begin
    cpl_vec_c1      = '0;
    hazard_clear_c1 = '0;
    for (int k = 0; k < NUM_CPL; k++) begin
      cpl_vec_c1 |= decode_op(cpl_valid_c1_q[k], cpl_op_c1_q[k]);
      hazard_clear_c1 |= decode_op(
          cpl_valid_c1_q[k] && entry_hazard_succ_valid_q[cpl_op_c1_q[k]],
          entry_hazard_succ_q[cpl_op_c1_q[k]]
      );
    end
  end

  // grant stage g0
  assign pick_valid_g0 = arb_optable_pick_valid;
  assign pick_index_g0 = list_index(arb_optable_pick_list);
  assign pick_vec_g0   = decode_op(pick_valid_g0, pick_op_g0);

  smie_optable_lists u_lists (
      .clk                  (clk),
      .rst_n                (rst_n),
      .wake_append_valid_w2 (wake_valid_w2_q),
      .wake_append_op_w2    (wake_op_w2_q),
      .wake_append_index_w2 (wake_index_w2_q),
      .merge_append_valid_m1(merge_append_m1),
      .merge_append_op_m1   (merge_op_m1_q),
      .merge_append_index_m1(merge_index_m1_q),
      .pick_index_g0        (pick_index_g0),
      .pick_op_g0           (pick_op_g0),
      .grant_valid_g1_q     (grant_valid_g1_q),
      .grant_op_g1_q        (grant_op_g1_q),
      .grant_index_g1_q     (grant_index_g1_q)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_valid_g1_q <= 1'b0;
    end else begin
      grant_valid_g1_q <= pick_valid_g0;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid_g0) begin
      grant_op_g1_q     <= pick_op_g0;
      grant_index_g1_q  <= pick_index_g0;
      grant_refuse_g1_q <= arb_optable_pick_refuse;
    end
  end

  // g1 releases an id successor of another list
  assign id_release_g1 = grant_valid_g1_q && entry_id_succ_valid_q[grant_op_g1_q] &&
      !entry_id_append_q[entry_id_succ_q[grant_op_g1_q]];
  assign id_clear_g1 = decode_op(id_release_g1, entry_id_succ_q[grant_op_g1_q]);

  // w1 releases an id successor of the same list, which w0 takes next unless it also waits
  // for a hazard
  assign wake_fast_op_w0 = entry_id_succ_q[wake_op_w1_q];
  assign id_release_w1 = wake_valid_w1_q && entry_id_succ_valid_q[wake_op_w1_q] &&
      entry_id_append_q[wake_fast_op_w0];
  assign id_clear_w1 = decode_op(id_release_w1, wake_fast_op_w0);
  assign wake_fast_valid_w0 = id_release_w1 && !entry_hazard_wait_q[wake_fast_op_w0];
  assign wake_fast_vec_w0 = decode_op(wake_fast_valid_w0, wake_fast_op_w0);
  assign wake_vec_w2 = decode_op(wake_valid_w2_q, wake_op_w2_q);

  // waits, and the entries that become pending
  assign entry_hazard_wait_next = entry_hazard_wait_q & ~hazard_clear_c1;
  assign entry_id_wait_next = entry_id_wait_q & ~id_clear_g1 & ~id_clear_w1;
  always_comb begin
    entry_pending_set = (entry_hazard_wait_q | entry_id_wait_q) &
        ~(entry_hazard_wait_next | entry_id_wait_next) & ~wake_fast_vec_w0;
    merge_hazard_set_m1 = '0;
    merge_id_set_m1 = '0;
    merge_id_append_set_m1 = '0;
    merge_queued_set_m1 = '0;
    merge_refuse_set_m1 = '0;
    merge_id_linked_set_m1 = '0;
    merge_line_pred_m1 = '0;
    merge_id_pred_m1 = '0;
    merge_hazard_succ_set_m1 = '0;
    merge_id_succ_set_m1 = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      entry_pending_set |= merge_pending_m1[l] ? merge_vec_m1[l] : '0;
      merge_hazard_set_m1 |= merge_hazard_wait_m1[l] ? merge_vec_m1[l] : '0;
      merge_id_set_m1 |= merge_id_wait_m1[l] ? merge_vec_m1[l] : '0;
      merge_id_append_set_m1 |= (merge_id_wait_m1[l] && merge_id_same_list_m1[l]) ?
          merge_vec_m1[l] : '0;
      merge_queued_set_m1 |= merge_append_m1[l] ? merge_vec_m1[l] : '0;
      merge_refuse_set_m1 |= merge_refuse_m1_q[l] ? merge_vec_m1[l] : '0;
      merge_id_linked_set_m1 |= merge_id_linked_m1_q[l] ? merge_vec_m1[l] : '0;
      merge_line_pred_m1 |= decode_op(
          merge_valid_m1_q[l] && merge_hazard_pred_valid_m1_q[l], merge_hazard_pred_m1_q[l]
      );
      merge_id_pred_m1 |= decode_op(
          merge_valid_m1_q[l] && merge_id_pred_valid_m1_q[l], merge_id_pred_m1_q[l]
      );
      merge_hazard_succ_set_m1 |= decode_op(
          merge_valid_m1_q[l] && merge_hazard_wait_m1[l], merge_hazard_pred_m1_q[l]
      );
      merge_id_succ_set_m1 |= decode_op(
          merge_valid_m1_q[l] && merge_id_wait_m1[l], merge_id_pred_m1_q[l]
      );
    end
  end

  smie_optable_wake u_wake (
      .clk               (clk),
      .rst_n             (rst_n),
      .entry_pending_set (entry_pending_set),
      .wake_fast_valid_w0(wake_fast_valid_w0),
      .wake_fast_op_w0   (wake_fast_op_w0),
      .entry_list_q      (entry_list_q),
      .entry_pending_q   (entry_pending_q),
      .wake_valid_w1_q   (wake_valid_w1_q),
      .wake_op_w1_q      (wake_op_w1_q),
      .wake_valid_w2_q   (wake_valid_w2_q),
      .wake_op_w2_q      (wake_op_w2_q),
      .wake_list_w2_q    (wake_list_w2_q),
      .wake_index_w2_q   (wake_index_w2_q)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q             <= '0;
      entry_hazard_wait_q       <= '0;
      entry_id_wait_q           <= '0;
      entry_id_append_q         <= '0;
      entry_queued_q            <= '0;
      entry_granted_q           <= '0;
      entry_refuse_q            <= '0;
      entry_line_tail_q         <= '0;
      entry_id_tail_q           <= '0;
      entry_hazard_succ_valid_q <= '0;
      entry_id_succ_valid_q     <= '0;
    end else begin
      entry_valid_q <= (entry_valid_q & ~cpl_vec_c1) | merge_written_m1;
      entry_hazard_wait_q <= (entry_hazard_wait_next & ~merge_written_m1) | merge_hazard_set_m1;
      entry_id_wait_q <= (entry_id_wait_next & ~merge_written_m1) | merge_id_set_m1;
      entry_id_append_q <= (entry_id_append_q & ~merge_written_m1) | merge_id_append_set_m1;
      entry_queued_q <= (entry_queued_q & ~pick_vec_g0) | wake_vec_w2 | merge_queued_set_m1;
      entry_granted_q <= (entry_granted_q & ~cpl_vec_c1) | pick_vec_g0;
      entry_refuse_q <= (entry_refuse_q & ~merge_written_m1) | merge_refuse_set_m1;
      entry_line_tail_q <= (entry_line_tail_q & ~cpl_vec_c1 & ~merge_line_pred_m1) |
          merge_written_m1;
      entry_id_tail_q <= (entry_id_tail_q & ~pick_vec_g0 & ~merge_id_pred_m1) |
          merge_id_linked_set_m1;
      entry_hazard_succ_valid_q <= (entry_hazard_succ_valid_q & ~cpl_vec_c1 & ~merge_written_m1) |
          merge_hazard_succ_set_m1;
      entry_id_succ_valid_q <= (entry_id_succ_valid_q & ~merge_written_m1 & ~decode_op(
          id_release_g1, grant_op_g1_q
      ) & ~decode_op(
          id_release_w1, wake_op_w1_q
      )) | merge_id_succ_set_m1;
    end
  end

  // appends, counted by the arbiter at the same edge
  assign optable_arb_append_valid[LANE_WAKE] = wake_valid_w2_q;
  assign optable_arb_append_list[LANE_WAKE]  = wake_list_w2_q;

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_append
    assign optable_arb_append_valid[LANE_WAKE+1+l] = merge_append_m1[l];
    assign optable_arb_append_list[LANE_WAKE+1+l]  = merge_list_m1_q[l];
  end

  // job of the ungranted unmarked write-back of each slot
  logic [NUM_SLOTS-1:0][DOMAIN_W-1:0] wback_job_q;
  logic [NUM_LANES-1:0]               wback_record_m1;

  // Only the search issues write-backs, one per job at a time, and a release waits for them,
  // so the last unmarked write-back merged for a slot is the only one that can be in its list.
  // Only the lane that carries the maintenance source can record one.
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      wback_record_m1[l] = merge_valid_m1_q[l] && (merge_kind_m1_q[l] == OP_WBACK) &&
          !merge_refuse_m1_q[l];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wback_job_q <= '0;
    end else begin
      for (int l = 0; l < NUM_LANES; l++) begin
        if (wback_record_m1[l]) begin
          wback_job_q[merge_slot_m1_q[l]] <= merge_trk_m1_q[l][DOMAIN_W-1:0];
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      optable_arb_wback_stale[s] = search_optable_job_stale[wback_job_q[s]];
    end
  end

  // context with the domain and generation of this cycle
  assign grant_slot_g1 = entry_slot_q[grant_op_g1_q];

  always_comb begin
    grant_ctx_g1        = '0;
    grant_ctx_g1.kind   = entry_kind_q[grant_op_g1_q];
    grant_ctx_g1.src    = entry_src_q[grant_op_g1_q];
    grant_ctx_g1.trk    = entry_trk_q[grant_op_g1_q];
    grant_ctx_g1.slot   = grant_slot_g1;
    grant_ctx_g1.domain = keystore_optable_slot_domain[grant_slot_g1];
    grant_ctx_g1.gen    = keystore_optable_slot_gen[grant_slot_g1];
    grant_ctx_g1.line   = entry_line_q[grant_op_g1_q];
    grant_ctx_g1.op     = grant_op_g1_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      optable_tweak_grant_valid <= 1'b0;
      optable_refuse_valid      <= 1'b0;
    end else begin
      optable_tweak_grant_valid <= grant_valid_g1_q && !grant_refuse_g1_q;
      optable_refuse_valid      <= grant_valid_g1_q && grant_refuse_g1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (grant_valid_g1_q && !grant_refuse_g1_q) begin
      optable_tweak_grant <= grant_ctx_g1;
    end
    if (grant_valid_g1_q && grant_refuse_g1_q) begin
      optable_refuse <= grant_ctx_g1;
    end
  end

  // Release query. An upstream entry with the refused mark does not hold a release, so a master
  // that keeps naming the slot cannot stall it. Every maintenance operation does, also one not
  // yet merged, because its client issued it under the old binding.
  always_comb begin
    for (int i = 0; i < NUM_OPS; i++) begin
      query_match[i] = (entry_slot_q[i] == query_slot_q) &&
          (!entry_refuse_q[i] || (entry_src_q[i] == SRC_W'(SRC_MAINT)));
    end
  end

  always_comb begin
    query_maint_merge = 1'b0;
    for (int l = 0; l < NUM_LANES; l++) begin
      query_maint_merge |= merge_valid_m0_q[l] &&
          (merge_req_m0_q[l].src == SRC_W'(SRC_MAINT)) && (merge_req_m0_q[l].slot == query_slot_q);
      query_maint_merge |= merge_valid_m1_q[l] && (merge_src_m1_q[l] == SRC_W'(SRC_MAINT)) &&
          (merge_slot_m1_q[l] == query_slot_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      query_slot_q               <= '0;
      optable_keystore_slot_live <= 1'b0;
    end else begin
      query_slot_q <= keystore_optable_query_slot;
      optable_keystore_slot_live <= (|(query_match & entry_valid_q)) || query_maint_merge ||
          maint_optable_slot_pending[query_slot_q];
    end
  end

endmodule
