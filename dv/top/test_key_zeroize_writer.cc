// Key writers whose slots are zeroized in the cycles around their dispatch after a sweep
#include <map>
#include <vector>

#include "bench.h"

namespace ipk {

namespace {

constexpr uint8_t kCurve = kCurveB233;
constexpr int kOtherSlot = 31;

// A key sweep covers 32 slots at 17 cycles a slot
constexpr uint64_t kSweepCycles = 32 * 17;
// Offsets of the second command count from the response of the first zeroize-all
constexpr uint64_t kFirstOffset = kSweepCycles - 8;
constexpr uint64_t kLastOffset = kSweepCycles + 1200;
// Full runs after the boundary: the first cycles after the reservation, and one in which the
// writer runs on its core
const uint64_t kAfterBoundary[] = {0, 1, 2, 3, 4, 40};

// The second command: a zeroize of the writer's slot, or a zeroize of an unused slot, whose sweep
// holds back any reservation, and then a zeroize-all a few cycles later
enum class Command { kSlot, kBehindOtherSlot };

struct Series {
  Command command;
  int ring;
  int slot;
  uint8_t opcode;
  uint8_t usage;
  const char* name;
};

const Series kSeries[] = {
    {Command::kBehindOtherSlot, 0, 5, IPK_OP_KEY_GEN, IPK_DESC_FLAG_USAGE_SIGN,
     "KEY_GEN to slot 5, zeroize of slot 31 then zeroize-all"},
    {Command::kSlot, 1, 12, IPK_OP_KEY_LOAD, IPK_DESC_FLAG_USAGE_SIGN | IPK_DESC_FLAG_USAGE_ECDH,
     "KEY_LOAD to slot 12, zeroize of slot 12"},
};

class WriterTrials {
 public:
  WriterTrials(int argc, char** argv, uint64_t seed) : bench(argc, argv, seed), seed_(seed) {
    // A failed design assertion is counted here and ends no run, so every run reports
    bench.h.context().errorLimit(1000000);
  }

  TopBench bench;

  // One run from reset; returns whether the writer's slot was PENDING for it at the zeroize. A
  // probe stops once that is known. A full run also checks the writer's completion, its slot,
  // a signature with the slot, and that no design assertion fired.
  bool run(const Series& series, uint64_t offset, bool full) {
    auto& h = bench.h;
    Checker& checker = h.checker;
    Engine<Top>& engine = bench.engine;
    std::string where = std::string(series.name) + " at +" + std::to_string(offset);
    int errors = h.context().errorCount();

    // Same stimulus and bus timing in every run up to the second command
    h.registers.timing = RegisterTiming{0, 0, 1.0};
    h.reset();
    h.reseed(seed_);
    engine.forget_all();
    bench.random = Random(seed_ ^ 0x77726974);
    bench.standard_setup(1, 2, 4);
    h.wait_until([&] { return !(h.read(IPK_STATUS) & IPK_STATUS_SWEEP); }, 4000, where + ": reset sweep ends");

    h.write(IPK_KEY_CMD, IPK_KEY_CMD_ZEROIZE_ALL << IPK_KEY_CMD_CMD_SHIFT);
    engine.slots.zeroize_all();
    uint64_t base = h.cycle();
    uint8_t gen_before = engine.slots[series.slot].gen;
    const Curve& curve = bench.curve(kCurve);
    Descriptor d = series.opcode == IPK_OP_KEY_GEN
                       ? bench.key_gen(0, kCurve, series.slot, series.usage)
                       : bench.key_load(0, kCurve, series.slot, bench.random.nonzero_below(curve.order()), series.usage);
    int writer = engine.submit(series.ring, d);
    checker.check(engine.jobs[writer].prediction.status == Status::kOk, where + ": writer predicted OK before the zeroize");
    engine.doorbell(series.ring);
    if (!checker.check(h.cycle() < base + offset, where + ": writer submitted before the second command")) return false;
    h.idle(base + offset - h.cycle());

    // The second command, then the slot and STATUS read while its sweep runs
    if (series.command == Command::kBehindOtherSlot) {
      h.write(IPK_KEY_CMD, IPK_KEY_CMD_ZEROIZE_SLOT << IPK_KEY_CMD_CMD_SHIFT | uint32_t(kOtherSlot) << IPK_KEY_CMD_SLOT_SHIFT);
    }
    uint32_t cleared = ~0u;
    if (series.command == Command::kSlot) {
      h.write(IPK_KEY_CMD, IPK_KEY_CMD_ZEROIZE_SLOT << IPK_KEY_CMD_CMD_SHIFT | uint32_t(series.slot) << IPK_KEY_CMD_SLOT_SHIFT);
      cleared = 1u << series.slot;
    } else {
      h.write(IPK_KEY_CMD, IPK_KEY_CMD_ZEROIZE_ALL << IPK_KEY_CMD_CMD_SHIFT);
    }
    uint32_t seen = h.read(IPK_KEY_META(series.slot));
    checker.check(h.read(IPK_STATUS) & IPK_STATUS_SWEEP, where + ": slot read while the zeroize sweep runs");

    // No reservation is taken during a sweep, so GEN tells whether the writer's reservation came
    // before the zeroize or in its cycle (GEN + 2), or not (GEN + 1)
    std::string slot = where + ": slot " + std::to_string(series.slot);
    uint32_t gen = (seen & IPK_KEY_META_GEN_MASK) >> IPK_KEY_META_GEN_SHIFT;
    checker.check((seen & ~IPK_KEY_META_GEN_MASK) == 0, slot + " empty during the sweep");
    checker.check(gen == uint8_t(gen_before + 1u) || gen == uint8_t(gen_before + 2u),
                  slot + " GEN " + std::to_string(gen) + " counts the zeroize, or the reservation and the zeroize");
    bool pending = gen == uint8_t(gen_before + 2u);

    // A writer whose slot is not PENDING for it may be staged, held by the sweep or waiting for
    // ipk_keys to take its reservation, and every one of these goes ahead after the sweep
    JobEntry& job = engine.jobs[writer];
    std::vector<ZeroizeJob> open = {{&job.descriptor, &job.prediction, pending ? ZeroizeStage::kRunning : ZeroizeStage::kWaiting}};
    predict_zeroize(engine.slots, cleared, open);
    Status expected = pending ? Status::kKeyPolicy : Status::kOk;
    checker.check(job.prediction.status == expected && job.prediction.also.empty(),
                  where + ": model predicts " + status_name(expected) + " alone");
    if (!full) {
      checker.check(h.context().errorCount() == errors, where + ": no design assertion fired up to the probe's end");
      return pending;
    }
    checker.note(where + ": slot " + (pending ? "PENDING" : "not PENDING") + " at the zeroize");

    // The writer completes, and the slot agrees with its status
    engine.wait_all(200000);
    h.wait_until([&] { return !(h.read(IPK_STATUS) & IPK_STATUS_SWEEP); }, 4000, where + ": sweep ends");
    checker.check(job.done && job.record.status == static_cast<uint8_t>(expected),
                  where + ": writer ends " + status_name(expected));
    uint32_t meta = h.read(IPK_KEY_META(series.slot));
    checker.check(meta == engine.slots[series.slot].meta(), slot + " metadata after the writer");
    checker.check(bool(meta & IPK_KEY_META_VALID) == (job.record.status == IPK_STATUS_OK),
                  slot + " VALID exactly when its writer ended OK");

    // A signature with the slot verifies against the Q that the writer returned, or ends KEY_POLICY
    int bits = bench.digest_bits(kCurve);
    int signer = engine.submit(series.ring, bench.sign(0, kCurve, bench.random.bits(bits), bits, Bn(0), series.slot));
    engine.doorbell(series.ring);
    engine.wait_all(200000);
    const JobEntry& signed_job = engine.jobs[signer];
    uint8_t sign_status = pending ? IPK_STATUS_KEY_POLICY : IPK_STATUS_OK;
    checker.check(signed_job.done && signed_job.record.status == sign_status,
                  where + ": signature with the slot ends " + status_name(static_cast<Status>(sign_status)));
    checker.check(pending || signed_job.prediction.check == ResultCheck::kSignature,
                  where + ": signature checked by OpenSSL against the returned Q");
    checker.check(h.context().errorCount() == errors, where + ": no design assertion fired");
    return pending;
  }

 private:
  uint64_t seed_;
};

// First offset at which the writer's slot was already PENDING at the zeroize, by an exponential
// and then a binary search over probes. The stage can only move from not PENDING to PENDING as
// the offset grows, because nothing before the command depends on the offset.
uint64_t find_boundary(WriterTrials& trials, const Series& series, std::map<uint64_t, bool>& probes) {
  auto probe = [&](uint64_t offset) {
    auto found = probes.find(offset);
    if (found == probes.end()) found = probes.emplace(offset, trials.run(series, offset, false)).first;
    return found->second;
  };
  uint64_t low = kFirstOffset;
  if (probe(low)) return low;
  uint64_t step = 1;
  uint64_t high = low + step;
  while (!probe(high)) {
    low = high;
    step *= 2;
    if (low >= kLastOffset) return 0;
    high = std::min(low + step, kLastOffset);
  }
  while (high - low > 1) {
    uint64_t middle = low + (high - low) / 2;
    if (probe(middle)) {
      high = middle;
    } else {
      low = middle;
    }
  }
  return high;
}

}  // namespace

// For each series, probes find the first offset of the second command at which the writer's
// slot was already PENDING. Full runs at the offset before it, where the writer may wait for its
// reservation, and at offsets after it check the writer's status, its slot and a signature.
// The runs before the boundaries go first, so that they report whatever the later ones do.
int test_key_zeroize_writer(int argc, char** argv, const Options& options) {
  WriterTrials trials(argc, argv, options.seed);
  Checker& checker = trials.bench.h.checker;
  constexpr int kSeriesCount = sizeof(kSeries) / sizeof(kSeries[0]);

  // +series=S +offset=N repeats one full run, to reproduce a failure
  int only_series = 0;
  uint64_t only_offset = 0;
  for (int i = 1; i < argc; ++i) {
    if (!std::strncmp(argv[i], "+series=", 8)) only_series = std::atoi(argv[i] + 8);
    if (!std::strncmp(argv[i], "+offset=", 8)) only_offset = std::strtoull(argv[i] + 8, nullptr, 0);
  }
  if (only_offset) {
    if (checker.check(only_series >= 0 && only_series < kSeriesCount, "+series names a series")) {
      trials.run(kSeries[only_series], only_offset, true);
    }
    return trials.bench.finish();
  }
  std::map<uint64_t, bool> probes[kSeriesCount];
  uint64_t boundary[kSeriesCount] = {};
  for (int s = 0; s < kSeriesCount; ++s) {
    boundary[s] = find_boundary(trials, kSeries[s], probes[s]);
    std::string label = kSeries[s].name;
    if (!checker.check(boundary[s] > kFirstOffset, label + ": slot not PENDING at the first offset, PENDING by +" +
                                                       std::to_string(kLastOffset))) {
      boundary[s] = 0;
      continue;
    }
    checker.note(label + ": PENDING at the zeroize from +" + std::to_string(boundary[s]) + " (" +
                 std::to_string(probes[s].size()) + " probes)");
    checker.check(boundary[s] + 1 >= kSweepCycles, label + ": not reserved while the first sweep runs");
  }

  for (int s = 0; s < kSeriesCount; ++s) {
    if (!boundary[s]) continue;
    checker.check(!trials.run(kSeries[s], boundary[s] - 1, true), std::string(kSeries[s].name) + ": full run repeats its probe");
  }
  for (int s = 0; s < kSeriesCount; ++s) {
    if (!boundary[s]) continue;
    for (uint64_t after : kAfterBoundary) {
      checker.check(trials.run(kSeries[s], boundary[s] + after, true), std::string(kSeries[s].name) + " at +" +
                                                                           std::to_string(boundary[s] + after) +
                                                                           ": slot PENDING past the boundary");
    }
  }
  return trials.bench.finish();
}

}  // namespace ipk
