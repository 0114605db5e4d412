// Results leave only when final and OK: the failing cases of design review row 6
#include "bench.h"

namespace ipk {

int test_result_order(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  auto& h = bench.h;
  Checker& checker = h.checker;
  Engine<Top>& engine = bench.engine;
  h.reset();
  bench.standard_setup(2, 6);
  const Curve& p256 = bench.curve(kCurveP256);
  const Curve& b283 = bench.curve(kCurveB283);
  uint64_t limit0 = window_base(0) + kWindowBytes;

  // B-283 signature with r inside the window and s outside: BOUNDS, nothing written, error captured
  int bits = bench.digest_bits(kCurveB283);
  Descriptor split = bench.sign(0, kCurveB283, bench.random.bits(bits), bits, bench.random.nonzero_below(b283.order()));
  split.result_addr = limit0 - 8 * 5;
  int split_job = engine.submit(0, split);
  checker.check(engine.jobs[split_job].prediction.status == Status::kBounds, "model: split signature is BOUNDS");
  engine.doorbell(0);
  engine.wait_all(400000);
  uint32_t info = h.read(IPK_ERR_INFO);
  checker.check((info & IPK_ERR_INFO_VALID) && (info & IPK_ERR_INFO_STATUS_MASK) == IPK_STATUS_BOUNDS &&
                    ((info & IPK_ERR_INFO_RING_MASK) >> IPK_ERR_INFO_RING_SHIFT) == 0 && !(info & IPK_ERR_INFO_RING_ERROR) &&
                    ((info & IPK_ERR_INFO_INDEX_MASK) >> IPK_ERR_INFO_INDEX_SHIFT) == engine.jobs[split_job].index,
                "ERR_INFO captures the BOUNDS job");
  uint64_t captured = h.read(IPK_ERR_ADDR_LO) | uint64_t(h.read(IPK_ERR_ADDR_HI) & IPK_ERR_ADDR_HI_MASK) << 32;
  checker.check(captured == split.result_addr, "ERR_ADDR holds the start of the failing range");
  h.write(IPK_ERR_INFO, IPK_ERR_INFO_VALID);
  checker.check(h.read(IPK_ERR_INFO) == 0, "ERR_INFO cleared by writing VALID");

  // Result write crossing a 4 KiB page with SLVERR on the second page: BUS_ERROR
  Descriptor crossing = bench.point_mul(0, kCurveP256, p256.mul_generator(Bn(3)), bench.random.nonzero_below(p256.order()));
  uint64_t page = (engine.allocate(0, 1024) + 0xfff) & ~uint64_t(0xfff);
  crossing.result_addr = page + 0x1000 - 32;
  h.memory.add_error({page + 0x1000, page + 0x1020, 2, false, true});
  engine.submit(0, crossing);

  // A failed key load empties the slot, even over a valid key, and a signer then fails
  engine.submit(0, bench.key_load(0, kCurveP256, 8, bench.random.nonzero_below(p256.order()), IPK_DESC_FLAG_USAGE_SIGN));
  engine.submit(0, bench.key_load(0, kCurveP256, 8, p256.order(), IPK_DESC_FLAG_USAGE_SIGN));
  engine.submit(0, bench.sign(0, kCurveP256, bench.random.bits(256), 256, Bn(0), 8));
  engine.submit(0, bench.key_load(0, kCurveP256, 7, Bn(0), IPK_DESC_FLAG_USAGE_SIGN));

  engine.doorbell(0);
  engine.wait_all(2000000);
  uint32_t meta = h.read(IPK_KEY_META(8));
  checker.check((meta & (IPK_KEY_META_VALID | IPK_KEY_META_PENDING)) == 0, "slot 8 empty after the failed load");
  checker.check((h.read(IPK_KEY_META(7)) & IPK_KEY_META_VALID) == 0, "slot 7 empty after loading 0");
  h.memory.clear_errors();

  // Key generation failing on an entropy failure while it runs leaves its slot empty
  engine.entropy_may_fail = true;
  int keygen = engine.submit(5, bench.key_gen(1, kCurveP256, 9, IPK_DESC_FLAG_USAGE_SIGN));
  engine.entropy_may_fail = false;
  engine.doorbell(5);
  h.wait_until([&] { return (h.read(IPK_STATUS) & IPK_STATUS_CORE_BUSY_MASK) != 0; }, 100000, "key generation starts");
  h.idle(2000);
  h.entropy.health_fail = true;
  h.idle(200);
  checker.check(h.read(IPK_STATUS) & IPK_STATUS_ENT_FAIL, "STATUS.ENT_FAIL follows the health flag");
  engine.wait_all(400000);
  h.entropy.health_fail = false;
  checker.check(engine.jobs[keygen].record.status == IPK_STATUS_ENTROPY_FAIL, "key generation ends ENTROPY_FAIL");
  checker.check((h.read(IPK_KEY_META(9)) & 0xffff) == 0, "slot 9 empty after the failed key generation");
  h.wait_until([&] { return (h.read(IPK_STATUS) & IPK_STATUS_ENT_FAIL) == 0; }, 100000, "ENT_FAIL clears after refill");
  engine.submit(5, bench.sign(1, kCurveP256, bench.random.bits(256), 256, Bn(0), 9));
  engine.doorbell(5);
  engine.wait_all(100000);

  // Abort while a result is being written: the write and its record finish with OK
  Descriptor late = bench.point_mul(0, kCurveB283, b283.mul_generator(Bn(17)), bench.random.nonzero_below(b283.order()));
  page = (engine.allocate(0, 1024) + 0xfff) & ~uint64_t(0xfff);
  late.result_addr = page + 0x1000 - 40;
  engine.submit(2, late);
  engine.doorbell(2);
  size_t seen = h.bus.beats.size();
  bool writing = h.wait_until(
      [&] {
        for (size_t i = seen; i < h.bus.beats.size(); ++i) {
          if (h.bus.beats[i].address == late.result_addr) return true;
        }
        return false;
      },
      2000000, "result write of the job to abort");
  if (writing) h.write(IPK_RING(2) + IPK_RING_CTRL, IPK_RING_CTRL_ABORT);
  engine.wait_all(200000);
  checker.check(engine.jobs.back().record.status == IPK_STATUS_OK, "abort during the result write leaves OK");

  // Completion write with SLVERR: ring error, interrupt status, no advance, then a ring reset
  h.write(IPK_ERR_INFO, IPK_ERR_INFO_VALID);
  RingConfig config = engine.ring_config(3);
  h.memory.add_error({config.cq_base, config.cq_base + 16 * 16, 2, false, true});
  engine.submit(3, bench.nop());
  engine.doorbell(3);
  h.wait_until([&] { return (h.read(IPK_RING(3) + IPK_RING_STATE) & IPK_RING_STATE_ERROR) != 0; }, 100000,
               "ring 3 enters its error state");
  uint32_t state = h.read(IPK_RING(3) + IPK_RING_STATE);
  checker.check(((state & IPK_RING_STATE_CAUSE_MASK) >> IPK_RING_STATE_CAUSE_SHIFT) == IPK_RING_CAUSE_CQ_WRITE,
                "ERR_CAUSE 2 for a failed completion write");
  checker.check(h.read(IPK_IRQ_STATUS) & IPK_IRQ_RING(3), "ring error sets its interrupt status bit");
  checker.check(h.read(IPK_RING(3) + IPK_RING_CQ_TAIL) == 0, "RING_CQ_TAIL does not advance for the failed record");
  info = h.read(IPK_ERR_INFO);
  checker.check((info & IPK_ERR_INFO_VALID) && (info & IPK_ERR_INFO_RING_ERROR) &&
                    (info & IPK_ERR_INFO_STATUS_MASK) == IPK_STATUS_BUS_ERROR &&
                    ((info & IPK_ERR_INFO_RING_MASK) >> IPK_ERR_INFO_RING_SHIFT) == 3,
                "ERR_INFO captures the ring error");
  h.memory.clear_errors();
  h.write(IPK_RING(3) + IPK_RING_CTRL, IPK_RING_CTRL_RESET);
  h.wait_until([&] { return (h.read(IPK_RING(3) + IPK_RING_STATE) & IPK_RING_STATE_RESETTING) == 0; }, 100000,
               "ring reset ends");
  checker.check(h.read(IPK_RING(3) + IPK_RING_STATE) == 0 && h.read(IPK_RING(3) + IPK_RING_HEAD) == 0 &&
                    h.read(IPK_RING(3) + IPK_RING_TAIL) == 0 && !(h.read(IPK_IRQ_STATUS) & IPK_IRQ_RING(3)),
                "ring reset clears the error, the pointers and the interrupt bit");
  engine.forget_ring(3);

  return bench.finish();
}

}  // namespace ipk
