// Entropy health failure held through reset: the failure state, the entropy port and secret jobs after it
#include "bench.h"

namespace ipk {

namespace {

constexpr uint8_t kCurve = kCurveB233;
constexpr uint32_t kIrqEnable = 0x00005a3c;
// Cycles after reset in which the entropy port is watched
constexpr int kDrainCycles = 64;
// Source words the buffer takes after the flag falls before the failure state may clear
constexpr uint64_t kRefillWords = 16;

// Reset with the flag high, a register read and write offered in the first cycle after release,
// and the entropy port watched cycle by cycle from there
void reset_with_failure(TopBench& bench, const std::string& when) {
  auto& h = bench.h;
  Checker& checker = h.checker;
  h.registers.timing.address_delay_max = 0;
  h.registers.timing.data_delay_max = 0;
  h.registers.timing.response_ready = 1.0;

  h.assert_reset();
  h.idle(4);
  h.release_reset();
  h.tick();
  h.tick();

  // First cycle after release: both accesses are taken and no entropy word is
  uint64_t first = h.cycle();
  h.registers.start_write(IPK_IRQ_ENABLE, kIrqEnable);
  h.registers.start_read(IPK_STATUS);
  uint64_t taken = h.entropy.words_taken;
  h.tick();
  checker.check(h.entropy.words_taken == taken, when + ": no entropy word taken in the first cycle after reset");
  checker.check(h.registers.write_address_cycle() == first && h.registers.write_data_cycle() == first &&
                    h.registers.read_address_cycle() == first,
                when + ": register write and read taken in the first cycle after reset");

  // From the second cycle the port takes a word in every cycle while the flag is high
  int missed = 0;
  for (int i = 0; i < kDrainCycles; ++i) {
    taken = h.entropy.words_taken;
    h.tick();
    missed += h.entropy.words_taken != taken + 1;
  }
  checker.check(missed == 0, when + ": a word taken in every cycle from the second after reset (" + std::to_string(missed) +
                                 " of " + std::to_string(kDrainCycles) + " missed)");

  h.wait_until([&] { return !h.registers.write_open() && !h.registers.read_open(); }, 100, when + ": first accesses answered");
  checker.check(h.registers.read_data() == (IPK_STATUS_RESET | IPK_STATUS_ENT_FAIL),
                when + ": STATUS in the first cycle shows the sweep, IDLE and ENT_FAIL from the flag");
  h.registers.timing = RegisterTiming();
  checker.check(h.read(IPK_IRQ_ENABLE) == kIrqEnable, when + ": the write of the first cycle took effect");
  h.write(IPK_IRQ_ENABLE, 0);
  checker.check(h.read(IPK_STATUS) & IPK_STATUS_ENT_FAIL, when + ": ENT_FAIL stays set while the flag is high");
}

Descriptor secret_job(TopBench& bench) {
  const Curve& curve = bench.curve(kCurve);
  Affine point = curve.mul_generator(bench.random.nonzero_below(curve.order()));
  return bench.point_mul(0, kCurve, point, bench.random.nonzero_below(curve.order()));
}

// A secret job started during the failure ends ENTROPY_FAIL
void fail_secret_job(TopBench& bench, const std::string& when) {
  Engine<Top>& engine = bench.engine;
  int job = engine.submit(0, secret_job(bench));
  bench.h.checker.check(predict_entropy_failure(engine.jobs[job].prediction, engine.jobs[job].descriptor, engine.slots),
                        when + ": model turns the job into ENTROPY_FAIL");
  engine.doorbell(0);
  engine.wait_all(200000);
  bench.h.checker.check(engine.jobs[job].record.status == IPK_STATUS_ENTROPY_FAIL,
                        when + ": a point multiplication started during the failure ends ENTROPY_FAIL");
}

}  // namespace

// The flag is high before, during and after a power-on reset and a reset with a secret job
// running, with the source offering a word in every cycle
int test_reset_entropy_fail(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  auto& h = bench.h;
  Checker& checker = h.checker;
  Engine<Top>& engine = bench.engine;
  ModelAccess access(h.context());
  CoreMonitor cores(h, access);
  h.entropy.valid_rate = 1.0;
  h.entropy.health_fail = true;

  // Power-on reset with the flag high from the start
  reset_with_failure(bench, "power-on reset");
  bench.standard_setup(1, 1);
  fail_secret_job(bench, "after power-on reset");

  // Reset in the middle of a secret job, the flag raised while the job runs and held on
  h.entropy.health_fail = false;
  h.wait_until([&] { return (h.read(IPK_STATUS) & IPK_STATUS_ENT_FAIL) == 0; }, 20000, "failure state clears");
  engine.submit(0, secret_job(bench));
  engine.doorbell(0);
  h.wait_until([&] { return cores.any_busy(); }, 20000, "a secret job starts");
  h.idle(2000);
  h.entropy.health_fail = true;
  h.idle(200);
  engine.forget_all();
  reset_with_failure(bench, "reset during a secret job");
  bench.standard_setup(1, 1);
  fail_secret_job(bench, "after the second reset");

  // Flag low: the state holds until the buffer has taken 16 new words, then clears
  h.registers.timing.address_delay_max = 0;
  h.registers.timing.response_ready = 1.0;
  h.entropy.health_fail = false;
  uint64_t fall = h.entropy.words_taken;
  h.tick();
  checker.check(h.read(IPK_STATUS) & IPK_STATUS_ENT_FAIL, "ENT_FAIL still set right after the flag falls");
  h.registers.timing = RegisterTiming();
  h.wait_until([&] { return (h.read(IPK_STATUS) & IPK_STATUS_ENT_FAIL) == 0; }, 20000, "ENT_FAIL clears after the refill");
  checker.check(h.entropy.words_taken - fall >= kRefillWords, "ENT_FAIL clears only after 16 new source words (" +
                                                                  std::to_string(h.entropy.words_taken - fall) + " taken)");

  // After the refill a point multiplication runs, checked against OpenSSL
  int job = engine.submit(0, secret_job(bench));
  engine.doorbell(0);
  engine.wait_all(200000);
  checker.check(engine.jobs[job].record.status == IPK_STATUS_OK, "a point multiplication after the refill ends OK");
  return bench.finish();
}

}  // namespace ipk
