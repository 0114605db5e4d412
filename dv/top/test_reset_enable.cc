// Ring resets written together with ENABLE, and ring register writes performed around a reset's end
#include <algorithm>
#include <bitset>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "aimed_run.h"

namespace ipk {

namespace {

constexpr int kRing = 0;
constexpr uint8_t kCurve = kCurveB233;
constexpr uint32_t kPosted = 3;

// Written to RING_TAIL at the reset's end, 5 modulo the ring's eight entries
constexpr uint32_t kTailWritten = 13;

// Write offsets from the first cycle in which RESETTING reads 0
constexpr int kAimBefore = 4;
constexpr int kAimAfter = 4;

// Doorbell to RESET in the aimed runs, with the point multiplication on its core
constexpr uint64_t kLadderDelay = 2000;
constexpr uint64_t kSurveyRuns = 6;

// Cycles watched after a reset before software posts again
constexpr uint64_t kQuietCycles = 400;
constexpr uint64_t kResetLimit = 20000;

uint16_t ring_register(uint16_t offset) { return uint16_t(IPK_RING(kRing) + offset); }

bool resetting(uint32_t state) { return state & IPK_RING_STATE_RESETTING; }

std::string signed_text(int64_t value) { return (value >= 0 ? "+" : "") + std::to_string(value); }

struct PortRead {
  uint16_t address;
  uint64_t cycle;
  uint32_t value;
};

// Register reads back to back beside the writes of a test. A read is taken in the cycle in which
// its address is accepted, and the next one is offered in the cycle after its data. A read taken
// in a cycle in which the port also accepts a write address or data comes back a cycle late with
// the register as it is one cycle later, so such reads are kept apart.
class ReadTrain {
 public:
  explicit ReadTrain(Harness<Top>& h) : h_(h) {}

  std::vector<PortRead> reads;

  void step(bool start = true) {
    collect();
    if (!open_ && start) {
      uint16_t at = queued_ ? queued_ : ring_register(IPK_RING_STATE);
      queued_ = 0;
      h_.registers.start_read(at);
      open_ = true;
      open_address_ = at;
    }
    h_.tick();
    write_cycles_.insert(h_.registers.write_address_cycle());
    write_cycles_.insert(h_.registers.write_data_cycle());
  }

  // The next read takes this register instead of RING_STATE
  void queue(uint16_t at) { queued_ = at; }

  // Waits for the open read, so that the harness's own reads may follow
  void drain() {
    while (open_) step(false);
    collect();
  }

  bool clean(const PortRead& read) const { return !write_cycles_.count(read.cycle); }

  // RING_STATE reads taken after the given cycle, those beside a write left out
  std::vector<PortRead> states(uint64_t after = 0) const {
    std::vector<PortRead> found;
    for (const PortRead& read : reads) {
      if (read.address == ring_register(IPK_RING_STATE) && read.cycle > after && clean(read)) found.push_back(read);
    }
    return found;
  }

 private:
  void collect() {
    if (open_ && !h_.registers.read_open()) {
      reads.push_back({open_address_, h_.registers.read_address_cycle(), h_.registers.read_data()});
      open_ = false;
    }
  }

  Harness<Top>& h_;
  bool open_ = false;
  uint16_t open_address_ = 0;
  uint16_t queued_ = 0;
  std::set<uint64_t> write_cycles_;
};

// Port cycles of one ring reset, from the offer of its RESET write. ended is the first RING_STATE
// read after the write's response with RESETTING 0.
struct ResetSpan {
  uint64_t start = 0;
  uint64_t performed = 0;
  uint64_t answered = 0;
  uint64_t ended = 0;
  uint32_t state = 0;
  uint32_t control = 0;
  bool control_read = false;
};

// Survey runs hold their first read for delay cycles. An aimed run offers a write of value at
// address in cycle aim, and its reads are timed so that one is taken in the cycle before.
// Cycles count from the offer of the RESET write.
struct PortPlan {
  uint64_t delay = 0;
  uint64_t aim = 0;
  uint64_t spacing = 0;
  uint16_t address = 0;
  uint32_t value = 0;
  bool read_control = false;
};

// Descriptor reads of the ring accepted from the given cycle on
std::vector<uint64_t> descriptor_reads(const Harness<Top>& h, const RingConfig& config, uint32_t entries,
                                       uint64_t from) {
  std::vector<uint64_t> cycles;
  uint64_t limit = config.base + IPK_DESC_BYTES * entries;
  for (const ReadBurst& burst : h.bus.reads) {
    if (burst.accept_cycle >= from && burst.address < limit && burst.address + 8 * burst.beats > config.base) {
      cycles.push_back(burst.accept_cycle);
    }
  }
  return cycles;
}

class ResetCases {
 public:
  ResetCases(int argc, char** argv, uint64_t seed) : bench(argc, argv, seed), seed_(seed) {}

  TopBench bench;

  Checker& checker() { return bench.h.checker; }
  const RingConfig& config() const { return bench.engine.ring_config(kRing); }
  uint32_t entries() const { return bench.engine.entries(kRing); }

  // RING_CTRL write with RESET beside RING_STATE reads, until RESETTING reads 0 after its response
  ResetSpan reset_ring(ReadTrain& train, uint32_t control, const std::string& where, const PortPlan& plan) {
    auto& h = bench.h;
    ResetSpan span;
    h.registers.start_write(ring_register(IPK_RING_CTRL), control);
    span.start = h.cycle();
    uint64_t aim = span.start + plan.aim;
    uint64_t before = aim - 1;
    bool answered = false;
    auto done = [&] {
      if (!answered || (plan.aim && (h.cycle() <= aim + plan.spacing || h.registers.write_open()))) return false;
      for (const PortRead& read : train.states(span.answered)) {
        if (!resetting(read.value)) return true;
      }
      return false;
    };

    while (!done() && h.cycle() - span.start < kResetLimit) {
      if (!answered && !h.registers.write_open()) {
        answered = true;
        checker().check(h.registers.write_response() == 0, where + ": RESET write answers OKAY");
        span.performed = h.registers.write_performed();
        span.answered = h.registers.write_answered();
        if (plan.read_control) train.queue(ring_register(IPK_RING_CTRL));
      }
      if (plan.aim && h.cycle() == aim) {
        if (!checker().check(answered, where + ": aimed write offered after the RESET's response")) checker().abort(where);
        h.registers.start_write(plan.address, plan.value);
      }
      bool held = h.cycle() < span.start + plan.delay;
      if (plan.aim) held |= (h.cycle() < before && h.cycle() + plan.spacing > before) || h.cycle() == aim;
      train.step(!held);
    }
    train.drain();
    if (!checker().check(done(), where + ": RESET answered and RESETTING clears")) checker().abort(where);

    for (const PortRead& read : train.reads) {
      if (read.address == ring_register(IPK_RING_CTRL) && read.cycle > span.answered) {
        span.control = read.value;
        span.control_read = true;
        break;
      }
    }
    for (const PortRead& read : train.states(span.answered)) {
      if (!resetting(read.value)) {
        span.ended = read.cycle;
        span.state = read.value;
        break;
      }
    }
    return span;
  }

  // Ring registers as a finished reset leaves them
  void check_cleared(const ResetSpan& span, const std::string& where) {
    auto& h = bench.h;
    checker().check(span.state == 0, where + ": RING_STATE 0 once RESETTING reads 0");
    uint32_t pointers[] = {h.read(ring_register(IPK_RING_HEAD)), h.read(ring_register(IPK_RING_TAIL)),
                           h.read(ring_register(IPK_RING_CQ_HEAD)), h.read(ring_register(IPK_RING_CQ_TAIL))};
    bool zero = pointers[0] == 0 && pointers[1] == 0 && pointers[2] == 0 && pointers[3] == 0;
    if (!checker().check(zero, where + ": RING_HEAD, RING_TAIL, RING_CQ_HEAD and RING_CQ_TAIL 0")) {
      char text[96];
      std::snprintf(text, sizeof(text), "RING_HEAD %u, RING_TAIL %u, RING_CQ_HEAD %u, RING_CQ_TAIL %u", pointers[0],
                    pointers[1], pointers[2], pointers[3]);
      checker().note(where + ": observed " + text);
    }
    checker().check(h.read(ring_register(IPK_RING_CTRL)) == 0, where + ": RING_CTRL 0");
    checker().check(h.read(ring_register(IPK_RING_STATE)) == 0, where + ": RING_STATE 0");
    checker().check(!(h.read(IPK_IRQ_STATUS) & IPK_IRQ_RING(kRing)), where + ": IRQ_STATUS bit of the ring 0");
  }

  // Nothing of the ring on the memory port since the reset. RING_HEAD had reached RING_TAIL and
  // every posted descriptor had been read, so no descriptor read is due from the RESET write on.
  void check_quiet(const ResetSpan& span, const std::vector<int>& jobs, const std::string& where) {
    auto& h = bench.h;
    std::string times = "RESET performed at cycle " + std::to_string(span.performed) + ", answered at +" +
                        std::to_string(span.answered - span.performed) + ", RESETTING read 0 at +" +
                        std::to_string(span.ended - span.performed);
    std::vector<uint64_t> fetches = descriptor_reads(h, config(), entries(), span.performed);
    if (!checker().check(fetches.empty(), where + ": no descriptor read of the ring after the RESET")) {
      std::string cycles;
      for (uint64_t cycle : fetches) cycles += " +" + std::to_string(cycle - span.performed);
      checker().note(where + ": " + times + "; descriptor AR at" + cycles);
    }
    BurstTimes records = write_bursts(h, config().cq_base, 2 * entries(), span.answered + 1);
    if (!checker().check(!records.found, where + ": no completion record of the ring after the response")) {
      checker().note(where + ": " + times + "; record AW at +" + std::to_string(records.first - span.performed));
    }
    for (int job : jobs) {
      const Descriptor& d = bench.engine.jobs[job].descriptor;
      BurstTimes results = write_bursts(h, d.result_addr, bench.engine.result_length(d), span.answered + 1);
      checker().check(!results.found, where + ": no result of job " + std::to_string(job) + " after the response");
    }
  }

  // Two fresh point multiplications at indices 0 and 1, posted and then enabled
  void run_fresh(const std::string& where) {
    auto& h = bench.h;
    Engine<Top>& engine = bench.engine;
    const Curve& curve = bench.curve(kCurve);
    engine.forget_ring(kRing);
    h.memory.fill(config().cq_base, 2 * entries(), 0);
    int jobs[2];
    for (int i = 0; i < 2; ++i) {
      Affine point = curve.mul_generator(bench.random.nonzero_below(curve.order()));
      jobs[i] = engine.submit(kRing, bench.point_mul(0, kCurve, point, bench.random.nonzero_below(curve.order())));
      checker().check(engine.jobs[jobs[i]].index == uint32_t(i),
                      where + ": fresh job " + std::to_string(i) + " at index " + std::to_string(i));
    }
    engine.doorbell(kRing);
    engine.enable_ring(kRing);
    engine.wait_all(200000);
    for (int i = 0; i < 2; ++i) {
      const JobEntry& entry = engine.jobs[jobs[i]];
      checker().check(entry.done && entry.record.status == IPK_STATUS_OK && entry.record.phase,
                      where + ": fresh job " + std::to_string(i) + " ends OK with PHASE 1");
    }
    uint32_t slots = (1u << engine.jobs[jobs[0]].cq_slot) | (1u << engine.jobs[jobs[1]].cq_slot);
    checker().check(slots == 3, where + ": fresh records at queue indices 0 and 1");
    checker().check(h.read(ring_register(IPK_RING_HEAD)) == 2 && h.read(ring_register(IPK_RING_CQ_TAIL)) == 2,
                    where + ": RING_HEAD and RING_CQ_TAIL 2 after the fresh jobs");
  }

  // Three NOPs with their records, or three point multiplications running, then a RING_CTRL
  // write of control
  void stale_fetch(uint32_t control, bool running) {
    auto& h = bench.h;
    Engine<Top>& engine = bench.engine;
    char name[64];
    std::snprintf(name, sizeof(name), "RING_CTRL 0x%x with %s", control,
                  running ? "three point multiplications running" : "three NOPs completed");
    std::string where = name;
    restart(bench, seed_);

    std::vector<int> jobs;
    const Curve& curve = bench.curve(kCurve);
    for (uint32_t i = 0; i < kPosted; ++i) {
      Descriptor d = running ? bench.point_mul(0, kCurve, curve.mul_generator(bench.random.nonzero_below(curve.order())),
                                               bench.random.nonzero_below(curve.order()))
                             : bench.nop();
      jobs.push_back(engine.submit(kRing, d));
    }
    engine.doorbell(kRing);
    if (running) {
      h.wait_until(
          [&] {
            uint32_t busy = (h.read(IPK_STATUS) & IPK_STATUS_CORE_BUSY_MASK) >> IPK_STATUS_CORE_BUSY_SHIFT;
            return std::bitset<4>(busy).count() == kPosted;
          },
          20000, where + ": three cores run");
    } else {
      h.wait_until([&] { return h.read(ring_register(IPK_RING_CQ_TAIL)) == kPosted; }, 20000, where + ": records written");
      engine.collect(kRing);
      checker().check(engine.pending(kRing) == 0, where + ": NOPs collected");
      checker().check(!(h.read(ring_register(IPK_RING_STATE)) & IPK_RING_STATE_BUSY), where + ": no job in flight");
    }
    checker().check(h.read(ring_register(IPK_RING_HEAD)) == kPosted, where + ": RING_HEAD 3 before the reset");

    ReadTrain train(h);
    PortPlan plan;
    plan.read_control = true;
    ResetSpan span = reset_ring(train, control, where, plan);
    for (uint64_t i = 0; i < kQuietCycles; ++i) train.step();
    train.drain();
    checker().note(where + ": RESET performed at cycle " + std::to_string(span.performed) + ", answered at +" +
                   std::to_string(span.answered - span.performed) + ", RESETTING first read 0 at +" +
                   std::to_string(span.ended - span.performed));

    checker().check(span.control_read && !(span.control & IPK_RING_CTRL_ENABLE),
                    where + ": RING_CTRL.ENABLE reads 0 after the response");
    check_cleared(span, where);
    h.idle(kQuietCycles);
    h.wait_until([&] { return h.bus.idle(); }, 2000, where + ": memory port idle");
    check_quiet(span, running ? jobs : std::vector<int>(), where);
    run_fresh(where);
  }

  // A RESET of the ring alone while one B-233 point multiplication runs, so that the reset
  // outlasts its write's response by the time the core takes to stop and clear
  ResetSpan running_reset(ReadTrain& train, const PortPlan& plan, const std::string& where) {
    auto& h = bench.h;
    restart(bench, seed_);
    const Curve& curve = bench.curve(kCurve);
    Affine point = curve.mul_generator(bench.random.nonzero_below(curve.order()));
    bench.engine.submit(kRing, bench.point_mul(0, kCurve, point, bench.random.nonzero_below(curve.order())));
    bench.engine.doorbell(kRing);
    h.idle(kLadderDelay);
    checker().check(h.read(IPK_STATUS) & IPK_STATUS_CORE_BUSY_MASK, where + ": the point multiplication runs");
    return reset_ring(train, IPK_RING_CTRL_RESET, where, plan);
  }

  // RESETTING in every cycle of the reset, from survey runs whose reads start one cycle apart
  bool survey() {
    int64_t fall = -1;
    for (uint64_t delay = 0; delay < kSurveyRuns && fall < 0; ++delay) {
      std::string where = "survey " + std::to_string(delay);
      ReadTrain train(bench.h);
      ResetSpan span = running_reset(train, PortPlan{delay}, where);
      if (delay == 0) {
        performed_ = span.performed - span.start;
        answered_ = span.answered - span.start;
        std::vector<PortRead> states = train.states(span.answered);
        for (size_t i = 1; i < states.size(); ++i) spacing_ = std::max(spacing_, states[i].cycle - states[i - 1].cycle);
        check_cleared(span, where);
      }
      checker().check(span.performed - span.start == performed_ && span.answered - span.start == answered_,
                      where + ": RESET performed and answered in the cycles of the first survey");
      for (const PortRead& read : train.states()) profile_[read.cycle - span.start] = resetting(read.value);

      // The end is the first cycle read 0 after a 1, with every cycle from the RESET on read
      bool risen = false;
      for (uint64_t cycle = performed_ + 1; cycle <= performed_ + kResetLimit; ++cycle) {
        auto found = profile_.find(cycle);
        if (found == profile_.end()) break;
        risen |= found->second;
        if (risen && !found->second && fall < 0) fall = int64_t(cycle);
        if (fall >= 0 && int64_t(cycle) == fall + kAimAfter) break;
      }
      if (fall >= 0 && !profile_.count(uint64_t(fall + kAimAfter))) fall = -1;
    }
    if (!checker().check(fall >= 0, "survey reads RESETTING in every cycle of the reset")) return false;
    end_ = uint64_t(fall);

    std::string bits;
    for (const auto& [cycle, value] : profile_) {
      if (cycle > performed_ && cycle <= end_ + kAimAfter) bits += value ? '1' : '0';
      if (cycle > end_) checker().check(!value, "survey: RESETTING stays 0 from +" + std::to_string(end_));
    }
    checker().note("survey: RESET performed at +" + std::to_string(performed_) + " and answered at +" +
                   std::to_string(answered_) + ", reads " + std::to_string(spacing_) +
                   " cycles apart, RESETTING first 0 at +" + std::to_string(end_) + ", RESETTING from +" +
                   std::to_string(performed_ + 1) + ": " + bits);
    return true;
  }

  // A RING_TAIL or RING_CTRL.ENABLE write performed offset cycles from the reset's end. A write
  // is performed in the cycle in which the later of its address and data is accepted, and it
  // takes effect before its response. The RESETTING of that cycle comes from the survey, which
  // this run repeats cycle for cycle, because the read taken beside a write shows the next cycle.
  // Returns 1 when the write must be ignored, 0 when it must take effect, -1 on a failed aim.
  int aimed_write(bool enable, int offset) {
    auto& h = bench.h;
    Engine<Top>& engine = bench.engine;
    std::string where = std::string(enable ? "RING_CTRL.ENABLE" : "RING_TAIL") + " write at reset end " +
                        signed_text(offset);
    PortPlan plan;
    plan.aim = end_ + offset;
    plan.spacing = spacing_;
    plan.address = ring_register(enable ? IPK_RING_CTRL : IPK_RING_TAIL);
    plan.value = enable ? IPK_RING_CTRL_ENABLE : kTailWritten;
    ReadTrain train(h);
    ResetSpan span = running_reset(train, plan, where);

    uint64_t performed = h.registers.write_performed();
    checker().check(h.registers.write_response() == 0, where + ": answered OKAY");
    if (!checker().check(performed == span.start + plan.aim, where + ": performed in the aimed cycle")) return -1;
    int mismatches = 0;
    bool before = false;
    for (const PortRead& read : train.states()) {
      auto found = profile_.find(read.cycle - span.start);
      if (found == profile_.end()) continue;
      mismatches += found->second != resetting(read.value);
      before |= read.cycle + 1 == performed;
    }
    checker().check(before, where + ": a RING_STATE read taken in the cycle before the write");
    if (!checker().check(mismatches == 0, where + ": RESETTING as in the survey")) return -1;
    bool ignored = profile_.at(plan.aim);

    uint32_t head = h.read(ring_register(IPK_RING_HEAD));
    uint32_t cq_head = h.read(ring_register(IPK_RING_CQ_HEAD));
    uint32_t cq_tail = h.read(ring_register(IPK_RING_CQ_TAIL));
    checker().check(head == 0 && cq_head == 0 && cq_tail == 0, where + ": RING_HEAD, RING_CQ_HEAD and RING_CQ_TAIL 0");
    uint32_t tail = h.read(ring_register(IPK_RING_TAIL));
    uint32_t control = h.read(ring_register(IPK_RING_CTRL));
    std::string seen = std::string("RESETTING ") + (ignored ? "1" : "0") + " in its cycle";
    char observed[64];
    std::snprintf(observed, sizeof(observed), "RING_TAIL %u, RING_CTRL 0x%x", tail, control);
    checker().note(where + " (cycle +" + std::to_string(plan.aim) + "): " + seen + ", observed " + observed);

    if (!enable) {
      uint32_t expected = ignored ? 0 : kTailWritten % entries();
      checker().check(tail == expected && control == 0, where + ": " + seen + ", so RING_TAIL reads " +
                                                            std::to_string(expected));
      return ignored;
    }

    checker().check(control == (ignored ? 0 : IPK_RING_CTRL_ENABLE) && tail == 0,
                    where + ": " + seen + ", so ENABLE reads " + (ignored ? "0" : "1"));
    engine.forget_ring(kRing);
    h.memory.fill(config().cq_base, 2 * entries(), 0);
    int nop = engine.submit(kRing, bench.nop());
    uint64_t posted = h.cycle();
    engine.doorbell(kRing);
    if (ignored) {
      h.idle(kQuietCycles);
      checker().check(descriptor_reads(h, config(), entries(), posted).empty(), where + ": a posted NOP is not fetched");
    } else {
      engine.wait_all(4 * kQuietCycles);
      const JobEntry& entry = engine.jobs[nop];
      checker().check(!descriptor_reads(h, config(), entries(), posted).empty() && entry.done &&
                          entry.record.status == IPK_STATUS_OK && entry.cq_slot == 0 && entry.record.phase,
                      where + ": a posted NOP is fetched and completes at index 0 with PHASE 1");
    }
    return ignored;
  }

  // Every offset for both registers, with writes on each side of the end
  void aim_writes() {
    if (!survey()) return;
    for (bool enable : {false, true}) {
      int outcomes[2] = {};
      for (int offset = -kAimBefore; offset <= kAimAfter; ++offset) {
        int ignored = aimed_write(enable, offset);
        if (ignored >= 0) ++outcomes[ignored];
      }
      checker().check(outcomes[0] > 0 && outcomes[1] > 0,
                      std::string(enable ? "RING_CTRL.ENABLE" : "RING_TAIL") + " writes with RESETTING 0 (" +
                          std::to_string(outcomes[0]) + ") and with RESETTING 1 (" + std::to_string(outcomes[1]) +
                          ") in their cycle");
    }
  }

 private:
  uint64_t seed_;
  std::map<uint64_t, bool> profile_;
  uint64_t performed_ = 0;
  uint64_t answered_ = 0;
  uint64_t spacing_ = 0;
  uint64_t end_ = 0;
};

}  // namespace

// A RESET written together with ENABLE (0x5), or with ENABLE and ABORT (0x7), must leave the ring
// disabled and cleared with no descriptor read after it, and two fresh jobs then run from index 0.
// Then RING_TAIL and RING_CTRL.ENABLE writes are aimed at each cycle around a reset's end.
int test_reset_enable(int argc, char** argv, const Options& options) {
  ResetCases cases(argc, argv, options.seed);
  cases.stale_fetch(IPK_RING_CTRL_RESET | IPK_RING_CTRL_ENABLE, false);
  cases.stale_fetch(IPK_RING_CTRL_RESET | IPK_RING_CTRL_ABORT | IPK_RING_CTRL_ENABLE, false);
  cases.stale_fetch(IPK_RING_CTRL_RESET | IPK_RING_CTRL_ENABLE, true);
  cases.aim_writes();
  return cases.bench.finish();
}

}  // namespace ipk
