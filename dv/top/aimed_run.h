// Runs from reset that repeat cycle for cycle, for events aimed at one cycle near a job's end
#pragma once

#include <algorithm>
#include <string>

#include "bench.h"
#include "entropy_script.h"

namespace ipk {

// Every channel of the bus, the register port and the entropy source answers at once and the
// memory at fixed latency, so no random draw changes the timing of a run
inline void fixed_timing(Harness<Top>& h) {
  h.registers.timing = RegisterTiming{0, 0, 1.0};
  MemoryTiming& bus = h.bus.timing;
  bus.aw_ready = bus.w_ready = bus.ar_ready = bus.r_valid = bus.b_valid = 1.0;
  bus.read_latency_min = bus.read_latency_max = 4;
  bus.write_latency_min = bus.write_latency_max = 4;
  bus.reorder_ids = false;
  h.entropy.valid_rate = 1.0;
}

// Rings of eight entries in context 0, after the reset sweep with the entropy buffer full
inline void restart(TopBench& bench, uint64_t seed, int rings = 1) {
  auto& h = bench.h;
  fixed_timing(h);
  h.reset();
  h.reseed(seed);
  bench.engine.forget_all();
  bench.random = Random(seed ^ 0x61696d);
  bench.next_tag = 0x100;
  bench.standard_setup(1, rings, 3);
  h.wait_until([&] { return !(h.read(IPK_STATUS) & IPK_STATUS_SWEEP); }, 4000, "reset sweep ends");
  settle_entropy(h);
}

// Write bursts of a run as the memory logged them at their responses
struct BurstTimes {
  bool found = false;
  uint64_t first = 0;
  uint64_t last = 0;
  int count = 0;
  // Earliest AW or W handshake, since write data may go out ahead of its address
  uint64_t begun = 0;
};

// AW cycles of the bursts that start in [base, base + 8 words) from the given cycle on
inline BurstTimes write_bursts(const Harness<Top>& h, uint64_t base, uint64_t words, uint64_t from_cycle) {
  BurstTimes times;
  for (const WriteBurst& burst : h.bus.writes) {
    if (burst.accept_cycle < from_cycle || burst.address < base || burst.address >= base + 8 * words) continue;
    if (!times.found) times.first = burst.accept_cycle;
    times.found = true;
    times.last = burst.accept_cycle;
    ++times.count;
  }
  times.begun = times.first;
  for (const WriteBeat& beat : h.bus.beats) {
    if (times.found && beat.cycle >= from_cycle && beat.address >= base && beat.address < base + 8 * words) {
      times.begun = std::min(times.begun, beat.cycle);
    }
  }
  return times;
}

// Offers a register write from the current cycle and returns once it is answered
inline bool write_at_once(Harness<Top>& h, uint16_t address, uint32_t data, const std::string& what) {
  h.registers.start_write(address, data);
  return h.wait_until([&] { return !h.registers.write_open(); }, 100, what + " answered");
}

}  // namespace ipk
