// Curve set-up test: staged tables from OpenSSL's curves and from twisted Edwards curves built
// with BIGNUM, constants checked against BIGNUM
#include <openssl/bn.h>
#include <openssl/ec.h>
#include <openssl/err.h>
#include <openssl/objects.h>

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <string>
#include <vector>

#include "Vtb_setup.h"
#include "verilated.h"

namespace {

constexpr int kMaxWords = 9;
constexpr int kCurveAddr = 4;
constexpr int kTimeout = 400000;
constexpr uint64_t kSeed = 0x0123456789abcdefull;

enum CurveId { kLoaded = 0, kP256 = 1, kP224 = 2, kB233 = 3, kB283 = 4, kEd25519 = 5 };
enum ScalarMode { kExponentP = 3, kExponentN = 4, kExponentHalfP = 5 };
enum FieldMode { kPrime = 0, kBinaryFast = 1, kBinaryMont = 2 };
enum Register { kOneP = 0, kA = 1, kB = 2, kB3 = 3, kR2P = 4, kR2N = 5, kGx = 11, kGy = 31 };

std::unique_ptr<Vtb_setup> top;
BN_CTX *ctx;
int passed = 0;
int failed = 0;

void check(bool condition, const std::string &what) {
  if (condition) {
    passed++;
  } else {
    failed++;
    std::printf("FAIL %s\n", what.c_str());
  }
}

void tick() {
  top->clk_i = 0;
  top->eval();
  top->clk_i = 1;
  top->eval();
}

using Bn = std::unique_ptr<BIGNUM, decltype(&BN_free)>;

Bn bn() { return Bn(BN_new(), BN_free); }

Bn bn_copy(const BIGNUM *x) { return Bn(BN_dup(x), BN_free); }

uint64_t word_of(const BIGNUM *x, int index) {
  unsigned char bytes[8 * (kMaxWords + 1)];
  BN_bn2lebinpad(x, bytes, sizeof bytes);
  uint64_t word = 0;
  for (int b = 7; b >= 0; b--) word = word << 8 | bytes[8 * index + b];
  return word;
}

Bn power_of_two(int bits) {
  Bn x = bn();
  BN_zero(x.get());
  BN_set_bit(x.get(), bits);
  return x;
}

// A curve as the table gives it, with the polynomial split into its exponents
struct Curve {
  std::string name;
  int id = kLoaded;
  bool binary = false;
  bool edwards = false;
  bool pentanomial = false;
  int m = 0, k1 = 0, k2 = 0, k3 = 0;
  int words_p = 0, words_n = 0;
  Bn p = bn(), a = bn(), b = bn(), gx = bn(), gy = bn(), n = bn(), h = bn();

  bool fast() const { return binary && m - k3 >= 64 && 3 * (m - k3) >= m - 1; }
  int mode() const { return !binary ? kPrime : fast() ? kBinaryFast : kBinaryMont; }
};

void load_group(Curve &curve, const EC_GROUP *group) {
  EC_GROUP_get_curve(group, curve.p.get(), curve.a.get(), curve.b.get(), ctx);
  EC_POINT_get_affine_coordinates(group, EC_GROUP_get0_generator(group), curve.gx.get(),
                                  curve.gy.get(), ctx);
  BN_copy(curve.n.get(), EC_GROUP_get0_order(group));
  BN_copy(curve.h.get(), EC_GROUP_get0_cofactor(group));
  curve.binary = EC_GROUP_get_field_type(group) == NID_X9_62_characteristic_two_field;
  if (curve.binary) {
    int terms[6];
    int used = BN_GF2m_poly2arr(curve.p.get(), terms, 6);
    curve.m = terms[0];
    curve.k3 = terms[1];
    if (used == 6) {
      curve.pentanomial = true;
      curve.k2 = terms[2];
      curve.k1 = terms[3];
    }
    curve.words_p = (curve.m + 63) / 64;
  } else {
    curve.words_p = (BN_num_bits(curve.p.get()) + 63) / 64;
  }
  curve.words_n = (BN_num_bits(curve.n.get()) + 63) / 64;
}

Curve named_curve(const char *name, int id) {
  Curve curve;
  curve.name = name;
  curve.id = id;
  EC_GROUP *group = EC_GROUP_new_by_curve_name(OBJ_sn2nid(name));
  if (!group) {
    std::printf("FAIL OpenSSL has no curve %s\n", name);
    std::exit(1);
  }
  load_group(curve, group);
  EC_GROUP_free(group);
  return curve;
}

// Twisted Edwards curve a x^2 + y^2 = 1 + d x^2 y^2 over the prime field of an OpenSSL curve, with
// that curve's n and h as the table's order and cofactor. Set-up does not check that n is the
// order of G, so any odd n serves. G is the point with the smallest y from 2 up that has an x.
Curve edwards_curve(const std::string &name, const char *field_curve, const BIGNUM *a,
                    const BIGNUM *d) {
  Curve curve = named_curve(field_curve, kLoaded);
  curve.name = name;
  curve.edwards = true;
  BN_copy(curve.a.get(), a);
  BN_copy(curve.b.get(), d);
  const BIGNUM *p = curve.p.get();
  Bn y2 = bn(), numerator = bn(), denominator = bn(), x2 = bn();
  for (unsigned long y = 2;; y++) {
    BN_set_word(curve.gy.get(), y);
    BN_mod_sqr(y2.get(), curve.gy.get(), p, ctx);
    BN_mod_sub(numerator.get(), BN_value_one(), y2.get(), p, ctx);
    BN_mod_mul(denominator.get(), d, y2.get(), p, ctx);
    BN_mod_sub(denominator.get(), a, denominator.get(), p, ctx);
    if (BN_is_zero(denominator.get()) || !BN_mod_inverse(denominator.get(), denominator.get(), p, ctx)) {
      ERR_clear_error();
      continue;
    }
    BN_mod_mul(x2.get(), numerator.get(), denominator.get(), p, ctx);
    if (BN_kronecker(x2.get(), p, ctx) == 1 && BN_mod_sqrt(curve.gx.get(), x2.get(), p, ctx)) break;
    ERR_clear_error();
  }
  return curve;
}

// edwards25519 from its defining formulas: p = 2^255 - 19, a = -1, d = -121665 / 121666,
// y = 4 / 5 with x even, n = 2^252 + 27742317777372353535851937790883648493, h = 8
Curve edwards25519(int id) {
  Curve curve;
  curve.name = id == kLoaded ? "loaded edwards25519" : "edwards25519";
  curve.id = id;
  curve.edwards = true;
  BIGNUM *p = curve.p.get();
  BN_zero(p);
  BN_set_bit(p, 255);
  BN_sub_word(p, 19);
  BN_sub(curve.a.get(), p, BN_value_one());
  Bn t = bn(), u = bn();
  BN_set_word(t.get(), 121666);
  BN_mod_inverse(t.get(), t.get(), p, ctx);
  BN_set_word(u.get(), 121665);
  BN_mod_mul(curve.b.get(), u.get(), t.get(), p, ctx);
  BN_sub(curve.b.get(), p, curve.b.get());
  BN_set_word(t.get(), 5);
  BN_mod_inverse(t.get(), t.get(), p, ctx);
  BN_set_word(u.get(), 4);
  BN_mod_mul(curve.gy.get(), u.get(), t.get(), p, ctx);
  // x^2 = (y^2 - 1) / (d y^2 + 1)
  BN_mod_sqr(t.get(), curve.gy.get(), p, ctx);
  BN_mod_mul(u.get(), curve.b.get(), t.get(), p, ctx);
  BN_mod_add(u.get(), u.get(), BN_value_one(), p, ctx);
  BN_mod_sub(t.get(), t.get(), BN_value_one(), p, ctx);
  BN_mod_inverse(u.get(), u.get(), p, ctx);
  BN_mod_mul(t.get(), t.get(), u.get(), p, ctx);
  BN_mod_sqrt(curve.gx.get(), t.get(), p, ctx);
  if (BN_is_odd(curve.gx.get())) BN_sub(curve.gx.get(), p, curve.gx.get());
  BIGNUM *n = curve.n.get();
  BN_dec2bn(&n, "27742317777372353535851937790883648493");
  Bn top_bit = power_of_two(252);
  BN_add(n, n, top_bit.get());
  BN_set_word(curve.h.get(), 8);
  curve.words_p = 4;
  curve.words_n = 4;
  return curve;
}

uint64_t header_of(const Curve &curve) {
  return (curve.edwards ? 2 : uint64_t(curve.binary)) | uint64_t(curve.pentanomial) << 4 |
         uint64_t(curve.words_p) << 8 | uint64_t(curve.words_n) << 12 |
         uint64_t(curve.m) << 16 | uint64_t(curve.k1) << 28 | uint64_t(curve.k2) << 40 |
         uint64_t(curve.k3) << 52;
}

std::vector<uint64_t> table_of(const Curve &curve) {
  std::vector<uint64_t> table{header_of(curve)};
  auto put = [&](const BIGNUM *x, int words) {
    for (int w = 0; w < words; w++) table.push_back(word_of(x, w));
  };
  if (!curve.binary) put(curve.p.get(), curve.words_p);
  put(curve.a.get(), curve.words_p);
  put(curve.b.get(), curve.words_p);
  put(curve.gx.get(), curve.words_p);
  put(curve.gy.get(), curve.words_p);
  put(curve.n.get(), curve.words_n);
  put(curve.h.get(), 1);
  return table;
}

// Field arithmetic of the expected values
struct Field {
  const Curve &curve;
  Bn r = bn();

  explicit Field(const Curve &c) : curve(c) {
    Bn power = power_of_two(64 * curve.words_p);
    reduce(r.get(), power.get());
  }
  void reduce(BIGNUM *out, const BIGNUM *x) const {
    if (curve.binary) {
      BN_GF2m_mod(out, x, curve.p.get());
    } else {
      BN_nnmod(out, x, curve.p.get(), ctx);
    }
  }
  void mul(BIGNUM *out, const BIGNUM *x, const BIGNUM *y) const {
    if (curve.binary) {
      BN_GF2m_mod_mul(out, x, y, curve.p.get(), ctx);
    } else {
      BN_mod_mul(out, x, y, curve.p.get(), ctx);
    }
  }
  // Field form of x as the multiplier sees it
  Bn form(const BIGNUM *x) const {
    Bn out = bn();
    if (curve.mode() == kBinaryFast) {
      reduce(out.get(), x);
    } else {
      mul(out.get(), x, r.get());
    }
    return out;
  }
};

uint64_t clmul_low(uint64_t x, uint64_t y) {
  uint64_t product = 0;
  for (int i = 0; i < 64; i++) {
    if (y >> i & 1) product ^= x << i;
  }
  return product;
}

struct Job {
  uint64_t cycles = 0;
  bool done = false;
  int table_reads = 0;
  bool read_outside = false;
};

// Staged table reads of a set-up that passes. The multiplier takes p (prime field only) and n
// from the table. A loaded curve then has a, b, Gx and Gy read once each, n with its cofactor
// word, and on a prime field p as the modulus, b three more times for 3 b = b + b + b and p
// again over max(wp, wn) words for the compare bound. An Edwards curve reads d once more for
// the a != d rule and twice for 2 d, and has no compare bound.
int expected_reads(const Curve &curve) {
  int wp = curve.words_p;
  int wn = curve.words_n;
  int config = (curve.binary ? 0 : wp) + wn;
  if (curve.id != kLoaded) return config;
  int derive = 4 * wp + wn + 1;
  if (curve.edwards) {
    derive += wp + wp + 2 * wp;
  } else if (!curve.binary) {
    derive += wp + 3 * wp + std::max(wp, wn);
  }
  return config + derive;
}

void reset() {
  top->start_i = 0;
  top->abort_i = 0;
  top->table_write_i = 0;
  top->rf_clear_i = 0;
  top->scalar_req_i = 0;
  top->rst_ni = 0;
  tick();
  tick();
  top->rst_ni = 1;
  tick();
}

void stage(const std::vector<uint64_t> &table) {
  for (size_t i = 0; i < table.size(); i++) {
    top->table_write_i = 1;
    top->table_addr_i = kCurveAddr + i;
    top->table_data_i = table[i];
    tick();
  }
  top->table_write_i = 0;
}

Job run(const Curve &curve, const std::vector<uint64_t> &table, int words_p, int words_n) {
  stage(table);
  top->rf_clear_i = 1;
  tick();
  top->rf_clear_i = 0;
  top->curve_i = curve.id;
  top->words_p_i = words_p;
  top->words_n_i = words_n;
  top->header_i = table[0];
  top->seed_i = kSeed;
  top->start_i = 1;
  tick();
  top->start_i = 0;
  Job job;
  for (job.cycles = 1; job.cycles < kTimeout; job.cycles++) {
    top->eval();
    if (top->table_read_o) {
      job.table_reads++;
      int offset = int(top->table_read_addr_o) - kCurveAddr;
      job.read_outside = job.read_outside || offset < 0 || offset >= int(table.size());
    }
    if (top->done_o) {
      job.done = true;
      break;
    }
    tick();
  }
  tick();
  return job;
}

Bn read_register(int reg) {
  Bn x = bn();
  BN_zero(x.get());
  for (int w = kMaxWords - 1; w >= 0; w--) {
    top->rf_addr_i = reg;
    top->rf_word_i = w;
    top->eval();
    BN_lshift(x.get(), x.get(), 64);
    Bn word = bn();
    BN_set_word(word.get(), top->rf_word_o);
    BN_add(x.get(), x.get(), word.get());
  }
  return x;
}

Bn read_element(bool order) {
  Bn x = bn();
  BN_zero(x.get());
  for (int w = kMaxWords - 1; w >= 0; w--) {
    top->elem_word_i = w;
    top->eval();
    BN_lshift(x.get(), x.get(), 64);
    Bn word = bn();
    BN_set_word(word.get(), order ? top->order_modulus_o : top->field_modulus_o);
    BN_add(x.get(), x.get(), word.get());
  }
  return x;
}

int window_of(int mode, int index) {
  top->scalar_req_i = mode << 10 | index;
  tick();
  top->eval();
  return top->scalar_rsp_o & 0xf;
}

void check_register(const Curve &curve, int reg, const BIGNUM *expect, const char *what) {
  Bn value = read_register(reg);
  check(BN_cmp(value.get(), expect) == 0, curve.name + " r" + std::to_string(reg) + " " + what);
}

void check_windows(const Curve &curve, int mode, const BIGNUM *exponent, const char *what) {
  bool equal = true;
  for (int i = 0; i < 4 * kMaxWords * 64 / 16; i++) {
    int expect = 0;
    for (int b = 0; b < 4; b++) expect |= BN_is_bit_set(exponent, 4 * i + b) << b;
    equal = equal && window_of(mode, i) == expect;
  }
  check(equal, curve.name + " exponent windows of " + what);
}

// Every constant of a set-up that finished
void check_setup(const Curve &curve, const Job &job) {
  check(job.done, curve.name + " set-up finishes");
  if (!job.done) return;
  std::printf("%s: set-up %llu cycles, %d table reads\n", curve.name.c_str(),
              (unsigned long long)job.cycles, job.table_reads);
  check(job.table_reads == expected_reads(curve),
        curve.name + " " + std::to_string(expected_reads(curve)) + " table reads");
  check(!job.read_outside, curve.name + " reads inside the staged table");
  check(!top->mismatch_o && !top->invalid_o, curve.name + " table accepted");
  check(!top->parity_error_o, curve.name + " no parity error");
  check(top->field_mode_o == curve.mode(), curve.name + " field mode");
  check(top->mul_edwards_o == curve.edwards, curve.name + " Edwards bit of the mode");
  if (curve.id == kLoaded && curve.edwards) {
    // Call flag 0 picks the a = -1 formulas on an Edwards curve
    Bn minus_1 = bn_copy(curve.p.get());
    BN_sub_word(minus_1.get(), 1);
    check(top->a_minus_3_o == (BN_cmp(minus_1.get(), curve.a.get()) == 0),
          curve.name + " a = p - 1 flag");
  } else if (curve.id == kLoaded && !curve.binary) {
    Bn minus_3 = bn_copy(curve.p.get());
    BN_sub_word(minus_3.get(), 3);
    check(top->a_minus_3_o == (BN_cmp(minus_3.get(), curve.a.get()) == 0),
          curve.name + " a = p - 3 flag");
    // Count of j from 1 to 7 with j n at most p
    int bound = 0;
    Bn multiple = bn();
    for (int j = 1; j <= 7; j++) {
      BN_set_word(multiple.get(), j);
      BN_mul(multiple.get(), multiple.get(), curve.n.get(), ctx);
      if (BN_cmp(multiple.get(), curve.p.get()) <= 0) bound++;
    }
    check(top->compare_bound_o == bound, curve.name + " compare bound " + std::to_string(bound));
  }

  Field field(curve);
  Bn rn = power_of_two(64 * curve.words_n);
  BN_nnmod(rn.get(), rn.get(), curve.n.get(), ctx);
  Bn r2n = bn();
  BN_mod_mul(r2n.get(), rn.get(), rn.get(), curve.n.get(), ctx);
  Bn one = bn();
  BN_one(one.get());
  Bn zero = bn();
  BN_zero(zero.get());

  check_register(curve, kOneP, field.form(one.get()).get(), "one");
  Bn r2p = field.form(field.form(one.get()).get());
  check_register(curve, kR2P, r2p.get(), "R^2");
  check_register(curve, kA, field.form(curve.a.get()).get(), "a");
  check_register(curve, kB, field.form(curve.b.get()).get(), curve.edwards ? "d" : "b");
  if (curve.binary) {
    check_register(curve, kB3, zero.get(), "unused");
  } else if (curve.edwards) {
    Bn d2 = bn();
    BN_mod_add(d2.get(), curve.b.get(), curve.b.get(), curve.p.get(), ctx);
    check_register(curve, kB3, field.form(d2.get()).get(), "2 d");
  } else {
    Bn b3 = bn();
    BN_mod_add(b3.get(), curve.b.get(), curve.b.get(), curve.p.get(), ctx);
    BN_mod_add(b3.get(), b3.get(), curve.b.get(), curve.p.get(), ctx);
    check_register(curve, kB3, field.form(b3.get()).get(), "3 b");
  }
  check_register(curve, kR2N, r2n.get(), "R^2 mod n");
  check_register(curve, kGx, field.form(curve.gx.get()).get(), "Gx");
  check_register(curve, kGy, field.form(curve.gy.get()).get(), "Gy");

  // Bit lengths and exponents
  int bits_p = curve.binary ? curve.m : BN_num_bits(curve.p.get());
  check(top->bits_p_o == bits_p, curve.name + " bit length of the field");
  check(top->bits_n_o == BN_num_bits(curve.n.get()), curve.name + " bit length of n");
  Bn exponent = bn();
  if (curve.binary) {
    exponent = power_of_two(curve.m);
  } else {
    BN_copy(exponent.get(), curve.p.get());
  }
  BN_sub_word(exponent.get(), 2);
  check_windows(curve, kExponentP, exponent.get(), curve.binary ? "2^m - 2" : "p - 2");
  if (!curve.binary) {
    BN_copy(exponent.get(), curve.p.get());
    BN_sub_word(exponent.get(), 3);
    BN_rshift1(exponent.get(), exponent.get());
    check_windows(curve, kExponentHalfP, exponent.get(), "(p - 3) / 2");
  }
  BN_copy(exponent.get(), curve.n.get());
  BN_sub_word(exponent.get(), 2);
  check_windows(curve, kExponentN, exponent.get(), "n - 2");

  // Multiplier moduli and inverses
  Bn modulus = read_element(false);
  Bn expect_modulus = bn_copy(curve.p.get());
  if (curve.mode() == kBinaryFast) BN_clear_bit(expect_modulus.get(), curve.m);
  check(BN_cmp(modulus.get(), expect_modulus.get()) == 0, curve.name + " multiplier field modulus");
  Bn order = read_element(true);
  check(BN_cmp(order.get(), curve.n.get()) == 0, curve.name + " multiplier group order");
  check(top->order_inverse_o * word_of(curve.n.get(), 0) == ~0ull, curve.name + " -n^-1 mod 2^64");
  if (curve.binary) {
    check(clmul_low(top->poly_inverse_o, word_of(curve.p.get(), 0)) == 1,
          curve.name + " polynomial inverse mod x^64");
  } else {
    check(top->field_inverse_o * word_of(curve.p.get(), 0) == ~0ull,
          curve.name + " -p^-1 mod 2^64");
  }
  check(top->seed_seen_o && top->seed_o == kSeed, curve.name + " dummy-row seed");

  // ALU squarer controls
  check(top->alu_configured_o, curve.name + " ALU configured");
  check(top->alu_binary_o == curve.binary, curve.name + " ALU field type");
  check(top->alu_fast_o == (curve.mode() == kBinaryFast), curve.name + " ALU fast path");
  if (curve.binary) {
    int terms[4] = {0, curve.k1, curve.k2, curve.k3};
    bool controls = top->alu_low_bits_o == curve.m;
    for (int t = 0; t < 4; t++) {
      top->term_i = t;
      top->eval();
      if (t == 0 || t == 3 || curve.pentanomial) {
        controls = controls && top->alu_shift_o == curve.m - terms[t] && top->alu_term_o == terms[t];
      }
    }
    int enable = curve.pentanomial ? 0xf : 0x9;
    controls = controls && top->alu_term_enable_o == enable;
    check(controls, curve.name + " squarer shift controls");
  }
}

void rom_curves() {
  const std::pair<const char *, int> names[] = {
      {"prime256v1", kP256}, {"secp224r1", kP224}, {"sect233r1", kB233}, {"sect283r1", kB283}};
  for (const auto &[name, id] : names) {
    Curve curve = named_curve(name, id);
    Job job = run(curve, table_of(curve), curve.words_p, curve.words_n);
    check_setup(curve, job);
  }
  Curve ed25519 = edwards25519(kEd25519);
  check_setup(ed25519, run(ed25519, table_of(ed25519), ed25519.words_p, ed25519.words_n));
  std::vector<uint64_t> ed_table = table_of(ed25519);
  ed_table[1] ^= 1ull << 5;
  Job ed_job = run(ed25519, ed_table, ed25519.words_p, ed25519.words_n);
  check(ed_job.done && top->mismatch_o, "edwards25519 staged p differing from the ROM");

  // A staged n that differs from the ROM in one bit
  for (const auto &[name, id] : {names[0], names[2]}) {
    Curve curve = named_curve(name, id);
    std::vector<uint64_t> table = table_of(curve);
    table[table.size() - 2] ^= 1ull << 40;
    Job job = run(curve, table, curve.words_p, curve.words_n);
    check(job.done && top->mismatch_o, curve.name + " staged n differing from the ROM");
  }

  // Abort in the middle, then a back-to-back set-up on another curve
  Curve first = named_curve("sect283r1", kB283);
  stage(table_of(first));
  top->curve_i = first.id;
  top->words_p_i = first.words_p;
  top->words_n_i = first.words_n;
  top->start_i = 1;
  tick();
  top->start_i = 0;
  for (int i = 0; i < 20; i++) tick();
  top->abort_i = 1;
  tick();
  top->abort_i = 0;
  for (int i = 0; i < 80; i++) tick();
  Curve second = named_curve("prime256v1", kP256);
  check_setup(second, run(second, table_of(second), second.words_p, second.words_n));
}

// y^2 + xy = x^3 + 1 over GF(2)[x]/(x^233 + x^159 + 1). The field is the reciprocal
// representation of sect233k1's, so the Koblitz group has the same order and cofactor 4.
Curve montgomery_curve() {
  Curve reference = named_curve("sect233k1", kLoaded);
  int terms[] = {233, 159, 0, -1};
  Bn f = bn(), a = bn(), b = bn(), x = bn();
  BN_GF2m_arr2poly(terms, f.get());
  BN_zero(a.get());
  BN_one(b.get());
  EC_GROUP *group = EC_GROUP_new_curve_GF2m(f.get(), a.get(), b.get(), ctx);
  EC_POINT *point = EC_POINT_new(group);
  for (unsigned long start = 2;; start++) {
    BN_set_word(x.get(), start);
    if (EC_POINT_set_compressed_coordinates(group, point, x.get(), 0, ctx)) {
      EC_POINT_mul(group, point, nullptr, point, reference.h.get(), ctx);
      if (!EC_POINT_is_at_infinity(group, point)) break;
    }
    ERR_clear_error();
  }
  EC_POINT *check_point = EC_POINT_new(group);
  EC_POINT_mul(group, check_point, nullptr, point, reference.n.get(), ctx);
  check(EC_POINT_is_at_infinity(group, check_point), "x^233 + x^159 + 1 generator of order n");
  EC_GROUP_set_generator(group, point, reference.n.get(), reference.h.get());
  Curve curve;
  curve.name = "x^233+x^159+1";
  load_group(curve, group);
  EC_POINT_free(check_point);
  EC_POINT_free(point);
  EC_GROUP_free(group);
  return curve;
}

// The least nonsquare from 2 up, for d
Bn nonsquare(const BIGNUM *p) {
  Bn d = bn();
  for (unsigned long value = 2; value < 1000; value++) {
    BN_set_word(d.get(), value);
    if (BN_kronecker(d.get(), p, ctx) == -1) break;
  }
  return d;
}

std::vector<Curve> edwards_tables() {
  struct Plan {
    const char *field_curve;
    long a;
  };
  // P-224's p is 1 mod 4, so -1 is a square there. a = -3 on P-256 is not the a = -1 form.
  const Plan plans[] = {{"secp128r1", 4}, {"secp224r1", -1}, {"prime256v1", -3},
                        {"secp384r1", 1}, {"secp521r1", 9}};
  std::vector<Curve> curves;
  for (const Plan &plan : plans) {
    Curve field = named_curve(plan.field_curve, kLoaded);
    Bn a = bn();
    BN_set_word(a.get(), std::labs(plan.a));
    if (plan.a < 0) BN_sub(a.get(), field.p.get(), a.get());
    Bn d = nonsquare(field.p.get());
    curves.push_back(edwards_curve(std::string("Edwards over ") + plan.field_curve + " a " +
                                       std::to_string(plan.a),
                                   plan.field_curve, a.get(), d.get()));
  }
  return curves;
}

void loaded_curves() {
  const char *names[] = {"secp128r1", "secp128r2", "sect131r1", "sect163k1", "sect233k1", "prime256v1",
                         "secp384r1", "secp521r1", "sect571r1"};
  for (const char *name : names) {
    Curve curve = named_curve(name, kLoaded);
    curve.name = std::string("loaded ") + name;
    check_setup(curve, run(curve, table_of(curve), curve.words_p, curve.words_n));
  }
  Curve mont = montgomery_curve();
  check(mont.mode() == kBinaryMont, "x^233 + x^159 + 1 is off the fast path");
  check_setup(mont, run(mont, table_of(mont), mont.words_p, mont.words_n));

  // The length depends on the curve only: secp384r1 with G and with 2 G
  Curve first = named_curve("secp384r1", kLoaded);
  first.name = "secp384r1 with G";
  Job job_g = run(first, table_of(first), first.words_p, first.words_n);
  check_setup(first, job_g);
  Curve second = named_curve("secp384r1", kLoaded);
  second.name = "secp384r1 with 2G";
  EC_GROUP *group = EC_GROUP_new_by_curve_name(OBJ_sn2nid("secp384r1"));
  EC_POINT *point = EC_POINT_new(group);
  EC_POINT_dbl(group, point, EC_GROUP_get0_generator(group), ctx);
  EC_POINT_get_affine_coordinates(group, point, second.gx.get(), second.gy.get(), ctx);
  EC_POINT_free(point);
  EC_GROUP_free(group);
  Job job_2g = run(second, table_of(second), second.words_p, second.words_n);
  check_setup(second, job_2g);
  check(job_g.cycles == job_2g.cycles, "secp384r1 set-up length independent of G");

  // a = 0 is an ordinary short-Weierstrass curve
  Curve koblitz = named_curve("secp256k1", kLoaded);
  koblitz.name = "loaded secp256k1";
  check_setup(koblitz, run(koblitz, table_of(koblitz), koblitz.words_p, koblitz.words_n));

  // Twisted Edwards tables from 2 to 9 words, with a of -1, 1, -3 and a general square
  Curve loaded_25519 = edwards25519(kLoaded);
  check_setup(loaded_25519,
              run(loaded_25519, table_of(loaded_25519), loaded_25519.words_p, loaded_25519.words_n));
  for (const Curve &curve : edwards_tables()) {
    check_setup(curve, run(curve, table_of(curve), curve.words_p, curve.words_n));
  }
}

// Tables that break one acceptance rule each
void rejected_tables() {
  struct Case {
    const char *curve;
    const char *what;
    void (*edit)(const Curve &, std::vector<uint64_t> &);
  };
  const Case cases[] = {
      {"secp128r1", "even p", [](const Curve &, std::vector<uint64_t> &t) { t[1] ^= 1; }},
      {"secp128r1", "p below 2^127",
       [](const Curve &, std::vector<uint64_t> &t) { t[2] &= ~(1ull << 63); }},
      {"secp384r1", "a equal to p",
       [](const Curve &c, std::vector<uint64_t> &t) {
         for (int w = 0; w < c.words_p; w++) t[1 + c.words_p + w] = t[1 + w];
       }},
      {"secp384r1", "b zero",
       [](const Curve &c, std::vector<uint64_t> &t) {
         for (int w = 0; w < c.words_p; w++) t[1 + 2 * c.words_p + w] = 0;
       }},
      {"secp521r1", "Gy above p",
       [](const Curve &c, std::vector<uint64_t> &t) { t[4 * c.words_p + c.words_p] |= 1ull << 9; }},
      {"secp384r1", "even n",
       [](const Curve &c, std::vector<uint64_t> &t) { t[1 + 5 * c.words_p] ^= 1; }},
      {"sect163k1", "cofactor zero", [](const Curve &, std::vector<uint64_t> &t) { t.back() = 0; }},
      {"sect233k1", "Gx of degree m",
       [](const Curve &c, std::vector<uint64_t> &t) {
         t[1 + 2 * c.words_p + c.m / 64] |= 1ull << (c.m % 64);
       }},
      {"sect571r1", "b zero",
       [](const Curve &c, std::vector<uint64_t> &t) {
         for (int w = 0; w < c.words_p; w++) t[1 + c.words_p + w] = 0;
       }},
      {"sect163k1", "FIELD 2", [](const Curve &, std::vector<uint64_t> &t) { t[0] ^= 3; }},
      {"sect163k1", "reserved header bit", [](const Curve &, std::vector<uint64_t> &t) {
         t[0] |= 1ull << 6; }},
      {"sect163k1", "pentanomial with K2 at K1",
       [](const Curve &c, std::vector<uint64_t> &t) {
         t[0] = (t[0] & ~(0xfffull << 40)) | uint64_t(c.k1) << 40;
       }},
      {"sect131r1", "trinomial header on a pentanomial",
       [](const Curve &, std::vector<uint64_t> &t) { t[0] &= ~(1ull << 4); }},
      {"secp128r1", "prime with M set", [](const Curve &, std::vector<uint64_t> &t) {
         t[0] |= 1ull << 16; }},
  };
  for (const Case &entry : cases) {
    Curve curve = named_curve(entry.curve, kLoaded);
    std::vector<uint64_t> table = table_of(curve);
    entry.edit(curve, table);
    Job job = run(curve, table, curve.words_p, curve.words_n);
    check(job.done && top->invalid_o, std::string(entry.curve) + " rejected for " + entry.what);
  }

  // Edwards rules: prime rules with d in place of b, a nonzero and not d
  struct EdwardsCase {
    const char *what;
    void (*edit)(const Curve &, std::vector<uint64_t> &);
  };
  const EdwardsCase edwards_cases[] = {
      {"a zero",
       [](const Curve &c, std::vector<uint64_t> &t) {
         for (int w = 0; w < c.words_p; w++) t[1 + c.words_p + w] = 0;
       }},
      {"d zero",
       [](const Curve &c, std::vector<uint64_t> &t) {
         for (int w = 0; w < c.words_p; w++) t[1 + 2 * c.words_p + w] = 0;
       }},
      {"a equal to d",
       [](const Curve &c, std::vector<uint64_t> &t) {
         for (int w = 0; w < c.words_p; w++) t[1 + c.words_p + w] = t[1 + 2 * c.words_p + w];
       }},
      {"d equal to p",
       [](const Curve &c, std::vector<uint64_t> &t) {
         for (int w = 0; w < c.words_p; w++) t[1 + 2 * c.words_p + w] = t[1 + w];
       }},
      {"a equal to p",
       [](const Curve &c, std::vector<uint64_t> &t) {
         for (int w = 0; w < c.words_p; w++) t[1 + c.words_p + w] = t[1 + w];
       }},
      {"Gx equal to p",
       [](const Curve &c, std::vector<uint64_t> &t) {
         for (int w = 0; w < c.words_p; w++) t[1 + 3 * c.words_p + w] = t[1 + w];
       }},
      {"even p", [](const Curve &, std::vector<uint64_t> &t) { t[1] ^= 1; }},
      {"PENTA set", [](const Curve &, std::vector<uint64_t> &t) { t[0] |= 1ull << 4; }},
      {"K3 set", [](const Curve &, std::vector<uint64_t> &t) { t[0] |= 1ull << 52; }},
      {"FIELD 3", [](const Curve &, std::vector<uint64_t> &t) { t[0] |= 1; }},
  };
  std::vector<Curve> edwards = edwards_tables();
  edwards.push_back(edwards25519(kLoaded));
  for (const EdwardsCase &entry : edwards_cases) {
    for (const Curve *curve : {&edwards.front(), &edwards.back()}) {
      std::vector<uint64_t> table = table_of(*curve);
      entry.edit(*curve, table);
      Job job = run(*curve, table, curve->words_p, curve->words_n);
      check(job.done && top->invalid_o, curve->name + " rejected for " + entry.what);
    }
  }

  // a equal to d in its low word only is accepted
  {
    const Curve &curve = edwards.back();
    std::vector<uint64_t> table = table_of(curve);
    table[1 + curve.words_p] = table[1 + 2 * curve.words_p];
    Job job = run(curve, table, curve.words_p, curve.words_n);
    check(job.done && !top->invalid_o, curve.name + " accepted with a and d equal in word 0 only");
  }

  // Size word and header disagree on the word count
  Curve curve = named_curve("secp384r1", kLoaded);
  Job job = run(curve, table_of(curve), curve.words_p - 1, curve.words_n);
  check(job.done && top->invalid_o, "secp384r1 rejected for a size word differing from WP");

  // m below 128 with a consistent word count
  Curve small = named_curve("sect131r1", kLoaded);
  std::vector<uint64_t> table = table_of(small);
  table[0] = (table[0] & ~(0xfffull << 16) & ~(0xfull << 8)) | 127ull << 16 | 2ull << 8;
  job = run(small, table, 2, small.words_n);
  check(job.done && top->invalid_o, "sect131r1 rejected for m = 127");
}

}  // namespace

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  ctx = BN_CTX_new();
  top = std::make_unique<Vtb_setup>(context.get());
  reset();
  rom_curves();
  loaded_curves();
  rejected_tables();
  std::printf("%d passed, %d failed\n", passed, failed);
  top->final();
#if VM_COVERAGE
  context->coveragep()->write();
#endif
  top.reset();
  BN_CTX_free(ctx);
  return failed ? 1 : 0;
}
