// ============================================================================
// jf_test_steps.h : test steps shared by the directed tests
// ============================================================================

#pragma once

#include <cstdint>

#include "jf_harness.h"

namespace jf {

inline void expect(Harness &h, bool condition, const char *what) {
  if (!condition) h.fail("%s", what);
}

inline int64_t credit_balance(Harness &h) {
  uint32_t raw = h.read(REG_CREDIT_BAL) & 0xFFFFF;
  return int64_t(int32_t(raw << 12) >> 12);
}

// Spends the balance on large packets of one queue and tops it up to exactly
// zero, so that a return of one credit later releases exactly one pop
inline void exhaust_credits(Harness &h, uint32_t queue) {
  h.knobs.mac_mode = MAC_NONE;
  int64_t balance  = credit_balance(h);
  while (balance > 0) {
    h.send(queue, 16383, 0);
    balance -= 256;
  }
  h.settle(20000);
  h.run(8);
  balance = credit_balance(h);
  if (balance < 0) h.mac_return(uint32_t(-balance));
  h.run(8);
}

inline void restore_credits(Harness &h) {
  h.mac_return(4096);
  h.knobs.mac_mode = MAC_DELAY;
}

inline void enable_queue(Harness &h, uint32_t queue, uint32_t cls = 0) {
  h.qwrite(queue, REG_QCTRL, 1 | (cls << 8));
  h.run_until([&] { return h.model().queue(queue).enabled; }, 20000, "queue enable");
}

inline void disable_queue(Harness &h, uint32_t queue, uint32_t cls = 0) {
  h.qwrite(queue, REG_QCTRL, cls << 8);
}

}  // namespace jf
