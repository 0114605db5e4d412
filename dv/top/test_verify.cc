// ECDSA verification through the whole engine: OpenSSL signatures, tampering, ranges, bad keys, sums at infinity
#include "bench.h"

namespace ipk {

namespace {

// Jobs alternate between ring 0 (context 0) and ring 1 (context 1), so both contexts keep cores busy
class Alternator {
 public:
  explicit Alternator(TopBench& bench) : bench_(bench) {}
  int context() const { return ring_; }
  int submit(const Descriptor& d) {
    int job = bench_.engine.submit(ring_, d);
    ring_ ^= 1;
    return job;
  }

 private:
  TopBench& bench_;
  int ring_ = 0;
};

int run(TopBench& bench, uint64_t limit, bool all_cores) {
  bench.engine.doorbell(0);
  bench.engine.doorbell(1);
  uint32_t busy = 0;
  bench.wait_all_busy(limit, busy);
  if (all_cores) bench.h.checker.check(busy == 0xf, "all four cores seen busy");
  return bench.finish();
}

Bn flip_bit(const Bn& value, int bit) {
  Bn result = value;
  BN_is_bit_set(result.get(), bit) ? BN_clear_bit(result.get(), bit) : BN_set_bit(result.get(), bit);
  return result;
}

}  // namespace

int test_verify(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  bench.h.reset();
  bench.standard_setup(2, 2);
  Alternator jobs(bench);
  int valid_per_length = options.jobs ? options.jobs : 2;

  for (uint8_t id : {uint8_t(kCurveP256), uint8_t(kCurveP224)}) {
    const Curve& curve = bench.curve(id);
    const Bn& n = curve.order();

    // Digests shorter than, as long as, and longer than n
    for (int bits : {160, bench.digest_bits(id), 384}) {
      for (int i = 0; i < valid_per_length; ++i) {
        auto c = bench.signed_case(id, bits);
        jobs.submit(bench.verify(jobs.context(), id, c.digest, c.bits, c.signature.r, c.signature.s, c.q));
      }
    }

    // e, r, s and Q altered one at a time
    auto c = bench.signed_case(id);
    jobs.submit(bench.verify(jobs.context(), id, flip_bit(c.digest, c.bits - 5), c.bits, c.signature.r, c.signature.s, c.q));
    jobs.submit(bench.verify(jobs.context(), id, c.digest, c.bits, bn_mod(bn_add(c.signature.r, Bn(1)), n), c.signature.s, c.q));
    jobs.submit(bench.verify(jobs.context(), id, c.digest, c.bits, c.signature.r, flip_bit(c.signature.s, 3), c.q));
    jobs.submit(bench.verify(jobs.context(), id, c.digest, c.bits, c.signature.r, c.signature.s, curve.mul_generator(Bn(7))));
  }

  for (const JobEntry& job : bench.engine.jobs) {
    bool valid = job.prediction.status == Status::kOk || job.prediction.status == Status::kSigInvalid;
    bench.h.checker.check(valid, "model decides every verification OK or SIG_INVALID");
  }
  return run(bench, 4000000, true);
}

int test_verify_ranges(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  bench.h.reset();
  bench.standard_setup(2, 2);
  Alternator jobs(bench);

  for (uint8_t id : {uint8_t(kCurveP256), uint8_t(kCurveP224), uint8_t(kCurveB233), uint8_t(kCurveB283)}) {
    const Curve& curve = bench.curve(id);
    const Bn& n = curve.order();
    auto c = bench.signed_case(id);
    auto submit = [&](const Bn& r, const Bn& s, const Affine& q) {
      jobs.submit(bench.verify(jobs.context(), id, c.digest, c.bits, r, s, q));
    };

    // r or s at 0, 1, n - 1 and n
    for (const Bn& value : {Bn(0), Bn(1), bn_sub(n, Bn(1)), n}) {
      submit(value, c.signature.s, c.q);
      submit(c.signature.r, value, c.q);
    }

    // Q off the curve, a coordinate of p (or of degree m) and more, the all-zero point
    Affine off = c.q;
    BN_add_word(off.y.get(), 1);
    if (!curve.binary()) off.y = bn_mod(off.y, curve.field());
    submit(c.signature.r, c.signature.s, off);
    Affine at_p = c.q;
    at_p.x = curve.field();
    submit(c.signature.r, c.signature.s, at_p);
    Affine wrapped = c.q;
    if (curve.binary()) {
      BN_set_bit(wrapped.y.get(), curve.degree());
    } else {
      wrapped.y = bn_add(c.q.y, curve.field());
    }
    if (wrapped.y.bits() <= 64 * bench.words_p(id)) submit(c.signature.r, c.signature.s, wrapped);
    submit(c.signature.r, c.signature.s, Affine());

    // The binary point with x = 0, of order two
    if (curve.binary()) {
      PointPtr point(EC_POINT_new(curve.group()));
      BnCtx ctx;
      bool found = EC_POINT_set_compressed_coordinates(curve.group(), point.get(), Bn(0).get(), 0, ctx.get());
      if (bench.h.checker.check(found, std::string(curve.name()) + ": point with x = 0 found")) {
        submit(c.signature.r, c.signature.s, curve.to_affine(point.get()));
      }
    }
  }
  return run(bench, 4000000, false);
}

int test_sum_infinity(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  bench.h.reset();
  bench.standard_setup(2, 2);
  Alternator jobs(bench);

  // Q = G, e = 1, r = n - 1, s = 1 gives u1 G + u2 Q = n G
  for (uint8_t id : {uint8_t(kCurveP256), uint8_t(kCurveB233)}) {
    const Curve& curve = bench.curve(id);
    int bits = bench.digest_bits(id);
    Bn digest(1);
    BN_lshift(digest.get(), digest.get(), bits - curve.order_bits());
    Bn r = bn_sub(curve.order(), Bn(1));
    int verdict = openssl_verify(curve, digest, bits, r, Bn(1), curve.generator());
    bench.h.checker.check(verdict != 1, std::string(curve.name()) + ": OpenSSL rejects the sum at infinity");
    int job = jobs.submit(bench.verify(jobs.context(), id, digest, bits, r, Bn(1), curve.generator()));
    bench.h.checker.check(bench.engine.jobs[job].prediction.status == Status::kSigInvalid,
                          std::string(curve.name()) + ": model predicts SIG_INVALID");

    // Any r = -e / d mod n with a random key does the same
    Bn d = bench.random.nonzero_below(curve.order());
    Bn e = bench.random.nonzero_below(curve.order());
    Bn forged = bn_mod(bn_sub(curve.order(), bn_mod_mul(e, bn_mod_inverse(d, curve.order()), curve.order())), curve.order());
    Bn placed = e;
    BN_lshift(placed.get(), e.get(), bits - curve.order_bits());
    Bn s = bench.random.nonzero_below(curve.order());
    verdict = openssl_verify(curve, placed, bits, forged, s, curve.mul_generator(d));
    bench.h.checker.check(verdict != 1, std::string(curve.name()) + ": OpenSSL rejects r = -e/d");
    jobs.submit(bench.verify(jobs.context(), id, placed, bits, forged, s, curve.mul_generator(d)));
  }
  return run(bench, 1000000, false);
}

}  // namespace ipk
