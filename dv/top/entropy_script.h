// Entropy script, core busy spans and port settling shared by the signature redraw tests
#pragma once

#include <vector>

#include "bench.h"

namespace ipk {

// Cycles without a transfer on a full entropy port before we take the buffer as settled
constexpr uint64_t kSettleCycles = 32;

// Source words of one run, so that the words a core will take can be named before the job
class EntropyScript {
 public:
  explicit EntropyScript(uint64_t seed) : seed_(seed), random_(seed) {}

  // From reset on, every source word comes from the script
  void restart(Harness<Top>& h) {
    words_.clear();
    random_ = Random(seed_);
    generated_ = 0;
    base_ = h.entropy.words_taken;
    h.entropy.valid_rate = 1.0;
    h.entropy.filter = [this](uint32_t) { return word(generated_++); };
  }

  uint32_t word(size_t index) {
    while (words_.size() <= index) words_.push_back(static_cast<uint32_t>(random_.word()));
    return words_[index];
  }

  uint64_t accepted(const Harness<Top>& h) const { return h.entropy.words_taken - base_; }

  // A settled port holds eight random words in its queue and a first half, and the holding
  // register of every core is full. The next secret job takes its own holding word as its
  // seed and then the queue and later pairs in source order, least significant half first.
  WordSource core_words(const Harness<Top>& h) {
    size_t pairs = static_cast<size_t>((accepted(h) - 1) / 2);
    size_t head = pairs - 8;
    return [this, head](size_t index) -> uint64_t {
      if (index == 0) return 0;
      size_t pair = head + index - 1;
      return uint64_t(word(2 * pair)) | uint64_t(word(2 * pair + 1)) << 32;
    };
  }

 private:
  uint64_t seed_;
  Random random_;
  std::vector<uint32_t> words_;
  size_t generated_ = 0;
  uint64_t base_ = 0;
};

// Busy spans of the job controllers, one job at a time
class CoreSpans {
 public:
  CoreSpans(Harness<Top>& h, const ModelAccess& access) {
    for (int core = 0; core < kCores; ++core) busy_[core] = access.find(core_scope(core, "u_proto"), "busy_o");
    h.after_edge.push_back([this](const Top&, uint64_t cycle) {
      for (int core = 0; core < kCores; ++core) {
        bool now = busy_[core] && busy_[core].bit(0, 0);
        if (now && !was_[core]) start_[core] = cycle;
        if (!now && was_[core]) spans.push_back({core, cycle - start_[core]});
        was_[core] = now;
      }
    });
  }

  struct Span {
    int core;
    uint64_t cycles;
  };
  std::vector<Span> spans;

 private:
  ModelVariable busy_[kCores];
  bool was_[kCores] = {};
  uint64_t start_[kCores] = {};
};

// Waits until the entropy port has stalled full for kSettleCycles
inline bool settle_entropy(Harness<Top>& h) {
  uint64_t quiet = 0;
  return h.wait_until(
      [&] {
        quiet = h.top().ent_ready_o ? 0 : quiet + 1;
        return quiet >= kSettleCycles;
      },
      20000, "entropy port full");
}

}  // namespace ipk
