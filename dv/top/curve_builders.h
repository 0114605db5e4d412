// Curves that OpenSSL does not have built in, made from parameters whose point count is known
#pragma once

#include <openssl/err.h>

#include <algorithm>
#include <memory>
#include <vector>

#include "ipk_curve.h"
#include "ipk_random.h"

namespace ipk {
namespace builders {

inline Bn product(const Bn& a, const Bn& b) {
  BnCtx ctx;
  Bn result;
  BN_mul(result.get(), a.get(), b.get(), ctx.get());
  return result;
}

inline bool probably_prime(const Bn& value) {
  BnCtx ctx;
  return BN_check_prime(value.get(), ctx.get(), nullptr) == 1;
}

// Exponents are listed highest first and end in 0, as Curve::polynomial gives them
inline Bn polynomial_of(const std::vector<int>& terms) {
  Bn f(0);
  for (int exponent : terms) BN_set_bit(f.get(), exponent);
  return f;
}

inline bool fast_path(int degree, int k3) { return degree - k3 >= 64 && 3 * (degree - k3) >= degree - 1; }

// Rabin's test: x^(2^(m / q)) - x prime to f for every prime q that divides m, and x^(2^m) = x
inline bool irreducible(const std::vector<int>& terms) {
  const int degree = terms[0];
  Bn f = polynomial_of(terms);
  std::vector<int> checks;
  for (int q = 2, rest = degree; q <= rest; ++q) {
    if (rest % q) continue;
    checks.push_back(degree / q);
    while (rest % q == 0) rest /= q;
  }
  BnCtx ctx;
  Bn x(2);
  Bn power(2);
  for (int i = 1; i <= degree; ++i) {
    BN_GF2m_mod_sqr(power.get(), power.get(), f.get(), ctx.get());
    if (std::find(checks.begin(), checks.end(), i) == checks.end()) continue;
    Bn difference;
    Bn inverse;
    BN_GF2m_add(difference.get(), power.get(), x.get());
    bool coprime = !difference.is_zero() && BN_GF2m_mod_inv(inverse.get(), difference.get(), f.get(), ctx.get()) == 1;
    ERR_clear_error();
    if (!coprime) return false;
  }
  return power == x;
}

// The first irreducible trinomial of the degree on the fast reduction path, or else the first
// such pentanomial; empty if there is none
inline std::vector<int> fast_polynomial(int degree) {
  for (int k = 1; fast_path(degree, k); ++k) {
    std::vector<int> terms = {degree, k, 0};
    if (irreducible(terms)) return terms;
  }
  for (int k3 = 3; fast_path(degree, k3); ++k3) {
    for (int k2 = 2; k2 < k3; ++k2) {
      for (int k1 = 1; k1 < k2; ++k1) {
        std::vector<int> terms = {degree, k3, k2, k1, 0};
        if (irreducible(terms)) return terms;
      }
    }
  }
  return {};
}

// x^m f(1 / x), irreducible when f is. Small middle exponents become large ones, which puts
// the field off the fast path.
inline std::vector<int> reciprocal(const std::vector<int>& terms) {
  std::vector<int> result = {terms[0]};
  for (size_t i = terms.size() - 2; i >= 1; --i) result.push_back(terms[0] - terms[i]);
  result.push_back(0);
  return result;
}

// Points over GF(2^m) of a curve defined over GF(2^d), from its count over GF(2^d), by
// t_(i+1) = t_1 t_i - 2^d t_(i-1)
inline Bn lifted_count(int degree, int sub, uint64_t sub_count) {
  Bn q(0);
  BN_set_bit(q.get(), sub);
  Bn t1 = bn_sub(bn_add(q, Bn(1)), Bn(sub_count));
  Bn previous(2);
  Bn current = t1;
  for (int i = 1; i < degree / sub; ++i) {
    Bn next = bn_sub(product(t1, current), product(q, previous));
    previous = current;
    current = next;
  }
  Bn total(0);
  BN_set_bit(total.get(), degree);
  return bn_sub(bn_add(total, Bn(1)), current);
}

// G = h P for a random point P, kept when G is not O and n G = O. nullptr if no point is found
// or n G is not O, which means the curve does not have a subgroup of order n.
inline std::shared_ptr<Curve> with_generator(bool binary, const Bn& field, const Bn& a, const Bn& b, const Bn& n,
                                             const Bn& h, Random& random) {
  BnCtx ctx;
  std::unique_ptr<EC_GROUP, GroupFree> group(
      binary ? EC_GROUP_new_curve_GF2m(field.get(), a.get(), b.get(), ctx.get())
             : EC_GROUP_new_curve_GFp(field.get(), a.get(), b.get(), ctx.get()));
  if (!group) {
    ERR_clear_error();
    return nullptr;
  }
  int degree = binary ? field.bits() - 1 : field.bits();
  PointPtr point(EC_POINT_new(group.get()));
  PointPtr generator(EC_POINT_new(group.get()));
  PointPtr check(EC_POINT_new(group.get()));
  for (int attempt = 0; attempt < 128; ++attempt) {
    Bn x = random.bits(degree);
    if (!binary) x = bn_mod(x, field);
    if (!EC_POINT_set_compressed_coordinates(group.get(), point.get(), x.get(), attempt & 1, ctx.get())) {
      ERR_clear_error();
      continue;
    }
    EC_POINT_mul(group.get(), generator.get(), nullptr, point.get(), h.get(), ctx.get());
    if (EC_POINT_is_at_infinity(group.get(), generator.get())) continue;
    EC_POINT_mul(group.get(), check.get(), nullptr, generator.get(), n.get(), ctx.get());
    if (!EC_POINT_is_at_infinity(group.get(), check.get())) return nullptr;
    Affine g;
    EC_POINT_get_affine_coordinates(group.get(), generator.get(), g.x.get(), g.y.get(), ctx.get());
    return Curve::from_parameters(binary, field, a, b, g, n, h);
  }
  return nullptr;
}

// y^2 + xy = x^3 + x^2 + 1 over GF(2)[x]/(f), whose count follows from the 2 points over GF(2).
// The factors below 1,000 go to the cofactor, so n is odd but need not be prime.
inline std::shared_ptr<Curve> koblitz_curve(const std::vector<int>& terms, Random& random) {
  Bn total = lifted_count(terms[0], 1, 2);
  Bn n = total;
  for (BN_ULONG q = 2; q < 1000; ++q) {
    while (BN_mod_word(n.get(), q) == 0 && !BN_is_word(n.get(), q)) BN_div_word(n.get(), q);
  }
  BnCtx ctx;
  Bn h;
  BN_div(h.get(), nullptr, total.get(), n.get(), ctx.get());
  if (h.bits() > 64) return nullptr;
  return with_generator(true, polynomial_of(terms), Bn(1), Bn(1), n, h, random);
}

// Trace from GF(2^d) to GF(2) of an element of the subfield, as an element of the big field
inline Bn subfield_trace(const Bn& z, int sub, const Bn& f) {
  BnCtx ctx;
  Bn sum(0);
  Bn power = z;
  for (int i = 0; i < sub; ++i) {
    BN_GF2m_add(sum.get(), sum.get(), power.get());
    BN_GF2m_mod_sqr(power.get(), power.get(), f.get(), ctx.get());
  }
  return sum;
}

// y^2 + xy = x^3 + x^2 + b over GF(2)[x]/(f), with b in the subfield GF(2^d). The points over
// GF(2^d) are counted by traces and the count is lifted to GF(2^m). The first b is kept whose
// count, with the points over GF(2^d) and the factors below 1,000 divided out, leaves an n of
// min_bits to max_bits bits and a cofactor of one word. n must be prime unless prime_order is
// false, and the count must have at most count_bits bits when that is not 0. For a prime n,
// m / d should be prime, because the points over every field between GF(2^d) and GF(2^m)
// divide the count too.
inline std::shared_ptr<Curve> subfield_curve(const std::vector<int>& terms, int sub, int min_bits, int max_bits,
                                             Random& random, bool prime_order = true, int count_bits = 0) {
  const int degree = terms[0];
  const uint64_t sub_order = (uint64_t(1) << sub) - 1;
  Bn f = polynomial_of(terms);
  BnCtx ctx;

  // beta of order 2^d - 1 generates GF(2^d)*
  std::vector<uint64_t> order_primes;
  for (uint64_t q = 2, rest = sub_order; q <= rest; ++q) {
    if (rest % q) continue;
    order_primes.push_back(q);
    while (rest % q == 0) rest /= q;
  }
  Bn exponent(0);
  BN_set_bit(exponent.get(), degree);
  BN_sub_word(exponent.get(), 1);
  BN_div_word(exponent.get(), sub_order);
  Bn beta;
  for (uint64_t start = 2;; ++start) {
    BN_GF2m_mod_exp(beta.get(), Bn(start).get(), exponent.get(), f.get(), ctx.get());
    bool full = true;
    for (uint64_t q : order_primes) {
      Bn part;
      BN_GF2m_mod_exp(part.get(), beta.get(), Bn(sub_order / q).get(), f.get(), ctx.get());
      full = full && !part.is_one();
    }
    if (full) break;
  }
  std::vector<Bn> elements;
  std::vector<Bn> inverse_squares;
  Bn element(1);
  for (uint64_t j = 0; j < sub_order; ++j) {
    Bn inverse;
    BN_GF2m_mod_inv(inverse.get(), element.get(), f.get(), ctx.get());
    BN_GF2m_mod_sqr(inverse.get(), inverse.get(), f.get(), ctx.get());
    elements.push_back(element);
    inverse_squares.push_back(inverse);
    BN_GF2m_mod_mul(element.get(), element.get(), beta.get(), f.get(), ctx.get());
  }

  for (uint64_t index = 1; index < sub_order; ++index) {
    const Bn& b = elements[index];

    // Infinity, (0, sqrt b), and two points for each x with Tr(x + 1 + b / x^2) = 0
    uint64_t count = 2;
    for (uint64_t j = 0; j < sub_order; ++j) {
      Bn term;
      BN_GF2m_mod_mul(term.get(), b.get(), inverse_squares[j].get(), f.get(), ctx.get());
      BN_GF2m_add(term.get(), term.get(), elements[j].get());
      BN_GF2m_add(term.get(), term.get(), Bn(1).get());
      if (subfield_trace(term, sub, f).is_zero()) count += 2;
    }

    Bn total = lifted_count(degree, sub, count);
    Bn n;
    Bn remainder;
    BN_div(n.get(), remainder.get(), total.get(), Bn(count).get(), ctx.get());
    if (!remainder.is_zero()) return nullptr;
    for (BN_ULONG q = 2; q < 1000; ++q) {
      while (BN_mod_word(n.get(), q) == 0 && !BN_is_word(n.get(), q)) BN_div_word(n.get(), q);
    }
    Bn h;
    BN_div(h.get(), nullptr, total.get(), n.get(), ctx.get());
    if (n.bits() < min_bits || n.bits() > max_bits || h.bits() > 64) continue;
    if ((prime_order && !probably_prime(n)) || (count_bits && total.bits() > count_bits)) continue;
    return with_generator(true, f, Bn(1), b, n, h, random);
  }
  return nullptr;
}

// y^2 = x^3 + b over p = h n - 1, with n a prime of order_bits bits and h a multiple of 6 that
// makes p a prime of field_bits bits. Then p = 2 mod 3 and the curve is supersingular with
// p + 1 = h n points, so a field of many words can have a short n. h is then far wider than
// the one word that a curve table holds.
inline std::shared_ptr<Curve> supersingular_short_order(int field_bits, int order_bits, Random& random) {
  Bn n;
  do {
    n = random.bits(order_bits);
    BN_set_bit(n.get(), order_bits - 1);
    BN_set_bit(n.get(), 0);
  } while (!probably_prime(n));
  BnCtx ctx;
  for (int attempt = 0; attempt < 100000; ++attempt) {
    Bn target = random.bits(field_bits);
    BN_set_bit(target.get(), field_bits - 1);
    Bn h;
    BN_div(h.get(), nullptr, target.get(), n.get(), ctx.get());
    h = bn_sub(h, Bn(BN_mod_word(h.get(), 6)));
    Bn p = bn_sub(product(h, n), Bn(1));
    if (h.is_zero() || p.bits() != field_bits || !probably_prime(p)) continue;
    Bn b = bn_add(bn_mod(random.bits(field_bits), bn_sub(p, Bn(1))), Bn(1));
    return with_generator(false, p, Bn(0), b, n, h, random);
  }
  return nullptr;
}

// The supersingular y^2 = x^3 + x over a prime p = 7 mod 8 has p + 1 points, and its twisted
// Edwards form has a = 2 and d = -2, with a a square and d not. With p = 8 n - 1 for a prime n
// of field_bits - 3 bits, the count gives n and h = 8 with no parameter typed in.
inline std::shared_ptr<Curve> edwards_supersingular(int field_bits, Random& random) {
  for (int attempt = 0; attempt < 1000000; ++attempt) {
    Bn n = random.bits(field_bits - 3);
    BN_set_bit(n.get(), field_bits - 4);
    BN_set_bit(n.get(), 0);
    if (!probably_prime(n)) continue;
    Bn p = bn_sub(product(n, Bn(8)), Bn(1));
    if (p.bits() != field_bits || !probably_prime(p)) continue;
    std::shared_ptr<Curve> shape = Curve::edwards("supersingular", p, Bn(2), bn_sub(p, Bn(2)), Affine(), n, Bn(8));
    for (int tries = 0; tries < 256; ++tries) {
      Affine point;
      if (!shape->edwards_point(bn_mod(random.bits(field_bits), p), tries & 1, point)) continue;
      Affine g = shape->mul(Bn(8), point);
      if (shape->is_identity(g) || !shape->is_identity(shape->mul(n, g))) continue;
      return Curve::edwards("supersingular", p, Bn(2), bn_sub(p, Bn(2)), g, n, Bn(8));
    }
  }
  return nullptr;
}

// The same curve with a short n: p = h n - 1 for a prime n of order_bits bits and a one-word
// h divisible by 8, so p = 7 mod 8 still holds and p can take more words than n. The top 24
// bits of p are set, so that a random field element of field_bits bits is almost never above p.
inline std::shared_ptr<Curve> edwards_supersingular_short_order(int field_bits, int order_bits, Random& random) {
  Bn n;
  do {
    n = random.bits(order_bits);
    BN_set_bit(n.get(), order_bits - 1);
    BN_set_bit(n.get(), 0);
  } while (!probably_prime(n));
  BnCtx ctx;
  for (int attempt = 0; attempt < 100000; ++attempt) {
    Bn target = random.bits(field_bits);
    for (int bit = field_bits - 24; bit < field_bits; ++bit) BN_set_bit(target.get(), bit);
    Bn h;
    BN_div(h.get(), nullptr, target.get(), n.get(), ctx.get());
    h = bn_sub(h, Bn(BN_mod_word(h.get(), 8)));
    Bn p = bn_sub(product(h, n), Bn(1));
    if (h.is_zero() || h.bits() > 64 || p.bits() != field_bits || !probably_prime(p)) continue;
    std::shared_ptr<Curve> shape = Curve::edwards("supersingular", p, Bn(2), bn_sub(p, Bn(2)), Affine(), n, h);
    for (int tries = 0; tries < 256; ++tries) {
      Affine point;
      if (!shape->edwards_point(bn_mod(random.bits(field_bits), p), tries & 1, point)) continue;
      Affine g = shape->mul(h, point);
      if (shape->is_identity(g) || !shape->is_identity(shape->mul(n, g))) continue;
      return Curve::edwards("supersingular", p, Bn(2), bn_sub(p, Bn(2)), g, n, h);
    }
    return nullptr;
  }
  return nullptr;
}

// A point of exactly the given order (1, 2, 4 or 8, dividing h) from n times random points
inline bool edwards_torsion(const Curve& curve, int order, Random& random, Affine& torsion) {
  for (int tries = 0; tries < 512; ++tries) {
    Affine point;
    if (!curve.edwards_point(bn_mod(random.bits(curve.degree()), curve.field()), tries & 1, point)) continue;
    Affine t = curve.mul(curve.order(), point);
    t = curve.mul(bn_rshift(curve.cofactor(), order == 1 ? 0 : BN_num_bits(Bn(order).get()) - 1), t);
    if (order == 1 && curve.is_identity(t)) {
      torsion = t;
      return true;
    }
    if (curve.is_identity(t) || !curve.is_identity(curve.mul(Bn(order), t))) continue;
    if (order > 1 && curve.is_identity(curve.mul(Bn(order / 2), t))) continue;
    torsion = t;
    return true;
  }
  return false;
}

}  // namespace builders
}  // namespace ipk
