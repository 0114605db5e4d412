// One-cycle entropy health failures aimed at the cycles in which a secret job's status becomes final
#include <cstring>
#include <vector>

#include "aimed_run.h"

namespace ipk {

namespace {

constexpr uint8_t kCurve = kCurveB233;
constexpr int kRing = 0;
constexpr int kSlot = 6;
constexpr uint8_t kUsage = IPK_DESC_FLAG_USAGE_SIGN;

// The ABORT search starts this far before the survey's result AW
constexpr int kSearchSpan = 32;

enum class Kind { kPointMul, kKeyGen };
const char* const kKindNames[] = {"B-233 POINT_MUL", "B-233 KEY_GEN to slot 6"};

// Pulses at these cycles before the ABORT bound, then one halfway to the result AW and one
// just past it. The point multiplication takes every cycle up to the bound.
const std::vector<int> kBeforeBound[] = {{5, 4, 3, 2, 1, 0}, {5, 1, 0}};

enum class Expect { kEntropyFail, kOk, kEither };
const char* const kExpectNames[] = {"ENTROPY_FAIL", "OK", "ENTROPY_FAIL or OK"};

class LateTrials {
 public:
  LateTrials(int argc, char** argv, uint64_t seed) : bench(argc, argv, seed), seed_(seed) {}

  TopBench bench;

  // Survey cycles of the result and record AW, counted from the doorbell's response
  uint64_t result_at = 0;
  uint64_t record_at = 0;

  int start(Kind kind) {
    restart(bench, seed_);
    const Curve& curve = bench.curve(kCurve);
    Descriptor d = kind == Kind::kPointMul
                       ? bench.point_mul(0, kCurve, curve.mul_generator(Bn(5)), bench.random.nonzero_below(curve.order()))
                       : bench.key_gen(0, kCurve, kSlot, kUsage);
    job_ = bench.engine.submit(kRing, d);
    bench.engine.doorbell(kRing);
    base_ = bench.h.cycle();
    return job_;
  }

  BurstTimes records() const {
    const RingConfig& config = bench.engine.ring_config(kRing);
    return write_bursts(bench.h, config.cq_base, 2 * bench.engine.entries(kRing), base_);
  }

  BurstTimes results() const {
    const Descriptor& d = bench.engine.jobs[job_].descriptor;
    return write_bursts(bench.h, d.result_addr, bench.engine.result_length(d), base_);
  }

  // Waits for the record and checks it against the prediction
  const JobEntry& finish_job(const std::string& what) {
    auto& h = bench.h;
    h.wait_until([&] { return records().found; }, 200000, what + ": record written");
    h.idle(50);
    bench.engine.collect(kRing);
    const JobEntry& entry = bench.engine.jobs[job_];
    h.checker.check(entry.done, what + ": record read back");
    return entry;
  }

  bool survey(Kind kind) {
    std::string what = std::string(kKindNames[int(kind)]) + " survey";
    start(kind);
    const JobEntry& entry = finish_job(what);
    result_at = results().first - base_;
    record_at = records().first - base_;
    bench.h.checker.note(what + ": result AW at +" + std::to_string(result_at) + ", record AW at +" +
                         std::to_string(record_at));
    return bench.h.checker.check(entry.record.status == IPK_STATUS_OK && results().found, what + ": job ends OK");
  }

  // ABORT offered at the given cycle; returns whether the job ended ABORTED, and the cycle in
  // which the write was performed
  bool abort_at(Kind kind, uint64_t offset, uint64_t& performed) {
    auto& h = bench.h;
    std::string what = std::string(kKindNames[int(kind)]) + ", ABORT offered at +" + std::to_string(offset);
    start(kind);
    bench.engine.jobs[job_].prediction.also.insert(Status::kAborted);
    while (h.cycle() < base_ + offset) h.tick();
    write_at_once(h, IPK_RING(kRing) + IPK_RING_CTRL, IPK_RING_CTRL_ABORT, what);
    performed = h.registers.write_performed() - base_;
    const JobEntry& entry = finish_job(what);
    bool aborted = entry.record.status == IPK_STATUS_ABORTED;
    h.checker.note(what + " (performed at +" + std::to_string(performed) + "): " + (aborted ? "ABORTED" : "OK"));
    return aborted;
  }

  // Health failure high in exactly the cycle base + offset
  void fail_at(Kind kind, uint64_t offset, Expect expect) {
    auto& h = bench.h;
    Checker& checker = h.checker;
    Engine<Top>& engine = bench.engine;
    std::string where = std::string(kKindNames[int(kind)]) + ", health failure at +" + std::to_string(offset);
    start(kind);
    JobEntry& entry = engine.jobs[job_];
    if (expect == Expect::kEntropyFail) {
      checker.check(predict_entropy_failure(entry.prediction, entry.descriptor, engine.slots),
                    where + ": model turns the job into ENTROPY_FAIL");
    } else if (expect == Expect::kEither) {
      entry.prediction.also.insert(Status::kEntropyFail);
    }
    while (h.cycle() < base_ + offset) h.tick();
    h.entropy.health_fail = true;
    h.tick();
    h.entropy.health_fail = false;
    finish_job(where);

    Status observed = Status(entry.record.status);
    bool ok = observed == Status::kOk;
    bool accepted = (expect == Expect::kEntropyFail && observed == Status::kEntropyFail) ||
                    (expect == Expect::kOk && ok) ||
                    (expect == Expect::kEither && (ok || observed == Status::kEntropyFail));
    if (!checker.check(accepted, where + ": ends " + kExpectNames[int(expect)])) {
      checker.note("case: " + where + " (ABORT bound +" + std::to_string(abort_bound_) + ", result AW +" +
                   std::to_string(result_at) + "); expected " + kExpectNames[int(expect)] + "; observed " +
                   status_name(observed) + (results().found ? " with the result written" : ""));
    }
    checker.check(ok == results().found, where + ": result written exactly when OK");
    if (kind == Kind::kKeyGen) {
      uint32_t meta = h.read(IPK_KEY_META(kSlot));
      uint32_t model = engine.slots[kSlot].meta();
      if (ok) {
        checker.check((meta & IPK_KEY_META_VALID) && meta == model, where + ": slot VALID with the model's KEY_META");
      } else {
        // A failure after the commit wipes a committed key, so GEN counts the commit and the wipe,
        // one more than the model's wipe in place of the commit
        uint8_t gen = uint8_t((meta & IPK_KEY_META_GEN_MASK) >> IPK_KEY_META_GEN_SHIFT);
        uint8_t model_gen = uint8_t((model & IPK_KEY_META_GEN_MASK) >> IPK_KEY_META_GEN_SHIFT);
        checker.check((meta & ~IPK_KEY_META_GEN_MASK) == 0, where + ": slot empty after ENTROPY_FAIL");
        checker.check(gen == model_gen || gen == uint8_t(model_gen + 1),
                      where + ": GEN " + std::to_string(gen) + " counts a wipe, after the commit or in its place (model " +
                          std::to_string(model_gen) + ")");
      }
    }
    h.wait_until([&] { return (h.read(IPK_STATUS) & IPK_STATUS_ENT_FAIL) == 0; }, 20000,
                 where + ": STATUS.ENT_FAIL clears after the refill");
    checker.note(where + ": " + status_name(observed) + ", expected " + kExpectNames[int(expect)]);
  }

  void set_abort_bound(uint64_t bound) { abort_bound_ = bound; }

 private:
  uint64_t seed_;
  uint64_t base_ = 0;
  int job_ = 0;
  uint64_t abort_bound_ = 0;
};

}  // namespace

// A job's status becomes final when its core reports it done, which the ports do not show, so
// we bound that cycle F from the bus in runs that repeat the survey cycle for cycle:
//
// * from above by the survey's result AW, because results are written only once the status is
//   final and OK (Status codes);
// * from below by the cycle P in which the latest ABORT that still ends the job ABORTED was
//   performed, because a job whose status was already final keeps it (Disable, abort and reset)
//   and a write cannot take effect before it is performed (Register port).
//
// We assume that the failure state follows ent_health_fail_i within one cycle, as "set while
// ent_health_fail_i is high" (Entropy failure) gives, so a pulse in cycle f has set it by cycle
// f + 1, and it then holds until the buffer is refilled. A pulse with f + 1 <= P therefore sets
// the state before F and must end the job ENTROPY_FAIL. A pulse after the result AW comes after
// F and must leave the job OK with its result. Pulses in between may give either, and each
// outcome must be whole: a result and a VALID slot with OK, nothing but the record and an empty
// slot with ENTROPY_FAIL.
int test_entropy_late(int argc, char** argv, const Options& options) {
  LateTrials trials(argc, argv, options.seed);
  Checker& checker = trials.bench.h.checker;

  // +kind=K limits the run to one job kind
  int only_kind = -1;
  for (int i = 1; i < argc; ++i) {
    if (!std::strncmp(argv[i], "+kind=", 6)) only_kind = std::atoi(argv[i] + 6);
  }

  for (Kind kind : {Kind::kPointMul, Kind::kKeyGen}) {
    if (only_kind >= 0 && only_kind != int(kind)) continue;
    std::string label = kKindNames[int(kind)];
    if (!trials.survey(kind)) continue;

    // Latest ABORT that ends the job ABORTED, by a search that needs the outcome to change once
    uint64_t performed = 0;
    uint64_t low = trials.result_at - kSearchSpan;
    if (!checker.check(trials.abort_at(kind, low, performed), label + ": ABORT " + std::to_string(kSearchSpan) +
                                                                  " cycles before the result AW ends ABORTED")) {
      continue;
    }
    uint64_t bound = performed;
    uint64_t high = trials.result_at;
    while (high - low > 1) {
      uint64_t middle = low + (high - low) / 2;
      if (trials.abort_at(kind, middle, performed)) {
        low = middle;
        bound = performed;
      } else {
        high = middle;
      }
    }
    trials.set_abort_bound(bound);
    checker.note(label + ": status not final in cycle +" + std::to_string(bound) + ", final by +" +
                 std::to_string(trials.result_at));

    std::vector<uint64_t> offsets;
    for (int before : kBeforeBound[int(kind)]) offsets.push_back(bound - before);
    if (trials.result_at > bound + 1) offsets.push_back(bound + (trials.result_at - bound) / 2);
    offsets.push_back(trials.result_at + 1);
    for (uint64_t f : offsets) {
      Expect expect = f + 1 <= bound ? Expect::kEntropyFail : f > trials.result_at ? Expect::kOk : Expect::kEither;
      trials.fail_at(kind, f, expect);
    }
  }
  return trials.bench.finish();
}

}  // namespace ipk
