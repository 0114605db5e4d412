// Register-level driver of ipk_top with a scoreboard against the reference model
#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <string>
#include <vector>

#include "harness.h"
#include "ipk_job.h"
#include "ipk_regs.h"

namespace ipk {

struct RingConfig {
  uint64_t base = 0;
  uint64_t cq_base = 0;
  int size_log2 = 4;
  int context = 0;
  int priority = 0;
  int weight = 1;
};

struct JobEntry {
  int ring = 0;
  uint32_t index = 0;
  Descriptor descriptor;
  Prediction prediction;
  uint32_t expected_tag = 0;
  uint64_t submit_cycle = 0;
  bool done = false;
  Completion record;
  uint32_t cq_slot = 0;
  uint64_t sentinel = 0;
};

// A descriptor whose fetch fails is completed with TAG 0 and BUS_ERROR
constexpr uint32_t kFailedFetchTag = 0;

template <class Top>
class Engine {
 public:
  explicit Engine(Harness<Top>& harness) : h_(harness), checker_(harness.checker) {}

  KeySlots slots;
  std::map<std::string, Bn> peer_logs;
  std::vector<JobEntry> jobs;
  bool entropy_may_fail = false;

  // Context windows
  void open_window(int context, uint64_t base, uint64_t limit) {
    uint16_t at = IPK_CTX(context);
    h_.write(at + IPK_CTX_BASE_LO, static_cast<uint32_t>(base & IPK_CTX_LO_MASK));
    h_.write(at + IPK_CTX_BASE_HI, static_cast<uint32_t>(base >> 32) & IPK_ADDR_HI_MASK);
    h_.write(at + IPK_CTX_LIMIT_LO, static_cast<uint32_t>(limit & IPK_CTX_LO_MASK));
    h_.write(at + IPK_CTX_LIMIT_HI, static_cast<uint32_t>(limit >> 32) & IPK_ADDR_HI_MASK);
    windows_[context] = Window{base, limit};
    arena_[context] = base;
  }

  // Bump allocation of operand and result blocks inside a context window
  uint64_t allocate(int context, uint64_t words) {
    uint64_t at = (arena_[context] + 63) & ~uint64_t(63);
    // Keep every block inside one 4 KiB page when it fits, as a driver would
    if ((at & 0xfff) + 8 * words > 0x1000 && 8 * words <= 0x1000) at = (at + 0xfff) & ~uint64_t(0xfff);
    arena_[context] = at + 8 * words;
    checker_.check(arena_[context] <= windows_[context].limit, "test arena fits in its window");
    return at;
  }

  void configure_ring(int ring, const RingConfig& config) {
    uint16_t at = IPK_RING(ring);
    h_.write(at + IPK_RING_BASE_LO, static_cast<uint32_t>(config.base) & IPK_RING_BASE_LO_MASK);
    h_.write(at + IPK_RING_BASE_HI, static_cast<uint32_t>(config.base >> 32) & IPK_ADDR_HI_MASK);
    h_.write(at + IPK_RING_CQ_BASE_LO, static_cast<uint32_t>(config.cq_base) & IPK_RING_CQ_BASE_LO_MASK);
    h_.write(at + IPK_RING_CQ_BASE_HI, static_cast<uint32_t>(config.cq_base >> 32) & IPK_ADDR_HI_MASK);
    h_.write(at + IPK_RING_CFG, uint32_t(config.size_log2) << IPK_RING_CFG_SIZE_SHIFT |
                                    uint32_t(config.context) << IPK_RING_CFG_CONTEXT_SHIFT |
                                    uint32_t(config.priority) << IPK_RING_CFG_PRIORITY_SHIFT |
                                    uint32_t(config.weight) << IPK_RING_CFG_WEIGHT_SHIFT);
    RingState& state = rings_[ring];
    state = RingState();
    state.config = config;
    h_.memory.fill(config.cq_base, 2 * entries(ring), 0);
  }

  // RING_CFG alone, for an idle and disabled ring whose pointers stay as they are
  void set_arbitration(int ring, int priority, int weight) {
    RingConfig& config = rings_[ring].config;
    config.priority = priority;
    config.weight = weight;
    h_.write(IPK_RING(ring) + IPK_RING_CFG, uint32_t(config.size_log2) << IPK_RING_CFG_SIZE_SHIFT |
                                                uint32_t(config.context) << IPK_RING_CFG_CONTEXT_SHIFT |
                                                uint32_t(priority) << IPK_RING_CFG_PRIORITY_SHIFT |
                                                uint32_t(weight) << IPK_RING_CFG_WEIGHT_SHIFT);
  }

  // New size of a disabled, idle ring; the block takes every pointer modulo the new entry count
  void resize_ring(int ring, int size_log2) {
    RingState& state = rings_[ring];
    state.config.size_log2 = size_log2;
    h_.write(IPK_RING(ring) + IPK_RING_CFG, uint32_t(size_log2) << IPK_RING_CFG_SIZE_SHIFT |
                                                uint32_t(state.config.context) << IPK_RING_CFG_CONTEXT_SHIFT |
                                                uint32_t(state.config.priority) << IPK_RING_CFG_PRIORITY_SHIFT |
                                                uint32_t(state.config.weight) << IPK_RING_CFG_WEIGHT_SHIFT);
    state.tail %= entries(ring);
    state.cq_head %= entries(ring);
  }

  void enable_ring(int ring, bool on = true) { h_.write(IPK_RING(ring) + IPK_RING_CTRL, on ? IPK_RING_CTRL_ENABLE : 0); }
  void enable_block(bool on = true) { h_.write(IPK_CTRL, on ? IPK_CTRL_ENABLE : 0); }

  uint32_t entries(int ring) const { return 1u << rings_[ring].config.size_log2; }
  const RingConfig& ring_config(int ring) const { return rings_[ring].config; }
  uint32_t software_tail(int ring) const { return rings_[ring].tail; }

  // Places a descriptor at the ring's tail and predicts it; the doorbell is separate
  int submit(int ring, const Descriptor& descriptor) {
    RingState& state = rings_[ring];
    checker_.check(pending(ring) + 1 < entries(ring), "ring " + std::to_string(ring) + " has room for another descriptor");
    JobEntry job;
    job.ring = ring;
    job.index = state.tail;
    job.descriptor = descriptor;
    job.expected_tag = descriptor.tag;
    job.submit_cycle = h_.cycle();
    uint64_t address = state.config.base + IPK_DESC_BYTES * state.tail;
    auto words = descriptor.encode();
    h_.memory.put(address, std::vector<uint64_t>(words.begin(), words.end()));

    if (h_.memory.read_fails(address, 8)) {
      job.prediction.status = Status::kBusError;
      job.expected_tag = kFailedFetchTag;
    } else {
      // Result area starts as a sentinel so anything written by a failed job is seen
      uint64_t results = result_length(descriptor);
      job.sentinel = 0x5aa5c33c00000000ull ^ (uint64_t(ring) << 24) ^ job.index;
      if (results) h_.memory.fill(descriptor.result_addr, results, job.sentinel);
      JobSetting setting;
      setting.context = static_cast<uint8_t>(state.config.context);
      setting.window = windows_[state.config.context];
      setting.memory = &h_.memory;
      setting.slots = &slots;
      setting.entropy_may_fail = entropy_may_fail;
      setting.peer_logs = &peer_logs;
      job.prediction = predict_job(descriptor, setting);
    }
    state.tail = (state.tail + 1) % entries(ring);
    jobs.push_back(job);
    return static_cast<int>(jobs.size()) - 1;
  }

  void doorbell(int ring) { h_.write(IPK_RING(ring) + IPK_RING_TAIL, rings_[ring].tail); }

  // Consumes every new record of the ring, checks it, and returns how many were read
  int collect(int ring) {
    RingState& state = rings_[ring];
    uint32_t tail = h_.read(IPK_RING(ring) + IPK_RING_CQ_TAIL) & IPK_RING_INDEX_MASK;
    int count = 0;
    while (state.cq_head != tail) {
      uint64_t address = state.config.cq_base + IPK_CPL_BYTES * state.cq_head;
      Completion record = Completion::decode(h_.memory.word(address), h_.memory.word(address + 8));
      check_record(ring, record, state.cq_head, state.phase);
      state.cq_head = (state.cq_head + 1) % entries(ring);
      if (state.cq_head == 0) state.phase = !state.phase;
      ++count;
    }
    if (count) h_.write(IPK_RING(ring) + IPK_RING_CQ_HEAD, state.cq_head);
    return count;
  }

  size_t pending() const {
    size_t open = 0;
    for (const JobEntry& job : jobs) open += !job.done;
    return open;
  }

  size_t pending(int ring) const {
    size_t open = 0;
    for (const JobEntry& job : jobs) open += !job.done && job.ring == ring;
    return open;
  }

  // Polls every ring with open jobs until all are complete
  bool wait_all(uint64_t limit, uint64_t poll_interval = 256) {
    uint64_t start = h_.cycle();
    while (pending() && h_.cycle() - start < limit) {
      h_.idle(poll_interval);
      for (int ring = 0; ring < 16; ++ring) {
        if (pending(ring)) collect(ring);
      }
    }
    return checker_.check(pending() == 0, "every job completed within " + std::to_string(limit) + " cycles (" +
                                              std::to_string(pending()) + " open)");
  }

  // Cycles from the first read of the job's descriptor to the write response of its record
  bool job_span(const JobEntry& job, uint64_t& first_read, uint64_t& record_response) const {
    const RingConfig& config = rings_[job.ring].config;
    uint64_t descriptor = config.base + IPK_DESC_BYTES * job.index;
    uint64_t record = config.cq_base + IPK_CPL_BYTES * job.cq_slot;
    bool found_read = false;
    for (const ReadBurst& burst : h_.bus.reads) {
      if (burst.accept_cycle >= job.submit_cycle && burst.address <= descriptor &&
          descriptor < burst.address + 8 * burst.beats) {
        first_read = burst.accept_cycle;
        found_read = true;
        break;
      }
    }
    if (!found_read) return false;
    for (const WriteBurst& burst : h_.bus.writes) {
      if (burst.accept_cycle >= first_read && burst.address <= record && record < burst.address + 8 * burst.beats) {
        record_response = burst.response_cycle;
        return true;
      }
    }
    return false;
  }

  uint64_t result_length(const Descriptor& d) const {
    const Curve* curve = rom_curve(d.curve);
    int wp = curve ? curve->field_words() : 0;
    int wn = curve ? curve->order_words() : 0;
    if (d.curve == kCurveLoaded && d.curve_addr) {
      uint64_t header = h_.memory.word(d.curve_addr);
      wp = static_cast<int>((header & IPK_CURVE_WP_MASK) >> IPK_CURVE_WP_SHIFT);
      wn = static_cast<int>((header & IPK_CURVE_WN_MASK) >> IPK_CURVE_WN_SHIFT);
    }
    switch (d.opcode) {
      case IPK_OP_ECDSA_SIGN: return IPK_SIGN_RESULT_WORDS(wn);
      case IPK_OP_ECDH: return IPK_ECDH_RESULT_WORDS(wp);
      case IPK_OP_KEY_GEN:
      case IPK_OP_KEY_LOAD:
      case IPK_OP_POINT_MUL: return IPK_POINT_RESULT_WORDS(wp);
      default: return 0;
    }
  }

  // Everything the block forgets at reset
  void forget_all() {
    slots = KeySlots();
    jobs.clear();
    windows_ = {};
    arena_ = {};
    rings_ = {};
  }

  // Forgets the ring's software state after a ring reset or a block reset
  void forget_ring(int ring) {
    RingState& state = rings_[ring];
    state.tail = 0;
    state.cq_head = 0;
    state.phase = true;
    for (JobEntry& job : jobs) {
      if (job.ring == ring && !job.done) job.done = true;
    }
  }

 private:
  struct RingState {
    RingConfig config;
    uint32_t tail = 0;
    uint32_t cq_head = 0;
    bool phase = true;
  };

  void check_record(int ring, const Completion& record, uint32_t slot, bool phase) {
    std::string where = "ring " + std::to_string(ring) + " record " + std::to_string(slot);
    JobEntry* job = nullptr;
    for (JobEntry& candidate : jobs) {
      if (!candidate.done && candidate.ring == ring && candidate.index == record.index) {
        job = &candidate;
        break;
      }
    }
    if (!checker_.check(job != nullptr, where + ": INDEX " + std::to_string(record.index) + " names an open job")) return;
    job->done = true;
    job->record = record;
    job->cq_slot = slot;
    where += " (index " + std::to_string(record.index) + ", opcode " + std::to_string(job->descriptor.opcode) + ")";

    checker_.check(record.phase == phase, where + ": PHASE");
    checker_.check(record.reserved_zero, where + ": reserved bytes zero");
    checker_.check(record.tag == job->expected_tag, where + ": TAG");
    Status status = static_cast<Status>(record.status);
    Prediction& prediction = job->prediction;
    bool accepted = prediction.accepts(status);
    if (!accepted) {
      std::printf("     %s: expected %s, observed %s %s\n", where.c_str(), status_name(prediction.status),
                  status_name(status), prediction.note.c_str());
    }
    checker_.check(accepted, where + ": STATUS");

    const Descriptor& d = job->descriptor;
    uint64_t length = result_length(d);
    if (status == Status::kOk && prediction.predictable) {
      checker_.check(record.result_words == prediction.result_words, where + ": RESULT_WORDS");
      if (prediction.status == Status::kOk && length) {
        // Jobs on a generated slot are checked once the Q of the key that they found at their
        // prediction has been seen, even if the slot was written again since: a signature
        // against Q, and ECDH with a peer t G as x(t Q)
        const Affine* used_q = (d.flags & Descriptor::kKeyInSlot) ? slots.q_of(prediction.slot_write) : nullptr;
        bool in_slot = used_q != nullptr;
        if (prediction.check == ResultCheck::kNone && in_slot && d.opcode == IPK_OP_ECDSA_SIGN) {
          prediction.public_key = *used_q;
          prediction.check = ResultCheck::kSignature;
        }
        if (prediction.check == ResultCheck::kNone && in_slot && d.opcode == IPK_OP_ECDH && prediction.curve) {
          int wp = prediction.curve->field_words();
          Bn peer_x = Bn::from_words(h_.memory.get(d.operand_addr, wp));
          auto log = peer_logs.find(peer_x.hex());
          if (log != peer_logs.end()) {
            Affine shared = prediction.curve->mul(log->second, *used_q);
            prediction.result = (prediction.curve->edwards() ? shared.y : shared.x).words(wp);
            prediction.check = ResultCheck::kExact;
          }
        }
        std::string why;
        bool good = check_result(prediction, h_.memory.get(d.result_addr, length), &slots, why);
        checker_.check(good, where + ": result " + why);
      }
    } else {
      checker_.check(record.result_words == 0, where + ": RESULT_WORDS 0 without OK");
      bool undefined = status == Status::kBusError || status == Status::kBounds;
      if (length && !undefined) {
        std::vector<uint64_t> area = h_.memory.get(d.result_addr, length);
        bool untouched = true;
        for (uint64_t word : area) untouched &= word == job->sentinel;
        checker_.check(untouched, where + ": nothing written by a job that is not OK");
      }
    }

    // A writer that ended otherwise than the model expected (an accepted ABORTED or
    // ENTROPY_FAIL) wiped its slot, which counts one generation as a commit would
    if (status != Status::kOk && (d.opcode == IPK_OP_KEY_GEN || d.opcode == IPK_OP_KEY_LOAD) &&
        prediction.status == Status::kOk) {
      uint8_t gen = slots[d.slot].gen;
      slots[d.slot] = KeySlot();
      slots[d.slot].gen = gen;
    }
  }

  Harness<Top>& h_;
  Checker& checker_;
  std::array<Window, 16> windows_{};
  std::array<uint64_t, 16> arena_{};
  std::array<RingState, 16> rings_{};
};

}  // namespace ipk
