// Self-test of the testbench models against a C++ stand-in for the block
#include <cstdio>

#include "harness.h"
#include "loopback_top.h"

using namespace ipk;

namespace {

constexpr uint64_t kSeed = 0x68617273;
using Loop = Harness<LoopbackTop>;

void run_script(Loop& h, uint64_t limit) {
  h.wait_until([&] { return h.top().script.empty() && h.bus.idle(); }, limit, "script drains");
  h.idle(50);
}

void test_registers(Loop& h, Checker& checker) {
  Random random(kSeed);
  uint32_t expected[64] = {};
  for (int i = 0; i < 64; ++i) {
    uint16_t address = static_cast<uint16_t>(4 * random.below(64));
    uint32_t value = static_cast<uint32_t>(random.word());
    h.write(address, value);
    expected[address >> 2] = value;
  }
  int good = 0;
  for (int i = 0; i < 64; ++i) good += h.read(static_cast<uint16_t>(4 * i)) == expected[i];
  checker.check(good == 64, "register write and read back through random delays");
  h.write(0x10, 0xffffffff, 0x1);
  checker.check(h.read(0x10) == expected[4], "partial-strobe write reaches the stand-in as ignored");
  checker.check(h.read(0x400) == 0, "unmapped read returns 0");
}

void test_memory(Loop& h, Checker& checker) {
  LoopbackTop& top = h.top();

  // Writes of a pattern, then reads of the same words through eight outstanding reads
  for (int i = 0; i < 12; ++i) top.script.push_back({true, uint64_t(0x100000 + 128 * i), 15, uint8_t(i % 4)});
  for (int i = 0; i < 12; ++i) top.script.push_back({false, uint64_t(0x100000 + 128 * i), 15, uint8_t(i % 5)});
  run_script(h, 20000);
  checker.check(top.read_mismatches == 0 && top.read_beats == 12 * 16, "write then read back 12 bursts");
  bool stored = true;
  for (int i = 0; i < 12 * 16; ++i) stored &= h.memory.word(0x100000 + 8 * i) == LoopbackTop::pattern(0x100000 + 8 * i);
  checker.check(stored, "memory holds every written beat");
  checker.check(h.bus.beats.size() == 12 * 16 && h.bus.writes.size() == 12 && h.bus.reads.size() == 12,
                "bus records bursts and beats");

  // Reads over eight IDs, answered in any order across IDs
  top.read_beats = 0;
  for (int i = 0; i < 40; ++i) {
    uint64_t address = 0x200000 + 64 * i;
    h.memory.fill(address, 8, 0);
    for (int w = 0; w < 8; ++w) h.memory.set(address + 8 * w, LoopbackTop::pattern(address + 8 * w));
    top.script.push_back({false, address, 7, uint8_t(i % 8)});
  }
  run_script(h, 40000);
  checker.check(top.read_mismatches == 0 && top.read_beats == 40 * 8, "40 preloaded read bursts over eight IDs");
  checker.check(h.bus.outstanding_reads() == 0, "no read left outstanding");

  // Error injection on reads and writes
  h.memory.add_error({0x300040, 0x300048, 2, true, false});
  h.memory.add_error({0x310000, 0x310008, 3, false, true});
  top.error_responses = 0;
  top.script.push_back({false, 0x300000, 15, 1});
  top.script.push_back({true, 0x310000, 3, 2});
  top.script.push_back({true, 0x320000, 3, 2});
  run_script(h, 20000);
  checker.check(top.error_responses == 2, "one SLVERR beat and one DECERR response injected");
  checker.check(h.memory.word(0x310000) == 0 && h.memory.word(0x310008) == LoopbackTop::pattern(0x310008),
                "write beat in an error range leaves memory alone");
  h.memory.clear_errors();
}

void test_protocol_checks(Checker& checker, int argc, char** argv) {
  // A burst across 4 KiB and an unaligned one must be reported by the bus checker
  Loop bad(argc, argv, kSeed + 1);
  bad.checker.echo = false;
  bad.reset();
  bad.top().script.push_back({false, 0x400fc0, 15, 0});
  bad.top().script.push_back({true, 0x500004, 0, 0});
  run_script(bad, 5000);
  checker.check(bad.checker.failed() == 2, "bus checker reports a 4 KiB crossing and an unaligned burst (" +
                                               std::to_string(bad.checker.failed()) + " reports)");

  // Ten reads in flight must be reported
  Loop greedy(argc, argv, kSeed + 2);
  greedy.checker.echo = false;
  greedy.reset();
  greedy.top().max_reads = 10;
  greedy.bus.timing.read_latency_min = 40;
  greedy.bus.timing.read_latency_max = 40;
  greedy.bus.timing.ar_ready = 1.0;
  for (int i = 0; i < 10; ++i) greedy.top().script.push_back({false, uint64_t(0x700000 + 64 * i), 7, uint8_t(i)});
  run_script(greedy, 5000);
  checker.check(greedy.checker.failed() >= 1, "bus checker reports a ninth outstanding read");
}

void test_reset_mid_traffic(Loop& h, Checker& checker) {
  LoopbackTop& top = h.top();
  for (int i = 0; i < 30; ++i) top.script.push_back({i % 3 == 0, uint64_t(0x600000 + 128 * i), 15, uint8_t(i % 4)});
  h.idle(120);
  int failed_before = h.checker.failed();
  h.assert_reset();
  top.script.clear();
  h.idle(3);
  h.release_reset();
  h.registers.timing.address_delay_max = 0;
  h.registers.start_write(0x20, 0xabcd1234);
  h.wait_until([&] { return !h.registers.write_open(); }, 50, "write offered from the release");
  h.registers.timing = RegisterTiming();
  checker.check(h.read(0x20) == 0xabcd1234, "write offered during release lands after it");
  checker.check(h.checker.failed() == failed_before, "ports quiet through reset with traffic dropped");
  top.read_mismatches = 0;
  top.script.push_back({false, 0x100000, 15, 3});
  run_script(h, 5000);
  checker.check(top.read_mismatches == 0, "reads work after the reset");
}

void test_entropy_and_scanner(Loop& h, Checker& checker) {
  h.idle(500);
  checker.check(h.entropy.words_taken > 0 && h.entropy.words_taken == h.top().entropy_words,
                "entropy words counted on both sides");

  Checker probe;
  probe.echo = false;
  KeyScanner scanner(probe);
  Random random(kSeed + 2);
  Bn key = random.bits(256);
  BN_set_bit(key.get(), 255);
  scanner.add_key(key);
  Words words = key.words(4);
  scanner.dma_write(0, random.word());
  scanner.register_read(0, 0x12345678);
  checker.check(probe.failed() == 0, "scanner quiet on unrelated data");
  scanner.dma_write(0, words[1]);
  Bn shifted = bn_rshift(key, 13);
  scanner.dma_write(0, shifted.words(4)[2]);
  scanner.register_read(0, static_cast<uint32_t>(words[3] >> 7));
  checker.check(probe.failed() == 3, "scanner finds an aligned word, a shifted word and a 32-bit piece");
}

}  // namespace

int main(int argc, char** argv) {
  Checker checker;
  Loop h(argc, argv, kSeed);
  try {
    h.reset();
    test_registers(h, checker);
    test_memory(h, checker);
    test_reset_mid_traffic(h, checker);
    test_entropy_and_scanner(h, checker);
    test_protocol_checks(checker, argc, argv);
  } catch (const TestAbort& stop) {
    std::printf("FAIL test stopped: %s\n%d passed, %d failed\n", stop.reason.c_str(), stop.passed, stop.failed);
    return 1;
  }
  checker.check(h.checker.failed() == 0, "no protocol or port check failed in the harness run (" +
                                             std::to_string(h.checker.passed()) + " checks)");
  std::printf("     harness run: %llu cycles\n", static_cast<unsigned long long>(h.cycle()));
  return checker.finish();
}
