// Curve changes, aborts and entropy failures with Edwards jobs on one side
#include "edwards_cases.h"

namespace ipk {

namespace {

uint32_t busy_cores(TopBench& bench) {
  return (bench.h.read(IPK_STATUS) & IPK_STATUS_CORE_BUSY_MASK) >> IPK_STATUS_CORE_BUSY_SHIFT;
}

// An Edwards secret job: point multiplication, ECDH or key load on edwards25519
Descriptor edwards_secret(TopBench& bench, int ring, int index) {
  const Curve& ed = bench.curve(kCurveEd25519);
  Affine point = ed.mul_generator(bench.random.nonzero_below(ed.order()));
  Bn key = bench.random.nonzero_below(ed.order());
  switch (index % 3) {
    case 0: return bench.point_mul(ring, kCurveEd25519, point, key);
    case 1: return bench.ecdh(ring, kCurveEd25519, point, key);
    default: return bench.key_load(ring, kCurveEd25519, 8 + index % 8, key, IPK_DESC_FLAG_USAGE_ECDH);
  }
}

// Writes ABORT and waits until the ring is neither aborting nor busy, then takes the records
int abort_and_settle(TopBench& bench, int ring, size_t first_job) {
  auto& h = bench.h;
  for (JobEntry& job : bench.engine.jobs) {
    if (job.ring == ring && !job.done) job.prediction.also.insert(Status::kAborted);
  }
  h.write(IPK_RING(ring) + IPK_RING_CTRL, IPK_RING_CTRL_ABORT);
  h.wait_until(
      [&] { return (h.read(IPK_RING(ring) + IPK_RING_STATE) & (IPK_RING_STATE_ABORTING | IPK_RING_STATE_BUSY)) == 0; },
      400000, "abort of ring " + std::to_string(ring) + " ends");
  uint32_t head = h.read(IPK_RING(ring) + IPK_RING_HEAD);
  bench.engine.collect(ring);
  int aborted = 0;
  for (size_t i = first_job; i < bench.engine.jobs.size(); ++i) {
    JobEntry& job = bench.engine.jobs[i];
    if (job.ring != ring) continue;
    bool fetched = job.index < head;
    h.checker.check(job.done == fetched, "ring " + std::to_string(ring) + " index " + std::to_string(job.index) +
                                             (fetched ? " has" : " has no") + " record after the abort");
    if (job.done && job.record.status == IPK_STATUS_ABORTED) ++aborted;
    if (!fetched) job.prediction.also.erase(Status::kAborted);
  }
  return aborted;
}

}  // namespace

// Back-to-back jobs on one core whose curve changes between edwards25519, a loaded Edwards curve
// and the Weierstrass curves, one at a time and then in a burst over every core
int test_edwards_curve_change(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  auto& h = bench.h;
  Engine<Top>& engine = bench.engine;
  h.reset();
  bench.standard_setup(1, 1);
  Random builder(options.seed ^ 0x3d);
  std::shared_ptr<Curve> small = builders::edwards_supersingular(128, builder);
  if (!h.checker.check(small != nullptr, "a two-word Edwards curve")) return bench.finish();
  uint64_t table = bench.place_table(0, *small);
  const Curve& ed = bench.curve(kCurveEd25519);
  std::vector<EddsaCase> cases = eddsa_cases(Eddsa::kEd25519, bench.random, 2, false);

  int burst = options.jobs ? options.jobs : 8;
  auto job_for = [&](int index) -> Descriptor {
    switch (index % 6) {
      case 0: return edwards_secret(bench, 0, index / 6);
      case 1: {
        const Curve& b233 = bench.curve(kCurveB233);
        return bench.point_mul(0, kCurveB233, b233.generator(), bench.random.nonzero_below(b233.order()));
      }
      case 2: {
        const EddsaCase& c = cases[(index / 6) % cases.size()];
        return bench.eddsa_verify(0, ed, kCurveEd25519, 0, c.k, c.s, c.r, c.a, false);
      }
      case 3: {
        auto c = bench.signed_case(kCurveP256);
        return bench.verify(0, kCurveP256, c.digest, c.bits, c.signature.r, c.signature.s, c.q);
      }
      case 4:
        return bench.point_mul_loaded(0, *small, table, small->mul_generator(bench.random.nonzero_below(small->order())),
                                      bench.random.nonzero_below(small->order()));
      default: {
        const Curve& p224 = bench.curve(kCurveP224);
        return bench.ecdh(0, kCurveP224, p224.mul_generator(Bn(3)), bench.random.nonzero_below(p224.order()));
      }
    }
  };

  // One job at a time, so every job follows straight on a job of another curve
  int index = 0;
  for (; index < 6; ++index) {
    engine.submit(0, job_for(index));
    engine.doorbell(0);
    engine.wait_all(1000000, 256);
  }
  for (int i = 0; i < burst; ++i, ++index) engine.submit(0, job_for(index));
  engine.doorbell(0);
  uint32_t busy = 0;
  bench.wait_all_busy(6000000, busy);
  return bench.finish();
}

// Edwards secret jobs and verifications on every core aborted mid-traffic, then one aborted alone
int test_edwards_abort(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  auto& h = bench.h;
  Checker& checker = h.checker;
  ModelAccess access(h.context());
  CoreMonitor cores(h, access);
  h.reset();
  bench.standard_setup(2, 2);
  const Curve& ed = bench.curve(kCurveEd25519);
  std::vector<EddsaCase> cases = eddsa_cases(Eddsa::kEd25519, bench.random, 2, false);

  for (int i = 0; i < 6; ++i) {
    if (i % 3 == 2) {
      const EddsaCase& c = cases[i % cases.size()];
      bench.engine.submit(0, bench.eddsa_verify(0, ed, kCurveEd25519, 0, c.k, c.s, c.r, c.a, false));
    } else {
      bench.engine.submit(0, edwards_secret(bench, 0, i));
    }
  }
  bench.engine.doorbell(0);
  h.wait_until([&] { return cores.all_busy(); }, 400000, "every core runs a job of ring 0");
  h.idle(5000 + bench.random.below(30000));
  int aborted = abort_and_settle(bench, 0, 0);
  checker.check(aborted >= kCores, "a running job on every core ended ABORTED (" + std::to_string(aborted) + ")");
  for (int core = 0; core < kCores; ++core) check_core_zeroized(h, access, core, "after the abort of Edwards traffic");
  h.write(IPK_RING(0) + IPK_RING_CTRL, IPK_RING_CTRL_RESET);
  h.wait_until([&] { return (h.read(IPK_RING(0) + IPK_RING_STATE) & IPK_RING_STATE_RESETTING) == 0; }, 100000, "ring reset ends");
  bench.engine.forget_ring(0);

  // Alone, at a random point of its run
  for (int i = 0; i < 3; ++i) {
    bench.engine.enable_ring(0);
    size_t first = bench.engine.jobs.size();
    int job = bench.engine.submit(0, edwards_secret(bench, 0, i));
    bench.engine.doorbell(0);
    int core = -1;
    h.wait_until(
        [&] {
          for (int k = 0; k < kCores; ++k) {
            if (cores.busy(k)) core = k;
          }
          return core >= 0;
        },
        20000, "a lone Edwards job starts");
    h.idle(1000 + bench.random.below(60000));
    abort_and_settle(bench, 0, first);
    checker.check(bench.engine.jobs[job].record.status == IPK_STATUS_ABORTED, "lone Edwards job " + std::to_string(i) + " ends ABORTED");
    if (core >= 0) check_core_zeroized(h, access, core, "after the abort of a lone Edwards job");
  }

  // Ring 1 still runs an Edwards job and a verification
  bench.engine.submit(1, edwards_secret(bench, 1, 0));
  const EddsaCase& c = cases[0];
  bench.engine.submit(1, bench.eddsa_verify(1, ed, kCurveEd25519, 0, c.k, c.s, c.r, c.a, false));
  bench.engine.doorbell(1);
  bench.engine.wait_all(1000000);
  return bench.finish();
}

// Entropy health failure in the middle of Edwards secret jobs, beside an EdDSA verification
int test_edwards_entropy(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  auto& h = bench.h;
  Checker& checker = h.checker;
  Engine<Top>& engine = bench.engine;
  h.reset();
  bench.standard_setup(2, 2);
  const Curve& ed = bench.curve(kCurveEd25519);
  const Bn& n = ed.order();
  const uint8_t both = IPK_DESC_FLAG_USAGE_SIGN | IPK_DESC_FLAG_USAGE_ECDH;
  std::vector<EddsaCase> cases = eddsa_cases(Eddsa::kEd25519, bench.random, 2, false);

  // Slot 3 holds a key that a failing KEY_LOAD wipes
  engine.submit(0, bench.key_load(0, kCurveEd25519, 3, bench.random.nonzero_below(n), both));
  engine.doorbell(0);
  engine.wait_all(2000000, 512);
  checker.check(engine.slots[3].valid, "slot 3 loaded before the failures");

  Affine peer = ed.mul_generator(bench.random.nonzero_below(n));
  std::vector<Descriptor> victims = {
      bench.key_gen(0, kCurveEd25519, 2, both),
      bench.key_load(0, kCurveEd25519, 3, bench.random.nonzero_below(n), both),
      bench.point_mul(0, kCurveEd25519, peer, bench.random.nonzero_below(n)),
      bench.ecdh(0, kCurveEd25519, peer, bench.random.nonzero_below(n)),
  };
  for (size_t v = 0; v < victims.size(); ++v) {
    int job = engine.submit(0, victims[v]);
    checker.check(predict_entropy_failure(engine.jobs[job].prediction, victims[v], engine.slots),
                  "model turns job " + std::to_string(job) + " into ENTROPY_FAIL");
    engine.doorbell(0);
    h.wait_until([&] { return busy_cores(bench) != 0; }, 20000, "Edwards secret job started on a core");
    h.idle(1500 + bench.random.below(20000));
    h.entropy.health_fail = true;
    h.idle(4);
    checker.check(h.read(IPK_STATUS) & IPK_STATUS_ENT_FAIL, "STATUS.ENT_FAIL set while the flag is high");

    // A verification during the failure goes on
    const EddsaCase& c = cases[v % cases.size()];
    engine.submit(1, bench.eddsa_verify(1, ed, kCurveEd25519, 0, c.k, c.s, c.r, c.a, false));
    engine.doorbell(1);
    h.idle(2000 + bench.random.below(2000));
    h.entropy.health_fail = false;
    engine.wait_all(2000000, 512);
    h.wait_until([&] { return (h.read(IPK_STATUS) & IPK_STATUS_ENT_FAIL) == 0; }, 200000, "STATUS.ENT_FAIL clears after the refill");
  }
  for (int s : {2, 3}) {
    uint32_t meta = h.read(IPK_KEY_META(s));
    checker.check(meta == engine.slots[s].meta(), "slot " + std::to_string(s) + " metadata against the model");
    checker.check(!(meta & (IPK_KEY_META_VALID | IPK_KEY_META_PENDING)), "slot " + std::to_string(s) + " left empty");
  }

  // After recovery the same operations pass
  engine.submit(0, bench.key_gen(0, kCurveEd25519, 2, both));
  engine.submit(1, bench.point_mul(1, kCurveEd25519, peer, bench.random.nonzero_below(n)));
  engine.doorbell(0);
  engine.doorbell(1);
  engine.wait_all(2000000, 512);
  checker.check(h.read(IPK_KEY_META(2)) == engine.slots[2].meta() && engine.slots[2].valid, "slot 2 valid after recovery");
  int failed = 0;
  for (const JobEntry& entry : engine.jobs) failed += entry.record.status == IPK_STATUS_ENTROPY_FAIL;
  checker.check(failed == static_cast<int>(victims.size()), "four jobs ended ENTROPY_FAIL (" + std::to_string(failed) + ")");
  return bench.finish();
}

}  // namespace ipk
