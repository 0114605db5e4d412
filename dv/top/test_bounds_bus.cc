// Window and bus faults on every kind of access, and the error capture
#include "bench.h"

namespace ipk {

int test_bounds_bus(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  auto& h = bench.h;
  Checker& checker = h.checker;
  Engine<Top>& engine = bench.engine;
  h.reset();
  bench.standard_setup(2, 6);
  const Curve& p256 = bench.curve(kCurveP256);
  uint64_t limit0 = window_base(0) + kWindowBytes;
  uint32_t state = 0;

  // DECERR on an operand read: BUS_ERROR
  Descriptor unreadable = bench.point_mul(0, kCurveP256, p256.mul_generator(Bn(5)), Bn(99));
  h.memory.add_error({unreadable.operand_addr + 40, unreadable.operand_addr + 48, 3, true, false});
  engine.submit(0, unreadable);

  // Operand block past the window: BOUNDS
  auto c = bench.signed_case(kCurveP256);
  Descriptor outside = bench.verify(0, kCurveP256, c.digest, c.bits, c.signature.r, c.signature.s, c.q);
  outside.operand_addr = limit0 - 8 * 8;
  engine.submit(0, outside);


  // Loaded curve: DECERR on the header, SLVERR in the body, table past the window
  const Curve loaded = Curve::named("secp128r2");
  std::vector<uint64_t> table = encode_curve_table(loaded, loaded.field_words(), loaded.order_words());
  for (int variant = 0; variant < 3; ++variant) {
    uint64_t at = variant == 2 ? limit0 - 8 * (table.size() - 2) : engine.allocate(0, table.size());
    h.memory.put(at, table);
    Bn key = bench.random.nonzero_below(loaded.order());
    int digest_bits = 128;
    Bn digest = bench.random.bits(digest_bits);
    Signature signature = openssl_sign(loaded, key, bench.random.nonzero_below(loaded.order()), digest, digest_bits);
    Affine q = loaded.mul_generator(key);
    int wp = loaded.field_words();
    int wn = loaded.order_words();
    uint64_t operands = engine.allocate(0, 2 + 2 * wn + 2 * wp);
    bench.put_wide(operands, digest, 2);
    bench.put_wide(operands + 16, signature.r, wn);
    bench.put_wide(operands + 16 + 8 * wn, signature.s, wn);
    bench.put_wide(operands + 16 + 16 * wn, q.x, wp);
    bench.put_wide(operands + 16 + 16 * wn + 8 * wp, q.y, wp);
    if (variant == 0) h.memory.add_error({at, at + 8, 3, true, false});
    if (variant == 1) h.memory.add_error({at + 8 * 3, at + 8 * 4, 2, true, false});
    Descriptor d;
    d.opcode = IPK_OP_ECDSA_VERIFY;
    d.curve = kCurveLoaded;
    d.curve_addr = at;
    d.digest_bits = static_cast<uint16_t>(digest_bits);
    d.operand_addr = operands;
    d.tag = bench.next_tag++;
    engine.submit(0, d);
  }

  // Descriptor whose fetch gets DECERR: a record with TAG 0 and BUS_ERROR
  uint64_t descriptor = engine.ring_config(1).base + IPK_DESC_BYTES * engine.software_tail(1);
  h.memory.add_error({descriptor, descriptor + 64, 3, true, false});
  engine.submit(1, bench.nop());
  engine.submit(1, bench.point_mul(1, kCurveB233, bench.curve(kCurveB233).generator(), Bn(0x2cc)));

  engine.doorbell(0);
  engine.doorbell(1);
  engine.wait_all(2000000);
  h.memory.clear_errors();

  // Ring outside its context window: ERR_CAUSE 1 and nothing fetched
  RingConfig stray = engine.ring_config(4);
  stray.base = limit0;
  engine.enable_ring(4, false);
  engine.configure_ring(4, stray);
  engine.enable_ring(4);
  size_t reads = h.bus.reads.size();
  h.write(IPK_ERR_INFO, IPK_ERR_INFO_VALID);
  h.memory.put(stray.base, std::vector<uint64_t>(8, 0));
  h.write(IPK_RING(4) + IPK_RING_TAIL, 1);
  h.wait_until([&] { return (h.read(IPK_RING(4) + IPK_RING_STATE) & IPK_RING_STATE_ERROR) != 0; }, 100000,
               "ring 4 enters its error state");
  state = h.read(IPK_RING(4) + IPK_RING_STATE);
  checker.check(((state & IPK_RING_STATE_CAUSE_MASK) >> IPK_RING_STATE_CAUSE_SHIFT) == IPK_RING_CAUSE_WINDOW,
                "ERR_CAUSE 1 for a ring outside the window");
  bool fetched = false;
  for (size_t i = reads; i < h.bus.reads.size(); ++i) fetched |= h.bus.reads[i].address == stray.base;
  checker.check(!fetched, "nothing fetched from a ring outside its window");
  uint32_t info = h.read(IPK_ERR_INFO);
  uint64_t captured = h.read(IPK_ERR_ADDR_LO) | uint64_t(h.read(IPK_ERR_ADDR_HI) & IPK_ERR_ADDR_HI_MASK) << 32;
  checker.check((info & IPK_ERR_INFO_VALID) && (info & IPK_ERR_INFO_RING_ERROR) &&
                    (info & IPK_ERR_INFO_STATUS_MASK) == IPK_STATUS_BOUNDS &&
                    ((info & IPK_ERR_INFO_RING_MASK) >> IPK_ERR_INFO_RING_SHIFT) == 4 &&
                    ((info & IPK_ERR_INFO_INDEX_MASK) >> IPK_ERR_INFO_INDEX_SHIFT) == 0 && captured == stray.base,
                "ERR_INFO captures the window error with RING_HEAD and RING_BASE");
  return bench.finish();
}

}  // namespace ipk
