// Reset in the middle of traffic, accesses in the first cycle after reset, and reset values
#include "bench.h"

namespace ipk {

namespace {

void check_reset_values(TopBench& bench, const std::string& when) {
  auto& h = bench.h;
  Checker& checker = h.checker;
  checker.check(h.read(IPK_ID) == IPK_ID_VALUE, when + ": ID");
  checker.check(h.read(IPK_VERSION) == IPK_VERSION_VALUE, when + ": VERSION");
  checker.check(h.read(IPK_HWCFG) == IPK_HWCFG_VALUE, when + ": HWCFG");
  checker.check(h.read(IPK_CTRL) == 0, when + ": CTRL");
  uint32_t status = h.read(IPK_STATUS);
  checker.check((status & ~IPK_STATUS_SWEEP) == IPK_STATUS_IDLE, when + ": STATUS idle, no core busy, no entropy failure");
  checker.check(h.read(IPK_IRQ_STATUS) == 0 && h.read(IPK_ERR_INFO) == 0, when + ": IRQ_STATUS and ERR_INFO");
  checker.check(h.read(IPK_ERR_ADDR_LO) == 0 && h.read(IPK_ERR_ADDR_HI) == 0, when + ": ERR_ADDR");
  for (int slot = 0; slot < 32; ++slot) {
    checker.check(h.read(IPK_KEY_META(slot)) == 0, when + ": KEY_META " + std::to_string(slot));
  }
  for (int ring = 0; ring < 16; ++ring) {
    uint16_t at = IPK_RING(ring);
    bool zero = true;
    for (uint16_t offset : {IPK_RING_BASE_LO, IPK_RING_BASE_HI, IPK_RING_CQ_BASE_LO, IPK_RING_CQ_BASE_HI, IPK_RING_CTRL,
                            IPK_RING_STATE, IPK_RING_TAIL, IPK_RING_HEAD, IPK_RING_CQ_HEAD, IPK_RING_CQ_TAIL}) {
      zero &= h.read(at + offset) == 0;
    }
    checker.check(zero, when + ": ring " + std::to_string(ring) + " registers 0");
    checker.check(h.read(at + IPK_RING_CFG) == IPK_RING_CFG_RESET, when + ": ring " + std::to_string(ring) + " RING_CFG");
  }
  for (int context = 0; context < 16; ++context) {
    uint16_t at = IPK_CTX(context);
    checker.check(h.read(at + IPK_CTX_BASE_LO) == 0 && h.read(at + IPK_CTX_BASE_HI) == 0 &&
                      h.read(at + IPK_CTX_LIMIT_LO) == 0 && h.read(at + IPK_CTX_LIMIT_HI) == 0,
                  when + ": context " + std::to_string(context) + " window empty");
  }
}

// Fills rings with work and waits until cores run and the bus is busy
void start_traffic(TopBench& bench) {
  for (int i = 0; i < 6; ++i) {
    auto c = bench.signed_case(kCurveP256);
    bench.engine.submit(i % 2, bench.verify(i % 2, kCurveP256, c.digest, c.bits, c.signature.r, c.signature.s, c.q));
  }
  for (int i = 0; i < 4; ++i) {
    const Curve& curve = bench.curve(kCurveB233);
    bench.engine.submit(2 + i % 2, bench.point_mul(i % 2, kCurveB233, curve.mul_generator(Bn(11 + i)),
                                                   bench.random.nonzero_below(curve.order())));
  }
  for (int ring = 0; ring < 4; ++ring) bench.engine.doorbell(ring);
  bench.h.wait_until([&] { return (bench.h.read(IPK_STATUS) & IPK_STATUS_CORE_BUSY_MASK) != 0; }, 200000,
                     "a core starts");
}

// Secret jobs on ring 0, one per core unless alone, and waits until they run
void start_secret_traffic(TopBench& bench, const CoreMonitor& cores, bool alone) {
  const uint8_t curves[] = {kCurveP256, kCurveB233, kCurveP224, kCurveB283};
  int count = alone ? 1 : 8;
  for (int i = 0; i < count; ++i) {
    uint8_t id = curves[i % 4];
    const Curve& curve = bench.curve(id);
    Affine point = curve.mul_generator(bench.random.nonzero_below(curve.order()));
    Bn key = bench.random.nonzero_below(curve.order());
    int bits = bench.digest_bits(id);
    Descriptor d = i % 3 == 0   ? bench.point_mul(0, id, point, key)
                   : i % 3 == 1 ? bench.ecdh(0, id, point, key)
                                : bench.sign(0, id, bench.random.bits(bits), bits, key);
    bench.engine.submit(0, d);
  }
  bench.engine.doorbell(0);
  bench.h.wait_until([&] { return alone ? cores.any_busy() : cores.all_busy(); }, 100000,
                     alone ? "the lone secret job starts" : "every core runs a secret job");
}

}  // namespace

int test_reset(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  auto& h = bench.h;
  Checker& checker = h.checker;

  ModelAccess access(h.context());
  CoreMonitor cores(h, access);
  ModelVariable key_ram = access.find("u_keys.u_ram", "storage");
  checker.check(bool(key_ram), "key RAM is public");

  // Power-on reset, then every register at its reset value
  h.reset();
  check_reset_values(bench, "after power-on reset");

  // Rounds: mixed traffic reset at a random cycle, mixed traffic reset on the first write beat,
  // secret jobs on every core, and one secret job alone
  for (int round = 0; round < 4; ++round) {
    std::string when = "reset " + std::to_string(round + 1);
    bench.engine.forget_all();
    bench.standard_setup(2, 4);
    if (round < 2) {
      start_traffic(bench);
    } else {
      start_secret_traffic(bench, cores, round == 3);
    }

    if (round == 1) {
      size_t beats = h.bus.beats.size();
      h.wait_until([&] { return h.bus.beats.size() > beats; }, 2000000, when + ": a write beat to reset on");
    } else {
      h.idle(bench.random.below(round == 0 ? 20000 : 8000));
    }

    // Reset between edges, in the middle of traffic
    h.assert_reset();
    h.idle(3);
    size_t reads_before = h.bus.reads.size();
    size_t beats_before = h.bus.beats.size();

    // First round: a write and a read offered from the cycle rst_ni rises, so they are taken in the
    // first cycle after release. Second round: offered in exactly the first cycle after release.
    h.registers.timing.address_delay_max = 0;
    h.registers.timing.data_delay_max = 0;
    h.release_reset();
    if (round % 2 == 1) {
      h.tick();
      h.tick();
    }
    h.registers.start_write(IPK_IRQ_ENABLE, 0x0000a5c3);
    h.registers.start_read(IPK_STATUS);
    h.wait_until([&] { return !h.registers.write_open() && !h.registers.read_open(); }, 100, when + ": first access");
    checker.check(h.registers.write_response() == 0, when + ": first write OKAY");
    uint32_t status = h.registers.read_data();
    checker.check(status & IPK_STATUS_SWEEP, when + ": first read shows the key sweep running");
    checker.check((status & IPK_STATUS_CORE_BUSY_MASK) == 0 && (status & IPK_STATUS_IDLE), when + ": first read shows no job");
    h.registers.timing = RegisterTiming();
    checker.check(h.read(IPK_IRQ_ENABLE) == 0xa5c3, when + ": write in the first cycle took effect");
    h.write(IPK_IRQ_ENABLE, 0);

    // Nothing starts on the bus after reset until software sets the block up again
    check_reset_values(bench, "after " + when);
    h.idle(2000);
    checker.check(h.bus.reads.size() == reads_before && h.bus.beats.size() == beats_before,
                  when + ": no bus traffic after reset");

    // Every core cleared, and no key word left once the sweep is over
    for (int core = 0; core < kCores; ++core) check_core_zeroized(h, access, core, when, false);
    h.wait_until([&] { return !(h.read(IPK_STATUS) & IPK_STATUS_SWEEP); }, 20000, when + ": sweep ends");
    checker.check(key_ram && key_ram.zero(), when + ": key RAM all zero after the sweep");
  }

  // Key load in the first cycles after reset, then a signature with it (waits for the sweep)
  h.reset();
  bench.engine.forget_all();
  bench.standard_setup(2, 2);
  // Whether the sweep still runs here depends on its speed, which the interface leaves open
  bool sweeping = h.read(IPK_STATUS) & IPK_STATUS_SWEEP;
  checker.note(sweeping ? "key load queued while the reset sweep runs" : "reset sweep already over when the key load was queued");
  const Curve& p256 = bench.curve(kCurveP256);
  Bn key = bench.random.nonzero_below(p256.order());
  bench.engine.submit(0, bench.key_load(0, kCurveP256, 6, key, IPK_DESC_FLAG_USAGE_SIGN));
  bench.engine.submit(0, bench.sign(0, kCurveP256, bench.random.bits(256), 256, Bn(0), 6));
  auto c = bench.signed_case(kCurveP224);
  bench.engine.submit(1, bench.verify(1, kCurveP224, c.digest, c.bits, c.signature.r, c.signature.s, c.q));
  bench.engine.doorbell(0);
  bench.engine.doorbell(1);
  bench.engine.wait_all(1500000);
  uint32_t meta = h.read(IPK_KEY_META(6));
  checker.check((meta & IPK_KEY_META_VALID) && !(h.read(IPK_STATUS) & IPK_STATUS_SWEEP),
                "slot 6 valid after the sweep ended");
  return bench.finish();
}

}  // namespace ipk
