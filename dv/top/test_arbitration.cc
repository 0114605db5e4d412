// Strict priority and weighted round-robin over sixteen rings, measured on descriptor fetches
#include <algorithm>
#include <cmath>

#include "bench.h"

namespace ipk {

namespace {

constexpr int kRings = 16;

// Ring of every descriptor fetch from the given read onwards, in issue order
std::vector<int> fetch_order(TopBench& bench, size_t first_read) {
  std::vector<int> order;
  const auto& reads = bench.h.bus.reads;
  for (size_t i = first_read; i < reads.size(); ++i) {
    for (int ring = 0; ring < kRings; ++ring) {
      const RingConfig& config = bench.engine.ring_config(ring);
      uint64_t end = config.base + IPK_DESC_BYTES * bench.engine.entries(ring);
      if (reads[i].address >= config.base && reads[i].address < end) order.push_back(ring);
    }
  }
  return order;
}

void configure(TopBench& bench, int ring, int priority, int weight) {
  bench.engine.enable_ring(ring, false);
  bench.engine.set_arbitration(ring, priority, weight);
  bench.engine.enable_ring(ring);
}

}  // namespace

int test_arbitration(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  auto& h = bench.h;
  Checker& checker = h.checker;
  Engine<Top>& engine = bench.engine;
  h.reset();
  bench.standard_setup(2, kRings, 5);

  // Strict priority: four levels of four rings, filled while the block is disabled, then
  // released at once. Every fetch of a level must come before any fetch of a lower level.
  engine.enable_block(false);
  int priority_of[kRings];
  for (int ring = 0; ring < kRings; ++ring) {
    priority_of[ring] = 3 - ring / 4;
    configure(bench, ring, priority_of[ring], 1 + static_cast<int>(bench.random.below(15)));
    for (int i = 0; i < 6; ++i) engine.submit(ring, bench.nop());
    engine.doorbell(ring);
  }
  size_t first_read = h.bus.reads.size();
  engine.enable_block();
  engine.wait_all(400000, 64);
  std::vector<int> order = fetch_order(bench, first_read);
  checker.check(order.size() == 6 * kRings, "every descriptor fetched once (" + std::to_string(order.size()) + ")");
  int inversions = 0;
  for (size_t i = 1; i < order.size(); ++i) inversions += priority_of[order[i]] > priority_of[order[i - 1]];
  checker.check(inversions == 0, "no fetch of a higher level after one of a lower level (" +
                                     std::to_string(inversions) + " seen)");

  // Weighted round-robin: all sixteen rings at one level, weights 1 to 15 with 1 and 15 both
  // present, each ring kept topped up so it may always fetch. The share of each ring over
  // whole rounds is WEIGHT / (sum of WEIGHT).
  int weight[kRings];
  int total_weight = 0;
  for (int ring = 0; ring < kRings; ++ring) {
    weight[ring] = ring == 0 ? 1 : ring == 1 ? 15 : 1 + static_cast<int>(bench.random.below(15));
    total_weight += weight[ring];
    configure(bench, ring, 2, weight[ring]);
  }
  const int rounds = options.jobs ? options.jobs : 3;
  const int target = rounds * total_weight;
  const uint32_t depth = engine.entries(0) - 2;
  first_read = h.bus.reads.size();
  size_t fetched = 0;
  for (uint64_t start = h.cycle(); fetched < size_t(target) && h.cycle() - start < 4000000;) {
    for (int ring = 0; ring < kRings; ++ring) {
      engine.collect(ring);
      size_t added = 0;
      while (engine.pending(ring) < depth) {
        engine.submit(ring, bench.nop());
        ++added;
      }
      if (added) engine.doorbell(ring);
    }
    h.idle(64);
    fetched = fetch_order(bench, first_read).size();
  }
  order = fetch_order(bench, first_read);
  checker.check(order.size() >= size_t(target), "fetched " + std::to_string(order.size()) + " of " +
                                                    std::to_string(target) + " descriptors");
  order.resize(std::min(order.size(), size_t(target)));

  // Shares over the measured rounds, allowing one partial run at each end
  int count[kRings] = {};
  for (int ring : order) ++count[ring];
  for (int ring = 0; ring < kRings; ++ring) {
    int expected = rounds * weight[ring];
    std::printf("     ring %2d weight %2d: %3d fetches, %3d expected\n", ring, weight[ring], count[ring], expected);
    checker.check(std::abs(count[ring] - expected) <= weight[ring] + 1,
                  "ring " + std::to_string(ring) + " share matches its weight");
  }

  // Runs: a ring keeps the grant for exactly WEIGHT fetches, then the next ring in ascending order
  int bad_runs = 0;
  size_t i = 0;
  while (i < order.size() && order[i] == order[0]) ++i;
  while (i < order.size()) {
    size_t j = i;
    while (j < order.size() && order[j] == order[i]) ++j;
    bool complete = j < order.size();
    int previous = order[i - 1];
    if ((complete && int(j - i) != weight[order[i]]) || order[i] != (previous + 1) % kRings) ++bad_runs;
    i = j;
  }
  checker.check(bad_runs == 0, "every grant run is WEIGHT fetches long and in ring order (" + std::to_string(bad_runs) +
                                   " runs differ)");

  // Drain
  for (int ring = 0; ring < kRings; ++ring) engine.enable_ring(ring, true);
  engine.wait_all(2000000, 128);
  return bench.finish();
}

}  // namespace ipk
