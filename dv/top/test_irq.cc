// Interrupt status, enable and clear, and the register port's rules for odd accesses
#include "bench.h"

namespace ipk {

int test_irq(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  auto& h = bench.h;
  Checker& checker = h.checker;
  Engine<Top>& engine = bench.engine;
  h.reset();
  bench.standard_setup(1, 6);

  // Unmapped reads return 0, read-only and unmapped writes are ignored
  checker.check(h.read(0x0040) == 0 && h.read(0x0180) == 0 && h.read(0x3000) == 0 && h.read(0x2100) == 0,
                "unmapped reads return 0");
  h.write(IPK_ID, 0x12345678);
  checker.check(h.read(IPK_ID) == IPK_ID_VALUE, "write to ID ignored");
  h.write(0x0002 + IPK_IRQ_ENABLE, 0x00000101);
  checker.check(h.read(IPK_IRQ_ENABLE) == 0x0101, "address bits 1:0 ignored");
  h.write(IPK_IRQ_ENABLE, 0xffffffff, 0x3);
  checker.check(h.read(IPK_IRQ_ENABLE) == 0x0101, "write with partial strobes ignored");
  h.write(IPK_IRQ_ENABLE, 0xffffffff);
  checker.check(h.read(IPK_IRQ_ENABLE) == IPK_IRQ_RING_MASK, "IRQ_ENABLE holds 16 bits");
  h.write(IPK_IRQ_ENABLE, 0);

  // Ring configuration clamps, while the ring is disabled
  engine.enable_ring(5, false);
  uint16_t cfg = IPK_RING(5) + IPK_RING_CFG;
  h.write(cfg, 1u << IPK_RING_CFG_SIZE_SHIFT);
  checker.check((h.read(cfg) & IPK_RING_CFG_SIZE_MASK) == IPK_RING_SIZE_MIN, "SIZE below 2 stores 2");
  h.write(cfg, 15u << IPK_RING_CFG_SIZE_SHIFT);
  checker.check((h.read(cfg) & IPK_RING_CFG_SIZE_MASK) == IPK_RING_SIZE_MAX, "SIZE above 12 stores 12");
  checker.check(((h.read(cfg) & IPK_RING_CFG_WEIGHT_MASK) >> IPK_RING_CFG_WEIGHT_SHIFT) == 1, "WEIGHT 0 stores 1");
  h.write(cfg, 2u << IPK_RING_CFG_SIZE_SHIFT | 1u << IPK_RING_CFG_WEIGHT_SHIFT);
  h.write(IPK_RING(5) + IPK_RING_TAIL, 6);
  checker.check(h.read(IPK_RING(5) + IPK_RING_TAIL) == 2, "RING_TAIL stored modulo E");
  h.write(IPK_RING(5) + IPK_RING_TAIL, 0);

  // Status without enable: no interrupt
  auto complete_nop = [&](int ring) {
    engine.submit(ring, bench.nop());
    engine.doorbell(ring);
    h.wait_until([&] { return h.read(IPK_RING(ring) + IPK_RING_CQ_TAIL) == engine.software_tail(ring); }, 20000,
                 "NOP on ring " + std::to_string(ring));
    engine.collect(ring);
  };
  complete_nop(3);
  checker.check(h.read(IPK_IRQ_STATUS) == IPK_IRQ_RING(3), "completion sets IRQ_STATUS bit 3");
  h.tick();
  checker.check(!h.top().irq_o, "irq_o low while the bit is masked");

  // Another ring's enable does not unmask it
  h.write(IPK_IRQ_ENABLE, IPK_IRQ_RING(5));
  h.tick();
  checker.check(!h.top().irq_o, "irq_o low with only ring 5 enabled");

  // Enable, then it follows within a cycle
  h.write(IPK_IRQ_ENABLE, IPK_IRQ_RING(5) | IPK_IRQ_RING(3));
  h.tick();
  checker.check(h.top().irq_o, "irq_o high one cycle after the enable");

  // Writing 0 clears nothing, writing 1 clears
  h.write(IPK_IRQ_STATUS, 0);
  checker.check(h.read(IPK_IRQ_STATUS) == IPK_IRQ_RING(3), "IRQ_STATUS write of 0 clears nothing");
  h.write(IPK_IRQ_STATUS, IPK_IRQ_RING(3));
  h.tick();
  checker.check(h.read(IPK_IRQ_STATUS) == 0, "IRQ_STATUS bit cleared by writing 1");
  checker.check(!h.top().irq_o, "irq_o low after the clear");

  // Two rings, one cleared
  complete_nop(3);
  complete_nop(4);
  checker.check(h.read(IPK_IRQ_STATUS) == (IPK_IRQ_RING(3) | IPK_IRQ_RING(4)), "two rings set two bits");
  h.write(IPK_IRQ_STATUS, IPK_IRQ_RING(4));
  h.tick();
  checker.check(h.read(IPK_IRQ_STATUS) == IPK_IRQ_RING(3) && h.top().irq_o, "clearing bit 4 keeps bit 3 and irq_o");
  h.write(IPK_IRQ_ENABLE, 0);
  h.tick();
  checker.check(!h.top().irq_o, "irq_o low after the enable is cleared");

  // irq_o never rises without an enabled bit over a longer run of completions
  int raised = 0;
  h.after_edge.push_back([&](const Top& top, uint64_t) { raised += top.irq_o; });
  complete_nop(0);
  complete_nop(1);
  checker.check(raised == 0, "irq_o stays low with every bit masked");
  h.after_edge.clear();

  // A ring made smaller while idle takes all four pointers modulo its new size. Ten jobs on
  // a ring of 64 leave every pointer at 10, which is 2 in a ring of 4.
  const uint16_t ring2 = IPK_RING(2);
  for (int n = 0; n < 10; ++n) engine.submit(2, bench.nop());
  engine.doorbell(2);
  h.wait_until([&] { return h.read(ring2 + IPK_RING_CQ_TAIL) == 10; }, 40000, "ten NOPs on ring 2");
  engine.collect(2);
  engine.enable_ring(2, false);
  h.wait_until([&] { return (h.read(ring2 + IPK_RING_STATE) & IPK_RING_STATE_BUSY) == 0; }, 2000, "ring 2 idle");
  engine.resize_ring(2, 2);
  checker.check(h.read(ring2 + IPK_RING_HEAD) == 2 && h.read(ring2 + IPK_RING_CQ_TAIL) == 2,
                "RING_HEAD and RING_CQ_TAIL taken modulo the new size");
  checker.check(h.read(ring2 + IPK_RING_TAIL) == 2 && h.read(ring2 + IPK_RING_CQ_HEAD) == 2,
                "RING_TAIL and RING_CQ_HEAD taken modulo the new size");

  // Three more jobs run at indices 2, 3 and 0 of the smaller ring
  engine.enable_ring(2);
  for (int n = 0; n < 3; ++n) complete_nop(2);
  checker.check(h.read(ring2 + IPK_RING_HEAD) == 1 && h.read(ring2 + IPK_RING_CQ_TAIL) == 1,
                "the smaller ring wraps after index 3");
  checker.check(engine.pending() == 0, "every job of the smaller ring has its record");
  return bench.finish();
}

}  // namespace ipk
