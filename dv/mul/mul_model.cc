// Reference arithmetic for the multiplier testbench, on OpenSSL BIGNUM
#include "mul_model.h"

#include <openssl/ec.h>
#include <openssl/objects.h>

#include <cstdio>
#include <cstdlib>

namespace mulref {

namespace {

BN_CTX *Context() {
  static BN_CTX *ctx = BN_CTX_new();
  return ctx;
}

void Check(int ok, const char *what) {
  if (!ok) {
    std::fprintf(stderr, "OpenSSL call failed: %s\n", what);
    std::exit(2);
  }
}

}  // namespace

int WordsFor(int bits) { return (bits + 63) / 64; }

Words ToWords(const BIGNUM *value, int words) {
  std::vector<unsigned char> bytes(static_cast<size_t>(words) * 8);
  Check(BN_bn2lebinpad(value, bytes.data(), static_cast<int>(bytes.size())) >= 0, "BN_bn2lebinpad");
  Words out(words, 0);
  for (int w = 0; w < words; w++) {
    for (int i = 7; i >= 0; i--) out[w] = (out[w] << 8) | bytes[w * 8 + i];
  }
  return out;
}

BIGNUM *FromWords(const Words &words) {
  std::vector<unsigned char> bytes(words.size() * 8);
  for (size_t w = 0; w < words.size(); w++) {
    for (int i = 0; i < 8; i++) bytes[w * 8 + i] = static_cast<unsigned char>(words[w] >> (8 * i));
  }
  return BN_lebin2bn(bytes.data(), static_cast<int>(bytes.size()), nullptr);
}

bool LoadCurve(const char *short_name, Field *field) {
  int nid = OBJ_sn2nid(short_name);
  if (nid == NID_undef) nid = EC_curve_nist2nid(short_name);
  if (nid == NID_undef) return false;
  EC_GROUP *group = EC_GROUP_new_by_curve_name(nid);
  if (!group) return false;
  field->name = short_name;
  field->p = BN_new();
  field->n = BN_new();
  BIGNUM *a = BN_new();
  BIGNUM *b = BN_new();
  Check(EC_GROUP_get_curve(group, field->p, a, b, Context()), "EC_GROUP_get_curve");
  Check(EC_GROUP_get_order(group, field->n, Context()), "EC_GROUP_get_order");
  field->words_n = WordsFor(BN_num_bits(field->n));
  if (EC_GROUP_get_field_type(group) == NID_X9_62_characteristic_two_field) {
    field->mode = kBinaryFast;
    field->m = EC_GROUP_get_degree(group);
    field->words_p = WordsFor(field->m);
    int basis = EC_GROUP_get_basis_type(group);
    if (basis == NID_X9_62_tpBasis) {
      unsigned int k = 0;
      Check(EC_GROUP_get_trinomial_basis(group, &k), "EC_GROUP_get_trinomial_basis");
      field->k3 = static_cast<int>(k);
      field->pentanomial = false;
    } else {
      unsigned int k1 = 0, k2 = 0, k3 = 0;
      Check(EC_GROUP_get_pentanomial_basis(group, &k1, &k2, &k3), "EC_GROUP_get_pentanomial_basis");
      // OpenSSL returns k1 < k2 < k3 as the exponents of x^m + x^k3 + x^k2 + x^k1 + 1
      field->k1 = static_cast<int>(k1);
      field->k2 = static_cast<int>(k2);
      field->k3 = static_cast<int>(k3);
      field->pentanomial = true;
    }
  } else {
    field->mode = kPrime;
    field->words_p = WordsFor(BN_num_bits(field->p));
  }
  BN_free(a);
  BN_free(b);
  EC_GROUP_free(group);
  return true;
}

void PolynomialField(const std::string &name, int m, int k3, int k2, int k1, FieldMode mode,
                     Field *field) {
  field->name = name;
  field->mode = mode;
  field->m = m;
  field->k3 = k3;
  field->k2 = k2;
  field->k1 = k1;
  field->pentanomial = k2 != 0;
  field->words_p = WordsFor(m + (mode == kBinaryMont ? 1 : 0));
  field->p = BN_new();
  BN_set_bit(field->p, m);
  BN_set_bit(field->p, k3);
  if (field->pentanomial) {
    BN_set_bit(field->p, k2);
    BN_set_bit(field->p, k1);
  }
  BN_set_bit(field->p, 0);
  // Any odd modulus of the same size serves the mod-n products
  field->n = BN_new();
  Random random(static_cast<uint64_t>(m) * 7919u + static_cast<uint64_t>(k3));
  BIGNUM *n = random.Bits(m);
  BN_set_bit(n, m - 1);
  BN_set_bit(n, 0);
  BN_copy(field->n, n);
  BN_free(n);
  field->words_n = WordsFor(m);
}

void OddModulusField(const std::string &name, int bits, uint64_t seed, Field *field) {
  Random random(seed);
  field->name = name;
  field->mode = kPrime;
  field->p = random.Bits(bits);
  BN_set_bit(field->p, bits - 1);
  BN_set_bit(field->p, 0);
  field->n = random.Bits(bits);
  BN_set_bit(field->n, bits - 1);
  BN_set_bit(field->n, 0);
  field->words_p = WordsFor(bits);
  field->words_n = WordsFor(bits);
}

void FreeField(Field *field) {
  BN_free(field->p);
  BN_free(field->n);
  field->p = nullptr;
  field->n = nullptr;
}

Words MontgomeryProduct(const BIGNUM *a, const BIGNUM *b, const BIGNUM *modulus, int words) {
  BIGNUM *r = BN_new();
  BIGNUM *r_inverse = BN_new();
  BIGNUM *product = BN_new();
  BN_set_bit(r, 64 * words);
  Check(BN_mod_inverse(r_inverse, r, modulus, Context()) != nullptr, "BN_mod_inverse");
  Check(BN_mod_mul(product, a, b, modulus, Context()), "BN_mod_mul");
  Check(BN_mod_mul(product, product, r_inverse, modulus, Context()), "BN_mod_mul");
  Words out = ToWords(product, words);
  BN_free(r);
  BN_free(r_inverse);
  BN_free(product);
  return out;
}

Words BinaryProduct(const BIGNUM *a, const BIGNUM *b, const BIGNUM *poly, int words) {
  BIGNUM *product = BN_new();
  Check(BN_GF2m_mod_mul(product, a, b, poly, Context()), "BN_GF2m_mod_mul");
  Words out = ToWords(product, words);
  BN_free(product);
  return out;
}

Words BinaryMontgomeryProduct(const BIGNUM *a, const BIGNUM *b, const BIGNUM *poly, int words) {
  // f = 1 + x g, so x g = 1 mod f and x^-1 = g = (f + 1) / x. This holds for
  // reducible f as well, where BN_GF2m_mod_inv may refuse.
  BIGNUM *x_inverse = BN_new();
  BIGNUM *product = BN_new();
  BN_copy(x_inverse, poly);
  BN_clear_bit(x_inverse, 0);
  Check(BN_rshift1(x_inverse, x_inverse), "BN_rshift1");
  Check(BN_GF2m_mod_mul(product, a, b, poly, Context()), "BN_GF2m_mod_mul");
  for (int i = 0; i < 64 * words; i++) {
    Check(BN_GF2m_mod_mul(product, product, x_inverse, poly, Context()), "BN_GF2m_mod_mul");
  }
  Words out = ToWords(product, words);
  BN_free(x_inverse);
  BN_free(product);
  return out;
}

Words PlainProduct(const BIGNUM *a, const BIGNUM *b, int words, uint64_t *carry_word) {
  BIGNUM *digit = BN_new();
  BIGNUM *product = BN_new();
  BN_copy(digit, a);
  BN_mask_bits(digit, 64);
  Check(BN_mul(product, digit, b, Context()), "BN_mul");
  Words all = ToWords(product, words + 1);
  *carry_word = all[words];
  all.resize(words);
  BN_free(digit);
  BN_free(product);
  return all;
}

uint64_t Random::Next() {
  // splitmix64
  state_ += 0x9e3779b97f4a7c15ull;
  uint64_t z = state_;
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  return z ^ (z >> 31);
}

BIGNUM *Random::Bits(int bits) {
  Words words(WordsFor(bits), 0);
  for (auto &w : words) w = Next();
  if (bits % 64) words.back() &= (1ull << (bits % 64)) - 1;
  return FromWords(words);
}

BIGNUM *Random::Below(const BIGNUM *bound) {
  int bits = BN_num_bits(bound);
  for (;;) {
    BIGNUM *value = Bits(bits);
    if (BN_cmp(value, bound) < 0) return value;
    BN_free(value);
  }
}

int Random::Range(int low, int high) {
  return low + static_cast<int>(Next() % static_cast<uint64_t>(high - low + 1));
}

}  // namespace mulref
