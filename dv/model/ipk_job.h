// Job and ring semantics of the engine as seen from memory and registers
#pragma once

#include <cstdint>

namespace ipk {

constexpr int kAddressBits = 40;
constexpr uint64_t kAddressSpan = uint64_t(1) << kAddressBits;

// Context address window, from base up to but not including limit
struct Window {
  uint64_t base = 0;
  uint64_t limit = 0;
};

// Every byte of [address, address + bytes) inside the window, with no wrap
inline bool range_in_window(const Window& window, uint64_t address, uint64_t bytes) {
  if (bytes == 0 || address >= kAddressSpan || bytes > kAddressSpan - address) return false;
  return address >= window.base && address + bytes <= window.limit;
}

}  // namespace ipk
