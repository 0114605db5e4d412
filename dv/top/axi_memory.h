// Memory on the AXI4 manager port: sparse store, random timing, error injection, protocol checks
#pragma once

#include <algorithm>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <string>
#include <unordered_map>
#include <vector>

#include "ipk_check.h"
#include "ipk_job.h"
#include "ipk_random.h"
#include "sim_clock.h"

namespace ipk {

struct MemoryTiming {
  double aw_ready = 0.7;
  double w_ready = 0.7;
  double ar_ready = 0.7;
  double r_valid = 0.8;
  double b_valid = 0.8;
  uint32_t read_latency_min = 2;
  uint32_t read_latency_max = 24;
  uint32_t write_latency_min = 1;
  uint32_t write_latency_max = 12;
  bool reorder_ids = true;
};

struct ErrorRange {
  uint64_t base;
  uint64_t limit;
  uint8_t response;  // 2 SLVERR, 3 DECERR
  bool reads;
  bool writes;
};

struct ReadBurst {
  uint64_t address;
  uint32_t beats;
  uint8_t id;
  uint64_t accept_cycle;
  uint64_t ready_cycle = 0;
  uint32_t sent = 0;
};

struct WriteBurst {
  uint64_t address;
  uint32_t beats;
  uint8_t id;
  uint64_t accept_cycle;
  uint32_t received = 0;
  bool failed = false;
  uint64_t ready_cycle = 0;
  uint64_t response_cycle = 0;
};

struct WriteBeat {
  uint64_t address;
  uint64_t data;
  uint8_t strobe;
  uint64_t cycle;
};

class SparseMemory : public MemoryView {
 public:
  uint64_t word(uint64_t address) const override {
    auto it = words_.find(address & ~uint64_t(7));
    return it == words_.end() ? 0 : it->second;
  }
  bool read_fails(uint64_t address, uint64_t words) const override { return error_for(address, words, true) != 0; }
  bool write_fails(uint64_t address, uint64_t words) const override { return error_for(address, words, false) != 0; }

  void set(uint64_t address, uint64_t value) { words_[address & ~uint64_t(7)] = value; }
  void put(uint64_t address, const std::vector<uint64_t>& values) {
    for (size_t i = 0; i < values.size(); ++i) set(address + 8 * i, values[i]);
  }
  void put(uint64_t address, const Bn& value, int count) { put(address, value.words(count)); }
  std::vector<uint64_t> get(uint64_t address, size_t count) const {
    std::vector<uint64_t> values(count);
    for (size_t i = 0; i < count; ++i) values[i] = word(address + 8 * i);
    return values;
  }
  void fill(uint64_t address, size_t count, uint64_t value) {
    for (size_t i = 0; i < count; ++i) set(address + 8 * i, value);
  }

  void add_error(const ErrorRange& range) { errors_.push_back(range); }
  void clear_errors() { errors_.clear(); }

  // Response code for a range of words, 0 when every word is fine
  uint8_t error_for(uint64_t address, uint64_t words, bool read) const {
    for (const ErrorRange& range : errors_) {
      if ((read ? range.reads : range.writes) && address < range.limit && address + 8 * words > range.base) {
        return range.response;
      }
    }
    return 0;
  }

 private:
  std::unordered_map<uint64_t, uint64_t> words_;
  std::vector<ErrorRange> errors_;
};

template <class Top>
class AxiMemory : public Component<Top> {
 public:
  AxiMemory(SparseMemory& store, Checker& checker, uint64_t seed) : store_(store), checker_(checker), random_(seed) {}

  MemoryTiming timing;
  static constexpr uint32_t kMaxReadsOutstanding = 8;

  // Observed traffic, for tests that time jobs or scan data
  std::vector<ReadBurst> reads;
  std::vector<WriteBurst> writes;
  std::vector<WriteBeat> beats;
  std::function<void(const WriteBeat&)> on_write_beat;

  // Earliest cycle of a burst's write response, so a test can answer one burst at a cycle it chooses
  std::function<uint64_t(const WriteBurst&)> response_not_before;

  void drive(Top& top, uint64_t cycle) override {
    top.m_axi_arready = random_.chance(timing.ar_ready);
    top.m_axi_awready = random_.chance(timing.aw_ready);
    top.m_axi_wready = random_.chance(timing.w_ready);
    drive_read(top, cycle);
    drive_write_response(top, cycle);
  }

  void sample(const Top& top, uint64_t cycle) override {
    check_stable(top);
    sample_read_address(top, cycle);
    sample_read_data(top);
    sample_write_address(top, cycle);
    sample_write_data(top, cycle);
    sample_write_response(top, cycle);
  }

  void reseed(uint64_t seed) { random_ = Random(seed); }

  void reset() override {
    read_queue_.clear();
    active_read_ = -1;
    write_queue_.clear();
    pending_beats_.clear();
    responses_.clear();
    active_response_ = -1;
    outstanding_reads_ = 0;
    r_held_ = false;
    b_held_ = false;
    held_ = {};
  }

  uint32_t outstanding_reads() const { return outstanding_reads_; }
  bool idle() const { return read_queue_.empty() && write_queue_.empty() && responses_.empty() && pending_beats_.empty(); }

 private:
  struct PendingBeat {
    uint64_t data;
    uint8_t strobe;
    bool last;
    uint64_t cycle;
  };

  // Payload seen last cycle while valid was high and ready low
  struct Held {
    bool ar = false;
    uint64_t ar_payload = 0;
    bool aw = false;
    uint64_t aw_payload = 0;
    bool w = false;
    uint64_t w_data = 0;
    uint32_t w_flags = 0;
  };

  static uint64_t address_payload(uint64_t address, uint32_t len, uint32_t size, uint32_t burst, uint32_t id) {
    return address ^ (uint64_t(len) << 40) ^ (uint64_t(size) << 48) ^ (uint64_t(burst) << 51) ^ (uint64_t(id) << 54);
  }

  void check_stable(const Top& top) {
    uint64_t ar = address_payload(top.m_axi_araddr, top.m_axi_arlen, top.m_axi_arsize, top.m_axi_arburst, top.m_axi_arid);
    uint64_t aw = address_payload(top.m_axi_awaddr, top.m_axi_awlen, top.m_axi_awsize, top.m_axi_awburst, top.m_axi_awid);
    uint32_t w_flags = uint32_t(top.m_axi_wstrb) | uint32_t(top.m_axi_wlast) << 8;
    if (held_.ar) checker_.check(top.m_axi_arvalid && ar == held_.ar_payload, "AR held stable until ready");
    if (held_.aw) checker_.check(top.m_axi_awvalid && aw == held_.aw_payload, "AW held stable until ready");
    if (held_.w) {
      checker_.check(top.m_axi_wvalid && top.m_axi_wdata == held_.w_data && w_flags == held_.w_flags,
                     "W held stable until ready");
    }
    held_.ar = top.m_axi_arvalid && !top.m_axi_arready;
    held_.ar_payload = ar;
    held_.aw = top.m_axi_awvalid && !top.m_axi_awready;
    held_.aw_payload = aw;
    held_.w = top.m_axi_wvalid && !top.m_axi_wready;
    held_.w_data = top.m_axi_wdata;
    held_.w_flags = w_flags;
  }

  bool check_burst(const char* channel, uint64_t address, uint32_t len, uint32_t size, uint32_t burst, uint32_t cache,
                   uint32_t prot) {
    std::string tag = std::string(channel) + " burst at 0x" + hex(address);
    bool ok = true;
    ok &= checker_.check(burst == 1, tag + ": INCR");
    ok &= checker_.check(size == 3, tag + ": size 3");
    ok &= checker_.check(len <= 15, tag + ": at most 16 beats");
    ok &= checker_.check((address & 7) == 0, tag + ": 8-byte aligned");
    ok &= checker_.check(address < kAddressSpan, tag + ": 40-bit address");
    ok &= checker_.check((address & 0xfff) + 8 * (uint64_t(len) + 1) <= 0x1000, tag + ": within 4 KiB");
    ok &= checker_.check(cache == 2 && prot == 0, tag + ": cache 0010 and prot 000");
    return ok;
  }

  static std::string hex(uint64_t value) {
    char text[24];
    std::snprintf(text, sizeof(text), "%llx", static_cast<unsigned long long>(value));
    return text;
  }

  void sample_read_address(const Top& top, uint64_t cycle) {
    if (!(top.m_axi_arvalid && top.m_axi_arready)) return;
    check_burst("read", top.m_axi_araddr, top.m_axi_arlen, top.m_axi_arsize, top.m_axi_arburst, top.m_axi_arcache,
                top.m_axi_arprot);
    ++outstanding_reads_;
    checker_.check(outstanding_reads_ <= kMaxReadsOutstanding, "at most eight reads outstanding");
    ReadBurst burst{top.m_axi_araddr, uint32_t(top.m_axi_arlen) + 1, uint8_t(top.m_axi_arid), cycle};
    burst.ready_cycle = cycle + timing.read_latency_min +
                        random_.below(timing.read_latency_max - timing.read_latency_min + 1);
    read_queue_.push_back(burst);
    reads.push_back(burst);
  }

  // Picks the next burst to answer: in order per ID, any order across IDs when allowed
  void choose_read(uint64_t cycle) {
    if (active_read_ >= 0 || read_queue_.empty()) return;
    std::vector<int> ready;
    std::map<uint8_t, bool> seen;
    for (size_t i = 0; i < read_queue_.size(); ++i) {
      uint8_t id = read_queue_[i].id;
      if (seen[id]) continue;
      seen[id] = true;
      if (read_queue_[i].ready_cycle <= cycle) ready.push_back(static_cast<int>(i));
      if (!timing.reorder_ids) break;
    }
    if (ready.empty()) return;
    active_read_ = ready[random_.below(static_cast<uint32_t>(ready.size()))];
  }

  void drive_read(Top& top, uint64_t cycle) {
    choose_read(cycle);
    top.m_axi_rvalid = 0;
    if (active_read_ < 0 || !(r_held_ || random_.chance(timing.r_valid))) return;
    const ReadBurst& burst = read_queue_[active_read_];
    uint64_t address = burst.address + 8 * burst.sent;
    top.m_axi_rvalid = 1;
    top.m_axi_rid = burst.id;
    top.m_axi_rdata = store_.word(address);
    top.m_axi_rresp = store_.error_for(address, 1, true);
    top.m_axi_rlast = burst.sent + 1 == burst.beats;
  }

  // A beat once offered stays offered until taken
  void sample_read_data(const Top& top) {
    if (!top.m_axi_rvalid) return;
    r_held_ = !top.m_axi_rready;
    if (r_held_) return;
    ReadBurst& burst = read_queue_[active_read_];
    if (++burst.sent == burst.beats) {
      read_queue_.erase(read_queue_.begin() + active_read_);
      active_read_ = -1;
      --outstanding_reads_;
    }
  }

  void sample_write_address(const Top& top, uint64_t cycle) {
    if (!(top.m_axi_awvalid && top.m_axi_awready)) return;
    check_burst("write", top.m_axi_awaddr, top.m_axi_awlen, top.m_axi_awsize, top.m_axi_awburst, top.m_axi_awcache,
                top.m_axi_awprot);
    write_queue_.push_back(WriteBurst{top.m_axi_awaddr, uint32_t(top.m_axi_awlen) + 1, uint8_t(top.m_axi_awid), cycle});
    absorb_beats(cycle);
  }

  void sample_write_data(const Top& top, uint64_t cycle) {
    if (!(top.m_axi_wvalid && top.m_axi_wready)) return;
    checker_.check(top.m_axi_wstrb == 0xff, "write strobes always full");
    pending_beats_.push_back(PendingBeat{top.m_axi_wdata, uint8_t(top.m_axi_wstrb), bool(top.m_axi_wlast), cycle});
    absorb_beats(cycle);
  }

  // Write data may arrive before its address, so beats wait for the oldest open burst
  void absorb_beats(uint64_t cycle) {
    while (!pending_beats_.empty()) {
      WriteBurst* open = nullptr;
      for (WriteBurst& burst : write_queue_) {
        if (burst.received < burst.beats) {
          open = &burst;
          break;
        }
      }
      if (!open) return;
      PendingBeat beat = pending_beats_.front();
      pending_beats_.pop_front();
      uint64_t address = open->address + 8 * open->received;
      bool last = ++open->received == open->beats;
      checker_.check(beat.last == last, "WLAST on exactly the last beat");
      WriteBeat record{address, beat.data, beat.strobe, beat.cycle};
      beats.push_back(record);
      if (on_write_beat) on_write_beat(record);
      if (store_.error_for(address, 1, false)) {
        open->failed = true;
      } else {
        store_.set(address, beat.data);
      }
      if (last) {
        open->ready_cycle = cycle + timing.write_latency_min +
                            random_.below(timing.write_latency_max - timing.write_latency_min + 1);
        if (response_not_before) open->ready_cycle = std::max(open->ready_cycle, response_not_before(*open));
        responses_.push_back(*open);
        write_queue_.erase(write_queue_.begin() + (open - &write_queue_[0]));
      }
    }
  }

  void drive_write_response(Top& top, uint64_t cycle) {
    if (active_response_ < 0 && !responses_.empty()) {
      std::vector<int> ready;
      std::map<uint8_t, bool> seen;
      for (size_t i = 0; i < responses_.size(); ++i) {
        uint8_t id = responses_[i].id;
        if (seen[id]) continue;
        seen[id] = true;
        if (responses_[i].ready_cycle <= cycle) ready.push_back(static_cast<int>(i));
        if (!timing.reorder_ids) break;
      }
      if (!ready.empty()) active_response_ = ready[random_.below(static_cast<uint32_t>(ready.size()))];
    }
    top.m_axi_bvalid = 0;
    if (active_response_ < 0 || !(b_held_ || random_.chance(timing.b_valid))) return;
    const WriteBurst& burst = responses_[active_response_];
    top.m_axi_bvalid = 1;
    top.m_axi_bid = burst.id;
    top.m_axi_bresp = burst.failed ? store_.error_for(burst.address, burst.beats, false) : 0;
  }

  void sample_write_response(const Top& top, uint64_t cycle) {
    if (!top.m_axi_bvalid) return;
    if (!top.m_axi_bready) {
      b_held_ = true;
      return;
    }
    b_held_ = false;
    WriteBurst burst = responses_[active_response_];
    responses_.erase(responses_.begin() + active_response_);
    active_response_ = -1;
    burst.response_cycle = cycle;
    writes.push_back(burst);
  }

  SparseMemory& store_;
  Checker& checker_;
  Random random_;

  std::vector<ReadBurst> read_queue_;
  int active_read_ = -1;
  std::vector<WriteBurst> write_queue_;
  std::deque<PendingBeat> pending_beats_;
  std::vector<WriteBurst> responses_;
  int active_response_ = -1;
  uint32_t outstanding_reads_ = 0;
  bool r_held_ = false;
  bool b_held_ = false;
  Held held_;
};

}  // namespace ipk
