// Netlist test: one P-256 verification and one B-233 point multiplication through the register port and the DMA
#include "bench.h"

int main(int argc, char** argv) {
  using namespace ipk;
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  Options options = Options::parse(argc, argv);
  std::printf("test gate, seed %llu\n", static_cast<unsigned long long>(options.seed));
  try {
    TopBench bench(argc, argv, options.seed);
    bench.h.reset();
    bench.standard_setup(1, 1);

    auto signed_case = bench.signed_case(kCurveP256);
    int verify = bench.engine.submit(0, bench.verify(0, kCurveP256, signed_case.digest, signed_case.bits,
                                                     signed_case.signature.r, signed_case.signature.s, signed_case.q));
    const Curve& b233 = bench.curve(kCurveB233);
    int point_mul =
        bench.engine.submit(0, bench.point_mul(0, kCurveB233, b233.generator(), bench.random.nonzero_below(b233.order())));
    bench.h.checker.check(bench.engine.jobs[verify].prediction.status == Status::kOk, "model accepts the P-256 signature");
    bench.h.checker.check(bench.engine.jobs[point_mul].prediction.status == Status::kOk, "model expects OK for the B-233 kP");

    bench.engine.doorbell(0);
    bench.engine.wait_all(400000, 512);
    return bench.finish();
  } catch (const TestAbort& stop) {
    std::printf("FAIL test stopped: %s\n%d passed, %d failed\n", stop.reason.c_str(), stop.passed, stop.failed);
    return 1;
  }
}
