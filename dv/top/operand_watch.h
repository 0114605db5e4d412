// Operand beats on the multiplier request port of every core, read through the model's public variables
#pragma once

#include <cstdint>
#include <cstring>
#include <string>
#include <vector>

#include "ipk_bn.h"
#include "verilated.h"
#include "verilated_syms.h"

namespace ipk {

// mul_req_t, packed from the top: lead, mod_sel, plain, dst (5 bits), chunk (2 bits), last, a, b
constexpr uint32_t kRequestBits = 523;
constexpr int kChunkWords = 4;
constexpr int kLastBit = 512;
constexpr int kChunkShift = 513;
constexpr int kModSelBit = 521;

struct Product {
  bool order = false;
  Words a;
  Words b;
};

class OperandWatch {
 public:
  // Every scope with the multiplier's request port and secret mode input is one ipk_mul
  bool attach(VerilatedContext& context, std::string& why) {
    const VerilatedScopeNameMap* scopes = context.scopeNameMap();
    if (!scopes) {
      why = "no scope map, the model needs the multiplier ports public (trace model)";
      return false;
    }
    for (const auto& scope : *scopes) {
      const VerilatedVarNameMap* variables = scope.second->varsp();
      if (!variables) continue;
      auto find = [&](const char* name) -> const VerilatedVar* {
        auto it = variables->find(name);
        return it == variables->end() ? nullptr : &it->second;
      };
      const VerilatedVar* request = find("req_i");
      const VerilatedVar* valid = find("req_valid_i");
      const VerilatedVar* ready = find("req_ready_o");
      if (!request || !valid || !ready || !find("secret_i") || !find("row_dummy_o")) continue;
      if (request->entBits() != kRequestBits) {
        why = std::string(scope.first) + ".req_i has " + std::to_string(request->entBits()) + " bits";
        return false;
      }
      Port port;
      port.scope = scope.first;
      port.request = static_cast<const uint8_t*>(request->datap());
      port.valid = static_cast<const uint8_t*>(valid->datap());
      port.ready = static_cast<const uint8_t*>(ready->datap());
      ports_.push_back(port);
    }
    return true;
  }

  size_t ports() const { return ports_.size(); }
  const std::vector<Product>& products() const { return products_; }
  uint64_t beats() const { return beats_; }

  // Called after each rising edge, when the port shows what the next edge takes
  void sample() {
    for (Port& port : ports_) {
      if (!(*port.valid & 1) || !(*port.ready & 1)) continue;
      ++beats_;
      const uint8_t* data = port.request;
      int chunk = (bit(data, kChunkShift) | bit(data, kChunkShift + 1) << 1);
      if (chunk == 0) port.open = Product();
      port.open.order = bit(data, kModSelBit);
      for (int w = 0; w < kChunkWords; ++w) {
        port.open.a.push_back(word(data, 256 + 64 * w));
        port.open.b.push_back(word(data, 64 * w));
      }
      if (bit(data, kLastBit)) products_.push_back(port.open);
    }
  }

 private:
  struct Port {
    std::string scope;
    const uint8_t* request = nullptr;
    const uint8_t* valid = nullptr;
    const uint8_t* ready = nullptr;
    Product open;
  };

  static int bit(const uint8_t* data, int index) { return (data[index / 8] >> (index % 8)) & 1; }
  static uint64_t word(const uint8_t* data, int first_bit) {
    uint64_t value = 0;
    std::memcpy(&value, data + first_bit / 8, sizeof(value));
    return value;
  }

  std::vector<Port> ports_;
  std::vector<Product> products_;
  uint64_t beats_ = 0;
};

}  // namespace ipk
