// Bit flips in protected registers and in the register file in the middle of a job
#include "bench.h"

namespace ipk {

namespace {

// One flip: the variable, which element and bit, how long after the core starts, and whether
// the flip must land while the curve set-up runs
struct FaultSite {
  std::string label;
  std::string scope;
  std::string variable;
  size_t element;
  uint32_t bit;
  uint64_t delay;
  bool in_setup = false;
};

// setup_q of ipk_proto_setup keeps its state enum in its top three bits
constexpr uint32_t kSetupStateBits = 3;
const char* const kSetupStates[] = {"idle", "config", "const", "derive", "wait"};

// A parity error reaches the controller in the next cycle, which stops the job, and the set-up
// follows its abort. The derivation itself runs for hundreds of cycles, so a set-up still busy
// after this bound was not stopped by the parity error but ran on to a later check.
constexpr uint64_t kParityStop = 8;

class FaultBench {
 public:
  FaultBench(int argc, char** argv, const Options& options)
      : bench(argc, argv, options.seed), access(bench.h.context()), cores(bench.h, access) {
    bench.h.after_edge.push_back([this](const Top&, uint64_t) { edge(); });
  }

  TopBench bench;
  ModelAccess access;
  CoreMonitor cores;

  // Submits one job on ring 0 and returns the core that starts it, or -1
  int start(const Descriptor& d, int& job) {
    job = bench.engine.submit(0, d);
    bench.engine.doorbell(0);
    int core = -1;
    bench.h.wait_until(
        [&] {
          for (int c = 0; c < kCores; ++c) {
            if (cores.busy(c)) core = c;
          }
          return core >= 0;
        },
        20000, "a core starts the job");
    return core;
  }

  // Arms a flip that happens delay cycles from now, right after a rising edge, if the core
  // still runs its job then. The design's own assertions check invariants that a flip breaks
  // on purpose, so they are off from the flip until the faulted job's record is seen.
  void arm(int core, const ModelVariable& variable, size_t element, uint32_t bit, uint64_t delay) {
    core_ = core;
    setup_ = access.find(core_scope(core, "u_proto.u_setup"), "setup_q");
    bench.h.checker.check(bool(setup_), "core " + std::to_string(core) + ": set-up state is public");
    target_ = variable;
    element_ = element;
    bit_ = bit;
    flip_at_ = bench.h.cycle() + delay;
    setup_stop_ = 0;
    watch_setup_ = false;
    flipped_ = false;
    armed_ = true;
  }
  void disarm() {
    armed_ = false;
    bench.h.checks_on(true);
  }
  bool flipped() const { return flipped_; }
  uint64_t flip_cycle() const { return flip_cycle_; }
  uint32_t setup_state_at_flip() const { return setup_state_; }
  // First cycle after a flip inside the set-up in which the set-up was idle again, 0 if never
  uint64_t setup_stop_cycle() const { return setup_stop_; }

  // Jobs on every core until the given core has run one that passes. A parity error that is
  // still present when done is taken ends the next job with FAULT, as the core document
  // allows, so one FAULT is accepted in the first round and then the core must pass.
  void check_core_recovers(int core, const std::string& where) {
    bool passed = false;
    int kept_faults = 0;
    for (int round = 0; round < 4 && !passed; ++round) {
      cores.clear();
      std::vector<int> round_jobs;
      for (int i = 0; i < kCores; ++i) {
        auto c = bench.signed_case(kCurveP224);
        int job = bench.engine.submit(0, bench.verify(0, kCurveP224, c.digest, c.bits, c.signature.r, c.signature.s, c.q));
        bench.h.checker.check(bench.engine.jobs[job].prediction.status == Status::kOk, where + ": follow-up job valid");
        if (round == 0) bench.engine.jobs[job].prediction.also.insert(Status::kFault);
        round_jobs.push_back(job);
      }
      bench.engine.doorbell(0);
      bench.engine.wait_all(600000);
      bool all_ok = true;
      for (int job : round_jobs) {
        bool ok = bench.engine.jobs[job].record.status == IPK_STATUS_OK;
        all_ok &= ok;
        kept_faults += !ok;
      }
      passed = all_ok && cores.seen(core);
    }
    if (kept_faults) std::printf("     %s: %d later job ended FAULT first\n", where.c_str(), kept_faults);
    bench.h.checker.check(kept_faults <= 1, where + ": at most the next job ends FAULT");
    bench.h.checker.check(passed, where + ": core " + std::to_string(core) + " passes a later job");
  }

 private:
  uint32_t setup_state() const {
    uint32_t state = 0;
    for (uint32_t i = 0; setup_ && i < kSetupStateBits; ++i) {
      state |= uint32_t(setup_.bit(0, setup_.bits - kSetupStateBits + i)) << i;
    }
    return state;
  }

  void edge() {
    if (watch_setup_ && setup_state() == 0) {
      setup_stop_ = bench.h.cycle();
      watch_setup_ = false;
    }
    if (!armed_ || !target_ || flipped_ || bench.h.cycle() + 1 < flip_at_) return;
    armed_ = false;
    if (!cores.busy(core_)) return;
    bench.h.checks_on(false);
    setup_state_ = setup_state();
    flip_cycle_ = bench.h.cycle();
    target_.flip(element_, bit_);
    flipped_ = true;
    watch_setup_ = setup_state_ != 0;
  }

  int core_ = 0;
  bool armed_ = false;
  ModelVariable target_;
  size_t element_ = 0;
  uint32_t bit_ = 0;
  uint64_t flip_at_ = 0;
  bool flipped_ = true;
  ModelVariable setup_;
  uint32_t setup_state_ = 0;
  uint64_t flip_cycle_ = 0;
  bool watch_setup_ = false;
  uint64_t setup_stop_ = 0;
};

// Runs one job with a flip in the core that takes it, and expects FAULT with nothing written
void run_fault(FaultBench& fb, const Descriptor& d, const FaultSite& site) {
  TopBench& bench = fb.bench;
  Checker& checker = bench.h.checker;
  std::string where = site.label;
  int job = 0;
  int core = fb.start(d, job);
  if (core < 0) return;
  uint64_t started = bench.h.cycle();
  ModelVariable variable = fb.access.find(core_scope(core, site.scope), site.variable);
  if (!checker.check(bool(variable), where + ": " + variable.name + " is public")) return;
  checker.check(site.bit < variable.bits && site.element < variable.elements, where + ": bit inside the register");

  bench.engine.jobs[job].prediction.status = Status::kFault;
  bench.engine.jobs[job].prediction.also.clear();
  fb.arm(core, variable, site.element, site.bit, site.delay);
  bench.engine.wait_all(400000, 64);
  fb.disarm();
  checker.check(fb.flipped(), where + ": flip made while the job ran");
  uint32_t state = fb.setup_state_at_flip();
  if (fb.flipped()) {
    std::printf("     %s on core %d: flip %llu cycles after start, set-up %s\n", where.c_str(), core,
                static_cast<unsigned long long>(fb.flip_cycle() - started),
                state < std::size(kSetupStates) ? kSetupStates[state] : "invalid");
  }
  if (site.in_setup && checker.check(fb.flipped() && state != 0, where + ": flip made while the set-up ran")) {
    uint64_t stop = fb.setup_stop_cycle();
    std::printf("     %s on core %d: set-up idle %llu cycles after the flip\n", where.c_str(), core,
                static_cast<unsigned long long>(stop ? stop - fb.flip_cycle() : 0));
    checker.check(stop != 0 && stop - fb.flip_cycle() <= kParityStop,
                  where + ": the parity error stops the set-up within " + std::to_string(kParityStop) + " cycles");
  }
  JobEntry& entry = bench.engine.jobs[job];
  std::printf("     %s on core %d: status 0x%02x\n", where.c_str(), core, entry.record.status);
  check_core_zeroized(bench.h, fb.access, core, where);
  fb.check_core_recovers(core, where);
}

// A core left failing by one case would fail the next case too, so the block starts again
void restart(TopBench& bench) {
  bench.h.reset();
  bench.engine.forget_all();
  bench.standard_setup(1, 1);
}

// A P-256 verification spends about 8,000 cycles in set-up and the inversion of s, then some
// 60,000 in the joint multiplication, so these delays place a flip in one phase
constexpr uint64_t kSetup = 60;
constexpr uint64_t kInversion = 3000;
constexpr uint64_t kJoint = 15000;

// A loaded secp128r1 set-up starts deriving its constants some 15 cycles after the core starts
// and still derives 400 cycles later, so a flip at 200 lands inside the derivation.
// curve_mode_t packs edwards, pentanomial, k3, k2, k1, m (ten bits each), words_n, words_p and
// field_mode from bit 0 up, so bit 46 is the low bit of words_p and bit 50 that of field_mode.
constexpr uint64_t kLoadedDerive = 200;
constexpr uint32_t kModeWordsP = 46;
constexpr uint32_t kModeField = 50;

// Verifications on a curve loaded from a staged table, whose set-up derives the constants
void loaded_verify_faults(FaultBench& fb, const Curve& curve, const std::vector<FaultSite>& sites) {
  TopBench& bench = fb.bench;
  const Bn& n = curve.order();
  int bits = ((curve.order_bits() + 7) / 8) * 8;
  for (const FaultSite& site : sites) {
    int failed = bench.h.checker.failed();
    uint64_t table = bench.place_table(0, curve);
    Bn d = bench.random.nonzero_below(n);
    Affine q = curve.mul_generator(d);
    Bn digest = bench.random.bits(bits);
    Signature signature = openssl_sign(curve, d, bench.random.nonzero_below(n), digest, bits);
    FaultSite placed = site;
    placed.label = "loaded " + curve.name() + " " + site.label;
    run_fault(fb, bench.verify_loaded(0, curve, table, digest, bits, signature.r, signature.s, q), placed);
    if (bench.h.checker.failed() != failed) restart(bench);
  }
}

// P-256 verifications, then verifications on a loaded secp128r1 for the sites that need a loaded
// set-up
int run_verify_faults(int argc, char** argv, const Options& options, const std::vector<FaultSite>& sites,
                      const std::vector<FaultSite>& loaded_sites = {}) {
  FaultBench fb(argc, argv, options);
  TopBench& bench = fb.bench;
  bench.h.reset();
  bench.standard_setup(1, 1);
  for (const FaultSite& site : sites) {
    auto c = bench.signed_case(kCurveP256);
    int failed = bench.h.checker.failed();
    run_fault(fb, bench.verify(0, kCurveP256, c.digest, c.bits, c.signature.r, c.signature.s, c.q), site);
    if (bench.h.checker.failed() != failed) restart(bench);
  }
  if (!loaded_sites.empty()) loaded_verify_faults(fb, Curve::named("secp128r1"), loaded_sites);
  return bench.finish();
}

int run_secret_faults(int argc, char** argv, const Options& options, uint8_t id, uint64_t delay,
                      const std::vector<FaultSite>& sites) {
  FaultBench fb(argc, argv, options);
  TopBench& bench = fb.bench;
  bench.h.reset();
  bench.standard_setup(1, 1);
  const Curve& curve = bench.curve(id);
  for (const FaultSite& site : sites) {
    int failed = bench.h.checker.failed();
    FaultSite placed = site;
    placed.delay = delay;
    Affine p = curve.mul_generator(bench.random.nonzero_below(curve.order()));
    Bn k = bench.random.nonzero_below(curve.order());
    Descriptor d = site.label.rfind("ECDH", 0) == 0 ? bench.ecdh(0, id, p, k) : bench.point_mul(0, id, p, k);
    placed.label = curve.name() + " " + site.label;
    run_fault(fb, d, placed);
    if (bench.h.checker.failed() != failed) restart(bench);
  }
  return bench.finish();
}

}  // namespace

// Verification on P-256 with a flip in the sequencer, and a register-file word that the result
// check must catch. b R mod p (r2) is flipped after Q has passed its check, so the sum and the
// result check no longer work on one curve and the result fails its check except with
// negligible probability.
int test_fault(int argc, char** argv, const Options& options) {
  return run_verify_faults(argc, argv, options,
                           {
                               {"sequencer call state", "u_seq", "call_q", 0, 0, kJoint},
                               {"sequencer PC", "u_seq", "pc_q", 0, 2, kJoint},
                               {"return stack entry", "u_seq", "stack_q", 1, 3, kJoint},
                               {"return stack pointer", "u_seq", "stack_ptr_q", 0, 0, kInversion},
                               {"loop counter c0", "u_seq", "counter_q", 0, 1, kJoint},
                               {"loop counter c3", "u_seq", "counter_q", 3, 0, kInversion},
                               {"register-file word b R mod p", "u_rf", "storage", 2 * 9 + 1, 17, kJoint},
                           });
}

// The same with a flip in ipk_proto's controller, set-up, copy engine and bank state, in the
// scalar register's inversion exponent and word select, and in the check unit. A loaded curve's
// set-up then gets flips in the derivation's registered mode.
int test_fault_proto(int argc, char** argv, const Options& options) {
  return run_verify_faults(
      argc, argv, options,
      {
          {"controller state", "u_proto", "ctrl_q", 0, 0, kJoint},
          {"set-up state", "u_proto.u_setup", "setup_q", 0, 1, kSetup},
          {"set-up state when idle", "u_proto.u_setup", "setup_q", 0, 0, kJoint},
          {"copy engine command", "u_proto.u_copy", "cmd_q", 0, 2, kJoint},
          {"copy engine busy", "u_proto.u_copy", "busy_q", 0, 0, kJoint},
          {"bank state", "u_proto.u_stage", "bank_q", 0, 0, kJoint},
          {"inversion exponent", "u_proto.u_scalar", "exponent_n_q", 0, 9, kInversion},
          {"scalar register word select", "u_proto.u_scalar", "ctrl_q", 0, 0, kJoint},
          {"check unit state", "u_chk", "state_q", 0, 0, kJoint},
          {"check unit mode", "u_chk", "mode_q", 0, 0, kJoint},
      },
      {
          {"derivation mode word count", "u_proto.u_setup", "derive_mode_q", 0, kModeWordsP, kLoadedDerive, true},
          {"derivation field mode", "u_proto.u_setup", "derive_mode_q", 0, kModeField, kLoadedDerive, true},
      });
}

// The same on secret-scalar ladders: a flip in the sequencer, and a register-file word that
// makes the result fail its on-curve check before release

// Secret-scalar ladders on P-256, the flip made well inside the ladder, after the blinding
// and randomization draws
int test_fault_secret(int argc, char** argv, const Options& options) {
  return run_secret_faults(argc, argv, options, kCurveP256, 30000,
                           {
                               {"point multiplication: sequencer PC", "u_seq", "pc_q", 0, 1, 0},
                               {"point multiplication: loop counter c0", "u_seq", "counter_q", 0, 2, 0},
                               {"point multiplication: controller state", "u_proto", "ctrl_q", 0, 0, 0},
                               {"point multiplication: register-file word b R mod p", "u_rf", "storage", 2 * 9, 5, 0},
                               {"ECDH: return stack entry", "u_seq", "stack_q", 0, 2, 0},
                           });
}

// The same on the binary ladder of B-233
int test_fault_binary(int argc, char** argv, const Options& options) {
  return run_secret_faults(argc, argv, options, kCurveB233, 6000,
                           {
                               {"point multiplication: sequencer PC", "u_seq", "pc_q", 0, 1, 0},
                               {"point multiplication: loop counter c0", "u_seq", "counter_q", 0, 0, 0},
                               {"ECDH: return stack entry", "u_seq", "stack_q", 0, 2, 0},
                           });
}

}  // namespace ipk
