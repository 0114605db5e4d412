// Back-to-back secret jobs whose curve changes from one job to the next on the same core
#include "bench.h"

namespace ipk {

int test_curve_change(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  auto& h = bench.h;
  Engine<Top>& engine = bench.engine;
  h.reset();
  bench.standard_setup(1, 1);

  // Inside each phase the curves repeat with period 3, so whether the scheduler reuses the
  // lowest free core, goes round the four cores or round the eight staging banks, the next job
  // a core runs is on another curve. Each phase mixes prime and binary fields.
  const uint8_t cycles[2][3] = {{kCurveP256, kCurveB233, kCurveP224}, {kCurveB283, kCurveP256, kCurveB233}};
  int phase = 0;
  auto job_for = [&](int index) {
    uint8_t id = cycles[phase][index % 3];
    const Curve& curve = bench.curve(id);
    Bn k = bench.random.nonzero_below(curve.order());
    Affine p = curve.mul_generator(bench.random.nonzero_below(curve.order()));
    switch (index % 4) {
      case 0: return bench.point_mul(0, id, p, k);
      case 1: return bench.ecdh(0, id, p, k);
      case 2: return bench.sign(0, id, bench.random.bits(bench.digest_bits(id)), bench.digest_bits(id), k);
      default: return bench.point_mul(0, id, curve.generator(), k);
    }
  };

  // One job at a time, so each core's next job follows straight on
  int index = 0;
  for (; index < 6; ++index) {
    engine.submit(0, job_for(index));
    engine.doorbell(0);
    engine.wait_all(1000000, 256);
  }

  // Then a burst that fills both staging banks of every core
  phase = 1;
  for (int burst = 0; burst < 8; ++burst, ++index) engine.submit(0, job_for(index));
  engine.doorbell(0);
  uint32_t busy = 0;
  bench.wait_all_busy(4000000, busy);
  h.checker.check(busy == 0xf, "all four cores seen busy in the burst");
  return bench.finish();
}

}  // namespace ipk
