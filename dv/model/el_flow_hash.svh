// ============================================================================
// el_flow_hash.svh : bucket hash and fingerprint of a canonical key
// ============================================================================

class el_flow_hash;
  static function bit [31:0] rotate(bit [31:0] value, int amount);
    return (value << amount) | (value >> (32 - amount));
  endfunction

  static function bit [31:0] mix(bit [31:0] a, bit [31:0] b, bit [31:0] k);
    return rotate((a ^ k) + b, 11) ^ rotate(b, 19);
  endfunction

  static function bit [31:0] fin(bit [31:0] x, bit [31:0] k, int first, int second);
    return (x ^ rotate(x, first)) + (rotate(x, second) ^ k);
  endfunction

  static function bit [31:0] lane(bit [319:0] key, bit [31:0] seed, bit [31:0] constant);
    bit [31:0] node [8] = '{32'h6A09E667, 32'hBB67AE85, 32'h3C6EF372, 32'hA54FF53A,
                            32'h510E527F, 32'h9B05688C, 32'h1F83D9AB, 32'h5BE0CD19};
    bit [31:0] t = seed ^ constant;
    bit [31:0] a [5];
    bit [31:0] b0, b1, c0, d, e;
    for (int j = 0; j < 5; j++) a[j] = mix(key[64*j+:32], key[64*j+32+:32], t ^ node[j]);
    b0 = mix(a[0], a[1], t ^ node[5]);
    b1 = mix(a[2], a[3], t ^ node[6]);
    c0 = mix(b0, b1, t ^ node[7]);
    d  = mix(c0, a[4], t);
    e  = fin(d, t, 7, 22);
    return fin(e, ~t, 13, 26);
  endfunction

  // second bucket offset of a fingerprint
  static function bit [22:0] offset(bit [47:0] fingerprint, int flows_log2);
    bit [22:0] mask = 23'((1 << (flows_log2 - 1)) - 1);
    bit [22:0] value = (fingerprint[22:0] ^ fingerprint[46:24]) & mask;
    return value == 0 ? 23'd1 : value;
  endfunction

  static function void buckets(bit [319:0] key, bit [31:0] seed_low, bit [31:0] seed_high,
                               int flows_log2, output bit [22:0] first, output bit [22:0] second,
                               output bit [47:0] fingerprint);
    bit [22:0] mask = 23'((1 << (flows_log2 - 1)) - 1);
    bit [31:0] low  = lane(key, seed_high, 32'h71374491);
    bit [31:0] high = lane(key, seed_high, 32'hB5C0FBCF);
    bit [31:0] hash = lane(key, seed_low, 32'h0);
    fingerprint = {high[15:0], low};
    first       = hash[22:0] & mask;
    second      = first ^ offset(fingerprint, flows_log2);
  endfunction
endclass
