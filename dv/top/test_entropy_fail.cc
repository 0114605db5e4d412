// Entropy health failure in the middle of secret jobs, beside a verification, and recovery after it
#include "bench.h"

namespace ipk {

namespace {

uint32_t busy_cores(TopBench& bench) {
  return (bench.h.read(IPK_STATUS) & IPK_STATUS_CORE_BUSY_MASK) >> IPK_STATUS_CORE_BUSY_SHIFT;
}

}  // namespace

int test_entropy_fail(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  auto& h = bench.h;
  Checker& checker = h.checker;
  Engine<Top>& engine = bench.engine;
  h.reset();
  bench.standard_setup(2, 2);
  const uint8_t both = IPK_DESC_FLAG_USAGE_SIGN | IPK_DESC_FLAG_USAGE_ECDH;
  const Curve& p256 = bench.curve(kCurveP256);
  const Curve& b283 = bench.curve(kCurveB283);

  // Slot 3 holds a valid key that a failing KEY_LOAD will wipe
  engine.submit(0, bench.key_load(0, kCurveB283, 3, bench.random.nonzero_below(b283.order()), both));
  engine.doorbell(0);
  engine.wait_all(2000000, 512);
  checker.check(engine.slots[3].valid, "slot 3 loaded before the failures");

  Affine peer = p256.mul_generator(bench.random.nonzero_below(p256.order()));
  std::vector<Descriptor> victims = {
      bench.key_gen(0, kCurveP256, 2, both),
      bench.key_load(0, kCurveB283, 3, bench.random.nonzero_below(b283.order()), both),
      bench.point_mul(0, kCurveB283, b283.mul_generator(Bn(31)), bench.random.nonzero_below(b283.order())),
      bench.ecdh(0, kCurveP256, peer, bench.random.nonzero_below(p256.order())),
      bench.sign(0, kCurveP256, bench.random.bits(256), 256, bench.random.nonzero_below(p256.order())),
  };

  for (const Descriptor& victim : victims) {
    // The secret job starts on a core, then the flag rises while it runs
    int job = engine.submit(0, victim);
    checker.check(predict_entropy_failure(engine.jobs[job].prediction, victim, engine.slots),
                  "model turns job " + std::to_string(job) + " into ENTROPY_FAIL");
    engine.doorbell(0);
    h.wait_until([&] { return busy_cores(bench) != 0; }, 20000, "secret job started on a core");
    h.idle(1500 + bench.random.below(3000));
    h.entropy.health_fail = true;
    h.idle(4);
    checker.check(h.read(IPK_STATUS) & IPK_STATUS_ENT_FAIL, "STATUS.ENT_FAIL set while the flag is high");

    // A verification started during the failure is not affected
    auto c = bench.signed_case(kCurveP256);
    engine.submit(1, bench.verify(1, kCurveP256, c.digest, c.bits, c.signature.r, c.signature.s, c.q));
    engine.doorbell(1);
    h.idle(2000 + bench.random.below(2000));
    h.entropy.health_fail = false;
    engine.wait_all(2000000, 512);
    h.wait_until([&] { return (h.read(IPK_STATUS) & IPK_STATUS_ENT_FAIL) == 0; }, 200000,
                 "STATUS.ENT_FAIL clears after the refill");
  }

  // A secret job whose start falls in the failure state fails as well
  h.entropy.health_fail = true;
  h.idle(10);
  int late = engine.submit(0, bench.point_mul(0, kCurveP256, peer, bench.random.nonzero_below(p256.order())));
  checker.check(predict_entropy_failure(engine.jobs[late].prediction, engine.jobs[late].descriptor, engine.slots),
                "model turns the late job into ENTROPY_FAIL");
  engine.doorbell(0);
  engine.wait_all(500000, 256);
  h.entropy.health_fail = false;
  h.wait_until([&] { return (h.read(IPK_STATUS) & IPK_STATUS_ENT_FAIL) == 0; }, 200000, "STATUS.ENT_FAIL clears again");

  for (int s : {2, 3}) {
    uint32_t meta = h.read(IPK_KEY_META(s));
    checker.check(meta == engine.slots[s].meta(), "slot " + std::to_string(s) + " metadata against the model");
    checker.check(!(meta & (IPK_KEY_META_VALID | IPK_KEY_META_PENDING)), "slot " + std::to_string(s) + " left empty");
  }

  // After recovery the same operations pass
  engine.submit(0, bench.key_gen(0, kCurveP256, 2, both));
  engine.submit(0, bench.point_mul(0, kCurveB283, b283.mul_generator(Bn(31)), bench.random.nonzero_below(b283.order())));
  engine.submit(1, bench.sign(1, kCurveP256, bench.random.bits(256), 256, bench.random.nonzero_below(p256.order())));
  engine.doorbell(0);
  engine.doorbell(1);
  engine.wait_all(3000000, 512);
  checker.check(h.read(IPK_KEY_META(2)) == engine.slots[2].meta() && engine.slots[2].valid, "slot 2 valid after recovery");

  int failed = 0;
  for (const JobEntry& entry : engine.jobs) failed += entry.record.status == IPK_STATUS_ENTROPY_FAIL;
  checker.check(failed == static_cast<int>(victims.size()) + 1, "six jobs ended ENTROPY_FAIL (" + std::to_string(failed) + ")");
  return bench.finish();
}

}  // namespace ipk
