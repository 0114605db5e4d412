// Core testbench: ECDSA verification jobs staged, dispatched and checked against OpenSSL
#include <openssl/bn.h>
#include <openssl/ec.h>
#include <openssl/ecdsa.h>
#include <openssl/obj_mac.h>

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <memory>
#include <random>
#include <string>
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
  kPointInvalid = 0x07,
  kFault = 0x0a,
  kAborted = 0x0b,
};
constexpr int kOpVerify = 0x02;
constexpr int kOpPointMul = 0x06;
constexpr int kCurveP256 = 1;
constexpr int kCurveP224 = 2;
constexpr int kCurveB233 = 3;
constexpr int kStageCurve = 4;
constexpr int kStageOperand = 60;
constexpr uint64_t kTimeout = 400000;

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

  BN_CTX_free(ctx);
  g_curves[id] = curve;
  return curve;
}

}  // namespace

namespace {

// One verification job as the staging bank holds it
struct Job {
  int op = kOpVerify;
  int curve = kCurveP256;
  int digest_bits = 256;
  Words digest;
  Words r, s, qx, qy;
  int corrupt_table_word = -1;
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

  void Tick() {
    top_->clk_i = 0;
    top_->eval();
    top_->clk_i = 1;
    top_->eval();
    cycle_++;
  }

  void Idle() {
    top_->stage_wr_valid_i = 0;
    top_->stage_rd_valid_i = 0;
    top_->dispatch_valid_i = 0;
    top_->kill_valid_i = 0;
    top_->done_ready_i = 0;
    top_->release_valid_i = 0;
  }

  void StageWrite(int bank, int addr, uint64_t data) {
    top_->stage_wr_valid_i = 1;
    top_->stage_wr_bank_i = bank;
    top_->stage_wr_addr_i = addr;
    top_->stage_wr_data_i = data;
    for (;;) {
      top_->eval();
      bool ready = top_->stage_wr_ready_o;
      Tick();
      if (ready) break;
    }
    top_->stage_wr_valid_i = 0;
  }

  uint64_t StageRead(int bank, int addr) {
    top_->stage_rd_valid_i = 1;
    top_->stage_rd_bank_i = bank;
    top_->stage_rd_addr_i = addr;
    for (;;) {
      top_->eval();
      bool ready = top_->stage_rd_ready_o;
      Tick();
      if (ready) break;
    }
    top_->stage_rd_valid_i = 0;
    top_->eval();
    if (!top_->stage_rd_data_valid_o) {
      fprintf(stderr, "stage read data not valid\n");
      return ~0ull;
    }
    return top_->stage_rd_data_o;
  }

  void Stage(int bank, const Job& job) {
    const Curve& c = *g_curves.at(job.curve == kCurveB233 ? kCurveP256 : job.curve);
    int wd = (job.digest_bits + 63) / 64;
    uint64_t job_word = uint64_t(job.op) | uint64_t(job.curve) << 8 |
                        uint64_t(job.digest_bits) << 48;
    uint64_t size_word = uint64_t(c.wp) << 8 | uint64_t(c.wn) << 12 | uint64_t(wd) << 16;
    StageWrite(bank, 0, job_word);
    StageWrite(bank, 1, size_word);
    Words table;
    table.push_back(uint64_t(c.wp) << 8 | uint64_t(c.wn) << 12);
    for (const BIGNUM* x : {c.p.get(), c.a.get(), c.b.get(), c.gx.get(), c.gy.get()}) {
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
    for (size_t i = 0; i < operands.size(); i++) StageWrite(bank, kStageOperand + i, operands[i]);
  }

  void Dispatch(int bank) {
    top_->dispatch_valid_i = 1;
    top_->dispatch_bank_i = bank;
    for (;;) {
      top_->eval();
      bool ready = top_->dispatch_ready_o;
      Tick();
      if (ready) break;
    }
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
      if (cycle_ - start > kTimeout) {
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
    for (;;) {
      top_->eval();
      bool ready = top_->release_ready_o;
      Tick();
      if (ready) break;
    }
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
    } else {
      root->tb_core__DOT__u_core__DOT__u_proto__DOT__u_stage__DOT__bank_parity_q ^= 1;
    }
  }

  uint64_t cycle() const { return cycle_; }
  Vtb_core* top() { return top_.get(); }

 private:
  std::unique_ptr<Vtb_core> top_;
  uint64_t cycle_ = 0;
};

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
  job.op = kOpPointMul;
  Outcome out = RunJob(h, job);
  Check(out.status == kBadDescriptor, "operation not built gives BAD_DESCRIPTOR");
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
  } else {
    Check(false, "part given as +part=p256, +part=p224 or +part=worst");
  }

  printf("%d passed, %d failed\n", g_passed, g_failed);
  return g_failed == 0 ? 0 : 1;
}
