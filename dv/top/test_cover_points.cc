// One job for each cover point that the other tests of make test leave out, side by side on the
// four cores, each on the cheapest curve that reaches its point
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "bench.h"
#include "curve_builders.h"

namespace ipk {

namespace {

// e, r and s of a valid signature under Q whose public scalars u1 = e / s and u2 = r / s are
// the given values: R = u1 G + u2 Q, r = x(R) mod n, s = r / u2 and e = u1 s. Small scalars
// keep the joint multiplication down to its doublings. The digest is e in whole bytes.
struct ScalarSignature {
  Bn digest;
  int bits = 0;
  Signature signature;
};

bool signature_for_scalars(const Curve& curve, const Affine& q, const Bn& u1, const Bn& u2, ScalarSignature& result) {
  const Bn& n = curve.order();
  Affine point = curve.joint(u1, u2, q);
  if (point.infinity) return false;
  Bn r = bn_mod(point.x, n);
  if (r.is_zero()) return false;
  Bn s = bn_mod_mul(r, bn_mod_inverse(u2, n), n);
  Bn e = bn_mod_mul(u1, s, n);
  result.bits = ((n.bits() + 7) / 8) * 8;
  result.digest = e;
  BN_lshift(result.digest.get(), e.get(), result.bits - n.bits());
  result.signature.r = r;
  result.signature.s = s;
  return true;
}

struct CoverJob {
  std::string key;
  std::string name;
  Descriptor descriptor;
  Status expected = Status::kOk;
  int job = -1;
};

}  // namespace

int test_cover_points(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  auto& h = bench.h;
  Checker& checker = h.checker;
  Random& random = bench.random;
  h.reset();
  bench.standard_setup(1, 1);

  std::vector<CoverJob> jobs;
  auto add = [&](const std::string& key, const std::string& name, const Descriptor& descriptor,
                 Status expected = Status::kOk) {
    CoverJob entry;
    entry.key = key;
    entry.name = name;
    entry.descriptor = descriptor;
    entry.expected = expected;
    jobs.push_back(entry);
  };
  auto report = [&](const std::string& name, const Curve& curve) {
    std::printf("     %s: %s, wp %d, wn %d, h %s\n", name.c_str(), curve.binary() ? "binary" : "prime",
                curve.field_words(), curve.order_words(), curve.cofactor().bits() > 64 ? "wider than a word" :
                curve.cofactor().hex().c_str());
  };

  // A verification whose u1 and u2 are below 16, with Q = d G and OpenSSL's verdict
  auto short_verify = [&](const std::string& key, const std::string& name, const Curve& curve,
                          const Curve& table_curve) {
    uint64_t table = bench.place_table(0, table_curve);
    Bn d = random.nonzero_below(curve.order());
    Affine q = curve.mul_generator(d);
    ScalarSignature made;
    bool found = false;
    for (int attempt = 0; attempt < 16 && !found; ++attempt) {
      found = signature_for_scalars(curve, q, Bn(2 + random.below(14)), Bn(2 + random.below(14)), made);
    }
    checker.check(found, name + ": signature with small u1 and u2 built");
    checker.check(openssl_verify(curve, made.digest, made.bits, made.signature.r, made.signature.s, q) == 1,
                  name + ": OpenSSL accepts the signature");
    add(key, name, bench.verify_loaded(0, table_curve, table, made.digest, made.bits, made.signature.r,
                                       made.signature.s, q));
  };

  // ROM curves: a P-224 point multiplication and OpenSSL signatures on B-233 and B-283
  {
    const Curve& curve = bench.curve(kCurveP224);
    add("p224", "P-224 point multiplication", bench.point_mul(0, kCurveP224, curve.mul_generator(random.nonzero_below(curve.order())),
                                                     random.nonzero_below(curve.order())));
  }
  for (uint8_t id : {kCurveB283, kCurveB233}) {
    auto signed_case = bench.signed_case(id);
    checker.check(openssl_verify(bench.curve(id), signed_case.digest, signed_case.bits, signed_case.signature.r,
                                 signed_case.signature.s, signed_case.q) == 1,
                  bench.curve(id).name() + ": OpenSSL accepts its own signature");
    add(id == kCurveB283 ? "b283" : "b233", bench.curve(id).name() + " verification",
        bench.verify(0, id, signed_case.digest, signed_case.bits, signed_case.signature.r, signed_case.signature.s,
                     signed_case.q));
  }

  // Prime fields of five, seven, eight and nine words with an n of 65 bits (two words). The
  // cofactor (p + 1) / n does not fit the table's one word, so the table carries h = 1. A
  // verification does not use h, and G, Q and R all lie in the subgroup of order n, so
  // OpenSSL's verdict on the true group is the expected one.
  for (int field_bits : {513, 449, 385, 257}) {
    std::shared_ptr<Curve> curve = builders::supersingular_short_order(field_bits, 65, random);
    std::string name = "prime field of " + std::to_string(field_bits) + " bits";
    if (!checker.check(curve != nullptr, name + ": supersingular curve with a 65-bit order built")) continue;
    report(name, *curve);
    std::shared_ptr<Curve> table_curve =
        Curve::from_parameters(false, curve->field(), curve->a(), curve->b(), curve->generator(), curve->order(), Bn(1));
    if (!checker.check(table_curve != nullptr, name + ": OpenSSL takes the table's parameters")) continue;
    short_verify("p" + std::to_string(field_bits), name + " verification", *curve, *table_curve);
  }

  // Carry-less Montgomery mode: sect163k1's curve over the reciprocal of its polynomial
  const Curve koblitz163 = Curve::named("sect163k1");
  std::vector<int> other_basis = builders::reciprocal(koblitz163.polynomial());
  std::shared_ptr<Curve> mont = builders::with_generator(true, builders::polynomial_of(other_basis), Bn(1), Bn(1),
                                                         koblitz163.order(), koblitz163.cofactor(), random);
  if (checker.check(mont != nullptr && builders::irreducible(other_basis) &&
                        !builders::fast_path(other_basis[0], other_basis[1]),
                    "sect163k1's group over an irreducible polynomial off the fast path")) {
    report("sect163k1 over its reciprocal polynomial", *mont);
    uint64_t table = bench.place_table(0, *mont);
    const Bn& n = mont->order();
    int bits = ((mont->order_bits() + 7) / 8) * 8;
    Bn d = random.nonzero_below(n);
    Affine q = mont->mul_generator(d);
    add("mont-sign", "Montgomery-mode signature", bench.sign_loaded(0, *mont, table, random.bits(bits), bits, d));
    add("mont-ecdh", "Montgomery-mode ECDH", bench.ecdh_loaded(0, *mont, table, q, random.nonzero_below(n)));
    add("mont-kp", "Montgomery-mode point multiplication", bench.point_mul_loaded(0, *mont, table, q, random.nonzero_below(n)));
    Bn digest = random.bits(bits);
    Signature signature = openssl_sign(*mont, d, random.nonzero_below(n), digest, bits);
    checker.check(openssl_verify(*mont, digest, bits, signature.r, signature.s, q) == 1,
                  "Montgomery-mode curve: OpenSSL accepts its own signature");
    add("mont-verify", "Montgomery-mode verification", bench.verify_loaded(0, *mont, table, digest, bits, signature.r, signature.s, q));
  }

  // Binary fields of eight, seven and six words with orders of as many words
  std::shared_ptr<Curve> binary8;
  for (auto [degree, sub] : std::vector<std::pair<int, int>>{{485, 5}, {497, 7}, {469, 7}}) {
    std::vector<int> terms = builders::fast_polynomial(degree);
    if (terms.empty()) continue;
    binary8 = builders::subfield_curve(terms, sub, 449, 512, random);
    if (binary8) break;
  }
  if (checker.check(binary8 != nullptr, "a subfield curve of degree 449 to 511 with an order of eight words")) {
    report("binary field of degree " + std::to_string(binary8->degree()), *binary8);
    short_verify("binary8", "eight-word binary verification", *binary8, *binary8);
  }
  for (const char* name : {"sect409k1", "c2pnb368w1"}) {
    const Curve curve = Curve::named(name);
    report(name, curve);
    short_verify(name, std::string(name) + " verification", curve, curve);
  }

  // Rejected tables on sect163k1: a reserved header bit, which the scheduler finds, and b = 0,
  // which the core finds at set-up
  {
    const Curve& curve = koblitz163;
    int wp = curve.field_words();
    std::vector<uint64_t> header_broken = encode_curve_table(curve, wp, curve.order_words());
    header_broken[0] |= 0x20;
    uint64_t at = bench.engine.allocate(0, header_broken.size());
    h.memory.put(at, header_broken);
    add("header", "reserved header bit", bench.point_mul_loaded(0, curve, at, curve.generator(), Bn(5)), Status::kCurveInvalid);
    std::vector<uint64_t> b_zero = encode_curve_table(curve, wp, curve.order_words());
    for (int i = 0; i < wp; ++i) b_zero[1 + wp + i] = 0;
    at = bench.engine.allocate(0, b_zero.size());
    h.memory.put(at, b_zero);
    add("b-zero", "b zero", bench.point_mul_loaded(0, curve, at, curve.generator(), Bn(5)), Status::kCurveInvalid);
  }

  // The scheduler stages the first eight jobs two to a core, and each later one on the core
  // that frees a bank first. This order pairs long jobs with short ones, which brings the run
  // from about 300,000 cycles in the order above to about 260,000.
  const std::vector<std::string> order = {
      "mont-ecdh", "b283", "p513", "c2pnb368w1", "binary8", "p449", "p385", "p224",
      "sect409k1", "mont-kp", "mont-sign", "p257", "mont-verify", "b-zero", "b233", "header"};
  std::vector<CoverJob> ordered;
  for (const std::string& key : order) {
    for (const CoverJob& entry : jobs) {
      if (entry.key == key) ordered.push_back(entry);
    }
  }
  checker.check(ordered.size() == jobs.size(), "every job in the submission order once");
  jobs = ordered;

  for (CoverJob& entry : jobs) {
    entry.job = bench.engine.submit(0, entry.descriptor);
    const Prediction& prediction = bench.engine.jobs[entry.job].prediction;
    checker.check(prediction.status == entry.expected, entry.name + ": model predicts " + status_name(entry.expected));
    if (entry.descriptor.opcode == IPK_OP_ECDSA_SIGN) {
      checker.check(prediction.check == ResultCheck::kSignature, entry.name + ": checked by OpenSSL against d G");
    }
  }
  bench.engine.doorbell(0);
  bench.engine.wait_all(3000000, 1024);
  for (const CoverJob& entry : jobs) {
    const JobEntry& job = bench.engine.jobs[entry.job];
    uint64_t first = 0;
    uint64_t last = 0;
    bench.engine.job_span(job, first, last);
    std::printf("     %-40s status %u, cycles %llu to %llu\n", entry.name.c_str(), job.record.status,
                static_cast<unsigned long long>(first), static_cast<unsigned long long>(last));
    checker.check(job.done && job.record.status == static_cast<uint32_t>(entry.expected),
                  entry.name + ": ends with " + status_name(entry.expected));
  }
  return bench.finish();
}

}  // namespace ipk
