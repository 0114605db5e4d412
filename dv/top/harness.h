// Top-level testbench around ipk_top: clock, reset, register port and the bus and entropy models
#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "axi_memory.h"
#include "entropy_source.h"
#include "ipk_check.h"
#include "ipk_random.h"
#include "key_scanner.h"
#include "sim_clock.h"
#include "verilated.h"
#include "verilated_syms.h"

namespace ipk {

struct RegisterTiming {
  uint32_t address_delay_max = 3;
  uint32_t data_delay_max = 3;
  double response_ready = 0.7;
};

// Register port manager. One write and one read can be open at a time, as the port allows.
template <class Top>
class AxiLiteManager : public Component<Top> {
 public:
  AxiLiteManager(Checker& checker, KeyScanner& scanner, uint64_t seed)
      : checker_(checker), scanner_(scanner), random_(seed) {}

  RegisterTiming timing;

  void start_write(uint16_t address, uint32_t data, uint8_t strobe = 0xf) {
    write_ = Write{true, address, data, strobe, random_.below(timing.address_delay_max + 1),
                   random_.below(timing.data_delay_max + 1)};
  }

  void reseed(uint64_t seed) { random_ = Random(seed); }

  void start_read(uint16_t address) { read_ = Read{true, address, random_.below(timing.address_delay_max + 1)}; }

  bool write_open() const { return write_.open; }
  bool read_open() const { return read_.open; }
  uint32_t read_data() const { return read_.data; }
  uint8_t write_response() const { return write_.response; }

  // Cycles in which the last write's address and data and the last read's address were accepted,
  // and in which the last write was performed (address and data both taken) and answered
  uint64_t write_address_cycle() const { return write_.address_cycle; }
  uint64_t write_data_cycle() const { return write_.data_cycle; }
  uint64_t read_address_cycle() const { return read_.address_cycle; }
  uint64_t write_performed() const {
    return write_.address_done && write_.data_done ? std::max(write_.address_cycle, write_.data_cycle) : kNever;
  }
  uint64_t write_answered() const { return write_.answered; }

  void drive(Top& top, uint64_t) override {
    top.s_axil_awvalid = write_.open && !write_.address_done && write_.address_delay == 0;
    top.s_axil_awaddr = write_.address;
    top.s_axil_awprot = 0;
    top.s_axil_wvalid = write_.open && !write_.data_done && write_.data_delay == 0;
    top.s_axil_wdata = write_.data;
    top.s_axil_wstrb = write_.strobe;
    top.s_axil_bready = write_.open && write_.address_done && write_.data_done && random_.chance(timing.response_ready);
    top.s_axil_arvalid = read_.open && !read_.address_done && read_.address_delay == 0;
    top.s_axil_araddr = read_.address;
    top.s_axil_arprot = 0;
    top.s_axil_rready = read_.open && read_.address_done && random_.chance(timing.response_ready);
  }

  void sample(const Top& top, uint64_t cycle) override {
    if (top.s_axil_bvalid) checker_.check(write_.open && write_.address_done && write_.data_done, "B only for a write");
    if (top.s_axil_rvalid) checker_.check(read_.open && read_.address_done, "R only for a read");

    if (write_.open) {
      if (top.s_axil_awvalid && top.s_axil_awready) {
        write_.address_done = true;
        write_.address_cycle = cycle;
      }
      if (top.s_axil_wvalid && top.s_axil_wready) {
        write_.data_done = true;
        write_.data_cycle = cycle;
      }
      if (write_.address_delay) --write_.address_delay;
      if (write_.data_delay) --write_.data_delay;
      if (top.s_axil_bvalid && top.s_axil_bready) {
        write_.response = top.s_axil_bresp;
        write_.answered = cycle;
        write_.open = false;
      }
    }
    if (read_.open) {
      if (top.s_axil_arvalid && top.s_axil_arready) {
        read_.address_done = true;
        read_.address_cycle = cycle;
      }
      if (read_.address_delay) --read_.address_delay;
      if (top.s_axil_rvalid && top.s_axil_rready) {
        read_.data = top.s_axil_rdata;
        read_.response = top.s_axil_rresp;
        read_.open = false;
        scanner_.register_read(read_.address, read_.data);
        checker_.check(read_.response == 0, "register read answers OKAY");
      }
    }
  }

  void reset() override {
    write_.open = false;
    read_.open = false;
  }

 private:
  struct Write {
    bool open = false;
    uint16_t address = 0;
    uint32_t data = 0;
    uint8_t strobe = 0;
    uint32_t address_delay = 0;
    uint32_t data_delay = 0;
    bool address_done = false;
    bool data_done = false;
    uint8_t response = 0;
    uint64_t address_cycle = 0;
    uint64_t data_cycle = 0;
    uint64_t answered = kNever;
  };
  struct Read {
    bool open = false;
    uint16_t address = 0;
    uint32_t address_delay = 0;
    bool address_done = false;
    uint32_t data = 0;
    uint8_t response = 0;
    uint64_t address_cycle = 0;
  };

  static constexpr uint64_t kNever = ~uint64_t(0);

  Checker& checker_;
  KeyScanner& scanner_;
  Random random_;
  Write write_;
  Read read_;
};

// One variable of the model, reached through its public symbol table. The model makes a
// variable public only when dv/top/model_access.vlt names it (or in a --public-flat-rw build).
struct ModelVariable {
  std::string name;
  uint8_t* data = nullptr;
  size_t element_bytes = 0;
  size_t elements = 0;
  uint32_t bits = 0;

  explicit operator bool() const { return data != nullptr; }

  // Arrays are flattened, so element counts over every unpacked dimension
  bool bit(size_t element, uint32_t index) const {
    return (data[element * element_bytes + index / 8] >> (index % 8)) & 1;
  }
  void flip(size_t element, uint32_t index) { data[element * element_bytes + index / 8] ^= uint8_t(1u << (index % 8)); }

  uint64_t word(size_t element, uint32_t index = 0) const {
    uint64_t value = 0;
    for (uint32_t i = 0; i < 64 && 64 * index + i < bits; ++i) value |= uint64_t(bit(element, 64 * index + i)) << i;
    return value;
  }
  void set_word(size_t element, uint64_t value) {
    for (uint32_t i = 0; i < 64 && i < bits; ++i) {
      if (bit(element, i) != ((value >> i) & 1)) flip(element, i);
    }
  }

  // Only the declared bits count, because Verilator leaves the padding of a wide word undefined
  bool zero(size_t first = 0, size_t count = SIZE_MAX) const {
    for (size_t element = first; element < elements && element - first < count; ++element) {
      for (uint32_t i = 0; i < bits; ++i) {
        if (bit(element, i)) return false;
      }
    }
    return true;
  }
};

class ModelAccess {
 public:
  explicit ModelAccess(VerilatedContext& context) : context_(context) {}

  // scope is the instance path below ipk_top, such as "g_core[2].u_core.u_seq"
  ModelVariable find(const std::string& scope, const std::string& name) const {
    ModelVariable result;
    result.name = scope + "." + name;
    const VerilatedScopeNameMap* scopes = context_.scopeNameMap();
    if (!scopes) return result;
    auto found = scopes->find(("TOP.ipk_top." + scope).c_str());
    if (found == scopes->end() || !found->second->varsp()) return result;
    auto variable = found->second->varsp()->find(name.c_str());
    if (variable == found->second->varsp()->end()) return result;
    const VerilatedVar& v = variable->second;
    result.data = static_cast<uint8_t*>(v.datap());
    result.element_bytes = v.entSize();
    result.elements = 1;
    for (int dim = 0; dim < v.udims(); ++dim) result.elements *= v.unpackedRanges()[dim].elements();
    result.bits = v.entBits();
    return result;
  }

 private:
  VerilatedContext& context_;
};

template <class Top>
class Harness {
 public:
  Harness(int argc, char** argv, uint64_t seed)
      : scanner(checker),
        bus(memory, checker, seed ^ 0x6d656d),
        entropy(seed ^ 0x656e74),
        registers(checker, scanner, seed ^ 0x726567) {
    seed_ = seed;
    context_.commandArgs(argc, argv);
    context_.randReset(2);
    top_ = std::make_unique<Top>(&context_);
    components_ = {&registers, &bus, &entropy};
    bus.on_write_beat = [this](const WriteBeat& beat) { scanner.dma_write(beat.address, beat.data); };
    top_->clk_i = 0;
    top_->rst_ni = 1;
    for (auto* component : components_) component->drive(*top_, 0);
    top_->eval();
  }

  ~Harness() {
    top_->final();
#if VM_COVERAGE
    context_.coveragep()->write();
#endif
  }

  Checker checker;
  SparseMemory memory;
  KeyScanner scanner;
  AxiMemory<Top> bus;
  EntropySource<Top> entropy;
  AxiLiteManager<Top> registers;

  // Called after every rising edge, for the activity trace and hashes
  std::vector<std::function<void(const Top&, uint64_t)>> after_edge;

  // Same random timing on every channel from here on, for runs that must repeat cycle for cycle
  void reseed(uint64_t seed) {
    bus.reseed(seed ^ 0x6d656d);
    entropy.reseed(seed ^ 0x656e74);
    registers.reseed(seed ^ 0x726567);
  }

  Top& top() { return *top_; }
  VerilatedContext& context() { return context_; }

  // A fault test turns off the assertions that an injected upset trips, but leaves the cover
  // directives counting, so that the records of its faulted jobs reach the cover points.
  void checks_on(bool on) {
    const auto types = static_cast<VerilatedAssertType_t>(0xff);
    const auto directives = static_cast<VerilatedAssertDirectiveType_t>(
        static_cast<VerilatedAssertDirectiveType_t>(VerilatedAssertDirectiveType::DIRECTIVE_TYPE_ASSERT) |
        static_cast<VerilatedAssertDirectiveType_t>(VerilatedAssertDirectiveType::DIRECTIVE_TYPE_ASSUME));
    if (on) {
      context_.assertOnSet(types, directives);
    } else {
      context_.assertOnClear(types, directives);
    }
  }
  uint64_t cycle() const { return cycle_; }
  uint64_t seed() const { return seed_; }

  void tick() {
    for (auto* component : components_) component->drive(*top_, cycle_);
    top_->rst_ni = reset_asserted_ ? 0 : 1;
    top_->eval();

    if (reset_asserted_ || release_cycles_ > 0) check_quiet();
    for (auto* component : components_) component->sample(*top_, cycle_);

    top_->clk_i = 1;
    top_->eval();
    context_.timeInc(1);
    if (release_cycles_ > 0) --release_cycles_;
    for (auto& hook : after_edge) hook(*top_, cycle_);

    top_->clk_i = 0;
    top_->eval();
    context_.timeInc(1);
    ++cycle_;
  }

  // Reset asserts between edges, as an asynchronous reset does. Flops start
  // from random values and an internal reset net that starts low sees no
  // edge, so at power-on the block holds random state until the first
  // rising edge in reset. Assertions are off until that edge has passed.
  void assert_reset() {
    reset_asserted_ = true;
    top_->rst_ni = 0;
    top_->eval();
    for (auto* component : components_) component->reset();
    if (!powered_on_) {
      context_.assertOn(false);
      top_->clk_i = 1;
      top_->eval();
      context_.timeInc(1);
      top_->clk_i = 0;
      top_->eval();
      context_.timeInc(1);
      context_.assertOn(true);
      powered_on_ = true;
    }
  }

  // The block leaves reset on the second rising edge after rst_ni rises
  void release_reset() {
    reset_asserted_ = false;
    release_cycles_ = 2;
  }

  void reset(int cycles = 4) {
    assert_reset();
    for (int i = 0; i < cycles; ++i) tick();
    release_reset();
    tick();
    tick();
  }

  void idle(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; ++i) tick();
  }

  bool wait_until(const std::function<bool()>& done, uint64_t limit, const std::string& what) {
    for (uint64_t i = 0; i < limit; ++i) {
      if (done()) return true;
      tick();
    }
    return checker.check(done(), "time-out after " + std::to_string(limit) + " cycles: " + what);
  }

  // A register port that stops answering ends the test
  void write(uint16_t address, uint32_t data, uint8_t strobe = 0xf) {
    registers.start_write(address, data, strobe);
    if (!wait_until([this] { return !registers.write_open(); }, kRegisterTimeout, "register write")) {
      checker.abort("register write to " + std::to_string(address) + " not answered");
    }
    checker.check(registers.write_response() == 0, "register write answers OKAY");
  }

  uint32_t read(uint16_t address) {
    registers.start_read(address);
    if (!wait_until([this] { return !registers.read_open(); }, kRegisterTimeout, "register read")) {
      checker.abort("register read of " + std::to_string(address) + " not answered");
    }
    return registers.read_data();
  }

  static constexpr uint64_t kRegisterTimeout = 2000;

 private:
  // Nothing may be accepted or started while the block is in reset
  void check_quiet() {
    const Top& t = *top_;
    bool quiet = !t.s_axil_awready && !t.s_axil_wready && !t.s_axil_arready && !t.s_axil_bvalid && !t.s_axil_rvalid &&
                 !t.m_axi_awvalid && !t.m_axi_wvalid && !t.m_axi_arvalid && !t.m_axi_bready && !t.m_axi_rready &&
                 !t.ent_ready_o && !t.irq_o;
    if (!quiet && quiet_failures_++ < 4) {
      std::printf("cycle %llu: port active in reset\n", static_cast<unsigned long long>(cycle_));
    }
    checker.check(quiet, "ports quiet during reset and synchronizer release");
  }

  uint64_t seed_ = 0;
  VerilatedContext context_;
  std::unique_ptr<Top> top_;
  std::vector<Component<Top>*> components_;
  uint64_t cycle_ = 0;
  bool reset_asserted_ = false;
  bool powered_on_ = false;
  int release_cycles_ = 0;
  int quiet_failures_ = 0;
};

}  // namespace ipk
