module smie_arb_source
  import smie_pkg::*;
#(
    localparam int unsigned NUM_CHANNELS = 2,
    localparam int unsigned NUM_QUEUES   = NUM_SLOTS * NUM_CHANNELS,
    localparam int unsigned QUEUE_W      = SLOT_W + 1,
    localparam int unsigned DEFICIT_W    = WEIGHT_W + 2
) (
    input logic clk,
    input logic rst_n,

    // queue flags of this source, index {slot, channel}
    input logic          [NUM_QUEUES-1:0] queue_normal_a1_q,
    input logic          [NUM_QUEUES-1:0] queue_refuse_a1_q,
    input logic          [NUM_QUEUES-1:0] queue_mark_a1_q,
    input logic          [NUM_QUEUES-1:0] queue_backlog_a1_q,
    input smie_op_kind_e [NUM_QUEUES-1:0] queue_kind_a1_q,
    input logic          [NUM_QUEUES-1:0] queue_needs_wq_a1_q,
    input logic          [NUM_QUEUES-1:0] queue_needs_ar_a1_q,
    input logic          [NUM_QUEUES-1:0] queue_needs_wtag_a1_q,

    // heads as the op table shows them now
    input logic          [NUM_QUEUES-1:0] optable_arb_head_ready,
    input smie_op_kind_e [NUM_QUEUES-1:0] optable_arb_head_kind,
    input logic          [NUM_QUEUES-1:0] optable_arb_head_refuse,

    // credits left after the picks in flight
    input logic credit_wq_room_q,
    input logic credit_ar_room_q,
    input logic credit_wtag_room_q,

    // slot state
    input logic [NUM_SLOTS-1:0]               keystore_arb_slot_usable,
    input logic [NUM_SLOTS-1:0]               keystore_arb_slot_hold,
    input logic [NUM_SLOTS-1:0][WEIGHT_W-1:0] keystore_arb_slot_weight,

    // outcome of the source choice in this cycle
    input logic source_take_a2,
    input logic source_take_normal_a2,
    input logic source_refill_a2,

    // candidate for the source choice
    output logic                       cand_valid_a2_q,
    output logic                       cand_refuse_a2_q,
    output logic                       cand_mark_a2_q,
    output logic                       cand_strict_a2_q,
    output logic                       cand_refill_a2_q,
    output logic                       cand_waiting_a2_q,
    output logic                       cand_backlog_a2_q,
    output logic          [SLOT_W-1:0] cand_slot_a2_q,
    output logic                       cand_channel_a2_q,
    output smie_op_kind_e              cand_kind_a2_q
);

  localparam logic signed [DEFICIT_W-1:0] DEFICIT_FLOOR = -(2 ** (DEFICIT_W - 2));
  localparam int unsigned NUM_CHOICES = 2;
  localparam int unsigned CHOICE_PRIMARY = 0;
  localparam int unsigned CHOICE_ALT = 1;
  localparam int unsigned KIND_W = $bits(smie_op_kind_e);

  typedef struct packed {
    logic              valid;
    logic              refuse;
    logic              mark;
    logic              strict;
    logic              refill;
    logic              waiting;
    logic              backlog;
    logic [SLOT_W-1:0] slot;
    logic              channel;
    smie_op_kind_e     kind;
    logic [1:0]        cost;
  } cand_t;

  cand_t                                           cand_q;
  cand_t                                           cand_d;
  cand_t         [NUM_CHOICES-1:0]                 choice_a1;
  logic          [NUM_CHOICES-1:0][NUM_QUEUES-1:0] choice_onehot_a1;
  logic          [ NUM_QUEUES-1:0]                 cand_onehot_q;
  logic          [ NUM_QUEUES-1:0]                 taken_q;
  logic          [ NUM_QUEUES-1:0]                 taken_older_q;

  logic          [     KIND_W-1:0][NUM_QUEUES-1:0] kind_plane_a1;
  logic          [            1:0][NUM_QUEUES-1:0] cost_plane_a1;
  logic          [ NUM_QUEUES-1:0]                 credit_fit_a1;
  logic          [ NUM_QUEUES-1:0]                 live_a1;
  logic          [ NUM_QUEUES-1:0]                 normal_a1;
  logic          [ NUM_QUEUES-1:0]                 refuse_a1;
  logic          [ NUM_QUEUES-1:0]                 mark_a1;
  smie_op_kind_e [ NUM_QUEUES-1:0]                 kind_a1;
  logic          [ NUM_QUEUES-1:0]                 recent_mask_a1;
  logic          [ NUM_QUEUES-1:0]                 offered_mask_a1;
  logic          [  NUM_SLOTS-1:0]                 slot_open_a1;
  logic          [  NUM_SLOTS-1:0]                 slot_waiting_a1;
  logic          [  NUM_SLOTS-1:0]                 slot_backlog_a1;
  logic          [  NUM_SLOTS-1:0]                 slot_positive_a1;
  logic          [  NUM_SLOTS-1:0]                 slot_ptr_mask_q;
  logic          [ NUM_QUEUES-1:0]                 refuse_ptr_mask_q;
  logic          [  NUM_SLOTS-1:0]                 turn_q;
  logic          [  NUM_SLOTS-1:0]                 refilled_q;

  logic signed   [  DEFICIT_W-1:0]                 deficit_q         [NUM_SLOTS];
  logic signed   [  DEFICIT_W-1:0]                 deficit_d         [NUM_SLOTS];

  function automatic logic [DEFICIT_W-1:0] quantum(logic [WEIGHT_W-1:0] weight);
    return (weight == '0) ? DEFICIT_W'(1) : DEFICIT_W'(weight);
  endfunction

  // credit is kept up to one quantum and an idle slot keeps only debt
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

  function automatic logic [NUM_QUEUES-1:0] lowest_queue(logic [NUM_QUEUES-1:0] vec);
    logic [NUM_QUEUES-1:0] below;
    below = vec;
    for (int k = 1; k < NUM_QUEUES; k = k * 2) begin
      below = below | (below << k);
    end
    return vec & ~(below << 1);
  endfunction

  function automatic logic [NUM_SLOTS-1:0] lowest_slot(logic [NUM_SLOTS-1:0] vec);
    logic [NUM_SLOTS-1:0] below;
    below = vec;
    for (int k = 1; k < NUM_SLOTS; k = k * 2) begin
      below = below | (below << k);
    end
    return vec & ~(below << 1);
  endfunction

  // one-hot round robin, both halves searched in parallel
  function automatic logic [NUM_QUEUES-1:0] rotate_queue(logic [NUM_QUEUES-1:0] vec,
                                                         logic [NUM_QUEUES-1:0] from_mask);
    logic [NUM_QUEUES-1:0] upper;
    upper = vec & from_mask;
    return (|upper) ? lowest_queue(upper) : lowest_queue(vec);
  endfunction

  function automatic logic [NUM_SLOTS-1:0] rotate_slot(logic [NUM_SLOTS-1:0] vec,
                                                       logic [NUM_SLOTS-1:0] from_mask);
    logic [NUM_SLOTS-1:0] upper;
    upper = vec & from_mask;
    return (|upper) ? lowest_slot(upper) : lowest_slot(vec);
  endfunction

  // index bit planes for tree encoders
  function automatic logic [QUEUE_W-1:0][NUM_QUEUES-1:0] queue_planes();
    logic [QUEUE_W-1:0][NUM_QUEUES-1:0] planes;
    for (int b = 0; b < QUEUE_W; b++) begin
      for (int i = 0; i < NUM_QUEUES; i++) begin
        planes[b][i] = ((i >> b) & 1) == 1;
      end
    end
    return planes;
  endfunction

  function automatic logic [SLOT_W-1:0][NUM_SLOTS-1:0] slot_planes();
    logic [SLOT_W-1:0][NUM_SLOTS-1:0] planes;
    for (int b = 0; b < SLOT_W; b++) begin
      for (int i = 0; i < NUM_SLOTS; i++) begin
        planes[b][i] = ((i >> b) & 1) == 1;
      end
    end
    return planes;
  endfunction

  localparam logic [QUEUE_W-1:0][NUM_QUEUES-1:0] QUEUE_PLANES = queue_planes();
  localparam logic [SLOT_W-1:0][NUM_SLOTS-1:0] SLOT_PLANES = slot_planes();

  // The op table shows a new head one cycle before the registered flags do, two cycles after
  // a pick or after a wake. Queues whose registered flags saw no ready head, or an old one,
  // are taken from the live heads, and their credits and caps wait for the source choice.
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      live_a1[q] = taken_older_q[q] || !(queue_backlog_a1_q[q] || queue_refuse_a1_q[q]);
      if (live_a1[q]) begin
        normal_a1[q] = optable_arb_head_ready[q] && !optable_arb_head_refuse[q];
        refuse_a1[q] = optable_arb_head_ready[q];
        mark_a1[q]   = optable_arb_head_ready[q] && optable_arb_head_refuse[q];
        kind_a1[q]   = optable_arb_head_kind[q];
      end else begin
        normal_a1[q] = queue_normal_a1_q[q];
        refuse_a1[q] = queue_refuse_a1_q[q];
        mark_a1[q]   = queue_mark_a1_q[q];
        kind_a1[q]   = queue_kind_a1_q[q];
      end
    end
  end

  // kind bit planes of the heads
  always_comb begin
    for (int b = 0; b < KIND_W; b++) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        kind_plane_a1[b][q] = kind_a1[q][b];
      end
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic [1:0] cost;
      cost = op_mac_cost(kind_a1[q]);
      // a live head is checked for credits at the source choice only
      credit_fit_a1[q] = live_a1[q] || ((!queue_needs_wq_a1_q[q] || credit_wq_room_q) &&
          (!queue_needs_ar_a1_q[q] || credit_ar_room_q) &&
          (!queue_needs_wtag_a1_q[q] || credit_wtag_room_q));
      for (int b = 0; b < 2; b++) begin
        cost_plane_a1[b][q] = cost[b];
      end
    end
  end

  // the queue picked in the last cycle still shows its old head
  assign recent_mask_a1  = taken_q;
  assign offered_mask_a1 = cand_onehot_q;

  always_comb begin
    for (int t = 0; t < NUM_SLOTS; t++) begin
      slot_open_a1[t] = keystore_arb_slot_usable[t] && !keystore_arb_slot_hold[t];
      slot_waiting_a1[t] = |queue_normal_a1_q[t*NUM_CHANNELS+:NUM_CHANNELS];
      slot_backlog_a1[t] = |queue_backlog_a1_q[t*NUM_CHANNELS+:NUM_CHANNELS];
      slot_positive_a1[t] = deficit_q[t] > 0;
    end
  end

  // The primary choice is offered when this source is not taken in this cycle. The
  // alternative leaves out the queue on offer now, so that a taken source offers another
  // queue in the next cycle instead of a stale head.
  for (genvar v = 0; v < NUM_CHOICES; v++) begin : g_choice
    always_comb begin
      logic          [NUM_QUEUES-1:0] normal;
      logic          [NUM_QUEUES-1:0] refuse;
      logic          [NUM_QUEUES-1:0] refuse_first;
      logic          [ NUM_SLOTS-1:0] eligible;
      logic          [ NUM_SLOTS-1:0] channel_pick;
      logic          [ NUM_SLOTS-1:0] first_positive;
      logic          [ NUM_SLOTS-1:0] first_refilled;
      logic          [ NUM_SLOTS-1:0] first_any;
      logic          [ NUM_SLOTS-1:0] slot_first;
      logic          [NUM_QUEUES-1:0] queue_first;
      logic                           any_positive;
      logic                           any_refilled;
      logic                           held_back;
      logic          [   QUEUE_W-1:0] refuse_queue;
      smie_op_kind_e                  normal_kind;
      logic          [    KIND_W-1:0] normal_kind_bits;
      logic          [    KIND_W-1:0] refuse_kind_bits;
      logic          [    SLOT_W-1:0] slot_index;
      smie_op_kind_e                  refuse_kind;
      logic                           refuse_mark;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        logic skip;
        skip = recent_mask_a1[q] || (v == CHOICE_ALT && offered_mask_a1[q]);
        normal[q] = normal_a1[q] && !skip && slot_open_a1[q/NUM_CHANNELS] && credit_fit_a1[q];
        refuse[q] = refuse_a1[q] && !skip &&
            (mark_a1[q] || !keystore_arb_slot_usable[q/NUM_CHANNELS]);
      end

      // refusals first
      refuse_first = rotate_queue(refuse, refuse_ptr_mask_q);
      for (int b = 0; b < QUEUE_W; b++) begin
        refuse_queue[b] = |(refuse_first & QUEUE_PLANES[b]);
      end
      for (int b = 0; b < KIND_W; b++) begin
        refuse_kind_bits[b] = |(refuse_first & kind_plane_a1[b]);
      end
      refuse_kind = smie_op_kind_e'(refuse_kind_bits);
      refuse_mark = |(refuse_first & mark_a1);

      // channels of a slot take turns
      for (int t = 0; t < NUM_SLOTS; t++) begin
        eligible[t] = |normal[t*NUM_CHANNELS+:NUM_CHANNELS];
        channel_pick[t] = normal[t*NUM_CHANNELS+1] && (!normal[t*NUM_CHANNELS] || !turn_q[t]);
      end

      // Positive deficits go first. A positive slot that is only masked by its own recent
      // pick holds the refill back, and the source then borrows at a lower priority.
      any_positive = |(eligible & slot_positive_a1);
      any_refilled = |(eligible & refilled_q);
      held_back = |(slot_waiting_a1 & slot_positive_a1);
      first_positive = rotate_slot(eligible & slot_positive_a1, slot_ptr_mask_q);
      first_refilled = rotate_slot(eligible & refilled_q, slot_ptr_mask_q);
      first_any = rotate_slot(eligible, slot_ptr_mask_q);
      if (any_positive) begin
        slot_first = first_positive;
      end else if (!held_back && any_refilled) begin
        slot_first = first_refilled;
      end else begin
        slot_first = first_any;
      end
      for (int t = 0; t < NUM_SLOTS; t++) begin
        queue_first[t*NUM_CHANNELS]   = slot_first[t] && !channel_pick[t];
        queue_first[t*NUM_CHANNELS+1] = slot_first[t] && channel_pick[t];
      end
      for (int b = 0; b < KIND_W; b++) begin
        normal_kind_bits[b] = |(queue_first & kind_plane_a1[b]);
      end
      for (int b = 0; b < SLOT_W; b++) begin
        slot_index[b] = |(slot_first & SLOT_PLANES[b]);
      end
      normal_kind = smie_op_kind_e'(normal_kind_bits);

      choice_a1[v].waiting = |slot_waiting_a1;
      choice_a1[v].backlog = |slot_backlog_a1;
      if (|refuse) begin
        choice_a1[v].valid   = 1'b1;
        choice_a1[v].refuse  = 1'b1;
        choice_a1[v].mark    = refuse_mark;
        choice_a1[v].strict  = 1'b0;
        choice_a1[v].refill  = 1'b0;
        choice_a1[v].slot    = refuse_queue[QUEUE_W-1:1];
        choice_a1[v].channel = refuse_queue[0];
        choice_a1[v].kind    = refuse_kind;
        choice_a1[v].cost    = '0;
        choice_onehot_a1[v]  = refuse_first;
      end else begin
        choice_a1[v].valid = |eligible;
        choice_a1[v].refuse = 1'b0;
        choice_a1[v].mark = 1'b0;
        choice_a1[v].strict = any_positive || (!held_back && |eligible);
        choice_a1[v].refill = !any_positive && !held_back;
        choice_a1[v].slot = slot_index;
        choice_a1[v].channel = |(slot_first & channel_pick);
        choice_a1[v].kind = normal_kind;
        choice_a1[v].cost = {|(queue_first & cost_plane_a1[1]), |(queue_first & cost_plane_a1[0])};
        choice_onehot_a1[v] = (|eligible) ? queue_first : '0;
      end
    end
  end

  assign cand_d = source_take_a2 ? choice_a1[CHOICE_ALT] : choice_a1[CHOICE_PRIMARY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_q        <= '0;
      cand_onehot_q <= '0;
      taken_q       <= '0;
      taken_older_q <= '0;
    end else begin
      cand_q <= cand_d;
      cand_onehot_q <= source_take_a2 ? choice_onehot_a1[CHOICE_ALT] :
          choice_onehot_a1[CHOICE_PRIMARY];
      taken_q <= source_take_a2 ? cand_onehot_q : '0;
      taken_older_q <= taken_q;
    end
  end

  assign cand_valid_a2_q   = cand_q.valid;
  assign cand_refuse_a2_q  = cand_q.refuse;
  assign cand_mark_a2_q    = cand_q.mark;
  assign cand_strict_a2_q  = cand_q.strict;
  assign cand_refill_a2_q  = cand_q.refill;
  assign cand_waiting_a2_q = cand_q.waiting;
  assign cand_backlog_a2_q = cand_q.backlog;
  assign cand_slot_a2_q    = cand_q.slot;
  assign cand_channel_a2_q = cand_q.channel;
  assign cand_kind_a2_q    = cand_q.kind;

  // round robin pointers and channel turns, moved by the source choice
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_ptr_mask_q   <= '1;
      refuse_ptr_mask_q <= '1;
      turn_q            <= '0;
    end else begin
      if (source_take_normal_a2) begin
        slot_ptr_mask_q <= {NUM_SLOTS{1'b1}} << cand_q.slot;
        turn_q[cand_q.slot] <= cand_q.channel;
      end
      if (source_take_a2 && cand_q.refuse) begin
        refuse_ptr_mask_q <= {NUM_QUEUES{1'b1}} << ({cand_q.slot, cand_q.channel} + 1'b1);
      end
    end
  end

  // slot deficits, charged at the source choice, the sums are formed before it is known
  always_comb begin
    for (int t = 0; t < NUM_SLOTS; t++) begin
      logic signed [DEFICIT_W-1:0] charged;
      logic signed [DEFICIT_W-1:0] refilled;
      charged = deficit_q[t];
      if ((|cand_onehot_q[t*NUM_CHANNELS+:NUM_CHANNELS]) && charged > DEFICIT_FLOOR) begin
        charged = charged - $signed(DEFICIT_W'(cand_q.cost));
      end
      refilled = refill(charged, keystore_arb_slot_weight[t], slot_backlog_a1[t]);
      if (source_refill_a2) begin
        deficit_d[t] = refilled;
      end else if (source_take_normal_a2) begin
        deficit_d[t] = charged;
      end else begin
        deficit_d[t] = deficit_q[t];
      end
    end
  end

  // the refilled flag lags the deficit by a cycle and only steers the pool after a refill
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deficit_q  <= '{default: '0};
      refilled_q <= '0;
    end else begin
      deficit_q <= deficit_d;
      for (int t = 0; t < NUM_SLOTS; t++) begin
        refilled_q[t] <= deficit_q[t] + $signed(quantum(keystore_arb_slot_weight[t])) > 0;
      end
    end
  end

endmodule
