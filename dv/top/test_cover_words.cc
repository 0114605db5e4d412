// Verifications on loaded binary curves of six and seven field words
#include "bench.h"

namespace ipk {

int test_cover_words(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  auto& h = bench.h;
  Checker& checker = h.checker;
  h.reset();
  bench.standard_setup(1, 1);

  // One job a core, so that the two run side by side
  std::vector<int> jobs;
  for (const char* name : {"c2pnb368w1", "sect409k1"}) {
    const Curve curve = Curve::named(name);
    std::printf("     %s: wp %d, wn %d\n", name, curve.field_words(), curve.order_words());
    uint64_t table = bench.place_table(0, curve);
    int bits = ((curve.order_bits() + 7) / 8) * 8;
    Bn d = bench.random.nonzero_below(curve.order());
    Affine q = curve.mul_generator(d);
    Bn digest = bench.random.bits(bits);
    Signature signature = openssl_sign(curve, d, bench.random.nonzero_below(curve.order()), digest, bits);
    checker.check(openssl_verify(curve, digest, bits, signature.r, signature.s, q) == 1, curve.name() + ": OpenSSL accepts");
    int job = bench.engine.submit(0, bench.verify_loaded(0, curve, table, digest, bits, signature.r, signature.s, q));
    checker.check(bench.engine.jobs[job].prediction.status == Status::kOk, curve.name() + ": model predicts OK");
    jobs.push_back(job);
  }
  bench.engine.doorbell(0);
  bench.engine.wait_all(2000000, 1024);
  for (int job : jobs) {
    const JobEntry& entry = bench.engine.jobs[job];
    uint64_t first = 0;
    uint64_t last = 0;
    bench.engine.job_span(entry, first, last);
    std::printf("     job %d: status %u, span %llu cycles\n", job, entry.record.status,
                static_cast<unsigned long long>(last - first));
    checker.check(entry.record.status == IPK_STATUS_OK, "job " + std::to_string(job) + " verifies OK");
  }
  return bench.finish();
}

}  // namespace ipk
