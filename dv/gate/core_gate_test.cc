// Core netlist test: a point multiplication and two verifications on loaded secp128r1, against OpenSSL
#include <openssl/bn.h>
#include <openssl/ec.h>
#include <openssl/ecdsa.h>
#include <openssl/objects.h>

#include <cstdint>
#include <cstdio>
#include <cstring>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_core.h"
#include "verilated.h"

namespace {

// Job layout of a staging bank
constexpr int kStageCurve = 4;
constexpr int kStageOperand = 60;
constexpr int kStageResult = 105;
constexpr uint64_t kTimeout = 400000;
constexpr int kOpVerify = 0x02;
constexpr int kOpPointMul = 0x06;
constexpr int kStatusOk = 0x00;
constexpr int kStatusSigInvalid = 0x01;

using Words = std::vector<uint64_t>;
using Bn = std::unique_ptr<BIGNUM, decltype(&BN_free)>;

Bn bn() { return Bn(BN_new(), BN_free); }

std::unique_ptr<Vtb_core> top;
BN_CTX *ctx;
std::mt19937_64 rng(0x6a7e);
std::mt19937_64 entropy(0xe7a0);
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

std::string hex(const Words &w) {
  std::string out;
  char buffer[20];
  for (size_t i = w.size(); i-- > 0;) {
    std::snprintf(buffer, sizeof buffer, "%016llx", (unsigned long long)w[i]);
    out += buffer;
  }
  return out;
}

// Random words are offered in every cycle, and the key port is never used
void tick() {
  top->clk_i = 0;
  top->rng_valid_i = 1;
  top->key_req_ready_i = 1;
  top->eval();
  bool taken = top->rng_ready_o;
  top->clk_i = 1;
  top->eval();
  if (taken) top->rng_data_i = entropy();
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

void stage_write(int addr, uint64_t data) {
  top->stage_wr_bank_i = 0;
  top->stage_wr_addr_i = addr;
  top->stage_wr_data_i = data;
  handshake(&top->stage_wr_valid_i, [] { return top->stage_wr_ready_o; });
}

uint64_t stage_read(int addr) {
  top->stage_rd_bank_i = 0;
  top->stage_rd_addr_i = addr;
  handshake(&top->stage_rd_valid_i, [] { return top->stage_rd_ready_o; });
  top->eval();
  check(top->stage_rd_data_valid_o, "stage read data valid");
  return top->stage_rd_data_o;
}

void reset() {
  top->stage_wr_valid_i = 0;
  top->stage_rd_valid_i = 0;
  top->dispatch_valid_i = 0;
  top->kill_valid_i = 0;
  top->done_ready_i = 0;
  top->release_valid_i = 0;
  top->key_rsp_valid_i = 0;
  top->key_rsp_denied_i = 0;
  top->key_rsp_stale_i = 0;
  top->entropy_fail_i = 0;
  top->rng_data_i = entropy();
  top->rst_ni = 0;
  for (int i = 0; i < 4; i++) tick();
  top->rst_ni = 1;
  for (int i = 0; i < 400 && top->bank_free_o != 3; i++) tick();
  check(top->bank_free_o == 3, "both banks free after reset");
  check(!top->busy_o && !top->done_valid_o && !top->key_req_valid_o, "core idle after reset");
}

struct Curve {
  std::string name;
  EC_GROUP *group = nullptr;
  int wp = 0, wn = 0;
  Bn p = bn(), a = bn(), b = bn(), gx = bn(), gy = bn(), n = bn(), h = bn();
};

Curve named(const char *name) {
  Curve c;
  c.name = name;
  c.group = EC_GROUP_new_by_curve_name(OBJ_sn2nid(name));
  if (!c.group) {
    std::printf("FAIL OpenSSL has no curve %s\n", name);
    std::exit(1);
  }
  EC_GROUP_get_curve(c.group, c.p.get(), c.a.get(), c.b.get(), ctx);
  EC_POINT_get_affine_coordinates(c.group, EC_GROUP_get0_generator(c.group), c.gx.get(),
                                  c.gy.get(), ctx);
  BN_copy(c.n.get(), EC_GROUP_get0_order(c.group));
  BN_copy(c.h.get(), EC_GROUP_get0_cofactor(c.group));
  c.wp = (BN_num_bits(c.p.get()) + 63) / 64;
  c.wn = (BN_num_bits(c.n.get()) + 63) / 64;
  return c;
}

// Loaded prime curve table: size word, p, a, b, G, n and h
Words table_of(const Curve &c) {
  Words table = {uint64_t(c.wp) << 8 | uint64_t(c.wn) << 12};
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
  Words result;
};

Outcome run_job(const Curve &c, int op, int digest_bits, const Words &operands) {
  int wd = (digest_bits + 63) / 64;
  stage_write(0, uint64_t(op) | uint64_t(digest_bits) << 48);
  stage_write(1, uint64_t(c.wp) << 8 | uint64_t(c.wn) << 12 | uint64_t(wd) << 16);
  Words table = table_of(c);
  for (size_t i = 0; i < table.size(); i++) stage_write(kStageCurve + i, table[i]);
  for (size_t i = 0; i < operands.size(); i++) stage_write(kStageOperand + i, operands[i]);
  top->dispatch_bank_i = 0;
  handshake(&top->dispatch_valid_i, [] { return top->dispatch_ready_o; });

  Outcome out;
  int words = 0;
  uint64_t start = cycle;
  top->done_ready_i = 1;
  while (cycle - start < kTimeout) {
    top->eval();
    if (top->done_valid_o) {
      out.status = top->done_status_o;
      words = top->done_words_o;
      out.cycles = cycle - start;
      tick();
      break;
    }
    tick();
  }
  top->done_ready_i = 0;
  check(out.status >= 0, c.name + " job done before the time-out");
  for (int i = 0; i < words; i++) out.result.push_back(stage_read(kStageResult + i));
  top->release_bank_i = 0;
  handshake(&top->release_valid_i, [] { return top->release_ready_o; });
  for (int i = 0; i < 400 && !(top->bank_free_o & 1); i++) tick();
  check(top->bank_free_o & 1, c.name + " bank free after release");
  return out;
}

Bn random_below(const BIGNUM *bound) {
  Bn x = bn();
  std::vector<unsigned char> bytes((BN_num_bits(bound) + 7) / 8);
  do {
    for (auto &byte : bytes) byte = rng();
    BN_bin2bn(bytes.data(), bytes.size(), x.get());
    BN_mask_bits(x.get(), BN_num_bits(bound));
  } while (BN_is_zero(x.get()) || BN_cmp(x.get(), bound) >= 0);
  return x;
}

// k P for a random P and a random secret k
void point_mul(const Curve &c) {
  Bn k = random_below(c.n.get()), start = random_below(c.n.get());
  Bn px = bn(), py = bn(), rx = bn(), ry = bn();
  EC_POINT *point = EC_POINT_new(c.group);
  EC_POINT *product = EC_POINT_new(c.group);
  EC_POINT_mul(c.group, point, start.get(), nullptr, nullptr, ctx);
  EC_POINT_get_affine_coordinates(c.group, point, px.get(), py.get(), ctx);
  EC_POINT_mul(c.group, product, nullptr, point, k.get(), ctx);
  EC_POINT_get_affine_coordinates(c.group, product, rx.get(), ry.get(), ctx);
  EC_POINT_free(product);
  EC_POINT_free(point);
  Words expected = words_of(rx.get(), c.wp);
  Words y = words_of(ry.get(), c.wp);
  expected.insert(expected.end(), y.begin(), y.end());

  Words operands = words_of(px.get(), c.wp);
  for (auto [x, count] : {std::pair<const BIGNUM *, int>{py.get(), c.wp}, {k.get(), c.wn}}) {
    Words w = words_of(x, count);
    operands.insert(operands.end(), w.begin(), w.end());
  }
  Outcome out = run_job(c, kOpPointMul, 0, operands);
  std::string what = c.name + " point multiplication";
  std::printf("%s: status %d, %llu cycles\n", what.c_str(), out.status,
              (unsigned long long)out.cycles);
  check(out.status == kStatusOk, what + " status OK");
  check(out.result == expected, what + " result equals OpenSSL");
  if (out.result != expected) {
    std::printf("  got      %s\n  expected %s\n", hex(out.result).c_str(), hex(expected).c_str());
  }
}

// An OpenSSL signature, then the same one with s + 1
void verify(const Curve &c) {
  std::vector<unsigned char> digest((BN_num_bits(c.n.get()) + 7) / 8);
  for (auto &byte : digest) byte = rng();
  EC_KEY *key = EC_KEY_new();
  EC_KEY_set_group(key, c.group);
  EC_KEY_generate_key(key);
  ECDSA_SIG *signature = ECDSA_do_sign(digest.data(), digest.size(), key);
  Bn qx = bn(), qy = bn(), e = bn();
  EC_POINT_get_affine_coordinates(c.group, EC_KEY_get0_public_key(key), qx.get(), qy.get(), ctx);
  BN_bin2bn(digest.data(), digest.size(), e.get());
  int wd = (8 * int(digest.size()) + 63) / 64;

  for (bool tampered : {false, true}) {
    Bn s = bn();
    BN_copy(s.get(), ECDSA_SIG_get0_s(signature));
    if (tampered) {
      BN_add_word(s.get(), 1);
      BN_nnmod(s.get(), s.get(), c.n.get(), ctx);
    }
    ECDSA_SIG *copy = ECDSA_SIG_new();
    ECDSA_SIG_set0(copy, BN_dup(ECDSA_SIG_get0_r(signature)), BN_dup(s.get()));
    int expected = ECDSA_do_verify(digest.data(), digest.size(), copy, key) == 1
                       ? kStatusOk
                       : kStatusSigInvalid;
    ECDSA_SIG_free(copy);
    check(expected == (tampered ? kStatusSigInvalid : kStatusOk),
          "OpenSSL accepts the signature and refuses the tampered one");

    Words operands = words_of(e.get(), wd);
    for (auto [x, count] : {std::pair<const BIGNUM *, int>{ECDSA_SIG_get0_r(signature), c.wn},
                            {s.get(), c.wn},
                            {qx.get(), c.wp},
                            {qy.get(), c.wp}}) {
      Words w = words_of(x, count);
      operands.insert(operands.end(), w.begin(), w.end());
    }
    Outcome out = run_job(c, kOpVerify, 8 * digest.size(), operands);
    std::string what = c.name + (tampered ? " tampered signature" : " OpenSSL signature");
    std::printf("%s: status %d, expected %d, %llu cycles\n", what.c_str(), out.status, expected,
                (unsigned long long)out.cycles);
    check(out.status == expected, what);
  }
  ECDSA_SIG_free(signature);
  EC_KEY_free(key);
}

}  // namespace

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  ctx = BN_CTX_new();
  top = std::make_unique<Vtb_core>(context.get());
  reset();

  Curve c = named("secp128r1");
  std::printf("%s: %d field words, %d order words\n", c.name.c_str(), c.wp, c.wn);
  check(c.wp == 2 && c.wn == 2, "secp128r1 has two-word fields");
  point_mul(c);
  verify(c);
  EC_GROUP_free(c.group);

  std::printf("cycles %llu\n", (unsigned long long)cycle);
  std::printf("%d passed, %d failed\n", passed, failed);
  top->final();
  top.reset();
  BN_CTX_free(ctx);
  return failed ? 1 : 0;
}
