// Point multiplication, ECDH, key generation, key load and EdDSA verification on edwards25519,
// against OpenSSL's X25519, Ed25519 and Ed448 and the model
#include "edwards_cases.h"

namespace ipk {

namespace {

void run_all(TopBench& bench, uint64_t limit, int rings = 2) {
  for (int ring = 0; ring < rings; ++ring) bench.engine.doorbell(ring);
  bench.engine.wait_all(limit, 512);
}

Affine result_point(TopBench& bench, const JobEntry& job, int wp) {
  std::vector<uint64_t> words = bench.h.memory.get(job.descriptor.result_addr, 2 * wp);
  Affine point;
  point.x = Bn::from_words(Words(words.begin(), words.begin() + wp));
  point.y = Bn::from_words(Words(words.begin() + wp, words.end()));
  return point;
}

}  // namespace

int test_edwards_kp(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  bench.h.reset();
  bench.standard_setup(2, 2);
  Checker& checker = bench.h.checker;
  const Curve& curve = bench.curve(kCurveEd25519);
  const Bn& n = curve.order();

  Affine p = curve.mul_generator(bench.random.nonzero_below(n));
  Affine t8;
  Affine t2;
  checker.check(builders::edwards_torsion(curve, 8, bench.random, t8) && builders::edwards_torsion(curve, 2, bench.random, t2),
                "points of order 8 and 2 on edwards25519");
  Bn short_scalar = bench.random.bits(20);
  BN_set_bit(short_scalar.get(), 19);
  Affine off = p;
  off.x = bn_mod(bn_add(p.x, Bn(1)), curve.field());
  Affine high = p;
  high.y = bn_add(p.y, curve.field());

  struct Case {
    Affine point;
    Bn k;
    Status expected;
  };
  std::vector<Case> cases = {
      {p, Bn(1), Status::kOk},
      {p, bn_sub(n, Bn(1)), Status::kOk},
      {curve.generator(), short_scalar, Status::kOk},
      {p, bench.random.nonzero_below(n), Status::kOk},
      {curve.add(p, t8), bench.random.nonzero_below(n), Status::kOk},
      {p, n, Status::kScalarInvalid},
      {p, Bn(0), Status::kScalarInvalid},
      {t8, Bn(8), Status::kPointInvalid},
      {t2, Bn(3), Status::kOk},
      {curve.identity(), Bn(5), Status::kPointInvalid},
      {off, Bn(5), Status::kPointInvalid},
      {high, Bn(5), Status::kPointInvalid},
  };
  int ring = 0;
  for (const Case& c : cases) {
    int job = bench.engine.submit(ring, bench.point_mul(ring, kCurveEd25519, c.point, c.k));
    const Prediction& prediction = bench.engine.jobs[job].prediction;
    checker.check(prediction.status == c.expected, std::string("model: POINT_MUL case ") + std::to_string(job) + " gives " +
                                                       status_name(prediction.status));
    ring ^= 1;
  }

  // The product by n - 1 is -P, and 3 T2 is T2 itself
  run_all(bench, 3000000);
  const JobEntry& minus = bench.engine.jobs[1];
  if (minus.record.status == IPK_STATUS_OK) {
    Affine q = result_point(bench, minus, 4);
    checker.check(q.y == p.y && q.x == bn_sub(curve.field(), p.x), "(n - 1) P is -P");
  }
  return bench.finish();
}

int test_edwards_ecdh(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  bench.h.reset();
  bench.standard_setup(2, 2);
  Checker& checker = bench.h.checker;
  Engine<Top>& engine = bench.engine;
  const Curve& curve = bench.curve(kCurveEd25519);
  const Bn& n = curve.order();

  // X25519 keys from OpenSSL: the engine's y gives OpenSSL's secret through u = (1 + y) / (1 - y)
  struct Exchange {
    int job;
    Bytes secret;
  };
  std::vector<Exchange> exchanges;
  auto exchange = [&](int ring, const Bytes& mine, const Affine& peer, const Bytes& peer_u, int slot) {
    Bytes secret;
    checker.check(openssl_x25519_derive(mine, peer_u, secret), "OpenSSL derives the X25519 secret");
    Bn d = bn_rshift(x25519_scalar(mine), 3);
    int job = engine.submit(ring, bench.ecdh(ring, kCurveEd25519, peer, d, slot));
    exchanges.push_back({job, secret});
  };
  for (int i = 0; i < 2; ++i) {
    Bytes mine = random_bytes(bench.random, 32);
    Bytes peer_u = openssl_x25519_public(random_bytes(bench.random, 32));
    exchange(i, mine, x25519_peer(peer_u, i), peer_u, -1);
  }

  // Edge keys on a peer with a torsion part, against the model
  Affine t4;
  checker.check(builders::edwards_torsion(curve, 4, bench.random, t4), "a point of order 4");
  Affine mixed_peer = curve.add(curve.mul_generator(bench.random.nonzero_below(n)), t4);
  engine.submit(0, bench.ecdh(0, kCurveEd25519, mixed_peer, Bn(1)));
  engine.submit(1, bench.ecdh(1, kCurveEd25519, mixed_peer, bn_sub(n, Bn(1))));
  int key_n = engine.submit(0, bench.ecdh(0, kCurveEd25519, mixed_peer, n));
  checker.check(engine.jobs[key_n].prediction.status == Status::kScalarInvalid, "model: ECDH with d = n is SCALAR_INVALID");

  // A slot loaded with s / 8 of an X25519 key
  Bytes slot_key = random_bytes(bench.random, 32);
  int load = engine.submit(0, bench.key_load(0, kCurveEd25519, 6, bn_rshift(x25519_scalar(slot_key), 3), IPK_DESC_FLAG_USAGE_ECDH));
  Bytes slot_peer = openssl_x25519_public(random_bytes(bench.random, 32));
  exchange(0, slot_key, x25519_peer(slot_peer, false), slot_peer, 6);

  // Small-order peers end POINT_INVALID; mixed peers Q1 + T match X25519
  for (int order : {1, 2, 4, 8}) {
    Affine torsion;
    if (!checker.check(builders::edwards_torsion(curve, order, bench.random, torsion),
                       "a point of order " + std::to_string(order))) {
      continue;
    }
    int job = engine.submit(order & 1, bench.ecdh(order & 1, kCurveEd25519, torsion, bench.random.nonzero_below(n)));
    checker.check(engine.jobs[job].prediction.status == Status::kPointInvalid,
                  "model: peer of order " + std::to_string(order) + " is POINT_INVALID");
    if (order == 8) {
      int in_slot = engine.submit(0, bench.ecdh(0, kCurveEd25519, torsion, Bn(0), 6));
      checker.check(engine.jobs[in_slot].prediction.status == Status::kPointInvalid,
                    "model: peer of order 8 against the slot key is POINT_INVALID");
      int zero_key = engine.submit(1, bench.ecdh(1, kCurveEd25519, torsion, Bn(0)));
      checker.check(engine.jobs[zero_key].prediction.status == Status::kPointInvalid,
                    "model: h Q at the identity comes before the key range");
    }
    if (order > 1) {
      Bytes mine = random_bytes(bench.random, 32);
      Affine mixed = curve.add(curve.mul_generator(bench.random.nonzero_below(n)), torsion);
      exchange(order & 1, mine, mixed, little_endian(montgomery_u(mixed.y), 32), -1);
    }
  }
  run_all(bench, 3000000);

  checker.check(engine.jobs[load].record.status == IPK_STATUS_OK &&
                    little_endian(montgomery_u(result_point(bench, engine.jobs[load], 4).y), 32) == openssl_x25519_public(slot_key),
                "KEY_LOAD of s / 8 returns OpenSSL's X25519 public key");
  for (const Exchange& e : exchanges) {
    const JobEntry& job = engine.jobs[e.job];
    if (!checker.check(job.record.status == IPK_STATUS_OK, "ECDH job " + std::to_string(e.job) + " ends OK")) continue;
    Bn y = Bn::from_words(bench.h.memory.get(job.descriptor.result_addr, 4));
    checker.check(little_endian(montgomery_u(y), 32) == e.secret, "ECDH job " + std::to_string(e.job) + " gives OpenSSL's X25519 secret");
  }
  return bench.finish();
}

int test_edwards_keys(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  bench.h.reset();
  bench.standard_setup(2, 2);
  Checker& checker = bench.h.checker;
  Engine<Top>& engine = bench.engine;
  const Curve& curve = bench.curve(kCurveEd25519);
  const Bn& n = curve.order();
  const uint8_t both = IPK_DESC_FLAG_USAGE_SIGN | IPK_DESC_FLAG_USAGE_ECDH;

  // KEY_LOAD of s / 8 for Ed25519 private keys gives the encoded public key
  struct Loaded {
    int job;
    Bytes public_key;
  };
  std::vector<Loaded> loads;
  for (int i = 0; i < 2; ++i) {
    Bytes seed = random_bytes(bench.random, 32);
    Bn d = bn_rshift(eddsa_secret_scalar(Eddsa::kEd25519, seed), 3);
    loads.push_back({engine.submit(i, bench.key_load(i, kCurveEd25519, i, d, both)), openssl_eddsa_public(Eddsa::kEd25519, seed)});
  }

  // Edge keys, and keys out of range that leave their slot as it was
  engine.submit(0, bench.key_load(0, kCurveEd25519, 2, Bn(1), IPK_DESC_FLAG_USAGE_ECDH));
  engine.submit(1, bench.key_load(1, kCurveEd25519, 3, bn_sub(n, Bn(1)), IPK_DESC_FLAG_USAGE_ECDH));
  Bn leading = bench.random.bits(24);
  BN_set_bit(leading.get(), 23);
  engine.submit(0, bench.key_load(0, kCurveEd25519, 4, leading, IPK_DESC_FLAG_USAGE_ECDH));
  int at_n = engine.submit(1, bench.key_load(1, kCurveEd25519, 5, n, IPK_DESC_FLAG_USAGE_ECDH));
  int zero = engine.submit(0, bench.key_load(0, kCurveEd25519, 7, Bn(0), IPK_DESC_FLAG_USAGE_ECDH));
  checker.check(engine.jobs[at_n].prediction.status == Status::kScalarInvalid &&
                    engine.jobs[zero].prediction.status == Status::kScalarInvalid,
                "model: KEY_LOAD of n and of 0 is SCALAR_INVALID");

  // A generated key serves ECDH with a peer t G, checked as y(t Q) once Q is seen
  engine.submit(1, bench.key_gen(1, kCurveEd25519, 9, IPK_DESC_FLAG_USAGE_ECDH));
  Bn t = bench.random.nonzero_below(n);
  Affine peer = curve.mul_generator(t);
  engine.peer_logs[peer.x.hex()] = t;
  int generated_ecdh = engine.submit(1, bench.ecdh(1, kCurveEd25519, peer, Bn(0), 9));

  // The edwards25519 key in slot 2 does not serve a P-256 job
  const Curve& p256 = bench.curve(kCurveP256);
  int foreign = engine.submit(0, bench.ecdh(0, kCurveP256, p256.mul_generator(Bn(7)), Bn(0), 2));
  checker.check(engine.jobs[foreign].prediction.status == Status::kKeyPolicy, "model: KEY_POLICY for a P-256 job on an edwards25519 slot");
  run_all(bench, 3000000);

  for (const Loaded& load : loads) {
    const JobEntry& job = engine.jobs[load.job];
    if (!checker.check(job.record.status == IPK_STATUS_OK, "KEY_LOAD " + std::to_string(load.job) + " ends OK")) continue;
    checker.check(encode_point(Eddsa::kEd25519, result_point(bench, job, 4)) == load.public_key,
                  "KEY_LOAD of s / 8 returns OpenSSL's Ed25519 public key");
  }
  checker.check(engine.jobs[generated_ecdh].prediction.check == ResultCheck::kExact, "ECDH on the generated key was predicted");
  for (int slot : {0, 1, 2, 3, 4, 5, 7, 9}) {
    uint32_t meta = bench.h.read(IPK_KEY_META(slot));
    checker.check(meta == engine.slots[slot].meta(), "slot " + std::to_string(slot) + " metadata against the model");
  }
  checker.check(((bench.h.read(IPK_KEY_META(9)) & IPK_KEY_META_CURVE_MASK) >> IPK_KEY_META_CURVE_SHIFT) == kCurveEd25519,
                "the generated key is bound to curve 0x05");
  return bench.finish();
}

// Ed25519 signatures on edwards25519, cofactorless as OpenSSL checks them, and Ed448 signatures on a
// loaded edwards448 table with COFACTORED. +jobs= sets the Ed448 keys (one in make test).
int test_edwards_eddsa(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  bench.h.reset();
  bench.standard_setup(2, 2);
  Checker& checker = bench.h.checker;
  Engine<Top>& engine = bench.engine;
  int ed448_keys = options.jobs ? options.jobs : 1;
  int ring = 0;

  std::vector<std::pair<std::string, int>> timed;
  auto submit = [&](Eddsa kind, const EddsaCase& c, uint8_t id, uint64_t table, bool cofactored) {
    const Curve& curve = eddsa_curve(kind);
    int job = engine.submit(ring, bench.eddsa_verify(ring, curve, id, table, c.k, c.s, c.r, c.a, cofactored));
    if (c.what == "honest") timed.push_back({std::string(kind == Eddsa::kEd25519 ? "Ed25519" : "Ed448") + (cofactored ? " cofactored" : ""), job});
    ring ^= 1;
    Status expected = c.openssl_accepts ? Status::kOk : Status::kSigInvalid;
    std::string name = kind == Eddsa::kEd25519 ? "Ed25519 " : "Ed448 ";
    if (cofactored == (kind == Eddsa::kEd448)) {
      checker.check(engine.jobs[job].prediction.status == expected,
                    "model and OpenSSL agree: " + name + c.what + (c.openssl_accepts ? " accepted" : " rejected"));
    }
  };

  for (int order : {2, 8}) {
    for (const EddsaCase& c : eddsa_cases(Eddsa::kEd25519, bench.random, order, order == 8)) {
      submit(Eddsa::kEd25519, c, kCurveEd25519, 0, false);
      // The cofactored equation accepts every torsion case that a cofactorless check may refuse
      if (c.what.find("torsion") != std::string::npos) submit(Eddsa::kEd25519, c, kCurveEd25519, 0, true);
    }
  }

  // S at n, k at n and R off the curve through the model alone
  const Curve& ed = bench.curve(kCurveEd25519);
  std::vector<EddsaCase> honest = eddsa_cases(Eddsa::kEd25519, bench.random, 2, false);
  EddsaCase at_n = honest[0];
  at_n.s = ed.order();
  int s_at_n = engine.submit(0, bench.eddsa_verify(0, ed, kCurveEd25519, 0, at_n.k, at_n.s, at_n.r, at_n.a, false));
  EddsaCase k_at_n = honest[0];
  k_at_n.k = ed.order();
  int k_n = engine.submit(1, bench.eddsa_verify(1, ed, kCurveEd25519, 0, k_at_n.k, k_at_n.s, k_at_n.r, k_at_n.a, false));
  EddsaCase a_off = honest[0];
  a_off.a.y = bn_mod(bn_add(a_off.a.y, Bn(1)), ed.field());
  int a_bad = engine.submit(0, bench.eddsa_verify(0, ed, kCurveEd25519, 0, a_off.k, ed.order(), a_off.r, a_off.a, false));
  checker.check(engine.jobs[s_at_n].prediction.status == Status::kSigInvalid &&
                    engine.jobs[k_n].prediction.status == Status::kSigInvalid &&
                    engine.jobs[a_bad].prediction.status == Status::kPointInvalid,
                "model: S = n and k = n are SIG_INVALID, A off the curve is POINT_INVALID first");

  // Ed448 on a loaded edwards448 table
  uint64_t table = bench.place_table(0, edwards448());
  uint64_t table_other = bench.place_table(1, edwards448());
  for (int key = 0; key < ed448_keys; ++key) {
    for (const EddsaCase& c : eddsa_cases(Eddsa::kEd448, bench.random, key & 1 ? 4 : 2, key > 0)) {
      submit(Eddsa::kEd448, c, kCurveLoaded, ring ? table_other : table, true);
    }
  }
  run_all(bench, 8000000);

  // Descriptor to completion record, with the other cores busy beside it
  for (const auto& [what, job] : timed) {
    uint64_t first_read = 0;
    uint64_t record_response = 0;
    if (engine.jobs[job].done && engine.job_span(engine.jobs[job], first_read, record_response)) {
      std::printf("     %s verification: %llu cycles from descriptor to completion\n", what.c_str(),
                  static_cast<unsigned long long>(record_response - first_read));
    }
  }
  return bench.finish();
}

// Descriptor and curve table errors of the Edwards form
int test_edwards_rules(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  bench.h.reset();
  bench.standard_setup(2, 2);
  Checker& checker = bench.h.checker;
  Engine<Top>& engine = bench.engine;
  const Curve& ed = bench.curve(kCurveEd25519);
  const Curve& p256 = bench.curve(kCurveP256);

  Random builder(options.seed ^ 0x5e);
  std::shared_ptr<Curve> small = builders::edwards_supersingular(128, builder);
  if (!checker.check(small != nullptr, "a supersingular Edwards curve at 128 bits")) return bench.finish();
  std::vector<uint64_t> good = encode_curve_table(*small, 2, 2);
  const Bn& p = small->field();

  std::vector<std::pair<std::string, Descriptor>> expected_bad;
  std::vector<std::pair<std::string, Descriptor>> expected_curve;
  Affine point = small->mul_generator(bench.random.nonzero_below(small->order()));
  Bn scalar = bench.random.nonzero_below(small->order());

  // Tables that break each acceptance rule of the Edwards form
  struct Rule {
    const char* what;
    Bn a;
    Bn d;
  };
  for (const Rule& rule : {Rule{"a = 0", Bn(0), bn_sub(p, Bn(2))}, Rule{"d = 0", Bn(2), Bn(0)},
                           Rule{"a = d", bn_sub(p, Bn(2)), bn_sub(p, Bn(2))},
                           Rule{"a a nonsquare", bn_sub(p, Bn(1)), bn_sub(p, Bn(2))}, Rule{"d a square", Bn(2), Bn(4)},
                           Rule{"d = p", Bn(2), p}}) {
    std::vector<uint64_t> table = good;
    Words a = rule.a.words(2);
    Words d = rule.d.words(3);
    std::copy(a.begin(), a.end(), table.begin() + 3);
    std::copy(d.begin(), d.begin() + 2, table.begin() + 5);
    uint64_t at = engine.allocate(0, table.size());
    bench.h.memory.put(at, table);
    expected_curve.push_back({std::string("POINT_MUL on a table with ") + rule.what, bench.point_mul_loaded(0, *small, at, point, scalar)});
  }
  std::vector<uint64_t> field3 = good;
  field3[0] = (field3[0] & ~uint64_t(0xf)) | 3;
  uint64_t at3 = engine.allocate(0, field3.size());
  bench.h.memory.put(at3, field3);
  expected_curve.push_back({"FIELD 3", bench.point_mul_loaded(0, *small, at3, point, scalar)});
  std::vector<uint64_t> with_m = good;
  with_m[0] |= uint64_t(131) << 16;
  uint64_t at_m = engine.allocate(0, with_m.size());
  bench.h.memory.put(at_m, with_m);
  expected_curve.push_back({"Edwards header with M", bench.point_mul_loaded(0, *small, at_m, point, scalar)});

  // Operations against the form of the curve
  uint64_t edwards_table = bench.place_table(0, *small);
  uint64_t prime_table = bench.place_table(0, Curve::named("secp128r2"));
  uint64_t binary_table = bench.place_table(0, Curve::named("sect163r2"));
  Affine g = ed.generator();
  expected_bad.push_back({"ECDSA_VERIFY on edwards25519", bench.verify(0, kCurveEd25519, Bn(5), 256, Bn(1), Bn(1), g)});
  expected_bad.push_back({"ECDSA_SIGN on edwards25519", bench.sign(0, kCurveEd25519, Bn(5), 256, Bn(7))});
  expected_bad.push_back({"EDDSA_VERIFY on P-256", bench.eddsa_verify(0, p256, kCurveP256, 0, Bn(1), Bn(1), p256.generator(), p256.generator(), false)});
  expected_bad.push_back({"EDDSA_VERIFY on B-233", bench.eddsa_verify(0, bench.curve(kCurveB233), kCurveB233, 0, Bn(1), Bn(1),
                                                                   bench.curve(kCurveB233).generator(), bench.curve(kCurveB233).generator(), false)});
  Descriptor sign_loaded = bench.sign_loaded(0, *small, edwards_table, Bn(5), 128, Bn(7));
  expected_bad.push_back({"ECDSA_SIGN on a loaded Edwards table", sign_loaded});
  Descriptor verify_loaded = bench.verify_loaded(0, *small, edwards_table, Bn(5), 128, Bn(1), Bn(1), point);
  expected_bad.push_back({"ECDSA_VERIFY on a loaded Edwards table", verify_loaded});
  expected_bad.push_back({"EDDSA_VERIFY on a loaded prime table",
                          bench.eddsa_verify(0, *small, kCurveLoaded, prime_table, Bn(1), Bn(1), point, point, false)});
  expected_bad.push_back({"EDDSA_VERIFY on a loaded binary table",
                          bench.eddsa_verify(0, *small, kCurveLoaded, binary_table, Bn(1), Bn(1), point, point, true)});

  // Fields of EDDSA_VERIFY and COFACTORED
  Descriptor base = bench.eddsa_verify(0, ed, kCurveEd25519, 0, Bn(1), Bn(1), g, g, false);
  auto bent = [&](const std::string& what, auto change) {
    Descriptor d = base;
    change(d);
    expected_bad.push_back({what, d});
  };
  bent("EDDSA_VERIFY with DIGEST_BITS", [](Descriptor& d) { d.digest_bits = 256; });
  bent("EDDSA_VERIFY with RESULT_ADDR", [&](Descriptor& d) { d.result_addr = d.operand_addr; });
  bent("EDDSA_VERIFY with KEY_IN_SLOT", [](Descriptor& d) { d.flags = IPK_DESC_FLAG_KEY_IN_SLOT; });
  bent("EDDSA_VERIFY with USAGE_ECDH", [](Descriptor& d) { d.flags = IPK_DESC_FLAG_USAGE_ECDH; });
  bent("EDDSA_VERIFY with SLOT", [](Descriptor& d) { d.slot = 3; });
  bent("EDDSA_VERIFY with flag bit 4", [](Descriptor& d) { d.flags = 0x10; });
  bent("EDDSA_VERIFY with CURVE_ADDR on the ROM curve", [&](Descriptor& d) { d.curve_addr = edwards_table; });
  Descriptor mul = bench.point_mul(0, kCurveEd25519, g, Bn(3));
  mul.flags = IPK_DESC_FLAG_COFACTORED;
  expected_bad.push_back({"COFACTORED on POINT_MUL", mul});
  Descriptor gen = bench.key_gen(0, kCurveEd25519, 1, IPK_DESC_FLAG_USAGE_ECDH | IPK_DESC_FLAG_COFACTORED);
  expected_bad.push_back({"COFACTORED on KEY_GEN", gen});
  Descriptor curve6 = bench.point_mul(0, kCurveEd25519, g, Bn(3));
  curve6.curve = kCurveEd25519 + 1;
  expected_bad.push_back({"curve 6", curve6});
  Descriptor opcode8 = base;
  opcode8.opcode = IPK_OP_EDDSA_VERIFY + 1;
  expected_bad.push_back({"opcode 8", opcode8});

  // Every block above lies in the window of context 0, which ring 0 belongs to
  for (const auto& [what, d] : expected_bad) {
    int job = engine.submit(0, d);
    checker.check(engine.jobs[job].prediction.status == Status::kBadDescriptor, "model: BAD_DESCRIPTOR for " + what);
  }
  for (const auto& [what, d] : expected_curve) {
    int job = engine.submit(0, d);
    checker.check(engine.jobs[job].prediction.status == Status::kCurveInvalid, "model: CURVE_INVALID for " + what);
  }

  // KEY_GEN on a loaded Edwards table is a key policy error, and the good table works
  Descriptor loaded_gen = bench.key_gen(0, kCurveEd25519, 1, IPK_DESC_FLAG_USAGE_ECDH);
  loaded_gen.curve = kCurveLoaded;
  loaded_gen.curve_addr = edwards_table;
  int policy = engine.submit(0, loaded_gen);
  checker.check(engine.jobs[policy].prediction.status == Status::kKeyPolicy, "model: KEY_POLICY for KEY_GEN on a loaded Edwards table");
  int fine = engine.submit(1, bench.point_mul_loaded(1, *small, bench.place_table(1, *small), point, scalar));
  checker.check(engine.jobs[fine].prediction.status == Status::kOk, "model: the unbent table gives OK");
  run_all(bench, 2000000);
  return bench.finish();
}

}  // namespace ipk
