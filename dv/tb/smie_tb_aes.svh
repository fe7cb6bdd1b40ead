// byte n of a 128-bit vector sits in bits [8n+7:8n], as in the rtl
typedef bit [127:0] smie_blk_t;

class smie_aes;
  static byte unsigned sbox[256];
  static bit sbox_ready = 1'b0;

  static function byte unsigned xtime(byte unsigned b);
    return byte'((b << 1) ^ ((b & 8'h80) != 0 ? 8'h1b : 8'h00));
  endfunction

  static function byte unsigned gmul(byte unsigned a, byte unsigned b);
    byte unsigned p = 0;
    for (int i = 0; i < 8; i++) begin
      if (b[0]) p ^= a;
      a = xtime(a);
      b = b >> 1;
    end
    return p;
  endfunction

  // multiplicative inverse by x^254, then the affine map
  static function void build_sbox();
    for (int x = 0; x < 256; x++) begin
      byte unsigned inv = 1;
      byte unsigned s;
      for (int k = 0; k < 254; k++) inv = gmul(inv, byte'(x));
      if (x == 0) inv = 0;
      s = inv;
      for (int r = 1; r < 5; r++) s ^= byte'((inv << r) | (inv >> (8 - r)));
      sbox[x] = s ^ 8'h63;
    end
    sbox_ready = 1'b1;
  endfunction

  static function void expand(input smie_blk_t key, output smie_blk_t rk[11]);
    bit [31:0] w[44];
    byte unsigned rcon = 8'h01;
    if (!sbox_ready) build_sbox();
    for (int i = 0; i < 4; i++) w[i] = key[32*i+:32];
    for (int i = 4; i < 44; i++) begin
      bit [31:0] t = w[i-1];
      if (i % 4 == 0) begin
        t = {t[7:0], t[31:8]};
        for (int j = 0; j < 4; j++) t[8*j+:8] = sbox[t[8*j+:8]];
        t[7:0] ^= rcon;
        rcon = xtime(rcon);
      end
      w[i] = w[i-4] ^ t;
    end
    for (int r = 0; r < 11; r++) rk[r] = {w[4*r+3], w[4*r+2], w[4*r+1], w[4*r]};
  endfunction

  static function smie_blk_t encrypt_rk(const ref smie_blk_t rk[11], input smie_blk_t in);
    byte unsigned s[16];
    byte unsigned t[16];
    smie_blk_t v = in ^ rk[0];
    for (int n = 0; n < 16; n++) s[n] = v[8*n+:8];
    for (int r = 1; r < 11; r++) begin
      // sub bytes and shift rows
      for (int c = 0; c < 4; c++)
      for (int row = 0; row < 4; row++) t[4*c+row] = sbox[s[4*((c+row)%4)+row]];

      // mix columns
      if (r != 10) begin
        for (int c = 0; c < 4; c++) begin
          byte unsigned a0 = t[4*c], a1 = t[4*c+1], a2 = t[4*c+2], a3 = t[4*c+3];
          byte unsigned all = a0 ^ a1 ^ a2 ^ a3;
          s[4*c]   = a0 ^ all ^ xtime(a0 ^ a1);
          s[4*c+1] = a1 ^ all ^ xtime(a1 ^ a2);
          s[4*c+2] = a2 ^ all ^ xtime(a2 ^ a3);
          s[4*c+3] = a3 ^ all ^ xtime(a3 ^ a0);
        end
      end else begin
        s = t;
      end

      for (int n = 0; n < 16; n++) s[n] ^= rk[r][8*n+:8];
    end
    for (int n = 0; n < 16; n++) v[8*n+:8] = s[n];
    return v;
  endfunction

  static function smie_blk_t encrypt(smie_blk_t key, smie_blk_t in);
    smie_blk_t rk[11];
    expand(key, rk);
    return encrypt_rk(rk, in);
  endfunction

  // ieee 1619 doubling, byte 0 least significant
  static function smie_blk_t double_tweak(smie_blk_t t);
    smie_blk_t d = t << 1;
    if (t[127]) d[7:0] ^= 8'h87;
    return d;
  endfunction

  static function bit [63:0] line_tag(const ref smie_blk_t rk1[11], const ref smie_blk_t rk2[11],
                                      input bit [33:0] line, input bit [511:0] data);
    smie_blk_t t;
    smie_blk_t sum = '0;
    t = encrypt_rk(rk1, smie_blk_t'({line, 6'b0}));
    for (int i = 0; i < 4; i++) begin
      sum ^= encrypt_rk(rk1, data[128*i+:128] ^ t);
      t = double_tweak(t);
    end
    t = encrypt_rk(rk2, sum);
    return t[63:0];
  endfunction
endclass
