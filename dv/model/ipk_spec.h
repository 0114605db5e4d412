// Engine rules that the model follows, with every open point kept here
#pragma once

#include <cstdint>
#include <string>

namespace ipk {

enum class Status : uint8_t {
  kOk,
  kSigInvalid,
  kBadDescriptor,
  kCurveInvalid,
  kBounds,
  kBusError,
  kKeyPolicy,
  kPointInvalid,
  kScalarInvalid,
  kEntropyFail,
  kFault,
  kAborted,
};

const char* status_name(Status status);

namespace spec {

// r or s outside [1, n-1] in a verification is a failed signature, not a bad scalar
constexpr Status kVerifyRangeStatus = Status::kSigInvalid;

// Verification checks r and s before Q, so a job with both faults reports the range result
constexpr bool kVerifyRangeBeforePoint = true;

// An input point with both coordinates zero stands for the point at infinity
constexpr bool kZeroPointIsInfinity = true;

// Binary-curve points with x = 0 are refused for ECDH and point multiplication
constexpr bool kRejectBinaryZeroX = true;

// Point multiplication and ECDH check the point before the scalar
constexpr bool kPointBeforeScalar = true;

// A product at infinity fails the result check before release
constexpr Status kResultAtInfinityStatus = Status::kFault;

}  // namespace spec
}  // namespace ipk
