class smie_throughput_random_test extends smie_top_test;
  function new(string name);
    super.new(name);
    max_cycles = 400000;
  endfunction

  task run();
    real rate;
    longint span;
    for (int s = 1; s < 9; s++) begin
      env.setup_slot(s, s % 8, 4, 24, 12);
      back_wide(s);
    end
    env.ddr.read_latency = 120;
    env.ddr.write_latency = 120;
    env.ddr.jitter = 0;
    env.ddr.out_of_order = 1'b0;
    back_pressure(100, 100);
    env.sb.first_arrival = -1;
    env.sb.arrivals = 0;
    env.sb.turnaround_count = '{0, 0};
    env.sb.turnaround_sum = '{0, 0};
    env.sb.turnaround_max = '{0, 0};

    // half full-line writes, half reads, each port over two slots
    for (int p = 0; p < 4; p++) begin
      for (int i = 0; i < 5000; i++) begin
        int slot = 2 * p + 1 + $urandom_range(1);
        int id = $urandom_range(31);
        if ($urandom_range(1) != 0) void'(env.write(p, slot, wide_line(slot), id));
        else void'(env.read(p, slot, wide_line(slot), id));
      end
    end
    env.wait_idle();

    span = env.sb.last_answer - env.sb.first_arrival + 1;
    rate = 20000.0 / real'(span);
    $display("%s: requests accepted at %0.3f per cycle", name,
             real'(env.sb.arrivals) / real'(env.sb.last_arrival - env.sb.first_arrival + 1));
    $display("%s: downstream peak %0d reads and %0d writes in flight", name,
             env.ddr.max_rd_inflight, env.ddr.max_wr_inflight);
    env.print_turnaround(name);
    $display("%s: 20000 lines in %0d cycles, %0.3f lines per cycle (target at least 0.95)", name,
             span, rate);
    if (rate < 0.95) env.error($sformatf("throughput %0.3f below 0.95 lines per cycle", rate));
    finish();
  endtask
endclass

class smie_hot_line_test extends smie_top_test;
  smie_line_addr_t hot;
  bit              hot_on;
  longint          hot_done;
  int              hot_outstanding = 2;
  int              window = 4000;

  function new(string name);
    super.new(name);
    max_cycles = 100000;
  endfunction

  function void offer(int port);
    smie_line_addr_t line;
    do line = wide_line(1); while (line == hot);
    if ($urandom_range(1) != 0) void'(env.write(port, 1, line, $urandom_range(31)));
    else void'(env.read(port, 1, line, $urandom_range(31)));
  endfunction

  // full writes of one line, each issued as soon as an earlier one is answered, on an id of
  // their own so that no other request waits for them in id order
  task hot_writer();
    smie_axi_item items[$];
    while (hot_on) begin
      while (items.size() > 0 && items[0].resp_done) begin
        void'(items.pop_front());
        hot_done++;
      end
      while (items.size() < hot_outstanding) items.push_back(env.write(0, 1, hot, 255));
      env.cycles(1);
    end
  endtask

  // reads and writes of the other lines answered in one window
  task measure(output longint reads, output longint writes, output longint hot_writes);
    longint read_start = env.sb.turnaround_count[0];
    longint write_start = env.sb.turnaround_count[1];
    longint hot_start = hot_done;
    env.cycles(window);
    hot_writes = hot_done - hot_start;
    reads = env.sb.turnaround_count[0] - read_start;
    writes = env.sb.turnaround_count[1] - write_start - hot_writes;
  endtask

  task run();
    longint reads[2], writes[2], hot_writes[2];
    real rate[2];
    real ratio;
    env.setup_slot(1, 1, 4, 32, 16);
    back_wide(1);
    hot = wide_base(1) | 34'h5a5a5;
    env.ddr.read_latency = 120;
    env.ddr.write_latency = 120;
    env.ddr.jitter = 0;
    env.ddr.out_of_order = 1'b0;
    back_pressure(100, 100);

    // the other lines alone, then with the hot line
    fork
      feed(0);
    join_none
    env.cycles(1000);
    measure(reads[0], writes[0], hot_writes[0]);
    hot_on = 1'b1;
    fork
      hot_writer();
    join_none
    env.cycles(1000);
    measure(reads[1], writes[1], hot_writes[1]);
    hot_on = 1'b0;
    feeding[0] = 1'b0;

    for (int k = 0; k < 2; k++) begin
      rate[k] = real'(reads[k] + writes[k]) / real'(window);
      $display("%s: %s the hot line, %0d reads and %0d writes of other lines, %0d of the hot line in %0d cycles",
               name, k != 0 ? string'("with") : string'("without"), reads[k], writes[k],
               hot_writes[k], window);
    end
    ratio = rate[1] / rate[0];
    $display("%s: other lines at %0.3f lines per cycle with the hot line, %0.3f without, ratio %0.3f (target at least 0.80)",
             name, rate[1], rate[0], ratio);
    if (hot_writes[1] == 0) env.error("the hot line was never written in the window");
    if (ratio < 0.8)
      env.error($sformatf("other lines at %0.3f of their rate without the hot line, below 0.80",
                          ratio));
    finish();
  endtask
endclass

// an upstream request with bounds on its grant and finish taken from the handshakes
class smie_share_op;
  int              port;
  bit              is_write;
  bit              partial;
  bit              pass;
  bit              refused;
  int              id;
  int              slot;
  smie_line_addr_t line;
  int              cost;
  longint          arrival;
  longint          answer    = -1;
  int              first;
  int              transfers;
  bit              matched;
  longint          grant_lo;
  longint          grant_hi;
  longint          finish_hi;
  longint          line_free;
  longint          line_busy;
  smie_share_op    id_pred;

  function bit reads_first();
    return !is_write || partial;
  endfunction

  function bit writes_last();
    return is_write && (!partial || pass);
  endfunction
endclass

class smie_share_job;
  smie_line_addr_t line;
  longint          start;
  longint          stop   = -1;
  int              result;
endclass

class smie_share_line;
  smie_ddr_op    transfers[$];
  bit            writes   [$];
  bit            owned    [int];
  smie_share_op  ops      [$];
  smie_share_job jobs     [$];
  int            expected;
endclass

class smie_share_row;
  int  n[];
  real r[];

  function new(int size);
    n = new[size];
    r = new[size];
  endfunction
endclass

// weighted shares of the ports per cycle, worked out from the upstream and downstream handshakes
class smie_share_meter;
  localparam longint FAR = longint'(1) << 60;

  smie_env         env;
  int              weights     [4];
  int              window              = 10000;
  int              maint_weight        = 1;
  bit              recording;
  smie_share_op    ops         [$];
  smie_share_op    open        [4][2][int][$];
  smie_share_job   jobs        [$];
  smie_share_line  lines       [smie_line_addr_t];
  bit              ar_at       [longint];
  bit              b_at        [4][longint];

  longint          first_cycle;
  longint          last_cycle;
  int              windows;
  int              read_delay;
  int              partial_delay;
  int              write_delay;
  smie_share_row   owed_sum    [4];
  smie_share_row   got         [4];
  smie_share_row   owed_least  [4];
  smie_share_row   got_most    [4];
  int              sure_cycles [4];
  int              maybe_cycles[4];
  longint          maint_bound;
  int              unmatched;

  function new(smie_env environment, int port_weights[4]);
    env = environment;
    weights = port_weights;
  endfunction

  function void arrive(smie_sb_txn t);
    smie_share_op op;
    if (!recording) return;
    op = new();
    op.port = t.port;
    op.is_write = t.is_write;
    op.partial = t.is_write && t.strb != '1;
    op.refused = t.len != 0 || t.exp.refused;
    op.pass = op.partial && t.exp.resp == 2'b00;
    op.id = int'(t.id);
    op.slot = t.slot;
    op.line = t.line;
    op.cost = op.refused ? 0 : (op.partial ? 2 : 1);
    op.arrival = t.arrival_cycle;
    ops.push_back(op);
    open[t.port][t.is_write][op.id].push_back(op);
  endfunction

  function void answered(int port, bit is_write, int id);
    if (!open[port][is_write].exists(id) || open[port][is_write][id].size() == 0) return;
    open[port][is_write][id][0].answer = env.ctl.cycle;
    if (is_write) b_at[port][env.ctl.cycle] = 1'b1;
    void'(open[port][is_write][id].pop_front());
  endfunction

  task monitor();
    forever begin
      @(negedge env.ctl.clk);
      if (env.ctl.rst_n !== 1'b1 || !recording) continue;
      for (int p = 0; p < 4; p++) begin
        if (env.up_vif[p].rvalid === 1'b1 && env.up_vif[p].rready === 1'b1 &&
            env.up_vif[p].rlast === 1'b1)
          answered(p, 1'b0, int'(env.up_vif[p].rid));
        if (env.up_vif[p].bvalid === 1'b1 && env.up_vif[p].bready === 1'b1)
          answered(p, 1'b1, int'(env.up_vif[p].bid));
      end
    end
  endtask

  function longint later(longint a, longint b);
    return a > b ? a : b;
  endfunction

  function longint earlier(longint a, longint b);
    return a < b ? a : b;
  endfunction

  function longint ended(longint cycle);
    return cycle < 0 ? FAR : cycle;
  endfunction

  // handshakes on the same channel in the cycles just before, which a queue can have held
  function int ar_queue(longint cycle);
    int run = 0;
    while (ar_at.exists(cycle - 1 - run)) run++;
    return run;
  endfunction

  function int b_queue(int port, longint cycle);
    int run = 0;
    while (b_at[port].exists(cycle - 1 - run)) run++;
    return run;
  endfunction

  // downstream transfers of each line in handshake order, and its requests in arrival order
  function void collect();
    smie_ddr_op reads[$] = env.ddr.rd_trace;
    smie_ddr_op writes[$] = env.ddr.wr_trace;
    int r = 0;
    int w = 0;
    while (r < reads.size() || w < writes.size()) begin
      bit is_write = r >= reads.size() ||
          (w < writes.size() && writes[w].start_cycle < reads[r].start_cycle);
      smie_ddr_op transfer = is_write ? writes[w] : reads[r];
      if (is_write) w++;
      else r++;
      if (!is_write) ar_at[transfer.start_cycle] = 1'b1;
      if (!lines.exists(transfer.line)) lines[transfer.line] = new();
      lines[transfer.line].transfers.push_back(transfer);
      lines[transfer.line].writes.push_back(is_write);
    end

    foreach (ops[n]) begin
      smie_share_op op = ops[n];
      if (!lines.exists(op.line)) lines[op.line] = new();
      op.transfers = op.refused ? 0 : (op.partial && op.pass ? 2 : 1);
      op.first = lines[op.line].expected;
      lines[op.line].expected += op.transfers;
      lines[op.line].ops.push_back(op);
    end
    foreach (jobs[k]) if (lines.exists(jobs[k].line)) lines[jobs[k].line].jobs.push_back(jobs[k]);
  endfunction

  // quickest delay from arrival to the first handshake of each kind of request, on lines whose
  // transfers are all upstream requests
  function void calibrate();
    read_delay = int'(FAR >> 40);
    partial_delay = -1;
    write_delay = int'(FAR >> 40);
    foreach (lines[a]) begin
      if (lines[a].transfers.size() != lines[a].expected) continue;
      foreach (lines[a].ops[n]) begin
        smie_share_op op = lines[a].ops[n];
        int taken;
        if (op.transfers == 0) continue;
        taken = int'(lines[a].transfers[op.first].start_cycle - op.arrival);
        if (!op.is_write && taken < read_delay) read_delay = taken;
        if (op.partial && (partial_delay < 0 || taken < partial_delay)) partial_delay = taken;
        if (op.is_write && !op.partial && op.answer >= 0 &&
            int'(op.answer - op.arrival) < write_delay)
          write_delay = int'(op.answer - op.arrival);
      end
    end
    if (partial_delay < 0) partial_delay = read_delay;
  endfunction

  // The raw reads and write-backs of correction jobs sit among the transfers of the line's
  // requests. A request can own only the transfers that its position allows, given the jobs of
  // its line that may come ahead of it, and none that starts before its arrival.
  function void bound(smie_share_line line);
    int spare = line.transfers.size() - line.expected;
    bit exact_jobs = spare == line.jobs.size();
    longint done_before[$];
    longint latest = -1;
    done_before.push_back(-1);
    foreach (line.transfers[j]) begin
      latest = later(latest, ended(line.transfers[j].done_cycle));
      done_before.push_back(latest);
    end
    foreach (line.jobs[k]) if (line.jobs[k].result == int'(CORRECT_FIXED)) exact_jobs = 1'b0;

    foreach (line.ops[n]) begin
      smie_share_op op = line.ops[n];
      int ahead_lo = 0;
      int ahead_hi = spare;
      int early = -1;
      int late = -1;
      longint last_hi = -1;
      int last = op.first + op.transfers - 1;
      if (exact_jobs) begin
        ahead_hi = 0;
        foreach (line.jobs[k]) begin
          if (line.jobs[k].stop >= 0 && line.jobs[k].stop < op.arrival) ahead_lo++;
          if (!op.reads_first() || op.answer < 0 || line.jobs[k].start <= op.answer) ahead_hi++;
        end
      end
      if (op.transfers > 0 && spare >= 0) begin
        for (int j = op.first + ahead_lo; j <= op.first + ahead_hi; j++)
          if (line.writes[j] == !op.reads_first() && line.transfers[j].start_cycle >= op.arrival)
          begin
            if (early < 0) early = j;
            late = j;
          end
        for (int j = last + ahead_lo; j <= last + ahead_hi; j++)
          if (line.writes[j] == op.writes_last())
            last_hi = later(last_hi, ended(line.transfers[j].done_cycle));
      end
      op.matched = early >= 0 && last_hi >= 0;
      if (!op.matched && !op.refused) unmatched++;

      op.grant_lo = op.arrival;
      op.grant_hi = ended(op.answer);
      op.finish_hi = FAR;
      op.line_free = FAR;
      op.line_busy = -1;
      if (op.matched) begin
        longint start = line.transfers[early].start_cycle;
        if (early == late) line.owned[early] = 1'b1;
        op.grant_hi = earlier(op.grant_hi, line.transfers[late].start_cycle);
        if (op.reads_first())
          op.grant_lo = later(op.arrival, start - (op.partial ? partial_delay : read_delay) -
                              ar_queue(start));
        else if (op.answer >= 0)
          op.grant_lo = later(op.arrival, op.answer - write_delay - b_queue(op.port, op.answer));
        op.finish_hi = later(ended(op.answer), last_hi);
        op.line_free = done_before[late];
        op.line_busy = done_before[early];
      end
      if (n > 0) begin
        op.line_free = later(op.line_free, line.ops[n-1].finish_hi);
        op.line_busy = later(op.line_busy, ended(line.ops[n-1].answer));
      end
    end
  endfunction

  function void span_add(smie_share_row row, longint lo, longint hi);
    lo = later(lo, first_cycle);
    hi = earlier(hi, last_cycle);
    if (lo >= hi) return;
    row.n[lo-first_cycle]++;
    row.n[hi-first_cycle]--;
  endfunction

  function void accumulate(smie_share_row row);
    for (int i = 1; i < row.n.size(); i++) row.n[i] += row.n[i-1];
  endfunction

  function bit maint_busy(smie_share_line line, longint cycle);
    foreach (line.jobs[k])
      if (cycle >= line.jobs[k].start && (line.jobs[k].stop < 0 || cycle <= line.jobs[k].stop ||
                                          line.jobs[k].result == int'(CORRECT_FIXED)))
        return 1'b1;
    return 1'b0;
  endfunction

  function int cap_of(smie_share_op op);
    return op.is_write ? env.model.slots[op.slot].max_wr : env.model.slots[op.slot].max_rd;
  endfunction

  function void analyse(longint from, longint to);
    smie_share_row maint;
    smie_share_op last_of_id[int];
    smie_share_row possible[int];
    smie_share_row certain[int];
    smie_share_row sure[4];
    smie_share_row maybe[4];
    int span = int'(to - from);
    first_cycle = from;
    last_cycle = to;
    windows = span - window + 1;

    // Grants are not visible, so each lies between the first handshake that it causes and that
    // handshake less the quickest delay from arrival seen in the run and the handshakes queued
    // ahead of it. The earlier bound assumes a fixed pipeline from grant to channel, and a request
    // counts as finished at its last handshake.
    collect();
    calibrate();
    foreach (lines[a]) bound(lines[a]);

    // granted and unanswered per slot and channel, possibly and certainly
    foreach (ops[n]) begin
      smie_share_op op = ops[n];
      int key = op.slot * 2 + int'(op.is_write);
      int id_key = (op.port * 2 + int'(op.is_write)) * 256 + op.id;
      if (last_of_id.exists(id_key)) op.id_pred = last_of_id[id_key];
      last_of_id[id_key] = op;
      if (op.refused) continue;
      if (!possible.exists(key)) begin
        possible[key] = new(span + 1);
        certain[key]  = new(span + 1);
      end
      span_add(possible[key], op.grant_lo, ended(op.answer));
      span_add(certain[key], op.grant_hi, ended(op.answer));
    end
    foreach (possible[key]) begin
      accumulate(possible[key]);
      accumulate(certain[key]);
    end

    // A port is owed its weight over the weights of the ports certainly backlogged, in every cycle
    // in which it may be backlogged, and the maintenance source is counted idle. Where the
    // handshakes leave a doubt this can only raise what is owed.
    for (int p = 0; p < 4; p++) begin
      sure[p]  = new(span);
      maybe[p] = new(span);
    end
    foreach (ops[n]) begin
      smie_share_op op = ops[n];
      int key = op.slot * 2 + int'(op.is_write);
      int cap = cap_of(op);
      longint lo, hi;

      // certainly waiting from ten cycles after arrival with its line and same-id predecessor
      // done, room under the cap and before its earliest grant
      if (op.matched && !op.refused) begin
        lo = later(later(op.arrival + ARRIVAL_TO_GRANT, op.line_free),
                   op.id_pred != null ? op.id_pred.grant_hi : -1);
        hi = earlier(op.grant_lo, to);
        for (longint t = later(lo, from); t < hi; t++)
          if (possible[key].n[t-from] < cap && !maint_busy(lines[op.line], t))
            sure[op.port].n[t-from] = 1;
      end

      // Between the earliest and latest grant of its same-id predecessor, either the predecessor
      // still waits or it has been granted and this request waits, so the port is backlogged when
      // both would be ready.
      if (op.matched && !op.refused && op.id_pred != null && op.id_pred.matched &&
          !op.id_pred.refused) begin
        smie_share_op pred = op.id_pred;
        int pred_key = pred.slot * 2 + int'(pred.is_write);
        int pred_cap = cap_of(pred);
        lo = later(later(later(op.arrival, pred.arrival) + ARRIVAL_TO_GRANT,
                         later(op.line_free, pred.line_free)),
                   later(pred.grant_lo, pred.id_pred != null ? pred.id_pred.grant_hi : -1));
        hi = earlier(earlier(pred.grant_hi, op.grant_lo), to);
        for (longint t = later(lo, from); t < hi; t++)
          if (possible[key].n[t-from] < cap && possible[pred_key].n[t-from] < pred_cap &&
              !maint_busy(lines[op.line], t) && !maint_busy(lines[pred.line], t))
            sure[op.port].n[t-from] = 1;
      end

      // possibly waiting from ten cycles after arrival to its latest grant, unless a line
      // predecessor or the cap certainly holds it
      lo = later(op.arrival + ARRIVAL_TO_GRANT, op.line_busy);
      hi = earlier(op.grant_hi, to);
      for (longint t = later(lo, from); t < hi; t++)
        if (op.refused || certain[key].n[t-from] < cap) maybe[op.port].n[t-from] = 1;
    end

    for (int p = 0; p < 4; p++) begin
      owed_sum[p] = new(span + 1);
      got[p] = new(windows + 1);
      sure_cycles[p] = 0;
      maybe_cycles[p] = 0;
      for (int i = 0; i < span; i++) begin
        int others = 0;
        for (int q = 0; q < 4; q++) if (q != p && sure[q].n[i] != 0) others += weights[q];
        owed_sum[p].r[i+1] = owed_sum[p].r[i] +
            (maybe[p].n[i] != 0 ? real'(weights[p]) / real'(weights[p] + others) : 0.0);
        sure_cycles[p] += sure[p].n[i];
        maybe_cycles[p] += maybe[p].n[i];
      end
    end

    // MAC slots of the grants that certainly fall inside each window
    foreach (ops[n]) begin
      smie_share_op op = ops[n];
      longint lo, hi;
      if (op.refused || op.answer < 0) continue;
      lo = later(op.grant_hi - window + 1, from);
      hi = earlier(op.grant_lo, to - window);
      if (lo > hi) continue;
      got[op.port].n[lo-from] += op.cost;
      got[op.port].n[hi-from+1] -= op.cost;
    end
    for (int p = 0; p < 4; p++) accumulate(got[p]);

    // longest the maintenance source can have waited, from each job's start to the last read
    // of its line in the job that no request owns for certain
    maint_bound = 0;
    maint = new(span + 1);
    foreach (jobs[k]) begin
      smie_share_line line = lines.exists(jobs[k].line) ? lines[jobs[k].line] : null;
      longint raw = ended(jobs[k].stop);
      if (line != null)
        foreach (line.transfers[j])
          if (!line.writes[j] && !line.owned.exists(j) &&
              line.transfers[j].start_cycle >= jobs[k].start &&
              line.transfers[j].start_cycle <= ended(jobs[k].stop))
            raw = line.transfers[j].start_cycle;
      maint_bound += later(0, earlier(raw, to) - later(jobs[k].start, from));
      span_add(maint, jobs[k].start, jobs[k].result == int'(CORRECT_FIXED) ? FAR : raw);
    end
    accumulate(maint);

    // The opposite bounds: owed at least, with the port certainly backlogged against every other
    // source possibly backlogged, and received at most, from every grant possibly in the window.
    for (int p = 0; p < 4; p++) begin
      owed_least[p] = new(span + 1);
      got_most[p] = new(windows + 1);
      for (int i = 0; i < span; i++) begin
        int others = maint.n[i] != 0 ? maint_weight : 0;
        for (int q = 0; q < 4; q++) if (q != p && maybe[q].n[i] != 0) others += weights[q];
        owed_least[p].r[i+1] = owed_least[p].r[i] +
            (sure[p].n[i] != 0 ? real'(weights[p]) / real'(weights[p] + others) : 0.0);
      end
    end
    foreach (ops[n]) begin
      smie_share_op op = ops[n];
      longint lo, hi;
      if (op.refused) continue;
      lo = later(op.grant_lo - window + 1, from);
      hi = earlier(op.grant_hi, to - window);
      if (lo > hi) continue;
      got_most[op.port].n[lo-from] += op.cost;
      got_most[op.port].n[hi-from+1] -= op.cost;
    end
    for (int p = 0; p < 4; p++) accumulate(got_most[p]);
  endfunction

  function real owed(int port, int start);
    return owed_sum[port].r[start+window] - owed_sum[port].r[start];
  endfunction

  function int received(int port, int start);
    return got[port].n[start];
  endfunction

  function real owed_low(int port, int start);
    return owed_least[port].r[start+window] - owed_least[port].r[start];
  endfunction

  function int received_high(int port, int start);
    return got_most[port].n[start];
  endfunction

  function real ratio_low(int port, int start);
    return real'(received(port, start)) / owed(port, start);
  endfunction

  function real ratio_high(int port, int start);
    return real'(received_high(port, start)) / owed_low(port, start);
  endfunction
endclass

class smie_share_hook extends smie_sb_hook;
  smie_share_meter meter;

  virtual function void arrived(smie_sb_txn t);
    meter.arrive(t);
  endfunction
endclass

// the grant monitor is bound, recorded the span and saw the arbiter's ports add up
function automatic bit smie_grant_check(smie_env env, string name, longint from, longint to);
  if (!smie_tb_grant_pkg::present) begin
    env.error("the grant monitor is not bound to the arbiter");
    return 1'b0;
  end
  if (!smie_tb_grant_pkg::covers(from, to)) begin
    env.error($sformatf("the grant monitor recorded cycles %0d to %0d, not %0d to %0d",
                        smie_tb_grant_pkg::first_cycle,
                        smie_tb_grant_pkg::first_cycle + smie_tb_grant_pkg::owed[0].size() - 1,
                        from, to));
    return 1'b0;
  end
  $display("%s: grant monitor saw %0d picks, %0d of them refusals, and %0d appends on lane W, %0d on lane M0 and %0d on lane M1",
           name, smie_tb_grant_pkg::picks, smie_tb_grant_pkg::refusals,
           smie_tb_grant_pkg::appends[0], smie_tb_grant_pkg::appends[1],
           smie_tb_grant_pkg::appends[2]);
  if (smie_tb_grant_pkg::faults != 0) begin
    env.error($sformatf("grant monitor fault, %0d times, first at %s", smie_tb_grant_pkg::faults,
                        smie_tb_grant_pkg::first_fault));
    return 1'b0;
  end
  if (smie_tb_grant_pkg::unready_picks != 0)
    env.error($sformatf("%0d normal picks of a list with no room under its cap or an unusable slot, first at %s",
                        smie_tb_grant_pkg::unready_picks, smie_tb_grant_pkg::first_unready));
  return 1'b1;
endfunction

class smie_fairness_test extends smie_order_test;
  int              weights    [4] = '{1, 1, 2, 1};
  int              read_pct   [4] = '{40, 50, 38, 50};
  int              span           = 20000;
  smie_line_addr_t bad        [int]                   [$];
  bit              firmware_on;
  bit              firmware_done;
  int              calls;
  int              unsupported;
  int              completed;
  int              results    [8];
  smie_share_meter meter;

  function new(string name);
    super.new(name);
    max_cycles = 400000;
  endfunction

  // port 0 reads damaged lines and writes parts of intact and damaged lines, the others stream
  function void offer(int port);
    int slot = 2 * port + 1 + $urandom_range(1);
    if (port == 0) begin
      int kind = $urandom_range(9);
      int id = $urandom_range(15);
      smie_line_addr_t line = bad[slot][$urandom_range(bad[slot].size()-1)];
      if (kind < read_pct[0] / 10) void'(env.read(0, slot, line, id));
      else if (kind < 7) void'(env.write(0, slot, pick_line(slot), id, 0, random_strobe()));
      else void'(env.write(0, slot, line, id, 0, random_strobe()));
    end else if ($urandom_range(99) < read_pct[port]) begin
      void'(env.read(port, slot, wide_line(slot), $urandom_range(31)));
    end else begin
      void'(env.write(port, slot, wide_line(slot), $urandom_range(31)));
    end
  endfunction

  // the domain of port 0 starts a new correction job whenever none is running
  task firmware();
    while (firmware_on) begin
      int status, result;
      bit [31:0] value;
      smie_share_job job = new();
      job.line = bad[1][$urandom_range(bad[1].size()-1)];
      job.start = env.ctl.cycle;
      env.apb.correct(1, 1, {job.line, 6'b0}, 1, status, result);
      calls++;
      if (status == int'(STATUS_OK)) begin
        meter.jobs.push_back(job);
        while (result == int'(CORRECT_RUNNING) && firmware_on) begin
          env.apb.read(1, REG_CORRECT_RESULT, value);
          result = int'(value & CORRECT_RESULT_CODE_MASK);
        end
        if (result != int'(CORRECT_RUNNING)) begin
          job.stop = env.ctl.cycle;
          job.result = result;
          completed++;
          results[result]++;
        end
      end else if (status == int'(STATUS_UNSUPPORTED)) begin
        unsupported++;
      end else begin
        env.error($sformatf("correct on page 1 status %0d", status));
        break;
      end
    end
    firmware_done = 1'b1;
  endtask

  // Cycles from arrival to append, pairing the arrivals and appends of a port in order, which
  // a line or ID wait can reorder
  function void append_delay(int port, output longint low, output longint median,
                             output longint high);
    longint arrivals[$];
    longint delays[$];
    foreach (meter.ops[n])
      if (meter.ops[n].port == port && !meter.ops[n].refused) arrivals.push_back(meter.ops[n].arrival);
    arrivals.sort();
    for (int k = 0; k < arrivals.size() && k < smie_tb_grant_pkg::append_cycle[port].size(); k++)
      delays.push_back(smie_tb_grant_pkg::append_cycle[port][k] - arrivals[k]);
    delays.sort();
    low = delays.size() > 0 ? delays[delays.size() / 10] : -1;
    median = delays.size() > 0 ? delays[delays.size() / 2] : -1;
    high = delays.size() > 0 ? delays[delays.size() * 9 / 10] : -1;
  endfunction

  // Lowest shares with every port also counted backlogged while more of its requests are ten
  // cycles past arrival than it has appended, which takes in the requests that wait for the
  // merge. Line and ID waits and caps are not checked for them, so this counts too much.
  function void wide_lowest(longint from, longint to, output real lowest[4], output longint at[4]);
    int span = int'(to - from);
    bit wide[4][];
    real owed_sum[4][];
    for (int p = 0; p < 4; p++) begin
      longint ready[$];
      int arrived = 0;
      int appended = 0;
      foreach (meter.ops[n])
        if (meter.ops[n].port == p && !meter.ops[n].refused)
          ready.push_back(meter.ops[n].arrival + ARRIVAL_TO_GRANT);
      ready.sort();
      wide[p] = new[span];
      for (int i = 0; i < span; i++) begin
        longint c = from + i;
        while (arrived < ready.size() && ready[arrived] <= c) arrived++;
        while (appended < smie_tb_grant_pkg::append_cycle[p].size() &&
               smie_tb_grant_pkg::append_cycle[p][appended] < c)
          appended++;
        wide[p][i] = smie_tb_grant_pkg::backlog_in(p, c, c + 1) != 0 || arrived > appended;
      end
    end
    for (int p = 0; p < 4; p++) begin
      owed_sum[p] = new[span + 1];
      owed_sum[p][0] = 0.0;
      for (int i = 0; i < span; i++) begin
        int total = smie_tb_grant_pkg::backlog_in(4, from + i, from + i + 1) != 0 ? meter.maint_weight : 0;
        for (int q = 0; q < 4; q++) if (wide[q][i]) total += weights[q];
        owed_sum[p][i+1] = owed_sum[p][i] + (wide[p][i] ? real'(weights[p]) / real'(total) : 0.0);
      end
      lowest[p] = 1.0e9;
      at[p] = from;
      for (int a = 0; a + meter.window <= span; a++) begin
        real due = owed_sum[p][a+meter.window] - owed_sum[p][a];
        real ratio = real'(smie_tb_grant_pkg::received_in(p, from + a, from + a + meter.window)) / due;
        if (due > 0.0 && ratio < lowest[p]) begin
          lowest[p] = ratio;
          at[p] = from + a;
        end
      end
    end
  endfunction

  // The grant monitor decides. Its lowest share of a port must lie within the handshake bounds
  // of the lowest share, so a figure outside them is a monitor fault.
  function void decide(longint from, longint to);
    real lowest = 1.0e9;
    int lowest_port = 1;
    longint lowest_start = from;
    real wide[4];
    longint wide_at[4];
    if (!smie_grant_check(env, name, from, to)) return;
    wide_lowest(from, to, wide, wide_at);
    for (int p = 0; p < 4; p++) begin
      longint at, late_at, low, median, high;
      real share = smie_tb_grant_pkg::lowest_share(p, from, to, meter.window, at);
      real late = smie_tb_grant_pkg::lowest_share(p, from, to, meter.window, late_at, 1'b1);
      real port_low = 1.0e9;
      real port_high = 1.0e9;
      int outside = 0;
      for (int a = 0; a < meter.windows; a++) begin
        real seen = smie_tb_grant_pkg::share(p, from + a, from + a + meter.window);
        if (meter.ratio_low(p, a) < port_low) port_low = meter.ratio_low(p, a);
        if (meter.ratio_high(p, a) < port_high) port_high = meter.ratio_high(p, a);
        if (seen < meter.ratio_low(p, a) || seen > meter.ratio_high(p, a)) outside++;
      end
      append_delay(p, low, median, high);
      $display("top_fairness: port %0d weight %0d, grant monitor lowest share %0.3f in the window at +%0d: owed %0.1f, received %0d, backlogged %0d cycles",
               p, weights[p], share, at - from,
               smie_tb_grant_pkg::owed_in(p, at, at + meter.window),
               smie_tb_grant_pkg::received_in(p, at, at + meter.window),
               smie_tb_grant_pkg::backlog_in(p, at, at + meter.window));
      $display("top_fairness: port %0d backlogged %0d of %0d cycles, %0d with a merged arrival counted from five cycles after its append, which gives a lowest share of %0.3f",
               p, smie_tb_grant_pkg::backlog_in(p, from, to), to - from,
               smie_tb_grant_pkg::backlog_late_in(p, from, to), late);
      $display("top_fairness: port %0d arrival to append %0d, %0d and %0d cycles (10th, 50th and 90th percentile), and with the requests waiting for the merge counted a lowest share of %0.3f at +%0d",
               p, low, median, high, wide[p], wide_at[p] - from);
      $display("top_fairness: port %0d handshake bounds of the lowest share %0.3f to %0.3f, monitor share outside the bounds in %0d of %0d windows",
               p, port_low, port_high, outside, meter.windows);
      if (share < port_low || share > port_high)
        env.error($sformatf("grant monitor fault: port %0d lowest share %0.3f outside the handshake bounds %0.3f to %0.3f",
                            p, share, port_low, port_high));
      if (p != 0 && share < lowest) begin
        lowest = share;
        lowest_port = p;
        lowest_start = at;
      end
    end
    $display("top_fairness: maintenance backlogged %0d of %0d cycles, %0d MAC slots received",
             smie_tb_grant_pkg::backlog_in(4, from, to), to - from,
             smie_tb_grant_pkg::received_in(4, from, to));
    for (int p = 0; p < 4; p++)
      $display("top_fairness: window +%0d, port %0d: owed %0.1f, received %0d, share %0.3f",
               lowest_start - from, p,
               smie_tb_grant_pkg::owed_in(p, lowest_start, lowest_start + meter.window),
               smie_tb_grant_pkg::received_in(p, lowest_start, lowest_start + meter.window),
               smie_tb_grant_pkg::share(p, lowest_start, lowest_start + meter.window));
    $display("top_fairness: lowest share of ports 1 to 3 is %0.3f (port %0d, weight %0d, window at +%0d), target at least 0.90",
             lowest, lowest_port, weights[lowest_port], lowest_start - from);
    if (lowest < 0.9)
      env.error($sformatf("port %0d got %0.3f of its weighted share, below 0.90", lowest_port,
                          lowest));
  endfunction

  task run();
    int stalled[4] = '{0, 0, 0, 0};
    bit dry[4];
    longint start;
    longint read_wait[4];
    int reads[4];
    real lowest = 1.0e9;
    real lowest_high = 1.0e9;
    int lowest_port = 1;
    int lowest_high_port = 1;
    int lowest_start = 0;
    bit [31:0] value;
    smie_share_hook hook = new();

    for (int p = 0; p < 4; p++) begin
      env.setup_slot(2 * p + 1, p + 1, 4, p == 0 ? 32 : 24, p == 0 ? 16 : 12);
      env.setup_slot(2 * p + 2, p + 1, 4, p == 0 ? 32 : 24, p == 0 ? 16 : 12);
      env.port_weight(p, weights[p]);
    end
    for (int s = 3; s < 9; s++) back_wide(s);

    // the tenant of port 0 owns intact lines and lines with four flipped data bits
    for (int s = 1; s < 3; s++) begin
      make_pool(s, 64);
      for (int i = 0; i < 64; i++) begin
        smie_line_addr_t line = region(s, 4096 + i);
        int bits[$];
        bit [511:0] chosen = '0;
        env.preload(s, line, smie_rand512());
        while (bits.size() < 4) begin
          int b = $urandom_range(511);
          if (!chosen[b]) bits.push_back(b);
          chosen[b] = 1'b1;
        end
        env.flip(line, bits, '{});
        bad[s].push_back(line);
      end
    end

    env.ddr.read_latency = 120;
    env.ddr.write_latency = 120;
    env.ddr.jitter = 0;
    env.ddr.out_of_order = 1'b0;
    back_pressure(100, 100);

    // every handshake is recorded from the first request on
    meter = new(env, weights);
    hook.meter = meter;
    env.sb.hook = hook;
    env.ddr.trace = 1'b1;
    meter.recording = 1'b1;
    smie_tb_grant_pkg::start();

    // every port is offered more than it can be granted, while firmware keeps the correction
    // engine busy
    firmware_on = 1'b1;
    fork
      meter.monitor();
      feed(0);
      feed(1);
      feed(2);
      feed(3);
      firmware();
    join_none
    env.cycles(1000);

    start = env.ctl.cycle;
    repeat (span) begin
      env.cycles(1);
      for (int p = 0; p < 4; p++) begin
        if (env.agents[p].ar_q.size() == 0 && env.agents[p].aw_q.size() == 0) dry[p] = 1'b1;
        if ((env.up_vif[p].arvalid && !env.up_vif[p].arready) ||
            (env.up_vif[p].awvalid && !env.up_vif[p].awready))
          stalled[p]++;
      end
    end
    env.cycles(2);
    smie_tb_grant_pkg::stop();
    feeding = '{0, 0, 0, 0};
    firmware_on = 1'b0;

    // the last job ends and every request is answered before the shares are worked out
    while (!firmware_done) env.cycles(1);
    do begin
      env.apb.read(1, REG_CORRECT_RESULT, value);
    end while ((value & CORRECT_RESULT_CODE_MASK) == 32'(CORRECT_RUNNING) &&
               env.ctl.cycle - start < 200000);
    if ((value & CORRECT_RESULT_CODE_MASK) == 32'(CORRECT_RUNNING))
      env.error("the last correction job did not end");
    if (meter.jobs.size() > 0 && meter.jobs[$].stop < 0) begin
      meter.jobs[$].stop = env.ctl.cycle;
      meter.jobs[$].result = int'(value & CORRECT_RESULT_CODE_MASK);
    end
    env.wait_idle();
    meter.analyse(start, start + span);

    foreach (meter.ops[n])
      if (!meter.ops[n].is_write && meter.ops[n].answer >= 0 &&
          meter.ops[n].arrival >= start && meter.ops[n].arrival < start + span) begin
        read_wait[meter.ops[n].port] += meter.ops[n].answer - meter.ops[n].arrival;
        reads[meter.ops[n].port]++;
      end
    for (int p = 0; p < 4; p++) begin
      $display("top_fairness: port %0d weight %0d, %0d%% reads, held off %0d cycles, read arrival to R %0.0f cycles",
               p, weights[p], read_pct[p], stalled[p],
               real'(read_wait[p]) / real'(reads[p] > 0 ? reads[p] : 1));
      $display("top_fairness: port %0d backlogged in %0d cycles at least and %0d at most, of %0d",
               p, meter.sure_cycles[p], meter.maybe_cycles[p], span);
      if (dry[p]) env.error($sformatf("port %0d ran out of requests", p));
    end
    $display("top_fairness: correct called %0d times, %0d jobs completed, %0d UNSUPPORTED",
             calls, completed, unsupported);
    for (int r = 0; r < 8; r++)
      if (results[r] != 0) $display("top_fairness: %0d jobs ended with result %0d", results[r], r);
    $display("top_fairness: maintenance counted idle, backlogged at most %0d cycles of %0d",
             meter.maint_bound, span);
    $display("top_fairness: quickest arrival to AR %0d cycles for a read and %0d for a partial write, to B %0d for a full write",
             meter.read_delay, meter.partial_delay, meter.write_delay);
    if (meter.unmatched != 0)
      env.error($sformatf("%0d requests not matched to their memory transfers", meter.unmatched));

    // The lowest share of a port lies between the lowest of its lower bounds and the lowest of
    // its upper bounds over the windows.
    for (int p = 0; p < 4; p++) begin
      real port_lowest = 1.0e9;
      real port_highest = 1.0e9;
      int port_start = 0;
      for (int a = 0; a < meter.windows; a++) begin
        if (meter.ratio_low(p, a) < port_lowest) begin
          port_lowest = meter.ratio_low(p, a);
          port_start = a;
        end
        if (meter.ratio_high(p, a) < port_highest) port_highest = meter.ratio_high(p, a);
      end
      $display("top_fairness: port %0d weight %0d, lowest of %0d windows at +%0d: owed %0.1f to %0.1f, received %0d to %0d, ratio %0.3f to %0.3f",
               p, weights[p], meter.windows, port_start, meter.owed_low(p, port_start),
               meter.owed(p, port_start), meter.received(p, port_start),
               meter.received_high(p, port_start), port_lowest,
               meter.ratio_high(p, port_start));
      $display("top_fairness: port %0d lowest share over all windows between %0.3f and %0.3f",
               p, port_lowest, port_highest);
      if (p != 0 && port_lowest < lowest) begin
        lowest = port_lowest;
        lowest_port = p;
        lowest_start = port_start;
      end
      if (p != 0 && port_highest < lowest_high) begin
        lowest_high = port_highest;
        lowest_high_port = p;
      end
    end

    // every port in the worst window
    begin
      int total = 0;
      real owed_total = 0.0;
      for (int p = 0; p < 4; p++) begin
        total += meter.received(p, lowest_start);
        owed_total += meter.owed(p, lowest_start);
        $display("top_fairness: window +%0d, port %0d: owed %0.1f to %0.1f, received %0d to %0d, ratio %0.3f to %0.3f",
                 lowest_start, p, meter.owed_low(p, lowest_start), meter.owed(p, lowest_start),
                 meter.received(p, lowest_start), meter.received_high(p, lowest_start),
                 meter.ratio_low(p, lowest_start), meter.ratio_high(p, lowest_start));
      end
      $display("top_fairness: window +%0d, %0d MAC slots to the four ports, %0.3f per cycle",
               lowest_start, total, real'(total) / real'(meter.window));
      $display("top_fairness: window +%0d, the upper bounds owed to the four ports add up to %0.1f of %0d MAC slots",
               lowest_start, owed_total, meter.window);
    end
    $display("top_fairness: handshake bounds, lowest share of ports 1 to 3 at least %0.3f (port %0d, weight %0d) and at most %0.3f (port %0d)",
             lowest, lowest_port, weights[lowest_port], lowest_high, lowest_high_port);
    decide(start, start + span);
    env.sb.hook = null;
    finish();
  endtask
endclass

// a write leaves its slot's cap at its upstream B, whatever the memory does with it
class smie_write_cap_b_test extends smie_order_test;
  int slot   = 3;
  int max_wr = 12;
  int count  = 40;

  function new(string name);
    super.new(name);
  endfunction

  task run();
    smie_axi_item writes[$];
    longint start;
    int answered;
    env.setup_slot(slot, 1, 4, 24, max_wr);
    env.ddr.write_latency = 40;

    // full writes of one port and slot, with every downstream B held
    env.ddr.hold_writes = 1'b1;
    for (int i = 0; i < count; i++) writes.push_back(env.write(0, slot, region(slot, i), i % 16));
    start = env.ctl.cycle;
    do begin
      env.cycles(1);
      answered = 0;
      foreach (writes[i]) if (writes[i].resp_done) answered++;
    end while (answered < count && env.ctl.cycle - start < 5000);
    $display("top_write_cap_b: %0d of %0d writes answered in %0d cycles under a cap of %0d, %0d downstream B given",
             answered, count, env.ctl.cycle - start, max_wr, env.ddr.writes_done);
    if (answered < count)
      env.error($sformatf("%0d of %0d writes answered while the memory holds every B, cap %0d",
                          answered, count, max_wr));
    if (env.ddr.writes_done != 0) env.error("a downstream B was given while held");
    foreach (writes[i])
      if (writes[i].resp_done) expect_okay(writes[i], $sformatf("write %0d", i));
    env.ddr.hold_writes = 1'b0;
    finish();
  endtask
endclass

// Every port reads in same-ID chains at 90% load, and the memory returns the first read of each
// chain late, so that its successors are verified before it and wait in the read verifier. The
// load is cut into periods that start together on all four ports, and the reads of a period take
// the IDs in turn. With together set, the first reads of a period on all four ports are held until
// one cycle and then leave the memory back to back.
class smie_latency_held_test extends smie_latency_test;
  int slots      [4] = '{9, 18, 27, 36};
  int ids            = 4;
  int period         = 128;
  int periods        = 60;
  int permille       = 225;
  int head_delay     = 80;
  bit together;
  int placed     [4];
  int heads      [4];

  function new(string name);
    super.new(name);
  endfunction

  // A memory latency of 10 cycles keeps the 32 read trackers of each port from running out at 90%
  // load while the chains wait for their late first reads.
  task setup();
    env.ddr.read_latency = 10;
    env.ddr.write_latency = 10;
    env.ddr.jitter = 0;
    env.ddr.out_of_order = 1'b1;
    back_pressure(100, 100);
    for (int p = 0; p < 4; p++) begin
      env.port_weight(p, 1);
      env.setup_slot(slots[p], p, 1, 255, 255);
      back_wide(slots[p]);
    end
  endtask

  // a first read is due head_delay cycles after its memory latency, or with together set
  // head_delay cycles after the end of its period
  function void schedule(longint base);
    for (int p = 0; p < 4; p++)
      for (int n = 0; n < periods; n++) begin
        int count = 0;
        longint start = base + longint'(n * period);
        for (int c = 0; c < period; c++)
          if ($urandom_range(999) < permille) begin
            smie_line_addr_t line = wide_line(slots[p]);
            smie_axi_item item = env.read(p, slots[p], line, count % ids);
            item.not_before = start + longint'(c);
            if (count < ids) begin
              if (together) env.ddr.hold_until[line] = start + longint'(period + head_delay);
              else env.ddr.hold_read(line, env.ddr.read_latency + head_delay);
              heads[p]++;
            end
            count++;
            placed[p]++;
          end
      end
  endfunction

  function longint percentile(longint values[$], int percent);
    values.sort();
    return values[(values.size() * percent + 99) / 100 - 1];
  endfunction

  // A read counts as held when its predecessor was answered more than the unloaded 24 cycles
  // after the read's own line was offered, so that it waited verified for the predecessor.
  function void port_figures(string label);
    longint held_valid[$];
    int peak = 0;
    for (int p = 0; p < 4; p++) begin
      longint added[$];
      longint held_added[$];
      foreach (env.sb.timings[i])
        if (env.sb.timings[i].port == p) begin
          smie_sb_timing timing = env.sb.timings[i];
          added.push_back(timing.added());
          if (timing.turn > timing.offer + 25) begin
            held_added.push_back(timing.added());
            held_valid.push_back(timing.valid);
          end
        end
      if (added.size() == 0) begin
        env.error($sformatf("%s: no reads of port %0d measured", label, p));
        continue;
      end
      $display("%s: %s, port %0d placed %0d reads with %0d late first reads, %0d measured, added latency worst %0d cycles, 99th percentile %0d",
               name, label, p, placed[p], heads[p], added.size(), percentile(added, 100),
               percentile(added, 99));
      if (held_added.size() > 0)
        $display("%s: %s, port %0d, %0d reads held for their predecessor, added latency worst %0d cycles, 99th percentile %0d",
                 name, label, p, held_added.size(), percentile(held_added, 100),
                 percentile(held_added, 99));
      if (held_added.size() * 2 < added.size())
        env.error($sformatf("%s: port %0d held %0d of %0d reads for their predecessor, fewer than half",
                            label, p, held_added.size(), added.size()));
    end

    held_valid.sort();
    for (int i = 0, j = 0; i < held_valid.size(); i++) begin
      while (held_valid[i] - held_valid[j] >= 40) j++;
      if (i - j + 1 > peak) peak = i - j + 1;
    end
    $display("%s: %s, at most %0d held reads valid upstream in any 40 cycles, all ports together",
             name, label, peak);
  endfunction

  task run();
    longint base;
    string label = together ? "first reads held together" : "late first reads";
    setup();
    env.wait_idle();
    start_load();
    base = env.ctl.cycle + 4;
    schedule(base);
    env.wait_idle();
    end_load(label, real'(placed.sum()) / real'(period * periods));
    port_figures(label);
    finish();
  endtask
endclass

// Every port keeps 14 pairs of same-ID reads in flight. The memory answers the second read of every
// pair first, so that it waits verified for its first, and then the first reads at 0.9 lines per
// cycle, those of a lead port and then those of the other three ports in turn. The lead port's
// first reads come faster than its R channel can carry its pairs. The lead turns with each round.
class smie_latency_pairs_test extends smie_latency_held_test;
  localparam longint HELD = longint'(1) << 60;

  int     pairs               = 14;
  int     rounds              = 20;
  bit     second   [smie_line_addr_t];
  int     position [smie_line_addr_t];
  int     round_of [smie_line_addr_t];
  real    round_load[$];

  function new(string name);
    super.new(name);
  endfunction

  task round(int number);
    smie_line_addr_t firsts[4][$];
    smie_axi_item items[$];
    int lead = number % 4;
    int open[4];
    int done;
    longint base = env.ctl.cycle + 4;
    longint answered = env.ddr.reads_done;
    longint start;
    longint first_arrival = -1;
    longint last_arrival = -1;

    // each port places one read in every 40/9 cycles, the first and second of a pair in turn
    for (int p = 0; p < 4; p++)
      for (int i = 0; i < 2 * pairs; i++) begin
        smie_line_addr_t line;
        smie_axi_item item;
        real due = real'(base) + 40.0 / 9.0 * (real'(i) + real'($urandom_range(999)) / 1000.0);
        do line = wide_line(slots[p]); while (round_of.exists(line));
        item = env.read(p, slots[p], line, i / 2);
        item.not_before = longint'(due);
        items.push_back(item);
        round_of[line] = number;
        position[line] = (p - lead + 4) % 4;
        second[line] = i % 2 != 0;
        if (i % 2 == 0) begin
          env.ddr.hold_until[line] = HELD;
          firsts[p].push_back(line);
        end
      end

    // second reads are answered as they come due
    start = env.ctl.cycle;
    while (env.ddr.reads_done - answered < longint'(4 * pairs) && env.ctl.cycle - start < 2000)
      env.cycles(1);
    if (env.ddr.reads_done - answered < longint'(4 * pairs))
      env.error($sformatf("round %0d: the memory answered %0d of %0d second reads", number,
                          env.ddr.reads_done - answered, 4 * pairs));
    foreach (items[k]) if (items[k].addr_done && !items[k].resp_done) open[k / (2 * pairs)]++;
    for (int p = 0; p < 4; p++)
      if (open[p] != 2 * pairs)
        env.error($sformatf("round %0d: port %0d has %0d of its %0d reads in flight", number, p,
                            open[p], 2 * pairs));

    // lead port first, then the others in turn, nine lines in every ten cycles
    start = env.ctl.cycle + 2;
    for (int n = 0; n < 4 * pairs; n++) begin
      int p = n < pairs ? lead : (lead + 1 + (n - pairs) % 3) % 4;
      smie_line_addr_t line = firsts[p].pop_front();
      env.ddr.order_read(line);
      env.ddr.hold_until[line] = start + longint'(n + n / 9);
    end

    // the next round starts once every pair is answered
    start = env.ctl.cycle;
    do begin
      env.cycles(1);
      done = 0;
      foreach (items[k]) if (items[k].resp_done) done++;
    end while (done < items.size() && env.ctl.cycle - start < 2000);
    if (done < items.size())
      env.error($sformatf("round %0d: %0d of %0d reads answered", number, done, items.size()));

    foreach (items[k]) begin
      if (first_arrival < 0 || items[k].addr_cycle < first_arrival)
        first_arrival = items[k].addr_cycle;
      if (items[k].addr_cycle > last_arrival) last_arrival = items[k].addr_cycle;
    end
    round_load.push_back(real'(items.size()) / real'(last_arrival - first_arrival + 1));
  endtask

  function void pair_figures();
    string kinds[2] = '{"first", "second"};
    string places[4] = '{"first", "second", "third", "fourth"};
    longint port_worst[4][2];
    longint place_worst[4][2];
    int counted[2];
    int waited = 0;
    longint offer_low[int];
    longint offer_high[int];
    longint span_low = HELD;
    longint span_high = 0;
    longint lead_high[int];
    longint lead_span = 0;
    real load_low = 1.0e9;
    real load_high = 0.0;
    real run_load;

    foreach (env.sb.timings[i]) begin
      smie_sb_timing timing = env.sb.timings[i];
      int kind;
      int number;
      if (!second.exists(timing.line)) continue;
      kind = second[timing.line];
      number = round_of[timing.line];
      counted[kind]++;
      if (timing.added() > port_worst[timing.port][kind])
        port_worst[timing.port][kind] = timing.added();
      if (timing.added() > place_worst[position[timing.line]][kind])
        place_worst[position[timing.line]][kind] = timing.added();
      if (kind != 0 && timing.turn > timing.offer) waited++;
      if (kind == 0) begin
        if (!offer_low.exists(number) || timing.offer < offer_low[number])
          offer_low[number] = timing.offer;
        if (!offer_high.exists(number) || timing.offer > offer_high[number])
          offer_high[number] = timing.offer;
        if (position[timing.line] == 0 &&
            (!lead_high.exists(number) || timing.offer > lead_high[number]))
          lead_high[number] = timing.offer;
      end
    end
    foreach (offer_low[n]) begin
      longint span = offer_high[n] - offer_low[n] + 1;
      if (span < span_low) span_low = span;
      if (span > span_high) span_high = span;
      span = lead_high[n] - offer_low[n] + 1;
      if (span > lead_span) lead_span = span;
    end
    foreach (round_load[n]) begin
      if (round_load[n] < load_low) load_low = round_load[n];
      if (round_load[n] > load_high) load_high = round_load[n];
    end
    run_load = real'(env.sb.arrivals) / real'(env.sb.last_arrival - env.sb.first_arrival + 1);

    $display("%s: %0d rounds of %0d pairs per port, reads of a round accepted at %0.3f to %0.3f lines per cycle of 0.900 offered (target at least 0.880), %0.3f over the run",
             name, rounds, pairs, load_low, load_high, run_load);
    $display("%s: the memory offered the %0d first reads of a round over %0d to %0d cycles and those of the lead port over at most %0d, %0d and %0d at the set pace",
             name, 4 * pairs, span_low, span_high, lead_span, 4 * pairs + (4 * pairs - 1) / 9,
             pairs + (pairs - 1) / 9);
    for (int p = 0; p < 4; p++)
      $display("%s: port %0d, added latency worst %0d cycles for first reads and %0d for second reads",
               name, p, port_worst[p][0], port_worst[p][1]);
    for (int k = 0; k < 4; k++)
      $display("%s: port answered %s in its round, added latency worst %0d cycles for first reads and %0d for second reads",
               name, places[k], place_worst[k][0], place_worst[k][1]);
    $display("%s: %0d of %0d second reads counted from the upstream R of their first",
             name, waited, counted[1]);

    for (int kind = 0; kind < 2; kind++)
      if (counted[kind] != 4 * pairs * rounds)
        env.error($sformatf("%0d of %0d %s reads measured", counted[kind], 4 * pairs * rounds,
                            kinds[kind]));
    if (waited != counted[1])
      env.error($sformatf("%0d of %0d second reads did not wait for their first",
                          counted[1] - waited, counted[1]));
    if (load_low < 0.88)
      env.error($sformatf("reads of a round accepted at %0.3f lines per cycle, 0.900 offered",
                          load_low));
    figures("read pairs", 40);
  endfunction

  task run();
    setup();
    env.wait_idle();
    start_load();
    for (int r = 0; r < rounds; r++) round(r);
    pair_figures();
    finish();
  endtask
endclass
