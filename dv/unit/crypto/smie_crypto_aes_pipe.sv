module smie_crypto_aes_pipe
  import smie_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_valid,
    input  logic [  KEY_W-1:0] in_key,
    input  logic [BLOCK_W-1:0] in_plain,
    output logic               out_valid,
    output logic [BLOCK_W-1:0] out_cipher
);

  logic [  AES_ROUNDS:1]              round_valid_q;
  logic [  AES_ROUNDS:1][BLOCK_W-1:0] round_state_q;
  logic [AES_ROUNDS-1:1][  KEY_W-1:0] round_key_q;

  for (genvar r = 1; r <= AES_ROUNDS; r++) begin : g_round
    logic               stage_valid;
    logic [BLOCK_W-1:0] stage_state;
    logic [  KEY_W-1:0] stage_key;
    logic [BLOCK_W-1:0] next_state;
    logic [  KEY_W-1:0] next_key;

    // whitening rides in the first stage, as in the tweak and mac pipelines
    if (r == 1) begin : g_first
      assign stage_valid = in_valid;
      assign stage_state = in_plain ^ in_key;
      assign stage_key   = in_key;
    end else begin : g_next
      assign stage_valid = round_valid_q[r-1];
      assign stage_state = round_state_q[r-1];
      assign stage_key   = round_key_q[r-1];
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

  assign out_valid  = round_valid_q[AES_ROUNDS];
  assign out_cipher = round_state_q[AES_ROUNDS];

endmodule
