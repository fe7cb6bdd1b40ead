module smie_optable
  import smie_pkg::*;
#(
    localparam int unsigned NUM_CHANNELS = 2
) (
    input  logic              clk,
    input  logic              rst_n,
    output logic [TIME_W-1:0] optable_ingress_time,

    // arrivals, ports 0..3 then the maintenance source
    input  logic      [NUM_SRCS-1:0] src_optable_req_valid,
    input  smie_req_t [NUM_SRCS-1:0] src_optable_req,
    output logic      [NUM_SRCS-1:0] optable_src_req_ready,

    // slot state
    input logic [NUM_SLOTS-1:0]               keystore_optable_slot_closing,
    input logic [NUM_SLOTS-1:0][DOMAIN_W-1:0] keystore_optable_slot_domain,
    input logic [NUM_SLOTS-1:0][   GEN_W-1:0] keystore_optable_slot_gen,

    // write-backs of stale correction jobs, by slot
    input logic [NUM_SLOTS-1:0] search_optable_wback_stale,

    // queue heads
    output logic          [NUM_SRCS-1:0][NUM_SLOTS-1:0][NUM_CHANNELS-1:0] optable_arb_head_ready,
    output smie_op_kind_e [NUM_SRCS-1:0][NUM_SLOTS-1:0][NUM_CHANNELS-1:0] optable_arb_head_kind,
    output logic          [NUM_SRCS-1:0][NUM_SLOTS-1:0][NUM_CHANNELS-1:0] optable_arb_head_refuse,

    // pick from the arbiter
    input logic              arb_optable_pick_valid,
    input logic [ SRC_W-1:0] arb_optable_pick_src,
    input logic [SLOT_W-1:0] arb_optable_pick_slot,
    input logic              arb_optable_pick_channel,
    input logic              arb_optable_pick_refuse,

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
    input  logic [SLOT_W-1:0] keystore_optable_query_slot,
    output logic              optable_keystore_slot_live
);

  localparam int unsigned QUEUE_W = SRC_W + SLOT_W + 1;
  localparam int unsigned NUM_CPL = 4;
  localparam int unsigned NUM_WAKES = NUM_CPL + 1;
  localparam int unsigned WAKE_ID = NUM_CPL;
  localparam int unsigned ID_KEY_W = SRC_W + 1 + ID_W;
  localparam int unsigned CHANNEL_WRITE = 1;

  logic [NUM_SRCS-1:0][NUM_SLOTS-1:0][NUM_CHANNELS-1:0] queue_head_refuse;

  // entry state
  logic          [   LINE_W-1:0]              entry_line_q              [NUM_OPS];
  logic          [    SRC_W-1:0]              entry_src_q               [NUM_OPS];
  logic          [    TRK_W-1:0]              entry_trk_q               [NUM_OPS];
  logic          [   SLOT_W-1:0]              entry_slot_q              [NUM_OPS];
  smie_op_kind_e [  NUM_OPS-1:0]              entry_kind_q;
  logic          [ ID_KEY_W-1:0]              entry_id_key_q            [NUM_OPS];
  logic          [     OP_W-1:0]              entry_hazard_succ_q       [NUM_OPS];
  logic          [     OP_W-1:0]              entry_id_succ_q           [NUM_OPS];
  logic          [  NUM_OPS-1:0]              entry_valid_q;
  logic          [  NUM_OPS-1:0]              entry_hazard_wait_q;
  logic          [  NUM_OPS-1:0]              entry_id_wait_q;
  logic          [  NUM_OPS-1:0]              entry_refuse_q;
  logic          [  NUM_OPS-1:0]              entry_granted_q;
  logic          [  NUM_OPS-1:0]              entry_line_tail_q;
  logic          [  NUM_OPS-1:0]              entry_id_tail_q;
  logic          [  NUM_OPS-1:0]              entry_hazard_succ_valid_q;
  logic          [  NUM_OPS-1:0]              entry_id_succ_valid_q;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [  NUM_OPS-1:0]              entry_head_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [  NUM_OPS-1:0]              entry_hazard_wait_next;
  logic          [  NUM_OPS-1:0]              entry_id_wait_next;

  // merge stage
  logic                                       merge_valid_m1_q;
  // the arrival stamp only orders the merge
  /* verilator lint_off UNUSEDSIGNAL */
  smie_req_t                                  merge_req_m1_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [     OP_W-1:0]              merge_op_m1_q;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                       alloc_valid_q;
  logic          [     OP_W-1:0]              alloc_op_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [  NUM_OPS-1:0]              merge_vec_m1;
  logic          [  QUEUE_W-1:0]              merge_queue_m1;
  logic          [ ID_KEY_W-1:0]              merge_id_key_m1;
  logic                                       merge_id_linked_m1;
  logic          [  NUM_OPS-1:0]              merge_line_match_m1;
  logic          [  NUM_OPS-1:0]              merge_hazard_link_m1;
  logic          [  NUM_OPS-1:0]              merge_id_match_m1;
  logic          [  NUM_OPS-1:0]              merge_id_link_m1;
  logic                                       merge_hazard_wait_m1;
  logic                                       merge_id_wait_m1;
  logic                                       merge_refuse_m1;

  // completion stages
  logic          [  NUM_CPL-1:0]              cpl_valid_c1_q;
  logic          [  NUM_CPL-1:0][   OP_W-1:0] cpl_op_c1_q;
  logic          [  NUM_OPS-1:0]              cpl_vec_c1;
  logic          [  NUM_CPL-1:0]              hazard_wake_valid_c2_q;
  logic          [  NUM_CPL-1:0][   OP_W-1:0] hazard_wake_op_c2_q;
  logic          [  NUM_OPS-1:0]              hazard_wake_vec_c2;

  // pick and grant stages
  logic                                       pick_valid_g0;
  logic          [  QUEUE_W-1:0]              pick_queue_g0;
  logic          [     OP_W-1:0]              pick_op_g0;
  logic          [  NUM_OPS-1:0]              pick_vec_g0;
  logic                                       grant_valid_g1_q;
  logic                                       grant_refuse_g1_q;
  logic          [     OP_W-1:0]              grant_op_g1_q;
  logic                                       id_wake_valid_g1_q;
  logic          [     OP_W-1:0]              id_wake_op_g1_q;
  logic          [  NUM_OPS-1:0]              id_wake_vec_g1;
  smie_ctx_t                                  grant_ctx_g1;
  logic          [   SLOT_W-1:0]              grant_slot_g1;

  // queue wakes
  logic          [NUM_WAKES-1:0]              wake_valid;
  logic          [NUM_WAKES-1:0]              wake_is_id;
  logic          [NUM_WAKES-1:0][   OP_W-1:0] wake_op;
  logic          [NUM_WAKES-1:0][QUEUE_W-1:0] wake_queue;

  // release query
  logic          [   SLOT_W-1:0]              query_slot_q;
  logic          [  NUM_OPS-1:0]              query_match;

  // arrival clock
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      optable_ingress_time <= '0;
    end else begin
      optable_ingress_time <= optable_ingress_time + 1'b1;
    end
  end

  smie_optable_merge u_merge (
      .clk                  (clk),
      .rst_n                (rst_n),
      .src_optable_req_valid(src_optable_req_valid),
      .src_optable_req      (src_optable_req),
      .optable_src_req_ready(optable_src_req_ready),
      .entry_valid_q        (entry_valid_q),
      .merge_valid_m1_q     (merge_valid_m1_q),
      .merge_req_m1_q       (merge_req_m1_q),
      .merge_op_m1_q        (merge_op_m1_q),
      .alloc_valid_q        (alloc_valid_q),
      .alloc_op_q           (alloc_op_q)
  );

  // merge lookup against every live entry
  // reads and writes queue apart, the channels are not ordered against each other
  assign merge_queue_m1 = {
    merge_req_m1_q.src, merge_req_m1_q.slot, op_needs_wq(merge_req_m1_q.kind)
  };
  assign merge_id_linked_m1 = op_is_upstream_write(
      merge_req_m1_q.kind
  ) || (merge_req_m1_q.kind == OP_READ);
  assign merge_id_key_m1 = {
    merge_req_m1_q.src, merge_req_m1_q.kind == OP_READ, merge_req_m1_q.axi_id
  };
  assign merge_refuse_m1 = keystore_optable_slot_closing[merge_req_m1_q.slot];

  always_comb begin
    merge_vec_m1 = '0;
    merge_vec_m1[merge_op_m1_q] = merge_valid_m1_q;
  end

  always_comb begin
    for (int i = 0; i < NUM_OPS; i++) begin
      merge_line_match_m1[i] = merge_valid_m1_q && entry_line_tail_q[i] && entry_valid_q[i] &&
          (entry_line_q[i] == merge_req_m1_q.line);
      merge_id_match_m1[i] = entry_id_tail_q[i] && (entry_id_key_q[i] == merge_id_key_m1);
    end
  end

  // a predecessor completing or picked in this cycle no longer blocks
  always_comb begin
    merge_hazard_link_m1 = '0;
    merge_id_link_m1     = '0;
    if (merge_valid_m1_q) begin
      merge_hazard_link_m1 = merge_line_match_m1 & ~cpl_vec_c1;
      if (merge_id_linked_m1) begin
        for (int i = 0; i < NUM_OPS; i++) begin
          // a same-queue predecessor is already ahead in queue order
          merge_id_link_m1[i] = merge_id_match_m1[i] && !pick_vec_g0[i] &&
              (entry_slot_q[i] != merge_req_m1_q.slot);
        end
      end
    end
  end

  assign merge_hazard_wait_m1 = |merge_hazard_link_m1;
  assign merge_id_wait_m1     = |merge_id_link_m1;

  // entry fields
  always_ff @(posedge clk) begin
    if (merge_valid_m1_q) begin
      entry_line_q[merge_op_m1_q] <= merge_req_m1_q.line;
      entry_src_q[merge_op_m1_q] <= merge_req_m1_q.src;
      entry_trk_q[merge_op_m1_q] <= merge_req_m1_q.trk;
      entry_slot_q[merge_op_m1_q] <= merge_req_m1_q.slot;
      entry_kind_q[merge_op_m1_q] <= merge_req_m1_q.kind;
      entry_id_key_q[merge_op_m1_q] <= merge_id_key_m1;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_OPS; i++) begin
      if (merge_hazard_link_m1[i]) begin
        entry_hazard_succ_q[i] <= merge_op_m1_q;
      end
      if (merge_id_link_m1[i]) begin
        entry_id_succ_q[i] <= merge_op_m1_q;
      end
    end
  end

  // completions, registered, refusals looped back from the grant stage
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
    cpl_vec_c1 = '0;
    for (int k = 0; k < NUM_CPL; k++) begin
      if (cpl_valid_c1_q[k]) begin
        cpl_vec_c1[cpl_op_c1_q[k]] = 1'b1;
      end
    end
  end

  // hazard successor wake, one cycle after the completion
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hazard_wake_valid_c2_q <= '0;
    end else begin
      for (int k = 0; k < NUM_CPL; k++) begin
        hazard_wake_valid_c2_q[k] <= cpl_valid_c1_q[k] && entry_hazard_succ_valid_q[cpl_op_c1_q[k]];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < NUM_CPL; k++) begin
      hazard_wake_op_c2_q[k] <= entry_hazard_succ_q[cpl_op_c1_q[k]];
    end
  end

  always_comb begin
    hazard_wake_vec_c2 = '0;
    for (int k = 0; k < NUM_CPL; k++) begin
      if (hazard_wake_valid_c2_q[k]) begin
        hazard_wake_vec_c2[hazard_wake_op_c2_q[k]] = 1'b1;
      end
    end
  end

  // pick
  assign pick_valid_g0 = arb_optable_pick_valid;
  assign pick_queue_g0 = {arb_optable_pick_src, arb_optable_pick_slot, arb_optable_pick_channel};

  always_comb begin
    pick_vec_g0 = '0;
    pick_vec_g0[pick_op_g0] = pick_valid_g0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_valid_g1_q   <= 1'b0;
      id_wake_valid_g1_q <= 1'b0;
    end else begin
      grant_valid_g1_q   <= pick_valid_g0;
      id_wake_valid_g1_q <= pick_valid_g0 && entry_id_succ_valid_q[pick_op_g0];
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid_g0) begin
      grant_op_g1_q     <= pick_op_g0;
      grant_refuse_g1_q <= arb_optable_pick_refuse;
      id_wake_op_g1_q   <= entry_id_succ_q[pick_op_g0];
    end
  end

  always_comb begin
    id_wake_vec_g1 = '0;
    id_wake_vec_g1[id_wake_op_g1_q] = id_wake_valid_g1_q;
  end

  // entry flags
  assign entry_hazard_wait_next = entry_hazard_wait_q & ~hazard_wake_vec_c2;
  assign entry_id_wait_next     = entry_id_wait_q & ~id_wake_vec_g1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q             <= '0;
      entry_hazard_wait_q       <= '0;
      entry_id_wait_q           <= '0;
      entry_refuse_q            <= '0;
      entry_granted_q           <= '0;
      entry_line_tail_q         <= '0;
      entry_id_tail_q           <= '0;
      entry_hazard_succ_valid_q <= '0;
      entry_id_succ_valid_q     <= '0;
    end else begin
      entry_valid_q <= (entry_valid_q & ~cpl_vec_c1) | merge_vec_m1;
      entry_hazard_wait_q <= (entry_hazard_wait_next & ~merge_vec_m1) |
          (merge_hazard_wait_m1 ? merge_vec_m1 : '0);
      entry_id_wait_q <= (entry_id_wait_next & ~merge_vec_m1) |
          (merge_id_wait_m1 ? merge_vec_m1 : '0);
      entry_refuse_q <= (entry_refuse_q & ~merge_vec_m1) | (merge_refuse_m1 ? merge_vec_m1 : '0);
      entry_granted_q <= (entry_granted_q & ~merge_vec_m1) | pick_vec_g0;
      entry_line_tail_q <= (entry_line_tail_q & ~cpl_vec_c1 & ~merge_line_match_m1) | merge_vec_m1;
      entry_id_tail_q <= (entry_id_tail_q & ~pick_vec_g0 &
          ~(merge_valid_m1_q && merge_id_linked_m1 ? merge_id_match_m1 : '0)) |
          (merge_id_linked_m1 ? merge_vec_m1 : '0);
      entry_hazard_succ_valid_q <= (entry_hazard_succ_valid_q & ~merge_vec_m1) |
          merge_hazard_link_m1;
      entry_id_succ_valid_q <= (entry_id_succ_valid_q & ~merge_vec_m1) | merge_id_link_m1;
    end
  end

  // queues
  always_comb begin
    for (int k = 0; k < NUM_CPL; k++) begin
      wake_valid[k] = hazard_wake_valid_c2_q[k];
      wake_is_id[k] = 1'b0;
      wake_op[k]    = hazard_wake_op_c2_q[k];
    end
    wake_valid[WAKE_ID] = id_wake_valid_g1_q;
    wake_is_id[WAKE_ID] = 1'b1;
    wake_op[WAKE_ID]    = id_wake_op_g1_q;
    for (int k = 0; k < NUM_WAKES; k++) begin
      wake_queue[k] = {
        entry_src_q[wake_op[k]], entry_slot_q[wake_op[k]], op_needs_wq(entry_kind_q[wake_op[k]])
      };
    end
  end

  smie_optable_queues u_queues (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .merge_valid_m1_q       (merge_valid_m1_q),
      .merge_op_m1_q          (merge_op_m1_q),
      .merge_queue_m1         (merge_queue_m1),
      .merge_hazard_wait_m1   (merge_hazard_wait_m1),
      .merge_id_wait_m1       (merge_id_wait_m1),
      .merge_kind_m1          (merge_req_m1_q.kind),
      .merge_refuse_m1        (merge_refuse_m1),
      .pick_valid_g0          (pick_valid_g0),
      .pick_queue_g0          (pick_queue_g0),
      .pick_op_g0             (pick_op_g0),
      .entry_hazard_wait_next (entry_hazard_wait_next),
      .entry_id_wait_next     (entry_id_wait_next),
      .entry_kind             (entry_kind_q),
      .entry_refuse_q         (entry_refuse_q),
      .wake_valid             (wake_valid),
      .wake_is_id             (wake_is_id),
      .wake_op                (wake_op),
      .wake_queue             (wake_queue),
      .entry_head_q           (entry_head_q),
      .optable_arb_head_ready (optable_arb_head_ready),
      .optable_arb_head_kind  (optable_arb_head_kind),
      .optable_arb_head_refuse(queue_head_refuse)
  );

  // A slot has at most one correction job, so a stale flag per slot names its write-back. The
  // flag is final before the write-back can become ready, because every write that sets it is
  // ahead of the write-back in the line's order.
  always_comb begin
    optable_arb_head_refuse = queue_head_refuse;
    for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
      if (search_optable_wback_stale[slot]
          && (optable_arb_head_kind[SRC_MAINT][slot][CHANNEL_WRITE] == OP_WBACK)) begin
        optable_arb_head_refuse[SRC_MAINT][slot][CHANNEL_WRITE] = 1'b1;
      end
    end
  end

  // grant stage, domain and generation sampled here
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

  // release query, refuse-marked entries do not hold a release
  always_comb begin
    for (int i = 0; i < NUM_OPS; i++) begin
      query_match[i] = entry_slot_q[i] == query_slot_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      query_slot_q               <= '0;
      optable_keystore_slot_live <= 1'b0;
    end else begin
      query_slot_q               <= keystore_optable_query_slot;
      optable_keystore_slot_live <= |(query_match & entry_valid_q & ~entry_refuse_q);
    end
  end

endmodule
