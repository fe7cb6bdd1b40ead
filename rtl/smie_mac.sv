module smie_mac
  import smie_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // inputs in priority order
    input  logic         wpath_mac_merge_valid,
    input  smie_mac_in_t wpath_mac_merge,
    output logic         mac_wpath_merge_ready,
    input  logic         dnport_mac_rline_valid,
    input  smie_mac_in_t dnport_mac_rline,
    output logic         mac_dnport_rline_ready,
    input  logic         wpath_mac_wtag_valid,
    input  smie_mac_in_t wpath_mac_wtag,
    output logic         mac_wpath_wtag_ready,

    // key copy
    input  logic                             keystore_mac_block,
    output logic                             mac_keystore_rd_en,
    output logic [    SLOT_W-1:0]            mac_keystore_rd_slot,
    input  logic [KEY_PAIR_W-1:0]            keystore_mac_rd_key,
    input  logic [ NUM_SLOTS-1:0][GEN_W-1:0] keystore_mac_slot_gen,

    // tweak ram
    output logic                    mac_tweak_rd_en,
    output logic      [   OP_W-1:0] mac_tweak_rd_op,
    input  logic      [BLOCK_W-1:0] tweak_mac_rd_tweak,
    input  smie_ctx_t               tweak_mac_rd_ctx,

    // result
    output logic          mac_out_valid,
    output smie_mac_out_t mac_out
);

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [TAG_W-1:0]  stored_tag;
    logic              dn_err;
    logic              merged;
  } mac_line_t;

  typedef struct packed {
    smie_ctx_t ctx;
    mac_line_t line;
  } mac_side_t;

  // IEEE 1619 doubling, the vector read as a little-endian integer
  function automatic logic [BLOCK_W-1:0] times_x(logic [BLOCK_W-1:0] value);
    return {value[BLOCK_W-2:0], 1'b0} ^ (value[BLOCK_W-1] ? BLOCK_W'(8'h87) : '0);
  endfunction

  function automatic logic [SYN_W-1:0] tag_popcount(logic [TAG_W-1:0] bits);
    logic [ TAG_W/2-1:0][1:0] count2;
    logic [ TAG_W/4-1:0][2:0] count4;
    logic [ TAG_W/8-1:0][3:0] count8;
    logic [TAG_W/16-1:0][4:0] count16;
    logic [TAG_W/32-1:0][5:0] count32;
    for (int unsigned i = 0; i < TAG_W / 2; i++) begin
      count2[i] = {1'b0, bits[2*i]} + {1'b0, bits[2*i+1]};
    end
    for (int unsigned i = 0; i < TAG_W / 4; i++) begin
      count4[i] = {1'b0, count2[2*i]} + {1'b0, count2[2*i+1]};
    end
    for (int unsigned i = 0; i < TAG_W / 8; i++) begin
      count8[i] = {1'b0, count4[2*i]} + {1'b0, count4[2*i+1]};
    end
    for (int unsigned i = 0; i < TAG_W / 16; i++) begin
      count16[i] = {1'b0, count8[2*i]} + {1'b0, count8[2*i+1]};
    end
    for (int unsigned i = 0; i < TAG_W / 32; i++) begin
      count32[i] = {1'b0, count16[2*i]} + {1'b0, count16[2*i+1]};
    end
    return {1'b0, count32[0]} + {1'b0, count32[1]};
  endfunction

  // Input select. A merge goes first, and returned lines and write tags offered together take
  // turns, because returned lines can fill the input for as long as reads are granted while each
  // write tag holds a write-tag credit.
  logic input_accept_s0;
  logic input_wtag_s0;
  logic input_both_s0;
  logic wtag_turn_q;
  smie_mac_in_t input_line_s0;

  assign input_both_s0 = wpath_mac_wtag_valid & dnport_mac_rline_valid;
  assign input_wtag_s0 = wpath_mac_wtag_valid & (~dnport_mac_rline_valid | wtag_turn_q);

  assign mac_wpath_merge_ready = ~keystore_mac_block;
  assign mac_wpath_wtag_ready = ~keystore_mac_block & ~wpath_mac_merge_valid
      & (~dnport_mac_rline_valid | wtag_turn_q);
  assign mac_dnport_rline_ready = ~keystore_mac_block & ~wpath_mac_merge_valid
      & ~(wpath_mac_wtag_valid & wtag_turn_q);

  assign input_accept_s0 = ~keystore_mac_block
      & (wpath_mac_merge_valid | dnport_mac_rline_valid | wpath_mac_wtag_valid);

  always_comb begin
    if (wpath_mac_merge_valid) begin
      input_line_s0 = wpath_mac_merge;
    end else if (input_wtag_s0) begin
      input_line_s0 = wpath_mac_wtag;
    end else begin
      input_line_s0 = dnport_mac_rline;
    end
  end

  // turn flips only when both were offered and one was taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wtag_turn_q <= 1'b0;
    end else if (input_both_s0 && !keystore_mac_block && !wpath_mac_merge_valid) begin
      wtag_turn_q <= ~wtag_turn_q;
    end
  end

  // key and tweak reads
  assign mac_keystore_rd_en = input_accept_s0;
  assign mac_keystore_rd_slot = input_line_s0.slot;
  assign mac_tweak_rd_en = input_accept_s0;
  assign mac_tweak_rd_op = input_line_s0.op;

  logic      line_valid_s1_q;
  mac_line_t line_s1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid_s1_q <= 1'b0;
    end else begin
      line_valid_s1_q <= input_accept_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (input_accept_s0) begin
      line_s1_q <= '{
          data: input_line_s0.data,
          stored_tag: input_line_s0.stored_tag,
          dn_err: input_line_s0.dn_err,
          merged: input_line_s0.merged
      };
    end
  end

  // lane whitening, B_i ^ T*x^i ^ K1, rides in the first block stage
  logic      [     KEY_W-1:0]              key_k1_s1;
  logic      [     KEY_W-1:0]              key_k2_s1;
  logic      [NUM_BLOCKS-1:0][BLOCK_W-1:0] lane_mask_s1;
  logic      [NUM_BLOCKS-1:0][BLOCK_W-1:0] lane_input_s1;
  mac_side_t                               side_s1;

  assign key_k1_s1 = keystore_mac_rd_key[KEY_W-1:0];
  assign key_k2_s1 = keystore_mac_rd_key[KEY_PAIR_W-1:KEY_W];
  assign side_s1 = '{ctx: tweak_mac_rd_ctx, line: line_s1_q};

  assign lane_mask_s1[0] = tweak_mac_rd_tweak;
  for (genvar i = 1; i < NUM_BLOCKS; i++) begin : g_lane_mask
    assign lane_mask_s1[i] = times_x(lane_mask_s1[i-1]);
  end

  for (genvar i = 0; i < NUM_BLOCKS; i++) begin : g_lane_input
    assign lane_input_s1[i] = line_s1_q.data[BLOCK_W*i+:BLOCK_W] ^ lane_mask_s1[i] ^ key_k1_s1;
  end

  // block rounds under k1, one key chain shared by the four lanes
  logic      [  AES_ROUNDS:1]                              block_valid_q;
  logic      [  AES_ROUNDS:1][NUM_BLOCKS-1:0][BLOCK_W-1:0] block_state_q;
  logic      [AES_ROUNDS-1:1][     KEY_W-1:0]              block_key_q;
  logic      [  AES_ROUNDS:1][     KEY_W-1:0]              block_k2_q;
  mac_side_t [  AES_ROUNDS:1]                              block_side_q;

  for (genvar r = 1; r <= AES_ROUNDS; r++) begin : g_block
    logic                                    stage_valid;
    logic      [NUM_BLOCKS-1:0][BLOCK_W-1:0] stage_state;
    logic      [     KEY_W-1:0]              stage_key;
    logic      [     KEY_W-1:0]              stage_k2;
    mac_side_t                               stage_side;
    logic      [NUM_BLOCKS-1:0][BLOCK_W-1:0] next_state;
    logic      [     KEY_W-1:0]              next_key;

    if (r == 1) begin : g_first
      assign stage_valid = line_valid_s1_q;
      assign stage_state = lane_input_s1;
      assign stage_key = key_k1_s1;
      assign stage_k2 = key_k2_s1;
      assign stage_side = side_s1;
    end else begin : g_next
      assign stage_valid = block_valid_q[r-1];
      assign stage_state = block_state_q[r-1];
      assign stage_key = block_key_q[r-1];
      assign stage_k2 = block_k2_q[r-1];
      assign stage_side = block_side_q[r-1];
    end

    smie_aes_key_step #(
        .ROUND(r)
    ) u_key_step (
        .key_in (stage_key),
        .key_out(next_key)
    );

    for (genvar i = 0; i < NUM_BLOCKS; i++) begin : g_lane
      smie_aes_round #(
          .LAST(r == AES_ROUNDS)
      ) u_round (
          .round_state_in (stage_state[i]),
          .round_key      (next_key),
          .round_state_out(next_state[i])
      );
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        block_valid_q[r] <= 1'b0;
      end else begin
        block_valid_q[r] <= stage_valid;
      end
    end

    always_ff @(posedge clk) begin
      if (stage_valid) begin
        block_state_q[r] <= next_state;
        block_k2_q[r] <= stage_k2;
        block_side_q[r] <= stage_side;
      end
    end

    if (r < AES_ROUNDS) begin : g_key
      always_ff @(posedge clk) begin
        if (stage_valid) begin
          block_key_q[r] <= next_key;
        end
      end
    end
  end

  // final rounds under k2, the lane sum and whitening ride in the first stage
  logic      [   BLOCK_W-1:0]              lane_sum;
  logic      [AES_ROUNDS-1:1]              final_valid_q;
  logic      [AES_ROUNDS-1:1][BLOCK_W-1:0] final_state_q;
  logic      [AES_ROUNDS-1:1][  KEY_W-1:0] final_key_q;
  mac_side_t [AES_ROUNDS-1:1]              final_side_q;
  logic      [     TAG_W-1:0]              last_tag;
  mac_side_t                               last_side;
  logic                                    last_valid;

  assign lane_sum = (block_state_q[AES_ROUNDS][0] ^ block_state_q[AES_ROUNDS][1])
      ^ (block_state_q[AES_ROUNDS][2] ^ block_state_q[AES_ROUNDS][3]);

  for (genvar f = 1; f <= AES_ROUNDS; f++) begin : g_final
    logic                    stage_valid;
    logic      [BLOCK_W-1:0] stage_state;
    logic      [  KEY_W-1:0] stage_key;
    mac_side_t               stage_side;
    // the tag keeps bytes 0 to 7 of the last round only
    /* verilator lint_off UNUSEDSIGNAL */
    logic      [BLOCK_W-1:0] next_state;
    /* verilator lint_on UNUSEDSIGNAL */
    logic      [  KEY_W-1:0] next_key;

    if (f == 1) begin : g_first
      assign stage_valid = block_valid_q[AES_ROUNDS];
      assign stage_state = lane_sum ^ block_k2_q[AES_ROUNDS];
      assign stage_key   = block_k2_q[AES_ROUNDS];
      assign stage_side  = block_side_q[AES_ROUNDS];
    end else begin : g_next
      assign stage_valid = final_valid_q[f-1];
      assign stage_state = final_state_q[f-1];
      assign stage_key   = final_key_q[f-1];
      assign stage_side  = final_side_q[f-1];
    end

    smie_aes_key_step #(
        .ROUND(f)
    ) u_key_step (
        .key_in (stage_key),
        .key_out(next_key)
    );

    smie_aes_round #(
        .LAST(f == AES_ROUNDS)
    ) u_round (
        .round_state_in (stage_state),
        .round_key      (next_key),
        .round_state_out(next_state)
    );

    if (f < AES_ROUNDS) begin : g_stage
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          final_valid_q[f] <= 1'b0;
        end else begin
          final_valid_q[f] <= stage_valid;
        end
      end

      always_ff @(posedge clk) begin
        if (stage_valid) begin
          final_state_q[f] <= next_state;
          final_key_q[f]   <= next_key;
          final_side_q[f]  <= stage_side;
        end
      end
    end else begin : g_last
      assign last_valid = stage_valid;
      assign last_tag   = next_state[TAG_W-1:0];
      assign last_side  = stage_side;
    end
  end

  // tag is bytes 0 to 7 of the last round, compare, generation and syndrome beside it
  logic          [TAG_W-1:0] last_diff;
  logic                      last_gen_ok;
  logic                      out_valid_q;
  smie_mac_out_t             out_q;

  assign last_diff   = last_tag ^ last_side.line.stored_tag;
  assign last_gen_ok = last_side.ctx.gen == keystore_mac_slot_gen[last_side.ctx.slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= last_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (last_valid) begin
      out_q <= '{
          ctx: last_side.ctx,
          data: last_side.line.data,
          tag: last_tag,
          stored_tag: last_side.line.stored_tag,
          tag_equal: ~|last_diff,
          gen_ok: last_gen_ok,
          dn_err: last_side.line.dn_err,
          merged: last_side.line.merged,
          syndrome: tag_popcount(last_diff)
      };
    end
  end

  assign mac_out_valid = out_valid_q;
  assign mac_out = out_q;

endmodule
