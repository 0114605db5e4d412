// Control-trace hash of a secret job repeated with 64 random scalars and the same entropy words
#include <cstdio>
#include <cstring>
#include <set>

#include "activity_trace.h"
#include "bench.h"
#include "control_hash.h"

namespace ipk {

int test_trace_hash(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  auto& h = bench.h;
  Checker& checker = h.checker;
  int scalars = options.jobs ? options.jobs : 64;

  // Internal variables join the hash only when named on the command line (+control=REGEX)
  std::string control_pattern;
  for (int i = 1; i < argc; ++i) {
    if (!std::strncmp(argv[i], "+control=", 9)) control_pattern = argv[i] + 9;
  }
  ActivityTrace trace;
  bool attached = trace.attach(h.context());
  checker.check(attached, "activity trace finds variables in the model");
  std::printf("     activity trace: %zu variables%s\n", trace.variables().size(),
              trace.fell_back() ? " (no _q names, every non-port variable taken)" : " named *_q");
  ControlHash<Top> hash;
  if (!control_pattern.empty()) hash.internal = trace.select(control_pattern);
  std::printf("     control hash: ports and %zu internal variables\n", hash.internal.size());
  h.after_edge.push_back([&](const Top& top, uint64_t cycle) {
    hash.sample(top);
    if (attached) trace.sample(cycle);
  });

  const Curve& curve = bench.curve(kCurveB233);
  Affine point = curve.mul_generator(Bn(0x2cc));
  std::set<uint64_t> hashes;
  uint64_t first_cycles = 0;
  bool equal_length = true;
  for (int run = 0; run < scalars; ++run) {
    // Every run starts from reset with the same bus timing and entropy words
    h.reseed(options.seed);
    h.reset();
    bench.engine.forget_all();
    bench.next_tag = 0x100;
    bench.standard_setup(1, 1);
    Bn k = run == 0 ? Bn(1) : run == 1 ? bn_sub(curve.order(), Bn(1)) : bench.random.nonzero_below(curve.order());
    bench.engine.submit(0, bench.point_mul(0, kCurveB233, point, k));
    trace.clear();
    hash.start();
    bench.engine.doorbell(0);
    bench.engine.wait_all(400000, 1024);
    hash.stop();
    std::printf("     run %d: hash %016llx over %llu cycles\n", run, static_cast<unsigned long long>(hash.value()),
                static_cast<unsigned long long>(hash.cycles()));
    hashes.insert(hash.value());
    if (run == 0) first_cycles = hash.cycles();
    equal_length &= hash.cycles() == first_cycles;
  }
  checker.check(equal_length, "every run takes the same number of cycles (" + std::to_string(first_cycles) + ")");
  checker.check(hashes.size() == 1, "control-trace hash equal over " + std::to_string(scalars) + " scalars (" +
                                        std::to_string(hashes.size()) + " distinct)");
  return bench.finish();
}

}  // namespace ipk
