-- scenario 1: key load under traffic, both slots bound
-- scenario 2: release, rebind to another domain and key load of slot 0
-- scenario 3: correction job, one bit flip, key load or release of slot 0
const
  SCENARIO: 1;
  NUM_PORTS: 2;
  PORT0_REQS: (SCENARIO = 3 ? 1 : 2);
  PORT1_REQS: 1;
  NUM_LINES: 2;
  NUM_SLOTS: 2;
  NUM_IDS: 1;
  NUM_DOMAINS: 2;
  NUM_CMDS: (SCENARIO = 2 ? 3 : 1);
  NUM_FLIPS: (SCENARIO = 3 ? 1 : 0);
  NUM_JOBS: (SCENARIO = 3 ? 1 : 0);
  ARRIVAL_SLOTS: (SCENARIO = 3 ? 1 : NUM_SLOTS);
  MAX_GEN: 3;
  MAX_EPOCH: 3;
  NUM_OPS: PORT0_REQS + PORT1_REQS + 2;
  OP_RAW: PORT0_REQS + PORT1_REQS;
  OP_WBACK: PORT0_REQS + PORT1_REQS + 1;
  SRC_MAINT: NUM_PORTS;

type
  port_t: 0..NUM_PORTS - 1;
  src_t: 0..NUM_PORTS;
  req_t: 0..2;
  op_t: 0..NUM_OPS - 1;
  seq_t: 0..NUM_OPS;
  line_t: scalarset(NUM_LINES);
  slot_t: 0..NUM_SLOTS - 1;
  id_t: 0..NUM_IDS - 1;
  domain_t: 0..NUM_DOMAINS - 1;
  gen_t: 0..MAX_GEN;
  epoch_t: 0..MAX_EPOCH;
  count_t: 0..NUM_OPS;

  kind_t: enum { K_READ, K_WRITE, K_PWRITE, K_RAW, K_WBACK };

  -- queued: merged, waiting for its grant
  -- read_out: read, partial write or raw read downstream
  -- tag_wait: full write, write-back or merged partial write before its tag
  -- write_out: tagged line on its way to memory
  -- done: entry freed, answer still pending; retired: entry freed and answered
  op_state_t: enum { OP_IDLE, OP_QUEUED, OP_READ_OUT, OP_TAG_WAIT, OP_WRITE_OUT, OP_DONE, OP_RETIRED };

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
    hazard: op_t;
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
    flipped: boolean;
  end;

  cmd_state_t: enum { CMD_IDLE, CMD_KEYLOAD_DRAIN, CMD_RELEASE_DRAIN, CMD_RELEASE_LIVE };
  job_state_t: enum { JOB_NONE, JOB_RAW, JOB_SEARCH, JOB_WBACK, JOB_DONE };
  job_result_t: enum { RES_NONE, RES_FIXED, RES_STALE };

var
  ops: array [op_t] of op_rec;
  issued: array [port_t] of req_t;
  merge_count: seq_t;
  slots: array [slot_t] of slot_rec;
  mem: array [line_t] of line_rec;
  flips_left: 0..NUM_FLIPS;

  cmd: cmd_state_t;
  cmd_slot: slot_t;
  cmds_left: 0..NUM_CMDS;

  job: job_state_t;
  job_line: line_t;
  job_slot: slot_t;
  job_watch: boolean;
  job_stale: boolean;
  job_data: seq_t;
  job_result: job_result_t;

function is_live(o: op_t): boolean;
begin
  return ops[o].state != OP_IDLE & ops[o].state != OP_DONE & ops[o].state != OP_RETIRED;
end;

function is_finished(o: op_t): boolean;
begin
  return ops[o].state = OP_DONE | ops[o].state = OP_RETIRED;
end;

function is_write_kind(k: kind_t): boolean;
begin
  return k = K_WRITE | k = K_PWRITE | k = K_WBACK;
end;

function channel_of(k: kind_t): boolean;
begin
  return k = K_READ;
end;

function usable(s: slot_t): boolean;
begin
  return slots[s].bound & slots[s].key_valid & !slots[s].closing;
end;

function is_head(o: op_t): boolean;
begin
  return forall p: op_t do
    !(p != o & ops[p].state = OP_QUEUED & ops[p].src = ops[o].src &
      ops[p].slot = ops[o].slot & ops[p].seq < ops[o].seq)
  end;
end;

-- same source, channel and ID, merged earlier and not yet granted
function id_blocked(o: op_t): boolean;
begin
  return ops[o].src != SRC_MAINT &
    exists p: op_t do
      p != o & ops[p].state = OP_QUEUED & ops[p].src = ops[o].src &
      channel_of(ops[p].kind) = channel_of(ops[o].kind) &
      ops[p].id = ops[o].id & ops[p].seq < ops[o].seq
    end;
end;

function hazard_done(o: op_t): boolean;
begin
  return isundefined(ops[o].hazard) | is_finished(ops[o].hazard);
end;

function head_ready(o: op_t): boolean;
begin
  return ops[o].state = OP_QUEUED & is_head(o) & hazard_done(o) & !id_blocked(o);
end;

function should_refuse(o: op_t): boolean;
begin
  return ops[o].refuse_mark | !usable(ops[o].slot) |
    (ops[o].kind = K_WBACK & job_stale);
end;

function older_same_line_done(o: op_t): boolean;
begin
  return forall p: op_t do
    !(is_live(p) & p != o & ops[p].line = ops[o].line & ops[p].seq < ops[o].seq)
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
  n := 0;
  for o: op_t do
    if (is_live(o) | ops[o].state = OP_DONE) then
      if ops[o].key_held & ops[o].slot = s then
        n := n + 1;
      endif;
    endif;
  endfor;
  return n;
end;

function slot_live(s: slot_t): boolean;
begin
  return exists o: op_t do is_live(o) & ops[o].slot = s & !ops[o].refuse_mark end;
end;

function quiescent(): boolean;
begin
  return cmd = CMD_IDLE & (job = JOB_NONE | job = JOB_DONE) &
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
  -- writes reach memory in arrival order, checked at each write
  assert mem[ops[o].line].data < ops[o].seq "read sees a younger write";
end;

procedure retire(o: op_t);
begin
  ops[o].state := OP_RETIRED;
  undefine ops[o].kind;
  undefine ops[o].src;
  undefine ops[o].line;
  undefine ops[o].slot;
  undefine ops[o].id;
  undefine ops[o].seq;
  undefine ops[o].hazard;
  undefine ops[o].refuse_mark;
  undefine ops[o].merge_epoch;
  undefine ops[o].merged_closing;
  undefine ops[o].refused;
  undefine ops[o].gen;
  undefine ops[o].epoch;
  undefine ops[o].dn;
  undefine ops[o].up;
  undefine ops[o].resp;
  undefine ops[o].data;
  undefine ops[o].key_held;
end;

procedure complete(o: op_t);
begin
  assert is_live(o) "completion of an operation that is not live";
  assert older_same_line_done(o) "same-line operations complete out of arrival order";
  if ops[o].src = SRC_MAINT | ops[o].up = UP_SENT then
    retire(o);
  else
    ops[o].state := OP_DONE;
    undefine ops[o].line;
    undefine ops[o].hazard;
    undefine ops[o].refuse_mark;
    undefine ops[o].merge_epoch;
    undefine ops[o].merged_closing;
    undefine ops[o].gen;
    undefine ops[o].epoch;
    undefine ops[o].dn;
  endif;
end;

procedure merge(o: op_t; s: src_t; k: kind_t; l: line_t; sl: slot_t; i: id_t);
var young: seq_t;
begin
  merge_count := merge_count + 1;
  ops[o].state := OP_QUEUED;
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
  if slots[sl].bound & !slots[sl].closing then
    ops[o].merge_epoch := slots[sl].epoch;
  else
    ops[o].merge_epoch := 0;
  endif;

  -- hazard link to the youngest live same-line entry
  young := 0;
  undefine ops[o].hazard;
  for p: op_t do
    if p != o & is_live(p) & ops[p].line = l & ops[p].seq > young then
      young := ops[p].seq;
      ops[o].hazard := p;
    endif;
  endfor;
end;

startstate
begin
  for o: op_t do
    ops[o].state := OP_IDLE;
    undefine ops[o].kind;
    undefine ops[o].src;
    undefine ops[o].line;
    undefine ops[o].slot;
    undefine ops[o].id;
    undefine ops[o].seq;
    undefine ops[o].hazard;
    undefine ops[o].refuse_mark;
    undefine ops[o].merge_epoch;
    undefine ops[o].merged_closing;
    undefine ops[o].refused;
    undefine ops[o].gen;
    undefine ops[o].epoch;
    undefine ops[o].dn;
    undefine ops[o].up;
    undefine ops[o].resp;
    undefine ops[o].data;
    undefine ops[o].key_held;
  endfor;
  for p: port_t do
    issued[p] := 0;
  endfor;
  merge_count := 0;

  -- slot 0 bound to domain 0 with a key, the others free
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
  if SCENARIO = 1 then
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
    mem[l].flipped := false;
  endfor;
  flips_left := NUM_FLIPS;

  cmd := CMD_IDLE;
  undefine cmd_slot;
  cmds_left := NUM_CMDS;

  job := JOB_NONE;
  undefine job_line;
  undefine job_slot;
  job_watch := false;
  job_stale := false;
  undefine job_data;
  undefine job_result;
end;

-- arrival at a port, merged at once
ruleset p: port_t; k: kind_t; l: line_t; sl: slot_t; i: id_t do
  rule "arrive"
    issued[p] < (p = 0 ? PORT0_REQS : PORT1_REQS) & (k = K_READ | k = K_WRITE | k = K_PWRITE) &
    sl < ARRIVAL_SLOTS
  ==>
  begin
    merge(p * PORT0_REQS + issued[p], p, k, l, sl, i);
    issued[p] := issued[p] + 1;
  end;
end;

-- the arbiter picks a ready head, as a refusal or a normal grant
ruleset o: op_t do
  rule "grant"
    head_ready(o) & (should_refuse(o) | !slots[ops[o].slot].hold)
  ==>
  begin
    if should_refuse(o) then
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
        if job = JOB_RAW then
          job := JOB_DONE;
          job_result := RES_STALE;
          job_watch := false;
        endif;
      case K_WBACK:
        if job = JOB_WBACK then
          job := JOB_DONE;
          job_result := RES_STALE;
          job_watch := false;
        endif;
      endswitch;
      complete(o);
    else
      ops[o].gen := slots[ops[o].slot].gen;
      ops[o].epoch := slots[ops[o].slot].epoch;
      assert ops[o].merge_epoch = 0 | ops[o].merge_epoch = slots[ops[o].slot].epoch
        "operation granted under a later binding of its slot";
      assert !ops[o].merged_closing "operation merged during a release granted with a key";
      slots[ops[o].slot].keyuse := slots[ops[o].slot].keyuse + 1;
      ops[o].key_held := true;
      check_key_use(o);

      -- stale watch: full writes count at their grant
      if job_watch & ops[o].kind = K_WRITE & ops[o].line = job_line then
        job_stale := true;
      endif;

      switch ops[o].kind
      case K_READ, K_PWRITE, K_RAW:
        ops[o].state := OP_READ_OUT;
        ops[o].dn := DN_AR;
      case K_WRITE, K_WBACK:
        ops[o].state := OP_TAG_WAIT;
        ops[o].dn := DN_NONE;
      endswitch;

      if ops[o].kind = K_RAW then
        job_watch := true;
      endif;
      if ops[o].kind = K_WBACK then
        job_watch := false;
      endif;
    endif;
  end;
end;

-- a line enters the MAC to be tagged; this is the last key use of a write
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
    ok := mem[ops[o].line].tag_slot = ops[o].slot & mem[ops[o].line].tag_gen = ops[o].gen &
      !mem[ops[o].line].flipped;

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
        if job_watch & ops[o].line = job_line then
          job_stale := true;
        endif;
        ops[o].state := OP_TAG_WAIT;
      else
        key_done(o);
        ops[o].resp := RESP_SLVERR;
        ops[o].up := UP_PENDING;
        complete(o);
      endif;
    case K_RAW:
      key_done(o);
      if job = JOB_RAW then
        job := JOB_SEARCH;
        job_data := mem[ops[o].line].data;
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
      assert mem[ops[o].line].data = job_data "write-back overwrites a newer write";
      job := JOB_DONE;
      job_result := RES_FIXED;
    endif;
    mem[ops[o].line].data := ops[o].seq;
    mem[ops[o].line].tag_slot := ops[o].slot;
    mem[ops[o].line].tag_gen := ops[o].gen;
    mem[ops[o].line].flipped := false;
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
  end;
end;

rule "key load done"
  cmd = CMD_KEYLOAD_DRAIN & slots[cmd_slot].keyuse = 0
==>
begin
  slots[cmd_slot].gen := slots[cmd_slot].gen + 1;
  slots[cmd_slot].key_valid := true;
  slots[cmd_slot].hold := false;
  if job_watch & job_slot = cmd_slot then
    job_stale := true;
  endif;
  cmd := CMD_IDLE;
  undefine cmd_slot;
end;

-- release: close, drain, zeroize, wait for the table, free
ruleset s: slot_t do
  rule "release"
    cmd = CMD_IDLE & cmds_left > 0 & slots[s].bound & !slots[s].closing &
    s = 0 & (SCENARIO = 3 | (SCENARIO = 2 & cmds_left = 3))
  ==>
  begin
    cmds_left := cmds_left - 1;
    cmd := CMD_RELEASE_DRAIN;
    cmd_slot := s;
    slots[s].closing := true;
    if job != JOB_NONE & job != JOB_DONE & job_slot = s then
      job_stale := true;
      if job = JOB_SEARCH then
        job := JOB_DONE;
        job_result := RES_STALE;
        job_watch := false;
      endif;
    endif;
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
    slots[s].epoch < MAX_EPOCH & s = 0 & SCENARIO = 2 & cmds_left = 2
  ==>
  begin
    cmds_left := cmds_left - 1;
    slots[s].bound := true;
    slots[s].domain := slots[s].epoch % NUM_DOMAINS;
    slots[s].epoch := slots[s].epoch + 1;
    slots[s].key_valid := false;
  end;
end;

-- correction job of the maintenance source on slot 0
ruleset l: line_t do
  rule "correct"
    NUM_JOBS > 0 & job = JOB_NONE & cmd = CMD_IDLE & usable(0)
  ==>
  begin
    job := JOB_RAW;
    job_line := l;
    job_slot := 0;
    job_stale := false;
    merge(OP_RAW, SRC_MAINT, K_RAW, l, 0, 0);
  end;
end;

rule "search fixed"
  job = JOB_SEARCH
==>
begin
  job := JOB_WBACK;
  merge(OP_WBACK, SRC_MAINT, K_WBACK, job_line, job_slot, 0);
end;

rule "search none"
  job = JOB_SEARCH
==>
begin
  job := JOB_DONE;
  job_result := RES_NONE;
  job_watch := false;
end;

ruleset l: line_t do
  rule "bit flip"
    flips_left > 0
  ==>
  begin
    flips_left := flips_left - 1;
    mem[l].flipped := true;
  end;
end;

rule "quiescent"
  quiescent()
==>
begin
end;

invariant "key use count matches granted operations"
  forall s: slot_t do
    slots[s].keyuse = key_holders(s)
  end;

invariant "hazard link points to an older entry"
  forall o: op_t do
    is_live(o) -> (isundefined(ops[o].hazard) | ops[ops[o].hazard].state = OP_DONE |
      ops[ops[o].hazard].state = OP_RETIRED | ops[ops[o].hazard].seq < ops[o].seq)
  end;

liveness "every request is answered"
  quiescent();
