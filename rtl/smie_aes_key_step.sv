module smie_aes_key_step
  import smie_pkg::*;
#(
    parameter int unsigned ROUND = 1
) (
    input  logic [KEY_W-1:0] key_in,
    output logic [KEY_W-1:0] key_out
);

  localparam int unsigned WORD_W = 32;
  localparam int unsigned WORDS = KEY_W / WORD_W;
  localparam logic [7:0] RCON[AES_ROUNDS] = '{
      8'h01,
      8'h02,
      8'h04,
      8'h08,
      8'h10,
      8'h20,
      8'h40,
      8'h80,
      8'h1b,
      8'h36
  };

  logic [WORD_W-1:0] last_word;
  logic [WORD_W-1:0] rotated;
  logic [WORD_W-1:0] substituted;
  logic [WORD_W-1:0] mixed;

  // rot word, sub word, rcon
  assign last_word = key_in[KEY_W-1-:WORD_W];
  assign rotated   = {last_word[7:0], last_word[WORD_W-1:8]};

  smie_sbox #(
      .BYTES(WORD_W / 8)
  ) u_sbox (
      .sbox_in (rotated),
      .sbox_out(substituted)
  );

  assign mixed = substituted ^ WORD_W'(RCON[ROUND-1]);

  // word j of the next key is mixed ^ w0 ^ ... ^ wj, prefix sums stay off the sbox path
  logic [WORDS-1:0][WORD_W-1:0] prefix;

  assign prefix[0] = key_in[0+:WORD_W];
  for (genvar j = 1; j < WORDS; j++) begin : g_prefix
    assign prefix[j] = prefix[j-1] ^ key_in[WORD_W*j+:WORD_W];
  end

  assign key_out = prefix ^ {WORDS{mixed}};

endmodule
