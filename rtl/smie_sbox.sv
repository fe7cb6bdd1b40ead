module smie_sbox #(
    parameter int unsigned BYTES = 16
) (
    input  logic [8*BYTES-1:0] sbox_in,
    output logic [8*BYTES-1:0] sbox_out
);

  // Every gate below works on all bytes at once. Each 32-bit plane holds one bit of every byte,
  // byte 4q + k at bit 8k + q, and the bits in between are don't-care values that are masked off
  // at the output. The packing is wiring only and keeps the simulation to one word per gate.
  localparam int unsigned LANES_W = 32;
  localparam int unsigned WORDS = BYTES / 4;
  localparam logic [LANES_W-1:0] LANE_LSB = 32'h0101_0101;

  if (BYTES % 4 != 0 || WORDS > 8) begin : g_bytes_check
    $error("smie_sbox takes a multiple of 4 bytes, at most 32");
  end

  typedef logic [LANES_W-1:0] lanes_t;
  typedef logic [3:0][LANES_W-1:0] nibble_t;

  // GF(2^4) modulo x^4 + x + 1
  function automatic nibble_t gf16_mul(nibble_t a, nibble_t b);
    lanes_t  p0;
    lanes_t  p1;
    lanes_t  p2;
    lanes_t  p3;
    lanes_t  p4;
    lanes_t  p5;
    lanes_t  p6;
    nibble_t c;
    p0   = a[0] & b[0];
    p1   = (a[0] & b[1]) ^ (a[1] & b[0]);
    p2   = (a[0] & b[2]) ^ (a[1] & b[1]) ^ (a[2] & b[0]);
    p3   = ((a[0] & b[3]) ^ (a[1] & b[2])) ^ ((a[2] & b[1]) ^ (a[3] & b[0]));
    p4   = (a[1] & b[3]) ^ (a[2] & b[2]) ^ (a[3] & b[1]);
    p5   = (a[2] & b[3]) ^ (a[3] & b[2]);
    p6   = a[3] & b[3];
    c[0] = p0 ^ p4;
    c[1] = p1 ^ (p4 ^ p5);
    c[2] = p2 ^ (p5 ^ p6);
    c[3] = p3 ^ p6;
    return c;
  endfunction

  function automatic nibble_t gf16_inv(nibble_t a);
    lanes_t  a01;
    lanes_t  a02;
    lanes_t  a12;
    lanes_t  a03;
    lanes_t  a13;
    lanes_t  a23;
    lanes_t  a012;
    lanes_t  a123;
    lanes_t  a013;
    lanes_t  a023;
    nibble_t c;
    a01  = a[0] & a[1];
    a02  = a[0] & a[2];
    a12  = a[1] & a[2];
    a03  = a[0] & a[3];
    a13  = a[1] & a[3];
    a23  = a[2] & a[3];
    a012 = a01 & a[2];
    a123 = a12 & a[3];
    a013 = a01 & a[3];
    a023 = a02 & a[3];
    c[0] = ((a[0] ^ a[1]) ^ (a[2] ^ a[3])) ^ ((a02 ^ a12) ^ (a012 ^ a123));
    c[1] = (a01 ^ a02) ^ (a12 ^ a[3]) ^ (a13 ^ a013);
    c[2] = (a01 ^ a[2]) ^ (a02 ^ a[3]) ^ (a03 ^ a023);
    c[3] = ((a[1] ^ a[2]) ^ (a[3] ^ a03)) ^ ((a13 ^ a23) ^ a123);
    return c;
  endfunction

  // bit planes
  lanes_t [7:0] in_bit;

  always_comb begin
    for (int unsigned b = 0; b < 8; b++) begin
      in_bit[b] = '0;
      for (int unsigned q = 0; q < WORDS; q++) begin
        in_bit[b] = in_bit[b] | (((sbox_in[LANES_W*q+:LANES_W] >> b) & LANE_LSB) << q);
      end
    end
  end

  // into GF((2^4)^2) over x^4 + x + 1 with y^2 = y + 0xe, where the byte 0x02 maps to 0x39
  lanes_t  in_67;
  lanes_t  in_23;
  lanes_t  in_57;
  nibble_t field_low;
  nibble_t field_high;

  assign in_67 = in_bit[6] ^ in_bit[7];
  assign in_23 = in_bit[2] ^ in_bit[3];
  assign in_57 = in_bit[5] ^ in_bit[7];
  assign field_low[0] = in_bit[0] ^ in_bit[1] ^ in_bit[6];
  assign field_low[1] = in_23 ^ in_67;
  assign field_low[2] = in_bit[2] ^ in_bit[4] ^ in_bit[7];
  assign field_low[3] = in_bit[1] ^ in_bit[2] ^ in_67;
  assign field_high[0] = in_23 ^ (in_bit[1] ^ in_57);
  assign field_high[1] = (in_bit[1] ^ in_bit[4]) ^ (in_bit[5] ^ in_bit[6]);
  assign field_high[2] = in_23;
  assign field_high[3] = in_57;

  // norm: high^2 * 0xe + high * low + low^2
  nibble_t norm_product;
  nibble_t norm_linear;
  nibble_t norm;
  lanes_t  high_01;
  lanes_t  high_01_low_3;

  assign norm_product = gf16_mul(field_high, field_low);
  assign high_01 = field_high[0] ^ field_high[1];
  assign high_01_low_3 = high_01 ^ field_low[3];
  assign norm_linear[0] = (field_high[1] ^ field_high[2]) ^ (field_low[0] ^ field_low[2]);
  assign norm_linear[1] = field_high[0] ^ field_low[2];
  assign norm_linear[2] = high_01_low_3 ^ (field_high[3] ^ field_low[1]);
  assign norm_linear[3] = high_01_low_3;
  assign norm = norm_product ^ norm_linear;

  // inverse
  nibble_t norm_inv;
  nibble_t field_sum;
  nibble_t inv_low;
  nibble_t inv_high;

  assign norm_inv  = gf16_inv(norm);
  assign field_sum = field_high ^ field_low;
  assign inv_high  = gf16_mul(field_high, norm_inv);
  assign inv_low   = gf16_mul(field_sum, norm_inv);

  // back to the polynomial basis with the affine map folded in, 0x63 by inversion
  lanes_t [7:0] out_bit;
  lanes_t       inv_01;
  lanes_t       inv_27;
  lanes_t       inv_127;

  assign inv_01 = inv_low[0] ^ inv_low[1];
  assign inv_27 = inv_low[2] ^ inv_high[3];
  assign inv_127 = inv_low[1] ^ inv_27;
  assign out_bit[0] = ~(inv_01 ^ (inv_high[1] ^ inv_high[2]));
  assign out_bit[1] = ~(inv_low[0] ^ inv_high[3]);
  assign out_bit[2] = (inv_01 ^ inv_low[2]) ^ (inv_high[0] ^ inv_high[1]);
  assign out_bit[3] = inv_01;
  assign out_bit[4] = (inv_low[0] ^ inv_low[3]) ^ (inv_high[0] ^ inv_27);
  assign out_bit[5] = ~(inv_127 ^ inv_low[3]);
  assign out_bit[6] = ~(inv_high[0] ^ inv_high[1] ^ inv_high[3]);
  assign out_bit[7] = inv_127;

  // repack bytes
  always_comb begin
    for (int unsigned q = 0; q < WORDS; q++) begin
      sbox_out[LANES_W*q+:LANES_W] = '0;
      for (int unsigned b = 0; b < 8; b++) begin
        sbox_out[LANES_W*q+:LANES_W] = sbox_out[LANES_W*q+:LANES_W]
            | (((out_bit[b] >> q) & LANE_LSB) << b);
      end
    end
  end

endmodule
