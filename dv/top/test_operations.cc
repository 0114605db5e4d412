// Point multiplication, signing, ECDH and key generation on every ROM curve, against OpenSSL
#include "bench.h"

namespace ipk {

namespace {

const uint8_t kRomCurves[] = {kCurveP256, kCurveP224, kCurveB233, kCurveB283};

int run_all(TopBench& bench, uint64_t limit) {
  for (int ring = 0; ring < 2; ++ring) bench.engine.doorbell(ring);
  bench.engine.wait_all(limit, 512);
  return bench.finish();
}

}  // namespace

int test_kp(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  bench.h.reset();
  bench.standard_setup(2, 2);
  int ring = 0;
  for (uint8_t id : kRomCurves) {
    const Curve& curve = bench.curve(id);
    const Bn& n = curve.order();
    Affine p = curve.mul_generator(bench.random.nonzero_below(n));
    Bn short_scalar = bench.random.bits(20);
    BN_set_bit(short_scalar.get(), 19);
    for (const Bn& k : {Bn(1), Bn(2), bn_sub(n, Bn(1)), n, Bn(0), short_scalar, bench.random.nonzero_below(n)}) {
      bench.engine.submit(ring, bench.point_mul(ring, id, p, k));
      ring ^= 1;
    }
  }
  return run_all(bench, 6000000);
}

int test_kp_thesis(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  bench.h.reset();
  bench.standard_setup(2, 2);
  const Curve& b233 = bench.curve(kCurveB233);
  int job = bench.engine.submit(0, bench.point_mul(0, kCurveB233, b233.generator(), Bn(0x2cc)));
  bench.h.checker.check(bench.engine.jobs[job].prediction.check == ResultCheck::kExact, "0x2cc G predicted exactly");
  return run_all(bench, 1000000);
}

int test_sign(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  bench.h.reset();
  bench.standard_setup(2, 2);
  int slot = 0;
  for (uint8_t id : kRomCurves) {
    const Curve& curve = bench.curve(id);
    int bits = bench.digest_bits(id);
    for (int ring = 0; ring < 2; ++ring) {
      Bn key = bench.random.nonzero_below(curve.order());
      bench.engine.submit(ring, bench.sign(ring, id, bench.random.bits(bits), bits, key));
      bench.engine.submit(ring, bench.key_load(ring, id, slot, key, IPK_DESC_FLAG_USAGE_SIGN));
      bench.engine.submit(ring, bench.sign(ring, id, bench.random.bits(384), 384, Bn(0), slot));
      ++slot;
    }
  }
  return run_all(bench, 6000000);
}

int test_ecdh(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  bench.h.reset();
  bench.standard_setup(2, 2);
  int slot = 10;
  for (uint8_t id : kRomCurves) {
    const Curve& curve = bench.curve(id);
    for (int ring = 0; ring < 2; ++ring) {
      Bn key = bench.random.nonzero_below(curve.order());
      Affine peer = curve.mul_generator(bench.random.nonzero_below(curve.order()));
      bench.engine.submit(ring, bench.ecdh(ring, id, peer, key));
      bench.engine.submit(ring, bench.key_load(ring, id, slot, key, IPK_DESC_FLAG_USAGE_ECDH));
      bench.engine.submit(ring, bench.ecdh(ring, id, peer, Bn(0), slot));
      ++slot;
    }
  }
  return run_all(bench, 6000000);
}

int test_keygen_sign(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  bench.h.reset();
  bench.standard_setup(2, 2);
  int slot = 20;
  for (uint8_t id : kRomCurves) {
    const Curve& curve = bench.curve(id);
    int ring = slot % 2;
    int bits = bench.digest_bits(id);
    bench.engine.submit(ring, bench.key_gen(ring, id, slot, IPK_DESC_FLAG_USAGE_SIGN | IPK_DESC_FLAG_USAGE_ECDH));
    bench.engine.submit(ring, bench.sign(ring, id, bench.random.bits(bits), bits, Bn(0), slot));
    Bn t = bench.random.nonzero_below(curve.order());
    Affine peer = curve.mul_generator(t);
    bench.engine.peer_logs[peer.x.hex()] = t;
    bench.engine.submit(ring, bench.ecdh(ring, id, peer, Bn(0), slot));
    ++slot;
  }
  bench.engine.doorbell(0);
  bench.engine.doorbell(1);
  bench.engine.wait_all(6000000, 512);

  // Signatures were checked against the returned Q once it was seen; each slot now holds a valid key
  for (int s = 20; s < slot; ++s) {
    uint32_t meta = bench.h.read(IPK_KEY_META(s));
    bench.h.checker.check((meta & IPK_KEY_META_VALID) && ((meta & IPK_KEY_META_OWNER_MASK) >> IPK_KEY_META_OWNER_SHIFT) == uint32_t(s % 2),
                          "slot " + std::to_string(s) + " valid and owned by its ring's context");
  }
  return bench.finish();
}

}  // namespace ipk
