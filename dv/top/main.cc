// Top-level test runner: +test=NAME selects the test, +seed and +jobs adjust it
#include <cstdio>
#include <map>
#include <string>

#include "bench.h"

namespace ipk {
int test_verify(int argc, char** argv, const Options& options);
int test_verify_ranges(int argc, char** argv, const Options& options);
int test_sum_infinity(int argc, char** argv, const Options& options);
int test_random_mix(int argc, char** argv, const Options& options);
int test_reset(int argc, char** argv, const Options& options);
int test_abort(int argc, char** argv, const Options& options);
int test_result_order(int argc, char** argv, const Options& options);
int test_bounds_bus(int argc, char** argv, const Options& options);
int test_irq(int argc, char** argv, const Options& options);
int test_kp(int argc, char** argv, const Options& options);
int test_kp_thesis(int argc, char** argv, const Options& options);
int test_sign(int argc, char** argv, const Options& options);
int test_ecdh(int argc, char** argv, const Options& options);
int test_keygen_sign(int argc, char** argv, const Options& options);
int test_no_key_leak(int argc, char** argv, const Options& options);
int test_verify_cycles(int argc, char** argv, const Options& options);
int test_fault_proto(int argc, char** argv, const Options& options);
int test_fault_binary(int argc, char** argv, const Options& options);
int test_key_policy(int argc, char** argv, const Options& options);
int test_key_sweep(int argc, char** argv, const Options& options);
int test_abort_secret(int argc, char** argv, const Options& options);
int test_verify_cofactor(int argc, char** argv, const Options& options);
int test_loaded_curves(int argc, char** argv, const Options& options);
int test_curve_switch(int argc, char** argv, const Options& options);
int test_fault(int argc, char** argv, const Options& options);
int test_fault_secret(int argc, char** argv, const Options& options);
int test_bounds_context(int argc, char** argv, const Options& options);
int test_arbitration(int argc, char** argv, const Options& options);
int test_const_time(int argc, char** argv, const Options& options);
int test_keyload(int argc, char** argv, const Options& options);
int test_scalar_edges(int argc, char** argv, const Options& options);
int test_op_errors(int argc, char** argv, const Options& options);
int test_entropy_fail(int argc, char** argv, const Options& options);
int test_curve_change(int argc, char** argv, const Options& options);
int test_ladder_length(int argc, char** argv, const Options& options);
int test_kp_cofactor(int argc, char** argv, const Options& options);
int test_sign_mask(int argc, char** argv, const Options& options);
int test_ladder_slots(int argc, char** argv, const Options& options);
int test_sign_order_words(int argc, char** argv, const Options& options);
int test_sign_field_words(int argc, char** argv, const Options& options);
int test_mask_field_words(int argc, char** argv, const Options& options);
int test_loaded_wide(int argc, char** argv, const Options& options);
int test_loaded_wide_nine(int argc, char** argv, const Options& options);
int test_sign_top_word(int argc, char** argv, const Options& options);
int test_sign_redraw(int argc, char** argv, const Options& options);
int test_sign_redraw_r(int argc, char** argv, const Options& options);
int test_dispatch_idle(int argc, char** argv, const Options& options);
int test_cover_phases(int argc, char** argv, const Options& options);
int test_cover_key_zeroize(int argc, char** argv, const Options& options);
int test_cover_ring(int argc, char** argv, const Options& options);
int test_cover_reset(int argc, char** argv, const Options& options);
int test_cover_words(int argc, char** argv, const Options& options);
int test_cover_window_read(int argc, char** argv, const Options& options);
int test_cover_window_write(int argc, char** argv, const Options& options);
int test_key_zeroize_writer(int argc, char** argv, const Options& options);
int test_key_commit_zeroize(int argc, char** argv, const Options& options);
int test_key_writer_window(int argc, char** argv, const Options& options);
int test_fault_record(int argc, char** argv, const Options& options);
int test_cover_points(int argc, char** argv, const Options& options);
int test_binary_full_words(int argc, char** argv, const Options& options);
int test_edwards_kp(int argc, char** argv, const Options& options);
int test_edwards_ecdh(int argc, char** argv, const Options& options);
int test_edwards_keys(int argc, char** argv, const Options& options);
int test_edwards_eddsa(int argc, char** argv, const Options& options);
int test_edwards_rules(int argc, char** argv, const Options& options);
int test_edwards_loaded(int argc, char** argv, const Options& options);
int test_edwards_loaded_nine(int argc, char** argv, const Options& options);
int test_edwards_curve_change(int argc, char** argv, const Options& options);
int test_edwards_abort(int argc, char** argv, const Options& options);
int test_edwards_entropy(int argc, char** argv, const Options& options);
int test_edwards_cycles(int argc, char** argv, const Options& options);
int test_stage_discard(int argc, char** argv, const Options& options);
int test_reset_entropy_fail(int argc, char** argv, const Options& options);
int test_reset_record(int argc, char** argv, const Options& options);
int test_entropy_late(int argc, char** argv, const Options& options);
int test_reset_enable(int argc, char** argv, const Options& options);
int test_entropy_start(int argc, char** argv, const Options& options);
#ifdef IPK_TRACE_BUILD
int test_trace_hash(int argc, char** argv, const Options& options);
int test_dom(int argc, char** argv, const Options& options);
int test_key_watch(int argc, char** argv, const Options& options);
#endif
}  // namespace ipk

int main(int argc, char** argv) {
  using Test = int (*)(int, char**, const ipk::Options&);
  std::map<std::string, Test> tests = {
      {"verify", ipk::test_verify},
      {"verify-ranges", ipk::test_verify_ranges},
      {"sum-infinity", ipk::test_sum_infinity},
      {"random-mix", ipk::test_random_mix},
      {"reset", ipk::test_reset},
      {"abort", ipk::test_abort},
      {"result-order", ipk::test_result_order},
      {"bounds-bus", ipk::test_bounds_bus},
      {"irq", ipk::test_irq},
      {"no-key-leak", ipk::test_no_key_leak},
      {"verify-cycles", ipk::test_verify_cycles},
      {"kp", ipk::test_kp},
      {"kp-thesis", ipk::test_kp_thesis},
      {"sign", ipk::test_sign},
      {"ecdh", ipk::test_ecdh},
      {"keygen-sign", ipk::test_keygen_sign},
      {"fault-proto", ipk::test_fault_proto},
      {"fault-binary", ipk::test_fault_binary},
      {"key-policy", ipk::test_key_policy},
      {"key-sweep", ipk::test_key_sweep},
      {"abort-secret", ipk::test_abort_secret},
      {"verify-cofactor", ipk::test_verify_cofactor},
      {"loaded-curves", ipk::test_loaded_curves},
      {"curve-switch", ipk::test_curve_switch},
      {"keyload", ipk::test_keyload},
      {"scalar-edges", ipk::test_scalar_edges},
      {"op-errors", ipk::test_op_errors},
      {"entropy-fail", ipk::test_entropy_fail},
      {"curve-change", ipk::test_curve_change},
      {"ladder-length", ipk::test_ladder_length},
      {"kp-cofactor", ipk::test_kp_cofactor},
      {"sign-mask", ipk::test_sign_mask},
      {"ladder-slots", ipk::test_ladder_slots},
      {"fault", ipk::test_fault},
      {"fault-secret", ipk::test_fault_secret},
      {"const-time", ipk::test_const_time},
      {"bounds-context", ipk::test_bounds_context},
      {"arbitration", ipk::test_arbitration},
      {"sign-order-words", ipk::test_sign_order_words},
      {"sign-field-words", ipk::test_sign_field_words},
      {"mask-field-words", ipk::test_mask_field_words},
      {"loaded-wide", ipk::test_loaded_wide},
      {"loaded-wide-nine", ipk::test_loaded_wide_nine},
      {"sign-top-word", ipk::test_sign_top_word},
      {"sign-redraw", ipk::test_sign_redraw},
      {"sign-redraw-r", ipk::test_sign_redraw_r},
      {"dispatch-idle", ipk::test_dispatch_idle},
      {"cover-phases", ipk::test_cover_phases},
      {"cover-key-zeroize", ipk::test_cover_key_zeroize},
      {"cover-ring", ipk::test_cover_ring},
      {"cover-reset", ipk::test_cover_reset},
      {"cover-words", ipk::test_cover_words},
      {"cover-window-read", ipk::test_cover_window_read},
      {"cover-window-write", ipk::test_cover_window_write},
      {"key-zeroize-writer", ipk::test_key_zeroize_writer},
      {"key-commit-zeroize", ipk::test_key_commit_zeroize},
      {"key-writer-window", ipk::test_key_writer_window},
      {"fault-record", ipk::test_fault_record},
      {"cover-points", ipk::test_cover_points},
      {"binary-full-words", ipk::test_binary_full_words},
      {"edwards-kp", ipk::test_edwards_kp},
      {"edwards-ecdh", ipk::test_edwards_ecdh},
      {"edwards-keys", ipk::test_edwards_keys},
      {"edwards-eddsa", ipk::test_edwards_eddsa},
      {"edwards-rules", ipk::test_edwards_rules},
      {"edwards-loaded", ipk::test_edwards_loaded},
      {"edwards-loaded-nine", ipk::test_edwards_loaded_nine},
      {"edwards-curve-change", ipk::test_edwards_curve_change},
      {"edwards-abort", ipk::test_edwards_abort},
      {"edwards-entropy", ipk::test_edwards_entropy},
      {"edwards-cycles", ipk::test_edwards_cycles},
      {"stage-discard", ipk::test_stage_discard},
      {"reset-entropy-fail", ipk::test_reset_entropy_fail},
      {"reset-record", ipk::test_reset_record},
      {"entropy-late", ipk::test_entropy_late},
      {"reset-enable", ipk::test_reset_enable},
      {"entropy-start", ipk::test_entropy_start},
  };

#ifdef IPK_TRACE_BUILD
  tests["trace-hash"] = ipk::test_trace_hash;
  tests["dom"] = ipk::test_dom;
  tests["key-watch"] = ipk::test_key_watch;
#endif
  // Line buffering, so a log cut short by a time-out still shows how far the test got
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  ipk::Options options = ipk::Options::parse(argc, argv);
  auto test = tests.find(options.test);
  if (test == tests.end()) {
    std::printf("unknown test '%s'\n0 passed, 1 failed\n", options.test.c_str());
    return 1;
  }
  std::printf("test %s, seed %llu\n", options.test.c_str(), static_cast<unsigned long long>(options.seed));
  try {
    return test->second(argc, argv, options);
  } catch (const ipk::TestAbort& stop) {
    std::printf("FAIL test stopped: %s\n%d passed, %d failed\n", stop.reason.c_str(), stop.passed, stop.failed);
    return 1;
  }
}
