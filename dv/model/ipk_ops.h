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

// Leftmost order_bits bits of a digest given as an integer of digest_bits bits
Bn truncate_digest(const Curve& curve, const Bn& digest, int digest_bits);

// Input point rules shared by verification, point multiplication and ECDH
Status check_input_point(const Curve& curve, const Affine& point, bool reject_zero_x);

Outcome predict_verify(const Curve& curve, const Bn& digest, int digest_bits, const Bn& r, const Bn& s, const Affine& q);
Outcome predict_point_mul(const Curve& curve, const Bn& scalar, const Affine& point);
Outcome predict_ecdh(const Curve& curve, const Bn& private_key, const Affine& peer);

// Checks on results that the model cannot predict exactly (fresh nonces and keys)
bool signature_valid(const Curve& curve, const Bn& digest, int digest_bits, const Bn& r, const Bn& s, const Affine& q);
bool public_key_valid(const Curve& curve, const Affine& q);

// OpenSSL's own verdict through ECDSA_do_verify: 1 valid, 0 invalid, -1 error
int openssl_verify(const Curve& curve, const Bn& digest, int digest_bits, const Bn& r, const Bn& s, const Affine& q);

}  // namespace ipk
