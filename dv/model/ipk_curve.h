// Curve parameters and point arithmetic through OpenSSL
#pragma once

#include <openssl/ec.h>

#include <memory>
#include <string>
#include <vector>

#include "ipk_bn.h"

namespace ipk {

struct GroupFree {
  void operator()(EC_GROUP* group) const { EC_GROUP_free(group); }
};

struct PointFree {
  void operator()(EC_POINT* point) const { EC_POINT_free(point); }
};

using PointPtr = std::unique_ptr<EC_POINT, PointFree>;

// Affine point as the engine sees it in memory
struct Affine {
  Bn x;
  Bn y;
  bool infinity = false;
};

class Curve {
 public:
  static Curve named(const std::string& short_name);
  static Curve from_nid(int nid);

  // Curve from explicit parameters, as in a loaded table. field is p, or the
  // polynomial as an integer. Returns nullptr when OpenSSL refuses the group.
  static std::shared_ptr<Curve> from_parameters(bool binary, const Bn& field, const Bn& a, const Bn& b,
                                                const Affine& generator, const Bn& order, const Bn& cofactor);

  // Twisted Edwards curve a x^2 + y^2 = 1 + d x^2 y^2 over GF(p), d held in place of b.
  // OpenSSL has no group for it, so its arithmetic is done here.
  static std::shared_ptr<Curve> edwards(const std::string& name, const Bn& p, const Bn& a, const Bn& d,
                                        const Affine& generator, const Bn& order, const Bn& cofactor);

  // edwards25519 from the formulas of RFC 8032, section 5.1
  static const Curve& edwards25519();

  const std::string& name() const { return name_; }
  int nid() const { return nid_; }
  bool binary() const { return binary_; }
  bool edwards() const { return edwards_; }
  EC_GROUP* group() const { return group_.get(); }

  // Prime p, or the reduction polynomial as an integer
  const Bn& field() const { return field_; }
  const Bn& a() const { return a_; }
  const Bn& b() const { return b_; }
  const Bn& d() const { return b_; }
  const Bn& order() const { return order_; }
  const Bn& cofactor() const { return cofactor_; }
  const Affine& generator() const { return generator_; }

  // Binary degree m, or bit length of p
  int degree() const { return degree_; }

  // Exponents of the binary polynomial, highest first, ending in 0
  const std::vector<int>& polynomial() const { return polynomial_; }

  int field_words() const { return (degree_ + 63) / 64; }
  int order_words() const { return (order_.bits() + 63) / 64; }
  int order_bits() const { return order_.bits(); }

  // Coordinate below p, or of degree below m
  bool coordinate_in_range(const Bn& value) const;

  // Curve equation checked from the formula, not through EC_POINT_is_on_curve
  bool on_curve(const Affine& point) const;

  PointPtr to_point(const Affine& point) const;
  Affine to_affine(const EC_POINT* point) const;

  Affine mul(const Bn& scalar, const Affine& point) const;
  Affine mul_generator(const Bn& scalar) const;
  Affine joint(const Bn& u1, const Bn& u2, const Affine& q) const;
  Affine add(const Affine& p, const Affine& q) const;

  // Binary curves: the point (0, sqrt(b)) of order two; false on a prime curve
  bool order_two_point(Affine& point) const;

  // Infinity, or (0, 1) on an Edwards curve
  Affine identity() const;
  bool is_identity(const Affine& point) const;
  Affine negate(const Affine& point) const;

  // Edwards: the point with this y whose x has the given parity; false when there is none
  bool edwards_point(const Bn& y, bool odd_x, Affine& point) const;

 private:
  Curve() = default;
  void fill_from_group(EC_GROUP* group);
  Affine edwards_mul(const Bn& scalar, const Affine& point) const;

  std::string name_;
  int nid_ = 0;
  bool binary_ = false;
  bool edwards_ = false;
  std::shared_ptr<EC_GROUP> group_;
  Bn field_;
  Bn a_;
  Bn b_;
  Bn order_;
  Bn cofactor_;
  Affine generator_;
  int degree_ = 0;
  std::vector<int> polynomial_;
};

}  // namespace ipk
