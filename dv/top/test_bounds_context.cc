// Jobs of one context pointing into another context's window, and blocks at the window edges
#include "bench.h"

namespace ipk {

int test_bounds_context(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  auto& h = bench.h;
  Checker& checker = h.checker;
  Engine<Top>& engine = bench.engine;
  h.reset();
  const Curve& p256 = bench.curve(kCurveP256);
  const uint64_t base0 = window_base(0);
  const uint64_t limit0 = base0 + kWindowBytes;
  const uint64_t base1 = window_base(1);
  const uint64_t limit1 = base1 + kWindowBytes;
  const int wp = bench.words_p(kCurveP256);
  const int operand_words = bench.digest_bits(kCurveP256) / 64 + 2 * bench.words_n(kCurveP256) + 2 * wp;

  // Ring r in context r. The first block of context 1 is kept for an operand block that
  // starts exactly at the window's base, so the rings come after it.
  engine.open_window(0, base0, limit0);
  engine.open_window(1, base1, limit1);
  uint64_t at_base = engine.allocate(1, operand_words);
  checker.check(at_base == base1, "first block at the window base");
  for (int ring = 0; ring < 2; ++ring) {
    RingConfig config;
    config.context = ring;
    config.size_log2 = 6;
    config.base = engine.allocate(ring, 8 * 64);
    config.cq_base = engine.allocate(ring, 2 * 64);
    engine.configure_ring(ring, config);
  }
  engine.enable_block();
  engine.enable_ring(0);
  engine.enable_ring(1);

  // Verification from ring 1 (context 1) moved to a new operand address. The contents are
  // copied only where the block lies inside the window, because the others must not be read.
  auto moved_verify = [&](uint64_t address) {
    auto c = bench.signed_case(kCurveP256);
    Descriptor d = bench.verify(1, kCurveP256, c.digest, c.bits, c.signature.r, c.signature.s, c.q);
    if (range_in_window(Window{base0, limit0}, address, operand_words) ||
        range_in_window(Window{base1, limit1}, address, operand_words)) {
      h.memory.put(address, h.memory.get(d.operand_addr, operand_words));
    }
    d.operand_addr = address;
    return d;
  };

  // Operands in context 0's window: BOUNDS, captured with the start of the operand block
  uint64_t foreign = engine.allocate(0, operand_words);
  int first = engine.submit(1, moved_verify(foreign));
  engine.doorbell(1);
  engine.wait_all(200000);
  checker.check(engine.jobs[first].record.status == IPK_STATUS_BOUNDS, "operands in another window: BOUNDS");
  uint32_t info = h.read(IPK_ERR_INFO);
  uint64_t captured = h.read(IPK_ERR_ADDR_LO) | uint64_t(h.read(IPK_ERR_ADDR_HI) & IPK_ERR_ADDR_HI_MASK) << 32;
  checker.check((info & IPK_ERR_INFO_VALID) && (info & IPK_ERR_INFO_STATUS_MASK) == IPK_STATUS_BOUNDS &&
                    ((info & IPK_ERR_INFO_RING_MASK) >> IPK_ERR_INFO_RING_SHIFT) == 1 &&
                    ((info & IPK_ERR_INFO_INDEX_MASK) >> IPK_ERR_INFO_INDEX_SHIFT) == engine.jobs[first].index &&
                    !(info & IPK_ERR_INFO_RING_ERROR),
                "ERR_INFO captures BOUNDS of ring 1 with the job's index");
  checker.check(captured == foreign, "ERR_ADDR holds the start of the foreign operand block");
  h.write(IPK_ERR_INFO, IPK_ERR_INFO_VALID);

  size_t reads_before = h.bus.reads.size();
  size_t beats_before = h.bus.beats.size();

  // Result block in context 0's window
  Descriptor stray_result = bench.point_mul(1, kCurveP256, p256.mul_generator(Bn(3)), bench.random.nonzero_below(p256.order()));
  stray_result.result_addr = engine.allocate(0, 2 * wp);
  engine.submit(1, stray_result);

  // Loaded curve table in context 0's window
  std::vector<uint64_t> table = encode_curve_table(p256, wp, bench.words_n(kCurveP256));
  uint64_t foreign_table = engine.allocate(0, table.size());
  h.memory.put(foreign_table, table);
  Descriptor stray_table = moved_verify(engine.allocate(1, operand_words));
  stray_table.curve = kCurveLoaded;
  stray_table.curve_addr = foreign_table;
  engine.submit(1, stray_table);

  // One word past the end, one word below the start, and an address that wraps past 2^40
  engine.submit(1, moved_verify(limit1 - 8 * (operand_words - 1)));
  engine.submit(1, moved_verify(base1 - 8));
  Descriptor wrapped = moved_verify(engine.allocate(1, operand_words));
  wrapped.operand_addr = kAddressSpan - 8 * 2;
  engine.submit(1, wrapped);

  // Exactly at both ends of the window: accepted
  engine.submit(1, moved_verify(limit1 - 8 * operand_words));
  engine.submit(1, moved_verify(at_base));
  engine.doorbell(1);
  engine.wait_all(600000);

  for (const JobEntry& job : engine.jobs) {
    bool bounds = job.prediction.status == Status::kBounds;
    if (job.index >= 1 && job.index <= 5) checker.check(bounds, "model predicts BOUNDS for job " + std::to_string(job.index));
  }

  // Nothing of context 0's window was read or written on behalf of context 1
  for (size_t i = reads_before; i < h.bus.reads.size(); ++i) {
    const ReadBurst& burst = h.bus.reads[i];
    checker.check(burst.address + 8 * burst.beats <= base0 || burst.address >= limit0,
                  "no read in context 0's window");
  }
  for (size_t i = beats_before; i < h.bus.beats.size(); ++i) {
    uint64_t address = h.bus.beats[i].address;
    checker.check(address < base0 || address >= limit0, "no write in context 0's window");
  }
  return bench.finish();
}

}  // namespace ipk
