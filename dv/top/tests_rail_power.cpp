// ============================================================================
// tests_rail_power.cpp : operating points on per-core rails
// ============================================================================
#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdint>
#include <set>
#include <string>
#include <vector>

#include "harness.h"
#include "plants.h"
#include "rail_ports.h"
#include "ref_control.h"
#include "ref_interval.h"
#include "ref_model.h"

#if MVP_CORE_RAIL_EN
namespace {

constexpr uint64_t kInterval    = 575;
constexpr uint64_t kBootTimeout = 20000;
constexpr uint32_t kPowerMax    = (1u << 20) - 1;
constexpr unsigned kRequest     = 63;
constexpr unsigned kFloor       = 8;
constexpr unsigned kWeight      = 16;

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

// Held activity sums from ACT_SUM_LO and ACT_SUM_HI
std::vector<uint64_t> read_act_sums(Harness& h) {
  std::vector<uint64_t> sums(h.build().num_cores);
  for (int c = 0; c < h.build().num_cores; ++c) {
    uint64_t low  = h.read(MVP_CORE_REG(c, MVP_ACT_SUM_LO)).data;
    uint64_t high = h.read(MVP_CORE_REG(c, MVP_ACT_SUM_HI)).data & MVP_ACT_SUM_HI_MASK;
    sums[c]       = low | (high << 32);
  }
  return sums;
}

// Allocator inputs of a steady held set. The temperature factors are formed
// from TEMP_STATUS as read now, which holds because the sensors are forced.
// The V/F group and the sampled registers are taken as the model holds them,
// and the rail floor is the one of a sequencer without faults.
AllocInputs held_inputs(Harness& h, const RefInterval& interval, const std::vector<uint64_t>& sums) {
  const RefModel& m  = h.model();
  const int       n  = h.build().num_cores;
  AllocInputs     in = AllocInputs::reset_values(n);
  in.core_rail       = true;
  for (int r = 0; r < AllocInputs::kRatios; ++r) in.code[r] = m.table_code(static_cast<unsigned>(r));
  in.guard      = m.guard();
  in.vmax       = m.vmax();
  in.ratio_min  = m.ratio_min();
  in.headroom   = m.headroom();
  in.rail_floor = AllocModel::rail_need(in, in.ratio_min);

  uint32_t coef  = m.plain_reg(MVP_LEAK_COEF);
  uint32_t ref   = m.plain_reg(MVP_LEAK_REF);
  in.power_scale = MVP_FIELD_GET(m.plain_reg(MVP_WINDOW_CFG), MVP_WINDOW_CFG_POWER_SCALE);
  in.coef_v      = static_cast<int16_t>(MVP_FIELD_GET(coef, MVP_LEAK_COEF_COEF_V));
  in.v0          = MVP_FIELD_GET(ref, MVP_LEAK_REF_V0);

  IntervalConfig config = IntervalConfig::reset_values();
  config.l0             = MVP_FIELD_GET(m.plain_reg(MVP_LEAK_L0), MVP_LEAK_L0_L0);
  config.coef_t         = static_cast<int16_t>(MVP_FIELD_GET(coef, MVP_LEAK_COEF_COEF_T));
  config.t0             = MVP_FIELD_GET(ref, MVP_LEAK_REF_T0);

  for (int c = 0; c < n; ++c) {
    unsigned temp     = MVP_FIELD_GET(h.read(MVP_CORE_REG(c, MVP_TEMP_STATUS)).data, MVP_TEMP_STATUS_TEMP);
    in.act_sum[c]     = sums[c];
    in.temp_factor[c] = interval.exp2_scaled(config.l0, RefInterval::temp_exponent(temp, config));
    in.request[c]     = kRequest;
    in.floor[c]       = kFloor;
    in.weight[c]      = kWeight;
  }
  return in;
}

// Core code the sequencer runs a published ratio at
unsigned core_code(const AllocInputs& in, unsigned ratio) {
  return AllocModel::need(in, std::max(ratio, in.ratio_min));
}

std::string list(const std::vector<unsigned>& values) {
  std::string text;
  for (unsigned value : values) text += " " + std::to_string(value);
  return text;
}

}  // namespace

// ============================================================================
// Cores of very different activity settle at their own core codes
// ============================================================================
// Automatic mode with the cores spread from 5% to 100% activity and
// BUDGET_MAX at half the full power, the granted sum of every core at its
// request. The full power is taken from the allocation model on the held
// set, because a fixed budget buys every core its request at low core
// counts, and the model must give at least two distinct core codes at half
// of it. Each core's ratio, and with it its core code, then follows its own
// cost, and the rail sits HEADROOM above the highest core code. The
// operating point is sampled late in every period once every handshake has
// been idle for 200 cycles, and the core codes must be the model's.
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

  // Trackers see every cycle, register accesses included
  CoreCodeTracker cores(n);
  RailTracker     rail;
  uint64_t        idle_for = 0;
  h.add_cycle_observer([&](Harness& hh, const PortCycle&) {
    cores.update(hh);
    rail.update(hh);
    idle_for = handshakes_idle(hh) ? idle_for + 1 : 0;
  });
  auto write = [&](uint32_t addr, uint32_t data) {
    if (h.write(addr, data).slverr) h.fail("write 0x%03x = 0x%08x refused", addr, data);
  };

  uint64_t limit = h.cycles_since_reset() + kBootTimeout;
  while (!h.boot_done() && h.cycles_since_reset() < limit) h.step();
  if (!h.boot_done()) {
    h.fail("resynchronization not complete after %" PRIu64 " cycles", kBootTimeout);
    return;
  }

  // Period and event weights first, so that a held set is formed under them
  write(MVP_PERIOD, 3);
  for (int e = 0; e < 24; ++e) write(MVP_WEIGHT_SHADOW(e), kWeight);
  write(MVP_COMMIT, MVP_COMMIT_WEIGHTS_MASK);
  uint64_t adopted = h.model().next_boundary(h.cycles_since_reset() + 1);
  uint64_t held_at = h.model().next_boundary(adopted + 1);
  while (h.cycles_since_reset() <= held_at + 1) h.step();
  if (h.read(MVP_COMMIT).data & MVP_COMMIT_WEIGHTS_MASK) h.fail("event weights not adopted by cycle %" PRIu64, held_at);

  // Half the full power, and the allocation the model gives there
  RefInterval                 interval(n, h.build().current_limit_en, true);
  const FuncEvalModel&        evaluator = interval.evaluator();
  AllocModel                  model([&](uint16_t arg) { return evaluator.eval(FuncEvalModel::kExp2, arg); },
                                    [&](uint16_t arg) { return evaluator.eval(FuncEvalModel::kRecip, arg); });
  const std::vector<uint64_t> sums   = read_act_sums(h);
  const AllocInputs           in     = held_inputs(h, interval, sums);
  const uint32_t              full   = model.run(in, kPowerMax).granted_sum;
  const uint32_t              budget = full / 2;
  const AllocResult           want   = model.run(in, budget);
  std::vector<unsigned>       codes(n);
  for (int c = 0; c < n; ++c) codes[c] = core_code(in, want.ratio[c]);
  const size_t distinct = std::set<unsigned>(codes.begin(), codes.end()).size();
  h.info("model: full power 0x%05x, BUDGET_MAX 0x%05x, MF 0x%05x, ratios%s, core codes%s, rail %u", full, budget,
         want.min_feasible, list(want.ratio).c_str(), list(codes).c_str(), want.rail);
  if (distinct < 2)
    h.fail("model gives %zu distinct core codes at BUDGET_MAX 0x%05x, at least 2 needed", distinct, budget);
  if (want.min_feasible > budget) h.fail("model MF 0x%05x above BUDGET_MAX 0x%05x", want.min_feasible, budget);

  // Budget limited through BUDGET_MAX, the loops left open
  std::array<uint32_t, MVP_LIMIT_WORDS> words = {
      kPowerMax,                 kPowerMax,                  0xBE,
      kPowerMax,                 MVP_LIM_CURRENT_HYST_RESET, budget,
      MVP_LIM_SHORT_GAIN_RESET,  MVP_LIM_LONG_GAIN_RESET,    MVP_LIM_THERMAL_GAIN_RESET,
      MVP_LIM_SHORT_MARGIN_RESET, MVP_LIM_LONG_MARGIN_RESET, MVP_LIM_THERMAL_MARGIN_RESET};
  for (unsigned w = 0; w < MVP_LIMIT_WORDS; ++w) write(MVP_LIMIT_SHADOW(w), words[w]);
  write(MVP_COMMIT, MVP_COMMIT_LIMITS_MASK);
  for (int c = 0; c < n; ++c) write(MVP_CORE_REG(c, MVP_CORE_REQ), core_req(kRequest, kFloor, kWeight));
  write(MVP_CTRL, MVP_CTRL_AUTO_MODE_MASK);

  // One sample per period, late in it
  const uint64_t period   = 4 * kInterval;
  int            samples  = 0;
  int            held     = 0;
  int            matched  = 0;
  int            spread   = 0;
  size_t         most     = 0;
  unsigned       headroom = kHeadroomReset;
  for (int k = 0; k < 40; ++k) {
    uint64_t end = ((h.cycles_since_reset() + 20) / period + 1) * period - 20;
    while (h.cycles_since_reset() < end) h.step();
    if (k < 6 || idle_for < 200) continue;
    ++samples;
    unsigned top = 0;
    std::set<unsigned> seen;
    for (int c = 0; c < n; ++c) {
      top = std::max(top, cores.acked(c));
      seen.insert(cores.acked(c));
    }
    most = std::max(most, seen.size());
    spread += seen.size() >= 2 ? 1 : 0;
    if (rail.acked() == top + headroom) {
      ++held;
    } else if (samples - held <= 4) {
      h.fail("period %d: rail code %u with core codes%s, expected the highest plus HEADROOM, %u", k, rail.acked(),
             list(cores.acked()).c_str(), top + headroom);
    }
    if (cores.acked() == codes) {
      ++matched;
    } else if (samples - matched <= 4) {
      h.fail("period %d: core codes%s, model%s", k, list(cores.acked()).c_str(), list(codes).c_str());
    }
  }

  // The held set the prediction rests on, and the results of the last run
  if (read_act_sums(h) != sums) h.fail("held activity sums changed after the prediction");
  uint32_t granted = h.read(MVP_GRANTED_SUM).data & MVP_POWER_MASK;
  uint32_t applied = h.read(MVP_BUDGET).data & MVP_POWER_MASK;
  std::vector<unsigned> ratios(n);
  for (int c = 0; c < n; ++c)
    ratios[c] = h.read(MVP_CORE_REG(c, MVP_ALLOC_STATUS)).data & MVP_ALLOC_STATUS_RATIO_MASK;
  if (applied != budget) h.fail("BUDGET 0x%05x, expected BUDGET_MAX 0x%05x", applied, budget);
  if (ratios != want.ratio || granted != want.granted_sum)
    h.fail("ALLOC_STATUS%s and GRANTED_SUM 0x%05x, model%s and 0x%05x", list(ratios).c_str(), granted,
           list(want.ratio).c_str(), want.granted_sum);

  h.info("%d settled samples: rail at the highest core code plus HEADROOM in %d, core codes of the model in %d, "
         "core codes differing in %d, at most %zu distinct core codes",
         samples, held, matched, spread, most);
  if (samples < 10) h.fail("only %d periods settled with every handshake idle, 10 needed", samples);
  if (spread * 2 < samples) h.fail("core codes differed in %d of %d settled samples, most were meant to", spread, samples);
}
#endif
