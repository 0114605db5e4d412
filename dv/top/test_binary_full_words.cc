// Point multiplications and ECDH on binary fields whose degree fills their words (128, 192 and 256)
#include <memory>
#include <string>
#include <vector>

#include "bench.h"
#include "curve_builders.h"

namespace ipk {

int test_binary_full_words(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  auto& h = bench.h;
  Checker& checker = h.checker;
  Random& random = bench.random;
  h.reset();
  bench.standard_setup(1, 1);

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
  std::vector<std::pair<std::string, std::shared_ptr<Curve>>> curves;
  curves.push_back({"Koblitz curve", builders::koblitz_curve(terms, random)});
  curves.push_back({"curve over GF(2^4)", builders::subfield_curve(terms, 4, 65, 128, random, false, 128)});

  // Fields of degree 192 and 256 fill their three and four words exactly as well
  for (int degree : {192, 256}) {
    std::vector<int> more = builders::fast_polynomial(degree);
    curves.push_back({"Koblitz curve of degree " + std::to_string(degree), builders::koblitz_curve(more, random)});
  }

  std::vector<int> jobs;
  for (auto& [name, curve] : curves) {
    if (!checker.check(curve != nullptr && curve->order_words() == curve->field_words(),
                       name + ": built with an odd n of as many words as the field")) {
      continue;
    }
    Bn count = builders::product(curve->order(), curve->cofactor());
    std::printf("     %s: n of %d bits, h %s, h n of %d bits\n", name.c_str(), curve->order_bits(),
                curve->cofactor().hex().c_str(), count.bits());
    uint64_t table = bench.place_table(0, *curve);
    const Bn& n = curve->order();
    Affine point = curve->mul_generator(random.nonzero_below(n));
    jobs.push_back(bench.engine.submit(0, bench.point_mul_loaded(0, *curve, table, point, random.nonzero_below(n))));
    jobs.push_back(bench.engine.submit(0, bench.point_mul_loaded(0, *curve, table, curve->generator(), Bn(1))));
    jobs.push_back(bench.engine.submit(0, bench.ecdh_loaded(0, *curve, table, point, random.nonzero_below(n))));
  }
  for (int job : jobs) {
    checker.check(bench.engine.jobs[job].prediction.status == Status::kOk,
                  "job " + std::to_string(job) + ": model predicts OK");
  }
  bench.engine.doorbell(0);
  bench.engine.wait_all(1000000, 1024);
  for (int job : jobs) {
    const JobEntry& entry = bench.engine.jobs[job];
    std::printf("     job %d (opcode %u): status %u\n", job, entry.descriptor.opcode, entry.record.status);
  }
  return bench.finish();
}

}  // namespace ipk
