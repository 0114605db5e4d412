// Core testbench: ECDSA verification jobs staged, dispatched and checked against OpenSSL
#include <openssl/bn.h>
#include <openssl/ec.h>
#include <openssl/ecdsa.h>
#include <openssl/err.h>
#include <openssl/evp.h>
#include <openssl/obj_mac.h>

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <unordered_set>
#include <vector>

#include "Vtb_core.h"
#include "Vtb_core___024root.h"
#include "verilated.h"

namespace {

// Codes of ipk_pkg
enum Status {
  kOk = 0x00,
  kSigInvalid = 0x01,
  kBadDescriptor = 0x02,
  kCurveInvalid = 0x03,
  kKeyPolicy = 0x06,
  kPointInvalid = 0x07,
  kScalarInvalid = 0x08,
  kEntropyFail = 0x09,
  kFault = 0x0a,
  kAborted = 0x0b,
};
constexpr int kOpVerify = 0x02;
constexpr int kOpSign = 0x01;
constexpr int kOpEcdh = 0x03;
constexpr int kOpKeyGen = 0x04;
constexpr int kOpKeyLoad = 0x05;
constexpr int kOpPointMul = 0x06;
constexpr int kOpEddsaVerify = 0x07;
constexpr int kStageResult = 105;
constexpr int kKeyRead = 0;
constexpr int kKeyWrite = 1;
constexpr int kKeyCommit = 2;
constexpr int kCurveP256 = 1;
constexpr int kCurveP224 = 2;
constexpr int kCurveB233 = 3;
constexpr int kCurveB283 = 4;
constexpr int kCurveEd25519 = 5;
constexpr int kCurveLoaded = 0;
constexpr int kStageCurve = 4;
constexpr int kStageOperand = 60;
uint64_t g_timeout = 400000;
// A staging access waits for a bank clear (128 words) and for the core's own bursts of at most
// a curve table or an operand block, so no legal wait comes near this
constexpr uint64_t kPortWait = 10000;

using Words = std::vector<uint64_t>;
using BnPtr = std::unique_ptr<BIGNUM, decltype(&BN_free)>;

BnPtr NewBn() { return BnPtr(BN_new(), BN_free); }

Words ToWords(const BIGNUM* value, int count) {
  Words out(count, 0);
  std::vector<unsigned char> bytes(8 * count);
  if (BN_bn2lebinpad(value, bytes.data(), bytes.size()) < 0) {
    fprintf(stderr, "value does not fit in %d words\n", count);
    exit(2);
  }
  for (int i = 0; i < count; i++) {
    for (int b = 0; b < 8; b++) out[i] |= uint64_t(bytes[8 * i + b]) << (8 * b);
  }
  return out;
}

struct Curve {
  int id = 0;
  EC_GROUP* group = nullptr;
  BnPtr p = NewBn(), a = NewBn(), b = NewBn(), n = NewBn(), h = NewBn();
  BnPtr gx = NewBn(), gy = NewBn();
  int wp = 0;
  int wn = 0;
  // Twisted Edwards curves keep d in b
  bool edwards = false;
  // Binary curves: degree and middle exponents of the polynomial p
  bool binary = false;
  int m = 0;
  unsigned k1 = 0, k2 = 0, k3 = 0;
};

std::map<int, Curve*> g_curves;

Curve* LoadCurve(int id, int nid) {
  auto* curve = new Curve;
  curve->id = id;
  curve->group = EC_GROUP_new_by_curve_name(nid);
  BN_CTX* ctx = BN_CTX_new();
  EC_GROUP_get_curve(curve->group, curve->p.get(), curve->a.get(), curve->b.get(), ctx);
  EC_GROUP_get_order(curve->group, curve->n.get(), ctx);
  EC_GROUP_get_cofactor(curve->group, curve->h.get(), ctx);
  EC_POINT_get_affine_coordinates(curve->group, EC_GROUP_get0_generator(curve->group),
                                  curve->gx.get(), curve->gy.get(), ctx);
  curve->wp = (BN_num_bits(curve->p.get()) + 63) / 64;
  curve->wn = (BN_num_bits(curve->n.get()) + 63) / 64;
  if (EC_GROUP_get_field_type(curve->group) == NID_X9_62_characteristic_two_field) {
    curve->binary = true;
    curve->m = EC_GROUP_get_degree(curve->group);
    curve->wp = (curve->m + 63) / 64;
    if (EC_GROUP_get_basis_type(curve->group) == NID_X9_62_tpBasis) {
      EC_GROUP_get_trinomial_basis(curve->group, &curve->k3);
    } else {
      EC_GROUP_get_pentanomial_basis(curve->group, &curve->k1, &curve->k2, &curve->k3);
    }
  }

  BN_CTX_free(ctx);
  g_curves[id] = curve;
  return curve;
}

}  // namespace

namespace {

int g_passed = 0;
int g_failed = 0;

void Check(bool ok, const std::string& what) {
  if (ok) {
    g_passed++;
  } else {
    g_failed++;
    printf("FAIL %s\n", what.c_str());
  }
}

// One verification job as the staging bank holds it
struct Job {
  int op = kOpVerify;
  int curve = kCurveP256;
  int digest_bits = 256;
  Words digest;
  Words r, s, qx, qy;
  int corrupt_table_word = -1;
  // Operand block of the other operations, staged as it stands
  bool raw = false;
  Words operands;
  int flags = 0;
  int slot = 0;
  int context = 0;
  int key_generation = 0;
};

// One key slot as the core's key port sees it
struct KeySlot {
  Words words = Words(9, 0);
  int writes = 0;
  bool committed = false;
  int context = -1;
  int curve = -1;
  int usage = -1;
  int generation = -1;
};

struct Outcome {
  int status = -1;
  int bank = -1;
  int result_words = -1;
  uint64_t cycles = 0;
};

class Harness {
 public:
  Harness() : top_(new Vtb_core) {}
  ~Harness() { top_->final(); }

  void Reset() {
    top_->rst_ni = 0;
    top_->clk_i = 0;
    Idle();
    for (int i = 0; i < 4; i++) Tick();
    top_->rst_ni = 1;
    // Both banks are cleared after reset
    for (int i = 0; i < 400 && top_->bank_free_o != 3; i++) Tick();
  }

  // The random words and the key port are served here in every cycle. Random words are
  // offered back to back, and a key request is taken at once and answered two cycles later.
  void Tick() {
    top_->clk_i = 0;
    top_->rng_valid_i = rng_on_;
    top_->rng_data_i = rng_word_;
    top_->key_req_ready_i = 1;
    top_->eval();
    bool rng_take = top_->rng_valid_i && top_->rng_ready_o;
    bool key_take = top_->key_req_valid_o && top_->key_req_ready_i;
    if (key_take) TakeKeyRequest();
    top_->clk_i = 1;
    top_->eval();
    cycle_++;
    if (watching_) CollectHeld();
    if (rng_take) {
      rng_words_++;
      rng_word_ = rng_gen_();
    }
    key_answer_[0] = key_answer_[1];
    key_answer_[1] = key_take ? key_pending_ : KeyAnswer();
    top_->key_rsp_valid_i = key_answer_[0].valid;
    top_->key_rsp_denied_i = key_answer_[0].denied;
    top_->key_rsp_stale_i = 0;
    top_->key_rsp_data_i = key_answer_[0].data;
  }

  // A read gets the word of a committed slot, or a refusal
  void TakeKeyRequest() {
    int slot = top_->key_req_slot_o;
    KeySlot& k = keys_[slot];
    key_pending_ = KeyAnswer{true, false, 0};
    if (top_->key_req_op_o == kKeyRead) {
      int word = top_->key_req_word_o;
      bool allowed = k.committed && word < 9;
      key_pending_ = KeyAnswer{true, !allowed, allowed ? k.words[word] : 0};
      key_reads_++;
      key_read_usage_ = top_->key_req_usage_o;
      return;
    }
    k.context = top_->key_req_context_o;
    k.curve = top_->key_req_curve_o;
    k.usage = top_->key_req_usage_o;
    k.generation = top_->key_req_generation_o;
    if (top_->key_req_op_o == kKeyWrite) {
      int word = top_->key_req_word_o;
      if (word < 9) k.words[word] = top_->key_req_data_o;
      k.writes++;
    } else if (top_->key_req_op_o == kKeyCommit) {
      k.committed = true;
    } else {
      key_other_++;
    }
  }

  KeySlot& key(int slot) { return keys_[slot]; }
  void ClearKeys() {
    for (auto& k : keys_) k = KeySlot();
    key_other_ = 0;
    key_reads_ = 0;
  }
  int key_reads() const { return key_reads_; }
  int key_read_usage() const { return key_read_usage_; }
  int key_other() const { return key_other_; }
  void SetRng(bool on) { rng_on_ = on; }
  void SeedRng(uint64_t seed) {
    rng_gen_.seed(seed);
    rng_word_ = rng_gen_();
  }
  uint64_t rng_words() const { return rng_words_; }

  void Idle() {
    top_->stage_wr_valid_i = 0;
    top_->stage_rd_valid_i = 0;
    top_->dispatch_valid_i = 0;
    top_->kill_valid_i = 0;
    top_->done_ready_i = 0;
    top_->release_valid_i = 0;
    top_->entropy_fail_i = 0;
    top_->key_rsp_valid_i = 0;
    top_->key_rsp_denied_i = 0;
    top_->key_rsp_stale_i = 0;
    top_->key_rsp_data_i = 0;
  }

  // Holds a request until its ready, for at most bound cycles. A ready that never comes ends
  // the part as failed, because every later job would wait behind it.
  template <typename Ready>
  void WaitReady(const char* what, uint64_t bound, Ready ready) {
    for (uint64_t waited = 0;; waited++) {
      if (waited == bound) {
        Check(false, std::string("watchdog: no ") + what + " ready within " + std::to_string(bound) +
                         " cycles, at cycle " + std::to_string(cycle_));
        printf("%d passed, %d failed\n", g_passed, g_failed);
        exit(1);
      }
      top_->eval();
      bool taken = ready();
      Tick();
      if (taken) return;
    }
  }

  void StageWrite(int bank, int addr, uint64_t data) {
    top_->stage_wr_valid_i = 1;
    top_->stage_wr_bank_i = bank;
    top_->stage_wr_addr_i = addr;
    top_->stage_wr_data_i = data;
    WaitReady("stage write", kPortWait, [this] { return top_->stage_wr_ready_o; });
    top_->stage_wr_valid_i = 0;
  }

  uint64_t StageRead(int bank, int addr) {
    top_->stage_rd_valid_i = 1;
    top_->stage_rd_bank_i = bank;
    top_->stage_rd_addr_i = addr;
    WaitReady("stage read", kPortWait, [this] { return top_->stage_rd_ready_o; });
    top_->stage_rd_valid_i = 0;
    top_->eval();
    if (!top_->stage_rd_data_valid_o) {
      fprintf(stderr, "stage read data not valid\n");
      return ~0ull;
    }
    return top_->stage_rd_data_o;
  }

  void Stage(int bank, const Job& job) {
    const Curve& c = *g_curves.at(job.curve);
    int wd = (job.digest_bits + 63) / 64;
    bool digest = !job.raw || job.op == kOpSign;
    if (!digest) wd = 0;
    uint64_t job_word = uint64_t(job.op) | uint64_t(job.curve) << 8 |
                        uint64_t(job.flags) << 16 | uint64_t(job.slot) << 24 |
                        uint64_t(job.context) << 32 | uint64_t(digest ? job.digest_bits : 0) << 48;
    uint64_t size_word = uint64_t(job.key_generation) | uint64_t(c.wp) << 8 |
                         uint64_t(c.wn) << 12 | uint64_t(wd) << 16;
    StageWrite(bank, 0, job_word);
    StageWrite(bank, 1, size_word);
    Words table;
    if (c.binary) {
      table.push_back(1 | uint64_t(c.k1 != 0) << 4 | uint64_t(c.wp) << 8 | uint64_t(c.wn) << 12 |
                      uint64_t(c.m) << 16 | uint64_t(c.k1) << 28 | uint64_t(c.k2) << 40 |
                      uint64_t(c.k3) << 52);
    } else {
      table.push_back(uint64_t(c.edwards ? 2 : 0) | uint64_t(c.wp) << 8 | uint64_t(c.wn) << 12);
      Words w = ToWords(c.p.get(), c.wp);
      table.insert(table.end(), w.begin(), w.end());
    }
    for (const BIGNUM* x : {c.a.get(), c.b.get(), c.gx.get(), c.gy.get()}) {
      Words w = ToWords(x, c.wp);
      table.insert(table.end(), w.begin(), w.end());
    }
    Words n = ToWords(c.n.get(), c.wn);
    table.insert(table.end(), n.begin(), n.end());
    table.push_back(BN_get_word(c.h.get()));
    if (job.corrupt_table_word >= 0) table[job.corrupt_table_word] ^= 0x20;
    for (size_t i = 0; i < table.size(); i++) StageWrite(bank, kStageCurve + i, table[i]);
    Words operands = job.digest;
    operands.resize(wd, 0);
    for (const Words* w : {&job.r, &job.s, &job.qx, &job.qy}) {
      operands.insert(operands.end(), w->begin(), w->end());
    }
    if (job.raw) operands = job.operands;
    for (size_t i = 0; i < operands.size(); i++) StageWrite(bank, kStageOperand + i, operands[i]);
  }

  void Dispatch(int bank) {
    top_->dispatch_valid_i = 1;
    top_->dispatch_bank_i = bank;
    // A dispatch waits at most for the running job, which WaitDone gives g_timeout cycles
    WaitReady("dispatch", 2 * g_timeout, [this] { return top_->dispatch_ready_o; });
    top_->dispatch_valid_i = 0;
  }

  // Wait for done, optionally calling a hook every cycle before the done
  template <typename Hook>
  Outcome WaitDone(Hook hook) {
    Outcome out;
    uint64_t start = cycle_;
    top_->done_ready_i = 1;
    for (;;) {
      top_->eval();
      if (top_->done_valid_o) {
        out.status = top_->done_status_o;
        out.bank = top_->done_bank_o;
        out.result_words = top_->done_words_o;
        out.cycles = cycle_ - start;
        Tick();
        break;
      }
      if (cycle_ - start > g_timeout) {
        out.cycles = cycle_ - start;
        break;
      }
      hook(cycle_ - start);
      Tick();
    }
    top_->done_ready_i = 0;
    return out;
  }

  void Release(int bank) {
    top_->release_valid_i = 1;
    top_->release_bank_i = bank;
    WaitReady("release", kPortWait, [this] { return top_->release_ready_o; });
    top_->release_valid_i = 0;
  }

  bool WaitBankFree(int bank) {
    for (int i = 0; i < 1000; i++) {
      top_->eval();
      if (top_->bank_free_o & (1 << bank)) return true;
      Tick();
    }
    return false;
  }

  // Every register file word and both scalar shares read zero
  bool CoreZeroized() {
    auto* root = top_->rootp;
    auto& storage = root->tb_core__DOT__u_core__DOT__u_rf__DOT__storage;
    for (int entry = 0; entry < 32; entry++) {
      for (int word = 0; word < 9; word++) {
        if (storage[entry][word] != 0) return false;
      }
    }
    auto& share0 = root->tb_core__DOT__u_core__DOT__u_proto__DOT__u_scalar__DOT__share0_q;
    auto& share1 = root->tb_core__DOT__u_core__DOT__u_proto__DOT__u_scalar__DOT__share1_q;
    for (int i = 0; i < 32; i++) {
      if (share0[i] != 0 || share1[i] != 0) return false;
    }
    return true;
  }

  // Parity bits of the controller, the sequencer's program counter and the check unit
  void FlipParity(int site) {
    auto* root = top_->rootp;
    if (site == 0) {
      root->tb_core__DOT__u_core__DOT__u_proto__DOT__ctrl_parity_q ^= 1;
    } else if (site == 1) {
      root->tb_core__DOT__u_core__DOT__u_seq__DOT__pc_parity_q ^= 1;
    } else if (site == 2) {
      root->tb_core__DOT__u_core__DOT__u_chk__DOT__state_parity_q ^= 1;
    } else if (site == 3) {
      root->tb_core__DOT__u_core__DOT__u_proto__DOT__u_stage__DOT__bank_parity_q ^= 1;
    } else if (site == 4) {
      root->tb_core__DOT__u_core__DOT__u_proto__DOT__u_copy__DOT__control_parity_q ^= 1;
    } else {
      root->tb_core__DOT__u_core__DOT__u_proto__DOT__u_random__DOT__parity_q ^= 1;
    }
  }

  // Share watch: every word that the scalar register (banks and key shares), the mask register
  // of the secret load and the key port's word and mask registers hold while it is on, and, to
  // show that the watch samples live words, every word of the register file
  void Watch(bool on) {
    watching_ = on;
    if (on) {
      held_.clear();
      held_file_.clear();
    }
  }
  bool Held(uint64_t word) const { return held_.count(word) != 0; }
  bool HeldInFile(uint64_t word) const { return held_file_.count(word) != 0; }

  uint64_t cycle() const { return cycle_; }
  Vtb_core* top() { return top_.get(); }

 private:
  std::unique_ptr<Vtb_core> top_;
  uint64_t cycle_ = 0;
  bool rng_on_ = true;
  std::mt19937_64 rng_gen_{0x5eed};
  uint64_t rng_word_ = 0x0123456789abcdefull;
  uint64_t rng_words_ = 0;
  struct KeyAnswer {
    bool valid = false;
    bool denied = false;
    uint64_t data = 0;
  };
  KeyAnswer key_answer_[2];
  KeyAnswer key_pending_;
  int key_reads_ = 0;
  int key_read_usage_ = 0;
  KeySlot keys_[32];
  int key_other_ = 0;
  bool watching_ = false;
  std::unordered_set<uint64_t> held_;
  std::unordered_set<uint64_t> held_file_;

  template <std::size_t N>
  void Collect(const VlWide<N>& value) {
    for (std::size_t i = 0; i + 1 < N; i += 2) {
      held_.insert(uint64_t(value[i]) | uint64_t(value[i + 1]) << 32);
    }
  }
  void Collect(uint64_t value) { held_.insert(value); }

  void CollectHeld() {
    auto* root = top_->rootp;
    Collect(root->tb_core__DOT__u_core__DOT__u_proto__DOT__u_scalar__DOT__share0_q);
    Collect(root->tb_core__DOT__u_core__DOT__u_proto__DOT__u_scalar__DOT__share1_q);
    Collect(root->tb_core__DOT__u_core__DOT__u_proto__DOT__u_scalar__DOT__key0_q);
    Collect(root->tb_core__DOT__u_core__DOT__u_proto__DOT__u_scalar__DOT__key1_q);
    Collect(root->tb_core__DOT__u_core__DOT__u_proto__DOT__u_path__DOT__mask_q);
    Collect(root->tb_core__DOT__u_core__DOT__u_proto__DOT__u_path__DOT__key_word_q);
    Collect(root->tb_core__DOT__u_core__DOT__u_proto__DOT__u_path__DOT__key_mask_q);
    auto& storage = root->tb_core__DOT__u_core__DOT__u_rf__DOT__storage;
    for (int entry = 0; entry < 32; entry++) {
      for (int word = 0; word < 9; word++) held_file_.insert(storage[entry][word]);
    }
  }
};

struct Signed {
  std::vector<unsigned char> digest;
  BnPtr r = NewBn(), s = NewBn();
  BnPtr qx = NewBn(), qy = NewBn();
  EC_KEY* key = nullptr;
};

std::mt19937_64 g_rng(0x1f0c0de);

std::vector<unsigned char> RandomBytes(size_t count) {
  std::vector<unsigned char> out(count);
  for (auto& b : out) b = g_rng() & 0xff;
  return out;
}

// Digest bytes as one big-endian integer, in little-endian words
Words DigestWords(const std::vector<unsigned char>& digest) {
  BnPtr d = NewBn();
  BN_bin2bn(digest.data(), digest.size(), d.get());
  return ToWords(d.get(), (digest.size() * 8 + 63) / 64);
}

// Keys and nonces come from the seeded generator, so every run signs the same values
BnPtr RandomBelow(const BIGNUM* bound) {
  BnPtr out = NewBn();
  std::vector<unsigned char> bytes;
  BN_CTX* ctx = BN_CTX_new();
  do {
    bytes = RandomBytes(BN_num_bytes(bound) + 8);
    BN_bin2bn(bytes.data(), bytes.size(), out.get());
    BN_mod(out.get(), out.get(), bound, ctx);
  } while (BN_is_zero(out.get()));
  BN_CTX_free(ctx);
  return out;
}

EC_KEY* NewKey(const Curve& c) {
  EC_KEY* key = EC_KEY_new();
  EC_KEY_set_group(key, c.group);
  BnPtr d = RandomBelow(c.n.get());
  EC_POINT* q = EC_POINT_new(c.group);
  EC_POINT_mul(c.group, q, d.get(), nullptr, nullptr, nullptr);
  EC_KEY_set_private_key(key, d.get());
  EC_KEY_set_public_key(key, q);
  EC_POINT_free(q);
  return key;
}

void PublicKey(const Curve& c, EC_KEY* key, BIGNUM* x, BIGNUM* y) {
  EC_POINT_get_affine_coordinates(c.group, EC_KEY_get0_public_key(key), x, y, nullptr);
}

// OpenSSL's verdict on the staged values, which it can only take for a point on the curve
int ExpectedVerify(const Curve& c, const std::vector<unsigned char>& digest, const BIGNUM* r,
                   const BIGNUM* s, const BIGNUM* qx, const BIGNUM* qy) {
  if (BN_cmp(qx, c.p.get()) >= 0 || BN_cmp(qy, c.p.get()) >= 0) return kPointInvalid;
  EC_POINT* q = EC_POINT_new(c.group);
  bool on_curve = EC_POINT_set_affine_coordinates(c.group, q, qx, qy, nullptr) == 1 &&
                  EC_POINT_is_on_curve(c.group, q, nullptr) == 1;
  if (!on_curve) {
    EC_POINT_free(q);
    return kPointInvalid;
  }
  EC_KEY* key = EC_KEY_new();
  EC_KEY_set_group(key, c.group);
  EC_KEY_set_public_key(key, q);
  ECDSA_SIG* sig = ECDSA_SIG_new();
  ECDSA_SIG_set0(sig, BN_dup(r), BN_dup(s));
  int verdict = ECDSA_do_verify(digest.data(), digest.size(), sig, key);
  ECDSA_SIG_free(sig);
  EC_KEY_free(key);
  EC_POINT_free(q);
  return verdict == 1 ? kOk : kSigInvalid;
}

Job MakeJob(const Curve& c, const std::vector<unsigned char>& digest, const BIGNUM* r,
            const BIGNUM* s, const BIGNUM* qx, const BIGNUM* qy) {
  Job job;
  job.curve = c.id;
  job.digest_bits = digest.size() * 8;
  job.digest = DigestWords(digest);
  job.r = ToWords(r, c.wn);
  job.s = ToWords(s, c.wn);
  job.qx = ToWords(qx, c.wp);
  job.qy = ToWords(qy, c.wp);
  return job;
}

int g_bank = 0;

Outcome RunJob(Harness& h, const Job& job, uint64_t* cycles = nullptr) {
  int bank = g_bank;
  g_bank ^= 1;
  h.Stage(bank, job);
  h.Dispatch(bank);
  Outcome out = h.WaitDone([](uint64_t) {});
  if (cycles) *cycles = out.cycles;
  Check(h.CoreZeroized(), "register file and scalar register zeroized after the job");
  h.Release(bank);
  Check(h.WaitBankFree(bank), "bank free after release");
  bool clear = true;
  for (int addr = 0; addr < 128; addr += 9) clear = clear && h.StageRead(bank, addr) == 0;
  Check(clear, "released bank cleared");
  return out;
}

void VerifyCase(Harness& h, const Curve& c, const std::string& name,
                const std::vector<unsigned char>& digest, const BIGNUM* r, const BIGNUM* s,
                const BIGNUM* qx, const BIGNUM* qy, uint64_t* cycles = nullptr) {
  int expected = ExpectedVerify(c, digest, r, s, qx, qy);
#ifdef CORE_DEBUG
  printf("CASE %s\n r=%s\n s=%s\n", name.c_str(), BN_bn2hex(r), BN_bn2hex(s));
#endif
  Outcome out = RunJob(h, MakeJob(c, digest, r, s, qx, qy), cycles);
  char line[256];
  snprintf(line, sizeof line, "%s: status 0x%02x, expected 0x%02x, %llu cycles", name.c_str(),
           out.status, expected, (unsigned long long)out.cycles);
  printf("%s\n", line);
  Check(out.status == expected, line);
  Check(out.result_words == 0, name + ": no result words");
}

Signed SignRandom(const Curve& c, size_t digest_bytes) {
  Signed out;
  out.key = NewKey(c);
  out.digest = RandomBytes(digest_bytes);
  BN_CTX* ctx = BN_CTX_new();
  BnPtr k = RandomBelow(c.n.get());
  BnPtr k_inv = NewBn(), rp = NewBn();
  EC_POINT* point = EC_POINT_new(c.group);
  EC_POINT_mul(c.group, point, k.get(), nullptr, nullptr, ctx);
  EC_POINT_get_affine_coordinates(c.group, point, rp.get(), nullptr, ctx);
  BN_nnmod(rp.get(), rp.get(), c.n.get(), ctx);
  BN_mod_inverse(k_inv.get(), k.get(), c.n.get(), ctx);
  ECDSA_SIG* sig =
      ECDSA_do_sign_ex(out.digest.data(), out.digest.size(), k_inv.get(), rp.get(), out.key);
  const BIGNUM *r, *s;
  ECDSA_SIG_get0(sig, &r, &s);
  BN_copy(out.r.get(), r);
  BN_copy(out.s.get(), s);
  ECDSA_SIG_free(sig);
  EC_POINT_free(point);
  BN_CTX_free(ctx);
  PublicKey(c, out.key, out.qx.get(), out.qy.get());
  return out;
}

void RunCurve(Harness& h, const Curve& c, const char* name, std::vector<size_t> digest_lengths,
              uint64_t* measured) {
  std::string curve_name = name;

  // Valid signatures over several digest lengths, then tampered copies
  // A 528-bit digest has its tampered byte in the bits that truncation drops
  for (size_t bytes : digest_lengths) {
    Signed sig = SignRandom(c, bytes);
    std::string tag = curve_name + " digest " + std::to_string(bytes * 8) + " bits";
    VerifyCase(h, c, tag + " valid", sig.digest, sig.r.get(), sig.s.get(), sig.qx.get(),
               sig.qy.get(), bytes == 32 ? measured : nullptr);
    if (bytes == 32 || bytes == 66) {
      std::vector<unsigned char> other = sig.digest;
      other[other.size() / 2] ^= 0x10;
      VerifyCase(h, c, tag + " tampered digest", other, sig.r.get(), sig.s.get(),
                 sig.qx.get(), sig.qy.get());
    }
  }

  Signed sig = SignRandom(c, 32);
  BnPtr t = NewBn();
  BN_copy(t.get(), sig.r.get());
  BN_add_word(t.get(), 1);
  VerifyCase(h, c, curve_name + " tampered r", sig.digest, t.get(), sig.s.get(), sig.qx.get(),
             sig.qy.get());
  BN_copy(t.get(), sig.s.get());
  BN_sub_word(t.get(), 1);
  VerifyCase(h, c, curve_name + " tampered s", sig.digest, sig.r.get(), t.get(), sig.qx.get(),
             sig.qy.get());
  Signed other_key = SignRandom(c, 32);
  VerifyCase(h, c, curve_name + " other key", sig.digest, sig.r.get(), sig.s.get(),
             other_key.qx.get(), other_key.qy.get());

  // Range of r and s
  BnPtr zero = NewBn(), one = NewBn(), n_minus = NewBn(), all_ones = NewBn();
  BN_zero(zero.get());
  BN_one(one.get());
  BN_sub(n_minus.get(), c.n.get(), one.get());
  BN_set_bit(all_ones.get(), 64 * c.wn);
  BN_sub_word(all_ones.get(), 1);
  const std::pair<const char*, const BIGNUM*> values[] = {
      {"0", zero.get()}, {"1", one.get()}, {"n-1", n_minus.get()}, {"n", c.n.get()},
      {"2^(64wn)-1", all_ones.get()}};
  // Values in range run the whole job, so r = 1 and s = n - 1 stand for them
  for (const auto& [label, value] : values) {
    bool in_range = !BN_is_zero(value) && BN_cmp(value, c.n.get()) < 0;
    if (!in_range || BN_is_one(value)) {
      VerifyCase(h, c, curve_name + " r = " + label, sig.digest, value, sig.s.get(),
                 sig.qx.get(), sig.qy.get());
    }
    if (!in_range || !BN_is_one(value)) {
      VerifyCase(h, c, curve_name + " s = " + label, sig.digest, sig.r.get(), value,
                 sig.qx.get(), sig.qy.get());
    }
  }

  // Public key out of range and off the curve
  BnPtr big = NewBn();
  BN_copy(big.get(), c.p.get());
  VerifyCase(h, c, curve_name + " Qx = p", sig.digest, sig.r.get(), sig.s.get(), big.get(),
             sig.qy.get());
  BN_add(big.get(), sig.qy.get(), c.p.get());
  if (BN_num_bits(big.get()) <= 64 * c.wp) {
    VerifyCase(h, c, curve_name + " Qy + p", sig.digest, sig.r.get(), sig.s.get(),
               sig.qx.get(), big.get());
  }
  BN_copy(t.get(), sig.qy.get());
  BN_add_word(t.get(), 1);
  VerifyCase(h, c, curve_name + " Q off the curve", sig.digest, sig.r.get(), sig.s.get(),
             sig.qx.get(), t.get());
  VerifyCase(h, c, curve_name + " Q = (0, 0)", sig.digest, sig.r.get(), sig.s.get(), zero.get(),
             zero.get());

  // Sums at infinity: Q = G, e = 1, r = n - 1, s = 1, and r = -e/d for a random key
  std::vector<unsigned char> e_one(32, 0);
  e_one.back() = 1;
  VerifyCase(h, c, curve_name + " infinity, Q = G, r = n-1, s = 1", e_one, n_minus.get(),
             one.get(), c.gx.get(), c.gy.get());
  {
    BN_CTX* ctx = BN_CTX_new();
    Signed base = SignRandom(c, 32);
    BnPtr e = NewBn(), d_inv = NewBn(), r = NewBn();
    BN_bin2bn(base.digest.data(), base.digest.size(), e.get());
    int shift = int(base.digest.size() * 8) - BN_num_bits(c.n.get());
    if (shift > 0) BN_rshift(e.get(), e.get(), shift);
    BN_mod_inverse(d_inv.get(), EC_KEY_get0_private_key(base.key), c.n.get(), ctx);
    BN_mod_mul(r.get(), e.get(), d_inv.get(), c.n.get(), ctx);
    BN_mod_sub(r.get(), c.n.get(), r.get(), c.n.get(), ctx);
    BN_CTX_free(ctx);
    VerifyCase(h, c, curve_name + " infinity, r = -e/d", base.digest, r.get(), one.get(),
               base.qx.get(), base.qy.get());
  }
}

void RunFaults(Harness& h, const Curve& c) {
  Signed sig = SignRandom(c, 32);
  Job job = MakeJob(c, sig.digest, sig.r.get(), sig.s.get(), sig.qx.get(), sig.qy.get());

  // Parity flips during set-up, the scalar inversion and the joint multiplication
  const char* sites[] = {"controller", "sequencer", "check unit"};
  const std::pair<int, uint64_t> flips[] = {{0, 40}, {0, 5000}, {0, 30000}, {1, 20000}, {2, 9000}};
  for (const auto& [site, when] : flips) {
    int bank = g_bank;
    g_bank ^= 1;
    h.Stage(bank, job);
    h.Dispatch(bank);
    Outcome out = h.WaitDone([&, site = site, when = when](uint64_t cycle) {
      if (cycle == when) h.FlipParity(site);
    });
    std::string tag = std::string(sites[site]) + " parity flip at cycle " + std::to_string(when);
    printf("%s: status 0x%02x\n", tag.c_str(), out.status);
    Check(out.status == kFault, tag + " gives FAULT");
    Check(out.result_words == 0, tag + " writes no result");
    Check(h.CoreZeroized(), tag + " zeroizes the core");
    h.Release(bank);
    Check(h.WaitBankFree(bank), tag + " bank free after release");
  }

  // A flip of the bank state parity while the core is idle fails the next job
  {
    h.FlipParity(3);
    h.Tick();
    int bank = g_bank;
    g_bank ^= 1;
    h.Stage(bank, job);
    h.Dispatch(bank);
    Outcome out = h.WaitDone([](uint64_t) {});
    printf("bank state parity flip while idle: next job status 0x%02x\n", out.status);
    Check(out.status == kFault, "parity flip while idle gives FAULT on the next job");
    Check(h.CoreZeroized(), "parity flip while idle zeroizes the core");
    h.Release(bank);
    Check(h.WaitBankFree(bank), "bank free after the idle fault");
  }

  // The next job runs normally
  VerifyCase(h, c, "valid signature after faults", sig.digest, sig.r.get(), sig.s.get(),
             sig.qx.get(), sig.qy.get());
}

void RunKill(Harness& h, const Curve& c) {
  Signed sig = SignRandom(c, 32);
  Job job = MakeJob(c, sig.digest, sig.r.get(), sig.s.get(), sig.qx.get(), sig.qy.get());
  int bank = g_bank;
  g_bank ^= 1;
  h.Stage(bank, job);
  h.Dispatch(bank);
  auto* top = h.top();
  Outcome out = h.WaitDone([&](uint64_t cycle) {
    top->kill_valid_i = (cycle == 9000);
    top->kill_bank_i = bank;
    top->kill_status_i = kAborted;
  });
  top->kill_valid_i = 0;
  printf("kill mid-job: status 0x%02x\n", out.status);
  Check(out.status == kAborted, "kill ends the job with the kill status");
  Check(h.CoreZeroized(), "kill zeroizes the core");
  h.Release(bank);
  Check(h.WaitBankFree(bank), "bank free after kill and release");
}

// A kill of the queued job leaves the running one alone and reports the queued bank after it
void RunQueuedKill(Harness& h, const Curve& c) {
  Signed sig = SignRandom(c, 32);
  Job job = MakeJob(c, sig.digest, sig.r.get(), sig.s.get(), sig.qx.get(), sig.qy.get());
  int first = g_bank;
  int second = first ^ 1;
  h.Stage(first, job);
  h.Dispatch(first);
  h.Stage(second, job);
  h.Dispatch(second);
  auto* top = h.top();
  top->kill_valid_i = 1;
  top->kill_bank_i = second;
  top->kill_status_i = kAborted;
  h.Tick();
  top->kill_valid_i = 0;
  Outcome running = h.WaitDone([](uint64_t) {});
  Outcome queued = h.WaitDone([](uint64_t) {});
  printf("queued kill: running job 0x%02x, queued job 0x%02x after %llu cycles\n",
         running.status, queued.status, (unsigned long long)queued.cycles);
  Check(running.status == kOk && running.bank == first, "running job unaffected by the queued kill");
  Check(queued.bank == second, "killed queued job reports its bank");
  Check(queued.status == kAborted, "killed queued job reports the kill status");
  Check(queued.cycles < 10, "killed queued job reports right after the running one");
  h.Release(first);
  h.Release(second);
  Check(h.WaitBankFree(first) && h.WaitBankFree(second), "both banks free after the kill");
}

// The next job is staged into the other bank while one runs, and starts as soon as the
// running job's done is taken
void RunBackToBack(Harness& h, const Curve& c) {
  Signed first_sig = SignRandom(c, 32);
  Signed second_sig = SignRandom(c, 32);
  std::vector<unsigned char> tampered = second_sig.digest;
  tampered[3] ^= 0x01;
  Job first = MakeJob(c, first_sig.digest, first_sig.r.get(), first_sig.s.get(),
                      first_sig.qx.get(), first_sig.qy.get());
  Job second = MakeJob(c, tampered, second_sig.r.get(), second_sig.s.get(), second_sig.qx.get(),
                       second_sig.qy.get());
  int expected_second = ExpectedVerify(c, tampered, second_sig.r.get(), second_sig.s.get(),
                                       second_sig.qx.get(), second_sig.qy.get());
  int bank = g_bank;
  h.Stage(bank, first);
  h.Dispatch(bank);
  h.Stage(bank ^ 1, second);
  h.Dispatch(bank ^ 1);
  Outcome one = h.WaitDone([](uint64_t) {});
  h.Tick();
  h.top()->eval();
  Check(h.top()->busy_o, "queued job starts in the second cycle after the done transfer");
  Outcome two = h.WaitDone([](uint64_t) {});
  printf("back to back: first 0x%02x, second 0x%02x (expected 0x%02x), second took %llu cycles\n",
         one.status, two.status, expected_second, (unsigned long long)two.cycles);
  Check(one.status == kOk && one.bank == bank, "first job of a back-to-back pair");
  Check(two.bank == (bank ^ 1), "second job reports its own bank");
  Check(two.status == expected_second, "second job of a back-to-back pair");
  h.Release(bank);
  h.Release(bank ^ 1);
  Check(h.WaitBankFree(bank) && h.WaitBankFree(bank ^ 1), "both banks free after the pair");
}

// Reset in the middle of the joint multiplication, a stage write in the first cycle after it,
// and a normal job once the banks are clear again
void RunResetMidJob(Harness& h, const Curve& c) {
  Signed sig = SignRandom(c, 32);
  Job job = MakeJob(c, sig.digest, sig.r.get(), sig.s.get(), sig.qx.get(), sig.qy.get());
  auto* top = h.top();
  h.Stage(0, job);
  h.Dispatch(0);
  for (int i = 0; i < 20000; i++) h.Tick();
  Check(top->busy_o, "job running before the reset");
  top->rst_ni = 0;
  h.Idle();
  for (int i = 0; i < 3; i++) h.Tick();
  top->rst_ni = 1;

  top->stage_wr_valid_i = 1;
  top->stage_wr_bank_i = 1;
  top->stage_wr_addr_i = 7;
  top->stage_wr_data_i = 0x5a5a5a5a5a5a5a5aull;
  top->eval();
  Check(!top->stage_wr_ready_o, "stage write held off in the first cycle after reset");
  Check(!top->done_valid_o && !top->busy_o, "no done and no job after reset");
  Check(top->bank_free_o == 0, "no bank free before the reset clear");
  int waited = 0;
  while (!top->stage_wr_ready_o && waited < 1000) {
    h.Tick();
    top->eval();
    waited++;
  }
  h.Tick();
  top->stage_wr_valid_i = 0;
  Check(waited < 1000, "stage write accepted after the reset clear");
  Check(h.WaitBankFree(0) && h.WaitBankFree(1), "both banks free after reset");
  Check(h.StageRead(1, 7) == 0x5a5a5a5a5a5a5a5aull, "stage write after reset landed");
  Check(h.CoreZeroized(), "register file and scalar register zeroized after reset");
  g_bank = 0;
  VerifyCase(h, c, "valid signature after a reset", sig.digest, sig.r.get(), sig.s.get(),
             sig.qx.get(), sig.qy.get());
}

// A staged ROM table whose p or n differs from the curve ROM is a staging fault
void RunTableMismatch(Harness& h, const Curve& c) {
  Signed sig = SignRandom(c, 32);
  for (int word : {1, 1 + 5 * c.wp + c.wn - 1}) {
    Job job = MakeJob(c, sig.digest, sig.r.get(), sig.s.get(), sig.qx.get(), sig.qy.get());
    job.corrupt_table_word = word;
    Outcome out = RunJob(h, job);
    printf("staged table word %d differs from the ROM: status 0x%02x\n", word, out.status);
    Check(out.status == kFault, "staged p or n that differs from the ROM gives FAULT");
  }
}

void RunUnbuilt(Harness& h, const Curve& c) {
  Signed sig = SignRandom(c, 32);
  Job job = MakeJob(c, sig.digest, sig.r.get(), sig.s.get(), sig.qx.get(), sig.qy.get());
  job.op = 0x07;
  Outcome out = RunJob(h, job);
  Check(out.status == kBadDescriptor, "operation not built gives BAD_DESCRIPTOR");
}

// A job whose stage write is held off by the clear of a released bank and is then withdrawn,
// as ipk_sched does when it aborts or discards the job while staging it. The withdrawn job's
// bank is released without a dispatch, and the next job staged into it runs as usual. With
// drop set, the same write is withdrawn from a job that then goes on: its bank is written
// again, or dispatched, before any release, which the stage unit's assertions must stop.
enum class Drop { kNone, kWriteAgain, kDispatch };

void RunWithdrawnWrite(Harness& h, const Curve& c, Drop drop) {
  Signed sig = SignRandom(c, 32);
  Job job = MakeJob(c, sig.digest, sig.r.get(), sig.s.get(), sig.qx.get(), sig.qy.get());
  auto* top = h.top();
  int finished = g_bank;
  int staging = g_bank ^ 1;
  h.StageWrite(staging, 0, 0x1234);
  h.Release(finished);

  top->stage_wr_valid_i = 1;
  top->stage_wr_bank_i = staging;
  top->stage_wr_addr_i = 1;
  top->stage_wr_data_i = 0x5678;
  top->eval();
  Check(!top->stage_wr_ready_o, "stage write held off by the clear of the released bank");
  for (int i = 0; i < 3; i++) h.Tick();
  top->eval();
  Check(!top->stage_wr_ready_o, "stage write still held off when withdrawn");
  top->stage_wr_valid_i = 0;
  h.Tick();

  if (drop == Drop::kWriteAgain) {
    h.StageWrite(staging, 2, 0x9abc);
  } else if (drop == Drop::kDispatch) {
    Check(h.WaitBankFree(finished), "released bank free before the dispatch");
    h.Dispatch(staging);
  }
  h.Release(staging);
  Check(h.WaitBankFree(finished) && h.WaitBankFree(staging),
        "both banks free after the withdrawn job's release");
  Check(h.StageRead(staging, 0) == 0 && h.StageRead(staging, 1) == 0,
        "withdrawn job's bank cleared");

  g_bank = staging;
  int expected = ExpectedVerify(c, sig.digest, sig.r.get(), sig.s.get(), sig.qx.get(),
                                sig.qy.get());
  Outcome out = RunJob(h, job);
  printf("job staged after a withdrawn stage write: status 0x%02x, expected 0x%02x\n", out.status,
         expected);
  Check(out.status == expected && out.bank == staging,
        "job staged into the bank of a withdrawn write ends as expected");
}

// Secret-scalar jobs. Expected points come from OpenSSL's EC_POINT_mul on the same values.
struct SecretOutcome {
  Outcome out;
  Words result;
  bool zeroized = false;
};

SecretOutcome RunSecret(Harness& h, const Job& job, uint64_t fail_at = 0) {
  SecretOutcome res;
  int bank = g_bank;
  g_bank ^= 1;
  h.Stage(bank, job);
  h.Dispatch(bank);
  auto* top = h.top();
  res.out = h.WaitDone([&](uint64_t cycle) {
    if (fail_at != 0) top->entropy_fail_i = (cycle >= fail_at && cycle < fail_at + 3);
  });
  top->entropy_fail_i = 0;
  for (int i = 0; i < res.out.result_words; i++) {
    res.result.push_back(h.StageRead(bank, kStageResult + i));
  }
  res.zeroized = h.CoreZeroized();
  h.Release(bank);
  Check(h.WaitBankFree(bank), "bank free after release");
  return res;
}

Job SecretJob(const Curve& c, int op, std::vector<const BIGNUM*> values) {
  Job job;
  job.op = op;
  job.curve = c.id;
  job.raw = true;
  for (size_t i = 0; i < values.size(); i++) {
    bool scalar = (i + 1 == values.size()) && op != kOpKeyGen;
    Words w = ToWords(values[i], scalar ? c.wn : c.wp);
    job.operands.insert(job.operands.end(), w.begin(), w.end());
  }
  return job;
}

// k P by OpenSSL, or status for a point or scalar the interface specification rejects
int ExpectedMul(const Curve& c, const BIGNUM* k, const BIGNUM* px, const BIGNUM* py, Words* x,
                Words* y) {
  BN_CTX* ctx = BN_CTX_new();
  EC_POINT* p = EC_POINT_new(c.group);
  EC_POINT* r = EC_POINT_new(c.group);
  int status = kOk;
  bool out_of_range = false;
  if (px && c.binary) {
    out_of_range = BN_num_bits(px) > c.m || BN_num_bits(py) > c.m || BN_is_zero(px);
  } else if (px) {
    out_of_range = BN_cmp(px, c.p.get()) >= 0 || BN_cmp(py, c.p.get()) >= 0;
  }
  if (px && (out_of_range || EC_POINT_set_affine_coordinates(c.group, p, px, py, ctx) != 1 ||
             EC_POINT_is_on_curve(c.group, p, ctx) != 1)) {
    status = kPointInvalid;
  } else if (BN_is_zero(k) || BN_cmp(k, c.n.get()) >= 0) {
    status = kScalarInvalid;
  } else {
    if (px) {
      EC_POINT_mul(c.group, r, nullptr, p, k, ctx);
    } else {
      EC_POINT_mul(c.group, r, k, nullptr, nullptr, ctx);
    }
    if (EC_POINT_is_at_infinity(c.group, r)) {
      status = kPointInvalid;
    } else {
      BnPtr rx = NewBn(), ry = NewBn();
      EC_POINT_get_affine_coordinates(c.group, r, rx.get(), ry.get(), ctx);
      *x = ToWords(rx.get(), c.wp);
      *y = ToWords(ry.get(), c.wp);
    }
  }
  EC_POINT_free(p);
  EC_POINT_free(r);
  BN_CTX_free(ctx);
  return status;
}

void RandomPoint(const Curve& c, BIGNUM* x, BIGNUM* y) {
  BnPtr k = RandomBelow(c.n.get());
  EC_POINT* p = EC_POINT_new(c.group);
  EC_POINT_mul(c.group, p, k.get(), nullptr, nullptr, nullptr);
  EC_POINT_get_affine_coordinates(c.group, p, x, y, nullptr);
  EC_POINT_free(p);
}

std::string Hex(const Words& w) {
  std::string out;
  char buf[20];
  for (size_t i = w.size(); i-- > 0;) {
    snprintf(buf, sizeof buf, "%016llx", (unsigned long long)w[i]);
    out += buf;
  }
  return out;
}

// Point multiplication, ECDH and key load share the check of the result against OpenSSL.
// Every job of one operation on one curve must take the same number of cycles.
void SecretCase(Harness& h, const Curve& c, const std::string& name, int op, const BIGNUM* k,
                const BIGNUM* px, const BIGNUM* py, std::map<int, uint64_t>* cycles,
                int slot = 0) {
  Words ex, ey;
  int expected = ExpectedMul(c, k, px, py, &ex, &ey);
  Job job = op == kOpKeyLoad ? SecretJob(c, op, {k}) : SecretJob(c, op, {px, py, k});
  job.slot = slot;
  job.flags = op == kOpKeyLoad ? 0x6 : 0;
  job.context = 3;
  job.key_generation = 0x41;
  h.ClearKeys();
  SecretOutcome res = RunSecret(h, job);
  Words expected_result;
  if (expected == kOk) {
    expected_result = ex;
    if (op != kOpEcdh) expected_result.insert(expected_result.end(), ey.begin(), ey.end());
  }
  char line[256];
  snprintf(line, sizeof line, "%s: status 0x%02x, expected 0x%02x, %llu cycles", name.c_str(),
           res.out.status, expected, (unsigned long long)res.out.cycles);
  printf("%s\n", line);
  Check(res.out.status == expected, line);
  Check(res.out.result_words == int(expected_result.size()), name + ": result word count");
  Check(res.result == expected_result, name + ": result equals OpenSSL");
  if (res.result != expected_result && !res.result.empty()) {
    printf("  got      %s\n  expected %s\n", Hex(res.result).c_str(),
           Hex(expected_result).c_str());
  }
  Check(res.zeroized, name + ": core zeroized");
  if (op == kOpKeyLoad) {
    KeySlot& key = h.key(slot);
    Words d = ToWords(k, c.wn);
    bool ok = expected == kOk;
    Check(key.committed == ok, name + ": slot committed only on success");
    if (ok) {
      Check(Words(key.words.begin(), key.words.begin() + c.wn) == d, name + ": slot holds d");
      Check(key.context == 3 && key.curve == c.id && key.usage == 3 && key.generation == 0x41,
            name + ": slot request carries the job's context, curve, usage and generation");
    }
  } else {
    Check(h.key(slot).writes == 0 && !h.key(slot).committed, name + ": no key slot access");
  }
  if (expected == kOk && cycles) {
    auto it = cycles->find(op);
    if (it == cycles->end()) {
      (*cycles)[op] = res.out.cycles;
    } else {
      Check(it->second == res.out.cycles, name + ": same cycle count as the first job");
    }
  }
}

// One run of a job with a kill for its bank in one cycle, or an entropy failure of one cycle,
// counted from the dispatch transfer. Every done presented up to kAfterDone cycles after the
// first one is counted.
struct AimedRun {
  int dones = 0;
  Outcome done;
  bool done_before_kill = false;
  Words result;
  bool zeroized = false;
  bool idle_after = false;
  // First cycle with busy high, the first header cycle
  int64_t start = -1;
};

constexpr int64_t kNoKill = -1;
constexpr uint64_t kAfterDone = 200;

AimedRun RunAimedKill(Harness& h, const Job& job, int bank, int64_t kill_at,
                      int64_t fail_at = kNoKill) {
  AimedRun run;
  h.ClearKeys();
  h.SeedRng(0x1a57);
  h.Stage(bank, job);
  h.Dispatch(bank);
  auto* top = h.top();
  top->done_ready_i = 1;
  uint64_t end = g_timeout;
  for (uint64_t cycle = 0; cycle < end; cycle++) {
    bool kill = kill_at >= 0 && cycle == uint64_t(kill_at);
    top->kill_valid_i = kill;
    top->kill_bank_i = bank;
    top->kill_status_i = kAborted;
    bool fail = fail_at >= 0 && cycle == uint64_t(fail_at);
    top->entropy_fail_i = fail;
    top->eval();
    if (run.start < 0 && top->busy_o) run.start = int64_t(cycle);
    if (kill || fail) run.done_before_kill = run.dones > 0 || top->done_valid_o;
    if (top->done_valid_o) {
      if (run.dones == 0) {
        run.done.status = top->done_status_o;
        run.done.bank = top->done_bank_o;
        run.done.result_words = top->done_words_o;
        run.done.cycles = cycle;
        end = cycle + kAfterDone;
      }
      run.dones++;
    }
    h.Tick();
  }
  top->kill_valid_i = 0;
  top->entropy_fail_i = 0;
  top->done_ready_i = 0;
  top->eval();
  run.idle_after = !top->busy_o;
  for (int i = 0; i < run.done.result_words; i++) {
    run.result.push_back(h.StageRead(bank, kStageResult + i));
  }
  run.zeroized = h.CoreZeroized();
  h.Release(bank);
  Check(h.WaitBankFree(bank), "bank free after release");
  return run;
}

// Kills aimed at the end of a job that would end OK. A run without a kill gives the cycle in
// which the done is first presented, and the same job, with the same random words, is replayed
// with an ABORTED kill from three cycles before that cycle to one cycle after it. A kill taken
// before the done is presented ends the job with the kill's status and no result words. A kill
// for a bank whose done is already presented is ignored, and the done keeps OK and its result.
void RunLastKill(Harness& h, const std::string& name, const Job& job, const Words& expected) {
  int bank = g_bank;
  g_bank ^= 1;
  AimedRun clean = RunAimedKill(h, job, bank, kNoKill);
  uint64_t target = clean.done.cycles;
  printf("%s without a kill: status 0x%02x, done presented in cycle %llu\n", name.c_str(),
         clean.done.status, (unsigned long long)target);
  Check(clean.dones == 1 && clean.done.status == kOk && clean.result == expected,
        name + " without a kill: one done, OK and the expected result");

  for (int offset = -3; offset <= 1; offset++) {
    std::string tag = name + ", kill at done " + (offset > 0 ? "+" : "") + std::to_string(offset);
    AimedRun run = RunAimedKill(h, job, bank, int64_t(target) + offset);
    printf("%s: %d done, status 0x%02x, %d result words, done presented in cycle %llu\n",
           tag.c_str(), run.dones, run.done.status, run.done.result_words,
           (unsigned long long)run.done.cycles);

    // The kills before the done fall in the zeroize of the finish phase. The done must stay in
    // its cycle, or offset -1 would not be the last finish cycle.
    Check(run.done.cycles == target,
          tag + ": done presented in the cycle of the run without a kill");
    Check(run.done_before_kill == (offset >= 0),
          tag + (offset < 0 ? ": kill taken before the done is presented"
                            : ": kill taken while or after the done is presented"));

    Check(run.dones == 1, tag + ": exactly one done");
    Check(run.done.bank == bank, tag + ": done for the job's bank");
    if (offset < 0) {
      Check(run.done.status == kAborted && run.done.result_words == 0,
            tag + ": ABORTED and no result words");
    } else {
      Check(run.done.status == kOk && run.done.result_words == int(expected.size()),
            tag + ": kill ignored, OK with the full result word count");
      Check(run.result == expected, tag + ": result as without a kill");
    }
    Check(run.zeroized, tag + ": core zeroized");
    Check(run.idle_after, tag + ": core idle after the done");
  }

  // A kill mark left over from the last replay would end the next job of the bank
  AimedRun next = RunAimedKill(h, job, bank, kNoKill);
  Check(next.dones == 1 && next.done.status == kOk && next.result == expected &&
            next.done.cycles == target,
        name + ": next job of the bank ends OK in the same cycle");
}

// A P-224 verification, which has no result words, and a B-233 point multiplication, which
// has eight
void RunLastKills(Harness& h, const Curve& verify_curve, const Curve& mul_curve) {
  Signed sig = SignRandom(verify_curve, 32);
  Check(ExpectedVerify(verify_curve, sig.digest, sig.r.get(), sig.s.get(), sig.qx.get(),
                       sig.qy.get()) == kOk,
        "signature of the aimed kills accepted by OpenSSL");
  RunLastKill(h, "P-224 verification",
              MakeJob(verify_curve, sig.digest, sig.r.get(), sig.s.get(), sig.qx.get(),
                      sig.qy.get()),
              {});

  BnPtr px = NewBn(), py = NewBn();
  RandomPoint(mul_curve, px.get(), py.get());
  BnPtr k = RandomBelow(mul_curve.n.get());
  Words ex, ey;
  Check(ExpectedMul(mul_curve, k.get(), px.get(), py.get(), &ex, &ey) == kOk,
        "point multiplication of the aimed kills has a result");
  ex.insert(ex.end(), ey.begin(), ey.end());
  Job mul = SecretJob(mul_curve, kOpPointMul, {px.get(), py.get(), k.get()});
  mul.context = 3;
  RunLastKill(h, "B-233 kP", mul, ex);
}

// Entropy failures of one cycle aimed at the end of a secret job that would end OK, from the
// last cycles of its routines through the finish phase to one cycle after the done. Up to the
// last finish cycle the status is not final, so the job ends ENTROPY_FAIL with no result words,
// and from the done on it keeps OK and its result. A failure before the finish phase stops the
// job early, so only the later cases must keep the done in its cycle.
constexpr int kFailBefore = 32;

void RunLastFailure(Harness& h, const std::string& name, const Job& job, const Words& expected,
                    std::vector<int> offsets) {
  int bank = g_bank;
  g_bank ^= 1;
  AimedRun clean = RunAimedKill(h, job, bank, kNoKill);
  uint64_t target = clean.done.cycles;
  printf("%s without a failure: status 0x%02x, done presented in cycle %llu\n", name.c_str(),
         clean.done.status, (unsigned long long)target);
  Check(clean.dones == 1 && clean.done.status == kOk && clean.result == expected,
        name + " without a failure: one done, OK and the expected result");

  for (int offset : offsets) {
    std::string tag =
        name + ", entropy failure at done " + (offset > 0 ? "+" : "") + std::to_string(offset);
    AimedRun run = RunAimedKill(h, job, bank, kNoKill, int64_t(target) + offset);
    printf("%s: %d done, status 0x%02x, %d result words, done presented in cycle %llu\n",
           tag.c_str(), run.dones, run.done.status, run.done.result_words,
           (unsigned long long)run.done.cycles);
    Check(run.dones == 1 && run.done.bank == bank, tag + ": exactly one done, for the job's bank");
    if (offset < 0) {
      Check(run.done.status == kEntropyFail && run.done.result_words == 0,
            tag + ": ENTROPY_FAIL and no result words");
      Check(run.done.cycles <= target, tag + ": done no later than without a failure");
    } else {
      Check(run.done.cycles == target,
            tag + ": done presented in the cycle of the run without a failure");
      Check(run.done.status == kOk && run.done.result_words == int(expected.size()),
            tag + ": failure after the done ignored, OK with the full result word count");
      Check(run.result == expected, tag + ": result as without a failure");
    }
    Check(run.zeroized, tag + ": core zeroized");
    Check(run.idle_after, tag + ": core idle after the done");
  }

  // The next job of the bank must not see the failure
  AimedRun next = RunAimedKill(h, job, bank, kNoKill);
  Check(next.dones == 1 && next.done.status == kOk && next.result == expected &&
            next.done.cycles == target,
        name + ": next job of the bank ends OK in the same cycle");
}

// A B-233 point multiplication at every cycle from kFailBefore before its done to one after
// it, and a B-233 key load, a slot writer, in its last finish cycle and at its done
void RunLastFailures(Harness& h, const Curve& c) {
  BnPtr px = NewBn(), py = NewBn();
  RandomPoint(c, px.get(), py.get());
  BnPtr k = RandomBelow(c.n.get());
  Words ex, ey;
  Check(ExpectedMul(c, k.get(), px.get(), py.get(), &ex, &ey) == kOk,
        "point multiplication of the aimed entropy failures has a result");
  ex.insert(ex.end(), ey.begin(), ey.end());
  Job mul = SecretJob(c, kOpPointMul, {px.get(), py.get(), k.get()});
  mul.context = 3;
  std::vector<int> offsets;
  for (int offset = -kFailBefore; offset <= 1; offset++) offsets.push_back(offset);
  RunLastFailure(h, "B-233 kP", mul, ex, offsets);

  BnPtr d = RandomBelow(c.n.get());
  Words dx, dy;
  Check(ExpectedMul(c, d.get(), nullptr, nullptr, &dx, &dy) == kOk,
        "key load of the aimed entropy failures has a result");
  dx.insert(dx.end(), dy.begin(), dy.end());
  Job load = SecretJob(c, kOpKeyLoad, {d.get()});
  load.flags = 0x6;
  load.slot = 5;
  load.context = 3;
  RunLastFailure(h, "B-233 key load", load, dx, {-1, 0});
}

// Entropy failures of one cycle at the start of a job: in the cycle before the core leaves
// idle and in each of the first three header cycles. The job word is only read in the second
// header cycle, so a failure in the first two must be kept until the job is known to be secret.
// A job starts on a core in its first header cycle, when the core's busy output rises, so a
// failure in the cycle before belongs to no job and must have no effect.
void RunHeaderFailure(Harness& h, const std::string& name, const Job& job, bool secret,
                      const Words& expected) {
  int bank = g_bank;
  g_bank ^= 1;
  AimedRun clean = RunAimedKill(h, job, bank, kNoKill);
  uint64_t target = clean.done.cycles;
  printf("%s without a failure: status 0x%02x, first header cycle %lld, done presented in cycle "
         "%llu\n",
         name.c_str(), clean.done.status, (long long)clean.start, (unsigned long long)target);
  Check(clean.dones == 1 && clean.done.status == kOk && clean.result == expected,
        name + " without a failure: one done, OK and the expected result");
  Check(clean.start > 0, name + ": core leaves idle after the dispatch transfer");

  for (int offset : {0, 1, 2, -1}) {
    std::string tag = name + ", entropy failure " +
                      (offset < 0 ? std::string("in the cycle before the core leaves idle")
                                  : "in header cycle " + std::to_string(offset));
    AimedRun run = RunAimedKill(h, job, bank, kNoKill, clean.start + offset);
    printf("%s: %d done, status 0x%02x, %d result words, done presented in cycle %llu\n",
           tag.c_str(), run.dones, run.done.status, run.done.result_words,
           (unsigned long long)run.done.cycles);
    Check(run.start == clean.start, tag + ": core leaves idle in the cycle of the clean run");
    Check(run.dones == 1 && run.done.bank == bank, tag + ": exactly one done, for the job's bank");
    Check(run.zeroized, tag + ": core zeroized");
    Check(run.idle_after, tag + ": core idle after the done");
    if (secret && offset >= 0) {
      Check(run.done.status == kEntropyFail && run.done.result_words == 0,
            tag + ": ENTROPY_FAIL and no result words");
    } else {
      Check(run.done.status == kOk && run.done.cycles == target && run.result == expected,
            tag + ": no effect, OK in the cycle of the clean run");
    }
  }

  // A failure held in the header must not reach the next job of the bank
  if (!secret) return;
  AimedRun next = RunAimedKill(h, job, bank, kNoKill);
  Check(next.dones == 1 && next.done.status == kOk && next.result == expected &&
            next.done.cycles == target,
        name + ": next job of the bank ends OK in the same cycle");
}

// A B-233 point multiplication, the cheapest secret job on a ROM curve, and a B-233
// verification
void RunHeaderFailures(Harness& h, const Curve& c) {
  BnPtr px = NewBn(), py = NewBn();
  RandomPoint(c, px.get(), py.get());
  BnPtr k = RandomBelow(c.n.get());
  Words ex, ey;
  Check(ExpectedMul(c, k.get(), px.get(), py.get(), &ex, &ey) == kOk,
        "point multiplication of the header failures has a result");
  ex.insert(ex.end(), ey.begin(), ey.end());
  Job mul = SecretJob(c, kOpPointMul, {px.get(), py.get(), k.get()});
  mul.context = 3;
  RunHeaderFailure(h, "B-233 kP", mul, true, ex);

  Signed sig = SignRandom(c, 32);
  Check(ExpectedVerify(c, sig.digest, sig.r.get(), sig.s.get(), sig.qx.get(), sig.qy.get()) ==
            kOk,
        "signature of the header failures accepted by OpenSSL");
  RunHeaderFailure(h, "B-233 verification",
                   MakeJob(c, sig.digest, sig.r.get(), sig.s.get(), sig.qx.get(), sig.qy.get()),
                   false, {});
}

// The watched words of a secret are those with 16 to 48 ones, which no counter or small
// constant gives by chance. None may have been held by the scalar register or the load and key
// port registers, and each must have been seen in the register file, which keeps a drawn k or d
// in the clear, so that the watch is known to sample live words.
void CheckSecretNotHeld(const Harness& h, const BIGNUM* secret, int words, const std::string& what) {
  int watched = 0;
  int held = 0;
  int in_file = 0;
  for (uint64_t word : ToWords(secret, words)) {
    int ones = __builtin_popcountll(word);
    if (ones < 16 || ones > 48) continue;
    watched++;
    held += h.Held(word);
    in_file += h.HeldInFile(word);
  }
  Check(watched > 0 && in_file == watched,
        what + ": " + std::to_string(in_file) + " of " + std::to_string(watched) +
            " watched words seen in the register file");
  Check(held == 0, what + ": " + std::to_string(held) +
                       " words held in the clear by the scalar register or the load and key registers");
}

// ECDSA signing: the signature must pass OpenSSL's verification with Q = d G. Every signature
// of one curve starts from the same random words, so the same candidates are rejected and every
// one must take the same number of cycles, whatever its key and digest.
void SignCase(Harness& h, const Curve& c, const std::string& name, const BIGNUM* d,
              size_t digest_bytes, bool in_slot, bool slot_filled, uint64_t* cycles) {
  std::vector<unsigned char> digest = RandomBytes(digest_bytes);
  Job job;
  job.op = kOpSign;
  job.curve = c.id;
  job.raw = true;
  job.digest_bits = digest_bytes * 8;
  job.operands = DigestWords(digest);
  job.operands.resize((job.digest_bits + 63) / 64, 0);
  Words dw = ToWords(d, c.wn);
  h.ClearKeys();
  if (in_slot) {
    job.flags = 0x1;
    job.slot = 11;
    job.context = 2;
    if (slot_filled) {
      for (int i = 0; i < c.wn; i++) h.key(11).words[i] = dw[i];
      h.key(11).committed = true;
    }
  } else {
    job.operands.insert(job.operands.end(), dw.begin(), dw.end());
  }
  int expected = kOk;
  if (!in_slot && (BN_is_zero(d) || BN_cmp(d, c.n.get()) >= 0)) expected = kScalarInvalid;
  if (in_slot && !slot_filled) expected = kKeyPolicy;
  h.SeedRng(0x5157);
  h.Watch(true);
  SecretOutcome res = RunSecret(h, job);
  h.Watch(false);
  char line[256];
  snprintf(line, sizeof line, "%s: status 0x%02x, expected 0x%02x, %llu cycles", name.c_str(),
           res.out.status, expected, (unsigned long long)res.out.cycles);
  printf("%s\n", line);
  Check(res.out.status == expected, line);
  Check(res.zeroized, name + ": core zeroized");
  if (in_slot) Check(h.key_read_usage() == 1, name + ": slot read asks for sign use");
  if (expected != kOk) {
    Check(res.out.result_words == 0, name + ": no result");
    return;
  }
  Check(res.out.result_words == 2 * c.wn, name + ": 2 wn result words");
  if (res.result.size() != size_t(2 * c.wn)) return;
  BnPtr r = NewBn(), sv = NewBn();
  auto to_bn = [&](int offset, BIGNUM* out) {
    std::vector<unsigned char> bytes(8 * c.wn);
    for (int i = 0; i < c.wn; i++) {
      for (int b = 0; b < 8; b++) bytes[8 * i + b] = (res.result[offset + i] >> (8 * b)) & 0xff;
    }
    BN_lebin2bn(bytes.data(), bytes.size(), out);
  };
  to_bn(0, r.get());
  to_bn(c.wn, sv.get());
  Check(!BN_is_zero(r.get()) && BN_cmp(r.get(), c.n.get()) < 0 && !BN_is_zero(sv.get()) &&
            BN_cmp(sv.get(), c.n.get()) < 0,
        name + ": r and s in [1, n - 1]");
  EC_KEY* key = EC_KEY_new();
  EC_KEY_set_group(key, c.group);
  EC_POINT* q = EC_POINT_new(c.group);
  EC_POINT_mul(c.group, q, d, nullptr, nullptr, nullptr);
  EC_KEY_set_public_key(key, q);
  ECDSA_SIG* sig = ECDSA_SIG_new();
  ECDSA_SIG_set0(sig, BN_dup(r.get()), BN_dup(sv.get()));
  int verdict = ECDSA_do_verify(digest.data(), digest.size(), sig, key);
  Check(verdict == 1, name + ": OpenSSL accepts the signature");

  // The nonce, k = s^-1 (e + r d) mod n with e the leftmost bitlen(n) bits of the digest
  {
    BN_CTX* ctx = BN_CTX_new();
    BnPtr e = NewBn(), k = NewBn(), sum = NewBn(), inverse = NewBn();
    BN_bin2bn(digest.data(), digest.size(), e.get());
    int excess = int(8 * digest.size()) - BN_num_bits(c.n.get());
    if (excess > 0) BN_rshift(e.get(), e.get(), excess);
    BN_mod_mul(sum.get(), r.get(), d, c.n.get(), ctx);
    BN_mod_add(sum.get(), sum.get(), e.get(), c.n.get(), ctx);
    BN_mod_inverse(inverse.get(), sv.get(), c.n.get(), ctx);
    BN_mod_mul(k.get(), inverse.get(), sum.get(), c.n.get(), ctx);
    BN_CTX_free(ctx);
    CheckSecretNotHeld(h, k.get(), c.wn, name + ", nonce k");
  }
  ECDSA_SIG_free(sig);
  EC_POINT_free(q);
  EC_KEY_free(key);
  if (*cycles == 0) {
    *cycles = res.out.cycles;
  } else {
    Check(*cycles == res.out.cycles, name + ": same cycle count as the first signature");
  }
}

void RunSecretCurve(Harness& h, const Curve& c, const char* name) {
  std::string curve_name = name;
  std::map<int, uint64_t> cycles;
  BnPtr px = NewBn(), py = NewBn();
  RandomPoint(c, px.get(), py.get());

  BnPtr zero = NewBn(), one = NewBn(), two = NewBn(), small = NewBn(), n_minus = NewBn();
  BnPtr all_ones = NewBn(), short_k = NewBn();
  BN_zero(zero.get());
  BN_one(one.get());
  BN_set_word(two.get(), 2);
  BN_set_word(small.get(), 0x2cc);
  BN_sub(n_minus.get(), c.n.get(), one.get());
  BN_set_bit(all_ones.get(), 64 * c.wn);
  BN_sub_word(all_ones.get(), 1);
  BnPtr random_k = RandomBelow(c.n.get());
  BN_rshift(short_k.get(), random_k.get(), BN_num_bits(c.n.get()) - 100);

  // Point multiplication over scalars of every length, then the rejected inputs
  const std::pair<const char*, const BIGNUM*> scalars[] = {
      {"1", one.get()},       {"2", two.get()},           {"0x2cc", small.get()},
      {"n-1", n_minus.get()}, {"random", random_k.get()}, {"100 bits", short_k.get()}};
  for (const auto& [label, k] : scalars) {
    SecretCase(h, c, curve_name + " kP, k = " + label, kOpPointMul, k, px.get(), py.get(),
               &cycles);
  }
  for (const auto& [label, k] : {std::pair<const char*, const BIGNUM*>{"0", zero.get()},
                                 {"n", c.n.get()},
                                 {"2^(64wn)-1", all_ones.get()}}) {
    SecretCase(h, c, curve_name + " kP, k = " + label, kOpPointMul, k, px.get(), py.get(),
               &cycles);
  }
  BnPtr bad = NewBn();
  BN_copy(bad.get(), c.p.get());
  SecretCase(h, c, curve_name + " kP, Px = p", kOpPointMul, random_k.get(), bad.get(), py.get(),
             &cycles);
  BN_copy(bad.get(), py.get());
  BN_add_word(bad.get(), 1);
  SecretCase(h, c, curve_name + " kP, P off the curve", kOpPointMul, random_k.get(), px.get(),
             bad.get(), &cycles);
  SecretCase(h, c, curve_name + " kP, P = (0, 0)", kOpPointMul, random_k.get(), zero.get(),
             zero.get(), &cycles);

  // A point of order 2 n, outside the subgroup, on a curve with cofactor 2
  if (c.binary) {
    BN_CTX* ctx = BN_CTX_new();
    EC_POINT* q = EC_POINT_new(c.group);
    EC_POINT* t = EC_POINT_new(c.group);
    BnPtr x = NewBn(), qx = NewBn(), qy = NewBn();
    for (;;) {
      BnPtr r = RandomBelow(c.n.get());
      BN_mask_bits(r.get(), c.m);
      if (EC_POINT_set_compressed_coordinates(c.group, q, r.get(), 0, ctx) != 1) continue;
      EC_POINT_mul(c.group, t, nullptr, q, c.n.get(), ctx);
      if (!EC_POINT_is_at_infinity(c.group, t)) break;
    }
    EC_POINT_get_affine_coordinates(c.group, q, qx.get(), qy.get(), ctx);
    EC_POINT_free(q);
    EC_POINT_free(t);
    BN_CTX_free(ctx);
    SecretCase(h, c, curve_name + " kP, P of order 2n", kOpPointMul, random_k.get(), qx.get(),
               qy.get(), &cycles);
  }

  // ECDH with the key from memory
  BnPtr d = RandomBelow(c.n.get());
  SecretCase(h, c, curve_name + " ECDH", kOpEcdh, d.get(), px.get(), py.get(), &cycles);
  SecretCase(h, c, curve_name + " ECDH, d = n", kOpEcdh, c.n.get(), px.get(), py.get(),
             &cycles);
  SecretCase(h, c, curve_name + " ECDH, Q off the curve", kOpEcdh, d.get(), px.get(), bad.get(),
             &cycles);

  // Key load into a slot
  SecretCase(h, c, curve_name + " key load", kOpKeyLoad, d.get(), nullptr, nullptr, &cycles, 5);
  SecretCase(h, c, curve_name + " key load, d = 0", kOpKeyLoad, zero.get(), nullptr, nullptr,
             &cycles, 5);

  // ECDH with the key read from a slot, then from an empty slot
  for (bool filled : {true, false}) {
    h.ClearKeys();
    if (filled) {
      Words dw = ToWords(d.get(), c.wn);
      for (int i = 0; i < c.wn; i++) h.key(4).words[i] = dw[i];
      h.key(4).committed = true;
    }
    BnPtr none = NewBn();
    BN_zero(none.get());
    Job job = SecretJob(c, kOpEcdh, {px.get(), py.get(), none.get()});
    job.operands.resize(2 * c.wp);
    job.flags = 0x1;
    job.slot = 4;
    job.context = 3;
    SecretOutcome res = RunSecret(h, job);
    Words ex, ey;
    ExpectedMul(c, d.get(), px.get(), py.get(), &ex, &ey);
    std::string tag = curve_name + (filled ? " ECDH, key in slot" : " ECDH, empty slot");
    printf("%s: status 0x%02x, %llu cycles\n", tag.c_str(), res.out.status,
           (unsigned long long)res.out.cycles);
    Check(filled ? h.key_reads() == c.wn : h.key_reads() >= 1,
          tag + (filled ? ": wn reads" : ": stops after a refused read"));
    Check(h.key_read_usage() == 2, tag + ": reads ask for ECDH use");
    if (filled) {
      Check(res.out.status == kOk && res.result == ex, tag + ": x(dQ) equals OpenSSL");
    } else {
      Check(res.out.status == kKeyPolicy && res.out.result_words == 0,
            tag + ": KEY_POLICY and no result");
    }
    Check(res.zeroized, tag + ": core zeroized");
  }

  // Key generation: the slot gets d in [1, n - 1] and the result is d G
  for (int run = 0; run < 2; run++) {
    Job job = SecretJob(c, kOpKeyGen, {});
    job.slot = 9;
    job.flags = 0x2;
    job.context = 1;
    job.key_generation = 7;
    h.ClearKeys();
    h.SeedRng(0xc0ffee + run);
    h.Watch(true);
    SecretOutcome res = RunSecret(h, job);
    h.Watch(false);
    KeySlot& key = h.key(9);
    BnPtr kd = NewBn();
    {
      std::vector<unsigned char> bytes(8 * c.wn);
      for (int i = 0; i < c.wn; i++) {
        for (int b = 0; b < 8; b++) bytes[8 * i + b] = (key.words[i] >> (8 * b)) & 0xff;
      }
      BN_lebin2bn(bytes.data(), bytes.size(), kd.get());
    }
    Words ex, ey;
    int expected = ExpectedMul(c, kd.get(), nullptr, nullptr, &ex, &ey);
    ex.insert(ex.end(), ey.begin(), ey.end());
    std::string tag = curve_name + " key generation " + std::to_string(run);
    printf("%s: status 0x%02x, %llu cycles\n", tag.c_str(), res.out.status,
           (unsigned long long)res.out.cycles);
    Check(res.out.status == kOk, tag + ": OK");
    Check(expected == kOk, tag + ": slot key in [1, n - 1]");
    Check(key.writes == c.wn && key.committed, tag + ": key written and committed");
    Check(key.usage == 1 && key.context == 1 && key.generation == 7, tag + ": slot request fields");
    Check(res.result == ex, tag + ": result is d G by OpenSSL");
    Check(res.zeroized, tag + ": core zeroized");
    CheckSecretNotHeld(h, kd.get(), c.wn, tag + ", d");
  }

  // Entropy failure in the middle of a job, and a wait for entropy before it starts
  {
    Job job = SecretJob(c, kOpKeyLoad, {d.get()});
    job.flags = 0x2;
    job.slot = 2;
    h.ClearKeys();
    SecretOutcome res = RunSecret(h, job, cycles[kOpKeyLoad] / 2);
    printf("%s entropy failure during key load: status 0x%02x\n", name, res.out.status);
    Check(res.out.status == kEntropyFail, curve_name + " entropy failure gives ENTROPY_FAIL");
    Check(res.out.result_words == 0, curve_name + " entropy failure writes no result");
    Check(res.zeroized, curve_name + " entropy failure zeroizes the core");
    Check(!h.key(2).committed, curve_name + " entropy failure leaves the slot uncommitted");
  }
  {
    Job job = SecretJob(c, kOpPointMul, {px.get(), py.get(), random_k.get()});
    int bank = g_bank;
    g_bank ^= 1;
    h.Stage(bank, job);
    h.SetRng(false);
    h.Dispatch(bank);
    Outcome out = h.WaitDone([&](uint64_t cycle) {
      if (cycle == 3000) h.SetRng(true);
    });
    Words ex, ey;
    ExpectedMul(c, random_k.get(), px.get(), py.get(), &ex, &ey);
    Words got;
    for (int i = 0; i < out.result_words; i++) got.push_back(h.StageRead(bank, kStageResult + i));
    ex.insert(ex.end(), ey.begin(), ey.end());
    printf("%s kP with entropy held back for 3000 cycles: status 0x%02x, %llu cycles\n", name,
           out.status, (unsigned long long)out.cycles);
    Check(out.status == kOk && got == ex, curve_name + " kP after a wait for entropy");
    Check(out.cycles > 3000 && out.cycles - 3000 <= cycles[kOpPointMul],
          curve_name + " kP waits for entropy and then runs its usual length");
    h.Release(bank);
    Check(h.WaitBankFree(bank), "bank free after release");
  }
  // Parity flips in the copy engine while idle and in the random fill mid-job: the job that
  // sees the flip ends FAULT, and the next one runs normally
  for (int site : {4, 5}) {
    Job job = SecretJob(c, kOpPointMul, {px.get(), py.get(), random_k.get()});
    int bank = g_bank;
    g_bank ^= 1;
    if (site == 4) {
      h.FlipParity(site);
      h.Tick();
    }
    h.Stage(bank, job);
    h.Dispatch(bank);
    bool flipped = site == 4;
    auto* top = h.top();
    Outcome out = h.WaitDone([&](uint64_t) {
      if (!flipped && top->rng_ready_o) {
        h.FlipParity(site);
        flipped = true;
      }
    });
    std::string tag = curve_name + (site == 4 ? " copy engine parity flip while idle"
                                              : " random fill parity flip mid-draw");
    printf("%s: status 0x%02x\n", tag.c_str(), out.status);
    Check(out.status == kFault && out.result_words == 0, tag + " gives FAULT and no result");
    Check(h.CoreZeroized(), tag + " zeroizes the core");
    h.Release(bank);
    Check(h.WaitBankFree(bank), tag + ": bank free after release");
    SecretCase(h, c, curve_name + " kP after the flip", kOpPointMul, random_k.get(), px.get(),
               py.get(), &cycles);
  }

  // Signing with keys from memory and from a slot, digests of 160 to 528 bits
  {
    uint64_t sign_cycles = 0;
    BnPtr key = RandomBelow(c.n.get());
    SignCase(h, c, curve_name + " sign, 256-bit digest", key.get(), 32, false, false,
             &sign_cycles);
    SignCase(h, c, curve_name + " sign, 160-bit digest", key.get(), 20, false, false,
             &sign_cycles);
    SignCase(h, c, curve_name + " sign, 528-bit digest", key.get(), 66, false, false,
             &sign_cycles);
    SignCase(h, c, curve_name + " sign, d = n - 1", n_minus.get(), 32, false, false,
             &sign_cycles);
    // A key from a slot is read word by word over the key port, so it has its own length
    uint64_t slot_cycles = 0;
    SignCase(h, c, curve_name + " sign, key in slot", key.get(), 32, true, true, &slot_cycles);
    SignCase(h, c, curve_name + " sign, empty slot", key.get(), 32, true, false, &slot_cycles);
    SignCase(h, c, curve_name + " sign, d = 0", zero.get(), 32, false, false, &sign_cycles);
    SignCase(h, c, curve_name + " sign, d = n", c.n.get(), 32, false, false, &sign_cycles);
    cycles[kOpSign] = sign_cycles;
  }
  for (const auto& [op, count] : cycles) {
    printf("%s operation 0x%02x, dispatch to done: %llu cycles\n", name, op,
           (unsigned long long)count);
  }
}

// Twisted Edwards curves. OpenSSL has no curve group for them, so expected points come from the
// affine addition law in BIGNUM, and the edwards25519 parameters, which the test derives from
// their defining formulas, are checked against OpenSSL's Ed25519 and X25519 through EVP.
struct EdPoint {
  BnPtr first = NewBn();
  BnPtr second = NewBn();
};

class EdMath {
 public:
  explicit EdMath(const Curve& c) : c_(c), ctx_(BN_CTX_new()) {}
  ~EdMath() { BN_CTX_free(ctx_); }
  EdMath(const EdMath&) = delete;
  EdMath& operator=(const EdMath&) = delete;

  EdPoint Point(const BIGNUM* x, const BIGNUM* y) {
    EdPoint r{NewBn(), NewBn()};
    BN_copy(r.first.get(), x);
    BN_copy(r.second.get(), y);
    return r;
  }
  EdPoint Identity() {
    EdPoint r{NewBn(), NewBn()};
    BN_zero(r.first.get());
    BN_one(r.second.get());
    return r;
  }
  bool IsIdentity(const EdPoint& q) { return BN_is_zero(q.first.get()) && BN_is_one(q.second.get()); }
  bool Equal(const EdPoint& q, const EdPoint& r) {
    return BN_cmp(q.first.get(), r.first.get()) == 0 && BN_cmp(q.second.get(), r.second.get()) == 0;
  }

  // x3 = (x1 y2 + y1 x2) / (1 + d x1 x2 y1 y2) and y3 = (y1 y2 - a x1 x2) / (1 - d x1 x2 y1 y2)
  EdPoint Add(const EdPoint& q, const EdPoint& r) {
    const BIGNUM* p = c_.p.get();
    BnPtr x1y2 = Mul(q.first.get(), r.second.get()), y1x2 = Mul(q.second.get(), r.first.get());
    BnPtr x1x2 = Mul(q.first.get(), r.first.get()), y1y2 = Mul(q.second.get(), r.second.get());
    BnPtr t = Mul(x1x2.get(), y1y2.get());
    BnPtr dt = Mul(c_.b.get(), t.get());
    BnPtr one = NewBn(), num = NewBn(), den = NewBn(), inv = NewBn();
    BN_one(one.get());
    EdPoint out{NewBn(), NewBn()};
    BN_mod_add(num.get(), x1y2.get(), y1x2.get(), p, ctx_);
    BN_mod_add(den.get(), one.get(), dt.get(), p, ctx_);
    BN_mod_inverse(inv.get(), den.get(), p, ctx_);
    BN_mod_mul(out.first.get(), num.get(), inv.get(), p, ctx_);
    BnPtr ax = Mul(c_.a.get(), x1x2.get());
    BN_mod_sub(num.get(), y1y2.get(), ax.get(), p, ctx_);
    BN_mod_sub(den.get(), one.get(), dt.get(), p, ctx_);
    BN_mod_inverse(inv.get(), den.get(), p, ctx_);
    BN_mod_mul(out.second.get(), num.get(), inv.get(), p, ctx_);
    return out;
  }
  EdPoint Negate(const EdPoint& q) {
    EdPoint r = Point(q.first.get(), q.second.get());
    if (!BN_is_zero(r.first.get())) BN_sub(r.first.get(), c_.p.get(), q.first.get());
    return r;
  }
  EdPoint Mul(const BIGNUM* k, const EdPoint& q) {
    EdPoint r = Identity();
    for (int i = BN_num_bits(k) - 1; i >= 0; i--) {
      r = Add(r, r);
      if (BN_is_bit_set(k, i)) r = Add(r, q);
    }
    return r;
  }
  EdPoint MulWord(unsigned long k, const EdPoint& q) {
    BnPtr kb = NewBn();
    BN_set_word(kb.get(), k);
    return Mul(kb.get(), q);
  }
  bool OnCurve(const BIGNUM* x, const BIGNUM* y) {
    if (BN_cmp(x, c_.p.get()) >= 0 || BN_cmp(y, c_.p.get()) >= 0) return false;
    BnPtr x2 = Mul(x, x), y2 = Mul(y, y);
    BnPtr lhs = Mul(c_.a.get(), x2.get()), rhs = Mul(x2.get(), y2.get());
    BN_mod_add(lhs.get(), lhs.get(), y2.get(), c_.p.get(), ctx_);
    rhs = Mul(c_.b.get(), rhs.get());
    BN_add_word(rhs.get(), 1);
    BN_nnmod(rhs.get(), rhs.get(), c_.p.get(), ctx_);
    return BN_cmp(lhs.get(), rhs.get()) == 0;
  }
  // x from y, with x^2 = (1 - y^2) / (a - d y^2), and the parity of x chosen
  bool FromY(const BIGNUM* y, int parity, EdPoint* out) {
    const BIGNUM* p = c_.p.get();
    if (BN_cmp(y, p) >= 0) return false;
    BnPtr y2 = Mul(y, y), num = NewBn(), den = NewBn(), x = NewBn(), one = NewBn();
    BN_one(one.get());
    BN_mod_sub(num.get(), one.get(), y2.get(), p, ctx_);
    BnPtr dy2 = Mul(c_.b.get(), y2.get());
    BN_mod_sub(den.get(), c_.a.get(), dy2.get(), p, ctx_);
    if (BN_is_zero(den.get())) return false;
    BN_mod_inverse(den.get(), den.get(), p, ctx_);
    BnPtr x2 = Mul(num.get(), den.get());
    ERR_set_mark();
    bool root = BN_mod_sqrt(x.get(), x2.get(), p, ctx_) != nullptr;
    ERR_pop_to_mark();
    if (!root) return false;
    BnPtr check = Mul(x.get(), x.get());
    if (BN_cmp(check.get(), x2.get()) != 0) return false;
    if (BN_is_odd(x.get()) != (parity != 0) && !BN_is_zero(x.get())) BN_sub(x.get(), p, x.get());
    *out = Point(x.get(), y);
    return true;
  }
  // h times a point from a random y, until that is not the identity
  EdPoint RandomPoint() {
    for (;;) {
      BnPtr y = RandomBelow(c_.p.get());
      EdPoint q;
      if (!FromY(y.get(), int(g_rng() & 1), &q)) continue;
      EdPoint r = Mul(c_.h.get(), q);
      if (!IsIdentity(r)) return r;
    }
  }
  // A point whose order is exactly h (h a power of two here), from n times a random point
  EdPoint Torsion() {
    BnPtr half = NewBn();
    BN_rshift1(half.get(), c_.h.get());
    for (;;) {
      BnPtr y = RandomBelow(c_.p.get());
      EdPoint q;
      if (!FromY(y.get(), 0, &q)) continue;
      EdPoint t = Mul(c_.n.get(), q);
      if (!IsIdentity(Mul(half.get(), t))) return t;
    }
  }

 private:
  BnPtr Mul(const BIGNUM* x, const BIGNUM* y) {
    BnPtr r = NewBn();
    BN_mod_mul(r.get(), x, y, c_.p.get(), ctx_);
    return r;
  }
  const Curve& c_;
  BN_CTX* ctx_;
};

// edwards25519 from RFC 8032, section 5.1: p = 2^255 - 19, a = -1, d = -121665 / 121666,
// G with y = 4 / 5 and x even, n = 2^252 + 27742317777372353535851937790883648493, h = 8
Curve* Edwards25519() {
  auto* c = new Curve;
  c->id = kCurveEd25519;
  c->edwards = true;
  BN_CTX* ctx = BN_CTX_new();
  BN_set_bit(c->p.get(), 255);
  BN_sub_word(c->p.get(), 19);
  BN_sub(c->a.get(), c->p.get(), BN_value_one());
  BnPtr num = NewBn(), den = NewBn();
  BN_set_word(num.get(), 121665);
  BN_sub(num.get(), c->p.get(), num.get());
  BN_set_word(den.get(), 121666);
  BN_mod_inverse(den.get(), den.get(), c->p.get(), ctx);
  BN_mod_mul(c->b.get(), num.get(), den.get(), c->p.get(), ctx);
  BnPtr low = NewBn();
  BIGNUM* low_raw = low.get();
  BN_dec2bn(&low_raw, "27742317777372353535851937790883648493");
  BN_set_bit(c->n.get(), 252);
  BN_add(c->n.get(), c->n.get(), low.get());
  BN_set_word(c->h.get(), 8);
  BN_set_word(num.get(), 4);
  BN_set_word(den.get(), 5);
  BN_mod_inverse(den.get(), den.get(), c->p.get(), ctx);
  BN_mod_mul(c->gy.get(), num.get(), den.get(), c->p.get(), ctx);
  c->wp = 4;
  c->wn = 4;
  BN_CTX_free(ctx);
  EdMath ed(*c);
  EdPoint g;
  Check(ed.FromY(c->gy.get(), 0, &g), "edwards25519 G from y = 4 / 5");
  BN_copy(c->gx.get(), g.first.get());
  g_curves[c->id] = c;
  return c;
}

// A loaded curve 2 x^2 + y^2 = 1 - 2 x^2 y^2 over p = 8 n - 1 with n and p prime and p of 64 wp
// bits. It is the Montgomery curve v^2 = u^3 + u, which is supersingular for p = 3 mod 4 with
// p + 1 = 8 n points, and with a = 2 a square and d = -2 not one (p = 7 mod 8) its addition is
// complete. The test checks n G = identity. a is neither 1 nor -1, so the general formulas run.
// Candidates are sieved by the odd primes below 1,000 before the primality tests.
Curve* LoadedEdwards(int words) {
  auto* c = new Curve;
  c->id = kCurveLoaded;
  c->edwards = true;
  BN_CTX* ctx = BN_CTX_new();
  auto sieved = [](const BIGNUM* value) {
    for (BN_ULONG q = 3; q < 1000; q += 2) {
      bool prime = true;
      for (BN_ULONG f = 3; f * f <= q; f += 2) prime = prime && (q % f != 0);
      if (prime && BN_mod_word(value, q) == 0) return false;
    }
    return true;
  };
  for (;;) {
    std::vector<unsigned char> bytes = RandomBytes(8 * words);
    bytes[0] = (bytes[0] & 0x0f) | 0x10;
    BN_bin2bn(bytes.data(), bytes.size(), c->n.get());
    if (!BN_is_odd(c->n.get())) continue;
    BN_lshift(c->p.get(), c->n.get(), 3);
    BN_sub_word(c->p.get(), 1);
    if (!sieved(c->n.get()) || !sieved(c->p.get())) continue;
    if (BN_check_prime(c->n.get(), ctx, nullptr) == 1 &&
        BN_check_prime(c->p.get(), ctx, nullptr) == 1) {
      break;
    }
  }
  BN_set_word(c->a.get(), 2);
  BN_sub(c->b.get(), c->p.get(), c->a.get());
  BN_set_word(c->h.get(), 8);
  c->wp = words;
  c->wn = words;
  BN_CTX_free(ctx);
  EdMath ed(*c);
  EdPoint g = ed.RandomPoint();
  BN_copy(c->gx.get(), g.first.get());
  BN_copy(c->gy.get(), g.second.get());
  Check(BN_num_bits(c->p.get()) == 64 * words, "loaded Edwards p has 64 wp bits");
  Check(ed.IsIdentity(ed.Mul(c->n.get(), g)), "loaded Edwards curve: n G is the identity");
  g_curves[c->id] = c;
  return c;
}

BnPtr FromLittleEndian(const unsigned char* bytes, size_t count) {
  BnPtr out = NewBn();
  BN_lebin2bn(bytes, count, out.get());
  return out;
}

// Point encoding of RFC 8032: y in little-endian order with the parity of x in the top bit
std::vector<unsigned char> Encode(const EdPoint& q) {
  std::vector<unsigned char> out(32);
  BN_bn2lebinpad(q.second.get(), out.data(), out.size());
  if (BN_is_odd(q.first.get())) out[31] |= 0x80;
  return out;
}

bool Decode(EdMath& ed, const std::vector<unsigned char>& bytes, EdPoint* out) {
  std::vector<unsigned char> y = bytes;
  int parity = y[31] >> 7;
  y[31] &= 0x7f;
  BnPtr yb = FromLittleEndian(y.data(), y.size());
  return ed.FromY(yb.get(), parity, out);
}

// SHA-512 of the pieces, read as a little-endian integer mod n
BnPtr HashModN(const Curve& c, const std::vector<std::vector<unsigned char>>& pieces) {
  EVP_MD_CTX* md = EVP_MD_CTX_new();
  EVP_DigestInit_ex(md, EVP_sha512(), nullptr);
  for (const auto& piece : pieces) EVP_DigestUpdate(md, piece.data(), piece.size());
  unsigned char digest[64];
  unsigned int length = 0;
  EVP_DigestFinal_ex(md, digest, &length);
  EVP_MD_CTX_free(md);
  BnPtr k = FromLittleEndian(digest, 64);
  BN_CTX* ctx = BN_CTX_new();
  BN_nnmod(k.get(), k.get(), c.n.get(), ctx);
  BN_CTX_free(ctx);
  return k;
}

// The clamped secret scalar s of an Ed25519 seed or an X25519 private key, and d = s / h
BnPtr ClampedScalar(const unsigned char* bytes32) {
  std::vector<unsigned char> s(bytes32, bytes32 + 32);
  s[0] &= 248;
  s[31] &= 127;
  s[31] |= 64;
  return FromLittleEndian(s.data(), s.size());
}

BnPtr Ed25519Scalar(const std::vector<unsigned char>& seed) {
  unsigned char digest[64];
  unsigned int length = 0;
  EVP_Digest(seed.data(), seed.size(), digest, &length, EVP_sha512(), nullptr);
  return ClampedScalar(digest);
}

BnPtr DivideByCofactor(const Curve& c, const BIGNUM* s) {
  BnPtr d = NewBn();
  BN_CTX* ctx = BN_CTX_new();
  BN_div(d.get(), nullptr, s, c.h.get(), ctx);
  BN_nnmod(d.get(), d.get(), c.n.get(), ctx);
  BN_CTX_free(ctx);
  return d;
}

// What the interface specification gives for an Edwards secret job, from the BIGNUM law.
// ECDH, key load and key generation multiply by h before the scalar, and ECDH returns y alone.
int ExpectedEdwards(const Curve& c, int op, const BIGNUM* k, const BIGNUM* px, const BIGNUM* py,
                    Words* result) {
  EdMath ed(c);
  result->clear();
  EdPoint base = ed.Point(c.gx.get(), c.gy.get());
  if (px) {
    if (!ed.OnCurve(px, py)) return kPointInvalid;
    base = ed.Point(px, py);
  }
  if (op != kOpPointMul) {
    base = ed.Mul(c.h.get(), base);
    if (ed.IsIdentity(base)) return kPointInvalid;
  }
  if (BN_is_zero(k) || BN_cmp(k, c.n.get()) >= 0) return kScalarInvalid;
  EdPoint r = ed.Mul(k, base);
  if (ed.IsIdentity(r)) return kPointInvalid;
  Words x = ToWords(r.first.get(), c.wp), y = ToWords(r.second.get(), c.wp);
  if (op != kOpEcdh) result->insert(result->end(), x.begin(), x.end());
  result->insert(result->end(), y.begin(), y.end());
  return kOk;
}

Job EdwardsSecretJob(const Curve& c, int op, const BIGNUM* k, const BIGNUM* px, const BIGNUM* py) {
  if (op == kOpKeyLoad) return SecretJob(c, op, {k});
  if (op == kOpKeyGen) return SecretJob(c, op, {});
  return SecretJob(c, op, {px, py, k});
}

// One Edwards secret job against the BIGNUM law. Every job of one operation that ends OK must
// take the cycle count of the first one.
Words EdwardsCase(Harness& h, const Curve& c, const std::string& name, int op, const BIGNUM* k,
                  const BIGNUM* px, const BIGNUM* py, std::map<int, uint64_t>* cycles,
                  int expected_override = -1) {
  Words expected_result;
  int expected = ExpectedEdwards(c, op, k, px, py, &expected_result);
  if (expected_override >= 0) expected = expected_override;
  if (expected != kOk) expected_result.clear();
  Job job = EdwardsSecretJob(c, op, k, px, py);
  job.flags = (op == kOpKeyLoad || op == kOpKeyGen) ? 0x6 : 0;
  job.slot = 7;
  job.context = 2;
  job.key_generation = 0x17;
  h.ClearKeys();
  SecretOutcome res = RunSecret(h, job);
  char line[256];
  snprintf(line, sizeof line, "%s: status 0x%02x, expected 0x%02x, %llu cycles", name.c_str(),
           res.out.status, expected, (unsigned long long)res.out.cycles);
  printf("%s\n", line);
  Check(res.out.status == expected, line);
  if (op != kOpKeyGen) {
    Check(res.result == expected_result, name + ": result equals the Edwards law");
    if (res.result != expected_result && !res.result.empty()) {
      printf("  got      %s\n  expected %s\n", Hex(res.result).c_str(),
             Hex(expected_result).c_str());
    }
  }
  Check(res.out.result_words == int(res.result.size()), name + ": result word count");
  Check(res.zeroized, name + ": core zeroized");
  bool writer = op == kOpKeyLoad || op == kOpKeyGen;
  if (writer) {
    Check(h.key(7).committed == (res.out.status == kOk), name + ": slot committed only on OK");
  } else {
    Check(h.key(7).writes == 0 && !h.key(7).committed, name + ": no key slot write");
  }
  if (res.out.status == kOk && cycles) {
    auto it = cycles->find(op);
    if (it == cycles->end()) {
      (*cycles)[op] = res.out.cycles;
    } else {
      Check(it->second == res.out.cycles, name + ": same cycle count as the first job");
    }
  }
  return res.result;
}

// Point multiplication over scalars of several lengths, the rejected inputs, the identity, a
// point of order h and a point with a torsion component, ECDH with a small-order peer
void RunEdwardsSecretCommon(Harness& h, const Curve& c, const std::string& name,
                            std::map<int, uint64_t>* cycles) {
  EdMath ed(c);
  EdPoint pt = ed.RandomPoint();
  BnPtr one = NewBn(), zero = NewBn(), n_minus = NewBn(), short_k = NewBn(), bad = NewBn();
  BN_one(one.get());
  BN_zero(zero.get());
  BN_sub(n_minus.get(), c.n.get(), one.get());
  BnPtr random_k = RandomBelow(c.n.get());
  BN_rshift(short_k.get(), random_k.get(), BN_num_bits(c.n.get()) - 100);
  const BIGNUM* px = pt.first.get();
  const BIGNUM* py = pt.second.get();
  for (const auto& [label, k] : {std::pair<const char*, const BIGNUM*>{"1", one.get()},
                                 {"n-1", n_minus.get()},
                                 {"random", random_k.get()},
                                 {"100 bits", short_k.get()}}) {
    EdwardsCase(h, c, name + " kP, k = " + label, kOpPointMul, k, px, py, cycles);
  }
  EdwardsCase(h, c, name + " kP, k = 0", kOpPointMul, zero.get(), px, py, cycles);
  EdwardsCase(h, c, name + " kP, k = n", kOpPointMul, c.n.get(), px, py, cycles);
  BN_copy(bad.get(), py);
  BN_add_word(bad.get(), 1);
  EdwardsCase(h, c, name + " kP, P off the curve", kOpPointMul, random_k.get(), px, bad.get(),
              cycles);
  EdwardsCase(h, c, name + " kP, Py = p", kOpPointMul, random_k.get(), px, c.p.get(), cycles);
  EdPoint id = ed.Identity();
  EdwardsCase(h, c, name + " kP, P the identity", kOpPointMul, random_k.get(), id.first.get(),
              id.second.get(), cycles);
  EdPoint t = ed.Torsion();
  EdwardsCase(h, c, name + " kP, P of order h, k = h", kOpPointMul, c.h.get(), t.first.get(),
              t.second.get(), cycles);
  EdPoint mixed = ed.Add(pt, t);
  EdwardsCase(h, c, name + " kP, P with a torsion part", kOpPointMul, random_k.get(),
              mixed.first.get(), mixed.second.get(), cycles);

  // ECDH clears the cofactor before d: peers of order 2, 4 and h end POINT_INVALID
  BnPtr d = RandomBelow(c.n.get());
  EdwardsCase(h, c, name + " ECDH", kOpEcdh, d.get(), px, py, cycles);
  EdwardsCase(h, c, name + " ECDH, peer with a torsion part", kOpEcdh, d.get(),
              mixed.first.get(), mixed.second.get(), cycles);
  BnPtr half = NewBn();
  for (unsigned long order : {2ul, 4ul, BN_get_word(c.h.get())}) {
    BN_set_word(half.get(), BN_get_word(c.h.get()) / order);
    EdPoint small = ed.Mul(half.get(), t);
    Check(!ed.IsIdentity(small) && ed.IsIdentity(ed.MulWord(order, small)),
          name + ": peer of order " + std::to_string(order));
    EdwardsCase(h, c, name + " ECDH, peer of order " + std::to_string(order), kOpEcdh, d.get(),
                small.first.get(), small.second.get(), cycles);
  }
  EdwardsCase(h, c, name + " ECDH, peer the identity", kOpEcdh, d.get(), id.first.get(),
              id.second.get(), cycles);
  EdwardsCase(h, c, name + " ECDH, d = n", kOpEcdh, c.n.get(), px, py, cycles);
  BN_copy(bad.get(), py);
  BN_add_word(bad.get(), 1);
  EdwardsCase(h, c, name + " ECDH, Q off the curve", kOpEcdh, d.get(), px, bad.get(), cycles);
}

// Ed25519 and X25519 keys of OpenSSL through the core: key load of s / 8 gives OpenSSL's
// public key, and ECDH of s / 8 with a peer's u mapped to the Edwards curve gives OpenSSL's
// shared secret through u = (1 + y) / (1 - y)
void RunEd25519Keys(Harness& h, const Curve& c, std::map<int, uint64_t>* cycles) {
  EdMath ed(c);
  BN_CTX* ctx = BN_CTX_new();
  for (int round = 0; round < 2; round++) {
    std::vector<unsigned char> seed = RandomBytes(32);
    EVP_PKEY* key = EVP_PKEY_new_raw_private_key(EVP_PKEY_ED25519, nullptr, seed.data(), 32);
    std::vector<unsigned char> public_key(32);
    size_t length = 32;
    EVP_PKEY_get_raw_public_key(key, public_key.data(), &length);
    EVP_PKEY_free(key);
    BnPtr d = DivideByCofactor(c, Ed25519Scalar(seed).get());
    std::string tag = "edwards25519 key load of s / 8, seed " + std::to_string(round);
    Words result = EdwardsCase(h, c, tag, kOpKeyLoad, d.get(), nullptr, nullptr, cycles);
    if (result.size() == 8) {
      BnPtr x = NewBn(), y = NewBn();
      std::vector<unsigned char> bytes(64);
      for (int i = 0; i < 64; i++) bytes[i] = result[i / 8] >> (8 * (i % 8));
      EdPoint q{FromLittleEndian(bytes.data(), 32), FromLittleEndian(bytes.data() + 32, 32)};
      Check(Encode(q) == public_key, tag + ": point equals OpenSSL's Ed25519 public key");
    }
    Check(Words(h.key(7).words.begin(), h.key(7).words.begin() + 4) == ToWords(d.get(), 4),
          tag + ": slot holds d");
  }

  for (int round = 0; round < 2; round++) {
    std::vector<unsigned char> mine = RandomBytes(32), theirs = RandomBytes(32);
    EVP_PKEY* key = EVP_PKEY_new_raw_private_key(EVP_PKEY_X25519, nullptr, mine.data(), 32);
    EVP_PKEY* peer = EVP_PKEY_new_raw_private_key(EVP_PKEY_X25519, nullptr, theirs.data(), 32);
    std::vector<unsigned char> peer_u(32), shared(32);
    size_t length = 32;
    EVP_PKEY_get_raw_public_key(peer, peer_u.data(), &length);
    EVP_PKEY_CTX* derive = EVP_PKEY_CTX_new(key, nullptr);
    EVP_PKEY_derive_init(derive);
    EVP_PKEY_derive_set_peer(derive, peer);
    length = 32;
    EVP_PKEY_derive(derive, shared.data(), &length);
    EVP_PKEY_CTX_free(derive);
    EVP_PKEY_free(key);
    EVP_PKEY_free(peer);

    // The peer on the Edwards curve: y = (u - 1) / (u + 1), either x
    BnPtr u = FromLittleEndian(peer_u.data(), 32), y = NewBn(), den = NewBn();
    BN_copy(y.get(), u.get());
    BN_sub_word(y.get(), 1);
    BN_copy(den.get(), u.get());
    BN_add_word(den.get(), 1);
    BN_mod_inverse(den.get(), den.get(), c.p.get(), ctx);
    BN_mod_mul(y.get(), y.get(), den.get(), c.p.get(), ctx);
    EdPoint q;
    Check(ed.FromY(y.get(), 0, &q), "X25519 peer maps onto edwards25519");
    BnPtr d = DivideByCofactor(c, ClampedScalar(mine.data()).get());
    std::string tag = "edwards25519 ECDH of s / 8 against X25519, key " + std::to_string(round);
    Words result = EdwardsCase(h, c, tag, kOpEcdh, d.get(), q.first.get(), q.second.get(), cycles);
    if (result.size() == 4) {
      BnPtr ry = NewBn(), num = NewBn(), one = NewBn();
      BN_one(one.get());
      std::vector<unsigned char> bytes(32);
      for (int i = 0; i < 32; i++) bytes[i] = result[i / 8] >> (8 * (i % 8));
      ry = FromLittleEndian(bytes.data(), 32);
      BN_mod_add(num.get(), one.get(), ry.get(), c.p.get(), ctx);
      BN_mod_sub(den.get(), one.get(), ry.get(), c.p.get(), ctx);
      BN_mod_inverse(den.get(), den.get(), c.p.get(), ctx);
      BN_mod_mul(num.get(), num.get(), den.get(), c.p.get(), ctx);
      std::vector<unsigned char> engine_u(32);
      BN_bn2lebinpad(num.get(), engine_u.data(), 32);
      Check(engine_u == shared, tag + ": u = (1 + y) / (1 - y) equals OpenSSL's X25519 secret");
    }
  }
  BN_CTX_free(ctx);

  // ECDH with the key read from a slot, then from an empty slot
  EdPoint peer = ed.RandomPoint();
  BnPtr d = RandomBelow(c.n.get());
  for (bool filled : {true, false}) {
    h.ClearKeys();
    if (filled) {
      Words dw = ToWords(d.get(), c.wn);
      for (int i = 0; i < c.wn; i++) h.key(4).words[i] = dw[i];
      h.key(4).committed = true;
    }
    BnPtr none = NewBn();
    BN_zero(none.get());
    Job job = EdwardsSecretJob(c, kOpEcdh, none.get(), peer.first.get(), peer.second.get());
    job.operands.resize(2 * c.wp);
    job.flags = 0x1;
    job.slot = 4;
    job.context = 3;
    SecretOutcome res = RunSecret(h, job);
    Words expected;
    ExpectedEdwards(c, kOpEcdh, d.get(), peer.first.get(), peer.second.get(), &expected);
    std::string tag = std::string("edwards25519 ECDH, ") + (filled ? "key in slot" : "empty slot");
    printf("%s: status 0x%02x, %llu cycles\n", tag.c_str(), res.out.status,
           (unsigned long long)res.out.cycles);
    Check(res.out.status == (filled ? kOk : kKeyPolicy), tag + ": status");
    Check(filled ? res.result == expected : res.result.empty(), tag + ": result");
    Check(filled ? h.key_reads() == c.wn : h.key_reads() >= 1, tag + ": key reads");
    Check(h.key_read_usage() == 2, tag + ": reads ask for ECDH use");
    Check(res.zeroized, tag + ": core zeroized");
  }

  // Key generation: the slot key lies in [1, n - 1] and the point is h d G
  for (int round = 0; round < 2; round++) {
    h.ClearKeys();
    Job job = EdwardsSecretJob(c, kOpKeyGen, nullptr, nullptr, nullptr);
    job.flags = 0x2;
    job.slot = 9;
    job.context = 1;
    SecretOutcome res = RunSecret(h, job);
    std::string tag = "edwards25519 key generation " + std::to_string(round);
    printf("%s: status 0x%02x, %llu cycles\n", tag.c_str(), res.out.status,
           (unsigned long long)res.out.cycles);
    Check(res.out.status == kOk && h.key(9).committed, tag + ": OK and committed");
    BnPtr d = NewBn();
    std::vector<unsigned char> bytes(32);
    for (int i = 0; i < 32; i++) bytes[i] = h.key(9).words[i / 8] >> (8 * (i % 8));
    d = FromLittleEndian(bytes.data(), 32);
    Check(!BN_is_zero(d.get()) && BN_cmp(d.get(), c.n.get()) < 0, tag + ": d in [1, n - 1]");
    Words expected;
    ExpectedEdwards(c, kOpKeyGen, d.get(), nullptr, nullptr, &expected);
    Check(res.result == expected, tag + ": point is h d G");
    Check(res.zeroized, tag + ": core zeroized");
  }
}

// EdDSA signatures. The expected verdict comes from the BIGNUM law on the staged values, and on
// edwards25519 OpenSSL's Ed25519 verdict must agree with the cofactorless one.
struct EdSignature {
  EdPoint r, a;
  BnPtr s = NewBn(), k = NewBn();
  std::vector<unsigned char> message;
  std::vector<unsigned char> encoded;
};

int ExpectedEddsa(const Curve& c, const EdSignature& sig, bool cofactored) {
  EdMath ed(c);
  if (!ed.OnCurve(sig.a.first.get(), sig.a.second.get())) return kPointInvalid;
  if (BN_cmp(sig.s.get(), c.n.get()) >= 0 || BN_cmp(sig.k.get(), c.n.get()) >= 0) {
    return kSigInvalid;
  }
  if (!ed.OnCurve(sig.r.first.get(), sig.r.second.get())) return kSigInvalid;
  EdPoint g = ed.Point(c.gx.get(), c.gy.get());
  EdPoint sum = ed.Add(ed.Mul(sig.s.get(), g), ed.Negate(ed.Mul(sig.k.get(), sig.a)));
  if (!cofactored) return ed.Equal(sum, sig.r) ? kOk : kSigInvalid;
  return ed.IsIdentity(ed.Mul(c.h.get(), ed.Add(sum, ed.Negate(sig.r)))) ? kOk : kSigInvalid;
}

// A signature S = r + k a with k = H(R, A, M) mod n, made here so that R or A can carry a
// torsion part; with no torsion it is a valid Ed25519 signature for OpenSSL
EdSignature SignEdwards(const Curve& c, const BIGNUM* secret, const EdPoint* r_torsion,
                        const EdPoint* a_torsion) {
  EdMath ed(c);
  EdSignature sig;
  EdPoint g = ed.Point(c.gx.get(), c.gy.get());
  BnPtr nonce = RandomBelow(c.n.get());
  sig.r = ed.Mul(nonce.get(), g);
  sig.a = ed.Mul(secret, g);
  if (r_torsion) sig.r = ed.Add(sig.r, *r_torsion);
  if (a_torsion) sig.a = ed.Add(sig.a, *a_torsion);
  sig.message = RandomBytes(40);
  sig.k = HashModN(c, {Encode(sig.r), Encode(sig.a), sig.message});
  BN_CTX* ctx = BN_CTX_new();
  BN_mod_mul(sig.s.get(), sig.k.get(), secret, c.n.get(), ctx);
  BN_mod_add(sig.s.get(), sig.s.get(), nonce.get(), c.n.get(), ctx);
  BN_CTX_free(ctx);
  return sig;
}

Job EddsaJob(const Curve& c, const EdSignature& sig, bool cofactored) {
  Job job;
  job.op = kOpEddsaVerify;
  job.curve = c.id;
  job.raw = true;
  job.flags = cofactored ? 0x8 : 0;
  for (const BIGNUM* value : {sig.k.get(), sig.s.get()}) {
    Words w = ToWords(value, c.wn);
    job.operands.insert(job.operands.end(), w.begin(), w.end());
  }
  for (const BIGNUM* value : {sig.r.first.get(), sig.r.second.get(), sig.a.first.get(),
                              sig.a.second.get()}) {
    Words w = ToWords(value, c.wp);
    job.operands.insert(job.operands.end(), w.begin(), w.end());
  }
  return job;
}

void EddsaCase(Harness& h, const Curve& c, const std::string& name, const EdSignature& sig,
               int openssl = -1, uint64_t* cycles = nullptr) {
  for (bool cofactored : {false, true}) {
    int expected = ExpectedEddsa(c, sig, cofactored);
    std::string tag = name + (cofactored ? ", cofactored" : ", cofactorless");
    if (openssl >= 0 && !cofactored) {
      Check(expected == openssl, tag + ": the Edwards law agrees with OpenSSL's Ed25519 verdict");
    }
    Outcome out = RunJob(h, EddsaJob(c, sig, cofactored));
    char line[256];
    snprintf(line, sizeof line, "%s: status 0x%02x, expected 0x%02x, %llu cycles", tag.c_str(),
             out.status, expected, (unsigned long long)out.cycles);
    printf("%s\n", line);
    Check(out.status == expected, line);
    Check(out.result_words == 0, tag + ": no result words");
    if (cycles && !cofactored) *cycles = out.cycles;
  }
}

int OpenSslEd25519Verify(const std::vector<unsigned char>& public_key,
                         const std::vector<unsigned char>& signature,
                         const std::vector<unsigned char>& message) {
  EVP_PKEY* key = EVP_PKEY_new_raw_public_key(EVP_PKEY_ED25519, nullptr, public_key.data(), 32);
  if (!key) return kPointInvalid;
  EVP_MD_CTX* md = EVP_MD_CTX_new();
  EVP_DigestVerifyInit(md, nullptr, nullptr, nullptr, key);
  int verdict = EVP_DigestVerify(md, signature.data(), signature.size(), message.data(),
                                 message.size());
  EVP_MD_CTX_free(md);
  EVP_PKEY_free(key);
  return verdict == 1 ? kOk : kSigInvalid;
}

// OpenSSL's Ed25519 signatures, honest and tampered, then signatures with torsion on R and A
void RunEd25519Verify(Harness& h, const Curve& c, uint64_t* cycles) {
  EdMath ed(c);
  for (int round = 0; round < 2; round++) {
    std::vector<unsigned char> seed = RandomBytes(32), message = RandomBytes(24 + 16 * round);
    EVP_PKEY* key = EVP_PKEY_new_raw_private_key(EVP_PKEY_ED25519, nullptr, seed.data(), 32);
    std::vector<unsigned char> public_key(32), signature(64);
    size_t length = 32;
    EVP_PKEY_get_raw_public_key(key, public_key.data(), &length);
    EVP_MD_CTX* md = EVP_MD_CTX_new();
    EVP_DigestSignInit(md, nullptr, nullptr, nullptr, key);
    length = 64;
    EVP_DigestSign(md, signature.data(), &length, message.data(), message.size());
    EVP_MD_CTX_free(md);
    EVP_PKEY_free(key);

    EdSignature sig;
    std::vector<unsigned char> r_bytes(signature.begin(), signature.begin() + 32);
    Check(Decode(ed, r_bytes, &sig.r) && Decode(ed, public_key, &sig.a),
          "OpenSSL's R and A decode onto edwards25519");
    sig.s = FromLittleEndian(signature.data() + 32, 32);
    sig.k = HashModN(c, {r_bytes, public_key, message});
    std::string tag = "edwards25519 EdDSA, OpenSSL signature " + std::to_string(round);
    EddsaCase(h, c, tag, sig, OpenSslEd25519Verify(public_key, signature, message),
              round == 0 ? cycles : nullptr);

    // Tampered message, S + 1, S = n, k = n
    std::vector<unsigned char> other = message;
    other[0] ^= 0x01;
    EdSignature bad;
    bad.r = ed.Point(sig.r.first.get(), sig.r.second.get());
    bad.a = ed.Point(sig.a.first.get(), sig.a.second.get());
    bad.k = HashModN(c, {r_bytes, public_key, other});
    BN_copy(bad.s.get(), sig.s.get());
    EddsaCase(h, c, tag + ", tampered message", bad,
              OpenSslEd25519Verify(public_key, signature, other));
    if (round == 0) {
      bad.k = HashModN(c, {r_bytes, public_key, message});
      BN_add_word(bad.s.get(), 1);
      EddsaCase(h, c, tag + ", S + 1", bad);
      BN_copy(bad.s.get(), c.n.get());
      EddsaCase(h, c, tag + ", S = n", bad);
      BN_copy(bad.s.get(), sig.s.get());
      BN_copy(bad.k.get(), c.n.get());
      EddsaCase(h, c, tag + ", k = n", bad);
      bad.k = HashModN(c, {r_bytes, public_key, message});
      BN_add_word(bad.r.second.get(), 1);
      EddsaCase(h, c, tag + ", R off the curve", bad);
      bad.r = ed.Point(sig.r.first.get(), sig.r.second.get());
      BN_add(bad.a.first.get(), sig.a.first.get(), c.p.get());
      EddsaCase(h, c, tag + ", Ax + p", bad);
      bad.a = ed.Point(sig.a.first.get(), sig.a.second.get());
      BN_add_word(bad.a.second.get(), 1);
      EddsaCase(h, c, tag + ", A off the curve", bad);
      bad.a = ed.Point(sig.a.first.get(), sig.a.second.get());
      BN_copy(bad.r.first.get(), c.p.get());
      EddsaCase(h, c, tag + ", Rx = p", bad);
      bad.r = ed.Point(sig.r.first.get(), sig.r.second.get());
      bad.a = ed.Add(sig.a, ed.Point(c.gx.get(), c.gy.get()));
      EddsaCase(h, c, tag + ", other A", bad);
    }
  }

  // Torsion on R: cofactorless rejects and cofactored accepts. Torsion on A: the same unless
  // k is a multiple of h.
  BnPtr secret = RandomBelow(c.n.get());
  EdPoint t = ed.Torsion();
  EdSignature honest = SignEdwards(c, secret.get(), nullptr, nullptr);
  std::vector<unsigned char> encoded = Encode(honest.r);
  std::vector<unsigned char> s_bytes(32);
  BN_bn2lebinpad(honest.s.get(), s_bytes.data(), 32);
  encoded.insert(encoded.end(), s_bytes.begin(), s_bytes.end());
  EddsaCase(h, c, "edwards25519 EdDSA, signed here", honest,
            OpenSslEd25519Verify(Encode(honest.a), encoded, honest.message));
  EddsaCase(h, c, "edwards25519 EdDSA, R with a torsion part",
            SignEdwards(c, secret.get(), &t, nullptr));
  EddsaCase(h, c, "edwards25519 EdDSA, A with a torsion part",
            SignEdwards(c, secret.get(), nullptr, &t));
}

// Loaded two-word curve: Euler's criterion and the other Edwards table rules, the secret
// operations and EdDSA verification with the general formulas
void RunLoadedEdwards(Harness& h) {
  Curve* c = LoadedEdwards(2);
  std::map<int, uint64_t> cycles;
  RunEdwardsSecretCommon(h, *c, "loaded Edwards", &cycles);
  EdMath ed(*c);
  BnPtr secret = RandomBelow(c->n.get());
  EdPoint t = ed.Torsion();
  EddsaCase(h, *c, "loaded Edwards EdDSA, valid", SignEdwards(*c, secret.get(), nullptr, nullptr));
  EdSignature bad = SignEdwards(*c, secret.get(), nullptr, nullptr);
  BN_add_word(bad.k.get(), 1);
  EddsaCase(h, *c, "loaded Edwards EdDSA, k + 1", bad);
  EddsaCase(h, *c, "loaded Edwards EdDSA, R with a torsion part",
            SignEdwards(*c, secret.get(), &t, nullptr));

  // Tables that break one rule each: d a square (d = 1 / 2), a = d = -2, and a not a square
  // (a = -2 with d = -1)
  BnPtr d_keep = NewBn(), a_keep = NewBn(), one = NewBn();
  BN_copy(d_keep.get(), c->b.get());
  BN_copy(a_keep.get(), c->a.get());
  BN_one(one.get());
  BnPtr k = RandomBelow(c->n.get());
  EdPoint pt = ed.RandomPoint();
  BN_CTX* ctx = BN_CTX_new();
  BN_mod_inverse(c->b.get(), c->a.get(), c->p.get(), ctx);
  EdwardsCase(h, *c, "loaded Edwards, d a square", kOpPointMul, k.get(), pt.first.get(),
              pt.second.get(), nullptr, kCurveInvalid);
  BN_copy(c->b.get(), d_keep.get());
  BN_copy(c->a.get(), d_keep.get());
  EdwardsCase(h, *c, "loaded Edwards, a = d", kOpPointMul, k.get(), pt.first.get(),
              pt.second.get(), nullptr, kCurveInvalid);
  BN_sub(c->b.get(), c->p.get(), one.get());
  EdwardsCase(h, *c, "loaded Edwards, a not a square", kOpPointMul, k.get(), pt.first.get(),
              pt.second.get(), nullptr, kCurveInvalid);
  BN_copy(c->a.get(), a_keep.get());
  BN_copy(c->b.get(), d_keep.get());
  BN_CTX_free(ctx);
  for (const auto& [op, count] : cycles) {
    printf("loaded Edwards operation 0x%02x, dispatch to done: %llu cycles\n", op,
           (unsigned long long)count);
  }
}


// Parity flips in the controller, the sequencer and the check unit during an Edwards job give
// FAULT, no result and a zeroized core, and an entropy failure ends a secret one
void EdwardsFault(Harness& h, const std::string& tag, const Job& job, int site, uint64_t when,
                  bool entropy) {
  int bank = g_bank;
  g_bank ^= 1;
  h.ClearKeys();
  h.Stage(bank, job);
  h.Dispatch(bank);
  auto* top = h.top();
  Outcome out = h.WaitDone([&](uint64_t cycle) {
    if (entropy) {
      top->entropy_fail_i = (cycle >= when && cycle < when + 3);
    } else if (cycle == when) {
      h.FlipParity(site);
    }
  });
  top->entropy_fail_i = 0;
  int expected = entropy ? kEntropyFail : kFault;
  printf("%s: status 0x%02x\n", tag.c_str(), out.status);
  Check(out.status == expected, tag + (entropy ? " gives ENTROPY_FAIL" : " gives FAULT"));
  Check(out.result_words == 0, tag + " writes no result");
  Check(!h.key(7).committed, tag + " commits no slot");
  Check(h.CoreZeroized(), tag + " zeroizes the core");
  h.Release(bank);
  Check(h.WaitBankFree(bank), tag + " bank free after release");
}

void RunEdwardsFaults(Harness& h, const Curve& c) {
  EdMath ed(c);
  EdPoint pt = ed.RandomPoint();
  BnPtr d = RandomBelow(c.n.get());
  Job ecdh = EdwardsSecretJob(c, kOpEcdh, d.get(), pt.first.get(), pt.second.get());
  Job load = EdwardsSecretJob(c, kOpKeyLoad, d.get(), nullptr, nullptr);
  load.flags = 0x6;
  load.slot = 7;
  BnPtr secret = RandomBelow(c.n.get());
  Job verify = EddsaJob(c, SignEdwards(c, secret.get(), nullptr, nullptr), true);
  // The cofactor ladder runs from about cycle 400 and the main ladder from about 4,000
  EdwardsFault(h, "edwards25519 ECDH, controller parity flip in the cofactor ladder", ecdh, 0,
               900, false);
  EdwardsFault(h, "edwards25519 ECDH, sequencer parity flip in the ladder", ecdh, 1, 30000,
               false);
  EdwardsFault(h, "edwards25519 key load, check unit parity flip in the ladder", load, 2, 20000,
               false);
  EdwardsFault(h, "edwards25519 key load, entropy failure in the ladder", load, 0, 15000, true);
  EdwardsFault(h, "edwards25519 EdDSA, sequencer parity flip in the joint multiplication",
               verify, 1, 10000, false);
  EddsaCase(h, c, "edwards25519 EdDSA after the faults",
            SignEdwards(c, secret.get(), nullptr, nullptr));
}

// A nine-word curve, whose EdDSA operand block of 54 words runs past the operand area into the
// result area of the staging bank
void RunLoadedEdwardsNine(Harness& h) {
  Curve* c = LoadedEdwards(9);
  g_timeout = 3000000;
  EdMath ed(*c);
  BnPtr secret = RandomBelow(c->n.get());
  EdPoint t = ed.Torsion();
  EdSignature sig = SignEdwards(*c, secret.get(), nullptr, nullptr);
  uint64_t cycles = 0;
  EddsaCase(h, *c, "nine-word Edwards EdDSA, valid", sig, -1, &cycles);
  BN_add_word(sig.s.get(), 1);
  Outcome out = RunJob(h, EddsaJob(*c, sig, false));
  printf("nine-word Edwards EdDSA, S + 1, cofactorless: status 0x%02x\n", out.status);
  Check(out.status == kSigInvalid, "nine-word Edwards EdDSA, S + 1 gives SIG_INVALID");
  out = RunJob(h, EddsaJob(*c, SignEdwards(*c, secret.get(), &t, nullptr), true));
  printf("nine-word Edwards EdDSA, R with a torsion part, cofactored: status 0x%02x\n",
         out.status);
  Check(out.status == kOk, "nine-word Edwards EdDSA, R with a torsion part, cofactored, gives OK");
  printf("nine-word Edwards EdDSA verification, dispatch to done: %llu cycles\n",
         (unsigned long long)cycles);
}

void RunEd25519Secret(Harness& h, const Curve& c) {
  std::map<int, uint64_t> cycles;
  RunEdwardsSecretCommon(h, c, "edwards25519", &cycles);
  RunEd25519Keys(h, c, &cycles);
  RunEdwardsFaults(h, c);
  for (const auto& [op, count] : cycles) {
    printf("edwards25519 operation 0x%02x, dispatch to done: %llu cycles\n", op,
           (unsigned long long)count);
  }
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Curve* p256 = LoadCurve(kCurveP256, NID_X9_62_prime256v1);
  Curve* p224 = LoadCurve(kCurveP224, NID_secp224r1);

  Harness h;
  h.Reset();
  Check(h.top()->bank_free_o == 3, "both banks free after the reset clear");

  // The suite is split in two parts, so that two runs share one build
  std::string part = Verilated::commandArgsPlusMatch("part=");
  if (part == "+part=p256") {
    uint64_t cycles = 0;
    RunCurve(h, *p256, "P-256", {32, 20, 66}, &cycles);
    printf("P-256 verification, dispatch to done: %llu cycles (target 80000 per job with DMA)\n",
           (unsigned long long)cycles);
    Check(cycles > 0 && cycles < 80000, "P-256 verification within 80000 cycles");
  } else if (part == "+part=worst") {
    // u1 = e / s and u2 = r / s with s = 1 and e = r = 2^255 - 1, so every bit pair below the
    // top one is 3 and the joint multiplication adds in 255 of its 256 slots
    BnPtr value = NewBn(), one = NewBn();
    BN_set_bit(value.get(), 255);
    BN_sub_word(value.get(), 1);
    BN_one(one.get());
    std::vector<unsigned char> digest(32);
    BN_bn2binpad(value.get(), digest.data(), digest.size());
    Signed key = SignRandom(*p256, 32);
    uint64_t cycles = 0;
    VerifyCase(h, *p256, "P-256 worst case, 255 additions", digest, value.get(), one.get(),
               key.qx.get(), key.qy.get(), &cycles);
    printf("P-256 verification, worst case, dispatch to done: %llu cycles (target 80000 per "
           "job with DMA)\n",
           (unsigned long long)cycles);
    Check(cycles > 0 && cycles < 80000, "P-256 worst-case verification within 80000 cycles");
  } else if (part == "+part=p224") {
    uint64_t cycles = 0;
    RunCurve(h, *p224, "P-224", {32, 48}, &cycles);
    printf("P-224 verification, dispatch to done: %llu cycles\n", (unsigned long long)cycles);
    RunFaults(h, *p256);
    RunKill(h, *p256);
    RunQueuedKill(h, *p256);
    RunBackToBack(h, *p224);
    RunResetMidJob(h, *p256);
    RunTableMismatch(h, *p224);
    RunUnbuilt(h, *p256);
    RunWithdrawnWrite(h, *p224, Drop::kNone);
    Curve* b233 = LoadCurve(kCurveB233, NID_sect233r1);
    RunLastKills(h, *p224, *b233);
    RunLastFailures(h, *b233);
  } else if (part == "+part=drop-write") {
    RunWithdrawnWrite(h, *p224, Drop::kWriteAgain);
  } else if (part == "+part=drop-dispatch") {
    RunWithdrawnWrite(h, *p224, Drop::kDispatch);
  } else if (part == "+part=entropy-header") {
    RunHeaderFailures(h, *LoadCurve(kCurveB233, NID_sect233r1));
  } else if (part == "+part=secret-p256") {
    RunSecretCurve(h, *p256, "P-256");
  } else if (part == "+part=secret-p224") {
    RunSecretCurve(h, *p224, "P-224");
  } else if (part == "+part=verify-b233") {
    uint64_t cycles = 0;
    RunCurve(h, *LoadCurve(kCurveB233, NID_sect233r1), "B-233", {32, 20}, &cycles);
    printf("B-233 verification, dispatch to done: %llu cycles\n", (unsigned long long)cycles);
  } else if (part == "+part=secret-b233") {
    RunSecretCurve(h, *LoadCurve(kCurveB233, NID_sect233r1), "B-233");
  } else if (part == "+part=secret-b283") {
    RunSecretCurve(h, *LoadCurve(kCurveB283, NID_sect283r1), "B-283");
  } else if (part == "+part=secret-ed25519") {
    RunEd25519Secret(h, *Edwards25519());
  } else if (part == "+part=verify-ed25519") {
    uint64_t cycles = 0;
    RunEd25519Verify(h, *Edwards25519(), &cycles);
    printf("edwards25519 EdDSA verification, dispatch to done: %llu cycles\n",
           (unsigned long long)cycles);
  } else if (part == "+part=edwards-loaded") {
    RunLoadedEdwards(h);
  } else if (part == "+part=edwards-loaded9") {
    RunLoadedEdwardsNine(h);
  } else {
    Check(false, "part given as +part=p256, +part=p224, +part=worst or +part=secret-<curve>");
  }

#if VM_COVERAGE
  Verilated::threadContextp()->coveragep()->write();
#endif
  printf("%d passed, %d failed\n", g_passed, g_failed);
  return g_failed == 0 ? 0 : 1;
}
