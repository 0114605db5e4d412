// Looks for private key material in register read data and DMA write data
#pragma once

#include <cstdint>
#include <cstdio>
#include <string>
#include <unordered_set>

#include "ipk_bn.h"
#include "ipk_check.h"

namespace ipk {

class KeyScanner {
 public:
  explicit KeyScanner(Checker& checker) : checker_(checker) {}

  // Every 64-bit and 32-bit window of the key at any bit offset, so a shifted copy is found too
  void add_key(const Bn& key) {
    int bits = key.bits();
    if (bits < 64) return;
    Words words = key.words((bits + 63) / 64 + 1);
    for (int offset = 0; offset + 64 <= bits; ++offset) windows64_.insert(window(words, offset, 64));
    for (int offset = 0; offset + 32 <= bits; ++offset) windows32_.insert(static_cast<uint32_t>(window(words, offset, 32)));
    ++keys_;
  }

  void register_read(uint16_t address, uint32_t data) {
    ++reads_;
    if (windows32_.count(data) && data != 0 && data != 0xffffffffu) {
      checker_.check(false, "key bits on register read data at " + hex(address));
      ++hits_;
    }
  }

  void dma_write(uint64_t address, uint64_t data) {
    ++beats_;
    if (windows64_.count(data)) {
      checker_.check(false, "key bits on DMA write data at " + hex(address));
      ++hits_;
    }
  }

  int keys() const { return keys_; }
  uint64_t reads() const { return reads_; }
  uint64_t beats() const { return beats_; }
  uint64_t hits() const { return hits_; }

 private:
  static std::string hex(uint64_t value) {
    char text[24];
    std::snprintf(text, sizeof(text), "0x%llx", static_cast<unsigned long long>(value));
    return text;
  }

  static uint64_t window(const Words& words, int offset, int width) {
    int index = offset / 64;
    int shift = offset % 64;
    uint64_t low = words[index] >> shift;
    uint64_t high = shift ? words[index + 1] << (64 - shift) : 0;
    uint64_t value = low | high;
    return width == 64 ? value : value & ((uint64_t(1) << width) - 1);
  }

  Checker& checker_;
  std::unordered_set<uint64_t> windows64_;
  std::unordered_set<uint32_t> windows32_;
  int keys_ = 0;
  uint64_t reads_ = 0;
  uint64_t beats_ = 0;
  uint64_t hits_ = 0;
};

}  // namespace ipk
