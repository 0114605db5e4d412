// Self-test of the reference model against OpenSSL and against affine arithmetic written out here
#include <openssl/ec.h>
#include <openssl/ecdsa.h>
#include <openssl/err.h>

#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "ipk_check.h"
#include "ipk_job.h"
#include "ipk_ops.h"
#include "ipk_random.h"

using namespace ipk;

namespace {

constexpr uint64_t kSeed = 0x1f3a2026;

// Affine chord-and-tangent arithmetic straight from the curve equations
class AffineReference {
 public:
  explicit AffineReference(const Curve& curve) : curve_(curve) {}

  Affine add(const Affine& p, const Affine& q) const {
    if (p.infinity) return q;
    if (q.infinity) return p;
    return curve_.binary() ? add_binary(p, q) : add_prime(p, q);
  }

  Affine multiply(const Bn& scalar, const Affine& point) const {
    Affine result;
    result.infinity = true;
    for (int i = scalar.bits() - 1; i >= 0; --i) {
      result = add(result, result);
      if (BN_is_bit_set(scalar.get(), i)) result = add(result, point);
    }
    return result;
  }

 private:
  Affine add_prime(const Affine& p, const Affine& q) const {
    const BIGNUM* m = curve_.field().get();
    BnCtx ctx;
    Bn slope;
    Bn t;
    Bn u;
    if (p.x == q.x) {
      BN_mod_add(t.get(), p.y.get(), q.y.get(), m, ctx.get());
      if (t.is_zero()) return infinity();
      BN_mod_sqr(u.get(), p.x.get(), m, ctx.get());
      BN_mod_mul(u.get(), u.get(), Bn(3).get(), m, ctx.get());
      BN_mod_add(u.get(), u.get(), curve_.a().get(), m, ctx.get());
      BN_mod_lshift1(t.get(), p.y.get(), m, ctx.get());
    } else {
      BN_mod_sub(u.get(), q.y.get(), p.y.get(), m, ctx.get());
      BN_mod_sub(t.get(), q.x.get(), p.x.get(), m, ctx.get());
    }
    BN_mod_inverse(t.get(), t.get(), m, ctx.get());
    BN_mod_mul(slope.get(), u.get(), t.get(), m, ctx.get());
    Affine r;
    BN_mod_sqr(r.x.get(), slope.get(), m, ctx.get());
    BN_mod_sub(r.x.get(), r.x.get(), p.x.get(), m, ctx.get());
    BN_mod_sub(r.x.get(), r.x.get(), q.x.get(), m, ctx.get());
    BN_mod_sub(t.get(), p.x.get(), r.x.get(), m, ctx.get());
    BN_mod_mul(r.y.get(), slope.get(), t.get(), m, ctx.get());
    BN_mod_sub(r.y.get(), r.y.get(), p.y.get(), m, ctx.get());
    return r;
  }

  Affine add_binary(const Affine& p, const Affine& q) const {
    const BIGNUM* m = curve_.field().get();
    BnCtx ctx;
    Bn slope;
    Bn t;
    Affine r;
    if (p.x == q.x) {
      if (p.y != q.y || p.x.is_zero()) return infinity();
      BN_GF2m_mod_div(t.get(), p.y.get(), p.x.get(), m, ctx.get());
      BN_GF2m_add(slope.get(), p.x.get(), t.get());
      BN_GF2m_mod_sqr(r.x.get(), slope.get(), m, ctx.get());
      BN_GF2m_add(r.x.get(), r.x.get(), slope.get());
      BN_GF2m_add(r.x.get(), r.x.get(), curve_.a().get());
      BN_GF2m_mod_sqr(r.y.get(), p.x.get(), m, ctx.get());
      BN_GF2m_add(t.get(), slope.get(), Bn(1).get());
      BN_GF2m_mod_mul(t.get(), t.get(), r.x.get(), m, ctx.get());
      BN_GF2m_add(r.y.get(), r.y.get(), t.get());
      return r;
    }
    Bn dy;
    Bn dx;
    BN_GF2m_add(dy.get(), p.y.get(), q.y.get());
    BN_GF2m_add(dx.get(), p.x.get(), q.x.get());
    BN_GF2m_mod_div(slope.get(), dy.get(), dx.get(), m, ctx.get());
    BN_GF2m_mod_sqr(r.x.get(), slope.get(), m, ctx.get());
    BN_GF2m_add(r.x.get(), r.x.get(), slope.get());
    BN_GF2m_add(r.x.get(), r.x.get(), dx.get());
    BN_GF2m_add(r.x.get(), r.x.get(), curve_.a().get());
    BN_GF2m_add(t.get(), p.x.get(), r.x.get());
    BN_GF2m_mod_mul(r.y.get(), slope.get(), t.get(), m, ctx.get());
    BN_GF2m_add(r.y.get(), r.y.get(), r.x.get());
    BN_GF2m_add(r.y.get(), r.y.get(), p.y.get());
    return r;
  }

  static Affine infinity() {
    Affine r;
    r.infinity = true;
    return r;
  }

  const Curve& curve_;
};

bool same_point(const Affine& a, const Affine& b) {
  if (a.infinity || b.infinity) return a.infinity == b.infinity;
  return a.x == b.x && a.y == b.y;
}

Affine negate(const Curve& curve, const Affine& p) {
  Affine r = p;
  if (curve.binary()) {
    BN_GF2m_add(r.y.get(), p.x.get(), p.y.get());
  } else if (!p.y.is_zero()) {
    r.y = bn_sub(curve.field(), p.y);
  }
  return r;
}

// Digest length in whole bytes covering the order, as a hash would be truncated to
int digest_bits_for(const Curve& curve) { return ((curve.order_bits() + 7) / 8) * 8; }

// A point whose x is exactly the given value, if the curve has one
bool point_with_x(const Curve& curve, const Bn& x, Affine& point) {
  PointPtr p(EC_POINT_new(curve.group()));
  BnCtx ctx;
  bool found = EC_POINT_set_compressed_coordinates(curve.group(), p.get(), x.get(), 0, ctx.get());
  ERR_clear_error();
  if (found) point = curve.to_affine(p.get());
  return found;
}

void test_curves(Checker& checker) {
  for (const char* name : {"prime256v1", "secp224r1", "sect233r1", "sect283r1", "sect233k1"}) {
    Curve curve = Curve::named(name);
    std::string tag = std::string(name) + ": ";
    checker.check(curve.on_curve(curve.generator()), tag + "generator on curve");
    PointPtr g = curve.to_point(curve.generator());
    checker.check(EC_POINT_cmp(curve.group(), g.get(), EC_GROUP_get0_generator(curve.group()), nullptr) == 0,
                  tag + "generator round trip");
    checker.check(curve.binary() == (name[3] == 't'), tag + "field type");
    checker.check(curve.field_words() * 64 >= curve.degree() && curve.field_words() * 64 - 64 < curve.degree(),
                  tag + "field word count");
  }

  Curve b233 = Curve::named("sect233r1");
  checker.check(b233.degree() == 233 && b233.polynomial().size() == 3 && b233.polynomial()[1] == 74,
                "B-233 polynomial x^233 + x^74 + 1");

  // Formula check against OpenSSL's own, on and off the curve
  Random random(kSeed);
  for (const char* name : {"prime256v1", "secp224r1", "sect233r1", "sect283r1"}) {
    Curve curve = Curve::named(name);
    for (int i = 0; i < 8; ++i) {
      Affine p = curve.mul_generator(random.nonzero_below(curve.order()));
      Affine bent = p;
      BN_add_word(bent.y.get(), 1 + i);
      if (!curve.binary()) bent.y = bn_mod(bent.y, curve.field());
      PointPtr point(EC_POINT_new(curve.group()));
      BnCtx ctx;
      bool openssl_on =
          EC_POINT_set_affine_coordinates(curve.group(), point.get(), bent.x.get(), bent.y.get(), ctx.get()) == 1;
      ERR_clear_error();
      checker.check(curve.on_curve(p), std::string(name) + ": multiple of G on curve");
      checker.check(curve.on_curve(bent) == openssl_on, std::string(name) + ": bent point agrees with OpenSSL");
    }
  }
}

void test_verify_openssl(Checker& checker) {
  Random random(kSeed + 1);
  for (const char* name : {"prime256v1", "secp224r1", "sect233r1", "sect283r1"}) {
    Curve curve = Curve::named(name);
    const Bn& n = curve.order();
    int digest_bits = digest_bits_for(curve);
    int valid = 0;
    int tampered = 0;
    int agree = 0;
    int cases = 0;
    for (int i = 0; i < 12; ++i) {
      Bn d = random.nonzero_below(n);
      Affine q = curve.mul_generator(d);
      Bn digest = random.bits(digest_bits);
      Signature sig = openssl_sign(curve, d, random.nonzero_below(n), digest, digest_bits);

      Outcome good = predict_verify(curve, digest, digest_bits, sig.r, sig.s, q);
      valid += good.status == Status::kOk && openssl_verify(curve, digest, digest_bits, sig.r, sig.s, q) == 1;

      // One of e, r, s and Q altered at a time
      Bn bent_digest = digest;
      int flip = digest_bits - 1 - static_cast<int>(random.below(curve.order_bits()));
      if (BN_is_bit_set(digest.get(), flip)) {
        BN_clear_bit(bent_digest.get(), flip);
      } else {
        BN_set_bit(bent_digest.get(), flip);
      }
      Bn bent_r = bn_mod(bn_add(sig.r, Bn(1 + random.below(1000))), n);
      Bn bent_s = bn_mod(bn_add(sig.s, Bn(1 + random.below(1000))), n);
      Affine other_q = curve.mul_generator(random.nonzero_below(n));

      struct Case {
        Bn digest;
        Bn r;
        Bn s;
        Affine q;
      };
      std::vector<Case> bent = {{bent_digest, sig.r, sig.s, q},
                                {digest, bent_r, sig.s, q},
                                {digest, sig.r, bent_s, q},
                                {digest, sig.r, sig.s, other_q}};
      for (size_t c = 0; c < bent.size(); ++c) {
        Outcome outcome = predict_verify(curve, bent[c].digest, digest_bits, bent[c].r, bent[c].s, bent[c].q);
        int verdict = openssl_verify(curve, bent[c].digest, digest_bits, bent[c].r, bent[c].s, bent[c].q);
        bool ok = outcome.status == Status::kSigInvalid && verdict == 0;
        if (!ok) {
          checker.note(std::string(name) + ": tamper case " + std::to_string(c) + " gave " + status_name(outcome.status) +
                       ", OpenSSL " + std::to_string(verdict));
        }
        tampered += ok;
      }

      // Arbitrary triples decided the same way as OpenSSL
      for (int j = 0; j < 4; ++j) {
        Bn e = random.bits(digest_bits);
        Bn r = random.nonzero_below(n);
        Bn s = random.nonzero_below(n);
        Outcome outcome = predict_verify(curve, e, digest_bits, r, s, q);
        int verdict = openssl_verify(curve, e, digest_bits, r, s, q);
        agree += (outcome.status == Status::kOk) == (verdict == 1);
        ++cases;
      }
    }
    checker.check(valid == 12, std::string(name) + ": OpenSSL signatures predicted OK (" + std::to_string(valid) + "/12)");
    checker.check(tampered == 48,
                  std::string(name) + ": tampered e, r, s, Q predicted SIG_INVALID (" + std::to_string(tampered) + "/48)");
    checker.check(agree == cases, std::string(name) + ": random triples agree with OpenSSL");
  }
}

void test_sum_at_infinity(Checker& checker) {
  // Q = G, e = 1, r = n - 1, s = 1 makes u1 G + u2 Q = G + (n - 1) G
  for (const char* name : {"prime256v1", "sect233r1"}) {
    Curve curve = Curve::named(name);
    const Bn& n = curve.order();
    int digest_bits = digest_bits_for(curve);
    Bn digest = Bn(1);
    BN_lshift(digest.get(), digest.get(), digest_bits - curve.order_bits());
    Bn r = bn_sub(n, Bn(1));
    Bn s(1);
    const Affine& q = curve.generator();

    checker.check(truncate_digest(curve, digest, digest_bits).is_one(), std::string(name) + ": digest truncates to e = 1");
    checker.check(curve.joint(Bn(1), r, q).infinity, std::string(name) + ": construction reaches infinity");
    Outcome outcome = predict_verify(curve, digest, digest_bits, r, s, q);
    int verdict = openssl_verify(curve, digest, digest_bits, r, s, q);
    checker.check(outcome.status == Status::kSigInvalid, std::string(name) + ": sum at infinity predicted SIG_INVALID");
    checker.check(verdict != 1, std::string(name) + ": OpenSSL rejects the sum at infinity (verdict " +
                                    std::to_string(verdict) + ")");
  }

  // Any r = -e / d mod n does the same for a random key
  Random random(kSeed + 2);
  for (const char* name : {"prime256v1", "secp224r1", "sect233r1", "sect283r1"}) {
    Curve curve = Curve::named(name);
    const Bn& n = curve.order();
    int digest_bits = digest_bits_for(curve);
    for (int i = 0; i < 4; ++i) {
      Bn d = random.nonzero_below(n);
      Affine q = curve.mul_generator(d);
      Bn digest = random.bits(digest_bits);
      Bn e = bn_mod(truncate_digest(curve, digest, digest_bits), n);
      if (e.is_zero()) continue;
      Bn r = bn_mod(bn_sub(n, bn_mod_mul(e, bn_mod_inverse(d, n), n)), n);
      Bn s = random.nonzero_below(n);
      Outcome outcome = predict_verify(curve, digest, digest_bits, r, s, q);
      int verdict = openssl_verify(curve, digest, digest_bits, r, s, q);
      checker.check(outcome.status == Status::kSigInvalid && verdict != 1,
                    std::string(name) + ": r = -e/d sum at infinity invalid");
    }
  }
}

void test_verify_ranges(Checker& checker) {
  Random random(kSeed + 3);
  for (const char* name : {"prime256v1", "secp224r1", "sect233r1", "sect283r1", "secp384r1"}) {
    Curve curve = Curve::named(name);
    std::string tag = std::string(name) + ": ";
    const Bn& n = curve.order();
    Bn n_minus_1 = bn_sub(n, Bn(1));
    int digest_bits = digest_bits_for(curve);
    Bn d = random.nonzero_below(n);
    Affine q = curve.mul_generator(d);
    Bn digest = random.bits(digest_bits);
    Signature sig = openssl_sign(curve, d, random.nonzero_below(n), digest, digest_bits);

    // 0 and n are out of range, 1 and n - 1 are in range and fail only the compare
    for (int which = 0; which < 2; ++which) {
      for (const Bn& value : {Bn(0), n}) {
        Bn r = which == 0 ? value : sig.r;
        Bn s = which == 1 ? value : sig.s;
        Outcome outcome = predict_verify(curve, digest, digest_bits, r, s, q);
        checker.check(outcome.status == Status::kSigInvalid && openssl_verify(curve, digest, digest_bits, r, s, q) != 1,
                      tag + (which ? "s = " : "r = ") + value.hex() + " rejected");
      }
      for (const Bn& value : {Bn(1), n_minus_1}) {
        Bn r = which == 0 ? value : sig.r;
        Bn s = which == 1 ? value : sig.s;
        Outcome outcome = predict_verify(curve, digest, digest_bits, r, s, q);
        checker.check(outcome.status == Status::kSigInvalid && openssl_verify(curve, digest, digest_bits, r, s, q) == 0,
                      tag + (which ? "s = " : "r = ") + value.hex() + " with a wrong signature fails the compare");
      }
    }

    // Valid signatures whose s is 1 or n - 1: pick k, then solve for e
    for (const Bn& s : {Bn(1), n_minus_1}) {
      Bn k = random.nonzero_below(n);
      Bn r = bn_mod(curve.mul_generator(k).x, n);
      Bn e = bn_mod(bn_sub(bn_mod_mul(s, k, n), bn_mod_mul(r, d, n)), n);
      Bn chosen = e;
      BN_lshift(chosen.get(), e.get(), digest_bits - curve.order_bits());
      Outcome outcome = predict_verify(curve, chosen, digest_bits, r, s, q);
      int verdict = openssl_verify(curve, chosen, digest_bits, r, s, q);
      checker.check(outcome.status == Status::kOk && verdict == 1, tag + "valid signature with s = " + s.hex() + " accepted");
    }

    // Valid signatures whose r is 1 or n - 1: pick the sum point R with x = r, then solve for Q
    for (const Bn& r : {Bn(1), n_minus_1}) {
      // x(R) may be r + j n below the field bound, which also exercises the reduction before the compare
      Affine sum;
      Bn x = r;
      bool found = false;
      while (curve.coordinate_in_range(x) && !(found = point_with_x(curve, x, sum))) x = bn_add(x, n);
      if (!found) {
        checker.note(tag + "no point with x = r + j n for r = " + r.hex() + ", case left out");
        continue;
      }
      Bn s = random.nonzero_below(n);
      Bn e = random.nonzero_below(n);
      Bn w = bn_mod_inverse(s, n);
      Bn u1 = bn_mod_mul(e, w, n);
      Bn u2 = bn_mod_mul(r, w, n);
      Affine u1g = curve.mul_generator(u1);
      Affine diff = AffineReference(curve).add(sum, negate(curve, u1g));
      Affine chosen_q = curve.mul(bn_mod_inverse(u2, n), diff);
      Bn chosen = e;
      BN_lshift(chosen.get(), e.get(), digest_bits - curve.order_bits());
      Outcome outcome = predict_verify(curve, chosen, digest_bits, r, s, chosen_q);
      int verdict = openssl_verify(curve, chosen, digest_bits, r, s, chosen_q);
      checker.check(outcome.status == Status::kOk && verdict == 1, tag + "valid signature with r = " + r.hex() + " accepted");
    }

    // Q off the curve, coordinates of p or more, and infinity
    Affine off = q;
    BN_add_word(off.y.get(), 1);
    if (!curve.binary()) off.y = bn_mod(off.y, curve.field());
    checker.check(predict_verify(curve, digest, digest_bits, sig.r, sig.s, off).status == Status::kPointInvalid,
                  tag + "Q off the curve");

    Affine wide = q;
    if (curve.binary()) {
      BN_set_bit(wide.x.get(), curve.degree());
    } else {
      wide.x = bn_add(q.x, curve.field());
    }
    bool fits = wide.x.bits() <= curve.field_words() * 64;
    checker.check(!fits || predict_verify(curve, digest, digest_bits, sig.r, sig.s, wide).status == Status::kPointInvalid,
                  tag + "Q with x + p (same point mod p) refused");

    Affine at_p = q;
    at_p.y = curve.field();
    checker.check(predict_verify(curve, digest, digest_bits, sig.r, sig.s, at_p).status == Status::kPointInvalid,
                  tag + "Q with y = p (or degree m)");

    Affine zero;
    checker.check(predict_verify(curve, digest, digest_bits, sig.r, sig.s, zero).status == Status::kPointInvalid,
                  tag + "Q = (0, 0), the nearest operand to infinity");

    // Q faults come before r and s faults
    checker.check(predict_verify(curve, digest, digest_bits, Bn(0), sig.s, off).status == Status::kPointInvalid,
                  tag + "Q off the curve with r = 0 gives POINT_INVALID");
    Affine infinity;
    infinity.infinity = true;
    checker.check(predict_verify(curve, digest, digest_bits, sig.r, sig.s, infinity).status == Status::kPointInvalid,
                  tag + "Q at infinity");
  }
}

void test_point_mul(Checker& checker) {
  Random random(kSeed + 4);
  for (const char* name : {"prime256v1", "secp224r1", "sect233r1", "sect283r1", "sect233k1"}) {
    Curve curve = Curve::named(name);
    AffineReference reference(curve);
    std::string tag = std::string(name) + ": ";
    const Bn& n = curve.order();
    Affine p = curve.mul_generator(random.nonzero_below(n));

    std::vector<Bn> scalars = {Bn(1), Bn(2), bn_sub(n, Bn(1)), bn_sub(n, Bn(2)), Bn(0x2cc), random.bits(20),
                               random.nonzero_below(n), random.nonzero_below(n)};
    for (const Bn& k : scalars) {
      Outcome outcome = predict_point_mul(curve, k, p);
      Affine expected = reference.multiply(k, p);
      bool match = outcome.status == Status::kOk && outcome.result.size() == 2 && outcome.result[0] == expected.x &&
                   outcome.result[1] == expected.y;
      checker.check(match, tag + "kP for k = " + k.hex());
    }
    Outcome minus = predict_point_mul(curve, bn_sub(n, Bn(1)), p);
    checker.check(minus.status == Status::kOk && same_point({minus.result[0], minus.result[1]}, negate(curve, p)),
                  tag + "(n - 1) P = -P");

    checker.check(predict_point_mul(curve, n, p).status == Status::kScalarInvalid, tag + "k = n refused");
    checker.check(predict_point_mul(curve, Bn(0), p).status == Status::kScalarInvalid, tag + "k = 0 refused");
    checker.check(predict_point_mul(curve, bn_add(n, Bn(1)), p).status == Status::kScalarInvalid, tag + "k = n + 1 refused");

    Affine off = p;
    BN_add_word(off.x.get(), 1);
    if (!curve.binary()) off.x = bn_mod(off.x, curve.field());
    checker.check(predict_point_mul(curve, Bn(5), off).status == Status::kPointInvalid, tag + "off-curve P refused");

    // ECDH releases x only
    Bn d = random.nonzero_below(n);
    Affine peer = curve.mul_generator(random.nonzero_below(n));
    Outcome shared = predict_ecdh(curve, d, peer);
    Affine expected = reference.multiply(d, peer);
    checker.check(shared.status == Status::kOk && shared.result.size() == 1 && shared.result[0] == expected.x,
                  tag + "ECDH x(dQ)");
  }

  // Order-2 point (0, sqrt(b)) on B-233 has x = 0 and is refused for ECDH
  Curve b233 = Curve::named("sect233r1");
  Affine order_two;
  checker.check(point_with_x(b233, Bn(0), order_two), "B-233: point with x = 0 exists");
  checker.check(predict_ecdh(b233, Bn(3), order_two).status == Status::kPointInvalid, "B-233: ECDH with x = 0 refused");

  // Points outside the subgroup follow OpenSSL's kQ, not a reduced scalar
  Curve k233 = Curve::named("sect233k1");
  Affine torsion;
  if (point_with_x(k233, Bn(1), torsion)) {
    AffineReference reference(k233);
    Affine mixed = reference.add(k233.mul_generator(Bn(12345)), torsion);
    Bn k = random.nonzero_below(k233.order());
    Outcome outcome = predict_point_mul(k233, k, mixed);
    Affine expected = reference.multiply(k, mixed);
    checker.check(outcome.status == Status::kOk && outcome.result[0] == expected.x && outcome.result[1] == expected.y,
                  "K-233: kP on a point with a small-order part");
  } else {
    checker.note("K-233: no point with x = 1, small-order case left out");
  }
}

// Ladder lengths of the interface specification's table, and the order-two points of the binary ROM curves
void test_blinding(Checker& checker) {
  const std::pair<const char*, int> table[] = {
      {"prime256v1", 448}, {"secp224r1", 416}, {"sect233r1", 426}, {"sect283r1", 539}};
  for (const auto& row : table) {
    Curve curve = Curve::named(row.first);
    checker.check(ladder_slots(curve) == row.second,
                  std::string(row.first) + ": " + std::to_string(ladder_slots(curve)) + " ladder slots");
  }

  Random random(kSeed + 5);
  for (const char* name : {"sect233r1", "sect283r1"}) {
    Curve curve = Curve::named(name);
    AffineReference reference(curve);
    std::string tag = std::string(name) + ": ";
    Affine two;
    checker.check(curve.order_two_point(two), tag + "order-two point found");
    checker.check(two.x.is_zero() && curve.on_curve(two) && reference.add(two, two).infinity, tag + "2 T = O");
    Affine base = curve.mul_generator(random.nonzero_below(curve.order()));
    Affine mixed = curve.add(base, two);
    checker.check(same_point(mixed, reference.add(base, two)), tag + "sum through OpenSSL");
    for (int i = 0; i < 4; ++i) {
      Bn k = random.nonzero_below(curve.order());
      Outcome outcome = predict_point_mul(curve, k, mixed);
      Affine expected = reference.multiply(k, mixed);
      checker.check(outcome.status == Status::kOk && outcome.result[0] == expected.x && outcome.result[1] == expected.y,
                    tag + "kP on G-multiple plus T, k " + (BN_is_odd(k.get()) ? "odd" : "even"));
    }
    checker.check(predict_point_mul(curve, Bn(1), two).status == Status::kPointInvalid, tag + "T itself refused");
  }
  Curve p224 = Curve::named("secp224r1");
  Affine none;
  checker.check(!p224.order_two_point(none), "P-224: no order-two point on a prime curve");

  Curve p256 = Curve::named("prime256v1");
  Bn x = random.nonzero_below(p256.order());
  Bn form = montgomery_form(x, p256.order(), 4);
  Bn r_inverse = bn_mod_inverse(montgomery_form(Bn(1), p256.order(), 4), p256.order());
  checker.check(bn_mod_mul(form, r_inverse, p256.order()) == x, "P-256: Montgomery form times R^-1 mod n gives x");
}


// Words of a signing job's rng port: the listed ones first, then seeded random words
WordSource listed_words(std::vector<uint64_t> listed, uint64_t seed) {
  auto tail = std::make_shared<std::vector<uint64_t>>();
  auto random = std::make_shared<Random>(seed);
  return [listed, tail, random](size_t index) {
    if (index < listed.size()) return listed[index];
    while (tail->size() <= index - listed.size()) tail->push_back(random->word());
    return (*tail)[index - listed.size()];
  };
}

// Digest of whole bytes whose leftmost bitlen(n) bits are e
Bn digest_for(const Curve& curve, const Bn& e, int bits) {
  Bn digest;
  BN_lshift(digest.get(), e.get(), bits - curve.order_bits());
  return digest;
}

// The signing draws of the randomization rules: k from the first wn words after the seed, a
// candidate of 0 or n drawn again, one attempt of 3 wn + rw + 2 (wn + 1 + rw) + ceil(W / 12) + wp
// words with W = 64 (wn + 1 + rw),
// and a digest of -r d mod n that makes s zero and the job draw again
void test_sign_draws(Checker& checker) {
  Random random(kSeed + 6);
  const std::pair<const char*, int> words_per_attempt[] = {
      {"prime256v1", 78}, {"secp224r1", 78}, {"sect233r1", 78}, {"sect283r1", 98}};
  for (const auto& row : words_per_attempt) {
    Curve curve = Curve::named(row.first);
    std::string tag = std::string(row.first) + ": ";
    const Bn& n = curve.order();
    int wn = curve.order_words();
    int bits = digest_bits_for(curve);
    Bn d = random.nonzero_below(n);
    Affine q = curve.mul_generator(d);

    // First attempt accepted: k is words 1 to wn with the bits from bitlen(n) up cleared
    Words k_words(wn);
    std::vector<uint64_t> listed = {0x5eed};
    Bn k;
    do {
      for (auto& w : k_words) w = random.word();
      k = Bn::from_words(k_words);
      BN_mask_bits(k.get(), curve.order_bits());
    } while (k.is_zero() || k >= n);
    listed.insert(listed.end(), k_words.begin(), k_words.end());
    Bn beta = random.nonzero_below(n);
    Words beta_words = beta.words(wn);
    listed.insert(listed.end(), beta_words.begin(), beta_words.end());
    for (int i = 0; i < row.second - 2 * wn; ++i) listed.push_back(random.word() | 1);

    Bn digest = random.bits(bits);
    SignDraws plain = predict_sign_draws(curve, d, digest, bits, listed_words(listed, random.word()));
    checker.check(plain.finished && plain.attempts.size() == 1, tag + "one attempt");
    checker.check(plain.attempts[0].k == k && plain.attempts[0].beta == beta, tag + "k and beta from words 1 to 2 wn");
    checker.check(plain.words == size_t(1 + row.second), tag + std::to_string(plain.words) + " words with the seed");
    checker.check(plain.r == bn_mod(curve.mul_generator(k).x, n), tag + "r = x(k G) mod n");
    checker.check(openssl_verify(curve, digest, bits, plain.r, plain.s, q) == 1, tag + "signature accepted by OpenSSL");

    // Candidates 0 and n are drawn again
    std::vector<uint64_t> rejecting = {0x5eed};
    for (int i = 0; i < wn; ++i) rejecting.push_back(0);
    Words n_words = n.words(wn);
    rejecting.insert(rejecting.end(), n_words.begin(), n_words.end());
    rejecting.insert(rejecting.end(), listed.begin() + 1, listed.end());
    SignDraws retried = predict_sign_draws(curve, d, digest, bits, listed_words(rejecting, random.word()));
    checker.check(retried.attempts[0].rejected == 2 && retried.attempts[0].k == k, tag + "k after candidates 0 and n");
    checker.check(retried.words == plain.words + 2 * wn, tag + "two rejected candidates take 2 wn words");

    // e = -r d mod n gives s = 0 in the first attempt, so a second one follows at once
    Bn e = bn_mod(bn_sub(n, bn_mod_mul(plain.r, d, n)), n);
    Bn zeroing = digest_for(curve, e, bits);
    SignDraws redrawn = predict_sign_draws(curve, d, zeroing, bits, listed_words(listed, random.word()));
    checker.check(redrawn.attempts.size() == 2 && redrawn.attempts[0].s.is_zero() && redrawn.finished,
                  tag + "s = 0 in the first attempt, a second attempt finishes");
    checker.check(redrawn.attempts[1].first_word == size_t(1 + row.second), tag + "second attempt starts after the first");
    checker.check(openssl_verify(curve, zeroing, bits, redrawn.r, redrawn.s, q) == 1,
                  tag + "redrawn signature accepted by OpenSSL");
    checker.check(redrawn.attempts[1].k != k, tag + "the second attempt has its own k");
  }

  // A binary lambda is any nonzero element of degree below m
  Curve b233 = Curve::named("sect233r1");
  std::vector<uint64_t> ones(1 + 78, ~uint64_t(0));
  for (int i = 1; i <= 8; ++i) ones[i] = 1;
  SignDraws all_ones = predict_sign_draws(b233, Bn(1), Bn(1), 240, listed_words(ones, 1));
  Bn top;
  BN_set_bit(top.get(), 233);
  checker.check(all_ones.attempts[0].lambda == bn_sub(top, Bn(1)) && all_ones.attempts[0].rejected == 0,
                "sect233r1: lambda of all ones below x^233 accepted");
}

}  // namespace

void test_jobs(Checker& checker);
void test_edwards(Checker& checker);

int main() {
  Checker checker;
  try {
    test_curves(checker);
    test_verify_openssl(checker);
    test_sum_at_infinity(checker);
    test_verify_ranges(checker);
    test_point_mul(checker);
    test_blinding(checker);
    test_sign_draws(checker);
    test_jobs(checker);
    test_edwards(checker);
  } catch (const TestAbort& stop) {
    std::printf("FAIL test stopped: %s\n%d passed, %d failed\n", stop.reason.c_str(), stop.passed, stop.failed);
    return 1;
  }
  return checker.finish();
}
