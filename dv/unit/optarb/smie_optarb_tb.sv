module smie_optarb_tb;
  import smie_pkg::*;
  import smie_list_pkg::*;
  import smie_arb_pkg::*;

  import "DPI-C" function void smie_optarb_exit(input int code);

  localparam int unsigned NUM_CPL_PORTS = 3;
  localparam int unsigned AR_DEPTH = 32;
  localparam int unsigned WTAG_DEPTH = 32;
  localparam int unsigned METER_SLACK = 3;
  localparam int unsigned METER_WINDOW = 64;
  localparam int unsigned MERGE_TO_GRANT_MAX = 8;
  localparam int unsigned CPL_TO_GRANT_MAX = 11;
  localparam int unsigned PICK_TO_GRANT = 3;
  localparam int unsigned HIST_DEPTH = 8;

  // request record of the model
  typedef struct {
    smie_op_kind_e kind;
    int            src;
    int            axi_id;
    int            trk;
    int            slot;
    longint        line;
    int            arrival;
    longint        seq;
    bit            merged;
    bit            picked;
    bit            refused;
    bit            completed;
    bit            cpl_issued;
    bit            closing_first;
    bit            closing_second;
    bit            ready_at_merge;
    longint        t_merge;
    longint        t_pick;
    longint        t_cpl;
    int            op;
  } req_t;

  // traffic of one source
  typedef struct {
    bit enable;
    int rate;
    int backlog;
    int slots[$];
    int kinds[$];
    int id_pool;
    int line_pool;
    longint line_base;
  } source_cfg_t;

  logic clk;
  logic rst_n;

  // dut signals
  logic [TIME_W-1:0] optable_ingress_time;
  logic [NUM_SRCS-1:0] src_optable_req_valid;
  smie_req_t [NUM_SRCS-1:0] src_optable_req;
  logic [NUM_SRCS-1:0] optable_src_req_ready;
  logic [NUM_SLOTS-1:0] slot_closing;
  logic [NUM_SLOTS-1:0] slot_usable;
  logic [NUM_SLOTS-1:0] slot_hold;
  logic [NUM_SLOTS-1:0][DOMAIN_W-1:0] slot_domain;
  logic [NUM_SLOTS-1:0][GEN_W-1:0] slot_gen;
  logic [NUM_SLOTS-1:0][WEIGHT_W-1:0] slot_weight;
  logic [NUM_SLOTS-1:0][CAP_W-1:0] slot_max_rd;
  logic [NUM_SLOTS-1:0][CAP_W-1:0] slot_max_wr;
  logic tweak_block;
  logic [NUM_SRCS-1:0][WEIGHT_W-1:0] src_weight;
  logic [NUM_DOMAINS-1:0] job_stale;
  logic [NUM_SLOTS-1:0] optable_arb_wback_stale;
  logic [NUM_SLOTS-1:0] maint_pending;
  logic [2:0] optable_arb_append_valid;
  smie_list_t [2:0] optable_arb_append_list;
  logic [NUM_SRCS-1:0] src_optable_next_valid;
  logic [NUM_SRCS-1:0][TIME_W-1:0] src_optable_next_time;
  logic arb_optable_pick_valid;
  smie_list_t arb_optable_pick_list;
  logic [SLOT_W-1:0] arb_optable_pick_slot;
  logic arb_optable_pick_refuse;
  logic optable_tweak_grant_valid;
  smie_ctx_t optable_tweak_grant;
  logic optable_refuse_valid;
  smie_ctx_t optable_refuse;
  logic [NUM_CPL_PORTS-1:0] cpl_valid;
  logic [NUM_CPL_PORTS-1:0][OP_W-1:0] cpl_op;
  logic [SLOT_W-1:0] query_slot;
  logic slot_live;
  logic [1:0] wq_credit;
  logic wtag_credit;
  logic ar_credit;
  logic [NUM_PORTS-1:0] rdone_valid;
  logic [NUM_PORTS-1:0][SLOT_W-1:0] rdone_slot;
  logic [NUM_PORTS-1:0] bdone_valid;
  logic [NUM_PORTS-1:0][SLOT_W-1:0] bdone_slot;

  smie_optable u_optable (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .optable_ingress_time         (optable_ingress_time),
      .src_optable_req_valid        (src_optable_req_valid),
      .src_optable_req              (src_optable_req),
      .optable_src_req_ready        (optable_src_req_ready),
      .src_optable_next_valid       (src_optable_next_valid),
      .src_optable_next_time        (src_optable_next_time),
      .keystore_optable_slot_closing(slot_closing),
      .keystore_optable_slot_domain (slot_domain),
      .keystore_optable_slot_gen    (slot_gen),
      .search_optable_job_stale     (job_stale),
      .optable_arb_wback_stale      (optable_arb_wback_stale),
      .optable_arb_append_valid     (optable_arb_append_valid),
      .optable_arb_append_list      (optable_arb_append_list),
      .arb_optable_pick_valid       (arb_optable_pick_valid),
      .arb_optable_pick_list        (arb_optable_pick_list),
      .arb_optable_pick_refuse      (arb_optable_pick_refuse),
      .optable_tweak_grant_valid    (optable_tweak_grant_valid),
      .optable_tweak_grant          (optable_tweak_grant),
      .optable_refuse_valid         (optable_refuse_valid),
      .optable_refuse               (optable_refuse),
      .dnport_optable_cpl_rd_valid  (cpl_valid[0]),
      .dnport_optable_cpl_rd_op     (cpl_op[0]),
      .dnport_optable_cpl_wr_valid  (cpl_valid[1]),
      .dnport_optable_cpl_wr_op     (cpl_op[1]),
      .wpath_optable_cpl_valid      (cpl_valid[2]),
      .wpath_optable_cpl_op         (cpl_op[2]),
      .maint_optable_slot_pending   (maint_pending),
      .keystore_optable_query_slot  (query_slot),
      .optable_keystore_slot_live   (slot_live)
  );

  smie_arb u_arb (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .optable_arb_append_valid(optable_arb_append_valid),
      .optable_arb_append_list (optable_arb_append_list),
      .optable_arb_wback_stale (optable_arb_wback_stale),
      .keystore_arb_slot_usable(slot_usable),
      .keystore_arb_slot_hold  (slot_hold),
      .keystore_arb_slot_weight(slot_weight),
      .keystore_arb_slot_max_rd(slot_max_rd),
      .keystore_arb_slot_max_wr(slot_max_wr),
      .keystore_arb_tweak_block(tweak_block),
      .regs_arb_src_weight     (src_weight),
      .wpath_arb_wq_credit     (wq_credit),
      .wpath_arb_wtag_credit   (wtag_credit),
      .dnport_arb_ar_credit    (ar_credit),
      .ingress_arb_rdone_valid (rdone_valid),
      .ingress_arb_rdone_slot  (rdone_slot),
      .ingress_arb_bdone_valid (bdone_valid),
      .ingress_arb_bdone_slot  (bdone_slot),
      .arb_optable_pick_valid  (arb_optable_pick_valid),
      .arb_optable_pick_list   (arb_optable_pick_list),
      .arb_optable_pick_slot   (arb_optable_pick_slot),
      .arb_optable_pick_refuse (arb_optable_pick_refuse)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // model state
  req_t reqs[$];
  int pending[NUM_SRCS][$];
  int trk_users[NUM_SRCS][NUM_RD_TRK][$];
  bit trk_share;
  bit active[int];
  int op_owner[NUM_OPS];
  int line_live[longint][$];
  source_cfg_t cfg[NUM_SRCS];
  int ungranted[NUM_SRCS];
  int next_id[NUM_SRCS];
  int ungranted_slot[NUM_SRCS][NUM_SLOTS];
  longint cycle;
  longint merge_seq;
  int errors;
  int live_count;
  int max_live;
  bit completions_on;
  int cpl_min;
  int cpl_max;
  int done_min;
  int done_max;
  int credit_rate;
  bit wq_hold;
  bit wtag_hold;
  bit rdone_hold[NUM_SLOTS];
  bit bdone_hold[NUM_SLOTS];

  // completions and upstream answers waiting for their cycle
  longint cpl_due[NUM_CPL_PORTS][$];
  int cpl_req[NUM_CPL_PORTS][$];
  longint done_due[NUM_PORTS][2][$];
  int done_slot[NUM_PORTS][2][$];
  int rd_out[NUM_SLOTS];
  int wr_out[NUM_SLOTS];
  int ar_occ;
  int wtag_occ;
  int wq_occ;
  int wq_return_due[$];
  int ar_credit_delay;
  longint ar_return_due[$];

  // statistics
  longint src_cost[NUM_SRCS];
  longint slot_cost[NUM_SRCS][NUM_SLOTS];
  longint kind_count[NUM_SRCS][8];
  bit stat_on;
  int cost_window[$];
  int live_hist[$];
  int live_ambiguous_hist[$];

  // +stop_at_failure ends the run at the first failing check, for planted-fault runs
  bit stop_at_failure = $test$plusargs("stop_at_failure");

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, msg);
    end
    if (stop_at_failure) $fatal(1, "stopped at the first failing check");
  endfunction

  function automatic bit time_older(int a, int b);
    logic [TIME_W-1:0] diff;
    diff = TIME_W'(a - b);
    return diff[TIME_W-1];
  endfunction

  function automatic bit id_linked(smie_op_kind_e kind);
    return kind inside {OP_READ, OP_WRITE, OP_PWRITE};
  endfunction

  function automatic int id_channel(smie_op_kind_e kind);
    return (kind == OP_READ) ? 0 : 1;
  endfunction

  function automatic bit counted(int src, smie_op_kind_e kind);
    return (src != SRC_MAINT) && (kind inside {OP_READ, OP_WRITE, OP_PWRITE});
  endfunction

  function automatic bit needs_wtag(smie_op_kind_e kind);
    return kind inside {OP_WRITE, OP_INIT, OP_WBACK};
  endfunction

  // new request in arrival order of its source
  function automatic int add_request(int src, smie_op_kind_e kind, int slot, longint line,
                                     int axi_id, int want_trk = -1);
    req_t r;
    int   trk;
    trk = want_trk;
    for (int t = 0; t < NUM_RD_TRK && trk < 0; t++) begin
      if (trk_users[src][t].size() == 0) begin
        trk = t;
        break;
      end
    end
    if (trk < 0 && trk_share) begin
      trk = $urandom_range(NUM_RD_TRK - 1);
    end
    if (trk < 0) begin
      return -1;
    end
    r = '{kind: kind, default: 0};
    r.src = src;
    r.axi_id = axi_id;
    r.trk = trk;
    r.slot = slot;
    r.line = line;
    r.arrival = int'(optable_ingress_time);
    r.op = -1;
    reqs.push_back(r);
    trk_users[src][trk].push_back(reqs.size() - 1);
    pending[src].push_back(reqs.size() - 1);
    ungranted[src]++;
    ungranted_slot[src][slot]++;
    active[reqs.size()-1] = 1'b1;
    return reqs.size() - 1;
  endfunction

  function automatic int unfinished(int src);
    int count;
    count = pending[src].size();
    return count;
  endfunction

  // random traffic

  task automatic generate_traffic();
    for (int s = 0; s < NUM_SRCS; s++) begin
      if (cfg[s].enable && ungranted[s] < cfg[s].backlog && $urandom_range(99) < cfg[s].rate) begin
        smie_op_kind_e kind;
        int slot;
        longint line;
        int id;
        kind = smie_op_kind_e'(cfg[s].kinds[$urandom_range(cfg[s].kinds.size()-1)]);
        slot = cfg[s].slots[$urandom_range(cfg[s].slots.size()-1)];
        foreach (cfg[s].slots[i]) begin
          if (ungranted_slot[s][cfg[s].slots[i]] < ungranted_slot[s][slot]) slot = cfg[s].slots[i];
        end
        if (kind == OP_WBACK && wback_open(slot)) kind = OP_INIT;
        if (cfg[s].line_pool > 0) begin
          line = cfg[s].line_base + longint'($urandom_range(cfg[s].line_pool - 1));
        end else begin
          line = {$urandom, $urandom} & ((64'd1 << LINE_W) - 1);
        end
        if (cfg[s].id_pool > 0) begin
          id = $urandom_range(cfg[s].id_pool - 1);
        end else if (cfg[s].id_pool < 0) begin
          id = next_id[s];
          next_id[s] = (next_id[s] + 1) % 256;
        end else begin
          id = $urandom_range(255);
        end
        void'(add_request(s, kind, slot, line, id));
      end
    end
  endtask

  // present the head of every source, and for a port the arrival time behind it
  task automatic drive_arrivals();
    for (int s = 0; s < NUM_SRCS; s++) begin
      src_optable_next_valid[s] <= (s != SRC_MAINT) && (pending[s].size() > 1);
      src_optable_next_time[s] <= (s != SRC_MAINT && pending[s].size() > 1) ?
          TIME_W'(reqs[pending[s][1]].arrival) : '0;
      if (s == SRC_MAINT) maint_pending <= '0;
      if (pending[s].size() > 0) begin
        req_t r;
        r = reqs[pending[s][0]];
        if (s == SRC_MAINT) maint_pending[r.slot] <= 1'b1;
        src_optable_req_valid[s] <= 1'b1;
        src_optable_req[s] <= '{
            kind: r.kind,
            src: SRC_W'(r.src),
            axi_id: ID_W'(r.axi_id),
            trk: TRK_W'(r.trk),
            slot: SLOT_W'(r.slot),
            line: LINE_W'(r.line),
            arrival: TIME_W'(r.arrival)
        };
      end else begin
        src_optable_req_valid[s] <= 1'b0;
        src_optable_req[s] <= '0;
      end
    end
  endtask

  // Merge order: lane 0 takes the oldest head, ties to the lower source. Lane 1 takes the
  // next oldest head when it is older than the next arrival of lane 0's source, names another
  // line and is not a maintenance head stamped in the previous cycle, and both held entries are
  // needed for it.
  function automatic bit head_before(int a, int b);
    int ta;
    int tb;
    ta = reqs[pending[a][0]].arrival;
    tb = reqs[pending[b][0]].arrival;
    return time_older(ta, tb) || (ta == tb && a < b);
  endfunction

  int merge_two_count;
  int merge_lane1_idle_line;
  int merge_lane1_idle_next;
  int merge_lane1_idle_fresh;

  task automatic sample_merge();
    int first;
    int second;
    bit second_ok;
    int lanes[$];
    first  = -1;
    second = -1;
    for (int s = 0; s < NUM_SRCS; s++) begin
      if (src_optable_req_valid[s]) begin
        if (first < 0 || head_before(s, first)) begin
          second = first;
          first  = s;
        end else if (second < 0 || head_before(s, second)) begin
          second = s;
        end
      end
    end
    second_ok = second >= 0;
    if (second_ok && reqs[pending[second][0]].line == reqs[pending[first][0]].line) begin
      second_ok = 1'b0;
      merge_lane1_idle_line++;
    end
    if (second_ok && pending[first].size() > 1 && first != SRC_MAINT) begin
      int tn;
      int ts;
      tn = reqs[pending[first][1]].arrival;
      ts = reqs[pending[second][0]].arrival;
      if (time_older(tn, ts) || (tn == ts && first < second)) begin
        second_ok = 1'b0;
        merge_lane1_idle_next++;
      end
    end
    if (second_ok && second == SRC_MAINT &&
        TIME_W'(reqs[pending[second][0]].arrival) == optable_ingress_time - 1'b1) begin
      second_ok = 1'b0;
      merge_lane1_idle_fresh++;
    end
    for (int s = 0; s < NUM_SRCS; s++) begin
      if (src_optable_req_valid[s] && optable_src_req_ready[s]) begin
        if (s != first && !(s == second && second_ok)) begin
          fail($sformatf("merge took source %0d, lanes allow sources %0d and %0d", s, first,
                         second_ok ? second : -1));
        end
      end
    end
    if (second_ok && src_optable_req_valid[second] && optable_src_req_ready[second] &&
        !optable_src_req_ready[first]) begin
      fail($sformatf("lane 1 took source %0d without lane 0", second));
    end
    if (second_ok && optable_src_req_ready[first] && !optable_src_req_ready[second] &&
        u_optable.alloc_valid_q == 2'b11) begin
      fail($sformatf("lane 1 idled on source %0d with two entries held", second));
    end
    if (first >= 0 && optable_src_req_ready[first]) lanes.push_back(first);
    if (second >= 0 && optable_src_req_ready[second] && src_optable_req_valid[second]) begin
      lanes.push_back(second);
    end
    if (lanes.size() == 2) merge_two_count++;
    foreach (lanes[k]) begin
      int id;
      int s;
      s  = lanes[k];
      id = pending[s].pop_front();
      reqs[id].merged = 1'b1;
      reqs[id].seq = merge_seq++;
      reqs[id].t_merge = cycle;
      reqs[id].closing_first = slot_closing[reqs[id].slot];
      reqs[id].closing_second = slot_closing[reqs[id].slot];
      reqs[id].ready_at_merge = ready_now(id);
      merged_now.push_back(id);
      line_live[reqs[id].line].push_back(id);
      live_count++;
      if (live_count > NUM_OPS) begin
        fail($sformatf("%0d live operations, more than the table holds", live_count));
      end
      if (live_count > max_live) begin
        max_live = live_count;
      end
    end
  endtask

  int merged_last[$];
  int merged_now [$];

  // the refuse mark is sampled one cycle after the handshake
  task automatic sample_closing_late();
    foreach (merged_last[i]) begin
      reqs[merged_last[i]].closing_second = slot_closing[reqs[merged_last[i]].slot];
    end
    merged_last = merged_now;
    merged_now.delete();
  endtask

  int usable_hist[$];
  bit usable_was[NUM_SLOTS][$];
  bit stale_hist[HIST_DEPTH][NUM_DOMAINS];
  int max_rd_hist[HIST_DEPTH][NUM_SLOTS];
  int max_wr_hist[HIST_DEPTH][NUM_SLOTS];

  // slot state of the last cycles, index 0 is this cycle
  task automatic sample_history();
    for (int h = HIST_DEPTH - 1; h > 0; h--) begin
      stale_hist[h]  = stale_hist[h-1];
      max_rd_hist[h] = max_rd_hist[h-1];
      max_wr_hist[h] = max_wr_hist[h-1];
    end
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      stale_hist[0][d] = job_stale[d];
    end
    for (int t = 0; t < NUM_SLOTS; t++) begin
      max_rd_hist[0][t] = int'(slot_max_rd[t]);
      max_wr_hist[0][t] = int'(slot_max_wr[t]);
    end
  endtask

  // a grant leaves PICK_TO_GRANT cycles after the arbiter's decision
  function automatic int max_rd_at_pick(int slot);
    return max_rd_hist[PICK_TO_GRANT][slot];
  endfunction

  function automatic int max_wr_at_pick(int slot);
    return max_wr_hist[PICK_TO_GRANT][slot];
  endfunction

  // set in every cycle the decision can have sampled, for the job named by the low trk bits
  function automatic bit stale_around_pick(int job);
    return stale_hist[PICK_TO_GRANT-1][job] && stale_hist[PICK_TO_GRANT][job] &&
        stale_hist[PICK_TO_GRANT+1][job];
  endfunction

  function automatic bit stale_any(int job);
    for (int h = 0; h < HIST_DEPTH; h++) begin
      if (stale_hist[h][job]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // the search has at most one write-back of a slot waiting for its grant
  function automatic bit wback_open(int slot);
    foreach (active[i]) begin
      if (reqs[i].kind == OP_WBACK && reqs[i].slot == slot && !reqs[i].picked) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit same_list(req_t a, req_t b);
    return a.src == b.src && a.slot == b.slot && op_class(a.kind) == op_class(b.kind);
  endfunction

  // no live same-line request in the last cycles and every older same-id request granted
  function automatic bit ready_now(int id);
    foreach (line_live[reqs[id].line][i]) begin
      int other;
      other = line_live[reqs[id].line][i];
      if (other != id && reqs[other].seq < merge_seq - 1) return 1'b0;
    end
    foreach (recent_cpl[i]) begin
      if (reqs[recent_cpl[i]].line == reqs[id].line) return 1'b0;
    end
    if (id_linked(reqs[id].kind)) begin
      foreach (active[i]) begin
        if (i != id && reqs[i].merged && !reqs[i].picked && reqs[i].src == reqs[id].src &&
            id_linked(
                reqs[i].kind
            ) && id_channel(
                reqs[i].kind
            ) == id_channel(
                reqs[id].kind
            ) && reqs[i].axi_id == reqs[id].axi_id) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // grant and refusal outputs against the ordering rules
  task automatic check_grant(smie_ctx_t ctx, bit refused);
    int   id;
    req_t r;
    bit   usable_any;
    bit   usable_all;
    id = -1;
    foreach (trk_users[ctx.src][ctx.trk][i]) begin
      int other;
      other = trk_users[ctx.src][ctx.trk][i];
      if (id < 0 && reqs[other].merged && !reqs[other].picked && reqs[other].line == longint'(ctx.line))
          begin
        id = other;
      end
    end
    if (id < 0) begin
      fail($sformatf("grant of unknown request src %0d trk %0d", ctx.src, ctx.trk));
      return;
    end
    r = reqs[id];
    if (!r.merged || r.picked) begin
      fail($sformatf("request %0d granted twice or before its merge", id));
      return;
    end
    if (ctx.kind != r.kind || ctx.slot != SLOT_W'(r.slot) || ctx.line != LINE_W'(r.line)) begin
      fail($sformatf("grant context of request %0d does not match its arrival", id));
    end
    if (op_owner[ctx.op] >= 0) begin
      fail($sformatf("op %0d granted while still held by request %0d", ctx.op, op_owner[ctx.op]));
    end
    if (!refused && (ctx.domain != slot_domain[r.slot] || ctx.gen != slot_gen[r.slot])) begin
      fail($sformatf("request %0d granted with a stale domain or generation", id));
    end

    // same line: every older entry has completed
    foreach (line_live[r.line][i]) begin
      int other;
      other = line_live[r.line][i];
      if (reqs[other].seq < r.seq && !reqs[other].completed) begin
        fail($sformatf("request %0d picked before same-line request %0d completed", id, other));
        if (errors < 3) begin
          $display("  new %p", r);
          $display("  old %p", reqs[other]);
        end
      end
    end

    // same id: every older request has been picked
    if (id_linked(r.kind)) begin
      foreach (active[i]) begin
        if (reqs[i].merged && !reqs[i].picked && reqs[i].seq < r.seq && reqs[i].src == r.src &&
            id_linked(
                reqs[i].kind
            ) && id_channel(
                reqs[i].kind
            ) == id_channel(
                r.kind
            ) && reqs[i].axi_id == r.axi_id) begin
          fail($sformatf("request %0d picked before same-id request %0d", id, i));
        end
      end
    end

    // requests of one list that were ready at their merge keep their merge order
    if (r.ready_at_merge && !r.closing_first && !r.closing_second) begin
      foreach (active[i]) begin
        if (reqs[i].merged && !reqs[i].picked && reqs[i].seq < r.seq &&
            reqs[i].ready_at_merge && !reqs[i].closing_first && !reqs[i].closing_second &&
            same_list(
                reqs[i], r
            )) begin
          fail($sformatf("request %0d overtook request %0d of its list", id, i));
        end
      end
    end

    // refusal rule
    usable_any = 1'b0;
    usable_all = 1'b1;
    for (int k = 1; k <= 4; k++) begin
      if (usable_was[r.slot].size() >= k) begin
        usable_any |= usable_was[r.slot][usable_was[r.slot].size()-k];
        usable_all &= usable_was[r.slot][usable_was[r.slot].size()-k];
      end
    end
    if (refused) begin
      if (!(r.closing_first || r.closing_second) && usable_all && !(r.kind == OP_WBACK && stale_any(
              r.trk % NUM_DOMAINS
          ))) begin
        fail($sformatf("request %0d refused on a usable slot", id));
      end
    end else begin
      if (r.closing_first && r.closing_second) begin
        fail($sformatf("request %0d merged while its slot closed but was not refused", id));
      end
      if (!usable_any) begin
        fail($sformatf("request %0d granted on an unusable slot", id));
      end
      if (r.kind == OP_WBACK && stale_around_pick(r.trk % NUM_DOMAINS)) begin
        fail($sformatf("stale write-back %0d granted", id));
      end
    end

    reqs[id].picked = 1'b1;
    reqs[id].refused = refused;
    reqs[id].t_pick = cycle;
    reqs[id].op = ctx.op;
    op_owner[ctx.op] = id;
    ungranted[r.src]--;
    ungranted_slot[r.src][r.slot]--;
    kind_count[r.src][r.kind]++;

    if (refused) begin
      complete(id);
      return;
    end

    // resources of a normal grant
    if (stat_on) begin
      src_cost[r.src] += op_mac_cost(r.kind);
      slot_cost[r.src][r.slot] += op_mac_cost(r.kind);
    end
    cost_window[cost_window.size()-1] += op_mac_cost(r.kind);
    if (counted(r.src, r.kind)) begin
      if (r.kind == OP_READ) begin
        rd_out[r.slot]++;
        if (rd_out[r.slot] > max_rd_at_pick(r.slot)) begin
          fail($sformatf(
               "slot %0d has %0d reads out, cap %0d", r.slot, rd_out[r.slot], max_rd_at_pick(r.slot)
               ));
        end
      end else begin
        wr_out[r.slot]++;
        if (wr_out[r.slot] > max_wr_at_pick(r.slot)) begin
          fail(
              $sformatf(
              "slot %0d has %0d writes out, cap %0d", r.slot, wr_out[r.slot], max_wr_at_pick(r.slot)
              ));
        end
      end
      done_due[r.src][r.kind!=OP_READ].push_back(cycle + $urandom_range(done_max, done_min));
      done_slot[r.src][r.kind!=OP_READ].push_back(r.slot);
    end
    if (op_is_read_type(r.kind)) begin
      ar_occ++;
      if (ar_occ > AR_DEPTH) fail("address FIFO credit exceeded");
      ar_return_due.push_back(cycle + ar_credit_delay);
    end
    if (needs_wtag(r.kind)) begin
      wtag_occ++;
      if (wtag_occ > WTAG_DEPTH) fail("write tag FIFO credit exceeded");
    end
    if (op_needs_wq(r.kind)) begin
      wq_occ++;
      if (wq_occ > WQ_DEPTH) fail("write queue credit exceeded");
      wq_return_due.push_back(int'(cycle) + $urandom_range(credit_rate, 1));
    end

    // completion port by kind
    begin
      int port;
      if (r.kind inside {OP_READ, OP_SCRUB, OP_RAW}) begin
        port = 0;
      end else if (r.kind == OP_PWRITE) begin
        port = $urandom_range(1, 2);
      end else begin
        port = 1;
      end
      cpl_due[port].push_back(cycle + $urandom_range(cpl_max, cpl_min));
      cpl_req[port].push_back(id);
    end
  endtask

  int recent_cpl[$];
  longint recent_cpl_time[$];

  function automatic void complete(int id);
    int q[$];
    recent_cpl.push_back(id);
    recent_cpl_time.push_back(cycle);
    reqs[id].completed = 1'b1;
    reqs[id].t_cpl = cycle;
    op_owner[reqs[id].op] = -1;
    q = trk_users[reqs[id].src][reqs[id].trk].find_index() with (item == id);
    if (q.size() == 1) begin
      trk_users[reqs[id].src][reqs[id].trk].delete(q[0]);
    end
    active.delete(id);
    live_count--;
    q = line_live[reqs[id].line].find_index() with (item == id);
    if (q.size() == 1) begin
      line_live[reqs[id].line].delete(q[0]);
    end
  endfunction

  // completions whose time has come, one per port and cycle
  task automatic drive_completions();
    for (int p = 0; p < NUM_CPL_PORTS; p++) begin
      int best;
      best = -1;
      if (completions_on) begin
        foreach (cpl_due[p][i]) begin
          if (cpl_due[p][i] <= cycle && (best < 0 || cpl_due[p][i] < cpl_due[p][best])) begin
            best = i;
          end
        end
      end
      if (best >= 0) begin
        int id;
        id = cpl_req[p][best];
        cpl_valid[p] <= 1'b1;
        cpl_op[p] <= OP_W'(reqs[id].op);
        cpl_due[p].delete(best);
        cpl_req[p].delete(best);
        complete(id);
      end else begin
        cpl_valid[p] <= 1'b0;
        cpl_op[p] <= '0;
      end
    end
  endtask

  task automatic drive_dones();
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int w = 0; w < 2; w++) begin
        int best;
        best = -1;
        foreach (done_due[p][w][i]) begin
          if (done_due[p][w][i] <= cycle &&
              !((w == 0) ? rdone_hold[done_slot[p][w][i]] : bdone_hold[done_slot[p][w][i]])) begin
            best = i;
            break;
          end
        end
        if (w == 0) begin
          rdone_valid[p] <= best >= 0;
          rdone_slot[p]  <= (best >= 0) ? SLOT_W'(done_slot[p][w][best]) : '0;
        end else begin
          bdone_valid[p] <= best >= 0;
          bdone_slot[p]  <= (best >= 0) ? SLOT_W'(done_slot[p][w][best]) : '0;
        end
        if (best >= 0) begin
          if (w == 0) rd_out[done_slot[p][w][best]]--;
          else wr_out[done_slot[p][w][best]]--;
          done_due[p][w].delete(best);
          done_slot[p][w].delete(best);
        end
      end
    end
  endtask

  task automatic drive_credits();
    int wq_back;
    ar_credit   <= 1'b0;
    wtag_credit <= 1'b0;
    if (ar_credit_delay > 0) begin
      if (ar_return_due.size() > 0 && ar_return_due[0] <= cycle) begin
        void'(ar_return_due.pop_front());
        ar_occ--;
        ar_credit <= 1'b1;
      end
    end else if (ar_occ > 0 && $urandom_range(credit_rate - 1) == 0) begin
      void'(ar_return_due.pop_front());
      ar_occ--;
      ar_credit <= 1'b1;
    end
    if (!wtag_hold && wtag_occ > 0 && $urandom_range(credit_rate - 1) == 0) begin
      wtag_occ--;
      wtag_credit <= 1'b1;
    end
    wq_back = 0;
    for (int i = 0; i < wq_return_due.size() && wq_back < 2 && !wq_hold; i++) begin
      if (wq_return_due[i] <= cycle) begin
        wq_return_due.delete(i);
        wq_back++;
        i--;
      end
    end
    wq_occ -= wq_back;
    wq_credit <= 2'(wq_back);
  endtask

  // release query against the model, allowing for the pipeline delay
  task automatic check_slot_live();
    bit model_live;
    bit ambiguous;
    bit match;
    model_live = 1'b0;
    ambiguous  = 1'b0;
    foreach (active[i]) begin
      if (reqs[i].merged && !reqs[i].completed && reqs[i].slot == int'(query_slot)) begin
        if (reqs[i].src == SRC_MAINT) begin
          model_live = 1'b1;
        end else if (reqs[i].closing_first != reqs[i].closing_second) begin
          ambiguous = 1'b1;
        end else if (!reqs[i].closing_first) begin
          model_live = 1'b1;
        end
      end
    end
    // a maintenance operation counts for its slot from its arrival to its completion, marked or not
    if (pending[SRC_MAINT].size() > 0 && reqs[pending[SRC_MAINT][0]].slot == int'(query_slot)) begin
      model_live = 1'b1;
    end
    live_hist.push_back(model_live);
    live_ambiguous_hist.push_back(ambiguous);
    if (live_hist.size() > 6) begin
      void'(live_hist.pop_front());
      void'(live_ambiguous_hist.pop_front());
    end
    match = 1'b0;
    for (int i = 0; i < live_hist.size() - 1; i++) begin
      if (live_hist[i] == slot_live || live_ambiguous_hist[i]) begin
        match = 1'b1;
      end
    end
    if (live_hist.size() == 6 && !match) begin
      fail($sformatf("slot %0d live %0b, model says %0b", query_slot, slot_live, model_live));
    end
  endtask

  // mac slot meter over a sliding window
  int window_sum;
  task automatic check_meter();
    window_sum = 0;
    foreach (cost_window[i]) window_sum += cost_window[i];
    if (window_sum > int'(cost_window.size()) + METER_SLACK) begin
      fail($sformatf("%0d mac slots granted in %0d cycles", window_sum, cost_window.size()));
    end
    cost_window.push_back(0);
    if (cost_window.size() > METER_WINDOW) void'(cost_window.pop_front());
  endtask

  // one cycle of the model, tests run between cycles
  always @(negedge clk) begin
    if (rst_n) begin
      cycle++;
      for (int t = 0; t < NUM_SLOTS; t++) begin
        usable_was[t].push_back(slot_usable[t]);
        if (usable_was[t].size() > 8) void'(usable_was[t].pop_front());
      end
      sample_history();
      sample_closing_late();
      while (recent_cpl_time.size() > 0 && recent_cpl_time[0] < cycle - 6) begin
        void'(recent_cpl.pop_front());
        void'(recent_cpl_time.pop_front());
      end
      if (optable_tweak_grant_valid) check_grant(optable_tweak_grant, 1'b0);
      if (optable_refuse_valid) check_grant(optable_refuse, 1'b1);
      check_slot_live();
      check_meter();
      generate_traffic();
      drive_arrivals();
      drive_completions();
      drive_dones();
      drive_credits();
      #2;
      sample_merge();
    end
  end

  task automatic step();
    @(negedge clk);
    #4;
  endtask

  task automatic run_cycles(int n);
    repeat (n) step();
  endtask

  function automatic bit all_done();
    if (active.size() > 0) return 1'b0;
    for (int s = 0; s < NUM_SRCS; s++) if (pending[s].size() > 0) return 1'b0;
    return 1'b1;
  endfunction

  task automatic drain(int limit);
    for (int s = 0; s < NUM_SRCS; s++) cfg[s].enable = 1'b0;
    completions_on = 1'b1;
    for (int i = 0; i < limit && !all_done(); i++) step();
    if (!all_done()) begin
      int left;
      left = 0;
      left = active.size();
      fail($sformatf("%0d requests never completed", left));
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      while (done_due[p][0].size() + done_due[p][1].size() > 0) step();
    end
  endtask

  // state after reset
  task automatic reset_all();
    rst_n = 1'b0;
    reqs.delete();
    active.delete();
    merged_now.delete();
    trk_share = 1'b0;
    for (int s = 0; s < NUM_SRCS; s++) begin
      pending[s].delete();
      for (int t = 0; t < NUM_RD_TRK; t++) trk_users[s][t].delete();
      ungranted[s] = 0;
      for (int t = 0; t < NUM_SLOTS; t++) ungranted_slot[s][t] = 0;
      cfg[s].enable = 1'b0;
      cfg[s].rate = 50;
      cfg[s].backlog = 8;
      cfg[s].slots = '{s};
      cfg[s].kinds = (s == SRC_MAINT) ?
      '{OP_INIT, OP_SCRUB, OP_WBACK, OP_RAW}
      :
      '{OP_READ, OP_WRITE, OP_PWRITE};
      cfg[s].id_pool = 4;
      cfg[s].line_pool = 0;
      cfg[s].line_base = 0;
      src_cost[s] = 0;
      for (int t = 0; t < NUM_SLOTS; t++) slot_cost[s][t] = 0;
      for (int k = 0; k < 8; k++) kind_count[s][k] = 0;
    end
    for (int i = 0; i < NUM_OPS; i++) op_owner[i] = -1;
    line_live.delete();
    for (int p = 0; p < NUM_CPL_PORTS; p++) begin
      cpl_due[p].delete();
      cpl_req[p].delete();
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int w = 0; w < 2; w++) begin
        done_due[p][w].delete();
        done_slot[p][w].delete();
      end
    end
    for (int t = 0; t < NUM_SLOTS; t++) begin
      rd_out[t] = 0;
      wr_out[t] = 0;
      usable_was[t].delete();
    end
    ar_occ   = 0;
    wtag_occ = 0;
    wq_occ   = 0;
    wq_return_due.delete();
    cost_window = '{0};
    live_hist.delete();
    live_ambiguous_hist.delete();
    merged_last.delete();
    merge_seq = 0;
    merge_two_count = 0;
    merge_lane1_idle_line = 0;
    merge_lane1_idle_next = 0;
    merge_lane1_idle_fresh = 0;
    live_count = 0;
    max_live = 0;
    completions_on = 1'b1;
    cpl_min = 5;
    cpl_max = 60;
    done_min = 1;
    done_max = 30;
    credit_rate = 2;
    wq_hold = 1'b0;
    wtag_hold = 1'b0;
    stat_on = 1'b0;
    src_optable_req_valid = '0;
    src_optable_req = '0;
    src_optable_next_valid = '0;
    src_optable_next_time = '0;
    cpl_valid = '0;
    cpl_op = '0;
    rdone_valid = '0;
    rdone_slot = '0;
    bdone_valid = '0;
    bdone_slot = '0;
    wq_credit = '0;
    wtag_credit = 1'b0;
    ar_credit = 1'b0;
    ar_credit_delay = 0;
    ar_return_due.delete();
    query_slot = '0;
    tweak_block = 1'b0;
    slot_closing = '0;
    job_stale = '0;
    maint_pending = '0;
    recent_cpl.delete();
    recent_cpl_time.delete();
    slot_usable = '1;
    slot_hold   = '0;
    for (int t = 0; t < NUM_SLOTS; t++) begin
      slot_domain[t] = DOMAIN_W'(t % NUM_DOMAINS);
      slot_gen[t] = GEN_W'(t + 1);
      slot_weight[t] = WEIGHT_W'(1);
      slot_max_rd[t] = CAP_W'(24);
      slot_max_wr[t] = CAP_W'(12);
      rdone_hold[t] = 1'b0;
      bdone_hold[t] = 1'b0;
    end
    for (int s = 0; s < NUM_SRCS; s++) src_weight[s] = WEIGHT_W'(1);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // wait until a request has been picked or refused
  task automatic wait_picked(int id, int limit);
    for (int i = 0; i < limit && !reqs[id].picked; i++) step();
    if (!reqs[id].picked) fail($sformatf("request %0d not picked within %0d cycles", id, limit));
  endtask

  function automatic void delay_completion(int id, int cycles);
    for (int p = 0; p < NUM_CPL_PORTS; p++) begin
      foreach (cpl_req[p][i]) begin
        if (cpl_req[p][i] == id) cpl_due[p][i] = cycle + cycles;
      end
    end
  endfunction

  task automatic complete_now(int id);
    int port;
    port = -1;
    for (int p = 0; p < NUM_CPL_PORTS; p++) begin
      foreach (cpl_req[p][i]) begin
        if (cpl_req[p][i] == id) begin
          cpl_due[p][i] = cycle;
          port = p;
        end
      end
    end
    if (port < 0) fail($sformatf("request %0d has no completion waiting", id));
  endtask

  `include "smie_optarb_tests.svh"

  string test_names[$];
  int passed;
  int failed;

  initial begin
    string name;
    rst_n  = 1'b0;
    cycle  = 0;
    errors = 0;
    if (!$value$plusargs("test=%s", name)) name = "all";
    test_names = (name == "all") ?
    '{
        "random",
        "same_line",
        "same_id",
        "refuse_chain",
        "refuse_id",
        "pwrite_meter",
        "release_live",
        "table_full",
        "drr_shares",
        "caps_credits",
        "latency",
        "port_rate",
        "channel_split",
        "release_reset",
        "refuse_rotation",
        "read_cap_reach",
        "wtag_last",
        "id_channels",
        "p7_consecutive",
        "p8_same_id_burst",
        "four_cpl_merge",
        "wake_at_pick",
        "wake_rotate",
        "list_back_to_back",
        "stale_wback",
        "refusal_flood",
        "cap_lowered",
        "release_maint_wait",
        "release_maint_marked",
        "pwrite_alone",
        "groups_alone",
        "pwrite_vs_read",
        "refuse_share",
        "cap_room_pick",
        "late_meter",
        "credit_alone",
        "cap_answers_pick",
        "capped_refill",
        "cap_partial_share",
        "cap_read_share",
        "answer_slots",
        "answer_meter",
        "answer_consecutive",
        "answer_stale_room",
        "two_merges",
        "lane1_line",
        "lane1_next",
        "three_appends",
        "maint_fresh",
        "alloc_two",
        "alloc_one",
        "refuse_wback"
    }
    :
    '{name};
    passed = 0;
    failed = 0;
    foreach (test_names[i]) begin
      errors = 0;
      reset_all();
      run_test(test_names[i]);
      if (errors == 0) begin
        passed++;
        $display("PASS %s", test_names[i]);
      end else begin
        failed++;
        $display("FAIL %s (%0d errors)", test_names[i], errors);
      end
    end
    $display("%0d passed, %0d failed", passed, failed);
    smie_optarb_exit(failed == 0 ? 0 : 1);
  end

endmodule
