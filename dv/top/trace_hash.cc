// Control-trace hash of a point multiplication repeated with 64 scalars, three points and the same entropy words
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

namespace {

uint64_t lowest(const std::set<uint64_t>& values) { return values.empty() ? 0 : *values.begin(); }

}  // namespace

int test_trace_hash(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  auto& h = bench.h;
  Checker& checker = h.checker;
  int default_scalars = options.jobs ? options.jobs : 64;

  // The control list comes from the elaborated design (dv/sca/trace_signals.py)
  std::string control_file = path_option(argc, argv, "+control=");
  std::vector<std::vector<ControlField>> per_core;
  std::string error;
  bool bound = load_control_fields(h.context(), control_file, kCores, per_core, error);
  if (!checker.check(bound, "control list bound to the model: " + error)) {
    return bench.finish();
  }
  ControlHash<Top> core_hash[kCores];
  ControlHash<Top> port_hash;
  port_hash.block_ports = true;
  PublicVariable busy[kCores];
  size_t data_fields = 0;
  for (int core = 0; core < kCores; ++core) {
    core_hash[core].internal = per_core[core];
    for (const ControlField& field : per_core[core]) data_fields += field.data;
    busy[core] = find_variable(h.context(), model_scope("ipk_top", core_scope(core, "u_proto")), "busy_o");
    if (!checker.check(busy[core].found(), "busy_o of core " + std::to_string(core) + " is public")) {
      return bench.finish();
    }
  }
  std::printf("     control hash: block ports and %zu fields a core (%zu data fields left out)\n",
              per_core[0].size() - data_fields / kCores, data_fields / kCores);

  // Busy cycles of each core and the order in which the cores started
  uint64_t busy_cycles[kCores] = {};
  bool was_busy[kCores] = {};
  std::vector<int> started;
  int spans[kCores] = {};
  h.after_edge.push_back([&](const Top& top, uint64_t) {
    port_hash.sample(top);
    for (int core = 0; core < kCores; ++core) {
      core_hash[core].sample(top);
      bool now = busy[core].field(0, 1);
      if (now && !was_busy[core]) started.push_back(core), ++spans[core];
      busy_cycles[core] += now;
      was_busy[core] = now;
    }
  });

  // Curves named by +curves=, B-233 when none is named
  std::string list = path_option(argc, argv, "+curves=");
  if (list.empty()) list = "b233";
  const std::pair<const char*, uint8_t> kCurves[] = {
      {"p256", kCurveP256}, {"p224", kCurveP224}, {"b233", kCurveB233}, {"b283", kCurveB283}, {"ed25519", kCurveEd25519}};
  for (const auto& [name, id] : kCurves) {
    if (list.find(name) == std::string::npos) continue;
    std::string count = path_option(argc, argv, (std::string("+runs_") + name + "=").c_str());
    int scalars = count.empty() ? default_scalars : std::atoi(count.c_str());
    const Curve& curve = bench.curve(id);
    // The point changes with the run too, because the control trace may depend on neither
    std::vector<Affine> points = {curve.mul_generator(Bn(0x2cc))};
    for (int i = 0; i < 2; ++i) points.push_back(curve.mul_generator(bench.random.nonzero_below(curve.order())));
    std::vector<Bn> scalar_list;
    for (int run = 0; run < scalars; ++run) {
      scalar_list.push_back(run == 0   ? Bn(1)
                            : run == 1 ? bn_sub(curve.order(), Bn(1))
                                       : bench.random.nonzero_below(curve.order()));
    }

    // Four jobs a batch, one on each core. Scalar i runs in batch i mod batches, so that
    // 1 and n - 1 land on the same core.
    int batches = (scalars + kCores - 1) / kCores;
    std::set<uint64_t> port_values;
    std::set<uint64_t> batch_cycles;
    std::set<uint64_t> core_values[kCores];
    std::set<uint64_t> core_cycles[kCores];
    std::vector<uint64_t> first_fields[kCores];
    int completed = 0;
    bool spread = true;
    for (int batch = 0; batch < batches; ++batch) {
      // Every batch starts from reset with the same bus timing and entropy words
      h.reseed(options.seed);
      h.reset();
      bench.engine.forget_all();
      bench.next_tag = 0x100;
      bench.standard_setup(1, 1);
      std::vector<int> runs;
      std::vector<int> indices;
      for (int run = batch; run < scalars; run += batches) {
        runs.push_back(run);
        indices.push_back(bench.engine.submit(0, bench.point_mul(0, id, points[run % points.size()], scalar_list[run])));
      }
      started.clear();
      for (int core = 0; core < kCores; ++core) busy_cycles[core] = 0, spans[core] = 0, was_busy[core] = false;
      for (auto& hash : core_hash) hash.start();
      port_hash.start();
      bench.engine.doorbell(0);
      bench.engine.wait_all(4000000, 1024);
      for (auto& hash : core_hash) hash.stop();
      port_hash.stop();

      // A job that is not built ends the same way every time, so its hashes say nothing
      bool all_ok = true;
      for (size_t job = 0; job < indices.size(); ++job) {
        all_ok &= checker.check(bench.engine.jobs[indices[job]].record.status == uint8_t(Status::kOk),
                                curve.name() + " run " + std::to_string(runs[job]) + " ends OK");
      }
      if (!all_ok) break;
      completed += static_cast<int>(runs.size());

      // Jobs of one ring are dispatched in order, so job j ran on the j-th core to start
      bool one_each = started.size() == runs.size();
      for (int core = 0; core < kCores; ++core) one_each &= spans[core] <= 1;
      spread &= one_each;
      std::printf("     %s batch %d: %llu cycles, ports %016llx\n", name, batch,
                  static_cast<unsigned long long>(port_hash.cycles()), static_cast<unsigned long long>(port_hash.value()));
      for (size_t job = 0; job < started.size() && job < runs.size(); ++job) {
        int core = started[job];
        std::printf("       run %d on core %d: hash %016llx, %llu cycles busy\n", runs[job], core,
                    static_cast<unsigned long long>(core_hash[core].value()),
                    static_cast<unsigned long long>(busy_cycles[core]));
      }
      port_values.insert(port_hash.value());
      batch_cycles.insert(port_hash.cycles());
      for (int core = 0; core < kCores; ++core) {
        core_values[core].insert(core_hash[core].value());
        core_cycles[core].insert(busy_cycles[core]);
        if (batch == 0) {
          first_fields[core] = core_hash[core].field_values;
          continue;
        }
        int named = 0;
        for (size_t i = 0; i < first_fields[core].size() && named < 8; ++i) {
          if (first_fields[core][i] == core_hash[core].field_values[i]) continue;
          std::printf("       core %d differs from batch 0 in %s\n", core, core_hash[core].internal[i].name.c_str());
          ++named;
        }
      }
    }
    checker.check(completed == scalars, curve.name() + ": every run completed with OK");
    checker.check(spread, curve.name() + ": each job of a batch ran alone on its own core");
    checker.check(batch_cycles.size() == 1,
                  curve.name() + ": every batch takes the same number of cycles (" + std::to_string(lowest(batch_cycles)) + ")");
    checker.check(port_values.size() == 1, curve.name() + ": block port hash equal over " + std::to_string(batches) +
                                               " batches (" + std::to_string(port_values.size()) + " distinct)");
    for (int core = 0; core < kCores; ++core) {
      std::string which = curve.name() + " core " + std::to_string(core);
      checker.check(core_cycles[core].size() == 1, which + ": the same busy time in every batch (" +
                                                       std::to_string(lowest(core_cycles[core])) + " cycles)");
      checker.check(core_values[core].size() == 1, which + ": control-trace hash equal over " + std::to_string(batches) +
                                                       " batches (" + std::to_string(core_values[core].size()) + " distinct)");
    }
  }
  return bench.finish();
}

}  // namespace ipk
