// Ed25519, Ed448 and X25519 cases from OpenSSL for the top-level Edwards tests
#pragma once

#include <string>
#include <vector>

#include "bench.h"
#include "curve_builders.h"
#include "ipk_eddsa.h"

namespace ipk {

inline Bytes random_bytes(Random& random, size_t count) {
  Bytes bytes(count);
  for (auto& byte : bytes) byte = static_cast<uint8_t>(random.word());
  return bytes;
}

inline Bn power_of_two(int bit) {
  Bn value(0);
  BN_set_bit(value.get(), bit);
  return value;
}

// The values of one EDDSA_VERIFY job and OpenSSL's verdict on the same signature
struct EddsaCase {
  std::string what;
  Bn k;
  Bn s;
  Affine r;
  Affine a;
  bool openssl_accepts = false;
};

// Cases of one key and message: honest, tampered message, R, S and A, S + n, torsion of the given
// order on R, on A and on both (R carrying -k T, which the cofactorless equation accepts too)
inline std::vector<EddsaCase> eddsa_cases(Eddsa kind, Random& random, int torsion_order, bool tampered = true) {
  const Curve& curve = eddsa_curve(kind);
  const Bn& n = curve.order();
  size_t bytes = eddsa_bytes(kind);
  std::vector<EddsaCase> cases;

  auto add = [&](const std::string& what, const Bytes& public_key, const Bytes& message, const Bytes& signature) {
    EddsaCase c;
    c.what = what;
    Bytes r_bytes(signature.begin(), signature.begin() + bytes);
    if (!decode_point(kind, public_key, c.a) || !decode_point(kind, r_bytes, c.r)) return;
    c.k = eddsa_challenge(kind, r_bytes, public_key, message);
    c.s = from_little_endian(Bytes(signature.begin() + bytes, signature.end()));
    c.openssl_accepts = openssl_eddsa_verify(kind, public_key, message, signature) == 1;
    cases.push_back(c);
  };

  Bytes seed = random_bytes(random, bytes);
  Bytes message = random_bytes(random, 1 + random.below(100));
  Bytes public_key = openssl_eddsa_public(kind, seed);
  Bytes signature = openssl_eddsa_sign(kind, seed, message);
  add("honest", public_key, message, signature);

  Affine a;
  Affine r;
  decode_point(kind, public_key, a);
  decode_point(kind, Bytes(signature.begin(), signature.begin() + bytes), r);
  Bn s = from_little_endian(Bytes(signature.begin() + bytes, signature.end()));
  if (tampered) {
    Bytes bent = message;
    bent[bent.size() - 1] ^= 0x80;
    add("tampered message", public_key, bent, signature);

    Bytes moved = signature;
    Bytes r_moved = encode_point(kind, curve.add(r, curve.generator()));
    std::copy(r_moved.begin(), r_moved.end(), moved.begin());
    add("tampered R", public_key, message, moved);

    moved = signature;
    Bytes s_moved = little_endian(bn_mod(bn_add(s, Bn(1)), n), bytes);
    std::copy(s_moved.begin(), s_moved.end(), moved.begin() + bytes);
    add("tampered S", public_key, message, moved);

    add("tampered A", encode_point(kind, curve.add(a, curve.generator())), message, signature);

    moved = signature;
    s_moved = little_endian(bn_add(s, n), bytes);
    std::copy(s_moved.begin(), s_moved.end(), moved.begin() + bytes);
    add("S + n", public_key, message, moved);
  }

  // Made here with the key's own scalar: R = r B + T', A = s B + T
  Affine torsion;
  if (builders::edwards_torsion(curve, torsion_order, random, torsion)) {
    Bn secret = eddsa_secret_scalar(kind, seed);
    Bn nonce = random.nonzero_below(n);
    Affine nonce_point = curve.mul_generator(nonce);
    std::string order = " of order " + std::to_string(torsion_order);
    add("torsion" + order + " on R", public_key, message,
        eddsa_sign_with(kind, secret, a, nonce, curve.add(nonce_point, torsion), message));
    Affine a_torsion = curve.add(a, torsion);
    Bytes a_bytes = encode_point(kind, a_torsion);
    add("torsion" + order + " on A", a_bytes, message, eddsa_sign_with(kind, secret, a_torsion, nonce, nonce_point, message));

    // R = r B - k T needs k from R itself, so nonces are tried until k T comes out the same
    for (int attempt = 0; attempt < 64; ++attempt) {
      Bn k = eddsa_challenge(kind, encode_point(kind, nonce_point), a_bytes, message);
      Affine balanced = curve.add(nonce_point, curve.negate(curve.mul(k, torsion)));
      Bn k2 = eddsa_challenge(kind, encode_point(kind, balanced), a_bytes, message);
      if (curve.is_identity(curve.mul(bn_sub(k, k2), torsion))) {
        add("torsion" + order + " on R and A", a_bytes, message,
            eddsa_sign_with(kind, secret, a_torsion, nonce, balanced, message));
        break;
      }
      nonce = random.nonzero_below(n);
      nonce_point = curve.mul_generator(nonce);
    }
  }
  return cases;
}

// Edwards point of an X25519 public u, with x of the given parity
inline Affine x25519_peer(const Bytes& public_u, bool odd) {
  Affine point;
  Curve::edwards25519().edwards_point(edwards_y(from_little_endian(public_u)), odd, point);
  return point;
}

}  // namespace ipk
