// Key-slot state of ipk_keys sampled after every rising edge, for the key-slot ordering tests
#pragma once

#include <vector>

#include "bench.h"

namespace ipk {

// Slot state as the key store holds it: valid, pending and GEN
struct SlotView {
  bool valid = false;
  bool pending = false;
  uint8_t gen = 0;
  bool operator==(const SlotView& other) const {
    return valid == other.valid && pending == other.pending && gen == other.gen;
  }
  bool operator!=(const SlotView& other) const { return !(*this == other); }
};

struct SlotChange {
  uint64_t cycle;
  SlotView before;
  SlotView after;
};

// The packed slot state holds, from bit 0: writer core (2), writer_live, generation (8),
// usage (2), curve (8), owner (4), pending and valid. agrees_with_register checks the decode
// against KEY_META while the slot is quiet.
class SlotWatch {
 public:
  SlotWatch(Harness<Top>& h, const ModelAccess& access) : h_(h) {
    state_ = access.find("u_keys", "state");
    h.checker.check(bool(state_) && state_.elements == kSlots && state_.bits == 27,
                    "slot state of ipk_keys is public, 32 slots of 27 bits");
    for (int slot = 0; slot < kSlots; ++slot) last_[slot] = view(slot);
    h.after_edge.push_back([this](const Top&, uint64_t cycle) {
      for (int slot = 0; slot < kSlots; ++slot) {
        SlotView now = view(slot);
        if (now != last_[slot]) changes[slot].push_back({cycle, last_[slot], now});
        last_[slot] = now;
      }
    });
  }

  static constexpr int kSlots = 32;
  std::vector<SlotChange> changes[kSlots];

  SlotView view(int slot) const {
    SlotView v;
    if (!state_) return v;
    v.valid = state_.bit(slot, 26);
    v.pending = state_.bit(slot, 25);
    for (int i = 0; i < 8; ++i) v.gen = static_cast<uint8_t>(v.gen | state_.bit(slot, 3 + i) << i);
    return v;
  }

  bool agrees_with_register(int slot) {
    uint32_t meta = h_.read(IPK_KEY_META(slot));
    SlotView v = view(slot);
    return v.valid == bool(meta & IPK_KEY_META_VALID) && v.pending == bool(meta & IPK_KEY_META_PENDING) &&
           v.gen == uint8_t((meta & IPK_KEY_META_GEN_MASK) >> IPK_KEY_META_GEN_SHIFT);
  }

  // Changes at or after the given cycle, copied because the list grows
  std::vector<SlotChange> since(int slot, uint64_t from) const {
    std::vector<SlotChange> found;
    for (const SlotChange& change : changes[slot]) {
      if (change.cycle >= from) found.push_back(change);
    }
    return found;
  }

  // First change at or after the given cycle that passes the test
  bool first(int slot, uint64_t from, bool (*test)(const SlotChange&), SlotChange& found) const {
    for (const SlotChange& change : changes[slot]) {
      if (change.cycle >= from && test(change)) {
        found = change;
        return true;
      }
    }
    return false;
  }

 private:
  Harness<Top>& h_;
  ModelVariable state_;
  SlotView last_[kSlots];
};

}  // namespace ipk
