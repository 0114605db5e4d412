// A signature whose first attempt gives s = 0 is drawn again, with a key loaded into a slot
#include <functional>
#include <vector>

#include "bench.h"
#include "entropy_script.h"

namespace ipk {

namespace {

constexpr uint8_t kRedrawCurve = kCurveB233;
constexpr int kKeySlot = 5;

struct RunResult {
  uint64_t load_cycles = 0;
  uint64_t plain_cycles = 0;
  uint64_t redraw_cycles = 0;
  uint64_t plain_words = 0;
  uint64_t redraw_words = 0;
};

// One run from reset: KEY_LOAD of d into the slot, a plain signature, then a signature whose
// digest makes s of the first attempt zero
RunResult run(TopBench& bench, EntropyScript& script, CoreSpans& spans, const ModelAccess& access, const Bn& d,
              const std::string& name) {
  auto& h = bench.h;
  Checker& checker = h.checker;
  Engine<Top>& engine = bench.engine;
  const Curve& curve = bench.curve(kRedrawCurve);
  const Bn& n = curve.order();
  int wn = curve.order_words();
  int bits = bench.digest_bits(kRedrawCurve);
  RunResult result;

  engine.forget_all();
  script.restart(h);
  h.reset();
  bench.standard_setup(1, 1);
  spans.spans.clear();

  engine.submit(0, bench.key_load(0, kRedrawCurve, kKeySlot, d, IPK_DESC_FLAG_USAGE_SIGN));
  engine.doorbell(0);
  engine.wait_all(400000);
  checker.check(h.read(IPK_KEY_META(kKeySlot)) == engine.slots[kKeySlot].meta(), name + ": slot metadata after KEY_LOAD");
  if (checker.check(spans.spans.size() == 1, name + ": KEY_LOAD ran on one core")) result.load_cycles = spans.spans[0].cycles;
  Affine q = curve.mul_generator(d);

  // Each signature: settle the port, name the words its core will take, predict r and s
  auto sign = [&](const Bn& digest, bool redraw, uint64_t& cycles, uint64_t& words) -> SignDraws {
    settle_entropy(h);
    uint64_t before = script.accepted(h);
    checker.check(before % 2 == 1, name + ": a settled port holds a first half");
    SignDraws draws = predict_sign_draws(curve, d, digest, bits, script.core_words(h));
    spans.spans.clear();
    int job = engine.submit(0, bench.sign(0, kRedrawCurve, digest, bits, Bn(0), kKeySlot));
    Prediction& prediction = engine.jobs[job].prediction;
    checker.check(prediction.status == Status::kOk && prediction.check == ResultCheck::kSignature,
                  name + ": model predicts a signature checked against the slot's Q");
    if (draws.finished) {
      prediction.check = ResultCheck::kExact;
      prediction.result = draws.r.words(wn);
      Words s_words = draws.s.words(wn);
      prediction.result.insert(prediction.result.end(), s_words.begin(), s_words.end());
    }
    engine.doorbell(0);
    engine.wait_all(redraw ? 400000 : 200000);

    const JobEntry& entry = engine.jobs[job];
    std::vector<uint64_t> written = h.memory.get(entry.descriptor.result_addr, 2 * wn);
    Bn r = Bn::from_words(Words(written.begin(), written.begin() + wn));
    Bn s = Bn::from_words(Words(written.begin() + wn, written.end()));
    checker.check(entry.record.status == IPK_STATUS_OK, name + ": signature OK");
    checker.check(openssl_verify(curve, digest, bits, r, s, q) == 1, name + ": OpenSSL accepts the signature");
    if (!draws.attempts.empty() && r == draws.attempts[0].r && draws.attempts.size() > 1) {
      checker.note(name + ": r is that of the first attempt, so the engine did not draw again");
    }
    if (checker.check(spans.spans.size() == 1, name + ": the signature ran on one core")) {
      cycles = spans.spans[0].cycles;
      check_core_zeroized(h, access, spans.spans[0].core, name + ": after the signature");
    }

    settle_entropy(h);
    uint64_t taken = script.accepted(h) - before;
    words = taken / 2;
    checker.check(taken % 2 == 0 && words == draws.words,
                  name + ": random words taken " + std::to_string(words) + ", predicted " + std::to_string(draws.words));
    return draws;
  };

  Bn digest = bench.random.bits(bits);
  SignDraws plain = sign(digest, false, result.plain_cycles, result.plain_words);
  checker.check(plain.finished && plain.attempts.size() == 1, name + ": plain signature in one attempt");

  // The next job's first attempt, with any digest, gives r; e = -r d mod n then makes s zero
  settle_entropy(h);
  SignDraws first = predict_sign_draws(curve, d, Bn(1), bits, script.core_words(h), 1);
  Bn e = bn_mod(bn_sub(n, bn_mod_mul(first.attempts[0].r, d, n)), n);
  Bn zeroing;
  BN_lshift(zeroing.get(), e.get(), bits - curve.order_bits());
  SignDraws redraw = sign(zeroing, true, result.redraw_cycles, result.redraw_words);
  checker.check(redraw.attempts.size() == 2 && redraw.attempts[0].s.is_zero() && redraw.finished,
                name + ": model draws again after s = 0 and finishes in the second attempt");
  std::printf("     %s: KEY_LOAD %llu, signature %llu cycles and %llu words, redraw %llu cycles and %llu words\n",
              name.c_str(), static_cast<unsigned long long>(result.load_cycles),
              static_cast<unsigned long long>(result.plain_cycles), static_cast<unsigned long long>(result.plain_words),
              static_cast<unsigned long long>(result.redraw_cycles),
              static_cast<unsigned long long>(result.redraw_words));
  return result;
}

}  // namespace

// Two runs from reset on the same entropy words with different keys. The redraw waits only on
// random words, so both runs take the same cycles for each job.
int test_sign_redraw(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  auto& h = bench.h;
  Checker& checker = h.checker;
  ModelAccess access(h.context());
  CoreSpans spans(h, access);
  EntropyScript script(options.seed ^ 0x7265647261770000ull);
  const Curve& curve = bench.curve(kRedrawCurve);

  Bn first_key = bench.random.nonzero_below(curve.order());
  Bn second_key = bench.random.nonzero_below(curve.order());
  h.reseed(options.seed);
  RunResult first = run(bench, script, spans, access, first_key, "run 1");
  h.reseed(options.seed);
  RunResult second = run(bench, script, spans, access, second_key, "run 2");

  checker.check(first.load_cycles == second.load_cycles, "KEY_LOAD cycles equal for both keys");
  checker.check(first.plain_cycles == second.plain_cycles, "signature cycles equal for both keys");
  checker.check(first.redraw_cycles == second.redraw_cycles, "redraw cycles equal for both keys");
  checker.check(first.redraw_cycles > first.plain_cycles && first.redraw_cycles < 2 * first.plain_cycles,
                "a redraw adds one attempt, less than a whole signature");
  return bench.finish();
}

}  // namespace ipk
