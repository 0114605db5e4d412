// Owned OpenSSL bignums and word-vector conversions
#pragma once

#include <openssl/bn.h>

#include <cstdint>
#include <memory>
#include <stdexcept>
#include <string>
#include <vector>

namespace ipk {

using Words = std::vector<uint64_t>;

struct BnFree {
  void operator()(BIGNUM* value) const { BN_free(value); }
};

struct BnCtxFree {
  void operator()(BN_CTX* ctx) const { BN_CTX_free(ctx); }
};

class Bn {
 public:
  Bn() : value_(BN_new()) { check(); }
  explicit Bn(uint64_t word) : Bn() { BN_set_word(value_.get(), word); }
  Bn(const Bn& other) : value_(BN_dup(other.get())) { check(); }
  Bn(Bn&&) noexcept = default;
  Bn& operator=(const Bn& other) {
    if (this != &other) value_.reset(BN_dup(other.get()));
    check();
    return *this;
  }
  Bn& operator=(Bn&&) noexcept = default;

  static Bn adopt(BIGNUM* value) {
    Bn result;
    result.value_.reset(value);
    result.check();
    return result;
  }

  static Bn from_hex(const std::string& hex) {
    BIGNUM* value = nullptr;
    if (!BN_hex2bn(&value, hex.c_str())) throw std::runtime_error("bad hex " + hex);
    return adopt(value);
  }

  // Little-endian 64-bit words, as they sit in memory
  static Bn from_words(const Words& words) {
    std::vector<unsigned char> bytes(words.size() * 8);
    for (size_t i = 0; i < words.size(); ++i) {
      for (int b = 0; b < 8; ++b) bytes[i * 8 + b] = static_cast<unsigned char>(words[i] >> (8 * b));
    }
    Bn result;
    if (!bytes.empty()) BN_lebin2bn(bytes.data(), static_cast<int>(bytes.size()), result.get());
    return result;
  }

  // Returns false when the value needs more than count words
  bool to_words(size_t count, Words& words) const {
    if (BN_is_negative(get()) || static_cast<size_t>(BN_num_bytes(get())) > count * 8) return false;
    std::vector<unsigned char> bytes(count * 8);
    if (count > 0) BN_bn2lebinpad(get(), bytes.data(), static_cast<int>(bytes.size()));
    words.assign(count, 0);
    for (size_t i = 0; i < count; ++i) {
      for (int b = 0; b < 8; ++b) words[i] |= static_cast<uint64_t>(bytes[i * 8 + b]) << (8 * b);
    }
    return true;
  }

  Words words(size_t count) const {
    Words result;
    if (!to_words(count, result)) throw std::runtime_error("value wider than " + std::to_string(count) + " words");
    return result;
  }

  std::string hex() const {
    char* text = BN_bn2hex(get());
    std::string result(text);
    OPENSSL_free(text);
    return result;
  }

  int bits() const { return BN_num_bits(get()); }
  bool is_zero() const { return BN_is_zero(get()); }
  bool is_one() const { return BN_is_one(get()); }
  int cmp(const Bn& other) const { return BN_cmp(get(), other.get()); }
  bool operator==(const Bn& other) const { return cmp(other) == 0; }
  bool operator!=(const Bn& other) const { return cmp(other) != 0; }
  bool operator<(const Bn& other) const { return cmp(other) < 0; }
  bool operator>=(const Bn& other) const { return cmp(other) >= 0; }

  BIGNUM* get() const { return value_.get(); }

 private:
  void check() const {
    if (!value_) throw std::bad_alloc();
  }

  std::unique_ptr<BIGNUM, BnFree> value_;
};

class BnCtx {
 public:
  BnCtx() : ctx_(BN_CTX_new()) {
    if (!ctx_) throw std::bad_alloc();
  }
  BN_CTX* get() const { return ctx_.get(); }

 private:
  std::unique_ptr<BN_CTX, BnCtxFree> ctx_;
};

inline Bn bn_add(const Bn& a, const Bn& b) {
  Bn r;
  BN_add(r.get(), a.get(), b.get());
  return r;
}

inline Bn bn_sub(const Bn& a, const Bn& b) {
  Bn r;
  BN_sub(r.get(), a.get(), b.get());
  return r;
}

inline Bn bn_mod(const Bn& a, const Bn& m) {
  BnCtx ctx;
  Bn r;
  BN_nnmod(r.get(), a.get(), m.get(), ctx.get());
  return r;
}

inline Bn bn_mod_mul(const Bn& a, const Bn& b, const Bn& m) {
  BnCtx ctx;
  Bn r;
  BN_mod_mul(r.get(), a.get(), b.get(), m.get(), ctx.get());
  return r;
}

inline Bn bn_mod_inverse(const Bn& a, const Bn& m) {
  BnCtx ctx;
  BIGNUM* r = BN_mod_inverse(nullptr, a.get(), m.get(), ctx.get());
  if (!r) throw std::runtime_error("no inverse");
  return Bn::adopt(r);
}

inline Bn bn_rshift(const Bn& a, int bits) {
  Bn r;
  BN_rshift(r.get(), a.get(), bits);
  return r;
}

}  // namespace ipk
