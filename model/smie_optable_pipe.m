-- scenario 1: key load under traffic
-- scenario 2: release of slot 0 under traffic, then a rebind with a new key, without partial writes
-- scenario 3: three entries, so that both merge lanes of a cycle meet the next arrival, without
-- partial writes or commands
const
  SCENARIO: 1;
  NUM_SRCS: 2;
  NUM_SLOTS: 2;
  NUM_LINES: 2;
  NUM_ENTRIES: (SCENARIO = 3 ? 3 : 2);
  NUM_LANES: 2;
  NUM_CLASSES: 3;
  NUM_KINDS: 3;
  NUM_MASKS: (SCENARIO = 3 ? 8 : 4);
  SRC0_ARRIVALS: 2;
  SRC1_ARRIVALS: 1;
  NUM_ARRIVALS: SRC0_ARRIVALS + SRC1_ARRIVALS;
  NUM_CMDS: (SCENARIO = 1 ? 1 : (SCENARIO = 2 ? 2 : 0));
  NUM_CLASS_QUEUES: NUM_SRCS * NUM_SLOTS * NUM_CLASSES;
  REFUSE_BASE: NUM_CLASS_QUEUES;
  NUM_QUEUES: NUM_CLASS_QUEUES + NUM_SRCS;
  -- cycles the key store waits after raising hold or closing before it trusts keyuse
  DRAIN_WAIT: 1;
  -- merge stage 0 forwards from merge stage 1, from this cycle's completions and from this cycle's pick
  FWD_MERGE: true;
  FWD_CPL: true;
  FWD_PICK: true;
  -- merge stage 1 drops an id link whose predecessor is queued ahead in the same queue
  ID_APPEND_RELEASE: true;
  -- merge stage 1 reads the predecessor's state, not only the lane w append and the pick of its cycle
  ID_QUEUED_CHECK: true;
  -- the grant stage takes the second entry of a queue popped in the previous cycle
  FWD_POP: true;
  MAX_GEN: 2;
  MAX_EPOCH: 2;

type
  src_t: 0..NUM_SRCS - 1;
  slot_t: 0..NUM_SLOTS - 1;
  line_t: scalarset(NUM_LINES);
  entry_t: 0..NUM_ENTRIES - 1;
  lane_t: 0..NUM_LANES - 1;
  lanes_t: 0..NUM_LANES;
  queue_t: 0..NUM_QUEUES - 1;
  seq_t: 1..NUM_ARRIVALS;
  seqx_t: 0..NUM_ARRIVALS;
  count_t: 0..NUM_ARRIVALS;
  depth_t: 0..NUM_ENTRIES;
  arrivals_t: 0..SRC0_ARRIVALS;
  gen_t: 0..MAX_GEN;
  epoch_t: 0..MAX_EPOCH;
  wait_t: 0..DRAIN_WAIT;

  kind_t: enum { K_READ, K_WRITE, K_PWRITE };
  mask_t: 0..NUM_MASKS - 1;
  phase_t: enum { PH_REQUEST, PH_PICK, PH_CLOCK };

  -- parked on a link, pending wake, in the wake stages, queued, popped by the grant stage
  entry_state_t: enum { ES_PARKED, ES_PENDING, ES_WAKING, ES_QUEUED, ES_GRANTED };

  -- merged, picked (grant stages), in flight (past the grant output), done
  op_state_t: enum { OPS_NONE, OPS_MERGED, OPS_PICKED, OPS_FLIGHT, OPS_DONE };

  entry_rec: record
    valid: boolean;
    seq: seq_t;
    state: entry_state_t;
    queue: queue_t;
    hazard_wait: boolean;
    hazard_ptr: entry_t;
    tail: boolean;
    id_wait: boolean;
    id_ptr: entry_t;
    id_at_append: boolean;
    id_tail: boolean;
    next: entry_t;
    refuse_mark: boolean;
  end;

  queue_rec: record
    busy: boolean;
    head: entry_t;
    tail: entry_t;
  end;

  merge_rec: record
    valid: boolean;
    seq: seq_t;
    entry: entry_t;
    refuse_mark: boolean;
    merge_epoch: epoch_t;
    hazard_valid: boolean;
    hazard_ptr: entry_t;
    id_valid: boolean;
    id_ptr: entry_t;
  end;

  pick_rec: record
    valid: boolean;
    queue: queue_t;
    refuse: boolean;
  end;

  grant_rec: record
    valid: boolean;
    entry: entry_t;
    queue: queue_t;
    refuse: boolean;
  end;

  wake_rec: record
    valid: boolean;
    entry: entry_t;
  end;

  alloc_rec: record
    valid: boolean;
    entry: entry_t;
  end;

  -- reference view of every arrival, indexed by merge order
  op_rec: record
    state: op_state_t;
    kind: kind_t;
    src: src_t;
    slot: slot_t;
    line: line_t;
    merge_epoch: epoch_t;
    merged_closing: boolean;
    refused: boolean;
    gen: gen_t;
    epoch: epoch_t;
    key_held: boolean;
  end;

  cmd_state_t: enum { CMD_IDLE, CMD_KEYLOAD, CMD_RELEASE_DRAIN, CMD_RELEASE_LIVE, CMD_FINISHED };

  slot_rec: record
    bound: boolean;
    key_valid: boolean;
    gen: gen_t;
    epoch: epoch_t;
    closing: boolean;
    hold: boolean;
    keyuse: count_t;
  end;

var
  phase: phase_t;
  entries: array [entry_t] of entry_rec;
  free: array [entry_t] of boolean;
  alloc: array [lane_t] of alloc_rec;
  queues: array [queue_t] of queue_rec;
  arb_count: array [queue_t] of depth_t;
  merge_s1: array [lane_t] of merge_rec;
  pick_q: pick_rec;
  grant_g1: grant_rec;
  grant_q: grant_rec;
  wake_w1: wake_rec;
  wake_w2: wake_rec;
  slots: array [slot_t] of slot_rec;
  live_q: boolean;
  cmd: cmd_state_t;
  cmd_wait: wait_t;
  cmds_done: 0..NUM_CMDS;

  ops: array [seq_t] of op_rec;
  merge_count: seqx_t;
  arrivals: array [src_t] of arrivals_t;

  -- inputs of the current cycle
  in_lanes: lanes_t;
  in_drain: wake_rec;
  in_pick: pick_rec;

function is_live_seq(q: seq_t): boolean;
begin
  return ops[q].state != OPS_NONE & ops[q].state != OPS_DONE;
end;

function kind_of(n: 0..NUM_KINDS - 1): kind_t;
begin
  switch n
  case 0: return K_READ;
  case 1: return K_WRITE;
  else return K_PWRITE;
  endswitch;
end;

function channel_of(k: kind_t): boolean;
begin
  return k = K_READ;
end;

function class_of(k: kind_t): 0..NUM_CLASSES - 1;
begin
  switch k
  case K_READ: return 0;
  case K_WRITE: return 1;
  else return 2;
  endswitch;
end;

function class_queue(s: src_t; sl: slot_t; k: kind_t): queue_t;
begin
  return (s * NUM_SLOTS + sl) * NUM_CLASSES + class_of(k);
end;

function slot_of_queue(qu: queue_t): slot_t;
begin
  return (qu / NUM_CLASSES) % NUM_SLOTS;
end;

function same_id_group(a: seq_t; b: seq_t): boolean;
begin
  return ops[a].src = ops[b].src & channel_of(ops[a].kind) = channel_of(ops[b].kind);
end;

function usable(s: slot_t): boolean;
begin
  return slots[s].bound & slots[s].key_valid & !slots[s].closing;
end;

function in_flight(e: entry_t): boolean;
begin
  return entries[e].valid & ops[entries[e].seq].state = OPS_FLIGHT;
end;

function refuse_queue(qu: queue_t): boolean;
begin
  return qu >= REFUSE_BASE | !usable(slot_of_queue(qu));
end;

function queued_in(qu: queue_t): depth_t;
var n: depth_t;
begin
  n := 0;
  for e: entry_t do
    if entries[e].valid then
      if entries[e].state = ES_QUEUED & entries[e].queue = qu then
        n := n + 1;
      endif;
    endif;
  endfor;
  return n;
end;

function in_mask(m: mask_t; f: entry_t): boolean;
var rest: mask_t;
begin
  rest := m;
  for g: entry_t do
    if g < f then
      rest := rest / 2;
    endif;
  endfor;
  return rest % 2 = 1;
end;

-- one read return, one write response and one write path completion per cycle, a partial write
-- completing on either of the last two
function completions_allowed(m: mask_t): boolean;
var reads: 0..NUM_ENTRIES; writes: 0..NUM_ENTRIES; others: 0..NUM_ENTRIES;
begin
  reads := 0;
  writes := 0;
  others := 0;
  for f: entry_t do
    if in_mask(m, f) then
      if !in_flight(f) then
        return false;
      endif;
      switch ops[entries[f].seq].kind
      case K_READ: reads := reads + 1;
      case K_WRITE: writes := writes + 1;
      else others := others + 1;
      endswitch;
    endif;
  endfor;
  return reads <= 1 & writes <= 1 & writes + others <= 2;
end;

function quiescent(): boolean;
begin
  return !merge_s1[0].valid & !merge_s1[1].valid & !pick_q.valid & !grant_g1.valid & !grant_q.valid &
    !wake_w1.valid & !wake_w2.valid &
    (cmd = CMD_IDLE | cmd = CMD_FINISHED) &
    forall e: entry_t do !entries[e].valid end &
    forall q: seq_t do ops[q].state = OPS_NONE | (ops[q].state = OPS_DONE & isundefined(ops[q].key_held)) end;
end;

function key_holders(sl: slot_t): count_t;
var n: count_t;
begin
  n := 0;
  for q: seq_t do
    if ops[q].state != OPS_NONE & !isundefined(ops[q].key_held) then
      if ops[q].key_held then
        if ops[q].slot = sl then
          n := n + 1;
        endif;
      endif;
    endif;
  endfor;
  return n;
end;

procedure check_key(q: seq_t);
begin
  assert slots[ops[q].slot].bound & slots[ops[q].slot].key_valid "key use of a slot without a key";
  assert slots[ops[q].slot].gen = ops[q].gen "key use under another generation";
  assert slots[ops[q].slot].epoch = ops[q].epoch "key use under another binding";
end;

procedure clear_entry(f: entry_t);
begin
  undefine entries[f];
  entries[f].valid := false;
end;

-- append to the tail of the entry's queue, and release id successors parked on the append
procedure append(e: entry_t);
var qu: queue_t;
begin
  qu := entries[e].queue;
  assert entries[e].valid & !entries[e].hazard_wait & !entries[e].id_wait "append of an entry that is not ready";
  if queues[qu].busy then
    entries[queues[qu].tail].next := e;
    queues[qu].tail := e;
  else
    queues[qu].busy := true;
    queues[qu].head := e;
    queues[qu].tail := e;
  endif;
  undefine entries[e].next;
  entries[e].state := ES_QUEUED;
  arb_count[qu] := arb_count[qu] + 1;
  for f: entry_t do
    if entries[f].valid & !isundefined(entries[f].id_wait) then
      if entries[f].id_wait & entries[f].id_at_append & entries[f].id_ptr = e then
        entries[f].id_wait := false;
        undefine entries[f].id_ptr;
        undefine entries[f].id_at_append;
      endif;
    endif;
  endfor;
end;

-- reference record of an arrival taken by a merge lane
procedure arrive_op(s: src_t; k: kind_t; l: line_t; sl: slot_t);
begin
  merge_count := merge_count + 1;
  arrivals[s] := arrivals[s] + 1;
  ops[merge_count].state := OPS_MERGED;
  ops[merge_count].kind := k;
  ops[merge_count].src := s;
  ops[merge_count].slot := sl;
  ops[merge_count].line := l;
  ops[merge_count].key_held := false;
end;

function may_arrive(s: src_t; k: kind_t): boolean;
begin
  return arrivals[s] < (s = 0 ? SRC0_ARRIVALS : SRC1_ARRIVALS) & (SCENARIO = 1 | k != K_PWRITE);
end;

procedure clear_inputs();
begin
  undefine in_lanes;
  undefine in_drain;
  undefine in_pick;
end;

startstate
begin
  phase := PH_REQUEST;
  for e: entry_t do
    clear_entry(e);
    free[e] := e != 0 & e != NUM_ENTRIES - 1;
  endfor;
  alloc[0].valid := true;
  alloc[0].entry := 0;
  alloc[1].valid := true;
  alloc[1].entry := NUM_ENTRIES - 1;
  for qu: queue_t do
    queues[qu].busy := false;
    undefine queues[qu].head;
    undefine queues[qu].tail;
    arb_count[qu] := 0;
  endfor;
  for s: src_t do
    arrivals[s] := 0;
  endfor;
  for i: lane_t do
    undefine merge_s1[i];
    merge_s1[i].valid := false;
  endfor;
  undefine pick_q;
  pick_q.valid := false;
  undefine grant_g1;
  grant_g1.valid := false;
  undefine grant_q;
  grant_q.valid := false;
  undefine wake_w1;
  wake_w1.valid := false;
  undefine wake_w2;
  wake_w2.valid := false;

  for sl: slot_t do
    slots[sl].bound := true;
    slots[sl].key_valid := true;
    slots[sl].gen := 1;
    slots[sl].epoch := 1;
    slots[sl].closing := false;
    slots[sl].hold := false;
    slots[sl].keyuse := 0;
  endfor;
  live_q := false;
  cmd := CMD_IDLE;
  undefine cmd_wait;
  cmds_done := 0;

  for q: seq_t do
    undefine ops[q];
    ops[q].state := OPS_NONE;
  endfor;
  merge_count := 0;
  clear_inputs();
end;

-- inputs 1: arrivals into merge stage 0, lane 0 with a held entry and lane 1 only when both are held
-- lane 1 takes the next arrival in merge order, which has the other source and the other line
ruleset s: src_t; k: kind_t; l: line_t; sl: slot_t; k1: 0..NUM_KINDS; sl1: slot_t do
  rule "arrive"
    phase = PH_REQUEST & isundefined(in_lanes) & may_arrive(s, k) & (alloc[0].valid | alloc[1].valid) &
    (k1 = NUM_KINDS -> sl1 = 0) &
    (k1 != NUM_KINDS ->
      (alloc[0].valid & alloc[1].valid & may_arrive(NUM_SRCS - 1 - s, kind_of(k1))))
  ==>
  begin
    arrive_op(s, k, l, sl);
    in_lanes := 1;
    if k1 != NUM_KINDS then
      for l1: line_t do
        if l1 != l then
          arrive_op(NUM_SRCS - 1 - s, kind_of(k1), l1, sl1);
        endif;
      endfor;
      in_lanes := 2;
    endif;
    phase := PH_PICK;
  end;
end;

rule "no arrival"
  phase = PH_REQUEST & isundefined(in_lanes)
==>
begin
  in_lanes := 0;
  phase := PH_PICK;
end;

-- inputs 2: w0 takes one pending entry in an order the model leaves free, and the arbiter picks a
-- list with a count, a refusal or a normal pick of a slot without hold, or idles
ruleset d: 0..NUM_ENTRIES; qu: 0..NUM_QUEUES do
  rule "wake and pick"
    phase = PH_PICK &
    (d = NUM_ENTRIES -> !exists f: entry_t do entries[f].valid & entries[f].state = ES_PENDING end) &
    (d != NUM_ENTRIES -> (entries[d].valid & entries[d].state = ES_PENDING)) &
    (qu != NUM_QUEUES -> (arb_count[qu] > 0 & (refuse_queue(qu) | !slots[slot_of_queue(qu)].hold)))
  ==>
  begin
    undefine in_drain;
    in_drain.valid := d != NUM_ENTRIES;
    if d != NUM_ENTRIES then
      in_drain.entry := d;
    endif;
    undefine in_pick;
    in_pick.valid := qu != NUM_QUEUES;
    if qu != NUM_QUEUES then
      in_pick.queue := qu;
      in_pick.refuse := refuse_queue(qu);
    endif;
    phase := PH_CLOCK;
  end;
end;

-- one clock edge, with the completions of read return, write response and write path, the last key
-- use of at most one operation and a command start
ruleset m: mask_t; u: 0..NUM_ARRIVALS; c: 0..1 do
  rule "clock"
    phase = PH_CLOCK & completions_allowed(m) & (u = 0 | (ops[u].state = OPS_FLIGHT | ops[u].state = OPS_DONE)) &
    (u = 0 | (!isundefined(ops[u].key_held) & ops[u].key_held)) &
    (c = 0 | (cmd = CMD_IDLE & cmds_done < NUM_CMDS))
  ==>
  var
    old: array [entry_t] of entry_rec;
    old_queues: array [queue_t] of queue_rec;
    old_s1: array [lane_t] of merge_rec;
    lane_entry: array [lane_t] of entry_t;
    load: array [lane_t] of boolean;
    lowest: 0..NUM_ENTRIES;
    highest: 0..NUM_ENTRIES;
    matches: 0..NUM_LANES;
    old_g1: grant_rec;
    old_keyuse: count_t;
    done: array [entry_t] of boolean;
    picked: entry_t;
    pick_entry: boolean;
    e: entry_t;
    q: seq_t;
    qu: queue_t;
    hv: boolean;
    hp: entry_t;
    iv: boolean;
    ip: entry_t;
    ahead: boolean;
    key_end_slot: slot_t;
  begin
    old := entries;
    old_queues := queues;
    old_s1 := merge_s1;
    old_g1 := grant_g1;
    old_keyuse := slots[0].keyuse;
    undefine picked;

    -- allocation: lane 0 takes register 0 when it holds an entry, lane 1 the other register
    load[0] := !alloc[0].valid;
    load[1] := !alloc[1].valid;
    if in_lanes > 0 then
      if alloc[0].valid then
        lane_entry[0] := alloc[0].entry;
        load[0] := true;
      else
        lane_entry[0] := alloc[1].entry;
        load[1] := true;
      endif;
    endif;
    if in_lanes = 2 then
      lane_entry[1] := alloc[1].entry;
      load[1] := true;
    endif;

    -- reload from the free entries of the registered vector, register 0 lowest and register 1 highest
    lowest := NUM_ENTRIES;
    highest := NUM_ENTRIES;
    for f: entry_t do
      if free[f] then
        if lowest = NUM_ENTRIES then
          lowest := f;
        endif;
        highest := f;
      endif;
    endfor;
    if load[0] then
      undefine alloc[0];
      alloc[0].valid := false;
      if lowest != NUM_ENTRIES then
        alloc[0].valid := true;
        alloc[0].entry := lowest;
        free[lowest] := false;
        if highest = lowest then
          highest := NUM_ENTRIES;
        endif;
      endif;
    endif;
    if load[1] then
      undefine alloc[1];
      alloc[1].valid := false;
      if highest != NUM_ENTRIES then
        alloc[1].valid := true;
        alloc[1].entry := highest;
        free[highest] := false;
      endif;
    endif;

    -- completions of this cycle, each a message the entry must expect
    for f: entry_t do
      done[f] := in_mask(m, f);
    endfor;
    if grant_q.valid & grant_q.refuse then
      done[grant_q.entry] := true;
    endif;

    -- grant stage g0: the registered pick takes the head, or the second entry behind a pop in g1
    pick_entry := false;
    if pick_q.valid then
      qu := pick_q.queue;
      if FWD_POP & old_g1.valid & old_g1.queue = qu then
        if old_queues[qu].tail = old_g1.entry then
          error "pick of a queue whose last entry is being popped";
        endif;
        picked := old[old_g1.entry].next;
      else
        if !old_queues[qu].busy then
          error "pick of an empty queue";
        endif;
        picked := old_queues[qu].head;
      endif;
      pick_entry := true;
      q := entries[picked].seq;
      if !entries[picked].valid | entries[picked].state != ES_QUEUED | entries[picked].queue != qu then
        error "pick of an entry that is not queued";
      endif;
      assert !entries[picked].hazard_wait "grant with an unfinished hazard predecessor";
      assert !entries[picked].id_wait "grant with an ungranted same-ID predecessor";
      assert forall o: seq_t do
        !(o < q & is_live_seq(o) & ops[o].line = ops[q].line)
      end "grant before an older same-line operation completed";
      assert forall o: seq_t do
        !(o < q & ops[o].state = OPS_MERGED & same_id_group(o, q))
      end "grant ahead of an older same-ID operation";
      entries[picked].state := ES_GRANTED;
      entries[picked].id_tail := false;
      ops[q].state := OPS_PICKED;
      ops[q].refused := pick_q.refuse;
      ops[q].key_held := false;
      if !pick_q.refuse then
        ops[q].gen := slots[ops[q].slot].gen;
        ops[q].epoch := slots[ops[q].slot].epoch;
        assert ops[q].merge_epoch = 0 | ops[q].merge_epoch = ops[q].epoch
          "operation granted under a later binding of its slot";
        assert !ops[q].merged_closing "operation merged during a release granted with a key";
        assert !entries[picked].refuse_mark "entry with the refuse mark granted with a key";
        ops[q].key_held := true;
        slots[ops[q].slot].keyuse := slots[ops[q].slot].keyuse + 1;
      endif;
      -- wake id successors parked on the pick
      for f: entry_t do
        if entries[f].valid & !isundefined(entries[f].id_wait) then
          if entries[f].id_wait & entries[f].id_ptr = picked then
            assert !entries[f].id_at_append "id successor in the same queue parked at the pick";
            entries[f].id_wait := false;
            undefine entries[f].id_ptr;
            undefine entries[f].id_at_append;
          endif;
        endif;
      endfor;
    endif;

    -- grant stage g1: advance the head of the queue popped in g0 one cycle ago
    if old_g1.valid then
      qu := old_g1.queue;
      if old_queues[qu].tail = old_g1.entry then
        queues[qu].busy := false;
        undefine queues[qu].head;
        undefine queues[qu].tail;
      else
        queues[qu].head := old[old_g1.entry].next;
      endif;
      if entries[old_g1.entry].valid then
        undefine entries[old_g1.entry].next;
      endif;
    endif;

    -- grant output: the tweak pipeline reads the key in this cycle
    if grant_q.valid then
      q := entries[grant_q.entry].seq;
      if grant_q.refuse then
        ops[q].state := OPS_DONE;
      else
        check_key(q);
        ops[q].state := OPS_FLIGHT;
      endif;
    endif;

    -- last key use of one operation
    if u != 0 then
      check_key(u);
      key_end_slot := ops[u].slot;
      assert slots[key_end_slot].keyuse > 0 "key use count underflow";
      slots[key_end_slot].keyuse := slots[key_end_slot].keyuse - 1;
      ops[u].key_held := false;
    endif;

    -- retire completed entries and wake their hazard successors
    for f: entry_t do
      if done[f] then
        if !entries[f].valid | entries[f].state != ES_GRANTED then
          error "completion of an entry that is not granted";
        endif;
        q := entries[f].seq;
        assert forall o: seq_t do !(o < q & is_live_seq(o) & ops[o].line = ops[q].line) end
          "same-line operations complete out of arrival order";
        assert !(grant_g1.valid & grant_g1.entry = f) "completion of an entry still in the grant stages";
        ops[q].state := OPS_DONE;
        clear_entry(f);
        free[f] := true;
      endif;
    endfor;
    for f: entry_t do
      if entries[f].valid then
        if entries[f].hazard_wait then
          if done[entries[f].hazard_ptr] then
            entries[f].hazard_wait := false;
            undefine entries[f].hazard_ptr;
          endif;
        endif;
      endif;
    endfor;

    -- append lane w: the entry leaving the wake stages goes ahead of the merge lane
    if wake_w2.valid then
      if entries[wake_w2.entry].state != ES_WAKING then
        error "wake stage holds an entry that is not waking";
      endif;
      append(wake_w2.entry);
    endif;

    -- merge stage 1: write the entries and their links, append each ready one on its lane (m0, m1)
    for i: lane_t do
      if old_s1[i].valid then
        e := old_s1[i].entry;
        q := old_s1[i].seq;
        entries[e].valid := true;
        entries[e].seq := q;
        entries[e].refuse_mark := old_s1[i].refuse_mark;
        if old_s1[i].refuse_mark then
          entries[e].queue := REFUSE_BASE + ops[q].src;
        else
          entries[e].queue := class_queue(ops[q].src, ops[q].slot, ops[q].kind);
        endif;
        ops[q].merged_closing := old_s1[i].refuse_mark;
        ops[q].merge_epoch := old_s1[i].merge_epoch;
        entries[e].tail := true;
        entries[e].id_tail := true;
        undefine entries[e].next;
        entries[e].hazard_wait := false;
        undefine entries[e].hazard_ptr;
        if old_s1[i].hazard_valid then
          if !done[old_s1[i].hazard_ptr] then
            entries[e].hazard_wait := true;
            entries[e].hazard_ptr := old_s1[i].hazard_ptr;
            entries[old_s1[i].hazard_ptr].tail := false;
          endif;
        endif;
        entries[e].id_wait := false;
        undefine entries[e].id_ptr;
        undefine entries[e].id_at_append;
        if old_s1[i].id_valid then
          ip := old_s1[i].id_ptr;
          if ID_APPEND_RELEASE & entries[ip].queue = entries[e].queue then
            -- a same-queue predecessor already queued is ahead in queue order
            if ID_QUEUED_CHECK then
              ahead := entries[ip].state = ES_QUEUED | entries[ip].state = ES_GRANTED;
            else
              ahead := (wake_w2.valid & wake_w2.entry = ip) | (pick_entry & picked = ip);
            endif;
            if !ahead then
              entries[e].id_wait := true;
              entries[e].id_ptr := ip;
              entries[e].id_at_append := true;
            endif;
          elsif !(pick_entry & picked = ip) then
            entries[e].id_wait := true;
            entries[e].id_ptr := ip;
            entries[e].id_at_append := false;
          endif;
          if entries[ip].valid then
            entries[ip].id_tail := false;
          endif;
        endif;
        if entries[e].hazard_wait | entries[e].id_wait then
          entries[e].state := ES_PARKED;
        else
          entries[e].state := ES_QUEUED;
          append(e);
        endif;
      endif;
    endfor;

    -- parked entries whose last link cleared in this cycle become pending
    for f: entry_t do
      if entries[f].valid then
        if entries[f].state = ES_PARKED & !entries[f].hazard_wait & !entries[f].id_wait then
          entries[f].state := ES_PENDING;
        endif;
      endif;
    endfor;

    -- wake stages, the chosen pending entry enters w1
    wake_w2 := wake_w1;
    wake_w1 := in_drain;
    if in_drain.valid then
      entries[in_drain.entry].state := ES_WAKING;
    endif;

    -- merge stage 0: each lane compares the line and the ID group, forwarding from both lanes of stage 1
    for i: lane_t do
      undefine merge_s1[i];
      merge_s1[i].valid := false;
    endfor;
    for i: lane_t do
      if i < in_lanes then
        e := lane_entry[i];
        assert !entries[e].valid & !free[e] "allocation of an entry that is not held";
        q := merge_count - in_lanes + 1 + i;
        hv := false;
        undefine hp;
        iv := false;
        undefine ip;
        matches := 0;
        for j: lane_t do
          if FWD_MERGE & old_s1[j].valid then
            if ops[old_s1[j].seq].line = ops[q].line then
              hv := true;
              hp := old_s1[j].entry;
              matches := matches + 1;
            endif;
          endif;
        endfor;
        assert matches <= 1 "two stage 1 lanes on the line of one stage 0 lane";
        if !hv then
          for f: entry_t do
            if old[f].valid & !(FWD_CPL & done[f]) then
              if old[f].tail & ops[old[f].seq].line = ops[q].line then
                hv := true;
                hp := f;
              endif;
            endif;
          endfor;
        endif;
        matches := 0;
        for j: lane_t do
          if FWD_MERGE & old_s1[j].valid then
            if same_id_group(old_s1[j].seq, q) then
              iv := true;
              ip := old_s1[j].entry;
              matches := matches + 1;
            endif;
          endif;
        endfor;
        assert matches <= 1 "two stage 1 lanes in the ID group of one stage 0 lane";
        if !iv then
          for f: entry_t do
            if old[f].valid & !(FWD_PICK & pick_entry & picked = f) then
              if old[f].id_tail & old[f].state != ES_GRANTED & same_id_group(old[f].seq, q) then
                iv := true;
                ip := f;
              endif;
            endif;
          endfor;
        endif;
        merge_s1[i].valid := true;
        merge_s1[i].seq := q;
        merge_s1[i].entry := e;
        merge_s1[i].refuse_mark := slots[ops[q].slot].closing;
        if usable(ops[q].slot) then
          merge_s1[i].merge_epoch := slots[ops[q].slot].epoch;
        else
          merge_s1[i].merge_epoch := 0;
        endif;
        merge_s1[i].hazard_valid := hv;
        if hv then
          merge_s1[i].hazard_ptr := hp;
        endif;
        merge_s1[i].id_valid := iv;
        if iv then
          merge_s1[i].id_ptr := ip;
        endif;
      endif;
    endfor;

    -- grant registers
    if pick_entry then
      grant_g1.valid := true;
      grant_g1.entry := picked;
      grant_g1.queue := pick_q.queue;
      grant_g1.refuse := pick_q.refuse;
    else
      undefine grant_g1;
      grant_g1.valid := false;
    endif;
    grant_q := old_g1;

    -- pick register, the arbiter count falls with its own pick
    pick_q := in_pick;
    if in_pick.valid then
      assert arb_count[in_pick.queue] > 0 "arbiter count underflow";
      arb_count[in_pick.queue] := arb_count[in_pick.queue] - 1;
    endif;

    -- key store: hold and drain, or close, drain, zeroize and wait for the table
    switch cmd
    case CMD_KEYLOAD:
      if cmd_wait > 0 then
        cmd_wait := cmd_wait - 1;
      elsif old_keyuse = 0 then
        slots[0].gen := slots[0].gen + 1;
        slots[0].hold := false;
        cmd := CMD_FINISHED;
        undefine cmd_wait;
      endif;
    case CMD_RELEASE_DRAIN:
      if cmd_wait > 0 then
        cmd_wait := cmd_wait - 1;
      elsif old_keyuse = 0 then
        slots[0].key_valid := false;
        cmd := CMD_RELEASE_LIVE;
        undefine cmd_wait;
      endif;
    case CMD_RELEASE_LIVE:
      if !live_q then
        assert forall o: seq_t do
          !(is_live_seq(o) & ops[o].slot = 0 & !isundefined(ops[o].merge_epoch) &
            ops[o].merge_epoch = slots[0].epoch)
        end "slot freed with an operation of the old binding in the table";
        slots[0].bound := false;
        slots[0].closing := false;
        cmd := CMD_IDLE;
      endif;
    endswitch;
    if c = 1 then
      cmds_done := cmds_done + 1;
      if SCENARIO = 1 then
        cmd := CMD_KEYLOAD;
        cmd_wait := DRAIN_WAIT;
        slots[0].hold := true;
      elsif cmds_done = 1 then
        cmd := CMD_RELEASE_DRAIN;
        cmd_wait := DRAIN_WAIT;
        slots[0].closing := true;
      else
        -- rebind to another domain with its key in one step
        slots[0].bound := true;
        slots[0].key_valid := true;
        slots[0].epoch := slots[0].epoch + 1;
        slots[0].gen := slots[0].gen + 1;
        cmd := CMD_FINISHED;
      endif;
    endif;

    -- live query of slot 0, registered
    live_q := exists f: entry_t do
      entries[f].valid & !entries[f].refuse_mark & ops[entries[f].seq].slot = 0
    end;

    -- forget finished operations
    for o: seq_t do
      if ops[o].state = OPS_DONE & !isundefined(ops[o].kind) then
        undefine ops[o].merge_epoch;
        undefine ops[o].merged_closing;
        undefine ops[o].kind;
        undefine ops[o].src;
        undefine ops[o].line;
        undefine ops[o].refused;
      endif;
      if ops[o].state = OPS_DONE & !isundefined(ops[o].key_held) then
        if !ops[o].key_held then
          undefine ops[o].gen;
          undefine ops[o].epoch;
          undefine ops[o].slot;
          undefine ops[o].key_held;
        endif;
      endif;
    endfor;

    clear_inputs();
    phase := PH_REQUEST;
  end;
end;

invariant "no entry both free and live"
  forall e: entry_t do !(free[e] & entries[e].valid) end;

invariant "allocation registers hold distinct entries that are neither free nor live"
  forall i: lane_t do
    alloc[i].valid -> (!free[alloc[i].entry] & !entries[alloc[i].entry].valid)
  end &
  ((alloc[0].valid & alloc[1].valid) -> alloc[0].entry != alloc[1].entry);

invariant "the two lanes of one cycle differ in source and line"
  merge_s1[1].valid -> (merge_s1[0].valid &
    ops[merge_s1[0].seq].src != ops[merge_s1[1].seq].src &
    ops[merge_s1[0].seq].line != ops[merge_s1[1].seq].line);

invariant "queue heads are valid entries of the queue"
  forall qu: queue_t do
    queues[qu].busy -> (entries[queues[qu].head].valid & entries[queues[qu].head].queue = qu &
      entries[queues[qu].tail].valid & entries[queues[qu].tail].queue = qu)
  end;

invariant "arbiter count matches the queued entries"
  forall qu: queue_t do
    arb_count[qu] + ((pick_q.valid & pick_q.queue = qu) ? 1 : 0) = queued_in(qu)
  end;

invariant "parked entries wait on a link"
  forall e: entry_t do
    (entries[e].valid & entries[e].state = ES_PARKED) -> (entries[e].hazard_wait | entries[e].id_wait)
  end;

invariant "key use count matches granted operations"
  forall sl: slot_t do slots[sl].keyuse = key_holders(sl) end;

liveness "every entry completes"
  quiescent();
