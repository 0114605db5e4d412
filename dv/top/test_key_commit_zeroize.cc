// A zeroize of a key writer's slot aimed at the cycle in which the writer commits its key
#include <vector>

#include "bench.h"
#include "slot_watch.h"

namespace ipk {

namespace {

constexpr uint8_t kCurve = kCurveB233;
constexpr int kSlot = 1;
constexpr int kSpareSlot = 30;
constexpr uint8_t kUsage = IPK_DESC_FLAG_USAGE_SIGN;

bool becomes_pending(const SlotChange& c) { return c.after.pending && !c.before.pending; }
bool leaves_pending(const SlotChange& c) { return c.before.pending && !c.after.pending; }

class CommitBench {
 public:
  CommitBench(int argc, char** argv, uint64_t seed)
      : bench(argc, argv, seed), h(bench.h), engine(bench.engine), access(h.context()), watch(h, access) {}

  TopBench bench;
  Harness<Top>& h;
  Engine<Top>& engine;
  ModelAccess access;
  SlotWatch watch;

  // Register write offered from the next cycle, with no delay on any channel
  void write_now(uint16_t address, uint32_t data) {
    h.registers.timing.address_delay_max = 0;
    h.registers.timing.data_delay_max = 0;
    h.registers.start_write(address, data);
  }

  void zeroize_now(int slot) {
    write_now(IPK_KEY_CMD, IPK_KEY_CMD_ZEROIZE_SLOT << IPK_KEY_CMD_CMD_SHIFT | uint32_t(slot) << IPK_KEY_CMD_SLOT_SHIFT);
  }

  void settle(const std::string& what) {
    h.wait_until([&] { return !h.registers.write_open(); }, 1000, what + ": zeroize write answered");
    h.registers.timing = RegisterTiming();
    h.wait_until([&] { return !(h.read(IPK_STATUS) & IPK_STATUS_SWEEP); }, 4000, what + ": sweep ends");
  }

  // Cycles from the start of a zeroize write to the edge that clears the slot
  int measure_latency(const std::string& what) {
    uint64_t fired = h.cycle();
    size_t seen = watch.changes[kSpareSlot].size();
    zeroize_now(kSpareSlot);
    predict_zeroize(engine.slots, 1u << kSpareSlot, {});
    h.wait_until([&] { return watch.changes[kSpareSlot].size() > seen; }, 1000, what + ": slot cleared");
    settle(what);
    if (watch.changes[kSpareSlot].size() <= seen) return -1;
    return static_cast<int>(watch.changes[kSpareSlot][seen].cycle - fired);
  }
};

}  // namespace

// A survey key generation gives the cycle of the commit, counted from the edge that makes the
// slot PENDING. Key generations into the same slot then get a zeroize of the slot one cycle
// before the commit, in the cycle of the commit, and one cycle after it. The entropy port
// offers a word in every cycle and bit 8 of every word is clear, so every candidate of B-233 is
// accepted at once and the runs repeat their timing.
int test_key_commit_zeroize(int argc, char** argv, const Options& options) {
  CommitBench cb(argc, argv, options.seed);
  TopBench& bench = cb.bench;
  auto& h = cb.h;
  Checker& checker = h.checker;
  Engine<Top>& engine = cb.engine;
  SlotWatch& watch = cb.watch;

  h.entropy.valid_rate = 1.0;
  h.entropy.filter = [](uint32_t word) { return word & ~(1u << 8); };
  h.reset();
  bench.standard_setup(1, 1);
  h.wait_until([&] { return !(h.read(IPK_STATUS) & IPK_STATUS_SWEEP); }, 4000, "reset sweep ends");

  int latency = cb.measure_latency("first latency");
  int again = cb.measure_latency("second latency");
  if (!checker.check(latency > 0 && latency == again,
                     "zeroize latency " + std::to_string(latency) + " and " + std::to_string(again) + " cycles agree")) {
    return bench.finish();
  }
  std::printf("     zeroize latency %d cycles\n", latency);

  // Survey
  uint64_t from = h.cycle();
  int survey = engine.submit(0, bench.key_gen(0, kCurve, kSlot, kUsage));
  engine.doorbell(0);
  engine.wait_all(400000, 64);
  SlotChange reserved{};
  SlotChange committed{};
  bool found = watch.first(kSlot, from, becomes_pending, reserved) && watch.first(kSlot, from, leaves_pending, committed);
  if (!checker.check(engine.jobs[survey].record.status == IPK_STATUS_OK && found && committed.after.valid &&
                         committed.after.gen == uint8_t(reserved.after.gen + 1),
                     "survey key generation OK, its slot PENDING and then VALID one GEN later")) {
    return bench.finish();
  }
  uint64_t commit_offset = committed.cycle - reserved.cycle;
  checker.check(watch.agrees_with_register(kSlot), "sampled slot state agrees with KEY_META");
  std::printf("     commit %llu cycles after the reservation\n", static_cast<unsigned long long>(commit_offset));

  struct Aim {
    int offset;
    const char* name;
  };
  const Aim aims[] = {{-1, "zeroize one cycle before the commit"},
                      {0, "zeroize in the cycle of the commit"},
                      {1, "zeroize one cycle after the commit"}};
  for (const Aim& aim : aims) {
    std::string what = aim.name;
    from = h.cycle();
    int job = engine.submit(0, bench.key_gen(0, kCurve, kSlot, kUsage));
    engine.doorbell(0);
    SlotChange pending{};
    if (!h.wait_until([&] { return watch.first(kSlot, from, becomes_pending, pending); }, 100000,
                      what + ": slot PENDING")) {
      break;
    }
    uint8_t gen = pending.after.gen;
    uint64_t when = pending.cycle + commit_offset - uint64_t(latency) + uint64_t(int64_t(aim.offset));
    if (!checker.check(when >= h.cycle(), what + ": the zeroize can be started in time")) break;
    while (h.cycle() < when) h.tick();

    // A writer cut off before its commit never makes its key VALID. One whose commit meets the
    // zeroize, or came before it, has committed, and both end KEY_POLICY.
    JobEntry& entry = engine.jobs[job];
    ZeroizeStage stage = aim.offset < 0 ? ZeroizeStage::kRunning : ZeroizeStage::kCommitted;
    std::vector<ZeroizeJob> open = {{&entry.descriptor, &entry.prediction, stage}};
    predict_zeroize(engine.slots, 1u << kSlot, open);
    checker.check(entry.prediction.status == Status::kKeyPolicy && entry.prediction.also.empty(),
                  what + ": model predicts KEY_POLICY alone");
    cb.zeroize_now(kSlot);
    cb.settle(what);
    engine.wait_all(200000, 64);
    checker.check(entry.done && entry.record.status == IPK_STATUS_KEY_POLICY && entry.record.result_words == 0,
                  what + ": writer ends KEY_POLICY with no result");

    // What the slot went through from PENDING on, edge by edge
    std::vector<SlotChange> seen;
    for (const SlotChange& change : watch.changes[kSlot]) {
      if (change.cycle > pending.cycle) seen.push_back(change);
    }
    SlotView empty_one{false, false, uint8_t(gen + 1)};
    SlotView empty_two{false, false, uint8_t(gen + 2)};
    SlotView valid_one{true, false, uint8_t(gen + 1)};
    bool path = false;
    if (aim.offset < 0) {
      path = seen.size() == 1 && seen[0].after == empty_one;
    } else if (aim.offset == 0) {
      path = seen.size() == 1 && seen[0].after == empty_two;
    } else {
      path = seen.size() == 2 && seen[0].after == valid_one && seen[1].after == empty_two &&
             seen[1].cycle == seen[0].cycle + 1;
    }
    std::string trail;
    for (const SlotChange& change : seen) {
      trail += " +" + std::to_string(change.cycle - pending.cycle) + (change.after.valid ? " VALID" : "") +
               (change.after.pending ? " PENDING" : "") + " GEN " + std::to_string(change.after.gen - gen);
    }
    checker.check(path, what + ": slot from PENDING at GEN g went" + trail);
    checker.note(what + ": slot from PENDING at GEN g went" + trail);
    if (aim.offset == 0) {
      checker.check(!seen.empty() && seen[0].cycle == pending.cycle + commit_offset,
                    what + ": commit and zeroize in the survey's commit cycle");
    }
    checker.check(h.read(IPK_KEY_META(kSlot)) == engine.slots[kSlot].meta(), what + ": KEY_META against the model");
    checker.check(watch.agrees_with_register(kSlot), what + ": sampled slot state agrees with KEY_META");

    // The slot is empty, so a signature with it ends KEY_POLICY
    int bits = bench.digest_bits(kCurve);
    int signer = engine.submit(0, bench.sign(0, kCurve, bench.random.bits(bits), bits, Bn(0), kSlot));
    engine.doorbell(0);
    engine.wait_all(200000, 64);
    checker.check(engine.jobs[signer].done && engine.jobs[signer].record.status == IPK_STATUS_KEY_POLICY,
                  what + ": signature with the slot ends KEY_POLICY");
  }
  return bench.finish();
}

}  // namespace ipk
