// an upstream request with the handshakes that bound its grant
class smie_rate_op;
  int              port;
  int              slot;
  int              kind;
  int              request;
  int              cost;
  int              id;
  bit              is_write;
  bit              refused;
  smie_line_addr_t line;
  longint          arrival;
  longint          first     = -1;
  longint          finish    = -1;
  longint          answer    = -1;
  longint          grant     = -1;
  bit      [  1:0] resp;
  smie_rate_op     line_pred;
  smie_rate_op     id_pred;
endclass

// a cap set by command while recording, which may hold in place of the one before from the
// start of the command to the read that saw it complete
class smie_cap_step;
  longint from;
  longint to;
  int     old_cap;
  int     new_cap;
endclass

// weighted shares of the sources per cycle, from the handshakes and, where it was recorded, the
// grant monitor's picks
class smie_rate_meter;
  // request kinds, the first three numbered as the op table's list classes
  localparam int READ = 0;
  localparam int WRITE = 1;
  localparam int PARTIAL = 2;
  localparam int REFUSED = 3;

  // list class of a write-back, and the maintenance source
  localparam int WBACK = 3;
  localparam int MAINT = 4;
  localparam longint FAR = longint'(1) << 60;
  localparam longint NO_ROOM = -(longint'(1) << 60);

  smie_env         env;
  int              weights       [4] = '{1, 1, 1, 1};
  int              maint_weight      = 1;
  int              window            = 10000;
  int              lag           [4] = '{12, 39, 12, 3};
  int              quickest      [4] = '{-1, -1, -1, -1};
  int              residency     [4] = '{-1, -1, -1, -1};
  int              grant_offset      = 2;
  bit              from_picks;
  bit              recording;
  smie_rate_op     ops           [$];
  smie_rate_op     open          [4][2][int][$];
  int              unmatched;
  int              unpicked;

  // per cycle of the analysed span, sources 0 to 3 the ports and 4 the maintenance source
  int              span;
  bit              backlog       [5][];
  bit              work          [5][];
  bit              normal_backlog[4][];
  bit              refusal_work  [4][];
  int              got           [5][];
  int              normal_got    [4][];
  int              refused_got   [4][];

  // per slot and direction, the first cycle of the current run with room under the cap, and the
  // caps set by command in the order of their commands
  longint          base;
  longint          room_start    [int][];
  smie_cap_step    cap_steps     [int][$];

  string           label;
  int              early_grants;
  int              id_early_grants;
  string           first_early;

  // lines of the maintenance source's operations in pick order, by list class, so that their
  // transfers are not taken by upstream requests of the same lines
  smie_line_addr_t maint_lines   [int][$];

  function new(smie_env environment, string name);
    env = environment;
    label = name;
  endfunction

  // Requests are kept in arrival order, and within one cycle by lower port and a write ahead
  // of a read, as the specification merges them.
  function void arrive(smie_sb_txn t);
    smie_rate_op op;
    int at;
    if (!recording) return;
    op = new();
    op.port = t.port;
    op.slot = t.slot;
    op.is_write = t.is_write;
    op.id = int'(t.id);
    op.line = t.line;
    op.arrival = t.arrival_cycle;
    op.refused = t.len != 0 || t.exp.refused;
    if (!t.is_write) op.request = READ;
    else if (t.strb != '1) op.request = PARTIAL;
    else op.request = WRITE;
    at = ops.size();
    while (at > 0 && ops[at-1].arrival == op.arrival &&
           (ops[at-1].port > op.port || (ops[at-1].port == op.port && op.is_write &&
                                         !ops[at-1].is_write)))
      at--;
    ops.insert(at, op);
    open[t.port][t.is_write][op.id].push_back(op);
  endfunction

  function void answered(int port, bit is_write, int id, bit [1:0] resp);
    if (!open[port][is_write].exists(id) || open[port][is_write][id].size() == 0) return;
    open[port][is_write][id][0].answer = env.ctl.cycle;
    open[port][is_write][id][0].resp = resp;
    void'(open[port][is_write][id].pop_front());
  endfunction

  task monitor();
    forever begin
      @(negedge env.ctl.clk);
      if (env.ctl.rst_n !== 1'b1 || !recording) continue;
      for (int p = 0; p < 4; p++) begin
        if (env.up_vif[p].rvalid === 1'b1 && env.up_vif[p].rready === 1'b1 &&
            env.up_vif[p].rlast === 1'b1)
          answered(p, 1'b0, int'(env.up_vif[p].rid), env.up_vif[p].rresp);
        if (env.up_vif[p].bvalid === 1'b1 && env.up_vif[p].bready === 1'b1)
          answered(p, 1'b1, int'(env.up_vif[p].bid), env.up_vif[p].bresp);
      end
    end
  endtask

  function void clear();
    ops.delete();
    for (int p = 0; p < 4; p++) begin
      open[p][0].delete();
      open[p][1].delete();
    end
  endfunction

  function longint later(longint a, longint b);
    return a > b ? a : b;
  endfunction

  function longint earlier(longint a, longint b);
    return a < b ? a : b;
  endfunction

  function longint ended(longint cycle);
    return cycle < 0 ? FAR : cycle;
  endfunction

  function void maint_op(int class_index, smie_line_addr_t line);
    smie_line_addr_t lines[$] = maint_lines.exists(class_index) ? maint_lines[class_index] : '{};
    lines.push_back(line);
    maint_lines[class_index] = lines;
  endfunction

  // With the picks recorded, the transfer of a maintenance operation is the first of its line
  // on its channel from the idle delay after the pick, because same-line operations are
  // performed one at a time.
  function void drop_maint(ref smie_ddr_op reads[smie_line_addr_t][$],
                           ref smie_ddr_op writes[smie_line_addr_t][$]);
    int taken[int];
    foreach (smie_tb_grant_pkg::pick_log[k]) begin
      smie_tb_grant_pkg::smie_pick_t pick = smie_tb_grant_pkg::pick_log[k];
      int n;
      bit is_write = pick.class_index == WRITE || pick.class_index == WBACK;
      longint due = pick.cycle + longint'(grant_offset) + longint'(lag[is_write ? WRITE : READ]);
      smie_line_addr_t line;
      if (pick.src != MAINT || pick.refused) continue;
      n = taken.exists(pick.class_index) ? taken[pick.class_index] : 0;
      taken[pick.class_index] = n + 1;
      if (!maint_lines.exists(pick.class_index) || n >= maint_lines[pick.class_index].size())
        continue;
      line = maint_lines[pick.class_index][n];
      if (is_write && writes.exists(line)) begin
        foreach (writes[line][j])
          if (writes[line][j].start_cycle >= due) begin
            writes[line].delete(j);
            break;
          end
      end else if (!is_write && reads.exists(line)) begin
        foreach (reads[line][j])
          if (reads[line][j].start_cycle >= due) begin
            reads[line].delete(j);
            break;
          end
      end
    end
  endfunction

  // Each request of a line takes the next downstream transfers of its line that start no sooner
  // than its arrival allows, a read or partial write the next AR, a full write or passed partial
  // write the next AW. A request answered with SLVERR that never reached the memory was refused,
  // also when the scoreboard allowed either outcome.
  function void match_lines();
    smie_ddr_op reads[smie_line_addr_t][$];
    smie_ddr_op writes[smie_line_addr_t][$];
    smie_rate_op last_of_line[smie_line_addr_t];
    smie_rate_op last_of_id[int];
    foreach (env.ddr.rd_trace[i]) reads[env.ddr.rd_trace[i].line].push_back(env.ddr.rd_trace[i]);
    foreach (env.ddr.wr_trace[i]) writes[env.ddr.wr_trace[i].line].push_back(env.ddr.wr_trace[i]);
    if (from_picks) drop_maint(reads, writes);
    unmatched = 0;
    foreach (ops[n]) begin
      smie_rate_op op = ops[n];
      int id_key = (op.port * 2 + int'(op.is_write)) * 256 + op.id;
      op.first = -1;
      op.finish = -1;
      op.kind = op.refused ? REFUSED : op.request;
      op.cost = op.kind == REFUSED ? 0 : (op.kind == PARTIAL ? 2 : 1);
      op.line_pred = last_of_line.exists(op.line) ? last_of_line[op.line] : null;
      op.id_pred = last_of_id.exists(id_key) ? last_of_id[id_key] : null;
      last_of_line[op.line] = op;
      last_of_id[id_key] = op;
      if (op.kind == REFUSED) continue;

      if (op.request != WRITE) begin
        while (reads.exists(op.line) && reads[op.line].size() != 0 &&
               reads[op.line][0].start_cycle < op.arrival + longint'(ARRIVAL_TO_GRANT + lag[READ]))
          void'(reads[op.line].pop_front());
        if (reads.exists(op.line) && reads[op.line].size() != 0) begin
          smie_ddr_op transfer = reads[op.line].pop_front();
          op.first = transfer.start_cycle;
          op.finish = ended(transfer.done_cycle);
        end
      end
      if (op.request == WRITE || (op.request == PARTIAL && op.first >= 0 && op.resp == 2'b00)) begin
        longint after = op.request == WRITE ?
            op.arrival + longint'(ARRIVAL_TO_GRANT + lag[WRITE]) : op.first;
        while (writes.exists(op.line) && writes[op.line].size() != 0 &&
               writes[op.line][0].start_cycle < after)
          void'(writes[op.line].pop_front());
        if (writes.exists(op.line) && writes[op.line].size() != 0) begin
          smie_ddr_op transfer = writes[op.line].pop_front();
          if (op.request == WRITE) op.first = transfer.start_cycle;
          op.finish = ended(transfer.done_cycle);
        end else begin
          op.finish = -1;
        end
      end

      if (op.first < 0 && op.answer >= 0 && op.resp == 2'b10) begin
        op.kind = REFUSED;
        op.cost = 0;
      end
      if (op.kind != REFUSED && (op.first < 0 || op.finish < 0)) unmatched++;
    end
    foreach (ops[n]) if (ops[n].kind == REFUSED) ops[n].first = ops[n].answer;
  endfunction

  // A grant is placed either from the first handshake it causes, less the specification's
  // delay from grant to that handshake on an idle engine, or grant_offset cycles after the
  // monitor's pick. Picks of a list are paired with the requests of that list in the order of
  // their first handshakes, refusals of a port with its refused requests in answer order.
  function void place_grants();
    smie_rate_op members[int][$];
    longint picked[int][$];
    foreach (ops[n])
      ops[n].grant = ops[n].first < 0 ? FAR : ops[n].first - longint'(lag[ops[n].kind]);
    unpicked = 0;
    if (!from_picks) return;

    foreach (smie_tb_grant_pkg::pick_log[k]) begin
      smie_tb_grant_pkg::smie_pick_t pick = smie_tb_grant_pkg::pick_log[k];
      if (pick.src >= 4) continue;
      picked[pick.refused ? pick.src : list_key(pick.src, pick.slot, pick.class_index)].push_back(
          pick.cycle);
    end
    foreach (ops[n])
      members[ops[n].kind == REFUSED ? ops[n].port :
              list_key(ops[n].port, ops[n].slot, ops[n].request)].push_back(ops[n]);
    foreach (members[key]) begin
      members[key].sort(op) with (ended(op.first));
      foreach (members[key][k])
        members[key][k].grant = picked.exists(key) && k < picked[key].size() ?
            picked[key][k] + longint'(grant_offset) : FAR;
      if (!picked.exists(key) || picked[key].size() != members[key].size()) unpicked++;
    end
    foreach (picked[key]) if (!members.exists(key)) unpicked++;
  endfunction

  // lists of the ports by slot and class after 4 refusal keys, one per port
  function int list_key(int port, int slot, int class_index);
    return 4 + (port * 64 + slot) * 4 + class_index;
  endfunction

  function int cap_of(int slot, bit is_write);
    int cap = is_write ? env.model.slots[slot].max_wr : env.model.slots[slot].max_rd;
    return cap > 0 ? cap : 1 << 20;
  endfunction

  function void cap_change(int slot, bit is_write, int old_cap, int new_cap, longint from,
                           longint to);
    smie_cap_step step = new();
    step.from = from;
    step.to = to;
    step.old_cap = old_cap;
    step.new_cap = new_cap;
    cap_steps[slot * 2 + int'(is_write)].push_back(step);
  endfunction

  // Cap of the key in a cycle, and the new cap while a command runs, or 0. The cycles are asked
  // in ascending order, with step the index of the first command not yet complete.
  function int cap_window(int key, longint cycle, inout int step, output int pending);
    int count;
    pending = 0;
    if (!cap_steps.exists(key)) return cap_of(key / 2, key[0]);
    count = cap_steps[key].size();
    while (step < count && cycle > cap_steps[key][step].to) step++;
    if (step == count) return cap_steps[key][count-1].new_cap;
    if (cycle >= cap_steps[key][step].from) pending = cap_steps[key][step].new_cap;
    return cap_steps[key][step].old_cap;
  endfunction

  // either cap may hold while its command runs
  function int cap_at(int key, longint cycle, inout int step);
    int pending;
    int cap = cap_window(key, cycle, step, pending);
    return cap > pending ? cap : pending;
  endfunction

  // A request is outstanding under its slot's cap from the cycle after its grant to the cycle
  // of its R or B handshake, so room returned by a handshake in cycle T holds from T + 1.
  function void find_room(longint stop);
    int change[int][];
    int size = int'(stop - base) + 1;
    room_start.delete();
    foreach (ops[n]) begin
      smie_rate_op op = ops[n];
      int key = op.slot * 2 + int'(op.is_write);
      longint lo, hi;
      if (op.kind == REFUSED) continue;
      if (!change.exists(key)) change[key] = new[size + 1];
      lo = earlier(later(op.grant + 1, base), stop);
      hi = earlier(ended(op.answer) + 1, stop);
      if (lo >= hi) continue;
      change[key][lo-base]++;
      change[key][hi-base]--;
    end
    foreach (change[key]) begin
      int outstanding = 0;
      int step = 0;
      longint run = NO_ROOM + 1;
      room_start[key] = new[size];
      for (int i = 0; i < size; i++) begin
        outstanding += change[key][i];
        if (outstanding >= cap_at(key, base + longint'(i), step)) begin
          room_start[key][i] = NO_ROOM;
          run = -1;
        end else begin
          if (run == -1) run = base + longint'(i);
          room_start[key][i] = run;
        end
      end
    end
  endfunction

  // A request between its first downstream handshake and its upstream answer has been granted
  // and is not yet answered, so these requests of a slot never outnumber its cap. After a cap is
  // lowered the bound falls by one with each answer of the slot until it reaches the new cap,
  // because nothing is granted at or above the cap meanwhile. at_cap counts the cycles in which a
  // slot held exactly its cap with no command running, above_cap those above a lowered cap.
  function void check_caps(output int at_cap, output int above_cap, output int fullest);
    int open_count[int][];
    int answers[int][];
    longint lo = FAR;
    longint last = env.ctl.cycle;
    int size;
    int faults = 0;
    string first_fault = "";
    at_cap = 0;
    above_cap = 0;
    fullest = 0;
    foreach (ops[n])
      if (ops[n].kind != REFUSED && ops[n].first >= 0) lo = earlier(lo, ops[n].first);
    if (lo >= FAR) return;
    size = int'(last - lo) + 2;

    foreach (ops[n]) begin
      smie_rate_op op = ops[n];
      int key = op.slot * 2 + int'(op.is_write);
      if (op.kind == REFUSED) continue;
      if (!open_count.exists(key)) begin
        open_count[key] = new[size];
        answers[key] = new[size];
      end
      if (op.answer >= lo && op.answer <= last) answers[key][op.answer-lo]++;
      if (op.first < 0 || op.first > last) continue;
      open_count[key][op.first-lo]++;
      open_count[key][earlier(ended(op.answer), last + 1)-lo]--;
    end

    foreach (open_count[key]) begin
      int count = 0;
      int step = 0;
      int ceiling = -1;
      for (int i = 0; i < size; i++) begin
        int pending, bound;
        int cap = cap_window(key, lo + longint'(i), step, pending);
        count += open_count[key][i];
        ceiling = ceiling < 0 ? cap : (ceiling - answers[key][i-1] > cap ?
                                       ceiling - answers[key][i-1] : cap);
        bound = ceiling > pending ? ceiling : pending;
        if (count > fullest) fullest = count;
        if (count == cap && pending == 0) at_cap++;
        if (count > cap && pending == 0) above_cap++;
        if (count <= bound) continue;
        if (faults == 0)
          first_fault = $sformatf("slot %0d %s in cycle %0d: %0d granted and unanswered, cap %0d, bound %0d%s",
                                  key / 2, key[0] ? string'("writes") : string'("reads"),
                                  lo + longint'(i), count, cap, bound,
                                  pending != 0 ? $sformatf(" while a cap of %0d is set", pending) :
                                                 string'(""));
        faults++;
      end
    end
    if (faults != 0)
      env.error($sformatf("%0d cycles with more requests of a slot between their downstream transfer and their answer than its cap allows, first %s",
                          faults, first_fault));
  endfunction

  // cycles of [from, to) in which the slot had room for one more read or write
  function int room_cycles(int slot, bit is_write, longint from, longint to);
    int key = slot * 2 + int'(is_write);
    int n = 0;
    if (!room_start.exists(key)) return int'(to - from);
    for (longint c = from; c < to; c++) if (room_start[key][c-base] != NO_ROOM) n++;
    return n;
  endfunction

  // first cycle of the run of room that holds in the cycle, or NO_ROOM
  function longint room_since(smie_rate_op op, longint cycle);
    int key = op.slot * 2 + int'(op.is_write);
    if (op.kind == REFUSED || !room_start.exists(key)) return NO_ROOM + 1;
    if (cycle < base || cycle - base >= longint'(room_start[key].size())) return NO_ROOM + 1;
    return room_start[key][cycle-base];
  endfunction

  // earliest grant after the arrival, the line predecessor and, if asked, the ID predecessor
  function longint static_earliest(smie_rate_op op, bit with_id);
    longint due = op.arrival + longint'(ARRIVAL_TO_GRANT);
    smie_rate_op pred = op.line_pred;
    if (pred != null) begin
      if (pred.kind == REFUSED) due = later(due, ended(pred.grant) + 1);
      else
        due = later(due, ended(pred.finish) + longint'(pred.request == READ ?
                                                       LINE_R_TO_GRANT : LINE_B_TO_GRANT));
    end
    pred = op.id_pred;
    if (pred != null && with_id)
      due = later(due, ended(pred.grant) + (pred.slot == op.slot && pred.request == op.request ?
                                            1 : longint'(ID_GRANT_TO_GRANT)));
    return due;
  endfunction

  // first cycle in which nothing but its earliest grant holds the request back
  function longint free_from(smie_rate_op op);
    longint lo = op.arrival + 1;
    if (op.line_pred != null)
      lo = later(lo, op.line_pred.kind == REFUSED ? ended(op.line_pred.grant) + 1 :
                 ended(op.line_pred.finish) + 1);
    if (op.id_pred != null) lo = later(lo, ended(op.id_pred.grant) + 1);
    return lo;
  endfunction

  // A grant before the request's earliest grant is an error. Placed from a handshake a grant
  // can only be late, so the room is checked only with grants from the picks. The ports do not
  // show whether a request was merged before the grant of its same-ID predecessor, which alone
  // makes the eight cycles after that grant binding, so such grants are only counted.
  function void check_grants();
    early_grants = 0;
    id_early_grants = 0;
    first_early = "";
    foreach (ops[n]) begin
      smie_rate_op op = ops[n];
      longint due;
      if (op.grant >= FAR) continue;
      if (from_picks && op.grant < static_earliest(op, 1'b1)) id_early_grants++;
      due = static_earliest(op, 1'b0);
      if (from_picks && op.kind != REFUSED) begin
        longint since = room_since(op, op.grant);
        due = since == NO_ROOM ? FAR : later(due, since + longint'(ROOM_TO_GRANT) - 1);
      end
      if (op.grant >= due) continue;
      if (early_grants == 0)
        first_early = $sformatf(
            "port %0d slot %0d id %0d %s, arrival %0d, granted %0d, earliest grant %0d after the line predecessor's end %0d, the ID predecessor's grant %0d (slot %0d) and room from %0d",
            op.port, op.slot, op.id, op.is_write ? string'("write") : string'("read"),
            op.arrival, op.grant, due >= FAR ? longint'(-1) : due,
            op.line_pred != null ? op.line_pred.finish : longint'(-1),
            op.id_pred != null ? op.id_pred.grant : longint'(-1),
            op.id_pred != null ? op.id_pred.slot : -1,
            room_since(op, op.grant) <= NO_ROOM + 1 ? longint'(-1) : room_since(op, op.grant));
      early_grants++;
    end
    if (from_picks)
      $display("%s: %0d grants sooner than %0d cycles after the grant of a same-ID predecessor of another slot or class",
               label, id_early_grants, ID_GRANT_TO_GRANT);
    if (early_grants != 0)
      env.error($sformatf("%0d grants before their earliest grant (%s), first %s", early_grants,
                          from_picks ? string'("grants from the picks") :
                                       string'("grants from the handshakes"), first_early));
  endfunction

  function void match();
    match_lines();
    place_grants();
    foreach (ops[n]) if (ops[n].kind == REFUSED) ops[n].finish = ops[n].grant;
  endfunction

  function void calibrated(int kind);
    match();
    if (ops.size() != 1 || ops[0].first < 0 || ops[0].kind != kind) begin
      env.error($sformatf("calibration of request kind %0d: %0d requests, first handshake %0d",
                          kind, ops.size(), ops.size() > 0 ? ops[0].first : -1));
      return;
    end
    quickest[kind] = int'(ops[0].first - ops[0].arrival);
    if (ops[0].answer >= 0) residency[kind] = int'(ops[0].answer - ops[0].arrival);
    if (quickest[kind] < lag[kind] + ARRIVAL_TO_GRANT)
      env.error($sformatf("request kind %0d alone reached its first handshake %0d cycles after arrival, before the %0d of the specification",
                          kind, quickest[kind], lag[kind] + ARRIVAL_TO_GRANT));
  endfunction

  // backlog, work and received MAC slots of every cycle in [from, to)
  function void analyse(longint from, longint to, bit check = 1'b1);
    longint stop = to;
    match();
    span = int'(to - from);
    base = from;
    foreach (ops[n]) begin
      base = earlier(base, ops[n].arrival);
      if (ops[n].grant < FAR) stop = later(stop, ops[n].grant + 1);
      if (ops[n].answer >= 0) stop = later(stop, ops[n].answer + 1);
    end
    if (check && from_picks && unpicked != 0)
      env.error($sformatf("%0d lists whose picks and requests differ in number", unpicked));
    find_room(stop);
    if (check) check_grants();
    for (int s = 0; s < 5; s++) begin
      backlog[s] = new[span];
      work[s] = new[span];
      got[s] = new[span];
    end
    for (int p = 0; p < 4; p++) begin
      normal_backlog[p] = new[span];
      refusal_work[p] = new[span];
      normal_got[p] = new[span];
      refused_got[p] = new[span];
    end

    foreach (ops[n]) begin
      smie_rate_op op = ops[n];
      longint due = static_earliest(op, 1'b1);
      longint hi = earlier(op.grant, to);
      for (longint c = later(free_from(op), from); c < hi; c++) begin
        int i = int'(c - from);
        longint since = room_since(op, c);
        if (since == NO_ROOM) continue;
        work[op.port][i] = 1'b1;
        if (op.kind == REFUSED) refusal_work[op.port][i] = 1'b1;
        if (c < later(due, since + longint'(ROOM_TO_GRANT) - 1)) continue;
        backlog[op.port][i] = 1'b1;
        if (op.kind != REFUSED) normal_backlog[op.port][i] = 1'b1;
      end
      if (op.grant >= from && op.grant < to) begin
        int i = int'(op.grant - from);
        if (op.kind == REFUSED) begin
          refused_got[op.port][i]++;
          got[op.port][i]++;
        end else begin
          normal_got[op.port][i] += op.cost;
          got[op.port][i] += op.cost;
        end
      end
    end

    if (from_picks && smie_tb_grant_pkg::covers(from, to))
      for (int i = 0; i < span; i++) begin
        backlog[MAINT][i] = smie_tb_grant_pkg::maint_waiting(from + i);
        work[MAINT][i] = backlog[MAINT][i];
        got[MAINT][i] = int'(smie_tb_grant_pkg::received_in(MAINT, from + i, from + i + 1));
      end
  endfunction

  function int weight_of(int s);
    return s == MAINT ? maint_weight : weights[s];
  endfunction

  // MAC slots owed to source s in cycle i, or to its normal requests alone, whose slot of weight
  // slot_weight shares the port's grants with refusals of weight refusal_weight
  function real owed_at(int s, int i, bit normal_only = 1'b0, int slot_weight = 1,
                        int refusal_weight = 0);
    int total = 0;
    real share;
    if (!backlog[s][i]) return 0.0;
    for (int q = 0; q < 5; q++) if (work[q][i]) total += weight_of(q);
    share = real'(weight_of(s)) / real'(total);
    if (!normal_only) return share;
    if (!normal_backlog[s][i]) return 0.0;
    if (refusal_work[s][i])
      share = share * real'(slot_weight) / real'(slot_weight + refusal_weight);
    return share;
  endfunction

  function int ready_cycles(int s, bit normal_only = 1'b0);
    int n = 0;
    for (int i = 0; i < span; i++) if (normal_only ? normal_backlog[s][i] : backlog[s][i]) n++;
    return n;
  endfunction

  function int work_cycles(int s);
    int n = 0;
    for (int i = 0; i < span; i++) if (work[s][i]) n++;
    return n;
  endfunction

  function int received(int s, int from_index, int length);
    int n = 0;
    for (int i = from_index; i < from_index + length; i++) n += got[s][i];
    return n;
  endfunction

  function real owed_in(int s, int from_index, int length);
    real due = 0.0;
    for (int i = from_index; i < from_index + length; i++) due += owed_at(s, i);
    return due;
  endfunction

  function int refused_in(int p, int from_index, int length);
    int n = 0;
    for (int i = from_index; i < from_index + length; i++) n += refused_got[p][i];
    return n;
  endfunction

  // lowest ratio of received to owed over every window in [from_index, to_index), a run shorter
  // than a window being one
  function real lowest(int s, output int at, output real owed_low, output int got_low,
                       input bit normal_only = 1'b0, input int slot_weight = 1,
                       input int refusal_weight = 0, input int from_index = 0,
                       input int to_index = -1);
    int stop = to_index < 0 ? span : to_index;
    int length = window < stop - from_index ? window : stop - from_index;
    real owed_sum[] = new[span + 1];
    int got_sum[] = new[span + 1];
    real low = 1.0e9;
    owed_sum[0] = 0.0;
    got_sum[0] = 0;
    for (int i = 0; i < span; i++) begin
      owed_sum[i+1] = owed_sum[i] + owed_at(s, i, normal_only, slot_weight, refusal_weight);
      got_sum[i+1] = got_sum[i] + (normal_only ? normal_got[s][i] : got[s][i]);
    end
    at = from_index;
    owed_low = 0.0;
    got_low = 0;
    for (int a = from_index; a + length <= stop; a++) begin
      real due = owed_sum[a+length] - owed_sum[a];
      int seen = got_sum[a+length] - got_sum[a];
      if (due > 0.0 && real'(seen) / due < low) begin
        low = real'(seen) / due;
        at = a;
        owed_low = due;
        got_low = seen;
      end
    end
    if (low == 1.0e9) env.error($sformatf("source %0d was owed nothing in any window", s));
    return low;
  endfunction

  // fewest MAC slots received by source s in any window
  function int fewest(int s, output int at);
    int length = window < span ? window : span;
    int seen = received(s, 0, length);
    int low = seen;
    at = 0;
    for (int a = 1; a + length <= span; a++) begin
      seen += got[s][a+length-1] - got[s][a-1];
      if (seen < low) begin
        low = seen;
        at = a;
      end
    end
    return low;
  endfunction

  // first cycle index from which every source of the mask is backlogged, or -1
  function int all_backlogged(bit [4:0] mask, int from_index, int length);
    for (int i = from_index; i < from_index + length && i < span; i++) begin
      bit all = 1'b1;
      for (int s = 0; s < 5; s++) if (mask[s] && !backlog[s][i]) all = 1'b0;
      if (all) return i;
    end
    return -1;
  endfunction

  // cycles from the R or B handshake that returned a slot's room to the grant, for each
  // request of the port granted in [from, to) that was waiting when its room returned
  function void room_waits(int port, longint from, longint to, ref int gaps[$]);
    gaps.delete();
    foreach (ops[n]) begin
      smie_rate_op op = ops[n];
      longint since;
      if (op.port != port || op.kind == REFUSED || op.grant < from || op.grant >= to) continue;
      since = room_since(op, op.grant);
      if (since == NO_ROOM || since <= NO_ROOM + 1 || since - 1 < op.arrival) continue;
      gaps.push_back(int'(op.grant - (since - 1)));
    end
  endfunction

  // Each request's first handshake must come at least the idle delay after its grant. With
  // grants from the picks a shorter delay means the picks were paired with the wrong requests.
  function void check_picks();
    int faults = 0;
    string first_fault = "";
    foreach (ops[n]) begin
      smie_rate_op op = ops[n];
      if (op.grant >= FAR || op.first < 0) continue;
      if (op.first - op.grant >= longint'(lag[op.kind])) continue;
      if (faults == 0)
        first_fault = $sformatf("port %0d slot %0d kind %0d: grant %0d, first handshake %0d",
                                op.port, op.slot, op.kind, op.grant, op.first);
      faults++;
    end
    if (faults != 0)
      env.error($sformatf("%0d requests reached their first handshake sooner after their grant from the picks than on an idle engine, first %s",
                          faults, first_fault));
  endfunction
endclass

class smie_rate_hook extends smie_sb_hook;
  smie_rate_meter meter;

  function void arrived(smie_sb_txn t);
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
                        smie_tb_grant_pkg::first_cycle + smie_tb_grant_pkg::received[0].size() - 1,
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
