// Loaded twisted Edwards curves: two and nine words with a = 2, and edwards25519 as a table
#include "edwards_cases.h"

namespace ipk {

namespace {

// Point multiplications, ECDH and verifications on one loaded curve, all predicted by the model
void loaded_jobs(TopBench& bench, const Curve& curve, int ring, int signatures) {
  Engine<Top>& engine = bench.engine;
  Checker& checker = bench.h.checker;
  const Bn& n = curve.order();
  uint64_t table = bench.place_table(ring, curve);
  std::string name = curve.name() + " at " + std::to_string(curve.field_words()) + " words";

  // A point with a torsion part, as the full group of the curve has
  Affine torsion;
  checker.check(builders::edwards_torsion(curve, 8, bench.random, torsion), name + ": a point of order 8");
  Affine p = curve.add(curve.mul_generator(bench.random.nonzero_below(n)), torsion);
  int mul = engine.submit(ring, bench.point_mul_loaded(ring, curve, table, p, bench.random.nonzero_below(n)));
  int last = engine.submit(ring, bench.point_mul_loaded(ring, curve, table, curve.generator(), bn_sub(n, Bn(1))));
  int ecdh = engine.submit(ring, bench.ecdh_loaded(ring, curve, table, p, bench.random.nonzero_below(n)));
  int small = engine.submit(ring, bench.ecdh_loaded(ring, curve, table, torsion, bench.random.nonzero_below(n)));
  checker.check(engine.jobs[mul].prediction.check == ResultCheck::kExact && engine.jobs[last].prediction.check == ResultCheck::kExact &&
                    engine.jobs[ecdh].prediction.check == ResultCheck::kExact,
                name + ": model predicts the products exactly");
  checker.check(engine.jobs[small].prediction.status == Status::kPointInvalid, name + ": model gives POINT_INVALID for an order-8 peer");

  // Signatures made here: A = s G, R = r G, S = r + k s, for a k that stands for the hash
  Affine t2;
  builders::edwards_torsion(curve, 2, bench.random, t2);
  for (int i = 0; i < signatures; ++i) {
    Bn s = bench.random.nonzero_below(n);
    Bn r = bench.random.nonzero_below(n);
    Bn k = bench.random.nonzero_below(n);
    Affine a = curve.mul_generator(s);
    Affine big_r = curve.mul_generator(r);
    Bn big_s = bn_mod(bn_add(r, bn_mod_mul(k, s, n)), n);
    Affine r_torsion = curve.add(big_r, t2);
    struct Case {
      const char* what;
      Affine r;
      Bn s;
      bool cofactored;
      Status expected;
    };
    for (const Case& c : {Case{"valid, cofactorless", big_r, big_s, false, Status::kOk},
                          Case{"valid, cofactored", big_r, big_s, true, Status::kOk},
                          Case{"torsion on R, cofactorless", r_torsion, big_s, false, Status::kSigInvalid},
                          Case{"torsion on R, cofactored", r_torsion, big_s, true, Status::kOk},
                          Case{"S + 1", big_r, bn_mod(bn_add(big_s, Bn(1)), n), true, Status::kSigInvalid}}) {
      int job = engine.submit(ring, bench.eddsa_verify(ring, curve, kCurveLoaded, table, k, c.s, c.r, a, c.cofactored));
      checker.check(engine.jobs[job].prediction.status == c.expected, name + ": model, " + c.what);
    }
  }
}

}  // namespace

// Two words, and edwards25519 loaded from a table next to the same jobs on its ROM entry
int test_edwards_loaded(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  bench.h.reset();
  bench.standard_setup(2, 2);
  Checker& checker = bench.h.checker;
  Engine<Top>& engine = bench.engine;

  Random builder(options.seed ^ 0x3d);
  std::shared_ptr<Curve> small = builders::edwards_supersingular(128, builder);
  if (!checker.check(small && small->field_words() == 2 && small->order_words() == 2, "a two-word Edwards curve with a = 2")) {
    return bench.finish();
  }
  loaded_jobs(bench, *small, 0, 1);

  const Curve& ed = bench.curve(kCurveEd25519);
  uint64_t table = bench.place_table(1, ed);
  Affine p = ed.mul_generator(bench.random.nonzero_below(ed.order()));
  Bn k = bench.random.nonzero_below(ed.order());
  int from_table = engine.submit(1, bench.point_mul_loaded(1, ed, table, p, k));
  int from_rom = engine.submit(1, bench.point_mul(1, kCurveEd25519, p, k));
  checker.check(engine.jobs[from_table].prediction.result == engine.jobs[from_rom].prediction.result,
                "model: edwards25519 from a table and from ROM give one product");
  std::vector<EddsaCase> cases = eddsa_cases(Eddsa::kEd25519, bench.random, 8, false);
  for (const EddsaCase& c : cases) {
    int job = engine.submit(1, bench.eddsa_verify(1, ed, kCurveLoaded, table, c.k, c.s, c.r, c.a, false));
    checker.check(engine.jobs[job].prediction.status == (c.openssl_accepts ? Status::kOk : Status::kSigInvalid),
                  "model and OpenSSL agree on a loaded edwards25519: " + c.what);
  }

  engine.doorbell(0);
  engine.doorbell(1);
  engine.wait_all(6000000, 512);
  return bench.finish();
}

int test_edwards_loaded_nine(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  bench.h.reset();
  bench.standard_setup(1, 1);
  Random builder(options.seed ^ 0x9d);
  std::shared_ptr<Curve> wide = builders::edwards_supersingular(576, builder);
  if (!bench.h.checker.check(wide && wide->field_words() == 9 && wide->order_words() == 9, "a nine-word Edwards curve with a = 2")) {
    return bench.finish();
  }
  loaded_jobs(bench, *wide, 0, 1);
  bench.engine.doorbell(0);
  bench.engine.wait_all(20000000, 1024);
  return bench.finish();
}

}  // namespace ipk
