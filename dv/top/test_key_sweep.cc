// Zeroize commands under traffic and the key RAM sweeps after reset and zeroize
#include "bench.h"

namespace ipk {

namespace {

bool key_ram_clear(const ModelVariable& ram) { return ram && ram.zero(); }

// A signer's result is checked against the key it was given, whatever later happens to the slot
int submit_signer(TopBench& bench, int ring, int slot, const Affine& q) {
  int bits = bench.digest_bits(kCurveP256);
  int job = bench.engine.submit(ring, bench.sign(ring, kCurveP256, bench.random.bits(bits), bits, Bn(0), slot));
  Prediction& prediction = bench.engine.jobs[job].prediction;
  if (prediction.status == Status::kOk) {
    prediction.check = ResultCheck::kSignature;
    prediction.public_key = q;
  }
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
  h.write(IPK_KEY_CMD, IPK_KEY_CMD_ZEROIZE_ALL << IPK_KEY_CMD_CMD_SHIFT);
  engine.slots.zeroize_all();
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
    engine.slots[slot].q = p256.mul_generator(keys[slot]);
    engine.slots[slot].q_known = true;
  }

  // Signers of every slot behind verifications that hold the cores, then zeroize-all while
  // some signers run and others wait. A signer whose status is final keeps OK, every other
  // ends KEY_POLICY, and nothing is written for it.
  for (int i = 0; i < 6; ++i) {
    auto c = bench.signed_case(kCurveP224);
    engine.submit(1, bench.verify(1, kCurveP224, c.digest, c.bits, c.signature.r, c.signature.s, c.q));
  }
  std::vector<int> signers;
  for (int i = 0; i < 12; ++i) signers.push_back(submit_signer(bench, 0, i % 4, engine.slots[i % 4].q));
  engine.doorbell(1);
  engine.doorbell(0);
  h.idle(40000 + bench.random.below(40000));
  for (int job : signers) {
    if (!engine.jobs[job].done) engine.jobs[job].prediction.also.insert(Status::kKeyPolicy);
  }
  h.write(IPK_KEY_CMD, IPK_KEY_CMD_ZEROIZE_ALL << IPK_KEY_CMD_CMD_SHIFT);
  uint32_t meta_after = 0;
  for (int slot = 0; slot < 4; ++slot) meta_after |= h.read(IPK_KEY_META(slot)) & (IPK_KEY_META_VALID | IPK_KEY_META_PENDING);
  checker.check(meta_after == 0, "slots empty right after the zeroize command");
  engine.slots.zeroize_all();
  engine.wait_all(3000000);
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
  engine.slots[1].q = p256.mul_generator(kept);
  engine.slots[1].q_known = true;
  for (int i = 0; i < 8; ++i) {
    auto c = bench.signed_case(kCurveP224);
    engine.submit(1, bench.verify(1, kCurveP224, c.digest, c.bits, c.signature.r, c.signature.s, c.q));
  }
  engine.doorbell(1);
  h.wait_until([&] { return (h.read(IPK_STATUS) & IPK_STATUS_CORE_BUSY_MASK) == IPK_STATUS_CORE_BUSY_MASK; }, 200000,
               "all cores busy");
  int staged = submit_signer(bench, 0, 2, p256.mul_generator(doomed));
  int other = submit_signer(bench, 0, 1, engine.slots[1].q);
  engine.doorbell(0);
  h.idle(3000);
  engine.jobs[staged].prediction.status = Status::kKeyPolicy;
  engine.jobs[staged].prediction.also.clear();
  h.write(IPK_KEY_CMD, IPK_KEY_CMD_ZEROIZE_SLOT << IPK_KEY_CMD_CMD_SHIFT | 2u << IPK_KEY_CMD_SLOT_SHIFT);
  engine.slots.zeroize(2);
  engine.wait_all(3000000);
  checker.check(engine.jobs[staged].record.status == IPK_STATUS_KEY_POLICY, "staged signer of a zeroized slot: KEY_POLICY");
  checker.check(engine.jobs[other].record.status == IPK_STATUS_OK, "signer of another slot unaffected");
  checker.check(h.read(IPK_KEY_META(1)) == engine.slots[1].meta(), "slot 1 kept");
  h.wait_until([&] { return !(h.read(IPK_STATUS) & IPK_STATUS_SWEEP); }, 20000, "slot sweep ends");
  for (uint64_t word = 2 * 16; word < 3 * 16; ++word) {
    checker.check(ram.word(word) == 0, "slot 2 key RAM word " + std::to_string(word) + " cleared");
  }
  return bench.finish();
}

}  // namespace ipk
