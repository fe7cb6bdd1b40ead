module smie_search_aes
  import smie_pkg::*;
#(
    parameter int unsigned SIDE_W = 1
) (
    input logic clk,
    input logic rst_n,

    // flush drops every block in flight, wipe clears the round keys
    input logic aes_flush,
    input logic aes_wipe,

    input  logic               in_valid,
    input  logic [BLOCK_W-1:0] in_plain,
    input  logic [  KEY_W-1:0] in_key,
    input  logic [ SIDE_W-1:0] in_side,
    output logic               out_valid,
    output logic [BLOCK_W-1:0] out_state,
    output logic [ SIDE_W-1:0] out_side,
    output logic               aes_busy
);

  // stage r holds the state after round r, the round keys ride beside it
  logic [  AES_ROUNDS:1]              round_valid_q;
  logic [  AES_ROUNDS:1][BLOCK_W-1:0] round_state_q;
  logic [AES_ROUNDS-1:1][  KEY_W-1:0] round_key_q;
  logic [  AES_ROUNDS:1][ SIDE_W-1:0] round_side_q;

  for (genvar r = 1; r <= AES_ROUNDS; r++) begin : g_round
    logic               stage_valid;
    logic [BLOCK_W-1:0] stage_state;
    logic [  KEY_W-1:0] stage_key;
    logic [ SIDE_W-1:0] stage_side;
    logic [BLOCK_W-1:0] next_state;
    logic [  KEY_W-1:0] next_key;

    // whitening rides in the first stage
    if (r == 1) begin : g_first
      assign stage_valid = in_valid;
      assign stage_state = in_plain ^ in_key;
      assign stage_key   = in_key;
      assign stage_side  = in_side;
    end else begin : g_next
      assign stage_valid = round_valid_q[r-1];
      assign stage_state = round_state_q[r-1];
      assign stage_key   = round_key_q[r-1];
      assign stage_side  = round_side_q[r-1];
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
        round_valid_q[r] <= stage_valid & ~aes_flush;
      end
    end

    always_ff @(posedge clk) begin
      if (stage_valid) begin
        round_state_q[r] <= next_state;
        round_side_q[r]  <= stage_side;
      end
    end

    if (r < AES_ROUNDS) begin : g_key
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          round_key_q[r] <= '0;
        end else if (aes_wipe) begin
          round_key_q[r] <= '0;
        end else if (stage_valid) begin
          round_key_q[r] <= next_key;
        end
      end
    end
  end

  assign out_valid = round_valid_q[AES_ROUNDS];
  assign out_state = round_state_q[AES_ROUNDS];
  assign out_side  = round_side_q[AES_ROUNDS];
  assign aes_busy  = |round_valid_q;

endmodule
