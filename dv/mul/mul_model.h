// Reference arithmetic for the multiplier testbench, on OpenSSL BIGNUM
#pragma once

#include <openssl/bn.h>

#include <cstdint>
#include <string>
#include <vector>

namespace mulref {

using Words = std::vector<uint64_t>;

enum FieldMode { kPrime = 0, kBinaryFast = 1, kBinaryMont = 2 };

struct Field {
  std::string name;
  FieldMode mode = kPrime;
  int words_p = 0;
  int words_n = 0;
  int m = 0;
  int k1 = 0;
  int k2 = 0;
  int k3 = 0;
  bool pentanomial = false;
  BIGNUM *p = nullptr;  // prime, or the polynomial of a binary field
  BIGNUM *n = nullptr;  // group order, or any odd modulus for mod-n products
};

// Curves and polynomials
bool LoadCurve(const char *short_name, Field *field);
void PolynomialField(const std::string &name, int m, int k3, int k2, int k1, FieldMode mode,
                     Field *field);
void OddModulusField(const std::string &name, int bits, uint64_t seed, Field *field);
void FreeField(Field *field);

// Conversions
Words ToWords(const BIGNUM *value, int words);
BIGNUM *FromWords(const Words &words);
int WordsFor(int bits);

// Expected results
Words MontgomeryProduct(const BIGNUM *a, const BIGNUM *b, const BIGNUM *modulus, int words);
Words BinaryProduct(const BIGNUM *a, const BIGNUM *b, const BIGNUM *poly, int words);
Words BinaryMontgomeryProduct(const BIGNUM *a, const BIGNUM *b, const BIGNUM *poly, int words);
Words PlainProduct(const BIGNUM *a, const BIGNUM *b, int words, uint64_t *carry_word);

// Operand draws from a seeded generator
class Random {
 public:
  explicit Random(uint64_t seed) : state_(seed ? seed : 1) {}
  uint64_t Next();
  BIGNUM *Below(const BIGNUM *bound);   // uniform in [0, bound)
  BIGNUM *Bits(int bits);               // uniform below 2^bits
  int Range(int low, int high);         // inclusive
 private:
  uint64_t state_;
};

}  // namespace mulref
