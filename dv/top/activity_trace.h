// Per-cycle register activity read from the model's public symbol table
#pragma once

#include <cstdint>
#include <regex>
#include <string>
#include <vector>

class VerilatedContext;

namespace ipk {

// One traced variable: its data in the model and the copy from the last cycle
struct TracedVariable {
  std::string name;
  const uint8_t* data = nullptr;
  size_t bytes = 0;
  uint32_t bits = 0;
  std::vector<uint8_t> previous;
};

struct CycleActivity {
  uint64_t cycle = 0;
  uint32_t total_distance = 0;
  std::vector<std::pair<uint32_t, uint32_t>> written;  // (variable index, Hamming distance)
};

// The model must be built with --public-flat-rw, or the symbol table holds only ports.
// A variable counts as a register when its name matches the register pattern, which
// by default is the _q suffix of flip-flop outputs. Without a match we fall back to
// every variable below the top scope, and say so.
class ActivityTrace {
 public:
  bool attach(VerilatedContext& context, const std::string& register_pattern = ".*_q(_[0-9]+)?$",
              const std::string& scope_pattern = ".*");

  void sample(uint64_t cycle);

  const std::vector<TracedVariable>& variables() const { return variables_; }
  const std::vector<CycleActivity>& cycles() const { return cycles_; }
  bool fell_back() const { return fell_back_; }
  void clear() { cycles_.clear(); }

  // Variables whose names match, for the control-trace hash
  std::vector<const TracedVariable*> select(const std::string& pattern) const;

 private:
  std::vector<TracedVariable> variables_;
  std::vector<CycleActivity> cycles_;
  bool fell_back_ = false;
};

}  // namespace ipk
