// OpenSSL side of the secret-routine testbench: curves, operands and expected results
#include <openssl/bn.h>
#include <openssl/ec.h>
#include <openssl/ecdsa.h>
#include <openssl/objects.h>
#include <svdpi.h>
#include <verilated.h>

#include <cstdint>
#include <cstdio>
#include <random>
#include <vector>

namespace {

constexpr int kValueWords32 = 24;  // bit [767:0]

struct Curve {
  EC_GROUP* group = nullptr;
  BIGNUM* p = nullptr;
  BIGNUM* a = nullptr;
  BIGNUM* b = nullptr;
  BIGNUM* n = nullptr;
  BIGNUM* h = nullptr;
  BIGNUM* rp = nullptr;  // 2^(64 wp) mod p
  BIGNUM* rn = nullptr;  // 2^(64 wn) mod n
  int words_p = 0;
  int words_n = 0;
  bool binary = false;
  std::vector<int> poly;  // exponents from the top, as BN_GF2m_poly2arr gives them
};

Curve g_curve;
BN_CTX* g_ctx = nullptr;
std::mt19937_64 g_random(20261220);

// Signing operands and expected values of the current case
BIGNUM* g_k = nullptr;
BIGNUM* g_d = nullptr;
BIGNUM* g_beta = nullptr;
BIGNUM* g_e = nullptr;
BIGNUM* g_lambda = nullptr;
BIGNUM* g_px = nullptr;
BIGNUM* g_py = nullptr;
BIGNUM* g_kx = nullptr;
BIGNUM* g_ky = nullptr;

BN_CTX* ctx() {
  if (!g_ctx) g_ctx = BN_CTX_new();
  return g_ctx;
}

BIGNUM* fresh(BIGNUM*& slot) {
  if (!slot) slot = BN_new();
  return slot;
}

void to_sv(const BIGNUM* value, svBitVecVal* out) {
  for (int i = 0; i < kValueWords32; i++) out[i] = 0;
  int bits = BN_num_bits(value);
  for (int b = 0; b < bits && b < 32 * kValueWords32; b++) {
    if (BN_is_bit_set(value, b)) out[b / 32] |= 1u << (b % 32);
  }
}

// A register read back, up to a word count. Chunks above the word count are never written by
// the units and keep whatever the register file held.
void from_sv(const svBitVecVal* in, BIGNUM* value, int words) {
  BN_zero(value);
  for (int b = 0; b < 64 * words; b++) {
    if (in[b / 32] >> (b % 32) & 1) BN_set_bit(value, b);
  }
}

// Uniform value in [low, modulus - 1] from the seeded generator
void random_below(BIGNUM* out, const BIGNUM* modulus, int low) {
  int bits = BN_num_bits(modulus);
  do {
    BN_zero(out);
    for (int b = 0; b < bits; b++) {
      if (g_random() & 1) BN_set_bit(out, b);
    }
  } while (BN_cmp(out, modulus) >= 0 || (low > 0 && BN_is_zero(out)));
}

// x R mod p, the Montgomery form the microcode works in. Binary fields use the plain form.
void to_mont_p(const BIGNUM* x, BIGNUM* out) {
  if (g_curve.binary) {
    BN_copy(out, x);
  } else {
    BN_mod_mul(out, x, g_curve.rp, g_curve.p, ctx());
  }
}

// 2^m on a binary field: the bound of field elements, and what set-up puts on the bus for p
void field_power(BIGNUM* out) {
  BN_zero(out);
  BN_set_bit(out, g_curve.poly[0]);
}

}  // namespace

extern "C" {

// Curve by OpenSSL short name. Returns 0 when OpenSSL does not know it.
int sc_curve(const char* name, int* words_p, int* words_n, int* a_minus_3, int* binary) {
  int nid = OBJ_sn2nid(name);
  if (nid == NID_undef) nid = EC_curve_nist2nid(name);
  if (nid == NID_undef) return 0;
  if (g_curve.group) EC_GROUP_free(g_curve.group);
  g_curve.group = EC_GROUP_new_by_curve_name(nid);
  if (!g_curve.group) return 0;
  g_curve.binary = EC_GROUP_get_field_type(g_curve.group) == NID_X9_62_characteristic_two_field;
  EC_GROUP_get_curve(g_curve.group, fresh(g_curve.p), fresh(g_curve.a), fresh(g_curve.b), ctx());
  BN_copy(fresh(g_curve.n), EC_GROUP_get0_order(g_curve.group));
  BN_copy(fresh(g_curve.h), EC_GROUP_get0_cofactor(g_curve.group));
  if (g_curve.binary) {
    int arr[8];
    int count = BN_GF2m_poly2arr(g_curve.p, arr, 8);
    g_curve.poly.assign(arr, arr + count);
    g_curve.words_p = (g_curve.poly[0] + 63) / 64;
  } else {
    g_curve.words_p = (BN_num_bits(g_curve.p) + 63) / 64;
  }
  g_curve.words_n = (BN_num_bits(g_curve.n) + 63) / 64;
  BIGNUM* r = fresh(g_curve.rp);
  BN_zero(r);
  if (!g_curve.binary) {
    BN_set_bit(r, 64 * g_curve.words_p);
    BN_mod(r, r, g_curve.p, ctx());
  }
  r = fresh(g_curve.rn);
  BN_zero(r);
  BN_set_bit(r, 64 * g_curve.words_n);
  BN_mod(r, r, g_curve.n, ctx());
  BIGNUM* minus3 = BN_new();
  BN_sub(minus3, g_curve.p, g_curve.a);
  *a_minus_3 = !g_curve.binary && BN_is_word(minus3, 3);
  BN_free(minus3);
  *words_p = g_curve.words_p;
  *words_n = g_curve.words_n;
  *binary = g_curve.binary;
  return 1;
}

// Polynomial of the current binary curve, x^m + x^k3 [+ x^k2 + x^k1] + 1
void sc_curve_poly(int* m, int* k1, int* k2, int* k3, int* pentanomial) {
  *m = *k1 = *k2 = *k3 = *pentanomial = 0;
  if (!g_curve.binary) return;
  const std::vector<int>& t = g_curve.poly;
  *m = t[0];
  *k3 = t[1];
  if (t.size() == 6) {
    *k2 = t[2];
    *k1 = t[3];
    *pentanomial = 1;
  }
}

// Word of p (sel 0, 2^m on a binary field), n (sel 1) or h (sel 2)
long long sc_modulus_word(int sel, int index) {
  BIGNUM* m = BN_new();
  if (sel == 0 && g_curve.binary) {
    field_power(m);
  } else {
    BN_copy(m, sel == 0 ? g_curve.p : sel == 1 ? g_curve.n : g_curve.h);
  }
  unsigned long long word = 0;
  for (int b = 63; b >= 0; b--) word = word << 1 | (unsigned)BN_is_bit_set(m, 64 * index + b);
  BN_free(m);
  return (long long)word;
}

// Bit length of the inversion exponent's modulus (p, or m on a binary field) or of n
int sc_bits(int sel) {
  if (sel == 0 && g_curve.binary) return g_curve.poly[0];
  return BN_num_bits(sel == 0 ? g_curve.p : g_curve.n);
}

// Set-up constants r0 to r5: R, a R, b R, 3 b R, R^2 mod p and R^2 mod n
void sc_constant(int index, svBitVecVal* value) {
  BIGNUM* out = BN_new();
  if (g_curve.binary && index < 5) {
    // 1, a and b in field form, the prime-only slots left zero
    if (index == 0) BN_one(out);
    if (index == 1) BN_copy(out, g_curve.a);
    if (index == 2) BN_copy(out, g_curve.b);
    to_sv(out, value);
    BN_free(out);
    return;
  }
  switch (index) {
    case 0: BN_copy(out, g_curve.rp); break;
    case 1: to_mont_p(g_curve.a, out); break;
    case 2: to_mont_p(g_curve.b, out); break;
    case 3: {
      BIGNUM* b3 = BN_new();
      BN_mul_word(BN_copy(b3, g_curve.b), 3);
      BN_mod(b3, b3, g_curve.p, ctx());
      to_mont_p(b3, out);
      BN_free(b3);
      break;
    }
    case 4: BN_mod_mul(out, g_curve.rp, g_curve.rp, g_curve.p, ctx()); break;
    default: BN_mod_mul(out, g_curve.rn, g_curve.rn, g_curve.n, ctx()); break;
  }
  to_sv(out, value);
  BN_free(out);
}

long long sc_random_word() { return (long long)g_random(); }

// New case: k, d and beta in [1, n - 1], lambda a nonzero field element, a point P (G or a
// random multiple of G) and a digest e of bitlen(n) bits. kind 1 takes e = 2^bitlen(n) - 1,
// kind 2 takes k = n - 1, kind 3 takes k = 1, and kind 4 adds the point of order two
// (0, sqrt(b)) of a binary curve to P.
void sc_new_case(int use_generator, int kind) {
  random_below(fresh(g_k), g_curve.n, 1);
  random_below(fresh(g_d), g_curve.n, 1);
  random_below(fresh(g_beta), g_curve.n, 1);
  if (g_curve.binary) {
    BIGNUM* bound = BN_new();
    field_power(bound);
    random_below(fresh(g_lambda), bound, 1);
    BN_free(bound);
  } else {
    random_below(fresh(g_lambda), g_curve.p, 1);
  }
  BIGNUM* e = fresh(g_e);
  BN_zero(e);
  for (int b = 0; b < BN_num_bits(g_curve.n); b++) {
    if (kind == 1 || (g_random() & 1)) BN_set_bit(e, b);
  }
  if (kind == 2) BN_sub(g_k, g_curve.n, BN_value_one());
  if (kind == 3) BN_one(g_k);

  EC_POINT* point = EC_POINT_new(g_curve.group);
  if (use_generator) {
    EC_POINT_copy(point, EC_GROUP_get0_generator(g_curve.group));
  } else {
    BIGNUM* m = BN_new();
    random_below(m, g_curve.n, 1);
    EC_POINT_mul(g_curve.group, point, m, nullptr, nullptr, ctx());
    BN_free(m);
  }
  if (kind == 4 && g_curve.binary) {
    EC_POINT* order_two = EC_POINT_new(g_curve.group);
    BIGNUM* zero = BN_new();
    BIGNUM* root = BN_new();
    BN_zero(zero);
    BN_GF2m_mod_sqrt(root, g_curve.b, g_curve.p, ctx());
    EC_POINT_set_affine_coordinates(g_curve.group, order_two, zero, root, ctx());
    if (EC_POINT_is_on_curve(g_curve.group, order_two, ctx()) != 1) {
      std::printf("order-two point not on the curve\n");
    }
    EC_POINT_add(g_curve.group, point, point, order_two, ctx());
    EC_POINT_free(order_two);
    BN_free(zero);
    BN_free(root);
  }
  EC_POINT_get_affine_coordinates(g_curve.group, point, fresh(g_px), fresh(g_py), ctx());
  EC_POINT* result = EC_POINT_new(g_curve.group);
  EC_POINT_mul(g_curve.group, result, nullptr, point, g_k, ctx());
  EC_POINT_get_affine_coordinates(g_curve.group, result, fresh(g_kx), fresh(g_ky), ctx());
  EC_POINT_free(result);
  EC_POINT_free(point);
}

// Operands of the current case, sel: 0 k, 1 d, 2 beta, 3 e, 4 lambda, 5 and 6 the x and y of P
// in the microcode's form
void sc_operand(int sel, svBitVecVal* value) {
  BIGNUM* out = BN_new();
  switch (sel) {
    case 0: BN_copy(out, g_k); break;
    case 1: BN_copy(out, g_d); break;
    case 2: BN_copy(out, g_beta); break;
    case 3: BN_copy(out, g_e); break;
    case 4: BN_copy(out, g_lambda); break;
    case 5: to_mont_p(g_px, out); break;
    default: to_mont_p(g_py, out); break;
  }
  to_sv(out, value);
  BN_free(out);
}

// Affine k P, plain
int sc_check_point(const svBitVecVal* x, const svBitVecVal* y) {
  BIGNUM* gx = BN_new();
  BIGNUM* gy = BN_new();
  from_sv(x, gx, g_curve.words_p);
  from_sv(y, gy, g_curve.words_p);
  int ok = BN_cmp(gx, g_kx) == 0 && BN_cmp(gy, g_ky) == 0;
  if (!ok) {
    char* want = BN_bn2hex(g_kx);
    char* got = BN_bn2hex(gx);
    std::printf("k P: x %s, expected %s\n", got, want);
    OPENSSL_free(want);
    OPENSSL_free(got);
  }
  BN_free(gx);
  BN_free(gy);
  return ok;
}

// r = x(k P) mod n
int sc_check_r(const svBitVecVal* r) {
  BIGNUM* got = BN_new();
  BIGNUM* want = BN_new();
  from_sv(r, got, g_curve.words_n);
  BN_nnmod(want, g_kx, g_curve.n, ctx());
  int ok = BN_cmp(got, want) == 0;
  if (!ok) {
    char* want_hex = BN_bn2hex(want);
    char* got_hex = BN_bn2hex(got);
    std::printf("r: %s, expected %s\n", got_hex, want_hex);
    OPENSSL_free(want_hex);
    OPENSSL_free(got_hex);
  }
  BN_free(got);
  BN_free(want);
  return ok;
}

// s against k^-1 (e + r d) mod n, and the signature (r, s) against OpenSSL's verification
// with Q = d G. Returns 1 for the formula, 2 for the verification, 3 for both.
int sc_check_s(const svBitVecVal* r_value, const svBitVecVal* s_value) {
  BIGNUM* r = BN_new();
  BIGNUM* s = BN_new();
  BIGNUM* want = BN_new();
  BIGNUM* kinv = BN_new();
  from_sv(r_value, r, g_curve.words_n);
  from_sv(s_value, s, g_curve.words_n);
  BN_mod_mul(want, r, g_d, g_curve.n, ctx());
  BN_mod_add(want, want, g_e, g_curve.n, ctx());
  BN_mod_inverse(kinv, g_k, g_curve.n, ctx());
  BN_mod_mul(want, want, kinv, g_curve.n, ctx());
  int result = BN_cmp(want, s) == 0 ? 1 : 0;

  // The digest of bitlen(n) bits as big-endian bytes, which OpenSSL truncates the same way
  int bits = BN_num_bits(g_curve.n);
  int bytes = (bits + 7) / 8;
  std::vector<unsigned char> digest(bytes);
  BIGNUM* shifted = BN_new();
  BN_lshift(shifted, g_e, 8 * bytes - bits);
  BN_bn2binpad(shifted, digest.data(), bytes);
  EC_KEY* key = EC_KEY_new();
  EC_KEY_set_group(key, g_curve.group);
  EC_POINT* q = EC_POINT_new(g_curve.group);
  EC_POINT_mul(g_curve.group, q, g_d, nullptr, nullptr, ctx());
  EC_KEY_set_public_key(key, q);
  ECDSA_SIG* sig = ECDSA_SIG_new();
  ECDSA_SIG_set0(sig, BN_dup(r), BN_dup(s));
  if (ECDSA_do_verify(digest.data(), bytes, sig, key) == 1) result |= 2;
  ECDSA_SIG_free(sig);
  EC_POINT_free(q);
  EC_KEY_free(key);
  BN_free(shifted);
  BN_free(r);
  BN_free(s);
  BN_free(want);
  BN_free(kinv);
  return result;
}

}  // extern "C"

// $finish without Verilator's own message, so the verdict stays the log's last line
void vl_finish(const char* filename, int linenum, const char* hier) {
  (void)filename;
  (void)linenum;
  (void)hier;
  Verilated::threadContextp()->gotFinish(true);
}
