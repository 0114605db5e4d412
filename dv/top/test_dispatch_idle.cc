// No core stays idle while a job is staged for it, with long secret jobs among short verifications
#include <algorithm>
#include <vector>

#include "bench.h"

namespace ipk {

namespace {

// Cycles a core may stay idle while one of its banks holds a fully staged job that it has not
// run yet. This covers the dispatcher's scan of the job table, the dispatch transfer and the
// core's start. The bound is our reading of the scheduler's dispatch rule.
constexpr uint64_t kDispatchBound = 64;

constexpr uint64_t kTargetCycles = 80000;
constexpr int kBankWords = 128;
constexpr int kJobWordAddress = 0;
constexpr int kOperandAddress = 60;

// Banks and cores seen through the staging RAM and the job controller's busy
class DispatchWatch {
 public:
  struct Expected {
    int job;
    uint64_t job_word;
    std::vector<uint64_t> operands;
  };

  struct Span {
    int core;
    int job;
    uint64_t staged;
    uint64_t start;
    uint64_t end;
  };

  DispatchWatch(Harness<Top>& h, const ModelAccess& access) : checker_(h.checker) {
    for (int core = 0; core < kCores; ++core) {
      busy_[core] = access.find(core_scope(core, "u_proto"), "busy_o");
      ram_[core] = access.find(core_scope(core, "u_proto.u_stage.u_ram"), "storage");
      checker_.check(busy_[core] && ram_[core], "core " + std::to_string(core) + ": busy and staging RAM are public");
    }
    h.after_edge.push_back([this](const Top&, uint64_t cycle) { sample(cycle); });
  }

  std::vector<Expected> expected;
  std::vector<Span> spans;
  uint64_t longest_idle[kCores] = {};
  uint64_t longest_idle_while_queued = 0;
  int violations = 0;
  int unmatched_starts = 0;

 private:
  enum class BankState { kFree, kStaging, kStaged, kStarted };

  struct Bank {
    BankState state = BankState::kFree;
    uint64_t staged_at = 0;
    int job = -1;
  };

  // The staged job whose job word and whole operand block are in the bank
  int staged_job(int core, int bank) const {
    uint64_t base = uint64_t(bank) * kBankWords;
    uint64_t job_word = ram_[core].word(base + kJobWordAddress);
    for (const Expected& entry : expected) {
      if (entry.job_word != job_word) continue;
      bool complete = true;
      for (size_t i = 0; i < entry.operands.size() && complete; ++i) {
        complete = ram_[core].word(base + kOperandAddress + i) == entry.operands[i];
      }
      if (complete) return entry.job;
    }
    return -1;
  }

  void sample(uint64_t cycle) {
    sample_cores(cycle);

    // Some core idle while a job waits staged behind another core's running job
    bool idle = false;
    bool queued = false;
    for (int core = 0; core < kCores; ++core) {
      idle |= !was_busy_[core];
      for (int bank = 0; bank < 2; ++bank) queued |= was_busy_[core] && banks_[core][bank].state == BankState::kStaged;
    }
    idle_while_queued_ = idle && queued ? idle_while_queued_ + 1 : 0;
    longest_idle_while_queued = std::max(longest_idle_while_queued, idle_while_queued_);
  }

  void sample_cores(uint64_t cycle) {
    for (int core = 0; core < kCores; ++core) {
      if (!busy_[core] || !ram_[core]) continue;
      Bank* banks = banks_[core];
      for (int bank = 0; bank < 2; ++bank) {
        Bank& state = banks[bank];
        bool holds = ram_[core].word(uint64_t(bank) * kBankWords + kJobWordAddress) != 0;
        if (!holds) {
          // A job cleared unrun while the other bank's job ran means we paired them the wrong way round
          Bank& other = banks[1 - bank];
          if (state.state == BankState::kStaged && other.state == BankState::kStarted) {
            other.state = BankState::kStaged;
            other.staged_at = state.staged_at;
          }
          state = Bank();
          continue;
        }
        if (state.state == BankState::kFree) state.state = BankState::kStaging;
        if (state.state == BankState::kStaging) {
          int job = staged_job(core, bank);
          if (job >= 0) {
            state.state = BankState::kStaged;
            state.staged_at = cycle;
            state.job = job;
          }
        }
      }

      bool busy = busy_[core].bit(0, 0);
      if (busy && !was_busy_[core]) {
        Bank* oldest = nullptr;
        for (int bank = 0; bank < 2; ++bank) {
          Bank& state = banks[bank];
          if (state.state == BankState::kStaged && (!oldest || state.staged_at < oldest->staged_at)) oldest = &state;
        }
        if (oldest) {
          oldest->state = BankState::kStarted;
          running_[core] = oldest->job;
          staged_[core] = oldest->staged_at;
        } else {
          ++unmatched_starts;
          running_[core] = -1;
          staged_[core] = cycle;
        }
        start_[core] = cycle;
      }
      if (!busy && was_busy_[core]) spans.push_back({core, running_[core], staged_[core], start_[core], cycle});
      was_busy_[core] = busy;

      int waiting = 0;
      for (int bank = 0; bank < 2; ++bank) waiting += banks[bank].state == BankState::kStaged;
      if (busy || !waiting) {
        idle_[core] = 0;
        continue;
      }
      ++idle_[core];
      longest_idle[core] = std::max(longest_idle[core], idle_[core]);
      if (idle_[core] == kDispatchBound + 1) {
        ++violations;
        if (violations <= 4) {
          std::printf("     cycle %llu: core %d idle for %llu cycles with a staged job\n",
                      static_cast<unsigned long long>(cycle), core, static_cast<unsigned long long>(kDispatchBound + 1));
        }
      }
    }
  }

  Checker& checker_;
  ModelVariable busy_[kCores];
  ModelVariable ram_[kCores];
  Bank banks_[kCores][2];
  bool was_busy_[kCores] = {};
  uint64_t start_[kCores] = {};
  uint64_t staged_[kCores] = {};
  int running_[kCores] = {-1, -1, -1, -1};
  uint64_t idle_[kCores] = {};
  uint64_t idle_while_queued_ = 0;
};

uint64_t job_word(const Descriptor& d, int context) {
  return uint64_t(d.opcode) | uint64_t(d.curve) << 8 | uint64_t(d.flags) << 16 | uint64_t(d.slot) << 24 |
         uint64_t(context) << 32 | uint64_t(d.digest_bits) << 48;
}

}  // namespace

// Two long secret jobs and P-256 verifications of two contexts on other rings
int test_dispatch_idle(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  auto& h = bench.h;
  Checker& checker = h.checker;
  Engine<Top>& engine = bench.engine;
  ModelAccess access(h.context());
  DispatchWatch watch(h, access);
  const Curve& p256 = bench.curve(kCurveP256);
  int bits = bench.digest_bits(kCurveP256);

  h.reset();
  bench.standard_setup(2, 4);
  std::vector<int> secret;
  std::vector<int> verifications;
  auto expect = [&](int job, uint64_t operand_words) {
    const JobEntry& entry = engine.jobs[job];
    const Descriptor& d = entry.descriptor;
    int context = engine.ring_config(entry.ring).context;
    watch.expected.push_back({job, job_word(d, context), h.memory.get(d.operand_addr, operand_words)});
  };

  // The long jobs: a P-256 signature on ring 0 and a point multiplication on loaded sect571r1,
  // nine words, on ring 3
  int wd = (bits + 63) / 64;
  secret.push_back(engine.submit(0, bench.sign(0, kCurveP256, bench.random.bits(bits), bits,
                                                bench.random.nonzero_below(p256.order()))));
  expect(secret.back(), wd + p256.order_words());
  Curve wide = Curve::named("sect571r1");
  int context3 = engine.ring_config(3).context;
  uint64_t table = bench.place_table(context3, wide);
  Affine point = wide.mul_generator(bench.random.nonzero_below(wide.order()));
  secret.push_back(engine.submit(3, bench.point_mul_loaded(context3, wide, table, point,
                                                           bench.random.nonzero_below(wide.order()))));
  expect(secret.back(), 2 * wide.field_words() + wide.order_words());

  // Verifications of both contexts on rings 1 and 2
  int per_ring = options.jobs ? options.jobs : 7;
  for (int i = 0; i < per_ring; ++i) {
    for (int ring = 1; ring < 3; ++ring) {
      int context = engine.ring_config(ring).context;
      auto c = bench.signed_case(kCurveP256);
      verifications.push_back(
          engine.submit(ring, bench.verify(context, kCurveP256, c.digest, c.bits, c.signature.r, c.signature.s, c.q)));
      expect(verifications.back(), wd + 2 * p256.order_words() + 2 * p256.field_words());
    }
  }
  for (int ring = 0; ring < 4; ++ring) engine.doorbell(ring);
  engine.wait_all(2000000, 1024);

  // Where each job ran, and idle cores with a staged job
  for (const DispatchWatch::Span& span : watch.spans) {
    int ring = span.job >= 0 ? engine.jobs[span.job].ring : -1;
    std::printf("     core %d: job %d of ring %d staged at cycle %llu, run from %llu for %llu cycles\n", span.core,
                span.job, ring, static_cast<unsigned long long>(span.staged),
                static_cast<unsigned long long>(span.start), static_cast<unsigned long long>(span.end - span.start));
  }
  for (int core = 0; core < kCores; ++core) {
    std::printf("     core %d: longest idle with a staged job %llu cycles\n", core,
                static_cast<unsigned long long>(watch.longest_idle[core]));
  }
  std::printf("     longest time a core was idle while a job waited staged behind another core's running job: %llu cycles\n",
              static_cast<unsigned long long>(watch.longest_idle_while_queued));
  checker.check(watch.unmatched_starts == 0, "every core start runs a job seen fully staged in its bank");
  checker.check(watch.spans.size() == engine.jobs.size(), "one core span for each job");
  checker.check(watch.violations == 0, "no core idle for more than " + std::to_string(kDispatchBound) +
                                           " cycles while a job is staged for it (" +
                                           std::to_string(watch.violations) + " times)");

  // Verification interval per job and core
  uint64_t first = UINT64_MAX;
  uint64_t last = 0;
  for (int job : verifications) {
    uint64_t read = 0;
    uint64_t response = 0;
    if (!checker.check(engine.job_span(engine.jobs[job], read, response), "verification span found on the bus")) continue;
    first = std::min(first, read);
    last = std::max(last, response);
  }
  // Core cycles of the secret jobs inside the window are not available to verification
  uint64_t secret_cycles = 0;
  for (const DispatchWatch::Span& span : watch.spans) {
    if (std::find(secret.begin(), secret.end(), span.job) == secret.end()) continue;
    uint64_t from = std::max(span.start, first);
    uint64_t to = std::min(span.end, last);
    if (to > from) secret_cycles += to - from;
    std::printf("     secret job on core %d: %llu cycles\n", span.core,
                static_cast<unsigned long long>(span.end - span.start));
  }
  if (last > first && !verifications.empty()) {
    uint64_t per_core = (4 * (last - first) - secret_cycles) / verifications.size();
    std::printf("     %zu verifications in %llu cycles, %llu cycles per job and core\n", verifications.size(),
                static_cast<unsigned long long>(last - first), static_cast<unsigned long long>(per_core));
    checker.check(per_core <= kTargetCycles, "verification interval meets 80,000 cycles per job and core");
  }
  return bench.finish();
}

}  // namespace ipk
