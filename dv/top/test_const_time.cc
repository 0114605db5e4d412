// Secret jobs take the same time for every scalar, key and point, in the core and from descriptor to completion
#include <algorithm>
#include <cstring>
#include <map>
#include <set>
#include <vector>

#include "bench.h"
#include "verilated_syms.h"

namespace ipk {

namespace {

constexpr int kTimedCores = 4;

// Busy spans of each core's job controller, from dispatch until its done is taken
class CoreTimer {
 public:
  struct Span {
    int core;
    uint64_t start;
    uint64_t cycles;
  };

  bool attach(VerilatedContext& context) {
    for (int core = 0; core < kTimedCores; ++core) {
      std::string scope = "TOP.ipk_top.g_core[" + std::to_string(core) + "].u_core.u_proto";
      const VerilatedScope* found = context.scopeFind(scope.c_str());
      const VerilatedVar* busy = found ? found->varFind("busy_o") : nullptr;
      if (!busy || !busy->datap()) return false;
      busy_[core] = static_cast<const uint8_t*>(busy->datap());
    }
    return true;
  }

  void sample(uint64_t cycle) {
    for (int core = 0; core < kTimedCores; ++core) {
      bool now = *busy_[core] & 1;
      if (now && !was_[core]) start_[core] = cycle;
      if (!now && was_[core]) spans.push_back({core, start_[core], cycle - start_[core]});
      was_[core] = now;
    }
  }

  void clear() {
    spans.clear();
    for (bool& was : was_) was = false;
  }

  // Spans in the order the cores started, which is the dispatch order of the jobs of one ring
  std::vector<Span> by_start() const {
    std::vector<Span> sorted = spans;
    std::sort(sorted.begin(), sorted.end(), [](const Span& a, const Span& b) { return a.start < b.start; });
    return sorted;
  }

  std::vector<Span> spans;

 private:
  const uint8_t* busy_[kTimedCores] = {};
  bool was_[kTimedCores] = {};
  uint64_t start_[kTimedCores] = {};
};

struct CurveChoice {
  const char* name;
  uint8_t id;
};

const CurveChoice kCurves[] = {{"p256", kCurveP256},
                               {"p224", kCurveP224},
                               {"b233", kCurveB233},
                               {"b283", kCurveB283},
                               {"ed25519", kCurveEd25519}};
// Signing on the Weierstrass curves, key load in its place on edwards25519
const char* const kOperations[] = {"kp", "ecdh", "keygen", "sign", "keyload"};

std::set<std::string> list_option(int argc, char** argv, const char* prefix) {
  std::set<std::string> chosen;
  size_t length = std::strlen(prefix);
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], prefix, length)) continue;
    std::string list = argv[i] + length;
    size_t start = 0;
    while (start <= list.size()) {
      size_t comma = list.find(',', start);
      if (comma == std::string::npos) comma = list.size();
      if (comma > start) chosen.insert(list.substr(start, comma - start));
      start = comma + 1;
    }
  }
  return chosen;
}

int count_option(int argc, char** argv, const std::string& prefix, int fallback) {
  for (int i = 1; i < argc; ++i) {
    if (!std::strncmp(argv[i], prefix.c_str(), prefix.size())) return std::atoi(argv[i] + prefix.size());
  }
  return fallback;
}

// Scalars 1, n - 1, two with long runs of leading zeros and 2, then random ones, cut to the count
std::vector<Bn> scalar_list(Random& random, const Bn& n, int count) {
  Bn short_scalar = random.bits(20);
  BN_set_bit(short_scalar.get(), 19);
  Bn half = random.bits(n.bits() / 2);
  BN_set_bit(half.get(), n.bits() / 2 - 1);
  std::vector<Bn> scalars = {Bn(1), bn_sub(n, Bn(1)), short_scalar, Bn(2), half};
  while (static_cast<int>(scalars.size()) < count) scalars.push_back(random.nonzero_below(n));
  scalars.resize(count);
  return scalars;
}

}  // namespace

int test_const_time(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  auto& h = bench.h;
  Checker& checker = h.checker;

  CoreTimer timer;
  if (!checker.check(timer.attach(h.context()), "busy_o of every core's ipk_proto is public in the model")) {
    return bench.finish();
  }
  h.after_edge.push_back([&](const Top&, uint64_t cycle) { timer.sample(cycle); });

  std::set<std::string> curves = list_option(argc, argv, "+curves=");
  std::set<std::string> operations = list_option(argc, argv, "+operations=");
  // Runs per operation and curve: the five edge scalars and 64 random ones unless +runs_CURVE= says less
  int default_count = options.jobs ? options.jobs : 69;

  for (const CurveChoice& choice : kCurves) {
    if (!curves.empty() && !curves.count(choice.name)) continue;
    const Curve& curve = bench.curve(choice.id);
    const Bn& n = curve.order();
    int runs = count_option(argc, argv, std::string("+runs_") + choice.name + "=", default_count);

    // With the bit at bitlen(n) - 1 of every random word clear, the first candidate of every
    // rejection sampling is accepted, so key generation with new entropy has no extra draw.
    uint32_t clear_bit = uint32_t(1) << ((n.bits() - 1) % 64 % 32);
    h.entropy.valid_rate = 1.0;
    h.entropy.filter = [clear_bit](uint32_t word) { return word & ~clear_bit; };

    Random random(options.seed ^ choice.id);
    std::vector<Affine> points;
    for (int i = 0; i < 3; ++i) points.push_back(curve.mul_generator(random.nonzero_below(n)));

    for (const char* operation : kOperations) {
      if (!operations.empty() && !operations.count(operation)) continue;
      if (!std::strcmp(operation, curve.edwards() ? "sign" : "keyload")) continue;
      std::string what = std::string(operation) + " on " + curve.name();
      std::vector<Bn> scalars = scalar_list(random, n, runs);
      // Core times by place in the batch too, because the four jobs of a batch share the entropy source
      std::map<uint64_t, int> core_times;
      std::map<std::pair<size_t, size_t>, std::set<uint64_t>> core_times_by_place;
      // Block times by batch size and place in the batch, because a short last batch has less traffic
      std::map<std::pair<size_t, size_t>, std::map<uint64_t, int>> block_times;
      int completed = 0;
      bool spread = true;

      // Four jobs a batch, one on each core. Scalar i runs in batch i mod batches, so that
      // 1 and n - 1 land on the same core.
      int batches = (runs + kTimedCores - 1) / kTimedCores;
      for (int batch = 0; batch < batches; ++batch) {
        // Every batch starts from reset with the same bus timing. Key generation and signing get new
        // entropy in each batch, so that every batch draws new keys or nonces.
        h.reseed(options.seed);
        if (!std::strcmp(operation, "keygen")) h.entropy.reseed(options.seed ^ (0x6b6579ull << 16) ^ batch);
        if (!std::strcmp(operation, "sign")) h.entropy.reseed(options.seed ^ (0x6e6f6eull << 16) ^ batch);
        h.reset();
        bench.engine.forget_all();
        bench.next_tag = 0x100;
        bench.standard_setup(1, 1);
        h.idle(64);

        std::vector<int> batch_runs;
        std::vector<int> indices;
        for (int run = batch; run < runs; run += batches) {
          const Bn& k = scalars[run];
          const Affine& point = points[run % points.size()];
          int slot = static_cast<int>(batch_runs.size());
          Descriptor job;
          if (!std::strcmp(operation, "kp")) job = bench.point_mul(0, choice.id, point, k);
          if (!std::strcmp(operation, "ecdh")) job = bench.ecdh(0, choice.id, point, k);
          if (!std::strcmp(operation, "keygen")) job = bench.key_gen(0, choice.id, slot, IPK_DESC_FLAG_USAGE_SIGN);
          if (!std::strcmp(operation, "keyload")) job = bench.key_load(0, choice.id, slot, k, IPK_DESC_FLAG_USAGE_ECDH);
          if (!std::strcmp(operation, "sign")) {
            int bits = bench.digest_bits(choice.id);
            job = bench.sign(0, choice.id, random.bits(bits), bits, k);
          }
          batch_runs.push_back(run);
          indices.push_back(bench.engine.submit(0, job));
        }
        timer.clear();
        bench.engine.doorbell(0);
        if (!bench.engine.wait_all(4000000, 256)) break;

        // An operation that is not built ends every run the same way, so one failing batch is enough
        bool all_ok = true;
        for (size_t job = 0; job < indices.size(); ++job) {
          all_ok &= checker.check(bench.engine.jobs[indices[job]].record.status == uint8_t(Status::kOk),
                                  what + " run " + std::to_string(batch_runs[job]) + " ends OK");
        }
        if (!all_ok) break;
        completed += static_cast<int>(batch_runs.size());

        std::vector<CoreTimer::Span> spans = timer.by_start();
        std::set<int> cores;
        for (const CoreTimer::Span& span : spans) cores.insert(span.core);
        bool one_each = spans.size() == batch_runs.size() && cores.size() == spans.size();
        spread &= one_each;
        if (!one_each) continue;
        for (size_t job = 0; job < spans.size(); ++job) {
          ++core_times[spans[job].cycles];
          core_times_by_place[{spans.size(), job}].insert(spans[job].cycles);
          uint64_t first_read = 0;
          uint64_t record_response = 0;
          if (checker.check(bench.engine.job_span(bench.engine.jobs[indices[job]], first_read, record_response),
                            what + " run " + std::to_string(batch_runs[job]) + ": job span found")) {
            ++block_times[{spans.size(), job}][record_response - first_read];
          }
        }
      }

      std::string core_list;
      for (const auto& [cycles, count] : core_times) core_list += " " + std::to_string(cycles) + " (x" + std::to_string(count) + ")";
      std::string block_list;
      for (const auto& [place, times] : block_times) {
        block_list += " " + std::to_string(place.second + 1) + " of " + std::to_string(place.first) + ":";
        for (const auto& [cycles, count] : times) block_list += " " + std::to_string(cycles) + " (x" + std::to_string(count) + ")";
      }
      std::printf("     %s: %d of %zu runs OK in %d batches, core cycles%s, descriptor to completion by place in the batch,%s\n",
                  what.c_str(), completed, scalars.size(), batches, core_list.c_str(), block_list.c_str());
      checker.check(completed == static_cast<int>(scalars.size()), what + ": every run completed with OK");
      checker.check(spread, what + ": each job of a batch ran alone on its own core");
      for (const auto& [place, times] : core_times_by_place) {
        checker.check(times.size() == 1, what + ": one core time for job " + std::to_string(place.second + 1) +
                                             " of every batch of " + std::to_string(place.first));
      }
      if (core_times.size() > 1) std::printf("     %s: the core time depends on the place in the batch\n", what.c_str());
      for (const auto& [place, times] : block_times) {
        checker.check(times.size() == 1, what + ": one descriptor-to-completion time for job " + std::to_string(place.second + 1) +
                                             " of every batch of " + std::to_string(place.first));
      }
    }
  }
  return bench.finish();
}

}  // namespace ipk
