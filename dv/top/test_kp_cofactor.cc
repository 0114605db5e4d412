// kP and ECDH on binary points with an order-two component, and the x = 0 point, against OpenSSL
#include <algorithm>

#include "bench.h"

namespace ipk {

int test_kp_cofactor(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  auto& h = bench.h;
  Checker& checker = h.checker;
  Engine<Top>& engine = bench.engine;
  h.reset();
  bench.standard_setup(2, 2);
  int points = options.jobs ? options.jobs : 6;

  for (uint8_t id : {uint8_t(kCurveB233), uint8_t(kCurveB283)}) {
    const Curve& curve = bench.curve(id);
    const Bn& n = curve.order();
    Affine two;
    checker.check(curve.order_two_point(two), curve.name() + ": order-two point T = (0, sqrt(b))");
    int differs = 0;
    for (int i = 0; i < points; ++i) {
      // Each point draws its own seed, so a failing case can be run again alone
      uint64_t seed = bench.random.word();
      Random draw(seed);
      Affine q1 = curve.mul_generator(draw.nonzero_below(n));
      Affine p = curve.add(q1, two);
      checker.check(curve.on_curve(p) && !curve.mul(n, p).infinity, curve.name() + ": Q1 + T lies outside the subgroup");
      Bn k = i == 0 ? bn_sub(n, Bn(1)) : i == 1 ? Bn(2) : draw.nonzero_below(n);
      Bn d = draw.nonzero_below(n);
      std::printf("     %s point %d from seed 0x%016llx, k %s, d %s\n", curve.name().c_str(), i,
                  static_cast<unsigned long long>(seed), BN_is_odd(k.get()) ? "odd" : "even",
                  BN_is_odd(d.get()) ? "odd" : "even");
      int ring = i % 2;
      int kp = engine.submit(ring, bench.point_mul(ring, id, p, k));
      int shared = engine.submit(ring ^ 1, bench.ecdh(ring ^ 1, id, p, d));
      checker.check(engine.jobs[kp].prediction.check == ResultCheck::kExact &&
                        engine.jobs[shared].prediction.check == ResultCheck::kExact,
                    curve.name() + ": OpenSSL predicts both results");

      // An odd scalar keeps T, so a ladder blinded with r n alone would differ here
      const std::vector<uint64_t>& predicted = engine.jobs[kp].prediction.result;
      Words q1_x = curve.mul(k, q1).x.words(bench.words_p(id));
      differs += predicted.size() >= q1_x.size() && !std::equal(q1_x.begin(), q1_x.end(), predicted.begin());
    }
    checker.check(differs > 0, curve.name() + ": some kP differs from k (Q1) (" + std::to_string(differs) + ")");

    // x = 0 is refused for both operations
    engine.submit(0, bench.point_mul(0, id, two, bench.random.nonzero_below(n)));
    engine.submit(1, bench.ecdh(1, id, two, bench.random.nonzero_below(n)));
    checker.check(engine.jobs[engine.jobs.size() - 1].prediction.status == Status::kPointInvalid &&
                      engine.jobs[engine.jobs.size() - 2].prediction.status == Status::kPointInvalid,
                  curve.name() + ": model refuses x = 0");
  }
  for (int ring = 0; ring < 2; ++ring) engine.doorbell(ring);
  engine.wait_all(6000000, 512);
  return bench.finish();
}

}  // namespace ipk
