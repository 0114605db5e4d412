// Every operation on loaded curves from OpenSSL's list, a binary field on the Montgomery path,
// rejected tables, and curve changes between back-to-back jobs on one core
#include <functional>
#include <memory>

#include "bench.h"

namespace ipk {

namespace {

// y^2 + xy = x^3 + 1 over GF(2)[x]/(x^233 + x^159 + 1). The field is GF(2^233) in another
// basis, so the group is sect233k1's, of order 4 n. Its middle term breaks the rule for the
// fast reduction path, so the engine takes the carry-less Montgomery path for it.
std::shared_ptr<Curve> koblitz_233_other_basis(Random& random) {
  const Curve reference = Curve::named("sect233k1");
  Bn polynomial;
  for (int bit : {233, 159, 0}) BN_set_bit(polynomial.get(), bit);
  BnCtx ctx;
  std::unique_ptr<EC_GROUP, GroupFree> group(
      EC_GROUP_new_curve_GF2m(polynomial.get(), Bn(0).get(), Bn(1).get(), ctx.get()));
  if (!group) return nullptr;
  PointPtr point(EC_POINT_new(group.get()));
  PointPtr generator(EC_POINT_new(group.get()));
  for (int attempt = 0; attempt < 64; ++attempt) {
    Bn x = random.bits(233);
    if (!EC_POINT_set_compressed_coordinates(group.get(), point.get(), x.get(), 0, ctx.get())) continue;
    EC_POINT_mul(group.get(), generator.get(), nullptr, point.get(), reference.cofactor().get(), ctx.get());
    if (EC_POINT_is_at_infinity(group.get(), generator.get())) continue;
    PointPtr check(EC_POINT_new(group.get()));
    EC_POINT_mul(group.get(), check.get(), nullptr, generator.get(), reference.order().get(), ctx.get());
    if (!EC_POINT_is_at_infinity(group.get(), check.get())) return nullptr;
    Affine g;
    EC_POINT_get_affine_coordinates(group.get(), generator.get(), g.x.get(), g.y.get(), ctx.get());
    return Curve::from_parameters(true, polynomial, Bn(0), Bn(1), g, reference.order(), reference.cofactor());
  }
  return nullptr;
}

// One of each operation on a loaded curve, alternating the two contexts
void every_operation(TopBench& bench, const Curve& curve, const uint64_t table[2], int& ring) {
  Random& random = bench.random;
  const Bn& n = curve.order();
  int bits = ((curve.order_bits() + 7) / 8) * 8;
  auto next = [&] {
    int r = ring;
    ring ^= 1;
    return r;
  };

  Bn d = random.nonzero_below(n);
  Affine q = curve.mul_generator(d);
  Bn digest = random.bits(bits);
  Signature signature = openssl_sign(curve, d, random.nonzero_below(n), digest, bits);
  // The model's verdicts must be OpenSSL's, so the engine is held to accept OpenSSL's signature
  Checker& checker = bench.h.checker;
  auto agrees = [&](int job, const Bn& s) {
    bool valid = openssl_verify(curve, digest, bits, signature.r, s, q) == 1;
    checker.check(bench.engine.jobs[job].prediction.status == (valid ? Status::kOk : Status::kSigInvalid),
                  curve.name() + ": model verdict on a verification equals OpenSSL's");
  };
  int r = next();
  agrees(bench.engine.submit(r, bench.verify_loaded(r, curve, table[r], digest, bits, signature.r, signature.s, q)),
         signature.s);
  r = next();
  Bn tampered = bn_mod(bn_add(signature.s, Bn(1)), n);
  agrees(bench.engine.submit(r, bench.verify_loaded(r, curve, table[r], digest, bits, signature.r, tampered, q)),
         tampered);

  r = next();
  bench.engine.submit(r, bench.point_mul_loaded(r, curve, table[r], q, random.nonzero_below(n)));
  r = next();
  bench.engine.submit(r, bench.point_mul_loaded(r, curve, table[r], curve.generator(), bn_sub(n, Bn(1))));
  r = next();
  bench.engine.submit(r, bench.ecdh_loaded(r, curve, table[r], q, random.nonzero_below(n)));
  r = next();
  int sign = bench.engine.submit(r, bench.sign_loaded(r, curve, table[r], random.bits(bits), bits, d));
  const Prediction& prediction = bench.engine.jobs[sign].prediction;
  checker.check(prediction.status == Status::kOk && prediction.check == ResultCheck::kSignature,
                curve.name() + ": the signature is checked by OpenSSL against d G");
}

}  // namespace

int test_loaded_curves(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  auto& h = bench.h;
  Checker& checker = h.checker;
  h.reset();
  bench.standard_setup(2, 2);
  int ring = 0;

  // Both ends of the size range, cofactors 1, 2 and 4, trinomials and pentanomials
  for (const char* name : {"secp128r1", "sect131r1", "sect163k1", "sect233k1", "secp384r1", "secp521r1", "sect571r1"}) {
    const Curve curve = Curve::named(name);
    uint64_t table[2] = {bench.place_table(0, curve), bench.place_table(1, curve)};
    std::printf("     %s: wp %d, wn %d, h %s\n", name, curve.field_words(), curve.order_words(),
                curve.cofactor().hex().c_str());
    every_operation(bench, curve, table, ring);
  }

  std::shared_ptr<Curve> other = koblitz_233_other_basis(bench.random);
  if (checker.check(other != nullptr, "OpenSSL builds the curve over x^233 + x^159 + 1 with sect233k1's order")) {
    checker.check(other->polynomial().size() == 3 && other->polynomial()[1] == 159, "middle term at 159");
    uint64_t table[2] = {bench.place_table(0, *other), bench.place_table(1, *other)};
    every_operation(bench, *other, table, ring);
  }

  // Rejected tables: each breaks one acceptance rule, and the job writes nothing
  const Curve prime = Curve::named("secp384r1");
  const Curve binary = Curve::named("sect163k1");
  struct Broken {
    const char* rule;
    const Curve* curve;
    size_t word;
    uint64_t value;
    bool replace;
  };
  const int wp_prime = prime.field_words();
  const int wp_binary = binary.field_words();
  const Broken broken[] = {
      {"FIELD 2", &prime, 0, 0x2, false},
      {"reserved header bit", &prime, 0, 0x20, false},
      {"even p", &prime, 1, 0x1, false},
      {"b zero", &prime, 0, 0, false},
      {"a equal to p", &prime, 0, 0, false},
      {"n even", &prime, size_t(1 + 5 * wp_prime), 0x1, false},
      {"h zero", &prime, size_t(1 + 5 * wp_prime + prime.order_words()), 0, true},
      {"binary K3 at m", &binary, 0, uint64_t(163) << 52, true},
      {"binary Gx of degree m", &binary, size_t(1 + 2 * wp_binary + 2), uint64_t(1) << (163 - 128), false},
      {"binary m below 128", &binary, 0, 0, false},
  };
  std::vector<int> rejected;
  for (const Broken& entry : broken) {
    const Curve& curve = *entry.curve;
    int wp = curve.field_words();
    int wn = curve.order_words();
    std::vector<uint64_t> table = encode_curve_table(curve, wp, wn);
    std::string rule = entry.rule;
    if (rule == "b zero") {
      for (int i = 0; i < wp; ++i) table[1 + 2 * wp + i] = 0;
    } else if (rule == "a equal to p") {
      for (int i = 0; i < wp; ++i) table[1 + wp + i] = table[1 + i];
    } else if (rule == "binary K3 at m") {
      table[0] = (table[0] & ~IPK_CURVE_K3_MASK) | entry.value;
    } else if (rule == "binary m below 128") {
      table[0] = (table[0] & ~IPK_CURVE_M_MASK) | uint64_t(127) << IPK_CURVE_M_SHIFT;
    } else if (entry.replace) {
      table[entry.word] = entry.value;
    } else {
      table[entry.word] ^= entry.value;
    }
    uint64_t at = bench.engine.allocate(0, table.size());
    h.memory.put(at, table);
    Descriptor d = bench.point_mul_loaded(0, curve, at, curve.generator(), Bn(5));
    int job = bench.engine.submit(0, d);
    rejected.push_back(job);
    checker.check(bench.engine.jobs[job].prediction.status == Status::kCurveInvalid,
                  std::string("model predicts CURVE_INVALID for ") + entry.rule);
  }

  for (int r = 0; r < 2; ++r) bench.engine.doorbell(r);
  bench.engine.wait_all(12000000, 1024);
  for (size_t i = 0; i < rejected.size(); ++i) {
    checker.check(bench.engine.jobs[rejected[i]].record.status == IPK_STATUS_CURVE_INVALID,
                  std::string("CURVE_INVALID for ") + broken[i].rule);
  }
  return bench.finish();
}

// Back-to-back jobs on one core, changing between prime and binary, ROM and loaded, 2 and 9
// words. Jobs go one at a time into an idle engine, and the core that starts each is recorded,
// so the changes are counted on the job sequence of each core.
int test_curve_switch(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  auto& h = bench.h;
  Checker& checker = h.checker;
  ModelAccess access(h.context());
  CoreMonitor cores(h, access);
  h.reset();
  bench.standard_setup(1, 1);

  const Curve p128 = Curve::named("secp128r1");
  const Curve b131 = Curve::named("sect131r1");
  const Curve p521 = Curve::named("secp521r1");
  const Curve b571 = Curve::named("sect571r1");
  uint64_t t128 = bench.place_table(0, p128);
  uint64_t t131 = bench.place_table(0, b131);
  uint64_t t521 = bench.place_table(0, p521);
  uint64_t t571 = bench.place_table(0, b571);

  struct Kind {
    bool binary;
    bool loaded;
    int words;
  };
  auto loaded_verify = [&](const Curve& curve, uint64_t table) {
    int bits = ((curve.order_bits() + 7) / 8) * 8;
    Bn d = bench.random.nonzero_below(curve.order());
    Bn digest = bench.random.bits(bits);
    Signature signature = openssl_sign(curve, d, bench.random.nonzero_below(curve.order()), digest, bits);
    return bench.verify_loaded(0, curve, table, digest, bits, signature.r, signature.s, curve.mul_generator(d));
  };
  auto rom_verify = [&](uint8_t id) {
    auto c = bench.signed_case(id);
    return bench.verify(0, id, c.digest, c.bits, c.signature.r, c.signature.s, c.q);
  };
  auto rom_point_mul = [&](uint8_t id) {
    const Curve& curve = bench.curve(id);
    return bench.point_mul(0, id, curve.mul_generator(bench.random.nonzero_below(curve.order())),
                           bench.random.nonzero_below(curve.order()));
  };

  // A nine-word job with Q off the curve still sets the curve up on its core and ends early
  // with POINT_INVALID, which keeps the chain short
  auto off_curve = [&](const Curve& curve, uint64_t table) {
    Descriptor d = loaded_verify(curve, table);
    int wd = (d.digest_bits + 63) / 64;
    uint64_t qy = d.operand_addr + 8 * (wd + 2 * curve.order_words() + curve.field_words());
    h.memory.set(qy, h.memory.word(qy) ^ 1);
    return d;
  };

  // Each kind four times in a row, so whichever cores the jobs go to, every core that takes
  // one of a block also takes one of the next block if the scheduler cycles over the cores
  std::vector<std::pair<std::function<Descriptor()>, Kind>> kinds = {
      {[&] { return rom_verify(kCurveP224); }, {false, false, 4}},
      {[&] { return loaded_verify(b131, t131); }, {true, true, 3}},
      {[&] { return loaded_verify(p128, t128); }, {false, true, 2}},
      {[&] { return off_curve(b571, t571); }, {true, true, 9}},
      {[&] { return loaded_verify(p128, t128); }, {false, true, 2}},
      {[&] { return off_curve(p521, t521); }, {false, true, 9}},
      {[&] { return rom_verify(kCurveB233); }, {true, false, 4}},
      {[&] { return rom_point_mul(kCurveP224); }, {false, false, 4}},
  };
  std::vector<std::pair<Descriptor, Kind>> chain;
  for (auto& [make, kind] : kinds) {
    for (int i = 0; i < 4; ++i) chain.push_back({make(), kind});
  }

  int last_core = -1;
  Kind previous[kCores] = {};
  bool ran[kCores] = {};
  int field_changes = 0;
  int source_changes = 0;
  int size_changes = 0;
  int same_core = 0;
  for (const auto& [descriptor, kind] : chain) {
    cores.clear();
    int job = bench.engine.submit(0, descriptor);
    bench.engine.doorbell(0);
    bench.engine.wait_all(3000000, 256);
    int core = -1;
    for (int c = 0; c < kCores; ++c) {
      if (cores.seen(c)) core = c;
    }
    if (!checker.check(core >= 0, "job " + std::to_string(job) + " seen on a core")) continue;
    if (ran[core]) {
      field_changes += previous[core].binary != kind.binary;
      source_changes += previous[core].loaded != kind.loaded;
      size_changes += (previous[core].words == 2 && kind.words == 9) || (previous[core].words == 9 && kind.words == 2);
    }
    same_core += core == last_core;
    last_core = core;
    ran[core] = true;
    previous[core] = kind;
  }
  std::printf("     on one core: %d field changes, %d ROM/loaded changes, %d changes between 2 and 9 words; "
              "%d of %zu jobs on the core of the job before\n",
              field_changes, source_changes, size_changes, same_core, chain.size());
  checker.check(field_changes > 0 && source_changes > 0 && size_changes > 0,
                "prime/binary, ROM/loaded and 2/9-word changes each seen between jobs on one core");
  return bench.finish();
}

}  // namespace ipk
