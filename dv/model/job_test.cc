// Self-test of the job and ring rules of the model
#include "ipk_check.h"
#include "ipk_job.h"

using namespace ipk;

void test_jobs(Checker& checker) {
  Window window{0x10000, 0x20000};
  checker.check(range_in_window(window, 0x10000, 64), "window: first bytes");
  checker.check(range_in_window(window, 0x1ffc0, 64), "window: last bytes");
  checker.check(!range_in_window(window, 0x1ffc8, 64), "window: one word past the limit");
  checker.check(!range_in_window(window, 0xfff8, 64), "window: one word below the base");
  checker.check(!range_in_window(window, 0x10000, 0), "window: empty range");
  checker.check(!range_in_window(Window{0, kAddressSpan}, kAddressSpan - 8, 16), "window: wrap at the top of memory");
  checker.check(range_in_window(Window{0, kAddressSpan}, kAddressSpan - 16, 16), "window: top of memory");
}
