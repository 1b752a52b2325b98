// ============================================================================
// rail_ports.h : core regulator ports and acknowledged core codes
// ============================================================================
#pragma once

#include <cstdint>
#include <type_traits>
#include <vector>

#include "Vmvp_pcu.h"
#include "harness.h"

#ifndef MVP_CORE_RAIL_EN
#define MVP_CORE_RAIL_EN 0
#endif

constexpr bool     kCoreRailEn    = MVP_CORE_RAIL_EN != 0;
constexpr unsigned kBootCoreVcode = 120;
constexpr unsigned kHeadroomReset = 8;
constexpr unsigned kBootRailVcode = kCoreRailEn ? kBootCoreVcode + kHeadroomReset : kBootCoreVcode;

// Per-core CURRENT, named apart from the package current
#define MVP_CORE_CURRENT MVP_CURRENT

namespace rail_ports {

template <typename T>
uint64_t bits(const T& value, int lsb, int width) {
  if constexpr (std::is_integral<T>::value) {
    return (static_cast<uint64_t>(value) >> lsb) & ((uint64_t{1} << width) - 1);
  } else {
    uint64_t result = 0;
    for (int got = 0; got < width; ++got) {
      int bit = lsb + got;
      result |= static_cast<uint64_t>((value[bit / 32] >> (bit % 32)) & 1u) << got;
    }
    return result;
  }
}

inline unsigned vcode(Harness& h, int core) { return static_cast<unsigned>(bits(h.dut().core_vcode_o, 8 * core, 8)); }
inline bool     vreq(Harness& h, int core) { return bits(h.dut().core_vreq_o, core, 1) != 0; }
inline bool     vack(Harness& h, int core) { return bits(h.dut().core_vack_i, core, 1) != 0; }

}  // namespace rail_ports

// Acknowledged core codes as VREG_STATUS.ACK_CODE reads them: the code on
// the port in the first cycle with the request and the acknowledge both
// high, from the next cycle. Fed once after every edge.
class CoreCodeTracker {
 public:
  explicit CoreCodeTracker(int cores) : cores_(cores) { reset(); }

  void reset() {
    acked_.assign(cores_, kBootCoreVcode);
    both_prev_.assign(cores_, false);
    req_shown_.assign(cores_, false);
    code_shown_.assign(cores_, kBootCoreVcode);
  }

  // After an edge: the acknowledge driven in the cycle that ended against
  // the request shown in it
  void update(Harness& h) {
    if (!kCoreRailEn) return;
    if (h.in_reset()) {
      reset();
      show(h);
      return;
    }
    for (int c = 0; c < cores_; ++c) {
      bool both = req_shown_[c] && rail_ports::vack(h, c);
      if (both && !both_prev_[c]) acked_[c] = code_shown_[c];
      both_prev_[c] = both;
    }
    show(h);
  }

  const std::vector<unsigned>& acked() const { return acked_; }
  unsigned                     acked(int core) const { return acked_[core]; }

 private:
  void show(Harness& h) {
    for (int c = 0; c < cores_; ++c) {
      req_shown_[c]  = rail_ports::vreq(h, c);
      code_shown_[c] = rail_ports::vcode(h, c);
    }
  }

  int                   cores_;
  std::vector<unsigned> acked_;
  std::vector<bool>     both_prev_;
  std::vector<bool>     req_shown_;
  std::vector<unsigned> code_shown_;
};
