// KEY_LOAD into slots, then signing and ECDH with them; refusals leave the slots as the specification says
#include "bench.h"

namespace ipk {

namespace {

void check_slots(TopBench& bench, int first, int last) {
  for (int s = first; s <= last; ++s) {
    uint32_t meta = bench.h.read(IPK_KEY_META(s));
    char text[96];
    std::snprintf(text, sizeof(text), "slot %d metadata 0x%08x against the model's 0x%08x", s, meta,
                  bench.engine.slots[s].meta());
    bench.h.checker.check(meta == bench.engine.slots[s].meta(), text);
  }
}

void run_ring(TopBench& bench, int ring) {
  bench.engine.doorbell(ring);
  bench.engine.wait_all(4000000, 512);
}

}  // namespace

int test_keyload(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  auto& h = bench.h;
  Checker& checker = h.checker;
  Engine<Top>& engine = bench.engine;
  h.reset();
  bench.standard_setup(2, 2);
  const uint8_t both = IPK_DESC_FLAG_USAGE_SIGN | IPK_DESC_FLAG_USAGE_ECDH;
  const uint8_t curves[] = {kCurveP256, kCurveP224, kCurveB233, kCurveB283};

  // Phase 1, context 0: a key per curve in slots 0 to 3, used for signing and ECDH
  for (int i = 0; i < 4; ++i) {
    uint8_t id = curves[i];
    const Curve& curve = bench.curve(id);
    Bn key = bench.random.nonzero_below(curve.order());
    int load = engine.submit(0, bench.key_load(0, id, i, key, both));
    checker.check(engine.jobs[load].prediction.check == ResultCheck::kExact, "Q = d G predicted exactly");
    int bits = bench.digest_bits(id);
    engine.submit(0, bench.sign(0, id, bench.random.bits(bits), bits, Bn(0), i));
    Affine peer = curve.mul_generator(bench.random.nonzero_below(curve.order()));
    int shared = engine.submit(0, bench.ecdh(0, id, peer, Bn(0), i));
    checker.check(engine.jobs[shared].prediction.check == ResultCheck::kExact, "slot ECDH predicted exactly");
  }

  // Usage and curve rules: slot 4 may sign only, slot 0 holds a P-256 key
  const Curve& p256 = bench.curve(kCurveP256);
  Affine peer = p256.mul_generator(Bn(99));
  engine.submit(0, bench.key_load(0, kCurveP256, 4, bench.random.nonzero_below(p256.order()), IPK_DESC_FLAG_USAGE_SIGN));
  engine.submit(0, bench.ecdh(0, kCurveP256, peer, Bn(0), 4));
  engine.submit(0, bench.sign(0, kCurveP224, bench.random.bits(224), 224, Bn(0), 0));
  engine.submit(0, bench.sign(0, kCurveP256, bench.random.bits(256), 256, Bn(0), 9));

  // Refused keys: 0 into an empty slot, n over the valid key of slot 5, then readers of both
  engine.submit(0, bench.key_load(0, kCurveP256, 5, bench.random.nonzero_below(p256.order()), both));
  int zero = engine.submit(0, bench.key_load(0, kCurveP256, 6, Bn(0), both));
  int order = engine.submit(0, bench.key_load(0, kCurveP256, 5, p256.order(), both));
  engine.submit(0, bench.sign(0, kCurveP256, bench.random.bits(256), 256, Bn(0), 5));
  engine.submit(0, bench.ecdh(0, kCurveP256, peer, Bn(0), 6));
  checker.check(engine.jobs[zero].prediction.status == Status::kScalarInvalid &&
                    engine.jobs[order].prediction.status == Status::kScalarInvalid,
                "model refuses d = 0 and d = n");
  run_ring(bench, 0);
  check_slots(bench, 0, 9);
  checker.check(!engine.slots[5].valid && !engine.slots[6].valid, "slots of refused keys are empty in the model");

  // Phase 2, context 1: readers and a writer on context 0's slots are refused, its own slot works
  const Curve& b233 = bench.curve(kCurveB233);
  engine.submit(1, bench.sign(1, kCurveP256, bench.random.bits(256), 256, Bn(0), 0));
  engine.submit(1, bench.ecdh(1, kCurveB233, b233.mul_generator(Bn(5)), Bn(0), 2));
  engine.submit(1, bench.key_load(1, kCurveP256, 1, bench.random.nonzero_below(p256.order()), both));
  engine.submit(1, bench.key_load(1, kCurveB233, 7, bench.random.nonzero_below(b233.order()), both));
  engine.submit(1, bench.ecdh(1, kCurveB233, b233.mul_generator(Bn(5)), Bn(0), 7));
  run_ring(bench, 1);
  check_slots(bench, 0, 9);

  // Phase 3, context 0: the slots that context 1 tried to use are unchanged, and a valid key is replaced
  engine.submit(0, bench.sign(0, kCurveP224, bench.random.bits(224), 224, Bn(0), 1));
  const Curve& p224 = bench.curve(kCurveP224);
  engine.submit(0, bench.key_load(0, kCurveP224, 1, bench.random.nonzero_below(p224.order()), both));
  engine.submit(0, bench.sign(0, kCurveP224, bench.random.bits(384), 384, Bn(0), 1));
  run_ring(bench, 0);
  check_slots(bench, 0, 9);
  return bench.finish();
}

}  // namespace ipk
