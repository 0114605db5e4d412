// Ring abort under traffic, and an abort of a ring with nothing fetched
#include "bench.h"

namespace ipk {

int test_abort(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  auto& h = bench.h;
  Checker& checker = h.checker;
  h.reset();
  bench.standard_setup(2, 3);

  int per_ring = options.jobs ? options.jobs : 8;
  for (int ring = 0; ring < 2; ++ring) {
    for (int i = 0; i < per_ring; ++i) {
      auto c = bench.signed_case(kCurveP256);
      bench.engine.submit(ring, bench.verify(ring, kCurveP256, c.digest, c.bits, c.signature.r, c.signature.s, c.q));
    }
  }
  bench.engine.doorbell(0);
  bench.engine.doorbell(1);
  h.wait_until([&] { return (h.read(IPK_STATUS) & IPK_STATUS_CORE_BUSY_MASK) == 0xf00; }, 200000, "all cores start");
  h.idle(5000 + bench.random.below(25000));

  // Every open job of ring 0 may now end ABORTED instead
  for (JobEntry& job : bench.engine.jobs) {
    if (job.ring == 0 && !job.done) job.prediction.also.insert(Status::kAborted);
  }
  // ENABLE is written 0 with ABORT, because ENABLE 1 in the same write would contradict the abort
  h.write(IPK_RING(0) + IPK_RING_CTRL, IPK_RING_CTRL_ABORT);
  h.wait_until([&] { return (h.read(IPK_RING(0) + IPK_RING_STATE) & (IPK_RING_STATE_ABORTING | IPK_RING_STATE_BUSY)) == 0; },
               400000, "abort ends");
  checker.check((h.read(IPK_RING(0) + IPK_RING_CTRL) & IPK_RING_CTRL_ENABLE) == 0, "ENABLE 0 after the abort");
  checker.check((h.read(IPK_RING(0) + IPK_RING_STATE) & IPK_RING_STATE_ACTIVE) == 0, "ring 0 inactive after abort");

  // Records exactly for the descriptors before RING_HEAD
  uint32_t head = h.read(IPK_RING(0) + IPK_RING_HEAD);
  bench.engine.collect(0);
  int aborted = 0;
  for (JobEntry& job : bench.engine.jobs) {
    if (job.ring != 0) continue;
    bool fetched = job.index < head;
    checker.check(job.done == fetched, "ring 0 index " + std::to_string(job.index) + (fetched ? " has" : " has no") +
                                           " record after the abort (RING_HEAD " + std::to_string(head) + ")");
    if (job.done && job.record.status == IPK_STATUS_ABORTED) ++aborted;
    if (!fetched) job.prediction.also.erase(Status::kAborted);
  }
  checker.check(aborted > 0, "at least one running job ended ABORTED (" + std::to_string(aborted) + ")");
  h.idle(2000);
  checker.check(h.read(IPK_RING(0) + IPK_RING_HEAD) == head, "no fetch after the abort");

  // An abort with nothing fetched only clears ENABLE
  h.write(IPK_RING(2) + IPK_RING_CTRL, IPK_RING_CTRL_ENABLE);
  h.write(IPK_RING(2) + IPK_RING_CTRL, IPK_RING_CTRL_ABORT);
  h.idle(20);
  uint32_t state = h.read(IPK_RING(2) + IPK_RING_STATE);
  checker.check((h.read(IPK_RING(2) + IPK_RING_CTRL) & IPK_RING_CTRL_ENABLE) == 0 && state == 0,
                "abort of an idle ring leaves it disabled with no abort running");

  // Ring 0 continues from RING_HEAD, ring 1 was never disturbed
  bench.engine.enable_ring(0);
  bench.engine.wait_all(3000000);
  for (const JobEntry& job : bench.engine.jobs) {
    if (job.ring == 1) checker.check(job.record.status == IPK_STATUS_OK, "ring 1 job unaffected by the abort of ring 0");
  }
  return bench.finish();
}

}  // namespace ipk
