// Check counting shared by the model self-test and the top-level tests
#pragma once

#include <cstdio>
#include <string>

namespace ipk {

// Thrown when a test cannot go on, so a dead design fails in seconds rather than hours
struct TestAbort {
  std::string reason;
  int passed;
  int failed;
};

class Checker {
 public:
  // A probe checker counts failures that a test provokes on purpose, without printing them
  bool echo = true;

  // Past this many failures the test stops
  int max_failures = 200;

  bool check(bool condition, const std::string& what) {
    if (condition) {
      ++passed_;
    } else {
      ++failed_;
      if (echo) std::printf("FAIL %s\n", what.c_str());
      if (failed_ >= max_failures) abort("too many failures");
    }
    return condition;
  }

  void note(const std::string& text) const { std::printf("     %s\n", text.c_str()); }

  [[noreturn]] void abort(const std::string& reason) { throw TestAbort{reason, passed_, failed_ + 1}; }

  int passed() const { return passed_; }
  int failed() const { return failed_; }

  // Last line of every test log, read by the summary
  int finish() const {
    std::printf("%d passed, %d failed\n", passed_, failed_);
    return failed_ == 0 && passed_ > 0 ? 0 : 1;
  }

 private:
  int passed_ = 0;
  int failed_ = 0;
};

}  // namespace ipk
