// Layout harness of one AES pipeline stage. The stage registers and the key step feeding every
// lane's round match a g_block stage of smie_mac (four lanes) or a stage of smie_tweak and
// smie_search_aes (one lane).
module smie_syn_aes_stage
  import smie_pkg::*;
#(
    parameter int unsigned ROUND = 1,
    parameter int unsigned LANES = NUM_BLOCKS
) (
    input logic clk,
    input logic rst_n,

    input logic                          src_stage_valid,
    input logic [LANES-1:0][BLOCK_W-1:0] src_stage_state,
    input logic [KEY_W-1:0]              src_stage_key,

    output logic                          stage_dst_valid_q,
    output logic [LANES-1:0][BLOCK_W-1:0] stage_dst_state_q,
    output logic [KEY_W-1:0]              stage_dst_key_q
);

  // previous stage registers
  logic                          stage_valid_q;
  logic [LANES-1:0][BLOCK_W-1:0] stage_state_q;
  logic [KEY_W-1:0]              stage_key_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= src_stage_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (src_stage_valid) begin
      stage_state_q <= src_stage_state;
      stage_key_q   <= src_stage_key;
    end
  end

  // key step and rounds
  logic [LANES-1:0][BLOCK_W-1:0] next_state;
  logic [KEY_W-1:0]              next_key;

  smie_aes_key_step #(
      .ROUND(ROUND)
  ) u_key_step (
      .key_in (stage_key_q),
      .key_out(next_key)
  );

  for (genvar i = 0; i < LANES; i++) begin : g_lane
    smie_aes_round #(
        .LAST(ROUND == AES_ROUNDS)
    ) u_round (
        .round_state_in (stage_state_q[i]),
        .round_key      (next_key),
        .round_state_out(next_state[i])
    );
  end

  // next stage registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_dst_valid_q <= 1'b0;
    end else begin
      stage_dst_valid_q <= stage_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid_q) begin
      stage_dst_state_q <= next_state;
      stage_dst_key_q   <= next_key;
    end
  end

endmodule
