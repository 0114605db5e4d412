// Difference-of-means test of "SCA Resistant Implementation of the Montgomery kP-Algorithm",
// section 4.2, run on the activity trace of a point multiplication on each ROM curve, edwards25519 included
#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <set>
#include <vector>

#include "activity_trace.h"
#include "bench.h"

namespace ipk {

std::string path_option(int argc, char** argv, const char* prefix);

namespace {

// scalar_mode_e of ipk_pkg
constexpr uint64_t kScalarLadder = 1;
constexpr double kLimit = 0.85;

// Ports of one core's sequencer that tell where the ladder slots are and which bit each processed
struct SlotProbe {
  PublicVariable request;
  PublicVariable response;
  uint32_t mode_lsb = 0, mode_width = 0, index_lsb = 0, index_width = 0, share0_lsb = 0, share1_lsb = 0;

  bool bind(const std::vector<ControlField>& fields) {
    int found = 0;
    for (const ControlField& field : fields) {
      auto ends = [&](const std::string& suffix) {
        return field.name.size() > suffix.size() && field.name.compare(field.name.size() - suffix.size(), suffix.size(), suffix) == 0;
      };
      if (ends("u_seq.port scalar_req_o.mode")) request = field.variable, mode_lsb = field.lsb, mode_width = field.width, ++found;
      if (ends("u_seq.port scalar_req_o.index")) index_lsb = field.lsb, index_width = field.width, ++found;
      if (ends("u_seq.port scalar_rsp_i.share0")) response = field.variable, share0_lsb = field.lsb, ++found;
      if (ends("u_seq.port scalar_rsp_i.share1")) share1_lsb = field.lsb, ++found;
    }
    return found == 4;
  }
};

struct SlotSample {
  uint64_t mode = 0;
  uint64_t index = 0;
  bool select = false;
};

// Best key candidate over every point of the slot, three comparison models and both bit sequences
struct Candidate {
  double correctness = 0.5;
  std::string trace;
  int point = 0;
  std::string model;
};

class DifferenceOfMeans {
 public:
  DifferenceOfMeans(const std::vector<int>& key_bits, const std::vector<int>& select_bits, int points, double listed)
      : points_(points), listed_(listed) {
    // Slot s processes bit index (slots - 1 - s); models compare with that bit, the one before and the one after
    int slots = static_cast<int>(key_bits.size());
    for (int s = 1; s + 1 < slots; ++s) {
      truth_[0].push_back(key_bits[s]);
      truth_[1].push_back(key_bits[s - 1]);
      truth_[2].push_back(key_bits[s + 1]);
      truth_[3].push_back(select_bits[s]);
      truth_[4].push_back(select_bits[s - 1]);
      truth_[5].push_back(select_bits[s + 1]);
    }
  }

  // values[s * points + j] for slots 1 to slots - 2
  void run(const std::vector<double>& values, const std::string& trace) {
    static const char* const kModels[] = {"v1 k_i", "v2 k_i+1", "v3 k_i-1", "v1 s_i", "v2 s_i+1", "v3 s_i-1"};
    size_t slots = truth_[0].size();
    for (int j = 0; j < points_; ++j) {
      double mean = 0;
      for (size_t s = 0; s < slots; ++s) mean += values[s * points_ + j];
      mean /= double(slots);
      for (int model = 0; model < 6; ++model) {
        size_t correct = 0;
        for (size_t s = 0; s < slots; ++s) correct += (values[s * points_ + j] >= mean) == bool(truth_[model][s]);
        double correctness = double(correct) / double(slots);
        // An inverted candidate is as good as a direct one
        correctness = std::max(correctness, 1.0 - correctness);
        ++candidates;
        if (correctness > best.correctness) best = Candidate{correctness, trace, j, kModels[model]};
        if (listed_ > 0 && correctness >= listed_) strong.push_back(Candidate{correctness, trace, j, kModels[model]});
      }
    }
  }

  Candidate best;
  uint64_t candidates = 0;
  // Candidates at or above the +list= level, printed to find the source of a leak
  std::vector<Candidate> strong;

 private:
  int points_;
  double listed_;
  std::vector<int> truth_[6];
};

}  // namespace

int test_dom(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  auto& h = bench.h;
  Checker& checker = h.checker;
  bool expect_leak = !path_option(argc, argv, "+expect=").compare("leak");
  std::string list_level = path_option(argc, argv, "+list=");
  double listed = list_level.empty() ? 0.0 : std::atof(list_level.c_str()) / 100.0;

  ActivityTrace trace;
  bool loaded = trace.load(h.context(), path_option(argc, argv, "+registers="));
  if (!checker.check(loaded, "register list bound to the model: " + trace.error())) {
    return bench.finish();
  }
  std::vector<std::vector<ControlField>> per_core;
  std::string error;
  bool bound = load_control_fields(h.context(), path_option(argc, argv, "+control="), 4, per_core, error);
  if (!checker.check(bound, "control list bound to the model: " + error)) {
    return bench.finish();
  }
  SlotProbe probes[4];
  for (int core = 0; core < 4; ++core) {
    checker.check(probes[core].bind(per_core[core]), "scalar request and response ports of core " + std::to_string(core));
  }
  std::printf("     activity trace: %zu registers\n", trace.variables().size());

  bool recording = false;
  std::vector<SlotSample> samples[4];
  h.after_edge.push_back([&](const Top&, uint64_t cycle) {
    if (!recording) return;
    trace.sample(cycle);
    for (int core = 0; core < 4; ++core) {
      const SlotProbe& probe = probes[core];
      SlotSample sample;
      sample.mode = probe.request.field(probe.mode_lsb, probe.mode_width);
      sample.index = probe.request.field(probe.index_lsb, probe.index_width);
      sample.select = probe.response.field(probe.share0_lsb, 1) ^ probe.response.field(probe.share1_lsb, 1);
      samples[core].push_back(sample);
    }
  });

  std::set<std::string> curves;
  std::string list = path_option(argc, argv, "+curves=");
  for (const char* name : {"p256", "p224", "b233", "b283", "ed25519"}) {
    if (list.empty() || list.find(name) != std::string::npos) curves.insert(name);
  }
  const std::pair<const char*, uint8_t> kCurves[] = {
      {"p256", kCurveP256}, {"p224", kCurveP224}, {"b233", kCurveB233}, {"b283", kCurveB283}, {"ed25519", kCurveEd25519}};

  for (const auto& [name, id] : kCurves) {
    if (!curves.count(name)) continue;
    const Curve& curve = bench.curve(id);
    h.reseed(options.seed ^ id);
    h.reset();
    bench.engine.forget_all();
    bench.next_tag = 0x100;
    bench.standard_setup(1, 1);
    Bn k = bench.random.nonzero_below(curve.order());
    Affine point = curve.mul_generator(bench.random.nonzero_below(curve.order()));
    int index = bench.engine.submit(0, bench.point_mul(0, id, point, k));
    trace.clear();
    for (auto& core_samples : samples) core_samples.clear();
    recording = true;
    bench.engine.doorbell(0);
    bench.engine.wait_all(3000000, 1024);
    recording = false;
    if (!checker.check(bench.engine.jobs[index].record.status == uint8_t(Status::kOk), curve.name() + ": job ends OK")) {
      continue;
    }

    // Slots start where the ladder index of counter 0 changes, in the core that ran the ladder
    int core = -1;
    std::vector<size_t> starts;
    std::vector<uint64_t> indices;
    for (int c = 0; c < 4 && core < 0; ++c) {
      for (size_t t = 1; t < samples[c].size(); ++t) {
        const SlotSample& now = samples[c][t];
        if (now.mode == kScalarLadder && (samples[c][t - 1].mode != kScalarLadder || now.index != samples[c][t - 1].index)) {
          starts.push_back(t);
          indices.push_back(now.index);
        }
      }
      // SCAL switches to ladder mode a cycle before SETC loads the first index
      if (starts.size() > 1 && starts[1] - starts[0] < 4) {
        starts.erase(starts.begin());
        indices.erase(indices.begin());
      }
      if (starts.size() > 16) {
        core = c;
      } else {
        starts.clear();
        indices.clear();
      }
    }
    if (!checker.check(core >= 0, curve.name() + ": ladder slots found in the trace")) continue;
    size_t slots = starts.size() - 1;
    bool descending = true;
    for (size_t s = 0; s < slots + 1; ++s) descending &= indices[s] == indices[0] - s;
    checker.check(descending && indices.back() == 0, curve.name() + ": ladder index counts down to 0");
    // The first slot also fills the pipeline of the software-pipelined slot, so it is left out here and below
    size_t shortest = SIZE_MAX, longest = 0;
    for (size_t s = 1; s < slots; ++s) {
      shortest = std::min(shortest, starts[s + 1] - starts[s]);
      longest = std::max(longest, starts[s + 1] - starts[s]);
    }
    std::printf("     %s: core %d, %zu slots, the first of %zu cycles, the others of %zu to %zu\n", curve.name().c_str(), core,
                slots + 1, starts[1] - starts[0], shortest, longest);
    // Slots of unequal length are cut to the shortest; total time is test-top-const-time's business

    // The processed (blinded) scalar from the select bits, s_i = k_i XOR k_i+1 above the top bit
    std::vector<int> select_bits, key_bits;
    int above = 0;
    Bn processed(0);
    for (size_t s = 0; s < slots + 1; ++s) {
      int select = samples[core][starts[s] + 2].select;
      int bit = select ^ above;
      select_bits.push_back(select);
      key_bits.push_back(bit);
      if (bit) BN_set_bit(processed.get(), static_cast<int>(indices[s]));
      above = bit;
    }
    Bn reduced;
    BnCtx ctx;
    BN_mod(reduced.get(), processed.get(), curve.order().get(), ctx.get());
    if (!checker.check(reduced == k, curve.name() + ": select bits give a scalar equal to k mod n (" +
                                         std::to_string(processed.bits()) + " bits)")) {
      continue;
    }
    select_bits.pop_back();
    key_bits.pop_back();

    // Values of the kept slots, point by point
    int points = static_cast<int>(shortest);
    size_t kept = slots - 2;
    DifferenceOfMeans dom(key_bits, select_bits, points, listed);
    const auto& cycles = trace.cycles();
    auto run_values = [&](const std::string& name, const std::function<double(const CycleActivity&)>& value) {
      std::vector<double> values(kept * points);
      for (size_t s = 0; s < kept; ++s) {
        for (int j = 0; j < points; ++j) values[s * points + j] = value(cycles[starts[s + 1] + j]);
      }
      dom.run(values, name);
    };
    run_values("whole block", [](const CycleActivity& c) { return double(c.total_distance); });

    // Units of the core that ran the job and the units outside the cores
    std::string prefix = "g_core[" + std::to_string(core) + "].u_core.";
    std::set<std::string> blocks;
    for (const TracedVariable& variable : trace.variables()) {
      if (variable.block.rfind("g_core[", 0) != 0 || variable.block.rfind(prefix, 0) == 0) blocks.insert(variable.block);
    }
    for (const std::string& block : blocks) {
      std::vector<char> member(trace.variables().size(), 0);
      for (uint32_t i : trace.block_members(block)) member[i] = 1;
      run_values(block, [&](const CycleActivity& c) {
        double sum = 0;
        for (const auto& [i, distance] : c.written) sum += member[i] ? distance : 0;
        return sum;
      });
    }

    // Each register of the core on its own, its Hamming distance and whether it was written
    size_t first = starts[1];
    size_t last = starts[1 + kept];
    std::vector<std::vector<std::pair<uint32_t, uint32_t>>> per_register(trace.variables().size());
    for (size_t t = first; t < last; ++t) {
      for (const auto& [i, distance] : cycles[t].written) {
        if (!trace.variables()[i].block.compare(0, prefix.size(), prefix)) {
          per_register[i].emplace_back(static_cast<uint32_t>(t - first), distance);
        }
      }
    }
    // The best candidate of a single register is printed too, to point at the source
    Candidate best_of_units = dom.best;
    dom.best = Candidate();
    size_t active = 0;
    std::vector<double> distance_values(kept * points), written_values(kept * points);
    for (uint32_t i = 0; i < per_register.size(); ++i) {
      if (per_register[i].empty()) continue;
      ++active;
      std::fill(distance_values.begin(), distance_values.end(), 0.0);
      std::fill(written_values.begin(), written_values.end(), 0.0);
      for (const auto& [offset, distance] : per_register[i]) {
        size_t slot = std::upper_bound(starts.begin() + 1, starts.begin() + 1 + kept, first + offset) - starts.begin() - 2;
        size_t point = first + offset - starts[slot + 1];
        if (point >= size_t(points)) continue;
        distance_values[slot * points + point] = distance;
        written_values[slot * points + point] = 1;
      }
      dom.run(distance_values, trace.variables()[i].name + " distance");
      dom.run(written_values, trace.variables()[i].name + " written");
    }

    std::printf("     %s: best single register %.1f%% (%s, point %d, model %s)\n", curve.name().c_str(),
                100 * dom.best.correctness, dom.best.trace.c_str(), dom.best.point, dom.best.model.c_str());
    if (best_of_units.correctness > dom.best.correctness) dom.best = best_of_units;
    const Candidate& best = dom.best;
    std::printf("     %s: %zu slots of %d points, %zu registers active, %llu key candidates, best %.1f%% (%s, point %d, "
                "model %s)\n",
                curve.name().c_str(), kept, points, active, static_cast<unsigned long long>(dom.candidates),
                100 * best.correctness, best.trace.c_str(), best.point, best.model.c_str());
    std::sort(dom.strong.begin(), dom.strong.end(),
              [](const Candidate& a, const Candidate& b) { return a.correctness > b.correctness; });
    for (size_t i = 0; i < dom.strong.size() && i < 40; ++i) {
      const Candidate& c = dom.strong[i];
      std::printf("       %.1f%% %s, point %d, model %s\n", 100 * c.correctness, c.trace.c_str(), c.point, c.model.c_str());
    }
    if (dom.strong.size() > 40) std::printf("       and %zu more\n", dom.strong.size() - 40);
    if (expect_leak) {
      checker.check(best.correctness >= kLimit, curve.name() + ": the planted leak gives a key candidate of 85% or more");
    } else {
      checker.check(best.correctness < kLimit, curve.name() + ": every key candidate below 85% correctness");
    }
  }
  checker.check(!curves.empty(), "at least one curve chosen");
  return bench.finish();
}

}  // namespace ipk
