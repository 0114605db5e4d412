// Ring error and ring abort aimed at each cycle of a job's staging, held off by the other bank's clear
#include <algorithm>
#include <cstring>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "bench.h"

namespace ipk {

namespace {

constexpr int kJobRing = 0;
constexpr int kVerifyRing = 1;
constexpr int kFillerRing = 2;
constexpr int kDrainRing = 3;
constexpr uint8_t kCurve = kCurveB233;
constexpr uint8_t kSlverr = 2;

// Staging RAM layout of the staging document
constexpr int kBankWords = 128;
constexpr int kOperandAddress = 60;

// The dispatcher scans its eight table entries one a cycle, so every case starts on the same
// phase of that scan
constexpr uint64_t kScanPeriod = 8;

// A bank reads all zero once its last job word is cleared, and the clear of its unused top words
// goes on for up to 56 cycles, so a case waits this long before it starts
constexpr uint64_t kClearTail = 64;

// Fixed read latency of every case
constexpr uint32_t kReadLatency = 4;

// Index 2's descriptor is rung so that it arrives this many cycles before the clear of index 1's
// bank ends, and its staging then waits for that clear
constexpr int64_t kClearLead = 40;

// Cases aimed from a few cycles before the staging window to a few after it
constexpr int64_t kLeadCycles = 4;
constexpr int64_t kTrailCycles = 3;

enum class Mode { kCalibrate, kDiscard, kAbort };

// Cycles of one case
struct Timeline {
  uint64_t start = 0;
  uint64_t ring = 0;             // index 2 and 3 rung
  uint64_t descriptor_read = 0;  // read address of index 2's descriptor
  uint64_t staged = 0;           // index 2's whole operand block in a bank of the core
  uint64_t record_beat = 0;      // last data beat of index 1's record
  uint64_t cleared = 0;          // index 1's bank cleared
  uint64_t response = 0;         // write response of index 1's record
  uint64_t abort = 0;            // ABORT write accepted

  int64_t at(uint64_t cycle) const { return cycle ? int64_t(cycle) - int64_t(start) : -1; }
};

// First cycle in which each watched operand block is whole in a bank of the core
class StagingWatch {
 public:
  StagingWatch(Harness<Top>& h, const ModelAccess& access) {
    for (int core = 0; core < kCores; ++core) ram_[core] = access.find(core_scope(core, "u_proto.u_stage.u_ram"), "storage");
    h.after_edge.push_back([this](const Top&, uint64_t cycle) { sample(cycle); });
  }

  bool ready() const { return ram_[0] && ram_[1] && ram_[2] && ram_[3]; }

  void watch(int core, const std::vector<std::vector<uint64_t>>& blocks) {
    core_ = core;
    blocks_ = blocks;
    staged_.assign(blocks.size(), 0);
    bank_.assign(blocks.size(), -1);
    cleared_ = 0;
  }
  void stop() { core_ = -1; }

  uint64_t staged(size_t block) const { return staged_[block]; }
  // First cycle after the first block was staged in which its bank is clear again
  uint64_t cleared() const { return cleared_; }
  int bank(size_t block) const { return bank_[block]; }

  bool banks_clear(int core) const { return ram_[core].zero(); }
  bool bank_clear(int core, int bank) const { return ram_[core].zero(size_t(bank) * kBankWords, kBankWords); }

 private:
  void sample(uint64_t cycle) {
    if (core_ < 0) return;
    if (staged_[0] && !cleared_ && bank_clear(core_, bank_[0])) cleared_ = cycle;
    for (size_t block = 0; block < blocks_.size(); ++block) {
      if (staged_[block]) continue;
      for (int bank = 0; bank < 2 && !staged_[block]; ++bank) {
        bool whole = true;
        for (size_t i = 0; i < blocks_[block].size() && whole; ++i) {
          whole = ram_[core_].word(size_t(bank) * kBankWords + kOperandAddress + i) == blocks_[block][i];
        }
        if (whole) {
          staged_[block] = cycle;
          bank_[block] = bank;
        }
      }
    }
  }

  ModelVariable ram_[kCores];
  int core_ = -1;
  std::vector<std::vector<uint64_t>> blocks_;
  std::vector<uint64_t> staged_;
  std::vector<int> bank_;
  uint64_t cleared_ = 0;
};

class DiscardBench {
 public:
  DiscardBench(int argc, char** argv, uint64_t seed)
      : bench(argc, argv, seed), h(bench.h), engine(bench.engine), checker(h.checker), access(h.context()),
        cores(h, access), watch(h, access), seed_(seed) {}

  TopBench bench;
  Harness<Top>& h;
  Engine<Top>& engine;
  Checker& checker;
  ModelAccess access;
  CoreMonitor cores;
  StagingWatch watch;

  int core = -1;

  bool setup();
  Timeline run_case(Mode mode, int64_t ring_at, int64_t aim, const std::string& name);
  void finish_with_job();

 private:
  Affine off_curve();
  uint64_t cq_slot(int slot) const { return engine.ring_config(kJobRing).cq_base + IPK_CPL_BYTES * uint64_t(slot); }
  uint32_t ring_read(int ring, uint16_t offset) { return h.read(IPK_RING(ring) + offset); }
  void fixed_timing();
  void check_discard(const Timeline& line, const std::vector<int>& jobs, const std::string& name);
  void check_abort(const Timeline& line, const std::vector<int>& jobs, const std::string& name);
  void reset_job_ring(const std::string& name);

  uint64_t seed_;
};

Affine DiscardBench::off_curve() {
  const Curve& curve = bench.curve(kCurve);
  Affine point = curve.mul_generator(bench.random.nonzero_below(curve.order()));
  do {
    point.y = bench.random.bits(curve.degree());
  } while (curve.on_curve(point));
  return point;
}

// Every channel answers at once and every read after the same latency, so a case repeats its
// timing from the same start
void DiscardBench::fixed_timing() {
  MemoryTiming& timing = h.bus.timing;
  timing.aw_ready = timing.w_ready = timing.ar_ready = 1.0;
  timing.r_valid = timing.b_valid = 1.0;
  timing.read_latency_min = timing.read_latency_max = kReadLatency;
  timing.write_latency_min = timing.write_latency_max = 1;
  h.registers.timing.address_delay_max = 0;
  h.registers.timing.data_delay_max = 0;
  h.registers.timing.response_ready = 1.0;
  h.entropy.valid_rate = 1.0;
}

// Three cores hold a nine-word point multiplication with a second job queued behind it, and
// the fourth core is left with both banks free. The first job goes to a core of its own from
// ring 3, the seven of ring 2 then take a core each while one has both banks free and the
// second bank of every core after that. A ring reset of ring 3 ends the first job, and its
// core runs its queued off-curve job to a quick POINT_INVALID and drains.
bool DiscardBench::setup() {
  h.reset();
  engine.open_window(0, window_base(0), window_base(0) + kWindowBytes);
  for (int ring = 0; ring < 4; ++ring) {
    RingConfig config;
    config.size_log2 = ring == kJobRing ? 4 : 6;
    config.base = engine.allocate(0, 8 * (1u << config.size_log2));
    config.cq_base = engine.allocate(0, 2 * (1u << config.size_log2));
    // Ring 1 wins the first fetch when both rings are rung together
    config.priority = ring == kVerifyRing ? 1 : 0;
    engine.configure_ring(ring, config);
  }
  engine.enable_block();
  for (int ring = 0; ring < 4; ++ring) engine.enable_ring(ring);
  if (!checker.check(watch.ready(), "staging RAM of every core is public")) return false;

  const Curve& curve = bench.curve(kCurve);
  engine.submit(kDrainRing, bench.point_mul(0, kCurve, curve.mul_generator(Bn(3)), bench.random.nonzero_below(curve.order())));
  engine.doorbell(kDrainRing);
  h.wait_until([&] { return cores.any_busy(); }, 20000, "the first job starts");
  for (int k = 0; k < kCores; ++k) {
    if (cores.busy(k)) core = k;
  }
  if (!checker.check(core >= 0, "a core runs the first job")) return false;

  Curve wide = Curve::named("secp521r1");
  uint64_t table = bench.place_table(0, wide);
  for (int i = 0; i < kCores - 1; ++i) {
    Affine point = wide.mul_generator(bench.random.nonzero_below(wide.order()));
    engine.submit(kFillerRing, bench.point_mul_loaded(0, wide, table, point, bench.random.nonzero_below(wide.order())));
  }
  std::vector<int> queued;
  for (int i = 0; i < kCores; ++i) {
    queued.push_back(engine.submit(kFillerRing, bench.point_mul(0, kCurve, off_curve(), Bn(5))));
  }
  engine.doorbell(kFillerRing);
  h.wait_until([&] { return cores.all_busy() && ring_read(kFillerRing, IPK_RING_HEAD) == 2u * kCores - 1; }, 200000,
               "every filler fetched with every core busy");

  h.write(IPK_RING(kDrainRing) + IPK_RING_CTRL, IPK_RING_CTRL_RESET);
  h.wait_until([&] { return (ring_read(kDrainRing, IPK_RING_STATE) & IPK_RING_STATE_RESETTING) == 0; }, 20000,
               "reset of ring 3 ends");
  engine.forget_ring(kDrainRing);
  h.wait_until([&] { return engine.collect(kFillerRing) > 0; }, 20000, "the queued job of the free core ends");
  h.wait_until([&] { return !cores.busy(core) && watch.banks_clear(core); }, 2000, "the free core drains");

  h.write(IPK_ERR_INFO, IPK_ERR_INFO_VALID);
  int ended = 0;
  for (int job : queued) ended += engine.jobs[job].done;
  bool others = true;
  for (int k = 0; k < kCores; ++k) others &= k == core || cores.busy(k);
  std::printf("     core %d is left free, the other three run nine-word point multiplications\n", core);
  return checker.check(ended == 1 && others && !cores.busy(core),
                       "one queued filler ran on the freed core, the other cores stay busy");
}

// One case: ring 1's verification takes the free core, ring 0's NOP and index 1 are rung behind
// it, and index 2 and 3 at start + ring_at, or in calibration with ring_at negative, 16 cycles
// after index 1's bank has been cleared. A ring error case answers index 1's record with SLVERR
// one cycle after its last beat, and an abort case writes ABORT to ring 0 two cycles after it.
// With aim not negative, either is held until aim cycles after index 2's descriptor read.
Timeline DiscardBench::run_case(Mode mode, int64_t ring_at, int64_t aim, const std::string& name) {
  std::printf("  %s\n", name.c_str());
  Timeline line;
  fixed_timing();
  h.wait_until([&] { return !cores.busy(core) && watch.banks_clear(core); }, 2000, name + ": the core is free");
  h.idle(kClearTail);
  h.memory.clear_errors();
  h.memory.fill(cq_slot(0), 2 * 4, 0);
  uint64_t record = cq_slot(1);
  bool ring_error = mode == Mode::kDiscard;
  if (ring_error) h.memory.add_error({record, record + IPK_CPL_BYTES, kSlverr, false, true});

  // With r = 0 the verification ends SIG_INVALID a few hundred cycles after its start, which the
  // error capture leaves alone
  const Curve& curve = bench.curve(kCurve);
  auto signed_case = bench.signed_case(kCurve);
  Descriptor verify = bench.verify(0, kCurve, signed_case.digest, signed_case.bits, Bn(0), signed_case.signature.s,
                                   signed_case.q);
  int verify_job = engine.submit(kVerifyRing, verify);
  std::vector<int> jobs = {engine.submit(kJobRing, bench.nop())};
  std::vector<std::vector<uint64_t>> blocks;
  for (int i = 0; i < 3; ++i) {
    Descriptor d = bench.point_mul(0, kCurve, off_curve(), bench.random.nonzero_below(curve.order()));
    blocks.push_back(h.memory.get(d.operand_addr, 2 * bench.words_p(kCurve) + bench.words_n(kCurve)));
    jobs.push_back(engine.submit(kJobRing, d));
  }
  if (mode == Mode::kAbort) {
    for (int job : jobs) engine.jobs[job].prediction.also.insert(Status::kAborted);
  }
  uint64_t descriptor = engine.ring_config(kJobRing).base + IPK_DESC_BYTES * 2;

  while (h.cycle() % kScanPeriod) h.tick();
  h.reseed(seed_);
  line.start = h.cycle();
  size_t first_read = h.bus.reads.size();
  auto aimed = [&](uint64_t earliest) {
    for (size_t i = first_read; aim >= 0 && i < h.bus.reads.size(); ++i) {
      if (h.bus.reads[i].address == descriptor) return std::max(earliest, h.bus.reads[i].accept_cycle + uint64_t(aim));
    }
    return earliest;
  };
  if (ring_error) {
    h.bus.response_not_before = [&, record](const WriteBurst& burst) {
      return burst.address == record ? aimed(h.cycle() + 1) : 0;
    };
  }
  size_t first_beat = h.bus.beats.size();
  uint64_t abort_at = 0;
  watch.watch(core, blocks);
  engine.doorbell(kVerifyRing);
  h.write(IPK_RING(kJobRing) + IPK_RING_TAIL, 2);

  // Index 2 and 3 rung, and the abort written, each in its cycle
  auto accepted = [&] { return std::max(h.registers.write_address_cycle(), h.registers.write_data_cycle()); };
  auto ring_due = [&] {
    if (ring_at >= 0) return h.cycle() >= line.start + uint64_t(ring_at);
    return watch.cleared() && h.cycle() >= watch.cleared() + 16;
  };
  bool aborting = mode == Mode::kAbort;
  while (!line.ring || aborting) {
    for (; !abort_at && first_beat < h.bus.beats.size(); ++first_beat) {
      if (h.bus.beats[first_beat].address == record + 8) abort_at = aimed(h.bus.beats[first_beat].cycle + 2);
    }
    if (!line.ring && ring_due()) {
      engine.doorbell(kJobRing);
      line.ring = accepted();
    } else if (aborting && abort_at && h.cycle() >= abort_at) {
      h.write(IPK_RING(kJobRing) + IPK_RING_CTRL, IPK_RING_CTRL_ABORT);
      line.abort = accepted();
      aborting = false;
    } else if (h.cycle() - line.start > 20000) {
      checker.check(false, name + ": index 2 rung");
      break;
    } else {
      h.tick();
    }
  }

  if (mode == Mode::kAbort) {
    h.wait_until([&] { return (ring_read(kJobRing, IPK_RING_STATE) & (IPK_RING_STATE_ABORTING | IPK_RING_STATE_BUSY)) == 0; },
                 20000, name + ": abort ends");
  } else if (ring_error) {
    h.wait_until([&] { return (ring_read(kJobRing, IPK_RING_STATE) & IPK_RING_STATE_ERROR) != 0; }, 20000,
                 name + ": ring 0 enters its error state");
  } else {
    h.wait_until([&] { return ring_read(kJobRing, IPK_RING_CQ_TAIL) == 4; }, 20000, name + ": four records");
  }
  watch.stop();
  h.bus.response_not_before = nullptr;

  // Timeline from the bus and the staging RAM
  for (const ReadBurst& burst : h.bus.reads) {
    if (burst.accept_cycle >= line.start && burst.address == descriptor) line.descriptor_read = burst.accept_cycle;
  }
  for (const WriteBeat& beat : h.bus.beats) {
    if (beat.cycle >= line.start && beat.address >= record && beat.address < record + IPK_CPL_BYTES) line.record_beat = beat.cycle;
  }
  for (const WriteBurst& burst : h.bus.writes) {
    if (burst.response_cycle >= line.start && burst.address == record) line.response = burst.response_cycle;
  }
  line.staged = watch.staged(1);
  line.cleared = watch.cleared();
  std::printf("     index 1 staged %lld in bank %d, record beat %lld, bank cleared %lld, response %lld; index 2 rung %lld, "
              "read %lld, staged %lld in bank %d; abort %lld\n",
              static_cast<long long>(line.at(watch.staged(0))), watch.bank(0), static_cast<long long>(line.at(line.record_beat)),
              static_cast<long long>(line.at(line.cleared)), static_cast<long long>(line.at(line.response)),
              static_cast<long long>(line.at(line.ring)), static_cast<long long>(line.at(line.descriptor_read)),
              static_cast<long long>(line.at(line.staged)), watch.bank(1), static_cast<long long>(line.at(line.abort)));

  if (mode == Mode::kAbort) {
    check_abort(line, jobs, name);
  } else if (ring_error) {
    check_discard(line, jobs, name);
  } else {
    engine.collect(kJobRing);
    for (int job : jobs) checker.check(engine.jobs[job].done, name + ": every job has its record");
  }
  engine.collect(kVerifyRing);
  checker.check(engine.jobs[verify_job].done && engine.jobs[verify_job].record.status == IPK_STATUS_SIG_INVALID,
                name + ": the verification ends SIG_INVALID");
  reset_job_ring(name);
  h.memory.clear_errors();
  return line;
}

// Ring error: the NOP's record alone, ERROR with ERR_CAUSE 2, nothing of the other jobs on the bus
void DiscardBench::check_discard(const Timeline& line, const std::vector<int>& jobs, const std::string& name) {
  uint32_t state = ring_read(kJobRing, IPK_RING_STATE);
  checker.check((state & IPK_RING_STATE_ERROR) && !(state & (IPK_RING_STATE_ACTIVE | IPK_RING_STATE_ABORTING)) &&
                    ((state & IPK_RING_STATE_CAUSE_MASK) >> IPK_RING_STATE_CAUSE_SHIFT) == IPK_RING_CAUSE_CQ_WRITE,
                name + ": ring 0 in ERROR with ERR_CAUSE 2");
  checker.check(ring_read(kJobRing, IPK_RING_CQ_TAIL) == 1, name + ": RING_CQ_TAIL counts the NOP's record alone");
  checker.check(line.response != 0, name + ": index 1's record was answered");
  engine.collect(kJobRing);
  checker.check(engine.jobs[jobs[0]].done && engine.jobs[jobs[0]].record.status == IPK_STATUS_OK,
                name + ": the NOP ends OK");

  // Nothing of index 1 to 3 reaches memory apart from index 1's refused record
  std::vector<uint64_t> queue = h.memory.get(cq_slot(1), 2 * 3);
  checker.check(std::all_of(queue.begin(), queue.end(), [](uint64_t word) { return word == 0; }),
                name + ": no record for index 1 to 3 in the queue");
  for (size_t i = 1; i < jobs.size(); ++i) {
    const JobEntry& entry = engine.jobs[jobs[i]];
    const Descriptor& d = entry.descriptor;
    uint64_t end = d.result_addr + 8 * engine.result_length(d);
    bool written = false;
    for (const WriteBurst& burst : h.bus.writes) {
      written |= burst.accept_cycle >= line.start && burst.address < end && d.result_addr < burst.address + 8 * burst.beats;
    }
    std::vector<uint64_t> area = h.memory.get(d.result_addr, engine.result_length(d));
    bool untouched = std::all_of(area.begin(), area.end(), [&](uint64_t word) { return word == entry.sentinel; });
    checker.check(!written && untouched, name + ": nothing written for index " + std::to_string(i));
  }
  int records = 0;
  for (const WriteBurst& burst : h.bus.writes) {
    records += burst.accept_cycle >= line.start && burst.address >= cq_slot(2) && burst.address < cq_slot(4);
  }
  checker.check(records == 0, name + ": no record write for index 2 or 3");

  // The capture holds index 1 of ring 0, as the ring error or as the job's own status
  checker.check(h.read(IPK_IRQ_STATUS) & IPK_IRQ_RING(kJobRing), name + ": ring 0's interrupt status bit set");
  uint32_t info = h.read(IPK_ERR_INFO);
  uint32_t address = h.read(IPK_ERR_ADDR_LO);
  bool place = (info & IPK_ERR_INFO_VALID) && ((info & IPK_ERR_INFO_RING_MASK) >> IPK_ERR_INFO_RING_SHIFT) == kJobRing &&
               ((info & IPK_ERR_INFO_INDEX_MASK) >> IPK_ERR_INFO_INDEX_SHIFT) == 1;
  bool ring_capture = (info & IPK_ERR_INFO_RING_ERROR) && (info & IPK_ERR_INFO_STATUS_MASK) == IPK_STATUS_BUS_ERROR &&
                      address == static_cast<uint32_t>(cq_slot(1));
  bool job_capture = !(info & IPK_ERR_INFO_RING_ERROR) &&
                     (info & IPK_ERR_INFO_STATUS_MASK) == IPK_STATUS_POINT_INVALID && address == 0;
  checker.check(place && (ring_capture || job_capture), name + ": ERR_INFO holds index 1 of ring 0");
}

// Abort: a record for every fetched job, ABORTED for index 2 when the abort came in its staging
void DiscardBench::check_abort(const Timeline& line, const std::vector<int>& jobs, const std::string& name) {
  uint32_t head = ring_read(kJobRing, IPK_RING_HEAD);
  checker.check((h.read(IPK_RING(kJobRing) + IPK_RING_CTRL) & IPK_RING_CTRL_ENABLE) == 0 &&
                    (ring_read(kJobRing, IPK_RING_STATE) & (IPK_RING_STATE_ACTIVE | IPK_RING_STATE_ERROR)) == 0,
                name + ": ring 0 disabled and inactive after the abort");
  engine.collect(kJobRing);
  for (size_t i = 0; i < jobs.size(); ++i) {
    JobEntry& entry = engine.jobs[jobs[i]];
    bool fetched = entry.index < head;
    checker.check(entry.done == fetched, name + ": index " + std::to_string(i) + (fetched ? " has" : " has no") +
                                             " record (RING_HEAD " + std::to_string(head) + ")");
  }
  const JobEntry& staged = engine.jobs[jobs[2]];
  if (line.descriptor_read && line.abort >= line.descriptor_read && line.abort <= line.staged) {
    checker.check(staged.done && staged.record.status == IPK_STATUS_ABORTED,
                  name + ": index 2 ends ABORTED when the abort comes during its staging");
  }
  checker.check(!(h.read(IPK_ERR_INFO) & IPK_ERR_INFO_VALID) || (h.read(IPK_ERR_INFO) & IPK_ERR_INFO_STATUS_MASK) == IPK_STATUS_POINT_INVALID,
                name + ": nothing but POINT_INVALID captured");
}

// RESET clears the error, the pointers and the interrupt bit, and the ring is enabled again
void DiscardBench::reset_job_ring(const std::string& name) {
  h.write(IPK_ERR_INFO, IPK_ERR_INFO_VALID);
  h.write(IPK_RING(kJobRing) + IPK_RING_CTRL, IPK_RING_CTRL_RESET);
  h.wait_until([&] { return (ring_read(kJobRing, IPK_RING_STATE) & IPK_RING_STATE_RESETTING) == 0; }, 20000,
               name + ": ring reset ends");
  bool zero = ring_read(kJobRing, IPK_RING_STATE) == 0;
  for (uint16_t offset : {IPK_RING_HEAD, IPK_RING_TAIL, IPK_RING_CQ_HEAD, IPK_RING_CQ_TAIL}) zero &= ring_read(kJobRing, offset) == 0;
  checker.check(zero && !(h.read(IPK_IRQ_STATUS) & IPK_IRQ_RING(kJobRing)),
                name + ": RESET clears the ring state, the pointers and the interrupt bit");
  h.write(IPK_IRQ_STATUS, 0xffff);
  engine.forget_ring(kJobRing);
  engine.enable_ring(kJobRing);
}

// A NOP and a point multiplication against OpenSSL on the core that took the cases
void DiscardBench::finish_with_job() {
  const Curve& curve = bench.curve(kCurve);
  h.bus.timing = MemoryTiming();
  h.registers.timing = RegisterTiming();
  int nop = engine.submit(kJobRing, bench.nop());
  Affine point = curve.mul_generator(bench.random.nonzero_below(curve.order()));
  int job = engine.submit(kJobRing, bench.point_mul(0, kCurve, point, bench.random.nonzero_below(curve.order())));
  engine.doorbell(kJobRing);
  h.wait_until([&] { return engine.collect(kJobRing) && engine.jobs[job].done; }, 200000, "the following jobs end");
  checker.check(engine.jobs[nop].record.status == IPK_STATUS_OK && engine.jobs[job].record.status == IPK_STATUS_OK,
                "after the cases a NOP and a B-233 point multiplication end OK, the product checked against OpenSSL");
  check_core_zeroized(h, access, core, "after the cases");

  h.write(IPK_RING(kFillerRing) + IPK_RING_CTRL, IPK_RING_CTRL_RESET);
  h.wait_until([&] { return (ring_read(kFillerRing, IPK_RING_STATE) & IPK_RING_STATE_RESETTING) == 0; }, 20000,
               "reset of the filler ring ends");
  engine.forget_ring(kFillerRing);
}

// +sweep=discard or +sweep=abort runs one series alone
bool wanted(int argc, char** argv, const char* sweep) {
  for (int i = 1; i < argc; ++i) {
    if (!std::strncmp(argv[i], "+sweep=", 7)) return !std::strcmp(argv[i] + 7, sweep);
  }
  return true;
}

}  // namespace

// Index 2 of ring 0 is staged into the free bank of a core while the core clears the bank that
// index 1 has just left, and a ring error or an abort of ring 0 withdraws it. The ring error comes
// from the SLVERR answer to index 1's record and the abort is written right after that record,
// both while the clear holds off the stage writes. Index 2 is rung one cycle later a case, so the
// clear stops its staging at every step of it in turn. A calibration with index 2 rung after the
// clear gives the record's cycle and the length of a staging that nothing holds off.
int test_stage_discard(int argc, char** argv, const Options& options) {
  DiscardBench bench(argc, argv, options.seed);
  Checker& checker = bench.checker;
  if (!bench.setup()) return bench.bench.finish();

  Timeline base = bench.run_case(Mode::kCalibrate, -1, 0, "calibration, index 2 rung after index 1's bank is cleared");
  if (!checker.check(base.cleared && base.ring && base.descriptor_read && base.staged && base.record_beat,
                     "calibration found the record, the clear and index 2's staging")) {
    return bench.bench.finish();
  }
  int64_t fetch = int64_t(base.descriptor_read) - int64_t(base.ring);
  int64_t length = int64_t(base.staged) - int64_t(base.descriptor_read);
  int64_t record = base.at(base.record_beat);
  std::printf("     index 1's record at %lld, index 2 read %lld cycles after its doorbell and staged %lld cycles after "
              "that\n",
              static_cast<long long>(record), static_cast<long long>(fetch), static_cast<long long>(length));

  // Index 1's record moves by multiples of eight cycles from case to case, where the dispatcher's
  // scan lets the completion writer take the job, so some offsets from index 2's descriptor read
  // are skipped. Each of them is then aimed at, holding the answer or the abort until that offset,
  // from up to three cases whose offset fell just below it.
  auto sweep = [&](Mode mode, const char* what) {
    std::map<int64_t, int64_t> reached;
    auto run = [&](int64_t ring_at, int64_t aim) {
      std::string name = std::string(what) + ", index 2 rung at " + std::to_string(ring_at);
      if (aim >= 0) name += ", aimed at " + std::to_string(aim);
      Timeline line = bench.run_case(mode, ring_at, aim, name);
      uint64_t hit = mode == Mode::kDiscard ? line.response : line.abort;
      if (hit && line.descriptor_read) reached.emplace(int64_t(hit) - int64_t(line.descriptor_read), ring_at);
    };
    int64_t near = record + 2 - fetch;
    for (int64_t ring_at = near - length - kLeadCycles; ring_at <= near + kTrailCycles; ++ring_at) run(ring_at, -1);
    for (int64_t offset = 0; offset <= length; ++offset) {
      auto below = reached.lower_bound(offset);
      for (int attempt = 0; attempt < 3 && !reached.count(offset) && below != reached.begin(); ++attempt) {
        --below;
        run(below->second, offset);
      }
    }
    int missing = 0;
    for (int64_t offset = 0; offset <= length; ++offset) missing += !reached.count(offset);
    std::printf("     %s: %zu offsets from index 2's descriptor read reached, %d of 0 to %lld missed\n", what, reached.size(),
                missing, static_cast<long long>(length));
    checker.check(missing == 0, std::string(what) + " at every step of index 2's staging (" + std::to_string(missing) +
                                    " of " + std::to_string(length + 1) + " missed)");
  };
  if (wanted(argc, argv, "discard")) sweep(Mode::kDiscard, "record answered with SLVERR");
  if (wanted(argc, argv, "abort")) sweep(Mode::kAbort, "abort");

  bench.finish_with_job();
  return bench.bench.finish();
}

}  // namespace ipk
