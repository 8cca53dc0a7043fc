// RS(10,8) syndromes of a stored DRAM word, for checking what the controller wrote

typedef enum int {
  CW_CLEAN,
  CW_CORRECTABLE,
  CW_BAD  // uncorrectable or poisoned
} cmb_cw_class_e;

class cmb_tb_ecc;
  static function byte unsigned gf_mul(byte unsigned a, byte unsigned b);
    byte unsigned p;
    p = 0;
    for (int i = 0; i < 8; i++) begin
      if (b[0]) p ^= a;
      b >>= 1;
      a = a[7] ? byte'((a << 1) ^ 8'h1D) : byte'(a << 1);
    end
    return p;
  endfunction

  static function byte unsigned alpha_pow(int j);
    byte unsigned v;
    v = 1;
    for (int i = 0; i < j; i++) v = gf_mul(v, 8'h02);
    return v;
  endfunction

  // Symbol j of codeword k, from the symbol mapping of each build
  static function byte unsigned symbol(bit edge_build, logic [639:0] word, int k, int j);
    byte unsigned s;
    if (!edge_build) begin
      int device;
      device = (j >= 2) ? j - 2 : 8 + j;
      s[3:0] = word[40*(2*k)+4*device+:4];
      s[7:4] = word[40*(2*k+1)+4*device+:4];
    end else if (j < 2) begin
      s = word[40*(2*k+j)+32+:8];
    end else begin
      s = word[40*(2*k+(j-2)/4)+8*((j-2)%4)+:8];
    end
    return s;
  endfunction

  static function cmb_cw_class_e classify(bit edge_build, logic [639:0] word, int k);
    byte unsigned s0;
    byte unsigned s1;
    s0 = 0;
    s1 = 0;
    for (int j = 0; j < 10; j++) begin
      byte unsigned c;
      c = symbol(edge_build, word, k, j);
      s0 ^= c;
      s1 ^= gf_mul(c, alpha_pow(j));
    end
    if (s0 == 0 && s1 == 0) return CW_CLEAN;
    if (s0 != 0) for (int j = 0; j < 10; j++) if (s1 == gf_mul(alpha_pow(j), s0)) return CW_CORRECTABLE;
    return CW_BAD;
  endfunction

  // Line byte i sits in beat i/4, DQ byte i mod 4
  static function bit [511:0] line_data(logic [639:0] word);
    bit [511:0] d;
    for (int i = 0; i < 64; i++) d[8*i+:8] = word[40*(i/4)+8*(i%4)+:8];
    return d;
  endfunction
endclass
