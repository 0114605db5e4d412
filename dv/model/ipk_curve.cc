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
  if (binary_) {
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
  PointPtr base = to_point(point);
  PointPtr result(EC_POINT_new(group()));
  BnCtx ctx;
  EC_POINT_mul(group(), result.get(), nullptr, base.get(), scalar.get(), ctx.get());
  return to_affine(result.get());
}

Affine Curve::mul_generator(const Bn& scalar) const {
  PointPtr result(EC_POINT_new(group()));
  BnCtx ctx;
  EC_POINT_mul(group(), result.get(), scalar.get(), nullptr, nullptr, ctx.get());
  return to_affine(result.get());
}

Affine Curve::joint(const Bn& u1, const Bn& u2, const Affine& q) const {
  PointPtr base = to_point(q);
  PointPtr result(EC_POINT_new(group()));
  BnCtx ctx;
  EC_POINT_mul(group(), result.get(), u1.get(), base.get(), u2.get(), ctx.get());
  return to_affine(result.get());
}

Affine Curve::add(const Affine& p, const Affine& q) const {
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
