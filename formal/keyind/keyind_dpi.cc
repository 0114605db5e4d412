// OpenSSL side of the key-independence simulation: curve table words, random secrets and the
// expected result of each copy
#include <openssl/bn.h>
#include <openssl/ec.h>
#include <openssl/ecdsa.h>
#include <openssl/objects.h>

#include <cstdint>
#include <random>

namespace {

enum Value { kP, kA, kB, kGx, kGy, kN, kH, kPx, kPy, kValues };
enum Op { kEcdsaSign = 0x01, kEcdh = 0x03, kKeyGen = 0x04, kKeyLoad = 0x05, kPointMul = 0x06 };

constexpr int kMaxWords = 9;

EC_GROUP* g_group = nullptr;
bool g_edwards = false;
BIGNUM* g_values[kValues] = {};  // p, a, b or d, Gx, Gy, n, h, then the input point
BIGNUM* g_scalar[2] = {};
uint64_t g_digest[kMaxWords] = {};
uint64_t g_result[2][2 * kMaxWords] = {};
BN_CTX* g_ctx = nullptr;
std::mt19937_64 g_random(20261221);

uint64_t word_of(const BIGNUM* value, int index) {
  uint64_t word = 0;
  for (int b = 63; b >= 0; b--) word = word << 1 | (unsigned)BN_is_bit_set(value, 64 * index + b);
  return word;
}

void set_words(BIGNUM* value, const uint64_t* words, int count) {
  BN_zero(value);
  for (int w = 0; w < count; w++) {
    for (int b = 0; b < 64; b++) {
      if (words[w] >> b & 1) BN_set_bit(value, 64 * w + b);
    }
  }
}

void random_bits(BIGNUM* value, int bits, std::mt19937_64& random) {
  uint64_t words[kMaxWords] = {};
  for (int w = 0; w < (bits + 63) / 64; w++) words[w] = random();
  set_words(value, words, (bits + 63) / 64);
  BN_mask_bits(value, bits);
}

void allocate() {
  if (!g_ctx) g_ctx = BN_CTX_new();
  for (BIGNUM*& value : g_values) {
    if (!value) value = BN_new();
  }
  for (BIGNUM*& value : g_scalar) {
    if (!value) value = BN_new();
  }
}

// Affine twisted Edwards arithmetic from the curve equation a x^2 + y^2 = 1 + d x^2 y^2, with
// the unified addition, which is complete when a is a square and d is not
struct Point {
  BIGNUM* x = BN_new();
  BIGNUM* y = BN_new();
  Point() { BN_one(y); }
  Point(const Point& other) : x(BN_dup(other.x)), y(BN_dup(other.y)) {}
  Point& operator=(const Point& other) {
    BN_copy(x, other.x);
    BN_copy(y, other.y);
    return *this;
  }
  ~Point() {
    BN_free(x);
    BN_free(y);
  }
};

Point edwards_add(const Point& first, const Point& second) {
  const BIGNUM* p = g_values[kP];
  BN_CTX* ctx = g_ctx;
  BN_CTX_start(ctx);
  BIGNUM* xx = BN_CTX_get(ctx);
  BIGNUM* yy = BN_CTX_get(ctx);
  BIGNUM* xy = BN_CTX_get(ctx);
  BIGNUM* yx = BN_CTX_get(ctx);
  BIGNUM* t = BN_CTX_get(ctx);
  BIGNUM* num = BN_CTX_get(ctx);
  BIGNUM* den = BN_CTX_get(ctx);
  BN_mod_mul(xx, first.x, second.x, p, ctx);
  BN_mod_mul(yy, first.y, second.y, p, ctx);
  BN_mod_mul(xy, first.x, second.y, p, ctx);
  BN_mod_mul(yx, first.y, second.x, p, ctx);
  BN_mod_mul(t, xx, yy, p, ctx);
  BN_mod_mul(t, t, g_values[kB], p, ctx);
  Point sum;
  BN_mod_add(num, xy, yx, p, ctx);
  BN_mod_add(den, BN_value_one(), t, p, ctx);
  BN_mod_inverse(den, den, p, ctx);
  BN_mod_mul(sum.x, num, den, p, ctx);
  BN_mod_mul(num, g_values[kA], xx, p, ctx);
  BN_mod_sub(num, yy, num, p, ctx);
  BN_mod_sub(den, BN_value_one(), t, p, ctx);
  BN_mod_inverse(den, den, p, ctx);
  BN_mod_mul(sum.y, num, den, p, ctx);
  BN_CTX_end(ctx);
  return sum;
}

Point edwards_mul(const BIGNUM* scalar, const Point& point) {
  Point result;
  for (int b = BN_num_bits(scalar) - 1; b >= 0; b--) {
    result = edwards_add(result, result);
    if (BN_is_bit_set(scalar, b)) result = edwards_add(result, point);
  }
  return result;
}

bool is_identity(const Point& point) { return BN_is_zero(point.x) && BN_is_one(point.y); }

bool on_edwards_curve(const Point& point) {
  const BIGNUM* p = g_values[kP];
  BN_CTX_start(g_ctx);
  BIGNUM* xx = BN_CTX_get(g_ctx);
  BIGNUM* yy = BN_CTX_get(g_ctx);
  BIGNUM* left = BN_CTX_get(g_ctx);
  BIGNUM* right = BN_CTX_get(g_ctx);
  BN_mod_sqr(xx, point.x, p, g_ctx);
  BN_mod_sqr(yy, point.y, p, g_ctx);
  BN_mod_mul(left, g_values[kA], xx, p, g_ctx);
  BN_mod_add(left, left, yy, p, g_ctx);
  BN_mod_mul(right, xx, yy, p, g_ctx);
  BN_mod_mul(right, right, g_values[kB], p, g_ctx);
  BN_mod_add(right, right, BN_value_one(), p, g_ctx);
  bool on = BN_cmp(left, right) == 0 && BN_cmp(point.x, p) < 0 && BN_cmp(point.y, p) < 0;
  BN_CTX_end(g_ctx);
  return on;
}

// A point with the given x, y^2 = (1 - a x^2) / (1 - d x^2), if there is one
bool edwards_point(const BIGNUM* x, Point& point) {
  const BIGNUM* p = g_values[kP];
  BN_CTX_start(g_ctx);
  BIGNUM* xx = BN_CTX_get(g_ctx);
  BIGNUM* num = BN_CTX_get(g_ctx);
  BIGNUM* den = BN_CTX_get(g_ctx);
  BN_mod_sqr(xx, x, p, g_ctx);
  BN_mod_mul(num, g_values[kA], xx, p, g_ctx);
  BN_mod_sub(num, BN_value_one(), num, p, g_ctx);
  BN_mod_mul(den, g_values[kB], xx, p, g_ctx);
  BN_mod_sub(den, BN_value_one(), den, p, g_ctx);
  bool found = !BN_is_zero(den) && BN_mod_inverse(den, den, p, g_ctx) != nullptr;
  if (found) {
    BN_mod_mul(num, num, den, p, g_ctx);
    found = BN_mod_sqrt(point.y, num, p, g_ctx) != nullptr;
    BN_copy(point.x, x);
  }
  BN_CTX_end(g_ctx);
  return found && on_edwards_curve(point);
}

// k P through OpenSSL on the Weierstrass curve v^2 = u^3 + u, which the map u = (1 + y) / (1 - y),
// v = u / x takes the Edwards curve with a = 2 and d = -2 to. The map leaves out the two points
// with x = 0 (the identity and the point of order 2), which no checked result is, so such a point
// gives false, and so does a product at infinity.
bool openssl_mul(const BIGNUM* scalar, const Point& point, Point& product) {
  const BIGNUM* p = g_values[kP];
  BN_CTX_start(g_ctx);
  BIGNUM* u = BN_CTX_get(g_ctx);
  BIGNUM* v = BN_CTX_get(g_ctx);
  BIGNUM* t = BN_CTX_get(g_ctx);
  BIGNUM* zero = BN_CTX_get(g_ctx);
  BN_zero(zero);
  EC_GROUP* group = EC_GROUP_new_curve_GFp(p, BN_value_one(), zero, g_ctx);
  EC_POINT* weierstrass = EC_POINT_new(group);
  bool good = !BN_is_zero(point.x) && !BN_is_one(point.y);
  if (good) {
    BN_mod_sub(t, BN_value_one(), point.y, p, g_ctx);
    BN_mod_inverse(t, t, p, g_ctx);
    BN_mod_add(u, BN_value_one(), point.y, p, g_ctx);
    BN_mod_mul(u, u, t, p, g_ctx);
    BN_mod_inverse(t, point.x, p, g_ctx);
    BN_mod_mul(v, u, t, p, g_ctx);
    good = EC_POINT_set_affine_coordinates(group, weierstrass, u, v, g_ctx) == 1 &&
           EC_POINT_mul(group, weierstrass, nullptr, weierstrass, scalar, g_ctx) == 1 &&
           !EC_POINT_is_at_infinity(group, weierstrass) &&
           EC_POINT_get_affine_coordinates(group, weierstrass, u, v, g_ctx) == 1 && !BN_is_zero(v);
  }
  if (good) {
    BN_mod_add(t, u, BN_value_one(), p, g_ctx);
    good = !BN_is_zero(t);
  }
  if (good) {
    BN_mod_inverse(t, t, p, g_ctx);
    BN_mod_sub(product.y, u, BN_value_one(), p, g_ctx);
    BN_mod_mul(product.y, product.y, t, p, g_ctx);
    BN_mod_inverse(t, v, p, g_ctx);
    BN_mod_mul(product.x, u, t, p, g_ctx);
  }
  EC_POINT_free(weierstrass);
  EC_GROUP_free(group);
  BN_CTX_end(g_ctx);
  return good;
}

bool result_is(int copy, int offset, const BIGNUM* value) {
  int words = (BN_num_bits(g_values[kP]) + 63) / 64;
  for (int i = 0; i < words; i++) {
    if (g_result[copy][offset * words + i] != word_of(value, i)) return false;
  }
  return true;
}

void result_point(int copy, BIGNUM* x, BIGNUM* y) {
  int words = (BN_num_bits(g_values[kP]) + 63) / 64;
  set_words(x, g_result[copy], words);
  set_words(y, g_result[copy] + words, words);
}

int check_edwards(int op, int copy) {
  Point input;
  BN_copy(input.x, g_values[kPx]);
  BN_copy(input.y, g_values[kPy]);
  Point generator;
  BN_copy(generator.x, g_values[kGx]);
  BN_copy(generator.y, g_values[kGy]);
  BIGNUM* scalar = BN_new();
  BN_copy(scalar, g_scalar[copy]);
  if (op == kEcdh || op == kKeyLoad) BN_mul(scalar, scalar, g_values[kH], g_ctx);
  Point expected;
  Point result;
  result_point(copy, result.x, result.y);
  int good = 0;
  switch (op) {
    case kPointMul:
      good = openssl_mul(scalar, input, expected) && result_is(copy, 0, expected.x) &&
             result_is(copy, 1, expected.y);
      break;
    case kEcdh:
      good = openssl_mul(scalar, input, expected) && result_is(copy, 0, expected.y);
      break;
    case kKeyLoad:
      good = openssl_mul(scalar, generator, expected) && result_is(copy, 0, expected.x) &&
             result_is(copy, 1, expected.y);
      break;
    case kKeyGen:
      // The drawn key stays inside, so the public key is checked for its group only: on the
      // curve, and n times it is the point at infinity, which the map cannot return
      good = on_edwards_curve(result) && !is_identity(result) &&
             !openssl_mul(g_values[kN], result, expected);
      break;
    default:
      break;
  }
  BN_free(scalar);
  return good;
}

// Own formulas against OpenSSL for the input point and G, 1 when they agree
int edwards_self_check() {
  Point input;
  BN_copy(input.x, g_values[kPx]);
  BN_copy(input.y, g_values[kPy]);
  Point generator;
  BN_copy(generator.x, g_values[kGx]);
  BN_copy(generator.y, g_values[kGy]);
  BIGNUM* scalar = BN_new();
  int good = 1;
  for (int i = 1; i < 40 && good; i++) {
    BN_set_word(scalar, (unsigned long)(i * 2654435761u));
    Point expected;
    Point own = edwards_mul(scalar, i % 2 ? input : generator);
    good = openssl_mul(scalar, i % 2 ? input : generator, expected) &&
           BN_cmp(own.x, expected.x) == 0 && BN_cmp(own.y, expected.y) == 0;
  }
  BN_free(scalar);
  return good;
}

int check_prime(int op, int copy) {
  EC_POINT* point = EC_POINT_new(g_group);
  EC_POINT* input = EC_POINT_new(g_group);
  BIGNUM* x = BN_new();
  BIGNUM* y = BN_new();
  EC_POINT_set_affine_coordinates(g_group, input, g_values[kPx], g_values[kPy], g_ctx);
  int good = 0;
  switch (op) {
    case kPointMul:
    case kEcdh:
      EC_POINT_mul(g_group, point, nullptr, input, g_scalar[copy], g_ctx);
      EC_POINT_get_affine_coordinates(g_group, point, x, y, g_ctx);
      good = result_is(copy, 0, x) && (op == kEcdh || result_is(copy, 1, y));
      break;
    case kKeyLoad:
      EC_POINT_mul(g_group, point, g_scalar[copy], nullptr, nullptr, g_ctx);
      EC_POINT_get_affine_coordinates(g_group, point, x, y, g_ctx);
      good = result_is(copy, 0, x) && result_is(copy, 1, y);
      break;
    case kKeyGen:
      result_point(copy, x, y);
      good = EC_POINT_set_affine_coordinates(g_group, point, x, y, g_ctx) == 1 &&
             EC_POINT_is_on_curve(g_group, point, g_ctx) == 1;
      if (good) {
        EC_POINT_mul(g_group, point, nullptr, point, g_values[kN], g_ctx);
        good = EC_POINT_is_at_infinity(g_group, point);
      }
      break;
    case kEcdsaSign: {
      // r and s are n-sized; the digest is 128 bits, big-endian for OpenSSL
      int words_n = (BN_num_bits(g_values[kN]) + 63) / 64;
      BIGNUM* r = BN_new();
      BIGNUM* s = BN_new();
      set_words(r, g_result[copy], words_n);
      set_words(s, g_result[copy] + words_n, words_n);
      unsigned char digest[16];
      for (int i = 0; i < 16; i++) digest[i] = (unsigned char)(g_digest[1 - i / 8] >> (56 - 8 * (i % 8)));
      EC_KEY* key = EC_KEY_new();
      EC_KEY_set_group(key, g_group);
      EC_POINT_mul(g_group, point, g_scalar[copy], nullptr, nullptr, g_ctx);
      EC_KEY_set_public_key(key, point);
      ECDSA_SIG* signature = ECDSA_SIG_new();
      ECDSA_SIG_set0(signature, r, s);
      good = ECDSA_do_verify(digest, sizeof digest, signature, key) == 1;
      ECDSA_SIG_free(signature);
      EC_KEY_free(key);
      break;
    }
    default:
      break;
  }
  BN_free(x);
  BN_free(y);
  EC_POINT_free(input);
  EC_POINT_free(point);
  return good;
}

}  // namespace

extern "C" {

// Prime curve by OpenSSL short name, with G as the input point. Returns the word count of p,
// or 0 if unknown.
int kt_curve(const char* name) {
  int nid = OBJ_sn2nid(name);
  if (nid == NID_undef) return 0;
  allocate();
  if (g_group) EC_GROUP_free(g_group);
  g_group = EC_GROUP_new_by_curve_name(nid);
  if (!g_group) return 0;
  g_edwards = false;
  EC_GROUP_get_curve(g_group, g_values[kP], g_values[kA], g_values[kB], g_ctx);
  const EC_POINT* generator = EC_GROUP_get0_generator(g_group);
  EC_POINT_get_affine_coordinates(g_group, generator, g_values[kGx], g_values[kGy], g_ctx);
  BN_copy(g_values[kN], EC_GROUP_get0_order(g_group));
  BN_copy(g_values[kH], EC_GROUP_get0_cofactor(g_group));
  BN_copy(g_values[kPx], g_values[kGx]);
  BN_copy(g_values[kPy], g_values[kGy]);
  return (BN_num_bits(g_values[kP]) + 63) / 64;
}

// Twisted Edwards form a = 2, d = -2 of the supersingular y^2 = x^3 + x over a prime
// p = 8 n - 1 of field_bits bits with n prime. p = 7 mod 8 makes 2 a square and -2 not, and the
// curve has p + 1 = 8 n points. n is taken less than 2^64 below a power of two, so p and n
// start with ones as secp128r1's do. Each copy draws from its own entropy, and a candidate
// rejected in one copy only would make the copies redraw at different times, which the proof
// declares public by assumption and the trace comparison here would count as a difference. G is 8 times a random point, and the input point is a random
// point of the whole group, so its torsion part is exercised too. Returns the word count of p,
// or 0 if no curve was found.
int kt_edwards_curve(int field_bits) {
  allocate();
  g_edwards = true;
  std::mt19937_64 search(field_bits);
  BIGNUM* n = g_values[kN];
  BIGNUM* p = g_values[kP];
  BIGNUM* top = BN_new();
  BN_zero(top);
  BN_set_bit(top, field_bits - 3);
  for (int attempt = 0; attempt < 1000000; attempt++) {
    random_bits(n, 64, search);
    BN_set_bit(n, 0);
    BN_sub(n, top, n);
    if (BN_check_prime(n, g_ctx, nullptr) != 1) continue;
    BN_lshift(p, n, 3);
    BN_sub_word(p, 1);
    if (BN_num_bits(p) != field_bits || BN_check_prime(p, g_ctx, nullptr) != 1) continue;
    BN_set_word(g_values[kA], 2);
    BN_sub(g_values[kB], p, g_values[kA]);
    BN_set_word(g_values[kH], 8);
    bool generator_found = false;
    bool input_found = false;
    BIGNUM* x = BN_new();
    for (int tries = 0; tries < 1024 && !(generator_found && input_found); tries++) {
      Point point;
      random_bits(x, field_bits, search);
      BN_mod(x, x, p, g_ctx);
      if (!edwards_point(x, point)) continue;
      if (!input_found) {
        Point order_part = edwards_mul(n, point);
        if (is_identity(order_part) || is_identity(edwards_mul(g_values[kH], point))) continue;
        BN_copy(g_values[kPx], point.x);
        BN_copy(g_values[kPy], point.y);
        input_found = true;
        continue;
      }
      Point generator = edwards_mul(g_values[kH], point);
      if (is_identity(generator) || !is_identity(edwards_mul(n, generator))) continue;
      BN_copy(g_values[kGx], generator.x);
      BN_copy(g_values[kGy], generator.y);
      generator_found = true;
    }
    BN_free(x);
    if (generator_found && input_found) {
      BN_free(top);
      return edwards_self_check() ? (field_bits + 63) / 64 : 0;
    }
  }
  BN_free(top);
  return 0;
}

// Word of p (0), a, b or d, Gx, Gy, n, h (6), Px or Py (8)
long long kt_value_word(int sel, int index) { return (long long)word_of(g_values[sel], index); }

// A new random scalar in [1, n - 1] for one copy, read by kt_scalar_word
void kt_new_scalar(int copy) {
  BIGNUM* limit = BN_new();
  BN_sub(limit, g_values[kN], BN_value_one());
  do {
    uint64_t words[kMaxWords];
    for (uint64_t& word : words) word = g_random();
    set_words(g_scalar[copy], words, kMaxWords);
    BN_mod(g_scalar[copy], g_scalar[copy], limit, g_ctx);
    BN_add(g_scalar[copy], g_scalar[copy], BN_value_one());
  } while (BN_is_zero(g_scalar[copy]));
  BN_free(limit);
}

long long kt_scalar_word(int copy, int index) { return (long long)word_of(g_scalar[copy], index); }

long long kt_random_word() { return (long long)g_random(); }

// A digest word, kept for the signature check
long long kt_digest_word(int index) {
  g_digest[index] = g_random();
  return (long long)g_digest[index];
}

void kt_result_word(int copy, int index, long long value) { g_result[copy][index] = (uint64_t)value; }

// 1 when the result words of the copy are those of its own scalar
int kt_check(int op, int copy) { return g_edwards ? check_edwards(op, copy) : check_prime(op, copy); }
}
