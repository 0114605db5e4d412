// OpenSSL side of the key-independence simulation: curve table words and random secrets
#include <openssl/bn.h>
#include <openssl/ec.h>
#include <openssl/objects.h>

#include <cstdint>
#include <random>

namespace {

EC_GROUP* g_group = nullptr;
BIGNUM* g_values[7] = {};  // p, a, b, Gx, Gy, n, h
BIGNUM* g_scalar = nullptr;
BN_CTX* g_ctx = nullptr;
std::mt19937_64 g_random(20261221);

uint64_t word_of(const BIGNUM* value, int index) {
  uint64_t word = 0;
  for (int b = 63; b >= 0; b--) word = word << 1 | (unsigned)BN_is_bit_set(value, 64 * index + b);
  return word;
}

}  // namespace

extern "C" {

// Prime curve by OpenSSL short name. Returns the word count of p, or 0 if unknown.
int kt_curve(const char* name) {
  int nid = OBJ_sn2nid(name);
  if (nid == NID_undef) return 0;
  if (!g_ctx) g_ctx = BN_CTX_new();
  if (g_group) EC_GROUP_free(g_group);
  g_group = EC_GROUP_new_by_curve_name(nid);
  if (!g_group) return 0;
  for (BIGNUM*& value : g_values) {
    if (!value) value = BN_new();
  }
  EC_GROUP_get_curve(g_group, g_values[0], g_values[1], g_values[2], g_ctx);
  const EC_POINT* generator = EC_GROUP_get0_generator(g_group);
  EC_POINT_get_affine_coordinates(g_group, generator, g_values[3], g_values[4], g_ctx);
  BN_copy(g_values[5], EC_GROUP_get0_order(g_group));
  BN_copy(g_values[6], EC_GROUP_get0_cofactor(g_group));
  return (BN_num_bits(g_values[0]) + 63) / 64;
}

// Word of p (0), a, b, Gx, Gy, n or h (6)
long long kt_value_word(int sel, int index) { return (long long)word_of(g_values[sel], index); }

// A new random scalar in [1, n - 1], read by kt_scalar_word
void kt_new_scalar() {
  if (!g_scalar) g_scalar = BN_new();
  BIGNUM* limit = BN_new();
  BN_sub(limit, g_values[5], BN_value_one());
  do {
    BN_zero(g_scalar);
    for (int w = 0; w < 9; w++) {
      uint64_t word = g_random();
      for (int b = 0; b < 64; b++) {
        if (word >> b & 1) BN_set_bit(g_scalar, 64 * w + b);
      }
    }
    BN_mod(g_scalar, g_scalar, limit, g_ctx);
    BN_add(g_scalar, g_scalar, BN_value_one());
  } while (BN_is_zero(g_scalar));
  BN_free(limit);
}

long long kt_scalar_word(int index) { return (long long)word_of(g_scalar, index); }

long long kt_random_word() { return (long long)g_random(); }

}
