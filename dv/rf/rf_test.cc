// Register-file test: random traffic on both ports against a word model
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <memory>

#include "Vtb_rf.h"
#include "verilated.h"

namespace {

constexpr int kEntries = 32;
constexpr int kWords = 9;
constexpr int kChunks = 3;

struct Random {
  uint64_t state;
  uint64_t next() {
    uint64_t z = (state += 0x9e3779b97f4a7c15ull);
    z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
    z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
    return z ^ (z >> 31);
  }
  unsigned below(unsigned n) { return static_cast<unsigned>(next() % n); }
};

struct ReadReq {
  bool valid = false;
  unsigned addr = 0;
  unsigned chunk = 0;
};

struct WriteReq {
  bool valid = false;
  unsigned addr = 0;
  unsigned chunk = 0;
  unsigned enable = 0;
  uint64_t data[4] = {0, 0, 0, 0};
};

struct Cycle {
  bool zeroize = false;
  ReadReq rd[2];
  WriteReq wr[2];
};

struct Model {
  uint64_t storage[kEntries][kWords];
  uint64_t rd_data[2][4];

  void clear() {
    memset(storage, 0, sizeof(storage));
    memset(rd_data, 0, sizeof(rd_data));
  }

  // One clock edge: reads see the state before this edge's writes
  void edge(const Cycle& c) {
    for (int p = 0; p < 2; p++) {
      if (c.zeroize) {
        memset(rd_data[p], 0, sizeof(rd_data[p]));
      } else if (c.rd[p].valid) {
        for (int i = 0; i < 4; i++) {
          int w = c.rd[p].chunk * 4 + i;
          rd_data[p][i] = w < kWords ? storage[c.rd[p].addr][w] : 0;
        }
      }
    }
    if (c.zeroize) {
      memset(storage, 0, sizeof(storage));
      return;
    }
    for (int p = 0; p < 2; p++) {
      if (!c.wr[p].valid) continue;
      for (int i = 0; i < 4; i++) {
        int w = c.wr[p].chunk * 4 + i;
        if ((c.wr[p].enable >> i & 1) && w < kWords) storage[c.wr[p].addr][w] = c.wr[p].data[i];
      }
    }
  }
};

class Bench {
 public:
  explicit Bench(VerilatedContext* context) : top_(new Vtb_rf{context}) {
    top_->clk_i = 0;
    top_->rst_ni = 1;
    drive(Cycle{});
    top_->eval();
  }

  ~Bench() { top_->final(); }

  // Requests driven during reset are ignored, except the last one, which
  // reaches the register file on the first edge after reset ends
  void reset(int cycles, const Cycle& first) {
    drive(Cycle{});
    top_->rst_ni = 0;
    top_->eval();
    model_.clear();
    compare();
    for (int i = 0; i < cycles; i++) {
      if (i + 1 == cycles) drive(first);
      tick();
    }
    top_->rst_ni = 1;
    top_->eval();
    compare();
    pending_ = first;
  }

  // Present this cycle's inputs, clock once, compare both read registers
  void step(const Cycle& c) {
    drive(c);
    tick();
    model_.edge(pending_);
    pending_ = c;
    compare();
  }

  void check(bool ok, const char* what) {
    if (ok) {
      passed_++;
    } else {
      failed_++;
      if (failed_ <= 20) printf("FAIL %s at cycle %lu\n", what, cycle_);
    }
  }

  uint64_t storage(int e, int w) const { return model_.storage[e][w]; }
  uint64_t read_word(int p, int i) const {
    const auto& d = p == 0 ? top_->rd0_data_o : top_->rd1_data_o;
    return static_cast<uint64_t>(d[2 * i]) | static_cast<uint64_t>(d[2 * i + 1]) << 32;
  }
  unsigned long passed() const { return passed_; }
  unsigned long failed() const { return failed_; }

 private:
  void tick() {
    top_->clk_i = 1;
    top_->eval();
    top_->clk_i = 0;
    top_->eval();
    cycle_++;
  }

  static void put(VlWide<8>& dst, const uint64_t* src) {
    for (int i = 0; i < 4; i++) {
      dst[2 * i] = static_cast<uint32_t>(src[i]);
      dst[2 * i + 1] = static_cast<uint32_t>(src[i] >> 32);
    }
  }

  void drive(const Cycle& c) {
    top_->zeroize_d = c.zeroize;
    top_->rd_valid_d = c.rd[0].valid | c.rd[1].valid << 1;
    top_->rd0_addr_d = c.rd[0].addr;
    top_->rd0_chunk_d = c.rd[0].chunk;
    top_->rd1_addr_d = c.rd[1].addr;
    top_->rd1_chunk_d = c.rd[1].chunk;
    top_->wr_valid_d = c.wr[0].valid | c.wr[1].valid << 1;
    top_->wr0_addr_d = c.wr[0].addr;
    top_->wr0_chunk_d = c.wr[0].chunk;
    top_->wr0_enable_d = c.wr[0].enable;
    put(top_->wr0_data_d, c.wr[0].data);
    top_->wr1_addr_d = c.wr[1].addr;
    top_->wr1_chunk_d = c.wr[1].chunk;
    top_->wr1_enable_d = c.wr[1].enable;
    put(top_->wr1_data_d, c.wr[1].data);
  }

  void compare() {
    for (int p = 0; p < 2; p++) {
      bool same = true;
      for (int i = 0; i < 4; i++) same &= read_word(p, i) == model_.rd_data[p][i];
      check(same, p == 0 ? "read port 0 data" : "read port 1 data");
    }
  }

  std::unique_ptr<Vtb_rf> top_;
  Model model_;
  Cycle pending_;
  unsigned long cycle_ = 0;
  unsigned long passed_ = 0;
  unsigned long failed_ = 0;
};

Cycle random_cycle(Random& rng, unsigned narrow) {
  Cycle c;
  for (int p = 0; p < 2; p++) {
    c.rd[p].valid = rng.below(4) != 0;
    c.rd[p].addr = rng.below(narrow);
    c.rd[p].chunk = rng.below(kChunks);
    c.wr[p].valid = rng.below(3) != 0;
    c.wr[p].addr = rng.below(narrow);
    c.wr[p].chunk = rng.below(kChunks);
    c.wr[p].enable = rng.below(16);
    for (auto& d : c.wr[p].data) d = rng.next();
  }

  // Keep the two write ports off each other's words
  if (c.wr[0].valid && c.wr[1].valid && c.wr[0].addr == c.wr[1].addr &&
      c.wr[0].chunk == c.wr[1].chunk) {
    unsigned live = c.wr[0].chunk == 2 ? 1u : 15u;
    c.wr[1].enable &= ~c.wr[0].enable & live;
    if (c.wr[0].chunk == 2) c.wr[1].enable &= ~(c.wr[0].enable & 1u);
  }
  c.zeroize = rng.below(500) == 0;
  return c;
}

Cycle write_cycle(unsigned addr, unsigned chunk, unsigned enable, uint64_t base) {
  Cycle c;
  c.wr[0].valid = true;
  c.wr[0].addr = addr;
  c.wr[0].chunk = chunk;
  c.wr[0].enable = enable;
  for (int i = 0; i < 4; i++) c.wr[0].data[i] = base + i;
  return c;
}

Cycle read_cycle(unsigned addr0, unsigned chunk0, unsigned addr1, unsigned chunk1) {
  Cycle c;
  c.rd[0] = {true, addr0, chunk0};
  c.rd[1] = {true, addr1, chunk1};
  return c;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  Bench bench(context.get());
  Random rng{0x5eed0f0a11ull};

  bench.reset(2, Cycle{});

  // Write data changes on the edge that writes it
  printf("directed: same-edge write data\n");
  for (uint64_t i = 0; i < 16; i++) bench.step(write_cycle(5, 0, 0xf, 0x1000 * (i + 1)));
  bench.step(Cycle{});
  bench.step(read_cycle(5, 0, 5, 1));
  bench.step(Cycle{});
  bench.check(bench.read_word(0, 0) == 0x10000 && bench.read_word(0, 3) == 0x10003,
              "last of 16 back-to-back writes is stored");

  // Read and write of one word on one edge
  printf("directed: read during write returns the old value\n");
  for (unsigned chunk = 0; chunk < kChunks; chunk++) {
    bench.step(write_cycle(9, chunk, 0xf, 0xaaaa0000 + chunk * 16));
    Cycle both = write_cycle(9, chunk, 0xf, 0xbbbb0000 + chunk * 16);
    both.rd[0] = {true, 9, chunk};
    bench.step(both);
    bench.step(Cycle{});
    bench.check(bench.read_word(0, 0) == 0xaaaa0000 + chunk * 16, "old value on same-edge read");
    bench.step(read_cycle(9, chunk, 9, chunk));
    bench.step(Cycle{});
    bench.check(bench.read_word(1, 0) == 0xbbbb0000 + chunk * 16, "new value one cycle later");
  }

  // Word enables one at a time, chunk 2 upper words are absent
  printf("directed: word enables\n");
  for (unsigned chunk = 0; chunk < kChunks; chunk++) {
    for (unsigned i = 0; i < 4; i++) bench.step(write_cycle(31, chunk, 1u << i, 0x100 * (i + 1)));
  }
  bench.step(read_cycle(31, 2, 31, 1));
  bench.step(Cycle{});
  bench.check(bench.read_word(0, 1) == 0 && bench.read_word(0, 2) == 0 && bench.read_word(0, 3) == 0,
              "chunk 2 reads zero above word 8");

  // Zeroize then read every element
  printf("directed: zeroize\n");
  Cycle zero;
  zero.zeroize = true;
  bench.step(zero);
  bench.step(Cycle{});
  for (unsigned e = 0; e < kEntries; e++) {
    for (unsigned chunk = 0; chunk < kChunks; chunk++) {
      bench.step(read_cycle(e, chunk, kEntries - 1 - e, chunk));
    }
  }

  // Random traffic with zeroize and reset
  printf("random: both ports, word enables, zeroize, reset\n");
  for (int i = 0; i < 60000; i++) {
    unsigned narrow = (i / 5000) % 2 ? 4 : kEntries;
    if (rng.below(4000) == 0) {
      bench.reset(1 + rng.below(3), random_cycle(rng, narrow));
      continue;
    }
    bench.step(random_cycle(rng, narrow));
  }
  bench.step(Cycle{});
  bench.step(Cycle{});

#if VM_COVERAGE
  context->coveragep()->write();
#endif
  printf("%lu passed, %lu failed\n", bench.passed(), bench.failed());
  return bench.failed() == 0 && bench.passed() > 0 ? 0 : 1;
}
