// Self-test of the harness's bus rules and key scanner on a C++ stand-in for the block
//
// The file is built on its own with IPK_HARNESS_TEST (test-top-harness). The ipk_top runners
// compile every test_*.cc, and for them the file is empty.
#ifdef IPK_HARNESS_TEST

#include <cstdio>
#include <deque>
#include <string>
#include <vector>

#include "harness.h"

namespace ipk {

namespace {

constexpr uint64_t kSeed = 0x68617273;

// One burst on the manager port, legal unless a test changes a field
struct Transfer {
  bool write = false;
  uint64_t address = 0x10000;
  uint32_t beats = 4;
  uint8_t id = 0;
  uint8_t size = 3;
  uint8_t burst = 1;
  uint8_t cache = 2;
  uint8_t prot = 0;
  std::vector<uint64_t> data;
  uint8_t strobe = 0xff;
  int strobe_beat = -1;
  bool drop_last = false;
  int move_address_after = -1;
};

// Stand-in with the ports of ipk_top. It answers register accesses from a small register array,
// issues the scripted bursts on the manager port and takes entropy words. Every output is a
// function of the state, which changes on the rising edge of clk_i.
struct StandIn {
  explicit StandIn(VerilatedContext*) {}

  uint8_t clk_i = 0;
  uint8_t rst_ni = 1;
  uint8_t s_axil_awvalid = 0, s_axil_awready = 0, s_axil_awprot = 0;
  uint16_t s_axil_awaddr = 0;
  uint8_t s_axil_wvalid = 0, s_axil_wready = 0, s_axil_wstrb = 0;
  uint32_t s_axil_wdata = 0;
  uint8_t s_axil_bvalid = 0, s_axil_bready = 0, s_axil_bresp = 0;
  uint8_t s_axil_arvalid = 0, s_axil_arready = 0, s_axil_arprot = 0;
  uint16_t s_axil_araddr = 0;
  uint8_t s_axil_rvalid = 0, s_axil_rready = 0, s_axil_rresp = 0;
  uint32_t s_axil_rdata = 0;
  uint8_t m_axi_awvalid = 0, m_axi_awready = 0, m_axi_awid = 0, m_axi_awlen = 0, m_axi_awsize = 0;
  uint8_t m_axi_awburst = 0, m_axi_awcache = 0, m_axi_awprot = 0;
  uint64_t m_axi_awaddr = 0;
  uint8_t m_axi_wvalid = 0, m_axi_wready = 0, m_axi_wstrb = 0, m_axi_wlast = 0;
  uint64_t m_axi_wdata = 0;
  uint8_t m_axi_bvalid = 0, m_axi_bready = 0, m_axi_bid = 0, m_axi_bresp = 0;
  uint8_t m_axi_arvalid = 0, m_axi_arready = 0, m_axi_arid = 0, m_axi_arlen = 0, m_axi_arsize = 0;
  uint8_t m_axi_arburst = 0, m_axi_arcache = 0, m_axi_arprot = 0;
  uint64_t m_axi_araddr = 0;
  uint8_t m_axi_rvalid = 0, m_axi_rready = 0, m_axi_rid = 0, m_axi_rresp = 0, m_axi_rlast = 0;
  uint64_t m_axi_rdata = 0;
  uint8_t ent_valid_i = 0, ent_ready_o = 0, ent_health_fail_i = 0;
  uint32_t ent_data_i = 0;
  uint8_t irq_o = 0;

  // Script and deliberate faults
  std::deque<Transfer> script;
  bool ready_in_reset = false;
  bool stray_write_response = false;
  bool read_error = false;

  uint64_t read_beats = 0;
  uint32_t outstanding = 0;

  void eval() {
    if (!rst_ni) {
      clear();
    } else if (clk_i && !last_clk_) {
      edge();
    }
    last_clk_ = clk_i;
    outputs();
  }

  void final() {}

  bool idle() const { return script.empty() && !address_sent_ && outstanding == 0; }

 private:
  void clear() {
    release_ = 2;
    write_address_ = false;
    write_data_ = false;
    write_response_ = false;
    read_response_ = false;
    address_sent_ = false;
    beat_ = 0;
    waited_ = 0;
    outstanding = 0;
  }

  bool quiet() const { return !rst_ni || release_ > 0; }

  void edge() {
    if (release_ > 0) {
      --release_;
      return;
    }

    // Register port
    if (s_axil_awvalid && s_axil_awready) {
      write_address_ = true;
      register_address_ = s_axil_awaddr;
    }
    if (s_axil_wvalid && s_axil_wready) {
      write_data_ = true;
      register_data_ = s_axil_wdata;
      register_strobe_ = s_axil_wstrb;
    }
    if (s_axil_bvalid && s_axil_bready) write_response_ = false;
    if (write_address_ && write_data_) {
      if (register_strobe_ == 0xf) registers_[(register_address_ >> 2) % kRegisters] = register_data_;
      write_address_ = false;
      write_data_ = false;
      write_response_ = true;
    }
    stray_write_response = false;
    if (s_axil_rvalid && s_axil_rready) read_response_ = false;
    if (s_axil_arvalid && s_axil_arready) {
      read_response_ = true;
      read_data_ = registers_[(s_axil_araddr >> 2) % kRegisters];
    }

    // Manager port, one burst at a time
    if (m_axi_rvalid && m_axi_rready) {
      ++read_beats;
      if (m_axi_rlast) --outstanding;
    }
    if (m_axi_bvalid && m_axi_bready) --outstanding;
    if (!script.empty()) {
      Transfer& transfer = script.front();
      if (!address_sent_) {
        bool taken = transfer.write ? m_axi_awvalid && m_axi_awready : m_axi_arvalid && m_axi_arready;
        if (taken) {
          address_sent_ = true;
          ++outstanding;
        } else if (transfer.move_address_after >= 0 && waited_++ == transfer.move_address_after) {
          transfer.address += 8;
        }
      }
      if (transfer.write && m_axi_wvalid && m_axi_wready) ++beat_;
      bool done = address_sent_ && (!transfer.write || beat_ == transfer.beats);
      if (done) {
        script.pop_front();
        address_sent_ = false;
        beat_ = 0;
        waited_ = 0;
      }
    }
  }

  void outputs() {
    bool active = !quiet();
    s_axil_awready = (active && !write_address_ && !write_response_) || (ready_in_reset && !active);
    s_axil_wready = active && !write_data_ && !write_response_;
    s_axil_bvalid = active && (write_response_ || stray_write_response);
    s_axil_bresp = 0;
    s_axil_arready = active && !read_response_;
    s_axil_rvalid = active && read_response_;
    s_axil_rdata = read_data_;
    s_axil_rresp = read_error ? 2 : 0;

    const Transfer* transfer = active && !script.empty() ? &script.front() : nullptr;
    bool reading = transfer && !transfer->write && !address_sent_;
    bool writing = transfer && transfer->write;
    m_axi_arvalid = reading;
    m_axi_awvalid = writing && !address_sent_;
    if (transfer) {
      uint8_t len = static_cast<uint8_t>(transfer->beats - 1);
      m_axi_araddr = m_axi_awaddr = transfer->address;
      m_axi_arlen = m_axi_awlen = len;
      m_axi_arsize = m_axi_awsize = transfer->size;
      m_axi_arburst = m_axi_awburst = transfer->burst;
      m_axi_arcache = m_axi_awcache = transfer->cache;
      m_axi_arprot = m_axi_awprot = transfer->prot;
      m_axi_arid = m_axi_awid = transfer->id;
    }
    m_axi_wvalid = writing && address_sent_ && beat_ < transfer->beats;
    if (m_axi_wvalid) {
      m_axi_wdata = beat_ < transfer->data.size() ? transfer->data[beat_] : 0x1111111111111111ull * (beat_ + 1);
      m_axi_wstrb = int(beat_) == transfer->strobe_beat ? transfer->strobe : 0xff;
      m_axi_wlast = beat_ + 1 == transfer->beats && !transfer->drop_last;
    }
    m_axi_rready = active;
    m_axi_bready = active;
    ent_ready_o = active;
    irq_o = 0;
  }

  static constexpr int kRegisters = 64;
  uint32_t registers_[kRegisters] = {};
  uint8_t last_clk_ = 0;
  int release_ = 2;
  bool write_address_ = false;
  bool write_data_ = false;
  bool write_response_ = false;
  uint16_t register_address_ = 0;
  uint32_t register_data_ = 0;
  uint8_t register_strobe_ = 0;
  bool read_response_ = false;
  uint32_t read_data_ = 0;
  bool address_sent_ = false;
  uint32_t beat_ = 0;
  int waited_ = 0;
};

using Bench = Harness<StandIn>;

// Runs the script to its end and returns how many rule reports it caused
int reports(Bench& h, std::deque<Transfer> script) {
  int before = h.checker.failed();
  h.top().script = std::move(script);
  h.wait_until([&] { return h.top().idle() && h.bus.idle(); }, 20000, "stand-in script drains");
  h.idle(20);
  return h.checker.failed() - before;
}

Transfer transfer(bool write) {
  Transfer t;
  t.write = write;
  return t;
}

void bus_rules(Bench& h, Checker& verdict) {
  struct Case {
    const char* rule;
    std::deque<Transfer> script;
    int expected;
  };
  std::vector<Case> cases;
  cases.push_back({"legal read and write bursts of 1 and 16 beats", {}, 0});
  for (bool write : {false, true}) {
    for (uint32_t beats : {1u, 16u}) {
      Transfer t = transfer(write);
      t.beats = beats;
      t.address = 0x20000 - 8 * beats;
      cases.back().script.push_back(t);
    }
  }
  auto single = [&](const char* rule, const Transfer& t) { cases.push_back({rule, {t}, 1}); };
  Transfer t = transfer(false);
  t.address = 0x10fc0;
  t.beats = 16;
  single("read across a 4 KiB boundary", t);
  t = transfer(true);
  t.address = 0x10004;
  single("unaligned write", t);
  t = transfer(false);
  t.beats = 17;
  single("read of 17 beats", t);
  t = transfer(false);
  t.size = 2;
  single("read of size 2", t);
  t = transfer(true);
  t.burst = 0;
  single("FIXED write burst", t);
  t = transfer(false);
  t.cache = 0;
  single("read with cache 0000", t);
  t = transfer(true);
  t.prot = 1;
  single("write with prot 001", t);
  t = transfer(false);
  t.address = uint64_t(1) << 40;
  single("read above 40 bits", t);
  t = transfer(true);
  t.strobe_beat = 2;
  t.strobe = 0x0f;
  single("write beat with partial strobes", t);
  t = transfer(true);
  t.drop_last = true;
  single("write without WLAST on its last beat", t);

  for (const Case& c : cases) {
    int seen = reports(h, c.script);
    verdict.check(seen == c.expected, std::string(c.rule) + ": " + std::to_string(seen) + " reports, expected " +
                                          std::to_string(c.expected));
  }

  // An address that changes while AR waits for ready
  h.bus.timing.ar_ready = 0.0;
  t = transfer(false);
  t.move_address_after = 3;
  int before = h.checker.failed();
  h.top().script = {t};
  h.idle(10);
  h.bus.timing.ar_ready = 0.7;
  h.wait_until([&] { return h.top().idle() && h.bus.idle(); }, 2000, "moved read drains");
  verdict.check(h.checker.failed() - before == 1, "AR payload changed before ready is reported once");

  // A ninth read in flight, held back by a long read latency
  h.bus.timing.read_latency_min = 300;
  h.bus.timing.read_latency_max = 300;
  h.bus.timing.ar_ready = 1.0;
  std::deque<Transfer> greedy;
  for (int i = 0; i < 9; ++i) {
    t = transfer(false);
    t.address = 0x30000 + 0x100 * i;
    t.id = static_cast<uint8_t>(i % 4);
    greedy.push_back(t);
  }
  int seen = reports(h, greedy);
  verdict.check(seen == 1, "ninth outstanding read reported (" + std::to_string(seen) + " reports)");
  h.bus.timing = MemoryTiming();

  // Register port: a write response nobody asked for, and a read answered SLVERR
  before = h.checker.failed();
  h.top().stray_write_response = true;
  h.idle(4);
  verdict.check(h.checker.failed() - before >= 1, "B without an open write reported");
  before = h.checker.failed();
  h.top().read_error = true;
  h.read(0x10);
  h.top().read_error = false;
  verdict.check(h.checker.failed() - before == 1, "register read answered SLVERR reported");

  // Quiet ports through reset and the synchronizer release
  before = h.checker.failed();
  h.reset();
  verdict.check(h.checker.failed() == before, "a stand-in that is quiet in reset passes");
  h.top().ready_in_reset = true;
  h.reset();
  h.top().ready_in_reset = false;
  verdict.check(h.checker.failed() - before >= 1, "register port ready during reset reported");
}

void key_scanner(Bench& h, Checker& verdict) {
  Random random(kSeed ^ 0x6b6579);
  Bn key = random.bits(256);
  BN_set_bit(key.get(), 255);
  h.scanner.add_key(key);
  Words words = key.words(4);

  // Unrelated traffic first
  int before = h.checker.failed();
  Transfer t = transfer(true);
  for (int i = 0; i < 4; ++i) t.data.push_back(random.word());
  reports(h, {t});
  h.write(0x20, 0x12345678);
  h.read(0x20);
  verdict.check(h.checker.failed() == before && h.scanner.hits() == 0, "scanner quiet on unrelated data");

  // Planted key words in a DMA write: one aligned, one shifted by 13 bits
  Bn shifted = bn_rshift(key, 13);
  t = transfer(true);
  t.data = {random.word(), words[1], random.word(), shifted.words(4)[2]};
  reports(h, {t});
  verdict.check(h.scanner.hits() == 2, "scanner finds an aligned and a shifted key word in DMA write data (" +
                                           std::to_string(h.scanner.hits()) + " hits)");

  // A 32-bit piece of the key, shifted by 7 bits, in register read data
  uint64_t hits = h.scanner.hits();
  h.write(0x24, static_cast<uint32_t>(words[3] >> 7));
  h.read(0x24);
  verdict.check(h.scanner.hits() == hits + 1, "scanner finds a 32-bit key piece in register read data");
  verdict.check(h.checker.failed() - before == 3, "each scanner hit is a failed check");
}

}  // namespace

}  // namespace ipk

int main(int argc, char** argv) {
  using namespace ipk;
  Checker verdict;
  Bench h(argc, argv, kSeed);
  h.checker.echo = false;
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  try {
    h.reset();
    bus_rules(h, verdict);
    key_scanner(h, verdict);
  } catch (const TestAbort& stop) {
    std::printf("FAIL test stopped: %s\n%d passed, %d failed\n", stop.reason.c_str(), verdict.passed(),
                verdict.failed() + 1);
    return 1;
  }
  std::printf("     %d rule reports provoked over %llu cycles\n", h.checker.failed(),
              static_cast<unsigned long long>(h.cycle()));
  return verdict.finish();
}

#endif
