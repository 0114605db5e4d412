// Status codes, and the rules the model takes where the interface leaves a point open
#pragma once

#include <cstdint>

namespace ipk {

// Same order and codes as the completion record STATUS field
enum class Status : uint8_t {
  kOk = 0x00,
  kSigInvalid = 0x01,
  kBadDescriptor = 0x02,
  kCurveInvalid = 0x03,
  kBounds = 0x04,
  kBusError = 0x05,
  kKeyPolicy = 0x06,
  kPointInvalid = 0x07,
  kScalarInvalid = 0x08,
  kEntropyFail = 0x09,
  kFault = 0x0a,
  kAborted = 0x0b,
};

const char* status_name(Status status);

namespace spec {

// A NOP must have CURVE 0 like every other unused field, because the descriptor
// table lists CURVE without an exception for NOP.
constexpr bool kNopNeedsCurveZero = true;

}  // namespace spec
}  // namespace ipk

