// Cycles of edwards25519 point multiplications and EdDSA verifications, each job alone in the block
#include <algorithm>
#include <string>
#include <vector>

#include "bench.h"
#include "edwards_cases.h"

namespace ipk {

namespace {

// Fewest and most cycles of one kind of job
struct Range {
  uint64_t low = UINT64_MAX;
  uint64_t high = 0;
  int count = 0;

  void add(uint64_t cycles) {
    low = std::min(low, cycles);
    high = std::max(high, cycles);
    ++count;
  }

  std::string text() const {
    if (!count) return "none";
    return low == high ? std::to_string(low) : std::to_string(low) + " to " + std::to_string(high);
  }
};

}  // namespace

int test_edwards_cycles(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  auto& h = bench.h;
  Checker& checker = h.checker;
  Engine<Top>& engine = bench.engine;
  const Curve& curve = bench.curve(kCurveEd25519);
  int signatures = options.jobs ? options.jobs : 4;

  // Busy span of the one core that runs each job
  ModelAccess access(h.context());
  ModelVariable busy[kCores];
  for (int core = 0; core < kCores; ++core) {
    busy[core] = access.find(core_scope(core, "u_proto"), "busy_o");
    if (!checker.check(bool(busy[core]), "core " + std::to_string(core) + ": busy_o of ipk_proto is public")) {
      return bench.finish();
    }
  }
  bool was_busy[kCores] = {};
  uint64_t started[kCores] = {};
  std::vector<uint64_t> spans;
  h.after_edge.push_back([&](const Top&, uint64_t cycle) {
    for (int core = 0; core < kCores; ++core) {
      bool now = busy[core].bit(0, 0);
      if (now && !was_busy[core]) started[core] = cycle;
      if (!now && was_busy[core]) spans.push_back(cycle - started[core]);
      was_busy[core] = now;
    }
  });

  h.reset();
  bench.standard_setup(1, 1);
  h.idle(64);

  // One job alone: its core time and the time from descriptor read to completion response
  auto run_alone = [&](const Descriptor& job, const std::string& what, Range& core_range, Range& block_range) {
    spans.clear();
    int index = engine.submit(0, job);
    engine.doorbell(0);
    if (!engine.wait_all(2000000, 64)) return;
    const JobEntry& entry = engine.jobs[index];
    checker.check(entry.record.status == uint8_t(Status::kOk), what + " ends OK");
    if (checker.check(spans.size() == 1, what + ": one core busy span (" + std::to_string(spans.size()) + ")")) {
      core_range.add(spans[0]);
    }
    uint64_t first_read = 0;
    uint64_t record_response = 0;
    if (checker.check(engine.job_span(entry, first_read, record_response), what + ": job span found")) {
      block_range.add(record_response - first_read);
    }
    h.idle(64);
  };

  Range mul_core, mul_block;
  for (int run = 0; run < 2; ++run) {
    Affine point = curve.mul_generator(bench.random.nonzero_below(curve.order()));
    run_alone(bench.point_mul(0, kCurveEd25519, point, bench.random.nonzero_below(curve.order())),
              "POINT_MUL " + std::to_string(run), mul_core, mul_block);
  }

  // Honest OpenSSL Ed25519 signatures, each checked with both equations
  Range verify_core[2], verify_block[2];
  for (int signature = 0; signature < signatures; ++signature) {
    std::vector<EddsaCase> cases = eddsa_cases(Eddsa::kEd25519, bench.random, 1, false);
    if (!checker.check(!cases.empty() && cases[0].openssl_accepts, "OpenSSL accepts its own Ed25519 signature")) continue;
    const EddsaCase& c = cases[0];
    for (int cofactored = 0; cofactored < 2; ++cofactored) {
      std::string what = std::string(cofactored ? "cofactored" : "cofactorless") + " EDDSA_VERIFY " + std::to_string(signature);
      run_alone(bench.eddsa_verify(0, curve, kCurveEd25519, 0, c.k, c.s, c.r, c.a, cofactored), what,
                verify_core[cofactored], verify_block[cofactored]);
    }
  }

  std::printf("     edwards25519 POINT_MUL: %s cycles in the core, %s from descriptor to completion\n",
              mul_core.text().c_str(), mul_block.text().c_str());
  std::printf("     edwards25519 EDDSA_VERIFY, %d signatures: cofactorless %s cycles in the core, %s from descriptor to "
              "completion; cofactored %s and %s\n",
              signatures, verify_core[0].text().c_str(), verify_block[0].text().c_str(), verify_core[1].text().c_str(),
              verify_block[1].text().c_str());
  checker.check(mul_core.count == 2 && verify_core[0].count == signatures && verify_core[1].count == signatures,
                "every job timed");
  return bench.finish();
}

}  // namespace ipk
