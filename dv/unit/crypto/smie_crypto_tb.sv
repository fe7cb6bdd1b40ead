module smie_crypto_tb;
  import smie_pkg::*;

  import "DPI-C" function void smie_crypto_exit(input int code);

  localparam int unsigned TWEAK_LATENCY = 1 + AES_ROUNDS;
  localparam int unsigned MAC_LATENCY = 1 + 2 * AES_ROUNDS;
  localparam int unsigned NUM_INPUTS = 3;
  localparam int unsigned INPUT_MERGE = 0;
  localparam int unsigned INPUT_RLINE = 1;
  localparam int unsigned INPUT_WTAG = 2;
  localparam int unsigned MAX_CYCLES = 200_000;
  // one line taken a cycle, offered in 60% of cycles and blocked in about a tenth, 4x margin
  localparam int unsigned CYCLES_PER_LINE = 8;
  // the blocked start holds every input for 12 cycles
  localparam int unsigned BLOCKED_START = 12;
  localparam int unsigned MAX_REPORTS = 20;
  localparam int unsigned IDLE_WORDS = ($bits(smie_mac_in_t) + 31) / 32;

  typedef enum int {
    MODE_DIRECTED,
    MODE_RANDOM,
    MODE_BLOCKED
  } batch_mode_e;

  typedef struct {
    logic [KEY_W-1:0]   key;
    logic [BLOCK_W-1:0] plain;
    logic [BLOCK_W-1:0] cipher;
  } aes_vector_t;

  typedef struct {
    logic [KEY_W-1:0]   k1;
    logic [KEY_W-1:0]   k2;
    logic [LINE_W-1:0]  line;
    logic [BLOCK_W-1:0] tweak;
    logic [TAG_W-1:0]   tag;
    logic [DATA_W-1:0]  data;
  } tag_vector_t;

  typedef struct {
    smie_mac_in_t line;
    int unsigned  accept_cycle;
  } mac_expect_t;

  // clock, reset, counters
  logic        clk = 1'b0;
  logic        rst_n = 1'b1;
  int unsigned cycle = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES) begin
      check(1'b0, "watchdog expired");
      finish_test();
    end
  end

  // +stop_at_failure ends the run at the first failing check, for planted-fault runs
  bit stop_at_failure = $test$plusargs("stop_at_failure");

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MAX_REPORTS) begin
        $display("FAIL cycle %0d: %s", cycle, what);
      end
      if (stop_at_failure) $fatal(1, "stopped at the first failing check");
    end
  endfunction

  function automatic void finish_test();
    $display("%0d passed, %0d failed", passed, failed);
    smie_crypto_exit((failed == 0) ? 0 : 1);
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic smie_mac_in_t idle_line();
    logic [IDLE_WORDS*32-1:0] bits;
    for (int i = 0; i < IDLE_WORDS; i++) begin
      bits[32*i+:32] = $urandom;
    end
    return bits[$bits(smie_mac_in_t)-1:0];
  endfunction

  function automatic logic [BLOCK_W-1:0] byte_reverse(logic [BLOCK_W-1:0] value);
    return {<<8{value}};
  endfunction

  // aes round pipeline
  logic               aes_in_valid = 1'b0;
  logic [  KEY_W-1:0] aes_in_key = '0;
  logic [BLOCK_W-1:0] aes_in_plain = '0;
  logic               aes_out_valid;
  logic [BLOCK_W-1:0] aes_out_cipher;
  logic [BLOCK_W-1:0] aes_expect          [$];

  smie_crypto_aes_pipe u_aes (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (aes_in_valid),
      .in_key    (aes_in_key),
      .in_plain  (aes_in_plain),
      .out_valid (aes_out_valid),
      .out_cipher(aes_out_cipher)
  );

  always @(posedge clk) begin
    if (rst_n && aes_out_valid) begin
      if (aes_expect.size() == 0) begin
        check(1'b0, "aes output without input");
      end else begin
        logic [BLOCK_W-1:0] expected;
        expected = aes_expect.pop_front();
        check(aes_out_cipher == expected, $sformatf(
              "aes cipher %032x expected %032x", aes_out_cipher, expected));
      end
    end
  end

  // tweak and mac under test
  logic                                      optable_tweak_grant_valid = 1'b0;
  smie_ctx_t                                 optable_tweak_grant = '0;
  logic                                      tweak_keystore_rd_en;
  logic          [    SLOT_W-1:0]            tweak_keystore_rd_slot;
  logic          [KEY_PAIR_W-1:0]            keystore_tweak_rd_key;
  logic                                      mac_tweak_rd_en;
  logic          [      OP_W-1:0]            mac_tweak_rd_op;
  logic          [   BLOCK_W-1:0]            tweak_mac_rd_tweak;
  smie_ctx_t                                 tweak_mac_rd_ctx;
  logic                                      tweak_dnport_ar_valid;
  smie_ctx_t                                 tweak_dnport_ar;
  logic                                      tweak_wpath_wtag_valid;
  smie_ctx_t                                 tweak_wpath_wtag;

  logic          [NUM_INPUTS-1:0]            input_valid = '0;
  smie_mac_in_t  [NUM_INPUTS-1:0]            input_line = '0;
  logic          [NUM_INPUTS-1:0]            input_ready;
  logic          [NUM_INPUTS-1:0]            input_ready_seen;
  logic                                      keystore_mac_block = 1'b1;
  logic                                      mac_keystore_rd_en;
  logic          [    SLOT_W-1:0]            mac_keystore_rd_slot;
  logic          [KEY_PAIR_W-1:0]            keystore_mac_rd_key;
  logic          [ NUM_SLOTS-1:0][GEN_W-1:0] keystore_mac_slot_gen = '0;
  logic                                      mac_out_valid;
  smie_mac_out_t                             mac_out;

  smie_tweak u_tweak (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .optable_tweak_grant_valid(optable_tweak_grant_valid),
      .optable_tweak_grant      (optable_tweak_grant),
      .tweak_keystore_rd_en     (tweak_keystore_rd_en),
      .tweak_keystore_rd_slot   (tweak_keystore_rd_slot),
      .keystore_tweak_rd_key    (keystore_tweak_rd_key),
      .mac_tweak_rd_en          (mac_tweak_rd_en),
      .mac_tweak_rd_op          (mac_tweak_rd_op),
      .tweak_mac_rd_tweak       (tweak_mac_rd_tweak),
      .tweak_mac_rd_ctx         (tweak_mac_rd_ctx),
      .tweak_dnport_ar_valid    (tweak_dnport_ar_valid),
      .tweak_dnport_ar          (tweak_dnport_ar),
      .tweak_wpath_wtag_valid   (tweak_wpath_wtag_valid),
      .tweak_wpath_wtag         (tweak_wpath_wtag)
  );

  // readies as seen before the edge, since the input turn flop changes them at the edge
  always @(negedge clk) input_ready_seen = input_ready;

  // input turn of the model, kept across phases as the pipeline keeps it
  bit wtag_turn;

  always @(negedge rst_n) wtag_turn = 1'b0;

  smie_mac u_mac (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .wpath_mac_merge_valid (input_valid[INPUT_MERGE]),
      .wpath_mac_merge       (input_line[INPUT_MERGE]),
      .mac_wpath_merge_ready (input_ready[INPUT_MERGE]),
      .dnport_mac_rline_valid(input_valid[INPUT_RLINE]),
      .dnport_mac_rline      (input_line[INPUT_RLINE]),
      .mac_dnport_rline_ready(input_ready[INPUT_RLINE]),
      .wpath_mac_wtag_valid  (input_valid[INPUT_WTAG]),
      .wpath_mac_wtag        (input_line[INPUT_WTAG]),
      .mac_wpath_wtag_ready  (input_ready[INPUT_WTAG]),
      .keystore_mac_block    (keystore_mac_block),
      .mac_keystore_rd_en    (mac_keystore_rd_en),
      .mac_keystore_rd_slot  (mac_keystore_rd_slot),
      .keystore_mac_rd_key   (keystore_mac_rd_key),
      .keystore_mac_slot_gen (keystore_mac_slot_gen),
      .mac_tweak_rd_en       (mac_tweak_rd_en),
      .mac_tweak_rd_op       (mac_tweak_rd_op),
      .tweak_mac_rd_tweak    (tweak_mac_rd_tweak),
      .tweak_mac_rd_ctx      (tweak_mac_rd_ctx),
      .mac_out_valid         (mac_out_valid),
      .mac_out               (mac_out)
  );

  // key copies, one cycle read, random data on idle cycles so a late sample shows
  logic [KEY_PAIR_W-1:0] key_rows[NUM_SLOTS];

  always @(posedge clk) begin
    keystore_tweak_rd_key <= tweak_keystore_rd_en ? key_rows[tweak_keystore_rd_slot]
        : {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    keystore_mac_rd_key <= mac_keystore_rd_en ? key_rows[mac_keystore_rd_slot]
        : {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
  end

  // vectors and expected values per op
  aes_vector_t aes_vectors           [      $];
  aes_vector_t fips_vectors          [      $];
  tag_vector_t tag_vectors           [      $];
  int          op_vector             [NUM_OPS];
  smie_ctx_t   op_ctx                [NUM_OPS];
  int unsigned tweaks_done = 0;
  mac_expect_t mac_expect            [      $];
  int unsigned mac_done = 0;
  int unsigned mac_stale_seen = 0;
  int unsigned mac_mismatch_seen = 0;
  int unsigned mac_back_to_back = 0;
  int unsigned blocked_waits = 0;

  // tweak outputs
  always @(posedge clk) begin
    if (rst_n && (tweak_dnport_ar_valid || tweak_wpath_wtag_valid)) begin
      smie_ctx_t ctx;
      ctx = tweak_dnport_ar_valid ? tweak_dnport_ar : tweak_wpath_wtag;
      tweaks_done++;
      check(ctx == op_ctx[ctx.op], $sformatf("tweak output ctx of op %0d", ctx.op));
      check(tweak_dnport_ar_valid == op_is_read_type(ctx.kind), $sformatf(
            "tweak output type of op %0d kind %0d", ctx.op, ctx.kind));
      check(tweak_dnport_ar_valid != tweak_wpath_wtag_valid, "tweak outputs both valid");
    end
  end

  // tweak ram as read by the mac, T against the vectors
  logic            tweak_read_q = 1'b0;
  logic [OP_W-1:0] tweak_read_op_q;

  always @(posedge clk) begin
    tweak_read_q <= rst_n && mac_tweak_rd_en;
    tweak_read_op_q <= mac_tweak_rd_op;
    if (tweak_read_q) begin
      check(tweak_mac_rd_tweak == tag_vectors[op_vector[tweak_read_op_q]].tweak, $sformatf(
            "tweak of op %0d is %032x expected %032x",
            tweak_read_op_q,
            tweak_mac_rd_tweak,
            tag_vectors[op_vector[tweak_read_op_q]].tweak
            ));
      check(tweak_mac_rd_ctx == op_ctx[tweak_read_op_q], $sformatf(
            "tweak ram ctx of op %0d", tweak_read_op_q));
    end
  end

  // mac outputs in accept order
  always @(posedge clk) begin
    if (rst_n && mac_out_valid) begin
      if (mac_expect.size() == 0) begin
        check(1'b0, "mac output without input");
      end else begin
        mac_expect_t expected;
        smie_ctx_t ctx;
        logic [TAG_W-1:0] tag;
        expected = mac_expect.pop_front();
        ctx = op_ctx[expected.line.op];
        tag = tag_vectors[op_vector[expected.line.op]].tag;
        mac_done++;
        mac_stale_seen += (mac_out.gen_ok == 1'b0) ? 1 : 0;
        mac_mismatch_seen += (mac_out.tag_equal == 1'b0) ? 1 : 0;
        check(cycle - expected.accept_cycle == MAC_LATENCY, $sformatf(
              "mac latency %0d", cycle - expected.accept_cycle));
        check(mac_out.ctx == ctx, $sformatf("mac ctx of op %0d", expected.line.op));
        check(mac_out.tag == tag, $sformatf(
              "mac tag of op %0d is %016x expected %016x", expected.line.op, mac_out.tag, tag));
        check(mac_out.data == expected.line.data, "mac data");
        check(mac_out.stored_tag == expected.line.stored_tag, "mac stored tag");
        check(mac_out.tag_equal == (tag == expected.line.stored_tag), $sformatf(
              "mac tag_equal of op %0d", expected.line.op));
        check(mac_out.syndrome == SYN_W'($countones(tag ^ expected.line.stored_tag)), $sformatf(
              "mac syndrome of op %0d is %0d", expected.line.op, mac_out.syndrome));
        check(mac_out.gen_ok == (ctx.gen == keystore_mac_slot_gen[ctx.slot]), $sformatf(
              "mac gen_ok of op %0d", expected.line.op));
        check(mac_out.dn_err == expected.line.dn_err && mac_out.merged == expected.line.merged,
              "mac dn_err and merged");
      end
    end
  end

  // vector files, one vector a line, with comment lines starting with #
  function automatic bit read_lines(string path, ref string lines[$]);
    int    fd;
    string text;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      check(1'b0, $sformatf("cannot open %s", path));
      return 1'b0;
    end
    while ($fgets(
        text, fd
    ) > 0) begin
      if (text.len() >= 2 && text[0] != "#") begin
        lines.push_back(text);
      end
    end
    $fclose(fd);
    return 1'b1;
  endfunction

  task automatic read_aes_file(string path, bit fips, ref aes_vector_t vectors[$]);
    string       lines  [$];
    aes_vector_t vector;
    if (!read_lines(path, lines)) return;
    foreach (lines[i]) begin
      if ($sscanf(lines[i], "%h %h %h", vector.key, vector.plain, vector.cipher) != 3) begin
        check(1'b0, $sformatf("bad line in %s", path));
        continue;
      end
      // the standard lists byte 0 first
      if (fips) begin
        vector.key = byte_reverse(vector.key);
        vector.plain = byte_reverse(vector.plain);
        vector.cipher = byte_reverse(vector.cipher);
      end
      vectors.push_back(vector);
    end
    check(vectors.size() > 0, $sformatf("vectors in %s", path));
  endtask

  task automatic read_tag_file(string path);
    string       lines  [$];
    tag_vector_t vector;
    if (!read_lines(path, lines)) return;
    foreach (lines[i]) begin
      if ($sscanf(
              lines[i],
              "%h %h %h %h %h %h",
              vector.k1,
              vector.k2,
              vector.line,
              vector.tweak,
              vector.tag,
              vector.data
          ) != 6) begin
        check(1'b0, $sformatf("bad line in %s", path));
        continue;
      end
      tag_vectors.push_back(vector);
    end
    check(tag_vectors.size() > 0, $sformatf("vectors in %s", path));
  endtask

  // aes pipeline, one vector per cycle
  task automatic run_aes(ref aes_vector_t vectors[$]);
    foreach (vectors[i]) begin
      @(posedge clk);
      aes_in_valid <= 1'b1;
      aes_in_key   <= vectors[i].key;
      aes_in_plain <= vectors[i].plain;
      aes_expect.push_back(vectors[i].cipher);
    end
    @(posedge clk);
    aes_in_valid <= 1'b0;
    repeat (AES_ROUNDS + 2) @(posedge clk);
    check(aes_expect.size() == 0, "aes pipeline drained");
  endtask

  // one batch of tag vectors, slot i of the batch holds the keys of vector first + i
  task automatic run_batch(int first, int count, int op_base, batch_mode_e mode);
    smie_mac_in_t pending[NUM_INPUTS][$];
    smie_mac_in_t line;
    int unsigned tweaks_expected;
    int unsigned mac_expected;
    int unsigned block_left;
    int unsigned input_start;
    int unsigned input_bound;
    logic [NUM_INPUTS-1:0] valid;

    // keys and generations, loaded while the mac copy is blocked
    keystore_mac_block <= 1'b1;
    @(posedge clk);
    for (int i = 0; i < count; i++) begin
      key_rows[i] = {tag_vectors[first+i].k2, tag_vectors[first+i].k1};
      keystore_mac_slot_gen[i] = GEN_W'($urandom);
    end
    @(posedge clk);
    keystore_mac_block <= 1'b0;

    // grants
    tweaks_expected = tweaks_done + count;
    for (int i = 0; i < count; i++) begin
      smie_ctx_t ctx;
      int        op;
      op = (op_base + i) % NUM_OPS;
      ctx.kind = smie_op_kind_e'($urandom_range(int'(OP_WBACK), int'(OP_READ)));
      ctx.src = SRC_W'($urandom_range(NUM_SRCS - 1));
      ctx.trk = TRK_W'($urandom);
      ctx.slot = SLOT_W'(i);
      ctx.domain = DOMAIN_W'($urandom);
      ctx.gen = keystore_mac_slot_gen[i];
      ctx.line = tag_vectors[first+i].line;
      ctx.op = OP_W'(op);
      // a stale generation, never on a read so the top-level property stays quiet
      if (mode == MODE_RANDOM && ctx.kind != OP_READ && chance(5)) begin
        ctx.gen = ctx.gen + 1'b1;
      end
      op_vector[op] = first + i;
      op_ctx[op] = ctx;
      if (mode == MODE_RANDOM) begin
        while (chance(
            20
        )) begin
          @(posedge clk);
          optable_tweak_grant_valid <= 1'b0;
        end
      end
      @(posedge clk);
      optable_tweak_grant_valid <= 1'b1;
      optable_tweak_grant <= ctx;

      line.data = tag_vectors[first+i].data;
      line.stored_tag = tag_vectors[first+i].tag;
      line.dn_err = 1'($urandom);
      line.merged = 1'($urandom);
      line.op = OP_W'(op);
      line.slot = SLOT_W'(i);
      if (mode == MODE_RANDOM) begin
        int unsigned pick;
        pick = $urandom_range(99);
        if (pick < 10) begin
          for (int f = $urandom_range(3, 1); f > 0; f--) begin
            int unsigned position;
            position = $urandom_range(TAG_W - 1);
            line.stored_tag[position] ^= 1'b1;
          end
        end else if (pick < 13) begin
          line.stored_tag = {$urandom, $urandom};
        end
        pending[$urandom_range(NUM_INPUTS-1)].push_back(line);
      end else begin
        pending[i%NUM_INPUTS].push_back(line);
      end
    end
    @(posedge clk);
    optable_tweak_grant_valid <= 1'b0;
    repeat (TWEAK_LATENCY + 1) @(posedge clk);
    check(tweaks_done == tweaks_expected, $sformatf(
          "tweaks done %0d of %0d", tweaks_done, tweaks_expected));

    // mac inputs, held until taken
    mac_expected = mac_done + count;
    valid = '0;
    block_left = (mode == MODE_BLOCKED) ? BLOCKED_START : 0;
    input_start = cycle;
    input_bound = BLOCKED_START + CYCLES_PER_LINE * count;
    while ((valid != '0 || pending[0].size() + pending[1].size() + pending[2].size() > 0)
           && (cycle - input_start) < input_bound) begin
      int unsigned taken;
      int unsigned highest;
      bit          both_offered;
      @(posedge clk);

      // handshakes of the edge just taken, returned lines and write tags offered together taking
      // turns
      taken   = 0;
      highest = NUM_INPUTS;
      for (int s = NUM_INPUTS - 1; s >= 0; s--) begin
        if (input_valid[s]) begin
          highest = s;
        end
      end
      both_offered = !input_valid[0] && input_valid[1] && input_valid[2];
      if (highest == 1 && input_valid[2] && wtag_turn) highest = 2;
      for (int s = 0; s < NUM_INPUTS; s++) begin
        if (input_valid[s] && input_ready_seen[s]) begin
          taken++;
          check(s == highest, $sformatf("input %0d taken over input %0d", s, highest));
          mac_expect.push_back('{line: pending[s].pop_front(), accept_cycle: cycle});
          valid[s] = 1'b0;
        end
      end
      if (taken > 0 && both_offered) begin
        wtag_turn = !wtag_turn;
      end
      mac_back_to_back += (taken > 0 && mac_expect.size() > 1
          && mac_expect[mac_expect.size()-2].accept_cycle == cycle - 1) ? 1 : 0;
      if (keystore_mac_block) begin
        blocked_waits += (input_valid != '0) ? 1 : 0;
        check(taken == 0 && input_ready_seen == '0, "input taken while blocked");
      end else begin
        check(taken == ((input_valid != '0) ? 1 : 0), "one line taken per cycle");
      end

      // block
      if (block_left > 0) begin
        block_left--;
      end else if (mode == MODE_RANDOM && chance(3)) begin
        block_left = $urandom_range(6, 1);
      end
      keystore_mac_block <= (block_left > 0);

      // new lines, random payload while idle
      for (int s = 0; s < NUM_INPUTS; s++) begin
        if (!valid[s] && pending[s].size() > 0) begin
          valid[s] = (mode != MODE_RANDOM) || chance(60);
        end
        input_line[s] <= valid[s] ? pending[s][0] : idle_line();
      end
      input_valid <= valid;
    end
    check(valid == '0 && pending[0].size() + pending[1].size() + pending[2].size() == 0, $sformatf(
          "mac inputs: not all taken within the bound of %0d cycles from cycle %0d",
          input_bound,
          input_start
          ));
    repeat (MAC_LATENCY + 2) @(posedge clk);
    check(mac_done == mac_expected, $sformatf("mac lines out %0d of %0d", mac_done, mac_expected));
  endtask

  task automatic run_tags(batch_mode_e mode, int vectors, int op_base);
    int first;
    first = 0;
    while (first < vectors) begin
      int count;
      count = (vectors - first > NUM_SLOTS) ? NUM_SLOTS : vectors - first;
      run_batch(first, count, op_base + first, mode);
      first += count;
    end
  endtask

  // test sequence
  initial begin
    string aes_path;
    string fips_path;
    string tag_path;
    if (!$value$plusargs("aes=%s", aes_path)) aes_path = "dv/tests/cases/aes_vectors.txt";
    if (!$value$plusargs("fips=%s", fips_path)) fips_path = "dv/tests/fixtures/fips197_vectors.txt";
    if (!$value$plusargs("tags=%s", tag_path)) tag_path = "dv/tests/cases/tag_vectors.txt";
    // a falling edge, so the asynchronous resets act before the first clock
    #1 rst_n = 1'b0;
    read_aes_file(aes_path, 1'b0, aes_vectors);
    read_aes_file(fips_path, 1'b1, fips_vectors);
    read_tag_file(tag_path);

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    run_aes(fips_vectors);
    run_aes(aes_vectors);
    $display("aes: %0d generated and %0d fips vectors done", aes_vectors.size(),
             fips_vectors.size());

    run_tags(MODE_DIRECTED, tag_vectors.size(), 0);
    $display("tags, directed: %0d vectors done", tag_vectors.size());
    run_tags(MODE_BLOCKED, NUM_SLOTS, 0);
    $display("tags, blocked start: %0d vectors done", NUM_SLOTS);
    run_tags(MODE_RANDOM, tag_vectors.size(), 7);
    $display("tags, random: %0d vectors done in %0d cycles", tag_vectors.size(), cycle);

    // the random run must have reached every case
    check(mac_stale_seen > 0, "no stale generation seen");
    check(mac_mismatch_seen > 0, "no tag mismatch seen");
    check(blocked_waits > 0, "no line held back by block");
    $display("mac: %0d lines back to back, %0d stale, %0d mismatches, %0d blocked cycles",
             mac_back_to_back, mac_stale_seen, mac_mismatch_seen, blocked_waits);

    finish_test();
  end

endmodule
