// Hash of the control trace: the block port handshakes and addresses, or the control fields of one core
#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "activity_trace.h"

namespace ipk {

template <class Top>
class ControlHash {
 public:
  // Control fields of one core from the control list; data fields are skipped
  std::vector<ControlField> internal;

  // The hash of the block's own ports instead of core fields
  bool block_ports = false;

  // Hash of each internal field on its own, to name the fields where two runs differ
  std::vector<uint64_t> field_values;

  void start() {
    field_values.assign(internal.size(), kOffset);
    value_ = kOffset;
    cycles_ = 0;
    running_ = true;
  }
  void stop() { running_ = false; }

  void sample(const Top& t) {
    if (!running_) return;
    if (block_ports) {
      // Payloads count only while their valid is high, because idle values are don't-care
      mix(t.s_axil_awready, t.s_axil_wready, t.s_axil_bvalid, t.s_axil_arready, t.s_axil_rvalid);
      mix(t.m_axi_awvalid, t.m_axi_wvalid, t.m_axi_bready, t.m_axi_arvalid, t.m_axi_rready, t.ent_ready_o, t.irq_o);
      if (t.m_axi_awvalid) mix(t.m_axi_awaddr, t.m_axi_awlen, t.m_axi_awid, t.m_axi_awsize, t.m_axi_awburst);
      if (t.m_axi_wvalid) mix(t.m_axi_wlast, t.m_axi_wstrb);
      if (t.m_axi_arvalid) mix(t.m_axi_araddr, t.m_axi_arlen, t.m_axi_arid);
    }

    // Fields inside the cores count in every cycle, valid or not
    for (size_t index = 0; index < internal.size(); ++index) {
      const ControlField& field = internal[index];
      if (field.data) continue;
      const PublicVariable& variable = field.variable;
      uint64_t before = value_;
      value_ = field_values[index];
      for (size_t element = 0; element < variable.elements; ++element) {
        if (field.width == 0) {
          const uint8_t* base = variable.data + element * variable.element_bytes;
          for (size_t i = 0; i < variable.element_bytes; ++i) byte(base[i]);
          continue;
        }
        for (uint32_t lsb = field.lsb; lsb < field.lsb + field.width; lsb += 64) {
          uint32_t width = field.lsb + field.width - lsb < 64 ? field.lsb + field.width - lsb : 64;
          mix(variable.field(lsb, width, element));
        }
      }
      field_values[index] = value_;
      value_ = before;
      mix(field_values[index]);
    }
    ++cycles_;
  }

  uint64_t value() const { return value_; }
  uint64_t cycles() const { return cycles_; }

 private:
  static constexpr uint64_t kOffset = 0xcbf29ce484222325ull;
  static constexpr uint64_t kPrime = 0x100000001b3ull;

  void byte(uint8_t b) {
    value_ ^= b;
    value_ *= kPrime;
  }

  template <class... Values>
  void mix(Values... values) {
    for (uint64_t value : {static_cast<uint64_t>(values)...}) {
      for (int i = 0; i < 8; ++i) byte(static_cast<uint8_t>(value >> (8 * i)));
    }
  }

  uint64_t value_ = kOffset;
  uint64_t cycles_ = 0;
  bool running_ = false;
};

}  // namespace ipk
