// Per-cycle component interface of the top-level testbench
#pragma once

#include <cstdint>

namespace ipk {

// Each cycle the harness calls drive, settles the design, calls sample and clocks
template <class Top>
class Component {
 public:
  virtual ~Component() = default;

  // Set this component's inputs of the design for the coming edge
  virtual void drive(Top& top, uint64_t cycle) = 0;

  // Read the settled outputs before the edge and record handshakes
  virtual void sample(const Top& top, uint64_t cycle) = 0;

  // Reset asserted: drop every transaction in flight
  virtual void reset() = 0;
};

}  // namespace ipk
