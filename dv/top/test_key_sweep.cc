// Zeroize commands under traffic and the key RAM sweeps after reset and zeroize
#include <map>
#include <stdexcept>

#include "bench.h"

namespace ipk {

namespace {

bool key_ram_clear(const ModelVariable& ram) { return ram && ram.zero(); }

// Cycles in which a core's job controller dropped busy, that is a job's done was taken
class DoneLog {
 public:
  DoneLog(Harness<Top>& h, const ModelAccess& access) {
    for (int core = 0; core < kCores; ++core) busy_[core] = access.find(core_scope(core, "u_proto"), "busy_o");
    h.after_edge.push_back([this](const Top&, uint64_t cycle) {
      for (int core = 0; core < kCores; ++core) {
        bool now = busy_[core] && busy_[core].bit(0, 0);
        if (was_[core] && !now) falls.push_back(cycle);
        was_[core] = now;
      }
    });
  }

  bool any_between(uint64_t after, uint64_t until) const {
    for (uint64_t cycle : falls) {
      if (cycle > after && cycle <= until) return true;
    }
    return false;
  }

  std::vector<uint64_t> falls;

 private:
  ModelVariable busy_[kCores];
  bool was_[kCores] = {};
};

// A zeroize command written between two cycles, applied to the model with every open job at
// the stage that the bus and the cores show. A job whose result write had begun has a final
// status. A job whose descriptor was not read was not known to the engine. A job read after the
// last done of any core had not finished, and otherwise its status may have become final.
// Stages that the caller knows from the slot rules, such as a writer seen PENDING, come first.
void zeroize(TopBench& bench, const DoneLog& done, uint32_t command, uint32_t cleared,
             const std::map<int, ZeroizeStage>& known = {}) {
  auto& h = bench.h;
  Engine<Top>& engine = bench.engine;
  uint64_t start = h.cycle();
  h.write(IPK_KEY_CMD, command);
  uint64_t end = h.cycle();

  std::vector<ZeroizeJob> open;
  for (size_t index = 0; index < engine.jobs.size(); ++index) {
    JobEntry& job = engine.jobs[index];
    if (job.done) continue;
    auto given = known.find(static_cast<int>(index));
    if (given != known.end()) {
      open.push_back({&job.descriptor, &job.prediction, given->second});
      continue;
    }
    const Descriptor& d = job.descriptor;
    uint64_t results = engine.result_length(d);
    bool writing = false;
    for (const WriteBurst& burst : h.bus.writes) {
      writing |= results && burst.accept_cycle < start && burst.address < d.result_addr + 8 * results &&
                 d.result_addr < burst.address + 8 * burst.beats;
    }
    uint64_t descriptor = engine.ring_config(job.ring).base + IPK_DESC_BYTES * job.index;
    uint64_t read = 0;
    for (const ReadBurst& burst : h.bus.reads) {
      if (burst.accept_cycle >= job.submit_cycle && burst.accept_cycle <= end && burst.address <= descriptor &&
          descriptor < burst.address + 8 * burst.beats) {
        read = burst.accept_cycle;
        break;
      }
    }
    ZeroizeStage stage = writing                         ? ZeroizeStage::kFinal
                         : read == 0                     ? ZeroizeStage::kUnfetched
                         : done.any_between(read, end)   ? ZeroizeStage::kMaybeFinal
                                                         : ZeroizeStage::kNotFinal;
    open.push_back({&job.descriptor, &job.prediction, stage});
  }
  try {
    predict_zeroize(engine.slots, cleared, open);
  } catch (const std::logic_error& error) {
    h.checker.abort(std::string("model cannot predict the zeroize: ") + error.what());
  }
}

// The model checks an OK signature against the slot's key as it stood at submission
int submit_signer(TopBench& bench, int ring, int slot) {
  int bits = bench.digest_bits(kCurveP256);
  int job = bench.engine.submit(ring, bench.sign(ring, kCurveP256, bench.random.bits(bits), bits, Bn(0), slot));
  const Prediction& prediction = bench.engine.jobs[job].prediction;
  bench.h.checker.check(prediction.status == Status::kOk && prediction.check == ResultCheck::kSignature,
                        "model predicts a signature checked against slot " + std::to_string(slot));
  return job;
}

}  // namespace

int test_key_sweep(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  auto& h = bench.h;
  Checker& checker = h.checker;
  Engine<Top>& engine = bench.engine;
  ModelAccess access(h.context());
  ModelVariable ram = access.find("u_keys.u_ram", "storage");
  checker.check(bool(ram), "key RAM is public");
  CoreMonitor cores(h, access);
  DoneLog done(h, access);

  const Curve& p256 = bench.curve(kCurveP256);

  // Power-on reset, then key loads queued while the reset sweep runs. No core may start before
  // SWEEP reads 0, and every row of the key RAM that no load names is zero when it does.
  h.reset();
  bench.standard_setup(2, 2);
  cores.clear();
  Bn early[2];
  for (int slot = 0; slot < 2; ++slot) {
    early[slot] = bench.random.nonzero_below(p256.order());
    engine.submit(0, bench.key_load(0, kCurveP256, slot, early[slot], IPK_DESC_FLAG_USAGE_SIGN));
  }
  engine.doorbell(0);
  uint64_t reset_sweeping = 0;
  bool reset_sweep_seen = false;
  h.wait_until(
      [&] {
        bool sweeping = h.read(IPK_STATUS) & IPK_STATUS_SWEEP;
        if (sweeping) {
          reset_sweeping = h.cycle();
          reset_sweep_seen = true;
        }
        return !sweeping;
      },
      20000, "reset sweep ends");
  checker.check(reset_sweep_seen, "key loads queued while the reset sweep runs");
  checker.check(ram && ram.zero(2 * 16), "key RAM rows of every other slot zero when the reset sweep ends");
  for (int core = 0; core < kCores; ++core) {
    checker.check(cores.first(core) == 0 || cores.first(core) > reset_sweeping,
                  "no key job starts on core " + std::to_string(core) + " while the reset sweep runs");
  }
  engine.wait_all(1500000);
  bench.engine.forget_all();
  h.reset();
  h.wait_until([&] { return !(h.read(IPK_STATUS) & IPK_STATUS_SWEEP); }, 20000, "second reset sweep ends");
  checker.check(key_ram_clear(ram), "key RAM all zero after a reset sweep over loaded keys");

  // Key jobs queued during a zeroize sweep wait for it: no core starts before SWEEP reads 0
  bench.standard_setup(2, 2);
  zeroize(bench, done, IPK_KEY_CMD_ZEROIZE_ALL << IPK_KEY_CMD_CMD_SHIFT, ~0u);
  cores.clear();
  Bn keys[4];
  for (int slot = 0; slot < 4; ++slot) {
    keys[slot] = bench.random.nonzero_below(p256.order());
    engine.submit(0, bench.key_load(0, kCurveP256, slot, keys[slot], IPK_DESC_FLAG_USAGE_SIGN));
  }
  engine.doorbell(0);
  uint64_t last_sweeping = h.cycle();
  bool sweep_seen = false;
  h.wait_until(
      [&] {
        bool sweeping = h.read(IPK_STATUS) & IPK_STATUS_SWEEP;
        if (sweeping) {
          last_sweeping = h.cycle();
          sweep_seen = true;
        }
        return !sweeping;
      },
      20000, "zeroize sweep ends");
  checker.check(sweep_seen, "zeroize-all starts a sweep");
  for (int core = 0; core < kCores; ++core) {
    checker.check(cores.first(core) == 0 || cores.first(core) > last_sweeping,
                  "no key job starts on core " + std::to_string(core) + " while the sweep runs");
  }
  engine.wait_all(1500000);
  for (int slot = 0; slot < 4; ++slot) {
    checker.check(h.read(IPK_KEY_META(slot)) == engine.slots[slot].meta(),
                  "slot " + std::to_string(slot) + " metadata after its load");
  }

  // Signers of every slot behind verifications that hold the cores, then zeroize-all while
  // some signers run and others wait. A signer whose status is final keeps OK, every other
  // ends KEY_POLICY, and nothing is written for it.
  for (int i = 0; i < 6; ++i) {
    auto c = bench.signed_case(kCurveP224);
    engine.submit(1, bench.verify(1, kCurveP224, c.digest, c.bits, c.signature.r, c.signature.s, c.q));
  }
  std::vector<int> signers;
  for (int i = 0; i < 12; ++i) signers.push_back(submit_signer(bench, 0, i % 4));
  engine.doorbell(1);
  engine.doorbell(0);
  h.idle(40000 + bench.random.below(40000));
  for (int ring = 0; ring < 2; ++ring) engine.collect(ring);
  zeroize(bench, done, IPK_KEY_CMD_ZEROIZE_ALL << IPK_KEY_CMD_CMD_SHIFT, ~0u);
  uint32_t meta_after = 0;
  for (int slot = 0; slot < 4; ++slot) meta_after |= h.read(IPK_KEY_META(slot)) & (IPK_KEY_META_VALID | IPK_KEY_META_PENDING);
  checker.check(meta_after == 0, "slots empty right after the zeroize command");
  int strict = 0;
  for (int job : signers) strict += engine.jobs[job].prediction.status == Status::kKeyPolicy;
  checker.note(std::to_string(strict) + " signers predicted KEY_POLICY alone");
  engine.wait_all(3000000);
  for (int slot = 0; slot < 4; ++slot) {
    checker.check(h.read(IPK_KEY_META(slot)) == engine.slots[slot].meta(),
                  "slot " + std::to_string(slot) + " metadata after zeroize-all");
  }
  int refused = 0;
  for (int job : signers) refused += engine.jobs[job].record.status == IPK_STATUS_KEY_POLICY;
  checker.note(std::to_string(refused) + " of " + std::to_string(signers.size()) + " signers ended KEY_POLICY");
  checker.check(refused > 0, "signers that held a cleared slot ended KEY_POLICY");
  h.wait_until([&] { return !(h.read(IPK_STATUS) & IPK_STATUS_SWEEP); }, 20000, "sweep after zeroize ends");
  checker.check(key_ram_clear(ram), "no key word survives zeroize-all");

  // One slot: zeroize slot 2 with a signer of slot 2 staged behind busy cores, slot 1 untouched
  Bn kept = bench.random.nonzero_below(p256.order());
  Bn doomed = bench.random.nonzero_below(p256.order());
  engine.submit(0, bench.key_load(0, kCurveP256, 1, kept, IPK_DESC_FLAG_USAGE_SIGN));
  engine.submit(0, bench.key_load(0, kCurveP256, 2, doomed, IPK_DESC_FLAG_USAGE_SIGN));
  engine.doorbell(0);
  engine.wait_all(1500000);
  for (int i = 0; i < 8; ++i) {
    auto c = bench.signed_case(kCurveP224);
    engine.submit(1, bench.verify(1, kCurveP224, c.digest, c.bits, c.signature.r, c.signature.s, c.q));
  }
  engine.doorbell(1);
  h.wait_until([&] { return (h.read(IPK_STATUS) & IPK_STATUS_CORE_BUSY_MASK) == IPK_STATUS_CORE_BUSY_MASK; }, 200000,
               "all cores busy");
  int staged = submit_signer(bench, 0, 2);
  int other = submit_signer(bench, 0, 1);
  engine.doorbell(0);
  h.idle(3000);
  zeroize(bench, done, IPK_KEY_CMD_ZEROIZE_SLOT << IPK_KEY_CMD_CMD_SHIFT | 2u << IPK_KEY_CMD_SLOT_SHIFT, 1u << 2);
  const Prediction& cut = engine.jobs[staged].prediction;
  checker.check(cut.status == Status::kKeyPolicy && cut.also.empty(),
                "model: the signer of slot 2, read after the last done, ends KEY_POLICY alone");
  checker.check(engine.jobs[other].prediction.status == Status::kOk, "model: the signer of slot 1 is unaffected");
  engine.wait_all(3000000);
  checker.check(h.read(IPK_KEY_META(1)) == engine.slots[1].meta(), "slot 1 kept");
  h.wait_until([&] { return !(h.read(IPK_STATUS) & IPK_STATUS_SWEEP); }, 20000, "slot sweep ends");
  for (uint64_t word = 2 * 16; word < 3 * 16; ++word) {
    checker.check(ram.word(word) == 0, "slot 2 key RAM word " + std::to_string(word) + " cleared");
  }

  // Writers at a zeroize of slot 6 on B-233: the KEY_LOAD running with the slot PENDING ends
  // KEY_POLICY and its later wipe counts no generation, and the KEY_LOAD held behind it in its
  // ring goes ahead after the sweep. The signer behind both ends KEY_POLICY if it was fetched
  // before the zeroize, and otherwise signs with the second key.
  const Curve& b233 = bench.curve(kCurveB233);
  int b233_bits = bench.digest_bits(kCurveB233);
  int cut_writer = engine.submit(0, bench.key_load(0, kCurveB233, 6, bench.random.nonzero_below(b233.order()),
                                                   IPK_DESC_FLAG_USAGE_SIGN));
  int held_writer = engine.submit(0, bench.key_load(0, kCurveB233, 6, bench.random.nonzero_below(b233.order()),
                                                    IPK_DESC_FLAG_USAGE_SIGN));
  int late_signer = engine.submit(0, bench.sign(0, kCurveB233, bench.random.bits(b233_bits), b233_bits, Bn(0), 6));
  engine.doorbell(0);
  uint64_t pending_seen = 0;
  h.wait_until(
      [&] {
        bool pending = h.read(IPK_KEY_META(6)) & IPK_KEY_META_PENDING;
        if (pending) pending_seen = h.cycle();
        return pending;
      },
      20000, "first writer of slot 6 dispatched");
  h.idle(5000);
  zeroize(bench, done, IPK_KEY_CMD_ZEROIZE_SLOT << IPK_KEY_CMD_CMD_SHIFT | 6u << IPK_KEY_CMD_SLOT_SHIFT, 1u << 6,
          {{cut_writer, ZeroizeStage::kRunning}, {held_writer, ZeroizeStage::kWaiting}});
  checker.check(!done.any_between(pending_seen, h.cycle()), "no core finished a job between PENDING and the zeroize");
  checker.check(engine.jobs[cut_writer].prediction.status == Status::kKeyPolicy &&
                    engine.jobs[held_writer].prediction.status == Status::kOk,
                "model: the running writer ends KEY_POLICY, the held writer goes ahead");
  checker.note(std::string("signer behind the writers predicted ") +
               status_name(engine.jobs[late_signer].prediction.status));
  engine.wait_all(400000);
  checker.check(h.read(IPK_KEY_META(6)) == engine.slots[6].meta(), "slot 6 metadata after the held writer");
  return bench.finish();
}

}  // namespace ipk
