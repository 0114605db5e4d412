// No private key bit on register read data or DMA write data
#include "bench.h"

namespace ipk {

int test_no_key_leak(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  auto& h = bench.h;
  Checker& checker = h.checker;
  Engine<Top>& engine = bench.engine;
  Random& random = bench.random;
  h.reset();
  bench.standard_setup(2, 2);
  const Curve& p256 = bench.curve(kCurveP256);
  const Curve& p224 = bench.curve(kCurveP224);
  const Curve& b233 = bench.curve(kCurveB233);
  const Curve& b283 = bench.curve(kCurveB283);

  // Each key is watched in plain and in Montgomery form, the form it takes inside a core
  auto secret = [&](const Curve& curve) {
    Bn key = random.nonzero_below(curve.order());
    h.scanner.add_key(key);
    h.scanner.add_key(montgomery_form(key, curve.order(), curve.order_words()));
    return key;
  };

  // Ring 0, context 0: slot 1 loaded on P-256, slot 4 generated on P-256
  Bn d1 = secret(p256);
  engine.submit(0, bench.key_load(0, kCurveP256, 1, d1, IPK_DESC_FLAG_USAGE_SIGN | IPK_DESC_FLAG_USAGE_ECDH));
  engine.submit(0, bench.sign(0, kCurveP256, random.bits(256), 256, Bn(0), 1));
  Bn t = random.nonzero_below(p256.order());
  Affine peer = p256.mul_generator(t);
  engine.peer_logs[peer.x.hex()] = t;
  engine.submit(0, bench.ecdh(0, kCurveP256, peer, Bn(0), 1));
  engine.submit(0, bench.key_gen(0, kCurveP256, 4, IPK_DESC_FLAG_USAGE_SIGN | IPK_DESC_FLAG_USAGE_ECDH));
  engine.submit(0, bench.sign(0, kCurveP256, random.bits(256), 256, Bn(0), 4));
  Bn d5 = secret(p256);
  engine.submit(0, bench.ecdh(0, kCurveP256, peer, d5));

  // Ring 1, context 1: slots 2 and 3 on binary curves, memory keys on P-224 and B-233
  Bn d2 = secret(b233);
  engine.submit(1, bench.key_load(1, kCurveB233, 2, d2, IPK_DESC_FLAG_USAGE_ECDH));
  engine.submit(1, bench.ecdh(1, kCurveB233, b233.mul_generator(Bn(12345)), Bn(0), 2));
  Bn d3 = secret(b283);
  engine.submit(1, bench.key_load(1, kCurveB283, 3, d3, IPK_DESC_FLAG_USAGE_SIGN));
  int bits = bench.digest_bits(kCurveB283);
  engine.submit(1, bench.sign(1, kCurveB283, random.bits(bits), bits, Bn(0), 3));
  Bn d4 = secret(p224);
  engine.submit(1, bench.sign(1, kCurveP224, random.bits(224), 224, d4));
  Bn k6 = secret(b233);
  engine.submit(1, bench.point_mul(1, kCurveB233, b233.generator(), k6));

  engine.doorbell(0);
  engine.doorbell(1);

  // While jobs run, read every mapped register again and again
  std::vector<uint16_t> map;
  for (uint16_t at = 0; at <= 0x30; at += 4) map.push_back(at);
  for (int slot = 0; slot < 32; ++slot) map.push_back(IPK_KEY_META(slot));
  for (int ring = 0; ring < 16; ++ring) {
    for (uint16_t offset = 0; offset <= IPK_RING_CQ_TAIL; offset += 4) map.push_back(IPK_RING(ring) + offset);
  }
  for (int context = 0; context < 16; ++context) {
    for (uint16_t offset = 0; offset <= IPK_CTX_LIMIT_HI; offset += 4) map.push_back(IPK_CTX(context) + offset);
  }
  uint64_t start = h.cycle();
  while (engine.pending() && h.cycle() - start < 3000000) {
    for (uint16_t at : map) h.read(at);
    engine.collect(0);
    engine.collect(1);
  }
  checker.check(engine.pending() == 0, "every key job completed");
  checker.check(h.scanner.keys() == 12, "six keys under watch in two forms each");
  checker.check(h.scanner.beats() > 0 && h.scanner.reads() > 1000, "read data and write data were scanned");
  checker.check(h.scanner.hits() == 0, "no key window found on the buses");
  return bench.finish();
}

}  // namespace ipk
