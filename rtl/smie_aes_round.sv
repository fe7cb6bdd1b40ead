module smie_aes_round
  import smie_pkg::*;
#(
    parameter bit LAST = 1'b0
) (
    input  logic [BLOCK_W-1:0] round_state_in,
    input  logic [  KEY_W-1:0] round_key,
    output logic [BLOCK_W-1:0] round_state_out
);

  localparam int unsigned STATE_BYTES = BLOCK_W / 8;
  localparam int unsigned ROWS = 4;
  localparam logic [BLOCK_W-1:0] BYTE_MSB = {STATE_BYTES{8'h80}};
  localparam logic [BLOCK_W-1:0] BYTE_LOW7 = {STATE_BYTES{8'h7f}};
  localparam logic [BLOCK_W-1:0] COLUMN_LOW3 = {ROWS{32'h00ff_ffff}};

  // rows of each column moved up by one, byte (c, r) takes byte (c, r + 1)
  function automatic logic [BLOCK_W-1:0] rotate_rows(logic [BLOCK_W-1:0] state);
    return ((state >> 8) & COLUMN_LOW3) | ((state << 24) & ~COLUMN_LOW3);
  endfunction

  // multiply every byte by x
  function automatic logic [BLOCK_W-1:0] xtime(logic [BLOCK_W-1:0] state);
    logic [BLOCK_W-1:0] carry;
    carry = (state & BYTE_MSB) >> 7;
    return ((state & BYTE_LOW7) << 1) ^ carry ^ (carry << 1) ^ (carry << 3) ^ (carry << 4);
  endfunction

  // sub bytes
  logic [BLOCK_W-1:0] substituted;

  smie_sbox #(
      .BYTES(STATE_BYTES)
  ) u_sbox (
      .sbox_in (round_state_in),
      .sbox_out(substituted)
  );

  // shift rows, byte (c, r) takes byte (c + r, r)
  logic [BLOCK_W-1:0] shifted;

  for (genvar c = 0; c < ROWS; c++) begin : g_column
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      assign shifted[8*(ROWS*c+r)+:8] = substituted[8*(ROWS*((c+r)%ROWS)+r)+:8];
    end
  end

  // mix columns and add round key
  if (LAST) begin : g_last
    assign round_state_out = shifted ^ round_key;
  end else begin : g_mix
    logic [BLOCK_W-1:0] pair_sum;
    logic [BLOCK_W-1:0] rest;

    // 2a0 + 3a1 + a2 + a3 = x(a0 + a1) + a1 + (a2 + a3)
    assign pair_sum = shifted ^ rotate_rows(shifted);
    assign rest = (rotate_rows(shifted) ^ round_key) ^ rotate_rows(rotate_rows(pair_sum));
    assign round_state_out = xtime(pair_sum) ^ rest;
  end

endmodule
