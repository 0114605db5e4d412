// Ring resets aimed at each cycle around a job's completion record, and the slot of a key writer so discarded
#include <cstring>
#include <vector>

#include "aimed_run.h"

namespace ipk {

namespace {

constexpr uint8_t kCurve = kCurveB233;
constexpr uint8_t kUsage = IPK_DESC_FLAG_USAGE_SIGN;
constexpr int kFirstSlot = 4;

// Four rings run one job each, on their own cores, with doorbells kStagger cycles apart, so that
// one run takes four offsets and the test fits its time. The end of one job and its ring reset
// are over long before the next job ends, while the later jobs are in their ladders and leave the
// memory port alone, so we expect each ring to keep its survey timing.
constexpr int kRings = 4;
constexpr uint64_t kStagger = 400;

// RESET offsets from the survey's record AW: the point multiplications cover the core's last
// cycles, the result write and the record, the key loads the result write and the record
constexpr int kAfter = 4;
constexpr int kBeforePointMul = 43;
constexpr int kBeforeKeyLoad = 27;

enum class Kind { kPointMul, kKeyLoad };
const char* const kKindNames[] = {"B-233 POINT_MUL", "B-233 KEY_LOAD"};

struct RingRun {
  int offset = 0;
  uint64_t performed = 0;
  uint64_t answered = 0;
  BurstTimes record;
  BurstTimes result;
};

class ResetTrials {
 public:
  ResetTrials(int argc, char** argv, uint64_t seed) : bench(argc, argv, seed), seed_(seed) {}

  TopBench bench;

  // Survey cycles of each ring's result and record AW, counted from the first doorbell's response
  uint64_t result_at[kRings] = {};
  uint64_t record_at[kRings] = {};

  std::string at(uint64_t cycle) const { return "+" + std::to_string(cycle - base_); }
  uint64_t base() const { return base_; }

  // One job on every ring, ring r's doorbell answered at base + r kStagger
  void start(Kind kind) {
    restart(bench, seed_, kRings);
    auto& h = bench.h;
    const Curve& curve = bench.curve(kCurve);
    for (int ring = 0; ring < kRings; ++ring) {
      Bn scalar = bench.random.nonzero_below(curve.order());
      Descriptor d = kind == Kind::kPointMul
                         ? bench.point_mul(0, kCurve, curve.mul_generator(Bn(7 + ring)), scalar)
                         : bench.key_load(0, kCurve, kFirstSlot + ring, scalar, kUsage);
      jobs_[ring] = bench.engine.submit(ring, d);
    }
    uint64_t doorbell_cycles = 0;
    for (int ring = 0; ring < kRings; ++ring) {
      if (ring) {
        while (h.cycle() + doorbell_cycles < base_ + ring * kStagger) h.tick();
      }
      uint64_t rung = h.cycle();
      bench.engine.doorbell(ring);
      if (!ring) {
        base_ = h.cycle();
        doorbell_cycles = base_ - rung;
      }
      h.checker.check(h.cycle() == base_ + ring * kStagger, "doorbell of ring " + std::to_string(ring) + " on time");
    }
  }

  BurstTimes records(int ring) const {
    const RingConfig& config = bench.engine.ring_config(ring);
    return write_bursts(bench.h, config.cq_base, 2 * bench.engine.entries(ring), base_);
  }

  BurstTimes results(int ring) const {
    const Descriptor& d = bench.engine.jobs[jobs_[ring]].descriptor;
    return write_bursts(bench.h, d.result_addr, bench.engine.result_length(d), base_);
  }

  // Undisturbed jobs: records and results as the model predicts, and their cycles
  bool survey(Kind kind) {
    auto& h = bench.h;
    std::string what = std::string(kKindNames[int(kind)]) + " survey";
    start(kind);
    h.wait_until([&] { return records(kRings - 1).found; }, 200000, what + ": last record written");
    h.idle(50);
    bool ok = true;
    for (int ring = 0; ring < kRings; ++ring) {
      bench.engine.collect(ring);
      const JobEntry& entry = bench.engine.jobs[jobs_[ring]];
      result_at[ring] = results(ring).first - base_;
      record_at[ring] = records(ring).first - base_;
      h.checker.note(what + ": ring " + std::to_string(ring) + " result AW at " + at(results(ring).first) +
                     ", record AW at " + at(records(ring).first));
      ok &= h.checker.check(entry.done && entry.record.status == IPK_STATUS_OK,
                            what + ": ring " + std::to_string(ring) + " job ends OK");
    }
    for (int ring = 1; ring < kRings; ++ring) {
      ok &= h.checker.check(record_at[ring] > record_at[ring - 1] + 100,
                            what + ": records of rings " + std::to_string(ring - 1) + " and " + std::to_string(ring) +
                                " more than 100 cycles apart");
    }
    return ok;
  }

  // One run from reset with a RESET of ring r offered at offsets[r] cycles from its survey record
  void run(Kind kind, const int (&offsets)[kRings], RingRun (&runs)[kRings]) {
    auto& h = bench.h;
    start(kind);
    for (int ring = 0; ring < kRings; ++ring) {
      runs[ring].offset = offsets[ring];
      uint64_t when = base_ + uint64_t(int64_t(record_at[ring]) + offsets[ring]);
      h.checker.check(h.cycle() <= when, "RESET of ring " + std::to_string(ring) + " can be offered in time");
      while (h.cycle() < when) h.tick();
      write_at_once(h, IPK_RING(ring) + IPK_RING_CTRL, IPK_RING_CTRL_RESET, "RESET of ring " + std::to_string(ring));
      runs[ring].performed = h.registers.write_performed();
      runs[ring].answered = h.registers.write_answered();
    }
    for (int ring = 0; ring < kRings; ++ring) {
      h.wait_until([&] { return !(h.read(IPK_RING(ring) + IPK_RING_STATE) & IPK_RING_STATE_RESETTING); }, 200000,
                   "RESETTING of ring " + std::to_string(ring) + " clears");
    }
    h.idle(200);
    h.wait_until([&] { return h.bus.idle(); }, 2000, "memory port idle");
    for (int ring = 0; ring < kRings; ++ring) {
      runs[ring].record = records(ring);
      runs[ring].result = results(ring);
      check_ring(kind, ring, runs[ring]);
    }
    if (kind == Kind::kKeyLoad) check_slots(runs);
  }

 private:
  std::string name(Kind kind, int ring, int offset) const {
    return std::string(kKindNames[int(kind)]) + " in ring " + std::to_string(ring) + ", RESET offered at record " +
           (offset >= 0 ? "+" : "") + std::to_string(offset);
  }

  void check_ring(Kind kind, int ring, const RingRun& run) {
    auto& h = bench.h;
    Checker& checker = h.checker;
    Engine<Top>& engine = bench.engine;
    JobEntry& entry = engine.jobs[jobs_[ring]];
    std::string where = name(kind, ring, run.offset);
    std::string times = "performed " + at(run.performed) + ", answered " + at(run.answered);

    // Nothing of the discarded job starts on the bus once the RESET has been answered
    bool record_late = run.record.found && run.record.last > run.answered;
    if (!checker.check(!record_late, where + ": no record of the ring after the RESET's response")) {
      checker.note("case: " + where + " (" + times + "); expected no record AW after " + at(run.answered) +
                   "; observed record AW at " + at(run.record.last));
    }
    bool result_late = run.result.found && run.result.begun > run.answered;
    if (!checker.check(!result_late, where + ": no result write begun after the RESET's response")) {
      checker.note("case: " + where + " (" + times + "); expected no result write begun after " + at(run.answered) +
                   "; observed result AW at " + at(run.result.first));
    }
    checker.check(run.record.count <= 1, where + ": at most one record");

    // Ring 0's run is its survey up to the cycle before its RESET is offered, so whatever went
    // out earlier in the survey goes out at the same cycle. The later rings have seen the
    // resets of the rings before them, which the specification lets move their timing, so for
    // them a move is only reported, as an aim that missed.
    bool result_due = run.performed > base_ + result_at[ring];
    bool record_due = run.performed > base_ + record_at[ring];
    bool repeats = (!result_due || (run.result.found && run.result.first == base_ + result_at[ring])) &&
                   (!record_due || (run.record.found && run.record.first == base_ + record_at[ring]));
    if (ring == 0) {
      checker.check(repeats, where + ": result and record at the survey's cycles");
    } else if (!repeats) {
      checker.note(where + ": result or record away from the survey's cycle, so the aim moved");
    }

    // Ring registers as a ring reset leaves them
    uint16_t at_ring = IPK_RING(ring);
    uint32_t pointers[] = {h.read(at_ring + IPK_RING_HEAD), h.read(at_ring + IPK_RING_TAIL),
                           h.read(at_ring + IPK_RING_CQ_HEAD), h.read(at_ring + IPK_RING_CQ_TAIL)};
    bool zero = true;
    for (uint32_t pointer : pointers) zero &= pointer == 0;
    if (!checker.check(zero, where + ": RING_HEAD, RING_TAIL, RING_CQ_HEAD and RING_CQ_TAIL 0")) {
      checker.note("case: " + where + " (" + times + "); expected pointers 0; observed RING_CQ_TAIL " +
                   std::to_string(pointers[3]));
    }
    checker.check(h.read(at_ring + IPK_RING_STATE) == 0 && h.read(at_ring + IPK_RING_CTRL) == 0,
                  where + ": RING_STATE and RING_CTRL 0");
    checker.check((h.read(IPK_IRQ_STATUS) & (1u << ring)) == 0, where + ": IRQ_STATUS bit of the ring cleared");

    // The queue holds the record that went out, and nothing else
    const RingConfig& config = engine.ring_config(ring);
    std::vector<uint64_t> queue = h.memory.get(config.cq_base, 2 * engine.entries(ring));
    bool rest_zero = true;
    for (size_t i = 2; i < queue.size(); ++i) rest_zero &= queue[i] == 0;
    checker.check(rest_zero, where + ": queue entries past the first untouched");
    if (run.record.found) {
      Completion record = Completion::decode(queue[0], queue[1]);
      checker.check(record.index == entry.index && record.tag == entry.expected_tag && record.phase &&
                        record.status == IPK_STATUS_OK && record.reserved_zero,
                    where + ": written record has INDEX, TAG, PHASE 1 and OK");
      std::string why;
      bool good = check_result(entry.prediction,
                               h.memory.get(entry.descriptor.result_addr, engine.result_length(entry.descriptor)),
                               &engine.slots, why);
      checker.check(good, where + ": result of the written record " + why);
    } else {
      checker.check(queue[0] == 0 && queue[1] == 0, where + ": no record in the queue");
    }
  }

  // A writer whose record went out keeps its key. One discarded before its record has wiped its
  // slot, so a signature with the slot ends KEY_POLICY.
  void check_slots(const RingRun (&runs)[kRings]) {
    auto& h = bench.h;
    Checker& checker = h.checker;
    Engine<Top>& engine = bench.engine;
    int signers[kRings];
    for (int ring = 0; ring < kRings; ++ring) {
      int slot = kFirstSlot + ring;
      std::string where = name(Kind::kKeyLoad, ring, runs[ring].offset) + ": slot " + std::to_string(slot);
      uint32_t meta = h.read(IPK_KEY_META(slot));
      if (runs[ring].record.found) {
        checker.check(meta == engine.slots[slot].meta(), where + " holds the loaded key's metadata");
      } else {
        if (!checker.check((meta & ~IPK_KEY_META_GEN_MASK) == 0, where + " empty without a record")) {
          char text[16];
          std::snprintf(text, sizeof(text), "0x%08x", meta);
          checker.note("case: " + where + "; expected the slot empty; observed KEY_META " + text);
        }
        uint8_t gen = uint8_t((meta & IPK_KEY_META_GEN_MASK) >> IPK_KEY_META_GEN_SHIFT);
        engine.slots[slot] = KeySlot();
        engine.slots[slot].gen = gen;
      }
      engine.forget_ring(ring);
      engine.enable_ring(ring);
      int bits = bench.digest_bits(kCurve);
      signers[ring] = engine.submit(ring, bench.sign(0, kCurve, bench.random.bits(bits), bits, Bn(0), slot));
    }
    for (int ring = 0; ring < kRings; ++ring) engine.doorbell(ring);
    engine.wait_all(400000, 256);
    for (int ring = 0; ring < kRings; ++ring) {
      bool written = runs[ring].record.found;
      uint8_t expected = written ? IPK_STATUS_OK : IPK_STATUS_KEY_POLICY;
      const JobEntry& reader = engine.jobs[signers[ring]];
      std::string where = name(Kind::kKeyLoad, ring, runs[ring].offset) + ": later signature with slot " +
                          std::to_string(kFirstSlot + ring);
      if (!checker.check(reader.done && reader.record.status == expected,
                         where + " ends " + status_name(Status(expected)))) {
        checker.note("case: " + where + "; expected " + status_name(Status(expected)) + "; observed " +
                     status_name(Status(reader.record.status)));
      }
      checker.check(!written || reader.prediction.check == ResultCheck::kSignature,
                    where + " checked against the loaded key's Q");
    }
  }

  uint64_t seed_;
  uint64_t base_ = 0;
  int jobs_[kRings] = {};
};

}  // namespace

// For point multiplications and then key loads, a survey run gives the cycle of each ring's
// record. Each later run starts from reset, repeats the survey and offers a RING_CTRL.RESET of
// each ring at its own cycle of a window around that ring's record. The checks hold at any
// timing, because they compare the bus with the cycle in which that run's RESET was answered.
int test_reset_record(int argc, char** argv, const Options& options) {
  ResetTrials trials(argc, argv, options.seed);
  Checker& checker = trials.bench.h.checker;

  // +kind=K +offset=N repeats one run with the RESET of every ring N cycles from its record
  int only_kind = -1;
  int only_offset = 0;
  for (int i = 1; i < argc; ++i) {
    if (!std::strncmp(argv[i], "+kind=", 6)) only_kind = std::atoi(argv[i] + 6);
    if (!std::strncmp(argv[i], "+offset=", 8)) only_offset = std::atoi(argv[i] + 8);
  }

  for (Kind kind : {Kind::kPointMul, Kind::kKeyLoad}) {
    if (only_kind >= 0 && only_kind != int(kind)) continue;
    std::string label = kKindNames[int(kind)];
    if (!trials.survey(kind)) continue;
    int first = -(kind == Kind::kPointMul ? kBeforePointMul : kBeforeKeyLoad);
    int with_record[kRings] = {};
    int without_record[kRings] = {};
    for (int offset = first; offset <= kAfter; offset += kRings) {
      int offsets[kRings];
      for (int ring = 0; ring < kRings; ++ring) offsets[ring] = only_kind >= 0 ? only_offset : offset + ring;
      RingRun runs[kRings];
      trials.run(kind, offsets, runs);
      for (int ring = 0; ring < kRings; ++ring) {
        const RingRun& run = runs[ring];
        run.record.found ? ++with_record[ring] : ++without_record[ring];
        checker.note(label + " in ring " + std::to_string(ring) + ": RESET offered at record " +
                     std::to_string(run.offset) + ", answered at record " +
                     std::to_string(int64_t(run.answered - trials.base()) - int64_t(trials.record_at[ring])) +
                     ", record " + (run.record.found ? "written" : "none") + ", result " +
                     (run.result.found ? "written" : "none"));
      }
      if (only_kind >= 0) break;
    }

    // Every ring's window reaches from resets that discard the record to ones that come after it
    for (int ring = 0; ring < kRings && only_kind < 0; ++ring) {
      checker.check(with_record[ring] > 0 && without_record[ring] > 0,
                    label + " in ring " + std::to_string(ring) + ": the window holds runs with and without the record (" +
                        std::to_string(with_record[ring]) + " and " + std::to_string(without_record[ring]) + ")");
    }
  }
  return trials.bench.finish();
}

}  // namespace ipk
