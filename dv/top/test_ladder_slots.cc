// Ladder length seen as field products on the multiplier port during one point multiplication per curve
#include <cmath>
#include <cstdio>
#include <string>

#include "bench.h"
#include "operand_watch.h"

namespace ipk {

int test_ladder_slots(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  auto& h = bench.h;
  Checker& checker = h.checker;
  Engine<Top>& engine = bench.engine;

  OperandWatch watch;
  std::string why;
  checker.check(watch.attach(h.context(), why), "operand watch attached " + why);
  checker.check(watch.ports() == 4, "four multiplier request ports found (" + std::to_string(watch.ports()) + ")");
  h.after_edge.push_back([&](const Top&, uint64_t) { watch.sample(); });
  h.reset();
  bench.standard_setup(1, 1);

  // One job at a time, so every field product on the four ports belongs to it
  std::map<uint8_t, size_t> products;
  for (uint8_t id : {uint8_t(kCurveP256), uint8_t(kCurveP224), uint8_t(kCurveB233), uint8_t(kCurveB283)}) {
    const Curve& curve = bench.curve(id);
    Affine p = curve.mul_generator(bench.random.nonzero_below(curve.order()));
    size_t before = watch.products().size();
    int job = engine.submit(0, bench.point_mul(0, id, p, bench.random.nonzero_below(curve.order())));
    engine.doorbell(0);
    engine.wait_all(1500000, 256);
    checker.check(engine.jobs[job].record.status == IPK_STATUS_OK, curve.name() + ": point multiplication ends OK");
    size_t field = 0;
    for (size_t i = before; i < watch.products().size(); ++i) field += !watch.products()[i].order;
    products[id] = field;
    std::printf("     %s: %zu field products, %d ladder slots in the model, %.1f products a slot\n", curve.name().c_str(),
                field, ladder_slots(curve), double(field) / ladder_slots(curve));
  }

  // A binary slot has six products (the squarings run on the ALU), so the ladder alone needs 6 L
  for (uint8_t id : {uint8_t(kCurveB233), uint8_t(kCurveB283)}) {
    const Curve& curve = bench.curve(id);
    size_t least = 6 * static_cast<size_t>(ladder_slots(curve));
    checker.check(products[id] >= least, curve.name() + ": " + std::to_string(products[id]) +
                                              " field products, at least 6 a slot needs " + std::to_string(least));
  }

  // P-256 and P-224 share the word count and the a = -3 formulas, so their product counts stand
  // in the ratio of their ladder lengths, 448 / 416. Unblinded ladders of 256 and 224 slots
  // would give 8 / 7 instead.
  const Curve& p256 = bench.curve(kCurveP256);
  const Curve& p224 = bench.curve(kCurveP224);
  double expected = double(ladder_slots(p256)) / ladder_slots(p224);
  double observed = products[kCurveP224] ? double(products[kCurveP256]) / products[kCurveP224] : 0.0;
  char text[128];
  std::snprintf(text, sizeof(text), "P-256 to P-224 field products %.4f against the ladder ratio %.4f", observed, expected);
  checker.check(std::fabs(observed - expected) < 0.02, text);
  return bench.finish();
}

}  // namespace ipk
