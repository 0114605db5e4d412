// Point multiplications and ECDH on binary fields whose degree fills their words (128 to 576)
#include <cstdlib>
#include <cstring>
#include <memory>
#include <string>
#include <vector>

#include "bench.h"
#include "curve_builders.h"

namespace ipk {

namespace {

// Loads each curve and queues a point multiplication and ECDH on it, and 1 G when with_one.
// An n of fewer words than the field is accepted only without with_one, on the wide degrees.
int run_full_words(TopBench& bench, const std::vector<std::pair<std::string, std::shared_ptr<Curve>>>& curves,
                   bool with_one) {
  Checker& checker = bench.h.checker;
  Random& random = bench.random;
  std::vector<int> jobs;
  for (auto& [name, curve] : curves) {
    if (!checker.check(curve != nullptr && (curve->order_words() == curve->field_words() || !with_one),
                       name + ": built with an odd n" + (with_one ? " of as many words as the field" : ""))) {
      continue;
    }
    Bn count = builders::product(curve->order(), curve->cofactor());
    std::printf("     %s: n of %d bits, h %s, h n of %d bits\n", name.c_str(), curve->order_bits(),
                curve->cofactor().hex().c_str(), count.bits());
    uint64_t table = bench.place_table(0, *curve);
    const Bn& n = curve->order();
    Affine point = curve->mul_generator(random.nonzero_below(n));
    jobs.push_back(bench.engine.submit(0, bench.point_mul_loaded(0, *curve, table, point, random.nonzero_below(n))));
    if (with_one) {
      jobs.push_back(bench.engine.submit(0, bench.point_mul_loaded(0, *curve, table, curve->generator(), Bn(1))));
    }
    jobs.push_back(bench.engine.submit(0, bench.ecdh_loaded(0, *curve, table, point, random.nonzero_below(n))));
  }
  for (int job : jobs) {
    checker.check(bench.engine.jobs[job].prediction.status == Status::kOk,
                  "job " + std::to_string(job) + ": model predicts OK");
  }
  bench.engine.doorbell(0);
  bench.engine.wait_all(with_one ? 1000000 : 20000000, 1024);
  for (int job : jobs) {
    const JobEntry& entry = bench.engine.jobs[job];
    std::printf("     job %d (opcode %u): status %u\n", job, entry.descriptor.opcode, entry.record.status);
  }
  return bench.finish();
}

// Degrees from +degrees=320:384, empty when the plusarg is absent. Make splits call arguments at
// commas, so the list takes colons.
std::vector<int> degrees_argument(int argc, char** argv) {
  std::vector<int> degrees;
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], "+degrees=", 9)) continue;
    const char* text = argv[i] + 9;
    while (*text) {
      char* end = nullptr;
      long value = std::strtol(text, &end, 10);
      if (end == text) break;
      degrees.push_back(int(value));
      text = (*end == ':') ? end + 1 : end;
    }
  }
  return degrees;
}

}  // namespace

int test_binary_full_words(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  auto& h = bench.h;
  Checker& checker = h.checker;
  Random& random = bench.random;
  h.reset();
  bench.standard_setup(1, 1);

  // With +degrees, curves of the given degrees only (make signoff runs 320 to 576)
  std::vector<std::pair<std::string, std::shared_ptr<Curve>>> curves;
  std::vector<int> wide = degrees_argument(argc, argv);
  for (int degree : wide) {
    checker.check(degree % 64 == 0 && degree >= 128 && degree <= 576, "degree " + std::to_string(degree) +
                  " is a multiple of 64 from 128 to 576");
    std::vector<int> more = builders::fast_polynomial(degree);
    if (!checker.check(!more.empty(), "a fast-path polynomial of degree " + std::to_string(degree))) continue;
    std::shared_ptr<Curve> curve = builders::koblitz_curve(more, random);
    std::string name = "Koblitz curve of degree " + std::to_string(degree);

    // The Koblitz counts of degree 448 and 576 keep a cofactor of more than one word, so these
    // take a curve over GF(2^7) or GF(2^9) with an n of as many words as the field
    for (int sub : {7, 9}) {
      if (curve || degree % sub) continue;
      curve = builders::subfield_curve(more, sub, degree - 63, degree, random, false);
      name = "curve of degree " + std::to_string(degree) + " over GF(2^" + std::to_string(sub) + ")";
    }
    curves.push_back({name, curve});
  }
  if (!wide.empty()) return run_full_words(bench, curves, false);

  // No trinomial of degree 128 is irreducible, so this is the first fast-path pentanomial
  std::vector<int> terms = builders::fast_polynomial(128);
  if (!checker.check(terms.size() == 5, "an irreducible pentanomial of degree 128 on the fast path")) {
    return bench.finish();
  }
  std::printf("     x^128 + x^%d + x^%d + x^%d + 1\n", terms[1], terms[2], terms[3]);

  // Every curve over GF(2^128) defined over a subfield has its points over GF(2^64) among its
  // own, so h n = (2^64 + 1 - t) (2^64 + 1 + t) with both factors even, and no n is a prime
  // of two words. The jobs are therefore point multiplications and ECDH, which need no
  // inverse mod n. The Koblitz curve has 2^128 + 2^64.4 points, so h n takes 129 bits, and
  // the curve over GF(2^4) has fewer than 2^128.
  curves.push_back({"Koblitz curve", builders::koblitz_curve(terms, random)});
  curves.push_back({"curve over GF(2^4)", builders::subfield_curve(terms, 4, 65, 128, random, false, 128)});

  // Fields of degree 192 and 256 fill their three and four words exactly as well
  for (int degree : {192, 256}) {
    std::vector<int> more = builders::fast_polynomial(degree);
    curves.push_back({"Koblitz curve of degree " + std::to_string(degree), builders::koblitz_curve(more, random)});
  }

  return run_full_words(bench, curves, true);
}

}  // namespace ipk
