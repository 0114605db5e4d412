// Entropy failure states that clear in the cycles around a secret job's start on its core
#include <algorithm>
#include <cstdlib>
#include <cstring>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "aimed_run.h"

namespace ipk {

namespace {

constexpr uint8_t kCurve = kCurveB233;
constexpr int kRing = 0;
constexpr int kSlot = 6;
constexpr uint8_t kUsage = IPK_DESC_FLAG_USAGE_SIGN | IPK_DESC_FLAG_USAGE_ECDH;
constexpr uint64_t kPulseCycles = 5;

// A STATUS read has its data handshake two cycles after its address, and the port takes one read
// at a time, so the next address goes out in the third cycle. We run each case once for each of
// the three read phases and put the reads of the three runs together, one for every cycle.
constexpr int kPhases = 3;

// In the survey the source stays silent long after the job has started
constexpr uint64_t kLateDelay = 400;
// The extra runs read on this far past the later of the start and the clear
constexpr uint64_t kMargin = 8;
constexpr uint64_t kRunLimit = 200000;

enum class Kind { kPointMul, kKeyGen, kSign, kVerify };
const char* const kKindNames[] = {"B-233 POINT_MUL", "B-233 KEY_GEN to slot 6", "B-233 ECDSA_SIGN",
                                  "B-233 ECDSA_VERIFY"};

// Clear cycles swept, counted from the start
struct Sweep {
  Kind kind;
  int first;
  int last;
};
const Sweep kSweeps[] = {{Kind::kPointMul, -4, 6}, {Kind::kKeyGen, -1, 3}, {Kind::kSign, -1, 3}};
// The state set at the verification's start clears this many cycles later
constexpr int kVerifyClear = 2;

bool core_busy(uint32_t status) { return (status & IPK_STATUS_CORE_BUSY_MASK) != 0; }
bool ent_fail(uint32_t status) { return (status & IPK_STATUS_ENT_FAIL) != 0; }

// What the ports showed in one run, by cycle counted from the descriptor's read address
struct Run {
  uint64_t fetch = 0;
  uint64_t fetch_after_doorbell = 0;
  std::map<uint64_t, uint32_t> status;
  std::vector<uint64_t> words_taken;
  std::vector<uint64_t> read_bursts;
  // Only for the run that goes on to the record
  uint64_t record_at = 0;
  Status predicted = Status::kOk;
  Status observed = Status::kOk;
  bool has_result = false;
  bool result_written = false;
};

// STATUS of all phases of one case
struct Trace {
  bool valid = false;
  uint64_t start = 0;
  uint64_t clear = 0;
  std::map<uint64_t, uint32_t> status;
};

class StartTrials {
 public:
  StartTrials(int argc, char** argv, uint64_t seed) : bench(argc, argv, seed), seed_(seed) {}

  TopBench bench;

  // From reset: a five-cycle pulse with the source silent, the job, and words offered in every
  // cycle from fetch + delay. STATUS is read in the cycles of the given phase from the doorbell
  // on. With stop 0 the run goes on to the record, which it checks.
  Run run(Kind kind, uint64_t delay, int phase, uint64_t stop) {
    auto& h = bench.h;
    Engine<Top>& engine = bench.engine;
    Checker& checker = h.checker;
    std::string what = kKindNames[int(kind)];
    Run result;
    restart(bench, seed_);
    base_ = h.cycle();

    h.entropy.valid_rate = 0.0;
    h.entropy.health_fail = true;
    h.idle(kPulseCycles);
    h.entropy.health_fail = false;

    job_ = engine.submit(kRing, descriptor(kind));
    JobEntry& entry = engine.jobs[job_];
    if (kind != Kind::kVerify) entry.prediction.also.insert(Status::kEntropyFail);
    engine.doorbell(kRing);
    uint64_t doorbell = h.cycle();
    uint64_t address = engine.ring_config(kRing).base + IPK_DESC_BYTES * entry.index;
    size_t seen = h.bus.reads.size();
    bool fetched = false;
    uint64_t words_at_fetch = 0;

    while (h.cycle() < doorbell + kRunLimit) {
      if (!h.registers.read_open() && (h.cycle() - doorbell) % kPhases == uint64_t(phase)) {
        h.registers.start_read(IPK_STATUS);
      }
      if (fetched && h.cycle() == result.fetch + delay) h.entropy.valid_rate = 1.0;
      bool reading = h.registers.read_open();
      h.tick();

      if (reading && !h.registers.read_open() && fetched && h.registers.read_address_cycle() >= result.fetch) {
        result.status[h.registers.read_address_cycle() - result.fetch] = h.registers.read_data();
      }
      for (; seen < h.bus.reads.size(); ++seen) {
        const ReadBurst& burst = h.bus.reads[seen];
        if (!fetched && burst.address <= address && address < burst.address + 8 * burst.beats) {
          fetched = true;
          result.fetch = burst.accept_cycle;
          result.fetch_after_doorbell = result.fetch - doorbell;
          words_at_fetch = h.entropy.words_taken;
        }
        if (fetched) result.read_bursts.push_back(burst.accept_cycle - result.fetch);
      }
      if (fetched) result.words_taken.push_back(h.entropy.words_taken - words_at_fetch);

      if (stop ? !result.status.empty() && result.status.rbegin()->first >= stop : records().found) break;
    }
    h.wait_until([&] { return !h.registers.read_open(); }, 100, what + ": last STATUS read answered");
    if (!checker.check(fetched, what + ": descriptor read") || stop) return result;

    if (!checker.check(records().found, what + ": record written")) checker.abort(what + ": job did not end");
    result.record_at = records().first - result.fetch;
    h.idle(50);
    engine.collect(kRing);
    result.predicted = entry.prediction.status;
    result.observed = Status(entry.record.status);
    result.has_result = engine.result_length(entry.descriptor) > 0;
    result.result_written = results().found;
    return result;
  }

  // Puts the phases together and checks that they are one run as far as the ports show
  Trace merge(const std::vector<Run>& runs, const std::string& what) {
    Checker& checker = bench.h.checker;
    Trace trace;
    uint64_t window = UINT64_MAX;
    for (const Run& run : runs) {
      if (run.status.empty()) return trace;
      window = std::min(window, run.status.rbegin()->first);
      trace.status.insert(run.status.begin(), run.status.end());
    }
    auto reads_in_window = [window](const Run& run) {
      std::vector<uint64_t> bursts;
      for (uint64_t at : run.read_bursts) {
        if (at <= window) bursts.push_back(at);
      }
      return bursts;
    };
    const Run& first = runs.front();
    bool same = true;
    for (const Run& run : runs) {
      same &= run.fetch_after_doorbell == first.fetch_after_doorbell;
      same &= reads_in_window(run) == reads_in_window(first);
      for (uint64_t at = 0; at <= window && at < run.words_taken.size() && at < first.words_taken.size(); ++at) {
        same &= run.words_taken[at] == first.words_taken[at];
      }
    }
    checker.check(same, what + ": the phases fetch, take entropy words and read memory in the same cycles");

    uint64_t missing = 0;
    for (uint64_t at = 0; at <= window; ++at) missing += trace.status.count(at) == 0;
    checker.check(missing == 0, what + ": a STATUS read in every cycle from the fetch to +" + std::to_string(window) +
                                    " (" + std::to_string(missing) + " missing)");

    bool started = false;
    bool cleared = false;
    for (const auto& [at, status] : trace.status) {
      if (!started && core_busy(status)) {
        started = true;
        trace.start = at;
      }
      if (!cleared && !ent_fail(status)) {
        cleared = true;
        trace.clear = at;
      }
    }
    trace.valid = checker.check(started && cleared && std::max(trace.start, trace.clear) <= window,
                                what + ": start and clear inside the reads of every phase");
    bool again = false;
    for (const auto& [at, status] : trace.status) again |= at > trace.clear && ent_fail(status);
    checker.check(!again, what + ": ENT_FAIL stays clear once the refill has cleared it");
    return trace;
  }

  // Start and refill latency with the state set until long after the start
  bool survey(Kind kind, uint64_t& start, uint64_t& refill) {
    std::string what = std::string(kKindNames[int(kind)]) + " survey";
    std::vector<Run> runs;
    for (int phase = 0; phase < kPhases; ++phase) runs.push_back(run(kind, kLateDelay, phase, kLateDelay + 40));
    Trace trace = merge(runs, what);
    Checker& checker = bench.h.checker;
    if (!trace.valid || !checker.check(trace.clear > kLateDelay, what + ": clear after the words are offered")) {
      return false;
    }
    start = trace.start;
    refill = trace.clear - kLateDelay;
    checker.note(what + ": start at +" + std::to_string(start) + ", clear " + std::to_string(refill) +
                 " cycles after the first word is offered");
    return true;
  }

  // One case in all phases. Returns whether it ran, and the clear counted from the start.
  bool run_case(Kind kind, uint64_t delay, int& clear_from_start, bool with_ecdh) {
    auto& h = bench.h;
    Checker& checker = h.checker;
    std::string what = std::string(kKindNames[int(kind)]) + ", words from +" + std::to_string(delay);

    std::vector<Run> runs;
    runs.reserve(kPhases);
    runs.push_back(run(kind, delay, 0, 0));
    const Run& full = runs.front();
    if (kind == Kind::kKeyGen) check_slot(what, full.observed, with_ecdh);
    // The other phases read until both the start and the clear have passed
    uint64_t first_busy = full.record_at;
    uint64_t first_clear = full.record_at;
    for (const auto& [at, status] : full.status) {
      if (core_busy(status)) first_busy = std::min(first_busy, at);
      if (!ent_fail(status)) first_clear = std::min(first_clear, at);
    }
    uint64_t stop = std::max(first_busy, first_clear) + kMargin;
    for (int phase = 1; phase < kPhases; ++phase) runs.push_back(run(kind, delay, phase, stop));

    Trace trace = merge(runs, what);
    if (!trace.valid) return false;
    clear_from_start = int(trace.clear) - int(trace.start);

    // Any read from the start to the record that shows the state decides ENTROPY_FAIL
    bool seen_set = false;
    for (const auto& [at, status] : trace.status) {
      seen_set |= at >= trace.start && at < full.record_at && ent_fail(status);
    }
    Status expected = kind == Kind::kVerify ? full.predicted : seen_set ? Status::kEntropyFail : Status::kOk;
    std::string label = what + " (start +" + std::to_string(trace.start) + ", clear +" + std::to_string(trace.clear) +
                        ", record +" + std::to_string(full.record_at) + ")";
    if (!checker.check(full.observed == expected, label + ": ends " + status_name(expected))) {
      checker.note("case: " + label + "; expected " + status_name(expected) + ", observed " +
                   status_name(full.observed) + (full.result_written ? " with the result written" : ""));
    }
    if (full.has_result) {
      checker.check(full.result_written == (full.observed == Status::kOk), label + ": result written exactly when OK");
    }
    checker.note(label + ": " + status_name(full.observed));
    return true;
  }

 private:
  Descriptor descriptor(Kind kind) {
    const Curve& curve = bench.curve(kCurve);
    int bits = bench.digest_bits(kCurve);
    switch (kind) {
      case Kind::kPointMul:
        return bench.point_mul(0, kCurve, curve.mul_generator(Bn(5)), bench.random.nonzero_below(curve.order()));
      case Kind::kKeyGen: return bench.key_gen(0, kCurve, kSlot, kUsage);
      case Kind::kSign:
        return bench.sign(0, kCurve, bench.random.bits(bits), bits, bench.random.nonzero_below(curve.order()));
      case Kind::kVerify: {
        TopBench::SignedCase signed_case = bench.signed_case(kCurve);
        return bench.verify(0, kCurve, signed_case.digest, signed_case.bits, signed_case.signature.r,
                            signed_case.signature.s, signed_case.q);
      }
    }
    return bench.nop();
  }

  BurstTimes records() const {
    const RingConfig& config = bench.engine.ring_config(kRing);
    return write_bursts(bench.h, config.cq_base, 2 * bench.engine.entries(kRing), base_);
  }

  BurstTimes results() const {
    const Descriptor& d = bench.engine.jobs[job_].descriptor;
    return write_bursts(bench.h, d.result_addr, bench.engine.result_length(d), base_);
  }

  // The slot after the KEY_GEN, and an ECDH that names it
  void check_slot(const std::string& what, Status observed, bool with_ecdh) {
    auto& h = bench.h;
    Checker& checker = h.checker;
    Engine<Top>& engine = bench.engine;
    uint32_t meta = h.read(IPK_KEY_META(kSlot));
    checker.check(meta == engine.slots[kSlot].meta(), what + ": KEY_META against the model");
    if (observed == Status::kOk) {
      checker.check(meta & IPK_KEY_META_VALID, what + ": slot VALID after OK");
    } else {
      checker.check((meta & ~IPK_KEY_META_GEN_MASK) == 0, what + ": slot wiped after " + status_name(observed));
    }
    if (!with_ecdh && observed == Status::kOk) return;

    const Curve& curve = bench.curve(kCurve);
    Bn t = bench.random.nonzero_below(curve.order());
    Affine peer = curve.mul_generator(t);
    engine.peer_logs[peer.x.hex()] = t;
    int ecdh = engine.submit(kRing, bench.ecdh(0, kCurve, peer, Bn(0), kSlot));
    Status expected = observed == Status::kOk ? Status::kOk : Status::kKeyPolicy;
    checker.check(engine.jobs[ecdh].prediction.status == expected,
                  what + ": model predicts " + status_name(expected) + " for an ECDH with the slot");
    engine.doorbell(kRing);
    engine.wait_all(kRunLimit, 256);
    checker.check(engine.jobs[ecdh].record.status == uint8_t(expected),
                  what + ": ECDH with the slot ends " + status_name(expected));
  }

  uint64_t seed_;
  uint64_t base_ = 0;
  int job_ = 0;
};

}  // namespace

// A pulse of the health flag sets the entropy failure state and a silent source holds it, with a
// secret job posted behind the pulse. The source starts to offer words a chosen number of cycles
// after the job's descriptor read, and the refill clears the state some 16 cycles later. The
// start is the first cycle in which STATUS shows CORE_BUSY. We expect ENTROPY_FAIL when a read
// from the start up to the record shows ENT_FAIL, and OK with the result when none does. A clear
// in the start cycle itself reads as CORE_BUSY 1 with ENT_FAIL 0, so the job never ran with the
// state set and must end OK.
int test_entropy_start(int argc, char** argv, const Options& options) {
  StartTrials trials(argc, argv, options.seed);
  Checker& checker = trials.bench.h.checker;

  // +kind=K limits the run to one job kind
  int only_kind = -1;
  for (int i = 1; i < argc; ++i) {
    if (!std::strncmp(argv[i], "+kind=", 6)) only_kind = std::atoi(argv[i] + 6);
  }

  for (const Sweep& sweep : kSweeps) {
    if (only_kind >= 0 && only_kind != int(sweep.kind)) continue;
    std::string label = kKindNames[int(sweep.kind)];
    uint64_t start = 0;
    uint64_t refill = 0;
    if (!trials.survey(sweep.kind, start, refill)) continue;

    std::set<int> offsets;
    int before = 0;
    int at_start = 0;
    int one_after = 0;
    int two_after = 0;
    int later = 0;
    for (int target = sweep.first; target <= sweep.last; ++target) {
      int64_t delay = int64_t(start) + target - int64_t(refill);
      if (!checker.check(delay > 0, label + ": words offered after the fetch for a clear at " +
                                        std::to_string(target) + " from the start")) {
        continue;
      }
      int clear = 0;
      if (!trials.run_case(sweep.kind, uint64_t(delay), clear, target == 0)) continue;
      offsets.insert(clear);
      before += clear < 0;
      at_start += clear == 0;
      one_after += clear == 1;
      two_after += clear == 2;
      later += clear > 2;
    }

    checker.note(label + ": clears " + std::to_string(before) + " before the start, " + std::to_string(at_start) +
                 " at it, " + std::to_string(one_after) + " one after, " + std::to_string(two_after) +
                 " two after, " + std::to_string(later) + " later");
    checker.check(before && at_start && one_after && two_after && later,
                  label + ": the sweep has clears before, at, one and two after, and later than the start");
    int missed = 0;
    for (int target = sweep.first; target <= sweep.last; ++target) missed += offsets.count(target) == 0;
    checker.check(missed == 0, label + ": a clear at every cycle from " + std::to_string(sweep.first) + " to " +
                                   std::to_string(sweep.last) + " around the start (" + std::to_string(missed) +
                                   " missed)");
  }

  // A verification started in the same way runs through the state
  if (only_kind < 0 || only_kind == int(Kind::kVerify)) {
    uint64_t start = 0;
    uint64_t refill = 0;
    int clear = 0;
    if (trials.survey(Kind::kVerify, start, refill) &&
        checker.check(start + kVerifyClear > refill, "B-233 ECDSA_VERIFY: words offered after the fetch") &&
        trials.run_case(Kind::kVerify, start + kVerifyClear - refill, clear, false)) {
      checker.check(clear > 0, "B-233 ECDSA_VERIFY: the state is still set when the verification starts");
    }
  }
  return trials.bench.finish();
}

}  // namespace ipk
