// Control-trace hash of a point multiplication repeated with 64 scalars and the same entropy words
#include <cstdio>
#include <cstring>
#include <set>

#include "activity_trace.h"
#include "bench.h"
#include "control_hash.h"

namespace ipk {

std::string path_option(int argc, char** argv, const char* prefix) {
  size_t length = std::strlen(prefix);
  for (int i = 1; i < argc; ++i) {
    if (!std::strncmp(argv[i], prefix, length)) return argv[i] + length;
  }
  return "";
}

int test_trace_hash(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  auto& h = bench.h;
  Checker& checker = h.checker;
  int default_scalars = options.jobs ? options.jobs : 64;

  // The control list comes from the elaborated design (dv/sca/trace_signals.py)
  std::string control_file = path_option(argc, argv, "+control=");
  std::vector<std::vector<ControlField>> per_core;
  std::string error;
  bool bound = load_control_fields(h.context(), control_file, 4, per_core, error);
  if (!checker.check(bound, "control list bound to the model: " + error)) {
    return bench.finish();
  }
  ControlHash<Top> hash;
  size_t data_fields = 0;
  for (const auto& fields : per_core) {
    for (const ControlField& field : fields) {
      hash.internal.push_back(field);
      data_fields += field.data;
    }
  }
  std::printf("     control hash: block ports and %zu fields in 4 cores (%zu data fields left out)\n",
              hash.internal.size() - data_fields, data_fields);
  h.after_edge.push_back([&](const Top& top, uint64_t) { hash.sample(top); });

  // Curves named by +curves=, B-233 when none is named
  std::string list = path_option(argc, argv, "+curves=");
  if (list.empty()) list = "b233";
  const std::pair<const char*, uint8_t> kCurves[] = {{"p256", kCurveP256}, {"p224", kCurveP224}, {"b233", kCurveB233}, {"b283", kCurveB283}};
  for (const auto& [name, id] : kCurves) {
    if (list.find(name) == std::string::npos) continue;
    std::string count = path_option(argc, argv, (std::string("+runs_") + name + "=").c_str());
    int scalars = count.empty() ? default_scalars : std::atoi(count.c_str());
    const Curve& curve = bench.curve(id);
    Affine point = curve.mul_generator(Bn(0x2cc));
    std::set<uint64_t> hashes;
    std::vector<uint64_t> first_fields;
    uint64_t first_cycles = 0;
    bool equal_length = true;
    int completed = 0;
    for (int run = 0; run < scalars; ++run) {
      // Every run starts from reset with the same bus timing and entropy words
      h.reseed(options.seed);
      h.reset();
      bench.engine.forget_all();
      bench.next_tag = 0x100;
      bench.standard_setup(1, 1);
      Bn k = run == 0 ? Bn(1) : run == 1 ? bn_sub(curve.order(), Bn(1)) : bench.random.nonzero_below(curve.order());
      int index = bench.engine.submit(0, bench.point_mul(0, id, point, k));
      hash.start();
      bench.engine.doorbell(0);
      bench.engine.wait_all(2000000, 1024);
      hash.stop();
      std::printf("     %s run %d: hash %016llx over %llu cycles\n", name, run,
                  static_cast<unsigned long long>(hash.value()), static_cast<unsigned long long>(hash.cycles()));
      // A job that is not built ends the same way every time, so its hashes say nothing
      if (!checker.check(bench.engine.jobs[index].record.status == uint8_t(Status::kOk),
                         curve.name() + " run " + std::to_string(run) + " ends OK")) {
        break;
      }
      ++completed;
      hashes.insert(hash.value());
      if (run == 0) first_cycles = hash.cycles(), first_fields = hash.field_values;
      int named = 0;
      for (size_t i = 0; i < first_fields.size() && named < 8; ++i) {
        if (first_fields[i] == hash.field_values[i]) continue;
        std::printf("     %s run %d differs from run 0 in %s\n", name, run, hash.internal[i].name.c_str());
        ++named;
      }
      equal_length &= hash.cycles() == first_cycles;
    }
    checker.check(completed == scalars, curve.name() + ": every run completed with OK");
    checker.check(equal_length, curve.name() + ": every run takes the same number of cycles (" +
                                    std::to_string(first_cycles) + ")");
    checker.check(hashes.size() == 1, curve.name() + ": control-trace hash equal over " + std::to_string(completed) +
                                          " scalars (" + std::to_string(hashes.size()) + " distinct)");
  }
  return bench.finish();
}

}  // namespace ipk
