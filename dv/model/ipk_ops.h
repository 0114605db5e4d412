// Predicted outcome of one engine operation, from the specification
#pragma once

#include <string>
#include <vector>

#include "ipk_curve.h"
#include "ipk_spec.h"

namespace ipk {

struct Outcome {
  Status status = Status::kOk;
  std::vector<Bn> result;
};

// Digest bits from digest_bits up are ignored, then the leftmost bitlen(n) bits are kept
Bn truncate_digest(const Curve& curve, const Bn& digest, int digest_bits);

// Coordinates in range, on the curve, and x not 0 on a binary curve
Status check_input_point(const Curve& curve, const Affine& point);

Outcome predict_verify(const Curve& curve, const Bn& digest, int digest_bits, const Bn& r, const Bn& s, const Affine& q);
Outcome predict_point_mul(const Curve& curve, const Bn& scalar, const Affine& point);
Outcome predict_ecdh(const Curve& curve, const Bn& private_key, const Affine& peer);

// Blinding factor t of rw = ceil(wn / 2) + 1 words, and the ladder length bitlen(h n) + 64 rw
int blinding_words(const Curve& curve);
int ladder_slots(const Curve& curve);

// value R mod modulus with R = 2^(64 words), as a mod-n or prime-field operand sits in the multiplier
Bn montgomery_form(const Bn& value, const Bn& modulus, int words);

// Checks on results that the model cannot predict exactly (fresh nonces and keys)
bool signature_valid(const Curve& curve, const Bn& digest, int digest_bits, const Bn& r, const Bn& s, const Affine& q);
bool public_key_valid(const Curve& curve, const Affine& q);

struct Signature {
  Bn r;
  Bn s;
};

// OpenSSL signature with a nonce chosen by the caller, so seeded runs repeat exactly.
// The digest is given as ECDSA_do_sign_ex takes it, in whole bytes.
Signature openssl_sign(const Curve& curve, const Bn& private_key, const Bn& nonce, const Bn& digest, int digest_bits);

// OpenSSL's own verdict through ECDSA_do_verify: 1 valid, 0 invalid, -1 error
int openssl_verify(const Curve& curve, const Bn& digest, int digest_bits, const Bn& r, const Bn& s, const Affine& q);

}  // namespace ipk
