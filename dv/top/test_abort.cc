// Ring abort under traffic, of a job running alone, of secret jobs, and of a ring with nothing fetched
#include "bench.h"

namespace ipk {

namespace {

// Writes ABORT and polls RING_STATE back to back until the abort is over. The access that
// follows is offered in the cycle after the read that saw the abort end.
void abort_ring(TopBench& bench, int ring) {
  auto& h = bench.h;
  for (JobEntry& job : bench.engine.jobs) {
    if (job.ring == ring && !job.done) job.prediction.also.insert(Status::kAborted);
  }
  h.write(IPK_RING(ring) + IPK_RING_CTRL, IPK_RING_CTRL_ABORT);
  h.registers.timing.address_delay_max = 0;
  h.registers.timing.data_delay_max = 0;
  h.registers.timing.response_ready = 1.0;
  h.wait_until(
      [&] { return (h.read(IPK_RING(ring) + IPK_RING_STATE) & (IPK_RING_STATE_ABORTING | IPK_RING_STATE_BUSY)) == 0; },
      400000, "abort of ring " + std::to_string(ring) + " ends");
}

// Records for exactly the fetched descriptors, ABORTED ones counted; unfetched ones lose ABORTED.
// Only jobs from first_job on count, because a ring reset starts the indices again.
int settle_abort(TopBench& bench, int ring, const std::string& where, size_t first_job = 0) {
  auto& h = bench.h;
  uint32_t head = h.read(IPK_RING(ring) + IPK_RING_HEAD);
  bench.engine.collect(ring);
  int aborted = 0;
  for (size_t i = first_job; i < bench.engine.jobs.size(); ++i) {
    JobEntry& job = bench.engine.jobs[i];
    if (job.ring != ring) continue;
    bool fetched = job.index < head;
    h.checker.check(job.done == fetched, where + ": ring " + std::to_string(ring) + " index " + std::to_string(job.index) +
                                             (fetched ? " has" : " has no") + " record after the abort");
    if (job.done && job.record.status == IPK_STATUS_ABORTED) ++aborted;
    if (!fetched) job.prediction.also.erase(Status::kAborted);
  }
  return aborted;
}

}  // namespace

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

  // One job alone: ABORTED, its core zeroized, and a write of ENABLE right after the abort
  // ends restarts the ring on a job that then passes
  ModelAccess access(h.context());
  CoreMonitor cores(h, access);
  auto c = bench.signed_case(kCurveP256);
  int alone = bench.engine.submit(0, bench.verify(0, kCurveP256, c.digest, c.bits, c.signature.r, c.signature.s, c.q));
  bench.engine.doorbell(0);
  int core = -1;
  h.wait_until(
      [&] {
        for (int k = 0; k < kCores; ++k) {
          if (cores.busy(k)) core = k;
        }
        return core >= 0;
      },
      20000, "the lone job starts");
  h.idle(1000 + bench.random.below(40000));
  abort_ring(bench, 0);
  h.write(IPK_RING(0) + IPK_RING_CTRL, IPK_RING_CTRL_ENABLE);
  h.registers.timing = RegisterTiming();
  settle_abort(bench, 0, "lone job");
  checker.check(bench.engine.jobs[alone].record.status == IPK_STATUS_ABORTED, "lone running job ends ABORTED");
  if (core >= 0) check_core_zeroized(h, access, core, "after the abort of a lone job");
  auto next = bench.signed_case(kCurveP224);
  int after = bench.engine.submit(0, bench.verify(0, kCurveP224, next.digest, next.bits, next.signature.r, next.signature.s, next.q));
  bench.engine.doorbell(0);
  bench.engine.wait_all(400000);
  checker.check(bench.engine.jobs[after].record.status == IPK_STATUS_OK, "job after the abort passes");
  return bench.finish();
}

// Secret jobs on every core, aborted in mid-traffic, then one secret job aborted alone
int test_abort_secret(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  auto& h = bench.h;
  Checker& checker = h.checker;
  ModelAccess access(h.context());
  CoreMonitor cores(h, access);
  h.reset();
  bench.standard_setup(2, 2);
  const uint8_t curves[] = {kCurveP256, kCurveP224, kCurveB233, kCurveB283};

  auto secret_job = [&](int index) {
    uint8_t id = curves[index % 4];
    const Curve& curve = bench.curve(id);
    Affine point = curve.mul_generator(bench.random.nonzero_below(curve.order()));
    Bn key = bench.random.nonzero_below(curve.order());
    int bits = bench.digest_bits(id);
    switch (index % 3) {
      case 0: return bench.point_mul(0, id, point, key);
      case 1: return bench.ecdh(0, id, point, key);
      default: return bench.sign(0, id, bench.random.bits(bits), bits, key);
    }
  };

  // Mid-traffic: every core runs a secret job of ring 0 and more wait
  for (int i = 0; i < 12; ++i) bench.engine.submit(0, secret_job(i));
  bench.engine.doorbell(0);
  h.wait_until([&] { return cores.all_busy(); }, 400000, "every core runs a secret job");
  h.idle(2000 + bench.random.below(20000));
  abort_ring(bench, 0);
  h.write(IPK_RING(0) + IPK_RING_CTRL, 0);
  h.registers.timing = RegisterTiming();
  int aborted = settle_abort(bench, 0, "secret traffic");
  checker.check(aborted >= kCores, "a running job on every core ended ABORTED (" + std::to_string(aborted) + ")");
  for (int core = 0; core < kCores; ++core) check_core_zeroized(h, access, core, "after the abort of secret traffic");

  // The descriptors that were never fetched go with a ring reset
  h.write(IPK_RING(0) + IPK_RING_CTRL, IPK_RING_CTRL_RESET);
  h.wait_until([&] { return (h.read(IPK_RING(0) + IPK_RING_STATE) & IPK_RING_STATE_RESETTING) == 0; }, 100000,
               "ring reset ends");
  bench.engine.forget_ring(0);

  // Each alone: one secret job per curve, aborted at a random point of its run
  for (int i = 0; i < 4; ++i) {
    bench.engine.enable_ring(0);
    size_t first_job = bench.engine.jobs.size();
    int job = bench.engine.submit(0, secret_job(i));
    bench.engine.doorbell(0);
    int core = -1;
    h.wait_until(
        [&] {
          for (int k = 0; k < kCores; ++k) {
            if (cores.busy(k)) core = k;
          }
          return core >= 0;
        },
        20000, "a lone secret job starts");
    h.idle(500 + bench.random.below(8000));
    abort_ring(bench, 0);
    h.write(IPK_RING(0) + IPK_RING_CTRL, 0);
    h.registers.timing = RegisterTiming();
    settle_abort(bench, 0, "lone secret job", first_job);
    checker.check(bench.engine.jobs[job].record.status == IPK_STATUS_ABORTED,
                  "lone secret job " + std::to_string(i) + " ends ABORTED");
    if (core >= 0) check_core_zeroized(h, access, core, "after the abort of a lone secret job");
  }

  // Ring 1 never ran anything and is still usable
  auto c = bench.signed_case(kCurveP256);
  int last = bench.engine.submit(1, bench.verify(1, kCurveP256, c.digest, c.bits, c.signature.r, c.signature.s, c.q));
  bench.engine.doorbell(1);
  bench.engine.wait_all(400000);
  checker.check(bench.engine.jobs[last].record.status == IPK_STATUS_OK, "verification after the aborts passes");
  return bench.finish();
}

}  // namespace ipk
