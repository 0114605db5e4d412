// Secret scalars at the edges of [1, n - 1], and the refusals of the secret operations
#include "bench.h"

namespace ipk {

namespace {

const uint8_t kRomCurves[] = {kCurveP256, kCurveP224, kCurveB233, kCurveB283};

Bn all_ones(int words) {
  Bn value(0);
  for (int bit = 0; bit < 64 * words; ++bit) BN_set_bit(value.get(), bit);
  return value;
}

void run_all(TopBench& bench, uint64_t limit) {
  for (int ring = 0; ring < 2; ++ring) bench.engine.doorbell(ring);
  bench.engine.wait_all(limit, 512);
}

}  // namespace

// 1, n - 1, n, 0 and all ones as d of ECDH, ECDSA_SIGN and KEY_LOAD; test-top-kp has them for POINT_MUL
int test_scalar_edges(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  bench.h.reset();
  bench.standard_setup(2, 2);
  Engine<Top>& engine = bench.engine;
  int slot = 0;
  int refused = 0;
  for (uint8_t id : kRomCurves) {
    const Curve& curve = bench.curve(id);
    const Bn& n = curve.order();
    Affine p = curve.mul_generator(bench.random.nonzero_below(n));
    int bits = bench.digest_bits(id);
    int ring = 0;
    for (const Bn& k : {Bn(1), bn_sub(n, Bn(1)), n, Bn(0), all_ones(bench.words_n(id))}) {
      int jobs[] = {engine.submit(ring, bench.ecdh(ring, id, p, k)),
                    engine.submit(ring, bench.sign(ring, id, bench.random.bits(bits), bits, k)),
                    engine.submit(ring, bench.key_load(ring, id, slot++, k, IPK_DESC_FLAG_USAGE_SIGN))};
      bool in_range = !k.is_zero() && k < n;
      for (int job : jobs) {
        Status predicted = engine.jobs[job].prediction.status;
        bench.h.checker.check(predicted == (in_range ? Status::kOk : Status::kScalarInvalid),
                              std::string("model: ") + curve.name() + " scalar " + k.hex() + " gives " + status_name(predicted));
        refused += predicted == Status::kScalarInvalid;
      }
      ring ^= 1;
    }
  }
  bench.h.checker.check(refused == 4 * 3 * 3, "every 0, n and all-ones scalar predicted SCALAR_INVALID");
  run_all(bench, 8000000);

  // Refused KEY_LOADs wiped their slots, accepted ones hold a valid key
  for (int s = 0; s < slot; ++s) {
    bench.h.checker.check(bench.h.read(IPK_KEY_META(s)) == engine.slots[s].meta(),
                          "slot " + std::to_string(s) + " metadata against the model");
  }
  return bench.finish();
}

// Every refusal that the secret operations can meet before or in the core, other than entropy
int test_op_errors(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  auto& h = bench.h;
  h.reset();
  bench.standard_setup(2, 2);
  Engine<Top>& engine = bench.engine;
  const uint8_t both = IPK_DESC_FLAG_USAGE_SIGN | IPK_DESC_FLAG_USAGE_ECDH;
  std::vector<std::pair<int, Status>> expected;
  auto expect = [&](int job, Status status) { expected.emplace_back(job, status); };

  for (uint8_t id : kRomCurves) {
    const Curve& curve = bench.curve(id);
    const Bn& n = curve.order();
    Bn key = bench.random.nonzero_below(n);
    Affine p = curve.mul_generator(bench.random.nonzero_below(n));

    // Points: a coordinate of p (or of degree m) or more, off the curve, all zero, binary x = 0
    Affine wide = p;
    if (curve.binary()) {
      BN_set_bit(wide.x.get(), curve.degree());
    } else {
      wide.x = curve.field();
    }
    Affine off = p;
    BN_add_word(off.y.get(), 1);
    if (!curve.binary()) off.y = bn_mod(off.y, curve.field());
    Affine zero{Bn(0), Bn(0), false};
    std::vector<Affine> bad = {wide, off, zero};
    Affine order_two;
    if (curve.order_two_point(order_two)) bad.push_back(order_two);
    for (const Affine& point : bad) {
      expect(engine.submit(0, bench.point_mul(0, id, point, key)), Status::kPointInvalid);
      expect(engine.submit(1, bench.ecdh(1, id, point, key)), Status::kPointInvalid);
    }
    // The point check comes before the scalar check
    expect(engine.submit(0, bench.point_mul(0, id, off, Bn(0))), Status::kPointInvalid);
    expect(engine.submit(1, bench.ecdh(1, id, off, n)), Status::kPointInvalid);
  }

  // Descriptor fields of the secret operations
  const Curve& p256 = bench.curve(kCurveP256);
  Bn key = bench.random.nonzero_below(p256.order());
  Affine peer = p256.mul_generator(Bn(77));
  Descriptor d = bench.key_gen(0, kCurveP256, 12, 0);
  expect(engine.submit(0, d), Status::kBadDescriptor);
  d = bench.key_load(0, kCurveP256, 12, key, 0);
  expect(engine.submit(0, d), Status::kBadDescriptor);
  d = bench.sign(0, kCurveP256, Bn(1), 256, key);
  d.flags = IPK_DESC_FLAG_USAGE_SIGN;
  expect(engine.submit(0, d), Status::kBadDescriptor);
  d = bench.sign(0, kCurveP256, Bn(1), 256, key);
  d.digest_bits = 0;
  expect(engine.submit(0, d), Status::kBadDescriptor);
  d = bench.sign(0, kCurveP256, Bn(1), 256, key);
  d.digest_bits = 577;
  expect(engine.submit(0, d), Status::kBadDescriptor);
  d = bench.sign(0, kCurveP256, Bn(1), 256, key);
  d.slot = 3;
  expect(engine.submit(0, d), Status::kBadDescriptor);
  d = bench.ecdh(0, kCurveP256, peer, key);
  d.digest_bits = 256;
  expect(engine.submit(0, d), Status::kBadDescriptor);
  d = bench.point_mul(0, kCurveP256, peer, key);
  d.flags = Descriptor::kKeyInSlot;
  expect(engine.submit(0, d), Status::kBadDescriptor);
  d = bench.key_gen(0, kCurveP256, 12, both);
  d.operand_addr = d.result_addr;
  expect(engine.submit(0, d), Status::kBadDescriptor);
  d = bench.point_mul(0, kCurveP256, peer, key);
  d.result_addr += 4;
  expect(engine.submit(0, d), Status::kBadDescriptor);
  d = bench.point_mul(0, kCurveP256, peer, key);
  d.curve = kLastCurve + 1;
  expect(engine.submit(0, d), Status::kBadDescriptor);

  // Key rules: a loaded curve never meets a slot, and an empty slot has no key
  d = bench.key_gen(0, kCurveP256, 12, both);
  d.curve = kCurveLoaded;
  d.curve_addr = engine.allocate(0, 64);
  expect(engine.submit(0, d), Status::kKeyPolicy);
  d = bench.ecdh(0, kCurveP256, peer, Bn(0), 13);
  d.curve = kCurveLoaded;
  d.curve_addr = engine.allocate(0, 64);
  expect(engine.submit(0, d), Status::kKeyPolicy);
  expect(engine.submit(0, bench.sign(0, kCurveP256, Bn(1), 256, Bn(0), 13)), Status::kKeyPolicy);
  expect(engine.submit(0, bench.ecdh(0, kCurveP256, peer, Bn(0), 13)), Status::kKeyPolicy);

  // Ranges outside the window and bus errors on operands and results
  d = bench.point_mul(0, kCurveP256, peer, key);
  d.result_addr = window_base(0) + kWindowBytes;
  expect(engine.submit(0, d), Status::kBounds);
  d = bench.sign(0, kCurveP256, Bn(1), 256, key);
  d.operand_addr = window_base(0) + kWindowBytes - 16;
  expect(engine.submit(0, d), Status::kBounds);
  d = bench.key_gen(0, kCurveP256, 14, both);
  d.result_addr = window_base(0) - 64;
  expect(engine.submit(0, d), Status::kBounds);
  d = bench.ecdh(1, kCurveB233, bench.curve(kCurveB233).mul_generator(Bn(3)), key);
  h.memory.add_error({d.operand_addr + 8, d.operand_addr + 16, 3, true, false});
  expect(engine.submit(1, d), Status::kBusError);
  d = bench.key_load(1, kCurveP224, 15, bench.random.nonzero_below(bench.curve(kCurveP224).order()), both);
  h.memory.add_error({d.result_addr, d.result_addr + 8, 2, false, true});
  expect(engine.submit(1, d), Status::kBusError);

  for (const auto& entry : expected) {
    Status predicted = engine.jobs[entry.first].prediction.status;
    h.checker.check(predicted == entry.second, std::string("model predicts ") + status_name(entry.second) + " for job " +
                                                   std::to_string(entry.first) + " (" + status_name(predicted) + ")");
  }
  run_all(bench, 4000000);

  // The failed writers left slots 12, 14 and 15 empty
  for (int s : {12, 13, 14, 15}) {
    h.checker.check(h.read(IPK_KEY_META(s)) == engine.slots[s].meta(), "slot " + std::to_string(s) + " metadata against the model");
    h.checker.check(!engine.slots[s].valid, "slot " + std::to_string(s) + " empty in the model");
  }
  return bench.finish();
}

}  // namespace ipk
