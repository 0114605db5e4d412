// ALU testbench: OpenSSL curves and BIGNUM results against the RTL, cycle exact
#include <openssl/bn.h>
#include <openssl/ec.h>
#include <openssl/obj_mac.h>

#include <cstdint>
#include <cstdio>
#include <cstring>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "Vtb_alu.h"
#include "verilated.h"

namespace {

constexpr int kChunkWords = 4;
constexpr int kMaxChunks = 3;
constexpr int kMaxWords = 9;
constexpr int kPadWords = kChunkWords * kMaxChunks;
constexpr unsigned kEdges = 7;

enum Op { kAdd = 0, kSub, kDouble, kXor, kSquare, kMove, kSelect, kSwap, kCmp };
const char* const kOpNames[] = {"add", "sub", "double", "xor", "square", "move", "select", "swap", "cmp"};
enum ModSel { kField = 0, kOrder = 1 };
enum CfgSel { kCfgMode = 0, kCfgModP = 1, kCfgModN = 2, kCfgSeed = 3, kCfgStart = 4 };

using Words = std::vector<uint64_t>;

struct BnFree {
  void operator()(BIGNUM* b) const { BN_free(b); }
};
using Bn = std::unique_ptr<BIGNUM, BnFree>;

Bn bn_new() { return Bn(BN_new()); }

Bn bn_from(const Words& w) {
  unsigned char buf[kPadWords * 8];
  for (int i = 0; i < kPadWords; i++) {
    for (int j = 0; j < 8; j++) buf[i * 8 + j] = static_cast<unsigned char>(w[i] >> (8 * j));
  }
  return Bn(BN_lebin2bn(buf, sizeof(buf), nullptr));
}

Words words_of(const BIGNUM* b) {
  unsigned char buf[kPadWords * 8];
  Words w(kPadWords, 0);
  if (BN_bn2lebinpad(b, buf, sizeof(buf)) < 0) {
    fprintf(stderr, "value wider than %d words\n", kPadWords);
    exit(2);
  }
  for (int i = 0; i < kPadWords; i++) {
    for (int j = 0; j < 8; j++) w[i] |= static_cast<uint64_t>(buf[i * 8 + j]) << (8 * j);
  }
  return w;
}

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

// Curve or modulus set under test
struct Curve {
  std::string name;
  bool binary = false;
  unsigned words_p = 0;
  unsigned words_n = 0;
  unsigned m = 0;
  unsigned k1 = 0;
  unsigned k2 = 0;
  unsigned k3 = 0;
  bool pentanomial = false;
  Bn p;
  Bn n;
  int poly[6] = {0, 0, 0, 0, 0, -1};

  unsigned words(int mod_sel) const { return mod_sel == kOrder ? words_n : words_p; }
  unsigned chunks(int mod_sel) const { return (words(mod_sel) + kChunkWords - 1) / kChunkWords; }
  unsigned chunks_min() const { return chunks(kField) < chunks(kOrder) ? chunks(kField) : chunks(kOrder); }
  const BIGNUM* modulus(int mod_sel) const { return mod_sel == kOrder ? n.get() : p.get(); }
  bool xor_field(int mod_sel) const { return binary && mod_sel == kField; }
};

unsigned words_for_bits(int bits) { return static_cast<unsigned>((bits + 63) / 64); }

void set_polynomial(Curve& c) {
  c.poly[0] = static_cast<int>(c.m);
  int i = 1;
  c.poly[i++] = static_cast<int>(c.k3);
  if (c.pentanomial) {
    c.poly[i++] = static_cast<int>(c.k2);
    c.poly[i++] = static_cast<int>(c.k1);
  }
  c.poly[i++] = 0;
  c.poly[i] = -1;
  c.p = bn_new();
  BN_GF2m_arr2poly(c.poly, c.p.get());
}

Curve openssl_curve(int nid, const char* name) {
  Curve c;
  c.name = name;
  EC_GROUP* group = EC_GROUP_new_by_curve_name(nid);
  if (group == nullptr) {
    fprintf(stderr, "OpenSSL has no curve %s\n", name);
    exit(2);
  }
  BN_CTX* ctx = BN_CTX_new();
  Bn field = bn_new();
  Bn a = bn_new();
  Bn b = bn_new();
  c.n = bn_new();
  if (!EC_GROUP_get_curve(group, field.get(), a.get(), b.get(), ctx) ||
      !EC_GROUP_get_order(group, c.n.get(), ctx)) {
    fprintf(stderr, "cannot read curve %s\n", name);
    exit(2);
  }
  c.binary = EC_GROUP_get_field_type(group) == NID_X9_62_characteristic_two_field;
  if (c.binary) {
    c.m = static_cast<unsigned>(EC_GROUP_get_degree(group));
    if (EC_GROUP_get_basis_type(group) == NID_X9_62_tpBasis) {
      EC_GROUP_get_trinomial_basis(group, &c.k3);
    } else {
      c.pentanomial = true;
      EC_GROUP_get_pentanomial_basis(group, &c.k1, &c.k2, &c.k3);
    }
    set_polynomial(c);
    if (BN_cmp(c.p.get(), field.get()) != 0) {
      fprintf(stderr, "basis of %s does not match its polynomial\n", name);
      exit(2);
    }
    c.words_p = words_for_bits(static_cast<int>(c.m));
  } else {
    c.p = std::move(field);
    c.words_p = words_for_bits(BN_num_bits(c.p.get()));
  }
  c.words_n = words_for_bits(BN_num_bits(c.n.get()));
  BN_CTX_free(ctx);
  EC_GROUP_free(group);
  return c;
}

// Odd moduli of a given word count, for sizes no built-in curve has
Bn odd_modulus(Random& rng, unsigned words, bool top_bit) {
  Words w(kPadWords, 0);
  for (unsigned i = 0; i < words; i++) w[i] = rng.next();
  w[0] |= 1;
  if (top_bit) {
    w[words - 1] |= 1ull << 63;
  } else {
    w[words - 1] = (w[words - 1] >> 1) | (1ull << 62);
  }
  return bn_from(w);
}

Curve synthetic_prime(Random& rng, unsigned words) {
  Curve c;
  c.name = "odd modulus of " + std::to_string(words) + " words";
  c.p = odd_modulus(rng, words, true);
  c.n = odd_modulus(rng, words, false);
  c.words_p = words;
  c.words_n = words;
  return c;
}

Curve synthetic_mixed(Random& rng, unsigned words_p, unsigned words_n) {
  Curve c = synthetic_prime(rng, words_p);
  c.name = "odd moduli of " + std::to_string(words_p) + " and " + std::to_string(words_n) + " words";
  c.n = odd_modulus(rng, words_n, true);
  c.words_n = words_n;
  return c;
}

Curve synthetic_binary(Random& rng, unsigned m, unsigned k3, unsigned k2, unsigned k1) {
  Curve c;
  c.binary = true;
  c.m = m;
  c.k3 = k3;
  c.k2 = k2;
  c.k1 = k1;
  c.pentanomial = k2 != 0;
  c.name = "x^" + std::to_string(m) + " + x^" + std::to_string(k3) +
           (c.pentanomial ? " + x^" + std::to_string(k2) + " + x^" + std::to_string(k1) : "") + " + 1";
  set_polynomial(c);
  c.words_p = words_for_bits(static_cast<int>(m));
  c.n = odd_modulus(rng, words_for_bits(static_cast<int>(m) - 1), false);
  c.words_n = words_for_bits(BN_num_bits(c.n.get()));
  return c;
}

struct Request {
  int op = kAdd;
  int mod_sel = kField;
  unsigned dst = 0;
  unsigned dst2 = 0;
  bool share0 = false;
  bool share1 = false;
  Words a = Words(kPadWords, 0);
  Words b = Words(kPadWords, 0);
  unsigned gap = 0;
  unsigned inner_gap_beat = 0;
};

struct Beat {
  uint64_t cycle;
  unsigned dst;
  unsigned chunk;
  bool last;
  uint64_t data[kChunkWords];
  int op;
};

struct Flags {
  uint64_t cycle;
  bool equal;
  bool less;
  bool a_zero;
};

struct Expected {
  Words result = Words(kPadWords, 0);
  Words result2 = Words(kPadWords, 0);
  Flags flags{};
};

// Expected values from OpenSSL BIGNUM and plain bit operations
class Model {
 public:
  Model() : ctx_(BN_CTX_new()) {}
  ~Model() { BN_CTX_free(ctx_); }

  Expected compute(const Curve& c, const Request& r) {
    Expected e;
    Bn a = bn_from(r.a);
    Bn b = bn_from(r.b);
    Bn out = bn_new();
    const BIGNUM* m = c.modulus(r.mod_sel);
    bool select = r.share0 != r.share1;
    switch (r.op) {
      case kAdd:
        if (c.xor_field(r.mod_sel)) {
          BN_GF2m_add(out.get(), a.get(), b.get());
        } else {
          BN_mod_add(out.get(), a.get(), b.get(), m, ctx_);
        }
        break;
      case kSub:
        if (c.xor_field(r.mod_sel)) {
          BN_GF2m_add(out.get(), a.get(), b.get());
        } else {
          BN_mod_sub(out.get(), a.get(), b.get(), m, ctx_);
        }
        break;
      case kDouble:
        if (c.xor_field(r.mod_sel)) {
          BN_zero(out.get());
        } else {
          BN_mod_lshift1(out.get(), a.get(), m, ctx_);
        }
        break;
      case kXor:
        BN_GF2m_add(out.get(), a.get(), b.get());
        break;
      case kSquare:
        BN_GF2m_mod_sqr_arr(out.get(), a.get(), c.poly, ctx_);
        break;
      case kMove:
        BN_copy(out.get(), a.get());
        break;
      case kSelect:
        BN_copy(out.get(), select ? b.get() : a.get());
        break;
      case kSwap:
        BN_copy(out.get(), select ? b.get() : a.get());
        e.result2 = words_of(select ? a.get() : b.get());
        break;
      case kCmp:
        e.flags.equal = BN_cmp(a.get(), b.get()) == 0;
        e.flags.less = BN_cmp(a.get(), b.get()) < 0;
        e.flags.a_zero = BN_is_zero(a.get());
        break;
      default:
        break;
    }
    e.result = words_of(out.get());
    return e;
  }

 private:
  BN_CTX* ctx_;
};

// Operand generation: canonical values, edge values one time in three
class Operands {
 public:
  Operands(Random& rng) : rng_(rng), ctx_(BN_CTX_new()) {}
  ~Operands() { BN_CTX_free(ctx_); }

  Words random(const Curve& c, int mod_sel) {
    Words w(kPadWords, 0);
    unsigned words = c.words(mod_sel);
    for (unsigned i = 0; i < words; i++) w[i] = rng_.next();
    if (c.xor_field(mod_sel)) {
      clear_above(w, c.m);
      return w;
    }
    Bn v = bn_from(w);
    Bn r = bn_new();
    BN_nnmod(r.get(), v.get(), c.modulus(mod_sel), ctx_);
    return words_of(r.get());
  }

  Words edge(const Curve& c, int mod_sel, unsigned which) {
    Words w(kPadWords, 0);
    if (c.xor_field(mod_sel)) {
      switch (which % kEdges) {
        case 0:
          break;
        case 1:
          w[0] = 1;
          break;
        case 2:
          for (unsigned i = 0; i < c.words_p; i++) w[i] = ~0ull;
          clear_above(w, c.m);
          break;
        case 3:
          w[(c.m - 1) / 64] = 1ull << ((c.m - 1) % 64);
          break;
        case 4:
          w[(c.m - 1) / 64] = 1ull << ((c.m - 1) % 64);
          w[0] = 1;
          break;
        default:
          w[rng_.below(c.words_p)] = ~0ull;
          clear_above(w, c.m);
          break;
      }
      return w;
    }
    Bn v = bn_new();
    const BIGNUM* m = c.modulus(mod_sel);
    switch (which % kEdges) {
      case 0:
        BN_zero(v.get());
        break;
      case 1:
        BN_one(v.get());
        break;
      case 2:
        BN_sub(v.get(), m, BN_value_one());
        break;
      case 3:
        BN_rshift1(v.get(), m);
        break;
      case 4:
        BN_sub(v.get(), m, BN_value_one());
        BN_sub(v.get(), v.get(), BN_value_one());
        break;
      case 5:
        // All ones below the top word, for carries through every chunk
        BN_set_bit(v.get(), 64 * (c.words(mod_sel) - 1));
        BN_sub(v.get(), v.get(), BN_value_one());
        break;
      default:
        // All ones in chunk 0
        BN_set_bit(v.get(), 256);
        BN_sub(v.get(), v.get(), BN_value_one());
        BN_nnmod(v.get(), v.get(), m, ctx_);
        break;
    }
    return words_of(v.get());
  }

  // b such that a + b is exactly the modulus
  Words complement(const Curve& c, int mod_sel, const Words& a) {
    Bn av = bn_from(a);
    Bn v = bn_new();
    BN_sub(v.get(), c.modulus(mod_sel), av.get());
    if (BN_cmp(v.get(), c.modulus(mod_sel)) == 0) BN_zero(v.get());
    return words_of(v.get());
  }

 private:
  static void clear_above(Words& w, unsigned bit) {
    for (unsigned i = 0; i < kPadWords; i++) {
      if (i * 64 >= bit) {
        w[i] = 0;
      } else if (i * 64 + 64 > bit) {
        w[i] &= (1ull << (bit - i * 64)) - 1;
      }
    }
  }

  Random& rng_;
  BN_CTX* ctx_;
};

struct TraceEntry {
  bool ready;
  bool rsp_valid;
  unsigned dst;
  unsigned chunk;
  bool last;
  bool flags_valid;
  bool operator==(const TraceEntry& o) const {
    return ready == o.ready && rsp_valid == o.rsp_valid && dst == o.dst && chunk == o.chunk &&
           last == o.last && flags_valid == o.flags_valid;
  }
};

class Bench {
 public:
  explicit Bench(VerilatedContext* context) : top_(new Vtb_alu{context}) {
    idle();
    top_->clk_i = 0;
    top_->rst_ni = 1;
    top_->eval();
  }
  ~Bench() { top_->final(); }

  void check(bool ok, const std::string& what) {
    if (ok) {
      passed_++;
      return;
    }
    failed_++;
    if (failed_ <= 30) printf("FAIL %s at cycle %lu (%s)\n", what.c_str(), cycle_, curve_name_.c_str());
  }

  unsigned long passed() const { return passed_; }
  unsigned long failed() const { return failed_; }
  uint64_t cycle() const { return cycle_; }
  std::vector<TraceEntry>& trace() { return trace_; }

  // Asynchronous reset in the middle of whatever is running
  void reset() {
    top_->rst_ni = 0;
    idle();
    top_->eval();
    for (int i = 0; i < 2; i++) {
      top_->clk_i = 1;
      top_->eval();
      top_->clk_i = 0;
      top_->eval();
      cycle_++;
    }
    check(!top_->rsp_valid_o && !top_->flags_valid_o && !top_->req_ready_o, "outputs quiet in reset");
    check(top_->data_clear_o, "reset clears every data register");
    top_->rst_ni = 1;
    top_->eval();
    rsp_expect_.clear();
    flags_expect_.clear();
    configured_ = false;
    busy_ = false;
    mid_op_ = false;
  }

  // Curve set-up, one write a cycle, then the one-cycle decode
  void configure(const Curve& c) {
    curve_ = &c;
    curve_name_ = c.name;
    std::vector<std::pair<int, std::pair<unsigned, uint64_t>>> writes;
    writes.push_back({kCfgMode, {0, 0}});
    Words p = words_of(c.p.get());
    Words n = words_of(c.n.get());
    for (unsigned i = 0; i < kMaxWords; i++) writes.push_back({kCfgModP, {i, p[i]}});
    for (unsigned i = 0; i < kMaxWords; i++) writes.push_back({kCfgModN, {i, n[i]}});
    writes.push_back({kCfgSeed, {0, 0x1234}});
    writes.push_back({kCfgStart, {0, 0}});
    top_->mode_field_i = c.binary ? 1 : 0;
    top_->mode_words_p_i = c.words_p;
    top_->mode_words_n_i = c.words_n;
    top_->mode_m_i = c.m;
    top_->mode_k1_i = c.k1;
    top_->mode_k2_i = c.k2;
    top_->mode_k3_i = c.k3;
    top_->mode_pentanomial_i = c.pentanomial;
    for (auto& w : writes) {
      idle();
      top_->cfg_valid_i = 1;
      top_->cfg_sel_i = w.first;
      top_->cfg_index_i = w.second.first;
      top_->cfg_data_i = w.second.second;
      step_cycle(false);
      if (w.first != kCfgSeed) configured_ = false;
      if (w.first == kCfgStart) busy_ = true;
    }
    idle();
    check(top_->cfg_busy_o, "cfg_busy_o during decode");
    step_cycle(false);
    check(!top_->cfg_busy_o, "cfg_busy_o drops after decode");
  }

  // Drive one operation, beat by beat, honouring ready
  void issue(const Request& r, Model& model, bool check_value = true) {
    const Curve& c = *curve_;
    unsigned chunks = c.chunks(r.mod_sel);
    Expected e = model.compute(c, r);
    for (unsigned g = 0; g < r.gap; g++) {
      idle();
      step_cycle(false);
    }
    uint64_t first_cycle = 0;
    for (unsigned k = 0; k < chunks; k++) {
      if (k != 0 && k == r.inner_gap_beat) {
        idle();
        step_cycle(false);
      }
      for (;;) {
        idle();
        top_->req_valid_i = 1;
        top_->req_op_i = r.op;
        top_->req_mod_sel_i = r.mod_sel;
        top_->req_dst_i = r.dst;
        top_->req_dst2_i = r.dst2;
        top_->req_chunk_i = k;
        top_->req_last_i = k + 1 == chunks;
        top_->req_share0_i = r.share0;
        top_->req_share1_i = r.share1;
        put_chunk(top_->req_a_i, r.a, k);
        put_chunk(top_->req_b_i, r.b, k);
        if (k == 0) first_cycle = cycle_;
        if (step_cycle(true)) break;
        if (stalled_++ > 100) {
          check(false, "request never accepted");
          return;
        }
      }
      stalled_ = 0;
      mid_op_ = k + 1 != chunks;
    }
    uint64_t last_cycle = cycle_ - 1;
    last_first_cycle_ = first_cycle;
    if (r.op == kCmp) {
      e.flags.cycle = last_cycle + 1;
      flags_expect_.push_back(e.flags);
      return;
    }
    for (unsigned j = 0; j < chunks; j++) push_beat(last_cycle + 1 + j, r.dst, j, chunks, e.result, r.op, check_value);
    if (r.op == kSwap) {
      for (unsigned j = 0; j < chunks; j++)
        push_beat(last_cycle + 1 + chunks + j, r.dst2, j, chunks, e.result2, r.op, check_value);
    }
  }

  // Zeroize for one cycle: results already due this cycle still appear
  void zeroize() {
    idle();
    top_->zeroize_i = 1;
    step_cycle(false);
    idle();
    top_->eval();
    check(top_->data_clear_o, "zeroize clears every data register");
    std::deque<Beat> kept;
    for (auto& b : rsp_expect_) {
      if (b.cycle < cycle_) kept.push_back(b);
    }
    rsp_expect_ = kept;
    std::deque<Flags> kept_flags;
    for (auto& f : flags_expect_) {
      if (f.cycle < cycle_) kept_flags.push_back(f);
    }
    flags_expect_ = kept_flags;
    mid_op_ = false;
  }

  // Start a request but stop before its last beat
  void partial(const Request& r, unsigned beats) {
    for (unsigned k = 0; k < beats; k++) {
      for (;;) {
        idle();
        top_->req_valid_i = 1;
        top_->req_op_i = r.op;
        top_->req_mod_sel_i = r.mod_sel;
        top_->req_dst_i = r.dst;
        top_->req_dst2_i = r.dst2;
        top_->req_chunk_i = k;
        top_->req_last_i = 0;
        top_->req_share0_i = r.share0;
        top_->req_share1_i = r.share1;
        put_chunk(top_->req_a_i, r.a, k);
        put_chunk(top_->req_b_i, r.b, k);
        if (step_cycle(true)) break;
      }
      mid_op_ = true;
    }
  }

  void drain() {
    unsigned quiet = 0;
    while (!rsp_expect_.empty() || !flags_expect_.empty() || quiet < 8) {
      idle();
      step_cycle(false);
      if (rsp_expect_.empty() && flags_expect_.empty()) quiet++;
      if (quiet > 1000) break;
    }
    check(rsp_expect_.empty() && flags_expect_.empty(), "every expected result arrived");
  }

  uint64_t last_first_cycle() const { return last_first_cycle_; }
  uint64_t last_rsp_cycle() const { return rsp_expect_.empty() ? 0 : rsp_expect_.back().cycle; }
  uint64_t first_rsp_cycle_after(uint64_t t) const {
    for (auto& b : rsp_expect_)
      if (b.cycle > t) return b.cycle;
    return 0;
  }

 private:
  // Payloads are don't-care while their valid is low, so drive noise there
  void idle() {
    top_->zeroize_i = 0;
    top_->cfg_valid_i = 0;
    top_->cfg_sel_i = noise_.below(5);
    top_->cfg_index_i = noise_.below(16);
    top_->cfg_data_i = noise_.next();
    top_->req_valid_i = 0;
    top_->req_op_i = noise_.below(9);
    top_->req_mod_sel_i = noise_.below(2);
    top_->req_dst_i = noise_.below(32);
    top_->req_dst2_i = noise_.below(32);
    top_->req_chunk_i = noise_.below(3);
    top_->req_last_i = noise_.below(2);
    top_->req_share0_i = noise_.below(2);
    top_->req_share1_i = noise_.below(2);
    for (int i = 0; i < 8; i++) {
      top_->req_a_i[i] = static_cast<uint32_t>(noise_.next());
      top_->req_b_i[i] = static_cast<uint32_t>(noise_.next());
    }
  }

  Random noise_{0x1d1e5eedull};

  static void put_chunk(VlWide<8>& dst, const Words& w, unsigned chunk) {
    for (int i = 0; i < kChunkWords; i++) {
      uint64_t v = w[chunk * kChunkWords + i];
      dst[2 * i] = static_cast<uint32_t>(v);
      dst[2 * i + 1] = static_cast<uint32_t>(v >> 32);
    }
  }

  void push_beat(uint64_t cycle, unsigned dst, unsigned chunk, unsigned chunks, const Words& w, int op,
                 bool check_value) {
    Beat b{cycle, dst, chunk, chunk + 1 == chunks, {0, 0, 0, 0}, check_value ? op : -1};
    for (int i = 0; i < kChunkWords; i++) b.data[i] = w[chunk * kChunkWords + i];
    rsp_expect_.push_back(b);
  }

  unsigned owed_from(uint64_t cycle) const {
    unsigned owed = 0;
    for (auto& b : rsp_expect_)
      if (b.cycle >= cycle) owed++;
    return owed;
  }

  // One clock cycle with the inputs already driven. Returns the handshake.
  bool step_cycle(bool valid) {
    top_->eval();
    bool ready = top_->req_ready_o;
    bool zero = top_->zeroize_i;

    // Ready follows the documented rule
    if (curve_ != nullptr) {
      bool predicted = configured_ && !busy_ && !zero && (mid_op_ || owed_from(cycle_) <= curve_->chunks_min());
      check(ready == predicted, "req_ready_o matches the issue rule");
    }

    // Result beat due this cycle
    bool due = !rsp_expect_.empty() && rsp_expect_.front().cycle == cycle_;
    check(top_->rsp_valid_o == due, due ? "result beat on time" : "no result beat without a request");
    if (due && top_->rsp_valid_o) {
      const Beat& b = rsp_expect_.front();
      bool same = top_->rsp_dst_o == b.dst && top_->rsp_chunk_o == b.chunk && top_->rsp_last_o == b.last;
      check(same, "result beat dst, chunk and last");
      if (b.op >= 0) {
        bool data = true;
        for (int i = 0; i < kChunkWords; i++) {
          uint64_t got = static_cast<uint64_t>(top_->rsp_data_o[2 * i]) |
                         static_cast<uint64_t>(top_->rsp_data_o[2 * i + 1]) << 32;
          data &= got == b.data[i];
        }
        check(data, std::string("result data of ") + kOpNames[b.op]);
      }
    }
    if (due) rsp_expect_.pop_front();

    bool flags_due = !flags_expect_.empty() && flags_expect_.front().cycle == cycle_;
    check(top_->flags_valid_o == flags_due, flags_due ? "flags on time" : "no flags without a compare");
    if (flags_due && top_->flags_valid_o) {
      const Flags& f = flags_expect_.front();
      check(top_->flags_equal_o == f.equal && top_->flags_less_o == f.less && top_->flags_a_zero_o == f.a_zero,
            "compare flags");
    }
    if (flags_due) flags_expect_.pop_front();

    trace_.push_back({ready, static_cast<bool>(top_->rsp_valid_o), top_->rsp_dst_o, top_->rsp_chunk_o,
                      static_cast<bool>(top_->rsp_last_o), static_cast<bool>(top_->flags_valid_o)});

    top_->clk_i = 1;
    top_->eval();
    top_->clk_i = 0;
    top_->eval();
    cycle_++;
    if (busy_ && !top_->cfg_busy_o) {
      busy_ = false;
      configured_ = true;
    }
    return valid && ready;
  }

  std::unique_ptr<Vtb_alu> top_;
  const Curve* curve_ = nullptr;
  std::string curve_name_;
  std::deque<Beat> rsp_expect_;
  std::deque<Flags> flags_expect_;
  std::vector<TraceEntry> trace_;
  bool configured_ = false;
  bool busy_ = false;
  bool mid_op_ = false;
  unsigned stalled_ = 0;
  uint64_t cycle_ = 0;
  uint64_t last_first_cycle_ = 0;
  unsigned long passed_ = 0;
  unsigned long failed_ = 0;
};

// Operations that a curve supports on a modulus
bool legal(const Curve& c, int op, int mod_sel) {
  if (op == kSquare) return c.binary && mod_sel == kField;
  return true;
}

Request random_request(Random& rng, Operands& gen, const Curve& c, bool edges) {
  Request r;
  do {
    r.op = static_cast<int>(rng.below(9));
    r.mod_sel = static_cast<int>(rng.below(2));
  } while (!legal(c, r.op, r.mod_sel));
  r.dst = rng.below(32);
  r.dst2 = rng.below(32);
  r.share0 = rng.below(2);
  r.share1 = rng.below(2);
  bool edge = edges && rng.below(3) == 0;
  r.a = edge ? gen.edge(c, r.mod_sel, rng.below(kEdges)) : gen.random(c, r.mod_sel);
  switch (edges ? rng.below(8) : 7) {
    case 0:
      r.b = r.a;
      break;
    case 1:
      if (!c.xor_field(r.mod_sel)) {
        r.b = gen.complement(c, r.mod_sel, r.a);
        break;
      }
      [[fallthrough]];
    case 2:
      r.b = gen.edge(c, r.mod_sel, rng.below(kEdges));
      break;
    default:
      r.b = gen.random(c, r.mod_sel);
      break;
  }
  unsigned g = rng.below(10);
  r.gap = g < 7 ? 0 : g - 6;
  r.inner_gap_beat = rng.below(40) == 0 ? 1 + rng.below(2) : 0;
  return r;
}

// Directed edge operands for every operation on one modulus
void directed(Bench& bench, Model& model, Operands& gen, const Curve& c, int mod_sel) {
  std::vector<Words> values;
  for (unsigned i = 0; i < kEdges; i++) values.push_back(gen.edge(c, mod_sel, i));
  values.push_back(gen.random(c, mod_sel));
  for (int op = kAdd; op <= kCmp; op++) {
    if (!legal(c, op, mod_sel)) continue;
    for (auto& a : values) {
      for (auto& b : values) {
        Request r;
        r.op = op;
        r.mod_sel = mod_sel;
        r.dst = 3;
        r.dst2 = 4;
        r.a = a;
        r.b = b;
        bench.issue(r, model);
      }
      if (!c.xor_field(mod_sel)) {
        Request r;
        r.op = op;
        r.mod_sel = mod_sel;
        r.a = a;
        r.b = gen.complement(c, mod_sel, a);
        bench.issue(r, model);
      }
    }
  }
}

// Back-to-back operations of one kind: latency and issue interval
void measure(Bench& bench, Model& model, Operands& gen, const Curve& c, int op, int mod_sel) {
  if (!legal(c, op, mod_sel)) return;
  bench.drain();
  unsigned chunks = c.chunks(mod_sel);
  std::vector<uint64_t> starts;
  uint64_t first_result = 0;
  for (int i = 0; i < 4; i++) {
    Request r;
    r.op = op;
    r.mod_sel = mod_sel;
    r.dst = 7;
    r.dst2 = 8;
    r.a = gen.random(c, mod_sel);
    r.b = gen.random(c, mod_sel);
    bench.issue(r, model);
    starts.push_back(bench.last_first_cycle());
    if (i == 0 && op != kCmp) first_result = bench.first_rsp_cycle_after(starts[0]);
  }
  unsigned interval = static_cast<unsigned>(starts[3] - starts[2]);
  unsigned latency = op == kCmp ? chunks : static_cast<unsigned>(first_result - starts[0]);
  unsigned results = op == kSwap ? 2 * chunks : op == kCmp ? 0 : chunks;
  unsigned want_interval = chunks + results > chunks + c.chunks_min() ? results - c.chunks_min() + chunks : chunks;
  printf("  %-6s %s c=%u: latency %u, issue interval %u\n", kOpNames[op], mod_sel == kOrder ? "mod n" : "field", chunks,
         latency, interval);
  bench.check(interval == want_interval, "issue interval");
  bench.check(latency == chunks, "latency to the first result beat");
  bench.drain();
}

void run_curve(Bench& bench, Model& model, Random& rng, const Curve& c, unsigned random_ops) {
  Operands gen(rng);
  printf("%s: words p %u, words n %u%s\n", c.name.c_str(), c.words_p, c.words_n, c.binary ? ", binary" : "");
  bench.configure(c);
  for (int mod_sel = kField; mod_sel <= kOrder; mod_sel++) directed(bench, model, gen, c, mod_sel);
  for (unsigned i = 0; i < random_ops; i++) bench.issue(random_request(rng, gen, c, true), model);
  for (int op = kAdd; op <= kCmp; op++) {
    measure(bench, model, gen, c, op, kField);
  }
  measure(bench, model, gen, c, kAdd, kOrder);
  bench.drain();
}

void test_prime(Bench& bench, Model& model, Random& rng) {
  std::vector<Curve> curves;
  curves.push_back(openssl_curve(NID_secp112r1, "secp112r1"));
  curves.push_back(openssl_curve(NID_secp160r1, "secp160r1"));
  curves.push_back(openssl_curve(NID_secp224r1, "P-224"));
  curves.push_back(openssl_curve(NID_X9_62_prime256v1, "P-256"));
  curves.push_back(openssl_curve(NID_brainpoolP320r1, "brainpoolP320r1"));
  curves.push_back(openssl_curve(NID_secp384r1, "P-384"));
  curves.push_back(synthetic_prime(rng, 7));
  curves.push_back(openssl_curve(NID_brainpoolP512r1, "brainpoolP512r1"));
  curves.push_back(openssl_curve(NID_secp521r1, "P-521"));
  curves.push_back(synthetic_mixed(rng, 5, 4));
  curves.push_back(synthetic_mixed(rng, 4, 9));
  for (auto& c : curves) run_curve(bench, model, rng, c, 400);
}

void test_binary(Bench& bench, Model& model, Random& rng) {
  std::vector<Curve> curves;
  curves.push_back(openssl_curve(NID_sect113r1, "sect113r1"));
  curves.push_back(openssl_curve(NID_sect131r1, "sect131r1"));
  curves.push_back(openssl_curve(NID_sect233r1, "B-233"));
  curves.push_back(openssl_curve(NID_sect239k1, "sect239k1"));
  curves.push_back(openssl_curve(NID_sect283r1, "B-283"));
  curves.push_back(openssl_curve(NID_X9_62_c2tnb359v1, "c2tnb359v1"));
  curves.push_back(openssl_curve(NID_sect409r1, "sect409r1"));
  curves.push_back(openssl_curve(NID_sect571r1, "sect571r1"));

  // Polynomials at the edge of the fast-path rule, 2 to 9 words
  curves.push_back(synthetic_binary(rng, 128, 64, 3, 1));
  curves.push_back(synthetic_binary(rng, 256, 171, 2, 1));
  curves.push_back(synthetic_binary(rng, 448, 299, 0, 0));
  curves.push_back(synthetic_binary(rng, 512, 341, 0, 0));
  curves.push_back(synthetic_binary(rng, 576, 384, 0, 0));
  curves.push_back(synthetic_binary(rng, 576, 384, 383, 1));
  for (auto& c : curves) run_curve(bench, model, rng, c, 400);

  // A trinomial must ignore whatever the k1 and k2 fields hold
  Curve stray = openssl_curve(NID_sect233r1, "B-233 with stray k1 and k2");
  stray.k1 = 5;
  stray.k2 = 7;
  {
    Operands gen(rng);
    printf("%s\n", stray.name.c_str());
    bench.configure(stray);
    for (int i = 0; i < 200; i++) {
      Request r;
      r.op = kSquare;
      r.a = i < static_cast<int>(kEdges) ? gen.edge(stray, kField, i) : gen.random(stray, kField);
      bench.issue(r, model);
    }
    bench.drain();
  }

  // Squares of every single-bit operand on the widest polynomials
  for (size_t i = curves.size() - 2; i < curves.size(); i++) {
    const Curve& c = curves[i];
    bench.configure(c);
    for (unsigned bit = 0; bit < c.m; bit++) {
      Request r;
      r.op = kSquare;
      r.a[bit / 64] = 1ull << (bit % 64);
      bench.issue(r, model);
    }
    bench.drain();
  }
}

// Select and swap with both select values and both share splits: the
// control trace of the second run must equal the first
void test_masked(Bench& bench, Model& model, Random& rng) {
  std::vector<Curve> curves;
  curves.push_back(openssl_curve(NID_X9_62_prime256v1, "P-256"));
  curves.push_back(openssl_curve(NID_sect283r1, "B-283"));
  curves.push_back(openssl_curve(NID_sect571r1, "sect571r1"));
  for (auto& c : curves) {
    Operands gen(rng);
    std::vector<Request> stream;
    for (int i = 0; i < 300; i++) {
      Request r = random_request(rng, gen, c, true);
      if (i % 3 != 2) r.op = rng.below(2) ? kSelect : kSwap;
      if (r.op == kSquare && !c.binary) r.op = kMove;
      stream.push_back(r);
    }
    std::vector<TraceEntry> runs[4];
    for (int run = 0; run < 4; run++) {
      bench.reset();
      bench.configure(c);
      bench.trace().clear();
      for (auto r : stream) {
        // Run 1 flips the select value, run 2 flips it by the other share, run 3 keeps it
        if (run == 2 || run == 3) r.share0 = !r.share0;
        if (run == 1 || run == 3) r.share1 = !r.share1;
        bench.issue(r, model);
      }
      bench.drain();
      runs[run] = bench.trace();
    }
    unsigned selects = 0;
    for (auto& r : stream) selects += r.op == kSelect || r.op == kSwap;
    printf("%s: %u selects and swaps, trace of %zu cycles\n", c.name.c_str(), selects, runs[0].size());
    for (int run = 1; run < 4; run++) {
      bool same = runs[run].size() == runs[0].size();
      for (size_t i = 0; same && i < runs[0].size(); i++) same = runs[run][i] == runs[0][i];
      bench.check(same, "control trace identical for run " + std::to_string(run));
    }
  }
}

// Zeroize and reset in the middle of traffic, then correct results after
void test_zeroize(Bench& bench, Model& model, Random& rng) {
  std::vector<Curve> curves;
  curves.push_back(openssl_curve(NID_secp224r1, "P-224"));
  curves.push_back(openssl_curve(NID_sect233r1, "B-233"));
  curves.push_back(openssl_curve(NID_sect283r1, "B-283"));
  curves.push_back(openssl_curve(NID_sect571r1, "sect571r1"));
  for (auto& c : curves) {
    Operands gen(rng);
    printf("%s: zeroize and reset under traffic\n", c.name.c_str());
    bench.reset();
    bench.configure(c);
    for (int round = 0; round < 60; round++) {
      unsigned burst = 1 + rng.below(6);
      for (unsigned i = 0; i < burst; i++) {
        Request r = random_request(rng, gen, c, true);
        r.gap = 0;
        r.inner_gap_beat = 0;
        bench.issue(r, model);
      }
      Request cut = random_request(rng, gen, c, false);
      unsigned chunks = c.chunks(cut.mod_sel);
      switch (rng.below(4)) {
        case 0:
          if (chunks > 1) bench.partial(cut, 1 + rng.below(chunks - 1));
          bench.zeroize();
          break;
        case 1:
          bench.zeroize();
          break;
        case 2:
          if (chunks > 1) bench.partial(cut, 1 + rng.below(chunks - 1));
          bench.reset();
          bench.configure(c);
          break;
        default:
          bench.reset();
          bench.configure(c);
          break;
      }

      // First request right after the zeroize or the set-up
      Request r = random_request(rng, gen, c, true);
      r.gap = 0;
      bench.issue(r, model);
    }
    bench.drain();
  }
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  const char* mode_arg = context->commandArgsPlusMatch("mode=");
  std::string mode = mode_arg[0] ? std::string(mode_arg).substr(6) : "";

  Bench bench(context.get());
  Model model;
  Random rng{0xa1b2c3d4e5f60718ull};
  bench.reset();

  if (mode == "prime") {
    test_prime(bench, model, rng);
  } else if (mode == "binary") {
    test_binary(bench, model, rng);
  } else if (mode == "masked") {
    test_masked(bench, model, rng);
  } else if (mode == "zeroize") {
    test_zeroize(bench, model, rng);
  } else {
    printf("unknown test mode '%s'\n", mode.c_str());
    bench.check(false, "test mode");
  }

#if VM_COVERAGE
  context->coveragep()->write();
#endif
  printf("%lu passed, %lu failed\n", bench.passed(), bench.failed());
  return bench.failed() == 0 && bench.passed() > 0 ? 0 : 1;
}
