// A job that ends with FAULT: its record, the error capture, the ring's state and its interrupt
#include "bench.h"

namespace ipk {

namespace {

constexpr int kRing = 2;
constexpr uint8_t kCurve = kCurveB233;
// Well inside the B-233 ladder, after the random draws
constexpr uint64_t kFlipDelay = 6000;

// Cycles in which irq_o was high, and the first of them after a mark
class IrqWatch {
 public:
  explicit IrqWatch(Harness<Top>& h) {
    h.after_edge.push_back([this](const Top& top, uint64_t cycle) {
      if (top.irq_o && !first_) first_ = cycle;
    });
  }
  void clear() { first_ = 0; }
  uint64_t first() const { return first_; }

 private:
  uint64_t first_ = 0;
};

// The ring's completion record write whose burst covers the given slot of its queue
const WriteBurst* record_write(Harness<Top>& h, uint64_t address) {
  for (const WriteBurst& burst : h.bus.writes) {
    if (burst.address <= address && address < burst.address + 8 * burst.beats) return &burst;
  }
  return nullptr;
}

}  // namespace

int test_fault_record(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  auto& h = bench.h;
  Checker& checker = h.checker;
  Engine<Top>& engine = bench.engine;
  ModelAccess access(h.context());
  CoreMonitor cores(h, access);
  IrqWatch irq(h);
  h.reset();
  bench.standard_setup(1, kRing + 1);
  h.write(IPK_IRQ_ENABLE, IPK_IRQ_RING(kRing));
  const Curve& curve = bench.curve(kCurve);

  // A B-233 point multiplication on ring 2 with a loop counter bit flipped in the middle of its ladder
  Affine point = curve.mul_generator(bench.random.nonzero_below(curve.order()));
  int job = engine.submit(kRing, bench.point_mul(0, kCurve, point, bench.random.nonzero_below(curve.order())));
  engine.doorbell(kRing);
  int core = -1;
  h.wait_until(
      [&] {
        for (int c = 0; c < kCores; ++c) {
          if (cores.busy(c)) core = c;
        }
        return core >= 0;
      },
      20000, "a core starts the point multiplication");
  if (core < 0) return bench.finish();
  ModelVariable counter = access.find(core_scope(core, "u_seq"), "counter_q");
  if (!checker.check(bool(counter), "loop counters of the core are public")) return bench.finish();
  h.idle(kFlipDelay);
  checker.check(cores.busy(core), "the job still runs when the counter is flipped");
  uint32_t before = h.read(IPK_RING(kRing) + IPK_RING_CQ_TAIL);
  checker.check(h.read(IPK_IRQ_STATUS) == 0 && !h.top().irq_o, "no interrupt before the fault");
  checker.check(!(h.read(IPK_ERR_INFO) & IPK_ERR_INFO_VALID), "error capture empty before the fault");

  // The flip breaks the counter's parity on purpose, so the design's assertions are off until
  // the core has stopped
  irq.clear();
  h.checks_on(false);
  counter.flip(0, 0);
  JobEntry& entry = engine.jobs[job];
  entry.prediction.status = Status::kFault;
  entry.prediction.also.clear();
  h.wait_until([&] { return h.read(IPK_RING(kRing) + IPK_RING_CQ_TAIL) != before; }, 200000,
               "record of the faulted job");
  h.checks_on(true);
  engine.collect(kRing);
  checker.check(entry.done && entry.record.status == IPK_STATUS_FAULT && entry.record.result_words == 0,
                "record written with FAULT and RESULT_WORDS 0");

  // Nothing reaches the result block, and the record is in memory before the interrupt
  const Descriptor& d = entry.descriptor;
  uint64_t result_end = d.result_addr + 8 * engine.result_length(d);
  bool result_written = false;
  for (const WriteBurst& burst : h.bus.writes) {
    result_written |= burst.address < result_end && d.result_addr < burst.address + 8 * burst.beats;
  }
  checker.check(!result_written, "no write burst to the result block of the faulted job");
  const WriteBurst* record = record_write(h, engine.ring_config(kRing).cq_base + IPK_CPL_BYTES * entry.cq_slot);
  if (checker.check(record != nullptr, "record write seen on the bus")) {
    checker.check(irq.first() > record->response_cycle, "irq_o rises after the record's write response");
  }
  check_core_zeroized(h, access, core, "faulted core");

  // Interrupt status of ring 2 only, and irq_o with it
  checker.check(h.read(IPK_IRQ_STATUS) == IPK_IRQ_RING(kRing), "IRQ_STATUS holds the ring's bit alone");
  checker.check(h.top().irq_o, "irq_o high with the ring's bit enabled");

  // Error capture: the job's status, ring and index, no address, not a ring error
  uint32_t info = h.read(IPK_ERR_INFO);
  uint32_t expected_info = IPK_ERR_INFO_VALID | uint32_t(IPK_STATUS_FAULT) << IPK_ERR_INFO_STATUS_SHIFT |
                           uint32_t(kRing) << IPK_ERR_INFO_RING_SHIFT | entry.index << IPK_ERR_INFO_INDEX_SHIFT;
  checker.check(info == expected_info, "ERR_INFO captures FAULT with the ring and index");
  checker.check(h.read(IPK_ERR_ADDR_LO) == 0 && h.read(IPK_ERR_ADDR_HI) == 0, "ERR_ADDR is 0 for FAULT");

  // The ring stays active without an error
  uint32_t state = h.read(IPK_RING(kRing) + IPK_RING_STATE);
  checker.check((state & IPK_RING_STATE_ACTIVE) && !(state & IPK_RING_STATE_ERROR) &&
                    (state & IPK_RING_STATE_CAUSE_MASK) == 0,
                "ring active, no ring error after a FAULT job");

  // The capture holds while VALID: a bad descriptor on ring 1 is not taken
  Descriptor bad = bench.nop();
  bad.reserved_bytes_12_15 = 1;
  engine.submit(1, bad);
  engine.doorbell(1);
  engine.wait_all(20000);
  checker.check(h.read(IPK_ERR_INFO) == expected_info, "ERR_INFO holds the FAULT capture while VALID");

  // W1C clears the interrupt bit and irq_o follows; writing 1 to VALID clears the capture
  h.write(IPK_IRQ_STATUS, IPK_IRQ_RING(kRing));
  h.tick();
  checker.check(h.read(IPK_IRQ_STATUS) == IPK_IRQ_RING(1), "IRQ_STATUS bit of the ring cleared by writing 1, ring 1's kept");
  checker.check(!h.top().irq_o, "irq_o low after the clear, ring 1 not enabled");
  h.write(IPK_ERR_INFO, IPK_ERR_INFO_VALID);
  checker.check(h.read(IPK_ERR_INFO) == 0 && h.read(IPK_ERR_ADDR_LO) == 0, "ERR_INFO cleared by writing 1 to VALID");

  // The ring runs on: a NOP and a point multiplication on the same ring end OK, the second
  // checked against OpenSSL, and the interrupt is raised again
  irq.clear();
  engine.submit(kRing, bench.nop());
  Affine second = curve.mul_generator(bench.random.nonzero_below(curve.order()));
  int follow = engine.submit(kRing, bench.point_mul(0, kCurve, second, bench.random.nonzero_below(curve.order())));
  engine.doorbell(kRing);
  engine.wait_all(200000);
  checker.check(engine.jobs[follow].record.status == IPK_STATUS_OK, "the next point multiplication of the ring ends OK");
  checker.check(irq.first() != 0 && (h.read(IPK_IRQ_STATUS) & IPK_IRQ_RING(kRing)), "the ring raises its interrupt again");
  checker.check(h.read(IPK_ERR_INFO) == 0, "no capture from jobs that end OK");
  state = h.read(IPK_RING(kRing) + IPK_RING_STATE);
  checker.check((state & IPK_RING_STATE_ACTIVE) && !(state & IPK_RING_STATE_BUSY), "ring active and idle at the end");
  return bench.finish();
}

}  // namespace ipk
