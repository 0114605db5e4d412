// Ring abort, key zeroize and entropy failure against each phase of a running job
#include <algorithm>

#include "bench.h"

namespace ipk {

namespace {

enum Phase { kIdle, kHeader, kOperands, kRandom, kCall, kKey, kScalar, kStore, kFinish };
const char* const kPhaseNames[] = {"idle", "header", "operands", "random", "call", "key", "scalar", "store", "finish"};

// Controller states in the order of state_e in ipk_proto_pkg
constexpr uint8_t kStateIdle = 0;
constexpr uint8_t kStateSetup = 2;
constexpr uint8_t kStateKey = 12;

Phase phase_of(uint8_t state) {
  static const Phase phases[16] = {kIdle, kHeader, kHeader, kOperands, kOperands, kOperands, kCall, kCall,
                                   kCall, kRandom, kScalar, kStore, kKey, kScalar, kFinish, kFinish};
  return phases[state & 15];
}

// The controller register of every core, sampled after each edge. The packed register starts
// with the state (4 bits), step (5), count (8), bank, queued, queued bank and killed flags.
class PhaseWatch {
 public:
  struct Core {
    bool running = false;
    uint64_t start = 0;
    std::vector<uint8_t> states;
    uint64_t kill = 0;
    Phase kill_phase = kIdle;
    uint8_t state = kStateIdle;
    bool killed = false;
    bool queued = false;
  };

  PhaseWatch(Harness<Top>& h, const ModelAccess& access) {
    for (int core = 0; core < kCores; ++core) {
      ctrl_[core] = access.find(core_scope(core, "u_proto"), "ctrl_q");
      h.checker.check(bool(ctrl_[core]), "core " + std::to_string(core) + ": ctrl_q of ipk_proto is public");
    }
    h.after_edge.push_back([this](const Top&, uint64_t cycle) { sample(cycle); });
  }

  Core core[kCores];

  // The core that started most recently after the given cycle, or -1
  int started_after(uint64_t cycle) const {
    int found = -1;
    for (int c = 0; c < kCores; ++c) {
      if (core[c].start > cycle && (found < 0 || core[c].start > core[found].start)) found = c;
    }
    return found;
  }

  int running() const {
    int count = 0;
    for (const Core& c : core) count += c.state != kStateIdle;
    return count;
  }

  int queued() const {
    int count = 0;
    for (const Core& c : core) count += c.queued;
    return count;
  }

 private:
  bool field(int c, uint32_t from_top) const { return ctrl_[c].bit(0, ctrl_[c].bits - 1 - from_top); }

  void sample(uint64_t cycle) {
    for (int c = 0; c < kCores; ++c) {
      if (!ctrl_[c]) continue;
      uint8_t state = 0;
      for (uint32_t i = 0; i < 4; ++i) state = static_cast<uint8_t>(state << 1 | field(c, i));
      bool killed = field(c, 20);
      Core& k = core[c];
      if (!k.running && state != kStateIdle) {
        k.running = true;
        k.start = cycle;
        k.states.clear();
        k.kill = 0;
      }
      if (k.running) {
        // The kill was taken on this edge, while the register still held the last sample
        if (killed && !k.killed && !k.kill) {
          k.kill = cycle;
          k.kill_phase = phase_of(k.state);
        }
        k.states.push_back(state);
        if (state == kStateIdle) k.running = false;
      }
      k.state = state;
      k.killed = killed;
      k.queued = field(c, 18);
    }
  }

  ModelVariable ctrl_[kCores];
};

struct Segment {
  Phase phase;
  size_t start;
  size_t length;
};

std::vector<Segment> segments(const std::vector<uint8_t>& states) {
  std::vector<Segment> list;
  for (size_t i = 0; i < states.size(); ++i) {
    Phase phase = phase_of(states[i]);
    if (!list.empty() && list.back().phase == phase) {
      ++list.back().length;
    } else {
      list.push_back({phase, i, 1});
    }
  }
  return list;
}

enum class Event { kAbort, kZeroize };

class PhaseBench {
 public:
  PhaseBench(int argc, char** argv, uint64_t seed)
      : bench(argc, argv, seed), h(bench.h), engine(bench.engine), access(h.context()), watch(h, access) {}

  TopBench bench;
  Harness<Top>& h;
  Engine<Top>& engine;
  ModelAccess access;
  PhaseWatch watch;
  // Cycles from the start of the register write to the kill, measured on the first of each
  int latency[2] = {-1, -1};

  static constexpr int kRing = 0;
  static constexpr uint8_t kSign = IPK_DESC_FLAG_USAGE_SIGN;

  Descriptor key_gen(int slot) { return bench.key_gen(0, kCurveB233, slot, kSign); }

  Descriptor sign(int slot) {
    int bits = bench.digest_bits(kCurveB233);
    return bench.sign(0, kCurveB233, bench.random.bits(bits), bits, Bn(0), slot);
  }

  // Submits one job and returns its index and the core that took it
  std::pair<int, int> start(const Descriptor& d, const std::string& what) {
    uint64_t submitted = h.cycle();
    int job = engine.submit(kRing, d);
    engine.doorbell(kRing);
    int core = -1;
    h.wait_until([&] { return (core = watch.started_after(submitted)) >= 0; }, 100000, what + ": the job starts");
    return {job, core};
  }

  // Waits for the job's record and checks the slot and the core
  void finish(int job, int core, int slot, const std::string& what) {
    engine.wait_all(200000, 64);
    h.checker.check(engine.jobs[job].done, what + ": record written");
    if (slot >= 0) {
      h.checker.check(h.read(IPK_KEY_META(slot)) == engine.slots[slot].meta(),
                      what + ": slot " + std::to_string(slot) + " metadata against the model");
    }
    if (core >= 0) check_core_zeroized(h, access, core, what);
  }

  // Register write offered from the next cycle, with no delay on any channel
  void write_now(uint16_t address, uint32_t data) {
    h.registers.timing.address_delay_max = 0;
    h.registers.timing.data_delay_max = 0;
    h.registers.start_write(address, data);
  }

  void fire(Event event, int job, int slot) {
    JobEntry& entry = engine.jobs[job];
    if (event == Event::kAbort) {
      entry.prediction.also.insert(Status::kAborted);
      write_now(IPK_RING(kRing) + IPK_RING_CTRL, IPK_RING_CTRL_ABORT);
    } else {
      std::vector<ZeroizeJob> open = {{&entry.descriptor, &entry.prediction, ZeroizeStage::kRunning}};
      predict_zeroize(engine.slots, 1u << slot, open);
      write_now(IPK_KEY_CMD, IPK_KEY_CMD_ZEROIZE_SLOT << IPK_KEY_CMD_CMD_SHIFT | uint32_t(slot) << IPK_KEY_CMD_SLOT_SHIFT);
    }
  }

  // After an abort the ring is disabled until the abort is over
  void settle(Event event) {
    h.wait_until([&] { return !h.registers.write_open(); }, 1000, "event write answered");
    h.registers.timing = RegisterTiming();
    if (event == Event::kAbort) {
      h.wait_until(
          [&] { return (h.read(IPK_RING(kRing) + IPK_RING_STATE) & (IPK_RING_STATE_ABORTING | IPK_RING_STATE_BUSY)) == 0; },
          100000, "abort ends");
      engine.enable_ring(kRing);
    }
  }

  // Runs the job and has the event's kill taken at sample `at` of the job's run
  void kill_at(const Descriptor& d, Event event, int slot, size_t at, Phase target, const std::string& what) {
    auto [job, core] = start(d, what);
    if (core < 0) return;
    int e = static_cast<int>(event);
    uint64_t when = watch.core[core].start + at + 1 - std::max(latency[e], 0);
    h.checker.check(when >= h.cycle(), what + ": the event can be started in time");
    while (h.cycle() < when) h.tick();
    uint64_t fired = h.cycle();
    fire(event, job, slot);
    h.wait_until([&] { return watch.core[core].kill != 0; }, 200000, what + ": kill taken");
    if (latency[e] < 0) latency[e] = static_cast<int>(watch.core[core].kill - fired);
    h.checker.check(watch.core[core].kill - fired == uint64_t(latency[e]),
                    what + ": kill " + std::to_string(watch.core[core].kill - fired) + " cycles after the write");
    h.checker.check(watch.core[core].kill_phase == target,
                    what + ": kill taken in the " + kPhaseNames[watch.core[core].kill_phase] + " phase");
    settle(event);
    finish(job, core, slot, what);
  }

  // The first segment of the phase with two cycles of room on either side, or else the roomiest one,
  // that can still be reached after the job starts
  bool aim(const std::vector<Segment>& run, Phase phase, Event event, size_t& at) {
    int lead = std::max(latency[static_cast<int>(event)], 0);
    bool found = false;
    size_t best = 0;
    for (const Segment& s : run) {
      if (s.phase != phase || best >= 3) continue;
      size_t last = s.start + s.length - 1;
      if (last + 1 < size_t(lead)) continue;
      size_t middle = std::max(s.start + s.length / 2, size_t(lead));
      size_t reach = std::min(last, middle);
      size_t room = std::min(reach - s.start, last - reach) + 1;
      if (!found || room > best) {
        found = true;
        best = room;
        at = reach;
      }
    }
    return h.checker.check(found, std::string("a ") + kPhaseNames[phase] + " phase to aim at");
  }

  // Raises the health flag in the first cycle in which the core's state passes the test. The
  // flag reaches every core in the same cycle, so the phase is exact.
  void entropy_when(int core, const std::function<bool(uint8_t)>& ready, const std::string& what) {
    h.wait_until([&] { return ready(watch.core[core].state); }, 400000, what + ": phase reached");
    h.entropy.health_fail = true;
    h.idle(8);
    h.entropy.health_fail = false;
  }

  void wait_refill(const std::string& what) {
    h.wait_until([&] { return (h.read(IPK_STATUS) & IPK_STATUS_ENT_FAIL) == 0; }, 200000, what + ": entropy refilled");
  }
};

}  // namespace

// With key_read_zeroize, only as far as the zeroize of a signature's key read, which
// test-top-cover-key-zeroize runs on its own
int run_phases(int argc, char** argv, const Options& options, bool key_read_zeroize) {
  PhaseBench pb(argc, argv, options.seed);
  TopBench& bench = pb.bench;
  auto& h = pb.h;
  Checker& checker = h.checker;
  Engine<Top>& engine = pb.engine;
  PhaseWatch& watch = pb.watch;

  // The entropy port offers a word in every cycle, and bit 8 of every word is clear, so every
  // candidate of B-233 (233-bit n) is accepted at once and repeated jobs keep their timing
  h.entropy.valid_rate = 1.0;
  h.entropy.filter = [](uint32_t word) { return word & ~(1u << 8); };
  h.reset();
  bench.standard_setup(1, 1);

  // The whole key generation once, for the phase offsets; it leaves a signing key in slot 0
  auto [survey_job, survey_core] = pb.start(pb.key_gen(0), "survey");
  if (survey_core < 0) return bench.finish();
  engine.wait_all(400000, 64);
  std::vector<Segment> keygen = segments(watch.core[survey_core].states);
  checker.check(engine.jobs[survey_job].record.status == IPK_STATUS_OK && engine.slots[0].valid,
                "survey key generation OK into slot 0");
  std::printf("     key generation: %zu cycles, %zu phase changes\n", watch.core[survey_core].states.size(),
              keygen.size());

  // Abort of a signature in its ladder call, which also measures the abort latency. The call is
  // taken on its first cycle, and its thousands of cycles leave room for any latency.
  auto [sign_job, sign_core] = pb.start(pb.sign(0), "abort in the ladder call");
  bool key_seen = false;
  h.wait_until(
      [&] {
        key_seen |= phase_of(watch.core[sign_core].state) == kKey;
        return key_seen && phase_of(watch.core[sign_core].state) == kScalar;
      },
      100000, "signature reaches its scalar load");
  h.wait_until([&] { return phase_of(watch.core[sign_core].state) == kCall; }, 100000, "signature reaches its ladder");
  uint64_t fired = h.cycle();
  pb.fire(Event::kAbort, sign_job, 0);
  h.wait_until([&] { return watch.core[sign_core].kill != 0; }, 100000, "abort in the ladder call: kill taken");
  pb.latency[0] = static_cast<int>(watch.core[sign_core].kill - fired);
  checker.check(watch.core[sign_core].kill_phase == kCall, "abort in the ladder call taken in the call phase");
  std::vector<Segment> signing = segments(watch.core[sign_core].states);
  pb.settle(Event::kAbort);
  pb.finish(sign_job, sign_core, 0, "abort in the ladder call");
  std::printf("     abort latency %d cycles\n", pb.latency[0]);

  // The key read of a signature: abort, health failure, then zeroize of the slot
  size_t at = 0;
  if (!key_read_zeroize && pb.aim(signing, kKey, Event::kAbort, at)) {
    pb.kill_at(pb.sign(0), Event::kAbort, 0, at, kKey, "abort in the key read");
  }
  if (!key_read_zeroize) {
    auto [job, core] = pb.start(pb.sign(0), "health failure in the key read");
    pb.entropy_when(core, [](uint8_t state) { return state == kStateKey; }, "health failure in the key read");
    predict_entropy_failure(engine.jobs[job].prediction, engine.jobs[job].descriptor, engine.slots);
    pb.finish(job, core, 0, "health failure in the key read");
    checker.check(engine.jobs[job].record.status == IPK_STATUS_ENTROPY_FAIL, "health failure in the key read: ENTROPY_FAIL");
    pb.wait_refill("health failure in the key read");
  }

  // Zeroize latency from a key generation in its longest call, then the signature's key read
  {
    auto [job, core] = pb.start(pb.key_gen(1), "zeroize in a call");
    const Segment* longest = nullptr;
    for (const Segment& s : keygen) {
      if (s.phase == kCall && (!longest || s.length > longest->length)) longest = &s;
    }
    if (checker.check(longest != nullptr, "key generation has a call")) {
      while (h.cycle() <= watch.core[core].start + longest->start) h.tick();
      fired = h.cycle();
      pb.fire(Event::kZeroize, job, 1);
      h.wait_until([&] { return watch.core[core].kill != 0; }, 100000, "zeroize in a call: kill taken");
      pb.latency[1] = static_cast<int>(watch.core[core].kill - fired);
      checker.check(watch.core[core].kill_phase == kCall, "zeroize in a call taken in the call phase");
      std::printf("     zeroize latency %d cycles\n", pb.latency[1]);
    }
    pb.settle(Event::kZeroize);
    pb.finish(job, core, 1, "zeroize in a call");
  }
  if (key_read_zeroize) {
    if (pb.aim(signing, kKey, Event::kZeroize, at)) {
      pb.kill_at(pb.sign(0), Event::kZeroize, 0, at, kKey, "zeroize in the key read");
    }
    return bench.finish();
  }

  // Key generation: abort and zeroize in every other phase
  for (Event event : {Event::kAbort, Event::kZeroize}) {
    for (Phase phase : {kHeader, kOperands, kRandom, kScalar, kStore}) {
      std::string what = std::string(event == Event::kAbort ? "abort" : "zeroize") + " in the " + kPhaseNames[phase] +
                         " phase of a key generation";
      if (pb.aim(keygen, phase, event, at)) pb.kill_at(pb.key_gen(1), event, 1, at, phase, what);
    }
  }

  // The finish phase: a second kill while the first one's zeroize runs. The later status is the
  // one reported, and the model accepts both.
  for (Event first : {Event::kAbort, Event::kZeroize}) {
    Event second = first == Event::kAbort ? Event::kZeroize : Event::kAbort;
    std::string what = std::string(second == Event::kAbort ? "abort" : "zeroize") + " in the finish phase";
    auto [job, core] = pb.start(pb.key_gen(1), what);
    h.wait_until([&] { return phase_of(watch.core[core].state) == kOperands; }, 100000, what + ": operands reached");
    pb.fire(first, job, 1);
    h.wait_until([&] { return watch.core[core].kill != 0 && !h.registers.write_open(); }, 100000,
                 what + ": first kill taken");
    uint64_t second_at = h.cycle();
    pb.fire(second, job, 1);
    while (h.cycle() < second_at + uint64_t(pb.latency[static_cast<int>(second)])) h.tick();
    checker.check(phase_of(watch.core[core].state) == kFinish, what + ": the second kill meets the finish phase");
    pb.settle(Event::kAbort);
    pb.finish(job, core, 1, what);
  }

  // Key generation: a health failure in each phase. Set-up comes after the header has named a
  // secret job, and the finish phase is that of an aborted job.
  struct Target {
    const char* name;
    std::function<bool(uint8_t)> ready;
  };
  const Target targets[] = {
      {"set-up", [](uint8_t state) { return state == kStateSetup; }},
      {"operands", [](uint8_t state) { return phase_of(state) == kOperands; }},
      {"random", [](uint8_t state) { return phase_of(state) == kRandom; }},
      {"call", [](uint8_t state) { return phase_of(state) == kCall; }},
      {"scalar", [](uint8_t state) { return phase_of(state) == kScalar; }},
      {"store", [](uint8_t state) { return phase_of(state) == kStore; }},
  };
  for (const Target& target : targets) {
    std::string what = std::string("health failure in the ") + target.name + " phase of a key generation";
    auto [job, core] = pb.start(pb.key_gen(1), what);
    pb.entropy_when(core, target.ready, what);
    predict_entropy_failure(engine.jobs[job].prediction, engine.jobs[job].descriptor, engine.slots);
    pb.finish(job, core, 1, what);
    checker.check(engine.jobs[job].record.status == IPK_STATUS_ENTROPY_FAIL, what + ": ENTROPY_FAIL");
    pb.wait_refill(what);
  }
  {
    std::string what = "health failure in the finish phase of an aborted key generation";
    auto [job, core] = pb.start(pb.key_gen(1), what);
    h.wait_until([&] { return phase_of(watch.core[core].state) == kOperands; }, 100000, what + ": operands reached");
    pb.fire(Event::kAbort, job, 1);
    h.wait_until([&] { return watch.core[core].kill != 0; }, 100000, what + ": kill taken");
    pb.entropy_when(core, [](uint8_t state) { return phase_of(state) == kFinish; }, what);
    pb.settle(Event::kAbort);
    pb.finish(job, core, 1, what);
    checker.check(engine.jobs[job].record.status == IPK_STATUS_ABORTED, what + ": ABORTED");
    pb.wait_refill(what);
  }

  // A health failure beside a public job, which goes on to its own end
  {
    std::string what = "health failure during a verification";
    auto c = bench.signed_case(kCurveB233);
    Descriptor d = bench.verify(0, kCurveB233, c.digest, c.bits, Bn(0), c.signature.s, c.q);
    auto [job, core] = pb.start(d, what);
    pb.entropy_when(core, [](uint8_t state) { return state != kStateIdle; }, what);
    pb.finish(job, core, -1, what);
    checker.check(engine.jobs[job].record.status == IPK_STATUS_SIG_INVALID, what + ": SIG_INVALID for r = 0");
    pb.wait_refill(what);
  }

  // Five key generations for four cores, so one waits queued behind a running one: a ring abort,
  // then a zeroize of every slot, each with all five in flight
  for (Event event : {Event::kAbort, Event::kZeroize}) {
    std::string what = std::string(event == Event::kAbort ? "abort" : "zeroize") + " with a queued job";
    std::vector<int> jobs;
    for (int slot = 2; slot < 7; ++slot) jobs.push_back(engine.submit(PhaseBench::kRing, pb.key_gen(slot)));
    engine.doorbell(PhaseBench::kRing);
    h.wait_until([&] { return watch.running() == kCores && watch.queued() == 1; }, 200000, what + ": four running, one queued");
    h.idle(200);
    if (event == Event::kAbort) {
      for (int job : jobs) engine.jobs[job].prediction.also.insert(Status::kAborted);
      pb.write_now(IPK_RING(PhaseBench::kRing) + IPK_RING_CTRL, IPK_RING_CTRL_ABORT);
    } else {
      std::vector<ZeroizeJob> open;
      for (int job : jobs) open.push_back({&engine.jobs[job].descriptor, &engine.jobs[job].prediction, ZeroizeStage::kRunning});
      predict_zeroize(engine.slots, ~0u, open);
      pb.write_now(IPK_KEY_CMD, IPK_KEY_CMD_ZEROIZE_ALL << IPK_KEY_CMD_CMD_SHIFT);
    }
    pb.settle(event);
    engine.wait_all(200000, 64);
    Status expected = event == Event::kAbort ? Status::kAborted : Status::kKeyPolicy;
    for (int job : jobs) {
      checker.check(engine.jobs[job].record.status == static_cast<uint8_t>(expected),
                    what + ": job " + std::to_string(job) + " ends " + status_name(expected));
    }
    for (int slot = 0; slot < 7; ++slot) {
      checker.check(h.read(IPK_KEY_META(slot)) == engine.slots[slot].meta(),
                    what + ": slot " + std::to_string(slot) + " metadata against the model");
    }
  }
  return bench.finish();
}

int test_cover_phases(int argc, char** argv, const Options& options) { return run_phases(argc, argv, options, false); }

int test_cover_key_zeroize(int argc, char** argv, const Options& options) {
  return run_phases(argc, argv, options, true);
}

}  // namespace ipk
