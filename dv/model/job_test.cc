// Self-test of the job rules of the model: layouts, check order, bounds, bus errors and key slots
#include <openssl/ecdsa.h>

#include <cstring>
#include <map>
#include <set>
#include <stdexcept>

#include "ipk_check.h"
#include "ipk_job.h"
#include "ipk_random.h"
#include "ipk_regs.h"

using namespace ipk;

namespace {

constexpr uint64_t kSeed = 0x1f3a2027;

class TestMemory : public MemoryView {
 public:
  uint64_t word(uint64_t address) const override {
    auto it = words_.find(address);
    return it == words_.end() ? 0 : it->second;
  }
  bool read_fails(uint64_t address, uint64_t words) const override { return hits(read_errors_, address, words); }
  bool write_fails(uint64_t address, uint64_t words) const override { return hits(write_errors_, address, words); }

  void put(uint64_t address, const std::vector<uint64_t>& values) {
    for (size_t i = 0; i < values.size(); ++i) words_[address + 8 * i] = values[i];
  }
  void put(uint64_t address, const Bn& value, int count) { put(address, value.words(count)); }
  void fail_reads(uint64_t base, uint64_t limit) { read_errors_.push_back({base, limit}); }
  void fail_writes(uint64_t base, uint64_t limit) { write_errors_.push_back({base, limit}); }
  void clear_errors() {
    read_errors_.clear();
    write_errors_.clear();
  }

 private:
  static bool hits(const std::vector<std::pair<uint64_t, uint64_t>>& ranges, uint64_t address, uint64_t words) {
    for (const auto& range : ranges) {
      if (address < range.second && address + 8 * words > range.first) return true;
    }
    return false;
  }

  std::map<uint64_t, uint64_t> words_;
  std::vector<std::pair<uint64_t, uint64_t>> read_errors_;
  std::vector<std::pair<uint64_t, uint64_t>> write_errors_;
};

constexpr uint64_t kBase = 0x40000;
constexpr uint64_t kLimit = 0x80000;
constexpr uint64_t kOperands = 0x41000;
constexpr uint64_t kResults = 0x42000;
constexpr uint64_t kTable = 0x43000;

struct Bench {
  TestMemory memory;
  KeySlots slots;
  std::map<std::string, Bn> peer_logs;
  JobSetting setting;

  explicit Bench(uint8_t context = 3) {
    setting.context = context;
    setting.window = {kBase, kLimit};
    setting.memory = &memory;
    setting.slots = &slots;
    setting.peer_logs = &peer_logs;
  }
};

// OpenSSL signature over e placed in whole bytes, as a hash output of ceil(bits(n) / 8) bytes
struct Signed {
  Bn digest;
  int digest_bits;
  Bn r;
  Bn s;
};

Signed openssl_sign(const Curve& curve, const Bn& d, Random& random) {
  Signed result;
  result.digest_bits = ((curve.order_bits() + 7) / 8) * 8;
  result.digest = random.bits(result.digest_bits);
  std::vector<unsigned char> bytes(result.digest_bits / 8);
  BN_bn2binpad(result.digest.get(), bytes.data(), static_cast<int>(bytes.size()));
  EC_KEY* key = EC_KEY_new();
  EC_KEY_set_group(key, curve.group());
  EC_KEY_set_private_key(key, d.get());
  PointPtr q = curve.to_point(curve.mul_generator(d));
  EC_KEY_set_public_key(key, q.get());
  ECDSA_SIG* signature = ECDSA_do_sign(bytes.data(), static_cast<int>(bytes.size()), key);
  const BIGNUM* r = nullptr;
  const BIGNUM* s = nullptr;
  ECDSA_SIG_get0(signature, &r, &s);
  result.r = Bn::adopt(BN_dup(r));
  result.s = Bn::adopt(BN_dup(s));
  ECDSA_SIG_free(signature);
  EC_KEY_free(key);
  return result;
}

Descriptor verify_job(Bench& bench, const Curve& curve, uint8_t curve_id, const Signed& sig, const Affine& q) {
  int wd = (sig.digest_bits + 63) / 64;
  int wn = curve.order_words();
  int wp = curve.field_words();
  bench.memory.put(kOperands, sig.digest, wd);
  bench.memory.put(kOperands + 8 * wd, sig.r, wn);
  bench.memory.put(kOperands + 8 * (wd + wn), sig.s, wn);
  bench.memory.put(kOperands + 8 * (wd + 2 * wn), q.x, wp);
  bench.memory.put(kOperands + 8 * (wd + 2 * wn + wp), q.y, wp);
  Descriptor d;
  d.opcode = IPK_OP_ECDSA_VERIFY;
  d.curve = curve_id;
  d.digest_bits = static_cast<uint16_t>(sig.digest_bits);
  d.tag = 0x5151;
  d.operand_addr = kOperands;
  if (curve_id == kCurveLoaded) d.curve_addr = kTable;
  return d;
}

Descriptor key_job(uint8_t opcode, uint8_t curve_id, int slot, uint8_t flags) {
  Descriptor d;
  d.opcode = opcode;
  d.curve = curve_id;
  d.slot = static_cast<uint8_t>(slot);
  d.flags = flags;
  d.operand_addr = opcode == IPK_OP_KEY_GEN ? 0 : kOperands;
  d.result_addr = kResults;
  return d;
}

void test_layouts(Checker& checker) {
  // Descriptor against the register header's struct
  Descriptor d;
  d.opcode = IPK_OP_POINT_MUL;
  d.curve = IPK_CURVE_B233;
  d.flags = IPK_DESC_FLAG_USAGE_ECDH;
  d.slot = 17;
  d.digest_bits = 0x1a5;
  d.tag = 0xdeadbeef;
  d.operand_addr = 0x12345678a8;
  d.result_addr = 0xff00000010;
  d.curve_addr = 0x0000000040;
  auto words = d.encode();
  ipk_desc_t raw;
  static_assert(sizeof(raw) == IPK_DESC_BYTES, "descriptor size");
  std::memcpy(&raw, words.data(), sizeof(raw));
  checker.check(raw.opcode == d.opcode && raw.curve == d.curve && raw.flags == d.flags && raw.slot == d.slot &&
                    raw.digest_bits == d.digest_bits && raw.tag == d.tag && raw.operand_addr == d.operand_addr &&
                    raw.result_addr == d.result_addr && raw.curve_addr == d.curve_addr,
                "descriptor encoding matches ipk_desc_t");
  Descriptor back = Descriptor::decode(words);
  checker.check(back.encode() == words, "descriptor round trip");

  ipk_cpl_t record{};
  record.tag = 0x01020304;
  record.index = 0x0abc;
  record.status = IPK_STATUS_KEY_POLICY;
  record.phase = IPK_CPL_PHASE;
  record.result_words = 18;
  uint64_t cpl[2];
  std::memcpy(cpl, &record, sizeof(cpl));
  Completion c = Completion::decode(cpl[0], cpl[1]);
  checker.check(c.tag == record.tag && c.index == record.index && c.status == record.status && c.phase &&
                    c.result_words == 18 && c.reserved_zero,
                "completion decoding matches ipk_cpl_t");
  record.reserved[3] = 1;
  std::memcpy(cpl, &record, sizeof(cpl));
  checker.check(!Completion::decode(cpl[0], cpl[1]).reserved_zero, "completion reserved bytes seen");

  checker.check(static_cast<int>(Status::kOk) == IPK_STATUS_OK && static_cast<int>(Status::kSigInvalid) == IPK_STATUS_SIG_INVALID &&
                    static_cast<int>(Status::kBadDescriptor) == IPK_STATUS_BAD_DESCRIPTOR &&
                    static_cast<int>(Status::kCurveInvalid) == IPK_STATUS_CURVE_INVALID &&
                    static_cast<int>(Status::kBounds) == IPK_STATUS_BOUNDS &&
                    static_cast<int>(Status::kBusError) == IPK_STATUS_BUS_ERROR &&
                    static_cast<int>(Status::kKeyPolicy) == IPK_STATUS_KEY_POLICY &&
                    static_cast<int>(Status::kPointInvalid) == IPK_STATUS_POINT_INVALID &&
                    static_cast<int>(Status::kScalarInvalid) == IPK_STATUS_SCALAR_INVALID &&
                    static_cast<int>(Status::kEntropyFail) == IPK_STATUS_ENTROPY_FAIL &&
                    static_cast<int>(Status::kFault) == IPK_STATUS_FAULT &&
                    static_cast<int>(Status::kAborted) == IPK_STATUS_ABORTED,
                "status codes match the register header");

  // Curve tables against the header masks and lengths
  for (const char* name : {"prime256v1", "sect233r1", "sect283r1", "secp128r2", "c2pnb208w1"}) {
    Curve curve = Curve::named(name);
    int wp = curve.field_words();
    int wn = curve.order_words();
    std::vector<uint64_t> table = encode_curve_table(curve, wp, wn);
    uint64_t header = table[0];
    unsigned expected_length =
        curve.binary() ? IPK_CURVE_TABLE_WORDS_BINARY(wp, wn) : IPK_CURVE_TABLE_WORDS_PRIME(wp, wn);
    bool shape = ((header & IPK_CURVE_WP_MASK) >> IPK_CURVE_WP_SHIFT) == unsigned(wp) &&
                 ((header & IPK_CURVE_WN_MASK) >> IPK_CURVE_WN_SHIFT) == unsigned(wn) &&
                 ((header & IPK_CURVE_FIELD_MASK) >> IPK_CURVE_FIELD_SHIFT) ==
                     (curve.binary() ? IPK_FIELD_BINARY : IPK_FIELD_PRIME);
    if (curve.binary()) {
      shape = shape && ((header & IPK_CURVE_M_MASK) >> IPK_CURVE_M_SHIFT) == unsigned(curve.degree()) &&
              ((header & IPK_CURVE_K3_MASK) >> IPK_CURVE_K3_SHIFT) == unsigned(curve.polynomial()[1]) &&
              bool(header & IPK_CURVE_PENTA) == (curve.polynomial().size() == 5);
    }
    checker.check(shape && table.size() == expected_length, std::string(name) + ": curve table header and length");
  }
}

void test_descriptor_checks(Checker& checker) {
  Random random(kSeed);
  const Curve& p256 = *rom_curve(kCurveP256);
  Bn d = random.nonzero_below(p256.order());
  Signed sig = openssl_sign(p256, d, random);
  Affine q = p256.mul_generator(d);

  Bench bench;
  Descriptor good = verify_job(bench, p256, kCurveP256, sig, q);
  checker.check(predict_job(good, bench.setting).status == Status::kOk, "P-256 verification through memory");

  // Digest bits above DIGEST_BITS are ignored
  Descriptor odd = good;
  odd.digest_bits = 252;
  Bn shifted = bn_rshift(sig.digest, 4);
  Bn noisy = shifted;
  BN_set_bit(noisy.get(), 255);
  BN_set_bit(noisy.get(), 253);
  bench.memory.put(kOperands, noisy, 4);
  checker.check(predict_job(odd, bench.setting).status == Status::kSigInvalid,
                "252-bit digest takes e = D, which differs from the signed e");
  bench.memory.put(kOperands, sig.digest, 4);

  struct Case {
    const char* what;
    void (*bend)(Descriptor&);
  };
  std::vector<Case> bad = {
      {"opcode 8", [](Descriptor& x) { x.opcode = 8; }},
      {"curve 6", [](Descriptor& x) { x.curve = 6; }},
      {"flag bit 4", [](Descriptor& x) { x.flags = 0x10; }},
      {"COFACTORED on ECDSA_VERIFY", [](Descriptor& x) { x.flags = IPK_DESC_FLAG_COFACTORED; }},
      {"KEY_IN_SLOT on verify", [](Descriptor& x) { x.flags = IPK_DESC_FLAG_KEY_IN_SLOT; }},
      {"USAGE_SIGN on verify", [](Descriptor& x) { x.flags = IPK_DESC_FLAG_USAGE_SIGN; }},
      {"SLOT on verify", [](Descriptor& x) { x.slot = 1; }},
      {"slot bit 5", [](Descriptor& x) { x.slot = 0x20; }},
      {"DIGEST_BITS 0", [](Descriptor& x) { x.digest_bits = 0; }},
      {"DIGEST_BITS 577", [](Descriptor& x) { x.digest_bits = 577; }},
      {"bytes 6 to 7", [](Descriptor& x) { x.reserved_bytes_6_7 = 1; }},
      {"bytes 12 to 15", [](Descriptor& x) { x.reserved_bytes_12_15 = 0x100; }},
      {"word 7", [](Descriptor& x) { x.reserved_words[2] = 1ull << 63; }},
      {"operand bit 40", [](Descriptor& x) { x.operand_high = 1; }},
      {"operand unaligned", [](Descriptor& x) { x.operand_addr += 4; }},
      {"RESULT_ADDR on verify", [](Descriptor& x) { x.result_addr = kResults; }},
      {"CURVE_ADDR with a ROM curve", [](Descriptor& x) { x.curve_addr = kTable; }},
      {"NOP with a curve", [](Descriptor& x) {
         x = Descriptor();
         x.opcode = IPK_OP_NOP;
         x.curve = IPK_CURVE_P256;
       }},
      {"NOP with an operand address", [](Descriptor& x) {
         x = Descriptor();
         x.opcode = IPK_OP_NOP;
         x.operand_addr = kOperands;
       }},
  };
  for (const Case& c : bad) {
    Descriptor bent = good;
    c.bend(bent);
    // Out-of-window ranges too, so the descriptor check must come first
    bench.setting.window = {0, 0};
    checker.check(predict_job(bent, bench.setting).status == Status::kBadDescriptor,
                  std::string("BAD_DESCRIPTOR before BOUNDS: ") + c.what);
    bench.setting.window = {kBase, kLimit};
  }

  Descriptor nop;
  nop.opcode = IPK_OP_NOP;
  nop.tag = 77;
  Prediction nop_prediction = predict_job(nop, bench.setting);
  checker.check(nop_prediction.status == Status::kOk && nop_prediction.result_words == 0, "NOP is OK with no result");

  // Operand block at the window edge
  int length = 4 + 2 * 4 + 2 * 4;
  Descriptor edge = good;
  bench.memory.put(kLimit - 8 * length, std::vector<uint64_t>{bench.memory.word(kOperands)});
  edge.operand_addr = kLimit - 8 * length;
  checker.check(predict_job(edge, bench.setting).status != Status::kBounds, "operand block ending at the limit");
  edge.operand_addr += 8;
  checker.check(predict_job(edge, bench.setting).status == Status::kBounds, "operand block one word past the limit");
  edge.operand_addr = kBase - 8;
  checker.check(predict_job(edge, bench.setting).status == Status::kBounds, "operand block one word below the base");

  // Bus errors on operand reads and result writes
  bench.memory.fail_reads(kOperands + 8 * 5, kOperands + 8 * 6);
  checker.check(predict_job(good, bench.setting).status == Status::kBusError, "SLVERR inside the operand block");
  bench.memory.clear_errors();
  bench.memory.fail_reads(kOperands + 8 * length, kOperands + 8 * length + 8);
  checker.check(predict_job(good, bench.setting).status == Status::kOk, "error range just past the operand block");
  bench.memory.clear_errors();

  Descriptor mul;
  mul.opcode = IPK_OP_POINT_MUL;
  mul.curve = kCurveP256;
  mul.operand_addr = kOperands;
  mul.result_addr = kResults;
  bench.memory.put(kOperands, q.x, 4);
  bench.memory.put(kOperands + 32, q.y, 4);
  bench.memory.put(kOperands + 64, Bn(0x2cc), 4);
  Prediction product = predict_job(mul, bench.setting);
  Affine expected = p256.mul(Bn(0x2cc), q);
  checker.check(product.status == Status::kOk && product.result_words == 8 && product.result.size() == 8 &&
                    Bn::from_words(Words(product.result.begin(), product.result.begin() + 4)) == expected.x,
                "POINT_MUL result words");
  bench.memory.fail_writes(kResults + 56, kResults + 64);
  checker.check(predict_job(mul, bench.setting).status == Status::kBusError, "DECERR on the last result word");
  bench.memory.clear_errors();
  mul.result_addr = kLimit - 8 * 7;
  Prediction outside = predict_job(mul, bench.setting);
  checker.check(outside.status == Status::kBounds && outside.error_address == mul.result_addr,
                "result block past the limit, with its start as the error address");
  mul.result_addr = kResults;
  bench.memory.put(kOperands + 64, p256.order(), 4);
  checker.check(predict_job(mul, bench.setting).status == Status::kScalarInvalid, "POINT_MUL with k = n");
  bench.memory.put(kOperands + 32, bn_sub(p256.field(), q.y), 4);
  checker.check(predict_job(mul, bench.setting).status == Status::kScalarInvalid, "POINT_MUL on -P with k = n");
  bench.memory.put(kOperands + 32, bn_mod(bn_add(q.y, Bn(1)), p256.field()), 4);
  checker.check(predict_job(mul, bench.setting).status == Status::kPointInvalid,
                "POINT_MUL off the curve with k = n gives POINT_INVALID first");
}

void test_loaded_curves(Checker& checker) {
  Random random(kSeed + 1);
  for (const char* name : {"prime256v1", "sect233k1", "secp128r2", "c2pnb208w1", "sect571r1"}) {
    Curve curve = Curve::named(name);
    Bench bench;
    bench.memory.put(kTable, encode_curve_table(curve, curve.field_words(), curve.order_words()));
    int valid = 0;
    int tampered = 0;
    for (int i = 0; i < 6; ++i) {
      Bn d = random.nonzero_below(curve.order());
      Signed sig = openssl_sign(curve, d, random);
      Affine q = curve.mul_generator(d);
      Descriptor job = verify_job(bench, curve, kCurveLoaded, sig, q);
      valid += predict_job(job, bench.setting).status == Status::kOk;
      Signed bent = sig;
      bent.s = bn_mod(bn_add(sig.s, Bn(1)), curve.order());
      job = verify_job(bench, curve, kCurveLoaded, bent, q);
      tampered += predict_job(job, bench.setting).status == Status::kSigInvalid;
    }
    checker.check(valid == 6 && tampered == 6, std::string(name) + ": loaded-table verification of OpenSSL signatures");

    // Table faults
    Descriptor job = verify_job(bench, curve, kCurveLoaded, openssl_sign(curve, Bn(5), random), curve.mul_generator(Bn(5)));
    std::vector<uint64_t> table = encode_curve_table(curve, curve.field_words(), curve.order_words());
    std::vector<uint64_t> bent = table;
    bent[0] |= 0x20;
    bench.memory.put(kTable, bent);
    checker.check(predict_job(job, bench.setting).status == Status::kCurveInvalid, std::string(name) + ": reserved header bit");
    bent = table;
    bent[0] = (bent[0] & ~IPK_CURVE_WP_MASK) | (uint64_t(1) << IPK_CURVE_WP_SHIFT);
    bench.memory.put(kTable, bent);
    checker.check(predict_job(job, bench.setting).status == Status::kCurveInvalid, std::string(name) + ": WP of 1");
    bent = table;
    int b_word = curve.binary() ? 1 + curve.field_words() : 1 + 2 * curve.field_words();
    for (int w = 0; w < curve.field_words(); ++w) bent[b_word + w] = 0;
    bench.memory.put(kTable, bent);
    checker.check(predict_job(job, bench.setting).status == Status::kCurveInvalid, std::string(name) + ": b = 0");
    bench.memory.put(kTable, table);
    checker.check(predict_job(job, bench.setting).status == Status::kOk, std::string(name) + ": table restored");

    bench.memory.fail_reads(kTable, kTable + 8);
    checker.check(predict_job(job, bench.setting).status == Status::kBusError, std::string(name) + ": header read error");
    bench.memory.clear_errors();
    bench.memory.fail_reads(kTable + 8 * (table.size() - 1), kTable + 8 * table.size());
    checker.check(predict_job(job, bench.setting).status == Status::kBusError, std::string(name) + ": cofactor read error");
    bench.memory.clear_errors();
    bench.setting.window = {kBase, kTable + 8 * (table.size() - 1)};
    checker.check(predict_job(job, bench.setting).status == Status::kBounds, std::string(name) + ": table past the limit");
    bench.setting.window = {kBase, kLimit};

    Descriptor keygen = key_job(IPK_OP_KEY_GEN, kCurveLoaded, 4, IPK_DESC_FLAG_USAGE_SIGN);
    keygen.curve_addr = kTable;
    checker.check(predict_job(keygen, bench.setting).status == Status::kKeyPolicy,
                  std::string(name) + ": key generation on a loaded curve");
  }

  // Prime table with an even p
  Curve p224 = Curve::named("secp224r1");
  Bench bench;
  std::vector<uint64_t> table = encode_curve_table(p224, 4, 4);
  table[1] &= ~uint64_t(1);
  bench.memory.put(kTable, table);
  Descriptor job = verify_job(bench, p224, kCurveLoaded, openssl_sign(p224, Bn(9), random), p224.mul_generator(Bn(9)));
  checker.check(predict_job(job, bench.setting).status == Status::kCurveInvalid, "secp224r1 table with even p");

  // Off the fast path, m must be below 64 wp: x^256 + x^250 + 1 in four words is refused from its
  // header, and x^255 + x^250 + 1 passes the header
  Curve b233 = Curve::named("sect233r1");
  table = encode_curve_table(b233, 4, 4);
  auto with_polynomial = [&](uint64_t m, uint64_t k3) {
    std::vector<uint64_t> bent = table;
    bent[0] = (bent[0] & ~(IPK_CURVE_M_MASK | IPK_CURVE_K3_MASK)) | m << IPK_CURVE_M_SHIFT | k3 << IPK_CURVE_K3_SHIFT;
    bench.memory.put(kTable, bent);
    return predict_job(verify_job(bench, b233, kCurveLoaded, openssl_sign(b233, Bn(9), random), b233.mul_generator(Bn(9))),
                       bench.setting)
        .status;
  };
  checker.check(with_polynomial(256, 250) == Status::kCurveInvalid, "x^256 + x^250 + 1 in four words refused");
  checker.check(with_polynomial(255, 250) != Status::kCurveInvalid, "x^255 + x^250 + 1 in four words passes");
  checker.check(with_polynomial(256, 160) != Status::kCurveInvalid, "x^256 + x^160 + 1 on the fast path passes");
}

void test_key_slots(Checker& checker) {
  Random random(kSeed + 2);
  Bench bench(3);
  const Curve& p256 = *rom_curve(kCurveP256);
  const Curve& b233 = *rom_curve(kCurveB233);
  constexpr int kSlot = 5;

  // Key load
  Bn d = random.nonzero_below(p256.order());
  bench.memory.put(kOperands, d, 4);
  Descriptor load = key_job(IPK_OP_KEY_LOAD, kCurveP256, kSlot, IPK_DESC_FLAG_USAGE_SIGN | IPK_DESC_FLAG_USAGE_ECDH);
  Prediction loaded = predict_job(load, bench.setting);
  Affine q = p256.mul_generator(d);
  std::string why;
  checker.check(loaded.status == Status::kOk && loaded.check == ResultCheck::kExact &&
                    Bn::from_words(Words(loaded.result.begin(), loaded.result.begin() + 4)) == q.x,
                "key load returns d G");
  const KeySlot& slot = bench.slots[kSlot];
  checker.check(slot.valid && !slot.pending && slot.owner == 3 && slot.curve == kCurveP256 && slot.gen == 2,
                "key load leaves the slot valid, owned by context 3, GEN 2");
  checker.check(slot.meta() == (IPK_KEY_META_VALID | IPK_KEY_META_USAGE_SIGN | IPK_KEY_META_USAGE_ECDH |
                                (3u << IPK_KEY_META_OWNER_SHIFT) | (IPK_CURVE_P256 << IPK_KEY_META_CURVE_SHIFT) |
                                (2u << IPK_KEY_META_GEN_SHIFT)),
                "KEY_META word");

  // Sign with the slot, checked by OpenSSL against the loaded key
  Descriptor sign = key_job(IPK_OP_ECDSA_SIGN, kCurveP256, kSlot, IPK_DESC_FLAG_KEY_IN_SLOT);
  sign.digest_bits = 256;
  Bn digest = random.bits(256);
  bench.memory.put(kOperands, digest, 4);
  Prediction signing = predict_job(sign, bench.setting);
  checker.check(signing.status == Status::kOk && signing.check == ResultCheck::kSignature && signing.result_words == 8,
                "sign with a valid slot");
  Signed good = openssl_sign(p256, d, random);
  signing.digest = good.digest;
  signing.digest_bits = good.digest_bits;
  std::vector<uint64_t> written = good.r.words(4);
  for (uint64_t w : good.s.words(4)) written.push_back(w);
  checker.check(check_result(signing, written, &bench.slots, why), "signature by the slot key accepted by the check");
  written[5] ^= 1;
  checker.check(!check_result(signing, written, &bench.slots, why), "bent signature refused by the check");

  // Policy: foreign context, wrong curve, wrong usage
  Bench other = bench;
  other.setting.context = 4;
  other.setting.memory = &other.memory;
  other.setting.slots = &other.slots;
  checker.check(predict_job(sign, other.setting).status == Status::kKeyPolicy, "sign from a foreign context");
  Descriptor foreign_load = load;
  checker.check(predict_job(foreign_load, other.setting).status == Status::kKeyPolicy &&
                    other.slots[kSlot].valid && other.slots[kSlot].owner == 3 && other.slots[kSlot].gen == 2,
                "key load over a foreign key refused, slot untouched");
  Descriptor wrong_curve = sign;
  wrong_curve.curve = kCurveP224;
  checker.check(predict_job(wrong_curve, bench.setting).status == Status::kKeyPolicy, "sign on another curve");

  Descriptor sign_only_load = load;
  sign_only_load.flags = IPK_DESC_FLAG_USAGE_SIGN;
  bench.memory.put(kOperands, d, 4);
  predict_job(sign_only_load, bench.setting);
  checker.check(bench.slots[kSlot].gen == 4, "reloading own slot counts two more generations");
  Descriptor ecdh = key_job(IPK_OP_ECDH, kCurveP256, kSlot, IPK_DESC_FLAG_KEY_IN_SLOT);
  Affine peer = p256.mul_generator(random.nonzero_below(p256.order()));
  bench.memory.put(kOperands, peer.x, 4);
  bench.memory.put(kOperands + 32, peer.y, 4);
  checker.check(predict_job(ecdh, bench.setting).status == Status::kKeyPolicy, "ECDH with a sign-only key");

  // Failed writer wipes the slot
  bench.memory.put(kOperands, p256.order(), 4);
  Prediction failed = predict_job(load, bench.setting);
  checker.check(failed.status == Status::kScalarInvalid && !bench.slots[kSlot].valid && !bench.slots[kSlot].pending &&
                    bench.slots[kSlot].gen == 6 && (bench.slots[kSlot].meta() & 0xffff) == 0,
                "key load of n fails and leaves the slot empty");
  checker.check(predict_job(sign, bench.setting).status == Status::kKeyPolicy, "sign on the wiped slot");

  // Writer failing its descriptor check leaves the slot alone
  bench.memory.put(kOperands, d, 4);
  predict_job(load, bench.setting);
  uint8_t gen = bench.slots[kSlot].gen;
  Descriptor bad_load = load;
  bad_load.digest_bits = 8;
  checker.check(predict_job(bad_load, bench.setting).status == Status::kBadDescriptor && bench.slots[kSlot].valid &&
                    bench.slots[kSlot].gen == gen,
                "bad key load descriptor leaves the slot");

  // Zeroize
  bench.slots.zeroize(kSlot);
  checker.check(!bench.slots[kSlot].valid && bench.slots[kSlot].gen == gen + 1 &&
                    (bench.slots[kSlot].meta() & 0xffff) == 0,
                "zeroize clears metadata and counts a generation");
  checker.check(predict_job(sign, bench.setting).status == Status::kKeyPolicy, "sign after zeroize");

  // Key generation, then ECDH through a peer of known discrete log
  Descriptor keygen = key_job(IPK_OP_KEY_GEN, kCurveB233, 9, IPK_DESC_FLAG_USAGE_ECDH);
  Prediction generated = predict_job(keygen, bench.setting);
  checker.check(generated.status == Status::kOk && generated.check == ResultCheck::kPublicKey && generated.result_words == 8,
                "key generation on B-233");
  Bn secret = random.nonzero_below(b233.order());
  Affine public_key = b233.mul_generator(secret);
  std::vector<uint64_t> q_words = public_key.x.words(4);
  for (uint64_t w : public_key.y.words(4)) q_words.push_back(w);
  checker.check(check_result(generated, q_words, &bench.slots, why) && bench.slots[9].q_known,
                "generated key accepted and recorded");
  std::vector<uint64_t> off_words = q_words;
  off_words[0] ^= 2;
  checker.check(!check_result(generated, off_words, nullptr, why), "off-curve generated key refused");

  Bn t = random.nonzero_below(b233.order());
  Affine tg = b233.mul_generator(t);
  bench.peer_logs[tg.x.hex()] = t;
  Descriptor shared = key_job(IPK_OP_ECDH, kCurveB233, 9, IPK_DESC_FLAG_KEY_IN_SLOT);
  bench.memory.put(kOperands, tg.x, 4);
  bench.memory.put(kOperands + 32, tg.y, 4);
  Prediction exchange = predict_job(shared, bench.setting);
  Affine expected = b233.mul(secret, tg);
  checker.check(exchange.status == Status::kOk && exchange.check == ResultCheck::kExact &&
                    Bn::from_words(exchange.result) == expected.x,
                "ECDH with a generated key predicted through the peer's log");

  // Memory-key ECDH with the order-two point is refused
  Affine order_two;
  PointPtr point(EC_POINT_new(b233.group()));
  BnCtx ctx;
  EC_POINT_set_compressed_coordinates(b233.group(), point.get(), Bn(0).get(), 0, ctx.get());
  order_two = b233.to_affine(point.get());
  Descriptor memory_ecdh = key_job(IPK_OP_ECDH, kCurveB233, 0, 0);
  bench.memory.put(kOperands, order_two.x, 4);
  bench.memory.put(kOperands + 32, order_two.y, 4);
  bench.memory.put(kOperands + 64, Bn(7), 4);
  checker.check(predict_job(memory_ecdh, bench.setting).status == Status::kPointInvalid, "ECDH with x = 0");

  // A key writer needs a usage bit
  Descriptor no_usage = key_job(IPK_OP_KEY_GEN, kCurveP256, 12, 0);
  checker.check(predict_job(no_usage, bench.setting).status == Status::kBadDescriptor, "key generation with no usage bit");

  // A failed write of Q wipes the key that had just become valid
  bench.memory.put(kOperands, d, 4);
  bench.memory.fail_writes(kResults, kResults + 8);
  uint8_t before = bench.slots[kSlot].gen;
  Prediction lost = predict_job(load, bench.setting);
  checker.check(lost.status == Status::kBusError && !bench.slots[kSlot].valid && bench.slots[kSlot].meta() >> 16 == uint8_t(before + 3) &&
                    (bench.slots[kSlot].meta() & 0xffff) == 0,
                "key load whose Q write fails leaves an empty slot, three generations on");
  bench.memory.clear_errors();

  // A KEY_LOAD staged behind a KEY_GEN of its slot replaces the generated key, so the KEY_GEN's
  // Q seen afterwards leaves the slot with the loaded key's Q
  Descriptor first_writer = key_job(IPK_OP_KEY_GEN, kCurveP256, 10, IPK_DESC_FLAG_USAGE_SIGN);
  Prediction first_generated = predict_job(first_writer, bench.setting);
  Bn later_key = random.nonzero_below(p256.order());
  bench.memory.put(kOperands, later_key, 4);
  Prediction later_load = predict_job(key_job(IPK_OP_KEY_LOAD, kCurveP256, 10, IPK_DESC_FLAG_USAGE_SIGN), bench.setting);
  Affine generated_q = p256.mul_generator(random.nonzero_below(p256.order()));
  std::vector<uint64_t> generated_words = generated_q.x.words(4);
  for (uint64_t w : generated_q.y.words(4)) generated_words.push_back(w);
  Affine loaded_q = p256.mul_generator(later_key);
  checker.check(first_generated.status == Status::kOk && later_load.status == Status::kOk &&
                    check_result(first_generated, generated_words, &bench.slots, why),
                "KEY_GEN and the KEY_LOAD behind it predicted OK, the generated Q accepted");
  checker.check(bench.slots[10].q_known && bench.slots[10].q.x == loaded_q.x && bench.slots[10].q.y == loaded_q.y &&
                    bench.slots[10].d_known && bench.slots[10].d == later_key,
                "slot keeps the loaded d and d G after the KEY_GEN's Q is seen");

  // Entropy failure is accepted only once the job is dispatched
  bench.setting.entropy_may_fail = true;
  checker.check(predict_job(memory_ecdh, bench.setting).accepts(Status::kEntropyFail), "ENTROPY_FAIL accepted for ECDH");
  Descriptor bad = memory_ecdh;
  bad.opcode = 9;
  checker.check(!predict_job(bad, bench.setting).accepts(Status::kEntropyFail), "ENTROPY_FAIL not accepted for a bad descriptor");
}


// Zeroize with jobs in flight: readers and a pending writer end KEY_POLICY, a final job keeps
// its status, a writer not yet dispatched goes ahead and the reader behind it uses its key
void test_zeroize_in_flight(Checker& checker) {
  Random random(kSeed + 3);
  Bench bench(2);
  const Curve& p256 = *rom_curve(kCurveP256);
  Bn d = random.nonzero_below(p256.order());
  bench.memory.put(kOperands, d, 4);
  Descriptor load3 = key_job(IPK_OP_KEY_LOAD, kCurveP256, 3, IPK_DESC_FLAG_USAGE_SIGN);
  Descriptor load4 = key_job(IPK_OP_KEY_LOAD, kCurveP256, 4, IPK_DESC_FLAG_USAGE_SIGN);
  predict_job(load3, bench.setting);
  predict_job(load4, bench.setting);
  checker.check(bench.slots[3].gen == 2 && bench.slots[4].gen == 2, "zeroize: two loaded slots at GEN 2");

  Descriptor sign3 = key_job(IPK_OP_ECDSA_SIGN, kCurveP256, 3, IPK_DESC_FLAG_KEY_IN_SLOT);
  sign3.digest_bits = 256;
  Descriptor sign4 = sign3;
  sign4.slot = 4;
  Descriptor sign5 = sign3;
  sign5.slot = 5;
  Descriptor load5 = load4;
  load5.slot = 5;
  std::vector<Descriptor> descriptors = {sign3, sign3, sign3, sign3, load4, sign4, load5, sign5, sign5};
  std::vector<Prediction> predictions;
  for (const Descriptor& descriptor : descriptors) predictions.push_back(predict_job(descriptor, bench.setting));
  checker.check(bench.slots[4].gen == 4 && bench.slots[5].gen == 2, "zeroize: GEN 4 and 2 counted for the writers");
  std::vector<ZeroizeStage> stages = {ZeroizeStage::kFinal,   ZeroizeStage::kRunning, ZeroizeStage::kNotFinal,
                                      ZeroizeStage::kMaybeFinal, ZeroizeStage::kRunning, ZeroizeStage::kWaiting,
                                      ZeroizeStage::kWaiting, ZeroizeStage::kWaiting, ZeroizeStage::kUnfetched};
  std::vector<ZeroizeJob> in_flight;
  for (size_t i = 0; i < descriptors.size(); ++i) in_flight.push_back({&descriptors[i], &predictions[i], stages[i]});
  predict_zeroize(bench.slots, (1u << 3) | (1u << 4) | (1u << 5), in_flight);

  checker.check(predictions[0].status == Status::kOk && predictions[0].check == ResultCheck::kSignature,
                "zeroize: a final signer keeps OK and its check");
  checker.check(predictions[1].status == Status::kKeyPolicy && predictions[1].also.empty() &&
                    predictions[1].result_words == 0,
                "zeroize: a running signer ends KEY_POLICY");
  checker.check(predictions[2].status == Status::kKeyPolicy && predictions[2].also.empty(),
                "zeroize: a signer whose status is not final ends KEY_POLICY");
  checker.check(predictions[3].status == Status::kOk && predictions[3].accepts(Status::kKeyPolicy) &&
                    predictions[3].check == ResultCheck::kSignature,
                "zeroize: a signer that may be final accepts OK with its check, or KEY_POLICY");
  checker.check(predictions[4].status == Status::kKeyPolicy && predictions[4].result_words == 0,
                "zeroize: the writer of a pending slot ends KEY_POLICY");
  checker.check(predictions[5].status == Status::kKeyPolicy, "zeroize: a signer held behind that writer finds the slot empty");
  checker.check(predictions[6].status == Status::kOk, "zeroize: a writer not yet dispatched goes ahead");
  checker.check(predictions[7].status == Status::kKeyPolicy && predictions[7].also.empty(),
                "zeroize: a signer fetched behind that writer still ends KEY_POLICY");
  checker.check(predictions[8].status == Status::kOk && predictions[8].check == ResultCheck::kSignature,
                "zeroize: a signer fetched after the zeroize signs with the new key");
  checker.check(bench.slots[3].meta() == (3u << IPK_KEY_META_GEN_SHIFT), "zeroize: slot 3 empty at GEN 3");
  checker.check(bench.slots[4].meta() == (4u << IPK_KEY_META_GEN_SHIFT),
                "zeroize: slot 4 empty at GEN 4, the cut writer counting its reservation only");
  checker.check(bench.slots[5].valid && bench.slots[5].d_known && bench.slots[5].gen == 3,
                "zeroize: slot 5 valid with the new key at GEN 3");

  // A writer refused against the old owner would need a new prediction
  Bench foreign(1);
  foreign.memory.put(kOperands, d, 4);
  predict_job(load3, bench.setting);
  foreign.slots = bench.slots;
  Descriptor refused = load3;
  Prediction refusal = predict_job(refused, foreign.setting);
  std::vector<ZeroizeJob> waiting = {{&refused, &refusal, ZeroizeStage::kWaiting}};
  bool thrown = false;
  try {
    predict_zeroize(foreign.slots, 1u << 3, waiting);
  } catch (const std::logic_error&) {
    thrown = true;
  }
  checker.check(refusal.status == Status::kKeyPolicy && thrown, "zeroize: a refused waiting writer is not guessed");
}

// A writer whose reservation waits behind a sweep when its slot is zeroized holds no copy of the
// slot, so it goes ahead after the sweep; the same writer with the slot PENDING for it ends
// KEY_POLICY
void test_zeroize_reserving(Checker& checker) {
  Random random(kSeed + 4);
  const Curve& b233 = *rom_curve(kCurveB233);
  for (bool pending : {false, true}) {
    Bench bench(1);
    bench.slots.zeroize_all();
    bench.memory.put(kOperands, random.nonzero_below(b233.order()), 4);
    Descriptor load = key_job(IPK_OP_KEY_LOAD, kCurveB233, 9, IPK_DESC_FLAG_USAGE_SIGN);
    Descriptor gen = key_job(IPK_OP_KEY_GEN, kCurveB233, 10, IPK_DESC_FLAG_USAGE_ECDH);
    Prediction load_prediction = predict_job(load, bench.setting);
    Prediction gen_prediction = predict_job(gen, bench.setting);
    checker.check(load_prediction.status == Status::kOk && gen_prediction.status == Status::kOk,
                  "zeroize: both writers predicted OK before the zeroize");
    ZeroizeStage stage = pending ? ZeroizeStage::kRunning : ZeroizeStage::kReserving;
    std::vector<ZeroizeJob> open = {{&load, &load_prediction, stage}, {&gen, &gen_prediction, stage}};
    predict_zeroize(bench.slots, ~0u, open);
    std::string label = pending ? "zeroize: writers with their slots PENDING" : "zeroize: writers waiting for their reservations";
    Status expected = pending ? Status::kKeyPolicy : Status::kOk;
    checker.check(load_prediction.status == expected && load_prediction.also.empty() &&
                      gen_prediction.status == expected && gen_prediction.also.empty(),
                  label + " end " + status_name(expected));
    // GEN: 1 from the first zeroize, then the reservation and the zeroize, and a commit if it goes ahead
    uint32_t gen_count = pending ? 3 : 4;
    uint32_t state = pending ? 0 : uint32_t(IPK_KEY_META_VALID);
    checker.check((bench.slots[9].meta() & (IPK_KEY_META_VALID | IPK_KEY_META_PENDING | IPK_KEY_META_GEN_MASK)) ==
                      (state | gen_count << IPK_KEY_META_GEN_SHIFT),
                  label + ": slot 9 state and GEN");
    checker.check((bench.slots[10].meta() & (IPK_KEY_META_VALID | IPK_KEY_META_GEN_MASK)) ==
                      (state | gen_count << IPK_KEY_META_GEN_SHIFT),
                  label + ": slot 10 state and GEN");
  }

  // A reader has no reservation to wait for
  Bench bench(1);
  bench.memory.put(kOperands, random.nonzero_below(b233.order()), 4);
  predict_job(key_job(IPK_OP_KEY_LOAD, kCurveB233, 9, IPK_DESC_FLAG_USAGE_SIGN), bench.setting);
  Descriptor sign = key_job(IPK_OP_ECDSA_SIGN, kCurveB233, 9, IPK_DESC_FLAG_KEY_IN_SLOT);
  sign.digest_bits = 240;
  Prediction prediction = predict_job(sign, bench.setting);
  checker.check(prediction.status == Status::kOk && prediction.reaches_dispatch, "zeroize: a reader of a loaded slot reaches dispatch");
  std::vector<ZeroizeJob> open = {{&sign, &prediction, ZeroizeStage::kReserving}};
  bool thrown = false;
  try {
    predict_zeroize(bench.slots, 1u << 9, open);
  } catch (const std::logic_error&) {
    thrown = true;
  }
  checker.check(thrown, "zeroize: a reader given a writer's stage is refused");
}

}  // namespace

void test_jobs(Checker& checker) {
  Window window{0x10000, 0x20000};
  checker.check(range_in_window(window, 0x10000, 8), "window: first words");
  checker.check(range_in_window(window, 0x1ffc0, 8), "window: last words");
  checker.check(!range_in_window(window, 0x1ffc8, 8), "window: one word past the limit");
  checker.check(!range_in_window(window, 0xfff8, 8), "window: one word below the base");
  checker.check(!range_in_window(Window{0x20000, 0x10000}, 0x18000, 1), "window: limit below base is empty");
  checker.check(!range_in_window(Window{0, kAddressSpan}, kAddressSpan - 8, 2), "window: wrap at the top of memory");
  checker.check(range_in_window(Window{0, kAddressSpan}, kAddressSpan - 16, 2), "window: top of memory");

  test_layouts(checker);
  test_descriptor_checks(checker);
  test_loaded_curves(checker);
  test_key_slots(checker);
  test_zeroize_in_flight(checker);
  test_zeroize_reserving(checker);
}
