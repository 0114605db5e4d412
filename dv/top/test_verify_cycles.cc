// P-256 verification time per job with two contexts keeping all four cores busy
#include <algorithm>

#include "bench.h"

namespace ipk {

int test_verify_cycles(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  auto& h = bench.h;
  Checker& checker = h.checker;
  Engine<Top>& engine = bench.engine;
  constexpr uint64_t kTargetCycles = 80000;
  h.reset();
  bench.standard_setup(2, 2);

  int per_ring = options.jobs ? options.jobs : 8;
  for (int i = 0; i < per_ring; ++i) {
    for (int ring = 0; ring < 2; ++ring) {
      auto c = bench.signed_case(kCurveP256);
      engine.submit(ring, bench.verify(ring, kCurveP256, c.digest, c.bits, c.signature.r, c.signature.s, c.q));
    }
  }
  engine.doorbell(0);
  engine.doorbell(1);
  uint32_t busy = 0;
  bench.wait_all_busy(6000000, busy, 2048);
  checker.check(busy == 0xf, "all four cores seen busy");

  // Per job, from its descriptor read to its record's write response. The span includes the
  // wait behind the core's previous job, so it is printed as a measurement only; the target is
  // the sustained interval per job and core below.
  uint64_t first = UINT64_MAX;
  uint64_t last = 0;
  uint64_t longest = 0;
  uint64_t sum = 0;
  int measured = 0;
  for (const JobEntry& job : engine.jobs) {
    uint64_t read = 0;
    uint64_t response = 0;
    if (!checker.check(job.done && engine.job_span(job, read, response), "job span found on the bus")) continue;
    uint64_t span = response - read;
    std::printf("     ring %d index %u: %llu cycles\n", job.ring, job.index, static_cast<unsigned long long>(span));
    first = std::min(first, read);
    last = std::max(last, response);
    longest = std::max(longest, span);
    sum += span;
    ++measured;
  }
  if (measured) {
    // Four cores in parallel, so the cycles per job and core are elapsed time times four over jobs
    uint64_t per_core = (last - first) * 4 / measured;
    std::printf("     test-top-perf: %d jobs, longest %llu, mean %llu, %llu cycles per job and core\n", measured,
                static_cast<unsigned long long>(longest), static_cast<unsigned long long>(sum / measured),
                static_cast<unsigned long long>(per_core));
    checker.check(per_core <= kTargetCycles, "throughput of four cores meets 80,000 cycles per job and core");
  }
  return bench.finish();
}

}  // namespace ipk
