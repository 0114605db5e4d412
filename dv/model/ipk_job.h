// Job semantics of the engine as seen in memory: descriptors, curves, key slots, records
#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "ipk_curve.h"
#include "ipk_ops.h"
#include "ipk_spec.h"

namespace ipk {

constexpr int kAddressBits = 40;
constexpr uint64_t kAddressSpan = uint64_t(1) << kAddressBits;
constexpr int kKeySlots = 32;

enum class Op : uint8_t {
  kNop = 0,
  kSign = 1,
  kVerify = 2,
  kEcdh = 3,
  kKeyGen = 4,
  kKeyLoad = 5,
  kPointMul = 6,
  kEddsaVerify = 7
};

enum CurveId : uint8_t {
  kCurveLoaded = 0,
  kCurveP256 = 1,
  kCurveP224 = 2,
  kCurveB233 = 3,
  kCurveB283 = 4,
  kCurveEd25519 = 5
};
constexpr uint8_t kLastCurve = kCurveEd25519;

// Curve behind a ROM curve ID (OpenSSL's, or edwards25519 from its formulas), or nullptr
const Curve* rom_curve(uint8_t id);

// Context address window [base, limit)
struct Window {
  uint64_t base = 0;
  uint64_t limit = 0;
};

// A range of words inside the window, computed in 41 bits so a wrap is outside
inline bool range_in_window(const Window& window, uint64_t address, uint64_t words) {
  uint64_t end = address + 8 * words;
  if (address >= kAddressSpan || words > kAddressSpan || end > kAddressSpan) return false;
  return window.base <= address && end <= window.limit;
}

// What the engine can read, and where its reads and writes fail
class MemoryView {
 public:
  virtual ~MemoryView() = default;
  virtual uint64_t word(uint64_t address) const = 0;
  virtual bool read_fails(uint64_t address, uint64_t words) const = 0;
  virtual bool write_fails(uint64_t address, uint64_t words) const = 0;
};

struct Descriptor {
  uint8_t opcode = 0;
  uint8_t curve = 0;
  uint8_t flags = 0;
  uint8_t slot = 0;
  uint16_t digest_bits = 0;
  uint32_t tag = 0;
  uint64_t operand_addr = 0;
  uint64_t result_addr = 0;
  uint64_t curve_addr = 0;

  // Reserved bits, kept so a test can set them and the model can see them
  uint16_t reserved_bytes_6_7 = 0;
  uint32_t reserved_bytes_12_15 = 0;
  std::array<uint64_t, 3> reserved_words{};
  uint64_t operand_high = 0;
  uint64_t result_high = 0;
  uint64_t curve_high = 0;

  static constexpr uint8_t kKeyInSlot = 0x01;
  static constexpr uint8_t kUsageSign = 0x02;
  static constexpr uint8_t kUsageEcdh = 0x04;
  static constexpr uint8_t kCofactored = 0x08;

  std::array<uint64_t, 8> encode() const;
  static Descriptor decode(const std::array<uint64_t, 8>& words);
};

struct Completion {
  uint32_t tag = 0;
  uint16_t index = 0;
  uint8_t status = 0;
  bool phase = false;
  uint16_t result_words = 0;
  bool reserved_zero = true;

  static Completion decode(uint64_t word0, uint64_t word1);
};

// Curve table in the memory format, header word first
std::vector<uint64_t> encode_curve_table(const Curve& curve, int wp, int wn);
int table_words(bool binary, int wp, int wn);

struct KeySlot {
  bool valid = false;
  bool pending = false;
  bool usage_sign = false;
  bool usage_ecdh = false;
  uint8_t owner = 0;
  uint8_t curve = 0;
  uint8_t gen = 0;

  // Set when the slot's contents are known to the testbench
  bool d_known = false;
  Bn d;
  bool q_known = false;
  Affine q;

  // Writer whose key the slot holds, numbered at its dispatch, 0 when empty
  uint32_t write = 0;

  uint32_t meta() const;
};

class KeySlots {
 public:
  KeySlot& operator[](int slot) { return slots_.at(slot); }
  const KeySlot& operator[](int slot) const { return slots_.at(slot); }
  void zeroize(int slot);
  void zeroize_all();
  uint32_t next_write() { return ++writes_; }

  // Q of every generated key seen, by its write, for the readers that used it
  void record_q(uint32_t write, const Affine& q) { written_q_[write] = q; }
  const Affine* q_of(uint32_t write) const {
    auto found = written_q_.find(write);
    return found == written_q_.end() ? nullptr : &found->second;
  }

 private:
  std::array<KeySlot, kKeySlots> slots_{};
  uint32_t writes_ = 0;
  std::map<uint32_t, Affine> written_q_;
};

enum class ResultCheck {
  kNone,       // nothing written
  kExact,      // words predicted exactly
  kSignature,  // r, s verified by OpenSSL against a known public key
  kPublicKey,  // Q on the curve and of order n, recorded into the slot
};

struct Prediction {
  Status status = Status::kOk;
  std::set<Status> also;  // statuses that timing can give instead
  bool predictable = true;
  uint16_t result_words = 0;
  uint64_t result_addr = 0;
  ResultCheck check = ResultCheck::kNone;
  std::vector<uint64_t> result;

  // Material for the signature and key checks
  std::shared_ptr<const Curve> curve;
  Bn digest;
  int digest_bits = 0;
  Affine public_key;
  int slot = -1;

  // Slot write of a writer, or the one a reader finds at dispatch
  uint32_t slot_write = 0;

  // The job passes the checks made before dispatch (steps 1 to 5)
  bool reaches_dispatch = false;

  // Start of the failing range of a BOUNDS job, as ERR_ADDR captures it
  uint64_t error_address = 0;

  std::string note;

  bool accepts(Status observed) const { return !predictable || observed == status || also.count(observed) > 0; }
};

struct JobSetting {
  uint8_t context = 0;
  Window window;
  const MemoryView* memory = nullptr;
  KeySlots* slots = nullptr;

  // Entropy failure may overlap the job, so ENTROPY_FAIL is also accepted for a secret job
  bool entropy_may_fail = false;

  // Discrete logs of ECDH peers, so an ECDH with a generated key can be predicted
  const std::map<std::string, Bn>* peer_logs = nullptr;
};

// Predicts one job and applies its effect on the key slots, in dispatch order
Prediction predict_job(const Descriptor& descriptor, const JobSetting& setting);

// Turns the prediction of a dispatched secret job that would end OK into ENTROPY_FAIL, for a
// health failure known to overlap the job. A writer then wipes its slot. Returns false when
// the job would not have reached a core with OK in reach, and leaves it unchanged.
bool predict_entropy_failure(Prediction& prediction, const Descriptor& descriptor, KeySlots& slots);

// Where a job stood when a zeroize was accepted, as far as the testbench can tell
enum class ZeroizeStage {
  kUnfetched,   // descriptor not read yet, so the engine does not know the job
  kWaiting,     // fetched, not dispatched
  kReserving,   // writer taken for dispatch, its reservation not yet taken, so its slot is not PENDING for it
  kRunning,     // dispatched, status not final (for a writer, its slot PENDING for it)
  kCommitted,   // writer whose key became VALID in the zeroize cycle or before it, status not final
  kNotFinal,    // status not final, dispatch not known
  kMaybeFinal,  // the status may have become final
  kFinal,       // status final, for example its result write had begun
};

struct ZeroizeJob {
  const Descriptor* descriptor = nullptr;
  Prediction* prediction = nullptr;
  ZeroizeStage stage = ZeroizeStage::kNotFinal;
};

// Zeroize of the slots in the mask with the given jobs in flight, in dispatch order. Every
// job holding a cleared slot whose status is not final ends KEY_POLICY: readers dispatched
// before the zeroize, readers fetched but not yet dispatched (they find the slot empty) and
// the writer of a pending slot, whose later wipe is ignored. A writer whose slot is not yet
// PENDING for it goes ahead after the sweep, also when its reservation waits behind the sweep
// (kReserving). A reader fetched after the zeroize sees the slot as it is at its dispatch, so
// behind such a writer it uses the new key. A writer's stage must be kUnfetched, kWaiting,
// kReserving, kRunning, kCommitted or kFinal, because the slot's state depends on it. A
// writer whose commit meets the zeroize in one cycle counts as kCommitted.
void predict_zeroize(KeySlots& slots, uint32_t cleared, const std::vector<ZeroizeJob>& jobs);

// Checks a written result block; for a key writer also records Q in the slot, if the slot
// still holds that writer's key
bool check_result(const Prediction& prediction, const std::vector<uint64_t>& written, KeySlots* slots, std::string& why);

bool secret_operation(uint8_t opcode);

}  // namespace ipk
