// Predicted outcome of one engine operation, from the specification
#pragma once

#include <cstddef>
#include <cstdint>
#include <functional>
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
// On an Edwards curve h Q at the identity fails before the key is checked, and y of h d Q is released
Outcome predict_ecdh(const Curve& curve, const Bn& private_key, const Affine& peer);

// d G, or h d G on an Edwards curve
Outcome predict_key_load(const Curve& curve, const Bn& private_key);

// S G - k A against R, or h (S G - k A - R) against the identity when cofactored
Outcome predict_eddsa_verify(const Curve& curve, const Bn& k, const Bn& s, const Affine& r, const Affine& a,
                             bool cofactored);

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

// Random words of one signing job in the order the core takes them from its rng port. Word 0
// is the dummy-row seed. Each attempt then draws k and beta by rejection in [1, n - 1], the
// mask of k for its load into the scalar register, the blinding factor t, the offset and the mask of the blinding preparation, the random bits of
// the masked pass and lambda, and a zero r or s starts another attempt at step 0 with no new
// seed.
using WordSource = std::function<uint64_t(size_t)>;

struct SignAttempt {
  size_t first_word = 0;
  size_t words = 0;
  int rejected = 0;  // candidates of k, beta and lambda drawn again
  Bn k;
  Bn beta;
  Bn lambda;
  Bn r;
  Bn s;
};

struct SignDraws {
  std::vector<SignAttempt> attempts;
  size_t words = 0;  // seed included
  bool finished = false;
  Bn r;
  Bn s;
};

// Units' word count of n, max(wp, wn), which the blinding words follow
int unit_order_words(const Curve& curve);

// Candidates are words of the source, least significant first, with the bits from bits up
// cleared. A prime-field or mod-n value is accepted in [1, bound - 1], a binary lambda when it
// is not zero. Gives up after max_candidates and returns 0.
Bn draw_below(const WordSource& word, size_t& next, int words, int bits, const Bn& bound, int max_candidates,
              int& rejected);

SignDraws predict_sign_draws(const Curve& curve, const Bn& key, const Bn& digest, int digest_bits,
                             const WordSource& word, int max_attempts = 4);

// OpenSSL signature with a nonce chosen by the caller, so seeded runs repeat exactly.
// The digest is given as ECDSA_do_sign_ex takes it, in whole bytes.
Signature openssl_sign(const Curve& curve, const Bn& private_key, const Bn& nonce, const Bn& digest, int digest_bits);

// OpenSSL's own verdict through ECDSA_do_verify: 1 valid, 0 invalid, -1 error
int openssl_verify(const Curve& curve, const Bn& digest, int digest_bits, const Bn& r, const Bn& s, const Affine& q);

}  // namespace ipk
