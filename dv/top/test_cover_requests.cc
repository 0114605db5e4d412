// Every descriptor field error on its own, a full ring and completion queue, abort and zeroize
// against every state of the job table, a context window that shrinks under a read and a write,
// and resets during a register access, a memory read and the key sweep
#include "bench.h"

namespace ipk {

int test_cover_ring(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  auto& h = bench.h;
  Checker& checker = h.checker;
  Engine<Top>& engine = bench.engine;
  h.reset();
  bench.standard_setup(1, 1);
  const Curve& p256 = bench.curve(kCurveP256);
  Affine peer = p256.mul_generator(Bn(5));
  Bn key = bench.random.nonzero_below(p256.order());

  // Each descriptor breaks exactly one field rule
  std::vector<std::pair<std::string, Descriptor>> broken;
  Descriptor d = bench.nop();
  d.opcode = IPK_OP_EDDSA_VERIFY + 1;
  broken.push_back({"opcode past EDDSA_VERIFY", d});
  d = bench.point_mul(0, kCurveP256, peer, key);
  d.curve = kLastCurve + 1;
  broken.push_back({"unknown curve", d});
  d = bench.nop();
  d.reserved_bytes_6_7 = 1;
  broken.push_back({"reserved bytes 6 and 7", d});
  d = bench.nop();
  d.reserved_bytes_12_15 = 0x100;
  broken.push_back({"reserved bytes 12 to 15", d});
  d = bench.nop();
  d.reserved_words[2] = 1ull << 63;
  broken.push_back({"reserved word 7", d});
  d = bench.point_mul(0, kCurveP256, peer, key);
  d.operand_high = 1;
  broken.push_back({"operand address above the bus width", d});
  d = bench.point_mul(0, kCurveP256, peer, key);
  d.result_high = 0x800000;
  broken.push_back({"result address above the bus width", d});
  d = bench.point_mul(0, kCurveP256, peer, key);
  d.operand_addr += 4;
  broken.push_back({"operand address not word aligned", d});
  auto c = bench.signed_case(kCurveP256);
  d = bench.verify(0, kCurveP256, c.digest, c.bits, c.signature.r, c.signature.s, c.q);
  d.flags = Descriptor::kKeyInSlot;
  broken.push_back({"KEY_IN_SLOT on a verification", d});
  d = bench.key_load(0, kCurveP256, 3, key, 0);
  broken.push_back({"key load without usage", d});
  d = bench.point_mul(0, kCurveP256, peer, key);
  d.flags = Descriptor::kUsageEcdh;
  broken.push_back({"usage on a point multiplication", d});
  d = bench.ecdh(0, kCurveP256, peer, key);
  d.slot = 4;
  broken.push_back({"slot without KEY_IN_SLOT", d});
  d = bench.verify(0, kCurveP256, c.digest, c.bits, c.signature.r, c.signature.s, c.q);
  d.digest_bits = 0;
  broken.push_back({"verification digest of 0 bits", d});
  d = bench.point_mul(0, kCurveP256, peer, key);
  d.digest_bits = 8;
  broken.push_back({"digest bits on a point multiplication", d});
  d = bench.point_mul(0, kCurveP256, peer, key);
  d.curve_addr = engine.allocate(0, 8);
  broken.push_back({"curve address on a ROM curve", d});
  d = bench.nop();
  d.curve_addr = engine.allocate(0, 8);
  broken.push_back({"curve address on a NOP", d});
  d = bench.key_gen(0, kCurveP256, 3, IPK_DESC_FLAG_USAGE_SIGN);
  d.operand_addr = engine.allocate(0, 8);
  broken.push_back({"operand address on a key generation", d});
  d = bench.verify(0, kCurveP256, c.digest, c.bits, c.signature.r, c.signature.s, c.q);
  d.result_addr = engine.allocate(0, 8);
  broken.push_back({"result address on a verification", d});
  d = bench.nop();
  d.result_addr = engine.allocate(0, 8);
  broken.push_back({"result address on a NOP", d});
  d = bench.nop();
  d.curve = kCurveP224;
  broken.push_back({"curve on a NOP", d});

  std::vector<int> jobs;
  for (const auto& [rule, descriptor] : broken) {
    int job = engine.submit(0, descriptor);
    jobs.push_back(job);
    checker.check(engine.jobs[job].prediction.status == Status::kBadDescriptor, "model predicts BAD_DESCRIPTOR for " + rule);
  }
  // A good NOP after them, so the ring is seen to go on
  int last = engine.submit(0, bench.nop());
  engine.doorbell(0);
  engine.wait_all(100000, 64);
  for (size_t i = 0; i < broken.size(); ++i) {
    checker.check(engine.jobs[jobs[i]].record.status == IPK_STATUS_BAD_DESCRIPTOR, "BAD_DESCRIPTOR for " + broken[i].first);
  }
  checker.check(engine.jobs[last].record.status == IPK_STATUS_OK, "NOP after them ends OK");

  // Ring 1 of four entries, driven here without the engine, so that software can leave its
  // records unread. Three NOPs complete, three more fill the ring, and none may be fetched
  // until RING_CQ_HEAD frees a record slot.
  RingConfig config;
  config.size_log2 = 2;
  config.base = engine.allocate(0, 8 * 4);
  config.cq_base = engine.allocate(0, 2 * 4);
  engine.configure_ring(1, config);
  engine.enable_ring(1);
  uint16_t ring = IPK_RING(1);

  // The base and size registers of an enabled ring ignore writes
  for (uint16_t offset : {IPK_RING_BASE_LO, IPK_RING_BASE_HI, IPK_RING_CQ_BASE_LO, IPK_RING_CQ_BASE_HI, IPK_RING_CFG}) {
    uint32_t before = h.read(ring + offset);
    h.write(ring + offset, ~before);
    checker.check(h.read(ring + offset) == before, "register " + std::to_string(offset) + " of an enabled ring ignores a write");
  }
  auto put_nop = [&](uint32_t index, uint32_t tag) {
    Descriptor nop = bench.nop();
    nop.tag = tag;
    auto words = nop.encode();
    h.memory.put(config.base + IPK_DESC_BYTES * index, std::vector<uint64_t>(words.begin(), words.end()));
  };
  auto record = [&](uint32_t slot) {
    uint64_t at = config.cq_base + IPK_CPL_BYTES * slot;
    return Completion::decode(h.memory.word(at), h.memory.word(at + 8));
  };
  for (uint32_t i = 0; i < 3; ++i) put_nop(i, 0x700 + i);
  h.write(ring + IPK_RING_TAIL, 3);
  h.wait_until([&] { return h.read(ring + IPK_RING_CQ_TAIL) == 3; }, 20000, "three NOPs complete");
  for (uint32_t i = 0; i < 3; ++i) put_nop((3 + i) % 4, 0x703 + i);
  h.write(ring + IPK_RING_TAIL, 2);
  h.idle(500);
  checker.check(h.read(ring + IPK_RING_HEAD) == 3, "nothing fetched while the completion queue is full");
  checker.check(h.read(ring + IPK_RING_CQ_TAIL) == 3, "no record written over the unread ones");
  h.write(ring + IPK_RING_CQ_HEAD, 3);
  h.wait_until([&] { return h.read(ring + IPK_RING_CQ_TAIL) == 2; }, 20000, "the held NOPs complete");
  checker.check(h.read(ring + IPK_RING_HEAD) == 2, "RING_HEAD reaches RING_TAIL");
  // Slots 0 and 1 were written a second time, with the phase bit inverted
  for (uint32_t slot = 0; slot < 4; ++slot) {
    bool second_pass = slot < 2;
    uint32_t nop = second_pass ? slot + 4 : slot;
    Completion written = record(slot);
    checker.check(written.index == nop % 4 && written.tag == 0x700 + nop && written.status == IPK_STATUS_OK &&
                      written.phase == !second_pass,
                  "record slot " + std::to_string(slot) + " holds NOP " + std::to_string(nop));
  }

  // Signatures with empty slot 7 end KEY_POLICY without a core. With read responses 200 cycles
  // late and write responses 1,200 cycles late, one job's record is being written while the next
  // waits with its status and the one after is being staged, and a ring abort, a zeroize of slot 7
  // and another abort each meet all three. Neither changes the status of these jobs. The cover
  // points read the job an entry held last, and the entry being staged holds the job before, so
  // the last abort is the one that meets a staging entry of ring 2.
  h.bus.timing.read_latency_min = 200;
  h.bus.timing.read_latency_max = 200;
  h.bus.timing.write_latency_min = 1200;
  h.bus.timing.write_latency_max = 1200;
  RingConfig third;
  third.base = engine.allocate(0, 8 * 16);
  third.cq_base = engine.allocate(0, 2 * 16);
  engine.configure_ring(2, third);
  engine.enable_ring(2);
  for (bool abort : {true, false, true}) {
    std::string what = abort ? "ring abort" : "zeroize of slot 7";
    size_t first = engine.jobs.size();
    for (int i = 0; i < 4; ++i) {
      int bits = bench.digest_bits(kCurveP256);
      int job = engine.submit(2, bench.sign(0, kCurveP256, bench.random.bits(bits), bits, Bn(0), 7));
      checker.check(engine.jobs[job].prediction.status == Status::kKeyPolicy, what + ": model predicts KEY_POLICY");
    }
    engine.doorbell(2);
    size_t beats = h.bus.beats.size();
    h.wait_until(
        [&] {
          for (size_t i = beats; i < h.bus.beats.size(); ++i) {
            uint64_t at = h.bus.beats[i].address;
            if (at >= third.cq_base && at < third.cq_base + 16 * IPK_CPL_BYTES) return true;
          }
          return false;
        },
        100000, what + ": first record on the bus");
    h.idle(700);
    if (abort) {
      h.write(IPK_RING(2) + IPK_RING_CTRL, IPK_RING_CTRL_ABORT);
      for (size_t i = first; i < engine.jobs.size(); ++i) engine.jobs[i].prediction.also.insert(Status::kAborted);
      h.wait_until([&] { return (h.read(IPK_RING(2) + IPK_RING_STATE) & (IPK_RING_STATE_ABORTING | IPK_RING_STATE_BUSY)) == 0; },
                   100000, what + ": abort ends");
      uint32_t head = h.read(IPK_RING(2) + IPK_RING_HEAD);
      engine.collect(2);
      for (size_t i = first; i < engine.jobs.size(); ++i) {
        JobEntry& job = engine.jobs[i];
        checker.check(job.done == (job.index < head), what + ": a record for exactly the fetched jobs");
      }
      // The unfetched ones go with a ring reset
      h.write(IPK_RING(2) + IPK_RING_CTRL, IPK_RING_CTRL_RESET);
      h.wait_until([&] { return (h.read(IPK_RING(2) + IPK_RING_STATE) & IPK_RING_STATE_RESETTING) == 0; }, 100000,
                   what + ": ring reset ends");
      engine.forget_ring(2);
      engine.enable_ring(2);
    } else {
      std::vector<ZeroizeJob> open;
      for (size_t i = first; i < engine.jobs.size(); ++i) {
        open.push_back({&engine.jobs[i].descriptor, &engine.jobs[i].prediction, ZeroizeStage::kNotFinal});
      }
      predict_zeroize(engine.slots, 1u << 7, open);
      h.write(IPK_KEY_CMD, IPK_KEY_CMD_ZEROIZE_SLOT << IPK_KEY_CMD_CMD_SHIFT | 7u << IPK_KEY_CMD_SLOT_SHIFT);
      engine.wait_all(100000, 64);
      checker.check(h.read(IPK_KEY_META(7)) == engine.slots[7].meta(), what + ": slot 7 metadata against the model");
    }
  }
  h.bus.timing = MemoryTiming();

  // A key generation into slot 8 with a signature behind it, which waits staged until the slot
  // is written: a ring abort and then a zeroize of slot 8 each meet the running writer and the
  // waiting reader
  int bits = bench.digest_bits(kCurveB233);
  for (bool abort : {true, false}) {
    std::string what = abort ? "ring abort" : "zeroize of slot 8";
    int writer = engine.submit(2, bench.key_gen(0, kCurveB233, 8, IPK_DESC_FLAG_USAGE_SIGN));
    int reader = engine.submit(2, bench.sign(0, kCurveB233, bench.random.bits(bits), bits, Bn(0), 8));
    engine.doorbell(2);
    h.wait_until([&] { return (h.read(IPK_STATUS) & IPK_STATUS_CORE_BUSY_MASK) != 0; }, 100000, what + ": writer starts");
    h.idle(2000);
    checker.check(h.read(IPK_RING(2) + IPK_RING_HEAD) == engine.software_tail(2), what + ": reader fetched");
    if (abort) {
      engine.jobs[writer].prediction.also.insert(Status::kAborted);
      engine.jobs[reader].prediction.also.insert(Status::kAborted);
      h.write(IPK_RING(2) + IPK_RING_CTRL, IPK_RING_CTRL_ABORT);
      h.wait_until([&] { return (h.read(IPK_RING(2) + IPK_RING_STATE) & (IPK_RING_STATE_ABORTING | IPK_RING_STATE_BUSY)) == 0; },
                   100000, what + ": abort ends");
      engine.enable_ring(2);
    } else {
      std::vector<ZeroizeJob> open = {
          {&engine.jobs[writer].descriptor, &engine.jobs[writer].prediction, ZeroizeStage::kRunning},
          {&engine.jobs[reader].descriptor, &engine.jobs[reader].prediction, ZeroizeStage::kWaiting}};
      predict_zeroize(engine.slots, 1u << 8, open);
      h.write(IPK_KEY_CMD, IPK_KEY_CMD_ZEROIZE_SLOT << IPK_KEY_CMD_CMD_SHIFT | 8u << IPK_KEY_CMD_SLOT_SHIFT);
    }
    engine.wait_all(100000, 64);
    Status expected = abort ? Status::kAborted : Status::kKeyPolicy;
    checker.check(engine.jobs[writer].record.status == static_cast<uint8_t>(expected) &&
                      engine.jobs[reader].record.status == static_cast<uint8_t>(expected),
                  what + ": writer and reader end " + status_name(expected));
    checker.check(h.read(IPK_KEY_META(8)) == engine.slots[8].meta(), what + ": slot 8 metadata against the model");
  }

  return bench.finish();
}

namespace {

// Context 0's window shrinks under a read or a write of a job that the descriptor check accepted
int run_window(int argc, char** argv, const Options& options, bool write) {
  TopBench bench(argc, argv, options.seed);
  auto& h = bench.h;
  Checker& checker = h.checker;
  Engine<Top>& engine = bench.engine;
  h.reset();
  bench.standard_setup(1, 1);

  // Context 0's window shrinks while the first of two bursts waits for its address handshake.
  // The DMA checks the second burst again, so a curve table read or a result write that the
  // descriptor check accepted ends BOUNDS. The ring and completion queue stay inside.
  uint64_t limit = window_base(0) + kWindowBytes;
  auto shrink = [&](uint64_t end) {
    h.write(IPK_CTX(0) + IPK_CTX_LIMIT_LO, static_cast<uint32_t>(end & IPK_CTX_LO_MASK));
    h.write(IPK_CTX(0) + IPK_CTX_LIMIT_HI, static_cast<uint32_t>(end >> 32) & IPK_ADDR_HI_MASK);
  };
  const Curve loaded = Curve::named("sect233k1");
  uint64_t table = window_base(0) + (4u << 20);
  h.memory.put(table, encode_curve_table(loaded, loaded.field_words(), loaded.order_words()));
  int loaded_bits = ((loaded.order_bits() + 7) / 8) * 8;
  Bn signer = bench.random.nonzero_below(loaded.order());
  Bn digest = bench.random.bits(loaded_bits);
  Signature signature = openssl_sign(loaded, signer, bench.random.nonzero_below(loaded.order()), digest, loaded_bits);
  Descriptor verify = bench.verify_loaded(0, loaded, table, digest, loaded_bits, signature.r, signature.s,
                                          loaded.mul_generator(signer));
  Descriptor point = bench.point_mul(0, kCurveB233, bench.curve(kCurveB233).mul_generator(Bn(7)), Bn(0x2cc));
  point.result_addr = window_base(0) + (8u << 20) - 32;
  const char* access = write ? "result write" : "table read";
  Descriptor descriptor = write ? point : verify;
  uint64_t first = write ? point.result_addr : table;
  uint64_t end = write ? point.result_addr + 32 : table + 128;
  std::string what = std::string("window shrinking under a ") + access;
  int job = engine.submit(0, descriptor);
  engine.jobs[job].prediction.also.insert(Status::kBounds);
  (write ? h.bus.timing.aw_ready : h.bus.timing.ar_ready) = 0.02;
  engine.doorbell(0);
  h.wait_until(
      [&] {
        const Top& top = h.top();
        return write ? top.m_axi_awvalid && top.m_axi_awaddr == first : top.m_axi_arvalid && top.m_axi_araddr == first;
      },
      200000, what + ": first burst offered");
  shrink(end);
  engine.wait_all(200000, 64);
  shrink(limit);
  h.bus.timing = MemoryTiming();
  checker.check(engine.jobs[job].record.status == IPK_STATUS_BOUNDS, what + ": BOUNDS");
  return bench.finish();
}

}  // namespace

int test_cover_window_read(int argc, char** argv, const Options& options) { return run_window(argc, argv, options, false); }

int test_cover_window_write(int argc, char** argv, const Options& options) { return run_window(argc, argv, options, true); }

int test_cover_reset(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  auto& h = bench.h;
  Checker& checker = h.checker;
  ModelAccess access(h.context());
  ModelVariable key_ram = access.find("u_keys.u_ram", "storage");
  checker.check(bool(key_ram), "key RAM is public");
  auto sweeping = [&] { return (h.read(IPK_STATUS) & IPK_STATUS_SWEEP) != 0; };
  auto slots_empty = [&] {
    bool empty = true;
    for (int slot = 0; slot < 32; ++slot) {
      empty &= (h.read(IPK_KEY_META(slot)) & (IPK_KEY_META_VALID | IPK_KEY_META_PENDING)) == 0;
    }
    return empty;
  };

  // A register write and a read under way when reset asserts, each with its address taken
  for (bool write : {true, false}) {
    std::string what = write ? "reset during a register write" : "reset during a register read";
    h.reset();
    h.wait_until([&] { return !sweeping(); }, 20000, what + ": sweep after power-on ends");
    h.registers.timing.address_delay_max = 0;
    h.registers.timing.data_delay_max = 0;
    h.registers.timing.response_ready = 0.0;
    if (write) {
      h.registers.start_write(IPK_IRQ_ENABLE, 0x5a5a);
    } else {
      h.registers.start_read(IPK_STATUS);
    }
    h.idle(4);
    checker.check(write ? h.top().s_axil_bvalid : h.top().s_axil_rvalid, what + ": response waiting when reset asserts");
    h.assert_reset();
    h.idle(3);
    h.release_reset();
    h.registers.timing = RegisterTiming();
    h.idle(2);
    checker.check(h.read(IPK_IRQ_ENABLE) == 0, what + ": IRQ_ENABLE at its reset value");
  }

  // Reset again while the sweep of the last reset runs, then a zeroize of every slot while the
  // new sweep runs. Each sweep must end with an empty key RAM and no slot in use.
  h.idle(20);
  checker.check(sweeping(), "sweep runs after the reset");
  h.assert_reset();
  h.idle(3);
  h.release_reset();
  h.idle(2);
  checker.check(sweeping(), "sweep runs again after a reset during the sweep");
  h.write(IPK_KEY_CMD, IPK_KEY_CMD_ZEROIZE_ALL << IPK_KEY_CMD_CMD_SHIFT);
  checker.check(sweeping(), "sweep still runs after the zeroize");
  h.wait_until([&] { return !sweeping(); }, 20000, "sweep ends");
  checker.check(key_ram && key_ram.zero(), "key RAM zero after the sweep");
  checker.check(slots_empty(), "no slot valid or pending after the sweep");

  // Reset while a descriptor read is under way, then the rings work again
  bench.engine.forget_all();
  bench.standard_setup(1, 1);
  h.bus.timing.read_latency_min = 50;
  h.bus.timing.read_latency_max = 50;
  bench.engine.submit(0, bench.nop());
  bench.engine.doorbell(0);
  h.wait_until([&] { return h.top().m_axi_rvalid != 0; }, 20000, "descriptor read data on the bus");
  h.assert_reset();
  h.idle(3);
  h.release_reset();
  h.idle(2);
  h.bus.timing = MemoryTiming();
  bench.engine.forget_all();
  bench.standard_setup(1, 1);
  int nop = bench.engine.submit(0, bench.nop());
  bench.engine.doorbell(0);
  bench.engine.wait_all(20000, 64);
  checker.check(bench.engine.jobs[nop].record.status == IPK_STATUS_OK, "NOP after the resets ends OK");
  return bench.finish();
}

}  // namespace ipk
