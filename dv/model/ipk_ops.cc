#include "ipk_ops.h"

#include <openssl/ecdsa.h>
#include <openssl/err.h>

#include <algorithm>
#include <stdexcept>

namespace ipk {

const char* status_name(Status status) {
  switch (status) {
    case Status::kOk: return "OK";
    case Status::kSigInvalid: return "SIG_INVALID";
    case Status::kBadDescriptor: return "BAD_DESCRIPTOR";
    case Status::kCurveInvalid: return "CURVE_INVALID";
    case Status::kBounds: return "BOUNDS";
    case Status::kBusError: return "BUS_ERROR";
    case Status::kKeyPolicy: return "KEY_POLICY";
    case Status::kPointInvalid: return "POINT_INVALID";
    case Status::kScalarInvalid: return "SCALAR_INVALID";
    case Status::kEntropyFail: return "ENTROPY_FAIL";
    case Status::kFault: return "FAULT";
    case Status::kAborted: return "ABORTED";
  }
  return "UNKNOWN";
}

Bn truncate_digest(const Curve& curve, const Bn& digest, int digest_bits) {
  Bn value = digest;
  BN_mask_bits(value.get(), digest_bits);
  if (digest_bits > curve.order_bits()) return bn_rshift(value, digest_bits - curve.order_bits());
  return value;
}

Status check_input_point(const Curve& curve, const Affine& point) {
  // The Edwards identity (0, 1) is an ordinary point
  if (point.infinity) return Status::kPointInvalid;
  if (!curve.coordinate_in_range(point.x) || !curve.coordinate_in_range(point.y)) return Status::kPointInvalid;
  if (!curve.on_curve(point)) return Status::kPointInvalid;
  if (curve.binary() && point.x.is_zero()) return Status::kPointInvalid;
  return Status::kOk;
}

static bool scalar_in_range(const Curve& curve, const Bn& value) {
  return !value.is_zero() && !BN_is_negative(value.get()) && value < curve.order();
}

Outcome predict_verify(const Curve& curve, const Bn& digest, int digest_bits, const Bn& r, const Bn& s, const Affine& q) {
  Outcome outcome;
  outcome.status = check_input_point(curve, q);
  if (outcome.status != Status::kOk) return outcome;
  if (!scalar_in_range(curve, r) || !scalar_in_range(curve, s)) {
    outcome.status = Status::kSigInvalid;
    return outcome;
  }

  // u1 G + u2 Q with a sum at infinity failing before the compare
  const Bn& n = curve.order();
  Bn e = truncate_digest(curve, digest, digest_bits);
  Bn w = bn_mod_inverse(s, n);
  Bn u1 = bn_mod_mul(e, w, n);
  Bn u2 = bn_mod_mul(r, w, n);
  Affine sum = curve.joint(u1, u2, q);
  if (sum.infinity) {
    outcome.status = Status::kSigInvalid;
    return outcome;
  }
  outcome.status = bn_mod(sum.x, n) == r ? Status::kOk : Status::kSigInvalid;
  return outcome;
}

static Outcome predict_multiply(const Curve& curve, const Bn& scalar, const Affine& point, bool x_only) {
  Outcome outcome;
  outcome.status = check_input_point(curve, point);
  if (outcome.status != Status::kOk) return outcome;
  if (!scalar_in_range(curve, scalar)) {
    outcome.status = Status::kScalarInvalid;
    return outcome;
  }

  // Only a small-order input reaches infinity, or the identity on an Edwards curve
  Affine product = curve.mul(scalar, point);
  if (curve.is_identity(product)) {
    outcome.status = Status::kPointInvalid;
    return outcome;
  }
  outcome.result.push_back(product.x);
  if (!x_only) outcome.result.push_back(product.y);
  return outcome;
}

Outcome predict_point_mul(const Curve& curve, const Bn& scalar, const Affine& point) {
  return predict_multiply(curve, scalar, point, false);
}

Outcome predict_ecdh(const Curve& curve, const Bn& private_key, const Affine& peer) {
  if (!curve.edwards()) return predict_multiply(curve, private_key, peer, true);

  // The cofactor is cleared on the public peer before the key is looked at, and y is released
  Outcome outcome;
  outcome.status = check_input_point(curve, peer);
  if (outcome.status != Status::kOk) return outcome;
  Affine cleared = curve.mul(curve.cofactor(), peer);
  if (curve.is_identity(cleared)) {
    outcome.status = Status::kPointInvalid;
    return outcome;
  }
  if (!scalar_in_range(curve, private_key)) {
    outcome.status = Status::kScalarInvalid;
    return outcome;
  }
  Affine shared = curve.mul(private_key, cleared);
  if (curve.is_identity(shared)) {
    outcome.status = Status::kPointInvalid;
    return outcome;
  }
  outcome.result.push_back(shared.y);
  return outcome;
}

Outcome predict_key_load(const Curve& curve, const Bn& private_key) {
  Outcome outcome;
  if (!scalar_in_range(curve, private_key)) {
    outcome.status = Status::kScalarInvalid;
    return outcome;
  }
  Affine q = curve.edwards() ? curve.mul(private_key, curve.mul_generator(curve.cofactor()))
                             : curve.mul_generator(private_key);
  outcome.result.push_back(q.x);
  outcome.result.push_back(q.y);
  return outcome;
}

Outcome predict_eddsa_verify(const Curve& curve, const Bn& k, const Bn& s, const Affine& r, const Affine& a,
                             bool cofactored) {
  Outcome outcome;
  outcome.status = check_input_point(curve, a);
  if (outcome.status != Status::kOk) return outcome;
  const Bn& n = curve.order();
  bool scalars_ok = !BN_is_negative(k.get()) && !BN_is_negative(s.get()) && k < n && s < n;
  if (!scalars_ok || check_input_point(curve, r) != Status::kOk) {
    outcome.status = Status::kSigInvalid;
    return outcome;
  }

  // P = S G + k (-A), since n - k is not -k on a point with a torsion part
  Affine p = curve.joint(s, k, curve.negate(a));
  bool valid;
  if (cofactored) {
    valid = curve.is_identity(curve.mul(curve.cofactor(), curve.add(p, curve.negate(r))));
  } else {
    valid = p.x == r.x && p.y == r.y;
  }
  outcome.status = valid ? Status::kOk : Status::kSigInvalid;
  return outcome;
}

int blinding_words(const Curve& curve) { return (curve.order_words() + 1) / 2 + 1; }

int ladder_slots(const Curve& curve) {
  Bn hn;
  BnCtx ctx;
  BN_mul(hn.get(), curve.cofactor().get(), curve.order().get(), ctx.get());
  return hn.bits() + 64 * blinding_words(curve);
}

Bn montgomery_form(const Bn& value, const Bn& modulus, int words) {
  Bn shifted;
  BN_lshift(shifted.get(), value.get(), 64 * words);
  return bn_mod(shifted, modulus);
}

int unit_order_words(const Curve& curve) { return std::max(curve.field_words(), curve.order_words()); }

Bn draw_below(const WordSource& word, size_t& next, int words, int bits, const Bn& bound, int max_candidates,
              int& rejected) {
  for (int candidate = 0; candidate < max_candidates; ++candidate) {
    Words values(words);
    for (int i = 0; i < words; ++i) values[i] = word(next++);
    Bn value = Bn::from_words(values);
    BN_mask_bits(value.get(), bits);
    bool accepted = !value.is_zero() && (bound.is_zero() || value < bound);
    if (accepted) return value;
    ++rejected;
  }
  return Bn(0);
}

SignDraws predict_sign_draws(const Curve& curve, const Bn& key, const Bn& digest, int digest_bits,
                             const WordSource& word, int max_attempts) {
  constexpr int kCandidates = 1000;
  const Bn& n = curve.order();
  int wn = curve.order_words();
  int wp = curve.field_words();
  int units = unit_order_words(curve);
  int rw = (units + 1) / 2 + 1;
  Bn e = truncate_digest(curve, digest, digest_bits);

  SignDraws draws;
  size_t next = 1;
  for (int attempt = 0; attempt < max_attempts; ++attempt) {
    SignAttempt round;
    round.first_word = next;
    round.k = draw_below(word, next, wn, curve.order_bits(), n, kCandidates, round.rejected);
    round.beta = draw_below(word, next, wn, curve.order_bits(), n, kCandidates, round.rejected);

    // The mask of k for its load into the scalar register, wn words
    next += wn;

    // t, the offset and the share mask of the preparation (one word for each of the
    // units + 1 + rw low words each), then one word at every 12th bit of the masked pass after
    // the load
    int width = 64 * (units + 1 + rw);
    next += rw + 2 * (units + 1 + rw) + (width + 11) / 12;

    // lambda against p, or any nonzero element of degree below m
    Bn field_bound = curve.binary() ? Bn(0) : curve.field();
    round.lambda = draw_below(word, next, wp, curve.degree(), field_bound, kCandidates, round.rejected);
    round.words = next - round.first_word;
    if (round.k.is_zero() || round.beta.is_zero() || round.lambda.is_zero()) {
      draws.attempts.push_back(round);
      break;
    }

    round.r = bn_mod(curve.mul_generator(round.k).x, n);
    Bn sum = bn_mod(bn_add(e, bn_mod_mul(round.r, key, n)), n);
    round.s = bn_mod_mul(bn_mod_inverse(round.k, n), sum, n);
    draws.attempts.push_back(round);
    if (!round.r.is_zero() && !round.s.is_zero()) {
      draws.finished = true;
      draws.r = round.r;
      draws.s = round.s;
      break;
    }
  }
  draws.words = next;
  return draws;
}

bool signature_valid(const Curve& curve, const Bn& digest, int digest_bits, const Bn& r, const Bn& s, const Affine& q) {
  return openssl_verify(curve, digest, digest_bits, r, s, q) == 1;
}

bool public_key_valid(const Curve& curve, const Affine& q) {
  if (check_input_point(curve, q) != Status::kOk) return false;
  if (curve.edwards()) return !curve.is_identity(q) && curve.is_identity(curve.mul(curve.order(), q));
  PointPtr point = curve.to_point(q);
  PointPtr check(EC_POINT_new(curve.group()));
  BnCtx ctx;
  EC_POINT_mul(curve.group(), check.get(), nullptr, point.get(), curve.order().get(), ctx.get());
  return EC_POINT_is_at_infinity(curve.group(), check.get());
}

Signature openssl_sign(const Curve& curve, const Bn& private_key, const Bn& nonce, const Bn& digest, int digest_bits) {
  EC_KEY* key = EC_KEY_new();
  EC_KEY_set_group(key, curve.group());
  EC_KEY_set_private_key(key, private_key.get());
  PointPtr point = curve.to_point(curve.mul_generator(private_key));
  EC_KEY_set_public_key(key, point.get());

  Bn rp = bn_mod(curve.mul_generator(nonce).x, curve.order());
  Bn kinv = bn_mod_inverse(nonce, curve.order());
  std::vector<unsigned char> bytes(digest_bits / 8);
  BN_bn2binpad(digest.get(), bytes.data(), static_cast<int>(bytes.size()));
  ECDSA_SIG* signature = ECDSA_do_sign_ex(bytes.data(), static_cast<int>(bytes.size()), kinv.get(), rp.get(), key);
  Signature result;
  if (signature) {
    const BIGNUM* r = nullptr;
    const BIGNUM* s = nullptr;
    ECDSA_SIG_get0(signature, &r, &s);
    result.r = Bn::adopt(BN_dup(r));
    result.s = Bn::adopt(BN_dup(s));
    ECDSA_SIG_free(signature);
  }
  EC_KEY_free(key);
  ERR_clear_error();
  if (!signature) throw std::runtime_error("OpenSSL did not sign");
  return result;
}

int openssl_verify(const Curve& curve, const Bn& digest, int digest_bits, const Bn& r, const Bn& s, const Affine& q) {
  if (digest_bits % 8 != 0) throw std::runtime_error("OpenSSL takes whole digest bytes");
  std::vector<unsigned char> bytes(digest_bits / 8);
  if (BN_bn2binpad(digest.get(), bytes.data(), static_cast<int>(bytes.size())) < 0) {
    throw std::runtime_error("digest wider than its length");
  }

  EC_KEY* key = EC_KEY_new();
  EC_KEY_set_group(key, curve.group());
  EC_POINT* point = EC_POINT_new(curve.group());
  BnCtx ctx;
  int verdict = -1;
  bool key_set = !q.infinity &&
                 EC_POINT_set_affine_coordinates(curve.group(), point, q.x.get(), q.y.get(), ctx.get()) &&
                 EC_KEY_set_public_key(key, point);
  if (key_set) {
    ECDSA_SIG* signature = ECDSA_SIG_new();
    ECDSA_SIG_set0(signature, BN_dup(r.get()), BN_dup(s.get()));
    verdict = ECDSA_do_verify(bytes.data(), static_cast<int>(bytes.size()), signature, key);
    ECDSA_SIG_free(signature);
  }
  ERR_clear_error();
  EC_POINT_free(point);
  EC_KEY_free(key);
  return verdict;
}

}  // namespace ipk
