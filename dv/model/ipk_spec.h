// Status codes and the few rules the interface leaves open, kept together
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

// The loaded-curve header check (step 3) covers WP and WN in 2 to 9, the binary
// degree and middle exponents, and wp = ceil(m / 64). The body check (step 7)
// covers p, n, h and the element ranges. Both give CURVE_INVALID, so the split
// only shows when a header fault meets a window or bus fault.
constexpr bool kBinaryShapeInHeader = true;

// A descriptor whose own read fails is counted against the ring like any other
// fetched job and is completed with TAG 0, INDEX of the ring slot and BUS_ERROR.
constexpr uint32_t kFailedFetchTag = 0;

}  // namespace spec
}  // namespace ipk

namespace ipk::spec {

// A key writer that fails before dispatch (steps 1 to 4) never made its slot
// PENDING, so we take it to leave the slot untouched. Only a dispatched writer
// that fails wipes the slot and increments GEN.
constexpr bool kWriterWipesOnlyAfterDispatch = true;

// A committed writer whose Q write then gets a bus error ends BUS_ERROR. Whether
// its key stays VALID is not specified, so the model stops predicting the slot.
constexpr bool kSlotUnknownAfterWriterResultError = true;

}  // namespace ipk::spec
