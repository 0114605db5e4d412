// Loaded prime curves whose field takes more 256-bit chunks than the group order, and a
// signature whose s needs a word at index wp
#include <openssl/err.h>

#include <cstring>
#include <memory>
#include <set>
#include <string>

#include "bench.h"

namespace ipk {

namespace {

Bn bn_mul(const Bn& a, const Bn& b) {
  BnCtx ctx;
  Bn product;
  BN_mul(product.get(), a.get(), b.get(), ctx.get());
  return product;
}

Bn power_of_two(int bits) {
  Bn value(0);
  BN_set_bit(value.get(), bits);
  return value;
}

bool is_prime(const Bn& value) {
  BnCtx ctx;
  return BN_check_prime(value.get(), ctx.get(), nullptr) == 1;
}

// Floor of the square root, by Newton's method from above
Bn integer_sqrt(const Bn& value) {
  if (value.is_zero()) return Bn(0);
  BnCtx ctx;
  Bn root = power_of_two((value.bits() + 1) / 2);
  for (;;) {
    Bn quotient;
    BN_div(quotient.get(), nullptr, value.get(), root.get(), ctx.get());
    Bn next = bn_rshift(bn_add(root, quotient), 1);
    if (next >= root) return root;
    root = next;
  }
}

// A point of the whole group from a random x, or infinity after many misses
Affine random_point(const Curve& curve, Random& random) {
  BnCtx ctx;
  PointPtr point(EC_POINT_new(curve.group()));
  for (int attempt = 0; attempt < 256; ++attempt) {
    Bn x = bn_mod(random.bits(curve.degree()), curve.field());
    if (EC_POINT_set_compressed_coordinates(curve.group(), point.get(), x.get(), attempt & 1, ctx.get())) {
      return curve.to_affine(point.get());
    }
    ERR_clear_error();
  }
  Affine none;
  none.infinity = true;
  return none;
}

// G = h P for a random point P of y^2 = x^3 + b, checked to have order n. Returns nullptr when
// n G is not O, which means the curve does not have h n points.
std::shared_ptr<Curve> with_generator(const Bn& p, const Bn& b, const Bn& n, const Bn& h, Random& random) {
  BnCtx ctx;
  std::unique_ptr<EC_GROUP, GroupFree> group(EC_GROUP_new_curve_GFp(p.get(), Bn(0).get(), b.get(), ctx.get()));
  if (!group) {
    ERR_clear_error();
    return nullptr;
  }
  PointPtr point(EC_POINT_new(group.get()));
  PointPtr generator(EC_POINT_new(group.get()));
  PointPtr check(EC_POINT_new(group.get()));
  for (int attempt = 0; attempt < 64; ++attempt) {
    Bn x = bn_mod(random.bits(p.bits()), p);
    if (!EC_POINT_set_compressed_coordinates(group.get(), point.get(), x.get(), 0, ctx.get())) {
      ERR_clear_error();
      continue;
    }
    EC_POINT_mul(group.get(), generator.get(), nullptr, point.get(), h.get(), ctx.get());
    if (EC_POINT_is_at_infinity(group.get(), generator.get())) continue;
    EC_POINT_mul(group.get(), check.get(), nullptr, generator.get(), n.get(), ctx.get());
    if (!EC_POINT_is_at_infinity(group.get(), check.get())) return nullptr;
    Affine g;
    EC_POINT_get_affine_coordinates(group.get(), generator.get(), g.x.get(), g.y.get(), ctx.get());
    return Curve::from_parameters(false, p, Bn(0), b, g, n, h);
  }
  return nullptr;
}

// y^2 = x^3 + b over a prime p = 2 mod 3 is supersingular with p + 1 points for every b other
// than 0. We draw a prime n of order_bits bits and take the first cofactor h = 6, 12, 18, ...
// for which p = h n - 1 is prime, which makes p = 2 mod 3. The curve y^2 = x^3 + x over
// p = 3 mod 4 has p + 1 points too, but its b is 0, and the table rules refuse that.
std::shared_ptr<Curve> supersingular_curve(Random& random, int order_bits, int field_words) {
  for (int attempt = 0; attempt < 1000; ++attempt) {
    Bn n = random.bits(order_bits);
    BN_set_bit(n.get(), order_bits - 1);
    BN_set_bit(n.get(), 0);
    if (!is_prime(n)) continue;
    for (uint64_t h = 6; h < (uint64_t(1) << 32); h += 6) {
      Bn p = bn_sub(bn_mul(n, Bn(h)), Bn(1));
      int words = (p.bits() + 63) / 64;
      if (words > field_words) break;
      if (words < field_words || !is_prime(p)) continue;
      Bn b = bn_add(bn_mod(random.bits(p.bits()), bn_sub(p, Bn(1))), Bn(1));
      return with_generator(p, b, n, Bn(h), random);
    }
  }
  return nullptr;
}

// p = x^2 + 3 y^2 for a prime p = 1 mod 3, by Cornacchia's algorithm on either root of -3
bool norm_form(const Bn& p, Bn& x, Bn& y) {
  BnCtx ctx;
  Bn minus_three = bn_sub(p, Bn(3));
  BIGNUM* found = BN_mod_sqrt(nullptr, minus_three.get(), p.get(), ctx.get());
  if (!found) {
    ERR_clear_error();
    return false;
  }
  Bn root = Bn::adopt(found);
  Bn bound = integer_sqrt(p);
  for (const Bn& start : {root, bn_sub(p, root)}) {
    Bn a = p;
    Bn b = start;
    while (bound < b) {
      Bn rest = bn_mod(a, b);
      a = b;
      b = rest;
    }
    Bn rest = bn_sub(p, bn_mul(b, b));
    if (BN_is_negative(rest.get()) || BN_mod_word(rest.get(), 3) != 0) continue;
    BN_div_word(rest.get(), 3);
    Bn root_y = integer_sqrt(rest);
    if (bn_mul(root_y, root_y) == rest) {
      x = b;
      y = root_y;
      return true;
    }
  }
  return false;
}

// Ordinary curve y^2 = x^3 + b with p = 1 mod 3 and p drawn from [low, low + 2^span_bits).
// With p = x^2 + 3 y^2 the six curves of this form have p + 1 - t points for t in
// {+-2x, +-(x + 3y), +-(x - 3y)}. We keep an order h n with h in cofactors, n prime of
// order_words words, and find b by checking n G = O on trial curves.
std::shared_ptr<Curve> cube_root_curve(Random& random, const Bn& low, int span_bits,
                                       const std::set<uint64_t>& cofactors, int order_words) {
  Bn high = bn_add(low, power_of_two(span_bits));
  for (int attempt = 0; attempt < 200000; ++attempt) {
    Bn p = bn_add(low, random.bits(span_bits));
    BN_sub_word(p.get(), BN_mod_word(p.get(), 6));
    BN_add_word(p.get(), 1);
    if (p < low || p >= high || !is_prime(p)) continue;
    Bn x;
    Bn y;
    if (!norm_form(p, x, y)) continue;
    Bn three_y = bn_mul(y, Bn(3));
    Bn plus_one = bn_add(p, Bn(1));
    for (const Bn& trace : {bn_add(x, x), bn_add(x, three_y), bn_sub(x, three_y)}) {
      for (const Bn& order : {bn_sub(plus_one, trace), bn_add(plus_one, trace)}) {
        for (uint64_t h : cofactors) {
          if (BN_mod_word(order.get(), h) != 0) continue;
          Bn n = order;
          BN_div_word(n.get(), h);
          if ((n.bits() + 63) / 64 != order_words || !is_prime(n)) continue;
          for (uint64_t b = 1; b < 64; ++b) {
            std::shared_ptr<Curve> curve = with_generator(p, Bn(b), n, Bn(h), random);
            if (curve) return curve;
          }
        }
      }
    }
  }
  return nullptr;
}

struct Guard {
  uint64_t address;
  uint64_t pattern;
};

// Guard words from the end of the result block to the next allocation of the same context
void guard_after(TopBench& bench, int context, const Descriptor& descriptor, uint64_t words,
                 std::vector<Guard>& guards) {
  uint64_t after = descriptor.result_addr + 8 * words;
  uint64_t next = bench.engine.allocate(context, 2);
  bench.h.checker.check(next >= after, "guard words follow the result block");
  for (uint64_t at = after; at < next + 16; at += 8) {
    guards.push_back({at, 0x7769646500000000ull ^ at});
    bench.h.memory.set(at, guards.back().pattern);
  }
}

void check_guards(TopBench& bench, const std::vector<Guard>& guards) {
  int overwritten = 0;
  for (const Guard& guard : guards) overwritten += bench.h.memory.word(guard.address) != guard.pattern;
  bench.h.checker.check(overwritten == 0,
                        "no word written past a result block (" + std::to_string(overwritten) + " written)");
}

struct Named {
  int job;
  std::string what;
};

// One job of each operation with memory scalars, alternating the two contexts. With
// verify_only the secret operations are left out.
void every_operation(TopBench& bench, const Curve& curve, const std::string& name, bool verify_only,
                     std::vector<Guard>& guards, std::vector<Named>& named, int& ring) {
  Random& random = bench.random;
  Checker& checker = bench.h.checker;
  Engine<Top>& engine = bench.engine;
  const Bn& n = curve.order();
  int wp = curve.field_words();
  int wn = curve.order_words();
  uint64_t table[2] = {bench.place_table(0, curve), bench.place_table(1, curve)};
  int bits = ((curve.order_bits() + 7) / 8) * 8;
  auto next = [&] {
    int r = ring;
    ring ^= 1;
    return r;
  };

  Bn d = random.nonzero_below(n);
  Affine q = curve.mul_generator(d);

  // The ladders go first, so that they start together and the verifications share a core
  if (!verify_only) {
    // Point multiplication of a point of the whole group, so the cofactor part is kept
    Affine point = random_point(curve, random);
    checker.check(!point.infinity && curve.on_curve(point), name + ": random point of the whole group");
    checker.check(!curve.mul(n, point).infinity, name + ": the point lies outside the order-n subgroup");
    int r = next();
    Descriptor multiply = bench.point_mul_loaded(r, curve, table[r], point, random.nonzero_below(n));
    guard_after(bench, r, multiply, 2 * wp, guards);
    int job = engine.submit(r, multiply);
    checker.check(engine.jobs[job].prediction.check == ResultCheck::kExact,
                  name + ": OpenSSL predicts the point multiplication");
    named.push_back({job, name + " point multiplication"});

    r = next();
    Descriptor shared = bench.ecdh_loaded(r, curve, table[r], q, random.nonzero_below(n));
    guard_after(bench, r, shared, wp, guards);
    job = engine.submit(r, shared);
    checker.check(engine.jobs[job].prediction.check == ResultCheck::kExact, name + ": OpenSSL predicts ECDH");
    named.push_back({job, name + " ECDH"});

    r = next();
    Descriptor sign = bench.sign_loaded(r, curve, table[r], random.bits(bits), bits, d);
    guard_after(bench, r, sign, 2 * wn, guards);
    job = engine.submit(r, sign);
    const Prediction& prediction = engine.jobs[job].prediction;
    checker.check(prediction.status == Status::kOk && prediction.check == ResultCheck::kSignature &&
                      prediction.result_words == 2 * wn,
                  name + ": model predicts a signature of 2 wn words, checked by OpenSSL against d G");
    named.push_back({job, name + " signature"});
  }

  // Verification of OpenSSL's signature as it is and with s + 1
  Bn digest = random.bits(bits);
  Signature signature = openssl_sign(curve, d, random.nonzero_below(n), digest, bits);
  Bn tampered = bn_mod(bn_add(signature.s, Bn(1)), n);
  for (const Bn& s : {signature.s, tampered}) {
    bool valid = openssl_verify(curve, digest, bits, signature.r, s, q) == 1;
    int r = next();
    int job = engine.submit(r, bench.verify_loaded(r, curve, table[r], digest, bits, signature.r, s, q));
    checker.check(engine.jobs[job].prediction.status == (valid ? Status::kOk : Status::kSigInvalid),
                  name + ": model verdict on a verification equals OpenSSL's (" + (valid ? "valid" : "invalid") + ")");
    named.push_back({job, name + std::string(valid ? " verification" : " tampered verification")});
  }
}

// One line a job, so a failing case can be read from the log
void report(TopBench& bench, const std::vector<Named>& named) {
  for (const Named& entry : named) {
    const JobEntry& job = bench.engine.jobs[entry.job];
    std::string result = "no result";
    uint64_t length = bench.engine.result_length(job.descriptor);
    std::vector<uint64_t> written;
    bool good = true;
    if (job.done && job.record.status == IPK_STATUS_OK && length) {
      std::string why;
      written = bench.h.memory.get(job.descriptor.result_addr, length);
      good = check_result(job.prediction, written, nullptr, why);
      result = good ? "result as predicted" : "result wrong (" + why + ")";
    }
    std::printf("     %s, ring %d index %u: predicted %s, observed %s, %s\n", entry.what.c_str(), job.ring, job.index,
                status_name(job.prediction.status),
                job.done ? status_name(static_cast<Status>(job.record.status)) : "no record", result.c_str());
    if (good) continue;
    auto words = [](const std::vector<uint64_t>& values) {
      std::string text;
      for (size_t i = values.size(); i-- > 0;) {
        char word[20];
        std::snprintf(word, sizeof word, "%016llx", static_cast<unsigned long long>(values[i]));
        text += word;
        if (i) text += "_";
      }
      return text;
    };
    if (!job.prediction.result.empty()) {
      std::printf("       expected block, highest word first: %s\n", words(job.prediction.result).c_str());
    }
    std::printf("       observed block, highest word first: %s\n", words(written).c_str());
  }
}

void describe(const Curve& curve, const std::string& name) {
  std::printf("     %s: wp %d, wn %d, p of %d bits, n of %d bits, h %s, %s compare, %d ladder slots\n", name.c_str(),
              curve.field_words(), curve.order_words(), curve.degree(), curve.order_bits(),
              curve.cofactor().hex().c_str(), curve.field() < bn_mul(curve.order(), Bn(5)) ? "projective" : "affine",
              ladder_slots(curve));
}

bool chunk_gap(const Curve& curve) { return (curve.field_words() + 3) / 4 > (curve.order_words() + 3) / 4; }

std::string option(int argc, char** argv, const char* prefix, const std::string& fallback) {
  size_t length = std::strlen(prefix);
  for (int i = 1; i < argc; ++i) {
    if (!std::strncmp(argv[i], prefix, length)) return argv[i] + length;
  }
  return fallback;
}

// Every operation on loaded curves chosen by name: five field words over a four-word n with
// the affine compare (supersingular, h of 6 or more), five field words over a four-word n
// with the projective compare (h of 4 or less, verification only) and nine field words over
// an eight-word n. +curves= overrides the list.
int loaded_wide(int argc, char** argv, const Options& options, const std::string& list) {
  TopBench bench(argc, argv, options.seed);
  auto& h = bench.h;
  Checker& checker = h.checker;
  h.reset();
  bench.standard_setup(2, 2);
  std::string chosen = "," + option(argc, argv, "+curves=", list) + ",";
  auto wanted = [&](const char* name) { return chosen.find(std::string(",") + name + ",") != std::string::npos; };

  struct Choice {
    std::string name;
    std::shared_ptr<Curve> curve;
    bool verify_only;
  };
  std::vector<Choice> curves;
  if (wanted("five")) curves.push_back({"five-word supersingular", supersingular_curve(bench.random, 256, 5), false});
  if (wanted("five-small-h")) {
    curves.push_back(
        {"five-word small-h", cube_root_curve(bench.random, power_of_two(256), 255, {2, 3, 4}, 4), true});
  }
  if (wanted("nine")) curves.push_back({"nine-word supersingular", supersingular_curve(bench.random, 512, 9), false});
  checker.check(!curves.empty(), "at least one curve chosen");

  std::vector<Guard> guards;
  std::vector<Named> named;
  int ring = 0;
  for (const Choice& choice : curves) {
    if (!checker.check(choice.curve != nullptr, "OpenSSL builds the " + choice.name + " curve")) continue;
    describe(*choice.curve, choice.name);
    checker.check(chunk_gap(*choice.curve), choice.name + ": the field takes more 256-bit chunks than n");
    every_operation(bench, *choice.curve, choice.name, choice.verify_only, guards, named, ring);
  }

  for (int r = 0; r < 2; ++r) bench.engine.doorbell(r);
  bench.engine.wait_all(12000000, 1024);
  report(bench, named);
  check_guards(bench, guards);
  return bench.finish();
}

}  // namespace

int test_loaded_wide(int argc, char** argv, const Options& options) {
  return loaded_wide(argc, argv, options, "five,five-small-h");
}

int test_loaded_wide_nine(int argc, char** argv, const Options& options) {
  return loaded_wide(argc, argv, options, "nine");
}

// Signatures whose s has a nonzero word at index wp. The curve has wp = 2 and a prime group
// order n above 2^128, so wn = 3 and n is the true order of G. Every entropy word is the same
// even 31-bit value, so each candidate of the rejection sampling is the same k below 2^127 and
// is accepted at once, and the mask beta cancels from s. With k known we choose s above 2^128
// and solve s = k^-1 (e + r d) mod n for the memory key d. The expected r and s then come from
// OpenSSL's k G and the choice of s, and OpenSSL verifies the signature against d G.
int test_sign_top_word(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  auto& h = bench.h;
  Checker& checker = h.checker;
  Engine<Top>& engine = bench.engine;
  uint32_t source = (static_cast<uint32_t>(bench.random.word()) & 0x7ffffffe) | 2;
  h.entropy.filter = [source](uint32_t) { return source; };
  h.reset();
  bench.standard_setup(2, 2);

  std::shared_ptr<Curve> built = cube_root_curve(bench.random, bn_sub(power_of_two(128), power_of_two(32)), 32, {1}, 3);
  if (!checker.check(built != nullptr, "OpenSSL builds a curve over a 128-bit p with a prime order above 2^128")) {
    return bench.finish();
  }
  const Curve& curve = *built;
  const Bn& n = curve.order();
  int wp = curve.field_words();
  int wn = curve.order_words();
  describe(curve, "prime order above the field");
  checker.check(wp == 2 && wn == 3 && n >= power_of_two(64 * wp), "wp 2, wn 3 and n above 2^(64 wp)");

  // The nonce: wn random words with the bits from bitlen(n) up cleared
  uint64_t word = uint64_t(source) << 32 | source;
  Bn k = Bn::from_words(Words(wn, word));
  BN_mask_bits(k.get(), curve.order_bits());
  checker.check(!k.is_zero() && k < n, "the first nonce candidate lies in [1, n - 1]");
  Bn r = bn_mod(curve.mul_generator(k).x, n);
  std::printf("     entropy word 0x%08x, k %s, r %s\n", source, k.hex().c_str(), r.hex().c_str());

  uint64_t table[2] = {bench.place_table(0, curve), bench.place_table(1, curve)};
  int bits = ((curve.order_bits() + 7) / 8) * 8;
  Bn top = power_of_two(64 * wp);
  const Bn targets[] = {bn_sub(n, Bn(1)), top, bn_add(top, bench.random.nonzero_below(bn_sub(n, top)))};
  std::vector<Guard> guards;
  std::vector<std::pair<int, Words>> expected;
  int ring = 0;
  for (const Bn& s : targets) {
    Bn digest = bench.random.bits(bits);
    Bn e = truncate_digest(curve, digest, bits);
    Bn d = bn_mod_mul(bn_mod(bn_sub(bn_mod_mul(s, k, n), e), n), bn_mod_inverse(r, n), n);
    if (!checker.check(!d.is_zero(), "key for s = " + s.hex() + " is not 0")) continue;
    Descriptor sign = bench.sign_loaded(ring, curve, table[ring], digest, bits, d);
    guard_after(bench, ring, sign, 2 * wn, guards);
    int job = engine.submit(ring, sign);
    const Prediction& prediction = engine.jobs[job].prediction;
    checker.check(prediction.status == Status::kOk && prediction.check == ResultCheck::kSignature &&
                      prediction.result_words == 2 * wn,
                  "model predicts a signature of 2 wn words, checked by OpenSSL against d G");
    Words words = r.words(wn);
    Words s_words = s.words(wn);
    words.insert(words.end(), s_words.begin(), s_words.end());
    expected.push_back({job, words});
    ring ^= 1;
  }

  for (int c = 0; c < 2; ++c) engine.doorbell(c);
  engine.wait_all(3000000, 512);
  for (const auto& [job, words] : expected) {
    const JobEntry& entry = engine.jobs[job];
    if (entry.record.status != IPK_STATUS_OK) continue;
    Words written = h.memory.get(entry.descriptor.result_addr, words.size());
    std::string which = "signature " + std::to_string(job);
    checker.check(written == words, which + ": r and s equal k G and the chosen s");
    checker.check(written[wn + wp] != 0, which + ": word wp of s is written and not 0");
  }
  check_guards(bench, guards);
  return bench.finish();
}

}  // namespace ipk
