#include "activity_trace.h"

#include <cstring>
#include <fstream>
#include <regex>
#include <sstream>

#include "verilated.h"
#include "verilated_syms.h"

namespace ipk {

namespace {

size_t element_count(const VerilatedVar& variable) {
  size_t count = 1;
  for (int dim = 0; dim < variable.udims(); ++dim) count *= variable.unpackedRanges()[dim].elements();
  return count;
}

std::vector<std::string> split_tabs(const std::string& line) {
  std::vector<std::string> fields;
  std::stringstream stream(line);
  std::string field;
  while (std::getline(stream, field, '\t')) fields.push_back(field);
  return fields;
}

// g_core[2].u_core.u_mul.u_row.stage1_tag belongs to g_core[2].u_core.u_mul, u_sched.u_front.x to u_sched
std::string block_of(const std::string& design_name) {
  static const std::regex core_unit(R"(^(g_core\[\d+\]\.u_core\.[A-Za-z0-9_]+)\..*)");
  std::smatch match;
  if (std::regex_match(design_name, match, core_unit)) return match[1];
  size_t dot = design_name.find('.');
  return dot == std::string::npos ? std::string("top") : design_name.substr(0, dot);
}

}  // namespace

uint64_t PublicVariable::field(uint32_t lsb, uint32_t width, size_t element) const {
  if (width == 0) return 0;
  const uint8_t* base = data + element * element_bytes;
  unsigned __int128 gathered = 0;
  for (uint32_t at = (lsb + width - 1) / 8 + 1; at-- > lsb / 8;) gathered = gathered << 8 | base[at];
  uint64_t value = static_cast<uint64_t>(gathered >> (lsb % 8));
  return width < 64 ? value & ((uint64_t(1) << width) - 1) : value;
}

PublicVariable find_variable(VerilatedContext& context, const std::string& scope, const std::string& name) {
  PublicVariable found;
  const VerilatedScope* scope_pointer = context.scopeFind(scope.c_str());
  if (!scope_pointer) return found;
  const VerilatedVar* variable = scope_pointer->varFind(name.c_str());
  if (!variable || !variable->datap() || variable->isParam()) return found;
  found.data = static_cast<const uint8_t*>(variable->datap());
  found.element_bytes = variable->entSize();
  found.elements = element_count(*variable);
  found.bits = variable->entBits();
  return found;
}

std::string model_scope(const std::string& top, const std::string& path) {
  return "TOP." + top + (path.empty() ? "" : "." + path);
}

bool ActivityTrace::load(VerilatedContext& context, const std::string& list_file) {
  variables_.clear();
  missing_.clear();
  std::ifstream input(list_file);
  if (!input) {
    error_ = "cannot read the register list " + list_file;
    return false;
  }
  std::string line;
  while (std::getline(input, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::vector<std::string> fields = split_tabs(line);
    if (fields.size() != 4) {
      error_ = "unparsed line in " + list_file + ": " + line;
      return false;
    }
    PublicVariable variable = find_variable(context, fields[0], fields[1]);
    if (!variable.found()) {
      missing_.push_back(fields[3]);
      continue;
    }
    TracedVariable traced;
    traced.name = fields[0] + "." + fields[1];
    traced.block = block_of(fields[3]);
    traced.kind = fields[2];
    traced.data = variable.data;
    traced.bytes = variable.element_bytes * variable.elements;
    traced.bits = variable.bits * static_cast<uint32_t>(variable.elements);
    traced.previous.assign(traced.data, traced.data + traced.bytes);
    variables_.push_back(std::move(traced));
  }
  if (!missing_.empty()) {
    error_ = std::to_string(missing_.size()) + " registers of the list are not in the model, first " + missing_[0];
    return false;
  }
  if (variables_.empty()) {
    error_ = "the register list " + list_file + " is empty";
    return false;
  }
  return true;
}

void ActivityTrace::sample(uint64_t cycle) {
  CycleActivity activity;
  activity.cycle = cycle;
  for (uint32_t index = 0; index < variables_.size(); ++index) {
    TracedVariable& variable = variables_[index];
    uint8_t* previous = variable.previous.data();
    uint32_t distance = 0;
    size_t i = 0;
    for (; i + 8 <= variable.bytes; i += 8) {
      uint64_t now, before;
      std::memcpy(&now, variable.data + i, 8);
      std::memcpy(&before, previous + i, 8);
      if (now == before) continue;
      distance += __builtin_popcountll(now ^ before);
      std::memcpy(previous + i, &now, 8);
    }
    for (; i < variable.bytes; ++i) {
      distance += __builtin_popcount(variable.data[i] ^ previous[i]);
      previous[i] = variable.data[i];
    }
    if (distance) {
      activity.written.emplace_back(index, distance);
      activity.total_distance += distance;
    }
  }
  cycles_.push_back(std::move(activity));
}

std::vector<uint32_t> ActivityTrace::block_members(const std::string& block) const {
  std::vector<uint32_t> members;
  for (uint32_t index = 0; index < variables_.size(); ++index) {
    if (block.empty() || variables_[index].block == block) members.push_back(index);
  }
  return members;
}

bool load_control_fields(VerilatedContext& context, const std::string& list_file, int cores,
                         std::vector<std::vector<ControlField>>& per_core, std::string& error) {
  std::ifstream input(list_file);
  if (!input) {
    error = "cannot read the control list " + list_file;
    return false;
  }
  per_core.assign(cores, {});
  std::string line;
  while (std::getline(input, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::vector<std::string> fields = split_tabs(line);
    if (fields.size() != 6 || (fields[4] != "control" && fields[4] != "data")) {
      error = "unparsed line in " + list_file + ": " + line;
      return false;
    }
    for (int core = 0; core < cores; ++core) {
      std::string path = "g_core[" + std::to_string(core) + "]." + fields[0];
      ControlField field;
      field.name = path + "." + fields[5];
      field.variable = find_variable(context, model_scope("ipk_top", path), fields[1]);
      field.lsb = static_cast<uint32_t>(std::stoul(fields[2]));
      field.width = static_cast<uint32_t>(std::stoul(fields[3]));
      field.data = fields[4] == "data";
      if (!field.variable.found()) {
        error = "control list entry not in the model: " + path + "." + fields[1];
        return false;
      }
      if (field.lsb + field.width > field.variable.bits) {
        error = "field " + field.name + " lies outside its variable";
        return false;
      }
      per_core[core].push_back(field);
    }
  }
  if (per_core.empty() || per_core[0].empty()) {
    error = "the control list " + list_file + " is empty";
    return false;
  }
  return true;
}

}  // namespace ipk
