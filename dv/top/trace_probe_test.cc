// Activity trace against the known register activity of a small probe design
#include <cstdio>
#include <cstring>
#include <string>

#include "Vtrace_probe.h"
#include "activity_trace.h"
#include "ipk_check.h"
#include "ipk_random.h"
#include "verilated.h"

using namespace ipk;

int main(int argc, char** argv) {
  Checker checker;
  VerilatedContext context;
  context.commandArgs(argc, argv);
  Vtrace_probe probe(&context);
  Random random(0x74726163);

  probe.clk_i = 0;
  probe.rst_ni = 0;
  probe.data_i = 0;
  probe.eval();
  probe.rst_ni = 1;
  probe.eval();

  // Register list from the elaborated probe, +registers=FILE
  std::string list;
  for (int i = 1; i < argc; ++i) {
    if (!std::strncmp(argv[i], "+registers=", 11)) list = argv[i] + 11;
  }
  ActivityTrace trace;
  if (!checker.check(trace.load(context, list), "register list bound to the probe: " + trace.error())) {
    return checker.finish();
  }
  checker.check(trace.variables().size() == 3, "three registers found, combinational sum left out (" +
                                                   std::to_string(trace.variables().size()) + ")");

  // Expected distance per cycle from our own copy of the registers
  uint32_t count = 0;
  uint16_t shift[7] = {};
  uint16_t bank[4] = {};
  int matches = 0;
  int written_matches = 0;
  constexpr int kCycles = 200;
  for (int cycle = 0; cycle < kCycles; ++cycle) {
    uint16_t data = static_cast<uint16_t>(random.word());
    probe.data_i = data;
    probe.clk_i = 1;
    probe.eval();
    trace.sample(cycle);
    probe.clk_i = 0;
    probe.eval();

    uint32_t expected = __builtin_popcount(count ^ (count + 1));
    int registers_changed = 1;
    uint32_t shift_distance = 0;
    uint16_t next[7];
    next[0] = data;
    for (int i = 1; i < 7; ++i) next[i] = shift[i - 1];
    next[6] &= 0xf;
    for (int i = 0; i < 7; ++i) shift_distance += __builtin_popcount(next[i] ^ shift[i]);
    registers_changed += shift_distance > 0;
    expected += shift_distance;
    uint32_t bank_distance = __builtin_popcount(bank[count & 3] ^ data);
    registers_changed += bank_distance > 0;
    expected += bank_distance;
    bank[count & 3] = data;
    for (int i = 0; i < 7; ++i) shift[i] = next[i];
    ++count;

    const CycleActivity& seen = trace.cycles().back();
    matches += seen.total_distance == expected;
    written_matches += static_cast<int>(seen.written.size()) == registers_changed;
  }
  checker.check(matches == kCycles, "Hamming distance per cycle (" + std::to_string(matches) + " of 200)");
  checker.check(written_matches == kCycles, "set of registers written per cycle");
  return checker.finish();
}
