#include "ipk_job.h"

#include <stdexcept>

namespace ipk {

namespace {

std::shared_ptr<const Curve> rom_curve_shared(uint8_t id) {
  static std::map<uint8_t, std::shared_ptr<const Curve>> cache;
  static const std::map<uint8_t, const char*> names = {
      {kCurveP256, "prime256v1"}, {kCurveP224, "secp224r1"}, {kCurveB233, "sect233r1"}, {kCurveB283, "sect283r1"}};
  auto& entry = cache[id];
  if (entry) return entry;
  if (id == kCurveEd25519) {
    entry = std::make_shared<const Curve>(Curve::edwards25519());
    return entry;
  }
  auto name = names.find(id);
  if (name == names.end()) return nullptr;
  entry = std::make_shared<const Curve>(Curve::named(name->second));
  return entry;
}

int words_for_bits(int bits) { return (bits + 63) / 64; }

uint64_t field(uint64_t word, int shift, uint64_t mask) { return (word & mask) >> shift; }

Bn read_number(const MemoryView& memory, uint64_t address, int words) {
  Words values(words);
  for (int i = 0; i < words; ++i) values[i] = memory.word(address + 8 * i);
  return Bn::from_words(values);
}

Affine read_point(const MemoryView& memory, uint64_t address, int wp) {
  Affine point;
  point.x = read_number(memory, address, wp);
  point.y = read_number(memory, address + 8 * wp, wp);
  return point;
}

void append(std::vector<uint64_t>& words, const Bn& value, int count) {
  Words part = value.words(count);
  words.insert(words.end(), part.begin(), part.end());
}

bool below_field(bool binary, int degree, const Bn& field_value, const Bn& value) {
  return binary ? value.bits() <= degree : value < field_value;
}

struct Shape {
  bool binary = false;
  bool edwards = false;
  int wp = 0;
  int wn = 0;
  int degree = 0;
  bool loaded = false;
  std::shared_ptr<const Curve> curve;
};

Status fail(Prediction& prediction, Status status) {
  prediction.status = status;
  prediction.result_words = 0;
  prediction.check = ResultCheck::kNone;
  prediction.result.clear();
  return status;
}

bool descriptor_fields_ok(const Descriptor& d) {
  Op op = static_cast<Op>(d.opcode);
  if (d.opcode > static_cast<uint8_t>(Op::kEddsaVerify)) return false;
  if ((d.flags & 0xf0) || (d.slot & 0xe0) || d.reserved_bytes_6_7 || d.reserved_bytes_12_15) return false;
  for (uint64_t word : d.reserved_words) {
    if (word) return false;
  }
  if (d.operand_high || d.result_high || d.curve_high) return false;

  if (op == Op::kNop) {
    bool curve_ok = spec::kNopNeedsCurveZero ? d.curve == 0 : d.curve <= kLastCurve;
    return curve_ok && !d.flags && !d.slot && !d.digest_bits && !d.operand_addr && !d.result_addr && !d.curve_addr;
  }
  if (d.curve > kLastCurve) return false;

  // The operation against the form of a ROM curve; a loaded curve's form waits for its header
  bool ecdsa = op == Op::kSign || op == Op::kVerify;
  if (d.curve != kCurveLoaded && (rom_curve_shared(d.curve)->edwards() ? ecdsa : op == Op::kEddsaVerify)) return false;
  if ((d.flags & Descriptor::kCofactored) && op != Op::kEddsaVerify) return false;

  bool signs = ecdsa;
  bool reads_slot = op == Op::kSign || op == Op::kEcdh;
  bool writes_slot = op == Op::kKeyGen || op == Op::kKeyLoad;
  bool key_in_slot = d.flags & Descriptor::kKeyInSlot;
  bool usage = d.flags & (Descriptor::kUsageSign | Descriptor::kUsageEcdh);

  if (key_in_slot && !reads_slot) return false;
  if (usage ? !writes_slot : writes_slot) return false;
  if (d.slot && !(writes_slot || (reads_slot && key_in_slot))) return false;
  if (signs ? (d.digest_bits < 1 || d.digest_bits > 576) : d.digest_bits != 0) return false;

  bool has_operand = op != Op::kKeyGen;
  bool has_result = op != Op::kVerify && op != Op::kEddsaVerify;
  bool has_table = d.curve == kCurveLoaded;
  if (!has_operand && d.operand_addr) return false;
  if (!has_result && d.result_addr) return false;
  if (!has_table && d.curve_addr) return false;
  if ((d.operand_addr | d.result_addr | d.curve_addr) & 7) return false;
  return true;
}

// Header rules of a loaded table
bool header_ok(uint64_t header, Shape& shape) {
  uint64_t field_type = field(header, 0, 0xf);
  bool penta = header & 0x10;
  shape.wp = static_cast<int>(field(header, 8, 0xf00));
  shape.wn = static_cast<int>(field(header, 12, 0xf000));
  int m = static_cast<int>(field(header, 16, 0xfff0000ull));
  int k1 = static_cast<int>(field(header, 28, 0xfff0000000ull));
  int k2 = static_cast<int>(field(header, 40, 0xfff0000000000ull));
  int k3 = static_cast<int>(field(header, 52, 0xfff0000000000000ull));
  if (field_type > 2 || (header & 0xe0)) return false;
  if (shape.wp < 2 || shape.wp > 9 || shape.wn < 2 || shape.wn > 9) return false;
  shape.binary = field_type == 1;
  shape.edwards = field_type == 2;
  shape.degree = m;
  if (!shape.binary) return !penta && !m && !k1 && !k2 && !k3;
  if (m < 128 || m > 576 || shape.wp != words_for_bits(m)) return false;

  // "A polynomial off the fast path needs m below 64 wp, because carry-less Montgomery mode
  // holds f in wp words." M, K3 and WP are all in the header, so this is a header rule.
  bool fast_path = m - k3 >= 64 && 3 * (m - k3) >= m - 1;
  if (!fast_path && m >= 64 * shape.wp) return false;

  if (penta) return m > k3 && k3 > k2 && k2 > k1 && k1 >= 1;
  return !k1 && !k2 && m > k3 && k3 >= 1;
}

// Body rules of a loaded table, then the curve itself
bool body_ok(const MemoryView& memory, uint64_t address, uint64_t header, Shape& shape, bool& predictable) {
  uint64_t at = address + 8;
  Bn p;
  int wp = shape.wp;
  if (!shape.binary) {
    p = read_number(memory, at, wp);
    at += 8 * wp;
    if (!BN_is_odd(p.get()) || p.bits() < 128 || p.bits() > 576 || wp != words_for_bits(p.bits())) return false;
    shape.degree = p.bits();
  } else {
    int m = shape.degree;
    bool penta = header & 0x10;
    p = Bn(0);
    BN_set_bit(p.get(), m);
    BN_set_bit(p.get(), 0);
    BN_set_bit(p.get(), static_cast<int>(field(header, 52, 0xfff0000000000000ull)));
    if (penta) {
      BN_set_bit(p.get(), static_cast<int>(field(header, 28, 0xfff0000000ull)));
      BN_set_bit(p.get(), static_cast<int>(field(header, 40, 0xfff0000000000ull)));
    }
    if (m < 128 || m > 576 || wp != words_for_bits(m)) return false;
  }
  Bn a = read_number(memory, at, wp);
  Bn b = read_number(memory, at + 8 * wp, wp);
  Affine g = read_point(memory, at + 16 * wp, wp);
  at += 32 * wp;
  Bn n = read_number(memory, at, shape.wn);
  Bn h = read_number(memory, at + 8 * shape.wn, 1);

  for (const Bn* value : {&a, &b, &g.x, &g.y}) {
    if (!below_field(shape.binary, shape.degree, p, *value)) return false;
  }
  if (b.is_zero() || !BN_is_odd(n.get()) || shape.wn != words_for_bits(n.bits()) || h.is_zero()) return false;

  // Edwards, with d in b's place: a nonzero and not d, a a square and d not by Euler's criterion
  if (shape.edwards) {
    if (a.is_zero() || a == b) return false;
    BnCtx ctx;
    Bn half = bn_rshift(bn_sub(p, Bn(1)), 1);
    Bn a_power;
    Bn d_power;
    BN_mod_exp(a_power.get(), a.get(), half.get(), p.get(), ctx.get());
    BN_mod_exp(d_power.get(), b.get(), half.get(), p.get(), ctx.get());
    if (!a_power.is_one() || d_power != bn_sub(p, Bn(1))) return false;

    // Results have a meaning only over a prime field with G of order n on the curve
    std::shared_ptr<Curve> curve = Curve::edwards("loaded", p, a, b, g, n, h);
    predictable = BN_check_prime(p.get(), ctx.get(), nullptr) == 1 && curve->on_curve(g) &&
                  curve->is_identity(curve->mul(n, g));
    if (predictable) shape.curve = curve;
    return true;
  }

  // A table that OpenSSL cannot form a group from gives results without meaning
  std::shared_ptr<Curve> curve = Curve::from_parameters(shape.binary, p, a, b, g, n, h);
  predictable = curve && curve->on_curve(g);
  if (predictable) shape.curve = curve;
  return true;
}

uint64_t operand_words(const Descriptor& d, const Shape& shape) {
  int wd = words_for_bits(d.digest_bits);
  bool in_slot = d.flags & Descriptor::kKeyInSlot;
  switch (static_cast<Op>(d.opcode)) {
    case Op::kSign: return wd + (in_slot ? 0 : shape.wn);
    case Op::kVerify: return wd + 2 * shape.wn + 2 * shape.wp;
    case Op::kEcdh: return 2 * shape.wp + (in_slot ? 0 : shape.wn);
    case Op::kKeyLoad: return shape.wn;
    case Op::kPointMul: return 2 * shape.wp + shape.wn;
    case Op::kEddsaVerify: return 2 * shape.wn + 4 * shape.wp;
    default: return 0;
  }
}

uint64_t result_words(const Descriptor& d, const Shape& shape) {
  switch (static_cast<Op>(d.opcode)) {
    case Op::kSign: return 2 * shape.wn;
    case Op::kEcdh: return shape.wp;
    case Op::kKeyGen:
    case Op::kKeyLoad:
    case Op::kPointMul: return 2 * shape.wp;
    default: return 0;
  }
}

// Slot rules at dispatch; returns KEY_POLICY or OK and marks a writer's slot PENDING
Status dispatch_slot(const Descriptor& d, const JobSetting& setting, bool& writer) {
  Op op = static_cast<Op>(d.opcode);
  writer = op == Op::kKeyGen || op == Op::kKeyLoad;
  bool reader = (op == Op::kSign || op == Op::kEcdh) && (d.flags & Descriptor::kKeyInSlot);
  if (!writer && !reader) return Status::kOk;
  KeySlot& slot = (*setting.slots)[d.slot];

  if (writer) {
    if ((slot.valid || slot.pending) && slot.owner != setting.context) return Status::kKeyPolicy;
    slot.pending = true;
    slot.valid = false;
    slot.owner = setting.context;
    slot.curve = d.curve;
    slot.usage_sign = d.flags & Descriptor::kUsageSign;
    slot.usage_ecdh = d.flags & Descriptor::kUsageEcdh;
    slot.d_known = false;
    slot.q_known = false;
    slot.write = setting.slots->next_write();
    ++slot.gen;
    return Status::kOk;
  }

  bool usage_ok = op == Op::kSign ? slot.usage_sign : slot.usage_ecdh;
  if (!slot.valid || slot.owner != setting.context || slot.curve != d.curve || !usage_ok) return Status::kKeyPolicy;
  return Status::kOk;
}

// A wiped slot is empty, exactly as after a zeroize
void writer_done(KeySlot& slot, bool committed) {
  if (!committed) {
    uint8_t gen = slot.gen + 1;
    slot = KeySlot();
    slot.gen = gen;
    return;
  }
  slot.pending = false;
  slot.valid = true;
  ++slot.gen;
}

}  // namespace

const Curve* rom_curve(uint8_t id) { return rom_curve_shared(id).get(); }

bool secret_operation(uint8_t opcode) {
  Op op = static_cast<Op>(opcode);
  return op == Op::kSign || op == Op::kEcdh || op == Op::kKeyGen || op == Op::kKeyLoad || op == Op::kPointMul;
}

std::array<uint64_t, 8> Descriptor::encode() const {
  std::array<uint64_t, 8> words{};
  words[0] = uint64_t(opcode) | uint64_t(curve) << 8 | uint64_t(flags) << 16 | uint64_t(slot) << 24 |
             uint64_t(digest_bits) << 32 | uint64_t(reserved_bytes_6_7) << 48;
  words[1] = uint64_t(tag) | uint64_t(reserved_bytes_12_15) << 32;
  words[2] = operand_addr | operand_high << kAddressBits;
  words[3] = result_addr | result_high << kAddressBits;
  words[4] = curve_addr | curve_high << kAddressBits;
  for (int i = 0; i < 3; ++i) words[5 + i] = reserved_words[i];
  return words;
}

Descriptor Descriptor::decode(const std::array<uint64_t, 8>& words) {
  Descriptor d;
  d.opcode = words[0] & 0xff;
  d.curve = (words[0] >> 8) & 0xff;
  d.flags = (words[0] >> 16) & 0xff;
  d.slot = (words[0] >> 24) & 0xff;
  d.digest_bits = (words[0] >> 32) & 0xffff;
  d.reserved_bytes_6_7 = words[0] >> 48;
  d.tag = words[1] & 0xffffffff;
  d.reserved_bytes_12_15 = words[1] >> 32;
  d.operand_addr = words[2] & (kAddressSpan - 1);
  d.operand_high = words[2] >> kAddressBits;
  d.result_addr = words[3] & (kAddressSpan - 1);
  d.result_high = words[3] >> kAddressBits;
  d.curve_addr = words[4] & (kAddressSpan - 1);
  d.curve_high = words[4] >> kAddressBits;
  for (int i = 0; i < 3; ++i) d.reserved_words[i] = words[5 + i];
  return d;
}

Completion Completion::decode(uint64_t word0, uint64_t word1) {
  Completion c;
  c.tag = word0 & 0xffffffff;
  c.index = (word0 >> 32) & 0xffff;
  c.status = (word0 >> 48) & 0xff;
  c.phase = (word0 >> 63) & 1;
  c.result_words = word1 & 0xffff;
  c.reserved_zero = ((word0 >> 56) & 0x7f) == 0 && (word1 >> 16) == 0;
  return c;
}

int table_words(bool binary, int wp, int wn) { return binary ? 2 + 4 * wp + wn : 2 + 5 * wp + wn; }

std::vector<uint64_t> encode_curve_table(const Curve& curve, int wp, int wn) {
  uint64_t header = uint64_t(wp) << 8 | uint64_t(wn) << 12;
  if (curve.edwards()) header |= 2;
  if (curve.binary()) {
    const std::vector<int>& poly = curve.polynomial();
    header |= 1 | uint64_t(curve.degree()) << 16 | uint64_t(poly[1]) << 52;
    if (poly.size() == 5) header |= 0x10 | uint64_t(poly[3]) << 28 | uint64_t(poly[2]) << 40;
  }
  std::vector<uint64_t> table = {header};
  if (!curve.binary()) append(table, curve.field(), wp);
  append(table, curve.a(), wp);
  append(table, curve.b(), wp);
  append(table, curve.generator().x, wp);
  append(table, curve.generator().y, wp);
  append(table, curve.order(), wn);
  append(table, curve.cofactor(), 1);
  return table;
}

uint32_t KeySlot::meta() const {
  return uint32_t(valid) | uint32_t(pending) << 1 | uint32_t(usage_sign) << 2 | uint32_t(usage_ecdh) << 3 |
         uint32_t(owner & 0xf) << 4 | uint32_t(curve) << 8 | uint32_t(gen) << 16;
}


void KeySlots::zeroize(int slot) {
  KeySlot& s = slots_.at(slot);
  uint8_t gen = s.gen + 1;
  s = KeySlot();
  s.gen = gen;
}

void KeySlots::zeroize_all() {
  for (int i = 0; i < kKeySlots; ++i) zeroize(i);
}

namespace {

// Steps 1 to 4 happen before dispatch, so only later outcomes can meet an entropy failure
Prediction predict_steps(const Descriptor& d, const JobSetting& setting, bool& dispatched) {
  Prediction prediction;
  const MemoryView& memory = *setting.memory;
  Op op = static_cast<Op>(d.opcode);
  dispatched = false;

  // 1. Descriptor fields
  if (!descriptor_fields_ok(d)) {
    fail(prediction, Status::kBadDescriptor);
    return prediction;
  }
  if (op == Op::kNop) return prediction;

  // 2. Key jobs need a ROM curve
  bool key_in_slot = d.flags & Descriptor::kKeyInSlot;
  bool loaded = d.curve == kCurveLoaded;
  if (loaded && (op == Op::kKeyGen || op == Op::kKeyLoad || key_in_slot)) {
    fail(prediction, Status::kKeyPolicy);
    return prediction;
  }

  // 3. Loaded curve header
  Shape shape;
  uint64_t header = 0;
  if (loaded) {
    shape.loaded = true;
    if (!range_in_window(setting.window, d.curve_addr, 1)) {
      fail(prediction, Status::kBounds);
      prediction.error_address = d.curve_addr;
      return prediction;
    }
    if (memory.read_fails(d.curve_addr, 1)) {
      fail(prediction, Status::kBusError);
      return prediction;
    }
    header = memory.word(d.curve_addr);
    if (!header_ok(header, shape)) {
      fail(prediction, Status::kCurveInvalid);
      return prediction;
    }

    // The operation against the form of the loaded curve
    bool ecdsa = op == Op::kSign || op == Op::kVerify;
    if (shape.edwards ? ecdsa : op == Op::kEddsaVerify) {
      fail(prediction, Status::kBadDescriptor);
      return prediction;
    }
  } else {
    shape.curve = rom_curve_shared(d.curve);
    shape.binary = shape.curve->binary();
    shape.edwards = shape.curve->edwards();
    shape.degree = shape.curve->degree();
    shape.wp = shape.curve->field_words();
    shape.wn = shape.curve->order_words();
  }

  // 4. Ranges: curve table, operand block, result block
  uint64_t table_length = loaded ? table_words(shape.binary, shape.wp, shape.wn) : 0;
  uint64_t operands = operand_words(d, shape);
  uint64_t results = result_words(d, shape);
  const std::pair<uint64_t, uint64_t> ranges[] = {
      {loaded ? d.curve_addr : 0, table_length}, {d.operand_addr, operands}, {d.result_addr, results}};
  for (const auto& range : ranges) {
    if (range.second && !range_in_window(setting.window, range.first, range.second)) {
      fail(prediction, Status::kBounds);
      prediction.error_address = range.first;
      return prediction;
    }
  }

  // 5. Slot policy at dispatch
  bool writer = false;
  if (dispatch_slot(d, setting, writer) != Status::kOk) {
    fail(prediction, Status::kKeyPolicy);
    return prediction;
  }
  KeySlot* slot = (writer || key_in_slot) ? &(*setting.slots)[d.slot] : nullptr;
  auto writer_failed = [&]() {
    if (writer) writer_done(*slot, false);
  };
  if (writer) prediction.slot = d.slot;
  if (slot) prediction.slot_write = slot->write;

  dispatched = true;
  prediction.reaches_dispatch = true;

  // 6. Reads of the table body and the operands
  if ((loaded && memory.read_fails(d.curve_addr + 8, table_length - 1)) ||
      (operands && memory.read_fails(d.operand_addr, operands))) {
    fail(prediction, Status::kBusError);
    writer_failed();
    return prediction;
  }

  // 7. Table body
  if (loaded) {
    bool meaningful = true;
    if (!body_ok(memory, d.curve_addr, header, shape, meaningful)) {
      fail(prediction, Status::kCurveInvalid);
      return prediction;
    }
    if (!meaningful) {
      prediction.predictable = false;
      prediction.note = "loaded table gives results without meaning";
      return prediction;
    }
  }
  const Curve& curve = *shape.curve;
  prediction.curve = shape.curve;

  // 8. Operation checks, then the result
  int wd = words_for_bits(d.digest_bits);
  int wp = shape.wp;
  int wn = shape.wn;
  uint64_t at = d.operand_addr;
  prediction.result_addr = d.result_addr;
  prediction.result_words = static_cast<uint16_t>(results);

  switch (op) {
    case Op::kVerify: {
      Bn digest = read_number(memory, at, wd);
      Bn r = read_number(memory, at + 8 * wd, wn);
      Bn s = read_number(memory, at + 8 * (wd + wn), wn);
      Affine q = read_point(memory, at + 8 * (wd + 2 * wn), wp);
      Outcome outcome = predict_verify(curve, digest, d.digest_bits, r, s, q);
      prediction.status = outcome.status;
      prediction.result_words = 0;
      return prediction;
    }

    case Op::kSign: {
      prediction.digest = read_number(memory, at, wd);
      prediction.digest_bits = d.digest_bits;
      if (key_in_slot) {
        if (!slot->q_known) {
          prediction.note = "slot public key not observed, signature left unchecked";
          prediction.check = ResultCheck::kNone;
        } else {
          prediction.public_key = slot->q;
          prediction.check = ResultCheck::kSignature;
        }
      } else {
        Bn key = read_number(memory, at + 8 * wd, wn);
        if (key.is_zero() || key >= curve.order()) {
          fail(prediction, Status::kScalarInvalid);
          return prediction;
        }
        prediction.public_key = curve.mul_generator(key);
        prediction.check = ResultCheck::kSignature;
      }
      break;
    }

    case Op::kEcdh: {
      Affine peer = read_point(memory, at, wp);
      Status point_status = check_input_point(curve, peer);
      if (point_status == Status::kOk && curve.edwards() && curve.is_identity(curve.mul(curve.cofactor(), peer))) {
        point_status = Status::kPointInvalid;
      }
      if (point_status != Status::kOk) {
        fail(prediction, point_status);
        return prediction;
      }
      Bn key;
      bool key_known = true;
      if (key_in_slot) {
        if (slot->d_known) {
          key = slot->d;
        } else if (slot->q_known && setting.peer_logs && setting.peer_logs->count(peer.x.hex())) {
          // x(d t G) = x(t Q) for a peer t G, and on an Edwards curve y(h d t G) = y(t Q)
          Affine shared = curve.mul(setting.peer_logs->at(peer.x.hex()), slot->q);
          if (curve.is_identity(shared)) {
            fail(prediction, Status::kPointInvalid);
            return prediction;
          }
          prediction.check = ResultCheck::kExact;
          append(prediction.result, curve.edwards() ? shared.y : shared.x, wp);
          break;
        } else {
          key_known = false;
        }
      } else {
        key = read_number(memory, at + 16 * wp, wn);
      }
      if (!key_known) {
        prediction.note = "ECDH with an unknown slot key, result left unchecked";
        prediction.check = ResultCheck::kNone;
        break;
      }
      Outcome outcome = predict_ecdh(curve, key, peer);
      if (outcome.status != Status::kOk) {
        fail(prediction, outcome.status);
        return prediction;
      }
      prediction.check = ResultCheck::kExact;
      append(prediction.result, outcome.result[0], wp);
      break;
    }

    case Op::kKeyGen:
      prediction.check = ResultCheck::kPublicKey;
      break;

    case Op::kKeyLoad: {
      Bn key = read_number(memory, at, wn);
      Outcome outcome = predict_key_load(curve, key);
      if (outcome.status != Status::kOk) {
        fail(prediction, outcome.status);
        writer_failed();
        return prediction;
      }
      Affine q;
      q.x = outcome.result[0];
      q.y = outcome.result[1];
      prediction.check = ResultCheck::kExact;
      append(prediction.result, q.x, wp);
      append(prediction.result, q.y, wp);
      slot->d = key;
      slot->d_known = true;
      slot->q = q;
      slot->q_known = true;
      break;
    }

    case Op::kPointMul: {
      Affine point = read_point(memory, at, wp);
      Bn k = read_number(memory, at + 16 * wp, wn);
      Outcome outcome = predict_point_mul(curve, k, point);
      if (outcome.status != Status::kOk) {
        fail(prediction, outcome.status);
        return prediction;
      }
      prediction.check = ResultCheck::kExact;
      append(prediction.result, outcome.result[0], wp);
      append(prediction.result, outcome.result[1], wp);
      break;
    }

    case Op::kEddsaVerify: {
      Bn k = read_number(memory, at, wn);
      Bn s = read_number(memory, at + 8 * wn, wn);
      Affine r = read_point(memory, at + 16 * wn, wp);
      Affine a = read_point(memory, at + 8 * (2 * wn + 2 * wp), wp);
      Outcome outcome = predict_eddsa_verify(curve, k, s, r, a, d.flags & Descriptor::kCofactored);
      prediction.status = outcome.status;
      prediction.result_words = 0;
      return prediction;
    }

    case Op::kNop: break;
  }

  // Writer commits before its result goes out
  if (writer) {
    bool known_d = slot->d_known;
    Bn key = slot->d;
    Affine q = slot->q;
    bool known_q = slot->q_known;
    writer_done(*slot, true);
    slot->d_known = known_d;
    slot->d = key;
    slot->q_known = known_q;
    slot->q = q;
  }

  // Result write
  if (results && memory.write_fails(d.result_addr, results)) {
    prediction.status = Status::kBusError;
    prediction.result_words = 0;
    prediction.check = ResultCheck::kNone;
    prediction.result.clear();
    // A failed write of Q wipes the key that had just become valid
    if (writer) writer_done(*slot, false);
  }
  return prediction;
}

}  // namespace

Prediction predict_job(const Descriptor& d, const JobSetting& setting) {
  bool dispatched = false;
  Prediction prediction = predict_steps(d, setting, dispatched);
  if (dispatched && setting.entropy_may_fail && secret_operation(d.opcode)) {
    prediction.also.insert(Status::kEntropyFail);
  }
  return prediction;
}

void predict_zeroize(KeySlots& slots, uint32_t cleared, const std::vector<ZeroizeJob>& jobs) {
  for (int index = 0; index < kKeySlots; ++index) {
    if (!((cleared >> index) & 1)) continue;

    // The slots hold the effect of every predicted job. A writer cut short gets one GEN step
    // (its reservation) where the prediction counted two, and the zeroize adds one.
    int gen_step = 1;
    bool renewed = false;
    for (const ZeroizeJob& job : jobs) {
      const Descriptor& d = *job.descriptor;
      Prediction& prediction = *job.prediction;
      Op op = static_cast<Op>(d.opcode);
      bool writer = op == Op::kKeyGen || op == Op::kKeyLoad;
      bool reader = (op == Op::kSign || op == Op::kEcdh) && (d.flags & Descriptor::kKeyInSlot);
      if (d.slot != index || !(writer || reader)) continue;
      bool unsent = job.stage == ZeroizeStage::kUnfetched || job.stage == ZeroizeStage::kWaiting ||
                    job.stage == ZeroizeStage::kReserving;
      if (writer && unsent && prediction.status == Status::kKeyPolicy &&
          !prediction.reaches_dispatch) {
        throw std::logic_error("a writer refused before the zeroize must be predicted again after it");
      }
      if (!prediction.reaches_dispatch) continue;

      if (writer) {
        switch (job.stage) {
          case ZeroizeStage::kUnfetched:
          case ZeroizeStage::kWaiting:
          case ZeroizeStage::kReserving: renewed = true; break;
          case ZeroizeStage::kRunning:
            fail(prediction, Status::kKeyPolicy);
            prediction.also.clear();
            --gen_step;
            renewed = false;
            break;
          // The commit the prediction counted did happen, and the zeroize clears the new key
          case ZeroizeStage::kCommitted:
            fail(prediction, Status::kKeyPolicy);
            prediction.also.clear();
            renewed = false;
            break;
          case ZeroizeStage::kFinal: renewed = false; break;
          default: throw std::logic_error("a writer in flight at a zeroize needs a known stage");
        }
        continue;
      }

      if (job.stage == ZeroizeStage::kReserving) throw std::logic_error("only a writer waits for a reservation");

      // A reader fetched after the zeroize, behind a writer that goes ahead, uses the new key
      if (job.stage == ZeroizeStage::kFinal) continue;
      if (job.stage == ZeroizeStage::kUnfetched && renewed) continue;
      // A status that may already be final keeps its result check, and KEY_POLICY is accepted too
      if (job.stage == ZeroizeStage::kMaybeFinal) {
        prediction.also.insert(Status::kKeyPolicy);
        prediction.note = "zeroize near the end of the job";
        continue;
      }
      fail(prediction, Status::kKeyPolicy);
      prediction.also.clear();
    }

    KeySlot& slot = slots[index];
    uint8_t gen = static_cast<uint8_t>(slot.gen + gen_step);
    if (!renewed) slot = KeySlot();
    slot.gen = gen;
  }
}

bool predict_entropy_failure(Prediction& prediction, const Descriptor& d, KeySlots& slots) {
  if (!secret_operation(d.opcode) || !prediction.predictable || prediction.status != Status::kOk) return false;
  fail(prediction, Status::kEntropyFail);
  prediction.also.clear();
  Op op = static_cast<Op>(d.opcode);
  if (op == Op::kKeyGen || op == Op::kKeyLoad) {
    // The commit the prediction counted becomes the wipe, one generation either way
    uint8_t gen = slots[d.slot].gen;
    slots[d.slot] = KeySlot();
    slots[d.slot].gen = gen;
  }
  return true;
}

bool check_result(const Prediction& prediction, const std::vector<uint64_t>& written, KeySlots* slots,
                  std::string& why) {
  if (written.size() != prediction.result_words) {
    why = "result length " + std::to_string(written.size()) + " against " + std::to_string(prediction.result_words);
    return false;
  }
  switch (prediction.check) {
    case ResultCheck::kNone: return true;

    case ResultCheck::kExact:
      for (size_t i = 0; i < written.size(); ++i) {
        if (written[i] != prediction.result[i]) {
          why = "result word " + std::to_string(i) + " differs";
          return false;
        }
      }
      return true;

    case ResultCheck::kSignature: {
      const Curve& curve = *prediction.curve;
      size_t wn = written.size() / 2;
      Bn r = Bn::from_words(Words(written.begin(), written.begin() + wn));
      Bn s = Bn::from_words(Words(written.begin() + wn, written.end()));
      // OpenSSL takes whole bytes, so it gets e placed where its own truncation finds it
      Bn e = truncate_digest(curve, prediction.digest, prediction.digest_bits);
      int padded = ((curve.order_bits() + 7) / 8) * 8;
      BN_lshift(e.get(), e.get(), padded - curve.order_bits());
      if (!signature_valid(curve, e, padded, r, s, prediction.public_key)) {
        why = "signature rejected by OpenSSL";
        return false;
      }
      return true;
    }

    case ResultCheck::kPublicKey: {
      const Curve& curve = *prediction.curve;
      size_t wp = written.size() / 2;
      Affine q;
      q.x = Bn::from_words(Words(written.begin(), written.begin() + wp));
      q.y = Bn::from_words(Words(written.begin() + wp, written.end()));
      if (!public_key_valid(curve, q)) {
        why = "public key not a point of order n";
        return false;
      }
      // Writers take effect in the model at submission, so a later writer may hold the slot by now
      if (slots && prediction.slot >= 0) {
        slots->record_q(prediction.slot_write, q);
        KeySlot& slot = (*slots)[prediction.slot];
        if (slot.write == prediction.slot_write) {
          slot.q = q;
          slot.q_known = true;
        }
      }
      return true;
    }
  }
  return false;
}

}  // namespace ipk
