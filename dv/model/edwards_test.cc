// Self-test of the model's twisted Edwards curves against OpenSSL's X25519, Ed25519 and Ed448
#include <map>
#include <string>

#include "../top/curve_builders.h"
#include "ipk_check.h"
#include "ipk_eddsa.h"
#include "ipk_job.h"
#include "ipk_random.h"
#include "ipk_regs.h"

using namespace ipk;

namespace {

constexpr uint64_t kSeed = 0x1f3a2028;

Bytes random_bytes(Random& random, size_t count) {
  Bytes bytes(count);
  for (auto& byte : bytes) byte = static_cast<uint8_t>(random.word());
  return bytes;
}

bool same(const Affine& a, const Affine& b) { return a.infinity == b.infinity && a.x == b.x && a.y == b.y; }

// Affine sum straight from the addition law of Bernstein and Lange
Affine affine_sum(const Curve& curve, const Affine& p, const Affine& q) {
  const Bn& m = curve.field();
  Bn xx = bn_mod_mul(p.x, q.x, m);
  Bn yy = bn_mod_mul(p.y, q.y, m);
  Bn t = bn_mod_mul(bn_mod_mul(curve.d(), xx, m), yy, m);
  Affine r;
  r.x = bn_mod_mul(bn_mod(bn_add(bn_mod_mul(p.x, q.y, m), bn_mod_mul(p.y, q.x, m)), m),
                   bn_mod_inverse(bn_mod(bn_add(Bn(1), t), m), m), m);
  r.y = bn_mod_mul(bn_mod(bn_sub(yy, bn_mod_mul(curve.a(), xx, m)), m), bn_mod_inverse(bn_mod(bn_sub(Bn(1), t), m), m),
                   m);
  return r;
}

void test_arithmetic(Checker& checker, const Curve& curve, Random& random) {
  const std::string name = curve.name();
  const Affine& g = curve.generator();
  checker.check(curve.on_curve(g), name + ": G on the curve");
  checker.check(!curve.is_identity(g) && curve.is_identity(curve.mul(curve.order(), g)), name + ": n G is the identity");
  checker.check(curve.on_curve(curve.identity()), name + ": the identity (0, 1) is on the curve");

  Affine sum = curve.identity();
  bool steps = true;
  for (int k = 1; k <= 24; ++k) {
    sum = affine_sum(curve, sum, g);
    steps &= same(sum, curve.mul_generator(Bn(k))) && curve.on_curve(sum);
  }
  checker.check(steps, name + ": k G for k = 1 to 24 against affine additions");

  Bn u = random.nonzero_below(curve.order());
  Bn v = random.nonzero_below(curve.order());
  Affine q = curve.mul_generator(v);
  checker.check(same(curve.joint(u, v, q), curve.mul_generator(bn_mod(bn_add(u, bn_mod_mul(v, v, curve.order())), curve.order()))),
                name + ": u G + v Q with Q = v G");
  checker.check(curve.is_identity(curve.add(q, curve.negate(q))), name + ": Q - Q is the identity");
  checker.check(same(curve.add(q, q), affine_sum(curve, q, q)), name + ": doubling against the affine law");
}

void test_edwards25519(Checker& checker, Random& random) {
  const Curve& curve = Curve::edwards25519();
  const Bn& p = curve.field();
  BnCtx ctx;
  checker.check(BN_check_prime(p.get(), ctx.get(), nullptr) == 1 && BN_check_prime(curve.order().get(), ctx.get(), nullptr) == 1,
                "edwards25519: p and n prime");
  checker.check(!BN_is_odd(curve.generator().x.get()), "edwards25519: G has the even x");
  checker.check(montgomery_u(curve.generator().y) == Bn(9), "edwards25519: G maps to the X25519 base point u = 9");
  test_arithmetic(checker, curve, random);

  // Ed25519 public keys, and KEY_LOAD of s / 8 giving s G
  for (int i = 0; i < 8; ++i) {
    Bytes seed = random_bytes(random, 32);
    Bn s = eddsa_secret_scalar(Eddsa::kEd25519, seed);
    Bn d = bn_rshift(s, 3);
    Outcome loaded = predict_key_load(curve, d);
    Affine a;
    if (loaded.result.size() == 2) a.x = loaded.result[0], a.y = loaded.result[1];
    checker.check(loaded.status == Status::kOk && encode_point(Eddsa::kEd25519, a) == openssl_eddsa_public(Eddsa::kEd25519, seed),
                  "edwards25519: KEY_LOAD of s / 8 gives OpenSSL's Ed25519 public key " + std::to_string(i));
  }

  // X25519: public u and the shared secret through u = (1 + y) / (1 - y)
  for (int i = 0; i < 8; ++i) {
    Bytes mine = random_bytes(random, 32);
    Bytes theirs = random_bytes(random, 32);
    Bn d = bn_rshift(x25519_scalar(mine), 3);
    Outcome loaded = predict_key_load(curve, d);
    checker.check(loaded.status == Status::kOk &&
                      little_endian(montgomery_u(loaded.result[1]), 32) == openssl_x25519_public(mine),
                  "edwards25519: KEY_LOAD of s / 8 gives OpenSSL's X25519 public key " + std::to_string(i));

    Bytes peer_u = openssl_x25519_public(theirs);
    Affine peer;
    checker.check(curve.edwards_point(edwards_y(from_little_endian(peer_u)), i & 1, peer), "X25519 peer as an Edwards point");
    Outcome shared = predict_ecdh(curve, d, peer);
    Bytes secret;
    bool derived = openssl_x25519_derive(mine, peer_u, secret);
    checker.check(derived && shared.status == Status::kOk && little_endian(montgomery_u(shared.result[0]), 32) == secret,
                  "edwards25519: ECDH y of h d Q gives OpenSSL's X25519 secret " + std::to_string(i));
  }

  // Small-order peers end POINT_INVALID, mixed peers match X25519
  for (int order : {1, 2, 4, 8}) {
    Affine torsion;
    if (!checker.check(builders::edwards_torsion(curve, order, random, torsion), "edwards25519: a point of order " + std::to_string(order))) {
      continue;
    }
    Bn d = random.nonzero_below(curve.order());
    checker.check(predict_ecdh(curve, d, torsion).status == Status::kPointInvalid,
                  "edwards25519: ECDH with a peer of order " + std::to_string(order) + " is POINT_INVALID");
    checker.check(predict_ecdh(curve, Bn(0), torsion).status == Status::kPointInvalid,
                  "edwards25519: h Q at the identity comes before the key range");
    checker.check(predict_point_mul(curve, Bn(8), torsion).status == Status::kPointInvalid,
                  "edwards25519: 8 T at the identity is POINT_INVALID");

    Bytes mine = random_bytes(random, 32);
    Affine mixed = curve.add(curve.mul_generator(random.nonzero_below(curve.order())), torsion);
    Outcome shared = predict_ecdh(curve, bn_rshift(x25519_scalar(mine), 3), mixed);
    Bytes secret;
    bool derived = openssl_x25519_derive(mine, little_endian(montgomery_u(mixed.y), 32), secret);
    checker.check(derived && shared.status == Status::kOk && little_endian(montgomery_u(shared.result[0]), 32) == secret,
                  "edwards25519: ECDH with Q1 + T of order " + std::to_string(order) + " matches X25519");
  }
  // A generated key is checked as a point of order n
  Affine key = curve.mul(random.nonzero_below(curve.order()), curve.mul_generator(Bn(8)));
  Affine t2;
  builders::edwards_torsion(curve, 2, random, t2);
  checker.check(public_key_valid(curve, key) && !public_key_valid(curve, curve.add(key, t2)) &&
                    !public_key_valid(curve, curve.identity()),
                "edwards25519: KEY_GEN results are checked as points of order n other than the identity");
  checker.check(predict_point_mul(curve, Bn(1), curve.identity()).status == Status::kPointInvalid,
                "edwards25519: 1 times the identity is POINT_INVALID");
  checker.check(predict_point_mul(curve, curve.order(), curve.generator()).status == Status::kScalarInvalid,
                "edwards25519: k = n is SCALAR_INVALID");
}

// Honest, tampered and torsion cases of one scheme, each against OpenSSL's verdict
void test_signatures(Checker& checker, Eddsa kind, Random& random) {
  const Curve& curve = eddsa_curve(kind);
  const Bn& n = curve.order();
  size_t bytes = eddsa_bytes(kind);
  bool cofactored = kind == Eddsa::kEd448;
  const std::string name = kind == Eddsa::kEd25519 ? "Ed25519" : "Ed448";
  std::map<std::string, int> agreed;
  std::map<std::string, int> accepted;

  auto judge = [&](const std::string& what, const Bytes& public_key, const Bytes& message, const Bytes& signature) {
    int verdict = openssl_eddsa_verify(kind, public_key, message, signature);
    Affine a;
    Affine r;
    Bytes r_bytes(signature.begin(), signature.begin() + bytes);
    Bytes s_bytes(signature.begin() + bytes, signature.end());
    bool decoded = decode_point(kind, public_key, a) && decode_point(kind, r_bytes, r);
    if (!checker.check(decoded && verdict >= 0, name + " " + what + ": A and R decode")) return;
    Bn k = eddsa_challenge(kind, r_bytes, public_key, message);
    Outcome outcome = predict_eddsa_verify(curve, k, from_little_endian(s_bytes), r, a, cofactored);
    Status expected = verdict == 1 ? Status::kOk : Status::kSigInvalid;
    bool agree = checker.check(outcome.status == expected, name + " " + what + ": model gives " +
                                                               status_name(outcome.status) + ", OpenSSL " +
                                                               (verdict == 1 ? "accepts" : "rejects"));
    agreed[what] += agree;
    accepted[what] += verdict == 1;
  };

  Affine t2;
  Affine t4;
  builders::edwards_torsion(curve, 2, random, t2);
  builders::edwards_torsion(curve, 4, random, t4);
  for (int i = 0; i < 6; ++i) {
    Bytes seed = random_bytes(random, bytes);
    Bytes message = random_bytes(random, 1 + random.below(80));
    Bytes public_key = openssl_eddsa_public(kind, seed);
    Bytes signature = openssl_eddsa_sign(kind, seed, message);
    judge("honest", public_key, message, signature);

    Bytes bent = message;
    bent[0] ^= 1;
    judge("message", public_key, bent, signature);

    Affine r;
    decode_point(kind, Bytes(signature.begin(), signature.begin() + bytes), r);
    Bytes moved = signature;
    Bytes r_moved = encode_point(kind, curve.add(r, curve.generator()));
    std::copy(r_moved.begin(), r_moved.end(), moved.begin());
    judge("R", public_key, message, moved);

    Bn s = from_little_endian(Bytes(signature.begin() + bytes, signature.end()));
    Bytes s_moved = little_endian(bn_mod(bn_add(s, Bn(1)), n), bytes);
    moved = signature;
    std::copy(s_moved.begin(), s_moved.end(), moved.begin() + bytes);
    judge("S", public_key, message, moved);

    Bn s_high = bn_add(s, n);
    if (s_high.bits() <= static_cast<int>(8 * bytes) - (kind == Eddsa::kEd448 ? 8 : 0)) {
      s_moved = little_endian(s_high, bytes);
      moved = signature;
      std::copy(s_moved.begin(), s_moved.end(), moved.begin() + bytes);
      judge("S + n", public_key, message, moved);
    }

    Affine a;
    decode_point(kind, public_key, a);
    judge("A", encode_point(kind, curve.add(a, curve.generator())), message, signature);

    // Signatures made here with the key's own scalar, R = r B + T' and A = s B + T
    Bn secret = eddsa_secret_scalar(kind, seed);
    Bn nonce = random.nonzero_below(n);
    Affine nonce_point = curve.mul_generator(nonce);
    const Affine& torsion = i & 1 ? t4 : t2;
    Affine a_torsion = curve.add(a, torsion);
    judge("torsion on R", public_key, message,
          eddsa_sign_with(kind, secret, a, nonce, curve.add(nonce_point, torsion), message));
    judge("torsion on A", encode_point(kind, a_torsion), message,
          eddsa_sign_with(kind, secret, a_torsion, nonce, nonce_point, message));

    // With R carrying -k T, the cofactorless equation holds too
    Bytes first = eddsa_sign_with(kind, secret, a_torsion, nonce, nonce_point, message);
    Bn k = eddsa_challenge(kind, Bytes(first.begin(), first.begin() + bytes), encode_point(kind, a_torsion), message);
    Affine r_balanced = curve.add(nonce_point, curve.negate(curve.mul(k, torsion)));
    Bytes r_bytes = encode_point(kind, r_balanced);
    Bn k2 = eddsa_challenge(kind, r_bytes, encode_point(kind, a_torsion), message);
    if (curve.is_identity(curve.mul(bn_sub(k, k2), torsion))) {
      judge("torsion on R and A", encode_point(kind, a_torsion), message,
            eddsa_sign_with(kind, secret, a_torsion, nonce, r_balanced, message));
    }
  }
  for (const auto& [what, count] : accepted) {
    checker.note(name + " " + what + ": OpenSSL accepted " + std::to_string(count) + ", model agreed on " +
                 std::to_string(agreed[what]));
  }
  checker.check(accepted["honest"] == 6, name + ": OpenSSL accepts its own signatures");
}

void test_edwards448(Checker& checker, Random& random) {
  const Curve& curve = edwards448();
  test_arithmetic(checker, curve, random);
  for (int i = 0; i < 4; ++i) {
    Bytes seed = random_bytes(random, 57);
    Bn s = eddsa_secret_scalar(Eddsa::kEd448, seed);
    checker.check(encode_point(Eddsa::kEd448, curve.mul_generator(s)) == openssl_eddsa_public(Eddsa::kEd448, seed),
                  "edwards448: s B gives OpenSSL's Ed448 public key " + std::to_string(i));
  }
}

// Jobs through memory, as the top-level tests place them
class Memory : public MemoryView {
 public:
  uint64_t word(uint64_t address) const override {
    auto it = words_.find(address);
    return it == words_.end() ? 0 : it->second;
  }
  bool read_fails(uint64_t, uint64_t) const override { return false; }
  bool write_fails(uint64_t, uint64_t) const override { return false; }
  void put(uint64_t address, const std::vector<uint64_t>& values) {
    for (size_t i = 0; i < values.size(); ++i) words_[address + 8 * i] = values[i];
  }
  void put(uint64_t address, const Bn& value, int count) { put(address, value.words(count)); }

 private:
  std::map<uint64_t, uint64_t> words_;
};

constexpr uint64_t kOperands = 0x41000;
constexpr uint64_t kResults = 0x42000;
constexpr uint64_t kTable = 0x43000;

struct JobBench {
  Memory memory;
  KeySlots slots;
  JobSetting setting;
  JobBench() {
    setting.context = 1;
    setting.window = {0x40000, 0x80000};
    setting.memory = &memory;
    setting.slots = &slots;
  }
};

Descriptor eddsa_job(JobBench& bench, const Curve& curve, uint8_t id, const Bn& k, const Bn& s, const Affine& r,
                     const Affine& a, bool cofactored) {
  int wp = curve.field_words();
  int wn = curve.order_words();
  bench.memory.put(kOperands, k, wn);
  bench.memory.put(kOperands + 8 * wn, s, wn);
  bench.memory.put(kOperands + 16 * wn, r.x, wp);
  bench.memory.put(kOperands + 8 * (2 * wn + wp), r.y, wp);
  bench.memory.put(kOperands + 8 * (2 * wn + 2 * wp), a.x, wp);
  bench.memory.put(kOperands + 8 * (2 * wn + 3 * wp), a.y, wp);
  Descriptor d;
  d.opcode = IPK_OP_EDDSA_VERIFY;
  d.curve = id;
  d.flags = cofactored ? IPK_DESC_FLAG_COFACTORED : 0;
  d.operand_addr = kOperands;
  if (id == kCurveLoaded) d.curve_addr = kTable;
  return d;
}

Descriptor point_job(JobBench& bench, const Curve& curve, uint8_t id, uint8_t opcode, const Affine& p, const Bn& k) {
  int wp = curve.field_words();
  int wn = curve.order_words();
  bench.memory.put(kOperands, p.x, wp);
  bench.memory.put(kOperands + 8 * wp, p.y, wp);
  bench.memory.put(kOperands + 16 * wp, k, wn);
  Descriptor d;
  d.opcode = opcode;
  d.curve = id;
  d.operand_addr = kOperands;
  d.result_addr = kResults;
  if (id == kCurveLoaded) d.curve_addr = kTable;
  return d;
}

void test_jobs(Checker& checker, Random& random) {
  const Curve& ed = *rom_curve(kCurveEd25519);
  checker.check(ed.edwards() && ed.field_words() == 4 && ed.order_words() == 4 && ed.cofactor() == Bn(8),
                "ROM curve 0x05 is edwards25519 with wp = wn = 4 and h = 8");
  checker.check(ladder_slots(ed) == 448, "edwards25519: 448 ladder slots");

  JobBench bench;
  const Bn& n = ed.order();

  // EdDSA verification of an OpenSSL signature through memory, both equations
  Bytes seed = random_bytes(random, 32);
  Bytes message = random_bytes(random, 40);
  Bytes public_key = openssl_eddsa_public(Eddsa::kEd25519, seed);
  Bytes signature = openssl_eddsa_sign(Eddsa::kEd25519, seed, message);
  Affine a;
  Affine r;
  decode_point(Eddsa::kEd25519, public_key, a);
  decode_point(Eddsa::kEd25519, Bytes(signature.begin(), signature.begin() + 32), r);
  Bn k = eddsa_challenge(Eddsa::kEd25519, Bytes(signature.begin(), signature.begin() + 32), public_key, message);
  Bn s = from_little_endian(Bytes(signature.begin() + 32, signature.end()));
  Descriptor good = eddsa_job(bench, ed, kCurveEd25519, k, s, r, a, false);
  Prediction verdict = predict_job(good, bench.setting);
  checker.check(verdict.status == Status::kOk && verdict.result_words == 0, "EDDSA_VERIFY through memory, cofactorless");
  Descriptor with_flag = eddsa_job(bench, ed, kCurveEd25519, k, s, r, a, true);
  checker.check(predict_job(with_flag, bench.setting).status == Status::kOk, "EDDSA_VERIFY through memory, cofactored");

  // Descriptor rules of the new operation and flag
  struct Case {
    const char* what;
    Descriptor descriptor;
  };
  std::vector<Case> bad;
  auto bent = [&](const char* what, auto change) {
    Descriptor d = good;
    change(d);
    bad.push_back({what, d});
  };
  bent("EDDSA_VERIFY with DIGEST_BITS", [](Descriptor& d) { d.digest_bits = 256; });
  bent("EDDSA_VERIFY with RESULT_ADDR", [](Descriptor& d) { d.result_addr = kResults; });
  bent("EDDSA_VERIFY with KEY_IN_SLOT", [](Descriptor& d) { d.flags = IPK_DESC_FLAG_KEY_IN_SLOT; });
  bent("EDDSA_VERIFY with USAGE_SIGN", [](Descriptor& d) { d.flags = IPK_DESC_FLAG_USAGE_SIGN; });
  bent("EDDSA_VERIFY with SLOT", [](Descriptor& d) { d.slot = 2; });
  bent("EDDSA_VERIFY with flag bit 4", [](Descriptor& d) { d.flags = 0x10; });
  bent("EDDSA_VERIFY on P-256", [](Descriptor& d) { d.curve = kCurveP256; });
  bent("EDDSA_VERIFY on B-233", [](Descriptor& d) { d.curve = kCurveB233; });
  bent("opcode 8", [](Descriptor& d) { d.opcode = 8; });
  bent("curve 6", [](Descriptor& d) { d.curve = 6; });
  bent("ECDSA_VERIFY on edwards25519", [](Descriptor& d) {
    d.opcode = IPK_OP_ECDSA_VERIFY;
    d.flags = 0;
    d.digest_bits = 256;
  });
  bent("ECDSA_SIGN on edwards25519", [](Descriptor& d) {
    d.opcode = IPK_OP_ECDSA_SIGN;
    d.flags = 0;
    d.digest_bits = 256;
    d.result_addr = kResults;
  });
  bent("COFACTORED on POINT_MUL", [](Descriptor& d) {
    d.opcode = IPK_OP_POINT_MUL;
    d.result_addr = kResults;
    d.flags = IPK_DESC_FLAG_COFACTORED;
  });
  bent("COFACTORED on ECDSA_VERIFY of P-256", [](Descriptor& d) {
    d.opcode = IPK_OP_ECDSA_VERIFY;
    d.curve = kCurveP256;
    d.digest_bits = 256;
    d.flags = IPK_DESC_FLAG_COFACTORED;
  });
  for (const Case& c : bad) {
    bench.setting.window = {0, 0};
    checker.check(predict_job(c.descriptor, bench.setting).status == Status::kBadDescriptor,
                  std::string("BAD_DESCRIPTOR before BOUNDS: ") + c.what);
    bench.setting.window = {0x40000, 0x80000};
  }

  // Operation checks of EDDSA_VERIFY in order
  Affine off = a;
  off.y = bn_mod(bn_add(a.y, Bn(1)), ed.field());
  Affine high = r;
  high.y = bn_add(r.y, ed.field());
  struct Order {
    const char* what;
    Bn k;
    Bn s;
    Affine r;
    Affine a;
    Status status;
  };
  for (const Order& o : {Order{"A off the curve before S at n", k, n, r, off, Status::kPointInvalid},
                         Order{"S = n", k, n, r, a, Status::kSigInvalid},
                         Order{"k = n", n, s, r, a, Status::kSigInvalid},
                         Order{"R off the curve", k, s, off, a, Status::kSigInvalid},
                         Order{"Ry + p", k, s, high, a, Status::kSigInvalid},
                         Order{"A at the identity", k, s, r, ed.identity(), Status::kSigInvalid},
                         Order{"S = 0 and k = 0 with R the identity", Bn(0), Bn(0), ed.identity(), a, Status::kOk}}) {
    Descriptor d = eddsa_job(bench, ed, kCurveEd25519, o.k, o.s, o.r, o.a, false);
    Status got = predict_job(d, bench.setting).status;
    checker.check(got == o.status, std::string("EDDSA_VERIFY ") + o.what + ": " + status_name(got));
  }

  // KEY_LOAD and KEY_GEN bind edwards25519; ECDH from the slot gives y of h d Q
  Bn d = random.nonzero_below(n);
  bench.memory.put(kOperands + 0x800, d, 4);
  Descriptor load;
  load.opcode = IPK_OP_KEY_LOAD;
  load.curve = kCurveEd25519;
  load.flags = IPK_DESC_FLAG_USAGE_ECDH;
  load.slot = 4;
  load.operand_addr = kOperands + 0x800;
  load.result_addr = kResults;
  Prediction loaded = predict_job(load, bench.setting);
  Affine q = ed.mul(d, ed.mul_generator(Bn(8)));
  checker.check(loaded.status == Status::kOk && loaded.result == [&] {
    std::vector<uint64_t> words = q.x.words(4);
    Words y = q.y.words(4);
    words.insert(words.end(), y.begin(), y.end());
    return words;
  }(), "KEY_LOAD on edwards25519 gives h d G");
  checker.check(bench.slots[4].valid && bench.slots[4].curve == kCurveEd25519, "the slot is bound to curve 0x05");

  Affine peer = ed.mul_generator(random.nonzero_below(n));
  Descriptor ecdh = point_job(bench, ed, kCurveEd25519, IPK_OP_ECDH, peer, Bn(0));
  ecdh.flags = IPK_DESC_FLAG_KEY_IN_SLOT;
  ecdh.slot = 4;
  Prediction shared = predict_job(ecdh, bench.setting);
  checker.check(shared.status == Status::kOk && shared.result == ed.mul(bn_mod_mul(d, Bn(8), n), peer).y.words(4),
                "ECDH from an edwards25519 slot gives y of h d Q");
  ecdh.curve = kCurveP256;
  checker.check(predict_job(ecdh, bench.setting).status != Status::kOk, "an edwards25519 key does not serve P-256");

  Descriptor mul = point_job(bench, ed, kCurveEd25519, IPK_OP_POINT_MUL, peer, Bn(5));
  Prediction product = predict_job(mul, bench.setting);
  Affine five = ed.mul(Bn(5), peer);
  checker.check(product.status == Status::kOk && product.result_words == 8 &&
                    Bn::from_words(Words(product.result.begin(), product.result.begin() + 4)) == five.x &&
                    Bn::from_words(Words(product.result.begin() + 4, product.result.end())) == five.y,
                "POINT_MUL on edwards25519 gives x, y of k P");

  // Loaded Edwards tables: the header, the acceptance rules and the form check
  Random builder(kSeed + 5);
  std::shared_ptr<Curve> small = builders::edwards_supersingular(128, builder);
  if (!checker.check(small != nullptr, "a supersingular Edwards curve at 128 bits")) return;
  checker.check(small->field_words() == 2 && small->order_words() == 2, "the 128-bit curve has wp = wn = 2");
  test_arithmetic(checker, *small, random);

  std::vector<uint64_t> table = encode_curve_table(*small, 2, 2);
  checker.check(table.size() == IPK_CURVE_TABLE_WORDS_EDWARDS(2, 2) &&
                    ((table[0] & IPK_CURVE_FIELD_MASK) >> IPK_CURVE_FIELD_SHIFT) == IPK_FIELD_EDWARDS,
                "Edwards table header and length");
  bench.memory.put(kTable, table);
  Affine point = small->mul_generator(random.nonzero_below(small->order()));
  Bn scalar = random.nonzero_below(small->order());
  Descriptor loaded_mul = point_job(bench, *small, kCurveLoaded, IPK_OP_POINT_MUL, point, scalar);
  Prediction loaded_product = predict_job(loaded_mul, bench.setting);
  checker.check(loaded_product.status == Status::kOk && loaded_product.predictable &&
                    Bn::from_words(Words(loaded_product.result.begin(), loaded_product.result.begin() + 2)) ==
                        small->mul(scalar, point).x,
                "POINT_MUL on a loaded Edwards curve with a = 2");

  const Bn& p = small->field();
  auto with_body = [&](const Bn& a_value, const Bn& d_value) {
    std::vector<uint64_t> bentTable = table;
    Words a_words = a_value.words(2);
    Words d_words = d_value.words(2);
    std::copy(a_words.begin(), a_words.end(), bentTable.begin() + 3);
    std::copy(d_words.begin(), d_words.end(), bentTable.begin() + 5);
    bench.memory.put(kTable, bentTable);
    return predict_job(loaded_mul, bench.setting).status;
  };
  struct Rule {
    const char* what;
    Bn a;
    Bn d;
  };
  for (const Rule& rule : {Rule{"a = 0", Bn(0), bn_sub(p, Bn(2))}, Rule{"d = 0", Bn(2), Bn(0)},
                           Rule{"a = d", bn_sub(p, Bn(2)), bn_sub(p, Bn(2))}, Rule{"a a nonsquare", bn_sub(p, Bn(1)), bn_sub(p, Bn(2))},
                           Rule{"d a square", Bn(2), Bn(4)}, Rule{"a = p", p, bn_sub(p, Bn(2))}}) {
    Status got = with_body(rule.a, rule.d);
    checker.check(got == Status::kCurveInvalid, std::string("loaded Edwards table with ") + rule.what + ": " + status_name(got));
  }
  checker.check(with_body(Bn(2), bn_sub(p, Bn(2))) == Status::kOk, "the unbent table is accepted again");

  // Form against operation on a loaded curve: after the header, before the ranges
  Descriptor sign_on_edwards = loaded_mul;
  sign_on_edwards.opcode = IPK_OP_ECDSA_SIGN;
  sign_on_edwards.digest_bits = 128;
  sign_on_edwards.operand_addr = 0x100000;
  checker.check(predict_job(sign_on_edwards, bench.setting).status == Status::kBadDescriptor,
                "ECDSA_SIGN on a loaded Edwards table: BAD_DESCRIPTOR before BOUNDS of the operands");
  std::vector<uint64_t> header_bent = table;
  header_bent[0] |= uint64_t(1) << 16;
  bench.memory.put(kTable, header_bent);
  checker.check(predict_job(sign_on_edwards, bench.setting).status == Status::kCurveInvalid,
                "a bad Edwards header gives CURVE_INVALID before the form check");
  bench.memory.put(kTable, encode_curve_table(Curve::named("secp128r2"), 2, 2));
  Descriptor eddsa_on_prime = eddsa_job(bench, *small, kCurveLoaded, Bn(1), Bn(1), point, point, false);
  checker.check(predict_job(eddsa_on_prime, bench.setting).status == Status::kBadDescriptor,
                "EDDSA_VERIFY on a loaded prime table: BAD_DESCRIPTOR");
  bench.memory.put(kTable, table);
  Descriptor keygen_loaded;
  keygen_loaded.opcode = IPK_OP_KEY_GEN;
  keygen_loaded.flags = IPK_DESC_FLAG_USAGE_ECDH;
  keygen_loaded.curve_addr = kTable;
  keygen_loaded.result_addr = kResults;
  checker.check(predict_job(keygen_loaded, bench.setting).status == Status::kKeyPolicy,
                "KEY_GEN on a loaded Edwards table: KEY_POLICY");

  // Ed448 on a loaded edwards448 table with the cofactored equation
  const Curve& ed448 = edwards448();
  bench.memory.put(kTable, encode_curve_table(ed448, 7, 7));
  Bytes seed448 = random_bytes(random, 57);
  Bytes public448 = openssl_eddsa_public(Eddsa::kEd448, seed448);
  Bytes signature448 = openssl_eddsa_sign(Eddsa::kEd448, seed448, message);
  Affine a448;
  Affine r448;
  decode_point(Eddsa::kEd448, public448, a448);
  decode_point(Eddsa::kEd448, Bytes(signature448.begin(), signature448.begin() + 57), r448);
  Bn k448 = eddsa_challenge(Eddsa::kEd448, Bytes(signature448.begin(), signature448.begin() + 57), public448, message);
  Bn s448 = from_little_endian(Bytes(signature448.begin() + 57, signature448.end()));
  Descriptor ed448_job = eddsa_job(bench, ed448, kCurveLoaded, k448, s448, r448, a448, true);
  Prediction ed448_verdict = predict_job(ed448_job, bench.setting);
  checker.check(ed448_verdict.status == Status::kOk && ed448_verdict.predictable,
                "Ed448 signature on a loaded edwards448 table, cofactored");
  checker.check(IPK_EDDSA_VERIFY_OPERAND_WORDS(7, 7) == 42, "Ed448 operand block of 42 words");
}

}  // namespace

void test_edwards(Checker& checker) {
  Random random(kSeed);
  test_edwards25519(checker, random);
  test_edwards448(checker, random);
  test_signatures(checker, Eddsa::kEd25519, random);
  test_signatures(checker, Eddsa::kEd448, random);
  test_jobs(checker, random);

  Random builder(kSeed + 9);
  std::shared_ptr<Curve> wide = builders::edwards_supersingular(576, builder);
  if (checker.check(wide != nullptr, "a supersingular Edwards curve at 576 bits")) {
    checker.check(wide->field_words() == 9 && wide->order_words() == 9, "the 576-bit curve has wp = wn = 9");
    test_arithmetic(checker, *wide, random);
  }
}
