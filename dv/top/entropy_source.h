// Entropy source model: random words with random gaps and a health-fail level
#pragma once

#include <cstdint>
#include <functional>

#include "ipk_random.h"
#include "sim_clock.h"

namespace ipk {

template <class Top>
class EntropySource : public Component<Top> {
 public:
  explicit EntropySource(uint64_t seed) : random_(seed) {}

  double valid_rate = 0.6;
  bool health_fail = false;
  uint64_t words_taken = 0;

  // Applied to every new word, for tests that need candidates of a known range
  std::function<uint32_t(uint32_t)> filter;

  void drive(Top& top, uint64_t) override {
    if (!offered_) {
      offered_ = random_.chance(valid_rate);
      if (offered_) word_ = static_cast<uint32_t>(random_.word());
      if (offered_ && filter) word_ = filter(word_);
    }
    top.ent_valid_i = offered_;
    top.ent_data_i = word_;
    top.ent_health_fail_i = health_fail;
  }

  void sample(const Top& top, uint64_t) override {
    if (offered_ && top.ent_ready_o) {
      offered_ = false;
      ++words_taken;
    }
  }

  void reseed(uint64_t seed) { random_ = Random(seed); }

  void reset() override { offered_ = false; }

 private:
  Random random_;
  bool offered_ = false;
  uint32_t word_ = 0;
};

}  // namespace ipk
