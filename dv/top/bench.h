// Shared set-up of the top-level tests: one harness, the engine driver and job builders
#pragma once

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "Vipk_top.h"
#include "engine.h"
#include "ipk_ops.h"
#include "ipk_random.h"

namespace ipk {

using Top = Vipk_top;

struct Options {
  std::string test;
  uint64_t seed = 1;
  int jobs = 0;

  static Options parse(int argc, char** argv) {
    Options options;
    for (int i = 1; i < argc; ++i) {
      if (!std::strncmp(argv[i], "+test=", 6)) options.test = argv[i] + 6;
      if (!std::strncmp(argv[i], "+seed=", 6)) options.seed = std::strtoull(argv[i] + 6, nullptr, 0);
      if (!std::strncmp(argv[i], "+jobs=", 6)) options.jobs = std::atoi(argv[i] + 6);
    }
    return options;
  }
};

// Two contexts, each with a 16 MiB window above 4 GiB so the high address registers matter
constexpr uint64_t kWindowBytes = 16ull << 20;
inline uint64_t window_base(int context) { return uint64_t(context + 1) << 32; }


constexpr int kCores = 4;

inline std::string core_scope(int core, const std::string& below = "") {
  return "g_core[" + std::to_string(core) + "].u_core" + (below.empty() ? "" : "." + below);
}

// Zeroize of one core read through the model: register file, scalar shares and both staging
// banks, and with units also the ALU work registers and the multiplier accumulator. The
// staging bank is cleared after the scheduler releases it, so it gets a little time.
inline void check_core_zeroized(Harness<Top>& h, const ModelAccess& access, int core, const std::string& where,
                                bool units = true) {
  Checker& checker = h.checker;
  auto zero = [&](const std::string& scope, const std::string& name) {
    ModelVariable variable = access.find(core_scope(core, scope), name);
    if (!checker.check(bool(variable), where + ": " + variable.name + " is public")) return;
    checker.check(variable.zero(), where + ": core " + std::to_string(core) + " " + scope + "." + name + " zeroized");
  };
  zero("u_rf", "storage");
  zero("u_proto.u_scalar", "share0_q");
  zero("u_proto.u_scalar", "share1_q");
  if (units) {
    for (int work = 0; work < 3; ++work) {
      zero("u_alu.g_work[" + std::to_string(work) + "]", "work0_q");
      zero("u_alu.g_work[" + std::to_string(work) + "]", "work1_q");
    }
    zero("u_mul.u_acc", "sum");
    zero("u_mul.u_acc", "carry");
  }
  ModelVariable bank = access.find(core_scope(core, "u_proto.u_stage.u_ram"), "storage");
  if (checker.check(bool(bank), where + ": staging RAM is public")) {
    h.wait_until([&] { return bank.zero(); }, 2000, where + ": core " + std::to_string(core) + " staging banks cleared");
  }
}

// proto busy of every core, sampled after each rising edge
class CoreMonitor {
 public:
  CoreMonitor(Harness<Top>& h, const ModelAccess& access) {
    for (int core = 0; core < kCores; ++core) {
      busy_[core] = access.find(core_scope(core, "u_proto"), "busy_o");
      h.checker.check(bool(busy_[core]), "core " + std::to_string(core) + ": busy_o of ipk_proto is public");
    }
    h.after_edge.push_back([this](const Top&, uint64_t cycle) {
      for (int core = 0; core < kCores; ++core) {
        bool now = busy(core);
        if (now) seen_[core] = true;
        if (now && !first_[core]) first_[core] = cycle;
      }
    });
  }

  bool busy(int core) const { return busy_[core] && busy_[core].bit(0, 0); }
  bool all_busy() const { return busy(0) && busy(1) && busy(2) && busy(3); }
  bool any_busy() const { return busy(0) || busy(1) || busy(2) || busy(3); }
  bool seen(int core) const { return seen_[core]; }
  // First cycle the core was seen busy since clear, 0 if never
  uint64_t first(int core) const { return first_[core]; }
  void clear() {
    for (int core = 0; core < kCores; ++core) {
      seen_[core] = false;
      first_[core] = 0;
    }
  }

 private:
  ModelVariable busy_[kCores];
  bool seen_[kCores] = {};
  uint64_t first_[kCores] = {};
};

class TopBench {
 public:
  TopBench(int argc, char** argv, uint64_t seed) : h(argc, argv, seed), engine(h), random(seed ^ 0x6a6f6273) {}

  Harness<Top> h;
  Engine<Top> engine;
  Random random;
  uint32_t next_tag = 0x100;

  // Windows for the contexts and rings of size 2^size_log2, ring r in context r % contexts
  void standard_setup(int contexts, int rings, int size_log2 = 6) {
    for (int c = 0; c < contexts; ++c) engine.open_window(c, window_base(c), window_base(c) + kWindowBytes);
    for (int r = 0; r < rings; ++r) {
      int context = r % contexts;
      RingConfig config;
      config.context = context;
      config.size_log2 = size_log2;
      config.base = engine.allocate(context, 8 * (1u << size_log2));
      config.cq_base = engine.allocate(context, 2 * (1u << size_log2));
      config.priority = 0;
      config.weight = 1;
      engine.configure_ring(r, config);
    }
    engine.enable_block();
    for (int r = 0; r < rings; ++r) engine.enable_ring(r);
  }

  const Curve& curve(uint8_t id) const { return *rom_curve(id); }

  int words_p(uint8_t id) const { return curve(id).field_words(); }
  int words_n(uint8_t id) const { return curve(id).order_words(); }

  // Digest of a whole number of bytes covering the order, as from a hash
  int digest_bits(uint8_t id) const { return ((curve(id).order_bits() + 7) / 8) * 8; }

  Descriptor verify(int context, uint8_t id, const Bn& digest, int bits, const Bn& r, const Bn& s, const Affine& q) {
    int wd = (bits + 63) / 64;
    int wp = words_p(id);
    int wn = words_n(id);
    uint64_t at = engine.allocate(context, wd + 2 * wn + 2 * wp);
    put_wide(at, digest, wd);
    put_wide(at + 8 * wd, r, wn);
    put_wide(at + 8 * (wd + wn), s, wn);
    put_wide(at + 8 * (wd + 2 * wn), q.x, wp);
    put_wide(at + 8 * (wd + 2 * wn + wp), q.y, wp);
    Descriptor d;
    d.opcode = IPK_OP_ECDSA_VERIFY;
    d.curve = id;
    d.digest_bits = static_cast<uint16_t>(bits);
    d.tag = next_tag++;
    d.operand_addr = at;
    return d;
  }

  // A valid OpenSSL signature with its key, from seeded values
  struct SignedCase {
    Bn d;
    Affine q;
    Bn digest;
    int bits;
    Signature signature;
  };

  SignedCase signed_case(uint8_t id, int bits = 0) {
    const Curve& c = curve(id);
    SignedCase result;
    result.d = random.nonzero_below(c.order());
    result.q = c.mul_generator(result.d);
    result.bits = bits ? bits : digest_bits(id);
    result.digest = random.bits(result.bits);
    result.signature = openssl_sign(c, result.d, random.nonzero_below(c.order()), result.digest, result.bits);
    return result;
  }

  Descriptor point_mul(int context, uint8_t id, const Affine& p, const Bn& k) {
    int wp = words_p(id);
    int wn = words_n(id);
    uint64_t at = engine.allocate(context, 2 * wp + wn);
    put_wide(at, p.x, wp);
    put_wide(at + 8 * wp, p.y, wp);
    put_wide(at + 16 * wp, k, wn);
    Descriptor d;
    d.opcode = IPK_OP_POINT_MUL;
    d.curve = id;
    d.tag = next_tag++;
    d.operand_addr = at;
    d.result_addr = engine.allocate(context, 2 * wp);
    return d;
  }

  // Memory key when slot is negative
  Descriptor ecdh(int context, uint8_t id, const Affine& peer, const Bn& key, int slot = -1) {
    int wp = words_p(id);
    int wn = words_n(id);
    uint64_t at = engine.allocate(context, 2 * wp + (slot < 0 ? wn : 0));
    put_wide(at, peer.x, wp);
    put_wide(at + 8 * wp, peer.y, wp);
    if (slot < 0) put_wide(at + 16 * wp, key, wn);
    Descriptor d;
    d.opcode = IPK_OP_ECDH;
    d.curve = id;
    d.tag = next_tag++;
    d.operand_addr = at;
    d.result_addr = engine.allocate(context, wp);
    if (slot >= 0) {
      d.flags = Descriptor::kKeyInSlot;
      d.slot = static_cast<uint8_t>(slot);
    }
    return d;
  }

  Descriptor sign(int context, uint8_t id, const Bn& digest, int bits, const Bn& key, int slot = -1) {
    int wd = (bits + 63) / 64;
    int wn = words_n(id);
    uint64_t at = engine.allocate(context, wd + (slot < 0 ? wn : 0));
    put_wide(at, digest, wd);
    if (slot < 0) put_wide(at + 8 * wd, key, wn);
    Descriptor d;
    d.opcode = IPK_OP_ECDSA_SIGN;
    d.curve = id;
    d.digest_bits = static_cast<uint16_t>(bits);
    d.tag = next_tag++;
    d.operand_addr = at;
    d.result_addr = engine.allocate(context, 2 * wn);
    if (slot >= 0) {
      d.flags = Descriptor::kKeyInSlot;
      d.slot = static_cast<uint8_t>(slot);
    }
    return d;
  }

  Descriptor key_load(int context, uint8_t id, int slot, const Bn& key, uint8_t usage) {
    int wn = words_n(id);
    uint64_t at = engine.allocate(context, wn);
    put_wide(at, key, wn);
    Descriptor d;
    d.opcode = IPK_OP_KEY_LOAD;
    d.curve = id;
    d.flags = usage;
    d.slot = static_cast<uint8_t>(slot);
    d.tag = next_tag++;
    d.operand_addr = at;
    d.result_addr = engine.allocate(context, 2 * words_p(id));
    return d;
  }

  Descriptor key_gen(int context, uint8_t id, int slot, uint8_t usage) {
    Descriptor d;
    d.opcode = IPK_OP_KEY_GEN;
    d.curve = id;
    d.flags = usage;
    d.slot = static_cast<uint8_t>(slot);
    d.tag = next_tag++;
    d.result_addr = engine.allocate(context, 2 * words_p(id));
    return d;
  }

  // Curve table of an OpenSSL or Edwards curve placed in a context's window
  uint64_t place_table(int context, const Curve& c) {
    std::vector<uint64_t> table = encode_curve_table(c, c.field_words(), c.order_words());
    uint64_t at = engine.allocate(context, table.size());
    h.memory.put(at, table);
    return at;
  }

  // Jobs on a loaded curve: the same blocks as on a ROM curve, sized by the curve's own word counts
  Descriptor verify_loaded(int context, const Curve& c, uint64_t table, const Bn& digest, int bits, const Bn& r,
                           const Bn& s, const Affine& q) {
    int wd = (bits + 63) / 64;
    int wp = c.field_words();
    int wn = c.order_words();
    uint64_t at = engine.allocate(context, wd + 2 * wn + 2 * wp);
    put_wide(at, digest, wd);
    put_wide(at + 8 * wd, r, wn);
    put_wide(at + 8 * (wd + wn), s, wn);
    put_wide(at + 8 * (wd + 2 * wn), q.x, wp);
    put_wide(at + 8 * (wd + 2 * wn + wp), q.y, wp);
    Descriptor d;
    d.opcode = IPK_OP_ECDSA_VERIFY;
    d.curve = kCurveLoaded;
    d.curve_addr = table;
    d.digest_bits = static_cast<uint16_t>(bits);
    d.tag = next_tag++;
    d.operand_addr = at;
    return d;
  }

  Descriptor point_mul_loaded(int context, const Curve& c, uint64_t table, const Affine& p, const Bn& k) {
    int wp = c.field_words();
    int wn = c.order_words();
    uint64_t at = engine.allocate(context, 2 * wp + wn);
    put_wide(at, p.x, wp);
    put_wide(at + 8 * wp, p.y, wp);
    put_wide(at + 16 * wp, k, wn);
    Descriptor d;
    d.opcode = IPK_OP_POINT_MUL;
    d.curve = kCurveLoaded;
    d.curve_addr = table;
    d.tag = next_tag++;
    d.operand_addr = at;
    d.result_addr = engine.allocate(context, 2 * wp);
    return d;
  }

  Descriptor ecdh_loaded(int context, const Curve& c, uint64_t table, const Affine& peer, const Bn& key) {
    int wp = c.field_words();
    int wn = c.order_words();
    uint64_t at = engine.allocate(context, 2 * wp + wn);
    put_wide(at, peer.x, wp);
    put_wide(at + 8 * wp, peer.y, wp);
    put_wide(at + 16 * wp, key, wn);
    Descriptor d;
    d.opcode = IPK_OP_ECDH;
    d.curve = kCurveLoaded;
    d.curve_addr = table;
    d.tag = next_tag++;
    d.operand_addr = at;
    d.result_addr = engine.allocate(context, wp);
    return d;
  }

  Descriptor sign_loaded(int context, const Curve& c, uint64_t table, const Bn& digest, int bits, const Bn& key) {
    int wd = (bits + 63) / 64;
    int wn = c.order_words();
    uint64_t at = engine.allocate(context, wd + wn);
    put_wide(at, digest, wd);
    put_wide(at + 8 * wd, key, wn);
    Descriptor d;
    d.opcode = IPK_OP_ECDSA_SIGN;
    d.curve = kCurveLoaded;
    d.curve_addr = table;
    d.digest_bits = static_cast<uint16_t>(bits);
    d.tag = next_tag++;
    d.operand_addr = at;
    d.result_addr = engine.allocate(context, 2 * wn);
    return d;
  }

  // EdDSA verification on a ROM curve, or on the loaded curve c at table when id is 0
  Descriptor eddsa_verify(int context, const Curve& c, uint8_t id, uint64_t table, const Bn& k, const Bn& s,
                          const Affine& r, const Affine& a, bool cofactored) {
    int wp = c.field_words();
    int wn = c.order_words();
    uint64_t at = engine.allocate(context, 2 * wn + 4 * wp);
    put_wide(at, k, wn);
    put_wide(at + 8 * wn, s, wn);
    put_wide(at + 16 * wn, r.x, wp);
    put_wide(at + 8 * (2 * wn + wp), r.y, wp);
    put_wide(at + 8 * (2 * wn + 2 * wp), a.x, wp);
    put_wide(at + 8 * (2 * wn + 3 * wp), a.y, wp);
    Descriptor d;
    d.opcode = IPK_OP_EDDSA_VERIFY;
    d.curve = id;
    if (id == kCurveLoaded) d.curve_addr = table;
    d.flags = cofactored ? IPK_DESC_FLAG_COFACTORED : 0;
    d.tag = next_tag++;
    d.operand_addr = at;
    return d;
  }

  Descriptor nop() {
    Descriptor d;
    d.opcode = IPK_OP_NOP;
    d.tag = next_tag++;
    return d;
  }

  // Values wider than their word count are cut, as a test of out-of-range operands may need
  void put_wide(uint64_t address, const Bn& value, int words) {
    Words all;
    value.to_words(static_cast<size_t>((value.bits() + 63) / 64 > words ? (value.bits() + 63) / 64 : words), all);
    all.resize(words);
    h.memory.put(address, all);
  }

  // Samples STATUS.CORE_BUSY while waiting, to show that every core was used
  bool wait_all_busy(uint64_t limit, uint32_t& busy_seen, uint64_t poll = 512) {
    uint64_t start = h.cycle();
    busy_seen = 0;
    while (engine.pending() && h.cycle() - start < limit) {
      h.idle(poll);
      uint32_t status = h.read(IPK_STATUS);
      uint32_t busy = (status & IPK_STATUS_CORE_BUSY_MASK) >> IPK_STATUS_CORE_BUSY_SHIFT;
      if (busy == 0xf) busy_seen = 0xf;
      for (int ring = 0; ring < 16; ++ring) {
        if (engine.pending(ring)) engine.collect(ring);
      }
    }
    return h.checker.check(engine.pending() == 0, "every job completed within " + std::to_string(limit) + " cycles");
  }

  int finish() {
    std::printf("     cycles %llu, DMA write beats %llu, register reads scanned %llu\n",
                static_cast<unsigned long long>(h.cycle()), static_cast<unsigned long long>(h.scanner.beats()),
                static_cast<unsigned long long>(h.scanner.reads()));
    return h.checker.finish();
  }
};

}  // namespace ipk
