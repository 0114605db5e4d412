#include "activity_trace.h"

#include <set>

#include "verilated.h"
#include "verilated_syms.h"

namespace ipk {

namespace {

size_t variable_bytes(const VerilatedVar& variable) {
  size_t bytes = variable.entSize();
  for (int dim = 0; dim < variable.udims(); ++dim) bytes *= variable.unpackedRanges()[dim].elements();
  return bytes;
}

bool is_port_name(const std::string& name) {
  auto ends = [&](const char* suffix) {
    std::string s(suffix);
    return name.size() > s.size() && name.compare(name.size() - s.size(), s.size(), s) == 0;
  };
  return ends("_i") || ends("_o") || ends("_ni") || ends("_no");
}

}  // namespace

bool ActivityTrace::attach(VerilatedContext& context, const std::string& register_pattern,
                           const std::string& scope_pattern) {
  const VerilatedScopeNameMap* scopes = context.scopeNameMap();
  if (!scopes) return false;
  std::regex registers(register_pattern);
  std::regex scope_filter(scope_pattern);

  for (int pass = 0; pass < 2 && variables_.empty(); ++pass) {
    std::set<const void*> seen;
    fell_back_ = pass == 1;
    for (const auto& scope : *scopes) {
      std::string scope_name = scope.first;
      // TOP.TOP holds only the ports of the top module
      if (scope_name == "TOP.TOP" || scope_name.rfind("TOP.", 0) != 0) continue;
      if (!std::regex_match(scope_name, scope_filter) || !scope.second->varsp()) continue;
      for (const auto& entry : *scope.second->varsp()) {
        const VerilatedVar& variable = entry.second;
        std::string name = entry.first;
        if (variable.isParam() || !variable.datap() || seen.count(variable.datap())) continue;
        bool wanted = pass == 0 ? std::regex_match(name, registers) : !is_port_name(name);
        if (!wanted) continue;
        seen.insert(variable.datap());
        TracedVariable traced;
        traced.name = scope_name + "." + name;
        traced.data = static_cast<const uint8_t*>(variable.datap());
        traced.bytes = variable_bytes(variable);
        traced.bits = variable.entBits();
        traced.previous.assign(traced.data, traced.data + traced.bytes);
        variables_.push_back(std::move(traced));
      }
    }
  }
  return !variables_.empty();
}

void ActivityTrace::sample(uint64_t cycle) {
  CycleActivity activity;
  activity.cycle = cycle;
  for (uint32_t index = 0; index < variables_.size(); ++index) {
    TracedVariable& variable = variables_[index];
    uint32_t distance = 0;
    for (size_t i = 0; i < variable.bytes; ++i) {
      uint8_t now = variable.data[i];
      distance += __builtin_popcount(now ^ variable.previous[i]);
      variable.previous[i] = now;
    }
    if (distance) {
      activity.written.emplace_back(index, distance);
      activity.total_distance += distance;
    }
  }
  cycles_.push_back(std::move(activity));
}

std::vector<const TracedVariable*> ActivityTrace::select(const std::string& pattern) const {
  std::regex filter(pattern);
  std::vector<const TracedVariable*> chosen;
  for (const TracedVariable& variable : variables_) {
    if (std::regex_search(variable.name, filter)) chosen.push_back(&variable);
  }
  return chosen;
}

}  // namespace ipk
