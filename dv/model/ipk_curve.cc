#include "ipk_curve.h"

#include <openssl/err.h>
#include <openssl/obj_mac.h>
#include <openssl/objects.h>

#include <stdexcept>

namespace ipk {

Curve Curve::named(const std::string& short_name) {
  int nid = OBJ_sn2nid(short_name.c_str());
  if (nid == NID_undef) nid = EC_curve_nist2nid(short_name.c_str());
  if (nid == NID_undef) throw std::runtime_error("unknown curve " + short_name);
  return from_nid(nid);
}

Curve Curve::from_nid(int nid) {
  Curve curve;
  EC_GROUP* group = EC_GROUP_new_by_curve_name(nid);
  if (!group) throw std::runtime_error("OpenSSL has no curve " + std::to_string(nid));
  curve.nid_ = nid;
  curve.name_ = OBJ_nid2sn(nid);
  curve.fill_from_group(group);
  return curve;
}

std::shared_ptr<Curve> Curve::from_parameters(bool binary, const Bn& field, const Bn& a, const Bn& b,
                                              const Affine& generator, const Bn& order, const Bn& cofactor) {
  BnCtx ctx;
  EC_GROUP* group = binary ? EC_GROUP_new_curve_GF2m(field.get(), a.get(), b.get(), ctx.get())
                           : EC_GROUP_new_curve_GFp(field.get(), a.get(), b.get(), ctx.get());
  bool made = group != nullptr;
  if (made) {
    EC_POINT* g = EC_POINT_new(group);
    made = EC_POINT_set_affine_coordinates(group, g, generator.x.get(), generator.y.get(), ctx.get()) &&
           EC_GROUP_set_generator(group, g, order.get(), cofactor.get());
    EC_POINT_free(g);
  }
  ERR_clear_error();
  if (!made) {
    EC_GROUP_free(group);
    return nullptr;
  }
  std::shared_ptr<Curve> curve(new Curve());
  curve->name_ = "loaded";
  curve->fill_from_group(group);
  return curve;
}

void Curve::fill_from_group(EC_GROUP* group) {
  group_.reset(group, GroupFree());
  binary_ = EC_GROUP_get_field_type(group) == NID_X9_62_characteristic_two_field;

  BnCtx ctx;
  EC_GROUP_get_curve(group, field_.get(), a_.get(), b_.get(), ctx.get());
  EC_GROUP_get_order(group, order_.get(), ctx.get());
  EC_GROUP_get_cofactor(group, cofactor_.get(), ctx.get());
  generator_ = to_affine(EC_GROUP_get0_generator(group));

  if (binary_) {
    // The array ends in -1, which the returned count includes
    int exponents[8] = {};
    int count = BN_GF2m_poly2arr(field_.get(), exponents, 8) - 1;
    if (count != 3 && count != 5) throw std::runtime_error("binary polynomial is not a trinomial or pentanomial");
    polynomial_.assign(exponents, exponents + count);
    degree_ = exponents[0];
  } else {
    degree_ = field_.bits();
  }
}

namespace {

// Projective (X : Y : Z) with x = X / Z and y = Y / Z
struct Projective {
  Bn x;
  Bn y;
  Bn z;
};

class EdwardsField {
 public:
  EdwardsField(const Bn& p, const Bn& a, const Bn& d) : p_(p), a_(a), d_(d) {}

  Bn mul(const Bn& left, const Bn& right) {
    Bn r;
    BN_mod_mul(r.get(), left.get(), right.get(), p_.get(), ctx_.get());
    return r;
  }
  Bn add(const Bn& left, const Bn& right) {
    Bn r;
    BN_mod_add(r.get(), left.get(), right.get(), p_.get(), ctx_.get());
    return r;
  }
  Bn sub(const Bn& left, const Bn& right) {
    Bn r;
    BN_mod_sub(r.get(), left.get(), right.get(), p_.get(), ctx_.get());
    return r;
  }

  // Unified addition of Bernstein, Birkner, Joye, Lange and Peters (add-2008-bbjlp), complete
  // when a is a square and d is not. It is not the formula set of the engine on purpose.
  Projective add(const Projective& p, const Projective& q) {
    Bn a = mul(p.z, q.z);
    Bn b = mul(a, a);
    Bn c = mul(p.x, q.x);
    Bn d = mul(p.y, q.y);
    Bn e = mul(mul(d_, c), d);
    Bn f = sub(b, e);
    Bn g = add(b, e);
    Bn cross = sub(sub(mul(add(p.x, p.y), add(q.x, q.y)), c), d);
    Projective r;
    r.x = mul(mul(a, f), cross);
    r.y = mul(mul(a, g), sub(d, mul(a_, c)));
    r.z = mul(f, g);
    if (r.z.is_zero()) throw std::runtime_error("Edwards addition with Z = 0: the curve is not complete");
    return r;
  }

  Affine affine(const Projective& point) {
    Bn inverse = bn_mod_inverse(point.z, p_);
    Affine r;
    r.x = mul(point.x, inverse);
    r.y = mul(point.y, inverse);
    return r;
  }

 private:
  Bn p_;
  Bn a_;
  Bn d_;
  BnCtx ctx_;
};

Projective lift(const Affine& point) { return {point.x, point.y, Bn(1)}; }

}  // namespace

std::shared_ptr<Curve> Curve::edwards(const std::string& name, const Bn& p, const Bn& a, const Bn& d,
                                      const Affine& generator, const Bn& order, const Bn& cofactor) {
  std::shared_ptr<Curve> curve(new Curve());
  curve->name_ = name;
  curve->edwards_ = true;
  curve->field_ = p;
  curve->a_ = a;
  curve->b_ = d;
  curve->generator_ = generator;
  curve->order_ = order;
  curve->cofactor_ = cofactor;
  curve->degree_ = p.bits();
  return curve;
}

const Curve& Curve::edwards25519() {
  static const std::shared_ptr<Curve> curve = [] {
    Bn p(0);
    BN_set_bit(p.get(), 255);
    p = bn_sub(p, Bn(19));
    Bn a = bn_sub(p, Bn(1));
    Bn d = bn_mod_mul(bn_sub(p, Bn(121665)), bn_mod_inverse(Bn(121666), p), p);
    Bn n(0);
    BIGNUM* tail = nullptr;
    BN_dec2bn(&tail, "27742317777372353535851937790883648493");
    BN_set_bit(n.get(), 252);
    BN_add(n.get(), n.get(), tail);
    BN_free(tail);

    // Base point: y = 4 / 5 and the even x
    std::shared_ptr<Curve> made = edwards("edwards25519", p, a, d, Affine(), n, Bn(8));
    Affine g;
    if (!made->edwards_point(bn_mod_mul(Bn(4), bn_mod_inverse(Bn(5), p), p), false, g)) {
      throw std::runtime_error("edwards25519 has no point with y = 4 / 5");
    }
    made->generator_ = g;
    return made;
  }();
  return *curve;
}

Affine Curve::identity() const {
  Affine point;
  if (edwards_) {
    point.x = Bn(0);
    point.y = Bn(1);
  } else {
    point.infinity = true;
  }
  return point;
}

bool Curve::is_identity(const Affine& point) const {
  if (!edwards_) return point.infinity;
  return !point.infinity && point.x.is_zero() && point.y.is_one();
}

Affine Curve::negate(const Affine& point) const {
  if (point.infinity) return point;
  Affine r = point;
  if (edwards_) {
    r.x = bn_mod(bn_sub(field_, point.x), field_);
  } else if (binary_) {
    BN_GF2m_add(r.y.get(), point.x.get(), point.y.get());
  } else {
    r.y = bn_mod(bn_sub(field_, point.y), field_);
  }
  return r;
}

bool Curve::edwards_point(const Bn& y, bool odd_x, Affine& point) const {
  if (!edwards_ || !(y < field_)) return false;
  BnCtx ctx;
  const BIGNUM* p = field_.get();

  // x^2 = (1 - y^2) / (a - d y^2)
  Bn y2;
  Bn numerator;
  Bn denominator;
  BN_mod_sqr(y2.get(), y.get(), p, ctx.get());
  BN_mod_sub(numerator.get(), Bn(1).get(), y2.get(), p, ctx.get());
  BN_mod_mul(denominator.get(), b_.get(), y2.get(), p, ctx.get());
  BN_mod_sub(denominator.get(), a_.get(), denominator.get(), p, ctx.get());
  if (denominator.is_zero()) return false;
  Bn x2 = bn_mod_mul(numerator, bn_mod_inverse(denominator, field_), field_);
  Bn x;
  if (!BN_mod_sqrt(x.get(), x2.get(), p, ctx.get())) {
    ERR_clear_error();
    return false;
  }
  if (bn_mod_mul(x, x, field_) != x2) return false;
  if (x.is_zero() && odd_x) return false;
  if (BN_is_odd(x.get()) != odd_x) x = bn_sub(field_, x);
  point = Affine();
  point.x = x;
  point.y = y;
  return true;
}

Affine Curve::edwards_mul(const Bn& scalar, const Affine& point) const {
  EdwardsField field(field_, a_, b_);
  Projective result = lift(identity());
  Projective base = lift(point);
  for (int i = scalar.bits() - 1; i >= 0; --i) {
    result = field.add(result, result);
    if (BN_is_bit_set(scalar.get(), i)) result = field.add(result, base);
  }
  return field.affine(result);
}

bool Curve::coordinate_in_range(const Bn& value) const {
  if (BN_is_negative(value.get())) return false;
  if (binary_) return value.bits() <= degree_;
  return value < field_;
}

bool Curve::on_curve(const Affine& point) const {
  if (point.infinity) return false;
  if (!coordinate_in_range(point.x) || !coordinate_in_range(point.y)) return false;
  BnCtx ctx;
  Bn left;
  Bn right;
  Bn term;
  if (edwards_) {
    // a x^2 + y^2 = 1 + d x^2 y^2
    BIGNUM* p = field_.get();
    Bn x2;
    Bn y2;
    BN_mod_sqr(x2.get(), point.x.get(), p, ctx.get());
    BN_mod_sqr(y2.get(), point.y.get(), p, ctx.get());
    BN_mod_mul(left.get(), a_.get(), x2.get(), p, ctx.get());
    BN_mod_add(left.get(), left.get(), y2.get(), p, ctx.get());
    BN_mod_mul(right.get(), x2.get(), y2.get(), p, ctx.get());
    BN_mod_mul(right.get(), right.get(), b_.get(), p, ctx.get());
    BN_mod_add(right.get(), right.get(), Bn(1).get(), p, ctx.get());
  } else if (binary_) {
    // y^2 + x y = x^3 + a x^2 + b
    BIGNUM* f = field_.get();
    BN_GF2m_mod_sqr(left.get(), point.y.get(), f, ctx.get());
    BN_GF2m_mod_mul(term.get(), point.x.get(), point.y.get(), f, ctx.get());
    BN_GF2m_add(left.get(), left.get(), term.get());
    Bn x2;
    BN_GF2m_mod_sqr(x2.get(), point.x.get(), f, ctx.get());
    BN_GF2m_mod_mul(right.get(), x2.get(), point.x.get(), f, ctx.get());
    BN_GF2m_mod_mul(term.get(), x2.get(), a_.get(), f, ctx.get());
    BN_GF2m_add(right.get(), right.get(), term.get());
    BN_GF2m_add(right.get(), right.get(), b_.get());
  } else {
    // y^2 = x^3 + a x + b
    BIGNUM* p = field_.get();
    BN_mod_sqr(left.get(), point.y.get(), p, ctx.get());
    BN_mod_sqr(right.get(), point.x.get(), p, ctx.get());
    BN_mod_add(right.get(), right.get(), a_.get(), p, ctx.get());
    BN_mod_mul(right.get(), right.get(), point.x.get(), p, ctx.get());
    BN_mod_add(right.get(), right.get(), b_.get(), p, ctx.get());
  }
  return left == right;
}

PointPtr Curve::to_point(const Affine& point) const {
  if (edwards_) throw std::runtime_error("OpenSSL has no group for " + name_);
  PointPtr result(EC_POINT_new(group()));
  if (point.infinity) {
    EC_POINT_set_to_infinity(group(), result.get());
    return result;
  }
  BnCtx ctx;
  if (!EC_POINT_set_affine_coordinates(group(), result.get(), point.x.get(), point.y.get(), ctx.get())) {
    throw std::runtime_error("point not accepted by OpenSSL");
  }
  return result;
}

Affine Curve::to_affine(const EC_POINT* point) const {
  Affine result;
  if (EC_POINT_is_at_infinity(group(), point)) {
    result.infinity = true;
    return result;
  }
  BnCtx ctx;
  EC_POINT_get_affine_coordinates(group(), point, result.x.get(), result.y.get(), ctx.get());
  return result;
}

Affine Curve::mul(const Bn& scalar, const Affine& point) const {
  if (edwards_) return edwards_mul(scalar, point);
  PointPtr base = to_point(point);
  PointPtr result(EC_POINT_new(group()));
  BnCtx ctx;
  EC_POINT_mul(group(), result.get(), nullptr, base.get(), scalar.get(), ctx.get());
  return to_affine(result.get());
}

Affine Curve::mul_generator(const Bn& scalar) const {
  if (edwards_) return edwards_mul(scalar, generator_);
  PointPtr result(EC_POINT_new(group()));
  BnCtx ctx;
  EC_POINT_mul(group(), result.get(), scalar.get(), nullptr, nullptr, ctx.get());
  return to_affine(result.get());
}

Affine Curve::joint(const Bn& u1, const Bn& u2, const Affine& q) const {
  if (edwards_) return add(edwards_mul(u1, generator_), edwards_mul(u2, q));
  PointPtr base = to_point(q);
  PointPtr result(EC_POINT_new(group()));
  BnCtx ctx;
  EC_POINT_mul(group(), result.get(), u1.get(), base.get(), u2.get(), ctx.get());
  return to_affine(result.get());
}

Affine Curve::add(const Affine& p, const Affine& q) const {
  if (edwards_) {
    EdwardsField field(field_, a_, b_);
    return field.affine(field.add(lift(p), lift(q)));
  }
  PointPtr left = to_point(p);
  PointPtr right = to_point(q);
  PointPtr result(EC_POINT_new(group()));
  BnCtx ctx;
  EC_POINT_add(group(), result.get(), left.get(), right.get(), ctx.get());
  return to_affine(result.get());
}

bool Curve::order_two_point(Affine& point) const {
  if (!binary_) return false;
  BnCtx ctx;
  point = Affine();
  point.x = Bn(0);
  if (!BN_GF2m_mod_sqrt(point.y.get(), b_.get(), field_.get(), ctx.get())) return false;
  return on_curve(point);
}

}  // namespace ipk
