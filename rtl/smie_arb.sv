module smie_arb
  import smie_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // queue heads
    input logic          [NUM_SRCS-1:0][NUM_SLOTS-1:0] optable_arb_head_ready,
    input smie_op_kind_e [NUM_SRCS-1:0][NUM_SLOTS-1:0] optable_arb_head_kind,
    input logic          [NUM_SRCS-1:0][NUM_SLOTS-1:0] optable_arb_head_refuse,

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
    output logic                       arb_optable_pick_refuse,
    output smie_op_kind_e              arb_optable_pick_kind
);

  localparam int unsigned NUM_QUEUES = NUM_SRCS * NUM_SLOTS;
  localparam int unsigned QUEUE_W = SRC_W + SLOT_W;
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
    logic [1:0]        cost;
    logic [SRC_W-1:0]  src;
    logic [SLOT_W-1:0] slot;
  } pick_info_t;

  // eligibility stage
  logic [NUM_QUEUES-1:0] queue_normal_a0;
  logic [NUM_QUEUES-1:0] queue_refuse_a0;
  logic [NUM_QUEUES-1:0] queue_backlog_a0;
  logic [NUM_QUEUES-1:0] queue_normal_a1_q;
  logic [NUM_QUEUES-1:0] queue_refuse_a1_q;
  logic [NUM_QUEUES-1:0] queue_backlog_a1_q;
  smie_op_kind_e [NUM_QUEUES-1:0] queue_kind_a1_q;
  logic [NUM_SLOTS-1:0] cap_rd_spare_a0;
  logic [NUM_SLOTS-1:0] cap_wr_spare_a0;
  logic [NUM_SLOTS-1:0] cap_rd_spare_a1_q;
  logic [NUM_SLOTS-1:0] cap_wr_spare_a1_q;
  logic credit_wq_spare_a1_q;
  logic credit_ar_spare_a1_q;
  logic credit_wtag_spare_a1_q;

  // resource state
  logic [NUM_SLOTS-1:0][CAP_W-1:0] cap_rd_count_q;
  logic [NUM_SLOTS-1:0][CAP_W-1:0] cap_wr_count_q;
  logic [CREDIT_W-1:0] credit_wq_q;
  logic [CREDIT_W-1:0] credit_ar_q;
  logic [CREDIT_W-1:0] credit_wtag_q;
  logic signed [METER_W-1:0] meter_q;
  logic signed [METER_W-1:0] meter_now_a1;
  logic meter_ok_a1;

  // pick stage
  pick_info_t pick_q;
  pick_info_t pick_d;
  logic pick_older_valid_q;
  logic [QUEUE_W-1:0] pick_older_queue_q;
  logic [NUM_QUEUES-1:0] recent_mask_a1;
  logic [NUM_QUEUES-1:0] queue_normal_ok_a1;
  logic [NUM_QUEUES-1:0] queue_refuse_ok_a1;
  logic [QUEUE_W-1:0] refuse_queue_a1;
  logic [QUEUE_W-1:0] refuse_ptr_q;
  logic [NUM_SRCS-1:0] src_eligible_a1;
  logic [NUM_SRCS-1:0] src_positive_a1;
  logic [NUM_SRCS-1:0] src_strict_a1;
  logic [SRC_W-1:0] src_pick_a1;
  logic [SRC_W-1:0] src_ptr_q;
  logic src_refill_a1;
  logic [NUM_SRCS-1:0][SLOT_W-1:0] slot_pick_a1;
  smie_op_kind_e [NUM_SRCS-1:0] slot_kind_a1;
  smie_op_kind_e pick_kind_a1;
  logic [NUM_SRCS-1:0] slot_refill_a1;
  logic [NUM_SRCS-1:0][SLOT_W-1:0] slot_ptr_q;
  logic normal_gate_a1;
  logic normal_pick_a1;
  logic refuse_pick_a1;
  logic [QUEUE_W-1:0] pick_queue_a1;

  // deficits
  logic signed [DEFICIT_W-1:0] src_deficit_q[NUM_SRCS];
  logic signed [DEFICIT_W-1:0] src_deficit_d[NUM_SRCS];
  logic signed [DEFICIT_W-1:0] slot_deficit_q[NUM_QUEUES];
  logic signed [DEFICIT_W-1:0] slot_deficit_d[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] slot_deficit_we;
  logic [NUM_SRCS-1:0] src_backlog_a1;

  function automatic logic op_needs_wtag(smie_op_kind_e kind);
    return kind inside {OP_WRITE, OP_INIT, OP_WBACK};
  endfunction

  function automatic logic [DEFICIT_W-1:0] quantum(logic [WEIGHT_W-1:0] weight);
    return (weight == '0) ? DEFICIT_W'(1) : DEFICIT_W'(weight);
  endfunction

  // deficit after a refill, credit is kept up to one quantum and an idle queue keeps only debt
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

  // lowest set bit, from a log-depth prefix or rather than a carry chain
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

  // queues whose index has bit b set, for a tree encoder
  function automatic logic [NUM_QUEUES-1:0] queue_bit_mask(int b);
    logic [NUM_QUEUES-1:0] mask;
    for (int i = 0; i < NUM_QUEUES; i++) begin
      mask[i] = ((i >> b) & 1) == 1;
    end
    return mask;
  endfunction

  function automatic logic [NUM_SLOTS-1:0] slot_bit_mask(int b);
    logic [NUM_SLOTS-1:0] mask;
    for (int i = 0; i < NUM_SLOTS; i++) begin
      mask[i] = ((i >> b) & 1) == 1;
    end
    return mask;
  endfunction

  // index of the first set bit at or after start, wrapping round
  function automatic logic [QUEUE_W-1:0] rotate_first(logic [NUM_QUEUES-1:0] vec,
                                                      logic [QUEUE_W-1:0] start);
    logic [NUM_QUEUES-1:0] upper;
    logic [NUM_QUEUES-1:0] pool;
    logic [NUM_QUEUES-1:0] first;
    logic [QUEUE_W-1:0] index;
    upper = vec & ({NUM_QUEUES{1'b1}} << start);
    pool  = (|upper) ? upper : vec;
    first = lowest_queue(pool);
    for (int b = 0; b < QUEUE_W; b++) begin
      index[b] = |(first & queue_bit_mask(b));
    end
    return index;
  endfunction

  function automatic logic [SLOT_W-1:0] rotate_slot(logic [NUM_SLOTS-1:0] vec,
                                                    logic [SLOT_W-1:0] start);
    logic [NUM_SLOTS-1:0] upper;
    logic [NUM_SLOTS-1:0] pool;
    logic [NUM_SLOTS-1:0] first;
    logic [SLOT_W-1:0] index;
    upper = vec & ({NUM_SLOTS{1'b1}} << start);
    pool  = (|upper) ? upper : vec;
    first = lowest_slot(pool);
    for (int b = 0; b < SLOT_W; b++) begin
      index[b] = |(first & slot_bit_mask(b));
    end
    return index;
  endfunction

  // Positive deficits go first. A candidate with a positive deficit that is masked by its
  // own recent pick holds the refill back, so the mask does not reset the round, and the
  // pool stays empty. The caller lets the others borrow when nothing else can go.
  task automatic select_level(
      input logic [NUM_SLOTS-1:0] eligible, input logic [NUM_SLOTS-1:0] waiting,
      input logic [NUM_SLOTS-1:0] positive, input logic [NUM_SLOTS-1:0] refilled,
      output logic [NUM_SLOTS-1:0] pool, output logic refill_now);
    refill_now = 1'b0;
    if (|(eligible & positive)) begin
      pool = eligible & positive;
    end else if (|(waiting & positive)) begin
      pool = '0;
    end else begin
      refill_now = 1'b1;
      pool = (|(eligible & refilled)) ? (eligible & refilled) : eligible;
    end
  endtask

  // eligibility from the heads, corrected for the pick in flight
  always_comb begin
    for (int t = 0; t < NUM_SLOTS; t++) begin
      logic [CAP_W:0] rd_base;
      logic [CAP_W:0] wr_base;
      rd_base = {1'b0, cap_rd_count_q[t]} + (CAP_W + 1)'(pick_q.valid && pick_q.capped &&
          !pick_q.cap_write && pick_q.slot == SLOT_W'(t));
      wr_base = {1'b0, cap_wr_count_q[t]} + (CAP_W + 1)'(pick_q.valid && pick_q.capped &&
          pick_q.cap_write && pick_q.slot == SLOT_W'(t));
      cap_rd_spare_a0[t] = rd_base + 1'b1 < {1'b0, keystore_arb_slot_max_rd[t]};
      cap_wr_spare_a0[t] = wr_base + 1'b1 < {1'b0, keystore_arb_slot_max_wr[t]};
      for (int s = 0; s < NUM_SRCS; s++) begin
        smie_op_kind_e kind;
        logic ready;
        logic capped;
        logic cap_ok;
        logic credit_ok;
        kind   = optable_arb_head_kind[s][t];
        ready  = optable_arb_head_ready[s][t];
        capped = (s != SRC_MAINT) && (kind inside {OP_READ, OP_WRITE, OP_PWRITE});
        if (!capped) begin
          cap_ok = 1'b1;
        end else if (kind == OP_READ) begin
          cap_ok = rd_base < {1'b0, keystore_arb_slot_max_rd[t]};
        end else begin
          cap_ok = wr_base < {1'b0, keystore_arb_slot_max_wr[t]};
        end
        credit_ok = (!op_needs_wq(kind) ||
                     credit_wq_q > CREDIT_W'(pick_q.valid && pick_q.needs_wq)) &&
            (!op_is_read_type(kind) || credit_ar_q > CREDIT_W'(pick_q.valid && pick_q.needs_ar)) &&
            (!op_needs_wtag(kind) || credit_wtag_q > CREDIT_W'(pick_q.valid && pick_q.needs_wtag));
        // A refusal skips weight, cap, credit and meter but still waits for head_ready, so
        // it keeps its place behind its hazard and id predecessors.
        queue_refuse_a0[s*NUM_SLOTS+t] = ready && (optable_arb_head_refuse[s][t] ||
            !keystore_arb_slot_usable[t]);
        queue_backlog_a0[s*NUM_SLOTS+t] = ready && !optable_arb_head_refuse[s][t] &&
            keystore_arb_slot_usable[t];
        queue_normal_a0[s*NUM_SLOTS+t] = queue_backlog_a0[s*NUM_SLOTS+t] &&
            !keystore_arb_slot_hold[t] && cap_ok && credit_ok;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_normal_a1_q      <= '0;
      queue_refuse_a1_q      <= '0;
      queue_backlog_a1_q     <= '0;
      queue_kind_a1_q        <= '0;
      cap_rd_spare_a1_q      <= '0;
      cap_wr_spare_a1_q      <= '0;
      credit_wq_spare_a1_q   <= 1'b0;
      credit_ar_spare_a1_q   <= 1'b0;
      credit_wtag_spare_a1_q <= 1'b0;
    end else begin
      queue_normal_a1_q      <= queue_normal_a0;
      queue_refuse_a1_q      <= queue_refuse_a0;
      queue_backlog_a1_q     <= queue_backlog_a0;
      queue_kind_a1_q        <= optable_arb_head_kind;
      cap_rd_spare_a1_q      <= cap_rd_spare_a0;
      cap_wr_spare_a1_q      <= cap_wr_spare_a0;
      credit_wq_spare_a1_q   <= credit_wq_q > CREDIT_W'(1 + (pick_q.valid && pick_q.needs_wq));
      credit_ar_spare_a1_q   <= credit_ar_q > CREDIT_W'(1 + (pick_q.valid && pick_q.needs_ar));
      credit_wtag_spare_a1_q <= credit_wtag_q > CREDIT_W'(1 + (pick_q.valid && pick_q.needs_wtag));
    end
  end

  // the queues picked in the last two cycles still show their old head
  always_comb begin
    recent_mask_a1 = '0;
    if (pick_q.valid) begin
      recent_mask_a1[{pick_q.src, pick_q.slot}] = 1'b1;
    end
    if (pick_older_valid_q) begin
      recent_mask_a1[pick_older_queue_q] = 1'b1;
    end
  end

  // a resource taken by the last pick must have a spare unit
  always_comb begin
    for (int s = 0; s < NUM_SRCS; s++) begin
      for (int t = 0; t < NUM_SLOTS; t++) begin
        smie_op_kind_e kind;
        logic capped;
        logic spare_ok;
        kind = queue_kind_a1_q[s*NUM_SLOTS+t];
        capped = (s != SRC_MAINT) && (kind inside {OP_READ, OP_WRITE, OP_PWRITE});
        spare_ok = 1'b1;
        if (pick_q.valid && !pick_q.refuse) begin
          if (capped && pick_q.capped && pick_q.slot == SLOT_W'(t) &&
              pick_q.cap_write == (kind != OP_READ)) begin
            spare_ok &= pick_q.cap_write ? cap_wr_spare_a1_q[t] : cap_rd_spare_a1_q[t];
          end
          if (op_needs_wq(kind) && pick_q.needs_wq) begin
            spare_ok &= credit_wq_spare_a1_q;
          end
          if (op_is_read_type(kind) && pick_q.needs_ar) begin
            spare_ok &= credit_ar_spare_a1_q;
          end
          if (op_needs_wtag(kind) && pick_q.needs_wtag) begin
            spare_ok &= credit_wtag_spare_a1_q;
          end
        end
        queue_normal_ok_a1[s*NUM_SLOTS+t] = queue_normal_a1_q[s*NUM_SLOTS+t] && spare_ok &&
            !recent_mask_a1[s*NUM_SLOTS+t] && keystore_arb_slot_usable[t] &&
            !keystore_arb_slot_hold[t];
      end
    end
  end

  assign queue_refuse_ok_a1 = queue_refuse_a1_q & ~recent_mask_a1;

  // mac slot meter, every head may go while a token is held
  assign meter_now_a1 = meter_q - ((pick_q.valid && !pick_q.refuse) ? $signed(
      {{(METER_W - 2) {1'b0}}, pick_q.cost}
  ) : '0);
  assign meter_ok_a1 = meter_now_a1 >= METER_W'(1);
  assign normal_gate_a1 = meter_ok_a1 && !keystore_arb_tweak_block;

  // refusals first
  assign refuse_queue_a1 = rotate_first(queue_refuse_ok_a1, refuse_ptr_q);
  assign refuse_pick_a1 = |queue_refuse_ok_a1;

  // second level, slots of every source in parallel
  always_comb begin
    for (int s = 0; s < NUM_SRCS; s++) begin
      logic [NUM_SLOTS-1:0] eligible;
      logic [NUM_SLOTS-1:0] waiting;
      logic [NUM_SLOTS-1:0] positive;
      logic [NUM_SLOTS-1:0] refilled;
      logic [NUM_SLOTS-1:0] pool;
      eligible = queue_normal_ok_a1[s*NUM_SLOTS+:NUM_SLOTS];
      waiting  = queue_normal_a1_q[s*NUM_SLOTS+:NUM_SLOTS];
      for (int t = 0; t < NUM_SLOTS; t++) begin
        positive[t] = slot_deficit_q[s*NUM_SLOTS+t] > 0;
        refilled[t] =
            slot_deficit_q[s*NUM_SLOTS+t] + $signed(quantum(keystore_arb_slot_weight[t])) > 0;
      end
      select_level(eligible, waiting, positive, refilled, pool, slot_refill_a1[s]);
      src_strict_a1[s] = |pool;
      slot_pick_a1[s]  = rotate_slot((|pool) ? pool : eligible, slot_ptr_q[s]);
      slot_kind_a1[s]  = queue_kind_a1_q[{SRC_W'(s), slot_pick_a1[s]}];
    end
  end

  // first level, sources, borrowing at the second level only when no source can go without
  always_comb begin
    logic [ NUM_SRCS-1:0] eligible;
    logic [ NUM_SRCS-1:0] waiting;
    logic [ NUM_SRCS-1:0] refilled;
    logic [NUM_SLOTS-1:0] pool;
    for (int s = 0; s < NUM_SRCS; s++) begin
      src_eligible_a1[s] = |queue_normal_ok_a1[s*NUM_SLOTS+:NUM_SLOTS];
      src_backlog_a1[s]  = |queue_backlog_a1_q[s*NUM_SLOTS+:NUM_SLOTS];
      src_positive_a1[s] = src_deficit_q[s] > 0;
      waiting[s]         = |queue_normal_a1_q[s*NUM_SLOTS+:NUM_SLOTS];
      refilled[s]        = src_deficit_q[s] + $signed(quantum(regs_arb_src_weight[s])) > 0;
    end
    eligible = (|src_strict_a1) ? src_strict_a1 : src_eligible_a1;
    select_level(NUM_SLOTS'(eligible), NUM_SLOTS'(waiting), NUM_SLOTS'(src_positive_a1),
                 NUM_SLOTS'(refilled), pool, src_refill_a1);
    src_pick_a1 = SRC_W'(rotate_slot((|pool) ? pool : NUM_SLOTS'(eligible), SLOT_W'(src_ptr_q)));
  end

  assign normal_pick_a1 = !refuse_pick_a1 && normal_gate_a1 && (|src_eligible_a1);
  assign pick_queue_a1 = refuse_pick_a1 ? refuse_queue_a1 :
      {src_pick_a1, slot_pick_a1[src_pick_a1]};

  // kind of each source's candidate is muxed beside the source choice
  assign pick_kind_a1 = refuse_pick_a1 ? queue_kind_a1_q[refuse_queue_a1] : slot_kind_a1[src_pick_a1];

  always_comb begin
    smie_op_kind_e kind;
    kind = pick_kind_a1;
    pick_d = '0;
    pick_d.valid = refuse_pick_a1 || normal_pick_a1;
    pick_d.refuse = refuse_pick_a1;
    pick_d.src = pick_queue_a1[QUEUE_W-1:SLOT_W];
    pick_d.slot = pick_queue_a1[SLOT_W-1:0];
    pick_d.capped    = normal_pick_a1 && (pick_d.src != SRC_W'(SRC_MAINT)) &&
        (kind inside {OP_READ, OP_WRITE, OP_PWRITE});
    pick_d.cap_write = kind != OP_READ;
    pick_d.needs_wq = normal_pick_a1 && op_needs_wq(kind);
    pick_d.needs_ar = normal_pick_a1 && op_is_read_type(kind);
    pick_d.needs_wtag = normal_pick_a1 && op_needs_wtag(kind);
    pick_d.cost = op_mac_cost(kind);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_q                <= '0;
      pick_older_valid_q    <= 1'b0;
      pick_older_queue_q    <= '0;
      arb_optable_pick_kind <= OP_READ;
    end else begin
      pick_q                <= pick_d;
      pick_older_valid_q    <= pick_q.valid;
      pick_older_queue_q    <= {pick_q.src, pick_q.slot};
      arb_optable_pick_kind <= pick_kind_a1;
    end
  end

  assign arb_optable_pick_valid  = pick_q.valid;
  assign arb_optable_pick_src    = pick_q.src;
  assign arb_optable_pick_slot   = pick_q.slot;
  assign arb_optable_pick_refuse = pick_q.refuse;

  // round robin pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      src_ptr_q    <= '0;
      slot_ptr_q   <= '0;
      refuse_ptr_q <= '0;
    end else begin
      if (normal_pick_a1) begin
        src_ptr_q <= src_pick_a1;
        slot_ptr_q[src_pick_a1] <= slot_pick_a1[src_pick_a1];
      end
      if (refuse_pick_a1) begin
        refuse_ptr_q <= (refuse_queue_a1 == QUEUE_W'(NUM_QUEUES - 1)) ? '0 : refuse_queue_a1 + 1'b1;
      end
    end
  end

  // deficits, charged one cycle after the pick
  always_comb begin
    for (int s = 0; s < NUM_SRCS; s++) begin
      logic signed [DEFICIT_W-1:0] charged;
      charged = src_deficit_q[s];
      if (pick_q.valid && !pick_q.refuse && pick_q.src == SRC_W'(s) &&
          charged > DEFICIT_FLOOR) begin
        charged = charged - $signed(DEFICIT_W'(pick_q.cost));
      end
      src_deficit_d[s] = (normal_pick_a1 && src_refill_a1) ?
          refill(charged, regs_arb_src_weight[s], src_backlog_a1[s]) : charged;
    end
  end

  always_comb begin
    slot_deficit_d  = slot_deficit_q;
    slot_deficit_we = '0;
    if (pick_q.valid && !pick_q.refuse && slot_deficit_q[{pick_q.src, pick_q.slot}] > DEFICIT_FLOOR)
        begin
      slot_deficit_we[{pick_q.src, pick_q.slot}] = 1'b1;
      slot_deficit_d[{pick_q.src, pick_q.slot}] = slot_deficit_q[{pick_q.src, pick_q.slot}] -
          $signed(DEFICIT_W'(pick_q.cost));
    end
    if (normal_pick_a1 && slot_refill_a1[src_pick_a1]) begin
      for (int t = 0; t < NUM_SLOTS; t++) begin
        slot_deficit_we[{src_pick_a1, SLOT_W'(t)}] = 1'b1;
        slot_deficit_d[{
          src_pick_a1, SLOT_W'(t)
        }] = refill(
          slot_deficit_d[{
            src_pick_a1, SLOT_W'(t)
          }],
          keystore_arb_slot_weight[t],
          queue_backlog_a1_q[{
            src_pick_a1, SLOT_W'(t)
          }]
        );
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      src_deficit_q <= '{default: '0};
    end else begin
      src_deficit_q <= src_deficit_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_deficit_q <= '{default: '0};
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (slot_deficit_we[q]) begin
          slot_deficit_q[q] <= slot_deficit_d[q];
        end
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
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meter_q <= METER_CAP;
    end else begin
      meter_q <= (meter_now_a1 >= METER_CAP) ? METER_CAP : meter_now_a1 + 1'b1;
    end
  end

endmodule
