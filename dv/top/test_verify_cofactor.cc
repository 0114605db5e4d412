// OpenSSL signatures on loaded cofactor curves, where x(R) can exceed n several times over
#include <map>

#include "bench.h"

namespace ipk {

namespace {

Bn quotient_of(const Bn& a, const Bn& b) {
  Bn quotient;
  BnCtx ctx;
  BN_div(quotient.get(), nullptr, a.get(), b.get(), ctx.get());
  return quotient;
}

Bn times(const Bn& a, int factor) {
  Bn result = a;
  BN_mul_word(result.get(), static_cast<BN_ULONG>(factor));
  return result;
}

// j with x(R) = r + j n for a valid signature, from OpenSSL's own u1 G + u2 Q
int compare_multiple(const Curve& curve, const Bn& e, const Bn& r, const Bn& s, const Affine& q) {
  const Bn& n = curve.order();
  Bn w = bn_mod_inverse(s, n);
  Affine sum = curve.joint(bn_mod_mul(e, w, n), bn_mod_mul(r, w, n), q);
  if (sum.infinity || sum.x < r) return -1;
  Bn quotient = quotient_of(bn_sub(sum.x, r), n);
  return quotient.bits() > 30 ? -1 : static_cast<int>(BN_get_word(quotient.get()));
}

}  // namespace

int test_verify_cofactor(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  bench.h.reset();
  bench.standard_setup(2, 2);
  Checker& checker = bench.h.checker;
  int per_multiple = options.jobs ? options.jobs : 2;

  for (const char* name : {"sect233k1", "secp128r2", "c2pnb208w1"}) {
    const Curve curve = Curve::named(name);
    const Bn& n = curve.order();
    int bits = ((curve.order_bits() + 7) / 8) * 8;
    uint64_t table[2] = {bench.place_table(0, curve), bench.place_table(1, curve)};

    // Below a field bound of 5 n the engine compares X with (r + j n) Z for each j, so each j
    // gets its own signatures. Above it every signature goes into one group.
    Bn bound = curve.field();
    if (curve.binary()) {
      bound = Bn(0);
      BN_set_bit(bound.get(), curve.degree());
    }
    bool projective = bound < times(n, 5);
    int multiples = 1;
    while (projective && multiples < 5 && times(n, multiples) < bound) ++multiples;
    std::map<int, int> found;
    int submitted = 0;
    for (int attempt = 0; attempt < 400 && submitted < per_multiple * multiples; ++attempt) {
      Bn d = bench.random.nonzero_below(n);
      Affine q = curve.mul_generator(d);
      Bn digest = bench.random.bits(bits);
      Signature signature = openssl_sign(curve, d, bench.random.nonzero_below(n), digest, bits);
      int j = compare_multiple(curve, truncate_digest(curve, digest, bits), signature.r, signature.s, q);
      int group = projective ? j : 0;
      if (j < 0 || found[group] >= per_multiple) continue;
      ++found[group];
      ++submitted;
      int context = submitted % 2;
      checker.check(openssl_verify(curve, digest, bits, signature.r, signature.s, q) == 1,
                    std::string(name) + ": OpenSSL accepts its own signature");

      // Accepted, then tampered in e, r and s
      int job = bench.engine.submit(context, bench.verify_loaded(context, curve, table[context], digest, bits,
                                                                 signature.r, signature.s, q));
      checker.check(bench.engine.jobs[job].prediction.status == Status::kOk, std::string(name) + ": model accepts");
      Bn other_digest = bn_add(digest, Bn(1));
      Bn other_r = bn_mod(bn_add(signature.r, Bn(1)), n);
      Bn other_s = bn_mod(bn_add(signature.s, Bn(2)), n);
      for (int tamper = 0; tamper < 3; ++tamper) {
        const Bn& e = tamper == 0 ? other_digest : digest;
        const Bn& r = tamper == 1 ? other_r : signature.r;
        const Bn& s = tamper == 2 ? other_s : signature.s;
        int verdict = openssl_verify(curve, e, bits, r, s, q);
        job = bench.engine.submit(context, bench.verify_loaded(context, curve, table[context], e, bits, r, s, q));
        Status expected = verdict == 1 ? Status::kOk : Status::kSigInvalid;
        checker.check(bench.engine.jobs[job].prediction.status == expected,
                      std::string(name) + ": model agrees with OpenSSL on a tampered signature");
      }
    }
    if (projective) {
      for (int j = 0; j < multiples; ++j) std::printf("     %s: %d signatures with x(R) = r + %d n\n", name, found[j], j);
      checker.check(found[1] > 0 && found[2] > 0, std::string(name) + ": signatures with x(R) = r + n and r + 2 n");
    } else {
      std::printf("     %s: field bound above 5 n, %d signatures\n", name, found[0]);
    }
  }

  for (int ring = 0; ring < 2; ++ring) bench.engine.doorbell(ring);
  bench.engine.wait_all(6000000, 512);
  return bench.finish();
}

}  // namespace ipk
