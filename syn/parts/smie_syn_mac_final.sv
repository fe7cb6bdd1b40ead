// Layout harness of the first and last final stages of smie_mac (f1 and f10) with their rounds,
// key steps and side registers. The registers that f1 loads are the ones that f10 reads, which
// leaves out the rounds of f2 to f9. The lane sum, whitening, tag compare, popcount and
// generation check sit in smie_mac as expressions and a function, not in a module, so they are
// restated here and must be kept equal to smie_mac.
module smie_syn_mac_final
  import smie_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                    src_block_valid,
    input logic      [NUM_BLOCKS-1:0][BLOCK_W-1:0] src_block_state,
    input logic      [     KEY_W-1:0]              src_block_k2,
    input smie_ctx_t                               src_block_ctx,
    input logic      [    DATA_W-1:0]              src_block_data,
    input logic      [     TAG_W-1:0]              src_block_stored_tag,
    input logic                                    src_block_dn_err,
    input logic                                    src_block_merged,

    input logic [NUM_SLOTS-1:0][GEN_W-1:0] keystore_mac_slot_gen,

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

  // last block stage registers
  logic                                    block_valid_q;
  logic      [NUM_BLOCKS-1:0][BLOCK_W-1:0] block_state_q;
  logic      [     KEY_W-1:0]              block_k2_q;
  mac_side_t                               block_side_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_valid_q <= 1'b0;
    end else begin
      block_valid_q <= src_block_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (src_block_valid) begin
      block_state_q <= src_block_state;
      block_k2_q <= src_block_k2;
      block_side_q <= '{
          ctx: src_block_ctx,
          line: '{
              data: src_block_data,
              stored_tag: src_block_stored_tag,
              dn_err: src_block_dn_err,
              merged: src_block_merged
          }
      };
    end
  end

  // f1, lane sum, whitening with k2 and round 1
  logic [BLOCK_W-1:0] lane_sum;
  logic [BLOCK_W-1:0] first_state;
  logic [BLOCK_W-1:0] first_next_state;
  logic [  KEY_W-1:0] first_next_key;

  assign lane_sum = (block_state_q[0] ^ block_state_q[1]) ^ (block_state_q[2] ^ block_state_q[3]);
  assign first_state = lane_sum ^ block_k2_q;

  smie_aes_key_step #(
      .ROUND(1)
  ) u_first_key_step (
      .key_in (block_k2_q),
      .key_out(first_next_key)
  );

  smie_aes_round #(
      .LAST(1'b0)
  ) u_first_round (
      .round_state_in (first_state),
      .round_key      (first_next_key),
      .round_state_out(first_next_state)
  );

  // final stage registers, written by f1 and read by f10
  logic                    final_valid_q;
  logic      [BLOCK_W-1:0] final_state_q;
  logic      [  KEY_W-1:0] final_key_q;
  mac_side_t               final_side_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_valid_q <= 1'b0;
    end else begin
      final_valid_q <= block_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (block_valid_q) begin
      final_state_q <= first_next_state;
      final_key_q   <= first_next_key;
      final_side_q  <= block_side_q;
    end
  end

  // f10, round 10 into the tag compare, generation check and syndrome
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BLOCK_W-1:0] last_state;
  logic [  KEY_W-1:0] last_key;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [  TAG_W-1:0] last_tag;
  logic [  TAG_W-1:0] last_diff;
  logic               last_gen_ok;

  smie_aes_key_step #(
      .ROUND(AES_ROUNDS)
  ) u_last_key_step (
      .key_in (final_key_q),
      .key_out(last_key)
  );

  smie_aes_round #(
      .LAST(1'b1)
  ) u_last_round (
      .round_state_in (final_state_q),
      .round_key      (last_key),
      .round_state_out(last_state)
  );

  assign last_tag = last_state[TAG_W-1:0];
  assign last_diff = last_tag ^ final_side_q.line.stored_tag;
  assign last_gen_ok = final_side_q.ctx.gen == keystore_mac_slot_gen[final_side_q.ctx.slot];

  // output registers
  logic          out_valid_q;
  smie_mac_out_t out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= final_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (final_valid_q) begin
      out_q <= '{
          ctx: final_side_q.ctx,
          data: final_side_q.line.data,
          tag: last_tag,
          stored_tag: final_side_q.line.stored_tag,
          tag_equal: ~|last_diff,
          gen_ok: last_gen_ok,
          dn_err: final_side_q.line.dn_err,
          merged: final_side_q.line.merged,
          syndrome: tag_popcount(last_diff)
      };
    end
  end

  assign mac_out_valid = out_valid_q;
  assign mac_out = out_q;

endmodule
