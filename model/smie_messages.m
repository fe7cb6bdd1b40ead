-- scenario 1: key load under traffic, both slots bound
-- scenario 2: release, rebind to another domain and key load of slot 0
-- scenario 3: correction job and key load of slot 0
-- scenario 4: correction job of domain 0, release, rebind to domain 1, correction job of domain 1
const
  SCENARIO: 1;

  -- rules of the design, each cleared on its own for a rule-removal run
  -- a list is picked again only while its count covers the picks in flight
  PICK_COUNT: true;
  -- a same-list ID successor waits for its predecessor's append
  SAME_LIST_ID_WAIT: true;

  -- earlier rules of the RTL, each set on its own for a rule-removal run
  -- a stale mark refuses every write-back of the slot instead of its own job's
  STALE_PER_SLOT: false;
  -- the release query also counts the search's own request register
  LIVE_SEARCH_REG: true;
  -- the search's register is kept apart from the maintenance register only where a slot is rebound
  SEARCH_REG: (SCENARIO = 4);

  NUM_PORTS: (SCENARIO = 4 ? 1 : 2);
  PORT0_REQS: (SCENARIO = 1 | SCENARIO = 2 ? 2 : 1);
  PORT1_REQS: 1;
  NUM_REQS: PORT0_REQS + (NUM_PORTS = 2 ? PORT1_REQS : 0);
  NUM_LINES: 2;
  NUM_SLOTS: 2;
  NUM_IDS: 1;
  NUM_DOMAINS: 2;
  NUM_CMDS: (SCENARIO = 2 | SCENARIO = 4 ? 3 : 1);
  NUM_JOBS: (SCENARIO = 4 ? 2 : (SCENARIO = 3 ? 1 : 0));
  ARRIVAL_SLOTS: (SCENARIO = 3 ? 1 : NUM_SLOTS);
  NUM_OPS: NUM_REQS + 2 * NUM_JOBS;
  MAX_PICKS: (SCENARIO = 1 ? 2 : 1);
  MAX_GEN: 3;
  MAX_EPOCH: 3;
  SRC_MAINT: NUM_PORTS;
  NUM_SRCS: NUM_PORTS + 1;
  NUM_CLASSES: 3;
  WBACK_LIST_BASE: NUM_SRCS * NUM_SLOTS * NUM_CLASSES;
  REFUSE_LIST_BASE: WBACK_LIST_BASE + NUM_SLOTS;
  NUM_LISTS: REFUSE_LIST_BASE + NUM_SRCS;

type
  port_t: 0..NUM_PORTS - 1;
  src_t: 0..NUM_PORTS;
  req_t: 0..2;
  op_t: 0..NUM_OPS - 1;
  seq_t: 0..NUM_OPS;
  rank_t: 0..NUM_OPS - 1;
  line_t: scalarset(NUM_LINES);
  slot_t: 0..NUM_SLOTS - 1;
  id_t: 0..NUM_IDS - 1;
  domain_t: 0..NUM_DOMAINS - 1;
  job_t: 0..(NUM_JOBS = 0 ? 0 : NUM_JOBS - 1);
  gen_t: 0..MAX_GEN;
  epoch_t: 0..MAX_EPOCH;
  count_t: 0..NUM_OPS;
  list_t: 0..NUM_LISTS - 1;
  pick_index_t: 0..MAX_PICKS - 1;
  picks_t: 0..MAX_PICKS;

  kind_t: enum { K_READ, K_WRITE, K_PWRITE, K_RAW, K_WBACK };

  -- parked: merged with a link, or ready and waiting for the wake stages
  -- queued: in its list, waiting for a pick
  -- read_out: read, partial write or raw read downstream
  -- tag_wait: full write, write-back or merged partial write before its tag
  -- write_out: tagged line on its way to memory
  -- done: entry freed, answer still pending; retired: entry freed and answered
  op_state_t: enum { OP_IDLE, OP_PARKED, OP_QUEUED, OP_READ_OUT, OP_TAG_WAIT, OP_WRITE_OUT,
                     OP_DONE, OP_RETIRED };

  dn_msg_t: enum { DN_NONE, DN_AR, DN_W };
  up_state_t: enum { UP_NONE, UP_PENDING, UP_SENT };
  resp_t: enum { RESP_OKAY, RESP_POISON, RESP_SLVERR };

  op_rec: record
    state: op_state_t;
    kind: kind_t;
    src: src_t;
    line: line_t;
    slot: slot_t;
    id: id_t;
    seq: seq_t;
    job: job_t;
    hazard: op_t;
    id_pred: op_t;
    id_at_append: boolean;
    list: list_t;
    rank: rank_t;
    refuse_mark: boolean;
    merge_epoch: epoch_t;
    merged_closing: boolean;
    refused: boolean;
    gen: gen_t;
    epoch: epoch_t;
    dn: dn_msg_t;
    up: up_state_t;
    resp: resp_t;
    data: seq_t;
    key_held: boolean;
  end;

  pick_rec: record
    valid: boolean;
    list: list_t;
    refuse: boolean;
  end;

  slot_rec: record
    bound: boolean;
    domain: domain_t;
    epoch: epoch_t;
    key_valid: boolean;
    gen: gen_t;
    closing: boolean;
    hold: boolean;
    keyuse: count_t;
  end;

  -- a line holds the merge number of its writer and the key its tag was made under
  line_rec: record
    data: seq_t;
    tag_slot: slot_t;
    tag_gen: gen_t;
  end;

  cmd_state_t: enum { CMD_IDLE, CMD_KEYLOAD_DRAIN, CMD_RELEASE_DRAIN, CMD_RELEASE_LIVE };

  job_state_t: enum { JOB_NONE, JOB_RAW_REQ, JOB_RAW_WAIT, JOB_SEARCH, JOB_WB_REQ, JOB_WB_WAIT,
                      JOB_DONE };
  job_result_t: enum { RES_NONE, RES_FIXED, RES_STALE };

  -- one correction job per domain, with its operations in flight and its stale watch
  job_rec: record
    state: job_state_t;
    slot: slot_t;
    line: line_t;
    epoch: epoch_t;
    granted: boolean;
    raw_fly: boolean;
    wb_fly: boolean;
    watch: boolean;
    stale: boolean;
    data: seq_t;
    result: job_result_t;
  end;

  -- request register of the search, and the maintenance register that feeds the merge
  maint_rec: record
    valid: boolean;
    kind: kind_t;
    job: job_t;
  end;

var
  ops: array [op_t] of op_rec;
  picks: array [pick_index_t] of pick_rec;
  issued: array [port_t] of req_t;
  merge_count: seq_t;
  slots: array [slot_t] of slot_rec;
  mem: array [line_t] of line_rec;

  cmd: cmd_state_t;
  cmd_slot: slot_t;
  cmds_left: 0..NUM_CMDS;

  jobs: array [job_t] of job_rec;
  search_reg: maint_rec;
  maint_reg: maint_rec;

function op_raw(j: job_t): op_t;
begin
  return NUM_REQS + 2 * j;
end;

function op_wback(j: job_t): op_t;
begin
  return NUM_REQS + 2 * j + 1;
end;

function is_live(o: op_t): boolean;
begin
  return ops[o].state != OP_IDLE & ops[o].state != OP_DONE & ops[o].state != OP_RETIRED;
end;

function is_finished(o: op_t): boolean;
begin
  return ops[o].state = OP_DONE | ops[o].state = OP_RETIRED;
end;

function is_ungranted(o: op_t): boolean;
begin
  return ops[o].state = OP_PARKED | ops[o].state = OP_QUEUED;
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

function list_of(s: src_t; sl: slot_t; k: kind_t; marked: boolean): list_t;
begin
  if marked then
    return REFUSE_LIST_BASE + s;
  elsif k = K_WBACK then
    return WBACK_LIST_BASE + sl;
  else
    return (class_of(k) * NUM_SRCS + s) * NUM_SLOTS + sl;
  endif;
end;

function slot_of_list(l: list_t): slot_t;
begin
  if l >= REFUSE_LIST_BASE then
    return 0;
  elsif l >= WBACK_LIST_BASE then
    return l - WBACK_LIST_BASE;
  else
    return l % NUM_SLOTS;
  endif;
end;

function usable(s: slot_t): boolean;
begin
  return slots[s].bound & slots[s].key_valid & !slots[s].closing;
end;

function queued_in(l: list_t): count_t;
var n: count_t;
begin
  n := 0;
  for o: op_t do
    if ops[o].state = OP_QUEUED then
      if ops[o].list = l then
        n := n + 1;
      endif;
    endif;
  endfor;
  return n;
end;

function picks_of(l: list_t): picks_t;
var n: picks_t;
begin
  n := 0;
  for i: pick_index_t do
    if picks[i].valid then
      if picks[i].list = l then
        n := n + 1;
      endif;
    endif;
  endfor;
  return n;
end;

function picks_in_flight(): picks_t;
var n: picks_t;
begin
  n := 0;
  for i: pick_index_t do
    if picks[i].valid then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function normal_picks_of_slot(s: slot_t): picks_t;
var n: picks_t;
begin
  n := 0;
  for i: pick_index_t do
    if picks[i].valid then
      if !picks[i].refuse & picks[i].list < REFUSE_LIST_BASE & slot_of_list(picks[i].list) = s then
        n := n + 1;
      endif;
    endif;
  endfor;
  return n;
end;

-- the queued entry of a list at a given place, or none
function entry_at(l: list_t; r: count_t): seq_t;
begin
  for o: op_t do
    if ops[o].state = OP_QUEUED then
      if ops[o].list = l & ops[o].rank = r then
        return o + 1;
      endif;
    endif;
  endfor;
  return 0;
end;

-- the write-back that a pick of a write-back list will pop is refused when stale
function wback_stale(l: list_t): boolean;
var target: seq_t;
begin
  if l < WBACK_LIST_BASE | l >= REFUSE_LIST_BASE then
    return false;
  endif;
  if STALE_PER_SLOT then
    return exists j: job_t do
      NUM_JOBS > 0 & jobs[j].wb_fly & jobs[j].stale & jobs[j].slot = slot_of_list(l)
    end;
  endif;
  target := entry_at(l, picks_of(l));
  if target = 0 then
    return false;
  endif;
  return jobs[ops[target - 1].job].stale;
end;

function older_same_line_done(o: op_t): boolean;
begin
  return forall p: op_t do
    !(is_live(p) & p != o & ops[p].line = ops[o].line & ops[p].seq < ops[o].seq)
  end;
end;

function older_same_id_granted(o: op_t): boolean;
begin
  return ops[o].src = SRC_MAINT |
    forall p: op_t do
      !(p != o & is_ungranted(p) & ops[p].src = ops[o].src &
        channel_of(ops[p].kind) = channel_of(ops[o].kind) & ops[p].id = ops[o].id &
        ops[p].seq < ops[o].seq)
    end;
end;

function older_same_id_answered(o: op_t): boolean;
begin
  return forall p: op_t do
    !(p != o & ops[p].state != OP_IDLE & ops[p].state != OP_RETIRED & ops[p].src = ops[o].src &
      ops[p].src != SRC_MAINT &
      channel_of(ops[p].kind) = channel_of(ops[o].kind) & ops[p].id = ops[o].id &
      ops[p].seq < ops[o].seq & ops[p].up != UP_SENT)
  end;
end;

function key_holders(s: slot_t): count_t;
var n: count_t;
begin
  n := normal_picks_of_slot(s);
  for o: op_t do
    if (is_live(o) | ops[o].state = OP_DONE) then
      if ops[o].key_held & ops[o].slot = s then
        n := n + 1;
      endif;
    endif;
  endfor;
  return n;
end;

-- release query: unmarked entries of the slot and the maintenance register
function slot_live(s: slot_t): boolean;
begin
  return (exists o: op_t do is_live(o) & ops[o].slot = s & !ops[o].refuse_mark end) |
    (maint_reg.valid & jobs[maint_reg.job].slot = s) |
    (LIVE_SEARCH_REG & search_reg.valid & jobs[search_reg.job].slot = s);
end;

function job_active(j: job_t): boolean;
begin
  return jobs[j].state != JOB_NONE & jobs[j].state != JOB_DONE;
end;

function quiescent(): boolean;
begin
  return cmd = CMD_IDLE & !search_reg.valid & !maint_reg.valid & picks_in_flight() = 0 &
    (forall j: job_t do NUM_JOBS = 0 | (!job_active(j) & !jobs[j].raw_fly & !jobs[j].wb_fly) end) &
    forall o: op_t do ops[o].state = OP_IDLE | ops[o].state = OP_RETIRED end;
end;

procedure check_key_use(o: op_t);
begin
  assert slots[ops[o].slot].bound & slots[ops[o].slot].key_valid "key use of a slot without a key";
  assert slots[ops[o].slot].gen = ops[o].gen "key use under another generation";
  assert slots[ops[o].slot].epoch = ops[o].epoch "key use under another binding";
end;

procedure key_done(o: op_t);
begin
  assert ops[o].key_held "key use count released twice";
  assert slots[ops[o].slot].keyuse > 0 "key use count underflow";
  slots[ops[o].slot].keyuse := slots[ops[o].slot].keyuse - 1;
  ops[o].key_held := false;
end;

procedure check_read_data(o: op_t);
begin
  assert older_same_line_done(o) "line read before an older same-line operation completed";
  assert mem[ops[o].line].data < ops[o].seq "read sees a younger write";
end;

-- the watch runs from the raw read's grant while the job lives or its write-back is in flight
procedure update_watch(j: job_t);
begin
  if !((job_active(j) & jobs[j].granted) | jobs[j].wb_fly) then
    jobs[j].watch := false;
    jobs[j].stale := false;
  endif;
end;

procedure end_job(j: job_t; r: job_result_t);
begin
  jobs[j].state := JOB_DONE;
  jobs[j].result := r;
  undefine jobs[j].data;
  update_watch(j);
end;

-- a stale event ends the job at once unless its write-back has been issued
procedure make_stale(j: job_t);
begin
  if jobs[j].watch then
    jobs[j].stale := true;
    switch jobs[j].state
    case JOB_RAW_WAIT, JOB_SEARCH, JOB_WB_REQ:
      end_job(j, RES_STALE);
    endswitch;
  endif;
end;

procedure line_written(l: line_t);
begin
  for j: job_t do
    if NUM_JOBS > 0 then
      if jobs[j].watch then
        if jobs[j].line = l then
          make_stale(j);
        endif;
      endif;
    endif;
  endfor;
end;

procedure slot_changed(s: slot_t);
begin
  for j: job_t do
    if NUM_JOBS > 0 then
      if jobs[j].watch then
        if jobs[j].slot = s then
          make_stale(j);
        endif;
      endif;
    endif;
  endfor;
end;

-- a job request enters the search's register where it has one, else the maintenance register
procedure load_request(k: kind_t; j: job_t);
begin
  if SEARCH_REG then
    search_reg.valid := true;
    search_reg.kind := k;
    search_reg.job := j;
  else
    maint_reg.valid := true;
    maint_reg.kind := k;
    maint_reg.job := j;
  endif;
end;

procedure retire(o: op_t);
begin
  undefine ops[o];
  ops[o].state := OP_RETIRED;
end;

-- completion frees the entry and clears the hazard wait of its successor
procedure complete(o: op_t);
begin
  assert is_live(o) "completion of an operation that is not live";
  assert older_same_line_done(o) "same-line operations complete out of arrival order";
  for p: op_t do
    if ops[p].state = OP_PARKED then
      if !isundefined(ops[p].hazard) then
        if ops[p].hazard = o then
          undefine ops[p].hazard;
        endif;
      endif;
    endif;
  endfor;
  if ops[o].src = SRC_MAINT | ops[o].up = UP_SENT then
    retire(o);
  else
    ops[o].state := OP_DONE;
    undefine ops[o].line;
    undefine ops[o].job;
    undefine ops[o].list;
    undefine ops[o].refuse_mark;
    undefine ops[o].merge_epoch;
    undefine ops[o].merged_closing;
    undefine ops[o].gen;
    undefine ops[o].epoch;
    undefine ops[o].dn;
  endif;
end;

-- append at the tail of the entry's list, and release same-list ID successors
procedure append(o: op_t);
begin
  assert isundefined(ops[o].hazard) & isundefined(ops[o].id_pred) "append of an entry with a link";
  ops[o].rank := queued_in(ops[o].list);
  ops[o].state := OP_QUEUED;
  for p: op_t do
    if ops[p].state = OP_PARKED then
      if !isundefined(ops[p].id_pred) then
        if ops[p].id_pred = o & ops[p].id_at_append then
          undefine ops[p].id_pred;
          undefine ops[p].id_at_append;
        endif;
      endif;
    endif;
  endfor;
end;

procedure merge(o: op_t; s: src_t; k: kind_t; l: line_t; sl: slot_t; i: id_t);
var young: seq_t;
begin
  merge_count := merge_count + 1;
  ops[o].kind := k;
  ops[o].src := s;
  ops[o].line := l;
  ops[o].slot := sl;
  ops[o].id := i;
  ops[o].seq := merge_count;
  ops[o].up := UP_NONE;
  ops[o].refused := false;
  ops[o].key_held := false;
  ops[o].refuse_mark := slots[sl].closing;
  ops[o].merged_closing := slots[sl].closing;
  ops[o].list := list_of(s, sl, k, slots[sl].closing);
  if slots[sl].bound & !slots[sl].closing then
    ops[o].merge_epoch := slots[sl].epoch;
  else
    ops[o].merge_epoch := 0;
  endif;

  -- hazard link to the youngest live same-line entry
  young := 0;
  undefine ops[o].hazard;
  for p: op_t do
    if p != o & is_live(p) then
      if ops[p].line = l & ops[p].seq > young then
        young := ops[p].seq;
        ops[o].hazard := p;
      endif;
    endif;
  endfor;

  -- ID link to the youngest ungranted entry of the same source, channel and ID
  young := 0;
  undefine ops[o].id_pred;
  undefine ops[o].id_at_append;
  if s != SRC_MAINT then
    for p: op_t do
      if p != o & is_ungranted(p) then
        if ops[p].src = s & channel_of(ops[p].kind) = channel_of(k) & ops[p].id = i &
           ops[p].seq > young then
          young := ops[p].seq;
          ops[o].id_pred := p;
        endif;
      endif;
    endfor;
  endif;
  if !isundefined(ops[o].id_pred) then
    if ops[ops[o].id_pred].list = ops[o].list then
      -- a queued same-list predecessor is ahead in list order already
      if ops[ops[o].id_pred].state = OP_QUEUED | !SAME_LIST_ID_WAIT then
        undefine ops[o].id_pred;
      else
        ops[o].id_at_append := true;
      endif;
    else
      ops[o].id_at_append := false;
    endif;
  endif;

  ops[o].state := OP_PARKED;
  if isundefined(ops[o].hazard) & isundefined(ops[o].id_pred) then
    append(o);
  endif;
end;

startstate
begin
  for o: op_t do
    undefine ops[o];
    ops[o].state := OP_IDLE;
  endfor;
  for i: pick_index_t do
    undefine picks[i];
    picks[i].valid := false;
  endfor;
  for p: port_t do
    issued[p] := 0;
  endfor;
  merge_count := 0;

  -- slot 0 bound to domain 0 with a key, slot 1 bound to domain 1 in scenarios 1 and 4
  for s: slot_t do
    slots[s].bound := false;
    undefine slots[s].domain;
    slots[s].epoch := 0;
    slots[s].key_valid := false;
    slots[s].gen := 0;
    slots[s].closing := false;
    slots[s].hold := false;
    slots[s].keyuse := 0;
  endfor;
  slots[0].bound := true;
  slots[0].domain := 0;
  slots[0].epoch := 1;
  slots[0].key_valid := true;
  slots[0].gen := 1;
  if SCENARIO = 1 | SCENARIO = 4 then
    slots[1].bound := true;
    slots[1].domain := 1;
    slots[1].epoch := 1;
    slots[1].key_valid := true;
    slots[1].gen := 1;
  endif;

  -- memory initialized under slot 0, generation 1
  for l: line_t do
    mem[l].data := 0;
    mem[l].tag_slot := 0;
    mem[l].tag_gen := 1;
  endfor;

  cmd := CMD_IDLE;
  undefine cmd_slot;
  cmds_left := NUM_CMDS;

  for j: job_t do
    jobs[j].state := JOB_NONE;
    undefine jobs[j].slot;
    undefine jobs[j].line;
    undefine jobs[j].epoch;
    jobs[j].granted := false;
    jobs[j].raw_fly := false;
    jobs[j].wb_fly := false;
    jobs[j].watch := false;
    jobs[j].stale := false;
    undefine jobs[j].data;
    undefine jobs[j].result;
  endfor;
  undefine search_reg;
  search_reg.valid := false;
  undefine maint_reg;
  maint_reg.valid := false;
end;

-- arrival at a port, merged at once
ruleset p: port_t; k: kind_t; l: line_t; sl: slot_t; i: id_t do
  rule "arrive"
    issued[p] < (p = 0 ? PORT0_REQS : PORT1_REQS) & (k = K_READ | k = K_WRITE | k = K_PWRITE) &
    sl < ARRIVAL_SLOTS & (SCENARIO != 2 | k != K_PWRITE)
  ==>
  begin
    merge(p * PORT0_REQS + issued[p], p, k, l, sl, i);
    issued[p] := issued[p] + 1;
  end;
end;

-- wake: a parked entry whose links have cleared is appended, in any order
ruleset o: op_t do
  rule "wake"
    ops[o].state = OP_PARKED & isundefined(ops[o].hazard) & isundefined(ops[o].id_pred)
  ==>
  begin
    append(o);
  end;
end;

-- arbiter pick of a list with a count above zero, as a refusal or a normal pick
ruleset l: list_t; r: boolean do
  rule "pick"
    picks_in_flight() < MAX_PICKS &
    (PICK_COUNT -> queued_in(l) > picks_of(l)) & (!PICK_COUNT -> queued_in(l) > 0) &
    (r -> (l >= REFUSE_LIST_BASE | !usable(slot_of_list(l)) | wback_stale(l))) &
    (!r -> (l < REFUSE_LIST_BASE & usable(slot_of_list(l)) & !slots[slot_of_list(l)].hold &
            !wback_stale(l)))
  ==>
  var n: picks_t;
  begin
    if r & l >= WBACK_LIST_BASE & l < REFUSE_LIST_BASE & usable(slot_of_list(l)) then
      assert jobs[ops[entry_at(l, picks_of(l)) - 1].job].stale
        "write-back refused for the stale mark of another job";
    endif;
    n := picks_in_flight();
    picks[n].valid := true;
    picks[n].list := l;
    picks[n].refuse := r;
    if !r then
      slots[slot_of_list(l)].keyuse := slots[slot_of_list(l)].keyuse + 1;
    endif;
  end;
end;

-- grant stages: the oldest pick pops the head of its list and leaves as a grant or a refusal
rule "grant"
  picks[0].valid
==>
var
  o: op_t;
  head: seq_t;
  lst: list_t;
  refuse: boolean;
begin
  lst := picks[0].list;
  refuse := picks[0].refuse;
  for i: pick_index_t do
    if i < MAX_PICKS - 1 then
      picks[i] := picks[i + 1];
    endif;
  endfor;
  undefine picks[MAX_PICKS - 1];
  picks[MAX_PICKS - 1].valid := false;

  head := entry_at(lst, 0);
  if head = 0 then
    error "pick of an empty list";
  endif;
  o := head - 1;
  for p: op_t do
    if ops[p].state = OP_QUEUED then
      if ops[p].list = lst then
        if ops[p].rank > 0 then
          ops[p].rank := ops[p].rank - 1;
        endif;
      endif;
    endif;
  endfor;
  undefine ops[o].rank;

  assert older_same_line_done(o) "grant before an older same-line operation completed";
  assert older_same_id_granted(o) "grant ahead of an older same-ID operation";

  -- ID successors in other lists wait for the pick
  for p: op_t do
    if ops[p].state = OP_PARKED then
      if !isundefined(ops[p].id_pred) then
        if ops[p].id_pred = o then
          assert !ops[p].id_at_append "same-list ID successor still parked at the pick";
          undefine ops[p].id_pred;
          undefine ops[p].id_at_append;
        endif;
      endif;
    endif;
  endfor;

  if refuse then
    ops[o].refused := true;
    switch ops[o].kind
    case K_READ:
      ops[o].resp := RESP_SLVERR;
      ops[o].data := 0;
      ops[o].up := UP_PENDING;
    case K_WRITE, K_PWRITE:
      ops[o].resp := RESP_SLVERR;
      ops[o].up := UP_PENDING;
    case K_RAW:
      jobs[ops[o].job].raw_fly := false;
      if jobs[ops[o].job].state = JOB_RAW_WAIT then
        end_job(ops[o].job, RES_STALE);
      endif;
    case K_WBACK:
      jobs[ops[o].job].wb_fly := false;
      if jobs[ops[o].job].state = JOB_WB_WAIT then
        end_job(ops[o].job, RES_STALE);
      else
        update_watch(ops[o].job);
      endif;
    endswitch;
    complete(o);
  else
    assert slot_of_list(lst) = ops[o].slot "pick of a list of another slot";
    ops[o].gen := slots[ops[o].slot].gen;
    ops[o].epoch := slots[ops[o].slot].epoch;
    assert ops[o].merge_epoch = 0 | ops[o].merge_epoch = slots[ops[o].slot].epoch
      "operation granted under a later binding of its slot";
    assert !ops[o].merged_closing "operation merged during a release granted with a key";
    ops[o].key_held := true;
    check_key_use(o);
    if ops[o].src = SRC_MAINT then
      assert jobs[ops[o].job].epoch = slots[ops[o].slot].epoch
        "job operation granted under another binding than its job's";
    endif;

    -- stale events: full writes and other jobs' write-backs count at their grant
    if ops[o].kind = K_WRITE | ops[o].kind = K_WBACK then
      line_written(ops[o].line);
    endif;

    switch ops[o].kind
    case K_READ, K_PWRITE, K_RAW:
      ops[o].state := OP_READ_OUT;
      ops[o].dn := DN_AR;
    case K_WRITE, K_WBACK:
      ops[o].state := OP_TAG_WAIT;
      ops[o].dn := DN_NONE;
    endswitch;

    -- the raw read starts the watch, and a hold or closing already high makes it stale
    if ops[o].kind = K_RAW then
      if jobs[ops[o].job].state = JOB_RAW_WAIT then
        jobs[ops[o].job].granted := true;
        jobs[ops[o].job].watch := true;
        if slots[ops[o].slot].hold | slots[ops[o].slot].closing then
          make_stale(ops[o].job);
        endif;
      endif;
    endif;
    if ops[o].kind = K_WBACK then
      jobs[ops[o].job].wb_fly := false;
      if jobs[ops[o].job].state = JOB_WB_WAIT then
        end_job(ops[o].job, RES_FIXED);
      else
        update_watch(ops[o].job);
      endif;
    endif;
  endif;
end;

-- a line enters the MAC to be tagged, the last key use of a write
ruleset o: op_t do
  rule "mac tag"
    ops[o].state = OP_TAG_WAIT
  ==>
  begin
    check_key_use(o);
    key_done(o);
    ops[o].state := OP_WRITE_OUT;
    ops[o].dn := DN_W;
    if ops[o].kind != K_WBACK then
      ops[o].resp := RESP_OKAY;
      ops[o].up := UP_PENDING;
    endif;
  end;
end;

-- downstream answers any outstanding request, in any order
ruleset o: op_t do
  rule "downstream r"
    !isundefined(ops[o].dn) & ops[o].dn = DN_AR
  ==>
  var ok: boolean;
  begin
    ops[o].dn := DN_NONE;
    if ops[o].state != OP_READ_OUT then
      error "downstream R for an operation that expects none";
    endif;
    check_read_data(o);
    check_key_use(o);
    ok := mem[ops[o].line].tag_slot = ops[o].slot & mem[ops[o].line].tag_gen = ops[o].gen;

    switch ops[o].kind
    case K_READ:
      ops[o].data := mem[ops[o].line].data;
      if ok then
        ops[o].resp := RESP_OKAY;
      else
        ops[o].resp := RESP_POISON;
      endif;
      ops[o].up := UP_PENDING;
      complete(o);
    case K_PWRITE:
      if ok then
        line_written(ops[o].line);
        ops[o].state := OP_TAG_WAIT;
      else
        key_done(o);
        ops[o].resp := RESP_SLVERR;
        ops[o].up := UP_PENDING;
        complete(o);
      endif;
    case K_RAW:
      key_done(o);
      jobs[ops[o].job].raw_fly := false;
      if jobs[ops[o].job].state = JOB_RAW_WAIT then
        jobs[ops[o].job].state := JOB_SEARCH;
        jobs[ops[o].job].data := mem[ops[o].line].data;
      endif;
      complete(o);
    else
      error "downstream R for a kind that issues no read";
    endswitch;
  end;
end;

ruleset o: op_t do
  rule "downstream b"
    !isundefined(ops[o].dn) & ops[o].dn = DN_W
  ==>
  begin
    if ops[o].state != OP_WRITE_OUT then
      error "downstream B for an operation that expects none";
    endif;
    assert older_same_line_done(o) "line written before an older same-line operation completed";
    if ops[o].kind = K_WBACK then
      assert mem[ops[o].line].data = ops[o].data "write-back overwrites a newer write";
    endif;
    mem[ops[o].line].data := ops[o].seq;
    mem[ops[o].line].tag_slot := ops[o].slot;
    mem[ops[o].line].tag_gen := ops[o].gen;
    complete(o);
  end;
end;

-- upstream answer in per-ID order, taken by the master
ruleset o: op_t do
  rule "upstream answer"
    !isundefined(ops[o].up) & ops[o].up = UP_PENDING & older_same_id_answered(o)
  ==>
  begin
    if ops[o].kind = K_READ & !ops[o].refused then
      -- a read's last key use is its upstream R handshake
      key_done(o);
    endif;
    ops[o].up := UP_SENT;
    undefine ops[o].resp;
    undefine ops[o].data;
    if ops[o].state = OP_DONE then
      retire(o);
    endif;
  end;
end;

-- key load: hold, drain, new generation
ruleset s: slot_t do
  rule "key load"
    cmd = CMD_IDLE & cmds_left > 0 & slots[s].bound & !slots[s].closing &
    (SCENARIO = 1 | (s = 0 & (SCENARIO = 3 | cmds_left = 1))) &
    slots[s].gen < MAX_GEN
  ==>
  begin
    cmds_left := cmds_left - 1;
    cmd := CMD_KEYLOAD_DRAIN;
    cmd_slot := s;
    slots[s].hold := true;
    slot_changed(s);
  end;
end;

rule "key load done"
  cmd = CMD_KEYLOAD_DRAIN & slots[cmd_slot].keyuse = 0
==>
begin
  slots[cmd_slot].gen := slots[cmd_slot].gen + 1;
  slots[cmd_slot].key_valid := true;
  slots[cmd_slot].hold := false;
  cmd := CMD_IDLE;
  undefine cmd_slot;
end;

-- release: close, drain, zeroize, wait for the table, free
ruleset s: slot_t do
  rule "release"
    cmd = CMD_IDLE & cmds_left > 0 & slots[s].bound & !slots[s].closing &
    s = 0 & (SCENARIO = 2 | SCENARIO = 4) & cmds_left = 3
  ==>
  begin
    cmds_left := cmds_left - 1;
    cmd := CMD_RELEASE_DRAIN;
    cmd_slot := s;
    slots[s].closing := true;
    slot_changed(s);
    -- jobs of the slot that have not issued their write-back end at once
    for j: job_t do
      if NUM_JOBS > 0 then
        if job_active(j) then
          if jobs[j].slot = s then
            switch jobs[j].state
            case JOB_RAW_REQ, JOB_RAW_WAIT, JOB_SEARCH, JOB_WB_REQ:
              end_job(j, RES_STALE);
            endswitch;
          endif;
        endif;
      endif;
    endfor;
  end;
end;

rule "release zeroize"
  cmd = CMD_RELEASE_DRAIN & slots[cmd_slot].keyuse = 0
==>
begin
  slots[cmd_slot].key_valid := false;
  cmd := CMD_RELEASE_LIVE;
end;

rule "release free"
  cmd = CMD_RELEASE_LIVE & !slot_live(cmd_slot)
==>
begin
  assert forall o: op_t do
    !(is_live(o) & ops[o].slot = cmd_slot & ops[o].merge_epoch = slots[cmd_slot].epoch)
  end "slot freed with an operation of the old binding in the table";
  slots[cmd_slot].bound := false;
  slots[cmd_slot].closing := false;
  undefine slots[cmd_slot].domain;
  cmd := CMD_IDLE;
  undefine cmd_slot;
end;

ruleset s: slot_t do
  rule "bind"
    cmd = CMD_IDLE & cmds_left > 0 & !slots[s].bound & !slots[s].closing &
    slots[s].epoch < MAX_EPOCH & s = 0 & (SCENARIO = 2 | SCENARIO = 4) & cmds_left = 2
  ==>
  begin
    cmds_left := cmds_left - 1;
    slots[s].bound := true;
    slots[s].domain := slots[s].epoch % NUM_DOMAINS;
    slots[s].epoch := slots[s].epoch + 1;
    slots[s].key_valid := false;
  end;
end;

-- correction job of domain j on slot 0, accepted while the slot is the domain's and usable
ruleset j: job_t; l: line_t do
  rule "correct"
    NUM_JOBS > 0 & jobs[j].state = JOB_NONE & usable(0) & slots[0].domain = j & cmd = CMD_IDLE
  ==>
  begin
    jobs[j].state := JOB_RAW_REQ;
    jobs[j].slot := 0;
    jobs[j].line := l;
    jobs[j].epoch := slots[0].epoch;
    jobs[j].granted := false;
    jobs[j].watch := false;
    jobs[j].stale := false;
  end;
end;

-- the search loads one request at a time into its register
ruleset j: job_t do
  rule "issue raw read"
    NUM_JOBS > 0 & jobs[j].state = JOB_RAW_REQ & !search_reg.valid & (SEARCH_REG | !maint_reg.valid) &
    !slots[jobs[j].slot].closing & !jobs[j].raw_fly & !jobs[j].wb_fly
  ==>
  begin
    load_request(K_RAW, j);
    jobs[j].raw_fly := true;
    jobs[j].state := JOB_RAW_WAIT;
  end;

  rule "search fixed"
    NUM_JOBS > 0 & jobs[j].state = JOB_SEARCH
  ==>
  begin
    jobs[j].state := JOB_WB_REQ;
  end;

  rule "search none"
    NUM_JOBS > 0 & jobs[j].state = JOB_SEARCH
  ==>
  begin
    end_job(j, RES_NONE);
  end;

  rule "issue write-back"
    NUM_JOBS > 0 & jobs[j].state = JOB_WB_REQ & !search_reg.valid & (SEARCH_REG | !maint_reg.valid) &
    !slots[jobs[j].slot].closing & !jobs[j].stale
  ==>
  begin
    load_request(K_WBACK, j);
    jobs[j].wb_fly := true;
    jobs[j].state := JOB_WB_WAIT;
  end;
end;

rule "maintenance register"
  search_reg.valid & !maint_reg.valid
==>
begin
  maint_reg := search_reg;
  undefine search_reg;
  search_reg.valid := false;
end;

rule "maintenance merge"
  maint_reg.valid
==>
var
  j: job_t;
  o: op_t;
begin
  j := maint_reg.job;
  if maint_reg.kind = K_RAW then
    o := op_raw(j);
  else
    o := op_wback(j);
  endif;
  assert ops[o].state = OP_IDLE | ops[o].state = OP_RETIRED "job operation merged twice";
  ops[o].job := j;
  merge(o, SRC_MAINT, maint_reg.kind, jobs[j].line, jobs[j].slot, 0);
  if maint_reg.kind = K_WBACK then
    ops[o].data := jobs[j].data;
  endif;
  undefine maint_reg;
  maint_reg.valid := false;
end;

rule "quiescent"
  quiescent()
==>
begin
end;

invariant "key use count matches granted operations and normal picks"
  forall s: slot_t do
    slots[s].keyuse = key_holders(s)
  end;

invariant "list places are distinct and dense"
  forall o: op_t do
    ops[o].state = OP_QUEUED -> (ops[o].rank < queued_in(ops[o].list) &
      forall p: op_t do
        (p != o & ops[p].state = OP_QUEUED & ops[p].list = ops[o].list) -> ops[p].rank != ops[o].rank
      end)
  end;

invariant "hazard link points to an older live entry"
  forall o: op_t do
    (ops[o].state = OP_PARKED & !isundefined(ops[o].hazard)) ->
      (is_live(ops[o].hazard) & ops[ops[o].hazard].seq < ops[o].seq)
  end;

invariant "a stale mark only while the watch runs"
  forall j: job_t do
    NUM_JOBS = 0 | (jobs[j].stale -> jobs[j].watch)
  end;

liveness "every request is answered"
  quiescent();
