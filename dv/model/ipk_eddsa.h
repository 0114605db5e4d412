// EdDSA and X25519 through OpenSSL's EVP keys, with the encodings of RFC 8032 and RFC 7748
#pragma once

#include <cstdint>
#include <vector>

#include "ipk_curve.h"

namespace ipk {

using Bytes = std::vector<uint8_t>;

enum class Eddsa { kEd25519, kEd448 };

// edwards448 of RFC 8032, section 5.2. OpenSSL has no group for it, so its base point is taken
// from OpenSSL's Ed448 public key of one fixed private key, divided by that key's secret scalar.
const Curve& edwards448();

const Curve& eddsa_curve(Eddsa kind);

// Encoded length of a point or scalar: 32 or 57 bytes
size_t eddsa_bytes(Eddsa kind);

Bytes little_endian(const Bn& value, size_t bytes);
Bn from_little_endian(const Bytes& bytes);

// y with the parity of x in the top bit
Bytes encode_point(Eddsa kind, const Affine& point);
bool decode_point(Eddsa kind, const Bytes& bytes, Affine& point);

// Pruned hash of the private key, the scalar s of A = s B
Bn eddsa_secret_scalar(Eddsa kind, const Bytes& private_key);

// H(dom || R || A || M) mod n, with dom4(0, "") for Ed448 and nothing for Ed25519
Bn eddsa_challenge(Eddsa kind, const Bytes& r, const Bytes& a, const Bytes& message);

// S = r + k s mod n for a chosen nonce r, with R = r B + offset and A = s B + torsion given as
// points, so a test can place small-order parts on R and A. Returns R || S.
Bytes eddsa_sign_with(Eddsa kind, const Bn& s, const Affine& a, const Bn& r, const Affine& r_point,
                      const Bytes& message);

Bytes openssl_eddsa_public(Eddsa kind, const Bytes& private_key);
Bytes openssl_eddsa_sign(Eddsa kind, const Bytes& private_key, const Bytes& message);
// 1 valid, 0 invalid, -1 when OpenSSL refuses the public key
int openssl_eddsa_verify(Eddsa kind, const Bytes& public_key, const Bytes& message, const Bytes& signature);

// X25519 on the Montgomery u of edwards25519
Bn x25519_scalar(const Bytes& private_key);
Bytes openssl_x25519_public(const Bytes& private_key);
// False when OpenSSL refuses, as for an all-zero shared secret
bool openssl_x25519_derive(const Bytes& private_key, const Bytes& peer_public, Bytes& secret);
Bn montgomery_u(const Bn& y);
Bn edwards_y(const Bn& u);

}  // namespace ipk
