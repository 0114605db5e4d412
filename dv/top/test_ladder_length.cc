// Point multiplications with short and full-length scalars take the same time on every ROM curve
#include "bench.h"

namespace ipk {

int test_ladder_length(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  auto& h = bench.h;
  Checker& checker = h.checker;
  const uint8_t curves[] = {kCurveP256, kCurveP224, kCurveB233, kCurveB283};

  for (uint8_t id : curves) {
    const Curve& curve = bench.curve(id);
    const Bn& n = curve.order();
    Bn top(0);
    BN_set_bit(top.get(), n.bits() - 1);
    Affine other = curve.mul_generator(bench.random.nonzero_below(n));
    struct Case {
      Bn k;
      Affine p;
    };

    // k = 1 is all leading zeros, 2^(L-1) has the top bit alone, n - 1 is full length on another point
    std::vector<Case> cases = {{Bn(1), curve.generator()}, {top, curve.generator()}, {bn_sub(n, Bn(1)), other}};
    std::printf("     %s: the model's ladder runs %d slots (blinding t of %d words)\n", curve.name().c_str(),
                ladder_slots(curve), blinding_words(curve));

    // Every run starts from reset with the same bus timing and entropy words
    std::vector<uint64_t> spans;
    for (const Case& c : cases) {
      h.reseed(options.seed);
      h.reset();
      bench.engine.forget_all();
      bench.next_tag = 0x100;
      bench.standard_setup(1, 1);
      int job = bench.engine.submit(0, bench.point_mul(0, id, c.p, c.k));
      bench.engine.doorbell(0);
      bench.engine.wait_all(1500000, 256);
      uint64_t first = 0;
      uint64_t last = 0;
      bool timed = bench.engine.job_span(bench.engine.jobs[job], first, last);
      checker.check(timed, curve.name() + ": job span found on the bus");
      checker.check(bench.engine.jobs[job].record.status == IPK_STATUS_OK, curve.name() + ": k = " + c.k.hex() + " ends OK");
      spans.push_back(timed ? last - first : 0);
      std::printf("     %s k = %s: %llu cycles from descriptor read to completion\n", curve.name().c_str(),
                  c.k.hex().c_str(), static_cast<unsigned long long>(spans.back()));
    }
    for (size_t i = 1; i < spans.size(); ++i) {
      checker.check(spans[i] == spans[0], curve.name() + ": scalar " + cases[i].k.hex() + " takes " +
                                              std::to_string(spans[i]) + " cycles against " + std::to_string(spans[0]) +
                                              " for k = 1");
    }
  }
  return bench.finish();
}

}  // namespace ipk
