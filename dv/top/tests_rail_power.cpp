// ============================================================================
// tests_rail_power.cpp : operating points on per-core rails
// ============================================================================
#include <algorithm>
#include <cinttypes>
#include <cstdint>
#include <set>
#include <string>
#include <vector>

#include "harness.h"
#include "plants.h"
#include "rail_ports.h"

#if MVP_CORE_RAIL_EN
namespace {

constexpr uint64_t kInterval    = 575;
constexpr uint64_t kBootTimeout = 20000;
constexpr uint32_t kPowerMax    = (1u << 20) - 1;

uint32_t core_req(unsigned ratio, unsigned floor, unsigned weight) {
  return MVP_FIELD_PUT(MVP_CORE_REQ_RATIO, ratio) | MVP_FIELD_PUT(MVP_CORE_REQ_FLOOR, floor) |
         MVP_FIELD_PUT(MVP_CORE_REQ_WEIGHT, weight);
}

// Acknowledged rail code as RAIL_STATUS.ACK_CODE reads it
class RailTracker {
 public:
  void update(Harness& h) {
    if (h.in_reset()) {
      acked_     = kBootRailVcode;
      both_prev_ = false;
    } else {
      bool both = req_shown_ && h.rail_ack();
      if (both && !both_prev_) acked_ = code_shown_;
      both_prev_ = both;
    }
    req_shown_  = h.rail_req();
    code_shown_ = h.rail_vcode();
  }
  unsigned acked() const { return acked_; }

 private:
  unsigned acked_      = kBootRailVcode;
  bool     both_prev_  = false;
  bool     req_shown_  = false;
  unsigned code_shown_ = kBootRailVcode;
};

// Every request output low
bool handshakes_idle(Harness& h) {
  if (h.rail_req()) return false;
  for (int c = 0; c < h.build().num_cores; ++c) {
    if (h.ratio_req(c) || rail_ports::vreq(h, c)) return false;
  }
  return true;
}

}  // namespace

// ============================================================================
// Cores of very different activity settle at their own core codes
// ============================================================================
// Automatic mode with a budget near half the full power and the cores
// spread from 5% to 100% activity. Each core's ratio, and with it its core
// code, follows its own cost, and the rail sits HEADROOM above the highest
// core code. The operating point is sampled late in every period once every
// handshake has been idle for 200 cycles.
MVP_TEST(rail_activity_spread) {
  const int n = h.build().num_cores;
  h.set_watchdog(2'500'000);
  Plants& p = h.plants();
  for (auto& sensor : p.thermals) {
    sensor.forced         = true;
    sensor.forced_celsius = 60.0;
  }
  for (int c = 1; c < n; ++c) p.snaps[c].rate = p.snaps[0].rate;
  for (int c = 0; c < n; ++c) p.cores[c].activity = 0.05 + 0.95 * c / std::max(1, n - 1);

  CoreCodeTracker cores(n);
  RailTracker     rail;
  uint64_t        idle_for = 0;
  auto            step     = [&]() {
    h.step();
    cores.update(h);
    rail.update(h);
    idle_for = handshakes_idle(h) ? idle_for + 1 : 0;
  };
  auto write = [&](uint32_t addr, uint32_t data) {
    if (h.write(addr, data).slverr) h.fail("write 0x%03x = 0x%08x refused", addr, data);
  };

  uint64_t limit = h.cycles_since_reset() + kBootTimeout;
  while (!h.boot_done() && h.cycles_since_reset() < limit) step();
  if (!h.boot_done()) {
    h.fail("resynchronization not complete after %" PRIu64 " cycles", kBootTimeout);
    return;
  }

  // Budget limited through BUDGET_MAX, the loops left open
  std::array<uint32_t, MVP_LIMIT_WORDS> words = {
      kPowerMax,                 kPowerMax,                  0xBE,
      kPowerMax,                 MVP_LIM_CURRENT_HYST_RESET, 0x06000,
      MVP_LIM_SHORT_GAIN_RESET,  MVP_LIM_LONG_GAIN_RESET,    MVP_LIM_THERMAL_GAIN_RESET,
      MVP_LIM_SHORT_MARGIN_RESET, MVP_LIM_LONG_MARGIN_RESET, MVP_LIM_THERMAL_MARGIN_RESET};
  for (unsigned w = 0; w < MVP_LIMIT_WORDS; ++w) write(MVP_LIMIT_SHADOW(w), words[w]);
  write(MVP_COMMIT, MVP_COMMIT_LIMITS_MASK);
  for (int e = 0; e < 24; ++e) write(MVP_WEIGHT_SHADOW(e), 16);
  write(MVP_COMMIT, MVP_COMMIT_WEIGHTS_MASK);
  write(MVP_PERIOD, 3);
  for (int c = 0; c < n; ++c) write(MVP_CORE_REG(c, MVP_CORE_REQ), core_req(63, 8, 16));
  write(MVP_CTRL, MVP_CTRL_AUTO_MODE_MASK);

  // One sample per period, late in it
  const uint64_t period   = 4 * kInterval;
  int            samples  = 0;
  int            held     = 0;
  int            spread   = 0;
  size_t         most     = 0;
  unsigned       headroom = kHeadroomReset;
  for (int k = 0; k < 40; ++k) {
    uint64_t end = ((h.cycles_since_reset() + 20) / period + 1) * period - 20;
    while (h.cycles_since_reset() < end) step();
    if (k < 6 || idle_for < 200) continue;
    ++samples;
    unsigned top = 0;
    std::set<unsigned> codes;
    for (int c = 0; c < n; ++c) {
      top = std::max(top, cores.acked(c));
      codes.insert(cores.acked(c));
    }
    most = std::max(most, codes.size());
    spread += codes.size() >= 2 ? 1 : 0;
    if (rail.acked() == top + headroom) {
      ++held;
    } else if (samples - held <= 4) {
      std::string text;
      for (int c = 0; c < n; ++c) text += " " + std::to_string(cores.acked(c));
      h.fail("period %d: rail code %u with core codes%s, expected the highest plus HEADROOM, %u", k, rail.acked(),
             text.c_str(), top + headroom);
    }
  }

  h.info("%d settled samples: rail at the highest core code plus HEADROOM in %d, core codes differing in %d, at most "
         "%zu distinct core codes",
         samples, held, spread, most);
  if (samples < 10) h.fail("only %d periods settled with every handshake idle, 10 needed", samples);
  if (spread * 2 < samples) h.fail("core codes differed in %d of %d settled samples, most were meant to", spread, samples);
}
#endif
