// Per-cycle register activity and named signals, read from the model's public symbol table
#pragma once

#include <cstdint>
#include <string>
#include <vector>

class VerilatedContext;

namespace ipk {

// One register of the elaborated design: its data in the model and the copy from the last cycle
struct TracedVariable {
  std::string name;   // scope.variable in the model
  std::string block;  // unit it belongs to, g_core[N].u_core.u_mul or u_sched
  std::string kind;   // flop, latch or memory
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

// A public variable of the model, found by scope and name
struct PublicVariable {
  const uint8_t* data = nullptr;
  size_t element_bytes = 0;
  size_t elements = 0;
  uint32_t bits = 0;

  bool found() const { return data != nullptr; }
  // Bits [lsb, lsb + width) of one element, width at most 64
  uint64_t field(uint32_t lsb, uint32_t width, size_t element = 0) const;
  uint64_t value() const { return field(0, bits < 64 ? bits : 64); }
};

// Only variables made public in the model are found: those of trace_public.vlt in the trace model.
PublicVariable find_variable(VerilatedContext& context, const std::string& scope, const std::string& name);

// Model scope of an instance path in the elaborated design: g_core[1].u_core becomes
// TOP.<top>.g_core[1].u_core, as the symbol table names generate blocks
std::string model_scope(const std::string& top, const std::string& path);

// A field of the control-trace list, bound to one core
struct ControlField {
  std::string name;
  PublicVariable variable;
  uint32_t lsb = 0;
  uint32_t width = 0;  // 0 for every bit of the variable
  bool data = false;   // listed but left out of the hash
};

// Reads the register list written by dv/sca/trace_signals.py and binds every entry to the
// model. Every listed register must be found.
class ActivityTrace {
 public:
  bool load(VerilatedContext& context, const std::string& list_file);

  void sample(uint64_t cycle);

  const std::vector<TracedVariable>& variables() const { return variables_; }
  const std::vector<CycleActivity>& cycles() const { return cycles_; }
  const std::vector<std::string>& missing() const { return missing_; }
  const std::string& error() const { return error_; }
  void clear() { cycles_.clear(); }

  // Registers of one unit, or every register when the block is empty
  std::vector<uint32_t> block_members(const std::string& block) const;

 private:
  std::vector<TracedVariable> variables_;
  std::vector<CycleActivity> cycles_;
  std::vector<std::string> missing_;
  std::string error_;
};

// Reads the control list written by dv/sca/trace_signals.py and binds it to every core.
// Returns false, with the reason, if the file is unreadable or an entry is missing.
bool load_control_fields(VerilatedContext& context, const std::string& list_file, int cores,
                         std::vector<std::vector<ControlField>>& per_core, std::string& error);

}  // namespace ipk
