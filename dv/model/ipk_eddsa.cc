#include "ipk_eddsa.h"

#include <openssl/err.h>
#include <openssl/evp.h>

#include <memory>
#include <stdexcept>

namespace ipk {

namespace {

struct PkeyFree {
  void operator()(EVP_PKEY* key) const { EVP_PKEY_free(key); }
};
struct MdCtxFree {
  void operator()(EVP_MD_CTX* ctx) const { EVP_MD_CTX_free(ctx); }
};
struct PkeyCtxFree {
  void operator()(EVP_PKEY_CTX* ctx) const { EVP_PKEY_CTX_free(ctx); }
};
using PkeyPtr = std::unique_ptr<EVP_PKEY, PkeyFree>;
using MdCtxPtr = std::unique_ptr<EVP_MD_CTX, MdCtxFree>;

int evp_type(Eddsa kind) { return kind == Eddsa::kEd25519 ? EVP_PKEY_ED25519 : EVP_PKEY_ED448; }

PkeyPtr private_pkey(int type, const Bytes& private_key) {
  PkeyPtr key(EVP_PKEY_new_raw_private_key(type, nullptr, private_key.data(), private_key.size()));
  if (!key) throw std::runtime_error("OpenSSL refused a raw private key");
  return key;
}

Bytes raw_public(const EVP_PKEY* key) {
  size_t length = 0;
  EVP_PKEY_get_raw_public_key(key, nullptr, &length);
  Bytes result(length);
  if (!EVP_PKEY_get_raw_public_key(key, result.data(), &length)) throw std::runtime_error("no raw public key");
  return result;
}

// SHA-512, or SHAKE256 with the given output length
Bytes hash(Eddsa kind, const std::vector<const Bytes*>& parts, size_t length) {
  MdCtxPtr ctx(EVP_MD_CTX_new());
  const EVP_MD* md = kind == Eddsa::kEd25519 ? EVP_sha512() : EVP_shake256();
  EVP_DigestInit_ex(ctx.get(), md, nullptr);
  for (const Bytes* part : parts) EVP_DigestUpdate(ctx.get(), part->data(), part->size());
  Bytes out(length);
  if (kind == Eddsa::kEd25519) {
    unsigned int written = 0;
    EVP_DigestFinal_ex(ctx.get(), out.data(), &written);
  } else {
    EVP_DigestFinalXOF(ctx.get(), out.data(), length);
  }
  return out;
}

Bn power_of_two(int bits) {
  Bn value(0);
  BN_set_bit(value.get(), bits);
  return value;
}

Bn decimal(const char* text) {
  BIGNUM* value = nullptr;
  if (!BN_dec2bn(&value, text)) throw std::runtime_error("bad decimal");
  return Bn::adopt(value);
}

}  // namespace

size_t eddsa_bytes(Eddsa kind) { return kind == Eddsa::kEd25519 ? 32 : 57; }

const Curve& edwards448() {
  static const std::shared_ptr<Curve> curve = [] {
    // p = 2^448 - 2^224 - 1, d = -39081, n = 2^446 - 13818...885, h = 4
    Bn p = bn_sub(bn_sub(power_of_two(448), power_of_two(224)), Bn(1));
    Bn d = bn_sub(p, Bn(39081));
    Bn n = bn_sub(power_of_two(446),
                  decimal("13818066809895115352007386748515426880336692474882178609894547503885"));
    std::shared_ptr<Curve> shape = Curve::edwards("edwards448", p, Bn(1), d, Affine(), n, Bn(4));

    Bytes private_key(57);
    for (size_t i = 0; i < private_key.size(); ++i) private_key[i] = static_cast<uint8_t>(0x40 + i);
    Bytes public_key = raw_public(private_pkey(EVP_PKEY_ED448, private_key).get());
    Affine a;
    Bytes encoded = public_key;
    bool odd = encoded[56] & 0x80;
    encoded[56] &= 0x7f;
    if (!shape->edwards_point(from_little_endian(encoded), odd, a)) {
      throw std::runtime_error("OpenSSL's Ed448 public key does not decode");
    }
    Bn s = eddsa_secret_scalar(Eddsa::kEd448, private_key);
    Affine g = shape->mul(bn_mod_inverse(bn_mod(s, n), n), a);
    return Curve::edwards("edwards448", p, Bn(1), d, g, n, Bn(4));
  }();
  return *curve;
}

const Curve& eddsa_curve(Eddsa kind) { return kind == Eddsa::kEd25519 ? Curve::edwards25519() : edwards448(); }

Bytes little_endian(const Bn& value, size_t bytes) {
  Bytes result(bytes);
  if (BN_bn2lebinpad(value.get(), result.data(), static_cast<int>(bytes)) < 0) {
    throw std::runtime_error("value wider than " + std::to_string(bytes) + " bytes");
  }
  return result;
}

Bn from_little_endian(const Bytes& bytes) {
  Bn value;
  BN_lebin2bn(bytes.data(), static_cast<int>(bytes.size()), value.get());
  return value;
}

Bytes encode_point(Eddsa kind, const Affine& point) {
  Bytes result = little_endian(point.y, eddsa_bytes(kind));
  if (BN_is_odd(point.x.get())) result.back() |= 0x80;
  return result;
}

bool decode_point(Eddsa kind, const Bytes& bytes, Affine& point) {
  if (bytes.size() != eddsa_bytes(kind)) return false;
  Bytes y = bytes;
  bool odd = y.back() & 0x80;
  y.back() &= 0x7f;
  return eddsa_curve(kind).edwards_point(from_little_endian(y), odd, point);
}

Bn eddsa_secret_scalar(Eddsa kind, const Bytes& private_key) {
  size_t bytes = eddsa_bytes(kind);
  Bytes digest = hash(kind, {&private_key}, 2 * bytes);
  Bytes low(digest.begin(), digest.begin() + bytes);
  if (kind == Eddsa::kEd25519) {
    low[0] &= 0xf8;
    low[31] &= 0x7f;
    low[31] |= 0x40;
  } else {
    low[0] &= 0xfc;
    low[56] = 0;
    low[55] |= 0x80;
  }
  return from_little_endian(low);
}

Bn eddsa_challenge(Eddsa kind, const Bytes& r, const Bytes& a, const Bytes& message) {
  Bytes dom;
  if (kind == Eddsa::kEd448) {
    const char* tag = "SigEd448";
    dom.assign(tag, tag + 8);
    dom.push_back(0);
    dom.push_back(0);
  }
  Bytes digest = hash(kind, {&dom, &r, &a, &message}, 2 * eddsa_bytes(kind));
  return bn_mod(from_little_endian(digest), eddsa_curve(kind).order());
}

Bytes eddsa_sign_with(Eddsa kind, const Bn& s, const Affine& a, const Bn& r, const Affine& r_point,
                      const Bytes& message) {
  const Bn& n = eddsa_curve(kind).order();
  Bytes r_bytes = encode_point(kind, r_point);
  Bn k = eddsa_challenge(kind, r_bytes, encode_point(kind, a), message);
  Bn big_s = bn_mod(bn_add(r, bn_mod_mul(k, s, n)), n);
  Bytes signature = r_bytes;
  Bytes s_bytes = little_endian(big_s, eddsa_bytes(kind));
  signature.insert(signature.end(), s_bytes.begin(), s_bytes.end());
  return signature;
}

Bytes openssl_eddsa_public(Eddsa kind, const Bytes& private_key) {
  return raw_public(private_pkey(evp_type(kind), private_key).get());
}

Bytes openssl_eddsa_sign(Eddsa kind, const Bytes& private_key, const Bytes& message) {
  PkeyPtr key = private_pkey(evp_type(kind), private_key);
  MdCtxPtr ctx(EVP_MD_CTX_new());
  size_t length = 0;
  bool made = EVP_DigestSignInit(ctx.get(), nullptr, nullptr, nullptr, key.get()) == 1 &&
              EVP_DigestSign(ctx.get(), nullptr, &length, message.data(), message.size()) == 1;
  Bytes signature(length);
  made = made && EVP_DigestSign(ctx.get(), signature.data(), &length, message.data(), message.size()) == 1;
  if (!made) throw std::runtime_error("OpenSSL did not sign");
  signature.resize(length);
  return signature;
}

int openssl_eddsa_verify(Eddsa kind, const Bytes& public_key, const Bytes& message, const Bytes& signature) {
  PkeyPtr key(EVP_PKEY_new_raw_public_key(evp_type(kind), nullptr, public_key.data(), public_key.size()));
  if (!key) {
    ERR_clear_error();
    return -1;
  }
  MdCtxPtr ctx(EVP_MD_CTX_new());
  int verdict = -1;
  if (EVP_DigestVerifyInit(ctx.get(), nullptr, nullptr, nullptr, key.get()) == 1) {
    verdict = EVP_DigestVerify(ctx.get(), signature.data(), signature.size(), message.data(), message.size()) == 1;
  }
  ERR_clear_error();
  return verdict;
}

Bn x25519_scalar(const Bytes& private_key) {
  Bytes clamped = private_key;
  clamped[0] &= 0xf8;
  clamped[31] &= 0x7f;
  clamped[31] |= 0x40;
  return from_little_endian(clamped);
}

Bytes openssl_x25519_public(const Bytes& private_key) { return raw_public(private_pkey(EVP_PKEY_X25519, private_key).get()); }

bool openssl_x25519_derive(const Bytes& private_key, const Bytes& peer_public, Bytes& secret) {
  PkeyPtr key = private_pkey(EVP_PKEY_X25519, private_key);
  PkeyPtr peer(EVP_PKEY_new_raw_public_key(EVP_PKEY_X25519, nullptr, peer_public.data(), peer_public.size()));
  std::unique_ptr<EVP_PKEY_CTX, PkeyCtxFree> ctx(EVP_PKEY_CTX_new(key.get(), nullptr));
  size_t length = 32;
  secret.assign(32, 0);
  bool done = peer && ctx && EVP_PKEY_derive_init(ctx.get()) == 1 && EVP_PKEY_derive_set_peer(ctx.get(), peer.get()) == 1 &&
              EVP_PKEY_derive(ctx.get(), secret.data(), &length) == 1;
  ERR_clear_error();
  return done;
}

Bn montgomery_u(const Bn& y) {
  const Bn& p = Curve::edwards25519().field();
  return bn_mod_mul(bn_mod(bn_add(Bn(1), y), p), bn_mod_inverse(bn_mod(bn_sub(Bn(1), y), p), p), p);
}

Bn edwards_y(const Bn& u) {
  const Bn& p = Curve::edwards25519().field();
  return bn_mod_mul(bn_mod(bn_sub(u, Bn(1)), p), bn_mod_inverse(bn_mod(bn_add(u, Bn(1)), p), p), p);
}

}  // namespace ipk
