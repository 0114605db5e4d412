// Key slots across contexts: refused use, refused writes, and the owner's keys left intact
#include "bench.h"

namespace ipk {

int test_key_policy(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  auto& h = bench.h;
  Checker& checker = h.checker;
  Engine<Top>& engine = bench.engine;
  h.reset();
  // Ring r runs in context r
  bench.standard_setup(3, 3);
  const Curve& p256 = bench.curve(kCurveP256);
  const Curve& p224 = bench.curve(kCurveP224);

  // Context 1 owns a signing key on P-256 in slot 3 and an ECDH key on P-224 in slot 4
  Bn sign_key = bench.random.nonzero_below(p256.order());
  Bn ecdh_key = bench.random.nonzero_below(p224.order());
  engine.submit(1, bench.key_load(1, kCurveP256, 3, sign_key, IPK_DESC_FLAG_USAGE_SIGN));
  engine.submit(1, bench.key_load(1, kCurveP224, 4, ecdh_key, IPK_DESC_FLAG_USAGE_ECDH));
  engine.doorbell(1);
  engine.wait_all(1500000);
  uint32_t meta3 = h.read(IPK_KEY_META(3));
  uint32_t meta4 = h.read(IPK_KEY_META(4));
  checker.check(meta3 == engine.slots[3].meta(), "slot 3 metadata after its key load");
  checker.check(meta4 == engine.slots[4].meta(), "slot 4 metadata after its key load");

  // Context 2 may neither use nor write nor wipe context 1's slots. The KEY_LOAD with d = 0
  // would wipe its slot if it were ever dispatched.
  int bits = bench.digest_bits(kCurveP256);
  Affine p256_peer = p256.mul_generator(bench.random.nonzero_below(p256.order()));
  Affine p224_peer = p224.mul_generator(bench.random.nonzero_below(p224.order()));
  std::vector<int> refused;
  refused.push_back(engine.submit(2, bench.sign(2, kCurveP256, bench.random.bits(bits), bits, Bn(0), 3)));
  refused.push_back(engine.submit(2, bench.ecdh(2, kCurveP224, p224_peer, Bn(0), 4)));
  refused.push_back(engine.submit(2, bench.key_load(2, kCurveP256, 3, bench.random.nonzero_below(p256.order()),
                                                    IPK_DESC_FLAG_USAGE_SIGN)));
  refused.push_back(engine.submit(2, bench.key_load(2, kCurveP224, 4, Bn(0), IPK_DESC_FLAG_USAGE_ECDH)));
  refused.push_back(engine.submit(2, bench.key_gen(2, kCurveP256, 3, IPK_DESC_FLAG_USAGE_SIGN)));

  // The owner itself with the wrong usage, the wrong curve or an empty slot
  refused.push_back(engine.submit(1, bench.ecdh(1, kCurveP256, p256_peer, Bn(0), 3)));
  refused.push_back(engine.submit(1, bench.sign(1, kCurveP224, bench.random.bits(224), 224, Bn(0), 4)));
  refused.push_back(engine.submit(1, bench.sign(1, kCurveP224, bench.random.bits(224), 224, Bn(0), 3)));
  refused.push_back(engine.submit(1, bench.sign(1, kCurveP256, bench.random.bits(bits), bits, Bn(0), 9)));

  // Key jobs on a loaded curve, even on a copy of a ROM curve
  std::vector<uint64_t> table = encode_curve_table(p256, p256.field_words(), p256.order_words());
  uint64_t table_at = engine.allocate(1, table.size());
  h.memory.put(table_at, table);
  for (uint8_t opcode : {uint8_t(IPK_OP_KEY_GEN), uint8_t(IPK_OP_KEY_LOAD), uint8_t(IPK_OP_ECDSA_SIGN)}) {
    Descriptor d = opcode == IPK_OP_KEY_GEN    ? bench.key_gen(1, kCurveP256, 7, IPK_DESC_FLAG_USAGE_SIGN)
                   : opcode == IPK_OP_KEY_LOAD ? bench.key_load(1, kCurveP256, 7, sign_key, IPK_DESC_FLAG_USAGE_SIGN)
                                               : bench.sign(1, kCurveP256, bench.random.bits(bits), bits, Bn(0), 3);
    d.curve = kCurveLoaded;
    d.curve_addr = table_at;
    refused.push_back(engine.submit(1, d));
  }
  for (int job : refused) {
    checker.check(engine.jobs[job].prediction.status == Status::kKeyPolicy,
                  "model predicts KEY_POLICY for refused job " + std::to_string(job));
  }
  engine.doorbell(1);
  engine.doorbell(2);
  engine.wait_all(1500000);

  // Slots unchanged, slot 7 never written
  checker.check(h.read(IPK_KEY_META(3)) == meta3, "slot 3 metadata unchanged after refused jobs");
  checker.check(h.read(IPK_KEY_META(4)) == meta4, "slot 4 metadata unchanged after refused jobs");
  checker.check(h.read(IPK_KEY_META(7)) == 0, "slot 7 empty after refused loaded-curve writers");

  // The owner's keys still work: the model checks the signature against d G from the key
  // load, and the shared x against x(d Q)
  int sign_job = engine.submit(1, bench.sign(1, kCurveP256, bench.random.bits(bits), bits, Bn(0), 3));
  const Prediction& signing = engine.jobs[sign_job].prediction;
  checker.check(signing.status == Status::kOk && signing.check == ResultCheck::kSignature &&
                    signing.public_key.x == p256.mul_generator(sign_key).x,
                "model checks the owner's signature against the loaded key");
  Affine peer = p224.mul_generator(bench.random.nonzero_below(p224.order()));
  int ecdh_job = engine.submit(1, bench.ecdh(1, kCurveP224, peer, Bn(0), 4));
  const Prediction& exchange = engine.jobs[ecdh_job].prediction;
  checker.check(exchange.status == Status::kOk && exchange.check == ResultCheck::kExact &&
                    exchange.result == p224.mul(ecdh_key, peer).x.words(p224.field_words()),
                "model predicts the owner's shared x from the loaded key");
  engine.doorbell(1);
  engine.wait_all(1500000);
  checker.check(engine.jobs[sign_job].record.status == IPK_STATUS_OK, "owner signs with slot 3 after the refusals");
  checker.check(engine.jobs[ecdh_job].record.status == IPK_STATUS_OK, "owner runs ECDH with slot 4 after the refusals");
  return bench.finish();
}

}  // namespace ipk
