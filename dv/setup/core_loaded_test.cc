// Core-level jobs on loaded curve tables: OpenSSL signatures verified on tables staged from
// OpenSSL's curves, and tables that break an acceptance rule
#include <openssl/bn.h>
#include <openssl/ec.h>
#include <openssl/ecdsa.h>
#include <openssl/objects.h>

#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_core.h"
#include "verilated.h"

namespace {

constexpr int kStageCurve = 4;
constexpr int kStageOperand = 60;
constexpr uint64_t kTimeout = 2000000;
constexpr int kOpVerify = 0x02;
constexpr int kStatusOk = 0x00;
constexpr int kStatusSigInvalid = 0x01;
constexpr int kStatusCurveInvalid = 0x03;

using Words = std::vector<uint64_t>;
using Bn = std::unique_ptr<BIGNUM, decltype(&BN_free)>;

Bn bn() { return Bn(BN_new(), BN_free); }

std::unique_ptr<Vtb_core> top;
BN_CTX *ctx;
std::mt19937_64 rng(0x5e7a9);
uint64_t cycle = 0;
int passed = 0;
int failed = 0;

void check(bool condition, const std::string &what) {
  if (condition) {
    passed++;
  } else {
    failed++;
    std::printf("FAIL %s\n", what.c_str());
  }
}

Words words_of(const BIGNUM *x, int count) {
  std::vector<unsigned char> bytes(8 * count);
  BN_bn2lebinpad(x, bytes.data(), bytes.size());
  Words out(count);
  for (int w = 0; w < count; w++) {
    for (int b = 7; b >= 0; b--) out[w] = out[w] << 8 | bytes[8 * w + b];
  }
  return out;
}

void tick() {
  top->clk_i = 0;
  top->eval();
  top->clk_i = 1;
  top->eval();
  cycle++;
}

template <typename Valid, typename Ready>
void handshake(Valid valid, Ready ready) {
  *valid = 1;
  for (;;) {
    top->eval();
    bool taken = ready();
    tick();
    if (taken) break;
  }
  *valid = 0;
}

void stage_write(int bank, int addr, uint64_t data) {
  top->stage_wr_bank_i = bank;
  top->stage_wr_addr_i = addr;
  top->stage_wr_data_i = data;
  handshake(&top->stage_wr_valid_i, [] { return top->stage_wr_ready_o; });
}

void reset() {
  top->stage_wr_valid_i = 0;
  top->stage_rd_valid_i = 0;
  top->dispatch_valid_i = 0;
  top->kill_valid_i = 0;
  top->done_ready_i = 0;
  top->release_valid_i = 0;
  top->key_req_ready_i = 1;
  top->key_rsp_valid_i = 0;
  top->key_rsp_denied_i = 0;
  top->key_rsp_stale_i = 0;
  top->rng_valid_i = 0;
  top->entropy_fail_i = 0;
  top->rst_ni = 0;
  for (int i = 0; i < 4; i++) tick();
  top->rst_ni = 1;
  for (int i = 0; i < 400 && top->bank_free_o != 3; i++) tick();
}

struct Curve {
  std::string name;
  EC_GROUP *group = nullptr;
  int wp = 0, wn = 0;
  Bn p = bn(), a = bn(), b = bn(), gx = bn(), gy = bn(), n = bn(), h = bn();
};

Curve load(const char *name) {
  Curve c;
  c.name = name;
  c.group = EC_GROUP_new_by_curve_name(OBJ_sn2nid(name));
  EC_GROUP_get_curve(c.group, c.p.get(), c.a.get(), c.b.get(), ctx);
  EC_POINT_get_affine_coordinates(c.group, EC_GROUP_get0_generator(c.group), c.gx.get(),
                                  c.gy.get(), ctx);
  BN_copy(c.n.get(), EC_GROUP_get0_order(c.group));
  BN_copy(c.h.get(), EC_GROUP_get0_cofactor(c.group));
  c.wp = (BN_num_bits(c.p.get()) + 63) / 64;
  c.wn = (BN_num_bits(c.n.get()) + 63) / 64;
  return c;
}

Words table_of(const Curve &c) {
  Words table{uint64_t(c.wp) << 8 | uint64_t(c.wn) << 12};
  for (const BIGNUM *x : {c.p.get(), c.a.get(), c.b.get(), c.gx.get(), c.gy.get()}) {
    Words w = words_of(x, c.wp);
    table.insert(table.end(), w.begin(), w.end());
  }
  Words n = words_of(c.n.get(), c.wn);
  table.insert(table.end(), n.begin(), n.end());
  table.push_back(BN_get_word(c.h.get()));
  return table;
}

struct Outcome {
  int status = -1;
  uint64_t cycles = 0;
};

// One verification job in bank 0, through done and the release clear
Outcome run_verify(const Curve &c, const Words &table, const std::vector<unsigned char> &digest,
                   const BIGNUM *r, const BIGNUM *s, const BIGNUM *qx, const BIGNUM *qy) {
  int digest_bits = 8 * digest.size();
  int wd = (digest_bits + 63) / 64;
  stage_write(0, 0, uint64_t(kOpVerify) | uint64_t(digest_bits) << 48);
  stage_write(0, 1, uint64_t(c.wp) << 8 | uint64_t(c.wn) << 12 | uint64_t(wd) << 16);
  for (size_t i = 0; i < table.size(); i++) stage_write(0, kStageCurve + i, table[i]);
  Bn d = bn();
  BN_bin2bn(digest.data(), digest.size(), d.get());
  Words operands = words_of(d.get(), wd);
  for (auto [x, count] : {std::pair{r, c.wn}, {s, c.wn}, {qx, c.wp}, {qy, c.wp}}) {
    Words w = words_of(x, count);
    operands.insert(operands.end(), w.begin(), w.end());
  }
  for (size_t i = 0; i < operands.size(); i++) stage_write(0, kStageOperand + i, operands[i]);
  top->dispatch_bank_i = 0;
  handshake(&top->dispatch_valid_i, [] { return top->dispatch_ready_o; });

  Outcome out;
  uint64_t start = cycle;
  top->done_ready_i = 1;
  while (cycle - start < kTimeout) {
    top->eval();
    if (top->done_valid_o) {
      out.status = top->done_status_o;
      out.cycles = cycle - start;
      tick();
      break;
    }
    tick();
  }
  top->done_ready_i = 0;
  top->release_bank_i = 0;
  handshake(&top->release_valid_i, [] { return top->release_ready_o; });
  for (int i = 0; i < 400 && !(top->bank_free_o & 1); i++) tick();
  check(top->bank_free_o & 1, c.name + " bank free after release");
  return out;
}

struct Signature {
  std::vector<unsigned char> digest;
  Bn r = bn(), s = bn(), qx = bn(), qy = bn();
};

Signature sign(const Curve &c) {
  Signature sig;
  sig.digest.resize((BN_num_bits(c.n.get()) + 7) / 8);
  for (auto &byte : sig.digest) byte = rng();
  EC_KEY *key = EC_KEY_new();
  EC_KEY_set_group(key, c.group);
  EC_KEY_generate_key(key);
  ECDSA_SIG *signature = ECDSA_do_sign(sig.digest.data(), sig.digest.size(), key);
  BN_copy(sig.r.get(), ECDSA_SIG_get0_r(signature));
  BN_copy(sig.s.get(), ECDSA_SIG_get0_s(signature));
  EC_POINT_get_affine_coordinates(c.group, EC_KEY_get0_public_key(key), sig.qx.get(),
                                  sig.qy.get(), ctx);
  ECDSA_SIG_free(signature);
  EC_KEY_free(key);
  return sig;
}

// x of u1 G + u2 Q for a signature, to find one whose x(R) is r + j n with j of 2 or more
void sum_x(const Curve &c, const Signature &sig, BIGNUM *x) {
  int shift = 8 * int(sig.digest.size()) - BN_num_bits(c.n.get());
  Bn e = bn(), w = bn(), u1 = bn(), u2 = bn();
  BN_bin2bn(sig.digest.data(), sig.digest.size(), e.get());
  if (shift > 0) BN_rshift(e.get(), e.get(), shift);
  BN_mod_inverse(w.get(), sig.s.get(), c.n.get(), ctx);
  BN_mod_mul(u1.get(), e.get(), w.get(), c.n.get(), ctx);
  BN_mod_mul(u2.get(), sig.r.get(), w.get(), c.n.get(), ctx);
  EC_POINT *q = EC_POINT_new(c.group);
  EC_POINT *sum = EC_POINT_new(c.group);
  EC_POINT_set_affine_coordinates(c.group, q, sig.qx.get(), sig.qy.get(), ctx);
  EC_POINT_mul(c.group, sum, u1.get(), q, u2.get(), ctx);
  EC_POINT_get_affine_coordinates(c.group, sum, x, nullptr, ctx);
  EC_POINT_free(sum);
  EC_POINT_free(q);
}

// OpenSSL's answer on the same values
int expected(const Curve &c, const Signature &sig, const BIGNUM *s) {
  EC_KEY *key = EC_KEY_new();
  EC_KEY_set_group(key, c.group);
  EC_KEY_set_public_key_affine_coordinates(key, sig.qx.get(), sig.qy.get());
  ECDSA_SIG *signature = ECDSA_SIG_new();
  ECDSA_SIG_set0(signature, BN_dup(sig.r.get()), BN_dup(s));
  int ok = ECDSA_do_verify(sig.digest.data(), sig.digest.size(), signature, key);
  ECDSA_SIG_free(signature);
  EC_KEY_free(key);
  return ok == 1 ? kStatusOk : kStatusSigInvalid;
}

void run_curve(const char *name) {
  Curve c = load(name);
  Words table = table_of(c);

  Signature sig = sign(c);
  if (!BN_is_one(c.h.get())) {
    Bn x = bn(), twice = bn();
    BN_lshift1(twice.get(), c.n.get());
    for (sum_x(c, sig, x.get()); BN_cmp(x.get(), twice.get()) < 0; sum_x(c, sig, x.get())) {
      sig = sign(c);
    }
  }
  Outcome valid = run_verify(c, table, sig.digest, sig.r.get(), sig.s.get(), sig.qx.get(),
                             sig.qy.get());
  std::printf("%s: verification %llu cycles, status %d\n", name,
              (unsigned long long)valid.cycles, valid.status);
  check(valid.status == expected(c, sig, sig.s.get()), c.name + " OpenSSL signature");

  Bn tampered = bn();
  BN_add_word(BN_copy(tampered.get(), sig.s.get()), 1);
  BN_nnmod(tampered.get(), tampered.get(), c.n.get(), ctx);
  Outcome bad = run_verify(c, table, sig.digest, sig.r.get(), tampered.get(), sig.qx.get(),
                           sig.qy.get());
  check(bad.status == expected(c, sig, tampered.get()), c.name + " tampered s");

  // b = 0 breaks an acceptance rule, so the job ends before any operation check
  Words zero_b = table;
  for (int w = 0; w < c.wp; w++) zero_b[1 + 2 * c.wp + w] = 0;
  Outcome rejected = run_verify(c, zero_b, sig.digest, sig.r.get(), sig.s.get(), sig.qx.get(),
                                sig.qy.get());
  check(rejected.status == kStatusCurveInvalid, c.name + " table with b = 0");
  EC_GROUP_free(c.group);
}

}  // namespace

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  ctx = BN_CTX_new();
  top = std::make_unique<Vtb_core>(context.get());
  reset();
  for (const char *name : {"secp128r1", "secp128r2", "brainpoolP256r1", "prime256v1",
                           "secp384r1", "secp521r1"}) {
    run_curve(name);
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  top->final();
#if VM_COVERAGE
  context->coveragep()->write();
#endif
  top.reset();
  BN_CTX_free(ctx);
  return failed ? 1 : 0;
}
