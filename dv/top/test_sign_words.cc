// Signing on loaded curves whose field and group order take different word counts
#include <algorithm>
#include <functional>
#include <memory>
#include <string>
#include <utility>

#include "bench.h"
#include "curve_builders.h"
#include "entropy_script.h"

namespace ipk {

namespace {

// Odd prime factors below this bound go into the cofactor of a twist
constexpr unsigned kSmallPrimes = 100000;

// Quadratic twist of an OpenSSL curve. Its group has order 2 (q + 1) - h n for a field of q
// elements, and we take the largest prime factor of that as n. No OpenSSL curve of 128 to 576
// bits has wp != wn, but the twists of secp384r1 (n of 385 bits) and of secp160r2 and
// sect131r2 (n of 124 and 111 bits) do. Returns nullptr when the order has no such factor.
std::shared_ptr<Curve> quadratic_twist(const Curve& base, Random& random) {
  BnCtx ctx;
  Bn field_size(0);
  if (base.binary()) {
    BN_set_bit(field_size.get(), base.degree());
  } else {
    field_size = base.field();
  }
  Bn order;
  BN_mul(order.get(), base.cofactor().get(), base.order().get(), ctx.get());
  Bn twist_order = bn_add(field_size, Bn(1));
  BN_lshift1(twist_order.get(), twist_order.get());
  twist_order = bn_sub(twist_order, order);

  // A prime field is twisted by a non-residue c, a binary field of odd degree by a + 1. We
  // try c = -1 first, which keeps a = -3 where the base curve has it.
  Bn a = base.a();
  Bn b = base.b();
  if (base.binary()) {
    if (base.degree() % 2 == 0) return nullptr;
    BN_GF2m_add(a.get(), a.get(), Bn(1).get());
  } else {
    Bn c = bn_sub(base.field(), Bn(1));
    if (BN_kronecker(c.get(), base.field().get(), ctx.get()) != -1) c = Bn(2);
    while (BN_kronecker(c.get(), base.field().get(), ctx.get()) != -1) BN_add_word(c.get(), 1);
    Bn c2 = bn_mod_mul(c, c, base.field());
    a = bn_mod_mul(a, c2, base.field());
    b = bn_mod_mul(b, bn_mod_mul(c2, c, base.field()), base.field());
  }

  Bn n = twist_order;
  Bn cofactor(1);
  for (unsigned factor = 2; factor < kSmallPrimes; ++factor) {
    while (BN_mod_word(n.get(), factor) == 0) {
      BN_div_word(n.get(), factor);
      BN_mul_word(cofactor.get(), factor);
    }
  }
  if (cofactor.bits() > 64 || BN_check_prime(n.get(), ctx.get(), nullptr) != 1) return nullptr;

  std::unique_ptr<EC_GROUP, GroupFree> group(
      base.binary() ? EC_GROUP_new_curve_GF2m(base.field().get(), a.get(), b.get(), ctx.get())
                    : EC_GROUP_new_curve_GFp(base.field().get(), a.get(), b.get(), ctx.get()));
  if (!group) return nullptr;
  PointPtr point(EC_POINT_new(group.get()));
  PointPtr generator(EC_POINT_new(group.get()));
  PointPtr check(EC_POINT_new(group.get()));
  for (int attempt = 0; attempt < 64; ++attempt) {
    Bn x = random.bits(base.degree() - 1);
    if (!EC_POINT_set_compressed_coordinates(group.get(), point.get(), x.get(), 0, ctx.get())) continue;
    EC_POINT_mul(group.get(), generator.get(), nullptr, point.get(), cofactor.get(), ctx.get());
    if (EC_POINT_is_at_infinity(group.get(), generator.get())) continue;

    // n G = O shows that the twist's order is the one computed from the base curve
    EC_POINT_mul(group.get(), check.get(), nullptr, generator.get(), n.get(), ctx.get());
    if (!EC_POINT_is_at_infinity(group.get(), check.get())) return nullptr;
    Affine g;
    EC_POINT_get_affine_coordinates(group.get(), generator.get(), g.x.get(), g.y.get(), ctx.get());
    return Curve::from_parameters(base.binary(), base.field(), a, b, g, n, cofactor);
  }
  return nullptr;
}

// Memory-key signatures on each twist, with a guard after every result block. The model
// checks RESULT_WORDS (2 wn) and has OpenSSL verify r from words [0, wn) and s from
// [wn, 2 wn) against d G.
int sign_on_twists(int argc, char** argv, const Options& options, const std::vector<const char*>& names,
                   int signatures) {
  TopBench bench(argc, argv, options.seed);
  auto& h = bench.h;
  Checker& checker = h.checker;
  h.reset();
  bench.standard_setup(2, 2);

  struct Guard {
    uint64_t address;
    uint64_t pattern;
  };
  std::vector<Guard> guards;
  int ring = 0;
  for (const char* name : names) {
    std::shared_ptr<Curve> twist = quadratic_twist(Curve::named(name), bench.random);
    if (!checker.check(twist != nullptr, std::string("quadratic twist of ") + name + " with a prime n")) continue;
    const Curve& curve = *twist;
    checker.check(curve.field_words() != curve.order_words(), std::string("twist of ") + name + " has wp != wn");
    std::printf("     twist of %s: wp %d, wn %d, n of %d bits, h %s\n", name, curve.field_words(),
                curve.order_words(), curve.order_bits(), curve.cofactor().hex().c_str());
    uint64_t table[2] = {bench.place_table(0, curve), bench.place_table(1, curve)};
    int bits = ((curve.order_bits() + 7) / 8) * 8;
    for (int i = 0; i < signatures; ++i) {
      Bn d = bench.random.nonzero_below(curve.order());
      Descriptor descriptor = bench.sign_loaded(ring, curve, table[ring], bench.random.bits(bits), bits, d);
      uint64_t after = descriptor.result_addr + 8 * 2 * curve.order_words();
      uint64_t guard = bench.engine.allocate(ring, 2);
      checker.check(guard >= after, "guard words follow the result block");
      for (uint64_t at = after; at < guard + 16; at += 8) {
        guards.push_back({at, 0x6775617264000000ull ^ at});
        h.memory.set(at, guards.back().pattern);
      }
      int job = bench.engine.submit(ring, descriptor);
      const Prediction& prediction = bench.engine.jobs[job].prediction;
      checker.check(prediction.status == Status::kOk && prediction.check == ResultCheck::kSignature &&
                        prediction.result_words == 2 * curve.order_words(),
                    std::string("model predicts an OpenSSL-checked signature of 2 wn words on the twist of ") + name);
      ring ^= 1;
    }
  }

  for (int r = 0; r < 2; ++r) bench.engine.doorbell(r);
  bench.engine.wait_all(4000000, 1024);
  int overwritten = 0;
  for (const Guard& guard : guards) overwritten += h.memory.word(guard.address) != guard.pattern;
  checker.check(overwritten == 0, "no word written past a result block (" + std::to_string(overwritten) + " written)");
  return bench.finish();
}

// Words of t and of the masks of the blinded scalar for wu words of n, as the interface
// specification gives them: t of rw = ceil(wu / 2) + 1 words, then 2 (wu + 1 + rw) + ceil(W / 12)
// with W = 64 (wu + 1 + rw)
size_t blinding_mask_words(int wu) {
  int rw = (wu + 1) / 2 + 1;
  int width = 64 * (wu + 1 + rw);
  return static_cast<size_t>(rw + 2 * (wu + 1 + rw) + (width + 11) / 12);
}

// Random words of a point multiplication or ECDH: the seed, on an Edwards ECDH the lambda of
// the ladder that clears the cofactor, the mask of k (wn words), t and the masks, then lambda.
// Each lambda is drawn by rejection from the named words as the model draws it.
size_t multiply_words(const Curve& curve, int wu, bool clear_cofactor, const WordSource& word) {
  size_t next = 1;
  int rejected = 0;
  Bn field_bound = curve.binary() ? Bn(0) : curve.field();
  if (clear_cofactor) {
    Bn lambda = draw_below(word, next, curve.field_words(), curve.degree(), field_bound, 1000, rejected);
    if (lambda.is_zero()) return 0;
  }
  next += curve.order_words() + blinding_mask_words(wu);
  Bn lambda = draw_below(word, next, curve.field_words(), curve.degree(), field_bound, 1000, rejected);
  return lambda.is_zero() ? 0 : next;
}

}  // namespace

// wp = wn + 1 on the twists of secp160r2 and sect131r2 and on a twisted Edwards curve: a
// signature (not on Edwards), a point multiplication and an ECDH with memory keys, each alone
// from named entropy words. The signature must equal the model's draw from those words and the
// other two OpenSSL's result or, on Edwards, the model's. Every job must take as many words as
// its masks need for max(wp, wn) words of n, which differs from wn words, and the mask of k
// must take wn words.
int test_mask_field_words(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  auto& h = bench.h;
  Checker& checker = h.checker;
  EntropyScript script(options.seed ^ 0x6d61736b73000000ull);
  script.restart(h);
  h.reset();
  bench.standard_setup(1, 1);

  // One job alone from a settled port. expected gives the words it must take from the named
  // words, and the count that masks for wn words of n would give, predict may tighten the
  // model's prediction before the job runs.
  using Counts = std::pair<size_t, size_t>;
  auto run = [&](const Descriptor& descriptor, const std::string& what,
                 const std::function<Counts(const WordSource&)>& expected,
                 const std::function<void(Prediction&, const WordSource&)>& predict) {
    settle_entropy(h);
    uint64_t before = script.accepted(h);
    checker.check(before % 2 == 1, what + ": a settled port holds a first half");
    WordSource words = script.core_words(h);
    Counts counts = expected(words);
    size_t want = counts.first;
    int job = bench.engine.submit(0, descriptor);
    Prediction& prediction = bench.engine.jobs[job].prediction;
    checker.check(prediction.status == Status::kOk, what + ": model predicts OK");
    predict(prediction, words);
    bench.engine.doorbell(0);
    bench.engine.wait_all(2000000);
    settle_entropy(h);
    uint64_t taken = script.accepted(h) - before;
    checker.check(bench.engine.jobs[job].done && bench.engine.jobs[job].record.status == IPK_STATUS_OK, what + ": OK");
    checker.check(want != 0 && taken % 2 == 0 && taken / 2 == want,
                  what + ": random words taken " + std::to_string(taken / 2) + ", expected " + std::to_string(want));
    std::printf("     %s: %llu random words taken, %zu expected (%zu with masks for wn words)\n", what.c_str(),
                static_cast<unsigned long long>(taken / 2), want, counts.second);
  };
  auto keep = [](Prediction&, const WordSource&) {};

  // Point multiplication and ECDH, checked against the model's product
  auto multiply_pair = [&](const Curve& curve, uint64_t table, const std::string& label, const Bn& d,
                           const Affine& peer) {
    int wp = curve.field_words();
    int wn = curve.order_words();
    auto exact = [&](Prediction& prediction, const WordSource&) {
      checker.check(prediction.check == ResultCheck::kExact, label + ": model predicts the result exactly");
    };
    auto predict = curve.edwards() ? std::function<void(Prediction&, const WordSource&)>(exact)
                                   : std::function<void(Prediction&, const WordSource&)>(keep);
    for (bool ecdh : {false, true}) {
      bool clear_cofactor = ecdh && curve.edwards();
      auto counts = [&](const WordSource& words) {
        return Counts(multiply_words(curve, std::max(wp, wn), clear_cofactor, words),
                      multiply_words(curve, wn, clear_cofactor, words));
      };
      if (ecdh) {
        run(bench.ecdh_loaded(0, curve, table, peer, d), label + ", ECDH", counts, predict);
      } else {
        run(bench.point_mul_loaded(0, curve, table, peer, d), label + ", POINT_MUL", counts, predict);
      }
    }
  };

  for (const char* name : {"secp160r2", "sect131r2"}) {
    std::shared_ptr<Curve> twist = quadratic_twist(Curve::named(name), bench.random);
    if (!checker.check(twist != nullptr, std::string("quadratic twist of ") + name + " with a prime n")) continue;
    const Curve& curve = *twist;
    int wp = curve.field_words();
    int wn = curve.order_words();
    std::string label = std::string("twist of ") + name;
    checker.check(wp > wn, label + " has wp > wn");
    checker.check(blinding_mask_words(wp) != blinding_mask_words(wn),
                  label + ": masks of max(wp, wn) and of wn words differ in count");
    std::printf("     %s: wp %d, wn %d, n of %d bits, h %s, %zu words of t and masks (%zu for wn)\n", label.c_str(),
                wp, wn, curve.order_bits(), curve.cofactor().hex().c_str(), blinding_mask_words(wp),
                blinding_mask_words(wn));
    uint64_t table = bench.place_table(0, curve);
    int bits = ((curve.order_bits() + 7) / 8) * 8;
    Bn d = bench.random.nonzero_below(curve.order());
    Affine peer = curve.mul_generator(bench.random.nonzero_below(curve.order()));

    // Signature: r and s exactly as the model draws them from the named words
    Bn digest = bench.random.bits(bits);
    run(
        bench.sign_loaded(0, curve, table, digest, bits, d), label + ", ECDSA_SIGN",
        [&](const WordSource& words) {
          SignDraws draws = predict_sign_draws(curve, d, digest, bits, words);
          bool one = draws.finished && draws.attempts.size() == 1;
          checker.check(one, label + ", ECDSA_SIGN: model signs in one attempt");
          // Without a redraw: the seed, k, beta, the mask of k, t and the masks, lambda
          size_t plain = 1 + 3 * static_cast<size_t>(wn) + blinding_mask_words(wp) + static_cast<size_t>(wp);
          checker.check(!one || draws.attempts[0].rejected != 0 || draws.words == plain,
                        label + ", ECDSA_SIGN: model draws t and the masks for max(wp, wn) words");
          size_t narrow = draws.words - blinding_mask_words(wp) + blinding_mask_words(wn);
          return Counts(one ? draws.words : 0, narrow);
        },
        [&](Prediction& prediction, const WordSource& words) {
          SignDraws draws = predict_sign_draws(curve, d, digest, bits, words);
          if (!draws.finished) return;
          prediction.check = ResultCheck::kExact;
          prediction.result = draws.r.words(wn);
          Words s_words = draws.s.words(wn);
          prediction.result.insert(prediction.result.end(), s_words.begin(), s_words.end());
        });

    multiply_pair(curve, table, label, d, peer);
  }

  // Edwards form of y^2 = x^3 + x with p of 150 bits and n of 100 bits, so wp = 3 and wn = 2.
  // Its mask of k must take wn words, one fewer than a field element.
  Random builder(options.seed ^ 0x6d);
  std::shared_ptr<Curve> edwards = builders::edwards_supersingular_short_order(150, 100, builder);
  if (checker.check(edwards && edwards->field_words() == 3 && edwards->order_words() == 2,
                    "a twisted Edwards curve with wp 3 and wn 2")) {
    const Curve& curve = *edwards;
    std::printf("     Edwards a = 2, d = -2: wp 3, wn 2, n of %d bits, h %s\n", curve.order_bits(),
                curve.cofactor().hex().c_str());
    Bn d = bench.random.nonzero_below(curve.order());
    Affine peer = curve.mul_generator(bench.random.nonzero_below(curve.order()));
    multiply_pair(curve, bench.place_table(0, curve), "Edwards with wp > wn", d, peer);
  }
  return bench.finish();
}

// wn = wp + 1: the twist of secp384r1, six field words and seven order words
int test_sign_order_words(int argc, char** argv, const Options& options) {
  return sign_on_twists(argc, argv, options, {"secp384r1"}, 2);
}

// wp = wn + 1: twists of secp160r2 and sect131r2, three field words and two order words
int test_sign_field_words(int argc, char** argv, const Options& options) {
  return sign_on_twists(argc, argv, options, {"secp160r2", "sect131r2"}, 2);
}

}  // namespace ipk
