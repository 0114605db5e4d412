// Arithmetic of the testbench unit models and expected results from OpenSSL
#include <openssl/bn.h>
#include <openssl/ec.h>
#include <openssl/err.h>
#include <openssl/evp.h>
#include <openssl/obj_mac.h>
#include <openssl/objects.h>

#include <cstdint>
#include <cstdio>
#include <cstring>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "svdpi.h"
#include "verilated.h"

namespace {

constexpr int kElemWords32 = 24;  // 768-bit DPI vectors, 576 bits used
constexpr int kRegisters = 32;

// Register numbers, as in ucode/regs.uc
enum Reg {
  kOneP = 0, kAM = 1, kBM = 2, kB3M = 3, kR2P = 4, kR2N = 5,
  kX1 = 6, kY1 = 7, kZ1 = 8, kX2 = 9, kY2 = 10, kZ2 = 11,
  kGx = 18, kGy = 19, kQx = 20, kQy = 21,
  kS0 = 28, kS1 = 29, kS2 = 30, kS3 = 31,
  kInvAcc = 6, kInvIn = 7,
};

// Routine numbers, as in seq_routine_e
enum Routine {
  RtToMontP = 0, RtFromMontP = 1, RtToMontN = 2, RtFromMontN = 3, RtMulP = 4, RtMulN = 5,
  RtMove = 6, RtPointAdd = 7, RtPointDbl = 8, RtInvP = 9, RtInvN = 10,
  RtVerifyScalars = 11, RtJointMul = 12, RtOnCurveP = 13, RtCompareX = 14, RtLadderPrime = 15, RtLadderBinary = 16, RtYRecovery = 17, RtOnCurveB = 18,
  RtJointPrepB = 32, RtJointMulB = 33, RtCompareXB = 34, RtSelfTest = 63,
};

struct BnCtx {
  BN_CTX* ctx = BN_CTX_new();
  ~BnCtx() { BN_CTX_free(ctx); }
};

BN_CTX* ctx() {
  static BnCtx holder;
  return holder.ctx;
}

struct Bn {
  BIGNUM* b;
  Bn() : b(BN_new()) {}
  explicit Bn(uint64_t v) : b(BN_new()) { BN_set_word(b, v); }
  Bn(const Bn& o) : b(BN_dup(o.b)) {}
  Bn& operator=(const Bn& o) {
    BN_copy(b, o.b);
    return *this;
  }
  ~Bn() { BN_free(b); }
};

struct Curve {
  std::string name;
  EC_GROUP* group = nullptr;
  bool binary = false;
  int words_p = 0;
  int words_n = 0;
  Bn p, n, a, b, rp, rn, rp_inv, rn_inv;
  std::vector<int> poly;
};

Curve g_curve;
std::mt19937_64 g_rng(1);
Bn g_in[kRegisters];
bool g_in_set[kRegisters];
Bn g_out[kRegisters];
std::map<int, Bn> g_expect;
std::string g_case;
int g_routine = 0;
int g_secret = 0;
int g_bound = 0;
int g_flags = 0;
Bn g_scalar_share0, g_scalar_share1, g_u1, g_u2;
bool g_expect_infinity = false;
bool g_check_point = false;
std::vector<int> g_flags_seen;
int g_flag_check = 0;  // 1 on-curve, 2 signature compare
bool g_expect_valid = false;
bool g_check_xonly = false;
Bn g_xonly[2];
bool g_xonly_infinity[2];
Bn g_point_x, g_point_y;
int g_next_routine = -1;
int g_next_bound = 0;
bool g_check_lambda = false;
bool g_check_ld = false;  // first point in Lopez-Dahab coordinates
Bn g_prev_z;

// Twisted Edwards curve of the current case, and its checks
struct EdwardsCurve {
  bool active = false;
  Bn d, h, gx, gy;
};

EdwardsCurve g_ed;
bool g_check_edwards = false;
bool g_check_t = false;
Bn g_next_share0, g_next_share1;
Bn g_key;  // unblinded scalar of a ladder case
bool g_next_scalar = false;

// Vector conversion, 32-bit little-endian limbs
void to_bn(const svBitVecVal* v, Bn& out) {
  unsigned char bytes[kElemWords32 * 4];
  for (int i = 0; i < kElemWords32; i++) {
    for (int j = 0; j < 4; j++) bytes[4 * i + j] = (v[i] >> (8 * j)) & 0xff;
  }
  BN_lebin2bn(bytes, sizeof bytes, out.b);
}

void from_bn(const Bn& in, svBitVecVal* v) {
  unsigned char bytes[kElemWords32 * 4];
  if (BN_num_bytes(in.b) > (int)sizeof bytes || BN_is_negative(in.b)) {
    std::printf("ERROR value does not fit an element\n");
    std::memset(bytes, 0, sizeof bytes);
  } else {
    BN_bn2lebinpad(in.b, bytes, sizeof bytes);
  }
  for (int i = 0; i < kElemWords32; i++) {
    v[i] = bytes[4 * i] | bytes[4 * i + 1] << 8 | bytes[4 * i + 2] << 16 |
           (svBitVecVal)bytes[4 * i + 3] << 24;
  }
}

// Test data comes from the seeded generator, so every run sees the same values
Bn rand_bits(int bits, bool top = false) {
  Bn r;
  BN_zero(r.b);
  for (int i = 0; i < bits; i += 64) {
    uint64_t word = g_rng();
    for (int j = 0; j < 64 && i + j < bits; j++) {
      if (word >> j & 1) BN_set_bit(r.b, i + j);
    }
  }
  if (top && bits > 0) BN_set_bit(r.b, bits - 1);
  return r;
}

Bn rand_below(const Bn& m) {
  Bn r;
  do {
    r = rand_bits(BN_num_bits(m.b));
  } while (BN_cmp(r.b, m.b) >= 0);
  return r;
}

Bn mod_mul(const Bn& x, const Bn& y, const Bn& m) {
  Bn r;
  BN_mod_mul(r.b, x.b, y.b, m.b, ctx());
  return r;
}

Bn mod_add(const Bn& x, const Bn& y, const Bn& m) {
  Bn r;
  BN_mod_add(r.b, x.b, y.b, m.b, ctx());
  return r;
}

Bn mod_sub(const Bn& x, const Bn& y, const Bn& m) {
  Bn r;
  BN_mod_sub(r.b, x.b, y.b, m.b, ctx());
  return r;
}

// Field elements in the working representation
Bn to_field(const Bn& x) {
  return g_curve.binary ? x : mod_mul(x, g_curve.rp, g_curve.p);
}

Bn from_field(const Bn& x) {
  return g_curve.binary ? x : mod_mul(x, g_curve.rp_inv, g_curve.p);
}

Bn to_mont_n(const Bn& x) { return mod_mul(x, g_curve.rn, g_curve.n); }

bool bn_eq(const Bn& x, const Bn& y) { return BN_cmp(x.b, y.b) == 0; }

std::string hex(const Bn& x) {
  char* s = BN_bn2hex(x.b);
  std::string r(s);
  OPENSSL_free(s);
  return r;
}

int bit(const Bn& x, int i) { return i >= 0 && BN_is_bit_set(x.b, i) ? 1 : 0; }

void random_point(Bn& x, Bn& y) {
  EC_POINT* pt = EC_POINT_new(g_curve.group);
  Bn k = rand_below(g_curve.n);
  EC_POINT_mul(g_curve.group, pt, k.b, nullptr, nullptr, ctx());
  EC_POINT_get_affine_coordinates(g_curve.group, pt, x.b, y.b, ctx());
  EC_POINT_free(pt);
}

EC_POINT* make_point(const Bn& x, const Bn& y) {
  EC_POINT* pt = EC_POINT_new(g_curve.group);
  EC_POINT_set_affine_coordinates(g_curve.group, pt, x.b, y.b, ctx());
  return pt;
}

void set_expected_point(const EC_POINT* pt) {
  g_check_point = true;
  g_expect_infinity = EC_POINT_is_at_infinity(g_curve.group, pt);
  if (!g_expect_infinity) {
    EC_POINT_get_affine_coordinates(g_curve.group, pt, g_point_x.b, g_point_y.b, ctx());
  }
}

// Projective input with a random Z, in Montgomery form
void load_projective(int rx, int ry, int rz, const Bn& x, const Bn& y, bool infinity) {
  const Bn& p = g_curve.p;
  if (infinity) {
    g_in[rx] = Bn(0);
    g_in[ry] = to_field(rand_below(p));
    g_in[rz] = Bn(0);
  } else {
    Bn z = rand_below(p);
    if (BN_is_zero(z.b)) BN_one(z.b);
    g_in[rx] = to_field(mod_mul(x, z, p));
    g_in[ry] = to_field(mod_mul(y, z, p));
    g_in[rz] = to_field(z);
  }
  g_in_set[rx] = g_in_set[ry] = g_in_set[rz] = true;
}

void load_constants() {
  const Bn& p = g_curve.p;
  Bn three(3), b3;
  BN_mod_mul(b3.b, g_curve.b.b, three.b, p.b, ctx());
  g_in[kOneP] = to_field(Bn(1));
  g_in[kAM] = to_field(g_curve.a);
  g_in[kBM] = to_field(g_curve.b);
  g_in[kB3M] = to_field(b3);
  g_in[kR2P] = mod_mul(g_curve.rp, g_curve.rp, p);
  g_in[kR2N] = mod_mul(g_curve.rn, g_curve.rn, g_curve.n);
  for (int r = 0; r <= kR2N; r++) g_in_set[r] = true;
}

void clear_case() {
  for (int r = 0; r < kRegisters; r++) {
    g_in[r] = rand_below(g_curve.p);
    g_in_set[r] = false;
  }
  g_expect.clear();
  g_flags_seen.clear();
  g_flag_check = 0;
  g_check_xonly = false;
  g_check_point = false;
  g_expect_infinity = false;
  g_secret = 0;
  g_bound = 0;
  g_flags = 0;
  g_next_routine = -1;
  g_next_bound = 0;
  g_check_lambda = false;
  g_check_ld = false;
  g_check_edwards = false;
  g_check_t = false;
  g_next_scalar = false;
  BN_zero(g_scalar_share0.b);
  BN_zero(g_scalar_share1.b);
  BN_zero(g_u1.b);
  BN_zero(g_u2.b);
  load_constants();
}

int a_is_minus3() {
  Bn am3;
  BN_sub(am3.b, g_curve.p.b, Bn(3).b);
  return !g_curve.binary && bn_eq(am3, g_curve.a);
}

int inversion_windows(const Bn& m) { return (BN_num_bits(m.b) + 3) / 4; }

// GF(2^m) arithmetic of the binary test cases
Bn gf_mul(const Bn& x, const Bn& y) {
  Bn r;
  BN_GF2m_mod_mul_arr(r.b, x.b, y.b, g_curve.poly.data(), ctx());
  return r;
}

Bn gf_add(const Bn& x, const Bn& y) {
  Bn r;
  BN_GF2m_add(r.b, x.b, y.b);
  return r;
}

Bn gf_nonzero() {
  Bn r;
  do {
    r = rand_bits(g_curve.poly[0]);
  } while (BN_is_zero(r.b));
  return r;
}

int binary_windows() { return (g_curve.poly[0] + 3) / 4; }

// Affine point to Lopez-Dahab coordinates with a random Z: (x Z, y Z^2, Z)
void load_ld(const Bn& x, const Bn& y) {
  Bn z = gf_nonzero();
  g_in[kX1] = gf_mul(x, z);
  g_in[kY1] = gf_mul(y, gf_mul(z, z));
  g_in[kZ1] = z;
  g_in_set[kX1] = g_in_set[kY1] = g_in_set[kZ1] = true;
}


// Twisted Edwards curves a x^2 + y^2 = 1 + d x^2 y^2, derived from their defining formulas.
// The model below is the affine unified addition law, independent of the microcode's
// extended-coordinate formulas.

enum EdwardsReg { kEt1 = 25, kEt2 = 26 };

Bn mod_inv(const Bn& x, const Bn& m) {
  Bn r;
  if (!BN_mod_inverse(r.b, x.b, m.b, ctx())) BN_zero(r.b);
  return r;
}

Bn mod_neg(const Bn& x) { return mod_sub(Bn(0), x, g_curve.p); }

bool ed_on_curve(const Bn& x, const Bn& y) {
  const Bn& p = g_curve.p;
  Bn x2 = mod_mul(x, x, p), y2 = mod_mul(y, y, p);
  Bn lhs = mod_add(mod_mul(g_curve.a, x2, p), y2, p);
  Bn rhs = mod_add(Bn(1), mod_mul(g_ed.d, mod_mul(x2, y2, p), p), p);
  return bn_eq(lhs, rhs);
}

// (x1, y1) + (x2, y2) = ((x1 y2 + y1 x2) / (1 + d x1 x2 y1 y2), (y1 y2 - a x1 x2) / (1 - d x1 x2 y1 y2))
void ed_add_affine(const Bn& x1, const Bn& y1, const Bn& x2, const Bn& y2, Bn& x3, Bn& y3) {
  const Bn& p = g_curve.p;
  Bn xx = mod_mul(x1, x2, p), yy = mod_mul(y1, y2, p);
  Bn dxy = mod_mul(g_ed.d, mod_mul(xx, yy, p), p);
  Bn xn = mod_add(mod_mul(x1, y2, p), mod_mul(y1, x2, p), p);
  Bn yn = mod_sub(yy, mod_mul(g_curve.a, xx, p), p);
  Bn xd = mod_add(Bn(1), dxy, p), yd = mod_sub(Bn(1), dxy, p);
  if (BN_is_zero(xd.b) || BN_is_zero(yd.b)) std::printf("ERROR Edwards model: exceptional sum\n");
  x3 = mod_mul(xn, mod_inv(xd, p), p);
  y3 = mod_mul(yn, mod_inv(yd, p), p);
}

void ed_mul(const Bn& k, const Bn& x, const Bn& y, Bn& rx, Bn& ry) {
  Bn ax(0), ay(1);
  for (int i = BN_num_bits(k.b) - 1; i >= 0; i--) {
    ed_add_affine(ax, ay, ax, ay, ax, ay);
    if (bit(k, i)) ed_add_affine(ax, ay, x, y, ax, ay);
  }
  rx = ax;
  ry = ay;
}

bool ed_is_identity(const Bn& x, const Bn& y) { return BN_is_zero(x.b) && BN_is_one(y.b); }

// x from y, x^2 = (y^2 - 1) / (d y^2 - a), with the given parity of x. False off the curve.
bool ed_x_from_y(const Bn& y, int odd, Bn& x) {
  const Bn& p = g_curve.p;
  Bn y2 = mod_mul(y, y, p);
  Bn num = mod_sub(y2, Bn(1), p);
  Bn den = mod_sub(mod_mul(g_ed.d, y2, p), g_curve.a, p);
  if (BN_is_zero(den.b)) return false;
  Bn x2 = mod_mul(num, mod_inv(den, p), p);
  Bn r;
  ERR_set_mark();
  bool found = BN_mod_sqrt(r.b, x2.b, p.b, ctx()) != nullptr;
  ERR_pop_to_mark();
  if (!found || !bn_eq(mod_mul(r, r, p), x2)) return false;
  if (BN_is_odd(r.b) != (odd != 0)) r = mod_neg(r);
  x = r;
  return true;
}

void ed_random_any(Bn& x, Bn& y) {
  do {
    y = rand_below(g_curve.p);
  } while (!ed_x_from_y(y, (int)(g_rng() & 1), x));
}

// A point of the order-n subgroup, h times a random point
void ed_random_point(Bn& x, Bn& y) {
  do {
    ed_random_any(x, y);
    ed_mul(g_ed.h, x, y, x, y);
  } while (ed_is_identity(x, y));
}

// A point whose order is exactly the given divisor of h
void ed_torsion_point(int order, Bn& x, Bn& y) {
  for (int tries = 0; tries < 1000; tries++) {
    ed_random_any(x, y);
    ed_mul(g_curve.n, x, y, x, y);
    Bn hx, hy;
    ed_mul(Bn(order), x, y, hx, hy);
    if (!ed_is_identity(hx, hy)) continue;
    bool exact = true;
    for (int q = 2; q < order; q++) {
      if (order % q) continue;
      Bn qx, qy;
      ed_mul(Bn(order / q), x, y, qx, qy);
      if (ed_is_identity(qx, qy)) exact = false;
    }
    if (exact) return;
  }
  std::printf("ERROR no Edwards point of order %d\n", order);
}

// Extended projective input with a random Z, in Montgomery form: (x Z, y Z, Z, x y Z)
void ed_load(int rx, int ry, int rz, int rt, const Bn& x, const Bn& y) {
  const Bn& p = g_curve.p;
  Bn z;
  do {
    z = rand_below(p);
  } while (BN_is_zero(z.b));
  g_in[rx] = to_field(mod_mul(x, z, p));
  g_in[ry] = to_field(mod_mul(y, z, p));
  g_in[rz] = to_field(z);
  g_in_set[rx] = g_in_set[ry] = g_in_set[rz] = true;
  if (rt >= 0) {
    g_in[rt] = to_field(mod_mul(mod_mul(x, y, p), z, p));
    g_in_set[rt] = true;
  }
}

void ed_expect(const Bn& x, const Bn& y, bool with_t) {
  g_check_edwards = true;
  g_check_t = with_t;
  g_point_x = x;
  g_point_y = y;
}

Bn dec(const char* text) {
  Bn r;
  BIGNUM* b = r.b;
  BN_dec2bn(&b, text);
  return r;
}

void ed_words() {
  g_curve.words_p = (BN_num_bits(g_curve.p.b) + 63) / 64;
  g_curve.words_n = (BN_num_bits(g_curve.n.b) + 63) / 64;
  BN_zero(g_curve.rp.b);
  BN_set_bit(g_curve.rp.b, 64 * g_curve.words_p);
  BN_mod(g_curve.rp.b, g_curve.rp.b, g_curve.p.b, ctx());
  BN_zero(g_curve.rn.b);
  BN_set_bit(g_curve.rn.b, 64 * g_curve.words_n);
  BN_mod(g_curve.rn.b, g_curve.rn.b, g_curve.n.b, ctx());
  BN_mod_inverse(g_curve.rp_inv.b, g_curve.rp.b, g_curve.p.b, ctx());
  BN_mod_inverse(g_curve.rn_inv.b, g_curve.rn.b, g_curve.n.b, ctx());
}

// X25519 public key of a private key through OpenSSL, against u = (1 + y) / (1 - y) of the
// clamped scalar times G in the model
bool ed25519_check_x25519() {
  unsigned char priv[32], pub[32], model[32];
  for (int i = 0; i < 32; i++) priv[i] = (unsigned char)g_rng();
  EVP_PKEY* key = EVP_PKEY_new_raw_private_key(EVP_PKEY_X25519, nullptr, priv, sizeof priv);
  size_t len = sizeof pub;
  bool ok = key && EVP_PKEY_get_raw_public_key(key, pub, &len) == 1 && len == 32;
  EVP_PKEY_free(key);
  if (!ok) return false;
  priv[0] &= 248;
  priv[31] &= 127;
  priv[31] |= 64;
  Bn s, x, y;
  BN_lebin2bn(priv, 32, s.b);
  ed_mul(s, g_ed.gx, g_ed.gy, x, y);
  const Bn& p = g_curve.p;
  Bn u = mod_mul(mod_add(Bn(1), y, p), mod_inv(mod_sub(Bn(1), y, p), p), p);
  BN_bn2lebinpad(u.b, model, 32);
  return std::memcmp(model, pub, 32) == 0;
}

// edwards25519 from RFC 8032 section 5.1, or a general-a curve: a = 2, d = -2 over a prime
// p = 7 mod 8 of the given size, the Edwards form of y^2 = x^3 + x, which has p + 1 points.
// p is the first prime from a seeded start with (p + 1) / h prime for a small h.
bool ed_setup(const std::string& name) {
  g_ed = EdwardsCurve();
  g_ed.active = true;
  g_curve.name = name;
  g_curve.binary = false;
  g_curve.poly.clear();
  Bn& p = g_curve.p;
  if (name == "edwards25519") {
    BN_zero(p.b);
    BN_set_bit(p.b, 255);
    BN_sub_word(p.b, 19);
    g_curve.a = mod_sub(Bn(0), Bn(1), p);
    g_ed.d = mod_mul(mod_neg(Bn(121665)), mod_inv(Bn(121666), p), p);
    BN_zero(g_curve.n.b);
    BN_set_bit(g_curve.n.b, 252);
    BN_add(g_curve.n.b, g_curve.n.b, dec("27742317777372353535851937790883648493").b);
    g_ed.h = Bn(8);
    g_ed.gy = mod_mul(Bn(4), mod_inv(Bn(5), p), p);
    if (!ed_x_from_y(g_ed.gy, 0, g_ed.gx)) return false;
  } else {
    int bits = name == "edwards_a2_2w" ? 127 : 300;
    std::mt19937_64 search(bits);
    Bn start;
    for (int i = 0; i < bits; i += 64) {
      uint64_t word = search();
      for (int j = 0; j < 64 && i + j < bits; j++) {
        if (word >> j & 1) BN_set_bit(start.b, i + j);
      }
    }
    BN_set_bit(start.b, bits - 1);
    BN_rshift(start.b, start.b, 3);
    BN_lshift(start.b, start.b, 3);
    BN_add_word(start.b, 7);
    bool found = false;
    for (int tries = 0; tries < 200000 && !found; tries++, BN_add_word(start.b, 8)) {
      for (int h = 8; h <= 64 && !found; h += 8) {
        Bn q, rem, p1;
        BN_add(p1.b, start.b, Bn(1).b);
        BN_div(q.b, rem.b, p1.b, Bn(h).b, ctx());
        if (!BN_is_zero(rem.b) || BN_check_prime(q.b, ctx(), nullptr) != 1) continue;
        if (BN_check_prime(start.b, ctx(), nullptr) != 1) break;
        p = start;
        g_curve.n = q;
        g_ed.h = Bn(h);
        found = true;
      }
    }
    if (!found) return false;
    g_curve.a = Bn(2);
    g_ed.d = mod_neg(Bn(2));
  }
  g_curve.b = g_ed.d;
  ed_words();
  if (name != "edwards25519") ed_random_point(g_ed.gx, g_ed.gy);
  // G on the curve and of order n, h n the group order through a random point
  Bn x, y, rx, ry, hn;
  ed_mul(g_curve.n, g_ed.gx, g_ed.gy, rx, ry);
  if (!ed_on_curve(g_ed.gx, g_ed.gy) || !ed_is_identity(rx, ry)) return false;
  ed_random_any(x, y);
  BN_mul(hn.b, g_ed.h.b, g_curve.n.b, ctx());
  ed_mul(hn, x, y, rx, ry);
  if (!ed_is_identity(rx, ry)) return false;
  if (name == "edwards25519" && !ed25519_check_x25519()) {
    std::printf("ERROR edwards25519 disagrees with OpenSSL's X25519\n");
    return false;
  }
  return true;
}

int ed_flag_a() { return bn_eq(g_curve.a, mod_sub(Bn(0), Bn(1), g_curve.p)); }

// Test cases of the Edwards routines, or -1 for an unknown kind
int ed_case(const std::string& k) {
  const Bn& p = g_curve.p;
  const Bn& n = g_curve.n;
  g_in[kB3M] = to_field(mod_add(g_ed.d, g_ed.d, p));
  g_flags = ed_flag_a();
  Bn x1, y1, x2, y2, rx, ry;
  if (k.rfind("eadd", 0) == 0 || k.rfind("edbl", 0) == 0) {
    // eadd, eadd_same, eadd_neg, eadd_ident1, eadd_ident2, eadd_t2, eadd_t4, eadd_t8,
    // eadd_mixed (a point and a torsion point of order 8 plus itself), edbl, edbl_ident,
    // edbl_t2, edbl_t4, edbl_t8
    ed_random_point(x1, y1);
    ed_random_any(x2, y2);
    std::string v = k.substr(4);
    if (v == "_same") {
      x2 = x1;
      y2 = y1;
    }
    if (v == "_neg") {
      x2 = mod_neg(x1);
      y2 = y1;
    }
    if (v == "_ident1") {
      x1 = Bn(0);
      y1 = Bn(1);
    }
    if (v == "_ident2") {
      x2 = Bn(0);
      y2 = Bn(1);
    }
    if (v == "_t2" || v == "_t4" || v == "_t8") {
      int order = v == "_t2" ? 2 : v == "_t4" ? 4 : 8;
      if (BN_cmp(g_ed.h.b, Bn(order).b) < 0 || BN_mod_word(g_ed.h.b, order) != 0) order = 2;
      ed_torsion_point(order, x2, y2);
      if (k.rfind("edbl", 0) == 0) {
        x1 = x2;
        y1 = y2;
      }
    }
    if (v == "_mixed") {
      Bn tx, ty;
      ed_torsion_point(8, tx, ty);
      ed_add_affine(x1, y1, tx, ty, x2, y2);
      x1 = x2;
      y1 = y2;
    }
    ed_load(kX1, kY1, kZ1, kEt1, x1, y1);
    if (k.rfind("eadd", 0) == 0) {
      ed_load(kX2, kY2, kZ2, kEt2, x2, y2);
      ed_add_affine(x1, y1, x2, y2, rx, ry);
      g_routine = 21;
    } else {
      ed_add_affine(x1, y1, x1, y1, rx, ry);
      g_routine = 22;
    }
    ed_expect(rx, ry, true);
  } else if (k.rfind("eoncurve", 0) == 0) {
    // eoncurve, eoncurve_affine, eoncurve_ident, eoncurve_t8, eoncurve_bad
    ed_random_point(x1, y1);
    if (k == "eoncurve_ident") {
      x1 = Bn(0);
      y1 = Bn(1);
    }
    if (k == "eoncurve_t8") ed_torsion_point(8, x1, y1);
    ed_load(kX1, kY1, kZ1, -1, x1, y1);
    if (k == "eoncurve_affine") {
      g_in[kX1] = to_field(x1);
      g_in[kY1] = to_field(y1);
      g_in[kZ1] = to_field(Bn(1));
    }
    if (k == "eoncurve_bad") g_in[kX1] = mod_add(g_in[kX1], g_in[kZ1], p);
    for (int r : {6, 7, 8, 18, 19, 20, 21, 28, 29, 30, 31}) {
      g_in_set[r] = true;
      g_expect[r] = g_in[r];
    }
    g_flag_check = 1;
    g_expect_valid = k != "eoncurve_bad";
    g_routine = 19;
  } else if (k.rfind("eidentity", 0) == 0) {
    // eidentity (0 : c : c), eidentity_t2 (0 : -c : c), eidentity_point
    Bn c;
    do {
      c = rand_below(p);
    } while (BN_is_zero(c.b));
    g_in[kX1] = Bn(0);
    g_in[kY1] = to_field(k == "eidentity_t2" ? mod_neg(c) : c);
    g_in[kZ1] = to_field(c);
    if (k == "eidentity_point") {
      ed_random_point(x1, y1);
      ed_load(kX1, kY1, kZ1, -1, x1, y1);
    }
    g_in_set[kX1] = g_in_set[kY1] = g_in_set[kZ1] = true;
    g_flag_check = 5;
    g_expect_valid = k == "eidentity";
    g_routine = 35;
  } else if (k.rfind("eladder", 0) == 0 || k == "ecofactor") {
    // eladder (random k on a point with a torsion part), eladder_one, eladder_last (n - 1),
    // eladder_short, eladder_t8 (a point of order 8), eladder_blind (k + t h n with the slot
    // count of a job), ecofactor (h P with the cofactor ladder's shares 0 and h)
    Bn key = rand_below(n);
    if (BN_is_zero(key.b)) BN_one(key.b);
    if (k == "eladder_one") BN_one(key.b);
    if (k == "eladder_last") BN_sub(key.b, n.b, Bn(1).b);
    if (k == "eladder_short") key = rand_bits(20, true);
    ed_random_any(x1, y1);
    if (k == "eladder_t8") ed_torsion_point(8, x1, y1);
    ed_load(kX1, kY1, kZ1, -1, x1, y1);
    if (k == "eladder_one") {
      g_in[kX1] = to_field(x1);
      g_in[kY1] = to_field(y1);
      g_in[kZ1] = to_field(Bn(1));
    }
    Bn lambda;
    do {
      lambda = rand_below(p);
    } while (BN_is_zero(lambda.b));
    g_in[kZ2] = lambda;
    g_in_set[kZ2] = true;
    for (int r : {28, 29, 31}) {
      g_in_set[r] = true;
      g_expect[r] = g_in[r];
    }
    Bn scalar = key;
    g_bound = BN_num_bits(n.b);
    if (k == "eladder_blind") {
      int rw = (g_curve.words_n + 1) / 2 + 1;
      Bn hn, t = rand_bits(64 * rw);
      BN_mul(hn.b, g_ed.h.b, n.b, ctx());
      g_bound = BN_num_bits(hn.b) + 64 * rw;
      BN_mul(t.b, t.b, hn.b, ctx());
      BN_add(scalar.b, key.b, t.b);
    }
    g_secret = 1;
    g_scalar_share0 = rand_bits(g_bound + 1);
    BN_GF2m_add(g_scalar_share1.b, scalar.b, g_scalar_share0.b);
    if (k == "ecofactor") {
      key = g_ed.h;
      g_bound = BN_num_bits(g_ed.h.b);
      BN_zero(g_scalar_share0.b);
      g_scalar_share1 = g_ed.h;
    }
    g_key = key;
    ed_mul(key, x1, y1, rx, ry);
    ed_expect(rx, ry, false);
    g_routine = 20;
  } else if (k.rfind("ejoint", 0) == 0) {
    // ejoint (A with a torsion part), ejoint_same (A = G, so W is the identity), ejoint_zero
    // (S G = k A, a sum at the identity), ejoint_neg (A = -G, W = 2 G), ejoint_verify and
    // ejoint_verify_cof (then RtCompareE on R = S G - k A, with torsion added for the
    // cofactored check)
    Bn s = rand_below(n), key = rand_below(n), ax, ay;
    ed_random_any(ax, ay);
    if (k == "ejoint_same" || k == "ejoint_zero") {
      ax = g_ed.gx;
      ay = g_ed.gy;
    }
    if (k == "ejoint_neg") {
      ax = mod_neg(g_ed.gx);
      ay = g_ed.gy;
    }
    if (k == "ejoint_zero") key = s;
    g_in[18] = to_field(g_ed.gx);
    g_in[19] = to_field(g_ed.gy);
    g_in[20] = to_field(ax);
    g_in[21] = to_field(ay);
    for (int r = 18; r <= 21; r++) g_in_set[r] = true;
    g_u1 = s;
    g_u2 = key;
    Bn sx, sy, kx, ky;
    ed_mul(s, g_ed.gx, g_ed.gy, sx, sy);
    ed_mul(key, mod_neg(ax), ay, kx, ky);
    ed_add_affine(sx, sy, kx, ky, rx, ry);
    g_bound = BN_num_bits(n.b);
    g_routine = 23;
    if (k == "ejoint_verify" || k == "ejoint_verify_cof") {
      Bn r_x = rx, r_y = ry;
      if (k == "ejoint_verify_cof") {
        Bn tx, ty;
        ed_torsion_point(8, tx, ty);
        ed_add_affine(rx, ry, tx, ty, r_x, r_y);
        g_flags |= 2;
        g_next_share0 = g_ed.h;
        BN_zero(g_next_share1.b);
        g_next_scalar = true;
        g_next_bound = BN_num_bits(g_ed.h.b);
      }
      g_in[kS0] = to_field(r_x);
      g_in[kS1] = to_field(r_y);
      g_in_set[kS0] = g_in_set[kS1] = true;
      g_next_routine = 24;
      g_flag_check = k == "ejoint_verify_cof" ? 5 : 4;
      g_expect_valid = true;
    } else {
      for (int r : {28, 29, 30, 31}) {
        g_in_set[r] = true;
        g_expect[r] = g_in[r];
      }
      ed_expect(rx, ry, false);
    }
  } else if (k.rfind("ecompare", 0) == 0 || k.rfind("ecofcompare", 0) == 0) {
    // ecompare (P = R), ecompare_bad (P = R + G), ecompare_t8 (P = R + T8, invalid without
    // the cofactor), ecofcompare, ecofcompare_t8 (valid with it), ecofcompare_bad
    bool cofactored = k.find("cof") != std::string::npos;
    Bn r_x, r_y, px, py;
    ed_random_point(r_x, r_y);
    px = r_x;
    py = r_y;
    std::string v = k.substr(cofactored ? 11 : 8);
    if (v == "_bad") ed_add_affine(r_x, r_y, g_ed.gx, g_ed.gy, px, py);
    if (v == "_t8") {
      Bn tx, ty;
      ed_torsion_point(8, tx, ty);
      ed_add_affine(r_x, r_y, tx, ty, px, py);
    }
    ed_load(kX1, kY1, kZ1, -1, px, py);
    g_in[kS0] = to_field(r_x);
    g_in[kS1] = to_field(r_y);
    g_in_set[kS0] = g_in_set[kS1] = true;
    g_flag_check = cofactored ? 5 : 4;
    g_expect_valid = v == "" || (cofactored && v == "_t8");
    if (cofactored) {
      g_flags |= 2;
      g_scalar_share0 = g_ed.h;
      BN_zero(g_scalar_share1.b);
      g_bound = BN_num_bits(g_ed.h.b);
    }
    g_routine = 24;
  } else if (k.rfind("eeuler", 0) == 0) {
    // eeuler (the curve's a and d), eeuler_bad_a (a nonsquare), eeuler_bad_d (d a square)
    if (k == "eeuler_bad_a") g_in[kAM] = g_in[kBM];
    if (k == "eeuler_bad_d") {
      Bn s;
      do {
        s = rand_below(p);
      } while (BN_is_zero(s.b));
      g_in[kBM] = to_field(mod_mul(s, s, p));
    }
    g_flag_check = 4;
    g_expect_valid = k == "eeuler";
    g_bound = (BN_num_bits(p.b) + 3) / 4;
    g_routine = 36;
  } else {
    return -1;
  }
  return g_routine;
}

// Affine x, y of the first point, and T Z = X Y where the routine leaves T
int ed_check_point() {
  const Bn& p = g_curve.p;
  Bn x = from_field(g_out[kX1]), y = from_field(g_out[kY1]), z = from_field(g_out[kZ1]);
  if (BN_is_zero(z.b)) {
    std::printf("ERROR %s on %s: Z = 0\n", g_case.c_str(), g_curve.name.c_str());
    return 1;
  }
  Bn zi = mod_inv(z, p);
  Bn ax = mod_mul(x, zi, p), ay = mod_mul(y, zi, p);
  int errors = 0;
  if (!bn_eq(ax, g_point_x) || !bn_eq(ay, g_point_y)) {
    std::printf("ERROR %s on %s: got (%s, %s), expected (%s, %s)\n", g_case.c_str(),
                g_curve.name.c_str(), hex(ax).c_str(), hex(ay).c_str(), hex(g_point_x).c_str(),
                hex(g_point_y).c_str());
    errors++;
  }
  if (g_check_t && !bn_eq(mod_mul(from_field(g_out[kEt1]), z, p), mod_mul(x, y, p))) {
    std::printf("ERROR %s on %s: T Z differs from X Y\n", g_case.c_str(), g_curve.name.c_str());
    errors++;
  }
  return errors;
}

}  // namespace

extern "C" {

// Curve set-up by OpenSSL short name
int tb_curve(const char* name, int* words_p, int* words_n, int* binary) {
  g_ed.active = false;
  if (std::string(name).rfind("edwards", 0) == 0) {
    if (g_curve.group) EC_GROUP_free(g_curve.group);
    g_curve.group = nullptr;
    if (!ed_setup(name)) return 0;
    *words_p = g_curve.words_p;
    *words_n = g_curve.words_n;
    *binary = 0;
    return 1;
  }
  int nid = OBJ_sn2nid(name);
  if (nid == NID_undef) nid = EC_curve_nist2nid(name);
  if (nid == NID_undef) return 0;
  if (g_curve.group) EC_GROUP_free(g_curve.group);
  g_curve.group = EC_GROUP_new_by_curve_name(nid);
  if (!g_curve.group) return 0;
  g_curve.name = name;
  EC_GROUP_get_curve(g_curve.group, g_curve.p.b, g_curve.a.b, g_curve.b.b, ctx());
  BN_copy(g_curve.n.b, EC_GROUP_get0_order(g_curve.group));
  g_curve.binary = EC_GROUP_get_field_type(g_curve.group) == NID_X9_62_characteristic_two_field;
  int pbits = g_curve.binary ? BN_num_bits(g_curve.p.b) - 1 : BN_num_bits(g_curve.p.b);
  g_curve.words_p = (pbits + 63) / 64;
  g_curve.words_n = (BN_num_bits(g_curve.n.b) + 63) / 64;
  BN_zero(g_curve.rp.b);
  BN_set_bit(g_curve.rp.b, 64 * g_curve.words_p);
  BN_mod(g_curve.rp.b, g_curve.rp.b, g_curve.p.b, ctx());
  BN_zero(g_curve.rn.b);
  BN_set_bit(g_curve.rn.b, 64 * g_curve.words_n);
  BN_mod(g_curve.rn.b, g_curve.rn.b, g_curve.n.b, ctx());
  if (!g_curve.binary) BN_mod_inverse(g_curve.rp_inv.b, g_curve.rp.b, g_curve.p.b, ctx());
  BN_mod_inverse(g_curve.rn_inv.b, g_curve.rn.b, g_curve.n.b, ctx());
  if (g_curve.binary) {
    // Exponents from the top, ending in 0 and then -1
    int arr[8];
    int count = BN_GF2m_poly2arr(g_curve.p.b, arr, 8);
    g_curve.poly.assign(arr, arr + count);
  }
  *words_p = g_curve.words_p;
  *words_n = g_curve.words_n;
  *binary = g_curve.binary;
  return 1;
}

// Polynomial exponents of the current binary curve, x^m + x^k3 [+ x^k2 + x^k1] + 1
void tb_curve_poly(int* m, int* k1, int* k2, int* k3, int* pentanomial) {
  *m = *k1 = *k2 = *k3 = *pentanomial = 0;
  if (!g_curve.binary) return;
  const std::vector<int>& t = g_curve.poly;
  *m = t[0];
  *k3 = t[1];
  if (t.size() == 6 && t[5] == -1) {
    *k2 = t[2];
    *k1 = t[3];
    *pentanomial = 1;
  }
}

// Word of the field modulus (sel 0) or the group order (sel 1)
long long tb_modulus_word(int sel, int index) {
  const Bn& m = sel ? g_curve.n : g_curve.p;
  unsigned long long word = 0;
  for (int b = 63; b >= 0; b--) word = word << 1 | (unsigned)bit(m, 64 * index + b);
  return (long long)word;
}

// Multiplier model: Montgomery product for prime fields and n, polynomial product otherwise
void tb_mul(int mod_sel, const svBitVecVal* a, const svBitVecVal* b, svBitVecVal* out) {
  Bn x, y, r;
  to_bn(a, x);
  to_bn(b, y);
  if (mod_sel == 0 && g_curve.binary) {
    BN_GF2m_mod_mul_arr(r.b, x.b, y.b, g_curve.poly.data(), ctx());
  } else {
    const Bn& m = mod_sel ? g_curve.n : g_curve.p;
    const Bn& rinv = mod_sel ? g_curve.rn_inv : g_curve.rp_inv;
    BN_mul(r.b, x.b, y.b, ctx());
    BN_mod(r.b, r.b, m.b, ctx());
    r = mod_mul(r, rinv, m);
  }
  from_bn(r, out);
}

// ALU model, operation codes of alu_op_e
void tb_alu(int op, int mod_sel, int select, const svBitVecVal* a, const svBitVecVal* b,
            svBitVecVal* out, svBitVecVal* out2) {
  Bn x, y, r, r2;
  to_bn(a, x);
  to_bn(b, y);
  const Bn& m = mod_sel ? g_curve.n : g_curve.p;
  switch (op) {
    case 0: r = mod_add(x, y, m); break;
    case 1: r = mod_sub(x, y, m); break;
    case 2: r = mod_add(x, x, m); break;
    case 3: BN_GF2m_add(r.b, x.b, y.b); break;
    case 4: BN_GF2m_mod_sqr_arr(r.b, x.b, g_curve.poly.data(), ctx()); break;
    case 5: r = x; break;
    case 6: r = select ? y : x; break;
    case 7:
      r = select ? y : x;
      r2 = select ? x : y;
      break;
    case 8:
      // flags {equal, less, a_zero} as in alu_flags_t
      BN_set_word(r.b, (BN_cmp(x.b, y.b) == 0) << 2 | (BN_cmp(x.b, y.b) < 0) << 1 | BN_is_zero(x.b));
      break;
    default: break;
  }
  from_bn(r, out);
  from_bn(r2, out2);
}

// Scalar register model
void tb_scalar(int mode, int index, int* share0, int* share1, int* public_bits) {
  *share0 = 0;
  *share1 = 0;
  *public_bits = 0;
  switch (mode) {
    case 0:
      *share0 = bit(g_scalar_share0, index);
      *share1 = bit(g_scalar_share1, index);
      break;
    case 1:
      *share0 = bit(g_scalar_share0, index) ^ bit(g_scalar_share0, index + 1);
      *share1 = bit(g_scalar_share1, index) ^ bit(g_scalar_share1, index + 1);
      break;
    case 2:
      *public_bits = bit(g_u1, index) | bit(g_u2, index) << 1;
      break;
    case 3:
    case 4: {
      // p - 2, n - 2, or 2^m - 2 on a binary field
      Bn e;
      if (mode == 3 && g_curve.binary) {
        BN_zero(e.b);
        BN_set_bit(e.b, g_curve.poly[0]);
        BN_sub_word(e.b, 2);
      } else {
        BN_sub(e.b, (mode == 3 ? g_curve.p : g_curve.n).b, Bn(2).b);
      }
      for (int j = 0; j < 4; j++) *public_bits |= bit(e, 4 * index + j) << j;
      break;
    }
    case 5: {
      // (p - 3) / 2 for Euler's criterion
      Bn e;
      BN_sub(e.b, g_curve.p.b, Bn(3).b);
      BN_rshift1(e.b, e.b);
      for (int j = 0; j < 4; j++) *public_bits |= bit(e, 4 * index + j) << j;
      break;
    }
    default: break;
  }
}

// Test cases: set up inputs and expectations, return the routine to call
int tb_case(const char* kind) {
  clear_case();
  g_case = kind;
  const Bn& p = g_curve.p;
  const Bn& n = g_curve.n;
  std::string k(kind);
  if (g_ed.active) {
    if (ed_case(k) < 0) {
      std::printf("ERROR unknown case %s\n", kind);
      return -1;
    }
    return g_routine;
  }
  if (k == "tomontp" || k == "frommontp") {
    bool to = k == "tomontp";
    for (int r = kX1; r <= kZ1; r++) {
      Bn v = rand_below(p);
      g_in[r] = v;
      g_in_set[r] = true;
      g_expect[r] = to ? mod_mul(v, g_curve.rp, p) : mod_mul(v, g_curve.rp_inv, p);
    }
    g_routine = to ? RtToMontP : RtFromMontP;
  } else if (k == "tomontn" || k == "frommontn") {
    bool to = k == "tomontn";
    for (int r = kS0; r <= kS2; r++) {
      Bn v = rand_below(n);
      g_in[r] = v;
      g_in_set[r] = true;
      g_expect[r] = to ? mod_mul(v, g_curve.rn, n) : mod_mul(v, g_curve.rn_inv, n);
    }
    g_routine = to ? RtToMontN : RtFromMontN;
  } else if (k == "mulp" || k == "muln") {
    const Bn& m = k == "mulp" ? p : n;
    const Bn& rinv = k == "mulp" ? g_curve.rp_inv : g_curve.rn_inv;
    Bn x = rand_below(m), y = rand_below(m);
    g_in[kS1] = x;
    g_in[kS2] = y;
    g_in_set[kS1] = g_in_set[kS2] = true;
    g_expect[kS0] = mod_mul(mod_mul(x, y, m), rinv, m);
    g_routine = k == "mulp" ? RtMulP : RtMulN;
  } else if (k == "move") {
    for (int r = kX1; r <= kZ1; r++) {
      g_in_set[r] = true;
      g_expect[r] = g_in[r];
      g_expect[r + 3] = g_in[r];
    }
    g_routine = RtMove;
  } else if (k.rfind("add", 0) == 0 || k.rfind("dbl", 0) == 0) {
    // add, add_same, add_neg, add_inf1, add_inf2, dbl, dbl_inf
    Bn x1, y1, x2, y2;
    random_point(x1, y1);
    random_point(x2, y2);
    bool inf1 = k == "add_inf1" || k == "dbl_inf";
    bool inf2 = k == "add_inf2";
    if (k == "add_same") {
      x2 = x1;
      y2 = y1;
    }
    if (k == "add_neg") {
      x2 = x1;
      BN_sub(y2.b, p.b, y1.b);
    }
    load_projective(kX1, kY1, kZ1, x1, y1, inf1);
    EC_POINT* p1 = make_point(x1, y1);
    EC_POINT* p2 = make_point(x2, y2);
    if (inf1) EC_POINT_set_to_infinity(g_curve.group, p1);
    if (inf2) EC_POINT_set_to_infinity(g_curve.group, p2);
    EC_POINT* res = EC_POINT_new(g_curve.group);
    if (k.rfind("add", 0) == 0) {
      load_projective(kX2, kY2, kZ2, x2, y2, inf2);
      EC_POINT_add(g_curve.group, res, p1, p2, ctx());
      g_routine = RtPointAdd;
    } else {
      EC_POINT_dbl(g_curve.group, res, p1, ctx());
      g_routine = RtPointDbl;
    }
    set_expected_point(res);
    EC_POINT_free(p1);
    EC_POINT_free(p2);
    EC_POINT_free(res);
    g_flags = a_is_minus3();
  } else if (k == "yrec") {
    // Ladder output for a random k: kP and (k + 1)P with random Z, and P
    Bn x, y, key = rand_below(n), z[2];
    if (BN_cmp(key.b, Bn(2).b) < 0) BN_set_word(key.b, 2);
    BN_sub_word(key.b, 1);
    random_point(x, y);
    EC_POINT* pt = make_point(x, y);
    EC_POINT* res = EC_POINT_new(g_curve.group);
    for (int j = 0; j < 2; j++) {
      Bn scalar = key, rx, ry;
      if (j) BN_add_word(scalar.b, 1);
      EC_POINT_mul(g_curve.group, res, nullptr, pt, scalar.b, ctx());
      EC_POINT_get_affine_coordinates(g_curve.group, res, rx.b, ry.b, ctx());
      do {
        z[j] = rand_bits(g_curve.poly[0]);
      } while (BN_is_zero(z[j].b));
      Bn xz;
      BN_GF2m_mod_mul_arr(xz.b, rx.b, z[j].b, g_curve.poly.data(), ctx());
      g_in[j ? kX2 : kX1] = xz;
      g_in[j ? kZ2 : kZ1] = z[j];
      if (!j) {
        g_expect[kX1] = rx;
        g_expect[kY1] = ry;
        g_expect[kZ1] = Bn(1);
      }
    }
    g_in[24] = x;
    g_in[kY1] = y;
    g_in_set[kX1] = g_in_set[kZ1] = g_in_set[kX2] = g_in_set[kZ2] = g_in_set[kY1] = true;
    EC_POINT_free(pt);
    EC_POINT_free(res);
    g_routine = RtYRecovery;
    g_bound = (g_curve.poly[0] + 3) / 4;
  } else if (k == "yrec_last") {
    // k = n - 1: kP = -P with a random Z1, and (k + 1)P at infinity as (X2 : 0)
    Bn x, y, key, z1, rx, ry, xz, x2;
    BN_sub(key.b, n.b, Bn(1).b);
    random_point(x, y);
    EC_POINT* pt = make_point(x, y);
    EC_POINT* res = EC_POINT_new(g_curve.group);
    EC_POINT_mul(g_curve.group, res, nullptr, pt, key.b, ctx());
    EC_POINT_get_affine_coordinates(g_curve.group, res, rx.b, ry.b, ctx());
    do {
      z1 = rand_bits(g_curve.poly[0]);
    } while (BN_is_zero(z1.b));
    do {
      x2 = rand_bits(g_curve.poly[0]);
    } while (BN_is_zero(x2.b));
    BN_GF2m_mod_mul_arr(xz.b, rx.b, z1.b, g_curve.poly.data(), ctx());
    g_in[kX1] = xz;
    g_in[kZ1] = z1;
    g_in[kX2] = x2;
    g_in[kZ2] = Bn(0);
    g_in[24] = x;
    g_in[kY1] = y;
    g_in_set[kX1] = g_in_set[kZ1] = g_in_set[kX2] = g_in_set[kZ2] = g_in_set[kY1] = true;
    g_expect[kX1] = rx;
    g_expect[kY1] = ry;
    g_expect[kZ1] = Bn(1);
    EC_POINT_free(pt);
    EC_POINT_free(res);
    g_routine = RtYRecovery;
    g_bound = (g_curve.poly[0] + 3) / 4;
  } else if (k.rfind("bjoint", 0) == 0) {
    // bjoint (random u1, u2), bjoint_same (Q = G, W is a doubling), bjoint_neg (Q = -G, W at
    // infinity), bjoint_zero (u2 Q = -u1 G, sum at infinity), bjoint_dbl (u1 = 2, u2 = 1,
    // Q = 2G: the last addition meets its own point), bjoint_cancel (u1 = 5, u2 = 2, Q = -2G:
    // the accumulator passes through infinity and picks G up again)
    const EC_POINT* gen = EC_GROUP_get0_generator(g_curve.group);
    Bn gx, gy, qx, qy, u1 = rand_below(n), u2 = rand_below(n);
    EC_POINT_get_affine_coordinates(g_curve.group, gen, gx.b, gy.b, ctx());
    random_point(qx, qy);
    EC_POINT* q = EC_POINT_new(g_curve.group);
    Bn c;
    if (k == "bjoint_same" || k == "bjoint_zero") BN_one(c.b);
    if (k == "bjoint_neg") BN_sub(c.b, n.b, Bn(1).b);
    if (k == "bjoint_dbl") BN_set_word(c.b, 2);
    if (k == "bjoint_cancel") BN_sub(c.b, n.b, Bn(2).b);
    if (!BN_is_zero(c.b)) {
      EC_POINT_mul(g_curve.group, q, c.b, nullptr, nullptr, ctx());
      EC_POINT_get_affine_coordinates(g_curve.group, q, qx.b, qy.b, ctx());
    }
    if (k == "bjoint_zero") BN_sub(u2.b, n.b, u1.b);
    if (k == "bjoint_dbl") {
      BN_set_word(u1.b, 2);
      BN_set_word(u2.b, 1);
    }
    if (k == "bjoint_cancel") {
      BN_set_word(u1.b, 5);
      BN_set_word(u2.b, 2);
    }
    EC_POINT_free(q);
    q = make_point(qx, qy);
    g_in[kGx] = gx;
    g_in[kGy] = gy;
    g_in[kQx] = qx;
    g_in[kQy] = qy;
    g_in_set[kGx] = g_in_set[kGy] = g_in_set[kQx] = g_in_set[kQy] = true;
    g_u1 = u1;
    g_u2 = u2;
    EC_POINT* res = EC_POINT_new(g_curve.group);
    EC_POINT_mul(g_curve.group, res, u1.b, q, u2.b, ctx());
    set_expected_point(res);
    g_check_ld = true;
    EC_POINT_free(q);
    EC_POINT_free(res);
    g_routine = RtJointPrepB;
    g_bound = binary_windows();
    g_next_routine = RtJointMulB;
    g_next_bound = BN_num_bits(n.b);
  } else if (k.rfind("boncurve", 0) == 0) {
    // boncurve (projective), boncurve_affine, boncurve_bad
    Bn x, y;
    random_point(x, y);
    load_ld(x, y);
    if (k == "boncurve_affine") {
      g_in[kX1] = x;
      g_in[kY1] = y;
      g_in[kZ1] = Bn(1);
    }
    if (k == "boncurve_bad") g_in[kY1] = gf_add(g_in[kY1], g_in[kZ1]);
    g_flag_check = 1;
    g_expect_valid = k != "boncurve_bad";
    g_routine = RtOnCurveB;
  } else if (k.rfind("bcompare", 0) == 0) {
    // bcompare (r = x mod n), bcompare_high (x at least n, or at least 2n on a cofactor-4
    // curve, so r = x - j n), bcompare_bad (r off by one), bcompare_inf (Z = 0)
    Bn x, y, r;
    Bn low;
    if (k == "bcompare_high") {
      Bn h;
      BN_copy(h.b, EC_GROUP_get0_cofactor(g_curve.group));
      BN_copy(low.b, n.b);
      if (BN_cmp(h.b, Bn(4).b) >= 0) BN_lshift1(low.b, low.b);
    }
    do {
      random_point(x, y);
    } while (BN_cmp(x.b, low.b) < 0);
    BN_mod(r.b, x.b, n.b, ctx());
    if (k == "bcompare_bad") BN_add_word(r.b, 1);
    load_ld(x, y);
    if (k == "bcompare_inf") BN_zero(g_in[kZ1].b);
    g_in[kS1] = r;
    g_in_set[kS1] = true;
    Bn x_mod_n;
    BN_mod(x_mod_n.b, x.b, n.b, ctx());
    g_expect_valid = k != "bcompare_inf" && bn_eq(x_mod_n, r);
    g_flag_check = 3;
    g_routine = RtCompareXB;
    g_bound = binary_windows();
  } else if (k == "invb") {
    Bn x = rand_bits(g_curve.poly[0]), inv;
    if (BN_is_zero(x.b)) BN_one(x.b);
    BN_GF2m_mod_inv_arr(inv.b, x.b, g_curve.poly.data(), ctx());
    g_in[kInvIn] = x;
    g_in_set[kInvIn] = true;
    g_expect[kInvAcc] = inv;
    g_routine = RtInvP;
    g_bound = (g_curve.poly[0] + 3) / 4;
  } else if (k == "invp" || k == "invn") {
    bool field = k == "invp";
    const Bn& m = field ? p : n;
    Bn x = rand_below(m);
    if (BN_is_zero(x.b)) BN_one(x.b);
    Bn inv;
    BN_mod_inverse(inv.b, x.b, m.b, ctx());
    const Bn& r = field ? g_curve.rp : g_curve.rn;
    g_in[kInvIn] = mod_mul(x, r, m);
    g_in_set[kInvIn] = true;
    g_expect[kInvAcc] = mod_mul(inv, r, m);
    g_routine = field ? RtInvP : RtInvN;
    g_bound = inversion_windows(m);
  } else if (k == "verify_scalars") {
    Bn e, r, s, w;
    e = rand_bits(BN_num_bits(n.b));
    r = rand_below(n);
    s = rand_below(n);
    if (BN_is_zero(s.b)) BN_one(s.b);
    BN_mod_inverse(w.b, s.b, n.b, ctx());
    g_in[kS0] = e;
    g_in[kS1] = r;
    g_in[kS2] = s;
    g_in_set[kS0] = g_in_set[kS1] = g_in_set[kS2] = true;
    g_expect[kS0] = mod_mul(e, w, n);
    g_expect[kS1] = mod_mul(r, w, n);
    g_expect[kS2] = w;
    g_routine = RtVerifyScalars;
    g_bound = inversion_windows(n);
  } else if (k == "joint" || k == "joint_same" || k == "joint_zero") {
    // joint_same: Q = G, so W is a doubling. joint_zero: u2 Q = -u1 G, a sum at infinity.
    Bn qx, qy, u1 = rand_below(n), u2 = rand_below(n);
    random_point(qx, qy);
    const EC_POINT* gen = EC_GROUP_get0_generator(g_curve.group);
    Bn gx, gy;
    EC_POINT_get_affine_coordinates(g_curve.group, gen, gx.b, gy.b, ctx());
    if (k == "joint_same") {
      qx = gx;
      qy = gy;
    }
    if (k == "joint_zero") {
      qx = gx;
      qy = gy;
      BN_sub(u2.b, n.b, u1.b);
    }
    g_in[kGx] = to_field(gx);
    g_in[kGy] = to_field(gy);
    g_in[kQx] = to_field(qx);
    g_in[kQy] = to_field(qy);
    g_in_set[kGx] = g_in_set[kGy] = g_in_set[kQx] = g_in_set[kQy] = true;
    g_u1 = u1;
    g_u2 = u2;
    EC_POINT* q = make_point(qx, qy);
    EC_POINT* res = EC_POINT_new(g_curve.group);
    EC_POINT_mul(g_curve.group, res, u1.b, q, u2.b, ctx());
    set_expected_point(res);
    EC_POINT_free(q);
    EC_POINT_free(res);
    g_routine = RtJointMul;
    g_flags = a_is_minus3();
    g_bound = BN_num_bits(n.b);
  } else if (k.rfind("oncurve", 0) == 0) {
    // oncurve, oncurve_affine, oncurve_bad
    Bn x, y;
    random_point(x, y);
    load_projective(kX1, kY1, kZ1, x, y, false);
    if (k == "oncurve_affine") {
      g_in[kX1] = to_field(x);
      g_in[kY1] = to_field(y);
      g_in[kZ1] = to_field(Bn(1));
    }
    if (k == "oncurve_bad") g_in[kX1] = mod_add(g_in[kX1], g_in[kZ1], p);
    g_flag_check = 1;
    g_expect_valid = k != "oncurve_bad";
    g_routine = RtOnCurveP;
  } else if (k.rfind("compare", 0) == 0) {
    // compare (x = r), compare_j1 (x = r + n), compare_wrap (x = r + n - p),
    // compare_bad (r off by one), compare_inf (Z = 0)
    Bn x, r = rand_below(n);
    if (k == "compare_j1") {
      Bn limit;
      BN_sub(limit.b, p.b, n.b);
      r = rand_below(limit);
      BN_add(x.b, r.b, n.b);
    } else if (k == "compare_wrap") {
      Bn low;
      BN_sub(low.b, p.b, n.b);
      do {
        r = rand_below(n);
      } while (BN_cmp(r.b, low.b) < 0);
      BN_add(x.b, r.b, n.b);
      BN_sub(x.b, x.b, p.b);
    } else {
      x = r;
    }
    Bn z = rand_below(p);
    if (BN_is_zero(z.b)) BN_one(z.b);
    if (k == "compare_inf") BN_zero(z.b);
    g_in[kX1] = to_field(mod_mul(x, z, p));
    g_in[kZ1] = to_field(z);
    g_in_set[kX1] = g_in_set[kZ1] = true;
    Bn r_in = r;
    if (k == "compare_bad") BN_add_word(r_in.b, 1);
    g_in[kS1] = r_in;
    g_in[kS2] = n;
    g_in_set[kS1] = g_in_set[kS2] = true;
    Bn j_max;
    BN_sub(j_max.b, p.b, Bn(1).b);
    BN_div(j_max.b, nullptr, j_max.b, n.b, ctx());
    g_bound = (int)BN_get_word(j_max.b);
    Bn x_mod_n;
    BN_mod(x_mod_n.b, x.b, n.b, ctx());
    g_expect_valid = !BN_is_zero(z.b) && bn_eq(x_mod_n, r_in);
    g_flag_check = 2;
    g_routine = RtCompareX;
  } else if (k.rfind("bladder", 0) == 0 || k.rfind("bchain", 0) == 0) {
    // bladder (random k), bladder_one, bladder_last (n - 1), bladder_short. The bchain
    // cases run RtYRecovery on the ladder's output and expect kP affine.
    bool chain = k.rfind("bchain", 0) == 0;
    std::string variant = k.substr(chain ? 6 : 7);
    Bn x, y, key = rand_below(n);
    random_point(x, y);
    if (BN_is_zero(key.b)) BN_one(key.b);
    if (variant == "_one") BN_one(key.b);
    if (variant == "_last") BN_sub(key.b, n.b, Bn(1).b);
    if (variant == "_short") key = rand_bits(20, true);
    Bn lambda;
    do {
      lambda = rand_bits(BN_num_bits(p.b) - 1);
    } while (BN_is_zero(lambda.b));
    g_in[kX1] = x;
    g_in[kY1] = y;
    g_in[kZ1] = lambda;
    g_in_set[kX1] = g_in_set[kY1] = g_in_set[kZ1] = true;
    g_bound = BN_num_bits(n.b);
    g_secret = 1;
    Bn share;
    share = rand_bits(g_bound + 1);
    g_scalar_share0 = share;
    BN_GF2m_add(g_scalar_share1.b, key.b, share.b);
    EC_POINT* pt = make_point(x, y);
    EC_POINT* res = EC_POINT_new(g_curve.group);
    for (int j = 0; j < 2; j++) {
      Bn scalar = key;
      if (j) BN_add_word(scalar.b, 1);
      EC_POINT_mul(g_curve.group, res, nullptr, pt, scalar.b, ctx());
      g_xonly_infinity[j] = EC_POINT_is_at_infinity(g_curve.group, res);
      if (!g_xonly_infinity[j]) {
        Bn ry;
        EC_POINT_get_affine_coordinates(g_curve.group, res, g_xonly[j].b, ry.b, ctx());
      }
    }
    if (chain) {
      EC_POINT_mul(g_curve.group, res, nullptr, pt, key.b, ctx());
      Bn rx, ry;
      EC_POINT_get_affine_coordinates(g_curve.group, res, rx.b, ry.b, ctx());
      g_expect[kX1] = rx;
      g_expect[kY1] = ry;
      g_expect[kZ1] = Bn(1);
      g_next_routine = RtYRecovery;
      g_next_bound = (g_curve.poly[0] + 3) / 4;
    }
    EC_POINT_free(pt);
    EC_POINT_free(res);
    g_check_xonly = !chain;
    g_routine = RtLadderBinary;
  } else if (k.rfind("ladder", 0) == 0) {
    // ladder (random k), ladder_one, ladder_last (n - 1), ladder_short (long run of leading zeros)
    Bn x, y, key = rand_below(n);
    random_point(x, y);
    if (k == "ladder_one") BN_one(key.b);
    if (k == "ladder_last") BN_sub(key.b, n.b, Bn(1).b);
    if (k == "ladder_short") key = rand_bits(20, true);
    // affine point in Montgomery form and a nonzero lambda in z1
    Bn lambda;
    do {
      lambda = rand_below(p);
    } while (BN_is_zero(lambda.b));
    g_in[kX1] = to_field(x);
    g_in[kY1] = to_field(y);
    g_in[kZ1] = lambda;
    g_in_set[kX1] = g_in_set[kY1] = g_in_set[kZ1] = true;
    g_bound = BN_num_bits(n.b);
    g_secret = 1;
    g_flags = a_is_minus3();
    Bn share;
    share = rand_bits(g_bound + 1);
    g_scalar_share0 = share;
    BN_GF2m_add(g_scalar_share1.b, key.b, share.b);
    EC_POINT* pt = make_point(x, y);
    EC_POINT* res = EC_POINT_new(g_curve.group);
    EC_POINT_mul(g_curve.group, res, nullptr, pt, key.b, ctx());
    set_expected_point(res);
    EC_POINT_free(pt);
    EC_POINT_free(res);
    g_routine = RtLadderPrime;
  } else if (k == "selftest" || k == "selftest_flag") {
    // Semantics of RtSelfTest, written from its description in ucode/selftest.uc
    g_bound = 12;
    g_secret = 1;
    g_flags = k == "selftest_flag";
    Bn key;
    key = rand_bits(g_bound + 1);
    g_scalar_share0 = rand_bits(g_bound + 1);
    BN_GF2m_add(g_scalar_share1.b, key.b, g_scalar_share0.b);
    Bn s0 = rand_below(p), s1 = rand_below(p), s2 = rand_below(p);
    g_in[kS0] = s0;
    g_in[kS1] = s1;
    g_in[kS2] = s2;
    g_in_set[kS0] = g_in_set[kS1] = g_in_set[kS2] = true;
    for (int i = g_bound - 1; i >= 0; i--) {
      Bn product = mod_mul(mod_mul(s0, s1, p), g_curve.rp_inv, p);
      Bn sum = mod_add(s0, s2, p);
      s0 = (bit(key, i) ^ bit(key, i + 1)) ? sum : product;
      s1 = mod_mul(mod_mul(s1, s1, p), g_curve.rp_inv, p);
      s2 = mod_sub(s2, Bn(3), p);
    }
    g_expect[kS0] = s0;
    g_expect[kS1] = s1;
    g_expect[kS2] = s2;
    g_expect[kS3] = g_flags ? mod_add(s0, s0, p) : s0;
    g_routine = RtSelfTest;
  } else {
    std::printf("ERROR unknown case %s\n", kind);
    return -1;
  }
  return g_routine;
}

// Re-draw the shares of the same key for the trace comparison
void tb_reshare(int seed) {
  std::mt19937_64 rng(seed);
  Bn key, fresh;
  BN_GF2m_add(key.b, g_scalar_share0.b, g_scalar_share1.b);
  for (int i = 0; i <= g_bound; i++) {
    if (rng() & 1) BN_set_bit(fresh.b, i);
  }
  g_scalar_share0 = fresh;
  BN_GF2m_add(g_scalar_share1.b, key.b, fresh.b);
}

// A second routine that runs on the first one's registers, or -1
int tb_next_call(int* bound) {
  *bound = g_next_bound;
  if (g_next_scalar) {
    g_scalar_share0 = g_next_share0;
    g_scalar_share1 = g_next_share1;
  }
  return g_next_routine;
}

// Same ladder case with a fresh lambda. The result must not change, and the Z it leaves must.
void tb_relambda() {
  g_prev_z = g_out[kZ1];
  g_check_lambda = true;
  do {
    g_in[kZ1] = rand_bits(g_curve.poly[0]);
  } while (BN_is_zero(g_in[kZ1].b));
}

// Random words for the real scalar register, word i of the ladder key and the cofactor
long long tb_random_word() { return (long long)g_rng(); }

long long tb_key_word(int index) {
  unsigned long long word = 0;
  for (int b = 63; b >= 0; b--) word = word << 1 | (unsigned)bit(g_key, 64 * index + b);
  return (long long)word;
}

long long tb_cofactor() { return (long long)BN_get_word(g_ed.h.b); }

void tb_call_params(int* secret, int* bound, int* flags) {
  *secret = g_secret;
  *bound = g_bound;
  *flags = g_flags;
}

void tb_get_input(int reg, svBitVecVal* out) { from_bn(g_in[reg], out); }

void tb_put_flags(int flags) { g_flags_seen.push_back(flags); }

void tb_put_output(int reg, const svBitVecVal* in) { to_bn(in, g_out[reg]); }

// Compare outputs with the expectations, return the number of mismatches
int tb_check() {
  int errors = 0;
  for (auto& [reg, value] : g_expect) {
    if (!bn_eq(g_out[reg], value)) {
      std::printf("ERROR %s on %s: r%d = %s, expected %s\n", g_case.c_str(),
                  g_curve.name.c_str(), reg, hex(g_out[reg]).c_str(), hex(value).c_str());
      errors++;
    }
  }
  // Flags in alu_flags_t order: bit 2 equal, bit 1 less, bit 0 a_zero
  if (g_flag_check) {
    const std::vector<int>& f = g_flags_seen;
    size_t expected_count = g_flag_check == 1   ? 1
                            : g_flag_check >= 3 ? 2
                                                : 2 + 2 * (size_t)g_bound;
    bool valid = false;
    if (f.size() != expected_count) {
      std::printf("ERROR %s on %s: %zu compares, expected %zu\n", g_case.c_str(),
                  g_curve.name.c_str(), f.size(), expected_count);
      errors++;
    } else if (g_flag_check == 1) {
      valid = f[0] & 4;
      Bn lhs = g_out[12], rhs = g_out[13];
      if (bn_eq(lhs, rhs) != valid) {
        std::printf("ERROR %s: flags disagree with the values left in t0 and t1\n", g_case.c_str());
        errors++;
      }
    } else if (g_flag_check == 3) {
      valid = !(f[0] & 1) && (f[1] & 4);
    } else if (g_flag_check == 4) {
      valid = (f[0] & 4) && (f[1] & 4);
    } else if (g_flag_check == 5) {
      valid = (f[0] & 1) && (f[1] & 4);
    } else {
      valid = !(f[0] & 1) && (f[1] & 4);
      for (size_t j = 1; j <= (size_t)g_bound; j++) {
        if ((f[2 * j] & 2) && (f[2 * j + 1] & 4)) valid = !(f[0] & 1);
      }
    }
    if (valid != g_expect_valid) {
      std::printf("ERROR %s on %s: verdict %d, expected %d\n", g_case.c_str(),
                  g_curve.name.c_str(), valid, g_expect_valid);
      errors++;
    }
  }
  if (g_check_lambda && bn_eq(g_out[kZ1], g_prev_z)) {
    std::printf("ERROR %s on %s: Z of kP unchanged by a new lambda\n", g_case.c_str(),
                g_curve.name.c_str());
    errors++;
  }
  // x-only results: X / Z of kP in x1, z1 and of (k + 1)P in x2, z2
  if (g_check_xonly) {
    for (int j = 0; j < 2; j++) {
      const Bn& X = g_out[j ? kX2 : kX1];
      const Bn& Z = g_out[j ? kZ2 : kZ1];
      bool ok;
      if (g_xonly_infinity[j]) {
        ok = BN_is_zero(Z.b) && !BN_is_zero(X.b);
      } else {
        Bn zx;
        BN_GF2m_mod_mul_arr(zx.b, Z.b, g_xonly[j].b, g_curve.poly.data(), ctx());
        ok = !BN_is_zero(Z.b) && bn_eq(zx, X);
      }
      if (!ok) {
        std::printf("ERROR %s on %s: x of (k + %d)P wrong, X = %s, Z = %s\n", g_case.c_str(),
                    g_curve.name.c_str(), j, hex(X).c_str(), hex(Z).c_str());
        errors++;
      }
    }
  }
  if (g_check_edwards) errors += ed_check_point();
  if (g_check_point && g_check_ld) {
    const Bn &X = g_out[kX1], &Y = g_out[kY1], &Z = g_out[kZ1];
    if (g_expect_infinity) {
      if (!BN_is_zero(Z.b)) {
        std::printf("ERROR %s on %s: expected Z = 0, got (%s : %s : %s)\n", g_case.c_str(),
                    g_curve.name.c_str(), hex(X).c_str(), hex(Y).c_str(), hex(Z).c_str());
        errors++;
      }
    } else {
      // x Z = X and y Z^2 = Y, with Z not zero
      bool ok = !BN_is_zero(Z.b) && bn_eq(gf_mul(g_point_x, Z), X) &&
                bn_eq(gf_mul(g_point_y, gf_mul(Z, Z)), Y);
      if (!ok) {
        std::printf("ERROR %s on %s: got (%s : %s : %s), expected (%s, %s)\n", g_case.c_str(),
                    g_curve.name.c_str(), hex(X).c_str(), hex(Y).c_str(), hex(Z).c_str(),
                    hex(g_point_x).c_str(), hex(g_point_y).c_str());
        errors++;
      }
    }
  } else if (g_check_point) {
    const Bn& p = g_curve.p;
    Bn x = from_field(g_out[kX1]), y = from_field(g_out[kY1]), z = from_field(g_out[kZ1]);
    if (g_expect_infinity) {
      if (!BN_is_zero(z.b) || !BN_is_zero(x.b) || BN_is_zero(y.b)) {
        std::printf("ERROR %s on %s: expected (0 : Y : 0), got (%s : %s : %s)\n", g_case.c_str(),
                    g_curve.name.c_str(), hex(x).c_str(), hex(y).c_str(), hex(z).c_str());
        errors++;
      }
    } else {
      Bn zi, ax, ay;
      if (BN_is_zero(z.b) || !BN_mod_inverse(zi.b, z.b, p.b, ctx())) {
        std::printf("ERROR %s on %s: Z = 0, expected an affine point\n", g_case.c_str(),
                    g_curve.name.c_str());
        errors++;
      } else {
        ax = mod_mul(x, zi, p);
        ay = mod_mul(y, zi, p);
        if (!bn_eq(ax, g_point_x) || !bn_eq(ay, g_point_y)) {
          std::printf("ERROR %s on %s: got (%s, %s), expected (%s, %s)\n", g_case.c_str(),
                      g_curve.name.c_str(), hex(ax).c_str(), hex(ay).c_str(),
                      hex(g_point_x).c_str(), hex(g_point_y).c_str());
          errors++;
        }
      }
    }
  }
  return errors;
}

}  // extern "C"

// $finish without the simulator's own message, so the check summary stays the last line
void vl_finish(const char* filename, int linenum, const char* hier) {
  (void)filename;
  (void)linenum;
  (void)hier;
  Verilated::threadContextp()->gotFinish(true);
}
