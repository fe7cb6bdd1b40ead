// expected outcome of one correction job
class smie_search_expect;
  int             code;
  int             accepted;
  int             bits       [$];
  smie_mem_line_t raw;

  function bit [31:0] result_word();
    if (code != int'(CORRECT_FIXED)) return 32'(code);
    return 32'(code) | (32'(bits.size()) << CORRECT_RESULT_DATA_WEIGHT_SHIFT);
  endfunction

  function bit [31:0] flip_word(int index);
    if (code != int'(CORRECT_FIXED) || index >= bits.size()) return '0;
    return CORRECT_FLIP_VALID_MASK | 32'(bits[index]);
  endfunction

  function bit [511:0] mask();
    bit [511:0] m = '0;
    foreach (bits[i]) m[bits[i]] = 1'b1;
    return m;
  endfunction

  function string show();
    string text = $sformatf("code %0d, %0d accepted", code, accepted);
    if (code == int'(CORRECT_FIXED)) begin
      text = {text, ", bits"};
      foreach (bits[i]) text = {text, $sformatf(" %0d", bits[i])};
    end
    return text;
  endfunction
endclass

// data weights up to exhaustive_weight are enumerated in full, and of the heavier masks only the
// hint (the injected flips) is tested, because the collision analysis bounds the chance that any
// other one is accepted
class smie_search_model;
  smie_model model;
  int        exhaustive_weight = 1;

  function new(smie_model reference_model);
    model = reference_model;
  endfunction

  local function void consider(smie_search_expect e, int bits[$], bit [63:0] tag, int max_weight);
    if ($countones(tag ^ e.raw.tag) > max_weight - bits.size()) return;
    e.accepted++;
    if (e.accepted == 1) e.bits = bits;
  endfunction

  function smie_search_expect predict(int slot, smie_line_addr_t line, int max_weight,
                                      int hint[$] = '{});
    smie_search_expect e = new();
    smie_slot_state s = model.slots[slot];
    smie_blk_t tweak[4];
    smie_blk_t enc[4];
    smie_blk_t sum = '0;
    smie_blk_t t;
    e.raw = model.peek(line);

    // blocks of the raw line
    t = smie_aes::encrypt_rk(s.rk1, smie_blk_t'({line, 6'b0}));
    for (int i = 0; i < 4; i++) begin
      tweak[i] = t;
      enc[i] = smie_aes::encrypt_rk(s.rk1, e.raw.data[128*i+:128] ^ t);
      sum ^= enc[i];
      t = smie_aes::double_tweak(t);
    end

    // weight 0, then single flips in ascending order
    t = smie_aes::encrypt_rk(s.rk2, sum);
    consider(e, '{}, t[63:0], max_weight);
    if (max_weight >= 1 && exhaustive_weight >= 1) begin
      for (int b = 0; b < 512; b++) begin
        int i = b / 128;
        smie_blk_t block = e.raw.data[128*i+:128];
        block[b%128] = ~block[b%128];
        t = smie_aes::encrypt_rk(s.rk2, sum ^ enc[i] ^ smie_aes::encrypt_rk(s.rk1, block ^ tweak[i]));
        consider(e, '{b}, t[63:0], max_weight);
      end
    end

    // the injected mask when it is heavier
    hint.sort();
    if (hint.size() > exhaustive_weight && hint.size() <= max_weight) begin
      bit [511:0] data = e.raw.data;
      foreach (hint[k]) data[hint[k]] = ~data[hint[k]];
      consider(e, hint, model.tag_of(slot, line, data), max_weight);
    end

    if (e.accepted == 0) e.code = int'(CORRECT_NONE);
    else if (e.accepted == 1) e.code = int'(CORRECT_FIXED);
    else e.code = int'(CORRECT_AMBIGUOUS);
    return e;
  endfunction

  // the write-back of a fixed line
  function void apply(int slot, smie_line_addr_t line, smie_search_expect e);
    if (e.code == int'(CORRECT_FIXED)) model.store(slot, line, e.raw.data ^ e.mask());
  endfunction

  // a raw read answered with an error ends the job with NONE and files a record
  function void raw_read_error(int slot, smie_line_addr_t line);
    smie_mem_line_t l = model.peek(line);
    void'(model.file_fault(slot, line, $countones(model.tag_of(slot, line, l.data) ^ l.tag),
                           KIND_DN_READ));
  endfunction
endclass
