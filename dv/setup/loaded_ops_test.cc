// Secret-scalar operations and binary verification on loaded curve tables, against OpenSSL
#include <openssl/bn.h>
#include <openssl/ec.h>
#include <openssl/ecdsa.h>
#include <openssl/err.h>
#include <openssl/objects.h>

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_core.h"
#include "verilated.h"

namespace {

constexpr int kStageCurve = 4;
constexpr int kStageOperand = 60;
constexpr int kStageResult = 105;
constexpr uint64_t kTimeout = 3000000;
constexpr int kOpSign = 0x01;
constexpr int kOpVerify = 0x02;
constexpr int kOpEcdh = 0x03;
constexpr int kOpPointMul = 0x06;
constexpr int kStatusOk = 0x00;
constexpr int kStatusSigInvalid = 0x01;

using Words = std::vector<uint64_t>;
using Bn = std::unique_ptr<BIGNUM, decltype(&BN_free)>;

Bn bn() { return Bn(BN_new(), BN_free); }

std::unique_ptr<Vtb_core> top;
BN_CTX *ctx;
std::mt19937_64 rng(0x10ad3d);
std::mt19937_64 entropy(0xe7a0);
uint64_t cycle = 0;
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

Words words_of(const BIGNUM *x, int count) {
  std::vector<unsigned char> bytes(8 * count);
  BN_bn2lebinpad(x, bytes.data(), bytes.size());
  Words out(count);
  for (int w = 0; w < count; w++) {
    for (int b = 7; b >= 0; b--) out[w] = out[w] << 8 | bytes[8 * w + b];
  }
  return out;
}

// Random words are offered in every cycle, and the key port is never used
void tick() {
  top->clk_i = 0;
  top->rng_valid_i = 1;
  top->key_req_ready_i = 1;
  top->eval();
  bool taken = top->rng_ready_o;
  top->clk_i = 1;
  top->eval();
  if (taken) top->rng_data_i = entropy();
  cycle++;
}

template <typename Valid, typename Ready>
void handshake(Valid valid, Ready ready) {
  *valid = 1;
  for (;;) {
    top->eval();
    bool taken = ready();
    tick();
    if (taken) break;
  }
  *valid = 0;
}

void stage_write(int addr, uint64_t data) {
  top->stage_wr_bank_i = 0;
  top->stage_wr_addr_i = addr;
  top->stage_wr_data_i = data;
  handshake(&top->stage_wr_valid_i, [] { return top->stage_wr_ready_o; });
}

uint64_t stage_read(int addr) {
  top->stage_rd_bank_i = 0;
  top->stage_rd_addr_i = addr;
  handshake(&top->stage_rd_valid_i, [] { return top->stage_rd_ready_o; });
  top->eval();
  check(top->stage_rd_data_valid_o, "stage read data valid");
  return top->stage_rd_data_o;
}

void reset() {
  top->stage_wr_valid_i = 0;
  top->stage_rd_valid_i = 0;
  top->dispatch_valid_i = 0;
  top->kill_valid_i = 0;
  top->done_ready_i = 0;
  top->release_valid_i = 0;
  top->key_rsp_valid_i = 0;
  top->key_rsp_denied_i = 0;
  top->key_rsp_stale_i = 0;
  top->entropy_fail_i = 0;
  top->rng_data_i = entropy();
  top->rst_ni = 0;
  for (int i = 0; i < 4; i++) tick();
  top->rst_ni = 1;
  for (int i = 0; i < 400 && top->bank_free_o != 3; i++) tick();
}

struct Curve {
  std::string name;
  EC_GROUP *group = nullptr;
  bool binary = false;
  int m = 0, k1 = 0, k2 = 0, k3 = 0;
  int wp = 0, wn = 0;
  Bn p = bn(), a = bn(), b = bn(), gx = bn(), gy = bn(), n = bn(), h = bn();
};

Curve from_group(const std::string &name, EC_GROUP *group) {
  Curve c;
  c.name = name;
  c.group = group;
  EC_GROUP_get_curve(group, c.p.get(), c.a.get(), c.b.get(), ctx);
  EC_POINT_get_affine_coordinates(group, EC_GROUP_get0_generator(group), c.gx.get(),
                                  c.gy.get(), ctx);
  BN_copy(c.n.get(), EC_GROUP_get0_order(group));
  BN_copy(c.h.get(), EC_GROUP_get0_cofactor(group));
  c.binary = EC_GROUP_get_field_type(group) == NID_X9_62_characteristic_two_field;
  if (c.binary) {
    int terms[6];
    int used = BN_GF2m_poly2arr(c.p.get(), terms, 6);
    c.m = terms[0];
    c.k3 = terms[1];
    if (used == 6) {
      c.k2 = terms[2];
      c.k1 = terms[3];
    }
    c.wp = (c.m + 63) / 64;
  } else {
    c.wp = (BN_num_bits(c.p.get()) + 63) / 64;
  }
  c.wn = (BN_num_bits(c.n.get()) + 63) / 64;
  return c;
}

Curve named(const char *name) {
  EC_GROUP *group = EC_GROUP_new_by_curve_name(OBJ_sn2nid(name));
  if (!group) {
    std::printf("FAIL OpenSSL has no curve %s\n", name);
    std::exit(1);
  }
  return from_group(name, group);
}

// y^2 + xy = x^3 + 1 over GF(2)[x]/(x^233 + x^159 + 1), the reciprocal representation of
// sect233k1's field, so the group has sect233k1's order and cofactor
Curve montgomery_curve() {
  Curve reference = named("sect233k1");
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
  EC_POINT *order_check = EC_POINT_new(group);
  EC_POINT_mul(group, order_check, nullptr, point, reference.n.get(), ctx);
  check(EC_POINT_is_at_infinity(group, order_check), "x^233 + x^159 + 1 generator of order n");
  EC_GROUP_set_generator(group, point, reference.n.get(), reference.h.get());
  EC_POINT_free(order_check);
  EC_POINT_free(point);
  EC_GROUP_free(reference.group);
  return from_group("x^233+x^159+1", group);
}

// y^2 = x^3 + b over a 128-bit p = 12 n - 1 with n and p prime. As p = 2 mod 3 the curve is
// supersingular with p + 1 = 12 n points, so its cofactor is 12 and p lies above 8 n, which
// no built-in OpenSSL prime curve of 128 to 576 bits has (secp128r2, cofactor 4, is the
// largest)
Curve cofactor12_curve() {
  Bn n = bn(), p = bn(), a = bn(), b = bn(), x = bn(), h = bn();
  std::vector<unsigned char> bytes(16);
  for (;;) {
    for (auto &byte : bytes) byte = rng();
    BN_bin2bn(bytes.data(), bytes.size(), n.get());
    BN_mask_bits(n.get(), 125);
    BN_set_bit(n.get(), 124);
    BN_set_bit(n.get(), 0);
    BN_copy(p.get(), n.get());
    BN_mul_word(p.get(), 12);
    BN_sub_word(p.get(), 1);
    if (BN_num_bits(p.get()) == 128 && BN_check_prime(n.get(), ctx, nullptr) == 1 &&
        BN_check_prime(p.get(), ctx, nullptr) == 1) {
      break;
    }
  }
  BN_zero(a.get());
  BN_bin2bn(bytes.data(), 8, b.get());
  BN_set_word(h.get(), 12);
  EC_GROUP *group = EC_GROUP_new_curve_GFp(p.get(), a.get(), b.get(), ctx);
  EC_POINT *point = EC_POINT_new(group);
  for (;;) {
    for (auto &byte : bytes) byte = rng();
    BN_bin2bn(bytes.data(), bytes.size(), x.get());
    BN_nnmod(x.get(), x.get(), p.get(), ctx);
    if (EC_POINT_set_compressed_coordinates(group, point, x.get(), 0, ctx)) {
      EC_POINT_mul(group, point, nullptr, point, h.get(), ctx);
      if (!EC_POINT_is_at_infinity(group, point)) break;
    }
    ERR_clear_error();
  }
  EC_POINT *order_check = EC_POINT_new(group);
  EC_POINT_mul(group, order_check, nullptr, point, n.get(), ctx);
  check(EC_POINT_is_at_infinity(group, order_check), "cofactor-12 generator of order n");
  EC_GROUP_set_generator(group, point, n.get(), h.get());
  EC_POINT_free(order_check);
  EC_POINT_free(point);
  return from_group("cofactor-12", group);
}

// G = h P for the first P found from small x, checked to have order n
Curve with_generator(const std::string &name, EC_GROUP *group, const BIGNUM *n, const BIGNUM *h) {
  EC_POINT *point = EC_POINT_new(group);
  EC_POINT *order_check = EC_POINT_new(group);
  Bn x = bn();
  for (unsigned long start = 2;; start++) {
    BN_set_word(x.get(), start);
    if (EC_POINT_set_compressed_coordinates(group, point, x.get(), 0, ctx)) {
      EC_POINT_mul(group, point, nullptr, point, h, ctx);
      if (!EC_POINT_is_at_infinity(group, point)) break;
    }
    ERR_clear_error();
  }
  EC_POINT_mul(group, order_check, nullptr, point, n, ctx);
  check(EC_POINT_is_at_infinity(group, order_check), name + " generator of order n");
  EC_GROUP_set_generator(group, point, n, h);
  EC_POINT_free(order_check);
  EC_POINT_free(point);
  return from_group(name, group);
}

// Curves whose field needs more words than n (wp > wn). OpenSSL has none built in, so we build
// two whose order we can count without it, and OpenSSL checks n G = O for each.

// y^2 = x^3 + 1 over p = h n - 1 with n and p prime, h a multiple of 6 and p of the given bit
// length. As p = 2 mod 3 the curve is supersingular with p + 1 points, so its cofactor is h.
// n is taken just below 2^bits / h, so that p lies just below 2^bits and the draws of lambda
// below p are almost never rejected, which keeps the job lengths equal. A curve of this kind
// with b = 0 (y^2 = x^3 + x over p = 3 mod 4) would be simpler, but a table with b = 0 is
// CURVE_INVALID.
Curve supersingular_curve(const std::string &name, int bits, unsigned long h_word) {
  Bn n = bn(), p = bn(), zero = bn(), one = bn(), top = bn();
  BN_zero(zero.get());
  BN_one(one.get());
  BN_zero(top.get());
  BN_set_bit(top.get(), bits);
  BN_div_word(top.get(), h_word);
  for (;;) {
    BN_copy(n.get(), top.get());
    BN_sub_word(n.get(), rng() >> 1);
    BN_set_bit(n.get(), 0);
    BN_copy(p.get(), n.get());
    BN_mul_word(p.get(), h_word);
    BN_sub_word(p.get(), 1);
    if (BN_check_prime(n.get(), ctx, nullptr) == 1 && BN_check_prime(p.get(), ctx, nullptr) == 1) {
      break;
    }
  }
  Bn h = bn();
  BN_set_word(h.get(), h_word);
  EC_GROUP *group = EC_GROUP_new_curve_GFp(p.get(), zero.get(), one.get(), ctx);
  return with_generator(name, group, n.get(), h.get());
}

// p = 6 n - 1 of 130 bits with n of 128 bits, so p takes three words and n two
Curve wide_prime_curve() { return supersingular_curve("y^2=x^3+1 mod 6n-1", 130, 6); }

// Integer square root, rounded down, by Newton's iteration from above
Bn integer_sqrt(const BIGNUM *v) {
  Bn x = bn(), y = bn(), quotient = bn();
  BN_zero(x.get());
  if (BN_is_zero(v)) return x;
  BN_set_bit(x.get(), (BN_num_bits(v) + 1) / 2);
  for (;;) {
    BN_div(quotient.get(), nullptr, v, x.get(), ctx);
    BN_add(y.get(), x.get(), quotient.get());
    BN_rshift1(y.get(), y.get());
    if (BN_cmp(y.get(), x.get()) >= 0) return x;
    BN_copy(x.get(), y.get());
  }
}

// x^2 + 3 y^2 = p for a prime p = 1 mod 3, by Cornacchia's algorithm
bool norm_form(const BIGNUM *p, BIGNUM *x, BIGNUM *y) {
  Bn minus3 = bn(), a = bn(), b = bn(), t = bn(), rest = bn(), half = bn();
  BN_copy(minus3.get(), p);
  BN_sub_word(minus3.get(), 3);
  if (!BN_mod_sqrt(b.get(), minus3.get(), p, ctx)) {
    ERR_clear_error();
    return false;
  }
  BN_rshift1(half.get(), p);
  if (BN_cmp(b.get(), half.get()) < 0) BN_sub(b.get(), p, b.get());
  BN_copy(a.get(), p);
  for (;;) {
    BN_sqr(t.get(), b.get(), ctx);
    if (BN_cmp(t.get(), p) < 0) break;
    BN_mod(t.get(), a.get(), b.get(), ctx);
    BN_copy(a.get(), b.get());
    BN_copy(b.get(), t.get());
  }
  BN_sqr(t.get(), b.get(), ctx);
  BN_sub(rest.get(), p, t.get());
  if (BN_mod_word(rest.get(), 3) != 0) return false;
  BN_div_word(rest.get(), 3);
  Bn root = integer_sqrt(rest.get());
  BN_sqr(t.get(), root.get(), ctx);
  if (BN_cmp(t.get(), rest.get()) != 0) return false;
  BN_copy(x, b.get());
  BN_copy(y, root.get());
  return true;
}

// Ordinary curve y^2 = x^3 + b over a p = 1 mod 3 just above 2^bits with a cofactor of 2 to 4,
// so that n takes one word less than p and p lies below 5 n, where the verification takes the
// projective compare. With p = x^2 + 3 y^2 the six curves y^2 = x^3 + b have p + 1 - t points
// for t in {+-2 x, +-(x + 3 y), +-(x - 3 y)}. We keep a count h n with n prime and find b by
// checking n G = O on the curves of small b.
Curve cube_root_curve(int bits) {
  Bn p = bn(), x = bn(), y = bn(), count = bn(), n = bn(), h = bn(), b = bn(), zero = bn();
  Bn traces[3] = {bn(), bn(), bn()};
  BN_zero(zero.get());
  std::vector<unsigned char> bytes(bits / 8 - 1);
  for (;;) {
    for (auto &byte : bytes) byte = rng();
    BN_bin2bn(bytes.data(), bytes.size(), p.get());
    BN_set_bit(p.get(), bits);
    BN_sub_word(p.get(), BN_mod_word(p.get(), 6));
    BN_add_word(p.get(), 1);
    if (BN_check_prime(p.get(), ctx, nullptr) != 1 || !norm_form(p.get(), x.get(), y.get())) {
      continue;
    }
    BN_lshift1(traces[0].get(), x.get());
    BN_mul_word(y.get(), 3);
    BN_add(traces[1].get(), x.get(), y.get());
    BN_sub(traces[2].get(), x.get(), y.get());
    for (const Bn &trace : traces) {
      for (bool plus : {false, true}) {
        BN_copy(count.get(), p.get());
        BN_add_word(count.get(), 1);
        if (plus) {
          BN_add(count.get(), count.get(), trace.get());
        } else {
          BN_sub(count.get(), count.get(), trace.get());
        }
        for (unsigned long cofactor : {2ul, 3ul, 4ul}) {
          if (BN_mod_word(count.get(), cofactor) != 0) continue;
          BN_copy(n.get(), count.get());
          BN_div_word(n.get(), cofactor);
          if (BN_num_bits(n.get()) > bits || BN_check_prime(n.get(), ctx, nullptr) != 1) continue;
          BN_set_word(h.get(), cofactor);
          for (unsigned long small = 1; small < 64; small++) {
            BN_set_word(b.get(), small);
            EC_GROUP *group = EC_GROUP_new_curve_GFp(p.get(), zero.get(), b.get(), ctx);
            EC_POINT *point = EC_POINT_new(group);
            EC_POINT *order_check = EC_POINT_new(group);
            bool found = false;
            for (unsigned long start = 2; start < 64; start++) {
              BN_set_word(x.get(), start);
              if (EC_POINT_set_compressed_coordinates(group, point, x.get(), 0, ctx)) {
                EC_POINT_mul(group, point, nullptr, point, h.get(), ctx);
                if (EC_POINT_is_at_infinity(group, point)) continue;
                EC_POINT_mul(group, order_check, nullptr, point, n.get(), ctx);
                found = EC_POINT_is_at_infinity(group, order_check);
                break;
              }
              ERR_clear_error();
            }
            if (found) EC_GROUP_set_generator(group, point, n.get(), h.get());
            EC_POINT_free(order_check);
            EC_POINT_free(point);
            if (found) return from_group("y^2=x^3+b, cofactor " + std::to_string(cofactor), group);
            EC_GROUP_free(group);
          }
        }
      }
    }
  }
}

// Trace over GF(2^d) of an element of the subfield, as an element of the big field
Bn subfield_trace(const BIGNUM *z, int d, const BIGNUM *f) {
  Bn sum = bn(), power = bn();
  BN_zero(sum.get());
  BN_copy(power.get(), z);
  for (int i = 0; i < d; i++) {
    BN_GF2m_add(sum.get(), sum.get(), power.get());
    BN_GF2m_mod_sqr(power.get(), power.get(), f, ctx);
  }
  return sum;
}

// Rabin's test of a polynomial f of the given degree: x^(2^(degree/q)) - x prime to f for every
// prime q that divides the degree, in ascending powers, and last x^(2^degree) = x
std::vector<bool> rabin_conditions(const BIGNUM *f, int degree) {
  std::vector<int> primes;
  for (int q = 2; q <= degree; q++) {
    bool prime = true;
    for (int r = 2; r * r <= q; r++) prime = prime && q % r != 0;
    if (prime && degree % q == 0) primes.push_back(q);
  }
  Bn x = bn(), power = bn(), difference = bn();
  BN_set_word(x.get(), 2);
  BN_copy(power.get(), x.get());
  std::vector<bool> conditions;
  for (int i = 1; i <= degree; i++) {
    BN_GF2m_mod_sqr(power.get(), power.get(), f, ctx);
    for (int q : primes) {
      if (i != degree / q) continue;
      BN_GF2m_add(difference.get(), power.get(), x.get());
      Bn inverse = bn();
      conditions.push_back(!BN_is_zero(difference.get()) &&
                           BN_GF2m_mod_inv(inverse.get(), difference.get(), f, ctx) == 1);
      ERR_clear_error();
    }
  }
  conditions.push_back(BN_cmp(power.get(), x.get()) == 0);
  return conditions;
}

// The first irreducible trinomial of the given degree on the fast reduction path, or else the
// first such pentanomial, as exponents for BN_GF2m_arr2poly
std::vector<int> fast_polynomial(int degree) {
  auto fast = [degree](int k3) { return degree - k3 >= 64 && 3 * (degree - k3) >= degree - 1; };
  auto irreducible = [degree](const std::vector<int> &terms) {
    Bn f = bn();
    BN_GF2m_arr2poly(terms.data(), f.get());
    std::vector<bool> conditions = rabin_conditions(f.get(), degree);
    return std::find(conditions.begin(), conditions.end(), false) == conditions.end();
  };
  for (int k = 1; fast(k); k++) {
    std::vector<int> terms = {degree, k, 0, -1};
    if (irreducible(terms)) return terms;
  }
  for (int k3 = 3; fast(k3); k3++) {
    for (int k2 = 2; k2 < k3; k2++) {
      for (int k1 = 1; k1 < k2; k1++) {
        std::vector<int> terms = {degree, k3, k2, k1, 0, -1};
        if (irreducible(terms)) return terms;
      }
    }
  }
  return {};
}

// y^2 + xy = x^3 + x^2 + b over GF(2^m) = GF(2)[x]/(f), with b in a subfield GF(2^d). We count
// the points over GF(2^d) by their traces, lift the count to GF(2^m) by
// t_(i+1) = t_1 t_i - 2^d t_(i-1), and take the first b whose count over GF(2^m), with the points
// over GF(2^d) and the factors below 1,000 divided out, leaves a prime n of the given bit lengths
// and a cofactor of one word. m / d should be prime, because the points over every field between
// GF(2^d) and GF(2^m) divide the count too. Without prime_order, n need only be odd, for a field
// such as GF(2^128) where no subfield curve has a prime n of two words.
Curve subfield_curve(const std::string &name, const std::vector<int> &terms, int sub,
                     int min_bits, int max_bits, bool prime_order = true) {
  const int kDegree = terms[0];
  const int kSub = sub;
  const int kSubOrder = (1 << kSub) - 1;
  Bn f = bn(), exponent = bn(), beta = bn(), one = bn();
  BN_GF2m_arr2poly(terms.data(), f.get());
  BN_one(one.get());
  for (bool holds : rabin_conditions(f.get(), kDegree)) {
    check(holds, name + " polynomial passes Rabin's irreducibility test");
  }

  // beta of order 2^d - 1 generates GF(2^d)*
  std::vector<int> order_primes;
  for (int q = 2, rest = kSubOrder; q <= rest; q++) {
    if (rest % q != 0) continue;
    order_primes.push_back(q);
    while (rest % q == 0) rest /= q;
  }
  BN_zero(exponent.get());
  BN_set_bit(exponent.get(), kDegree);
  BN_sub_word(exponent.get(), 1);
  BN_div_word(exponent.get(), kSubOrder);
  for (unsigned long start = 2;; start++) {
    Bn base = bn();
    BN_set_word(base.get(), start);
    BN_GF2m_mod_exp(beta.get(), base.get(), exponent.get(), f.get(), ctx);
    bool full = true;
    for (int q : order_primes) {
      Bn part = bn(), e = bn();
      BN_set_word(e.get(), kSubOrder / q);
      BN_GF2m_mod_exp(part.get(), beta.get(), e.get(), f.get(), ctx);
      full = full && !BN_is_one(part.get());
    }
    if (full) break;
  }
  std::vector<Bn> elements;
  std::vector<Bn> inverse_squares;
  Bn element = bn();
  BN_one(element.get());
  for (int j = 0; j < kSubOrder; j++) {
    Bn inverse = bn();
    BN_GF2m_mod_inv(inverse.get(), element.get(), f.get(), ctx);
    BN_GF2m_mod_sqr(inverse.get(), inverse.get(), f.get(), ctx);
    elements.push_back(bn());
    BN_copy(elements.back().get(), element.get());
    inverse_squares.push_back(std::move(inverse));
    BN_GF2m_mod_mul(element.get(), element.get(), beta.get(), f.get(), ctx);
  }

  Bn b = bn(), n = bn(), h = bn(), term = bn(), small_count = bn(), total = bn();
  bool found = false;
  for (int index = 1; index < kSubOrder && !found; index++) {
    BN_copy(b.get(), elements[index].get());

    // Points over GF(2^d): infinity, (0, sqrt b), and two for each x with Tr(x + 1 + b / x^2) = 0
    long count = 2;
    for (int j = 0; j < kSubOrder; j++) {
      BN_GF2m_mod_mul(term.get(), b.get(), inverse_squares[j].get(), f.get(), ctx);
      BN_GF2m_add(term.get(), term.get(), elements[j].get());
      BN_GF2m_add(term.get(), term.get(), one.get());
      if (BN_is_zero(subfield_trace(term.get(), kSub, f.get()).get())) count += 2;
    }

    // Trace over GF(2^m), then the count with the small factors taken out
    Bn t1 = bn(), previous = bn(), current = bn(), next = bn(), scaled = bn();
    BN_set_word(t1.get(), (1 << kSub) + 1);
    BN_sub_word(t1.get(), count);
    BN_set_word(previous.get(), 2);
    BN_copy(current.get(), t1.get());
    for (int i = 1; i < kDegree / kSub; i++) {
      BN_mul(next.get(), t1.get(), current.get(), ctx);
      BN_copy(scaled.get(), previous.get());
      BN_lshift(scaled.get(), scaled.get(), kSub);
      BN_sub(next.get(), next.get(), scaled.get());
      BN_copy(previous.get(), current.get());
      BN_copy(current.get(), next.get());
    }
    BN_zero(total.get());
    BN_set_bit(total.get(), kDegree);
    BN_add_word(total.get(), 1);
    BN_sub(total.get(), total.get(), current.get());
    BN_set_word(small_count.get(), count);
    Bn remainder = bn();
    BN_div(n.get(), remainder.get(), total.get(), small_count.get(), ctx);
    check(BN_is_zero(remainder.get()),
          "points over GF(2^" + std::to_string(kSub) + ") divide the points over GF(2^" +
              std::to_string(kDegree) + ")");
    for (BN_ULONG q = 2; q < 1000; q++) {
      while (BN_mod_word(n.get(), q) == 0 && !BN_is_word(n.get(), q)) BN_div_word(n.get(), q);
    }
    BN_div(h.get(), nullptr, total.get(), n.get(), ctx);
    found = BN_num_bits(n.get()) >= min_bits && BN_num_bits(n.get()) <= max_bits &&
            BN_num_bits(h.get()) <= 64 && (!prime_order || BN_check_prime(n.get(), ctx, nullptr) == 1);
  }
  check(found, name + " has an order of the wanted length");
  EC_GROUP *group = EC_GROUP_new_curve_GF2m(f.get(), one.get(), b.get(), ctx);
  return with_generator(name, group, n.get(), h.get());
}

// m = 130 takes three words and an n of 65 to 128 bits two
Curve wide_binary_curve() {
  return subfield_curve("x^130+x^3+1 subfield", {130, 3, 0, -1}, 10, 65, 128);
}

Words table_of(const Curve &c) {
  Words table;
  if (c.binary) {
    table.push_back(1 | uint64_t(c.k1 != 0) << 4 | uint64_t(c.wp) << 8 | uint64_t(c.wn) << 12 |
                    uint64_t(c.m) << 16 | uint64_t(c.k1) << 28 | uint64_t(c.k2) << 40 |
                    uint64_t(c.k3) << 52);
  } else {
    table.push_back(uint64_t(c.wp) << 8 | uint64_t(c.wn) << 12);
    Words w = words_of(c.p.get(), c.wp);
    table.insert(table.end(), w.begin(), w.end());
  }
  for (const BIGNUM *x : {c.a.get(), c.b.get(), c.gx.get(), c.gy.get()}) {
    Words w = words_of(x, c.wp);
    table.insert(table.end(), w.begin(), w.end());
  }
  Words n = words_of(c.n.get(), c.wn);
  table.insert(table.end(), n.begin(), n.end());
  table.push_back(BN_get_word(c.h.get()));
  return table;
}

struct Outcome {
  int status = -1;
  int words = 0;
  uint64_t cycles = 0;
  Words result;
};

// One job in bank 0 on a loaded table, through done, the result read and the release
Outcome run_job(const Curve &c, int op, int digest_bits, const Words &operands) {
  int wd = (digest_bits + 63) / 64;
  stage_write(0, uint64_t(op) | uint64_t(digest_bits) << 48);
  stage_write(1, uint64_t(c.wp) << 8 | uint64_t(c.wn) << 12 | uint64_t(wd) << 16);
  Words table = table_of(c);
  for (size_t i = 0; i < table.size(); i++) stage_write(kStageCurve + i, table[i]);
  for (size_t i = 0; i < operands.size(); i++) stage_write(kStageOperand + i, operands[i]);
  top->dispatch_bank_i = 0;
  handshake(&top->dispatch_valid_i, [] { return top->dispatch_ready_o; });

  Outcome out;
  uint64_t start = cycle;
  top->done_ready_i = 1;
  while (cycle - start < kTimeout) {
    top->eval();
    if (top->done_valid_o) {
      out.status = top->done_status_o;
      out.words = top->done_words_o;
      out.cycles = cycle - start;
      tick();
      break;
    }
    tick();
  }
  top->done_ready_i = 0;
  check(out.status >= 0, c.name + " job done before the time-out");
  for (int i = 0; i < out.words; i++) out.result.push_back(stage_read(kStageResult + i));
  top->release_bank_i = 0;
  handshake(&top->release_valid_i, [] { return top->release_ready_o; });
  for (int i = 0; i < 400 && !(top->bank_free_o & 1); i++) tick();
  check(top->bank_free_o & 1, c.name + " bank free after release");
  return out;
}

Bn random_below(const BIGNUM *bound) {
  Bn x = bn();
  std::vector<unsigned char> bytes((BN_num_bits(bound) + 7) / 8);
  do {
    for (auto &byte : bytes) byte = rng();
    BN_bin2bn(bytes.data(), bytes.size(), x.get());
    BN_mask_bits(x.get(), BN_num_bits(bound));
  } while (BN_is_zero(x.get()) || BN_cmp(x.get(), bound) >= 0);
  return x;
}

void random_point(const Curve &c, BIGNUM *x, BIGNUM *y) {
  Bn k = random_below(c.n.get());
  EC_POINT *point = EC_POINT_new(c.group);
  EC_POINT_mul(c.group, point, k.get(), nullptr, nullptr, ctx);
  EC_POINT_get_affine_coordinates(c.group, point, x, y, ctx);
  EC_POINT_free(point);
}

std::string hex(const Words &w) {
  std::string out;
  char buffer[20];
  for (size_t i = w.size(); i-- > 0;) {
    std::snprintf(buffer, sizeof buffer, "%016llx", (unsigned long long)w[i]);
    out += buffer;
  }
  return out;
}

// k P on the engine against OpenSSL's EC_POINT_mul, returning the job length
uint64_t multiply(const Curve &c, int op, const BIGNUM *k) {
  Bn px = bn(), py = bn(), rx = bn(), ry = bn();
  random_point(c, px.get(), py.get());
  EC_POINT *point = EC_POINT_new(c.group);
  EC_POINT *product = EC_POINT_new(c.group);
  EC_POINT_set_affine_coordinates(c.group, point, px.get(), py.get(), ctx);
  EC_POINT_mul(c.group, product, nullptr, point, k, ctx);
  EC_POINT_get_affine_coordinates(c.group, product, rx.get(), ry.get(), ctx);
  EC_POINT_free(product);
  EC_POINT_free(point);
  Words expected = words_of(rx.get(), c.wp);
  if (op == kOpPointMul) {
    Words y = words_of(ry.get(), c.wp);
    expected.insert(expected.end(), y.begin(), y.end());
  }

  Words operands = words_of(px.get(), c.wp);
  for (auto [x, count] : {std::pair<const BIGNUM *, int>{py.get(), c.wp}, {k, c.wn}}) {
    Words w = words_of(x, count);
    operands.insert(operands.end(), w.begin(), w.end());
  }
  Outcome out = run_job(c, op, 0, operands);
  std::string what = c.name + (op == kOpPointMul ? " point multiplication" : " ECDH");
  std::printf("%s: status %d, %llu cycles\n", what.c_str(), out.status,
              (unsigned long long)out.cycles);
  check(out.status == kStatusOk, what + " status OK");
  check(out.result == expected, what + " result equals OpenSSL");
  if (out.result != expected) {
    std::printf("  got      %s\n  expected %s\n", hex(out.result).c_str(), hex(expected).c_str());
  }
  return out.cycles;
}

// x(R) = x of u1 G + u2 Q, as the verification forms it
void sum_x(const Curve &c, const std::vector<unsigned char> &digest, const BIGNUM *r,
           const BIGNUM *s, const EC_POINT *q, BIGNUM *x) {
  int shift = 8 * int(digest.size()) - BN_num_bits(c.n.get());
  Bn e = bn(), w = bn(), u1 = bn(), u2 = bn();
  BN_bin2bn(digest.data(), digest.size(), e.get());
  if (shift > 0) BN_rshift(e.get(), e.get(), shift);
  BN_mod_inverse(w.get(), s, c.n.get(), ctx);
  BN_mod_mul(u1.get(), e.get(), w.get(), c.n.get(), ctx);
  BN_mod_mul(u2.get(), r, w.get(), c.n.get(), ctx);
  EC_POINT *sum = EC_POINT_new(c.group);
  EC_POINT_mul(c.group, sum, u1.get(), q, u2.get(), ctx);
  EC_POINT_get_affine_coordinates(c.group, sum, x, nullptr, ctx);
  EC_POINT_free(sum);
}

// An OpenSSL signature and the same one with s + 1. Signatures are drawn again until x(R)
// is at least multiple n.
void verify(const Curve &c, int multiple = 0) {
  std::vector<unsigned char> digest((BN_num_bits(c.n.get()) + 7) / 8);
  EC_KEY *key = EC_KEY_new();
  EC_KEY_set_group(key, c.group);
  EC_KEY_generate_key(key);
  Bn r = bn(), s = bn(), qx = bn(), qy = bn(), e = bn(), x = bn(), floor = bn();
  BN_copy(floor.get(), c.n.get());
  BN_mul_word(floor.get(), multiple);
  ECDSA_SIG *signature = nullptr;
  do {
    ECDSA_SIG_free(signature);
    for (auto &byte : digest) byte = rng();
    signature = ECDSA_do_sign(digest.data(), digest.size(), key);
    BN_copy(r.get(), ECDSA_SIG_get0_r(signature));
    BN_copy(s.get(), ECDSA_SIG_get0_s(signature));
    sum_x(c, digest, r.get(), s.get(), EC_KEY_get0_public_key(key), x.get());
  } while (BN_cmp(x.get(), floor.get()) < 0);
  EC_POINT_get_affine_coordinates(c.group, EC_KEY_get0_public_key(key), qx.get(), qy.get(), ctx);
  BN_bin2bn(digest.data(), digest.size(), e.get());
  int wd = (8 * int(digest.size()) + 63) / 64;
  Bn quotient = bn();
  BN_div(quotient.get(), nullptr, x.get(), c.n.get(), ctx);
  std::printf("%s: x(R) = r + %lu n\n", c.name.c_str(), BN_get_word(quotient.get()));

  for (bool tampered : {false, true}) {
    Bn s_used = bn();
    BN_copy(s_used.get(), s.get());
    if (tampered) {
      BN_add_word(s_used.get(), 1);
      BN_nnmod(s_used.get(), s_used.get(), c.n.get(), ctx);
    }
    ECDSA_SIG *copy = ECDSA_SIG_new();
    ECDSA_SIG_set0(copy, BN_dup(r.get()), BN_dup(s_used.get()));
    int expected =
        ECDSA_do_verify(digest.data(), digest.size(), copy, key) == 1 ? kStatusOk
                                                                        : kStatusSigInvalid;
    ECDSA_SIG_free(copy);
    Words operands = words_of(e.get(), wd);
    for (auto [x, count] : {std::pair<const BIGNUM *, int>{r.get(), c.wn},
                            {s_used.get(), c.wn},
                            {qx.get(), c.wp},
                            {qy.get(), c.wp}}) {
      Words w = words_of(x, count);
      operands.insert(operands.end(), w.begin(), w.end());
    }
    Outcome out = run_job(c, kOpVerify, 8 * digest.size(), operands);
    std::string what = c.name + (tampered ? " tampered signature" : " OpenSSL signature");
    std::printf("%s: status %d, expected %d, %llu cycles\n", what.c_str(), out.status, expected,
                (unsigned long long)out.cycles);
    check(out.status == expected, what);
  }
  ECDSA_SIG_free(signature);
  EC_KEY_free(key);
}

// A signature with a key from memory, which OpenSSL must accept with Q = d G
void sign(const Curve &c) {
  std::vector<unsigned char> digest((BN_num_bits(c.n.get()) + 7) / 8);
  for (auto &byte : digest) byte = rng();
  Bn d = random_below(c.n.get()), e = bn();
  BN_bin2bn(digest.data(), digest.size(), e.get());
  int wd = (8 * int(digest.size()) + 63) / 64;
  Words operands = words_of(e.get(), wd);
  Words key = words_of(d.get(), c.wn);
  operands.insert(operands.end(), key.begin(), key.end());
  Outcome out = run_job(c, kOpSign, 8 * digest.size(), operands);
  std::string what = c.name + " signing";
  std::printf("%s: status %d, %llu cycles\n", what.c_str(), out.status,
              (unsigned long long)out.cycles);
  check(out.status == kStatusOk, what + " status OK");
  check(out.result.size() == size_t(2 * c.wn), what + " result of 2 wn words");
  if (out.result.size() != size_t(2 * c.wn)) return;

  auto number = [&](int offset) {
    std::vector<unsigned char> bytes(8 * c.wn);
    for (int i = 0; i < c.wn; i++) {
      for (int b = 0; b < 8; b++) bytes[8 * i + b] = out.result[offset + i] >> (8 * b) & 0xff;
    }
    return BN_lebin2bn(bytes.data(), bytes.size(), nullptr);
  };
  EC_KEY *public_key = EC_KEY_new();
  EC_KEY_set_group(public_key, c.group);
  EC_POINT *q = EC_POINT_new(c.group);
  EC_POINT_mul(c.group, q, d.get(), nullptr, nullptr, ctx);
  EC_KEY_set_public_key(public_key, q);
  ECDSA_SIG *signature = ECDSA_SIG_new();
  ECDSA_SIG_set0(signature, number(0), number(c.wn));
  check(ECDSA_do_verify(digest.data(), digest.size(), signature, public_key) == 1,
        what + " passes OpenSSL verification");
  ECDSA_SIG_free(signature);
  EC_POINT_free(q);
  EC_KEY_free(public_key);
}

// Two point multiplications of one length, ECDH and signing, and a verification on binary
// curves. The nine-word curves run one point multiplication only, because a secp521r1 ladder takes
// about 1.5 million cycles and a sect571r1 verification about 380,000.
void run_curve(Curve c, bool with_verify, bool single) {
  std::printf("%s: %d field words, %d order words, cofactor %lu\n", c.name.c_str(), c.wp, c.wn,
              BN_get_word(c.h.get()));
  Bn k = random_below(c.n.get());
  uint64_t first = multiply(c, kOpPointMul, k.get());
  if (!single) {
    Bn small = bn();
    BN_set_word(small.get(), 3);
    uint64_t second = multiply(c, kOpPointMul, small.get());
    check(first == second, c.name + " point multiplications of k and 3 take one length");
    Bn d = random_below(c.n.get());
    multiply(c, kOpEcdh, d.get());
    sign(c);
  }
  if (with_verify) verify(c);
  EC_GROUP_free(c.group);
}

}  // namespace

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  ctx = BN_CTX_new();
  top = std::make_unique<Vtb_core>(context.get());
  reset();
  std::string part = "small";
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], "+part=", 6) == 0) part = argv[i] + 6;
  }
  struct Entry {
    const char *part;
    const char *name;
    bool with_verify;
    bool single;
  };
  const Entry entries[] = {
      {"small", "secp128r1", false, false}, {"small", "secp128r2", false, false},
      {"small", "sect163k1", true, false},  {"b233", "sect233k1", true, false},
      {"p521", "secp521r1", false, true},   {"b571", "sect571r1", true, true},
  };
  for (const Entry &entry : entries) {
    if (part == entry.part) run_curve(named(entry.name), entry.with_verify, entry.single);
  }
  if (part == "b233") run_curve(montgomery_curve(), true, false);

  // The affine compare, once with x(R) of r + 8 n or more, which lies past the projective
  // compare's bound of 7
  if (part == "cofactor") {
    Curve c = cofactor12_curve();
    std::printf("%s: %d field words, %d order words, cofactor %lu\n", c.name.c_str(), c.wp,
                c.wn, BN_get_word(c.h.get()));
    verify(c, 8);
    verify(c);
    verify(c);
    sign(c);
    EC_GROUP_free(c.group);
  }
  if (part == "wide") {
    run_curve(named("c2pnb208w1"), true, false);
    Curve prime = wide_prime_curve();
    check(prime.wp > prime.wn, prime.name + " field words above order words");
    run_curve(std::move(prime), true, false);
    Curve binary = wide_binary_curve();
    check(binary.wp > binary.wn, binary.name + " field words above order words");
    run_curve(std::move(binary), true, false);
  }

  // Fields that need more 256-bit chunks than the order: p of 258 bits (five words) with n of
  // 256 bits (four), and p of 514 bits (nine words) with n of 512 bits (eight). The jobs take
  // half a million to two million cycles, so the operations are spread over several parts. The
  // point multiplications by k and n - 1 must take one length.
  if (part == "chunks5-kp" || part == "chunks5-sign" ||
      part == "chunks9-kp" || part == "chunks9-ecdh" || part == "chunks9-sign" ||
      part == "chunks9-verify") {
    bool nine = part.rfind("chunks9-", 0) == 0;
    Curve c = nine ? supersingular_curve("y^2=x^3+1, 9 field words", 514, 6)
                   : supersingular_curve("y^2=x^3+1, 5 field words", 258, 6);
    check((c.wp + 3) / 4 > (c.wn + 3) / 4, c.name + " field chunks above order chunks");
    std::printf("%s: %d field words, %d order words, cofactor %lu\n", c.name.c_str(), c.wp, c.wn,
                BN_get_word(c.h.get()));
    Bn k = random_below(c.n.get()), last = bn();
    BN_copy(last.get(), c.n.get());
    BN_sub_word(last.get(), 1);
    if (part == "chunks5-kp") {
      uint64_t first = multiply(c, kOpPointMul, k.get());
      uint64_t second = multiply(c, kOpPointMul, last.get());
      check(first == second, c.name + " point multiplications of k and n - 1 take one length");
      multiply(c, kOpEcdh, k.get());
    }
    if (part == "chunks9-kp") multiply(c, kOpPointMul, last.get());
    if (part == "chunks9-ecdh") multiply(c, kOpEcdh, k.get());
    if (part == "chunks5-sign" || part == "chunks9-sign") sign(c);
    if (part == "chunks5-sign" || part == "chunks9-verify") verify(c);
    EC_GROUP_free(c.group);
  }

  // Binary fields of 261 bits (five words) over the subfield GF(2^9), and of 515 bits (nine words)
  // over GF(2^5), so that n takes at most 252 or 510 bits (four or eight words). The reciprocal of
  // the fast-path polynomial is irreducible too and lies off the fast path, which gives a
  // field in carry-less Montgomery mode. A nine-word job in that mode takes about a million
  // cycles, so chunks9-mont leaves out the point multiplication by k and ECDH.
  if (part == "chunks5-binary" || part == "chunks9-binary" || part == "chunks5-mont" ||
      part == "chunks9-mont") {
    bool nine = part.rfind("chunks9-", 0) == 0;
    bool montgomery = part.find("-mont") != std::string::npos;
    int degree = nine ? 515 : 261;
    std::vector<int> terms = fast_polynomial(degree);
    check(!terms.empty(), "an irreducible polynomial of degree " + std::to_string(degree));
    if (terms.empty()) {
      std::printf("%d passed, %d failed\n", passed, failed);
      return 1;
    }
    if (montgomery) {
      std::vector<int> reciprocal = {degree};
      for (size_t i = terms.size() - 3; i >= 1; i--) reciprocal.push_back(degree - terms[i]);
      reciprocal.push_back(0);
      reciprocal.push_back(-1);
      terms = reciprocal;
    }
    std::string name = "x^" + std::to_string(degree);
    for (size_t i = 1; terms[i] > 0; i++) name += "+x^" + std::to_string(terms[i]);
    name += "+1 subfield";
    Curve c = subfield_curve(name, terms, nine ? 5 : 9, 64 * ((degree + 63) / 64 - 2) + 1,
                             64 * ((degree + 63) / 64 - 1));
    check((c.wp + 3) / 4 > (c.wn + 3) / 4, c.name + " field chunks above order chunks");
    bool fast = c.m - c.k3 >= 64 && 3 * (c.m - c.k3) >= c.m - 1;
    check(fast != montgomery, c.name + " on the intended reduction path");
    std::printf("%s: %d field words, %d order words, cofactor %lu\n", c.name.c_str(), c.wp, c.wn,
                BN_get_word(c.h.get()));
    Bn k = random_below(c.n.get()), last = bn();
    BN_copy(last.get(), c.n.get());
    BN_sub_word(last.get(), 1);
    if (part == "chunks9-mont") {
      multiply(c, kOpPointMul, last.get());
    } else {
      uint64_t first = multiply(c, kOpPointMul, k.get());
      uint64_t second = multiply(c, kOpPointMul, last.get());
      check(first == second, c.name + " point multiplications of k and n - 1 take one length");
      multiply(c, kOpEcdh, k.get());
    }
    sign(c);
    verify(c);
    EC_GROUP_free(c.group);
  }

  // GF(2^128) fills its two words, so 2^m lies past them. Its subfield curves have no prime n of
  // two words, and the jobs are the ones that need no inverse mod n.
  if (part == "full-words") {
    std::vector<int> terms = fast_polynomial(128);
    check(terms.size() == 6, "an irreducible pentanomial of degree 128 on the fast path");
    if (terms.size() != 6) {
      std::printf("%d passed, %d failed\n", passed, failed);
      return 1;
    }
    std::string name = "x^128";
    for (size_t i = 1; terms[i] > 0; i++) name += "+x^" + std::to_string(terms[i]);
    name += "+1 subfield";
    Curve c = subfield_curve(name, terms, 4, 65, 128, false);
    check(c.wp == 2 && c.wn == 2 && c.m == 128, c.name + " with two field and two order words");
    std::printf("%s: %d field words, %d order words, cofactor %lu\n", c.name.c_str(), c.wp, c.wn,
                BN_get_word(c.h.get()));
    Bn k = random_below(c.n.get()), last = bn();
    BN_copy(last.get(), c.n.get());
    BN_sub_word(last.get(), 1);
    uint64_t first = multiply(c, kOpPointMul, k.get());
    uint64_t second = multiply(c, kOpPointMul, last.get());
    check(first == second, c.name + " point multiplications of k and n - 1 take one length");
    multiply(c, kOpEcdh, k.get());
    EC_GROUP_free(c.group);
  }

  // The projective compare on a five-word field with a four-word order, and on a nine-word field
  // with an eight-word order, once with x(R) of at least r + n
  if (part == "chunks5-compare" || part == "chunks9-compare") {
    bool nine = part == "chunks9-compare";
    Curve c = cube_root_curve(nine ? 512 : 256);
    check((c.wp + 3) / 4 > (c.wn + 3) / 4, c.name + " field chunks above order chunks");
    Bn five = bn();
    BN_copy(five.get(), c.n.get());
    BN_mul_word(five.get(), 5);
    check(BN_cmp(c.p.get(), five.get()) < 0, c.name + " p below 5 n");
    std::printf("%s: %d field words, %d order words, cofactor %lu\n", c.name.c_str(), c.wp, c.wn,
                BN_get_word(c.h.get()));
    verify(c, 1);
    if (!nine) verify(c);
    EC_GROUP_free(c.group);
  }

  // A loaded binary verification, then a loaded prime one of fewer words on the same core
  if (part == "switch") {
    for (const char *name : {"sect131r1", "secp128r1", "sect233k1", "secp128r2"}) {
      Curve c = named(name);
      verify(c);
      EC_GROUP_free(c.group);
    }
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  top->final();
#if VM_COVERAGE
  context->coveragep()->write();
#endif
  top.reset();
  BN_CTX_free(ctx);
  return failed ? 1 : 0;
}
