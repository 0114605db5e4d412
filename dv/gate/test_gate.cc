// Netlist test: one P-256 verification and one B-233 point multiplication through the register port and the DMA
#include <cstring>

#include "bench.h"

namespace {

// Core and ring counts of the synthesized configuration, from the make rule
int plus_value(int argc, char** argv, const char* name) {
  size_t length = std::strlen(name);
  for (int i = 1; i < argc; ++i) {
    if (argv[i][0] == '+' && !std::strncmp(argv[i] + 1, name, length) && argv[i][length + 1] == '=') {
      return std::atoi(argv[i] + length + 2);
    }
  }
  return 0;
}

}  // namespace

int main(int argc, char** argv) {
  using namespace ipk;
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  Options options = Options::parse(argc, argv);
  int cores = plus_value(argc, argv, "cores");
  int rings = plus_value(argc, argv, "rings");
  std::printf("test gate, seed %llu, %d cores, %d rings\n", static_cast<unsigned long long>(options.seed), cores,
              rings);
  try {
    TopBench bench(argc, argv, options.seed);
    bench.h.reset();

    // The harness drives ring 0 of context 0, which every configuration has
    uint32_t hwcfg = bench.h.read(IPK_HWCFG);
    bench.h.checker.check(cores > 0 && rings > 0, "+cores and +rings name the synthesized configuration");
    bench.h.checker.check((hwcfg & IPK_HWCFG_CORES_MASK) >> IPK_HWCFG_CORES_SHIFT == uint32_t(cores),
                          "HWCFG core count");
    bench.h.checker.check((hwcfg & IPK_HWCFG_RINGS_MASK) >> IPK_HWCFG_RINGS_SHIFT == uint32_t(rings),
                          "HWCFG ring count");
    bench.standard_setup(1, 1);

    // Registers of a ring past the ring count are unmapped and read 0. The first of them
    // would alias ring 0, which is configured by now, if the decode dropped index bits.
    for (int ring = rings; ring < int(IPK_NUM_RINGS); ++ring) {
      for (uint16_t offset : {IPK_RING_BASE_LO, IPK_RING_CFG, IPK_RING_CTRL}) {
        bench.h.checker.check(bench.h.read(IPK_RING(ring) + offset) == 0,
                              "ring " + std::to_string(ring) + " register " + std::to_string(offset) + " reads 0");
      }
    }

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
    for (int job : {verify, point_mul}) {
      bench.h.checker.check(bench.engine.jobs[job].done && static_cast<Status>(bench.engine.jobs[job].record.status) == Status::kOk,
                            "job " + std::to_string(job) + " completed with OK");
    }
    return bench.finish();
  } catch (const TestAbort& stop) {
    std::printf("FAIL test stopped: %s\n%d passed, %d failed\n", stop.reason.c_str(), stop.passed, stop.failed);
    return 1;
  }
}
