// Seeded random numbers for tests and harness models
#pragma once

#include <cstdint>
#include <random>

#include "ipk_bn.h"

namespace ipk {

class Random {
 public:
  explicit Random(uint64_t seed) : engine_(seed) {}

  uint64_t word() { return engine_(); }
  uint32_t below(uint32_t bound) { return bound ? static_cast<uint32_t>(engine_() % bound) : 0; }
  bool chance(double probability) { return std::uniform_real_distribution<double>(0.0, 1.0)(engine_) < probability; }

  Bn bits(int count) {
    Words words((count + 63) / 64);
    for (auto& w : words) w = engine_();
    Bn value = Bn::from_words(words);
    BN_mask_bits(value.get(), count);
    return value;
  }

  // Uniform in [1, bound - 1]
  Bn nonzero_below(const Bn& bound) {
    for (;;) {
      Bn value = bits(bound.bits());
      if (!value.is_zero() && value < bound) return value;
    }
  }

 private:
  std::mt19937_64 engine_;
};

}  // namespace ipk
