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

Bn bit_of(int bit) {
  Bn value(0);
  BN_set_bit(value.get(), bit);
  return value;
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
    for (const Bn& k : {Bn(1), Bn(2), bn_sub(n, Bn(1)), n, Bn(0), short_scalar, bit_of(n.bits() - 1),
                        bench.random.nonzero_below(n)}) {
      bench.engine.submit(ring, bench.point_mul(ring, id, p, k));
      ring ^= 1;
    }
  }
  return run_all(bench, 6000000);
}

// The worked example of SCA Resistant Implementation of the Montgomery kP-Algorithm, section 4.3.1:
// k = 0x2cc on B-233 with the point P1 of its section 4.2, and the same key on G
int test_kp_thesis(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  bench.h.reset();
  bench.standard_setup(2, 2);
  const Curve& b233 = bench.curve(kCurveB233);
  Affine p1;
  p1.x = Bn::from_hex("181856adc1e7df1378491fa736f2d02e8acf1b9425eb2b061ff0e9e8246");
  p1.y = Bn::from_hex("89fed47b796480499cbaa86d8eb39457c49d5bf345a0757e46e2582de6");
  bench.h.checker.check(b233.on_curve(p1), "P1 of the thesis lies on B-233");
  Bn k1 = Bn::from_hex("93919255fd4359f4c2b67dea456ef70a545a9c44d46f7f409f96cb52cc");

  int jobs[] = {bench.engine.submit(0, bench.point_mul(0, kCurveB233, p1, Bn(0x2cc))),
                bench.engine.submit(1, bench.point_mul(1, kCurveB233, b233.generator(), Bn(0x2cc))),
                bench.engine.submit(0, bench.point_mul(0, kCurveB233, p1, k1))};
  for (int job : jobs) {
    bench.h.checker.check(bench.engine.jobs[job].prediction.check == ResultCheck::kExact, "kP predicted exactly");
  }
  return run_all(bench, 1500000);
}

int test_sign(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  bench.h.reset();
  bench.standard_setup(2, 2);
  Engine<Top>& engine = bench.engine;

  struct MemorySigner {
    int job;
    uint8_t curve;
    Affine q;
    Bn digest;
    int bits;
  };
  std::vector<MemorySigner> signers;
  int slot = 0;
  for (uint8_t id : kRomCurves) {
    const Curve& curve = bench.curve(id);
    int length = bench.digest_bits(id);

    // Digests of n's length on ring 0, shorter and longer (cut to the leftmost bitlen(n) bits) on ring 1
    const Bn keys[2] = {bench.random.nonzero_below(curve.order()), bench.random.nonzero_below(curve.order())};
    const std::pair<int, int> plan[] = {{0, length}, {1, 160}, {1, 521}};
    for (const auto& [ring, bits] : plan) {
      Bn digest = bench.random.bits(bits);
      int job = engine.submit(ring, bench.sign(ring, id, digest, bits, keys[ring]));
      signers.push_back({job, id, curve.mul_generator(keys[ring]), digest, bits});
    }
    engine.submit(0, bench.key_load(0, id, slot, keys[0], IPK_DESC_FLAG_USAGE_SIGN));
    engine.submit(0, bench.sign(0, id, bench.random.bits(512), 512, Bn(0), slot));
    ++slot;

    // OpenSSL's signature must pass the engine's verification
    auto c = bench.signed_case(id, 512);
    engine.submit(1, bench.verify(1, id, c.digest, c.bits, c.signature.r, c.signature.s, c.q));
  }
  for (int ring = 0; ring < 2; ++ring) engine.doorbell(ring);
  engine.wait_all(8000000, 512);

  // The first signature of each curve goes back to the engine's own verification
  int returned = 0;
  for (const MemorySigner& signer : signers) {
    const JobEntry& job = engine.jobs[signer.job];
    if (job.record.status != IPK_STATUS_OK) continue;
    ++returned;
    if (signer.bits != bench.digest_bits(signer.curve)) continue;
    int wn = bench.words_n(signer.curve);
    std::vector<uint64_t> result = bench.h.memory.get(job.descriptor.result_addr, 2 * wn);
    Bn r = Bn::from_words(Words(result.begin(), result.begin() + wn));
    Bn s = Bn::from_words(Words(result.begin() + wn, result.end()));
    int check = engine.submit(0, bench.verify(0, signer.curve, signer.digest, signer.bits, r, s, signer.q));
    bench.h.checker.check(engine.jobs[check].prediction.status == Status::kOk, "model accepts the engine's signature");
  }
  bench.h.checker.check(returned == static_cast<int>(signers.size()), "every memory-key signature returned OK");
  return run_all(bench, 4000000);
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

    // x(d Q) is the same for d and n - d
    Bn key = bench.random.nonzero_below(curve.order());
    Affine peer = curve.mul_generator(bench.random.nonzero_below(curve.order()));
    int plus = bench.engine.submit(0, bench.ecdh(0, id, peer, key));
    int minus = bench.engine.submit(1, bench.ecdh(1, id, peer, bn_sub(curve.order(), key)));
    bench.h.checker.check(bench.engine.jobs[plus].prediction.result == bench.engine.jobs[minus].prediction.result,
                          "model gives one shared x for d and n - d");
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
    bench.h.checker.check(meta == bench.engine.slots[s].meta(), "slot " + std::to_string(s) + " metadata against the model");
    bench.h.checker.check((meta & IPK_KEY_META_VALID) && ((meta & IPK_KEY_META_OWNER_MASK) >> IPK_KEY_META_OWNER_SHIFT) == uint32_t(s % 2),
                          "slot " + std::to_string(s) + " valid and owned by its ring's context");
    bench.h.checker.check(bench.engine.slots[s].q_known, "slot " + std::to_string(s) + " public key seen and checked");
  }
  return bench.finish();
}

}  // namespace ipk
