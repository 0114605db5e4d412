// C++ stand-in with the ports of ipk_top, used only to test the testbench models themselves
#pragma once

#include <cstdint>
#include <deque>
#include <vector>

#include "verilated.h"

namespace ipk {

// The ports of ipk_top, as plain members like a Verilator model's
struct TopPorts {
  // Inputs
  uint8_t clk_i = 0, rst_ni = 1;
  uint8_t s_axil_awvalid = 0, s_axil_wvalid = 0, s_axil_bready = 0, s_axil_arvalid = 0, s_axil_rready = 0;
  uint16_t s_axil_awaddr = 0, s_axil_araddr = 0;
  uint8_t s_axil_awprot = 0, s_axil_arprot = 0, s_axil_wstrb = 0;
  uint32_t s_axil_wdata = 0;
  uint8_t m_axi_awready = 0, m_axi_wready = 0, m_axi_bvalid = 0, m_axi_bid = 0, m_axi_bresp = 0;
  uint8_t m_axi_arready = 0, m_axi_rvalid = 0, m_axi_rid = 0, m_axi_rresp = 0, m_axi_rlast = 0;
  uint64_t m_axi_rdata = 0;
  uint8_t ent_valid_i = 0, ent_health_fail_i = 0;
  uint32_t ent_data_i = 0;

  // Outputs
  uint8_t s_axil_awready = 0, s_axil_wready = 0, s_axil_bvalid = 0, s_axil_bresp = 0;
  uint8_t s_axil_arready = 0, s_axil_rvalid = 0, s_axil_rresp = 0;
  uint32_t s_axil_rdata = 0;
  uint8_t m_axi_awvalid = 0, m_axi_awid = 0, m_axi_awlen = 0, m_axi_awsize = 0, m_axi_awburst = 0;
  uint8_t m_axi_awcache = 0, m_axi_awprot = 0;
  uint64_t m_axi_awaddr = 0;
  uint8_t m_axi_wvalid = 0, m_axi_wstrb = 0, m_axi_wlast = 0;
  uint64_t m_axi_wdata = 0;
  uint8_t m_axi_bready = 0;
  uint8_t m_axi_arvalid = 0, m_axi_arid = 0, m_axi_arlen = 0, m_axi_arsize = 0, m_axi_arburst = 0;
  uint8_t m_axi_arcache = 0, m_axi_arprot = 0;
  uint64_t m_axi_araddr = 0;
  uint8_t m_axi_rready = 0;
  uint8_t ent_ready_o = 0;
  uint8_t irq_o = 0;
};

// A small register file on the register port, a scripted manager on the memory port and an
// entropy sink. It keeps its ports quiet in reset and for two cycles after, like the block.
class LoopbackTop : public TopPorts {
 public:
  explicit LoopbackTop(VerilatedContext*) {}

  struct Burst {
    bool write;
    uint64_t address;
    uint8_t len;
    uint8_t id;
  };

  // Script for the manager port and what came back
  std::deque<Burst> script;
  uint64_t read_mismatches = 0;
  uint64_t read_beats = 0;
  uint64_t error_responses = 0;
  uint64_t entropy_words = 0;
  uint32_t entropy_xor = 0;
  uint32_t registers[64] = {};
  size_t max_reads = 8;

  static uint64_t pattern(uint64_t address) { return address * 0x9e3779b97f4a7c15ull ^ 0x0123456789abcdefull; }

  void eval() {
    if (!rst_ni) {
      in_reset_ = 2;
      clear_state();
    } else if (clk_i && !last_clk_) {
      edge();
    }
    last_clk_ = clk_i;
    outputs();
  }

  void final() {}

 private:
  void clear_state() {
    aw_taken_ = w_taken_ = b_pending_ = r_pending_ = false;
    active_.clear();
    write_beat_ = 0;
    writing_ = false;
    outstanding_.clear();
  }

  void edge() {
    if (in_reset_ > 0) {
      --in_reset_;
      return;
    }

    // Register port
    if (s_axil_awvalid && s_axil_awready) {
      aw_taken_ = true;
      aw_address_ = s_axil_awaddr;
    }
    if (s_axil_wvalid && s_axil_wready) {
      w_taken_ = true;
      w_data_ = s_axil_wdata;
      w_strobe_ = s_axil_wstrb;
    }
    if (s_axil_bvalid && s_axil_bready) b_pending_ = false;
    if (aw_taken_ && w_taken_ && !b_pending_) {
      if (w_strobe_ == 0xf && aw_address_ < 0x100) registers[aw_address_ >> 2] = w_data_;
      aw_taken_ = w_taken_ = false;
      b_pending_ = true;
    }
    if (s_axil_rvalid && s_axil_rready) r_pending_ = false;
    if (s_axil_arvalid && s_axil_arready) {
      r_data_ = s_axil_araddr < 0x100 ? registers[s_axil_araddr >> 2] : 0;
      r_pending_ = true;
    }

    // Manager port: issue the script, at most eight reads in flight, one write at a time
    if (m_axi_arvalid && m_axi_arready) {
      outstanding_.push_back(script.front());
      script.pop_front();
    }
    if (m_axi_awvalid && m_axi_awready) {
      active_.push_back(script.front());
      script.pop_front();
      writing_ = true;
      write_beat_ = 0;
    }
    if (m_axi_wvalid && m_axi_wready) {
      if (++write_beat_ > active_.front().len) {
        active_.pop_front();
        writing_ = false;
      }
    }
    if (m_axi_bvalid && m_axi_bready) error_responses += m_axi_bresp >= 2;
    if (m_axi_rvalid && m_axi_rready) {
      ++read_beats;
      for (auto it = outstanding_.begin(); it != outstanding_.end(); ++it) {
        if (it->id != m_axi_rid) continue;
        uint64_t address = it->address + 8 * beat_of_[m_axi_rid];
        if (m_axi_rresp >= 2) {
          ++error_responses;
        } else if (m_axi_rdata != pattern(address)) {
          ++read_mismatches;
        }
        ++beat_of_[m_axi_rid];
        if (m_axi_rlast) {
          beat_of_[m_axi_rid] = 0;
          outstanding_.erase(it);
        }
        break;
      }
    }

    // Entropy sink takes every other word
    if (ent_valid_i && ent_ready_o) {
      ++entropy_words;
      entropy_xor ^= ent_data_i;
    }
    entropy_toggle_ = !entropy_toggle_;
  }

  void outputs() {
    bool live = rst_ni && in_reset_ == 0;
    s_axil_awready = live && !aw_taken_ && !b_pending_;
    s_axil_wready = live && !w_taken_ && !b_pending_;
    s_axil_bvalid = live && b_pending_;
    s_axil_bresp = 0;
    s_axil_arready = live && !r_pending_;
    s_axil_rvalid = live && r_pending_;
    s_axil_rdata = r_data_;
    s_axil_rresp = 0;

    bool next_read = live && !script.empty() && !script.front().write && outstanding_.size() < max_reads && !writing_;
    bool next_write = live && !script.empty() && script.front().write && !writing_ && outstanding_.empty();
    m_axi_arvalid = next_read;
    m_axi_awvalid = next_write;
    if (!script.empty()) {
      const Burst& b = script.front();
      m_axi_araddr = m_axi_awaddr = b.address;
      m_axi_arlen = m_axi_awlen = b.len;
      m_axi_arid = m_axi_awid = b.id;
    }
    m_axi_arsize = m_axi_awsize = 3;
    m_axi_arburst = m_axi_awburst = 1;
    m_axi_arcache = m_axi_awcache = 2;
    m_axi_arprot = m_axi_awprot = 0;
    m_axi_wvalid = live && writing_;
    if (writing_) {
      const Burst& b = active_.front();
      m_axi_wdata = pattern(b.address + 8 * write_beat_);
      m_axi_wlast = write_beat_ == b.len;
    }
    m_axi_wstrb = 0xff;
    m_axi_bready = live;
    m_axi_rready = live;
    ent_ready_o = live && entropy_toggle_;
    irq_o = live && (registers[6] & 1);
  }

  uint8_t last_clk_ = 0;
  int in_reset_ = 0;
  bool aw_taken_ = false, w_taken_ = false, b_pending_ = false, r_pending_ = false;
  uint16_t aw_address_ = 0;
  uint32_t w_data_ = 0, r_data_ = 0;
  uint8_t w_strobe_ = 0;
  std::deque<Burst> active_;
  std::vector<Burst> outstanding_;
  uint32_t beat_of_[16] = {};
  uint32_t write_beat_ = 0;
  bool writing_ = false;
  bool entropy_toggle_ = false;
};

}  // namespace ipk
