typedef bit [33:0] smie_line_addr_t;

typedef struct {
  bit [511:0] data;
  bit [63:0]  tag;
} smie_mem_line_t;

typedef enum int {
  KIND_NONE     = 0,
  KIND_READ     = 1,
  KIND_PWRITE   = 2,
  KIND_SCRUB    = 3,
  KIND_DN_READ  = 4,
  KIND_DN_WRITE = 5
} smie_kind_e;

class smie_fault_rec;
  smie_line_addr_t line;
  int              slot;
  int              syndrome;
  smie_kind_e      kind;
  bit              optional;
  bit              any_syndrome;

  function string show();
    return $sformatf(
        "{line %0h slot %0d syn %0d kind %0d%s}",
        line,
        slot,
        syndrome,
        kind,
        optional ? " optional" : ""
    );
  endfunction

  function bit is_match(smie_line_addr_t l, int s, int syn, int k);
    return l == line && s == slot && k == int'(kind) && (any_syndrome || syn == syndrome);
  endfunction
endclass

class smie_slot_state;
  bit        bound;
  int        domain;
  int        weight;
  int        max_rd;
  int        max_wr;
  bit        key_valid;
  smie_blk_t k1;
  smie_blk_t k2;
  smie_blk_t rk1        [11];
  smie_blk_t rk2        [11];
  int        generation;
endclass

// expected outcome of one upstream request
class smie_expect;
  bit            [  1:0] resp;
  bit            [511:0] data;
  bit                    poison;
  bit                    refused;
  bit                    refuse_ok;
  bit                    check_data  = 1'b1;
  bit                    okay_ok;
  bit                    poison_any;
  bit                    fail_ok;
  smie_fault_rec         fault;
endclass

class smie_model;
  smie_slot_state slots      [              64];
  smie_mem_line_t mem        [smie_line_addr_t];
  int             last_writer[smie_line_addr_t];
  smie_fault_rec  faults     [               8] [$];
  int unsigned    filed      [               8];
  int unsigned    queued     [               8];
  int unsigned    drops      [               8];
  bit             overflow   [               8];

  // ranges whose never-written lines read as a line tagged under the range's slot
  smie_line_addr_t backing_base [$];
  longint          backing_lines[$];
  int              backing_slot [$];
  smie_mem_line_t  backed       [smie_line_addr_t];

  // lines whose init line may still come, so that the data a read returns is not predicted
  bit              init_open    [smie_line_addr_t];

  function new();
    for (int s = 0; s < 64; s++) slots[s] = new();
  endfunction

  function void reset_state();
    for (int s = 0; s < 64; s++) slots[s] = new();
    for (int d = 0; d < 8; d++) begin
      faults[d].delete();
      filed[d] = 0;
      queued[d] = 0;
      drops[d] = 0;
      overflow[d] = 0;
    end
  endfunction

  // slot commands, applied when the firmware call completes
  function void bind_slot(int slot, int domain, int weight, int max_rd, int max_wr);
    slots[slot].bound  = 1'b1;
    slots[slot].domain = domain;
    slots[slot].weight = weight;
    slots[slot].max_rd = max_rd;
    slots[slot].max_wr = max_wr;
  endfunction

  function void release_slot(int slot);
    slots[slot].bound = 1'b0;
    slots[slot].key_valid = 1'b0;
    slots[slot].k1 = '0;
    slots[slot].k2 = '0;
  endfunction

  function void load_key(int slot, smie_blk_t k1, smie_blk_t k2);
    slots[slot].k1 = k1;
    slots[slot].k2 = k2;
    smie_aes::expand(k1, slots[slot].rk1);
    smie_aes::expand(k2, slots[slot].rk2);
    slots[slot].key_valid = 1'b1;
    slots[slot].generation++;
  endfunction

  function bit usable(int slot);
    return slots[slot].bound && slots[slot].key_valid;
  endfunction

  function bit [63:0] tag_of(int slot, smie_line_addr_t line, bit [511:0] data);
    return smie_aes::line_tag(slots[slot].rk1, slots[slot].rk2, line, data);
  endfunction

  function void back_range(int slot, smie_line_addr_t base, longint lines);
    backing_base.push_back(base);
    backing_lines.push_back(lines);
    backing_slot.push_back(slot);
  endfunction

  // the tag is taken under the slot's key at the first access, so a later key load fails the line
  function smie_mem_line_t backing(smie_line_addr_t line);
    smie_mem_line_t l;
    if (backed.exists(line)) return backed[line];
    l.data = '0;
    l.tag  = '0;
    foreach (backing_slot[i]) begin
      if (line >= backing_base[i] && longint'(line - backing_base[i]) < backing_lines[i]) begin
        for (int k = 0; k < 8; k++) l.data[64*k+:64] = {27'(k), 3'b101, line};
        l.tag = tag_of(backing_slot[i], line, l.data);
        backed[line] = l;
        break;
      end
    end
    return l;
  endfunction

  // unwritten memory reads as zero data with a zero tag, or from a backing range
  function smie_mem_line_t peek(smie_line_addr_t line);
    if (mem.exists(line)) return mem[line];
    return backing(line);
  endfunction

  function void store(int slot, smie_line_addr_t line, bit [511:0] data);
    smie_mem_line_t l;
    l.data = data;
    l.tag = tag_of(slot, line, data);
    mem[line] = l;
    last_writer[line] = slot;
  endfunction

  // the initializer's line is zero data tagged under the slot's current key
  function smie_mem_line_t init_value(int slot, smie_line_addr_t line);
    smie_mem_line_t l;
    l.data = '0;
    l.tag  = tag_of(slot, line, '0);
    return l;
  endfunction

  function void init_line(int slot, smie_line_addr_t line);
    store(slot, line, '0);
  endfunction

  // a scrub read checks the line the memory returned, and answers nothing upstream
  function smie_fault_rec scrub(int slot, smie_line_addr_t line, smie_mem_line_t seen,
                                bit dn_error);
    bit [63:0] calc = tag_of(slot, line, seen.data);
    if (dn_error) return file_fault(slot, line, $countones(calc ^ seen.tag), KIND_DN_READ);
    if (calc != seen.tag) return file_fault(slot, line, $countones(calc ^ seen.tag), KIND_SCRUB);
    return null;
  endfunction

  function smie_fault_rec file_fault(int slot, smie_line_addr_t line, int syndrome,
                                     smie_kind_e kind);
    smie_fault_rec r = new();
    int d = slots[slot].domain;
    r.line = line;
    r.slot = slot;
    r.syndrome = syndrome;
    r.kind = kind;
    filed[d]++;
    if (queued[d] >= 16) begin
      drops[d]++;
      overflow[d] = 1'b1;
    end else begin
      queued[d]++;
    end
    faults[d].push_back(r);
    return r;
  endfunction

  // a record that is no longer expected leaves the queue it was filed to
  function void unfile(int domain, smie_fault_rec r);
    foreach (faults[domain][i]) begin
      if (faults[domain][i] == r) begin
        faults[domain].delete(i);
        filed[domain]--;
        if (queued[domain] > 0) queued[domain]--;
        return;
      end
    end
  endfunction

  function smie_expect refuse();
    smie_expect e = new();
    e.resp = 2'b10;
    e.refused = 1'b1;
    e.check_data = 1'b0;
    return e;
  endfunction

  function smie_expect read(int slot, smie_line_addr_t line);
    smie_expect e;
    smie_mem_line_t l;
    bit [63:0] calc;
    if (!usable(slot)) return refuse();
    e = new();
    l = peek(line);
    calc = tag_of(slot, line, l.data);
    e.data = l.data;
    if (init_open.exists(line)) e.check_data = 1'b0;
    if (calc == l.tag) begin
      e.resp = 2'b00;
    end else begin
      e.resp   = 2'b10;
      e.poison = 1'b1;
      e.fault  = file_fault(slot, line, $countones(calc ^ l.tag), KIND_READ);
    end
    return e;
  endfunction

  function smie_expect write(int slot, smie_line_addr_t line, bit [511:0] data, bit [63:0] strb);
    smie_expect e;
    if (!usable(slot)) return refuse();
    e = new();
    e.check_data = 1'b0;
    if (&strb) begin
      store(slot, line, data);
      e.resp = 2'b00;
    end else begin
      smie_mem_line_t l = peek(line);
      bit [63:0] calc = tag_of(slot, line, l.data);
      if (calc != l.tag) begin
        e.resp  = 2'b10;
        e.fault = file_fault(slot, line, $countones(calc ^ l.tag), KIND_PWRITE);
      end else begin
        bit [511:0] merged = l.data;
        for (int b = 0; b < 64; b++) if (strb[b]) merged[8*b+:8] = data[8*b+:8];
        store(slot, line, merged);
        e.resp = 2'b00;
      end
    end
    return e;
  endfunction

  function smie_expect burst();
    return refuse();
  endfunction

  // a popped record must have been filed, and leaves the model queue. An exact mandatory record
  // is taken first, so that a looser one is not used up in its place
  function bit pop_match(int domain, smie_line_addr_t line, int slot, int syndrome, int kind,
                         output smie_fault_rec found);
    for (int pass = 0; pass < 3; pass++) begin
      foreach (faults[domain][i]) begin
        smie_fault_rec r = faults[domain][i];
        if ((pass == 0 && (r.optional || r.any_syndrome)) || (pass == 1 && r.optional)) continue;
        if (r.is_match(line, slot, syndrome, kind)) begin
          found = r;
          faults[domain].delete(i);
          if (queued[domain] > 0) queued[domain]--;
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction
endclass
