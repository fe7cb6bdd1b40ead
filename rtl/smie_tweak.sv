module smie_tweak
  import smie_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // granted operations
    input logic      optable_tweak_grant_valid,
    input smie_ctx_t optable_tweak_grant,

    // key copy
    output logic                  tweak_keystore_rd_en,
    output logic [    SLOT_W-1:0] tweak_keystore_rd_slot,
    // the row holds {k2, k1} and the tweak uses k1 only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [KEY_PAIR_W-1:0] keystore_tweak_rd_key,
    /* verilator lint_on UNUSEDSIGNAL */

    // tweak ram read port
    input  logic                    mac_tweak_rd_en,
    input  logic      [   OP_W-1:0] mac_tweak_rd_op,
    output logic      [BLOCK_W-1:0] tweak_mac_rd_tweak,
    output smie_ctx_t               tweak_mac_rd_ctx,

    // outputs by operation type
    output logic      tweak_dnport_ar_valid,
    output smie_ctx_t tweak_dnport_ar,
    output logic      tweak_wpath_wtag_valid,
    output smie_ctx_t tweak_wpath_wtag
);

  typedef struct packed {
    logic [BLOCK_W-1:0] tweak;
    smie_ctx_t          ctx;
  } tweak_entry_t;

  // key read
  logic      key_valid_s1_q;
  smie_ctx_t key_ctx_s1_q;

  assign tweak_keystore_rd_en   = optable_tweak_grant_valid;
  assign tweak_keystore_rd_slot = optable_tweak_grant.slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_valid_s1_q <= 1'b0;
    end else begin
      key_valid_s1_q <= optable_tweak_grant_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (optable_tweak_grant_valid) begin
      key_ctx_s1_q <= optable_tweak_grant;
    end
  end

  // tweak input is the byte address, little endian in bytes 0 to 7
  logic [BLOCK_W-1:0] tweak_input_s1;
  logic [  KEY_W-1:0] key_k1_s1;

  assign tweak_input_s1 = BLOCK_W'({key_ctx_s1_q.line, LINE_OFFSET_W'(0)});
  assign key_k1_s1 = keystore_tweak_rd_key[KEY_W-1:0];

  // round stages, stage r holds the state after round r
  logic      [  AES_ROUNDS:1]              round_valid_q;
  logic      [  AES_ROUNDS:1][BLOCK_W-1:0] round_state_q;
  logic      [AES_ROUNDS-1:1][  KEY_W-1:0] round_key_q;
  smie_ctx_t [  AES_ROUNDS:1]              round_ctx_q;

  for (genvar r = 1; r <= AES_ROUNDS; r++) begin : g_round
    logic                    stage_valid;
    logic      [BLOCK_W-1:0] stage_state;
    logic      [  KEY_W-1:0] stage_key;
    smie_ctx_t               stage_ctx;
    logic      [BLOCK_W-1:0] next_state;
    logic      [  KEY_W-1:0] next_key;

    // whitening rides in the first stage
    if (r == 1) begin : g_first
      assign stage_valid = key_valid_s1_q;
      assign stage_state = tweak_input_s1 ^ key_k1_s1;
      assign stage_key   = key_k1_s1;
      assign stage_ctx   = key_ctx_s1_q;
    end else begin : g_next
      assign stage_valid = round_valid_q[r-1];
      assign stage_state = round_state_q[r-1];
      assign stage_key   = round_key_q[r-1];
      assign stage_ctx   = round_ctx_q[r-1];
    end

    smie_aes_key_step #(
        .ROUND(r)
    ) u_key_step (
        .key_in (stage_key),
        .key_out(next_key)
    );

    smie_aes_round #(
        .LAST(r == AES_ROUNDS)
    ) u_round (
        .round_state_in (stage_state),
        .round_key      (next_key),
        .round_state_out(next_state)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        round_valid_q[r] <= 1'b0;
      end else begin
        round_valid_q[r] <= stage_valid;
      end
    end

    always_ff @(posedge clk) begin
      if (stage_valid) begin
        round_state_q[r] <= next_state;
        round_ctx_q[r]   <= stage_ctx;
      end
    end

    if (r < AES_ROUNDS) begin : g_key
      always_ff @(posedge clk) begin
        if (stage_valid) begin
          round_key_q[r] <= next_key;
        end
      end
    end
  end

  // tweak ram, indexed by op
  logic         done_valid;
  smie_ctx_t    done_ctx;
  tweak_entry_t ram_wr_entry;
  tweak_entry_t ram_rd_entry;

  assign done_valid = round_valid_q[AES_ROUNDS];
  assign done_ctx = round_ctx_q[AES_ROUNDS];
  assign ram_wr_entry = '{tweak: round_state_q[AES_ROUNDS], ctx: done_ctx};

  smie_ram_1r1w #(
      .DEPTH(NUM_OPS),
      .WIDTH($bits(tweak_entry_t))
  ) u_tweak_ram (
      .clk    (clk),
      .wr_en  (done_valid),
      .wr_addr(done_ctx.op),
      .wr_data(ram_wr_entry),
      .rd_en  (mac_tweak_rd_en),
      .rd_addr(mac_tweak_rd_op),
      .rd_data(ram_rd_entry)
  );

  assign tweak_mac_rd_tweak = ram_rd_entry.tweak;
  assign tweak_mac_rd_ctx = ram_rd_entry.ctx;

  // hand off by operation type
  assign tweak_dnport_ar_valid = done_valid & op_is_read_type(done_ctx.kind);
  assign tweak_dnport_ar = done_ctx;
  assign tweak_wpath_wtag_valid = done_valid & ~op_is_read_type(done_ctx.kind);
  assign tweak_wpath_wtag = done_ctx;

endmodule
