module smie_arb
  import smie_pkg::*;
#(
    localparam int unsigned NUM_CHANNELS = 2
) (
    input logic clk,
    input logic rst_n,

    // queue heads
    input logic          [NUM_SRCS-1:0][NUM_SLOTS-1:0][NUM_CHANNELS-1:0] optable_arb_head_ready,
    input smie_op_kind_e [NUM_SRCS-1:0][NUM_SLOTS-1:0][NUM_CHANNELS-1:0] optable_arb_head_kind,
    input logic          [NUM_SRCS-1:0][NUM_SLOTS-1:0][NUM_CHANNELS-1:0] optable_arb_head_refuse,

    // slot state
    input logic [NUM_SLOTS-1:0]               keystore_arb_slot_usable,
    input logic [NUM_SLOTS-1:0]               keystore_arb_slot_hold,
    input logic [NUM_SLOTS-1:0][WEIGHT_W-1:0] keystore_arb_slot_weight,
    input logic [NUM_SLOTS-1:0][   CAP_W-1:0] keystore_arb_slot_max_rd,
    input logic [NUM_SLOTS-1:0][   CAP_W-1:0] keystore_arb_slot_max_wr,
    input logic                               keystore_arb_tweak_block,
    input logic [ NUM_SRCS-1:0][WEIGHT_W-1:0] regs_arb_src_weight,

    // credit returns
    input logic [1:0] wpath_arb_wq_credit,
    input logic       wpath_arb_wtag_credit,
    input logic       dnport_arb_ar_credit,

    // upstream answers of counted operations
    input logic [NUM_PORTS-1:0]             ingress_arb_rdone_valid,
    input logic [NUM_PORTS-1:0][SLOT_W-1:0] ingress_arb_rdone_slot,
    input logic [NUM_PORTS-1:0]             ingress_arb_bdone_valid,
    input logic [NUM_PORTS-1:0][SLOT_W-1:0] ingress_arb_bdone_slot,

    // pick
    output logic                       arb_optable_pick_valid,
    output logic          [ SRC_W-1:0] arb_optable_pick_src,
    output logic          [SLOT_W-1:0] arb_optable_pick_slot,
    output logic                       arb_optable_pick_channel,
    output logic                       arb_optable_pick_refuse,
    output smie_op_kind_e              arb_optable_pick_kind
);

  localparam int unsigned SRC_QUEUES = NUM_SLOTS * NUM_CHANNELS;
  localparam int unsigned NUM_QUEUES = NUM_SRCS * SRC_QUEUES;
  localparam int unsigned CREDIT_W = 8;
  localparam int unsigned AR_FIFO_DEPTH = 16;
  localparam int unsigned WTAG_FIFO_DEPTH = 16;
  localparam int unsigned DEFICIT_W = WEIGHT_W + 2;
  localparam logic signed [DEFICIT_W-1:0] DEFICIT_FLOOR = -(2 ** (DEFICIT_W - 2));
  localparam int unsigned METER_W = 3;
  localparam logic signed [METER_W-1:0] METER_CAP = 3'sd2;

  typedef struct packed {
    logic              valid;
    logic              refuse;
    logic              capped;
    logic              cap_write;
    logic              needs_wq;
    logic              needs_ar;
    logic              needs_wtag;
    logic              slot_refill;
    logic [1:0]        cost;
    smie_op_kind_e     kind;
    logic [SRC_W-1:0]  src;
    logic [SLOT_W-1:0] slot;
    logic              channel;
  } pick_info_t;

  // eligibility stage
  logic          [  NUM_SRCS-1:0][NUM_SLOTS-1:0][NUM_CHANNELS-1:0] queue_normal_a0;
  logic          [  NUM_SRCS-1:0][NUM_SLOTS-1:0][NUM_CHANNELS-1:0] queue_refuse_a0;
  logic          [  NUM_SRCS-1:0][NUM_SLOTS-1:0][NUM_CHANNELS-1:0] queue_mark_a0;
  logic          [  NUM_SRCS-1:0][NUM_SLOTS-1:0][NUM_CHANNELS-1:0] queue_backlog_a0;
  logic          [NUM_QUEUES-1:0]                                  queue_normal_a1_q;
  logic          [NUM_QUEUES-1:0]                                  queue_refuse_a1_q;
  logic          [NUM_QUEUES-1:0]                                  queue_mark_a1_q;
  logic          [NUM_QUEUES-1:0]                                  queue_backlog_a1_q;
  smie_op_kind_e [NUM_QUEUES-1:0]                                  queue_kind_a1_q;
  logic          [  NUM_SRCS-1:0][NUM_SLOTS-1:0][NUM_CHANNELS-1:0] queue_needs_wq_a0;
  logic          [  NUM_SRCS-1:0][NUM_SLOTS-1:0][NUM_CHANNELS-1:0] queue_needs_ar_a0;
  logic          [  NUM_SRCS-1:0][NUM_SLOTS-1:0][NUM_CHANNELS-1:0] queue_needs_wtag_a0;
  logic          [NUM_QUEUES-1:0]                                  queue_needs_wq_a1_q;
  logic          [NUM_QUEUES-1:0]                                  queue_needs_ar_a1_q;
  logic          [NUM_QUEUES-1:0]                                  queue_needs_wtag_a1_q;

  // resource state, one spare unit is checked again at the source choice
  logic          [ NUM_SLOTS-1:0][    CAP_W-1:0]                   cap_rd_count_q;
  logic          [ NUM_SLOTS-1:0][    CAP_W-1:0]                   cap_wr_count_q;
  logic          [ NUM_SLOTS-1:0]                                  cap_rd_ok_a0;
  logic          [ NUM_SLOTS-1:0]                                  cap_wr_ok_a0;
  logic          [ NUM_SLOTS-1:0]                                  cap_rd_spare_a0;
  logic          [ NUM_SLOTS-1:0]                                  cap_wr_spare_a0;
  logic          [ NUM_SLOTS-1:0]                                  cap_rd_ok_q;
  logic          [ NUM_SLOTS-1:0]                                  cap_wr_ok_q;
  logic          [ NUM_SLOTS-1:0]                                  cap_rd_spare_q;
  logic          [ NUM_SLOTS-1:0]                                  cap_wr_spare_q;
  logic          [  CREDIT_W-1:0]                                  credit_wq_q;
  logic          [  CREDIT_W-1:0]                                  credit_ar_q;
  logic          [  CREDIT_W-1:0]                                  credit_wtag_q;
  logic                                                            credit_wq_ok_a0;
  logic                                                            credit_ar_ok_a0;
  logic                                                            credit_wtag_ok_a0;
  logic                                                            credit_wq_ok_q;
  logic                                                            credit_ar_ok_q;
  logic                                                            credit_wtag_ok_q;
  logic                                                            credit_wq_spare_q;
  logic                                                            credit_ar_spare_q;
  logic                                                            credit_wtag_spare_q;
  logic                                                            credit_wq_room_q;
  logic                                                            credit_ar_room_q;
  logic                                                            credit_wtag_room_q;
  logic signed   [   METER_W-1:0]                                  meter_q;
  logic signed   [   METER_W-1:0]                                  meter_now_a2;
  logic signed   [   METER_W-1:0]                                  meter_d;
  logic                                                            meter_one_q;
  logic                                                            meter_two_q;
  logic                                                            normal_gate_a2;
  logic                                                            credit_wq_spare_a2;
  logic                                                            credit_ar_spare_a2;
  logic                                                            credit_wtag_spare_a2;

  // source candidates
  logic          [  NUM_SRCS-1:0]                                  cand_valid_a2_q;
  logic          [  NUM_SRCS-1:0]                                  cand_refuse_a2_q;
  logic          [  NUM_SRCS-1:0]                                  cand_mark_a2_q;
  logic          [  NUM_SRCS-1:0]                                  cand_strict_a2_q;
  logic          [  NUM_SRCS-1:0]                                  cand_refill_a2_q;
  logic          [  NUM_SRCS-1:0]                                  cand_waiting_a2_q;
  logic          [  NUM_SRCS-1:0]                                  cand_backlog_a2_q;
  logic          [  NUM_SRCS-1:0][   SLOT_W-1:0]                   cand_slot_a2_q;
  logic          [  NUM_SRCS-1:0]                                  cand_channel_a2_q;
  smie_op_kind_e [  NUM_SRCS-1:0]                                  cand_kind_a2_q;

  // source choice
  pick_info_t                                                      pick_q;
  pick_info_t                                                      pick_d;
  logic          [  NUM_SRCS-1:0]                                  src_normal_ok_a2;
  logic          [  NUM_SRCS-1:0]                                  src_refuse_ok_a2;
  logic          [  NUM_SRCS-1:0]                                  src_strict_a2;
  logic          [  NUM_SRCS-1:0]                                  src_positive_a2;
  logic          [  NUM_SRCS-1:0]                                  src_refilled_q;
  logic          [  NUM_SRCS-1:0]                                  src_slot_refill_a2;
  logic          [  NUM_SRCS-1:0]                                  src_ptr_mask_q;
  logic          [  NUM_SRCS-1:0]                                  refuse_ptr_mask_q;
  logic          [  NUM_SRCS-1:0]                                  refuse_first_a2;
  logic          [  NUM_SRCS-1:0]                                  normal_first_a2;
  logic          [  NUM_SRCS-1:0]                                  take_a2;
  logic          [  NUM_SRCS-1:0]                                  take_normal_a2;
  logic          [  NUM_SRCS-1:0]                                  take_refill_a2;
  logic                                                            refuse_pick_a2;
  logic                                                            normal_pick_a2;
  logic                                                            src_refill_a2;
  logic signed   [ DEFICIT_W-1:0]                                  src_deficit_q         [NUM_SRCS];
  logic signed   [ DEFICIT_W-1:0]                                  src_deficit_d         [NUM_SRCS];

  function automatic logic op_needs_wtag(smie_op_kind_e kind);
    return kind inside {OP_WRITE, OP_INIT, OP_WBACK};
  endfunction

  function automatic logic op_capped(int unsigned src, smie_op_kind_e kind);
    return (src != SRC_MAINT) && (kind inside {OP_READ, OP_WRITE, OP_PWRITE});
  endfunction

  function automatic logic [DEFICIT_W-1:0] quantum(logic [WEIGHT_W-1:0] weight);
    return (weight == '0) ? DEFICIT_W'(1) : DEFICIT_W'(weight);
  endfunction

  function automatic logic signed [DEFICIT_W-1:0] refill(
      logic signed [DEFICIT_W-1:0] deficit, logic [WEIGHT_W-1:0] weight, logic backlog);
    logic signed [DEFICIT_W-1:0] sum;
    sum = deficit + $signed(quantum(weight));
    if (!backlog) begin
      return (sum > 0) ? '0 : sum;
    end else if (deficit > 0) begin
      return $signed(quantum(weight));
    end else begin
      return sum;
    end
  endfunction

  function automatic logic [NUM_SRCS-1:0] lowest_src(logic [NUM_SRCS-1:0] vec);
    logic [NUM_SRCS-1:0] below;
    below = vec;
    for (int k = 1; k < NUM_SRCS; k = k * 2) begin
      below = below | (below << k);
    end
    return vec & ~(below << 1);
  endfunction

  function automatic logic [NUM_SRCS-1:0] rotate_src(logic [NUM_SRCS-1:0] vec,
                                                     logic [NUM_SRCS-1:0] from_mask);
    logic [NUM_SRCS-1:0] upper;
    upper = vec & from_mask;
    return (|upper) ? lowest_src(upper) : lowest_src(vec);
  endfunction

  // stage a0, eligibility hints from the heads and the resources as of the last pick
  always_comb begin
    for (int t = 0; t < NUM_SLOTS; t++) begin
      logic [CAP_W:0] rd_base;
      logic [CAP_W:0] wr_base;
      rd_base = {1'b0, cap_rd_count_q[t]} + (CAP_W + 1)'(pick_q.valid && pick_q.capped &&
          !pick_q.cap_write && pick_q.slot == SLOT_W'(t));
      wr_base = {1'b0, cap_wr_count_q[t]} + (CAP_W + 1)'(pick_q.valid && pick_q.capped &&
          pick_q.cap_write && pick_q.slot == SLOT_W'(t));
      cap_rd_ok_a0[t] = rd_base < {1'b0, keystore_arb_slot_max_rd[t]};
      cap_wr_ok_a0[t] = wr_base < {1'b0, keystore_arb_slot_max_wr[t]};
      cap_rd_spare_a0[t] = rd_base + 1'b1 < {1'b0, keystore_arb_slot_max_rd[t]};
      cap_wr_spare_a0[t] = wr_base + 1'b1 < {1'b0, keystore_arb_slot_max_wr[t]};
    end
  end

  assign credit_wq_ok_a0 = credit_wq_q > CREDIT_W'(pick_q.valid && pick_q.needs_wq);
  assign credit_ar_ok_a0 = credit_ar_q > CREDIT_W'(pick_q.valid && pick_q.needs_ar);
  assign credit_wtag_ok_a0 = credit_wtag_q > CREDIT_W'(pick_q.valid && pick_q.needs_wtag);
  assign credit_wq_spare_a2 = credit_wq_q > CREDIT_W'(1 + (pick_q.valid && pick_q.needs_wq));
  assign credit_ar_spare_a2 = credit_ar_q > CREDIT_W'(1 + (pick_q.valid && pick_q.needs_ar));
  assign credit_wtag_spare_a2 = credit_wtag_q > CREDIT_W'(1 + (pick_q.valid && pick_q.needs_wtag));

  always_comb begin
    for (int s = 0; s < NUM_SRCS; s++) begin
      for (int t = 0; t < NUM_SLOTS; t++) begin
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          smie_op_kind_e kind;
          logic ready;
          logic cap_ok;
          logic credit_ok;
          kind  = optable_arb_head_kind[s][t][c];
          ready = optable_arb_head_ready[s][t][c];
          if (!op_capped(s, kind)) begin
            cap_ok = 1'b1;
          end else if (kind == OP_READ) begin
            cap_ok = cap_rd_ok_a0[t];
          end else begin
            cap_ok = cap_wr_ok_a0[t];
          end
          queue_needs_wq_a0[s][t][c] = op_needs_wq(kind);
          queue_needs_ar_a0[s][t][c] = op_is_read_type(kind);
          queue_needs_wtag_a0[s][t][c] = op_needs_wtag(kind);
          credit_ok = (!op_needs_wq(kind) || credit_wq_ok_a0) &&
              (!op_is_read_type(kind) || credit_ar_ok_a0) &&
              (!op_needs_wtag(kind) || credit_wtag_ok_a0);
          // A refusal skips weight, cap, credit and meter but still waits for head_ready, so
          // it keeps its place behind its hazard and id predecessors.
          queue_mark_a0[s][t][c] = ready && optable_arb_head_refuse[s][t][c];
          queue_refuse_a0[s][t][c] = ready && (optable_arb_head_refuse[s][t][c] ||
              !keystore_arb_slot_usable[t]);
          queue_backlog_a0[s][t][c] = ready && !optable_arb_head_refuse[s][t][c] &&
              keystore_arb_slot_usable[t];
          queue_normal_a0[s][t][c] = queue_backlog_a0[s][t][c] && !keystore_arb_slot_hold[t] && cap_ok &&
              credit_ok;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_normal_a1_q     <= '0;
      queue_refuse_a1_q     <= '0;
      queue_mark_a1_q       <= '0;
      queue_backlog_a1_q    <= '0;
      queue_kind_a1_q       <= '0;
      queue_needs_wq_a1_q   <= '0;
      queue_needs_ar_a1_q   <= '0;
      queue_needs_wtag_a1_q <= '0;
      cap_rd_ok_q           <= '0;
      cap_wr_ok_q           <= '0;
      cap_rd_spare_q        <= '0;
      cap_wr_spare_q        <= '0;
      credit_wq_ok_q        <= 1'b0;
      credit_ar_ok_q        <= 1'b0;
      credit_wtag_ok_q      <= 1'b0;
      credit_wq_spare_q     <= 1'b0;
      credit_ar_spare_q     <= 1'b0;
      credit_wtag_spare_q   <= 1'b0;
    end else begin
      queue_normal_a1_q     <= queue_normal_a0;
      queue_refuse_a1_q     <= queue_refuse_a0;
      queue_mark_a1_q       <= queue_mark_a0;
      queue_backlog_a1_q    <= queue_backlog_a0;
      queue_kind_a1_q       <= optable_arb_head_kind;
      queue_needs_wq_a1_q   <= queue_needs_wq_a0;
      queue_needs_ar_a1_q   <= queue_needs_ar_a0;
      queue_needs_wtag_a1_q <= queue_needs_wtag_a0;
      cap_rd_ok_q           <= cap_rd_ok_a0;
      cap_wr_ok_q           <= cap_wr_ok_a0;
      cap_rd_spare_q        <= cap_rd_spare_a0;
      cap_wr_spare_q        <= cap_wr_spare_a0;
      credit_wq_ok_q        <= credit_wq_ok_a0;
      credit_ar_ok_q        <= credit_ar_ok_a0;
      credit_wtag_ok_q      <= credit_wtag_ok_a0;
      credit_wq_spare_q     <= credit_wq_spare_a2;
      credit_ar_spare_q     <= credit_ar_spare_a2;
      credit_wtag_spare_q   <= credit_wtag_spare_a2;
    end
  end

  // stage a1, the slot and channel choice of every source in parallel
  for (genvar s = 0; s < NUM_SRCS; s++) begin : g_source
    smie_arb_source u_source (
        .clk                     (clk),
        .rst_n                   (rst_n),
        .queue_normal_a1_q       (queue_normal_a1_q[s*SRC_QUEUES+:SRC_QUEUES]),
        .queue_refuse_a1_q       (queue_refuse_a1_q[s*SRC_QUEUES+:SRC_QUEUES]),
        .queue_mark_a1_q         (queue_mark_a1_q[s*SRC_QUEUES+:SRC_QUEUES]),
        .queue_backlog_a1_q      (queue_backlog_a1_q[s*SRC_QUEUES+:SRC_QUEUES]),
        .queue_kind_a1_q         (queue_kind_a1_q[s*SRC_QUEUES+:SRC_QUEUES]),
        .queue_needs_wq_a1_q     (queue_needs_wq_a1_q[s*SRC_QUEUES+:SRC_QUEUES]),
        .queue_needs_ar_a1_q     (queue_needs_ar_a1_q[s*SRC_QUEUES+:SRC_QUEUES]),
        .queue_needs_wtag_a1_q   (queue_needs_wtag_a1_q[s*SRC_QUEUES+:SRC_QUEUES]),
        .optable_arb_head_ready  (optable_arb_head_ready[s]),
        .optable_arb_head_kind   (optable_arb_head_kind[s]),
        .optable_arb_head_refuse (optable_arb_head_refuse[s]),
        .credit_wq_room_q        (credit_wq_room_q),
        .credit_ar_room_q        (credit_ar_room_q),
        .credit_wtag_room_q      (credit_wtag_room_q),
        .keystore_arb_slot_usable(keystore_arb_slot_usable),
        .keystore_arb_slot_hold  (keystore_arb_slot_hold),
        .keystore_arb_slot_weight(keystore_arb_slot_weight),
        .source_take_a2          (take_a2[s]),
        .source_take_normal_a2   (take_normal_a2[s]),
        .source_refill_a2        (take_refill_a2[s]),
        .cand_valid_a2_q         (cand_valid_a2_q[s]),
        .cand_refuse_a2_q        (cand_refuse_a2_q[s]),
        .cand_mark_a2_q          (cand_mark_a2_q[s]),
        .cand_strict_a2_q        (cand_strict_a2_q[s]),
        .cand_refill_a2_q        (cand_refill_a2_q[s]),
        .cand_waiting_a2_q       (cand_waiting_a2_q[s]),
        .cand_backlog_a2_q       (cand_backlog_a2_q[s]),
        .cand_slot_a2_q          (cand_slot_a2_q[s]),
        .cand_channel_a2_q       (cand_channel_a2_q[s]),
        .cand_kind_a2_q          (cand_kind_a2_q[s])
    );
  end

  // stage a2, exact gates of every candidate against the last pick
  assign meter_now_a2 = meter_q - ((pick_q.valid && !pick_q.refuse) ? $signed(
      {{(METER_W - 2) {1'b0}}, pick_q.cost}
  ) : '0);
  // the same test as meter_now_a2 >= 1, from flags kept beside the meter
  always_comb begin
    logic meter_ok;
    if (!pick_q.valid || pick_q.refuse || pick_q.cost == 2'd0) begin
      meter_ok = meter_one_q;
    end else if (pick_q.cost == 2'd1) begin
      meter_ok = meter_two_q;
    end else begin
      meter_ok = 1'b0;
    end
    normal_gate_a2 = meter_ok && !keystore_arb_tweak_block;
  end

  always_comb begin
    for (int s = 0; s < NUM_SRCS; s++) begin
      smie_op_kind_e kind;
      logic [SLOT_W-1:0] slot;
      logic same_cap;
      logic cap_ok;
      logic credit_ok;
      kind = cand_kind_a2_q[s];
      slot = cand_slot_a2_q[s];
      same_cap = pick_q.valid && pick_q.capped && pick_q.slot == slot &&
          pick_q.cap_write == (kind != OP_READ);
      if (!op_capped(s, kind)) begin
        cap_ok = 1'b1;
      end else if (kind == OP_READ) begin
        cap_ok = same_cap ? cap_rd_spare_q[slot] : cap_rd_ok_q[slot];
      end else begin
        cap_ok = same_cap ? cap_wr_spare_q[slot] : cap_wr_ok_q[slot];
      end
      credit_ok = (!op_needs_wq(kind) ||
                   ((pick_q.valid && pick_q.needs_wq) ? credit_wq_spare_q : credit_wq_ok_q)) &&
          (!op_is_read_type(kind) ||
           ((pick_q.valid && pick_q.needs_ar) ? credit_ar_spare_q : credit_ar_ok_q)) &&
          (!op_needs_wtag(kind) ||
           ((pick_q.valid && pick_q.needs_wtag) ? credit_wtag_spare_q : credit_wtag_ok_q));
      src_refuse_ok_a2[s] = cand_valid_a2_q[s] && cand_refuse_a2_q[s] &&
          (cand_mark_a2_q[s] || !keystore_arb_slot_usable[slot]);
      src_normal_ok_a2[s] = cand_valid_a2_q[s] && !cand_refuse_a2_q[s] && normal_gate_a2 &&
          keystore_arb_slot_usable[slot] && !keystore_arb_slot_hold[slot] && cap_ok && credit_ok;
      src_strict_a2[s] = src_normal_ok_a2[s] && cand_strict_a2_q[s];
      src_positive_a2[s] = src_deficit_q[s] > 0;
      // a refill of the last pick is not yet in the deficits the candidate saw
      src_slot_refill_a2[s] = cand_refill_a2_q[s] &&
          !(pick_q.valid && pick_q.slot_refill && pick_q.src == SRC_W'(s));
    end
  end

  // refusals first
  assign refuse_pick_a2  = |src_refuse_ok_a2;
  assign refuse_first_a2 = rotate_src(src_refuse_ok_a2, refuse_ptr_mask_q);

  // first level, sources, borrowing at the second level only when no source can go without
  always_comb begin
    logic [NUM_SRCS-1:0] eligible;
    logic any_positive;
    logic held_back;
    eligible = (|src_strict_a2) ? src_strict_a2 : src_normal_ok_a2;
    any_positive = |(eligible & src_positive_a2);
    held_back = |(cand_waiting_a2_q & src_positive_a2);
    src_refill_a2 = !any_positive && !held_back;
    if (any_positive) begin
      normal_first_a2 = rotate_src(eligible & src_positive_a2, src_ptr_mask_q);
    end else if (!held_back && |(eligible & src_refilled_q)) begin
      normal_first_a2 = rotate_src(eligible & src_refilled_q, src_ptr_mask_q);
    end else begin
      normal_first_a2 = rotate_src(eligible, src_ptr_mask_q);
    end
  end

  assign normal_pick_a2 = !refuse_pick_a2 && (|src_normal_ok_a2);
  assign take_a2 = refuse_pick_a2 ? refuse_first_a2 : (normal_pick_a2 ? normal_first_a2 : '0);
  assign take_normal_a2 = refuse_pick_a2 ? '0 : take_a2;
  assign take_refill_a2 = take_normal_a2 & src_slot_refill_a2;

  // fields of every candidate are decoded before the source choice and selected by it
  always_comb begin
    pick_info_t [NUM_SRCS-1:0] field;
    pick_d = '0;
    for (int s = 0; s < NUM_SRCS; s++) begin
      field[s] = '0;
      field[s].src = SRC_W'(s);
      field[s].slot = cand_slot_a2_q[s];
      field[s].channel = cand_channel_a2_q[s];
      field[s].kind = cand_kind_a2_q[s];
      field[s].cap_write = cand_kind_a2_q[s] != OP_READ;
      field[s].cost = op_mac_cost(cand_kind_a2_q[s]);
      if (take_normal_a2[s]) begin
        field[s].capped = op_capped(s, cand_kind_a2_q[s]);
        field[s].needs_wq = op_needs_wq(cand_kind_a2_q[s]);
        field[s].needs_ar = op_is_read_type(cand_kind_a2_q[s]);
        field[s].needs_wtag = op_needs_wtag(cand_kind_a2_q[s]);
      end
      pick_d |= take_a2[s] ? field[s] : '0;
    end
    pick_d.valid = refuse_pick_a2 || normal_pick_a2;
    pick_d.refuse = refuse_pick_a2;
    pick_d.slot_refill = |take_refill_a2;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_q <= '0;
    end else begin
      pick_q <= pick_d;
    end
  end

  assign arb_optable_pick_valid   = pick_q.valid;
  assign arb_optable_pick_src     = pick_q.src;
  assign arb_optable_pick_slot    = pick_q.slot;
  assign arb_optable_pick_channel = pick_q.channel;
  assign arb_optable_pick_refuse  = pick_q.refuse;
  assign arb_optable_pick_kind    = pick_q.kind;

  // Credits left after this pick and the last one. The slot choice in the next cycle steers
  // away from a credit that is gone, and the source choice checks it exactly.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_wq_room_q   <= 1'b0;
      credit_ar_room_q   <= 1'b0;
      credit_wtag_room_q <= 1'b0;
    end else begin
      credit_wq_room_q   <= pick_d.needs_wq ? credit_wq_spare_a2 : credit_wq_ok_a0;
      credit_ar_room_q   <= pick_d.needs_ar ? credit_ar_spare_a2 : credit_ar_ok_a0;
      credit_wtag_room_q <= pick_d.needs_wtag ? credit_wtag_spare_a2 : credit_wtag_ok_a0;
    end
  end

  // round robin pointers, the pointed source goes first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      src_ptr_mask_q    <= '1;
      refuse_ptr_mask_q <= '1;
    end else begin
      if (normal_pick_a2) begin
        src_ptr_mask_q <= ~(normal_first_a2 - 1'b1);
      end
      if (refuse_pick_a2) begin
        refuse_ptr_mask_q <= ~((refuse_first_a2 - 1'b1) | refuse_first_a2);
      end
    end
  end

  // source deficits, charged at the pick, the sums are formed before it is known
  always_comb begin
    for (int s = 0; s < NUM_SRCS; s++) begin
      logic signed [DEFICIT_W-1:0] charged;
      logic signed [DEFICIT_W-1:0] refilled;
      logic signed [DEFICIT_W-1:0] refilled_charged;
      charged = src_deficit_q[s];
      if (charged > DEFICIT_FLOOR) begin
        charged = charged - $signed(DEFICIT_W'(op_mac_cost(cand_kind_a2_q[s])));
      end
      refilled = refill(src_deficit_q[s], regs_arb_src_weight[s], cand_backlog_a2_q[s]);
      refilled_charged = refill(charged, regs_arb_src_weight[s], cand_backlog_a2_q[s]);
      if (normal_pick_a2 && src_refill_a2) begin
        src_deficit_d[s] = take_normal_a2[s] ? refilled_charged : refilled;
      end else begin
        src_deficit_d[s] = take_normal_a2[s] ? charged : src_deficit_q[s];
      end
    end
  end

  // the refilled flag lags the deficit by a cycle and only steers the pool after a refill
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      src_deficit_q  <= '{default: '0};
      src_refilled_q <= '0;
    end else begin
      src_deficit_q <= src_deficit_d;
      for (int s = 0; s < NUM_SRCS; s++) begin
        src_refilled_q[s] <= src_deficit_q[s] + $signed(quantum(regs_arb_src_weight[s])) > 0;
      end
    end
  end

  // per-slot caps from pick to the upstream answer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_rd_count_q <= '0;
      cap_wr_count_q <= '0;
    end else begin
      for (int t = 0; t < NUM_SLOTS; t++) begin
        logic [CAP_W-1:0] rd_count;
        logic [CAP_W-1:0] wr_count;
        rd_count = cap_rd_count_q[t];
        wr_count = cap_wr_count_q[t];
        if (pick_q.valid && pick_q.capped && pick_q.slot == SLOT_W'(t)) begin
          if (pick_q.cap_write) begin
            wr_count = wr_count + 1'b1;
          end else begin
            rd_count = rd_count + 1'b1;
          end
        end
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (ingress_arb_rdone_valid[p] && ingress_arb_rdone_slot[p] == SLOT_W'(t)) begin
            rd_count = rd_count - 1'b1;
          end
          if (ingress_arb_bdone_valid[p] && ingress_arb_bdone_slot[p] == SLOT_W'(t)) begin
            wr_count = wr_count - 1'b1;
          end
        end
        cap_rd_count_q[t] <= rd_count;
        cap_wr_count_q[t] <= wr_count;
      end
    end
  end

  // credits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_wq_q   <= CREDIT_W'(WQ_DEPTH);
      credit_ar_q   <= CREDIT_W'(AR_FIFO_DEPTH);
      credit_wtag_q <= CREDIT_W'(WTAG_FIFO_DEPTH);
    end else begin
      credit_wq_q <= credit_wq_q + CREDIT_W'(wpath_arb_wq_credit) -
          CREDIT_W'(pick_q.valid && pick_q.needs_wq);
      credit_ar_q <= credit_ar_q + CREDIT_W'(dnport_arb_ar_credit) -
          CREDIT_W'(pick_q.valid && pick_q.needs_ar);
      credit_wtag_q <= credit_wtag_q + CREDIT_W'(wpath_arb_wtag_credit) -
          CREDIT_W'(pick_q.valid && pick_q.needs_wtag);
    end
  end

  // meter refill
  assign meter_d = (meter_now_a2 >= METER_CAP) ? METER_CAP : meter_now_a2 + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meter_q     <= METER_CAP;
      meter_one_q <= 1'b1;
      meter_two_q <= 1'b1;
    end else begin
      meter_q     <= meter_d;
      meter_one_q <= meter_d >= METER_W'(1);
      meter_two_q <= meter_d >= METER_W'(2);
    end
  end

endmodule
