// ipk_mul testbench: Verilator harness against the OpenSSL model
#include <openssl/bn.h>

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "Vipk_mul.h"
#include "Vipk_mul___024root.h"
#include "mul_model.h"
#include "verilated.h"

using mulref::Field;
using mulref::Words;
using FieldMode = mulref::FieldMode;

namespace {

// Port layouts (packed structs, first member at the top)
constexpr int kWordBits = 64;
constexpr int kChunkWords = 4;
constexpr int kReqB = 0;
constexpr int kReqA = 256;
constexpr int kReqLast = 512;
constexpr int kReqChunk = 513;
constexpr int kReqDst = 515;
constexpr int kReqPlain = 520;
constexpr int kReqModSel = 521;
constexpr int kReqLead = 522;
constexpr int kRspCarry = 0;
constexpr int kRspData = 64;
constexpr int kRspLast = 320;
constexpr int kRspChunk = 321;
constexpr int kRspDst = 323;
constexpr int kCfgData = 0;
constexpr int kCfgIndex = 64;
constexpr int kCfgSel = 68;

enum CfgSel { kCfgMode = 0, kCfgModP = 1, kCfgModN = 2, kCfgSeed = 3, kCfgStart = 4 };

void SetBits(uint32_t *w, int lo, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    int bit = lo + i;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1) {
      w[bit / 32] |= mask;
    } else {
      w[bit / 32] &= ~mask;
    }
  }
}

uint64_t GetBits(const uint32_t *w, int lo, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    int bit = lo + i;
    value |= static_cast<uint64_t>((w[bit / 32] >> (bit % 32)) & 1) << i;
  }
  return value;
}

int checks_passed = 0;
int checks_failed = 0;

void Expect(bool ok, const std::string &what) {
  if (ok) {
    checks_passed++;
  } else {
    checks_failed++;
    std::printf("FAIL %s\n", what.c_str());
  }
}

std::string Hex(const Words &words) {
  std::string s;
  char buf[20];
  for (int i = static_cast<int>(words.size()) - 1; i >= 0; i--) {
    std::snprintf(buf, sizeof buf, "%016llx", static_cast<unsigned long long>(words[i]));
    s += buf;
    if (i) s += "_";
  }
  return s;
}

struct Product {
  Words a;
  Words b;
  int mod_sel = 0;
  bool plain = false;
  bool lead = false;
  int words = 0;
  Words expected;
  uint64_t expected_carry = 0;
  std::string label;
  int gap = 0;  // idle cycles before the first beat
  // filled in by the harness
  int dst = -1;
  uint64_t start_cycle = 0;
  uint64_t end_cycle = 0;
  bool done = false;
  bool dropped = false;
};

class Harness {
 public:
  Harness() : context_(new VerilatedContext), top_(new Vipk_mul(context_.get())) {}

  void Init(int argc, char **argv) {
    context_->commandArgs(argc, argv);
    // Assertion failures are counted here and end the run with the summary line
    context_->fatalOnError(false);
    context_->errorLimit(1000000);
    trace_issue = std::getenv("MUL_TRACE_ISSUE") && std::string(std::getenv("MUL_TRACE_ISSUE")) == "all";
    top_->clk_i = 0;
    top_->rst_ni = 1;
    Idle();
    top_->eval();
    Reset();
  }

  void Idle() {
    top_->cfg_valid_i = 0;
    top_->req_valid_i = 0;
    top_->secret_i = secret_;
    top_->zeroize_i = 0;
  }

  void Reset() {
    top_->rst_ni = 0;
    top_->eval();
    for (int i = 0; i < 3; i++) {
      top_->secret_i = secret_;
      top_->eval();
      Expect(!top_->req_ready_o && !top_->rsp_valid_o && !top_->row_issue_o,
             "no beat taken, no result and no row while in reset");
      Cycle();
    }
    top_->rst_ni = 1;
    top_->eval();
    first_after_reset_ = true;
    Expect(!top_->req_ready_o && !top_->row_issue_o, "no beat taken and no row before the first edge after reset");
    DropInFlight();
  }

  // One clock cycle: inputs are set, outputs sampled, then the edge
  void Cycle() {
    top_->secret_i = secret_;
    DriveRequest();
    top_->eval();
    Sample();
    if (top_->rst_ni) Trace();
    context_->timeInc(1);
    top_->clk_i = 1;
    top_->eval();
    context_->timeInc(1);
    top_->clk_i = 0;
    top_->eval();
    cycle_++;
    if (context_->gotFinish() || context_->gotError() || context_->errorCount() > 0) {
      std::printf("FAIL assertion failed at cycle %llu\n", static_cast<unsigned long long>(cycle_));
      checks_failed++;
      Finish();
    }
  }

  void Configure(const Field &field, FieldMode mode, uint64_t seed) {
    uint64_t word = 0;
    // curve_mode_t: field_mode, words_p, words_n, m, k1, k2, k3, pentanomial, edwards (0 here)
    word |= static_cast<uint64_t>(mode) << 50;
    word |= static_cast<uint64_t>(field.words_p) << 46;
    word |= static_cast<uint64_t>(field.words_n) << 42;
    word |= static_cast<uint64_t>(field.m) << 32;
    word |= static_cast<uint64_t>(field.pentanomial ? field.k1 : 0) << 22;
    word |= static_cast<uint64_t>(field.pentanomial ? field.k2 : 0) << 12;
    word |= static_cast<uint64_t>(field.k3) << 2;
    word |= field.pentanomial ? 2 : 0;
    CfgWrite(kCfgMode, 0, word);
    if (mode == mulref::kPrime) {
      Words p = mulref::ToWords(field.p, field.words_p);
      for (int i = 0; i < field.words_p; i++) CfgWrite(kCfgModP, i, p[i]);
    }
    Words n = mulref::ToWords(field.n, field.words_n);
    for (int i = 0; i < field.words_n; i++) CfgWrite(kCfgModN, i, n[i]);
    CfgWrite(kCfgSeed, 0, seed);
    CfgWrite(kCfgStart, 0, 0);
    int wait = 0;
    while (top_->cfg_busy_o) {
      Cycle();
      wait++;
    }
    setup_cycles_ = wait;
    mode_ = mode;
    field_ = &field;
  }

  void CfgWrite(int sel, int index, uint64_t data) {
    top_->cfg_valid_i = 1;
    uint32_t *w = &top_->cfg_i[0];
    SetBits(w, kCfgData, 64, data);
    SetBits(w, kCfgIndex, 4, static_cast<uint64_t>(index));
    SetBits(w, kCfgSel, 4, static_cast<uint64_t>(sel));
    Cycle();
    top_->cfg_valid_i = 0;
  }

  // Queue a product; the harness assigns its tag when it starts
  void Send(Product *p) { queue_.push_back(p); }

  bool Busy() const { return !queue_.empty() || !in_flight_.empty(); }

  // Run until every queued product has returned or the limit passes
  bool Drain(int limit = 5000) {
    for (int i = 0; i < limit && Busy(); i++) Cycle();
    if (Busy()) {
      Expect(false, "products still outstanding after " + std::to_string(limit) + " cycles");
      return false;
    }
    return true;
  }

  void Zeroize() {
    top_->zeroize_i = 1;
    Cycle();
    top_->zeroize_i = 0;
    DropInFlight();
  }

  void ResetMidway() {
    top_->rst_ni = 0;
    top_->eval();
    DropInFlight();
    Reset();
  }

  // Products already started are lost; a product cut between beats
  // leaves the queue
  void DropInFlight() {
    for (auto &p : in_flight_) p->dropped = true;
    in_flight_.clear();
    if (beat_ > 0) queue_.pop_front();
    beat_ = 0;
    gap_left_ = -1;
    tagged_ = false;
  }

  // Products not yet started are withdrawn
  void Withdraw() {
    queue_.clear();
    beat_ = 0;
    gap_left_ = -1;
    tagged_ = false;
  }

  uint64_t result_beats = 0;
  bool trace_issue = false;

  uint64_t cycle() const { return cycle_; }
  bool secret_ = false;
  uint64_t idle_secret_cycles = 0;
  uint64_t secret_cycles = 0;
  uint64_t dummy_rows = 0;
  uint64_t real_rows = 0;
  uint64_t trace_hash = 1469598103934665603ull;
  int setup_cycles_ = 0;
  std::vector<uint64_t> accept_cycles;
  Vipk_mul *top() { return top_.get(); }

  void Finish() {
    top_->final();
#if VM_COVERAGE
    context_->coveragep()->write();
#endif
    std::printf("%d passed, %d failed\n", checks_passed, checks_failed);
    std::exit(checks_failed ? 1 : 0);
  }

 private:
  void DriveRequest() {
    top_->req_valid_i = 0;
    if (queue_.empty() || !top_->rst_ni) return;
    Product *p = queue_.front();
    if (beat_ == 0) {
      if (gap_left_ < 0) gap_left_ = p->gap;
      if (gap_left_ > 0) {
        gap_left_--;
        return;
      }
    }
    int chunks = (p->words + kChunkWords - 1) / kChunkWords;
    uint32_t *w = &top_->req_i[0];
    for (int i = 0; i < kChunkWords; i++) {
      int word = beat_ * kChunkWords + i;
      SetBits(w, kReqA + i * kWordBits, kWordBits, word < static_cast<int>(p->a.size()) ? p->a[word] : 0);
      SetBits(w, kReqB + i * kWordBits, kWordBits, word < static_cast<int>(p->b.size()) ? p->b[word] : 0);
    }
    if (beat_ == 0 && !tagged_) {
      p->dst = NextTag();
      tagged_ = true;
    }
    SetBits(w, kReqLast, 1, beat_ == chunks - 1);
    SetBits(w, kReqChunk, 2, static_cast<uint64_t>(beat_));
    SetBits(w, kReqDst, 5, static_cast<uint64_t>(p->dst));
    SetBits(w, kReqPlain, 1, p->plain);
    SetBits(w, kReqModSel, 1, static_cast<uint64_t>(p->mod_sel));
    SetBits(w, kReqLead, 1, p->lead);
    top_->req_valid_i = 1;
  }

  int NextTag() {
    for (int t = 0; t < 32; t++) {
      int tag = (next_tag_ + t) % 32;
      bool used = false;
      for (auto *q : in_flight_) used |= q->dst == tag;
      if (!used) {
        next_tag_ = tag + 1;
        return tag;
      }
    }
    std::fprintf(stderr, "out of tags\n");
    std::exit(2);
  }

  void Sample() {
    if (!top_->rst_ni) return;
    if (trace_issue) {
      auto *root = top_->rootp;
      std::printf("ISSUE %llu ready=%d accept=%d grant=%d%d cand=%d%d tag=%08x rsp=%d%s\n",
                  static_cast<unsigned long long>(cycle_), top_->req_ready_o,
                  top_->req_valid_i && top_->req_ready_o, root->ipk_mul__DOT__grant[0],
                  root->ipk_mul__DOT__grant[1], root->ipk_mul__DOT__cand_valid[0],
                  root->ipk_mul__DOT__cand_valid[1], root->ipk_mul__DOT__issue_tag, top_->rsp_valid_o,
                  top_->rsp_valid_o && GetBits(&top_->rsp_o[0], kRspLast, 1) ? " last" : "");
    }
    // The unit starts with the first clock edge after reset
    if (top_->secret_i && !first_after_reset_) {
      secret_cycles++;
      if (!top_->row_issue_o) idle_secret_cycles++;
    }
    first_after_reset_ = false;
    if (top_->row_issue_o) {
      if (top_->row_dummy_o) {
        dummy_rows++;
      } else {
        real_rows++;
      }
    }
    if (top_->req_valid_i && top_->req_ready_o) {
      Product *p = queue_.front();
      int chunks = (p->words + kChunkWords - 1) / kChunkWords;
      if (beat_ == 0) {
        p->start_cycle = cycle_;
        accept_cycles.push_back(cycle_);
        in_flight_.push_back(p);
      }
      beat_++;
      tagged_ = false;
      if (beat_ == chunks) {
        beat_ = 0;
        gap_left_ = -1;
        queue_.pop_front();
      }
    }
    if (top_->rsp_valid_o) {
      result_beats++;
      const uint32_t *w = &top_->rsp_o[0];
      int dst = static_cast<int>(GetBits(w, kRspDst, 5));
      int chunk = static_cast<int>(GetBits(w, kRspChunk, 2));
      bool last = GetBits(w, kRspLast, 1);
      Product *p = nullptr;
      for (auto *q : in_flight_) {
        if (q->dst == dst) p = q;
      }
      if (!p) {
        Expect(false, "result for tag " + std::to_string(dst) + " with no product in flight");
        return;
      }
      Words &got = partial_[dst];
      if (chunk == 0) got.clear();
      Expect(static_cast<int>(got.size()) == chunk * kChunkWords,
             p->label + ": result beats out of order");
      for (int i = 0; i < kChunkWords; i++) got.push_back(GetBits(w, kRspData + i * kWordBits, kWordBits));
      if (last) {
        uint64_t carry = GetBits(w, kRspCarry, 64);
        got.resize(static_cast<size_t>(((p->words + 3) / 4) * 4), 0);
        Words value(got.begin(), got.begin() + p->words);
        bool upper_zero = true;
        for (size_t i = static_cast<size_t>(p->words); i < got.size(); i++) upper_zero &= got[i] == 0;
        bool ok = value == p->expected && upper_zero && (!p->plain || carry == p->expected_carry);
        if (!ok) {
          std::printf("  %s\n  got      %s carry %016llx\n  expected %s carry %016llx\n", p->label.c_str(),
                      Hex(got).c_str(), static_cast<unsigned long long>(carry),
                      Hex(p->expected).c_str(), static_cast<unsigned long long>(p->expected_carry));
        }
        Expect(ok, p->label);
        p->end_cycle = cycle_;
        p->done = true;
        for (auto it = in_flight_.begin(); it != in_flight_.end(); ++it) {
          if (*it == p) {
            in_flight_.erase(it);
            break;
          }
        }
      }
    }
  }

  void Trace() {
    uint64_t bits = (static_cast<uint64_t>(top_->req_ready_o) << 0) |
                    (static_cast<uint64_t>(top_->rsp_valid_o) << 1) |
                    (static_cast<uint64_t>(top_->row_issue_o) << 2) |
                    (static_cast<uint64_t>(top_->row_dummy_o) << 3) |
                    (static_cast<uint64_t>(top_->cfg_busy_o) << 4);
    trace_hash = (trace_hash ^ bits) * 1099511628211ull;
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vipk_mul> top_;
  uint64_t cycle_ = 0;
  std::deque<Product *> queue_;
  std::vector<Product *> in_flight_;
  std::map<int, Words> partial_;
  int beat_ = 0;
  bool tagged_ = false;
  bool first_after_reset_ = false;
  int gap_left_ = -1;
  int next_tag_ = 0;
  FieldMode mode_ = mulref::kPrime;
  const Field *field_ = nullptr;
};

// Product construction against the model
std::unique_ptr<Product> MakeProduct(const Field &field, FieldMode mode, int mod_sel, bool plain,
                                     const BIGNUM *a, const BIGNUM *b, const std::string &label) {
  auto p = std::make_unique<Product>();
  p->mod_sel = mod_sel;
  p->plain = plain;
  p->words = mod_sel ? field.words_n : field.words_p;
  p->a = mulref::ToWords(a, p->words);
  p->b = mulref::ToWords(b, p->words);
  p->label = field.name + " " + label;
  if (plain) {
    p->expected = mulref::PlainProduct(a, b, p->words, &p->expected_carry);
  } else if (mod_sel) {
    p->expected = mulref::MontgomeryProduct(a, b, field.n, p->words);
  } else if (mode == mulref::kPrime) {
    p->expected = mulref::MontgomeryProduct(a, b, field.p, p->words);
  } else if (mode == mulref::kBinaryFast) {
    p->expected = mulref::BinaryProduct(a, b, field.p, p->words);
  } else {
    p->expected = mulref::BinaryMontgomeryProduct(a, b, field.p, p->words);
  }
  return p;
}

// Bound on operands: the modulus, or x^m for binary elements
BIGNUM *Bound(const Field &field, FieldMode mode, int mod_sel) {
  BIGNUM *bound = BN_new();
  if (mod_sel) {
    BN_copy(bound, field.n);
  } else if (mode == mulref::kPrime) {
    BN_copy(bound, field.p);
  } else {
    BN_set_bit(bound, field.m);
  }
  return bound;
}

struct Measure {
  std::string field;
  std::string mode;
  int words;
  uint64_t latency;
  double interval;
};

std::vector<Measure> measures;

const char *ModeName(FieldMode mode) {
  switch (mode) {
    case mulref::kPrime: return "prime";
    case mulref::kBinaryFast: return "binary-fast";
    default: return "binary-mont";
  }
}

// Random products with random gaps, then a lone product and a stream
void RunField(Harness &h, const Field &field, FieldMode mode, mulref::Random &random, int count,
              bool measure) {
  h.Configure(field, mode, random.Next());
  std::printf("%s: set-up busy for %d cycles\n", field.name.c_str(), h.setup_cycles_);
  std::vector<std::unique_ptr<Product>> products;
  std::vector<int> sels = {0, 1};
  for (int sel : sels) {
    BIGNUM *bound = Bound(field, mode, sel);
    // Directed operands: 0, 1, bound - 1
    BIGNUM *zero = BN_new();
    BIGNUM *one = BN_new();
    BIGNUM *top = BN_new();
    BN_zero(zero);
    BN_one(one);
    BN_copy(top, bound);
    BN_sub_word(top, 1);
    const BIGNUM *directed[] = {zero, one, top};
    const char *names[] = {"0", "1", "max"};
    for (int i = 0; i < 3; i++) {
      for (int j = 0; j < 3; j++) {
        products.push_back(MakeProduct(field, mode, sel, false, directed[i], directed[j],
                                       std::string(sel ? "mod-n " : "field ") + names[i] + "*" + names[j]));
      }
    }
    for (int i = 0; i < 4; i++) {
      BIGNUM *a = random.Bits(64);
      BIGNUM *b = i ? random.Below(bound) : BN_dup(top);
      if (i == 1) BN_set_word(a, ~0ull);
      products.push_back(MakeProduct(field, mode, sel, true, a, b,
                                     std::string(sel ? "mod-n" : "field") + " plain " + std::to_string(i)));
      BN_free(a);
      BN_free(b);
    }
    for (int i = 0; i < count; i++) {
      BIGNUM *a = random.Below(bound);
      BIGNUM *b = random.Below(bound);
      auto p = MakeProduct(field, mode, sel, false, a, b,
                           std::string(sel ? "mod-n" : "field") + " random " + std::to_string(i));
      p->gap = random.Range(0, 3) == 0 ? random.Range(1, 30) : 0;
      products.push_back(std::move(p));
      BN_free(a);
      BN_free(b);
    }
    BN_free(zero);
    BN_free(one);
    BN_free(top);
    BN_free(bound);
  }
  for (auto &p : products) h.Send(p.get());
  h.Drain(200000);

  if (!measure) return;

  // Lone product latency
  BIGNUM *bound = Bound(field, mode, 0);
  BIGNUM *a = random.Below(bound);
  BIGNUM *b = random.Below(bound);
  auto lone = MakeProduct(field, mode, 0, false, a, b, "lone");
  for (int i = 0; i < 40; i++) h.Cycle();
  h.Send(lone.get());
  h.Drain();
  uint64_t latency = lone->end_cycle - lone->start_cycle;

  // Steady-state issue interval of a stream of products
  std::vector<std::unique_ptr<Product>> stream;
  constexpr int kStream = 25;
  constexpr int kSettle = 8;
  for (int i = 0; i < kStream; i++) {
    BIGNUM *x = random.Below(bound);
    BIGNUM *y = random.Below(bound);
    stream.push_back(MakeProduct(field, mode, 0, false, x, y, "stream " + std::to_string(i)));
    BN_free(x);
    BN_free(y);
  }
  // MUL_TRACE_ISSUE=<field name> prints the issue pattern of this stream
  h.trace_issue = std::getenv("MUL_TRACE_ISSUE") && field.name == std::getenv("MUL_TRACE_ISSUE");
  for (auto &p : stream) h.Send(p.get());
  h.Drain();
  h.trace_issue = false;
  double interval = static_cast<double>(stream[kStream - 1]->start_cycle - stream[kSettle]->start_cycle) /
                    static_cast<double>(kStream - 1 - kSettle);
  measures.push_back({field.name, ModeName(mode), field.words_p, latency, interval});
  BN_free(a);
  BN_free(b);
  BN_free(bound);
}

void PrintMeasures() {
  std::printf("%-24s %-12s %5s %8s %9s\n", "field", "mode", "words", "latency", "interval");
  for (auto &m : measures) {
    std::printf("MEASURE %-24s %-12s %5d %8llu %9.2f\n", m.field.c_str(), m.mode.c_str(), m.words,
                static_cast<unsigned long long>(m.latency), m.interval);
  }
}

Field Curve(const char *name) {
  Field field;
  if (!mulref::LoadCurve(name, &field)) {
    std::printf("FAIL curve %s is not available in OpenSSL\n", name);
    checks_failed++;
  }
  return field;
}

// Prime fields and orders of two to nine words
void GroupPrime(Harness &h, mulref::Random &random) {
  const char *curves[] = {"secp128r1",       "secp160r1",       "prime192v1", "secp192k1", "secp224r1",
                          "prime256v1",      "brainpoolP320r1", "secp384r1",  "brainpoolP512r1",
                          "secp521r1"};
  for (const char *name : curves) {
    Field field = Curve(name);
    if (!field.p) continue;
    RunField(h, field, mulref::kPrime, random, 24, true);
    mulref::FreeField(&field);
  }
  // No built-in curve has a seven-word field
  Field odd;
  mulref::OddModulusField("odd-448", 447, 0x5eed0448, &odd);
  RunField(h, odd, mulref::kPrime, random, 24, true);
  mulref::FreeField(&odd);
  PrintMeasures();
}

// Binary fields on the fast path
void GroupBinary(Harness &h, mulref::Random &random) {
  const char *curves[] = {"sect113r1", "sect131r1", "sect163k1", "sect193r1", "sect233r1",
                          "sect239k1", "sect283r1", "sect409k1", "sect571r1"};
  for (const char *name : curves) {
    Field field = Curve(name);
    if (!field.p) continue;
    RunField(h, field, mulref::kBinaryFast, random, 24, true);
    if (std::string(name) == "sect233r1") {
      // x^232 * x^232 = x^464, which reduces to x^231 + x^146 + x^72
      h.Configure(field, mulref::kBinaryFast, random.Next());
      BIGNUM *x232 = BN_new();
      BN_set_bit(x232, 232);
      auto p = MakeProduct(field, mulref::kBinaryFast, 0, false, x232, x232, "x^232 squared");
      Words literal(4, 0);
      literal[231 / 64] |= 1ull << (231 % 64);
      literal[146 / 64] |= 1ull << (146 % 64);
      literal[72 / 64] |= 1ull << (72 % 64);
      Expect(p->expected == literal, "model gives x^231 + x^146 + x^72 for x^464 on B-233");
      h.Send(p.get());
      h.Drain();
      BN_free(x232);
    }
    mulref::FreeField(&field);
  }
  // Trinomials for the word counts without a built-in curve
  struct Poly {
    const char *name;
    int m, k3;
  };
  // The last one breaks 3 (m - k3) >= m - 1, which the fast path does not need
  // x^575 + x^260 + 1 has a low part of two chunks, so each digit takes two fold rows
  const Poly polys[] = {{"x^330+x^127+1", 330, 127},
                        {"x^480+x^161+1", 480, 161},
                        {"x^233+x^159+1", 233, 159},
                        {"x^575+x^260+1", 575, 260}};
  for (const Poly &poly : polys) {
    Field field;
    mulref::PolynomialField(poly.name, poly.m, poly.k3, 0, 0, mulref::kBinaryFast, &field);
    RunField(h, field, mulref::kBinaryFast, random, 16, true);
    mulref::FreeField(&field);
  }
  PrintMeasures();
}

// Carry-less Montgomery on polynomials outside the fast-path rule, one for
// each word count, and on B-233's polynomial
void GroupBinaryMont(Harness &h, mulref::Random &random) {
  Field b233 = Curve("sect233r1");
  if (b233.p) {
    b233.name = "sect233r1";
    RunField(h, b233, mulref::kBinaryMont, random, 16, false);
    mulref::FreeField(&b233);
  }
  struct Poly {
    const char *name;
    int m, k3, k2, k1;
  };
  const Poly polys[] = {
      {"x^233+x^159+1", 233, 159, 0, 0},
      {"x^193+x^150+1", 193, 150, 0, 0},
      {"x^163+x^120+x^10+x^3+1", 163, 120, 10, 3},
      {"x^127+x^100+1", 127, 100, 0, 0},
      {"x^191+x^160+1", 191, 160, 0, 0},
      {"x^255+x^200+1", 255, 200, 0, 0},
      {"x^319+x^300+1", 319, 300, 0, 0},
      {"x^383+x^350+1", 383, 350, 0, 0},
      {"x^447+x^400+1", 447, 400, 0, 0},
      {"x^511+x^470+1", 511, 470, 0, 0},
      {"x^575+x^530+x^20+x^7+1", 575, 530, 20, 7},
  };
  for (const Poly &poly : polys) {
    Field field;
    mulref::PolynomialField(poly.name, poly.m, poly.k3, poly.k2, poly.k1, mulref::kBinaryMont, &field);
    RunField(h, field, mulref::kBinaryMont, random, 16, true);
    mulref::FreeField(&field);
  }
  PrintMeasures();
}

}  // namespace

void GroupControl(Harness &h, mulref::Random &random);
void GroupThroughput(Harness &h, mulref::Random &random);
void GroupLatency(Harness &h, mulref::Random &random);

// Data registers read through the model's internal names (Verilator 5)
template <std::size_t N>
bool IsZero(const VlWide<N> &value) {
  for (std::size_t i = 0; i < N; i++) {
    if (value[i]) return false;
  }
  return true;
}
bool IsZero(uint64_t value) { return value == 0; }
template <typename T, std::size_t N>
bool IsZero(const VlUnpacked<T, N> &value) {
  for (std::size_t i = 0; i < N; i++) {
    if (!IsZero(value[i])) return false;
  }
  return true;
}

#define MUL_REG(path) root->ipk_mul__DOT__##path
#define MUL_ZERO(path)                                  \
  do {                                                  \
    bool zero = IsZero(MUL_REG(path));                  \
    if (!zero) std::printf("  not cleared: %s\n", #path); \
    all &= zero;                                        \
  } while (0)

bool ZeroizeCleared(Harness &h) {
  Vipk_mul___024root *root = h.top()->rootp;
  bool all = true;
  MUL_ZERO(u_acc__DOT__sum);
  MUL_ZERO(u_acc__DOT__carry);
  MUL_ZERO(u_acc__DOT__carry_in);
  MUL_ZERO(u_acc__DOT__digit_vector);
  MUL_ZERO(u_acc__DOT__high);
  MUL_ZERO(g_context__BRA__0__KET____DOT__u_ctx__DOT__operand_a);
  MUL_ZERO(g_context__BRA__0__KET____DOT__u_ctx__DOT__operand_b);
  MUL_ZERO(g_context__BRA__0__KET____DOT__u_ctx__DOT__held_digit);
  MUL_ZERO(g_context__BRA__1__KET____DOT__u_ctx__DOT__operand_a);
  MUL_ZERO(g_context__BRA__1__KET____DOT__u_ctx__DOT__operand_b);
  MUL_ZERO(g_context__BRA__1__KET____DOT__u_ctx__DOT__held_digit);
  MUL_ZERO(u_row__DOT__stage1_digit);
  MUL_ZERO(u_row__DOT__stage1_chunk);
  MUL_ZERO(u_row__DOT__stage2_vector);
  MUL_ZERO(u_row__DOT__stage3_pair);
  MUL_ZERO(u_row__DOT__stage1_lookahead_a);
  MUL_ZERO(u_row__DOT__stage2_lookahead);
  MUL_ZERO(u_row__DOT__stage3_lookahead);
  MUL_ZERO(u_lfsr__DOT__state);
  MUL_ZERO(u_lfsr__DOT__history);
  MUL_ZERO(first_word_tree);
  MUL_ZERO(first_word);
  MUL_ZERO(first_quotient_tree);
  MUL_ZERO(g_context__BRA__0__KET____DOT__u_ctx__DOT__first_quotient);
  MUL_ZERO(g_context__BRA__1__KET____DOT__u_ctx__DOT__first_quotient);
  MUL_ZERO(u_out__DOT__slot_data);
  MUL_ZERO(u_out__DOT__slot_carry);
  return all;
}

int main(int argc, char **argv) {
  std::string group = "prime";
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], "--group=", 8) == 0) group = argv[i] + 8;
  }
  Harness h;
  h.Init(argc, argv);
  mulref::Random random(0x1f2ac0b1e + group.size());
  if (group == "prime") {
    GroupPrime(h, random);
  } else if (group == "binary") {
    GroupBinary(h, random);
  } else if (group == "binary-mont") {
    GroupBinaryMont(h, random);
  } else if (group == "throughput") {
    GroupThroughput(h, random);
  } else if (group == "latency") {
    GroupLatency(h, random);
  } else if (group == "control") {
    GroupControl(h, random);
  } else {
    std::printf("FAIL unknown group %s\n", group.c_str());
    checks_failed++;
  }
  h.Finish();
}

// Plain mode, interleaving, secret mode, zeroize, reset and timing
// independence of data
void GroupControl(Harness &h, mulref::Random &random) {
  Field p256 = Curve("prime256v1");
  Field b233 = Curve("sect233r1");
  Field p521 = Curve("secp521r1");
  if (!p256.p || !b233.p || !p521.p) return;

  auto random_products = [&](const Field &field, FieldMode mode, int count, bool plain_mix, int max_gap,
                             std::vector<std::unique_ptr<Product>> *out) {
    for (int i = 0; i < count; i++) {
      int sel = random.Range(0, 1);
      bool plain = plain_mix && random.Range(0, 3) == 0;
      BIGNUM *bound = Bound(field, mode, sel);
      BIGNUM *a = plain ? random.Bits(64 * (sel ? field.words_n : field.words_p)) : random.Below(bound);
      BIGNUM *b = random.Below(bound);
      auto p = MakeProduct(field, mode, sel, plain, a, b,
                           std::string(plain ? "plain" : "product") + (sel ? " mod-n " : " field ") +
                               std::to_string(i));
      p->gap = max_gap ? (random.Range(0, 2) == 0 ? random.Range(0, max_gap) : 0) : 0;
      p->lead = random.Range(0, 3) == 0;
      out->push_back(std::move(p));
      BN_free(a);
      BN_free(b);
      BN_free(bound);
    }
  };

  // Plain products, alone and mixed with reduced ones
  struct Case {
    Field *field;
    FieldMode mode;
  };
  Case cases[] = {{&p256, mulref::kPrime}, {&b233, mulref::kBinaryFast}, {&p521, mulref::kPrime}};
  for (auto &c : cases) {
    h.Configure(*c.field, c.mode, random.Next());
    std::vector<std::unique_ptr<Product>> products;
    for (int sel = 0; sel < 2; sel++) {
      BIGNUM *bound = Bound(*c.field, c.mode, sel);
      BIGNUM *top = BN_new();
      BN_copy(top, bound);
      BN_sub_word(top, 1);
      BIGNUM *ones = BN_new();
      BN_set_bit(ones, 64);
      BN_sub_word(ones, 1);
      products.push_back(MakeProduct(*c.field, c.mode, sel, true, ones, top, "plain ones*max"));
      BN_free(top);
      BN_free(ones);
      BN_free(bound);
    }
    random_products(*c.field, c.mode, 40, true, 6, &products);
    // Back to back, then with gaps
    for (auto &p : products) h.Send(p.get());
    h.Drain(100000);
  }

  // Zeroize in the middle of products, then products again
  for (auto &c : cases) {
    for (int when = 1; when < 30; when += 4) {
      h.Configure(*c.field, c.mode, random.Next());
      std::vector<std::unique_ptr<Product>> lost;
      random_products(*c.field, c.mode, 4, true, 0, &lost);
      for (auto &p : lost) h.Send(p.get());
      for (int i = 0; i < when; i++) h.Cycle();
      h.Zeroize();
      h.Withdraw();
      uint64_t beats_before = h.result_beats;
      for (int i = 0; i < 60; i++) h.Cycle();
      Expect(h.result_beats == beats_before,
             c.field->name + ": no result after zeroize at cycle " + std::to_string(when));
      std::vector<std::unique_ptr<Product>> after;
      random_products(*c.field, c.mode, 6, true, 3, &after);
      for (auto &p : after) h.Send(p.get());
      h.Drain(20000);
    }
  }

  // Zeroize clears the data registers
  {
    h.Configure(p521, mulref::kPrime, random.Next());
    std::vector<std::unique_ptr<Product>> lost;
    random_products(p521, mulref::kPrime, 2, false, 0, &lost);
    for (auto &p : lost) h.Send(p.get());
    for (int i = 0; i < 25; i++) h.Cycle();
    h.Zeroize();
    h.Withdraw();
    Expect(ZeroizeCleared(h), "accumulators, operand latches, pipeline and generator are zero after zeroize");
  }

  // Reset in the middle of products, then set-up and products again. Every
  // other run writes the set-up in the first cycle after reset and keeps
  // secret mode on across the reset.
  for (auto &c : cases) {
    for (int when = 2, run = 0; when < 40; when += 6, run++) {
      bool at_once = run % 2;
      h.Configure(*c.field, c.mode, random.Next());
      std::vector<std::unique_ptr<Product>> lost;
      random_products(*c.field, c.mode, 4, true, 0, &lost);
      h.secret_ = at_once;
      uint64_t idle_before = h.idle_secret_cycles;
      for (auto &p : lost) h.Send(p.get());
      for (int i = 0; i < when; i++) h.Cycle();
      h.ResetMidway();
      h.Withdraw();
      uint64_t beats_before = h.result_beats;
      if (!at_once) {
        for (int i = 0; i < 40; i++) h.Cycle();
        Expect(h.top()->req_ready_o, c.field->name + ": ready for products after reset");
      }
      h.Configure(*c.field, c.mode, random.Next());
      Expect(h.result_beats == beats_before,
             c.field->name + ": no result after reset at cycle " + std::to_string(when));
      std::vector<std::unique_ptr<Product>> after;
      random_products(*c.field, c.mode, 6, true, 3, &after);
      for (auto &p : after) h.Send(p.get());
      h.Drain(20000);
      h.secret_ = false;
      Expect(h.idle_secret_cycles == idle_before, c.field->name + ": rows issue in every secret cycle around reset");
    }
  }

  // The same schedule with other operand values and seeds gives the same
  // cycle trace, in and out of secret mode
  for (auto &c : cases) {
    for (int secret = 0; secret < 2; secret++) {
      uint64_t hashes[2];
      for (int run = 0; run < 2; run++) {
        h.Configure(*c.field, c.mode, run ? 0x1234 : 0x9876);
        mulref::Random schedule(0xc0ffee);
        mulref::Random values(run ? 0xabcdef : 0x13579);
        std::vector<std::unique_ptr<Product>> products;
        for (int i = 0; i < 30; i++) {
          int sel = schedule.Range(0, 1);
          bool plain = schedule.Range(0, 4) == 0;
          int gap = schedule.Range(0, 2) == 0 ? schedule.Range(0, 12) : 0;
          BIGNUM *bound = Bound(*c.field, c.mode, sel);
          BIGNUM *a = values.Below(bound);
          BIGNUM *b = values.Below(bound);
          auto p = MakeProduct(*c.field, c.mode, sel, plain, a, b, "trace " + std::to_string(i));
          p->gap = gap;
          products.push_back(std::move(p));
          BN_free(a);
          BN_free(b);
          BN_free(bound);
        }
        h.secret_ = secret;
        h.trace_hash = 1469598103934665603ull;
        for (auto &p : products) h.Send(p.get());
        h.Drain(20000);
        for (int i = 0; i < 10; i++) h.Cycle();
        h.secret_ = false;
        hashes[run] = h.trace_hash;
      }
      Expect(hashes[0] == hashes[1], c.field->name + (secret ? " secret" : "") +
                                         ": cycle trace independent of operand values");
    }
  }

  // Random soak: mixed product kinds and gaps, secret mode toggling and
  // occasional zeroize pulses
  {
    Field b571 = Curve("sect571r1");
    Field mont;
    mulref::PolynomialField("x^233+x^159+1", 233, 159, 0, 0, mulref::kBinaryMont, &mont);
    Case soak[] = {{&p256, mulref::kPrime}, {&b233, mulref::kBinaryFast}, {&p521, mulref::kPrime},
                   {&b571, mulref::kBinaryFast}, {&mont, mulref::kBinaryMont}};
    for (auto &c : soak) {
      if (!c.field->p) continue;
      h.Configure(*c.field, c.mode, random.Next());
      std::vector<std::unique_ptr<Product>> products;
      random_products(*c.field, c.mode, 150, true, 8, &products);
      for (auto &p : products) h.Send(p.get());
      int zeroizes = 0;
      for (int i = 0; i < 40000 && h.Busy(); i++) {
        if (random.Range(0, 49) == 0) h.secret_ = !h.secret_;
        if (random.Range(0, 399) == 0) {
          h.Zeroize();
          zeroizes++;
        } else {
          h.Cycle();
        }
      }
      h.secret_ = false;
      Expect(!h.Busy(), c.field->name + ": soak finished");
      int done = 0;
      int dropped = 0;
      for (auto &p : products) {
        done += p->done;
        dropped += p->dropped;
      }
      std::printf("soak on %s: %d products checked, %d dropped by %d zeroize pulses\n", c.field->name.c_str(),
                  done, dropped, zeroizes);
      Expect(done + dropped == static_cast<int>(products.size()), c.field->name + ": every soak product accounted for");
      Expect(done > 100, c.field->name + ": most soak products complete");
    }
    mulref::FreeField(&b571);
    mulref::FreeField(&mont);
  }

  // Interleaving: every pair of product kinds back to back on P-256
  {
    h.Configure(p256, mulref::kPrime, random.Next());
    std::vector<std::unique_ptr<Product>> products;
    random_products(p256, mulref::kPrime, 120, true, 0, &products);
    for (auto &p : products) h.Send(p.get());
    h.Drain(20000);
  }

  mulref::FreeField(&p256);
  mulref::FreeField(&b233);
  mulref::FreeField(&p521);
}

// Lone latency and stream interval on P-256 and B-233, secret mode off and
// on, checked against the stated latency or interval targets
void RunTargets(Harness &h, mulref::Random &random, Field &p256, Field &b233, bool latency) {
  struct Target {
    Field *field;
    FieldMode mode;
    double interval;
    uint64_t latency;
  };
  Target targets[] = {{&p256, mulref::kPrime, 8.0, 22}, {&b233, mulref::kBinaryFast, 0.0, 14}};
  for (auto &t : targets) {
    for (int secret = 0; secret < 2; secret++) {
      h.secret_ = secret;
      size_t before = measures.size();
      RunField(h, *t.field, t.mode, random, 8, true);
      h.secret_ = false;
      const Measure &m = measures[before];
      measures.back().field += secret ? " secret" : "";
      std::printf("%s%s: lone latency %llu (target %llu), stream interval %.2f", t.field->name.c_str(),
                  secret ? " secret" : "", static_cast<unsigned long long>(m.latency),
                  static_cast<unsigned long long>(t.latency), m.interval);
      if (t.interval > 0) std::printf(" (target %.2f)", t.interval);
      std::printf("\n");
      if (latency) {
        Expect(m.latency <= t.latency, t.field->name + ": lone latency within the target");
      } else if (t.interval > 0) {
        Expect(m.interval <= t.interval, t.field->name + ": stream interval within the target");
      }
    }
  }
}

// A lead product that arrives while another product holds the other context
// takes the row first, so it finishes in its lone latency
void LeadLatency(Harness &h, mulref::Random &random, Field &field, FieldMode mode) {
  h.secret_ = true;
  h.Configure(field, mode, random.Next());
  BIGNUM *bound = Bound(field, mode, 0);
  std::vector<std::unique_ptr<Product>> products;
  for (int i = 0; i < 3; i++) {
    BIGNUM *a = random.Below(bound);
    BIGNUM *b = random.Below(bound);
    products.push_back(MakeProduct(field, mode, 0, false, a, b, "lead case " + std::to_string(i)));
    BN_free(a);
    BN_free(b);
  }
  Product *lone = products[0].get();
  Product *other = products[1].get();
  Product *lead = products[2].get();
  lone->lead = true;
  lead->lead = true;
  for (int i = 0; i < 40; i++) h.Cycle();
  h.Send(lone);
  h.Drain();
  for (int i = 0; i < 40; i++) h.Cycle();
  h.Send(other);
  h.Send(lead);
  h.Drain();
  h.secret_ = false;
  uint64_t lone_latency = lone->end_cycle - lone->start_cycle;
  uint64_t lead_latency = lead->end_cycle - lead->start_cycle;
  uint64_t other_latency = other->end_cycle - other->start_cycle;
  std::printf("%s: lead product alone %llu cycles, behind another %llu cycles, the other %llu cycles\n",
              field.name.c_str(), static_cast<unsigned long long>(lone_latency),
              static_cast<unsigned long long>(lead_latency), static_cast<unsigned long long>(other_latency));
  Expect(lead->start_cycle > other->start_cycle && lead->start_cycle < other->end_cycle,
         field.name + ": lead product starts while the other is in flight");
  Expect(lead_latency == lone_latency, field.name + ": lead product keeps its lone latency");
  BN_free(bound);
}

void GroupLatency(Harness &h, mulref::Random &random) {
  Field p256 = Curve("prime256v1");
  Field b233 = Curve("sect233r1");
  if (!p256.p || !b233.p) return;
  RunTargets(h, random, p256, b233, true);
  PrintMeasures();
  LeadLatency(h, random, b233, mulref::kBinaryFast);
  LeadLatency(h, random, p256, mulref::kPrime);
  mulref::FreeField(&p256);
  mulref::FreeField(&b233);
}

// Interleaved streams in and out of secret mode, with the stated issue
// interval target
void GroupThroughput(Harness &h, mulref::Random &random) {
  Field p256 = Curve("prime256v1");
  Field b233 = Curve("sect233r1");
  if (!p256.p || !b233.p) return;

  RunTargets(h, random, p256, b233, false);

  // Field and order products interleaved back to back, binary with integer
  for (auto *field : {&p256, &b233}) {
    FieldMode mode = field == &p256 ? mulref::kPrime : mulref::kBinaryFast;
    h.Configure(*field, mode, random.Next());
    std::vector<std::unique_ptr<Product>> products;
    for (int i = 0; i < 80; i++) {
      int sel = i % 2;
      BIGNUM *bound = Bound(*field, mode, sel);
      BIGNUM *a = random.Below(bound);
      BIGNUM *b = random.Below(bound);
      products.push_back(MakeProduct(*field, mode, sel, false, a, b, "interleave " + std::to_string(i)));
      BN_free(a);
      BN_free(b);
      BN_free(bound);
    }
    for (auto &p : products) h.Send(p.get());
    h.Drain(20000);
  }

  auto random_products = [&](const Field &field, FieldMode mode, int count, bool plain_mix, int max_gap,
                             std::vector<std::unique_ptr<Product>> *out) {
    for (int i = 0; i < count; i++) {
      int sel = random.Range(0, 1);
      bool plain = plain_mix && random.Range(0, 3) == 0;
      BIGNUM *bound = Bound(field, mode, sel);
      BIGNUM *a = plain ? random.Bits(64) : random.Below(bound);
      BIGNUM *b = random.Below(bound);
      auto p = MakeProduct(field, mode, sel, plain, a, b,
                           std::string(plain ? "plain" : "product") + (sel ? " mod-n " : " field ") +
                               std::to_string(i));
      p->gap = max_gap ? (random.Range(0, 2) == 0 ? random.Range(0, max_gap) : 0) : 0;
      p->lead = random.Range(0, 3) == 0;
      out->push_back(std::move(p));
      BN_free(a);
      BN_free(b);
      BN_free(bound);
    }
  };
  struct Case {
    Field *field;
    FieldMode mode;
  };
  Case cases[] = {{&p256, mulref::kPrime}, {&b233, mulref::kBinaryFast}};

  // Secret mode over a long stretch with interleaved traffic
  for (auto &c : cases) {
    h.Configure(*c.field, c.mode, random.Next());
    std::vector<std::unique_ptr<Product>> products;
    random_products(*c.field, c.mode, 150, true, 20, &products);
    h.secret_ = true;
    uint64_t idle_before = h.idle_secret_cycles;
    uint64_t secret_before = h.secret_cycles;
    uint64_t dummy_before = h.dummy_rows;
    for (auto &p : products) h.Send(p.get());
    h.Drain(100000);
    while (h.secret_cycles - secret_before < 3000) h.Cycle();
    h.secret_ = false;
    uint64_t stretch = h.secret_cycles - secret_before;
    uint64_t idle = h.idle_secret_cycles - idle_before;
    uint64_t dummies = h.dummy_rows - dummy_before;
    std::printf("secret stretch on %s: %llu cycles, %llu dummy rows, %llu idle row cycles\n",
                c.field->name.c_str(), static_cast<unsigned long long>(stretch),
                static_cast<unsigned long long>(dummies), static_cast<unsigned long long>(idle));
    Expect(idle == 0, c.field->name + ": a row issues in every secret-mode cycle");
    Expect(dummies > 0, c.field->name + ": dummy rows issue between real rows");
  }
  {
    // No dummy rows outside secret mode
    uint64_t dummy_before = h.dummy_rows;
    for (int i = 0; i < 100; i++) h.Cycle();
    Expect(h.dummy_rows == dummy_before, "no dummy rows outside secret mode");
  }

  PrintMeasures();
  mulref::FreeField(&p256);
  mulref::FreeField(&b233);
}
