// A signature whose first nonce gives r = 0 is drawn again, on a loaded curve with a chosen generator
#include <openssl/bn.h>
#include <openssl/ec.h>
#include <openssl/err.h>
#include <openssl/objects.h>

#include <memory>
#include <string>
#include <vector>

#include "bench.h"
#include "entropy_script.h"

namespace ipk {

namespace {

// The built-in prime curve of fewest field words, two to four, with p of 128 to 576 bits,
// cofactor 1 and b a square mod p, taken in OpenSSL's order; NID_undef if there is none.
// Its point (0, sqrt(b)) then has order n.
int zero_point_curve() {
  size_t count = EC_get_builtin_curves(nullptr, 0);
  std::vector<EC_builtin_curve> builtin(count);
  EC_get_builtin_curves(builtin.data(), count);
  int best = NID_undef;
  int best_words = 5;
  BnCtx ctx;
  for (const EC_builtin_curve& entry : builtin) {
    std::unique_ptr<EC_GROUP, GroupFree> group(EC_GROUP_new_by_curve_name(entry.nid));
    if (!group || EC_GROUP_get_field_type(group.get()) != NID_X9_62_prime_field) continue;
    Bn p;
    Bn a;
    Bn b;
    EC_GROUP_get_curve(group.get(), p.get(), a.get(), b.get(), ctx.get());
    int words = (p.bits() + 63) / 64;
    if (p.bits() < 128 || p.bits() > 576 || words < 2 || words >= best_words) continue;
    if (!BN_is_one(EC_GROUP_get0_cofactor(group.get()))) continue;
    if (BN_kronecker(b.get(), p.get(), ctx.get()) != 1) continue;
    best = entry.nid;
    best_words = words;
  }
  ERR_clear_error();
  return best;
}

// (0, y) with y^2 = b mod p
bool zero_point(const Curve& curve, Affine& point) {
  BnCtx ctx;
  Bn y;
  bool found = BN_mod_sqrt(y.get(), curve.b().get(), curve.field().get(), ctx.get()) != nullptr;
  ERR_clear_error();
  if (!found) return false;
  point.x = Bn(0);
  point.y = y;
  point.infinity = false;
  return bn_mod_mul(y, y, curve.field()) == bn_mod(curve.b(), curve.field());
}

struct SignRun {
  SignDraws draws;
  Bn r;
  Bn s;
  uint64_t cycles = 0;
  uint64_t words = 0;
};

}  // namespace

// One run from reset on a loaded copy of a built-in curve. The testbench reads the nonce k0
// that the next signature will draw first and loads the curve with G' = k0^-1 P0 for the
// point P0 = (0, sqrt(b)), so that k0 G' = P0 and r = 0 in the first attempt. A plain
// signature on the same table follows for the cycle compare.
int test_sign_redraw_r(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  auto& h = bench.h;
  Checker& checker = h.checker;
  ModelAccess access(h.context());
  CoreSpans spans(h, access);
  EntropyScript script(options.seed ^ 0x727a65726f000000ull);

  int nid = zero_point_curve();
  if (!checker.check(nid != NID_undef, "a built-in prime curve of two to four words, cofactor 1 and b a square")) {
    return bench.finish();
  }
  Curve base = Curve::from_nid(nid);
  const Bn& n = base.order();
  int wn = base.order_words();
  int bits = ((base.order_bits() + 7) / 8) * 8;
  std::printf("     %s: wp %d, wn %d, n of %d bits\n", base.name().c_str(), base.field_words(), wn, base.order_bits());

  Affine p0;
  if (!checker.check(zero_point(base, p0) && base.on_curve(p0), "P0 = (0, sqrt(b)) lies on the curve")) {
    return bench.finish();
  }
  checker.check(base.mul(n, p0).infinity && !base.mul(bn_sub(n, Bn(1)), p0).infinity, "P0 has order n");

  script.restart(h);
  h.reset();
  bench.standard_setup(1, 1);

  // The first nonce depends only on the words and on n, which the loaded curve keeps
  settle_entropy(h);
  SignDraws nonce = predict_sign_draws(base, Bn(1), Bn(1), bits, script.core_words(h), 1);
  Bn k0 = nonce.attempts.empty() ? Bn(0) : nonce.attempts[0].k;
  if (!checker.check(!k0.is_zero(), "model draws a first nonce from the named words")) return bench.finish();
  Affine generator = base.mul(bn_mod_inverse(k0, n), p0);
  std::shared_ptr<Curve> loaded =
      Curve::from_parameters(false, base.field(), base.a(), base.b(), generator, n, base.cofactor());
  if (!checker.check(loaded != nullptr, "OpenSSL takes G' = k0^-1 P0 as the generator")) return bench.finish();
  const Curve& curve = *loaded;
  checker.check(curve.mul_generator(k0).x.is_zero(), "x(k0 G') = 0 in OpenSSL");
  uint64_t table = bench.place_table(0, curve);
  Bn d = bench.random.nonzero_below(n);
  Affine q = curve.mul_generator(d);

  // Settle the port, name the words the core will take, predict r and s, and sign
  auto sign = [&](const Bn& digest, const std::string& name) -> SignRun {
    SignRun run;
    settle_entropy(h);
    uint64_t before = script.accepted(h);
    checker.check(before % 2 == 1, name + ": a settled port holds a first half");
    run.draws = predict_sign_draws(curve, d, digest, bits, script.core_words(h));
    spans.spans.clear();
    int job = bench.engine.submit(0, bench.sign_loaded(0, curve, table, digest, bits, d));
    Prediction& prediction = bench.engine.jobs[job].prediction;
    checker.check(prediction.status == Status::kOk && prediction.check == ResultCheck::kSignature,
                  name + ": model predicts a signature checked against d G'");
    if (run.draws.finished) {
      prediction.check = ResultCheck::kExact;
      prediction.result = run.draws.r.words(wn);
      Words s_words = run.draws.s.words(wn);
      prediction.result.insert(prediction.result.end(), s_words.begin(), s_words.end());
    }
    bench.engine.doorbell(0);
    bench.engine.wait_all(400000);

    const JobEntry& entry = bench.engine.jobs[job];
    std::vector<uint64_t> written = h.memory.get(entry.descriptor.result_addr, 2 * wn);
    run.r = Bn::from_words(Words(written.begin(), written.begin() + wn));
    run.s = Bn::from_words(Words(written.begin() + wn, written.end()));
    checker.check(entry.record.status == IPK_STATUS_OK, name + ": signature OK");
    checker.check(openssl_verify(curve, digest, bits, run.r, run.s, q) == 1,
                  name + ": OpenSSL accepts the signature against d G'");
    if (checker.check(spans.spans.size() == 1, name + ": the signature ran on one core")) {
      run.cycles = spans.spans[0].cycles;
      check_core_zeroized(h, access, spans.spans[0].core, name + ": after the signature");
    }

    settle_entropy(h);
    uint64_t taken = script.accepted(h) - before;
    run.words = taken / 2;
    checker.check(taken % 2 == 0 && run.words == run.draws.words,
                  name + ": random words taken " + std::to_string(run.words) + ", predicted " +
                      std::to_string(run.draws.words));
    return run;
  };

  SignRun redraw = sign(bench.random.bits(bits), "r = 0");
  const SignDraws& draws = redraw.draws;
  bool two = draws.attempts.size() == 2 && draws.finished;
  checker.check(two && draws.attempts[0].k == k0 && draws.attempts[0].r.is_zero() && !draws.attempts[1].r.is_zero(),
                "r = 0: model draws k0 first, gets r = 0 and finishes in the second attempt");
  checker.check(!redraw.r.is_zero(), "r = 0: released r is not zero");

  SignRun plain = sign(bench.random.bits(bits), "plain");
  checker.check(plain.draws.finished && plain.draws.attempts.size() == 1, "plain: model signs in one attempt");
  checker.check(redraw.cycles > plain.cycles && redraw.cycles < 2 * plain.cycles,
                "a redraw adds one attempt, less than a whole signature");
  std::printf("     redraw %llu cycles and %llu words, plain signature %llu cycles and %llu words\n",
              static_cast<unsigned long long>(redraw.cycles), static_cast<unsigned long long>(redraw.words),
              static_cast<unsigned long long>(plain.cycles), static_cast<unsigned long long>(plain.words));
  return bench.finish();
}

}  // namespace ipk
