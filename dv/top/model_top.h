// Stand-in for ipk_top built on the reference model, to exercise the testbench before the RTL exists
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <vector>

#include "axi_memory.h"
#include "ipk_job.h"
#include "ipk_ops.h"
#include "ipk_random.h"
#include "ipk_regs.h"
#include "loopback_top.h"

namespace ipk {

class ModelTop : public TopPorts {
 public:
  explicit ModelTop(VerilatedContext*) { clear(); }

  // Operands are read through this view; descriptors, results and records go over the bus
  void attach(SparseMemory* memory) { memory_ = memory; }

  uint64_t core_cycles = 20000;

  void eval() {
    if (!rst_ni) {
      in_reset_ = 2;
      clear();
    } else if (clk_i && !last_clk_) {
      edge();
    }
    last_clk_ = clk_i;
    outputs();
  }
  void final() {}

 private:
  enum class Stage { kFetching, kStaged, kRunning, kWriting, kRecording, kDone };

  struct Job {
    int ring;
    uint32_t index;
    Stage stage;
    Descriptor descriptor;
    Prediction prediction;
    Status status = Status::kOk;
    std::vector<uint64_t> result;
    int core = -1;
    uint64_t done_cycle = 0;
    int writes_open = 0;
    bool arrived = false;
    bool predicted = false;
    bool bus_failed = false;
  };

  struct Ring {
    uint64_t base = 0, cq_base = 0;
    uint32_t size = 2, context = 0, priority = 0, weight = 1;
    bool enable = false;
    uint32_t tail = 0, head = 0, cq_head = 0, cq_tail = 0;
    uint32_t cq_next = 0;
    bool phase = true;
    bool error = false;
    uint32_t cause = 0;
  };

  struct Read {
    uint64_t address;
    uint8_t len;
    int job;
    std::vector<uint64_t> data;
    bool failed = false;
  };

  struct Write {
    uint64_t address;
    std::vector<uint64_t> data;
    int job;
  };

  void clear() {
    ctrl_enable_ = false;
    irq_status_ = irq_enable_ = 0;
    irq_o_next_ = false;
    next_ring_ = 0;
    err_info_ = 0;
    err_addr_ = 0;
    rings_ = {};
    windows_ = {};
    slots_ = KeySlots();
    sweep_ = 600;
    jobs_.clear();
    cores_.fill(-1);
    reads_.clear();
    read_queue_.clear();
    read_id_ = -1;
    next_write_id_ = -1;
    write_queue_.clear();
    writes_in_flight_.clear();
    w_beat_ = 0;
    aw_done_ = false;
    aw_taken_ = w_taken_ = b_pending_ = r_pending_ = false;
  }

  uint32_t entries(const Ring& ring) const { return 1u << ring.size; }

  uint32_t read_register(uint16_t address) {
    address &= ~uint16_t(3);
    if (address == IPK_ID) return IPK_ID_VALUE;
    if (address == IPK_VERSION) return IPK_VERSION_VALUE;
    if (address == IPK_HWCFG) return IPK_HWCFG_VALUE;
    if (address == IPK_CTRL) return ctrl_enable_;
    if (address == IPK_STATUS) {
      uint32_t busy = 0;
      for (int c = 0; c < 4; ++c) busy |= (cores_[c] >= 0) << c;
      bool idle = true;
      for (const Job& job : jobs_) idle &= job.stage == Stage::kDone;
      return (sweep_ > 0) | (ent_health_fail_i ? IPK_STATUS_ENT_FAIL : 0) | (idle ? IPK_STATUS_IDLE : 0) |
             busy << IPK_STATUS_CORE_BUSY_SHIFT;
    }
    if (address == IPK_IRQ_STATUS) return irq_status_;
    if (address == IPK_IRQ_ENABLE) return irq_enable_;
    if (address == IPK_ERR_INFO) return err_info_;
    if (address == IPK_ERR_ADDR_LO) return static_cast<uint32_t>(err_addr_);
    if (address == IPK_ERR_ADDR_HI) return static_cast<uint32_t>(err_addr_ >> 32);
    if (address >= IPK_KEY_META_BASE && address < IPK_KEY_META_BASE + 128) return slots_[(address - IPK_KEY_META_BASE) / 4].meta();
    if (address >= IPK_RING_BASE && address < IPK_RING_BASE + 16 * IPK_RING_STRIDE) {
      const Ring& ring = rings_[(address - IPK_RING_BASE) / IPK_RING_STRIDE];
      switch (address % IPK_RING_STRIDE) {
        case IPK_RING_BASE_LO: return static_cast<uint32_t>(ring.base);
        case IPK_RING_BASE_HI: return static_cast<uint32_t>(ring.base >> 32);
        case IPK_RING_CQ_BASE_LO: return static_cast<uint32_t>(ring.cq_base);
        case IPK_RING_CQ_BASE_HI: return static_cast<uint32_t>(ring.cq_base >> 32);
        case IPK_RING_CFG: return ring.size | ring.context << 8 | ring.priority << 16 | ring.weight << 24;
        case IPK_RING_CTRL: return ring.enable;
        case IPK_RING_STATE:
          return (ring.enable && !ring.error ? 1u : 0u) | (ring_busy(&ring - &rings_[0]) ? 2u : 0u) |
                 (ring.error ? IPK_RING_STATE_ERROR : 0u) | ring.cause << IPK_RING_STATE_CAUSE_SHIFT;
        case IPK_RING_TAIL: return ring.tail;
        case IPK_RING_HEAD: return ring.head;
        case IPK_RING_CQ_HEAD: return ring.cq_head;
        case IPK_RING_CQ_TAIL: return ring.cq_tail;
        default: return 0;
      }
    }
    if (address >= IPK_CTX_BASE && address < IPK_CTX_BASE + 16 * IPK_CTX_STRIDE) {
      const Window& window = windows_[(address - IPK_CTX_BASE) / IPK_CTX_STRIDE];
      switch (address % IPK_CTX_STRIDE) {
        case IPK_CTX_BASE_LO: return static_cast<uint32_t>(window.base);
        case IPK_CTX_BASE_HI: return static_cast<uint32_t>(window.base >> 32);
        case IPK_CTX_LIMIT_LO: return static_cast<uint32_t>(window.limit);
        default: return static_cast<uint32_t>(window.limit >> 32);
      }
    }
    return 0;
  }

  bool ring_busy(long ring) const {
    for (const Job& job : jobs_) {
      if (job.ring == ring && job.stage != Stage::kDone) return true;
    }
    return false;
  }

  void write_register(uint16_t address, uint32_t value) {
    address &= ~uint16_t(3);
    if (address == IPK_CTRL) ctrl_enable_ = value & 1;
    if (address == IPK_IRQ_STATUS) irq_status_ &= ~value;
    if (address == IPK_IRQ_ENABLE) irq_enable_ = value & IPK_IRQ_RING_MASK;
    if (address == IPK_ERR_INFO && (value & IPK_ERR_INFO_VALID)) err_info_ = 0, err_addr_ = 0;
    if (address >= IPK_RING_BASE && address < IPK_RING_BASE + 16 * IPK_RING_STRIDE) {
      int r = (address - IPK_RING_BASE) / IPK_RING_STRIDE;
      Ring& ring = rings_[r];
      auto set_low = [](uint64_t& field, uint32_t low, uint32_t mask) { field = (field & ~0xffffffffull) | (low & mask); };
      auto set_high = [](uint64_t& field, uint32_t high) { field = (field & 0xffffffffull) | uint64_t(high & 0xff) << 32; };
      bool quiet = !ring.enable && !ring_busy(r);
      switch (address % IPK_RING_STRIDE) {
        case IPK_RING_BASE_LO: if (quiet) set_low(ring.base, value, IPK_RING_BASE_LO_MASK); break;
        case IPK_RING_BASE_HI: if (quiet) set_high(ring.base, value); break;
        case IPK_RING_CQ_BASE_LO: if (quiet) set_low(ring.cq_base, value, IPK_RING_CQ_BASE_LO_MASK); break;
        case IPK_RING_CQ_BASE_HI: if (quiet) set_high(ring.cq_base, value); break;
        case IPK_RING_CFG:
          if (!quiet) break;
          ring.size = std::min(12u, std::max(2u, value & 0xf));
          ring.context = (value >> 8) & 0xf;
          ring.priority = (value >> 16) & 3;
          ring.weight = std::max(1u, (value >> 24) & 0xf);
          break;
        case IPK_RING_CTRL:
          if (value & IPK_RING_CTRL_RESET) {
            discard(r);
            Ring cleared = ring;
            cleared.enable = false;
            cleared.tail = cleared.head = cleared.cq_head = cleared.cq_tail = cleared.cq_next = 0;
            cleared.phase = true;
            cleared.error = false;
            cleared.cause = 0;
            ring = cleared;
            irq_status_ &= ~(1u << r);
          } else if (ring.error) {
          } else if (value & IPK_RING_CTRL_ABORT) {
            ring.enable = false;
            abort(r);
          } else {
            ring.enable = value & 1;
          }
          break;
        case IPK_RING_TAIL: ring.tail = value % entries(ring); break;
        case IPK_RING_CQ_HEAD: ring.cq_head = value % entries(ring); break;
        default: break;
      }
    }
    if (address >= IPK_CTX_BASE && address < IPK_CTX_BASE + 16 * IPK_CTX_STRIDE) {
      Window& window = windows_[(address - IPK_CTX_BASE) / IPK_CTX_STRIDE];
      uint64_t& field = (address % IPK_CTX_STRIDE) < 8 ? window.base : window.limit;
      if (address % 8 == 0) {
        field = (field & ~0xffffffffull) | (value & IPK_CTX_LO_MASK);
      } else {
        field = (field & 0xffffffffull) | uint64_t(value & 0xff) << 32;
      }
    }
  }

  // Jobs of a ring dropped without a record; writes already queued still go out
  void discard(int ring) {
    for (Job& job : jobs_) {
      if (job.ring != ring || job.stage == Stage::kDone) continue;
      if (job.core >= 0) cores_[job.core] = -1;
      job.core = -1;
      job.stage = Stage::kDone;
      job.arrived = job.predicted = true;
    }
  }

  void capture(uint32_t info, uint64_t address) {
    if (err_info_ & IPK_ERR_INFO_VALID) return;
    err_info_ = info | IPK_ERR_INFO_VALID;
    err_addr_ = address;
  }

  void ring_error(int r, uint32_t cause, uint32_t status, uint32_t index, uint64_t address) {
    Ring& ring = rings_[r];
    ring.error = true;
    ring.cause = cause;
    irq_status_ |= 1u << r;
    capture(status | uint32_t(r) << 8 | IPK_ERR_INFO_RING_ERROR | index << 16, address);
    discard(r);
  }

  void abort(int ring) {
    for (Job& job : jobs_) {
      if (job.ring != ring || job.stage == Stage::kWriting || job.stage == Stage::kRecording || job.stage == Stage::kDone) {
        continue;
      }
      job.status = Status::kAborted;
      job.result.clear();
      if (job.core >= 0) cores_[job.core] = -1;
      job.core = -1;
      job.predicted = true;
      if (job.stage != Stage::kFetching) record(static_cast<int>(&job - &jobs_[0]));
    }
  }

  void edge() {
    if (in_reset_ > 0) {
      --in_reset_;
      return;
    }
    ++cycle_;
    if (sweep_ > 0) --sweep_;
    registers_edge();
    bus_edge();
    schedule();
    irq_o_next_ = (irq_status_ & irq_enable_) != 0;
  }

  void registers_edge() {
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
      if (w_strobe_ == 0xf) write_register(aw_address_, w_data_);
      aw_taken_ = w_taken_ = false;
      b_pending_ = true;
    }
    if (s_axil_rvalid && s_axil_rready) r_pending_ = false;
    if (s_axil_arvalid && s_axil_arready) {
      r_data_ = read_register(s_axil_araddr);
      r_pending_ = true;
    }
  }

  void bus_edge() {
    if (m_axi_arvalid && m_axi_arready) {
      reads_[m_axi_arid] = read_queue_.front();
      read_queue_.pop_front();
      read_id_ = -1;
    }
    if (m_axi_rvalid && m_axi_rready) {
      Read& read = reads_.at(m_axi_rid);
      read.data.push_back(m_axi_rdata);
      read.failed |= m_axi_rresp >= 2;
      if (m_axi_rlast) {
        descriptor_arrived(read);
        reads_.erase(m_axi_rid);
      }
    }
    if (m_axi_awvalid && m_axi_awready) {
      aw_done_ = true;
      write_id_ = m_axi_awid;
      next_write_id_ = -1;
    }
    if (m_axi_wvalid && m_axi_wready) {
      if (++w_beat_ == write_queue_.front().data.size()) {
        writes_in_flight_[write_id_] = write_queue_.front().job;
        write_queue_.pop_front();
        w_beat_ = 0;
        aw_done_ = false;
      }
    }
    if (m_axi_bvalid && m_axi_bready) {
      int job = writes_in_flight_.at(m_axi_bid);
      writes_in_flight_.erase(m_axi_bid);
      jobs_[job].bus_failed |= m_axi_bresp >= 2;
      if (--jobs_[job].writes_open == 0 && jobs_[job].stage != Stage::kDone) written(job);
    }
  }

  void descriptor_arrived(Read& read) {
    Job& job = jobs_[read.job];
    std::array<uint64_t, 8> words{};
    for (int i = 0; i < 8; ++i) words[i] = read.data[i];
    job.descriptor = Descriptor::decode(words);
    job.stage = Stage::kStaged;
    job.arrived = true;
    if (read.failed) {
      job.descriptor.tag = 0;
      job.status = Status::kBusError;
    }
  }

  // Predictions run in ring order, as dispatch does
  void predict(Job& job) {
    job.predicted = true;
    if (job.status != Status::kOk) return;
    JobSetting setting;
    setting.context = static_cast<uint8_t>(rings_[job.ring].context);
    setting.window = windows_[setting.context];
    setting.memory = memory_;
    setting.slots = &slots_;
    job.prediction = predict_job(job.descriptor, setting);
    job.status = job.prediction.status;
  }

  void schedule() {
    // Fetch while a staging bank is free
    int open = 0;
    for (const Job& job : jobs_) open += job.stage == Stage::kFetching || job.stage == Stage::kStaged || job.stage == Stage::kRunning;
    for (int step = 0; step < 16 && open < 8 && ctrl_enable_ && memory_; ++step) {
      int r = (next_ring_ + step) % 16;
      Ring& ring = rings_[r];
      if (!ring.enable || ring.error || ring.head == ring.tail) continue;
      const Window& window = windows_[ring.context];
      bool ring_inside = range_in_window(window, ring.base, 8 * entries(ring));
      if (!ring_inside || !range_in_window(window, ring.cq_base, 2 * entries(ring))) {
        ring_error(r, IPK_RING_CAUSE_WINDOW, IPK_STATUS_BOUNDS, ring.head, ring_inside ? ring.cq_base : ring.base);
        continue;
      }
      if ((ring.head + 1) % entries(ring) == ring.cq_head) continue;
      Job job;
      job.ring = r;
      job.index = ring.head;
      job.stage = Stage::kFetching;
      jobs_.push_back(job);
      read_queue_.push_back(Read{ring.base + IPK_DESC_BYTES * ring.head, 7, static_cast<int>(jobs_.size()) - 1, {}});
      ring.head = (ring.head + 1) % entries(ring);
      next_ring_ = (r + 1) % 16;
      break;
    }

    // Dispatch in fetch order, finish after a fixed time
    std::array<bool, 16> blocked{};
    for (size_t i = 0; i < jobs_.size(); ++i) {
      Job& job = jobs_[i];
      if (!job.arrived && job.stage != Stage::kDone) blocked[job.ring] = true;
      if (job.stage == Stage::kStaged && !job.predicted) {
        if (blocked[job.ring] || waits_for_writer(i)) {
          blocked[job.ring] = true;
          continue;
        }
        predict(job);
        if (job.status == Status::kAborted) {
          record(static_cast<int>(i));
          continue;
        }
      }
      if (job.stage == Stage::kStaged) {
        bool on_core = job.status == Status::kOk || job.status == Status::kSigInvalid;
        if (!on_core) {
          record(static_cast<int>(i));
          continue;
        }
        for (int c = 0; c < 4; ++c) {
          if (cores_[c] < 0) {
            cores_[c] = static_cast<int>(i);
            job.core = c;
            job.stage = Stage::kRunning;
            job.done_cycle = cycle_ + core_cycles;
            break;
          }
        }
      } else if (job.stage == Stage::kRunning && ent_health_fail_i && secret_operation(job.descriptor.opcode)) {
        cores_[job.core] = -1;
        job.core = -1;
        job.status = Status::kEntropyFail;
        wipe_writer(job);
        record(static_cast<int>(i));
      } else if (job.stage == Stage::kRunning && cycle_ >= job.done_cycle) {
        cores_[job.core] = -1;
        job.core = -1;
        finish(static_cast<int>(i));
      }
    }
  }

  // A slot stays PENDING until its writer is done, and its readers wait
  bool waits_for_writer(size_t index) const {
    const Descriptor& d = jobs_[index].descriptor;
    bool reader = (d.opcode == IPK_OP_ECDSA_SIGN || d.opcode == IPK_OP_ECDH) && (d.flags & Descriptor::kKeyInSlot);
    if (!reader) return false;
    for (size_t i = 0; i < index; ++i) {
      const Job& other = jobs_[i];
      bool writer = other.descriptor.opcode == IPK_OP_KEY_GEN || other.descriptor.opcode == IPK_OP_KEY_LOAD;
      if (writer && other.descriptor.slot == d.slot && other.stage != Stage::kDone) return true;
    }
    return false;
  }

  void finish(int index) {
    Job& job = jobs_[index];
    const Descriptor& d = job.descriptor;
    if (job.status == Status::kOk && job.prediction.result_words) {
      job.result = job.prediction.result;
      const Curve& curve = *job.prediction.curve;
      if (job.prediction.check == ResultCheck::kPublicKey) {
        Bn key = random_.nonzero_below(curve.order());
        Affine q = curve.mul_generator(key);
        slots_[d.slot].d = key;
        slots_[d.slot].d_known = true;
        slots_[d.slot].q = q;
        slots_[d.slot].q_known = true;
        job.result = q.x.words(curve.field_words());
        for (uint64_t w : q.y.words(curve.field_words())) job.result.push_back(w);
      } else if (d.opcode == IPK_OP_ECDSA_SIGN) {
        int wd = (d.digest_bits + 63) / 64;
        Bn key = (d.flags & Descriptor::kKeyInSlot)
                     ? slots_[d.slot].d
                     : Bn::from_words(memory_->get(d.operand_addr + 8 * wd, curve.order_words()));
        Bn e = truncate_digest(curve, job.prediction.digest, job.prediction.digest_bits);
        int padded = ((curve.order_bits() + 7) / 8) * 8;
        BN_lshift(e.get(), e.get(), padded - curve.order_bits());
        Signature signature = openssl_sign(curve, key, random_.nonzero_below(curve.order()), e, padded);
        job.result = signature.r.words(curve.order_words());
        for (uint64_t w : signature.s.words(curve.order_words())) job.result.push_back(w);
      }
    }
    if (job.result.empty()) {
      record(index);
      return;
    }

    // Result bursts stop at 16 beats and at every 4 KiB boundary
    job.stage = Stage::kWriting;
    uint64_t address = d.result_addr;
    size_t at = 0;
    while (at < job.result.size()) {
      size_t room = (0x1000 - (address & 0xfff)) / 8;
      size_t beats = std::min({job.result.size() - at, room, size_t(16)});
      write_queue_.push_back({address, std::vector<uint64_t>(job.result.begin() + at, job.result.begin() + at + beats), index});
      ++job.writes_open;
      address += 8 * beats;
      at += beats;
    }
  }

  void written(int index) {
    Job& job = jobs_[index];
    if (job.stage == Stage::kWriting) {
      if (job.bus_failed) {
        job.status = Status::kBusError;
        job.result.clear();
        wipe_writer(job);
      }
      record(index);
    } else if (job.bus_failed) {
      ring_error(job.ring, IPK_RING_CAUSE_CQ_WRITE, IPK_STATUS_BUS_ERROR, job.index,
                 rings_[job.ring].cq_base + IPK_CPL_BYTES * rings_[job.ring].cq_tail);
    } else {
      Ring& ring = rings_[job.ring];
      ring.cq_tail = (ring.cq_tail + 1) % entries(ring);
      irq_status_ |= 1u << job.ring;
      job.stage = Stage::kDone;
      bool captured = job.status != Status::kOk && job.status != Status::kSigInvalid && job.status != Status::kAborted;
      if (captured) {
        uint64_t address = job.status == Status::kBounds ? job.prediction.error_address : 0;
        capture(static_cast<uint32_t>(job.status) | uint32_t(job.ring) << 8 | job.index << 16, address);
      }
    }
  }

  void wipe_writer(Job& job) {
    uint8_t opcode = job.descriptor.opcode;
    if (opcode != IPK_OP_KEY_GEN && opcode != IPK_OP_KEY_LOAD) return;
    uint8_t gen = slots_[job.descriptor.slot].gen;
    slots_[job.descriptor.slot] = KeySlot();
    slots_[job.descriptor.slot].gen = gen;
  }

  void record(int index) {
    Job& job = jobs_[index];
    Ring& ring = rings_[job.ring];
    bool ok = job.status == Status::kOk;
    uint64_t word0 = uint64_t(job.descriptor.tag) | uint64_t(job.index) << 32 | uint64_t(job.status) << 48 |
                     uint64_t(ring.phase) << 63;
    uint64_t word1 = ok ? job.result.size() : 0;
    job.stage = Stage::kRecording;
    job.writes_open = 1;
    write_queue_.push_back({ring.cq_base + IPK_CPL_BYTES * ring.cq_next, {word0, word1}, index});
    ring.cq_next = (ring.cq_next + 1) % entries(ring);
    if (ring.cq_next == 0) ring.phase = !ring.phase;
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

    m_axi_arvalid = live && !read_queue_.empty() && reads_.size() < 8;
    if (!read_queue_.empty()) {
      m_axi_araddr = read_queue_.front().address;
      m_axi_arlen = read_queue_.front().len;
      // The ID is chosen once and held until the address is taken
      if (read_id_ < 0) {
        read_id_ = 0;
        while (reads_.count(read_id_)) ++read_id_;
      }
      m_axi_arid = static_cast<uint8_t>(read_id_);
    }
    m_axi_awvalid = live && !write_queue_.empty() && !aw_done_ && writes_in_flight_.size() < 8;
    m_axi_wvalid = live && !write_queue_.empty() && aw_done_;
    if (!write_queue_.empty()) {
      const Write& write = write_queue_.front();
      m_axi_awaddr = write.address;
      m_axi_awlen = static_cast<uint8_t>(write.data.size() - 1);
      if (!aw_done_ && next_write_id_ < 0) {
        next_write_id_ = 0;
        while (writes_in_flight_.count(next_write_id_)) ++next_write_id_;
      }
      m_axi_awid = static_cast<uint8_t>(aw_done_ ? write_id_ : next_write_id_);
      m_axi_wdata = write.data[std::min<size_t>(w_beat_, write.data.size() - 1)];
      m_axi_wlast = w_beat_ + 1 == write.data.size();
    }
    m_axi_arsize = m_axi_awsize = 3;
    m_axi_arburst = m_axi_awburst = 1;
    m_axi_arcache = m_axi_awcache = 2;
    m_axi_arprot = m_axi_awprot = 0;
    m_axi_wstrb = 0xff;
    m_axi_bready = live;
    m_axi_rready = live;
    ent_ready_o = live;
    irq_o = live && irq_o_next_;
  }

  SparseMemory* memory_ = nullptr;
  Random random_{0x7374616e};
  uint64_t cycle_ = 0;
  uint8_t last_clk_ = 0;
  int in_reset_ = 0;
  bool ctrl_enable_ = false;
  uint32_t irq_status_ = 0, irq_enable_ = 0, err_info_ = 0;
  uint64_t err_addr_ = 0;
  bool irq_o_next_ = false;
  std::array<Ring, 16> rings_{};
  std::array<Window, 16> windows_{};
  KeySlots slots_;
  int sweep_ = 0;
  std::vector<Job> jobs_;
  std::array<int, 4> cores_{};
  int next_ring_ = 0;

  std::map<int, Read> reads_;
  std::deque<Read> read_queue_;
  int read_id_ = -1;
  std::deque<Write> write_queue_;
  std::map<int, int> writes_in_flight_;
  size_t w_beat_ = 0;
  bool aw_done_ = false;
  int write_id_ = 0;
  int next_write_id_ = -1;

  bool aw_taken_ = false, w_taken_ = false, b_pending_ = false, r_pending_ = false;
  uint16_t aw_address_ = 0;
  uint32_t w_data_ = 0, r_data_ = 0;
  uint8_t w_strobe_ = 0;
};

}  // namespace ipk
