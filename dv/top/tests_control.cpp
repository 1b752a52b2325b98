// ============================================================================
// tests_control.cpp : capping controller and budget allocator tests
// ============================================================================
#include <algorithm>
#include <array>
#include <cinttypes>
#include <cmath>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "func_eval_model.h"
#include "harness.h"
#include "plants.h"
#include "rail_ports.h"
#include "ref_interval.h"
#include "ref_control.h"
#include "snap_model.h"

namespace {

// ============================================================================
// Constants
// ============================================================================
constexpr uint64_t kInterval     = 575;
constexpr int      kRatios       = 64;
constexpr int      kEvents       = 24;
constexpr uint32_t kPowerMax     = (1u << 20) - 1;
constexpr uint64_t kResultRead   = kCoreRailEn ? 1490 : 1400;  // after the latest publication at 16 cores
constexpr uint64_t kAverageRead  = 561;   // first cycle showing the new averages
constexpr uint64_t kHeldRead     = 8;
constexpr int      kDetail       = 8;
constexpr unsigned kBootCode     = kBootRailVcode;

constexpr uint32_t kCoreReqReset = MVP_CORE_REQ_RESET;
constexpr uint32_t kStFloor      = MVP_ST_FLOOR_CONFLICT;
constexpr uint32_t kStCap        = MVP_ST_CAP;

uint32_t core_req(unsigned ratio, unsigned floor, unsigned weight) {
  return MVP_FIELD_PUT(MVP_CORE_REQ_RATIO, ratio) | MVP_FIELD_PUT(MVP_CORE_REQ_FLOOR, floor) |
         MVP_FIELD_PUT(MVP_CORE_REQ_WEIGHT, weight);
}

uint32_t gain(unsigned kp, unsigned ki) { return (kp << 16) | ki; }

// Register value history: each entry is visible from the cycle after its write
class Timeline {
 public:
  void     set(uint64_t cycle, uint32_t value) { entries_.push_back({cycle, value}); }
  uint32_t at(uint64_t cycle, uint32_t reset) const {
    uint32_t value = reset;
    for (const auto& entry : entries_) {
      if (entry.first < cycle) value = entry.second;
    }
    return value;
  }

 private:
  std::vector<std::pair<uint64_t, uint32_t>> entries_;
};

// V/F group as the allocator reads it
struct VfGroup {
  std::array<unsigned, kRatios> code{};
  unsigned guard = 4, vmax = 240, ratio_min = 8;
  unsigned headroom = kCoreRailEn ? kHeadroomReset : 0;
  static VfGroup reset_values() {
    VfGroup group;
    for (int r = 0; r < kRatios; ++r) group.code[r] = 100 + 2 * r;
    return group;
  }
};

// ============================================================================
// Bench: the held set and the results of every control period
// ============================================================================
class ControlBench {
 public:
  // Results of one period as read and as modelled
  struct Period {
    uint64_t              boundary = 0;
    bool                  checked  = false;
    AllocInputs           in;
    CapInputs             held;
    LimitGroup            limits;
    VfGroup               group;  // active V/F group in the run's first cycle
    ControlResult         want;
    uint32_t              budget = 0, granted = 0, min_feasible = 0, cap_status = 0, status = 0;
    std::vector<unsigned> ratio;
    uint32_t              dyn_sum = 0, leak_sum = 0;  // of the held set
    bool                  reg_fault = false;  // STATUS.REG_FAULT just after the boundary
  };

  explicit ControlBench(Harness& harness)
      : h(harness),
        n_(harness.build().num_cores),
        model_([this](uint16_t arg) { return evaluator_.eval(FuncEvalModel::kExp2, arg); },
               [this](uint16_t arg) { return evaluator_.eval(FuncEvalModel::kRecip, arg); }) {
    cap_.reset();
    vf_active_  = VfGroup::reset_values();
    vf_shadow_  = VfGroup::reset_values();
    limit_words_ = {MVP_LIM_SHORT_LIMIT_RESET, MVP_LIM_LONG_LIMIT_RESET,  MVP_LIM_THERMAL_LIMIT_RESET,
                    MVP_LIM_PEAK_CURRENT_RESET, MVP_LIM_CURRENT_HYST_RESET, MVP_LIM_BUDGET_MAX_RESET,
                    MVP_LIM_SHORT_GAIN_RESET,  MVP_LIM_LONG_GAIN_RESET,   MVP_LIM_THERMAL_GAIN_RESET,
                    MVP_LIM_SHORT_MARGIN_RESET, MVP_LIM_LONG_MARGIN_RESET, MVP_LIM_THERMAL_MARGIN_RESET};
    limit_shadow_ = limit_words_;
    limit_history_.push_back({0, LimitGroup::from_words(limit_words_)});
    acked_.push_back({0, kBootCode});
    rail_req_prev_  = h.rail_req();
    rail_code_prev_ = h.rail_vcode();
    h.add_cycle_observer([this](Harness& hh, const PortCycle&) { on_cycle(hh); });
    h.add_apb_observer([this](Harness&, const ApbTransfer& t) { on_apb(t); });
    h.set_watchdog(3000000);
    if (now() == 0) on_boundary(0);
  }

  Harness& h;

  // Block reset: the timebase, the register histories and the capping model
  // start again, and the records of earlier periods are kept
  void reset(int cycles) {
    h.reset(cycles);
    cap_.reset();
    vf_active_      = VfGroup::reset_values();
    vf_shadow_      = VfGroup::reset_values();
    vf_next_        = VfGroup{};
    vf_in_flight_   = false;
    limit_shadow_   = limit_words_;
    limit_history_  = {{0, LimitGroup::from_words(limit_words_)}};
    acked_          = {{0, kBootCode}};
    both_prev_      = false;
    rail_req_prev_  = h.rail_req();
    rail_code_prev_ = h.rail_vcode();
    period_history_ = Timeline{};
    window_         = Timeline{};
    leak_coef_      = Timeline{};
    leak_l0_        = Timeline{};
    leak_ref_       = Timeline{};
    interval_temps_.clear();
    for (auto& history : core_req_) history = Timeline{};
    index_          = 0;
    last_short_     = 0;
    last_long_      = 0;
    on_boundary(0);
  }

  int      cores() const { return n_; }
  uint64_t now() const { return h.cycles_since_reset(); }
  const AllocModel&          model() const { return model_; }
  const CapModel&            cap_model() const { return cap_; }
  const std::vector<Period>& periods() const { return periods_; }
  const std::vector<std::pair<uint64_t, uint32_t>>& short_avgs() const { return short_avgs_; }
  unsigned period_m1() const { return period_m1_in(now()); }
  uint64_t next_boundary() const { return next_boundary_; }

  // Steps until the given cycle, reading and checking on the way
  void run_until(uint64_t cycle) {
    while (now() < cycle) tick();
  }
  void run_periods(int count) {
    for (int k = 0; k < count; ++k) {
      uint64_t target = next_boundary_ + 1;
      run_until(target);
    }
  }
  // To the quiet part of the period, after the results are read
  void to_quiet() {
    while (!quiet()) tick();
  }
  bool wait_for(const std::function<bool(Harness&)>& cond, uint64_t max_cycles, const char* what) {
    uint64_t limit = now() + max_cycles;
    while (now() < limit) {
      if (cond(h)) return true;
      tick();
    }
    h.fail("%s did not happen within %" PRIu64 " cycles", what, max_cycles);
    return false;
  }

  // Writes are placed where they cannot meet a sample
  ApbResult write(uint32_t addr, uint32_t data) {
    to_quiet();
    ApbResult result = h.write(addr, data);
    if (result.slverr) h.fail("write 0x%03x = 0x%08x refused", addr, data);
    return result;
  }
  ApbResult read(uint32_t addr) {
    to_quiet();
    return h.read(addr);
  }
  // As write(), but at once unless a scheduled read is about to start, for
  // writes that must land inside a transition and that no run samples
  ApbResult write_now(uint32_t addr, uint32_t data) {
    while (scheduled_soon()) tick();
    ApbResult result = h.write(addr, data);
    if (result.slverr) h.fail("write 0x%03x = 0x%08x refused", addr, data);
    return result;
  }

  void set_period_m1(unsigned value) { write(MVP_PERIOD, value); }
  void set_auto(bool on) { write(MVP_CTRL, on ? MVP_CTRL_AUTO_MODE_MASK : 0); }

  // Limit group: shadow words, then the commit, adopted at the next boundary
  void commit_limits(const std::array<uint32_t, MVP_LIMIT_WORDS>& words) {
    wait_pending(MVP_COMMIT_LIMITS_MASK);
    for (unsigned w = 0; w < MVP_LIMIT_WORDS; ++w) write(MVP_LIMIT_SHADOW(w), words[w]);
    write(MVP_COMMIT, MVP_COMMIT_LIMITS_MASK);
  }
  std::array<uint32_t, MVP_LIMIT_WORDS> limit_words() const { return limit_shadow_; }

  void commit_vf(const VfGroup& group) {
    wait_pending(MVP_COMMIT_VF_MASK);
    for (unsigned i = 0; i < MVP_VF_WORDS; ++i) {
      uint32_t word = 0;
      for (unsigned k = 0; k < 4; ++k) word |= static_cast<uint32_t>(group.code[4 * i + k]) << (8 * k);
      write(MVP_VF_SHADOW(i), word);
    }
    write(MVP_VF_CFG_SHADOW, MVP_FIELD_PUT(MVP_VF_CFG_GUARD, group.guard) | MVP_FIELD_PUT(MVP_VF_CFG_VMAX, group.vmax) |
                                 MVP_FIELD_PUT(MVP_VF_CFG_RATIO_MIN, group.ratio_min) |
                                 MVP_FIELD_PUT(MVP_VF_CFG_HEADROOM, group.headroom));
    write(MVP_COMMIT, MVP_COMMIT_VF_MASK);

    // A refused table leaves COMMIT.VF clear, and the active group stays
    if (!(read(MVP_COMMIT).data & MVP_COMMIT_VF_MASK)) {
      h.fail("V/F commit refused");
      return;
    }
    vf_next_      = vf_shadow_;
    vf_in_flight_ = true;
  }

  void commit_weights(unsigned weight) {
    wait_pending(MVP_COMMIT_WEIGHTS_MASK);
    for (int e = 0; e < kEvents; ++e) write(MVP_WEIGHT_SHADOW(e), weight);
    write(MVP_COMMIT, MVP_COMMIT_WEIGHTS_MASK);
  }

  void wait_pending(uint32_t mask) {
    uint64_t limit = now() + 200 * kInterval;
    while (now() < limit) {
      ApbResult result = read(MVP_COMMIT);
      if ((result.data & mask) == 0) return;
      run_until(now() + 200);
    }
    h.fail("commit 0x%x still pending after 200 intervals", mask);
  }

  // Cost of ratio r on every core at its own code from a period's held set
  uint32_t cost_everywhere(const Period& period, unsigned ratio, unsigned vcode_held) const {
    AllocInputs in = period.in;
    in.held_vcode  = vcode_held;
    if (in.core_rail) {
      HTable   table = model_.h_table(in);
      uint64_t total = 0;
      for (int i = 0; i < n_; ++i) total += model_.core_current(in, table, i, ratio);
      return AllocModel::watts_up(total, std::max(AllocModel::rail_need(in, ratio), AllocModel::lowest_rail(in)));
    }
    unsigned code  = AllocModel::need(in, ratio);
    uint64_t cost  = model_.leakage_at(in, code);
    for (int i = 0; i < n_; ++i) cost += AllocModel::dynamic_power(in.act_sum[i], code, ratio, in.power_scale);
    return AllocModel::sat20(cost);
  }

  // Totals of the run; a run that checked no period fails
  void finish(const char* what, int min_periods) {
    int checked = 0;
    for (const auto& period : periods_) checked += period.checked ? 1 : 0;
    for (const auto& [kind, count] : mismatches_) {
      if (count > kDetail) h.fail("%s: %d mismatches in all", kind.c_str(), count);
    }
    h.info("%s: %d control periods checked against the model, %d with the budget at MF, %d floor conflicts, "
           "%d cap rises, limiting loop none/short/long/thermal %d/%d/%d/%d, %d runs after a V/F adoption",
           what, checked, at_minimum_, conflicts_, rises_, loops_[0], loops_[1], loops_[2], loops_[3], adoptions_);
    if (checked < min_periods) h.fail("%s: %d periods checked, at least %d needed", what, checked, min_periods);
  }

  void mismatch(const char* kind, const char* fmt, ...) {
    char    text[1024];
    va_list args;
    va_start(args, fmt);
    vsnprintf(text, sizeof(text), fmt, args);
    va_end(args);
    if (++mismatches_[kind] <= kDetail) h.fail("%s: %s", kind, text);
  }

 private:
  // --------------------------------------------------------------------------
  // Timebase and schedule
  // --------------------------------------------------------------------------
  void tick() {
    uint64_t cycle = now();
    uint64_t phase = cycle % kInterval;

    // Scheduled reads, each started in its setup cycle. The held set is read
    // late when a test has taken the first cycles after a reset for reads of
    // its own, which it can because the set holds for the whole period.
    if (cycle == last_boundary_ && vf_read_pending_) {
      read_commit();
    } else if (cycle >= last_boundary_ + kHeldRead && held_pending_) {
      read_held();
    } else if (phase == kAverageRead) {
      uint32_t value = h.read(MVP_SHORT_AVG).data & MVP_POWER_MASK;
      short_avgs_.push_back({cycle / kInterval, value});
      last_short_ = value;
      last_long_  = h.read(MVP_LONG_AVG).data & MVP_POWER_MASK;
    } else if (cycle == last_boundary_ + kResultRead && result_pending_) {
      read_results();
    } else {
      h.step();
    }
  }

  bool scheduled_soon() const {
    uint64_t cycle = now();
    uint64_t phase = cycle % kInterval;
    if (phase + 6 >= kAverageRead && phase <= kAverageRead + 8) return true;
    if (cycle + 12 >= next_boundary_) return true;
    if (held_pending_ && cycle + 6 >= last_boundary_ + kHeldRead) return true;
    if (result_pending_ && cycle + 6 >= last_boundary_ + kResultRead) return true;
    return vf_read_pending_;
  }

  bool quiet() const {
    uint64_t cycle = now();
    uint64_t phase = cycle % kInterval;
    if (phase + 16 >= kAverageRead && phase <= kAverageRead + 8) return false;
    if (cycle + 24 >= next_boundary_) return false;
    if (held_pending_ || result_pending_ || vf_read_pending_) return false;
    return true;
  }

  // Period index and boundaries, with PERIOD_M1 as written
  void on_cycle(Harness& hh) {
    uint64_t cycle = hh.cycles_since_reset();
    if (hh.in_reset()) return;

    // RAIL_STATUS.ACK_CODE takes the requested code in the cycle after the
    // first cycle with the acknowledge and its request both high
    bool both = hh.rail_ack() && rail_req_prev_;
    if (both && !both_prev_) acked_.push_back({cycle - 1, rail_code_prev_});
    both_prev_      = both;
    rail_req_prev_  = hh.rail_req();
    rail_code_prev_ = hh.rail_vcode();

    // Filtered temperatures of cycle 0, for the held temperature factors
    if (kCoreRailEn && cycle >= 1 && (cycle - 1) % kInterval == 0) {
      std::vector<unsigned> temps(n_, 0);
      bool                  known = true;
      for (int c = 0; c < n_; ++c) {
        uint32_t mask  = 0;
        uint32_t value = hh.telemetry().temp_status(c, cycle - 1, &mask);
        temps[c]       = MVP_FIELD_GET(value, MVP_TEMP_STATUS_TEMP);
        known          = known && (mask & MVP_TEMP_STATUS_TEMP_MASK);
      }
      if (known) interval_temps_[cycle - 1] = temps;
      while (interval_temps_.size() > 64) interval_temps_.erase(interval_temps_.begin());
    }

    // Interval starts; the index wraps on PERIOD_M1 of the last cycle
    if (cycle % kInterval == 0 && cycle != 0) {
      unsigned limit = period_m1_in(cycle - 1);
      index_         = index_ >= limit ? 0 : index_ + 1;
      if (index_ == 0) {
        on_boundary(cycle);
      } else {
        unsigned ahead = std::max(period_m1_in(cycle), index_) - index_ + 1;
        next_boundary_ = cycle + kInterval * ahead;
      }
    }
  }

  unsigned period_m1_in(uint64_t cycle) const { return period_history_.at(cycle, 7) & 0xFFu; }

  void on_boundary(uint64_t cycle) {
    // A period whose results were never read is left unchecked. MAX_TEMP of
    // the boundary cycle comes from the telemetry model, the averages from
    // their reads in the last interval, and the rail code is ACK_CODE in
    // cycle 0 of that interval.
    pending_period_                = Period{};
    pending_period_.boundary       = cycle;
    pending_period_.held.short_avg = cycle == 0 ? 0 : last_short_;
    pending_period_.held.long_avg  = cycle == 0 ? 0 : last_long_;
    pending_period_.in.held_vcode  = ack_code_at(cycle >= kInterval ? cycle - kInterval : 0);
    pending_period_.group          = vf_active_;
    if (cycle != 0) {
      bool known = false;
      pending_period_.held.max_temp = h.telemetry().max_temp(cycle, &known);
      if (!known) h.fail("boundary %" PRIu64 ": MAX_TEMP of the boundary cycle not in the telemetry model", cycle);
    }
    last_boundary_   = cycle;
    next_boundary_   = cycle + kInterval * (period_m1_in(cycle) + 1);
    held_pending_    = true;
    result_pending_  = true;
    vf_read_pending_ = cycle != 0 && vf_in_flight_;
  }

  // COMMIT in the run's first cycle: COMMIT.VF clears with the adoption of
  // the group, so a clear bit then means the run samples the new group
  void read_commit() {
    vf_read_pending_ = false;
    uint32_t commit  = h.read(MVP_COMMIT).data;
    if (!(commit & MVP_COMMIT_VF_MASK)) {
      vf_active_             = vf_next_;
      vf_in_flight_          = false;
      pending_period_.group  = vf_active_;
      ++adoptions_;
    }
  }

  // RAIL_STATUS.ACK_CODE in a cycle
  unsigned ack_code_at(uint64_t cycle) const {
    unsigned code = acked_.front().second;
    for (const auto& entry : acked_) {
      if (entry.first < cycle) code = entry.second;
    }
    return code;
  }

  // --------------------------------------------------------------------------
  // Register writes that the control path samples
  // --------------------------------------------------------------------------
  void on_apb(const ApbTransfer& t) {
    if (!t.write || t.result.slverr || h.in_reset()) return;
    uint32_t addr = t.addr & 0xFFFu;
    if (addr == MVP_PERIOD) period_history_.set(t.cycle, t.data);
    if (addr == MVP_WINDOW_CFG) window_.set(t.cycle, t.data);
    if (addr == MVP_LEAK_COEF) leak_coef_.set(t.cycle, t.data);
    if (addr == MVP_LEAK_L0) leak_l0_.set(t.cycle, t.data);
    if (addr == MVP_LEAK_REF) leak_ref_.set(t.cycle, t.data);
    if (addr >= MVP_CORE_BASE) {
      uint32_t core = (addr - MVP_CORE_BASE) / MVP_CORE_STRIDE;
      if ((addr - MVP_CORE_BASE) % MVP_CORE_STRIDE == MVP_CORE_REQ && core < static_cast<uint32_t>(n_))
        core_req_[core].set(t.cycle, t.data);
    }
    if (addr >= MVP_LIMIT_SHADOW(0) && addr < MVP_LIMIT_SHADOW(MVP_LIMIT_WORDS))
      limit_shadow_[(addr - MVP_LIMIT_SHADOW(0)) / 4] = t.data;
    if (addr >= MVP_VF_SHADOW(0) && addr < MVP_VF_SHADOW(MVP_VF_WORDS)) {
      unsigned i = (addr - MVP_VF_SHADOW(0)) / 4;
      for (unsigned k = 0; k < 4; ++k) vf_shadow_.code[4 * i + k] = (t.data >> (8 * k)) & 0xFFu;
    }
    if (addr == MVP_VF_CFG_SHADOW) {
      vf_shadow_.guard     = MVP_FIELD_GET(t.data, MVP_VF_CFG_GUARD);
      vf_shadow_.vmax      = MVP_FIELD_GET(t.data, MVP_VF_CFG_VMAX);
      vf_shadow_.ratio_min = MVP_FIELD_GET(t.data, MVP_VF_CFG_RATIO_MIN);
      vf_shadow_.headroom  = kCoreRailEn ? MVP_FIELD_GET(t.data, MVP_VF_CFG_HEADROOM) : 0;
    }
    if (addr == MVP_COMMIT && (t.data & MVP_COMMIT_LIMITS_MASK)) {
      limit_history_.push_back({t.cycle, LimitGroup::from_words(limit_shadow_)});
    }
  }

  // Active limit group for a run started after the boundary
  LimitGroup limits_at(uint64_t boundary) const {
    LimitGroup group = limit_history_.front().second;
    for (const auto& entry : limit_history_) {
      if (entry.first < boundary) group = entry.second;
    }
    return group;
  }

  // --------------------------------------------------------------------------
  // Held set, read through the per-core registers
  // --------------------------------------------------------------------------
  void read_held() {
    held_pending_ = false;
    Period& p     = pending_period_;
    p.in.resize(n_);
    if (kCoreRailEn) p.reg_fault = (h.read(MVP_STATUS).data & MVP_ST_REG_FAULT) != 0;
    for (int c = 0; c < n_; ++c) {
      uint64_t low  = h.read(MVP_CORE_REG(c, MVP_ACT_SUM_LO)).data;
      uint64_t high = h.read(MVP_CORE_REG(c, MVP_ACT_SUM_HI)).data & MVP_ACT_SUM_HI_MASK;
      p.in.act_sum[c] = low | (high << 32);
      p.in.leak[c]    = h.read(MVP_CORE_REG(c, MVP_LEAK_POWER)).data & MVP_POWER_MASK;
      p.dyn_sum += h.read(MVP_CORE_REG(c, MVP_DYN_POWER)).data & MVP_POWER_MASK;
      p.leak_sum += p.in.leak[c];
    }
  }

  // --------------------------------------------------------------------------
  // Results of the period against the model
  // --------------------------------------------------------------------------
  void read_results() {
    result_pending_ = false;
    Period& p       = pending_period_;
    p.min_feasible  = h.read(MVP_MIN_FEASIBLE).data & MVP_POWER_MASK;
    p.budget        = h.read(MVP_BUDGET).data & MVP_POWER_MASK;
    p.granted       = h.read(MVP_GRANTED_SUM).data & MVP_POWER_MASK;
    p.cap_status    = h.read(MVP_CAP_STATUS).data;
    p.status        = h.read(MVP_STATUS).data;
    p.ratio.assign(n_, 0);
    for (int c = 0; c < n_; ++c) p.ratio[c] = h.read(MVP_CORE_REG(c, MVP_ALLOC_STATUS)).data & MVP_ALLOC_STATUS_RATIO_MASK;
    if (p.status & (kStFloor | kStCap)) h.write(MVP_STATUS, p.status & (kStFloor | kStCap));

    // Sampled configuration of the run
    uint64_t sample = p.boundary + 1;
    p.in.power_scale = MVP_FIELD_GET(window_.at(sample, MVP_WINDOW_CFG_RESET), MVP_WINDOW_CFG_POWER_SCALE);
    p.in.coef_v      = static_cast<int16_t>(MVP_FIELD_GET(leak_coef_.at(sample, 0), MVP_LEAK_COEF_COEF_V));
    for (int c = 0; c < n_; ++c) {
      uint32_t word   = core_req_[c].at(sample, kCoreReqReset);
      p.in.request[c] = MVP_FIELD_GET(word, MVP_CORE_REQ_RATIO);
      p.in.floor[c]   = MVP_FIELD_GET(word, MVP_CORE_REQ_FLOOR);
      p.in.weight[c]  = MVP_FIELD_GET(word, MVP_CORE_REQ_WEIGHT);
    }
    p.limits = limits_at(p.boundary);

    // The one operating point the datasheet gives
    p.in.code      = p.group.code;
    p.in.guard     = p.group.guard;
    p.in.vmax      = p.group.vmax;
    p.in.ratio_min = p.group.ratio_min;
    if (kCoreRailEn && !rail_inputs(p)) return;
    p.want         = control_period(model_, cap_, p.in, p.held, p.limits);
    report(p);
    p.checked = true;
    periods_.push_back(p);
  }

  // Per-core rails: the held temperature factors from the temperatures and
  // leakage registers of cycle 0 of the held interval, V0 as the run
  // samples it, and the rail floor, which a rail fault raises to the
  // acknowledged rail code. No test here faults a core regulator or a clock.
  bool rail_inputs(Period& p) {
    p.in.core_rail  = true;
    p.in.headroom   = p.group.headroom;
    p.in.rail_floor = AllocModel::need(p.in, p.in.ratio_min) + p.in.headroom;
    if (p.reg_fault) p.in.rail_floor = std::max(p.in.rail_floor, ack_code_at(p.boundary));
    p.in.v0         = MVP_FIELD_GET(leak_ref_.at(p.boundary + 1, MVP_LEAK_REF_RESET), MVP_LEAK_REF_V0);
    p.in.temp_factor.assign(n_, 0);
    if (p.boundary == 0) return true;

    uint64_t start = p.boundary - kInterval;
    auto     temps = interval_temps_.find(start);
    if (temps == interval_temps_.end()) {
      mismatch("temperatures", "boundary %" PRIu64 ": filtered temperatures of cycle 0 of the held interval not "
               "known, period left unchecked", p.boundary);
      return false;
    }
    IntervalConfig config;
    uint32_t       coef = leak_coef_.at(start, 0);
    uint32_t       ref  = leak_ref_.at(start, MVP_LEAK_REF_RESET);
    config.l0           = MVP_FIELD_GET(leak_l0_.at(start, MVP_LEAK_L0_RESET), MVP_LEAK_L0_L0);
    config.coef_t       = static_cast<int16_t>(MVP_FIELD_GET(coef, MVP_LEAK_COEF_COEF_T));
    config.t0           = MVP_FIELD_GET(ref, MVP_LEAK_REF_T0);
    for (int c = 0; c < n_; ++c)
      p.in.temp_factor[c] = interval_.exp2_scaled(config.l0, RefInterval::temp_exponent(temps->second[c], config));
    return true;
  }

  void report(const Period& p) {
    const AllocResult& a  = p.want.alloc;
    const CapResult&   c  = p.want.cap;
    uint64_t           at = p.boundary;
    if (p.min_feasible != a.min_feasible)
      mismatch("min_feasible", "boundary %" PRIu64 ": MIN_FEASIBLE 0x%05x, model 0x%05x", at, p.min_feasible, a.min_feasible);
    if (p.budget != c.budget)
      mismatch("budget", "boundary %" PRIu64 ": BUDGET 0x%05x, model 0x%05x (MF 0x%05x, loops %" PRId64 " %" PRId64
               " %" PRId64 ", short_avg 0x%05x long_avg 0x%05x max_temp 0x%03x)",
               at, p.budget, c.budget, a.min_feasible, c.output[0], c.output[1], c.output[2], p.held.short_avg,
               p.held.long_avg, p.held.max_temp);
    unsigned loop = MVP_FIELD_GET(p.cap_status, MVP_CAP_STATUS_LIMITING_LOOP);
    unsigned level = MVP_FIELD_GET(p.cap_status, MVP_CAP_STATUS_CAP_LEVEL);
    if (loop != c.limiting_loop || level != c.cap_level)
      mismatch("cap_status", "boundary %" PRIu64 ": LIMITING_LOOP %u CAP_LEVEL %u, model %u and %u", at, loop, level,
               c.limiting_loop, c.cap_level);
    if (((p.status & kStCap) != 0) != c.cap_rise)
      mismatch("status_cap", "boundary %" PRIu64 ": STATUS.CAP %d, model rise %d", at, (p.status & kStCap) != 0, c.cap_rise);
    if (p.granted != a.granted_sum)
      mismatch("granted_sum", "boundary %" PRIu64 ": GRANTED_SUM 0x%05x, model 0x%05x (budget 0x%05x, rail %u)", at,
               p.granted, a.granted_sum, c.budget, a.rail);
    if (((p.status & kStFloor) != 0) != a.floor_conflict)
      mismatch("floor_conflict", "boundary %" PRIu64 ": STATUS.FLOOR_CONFLICT %d, model %d", at,
               (p.status & kStFloor) != 0, a.floor_conflict);
    if (p.ratio != a.ratio) {
      std::string text;
      for (int i = 0; i < n_; ++i) {
        char item[32];
        snprintf(item, sizeof(item), p.ratio[i] == a.ratio[i] ? " %u" : " %u(%u)", p.ratio[i], a.ratio[i]);
        text += item;
      }
      mismatch("alloc_status", "boundary %" PRIu64 ": ALLOC_STATUS got(model):%s, v_h %u, coef_v %d", at, text.c_str(),
               p.in.held_vcode, p.in.coef_v);
    }

    // Allocation invariant, except where leakage alone is above the budget
    if (p.granted > p.budget && a.granted <= c.budget)
      mismatch("invariant", "boundary %" PRIu64 ": GRANTED_SUM 0x%05x above BUDGET 0x%05x", at, p.granted, p.budget);

    at_minimum_ += c.budget == a.min_feasible ? 1 : 0;
    conflicts_ += a.floor_conflict ? 1 : 0;
    rises_ += c.cap_rise ? 1 : 0;
    ++loops_[std::min(3u, c.limiting_loop)];
  }

  int           n_;
  FuncEvalModel evaluator_;
  RefInterval   interval_{n_, false, kCoreRailEn};
  AllocModel    model_;
  CapModel      cap_;

  // Timebase
  unsigned index_         = 0;
  uint64_t last_boundary_ = 0;
  uint64_t next_boundary_ = 0;

  // Rail handshake
  std::vector<std::pair<uint64_t, unsigned>> acked_;
  bool     both_prev_      = false;
  bool     rail_req_prev_  = false;
  unsigned rail_code_prev_ = kBootCode;

  // Register histories
  Timeline                             period_history_;
  Timeline                             window_;
  Timeline                             leak_coef_;
  Timeline                             leak_l0_;
  Timeline                             leak_ref_;
  std::map<uint64_t, std::vector<unsigned>> interval_temps_;  // TEMP_STATUS.TEMP in cycle 0, by cycle
  std::array<Timeline, 16>             core_req_;
  std::array<uint32_t, MVP_LIMIT_WORDS> limit_words_{};
  std::array<uint32_t, MVP_LIMIT_WORDS> limit_shadow_{};
  std::vector<std::pair<uint64_t, LimitGroup>> limit_history_;
  VfGroup  vf_active_, vf_shadow_, vf_next_;
  bool     vf_in_flight_ = false;

  // Period in progress
  Period                pending_period_;
  bool                  held_pending_       = false;
  bool                  result_pending_     = false;
  bool                  vf_read_pending_    = false;
  uint32_t              last_short_ = 0, last_long_ = 0;

  // Records
  std::vector<Period>                        periods_;
  std::vector<std::pair<uint64_t, uint32_t>> short_avgs_;
  std::map<std::string, int>                 mismatches_;
  int at_minimum_ = 0, conflicts_ = 0, rises_ = 0, adoptions_ = 0;
  std::array<int, 4> loops_{};
};

// ============================================================================
// Shared set-up
// ============================================================================
// Constant temperatures, so MAX_TEMP is steady at every boundary
void steady_plants(Harness& h, double celsius) {
  Plants& p = h.plants();
  for (auto& sensor : p.thermals) {
    sensor.forced         = true;
    sensor.forced_celsius = celsius;
  }
}

// Equal event rates on every core, so equal activity gives equal sums
void equal_cores(Harness& h) {
  Plants& p = h.plants();
  for (int c = 1; c < p.num_cores; ++c) p.snaps[c].rate = p.snaps[0].rate;
}

// Predicted package power at a ratio and core code from the plant's event
// rates. With per-core rails the package power is taken at the rail,
// HEADROOM above the core code.
double predicted_power(Harness& h, double activity, unsigned weight, unsigned vcode, unsigned ratio, uint32_t l0) {
  Plants& p     = h.plants();
  double  total = 0.0;
  for (int c = 0; c < p.num_cores; ++c) {
    double sum = 0.0;
    for (double rate : p.snaps[c].rate) sum += rate * activity * static_cast<double>(kInterval) * weight;
    total += AllocModel::dynamic_power(static_cast<uint64_t>(sum), vcode, ratio, 0x100);
    total += l0;
  }
  if (kCoreRailEn) total *= static_cast<double>(vcode + kHeadroomReset) / vcode;
  return total;
}

std::array<uint32_t, MVP_LIMIT_WORDS> quiet_limits(uint32_t budget_max) {
  std::array<uint32_t, MVP_LIMIT_WORDS> words = {
      MVP_LIM_SHORT_LIMIT_RESET, MVP_LIM_LONG_LIMIT_RESET,  MVP_LIM_THERMAL_LIMIT_RESET,
      MVP_LIM_PEAK_CURRENT_RESET, MVP_LIM_CURRENT_HYST_RESET, MVP_LIM_BUDGET_MAX_RESET,
      gain(0x1F00, 0),           gain(0x1F00, 0),            gain(0x4000, 0x8000),
      MVP_LIM_SHORT_MARGIN_RESET, MVP_LIM_LONG_MARGIN_RESET, MVP_LIM_THERMAL_MARGIN_RESET};
  words[MVP_LIM_SHORT_LIMIT]   = kPowerMax;
  words[MVP_LIM_LONG_LIMIT]    = kPowerMax;
  words[MVP_LIM_THERMAL_LIMIT] = 0xBE;
  words[MVP_LIM_PEAK_CURRENT]  = kPowerMax;
  words[MVP_LIM_BUDGET_MAX]    = budget_max;
  return words;
}

// RMAX of a run: the highest ratio legal at VMAX, on the rail with per-core
// rails
unsigned rmax_of(const AllocInputs& in) {
  if (!in.core_rail) return AllocModel::rmax(in);
  return static_cast<unsigned>(std::max(0, AllocModel::highest_legal_rail(in, in.vmax)));
}

// Boot, then automatic mode with every core requesting the top ratio
void start_auto(ControlBench& b, unsigned weight) {
  Harness& h = b.h;
  b.wait_for([](Harness& hh) { return hh.boot_done(); }, 20000, "boot");
  b.commit_weights(weight);
  for (int c = 0; c < b.cores(); ++c) b.write(MVP_CORE_REG(c, MVP_CORE_REQ), core_req(63, 8, 1));
  b.set_auto(true);
}

}  // namespace

// ============================================================================
// Capping loop: a step from 30% to 100% activity under the short limit
// ============================================================================
MVP_TEST(control_cap_target) {
  ControlBench b(h);
  steady_plants(h, 60.0);
  h.plants().set_activity_all(0.3);

  // With per-core rails COEF_V follows the plant, 3 per volt in base e
  constexpr uint32_t kL0       = 0x200;
  constexpr unsigned kCoefV    = kCoreRailEn ? 0x058A : 0;
  constexpr unsigned kTopCode  = 230;
  const unsigned     v0        = MVP_FIELD_GET(MVP_LEAK_REF_RESET, MVP_LEAK_REF_V0);
  const double       leak_gain = std::exp2(kCoefV / 65536.0 * (static_cast<double>(kTopCode) - v0));
  const uint32_t     leak_top  = static_cast<uint32_t>(kL0 * leak_gain);
  if (kCoefV != 0) b.write(MVP_LEAK_COEF, MVP_FIELD_PUT(MVP_LEAK_COEF_COEF_V, kCoefV));

  // Limit between the power at 30% and half the power at 100%, top point
  constexpr unsigned kWeight = 16;
  constexpr unsigned kKi     = 0x1000;
  double   low      = predicted_power(h, 0.3, kWeight, kTopCode, 63, leak_top);
  double   high     = predicted_power(h, 1.0, kWeight, kTopCode, 63, leak_top);
  uint32_t limit    = static_cast<uint32_t>((low + high / 2) / 2);
  uint32_t margin   = limit / 128;
  h.info("capping target: short limit 0x%05x (%.1f W), margin 0x%03x, power at 30%% %.1f W and at 100%% %.1f W "
         "at ratio 63 and %s, %d cores, event weights %u, POWER_SCALE 0x100, L0 0x%03x, COEF_V 0x%04x "
         "(leakage 0x%03x at code %u), SHORT_SHIFT 8, PERIOD_M1 7, KP 31, KI 0x%04x",
         limit, limit / 256.0, margin, low / 256.0, high / 256.0,
         kCoreRailEn ? "core code 230 on per-core rails, rail code 238" : "code 230 on a shared rail", b.cores(),
         kWeight, kL0, kCoefV, leak_top, kTopCode, kKi);

  // Warm-up with a short window so the average starts the step settled
  b.write(MVP_WINDOW_CFG, (MVP_WINDOW_CFG_RESET & ~MVP_WINDOW_CFG_SHORT_SHIFT_MASK) | 2);
  auto words = quiet_limits(0x19000);
  words[MVP_LIM_SHORT_LIMIT]  = limit;
  words[MVP_LIM_SHORT_MARGIN] = margin;
  words[MVP_LIM_SHORT_GAIN]   = gain(0x1F00, kKi);
  b.commit_limits(words);
  start_auto(b, kWeight);
  b.run_periods(8);
  b.write(MVP_WINDOW_CFG, MVP_WINDOW_CFG_RESET);
  b.run_periods(4);

  // Step at a boundary
  b.run_until(b.next_boundary());
  uint64_t step_interval = b.now() / kInterval;
  uint32_t before        = b.short_avgs().empty() ? 0 : b.short_avgs().back().second;
  h.plants().set_activity_all(1.0);
  constexpr int kAfter = 40;
  b.run_periods(kAfter);

  // Figures after the step
  unsigned per_period = b.period_m1() + 1;
  uint32_t peak       = 0;
  uint64_t settled_at = 0;
  double   total      = 0.0;
  int      count      = 0;
  for (const auto& [interval, value] : b.short_avgs()) {
    if (interval < step_interval) continue;
    uint64_t since = interval - step_interval;
    peak           = std::max(peak, value);
    if (std::fabs(static_cast<double>(value) - limit) > 0.02 * limit) settled_at = since + 1;
    if (since >= 24 * per_period) {
      total += value;
      ++count;
    }
  }
  double mean = count ? total / count : 0.0;
  h.info("capping target: average 0x%05x before the step, peak 0x%05x (%+.2f%% of the limit), within 2%% from "
         "interval %" PRIu64 " (%.1f periods), mean of periods 24 to %d 0x%05x (%+.2f%%)",
         before, peak, 100.0 * (peak - static_cast<double>(limit)) / limit, settled_at,
         static_cast<double>(settled_at) / per_period, kAfter, static_cast<uint32_t>(mean),
         100.0 * (mean - limit) / limit);
  if (peak > limit * 1.05) h.fail("capping target missed: peak 0x%05x more than 5%% above the limit 0x%05x", peak, limit);
  if (settled_at > 12 * per_period)
    h.fail("capping target missed: average outside 2%% of the limit until interval %" PRIu64 " after the step, "
           "later than 12 periods", settled_at);
  if (count == 0 || mean > limit || mean < 0.99 * limit)
    h.fail("capping target missed: steady mean 0x%05x not within 1%% below the limit 0x%05x",
           static_cast<uint32_t>(mean), limit);
  b.finish("control_cap_target", kAfter);
}

// ============================================================================
// Capping loop at the reset leakage registers
// ============================================================================
// LEAK_L0, LEAK_COEF and LEAK_REF stay at reset, so the estimator charges
// every core L0 at any temperature and code, and the plant leaks the same.
// With per-core rails the leakage current then falls as the core code rises.
// The short limit is 6.25 W per core (100 W at 16 cores), because a fixed
// 100 W is above the full power of a smaller tile.
MVP_TEST(control_cap_target_reset_leak) {
  ControlBench b(h);
  steady_plants(h, 60.0);
  Plants& plants = h.plants();
  plants.set_activity_all(0.3);
  constexpr double   kFullCounts   = 2148.0;  // per interval at full activity, scaled by event
  constexpr uint64_t kExtraCycle   = 300;
  constexpr uint32_t kLimitPerCore = 0x00640;
  constexpr unsigned kTopCode      = 230;
  constexpr unsigned kAfter        = 560;
  constexpr unsigned kSteadyFrom   = 300;
  const uint32_t     l0            = MVP_FIELD_GET(MVP_LEAK_L0_RESET, MVP_LEAK_L0_L0);

  // Plant leakage and event rates
  for (int c = 0; c < plants.num_cores; ++c) {
    plants.cores[c].leak_ref = l0 / 256.0;
    plants.cores[c].leak_t   = 0.0;
    plants.cores[c].leak_v   = 0.0;
    for (int e = 0; e < kEvents; ++e)
      plants.snaps[c].rate[e] = kFullCounts * (0.9 + 0.2 * e / 23.0) / static_cast<double>(kInterval);
  }

  // Zero to three more events in every count
  h.add_cycle_observer([](Harness& hh, const PortCycle&) {
    if (hh.in_reset() || hh.cycles_since_reset() % kInterval != kExtraCycle) return;
    Plants& p = hh.plants();
    for (auto& snap : p.snaps) {
      for (auto& events : snap.events) events += p.uniform(0, 3);
    }
  });

  // Limit group
  const uint32_t limit  = kLimitPerCore * static_cast<uint32_t>(b.cores());
  const uint32_t margin = limit / 128;
  const std::array<uint32_t, MVP_LIMIT_WORDS> words = {
      limit,                    0x0C800,                 0x87,
      0x7FFFF,                  0x00A00,                 0x19000,
      MVP_LIM_SHORT_GAIN_RESET, MVP_LIM_LONG_GAIN_RESET, MVP_LIM_THERMAL_GAIN_RESET,
      margin,                   0x00100,                 2};
  double low  = predicted_power(h, 0.3, 1, kTopCode, 63, l0);
  double high = predicted_power(h, 1.0, 1, kTopCode, 63, l0);
  h.info("capping target, reset leakage: short limit 0x%05x (%.1f W), margin 0x%03x, power at 30%% %.1f W and at "
         "100%% %.1f W at ratio 63 and %s, %d cores, event weights 1, POWER_SCALE 0x100, LEAK_L0 0x%03x, "
         "LEAK_COEF 0, SHORT_SHIFT 3 then 8, PERIOD_M1 7, KP 31, KI 0",
         limit, limit / 256.0, margin, low / 256.0, high / 256.0,
         kCoreRailEn ? "core code 230 on per-core rails, rail code 238" : "code 230 on a shared rail", b.cores(), l0);

  b.wait_for([](Harness& hh) { return hh.boot_done(); }, 20000, "boot");
  b.commit_limits(words);
  start_auto(b, 1);

  // Warm-up: SHORT_SHIFT 3 for 60 intervals, then 8 for 40, ending at a
  // boundary. A write takes effect from the next interval, so the first one
  // goes into the fourth interval of a period.
  b.run_until(b.next_boundary() + 3 * kInterval + 100);
  b.write(MVP_WINDOW_CFG, (MVP_WINDOW_CFG_RESET & ~MVP_WINDOW_CFG_SHORT_SHIFT_MASK) |
                              MVP_FIELD_PUT(MVP_WINDOW_CFG_SHORT_SHIFT, 3));
  uint64_t first = b.now() / kInterval + 1;
  b.run_until((first + 59) * kInterval + 100);
  b.write(MVP_WINDOW_CFG, MVP_WINDOW_CFG_RESET);
  b.run_until((first + 100) * kInterval);

  // Step at a boundary
  const unsigned per_period    = b.period_m1() + 1;
  uint64_t       step_interval = b.now() / kInterval;
  uint32_t       before        = b.short_avgs().empty() ? 0 : b.short_avgs().back().second;
  if (step_interval % per_period != 0) h.fail("activity step in interval %" PRIu64 ", not at a boundary", step_interval);
  plants.set_activity_all(1.0);
  b.run_periods(static_cast<int>(kAfter / per_period));

  // Figures after the step
  uint32_t peak       = 0;
  uint64_t settled_at = 0;
  double   total      = 0.0;
  int      count      = 0;
  for (const auto& [interval, value] : b.short_avgs()) {
    if (interval < step_interval || interval >= step_interval + kAfter) continue;
    uint64_t since = interval - step_interval;
    peak           = std::max(peak, value);
    if (std::fabs(static_cast<double>(value) - limit) > 0.02 * limit) settled_at = since + 1;
    if (since >= kSteadyFrom) {
      total += value;
      ++count;
    }
  }
  double mean = count ? total / count : 0.0;
  h.info("capping target, reset leakage: average 0x%05x before the step, peak 0x%05x (%+.2f%% of the limit), "
         "within 2%% from interval %" PRIu64 " (%.1f periods), mean of intervals %u to %u 0x%05x (%+.2f%%)",
         before, peak, 100.0 * (peak - static_cast<double>(limit)) / limit, settled_at,
         static_cast<double>(settled_at) / per_period, kSteadyFrom, kAfter, static_cast<uint32_t>(mean),
         100.0 * (mean - limit) / limit);
  if (peak > limit * 1.05) h.fail("capping target missed: peak 0x%05x more than 5%% above the limit 0x%05x", peak, limit);
  if (settled_at > 12 * per_period)
    h.fail("capping target missed: average outside 2%% of the limit until interval %" PRIu64 " after the step, "
           "later than 12 periods", settled_at);
  if (count != static_cast<int>(kAfter - kSteadyFrom) || mean > limit || mean < 0.99 * limit)
    h.fail("capping target missed: steady mean 0x%05x of %d intervals not within 1%% below the limit 0x%05x",
           static_cast<uint32_t>(mean), count, limit);
  b.finish("control_cap_target_reset_leak", static_cast<int>(kAfter / per_period));
}

// ============================================================================
// The long-window loop sets the budget
// ============================================================================
// A long window of four intervals and a long limit at a third of the full
// power, with the short and thermal loops far from their limits, so the long
// loop is the minimum and LIMITING_LOOP reads 2
MVP_TEST(control_long_loop) {
  ControlBench b(h);
  steady_plants(h, 60.0);
  h.plants().set_activity_all(1.0);
  constexpr unsigned kWeight     = 16;
  constexpr unsigned kLongShift  = 2;
  constexpr unsigned kLongLoop   = 2;
  double   high  = predicted_power(h, 1.0, kWeight, 230, 63, 0x200);
  uint32_t limit = std::min<uint32_t>(0x10000, static_cast<uint32_t>(high / 3));
  b.write(MVP_WINDOW_CFG, (MVP_WINDOW_CFG_RESET & ~MVP_WINDOW_CFG_LONG_SHIFT_MASK) |
                              MVP_FIELD_PUT(MVP_WINDOW_CFG_LONG_SHIFT, kLongShift));
  auto words = quiet_limits(0x19000);
  words[MVP_LIM_LONG_LIMIT]  = limit;
  words[MVP_LIM_LONG_MARGIN] = limit / 64;
  words[MVP_LIM_LONG_GAIN]   = gain(0x0100, 0x2000);
  b.commit_limits(words);
  start_auto(b, kWeight);
  b.run_periods(20);

  // LIMITING_LOOP as read, after the first four periods
  int      long_periods = 0, counted = 0;
  uint64_t long_sum     = 0;
  const auto& periods = b.periods();
  for (size_t k = 4; k < periods.size(); ++k) {
    if (!periods[k].checked) continue;
    ++counted;
    if (MVP_FIELD_GET(periods[k].cap_status, MVP_CAP_STATUS_LIMITING_LOOP) == kLongLoop) {
      ++long_periods;
      long_sum += periods[k].held.long_avg;
    }
  }
  h.info("long limit 0x%05x (%.1f W) against %.1f W at full activity, LONG_SHIFT %u: long loop limiting in %d of %d "
         "periods, mean held LONG_AVG there 0x%05x",
         limit, limit / 256.0, high / 256.0, kLongShift, long_periods, counted,
         long_periods ? static_cast<uint32_t>(long_sum / static_cast<uint64_t>(long_periods)) : 0u);
  if (counted == 0 || long_periods * 2 < counted)
    h.fail("LIMITING_LOOP read 2 in %d of %d periods, the long limit was meant to bind in most", long_periods, counted);
  b.finish("control_long_loop", 16);
}

// ============================================================================
// Every register of the control path against the model, random settings
// ============================================================================
MVP_TEST(control_alloc_exact) {
  ControlBench b(h);
  steady_plants(h, 70.0);
  b.set_period_m1(2);
  b.write(MVP_LEAK_L0, 0x300);
  start_auto(b, 12);
  for (int round = 0; round < 24; ++round) {
    Plants& p = h.plants();
    for (auto& core : p.cores) core.activity = p.uniform_real(0.05, 1.0);
    for (int c = 0; c < b.cores(); ++c)
      b.write(MVP_CORE_REG(c, MVP_CORE_REQ), core_req(p.uniform(0, 63), p.uniform(0, 40), p.uniform(0, 255)));
    if (round % 4 == 0) {
      auto words = quiet_limits(static_cast<uint32_t>(p.uniform(0x2000, 0x19000)));
      words[MVP_LIM_SHORT_LIMIT]    = static_cast<uint32_t>(p.uniform(0x1000, 0x10000));
      words[MVP_LIM_LONG_LIMIT]     = static_cast<uint32_t>(p.uniform(0x1000, 0x10000));
      words[MVP_LIM_THERMAL_LIMIT]  = static_cast<uint32_t>(p.uniform(0x70, 0xBE));
      words[MVP_LIM_SHORT_GAIN]     = gain(p.uniform(0, 0xFFFF), p.uniform(0, 0xFFFF));
      words[MVP_LIM_LONG_GAIN]      = gain(p.uniform(0, 0x2000), p.uniform(0, 0x4000));
      words[MVP_LIM_THERMAL_GAIN]   = gain(p.uniform(0, 0xFFFF), p.uniform(0, 0xFFFF));
      words[MVP_LIM_SHORT_MARGIN]   = static_cast<uint32_t>(p.uniform(0, 0x2000));
      words[MVP_LIM_LONG_MARGIN]    = static_cast<uint32_t>(p.uniform(0, 0x2000));
      words[MVP_LIM_THERMAL_MARGIN] = static_cast<uint32_t>(p.uniform(0, 20));
      if (round % 8 == 4) {
        words[MVP_LIM_SHORT_LIMIT]   = kPowerMax;
        words[MVP_LIM_LONG_LIMIT]    = kPowerMax;
        words[MVP_LIM_THERMAL_LIMIT] = 0x6E;  // at the forced 70 C
      }
      b.commit_limits(words);
    }
    if (round % 3 == 1) {
      b.write(MVP_WINDOW_CFG, (MVP_WINDOW_CFG_RESET & 0xFFFFu) | (static_cast<uint32_t>(p.uniform(0x40, 0x200)) << 16));
      b.write(MVP_LEAK_COEF, static_cast<uint32_t>(p.uniform(-3000, 3000) & 0xFFFF) << 16);
    }
    b.run_periods(2);
  }
  b.finish("control_alloc_exact", 40);
}

// ============================================================================
// A short limit below the cost of the core floors
// ============================================================================
MVP_TEST(control_floor_conflict) {
  ControlBench b(h);
  steady_plants(h, 60.0);
  b.set_period_m1(3);
  start_auto(b, 16);
  h.plants().set_activity_all(0.8);
  for (int c = 0; c < b.cores(); ++c) b.write(MVP_CORE_REG(c, MVP_CORE_REQ), core_req(63, 40, 1 + c));
  b.run_periods(4);

  // Floors at ratio 40 cost far more than this limit
  const auto& last = b.periods().back();
  uint32_t floors  = b.cost_everywhere(last, 40, AllocModel::need(last.in, 40));
  uint32_t limit   = floors / 3;
  h.info("floors at ratio 40 cost 0x%05x, short limit and BUDGET_MAX 0x%05x", floors, limit);
  auto words = quiet_limits(limit);
  words[MVP_LIM_SHORT_LIMIT] = limit;
  words[MVP_LIM_SHORT_GAIN]  = gain(0x1F00, 0x400);
  b.commit_limits(words);
  b.run_periods(12);
  int conflicts = 0;
  for (const auto& period : b.periods()) conflicts += period.want.alloc.floor_conflict ? 1 : 0;
  if (conflicts < 6) h.fail("only %d periods with a floor conflict, the limit was meant to force one", conflicts);
  b.finish("control_floor_conflict", 12);
}

// ============================================================================
// The clamp at MF uses the MF of the same period
// ============================================================================
MVP_TEST(control_clamp_same_period) {
  ControlBench b(h);
  steady_plants(h, 60.0);
  b.set_period_m1(2);
  start_auto(b, 16);
  auto words = quiet_limits(0x19000);
  words[MVP_LIM_SHORT_LIMIT] = 0x100;
  b.commit_limits(words);
  for (int k = 0; k < 16; ++k) {
    h.plants().set_activity_all(k % 2 ? 1.0 : 0.2);
    b.run_periods(1);
  }
  int changed = 0, clamped = 0;
  const auto& periods = b.periods();
  for (size_t k = 1; k < periods.size(); ++k) {
    if (!periods[k].checked || periods[k].want.cap.budget != periods[k].want.alloc.min_feasible) continue;
    ++clamped;
    if (periods[k].min_feasible != periods[k - 1].min_feasible) ++changed;
    if (periods[k].budget != periods[k].min_feasible)
      h.fail("boundary %" PRIu64 ": BUDGET 0x%05x, MIN_FEASIBLE of the period 0x%05x", periods[k].boundary,
             periods[k].budget, periods[k].min_feasible);
  }
  h.info("%d periods clamped at MF, %d of them with MF changed from the period before", clamped, changed);
  if (changed < 4) h.fail("MF changed in %d clamped periods, too few to tell the periods apart", changed);
  b.finish("control_clamp_same_period", 12);
}

// ============================================================================
// Review cases at the top: equal cores at ratio 30 and the top-code table
// ============================================================================
MVP_TEST(control_review_ratio30) {
  ControlBench b(h);
  steady_plants(h, 60.0);
  equal_cores(h);
  b.set_period_m1(3);
  start_auto(b, 16);
  h.plants().set_activity_all(0.7);
  b.run_periods(4);

  // Budget for ratio 30 everywhere with the spare the split needs
  const auto& last   = b.periods().back();
  unsigned    need30 = AllocModel::need(last.in, 30);
  uint32_t    base   = b.cost_everywhere(last, 30, need30);
  uint32_t    above  = b.cost_everywhere(last, 31, AllocModel::need(last.in, 31));
  uint32_t    budget = base + (above - base) / 2;
  h.info("ratio 30 costs 0x%05x, ratio 31 0x%05x, BUDGET_MAX 0x%05x", base, above, budget);
  b.commit_limits(quiet_limits(budget));
  b.run_periods(10);
  const auto& periods = b.periods();
  for (size_t k = periods.size() - 6; k < periods.size(); ++k) {
    for (int c = 0; c < b.cores(); ++c) {
      if (periods[k].ratio[c] != 30) {
        h.fail("boundary %" PRIu64 ": core %d at ratio %u, the budget buys 30", periods[k].boundary, c, periods[k].ratio[c]);
        break;
      }
    }
  }
  b.finish("control_review_ratio30", 10);
}

MVP_TEST(control_review_top_code) {
  ControlBench b(h);
  steady_plants(h, 60.0);
  equal_cores(h);
  b.set_period_m1(3);
  start_auto(b, 16);
  h.plants().set_activity_all(0.7);

  // Ratios 20 to 30 at 0.75 V, which is the top code, the rail HEADROOM
  // above it with per-core rails
  VfGroup group = VfGroup::reset_values();
  for (int r = 0; r < kRatios; ++r) group.code[r] = r < 20 ? 100 + 2 * r : r <= 30 ? 146 : std::min(255, 146 + 3 * (r - 30));
  group.vmax = 150 + group.headroom;
  b.commit_vf(group);
  b.run_periods(6);

  const auto& last   = b.periods().back();
  uint32_t    base   = b.cost_everywhere(last, 25, 150);
  uint32_t    above  = b.cost_everywhere(last, 26, 150);
  uint32_t    budget = base + (above - base) / 2;
  h.info("ratio 25 at the top code costs 0x%05x, ratio 26 0x%05x, BUDGET_MAX 0x%05x", base, above, budget);
  b.commit_limits(quiet_limits(budget));
  b.run_periods(8);
  const auto& periods = b.periods();
  for (size_t k = periods.size() - 4; k < periods.size(); ++k) {
    for (int c = 0; c < b.cores(); ++c) {
      if (periods[k].ratio[c] != 25) {
        h.fail("boundary %" PRIu64 ": core %d at ratio %u, the budget buys 25", periods[k].boundary, c, periods[k].ratio[c]);
        break;
      }
    }
  }
  b.finish("control_review_top_code", 10);
}

// ============================================================================
// Steep leakage: doubling per 100 mV, the rail holds still
// ============================================================================
MVP_TEST(control_review_steep_leakage) {
  ControlBench b(h);
  steady_plants(h, 60.0);
  b.set_period_m1(3);
  b.write(MVP_LEAK_L0, 0x400);
  b.write(MVP_LEAK_COEF, static_cast<uint32_t>(3277) << 16);  // 2^(1/20) per 5 mV code
  start_auto(b, 16);
  h.plants().set_activity_all(0.6);
  b.run_periods(4);

  const auto& last   = b.periods().back();
  uint32_t    budget = b.cost_everywhere(last, 36, AllocModel::need(last.in, 36));
  h.info("BUDGET_MAX 0x%05x, the cost of ratio 36 everywhere with its own leakage", budget);
  b.commit_limits(quiet_limits(budget));
  b.run_periods(14);

  // The next held set carries the dynamic power and leakage at the chosen point
  const auto& periods = b.periods();
  std::vector<unsigned> rails;
  for (size_t k = periods.size() - 8; k < periods.size(); ++k) {
    const auto& period = periods[k];
    rails.push_back(period.in.held_vcode);
    uint64_t own = static_cast<uint64_t>(period.dyn_sum) + period.leak_sum;
    if (own > periods[k - 1].budget + periods[k - 1].budget / 100)
      h.fail("boundary %" PRIu64 ": held dynamic power and leakage 0x%05" PRIx64 " above the budget 0x%05x of the "
             "period before by more than 1%%", period.boundary, own, periods[k - 1].budget);
  }
  std::string text;
  for (unsigned r : rails) text += " " + std::to_string(r);
  h.info("held rail codes of the last periods:%s", text.c_str());
  for (size_t k = 4; k < rails.size(); ++k) {
    if (rails[k] != rails[k - 1]) {
      h.fail("rail swings between periods:%s", text.c_str());
      break;
    }
  }
  b.finish("control_review_steep_leakage", 14);
}

// ============================================================================
// Zero leakage scaled far above the held rail code
// ============================================================================
// With LEAK_L0 at 0 every held leakage is zero, and LEAK_COEF.V at 0x7FFF
// makes the reserve's exponent large once the search goes 75 codes or more
// above the held code. Each round holds the rail at the boot code with
// requests at ratio 8, then requests ratio 63 under an open budget, so the
// next run starts from a held code near 120 and climbs towards VMAX.
MVP_TEST(control_zero_leak_search) {
  ControlBench b(h);
  steady_plants(h, 60.0);
  constexpr unsigned kRounds   = 3;
  constexpr unsigned kNearBoot = 125 + (kCoreRailEn ? kHeadroomReset : 0);
  constexpr unsigned kAbove    = 75;
  b.set_period_m1(2);
  b.write(MVP_LEAK_L0, 0);
  b.write(MVP_LEAK_COEF, 0x7FFFu << 16);
  b.wait_for([](Harness& hh) { return hh.boot_done(); }, 20000, "boot");
  b.commit_weights(16);
  b.commit_limits(quiet_limits(kPowerMax));
  h.plants().set_activity_all(0.6);
  b.set_auto(true);
  b.run_periods(2);

  int hits = 0;
  for (unsigned round = 0; round < kRounds; ++round) {
    for (int c = 0; c < b.cores(); ++c) b.write(MVP_CORE_REG(c, MVP_CORE_REQ), core_req(63, 8, 1 + c % 3));
    b.run_periods(1);

    // Results of the run, then the published targets
    b.to_quiet();
    const auto& period = b.periods().back();
    const AllocResult& want = period.want.alloc;
    unsigned held = period.in.held_vcode;
    h.info("round %u: held rail code %u, search ended at %u after %u trials, MIN_FEASIBLE 0x%05x BUDGET 0x%05x "
           "GRANTED_SUM 0x%05x, held leakage sum 0x%05x",
           round, held, want.rail, want.trials, period.min_feasible, period.budget, period.granted, period.leak_sum);
    if (period.leak_sum != 0) h.fail("round %u: held leakage sum 0x%05x with LEAK_L0 at 0", round, period.leak_sum);
    if (period.granted > period.budget)
      h.fail("round %u: GRANTED_SUM 0x%05x above BUDGET 0x%05x", round, period.granted, period.budget);
    if (held <= kNearBoot && want.rail >= held + kAbove) ++hits;
    for (int c = 0; c < b.cores(); ++c) {
      unsigned target = MVP_FIELD_GET(b.read(MVP_CORE_REG(c, MVP_DVFS_STATUS)).data, MVP_DVFS_STATUS_TARGET);
      unsigned want_target = std::min(std::max(want.ratio[c], period.in.ratio_min), rmax_of(period.in));
      if (target != want_target)
        h.fail("round %u, core %d: DVFS_STATUS.TARGET %u, model allocation %u clamped to %u", round, c, target,
               want.ratio[c], want_target);
    }

    // Back to the boot code for the next round
    for (int c = 0; c < b.cores(); ++c) b.write(MVP_CORE_REG(c, MVP_CORE_REQ), core_req(8, 8, 1));
    b.run_periods(3);
  }
  h.info("%d of %u rounds searched %u or more codes above a held code near the boot code", hits, kRounds, kAbove);
  if (hits < static_cast<int>(kRounds))
    h.fail("%d of %u rounds reached a code %u above a held code at or below %u", hits, kRounds, kAbove, kNearBoot);
  b.finish("control_zero_leak_search", 12);
}

// ============================================================================
// Mode changes, table adoption and a regulator fault under automatic mode
// ============================================================================
MVP_TEST(control_mode_changes) {
  ControlBench b(h);
  steady_plants(h, 60.0);
  b.set_period_m1(2);
  start_auto(b, 16);
  h.plants().set_activity_all(0.9);
  auto words = quiet_limits(0x19000);
  words[MVP_LIM_SHORT_LIMIT] = 0x3000;
  words[MVP_LIM_SHORT_GAIN]  = gain(0x1F00, 0x800);
  b.commit_limits(words);
  b.run_periods(6);

  // Automatic to software and back, each in the middle of a transition
  auto any_request = [](Harness& hh) {
    for (int c = 0; c < hh.build().num_cores; ++c) {
      if (hh.ratio_req(c)) return true;
    }
    return hh.rail_req();
  };
  int switched = 0;
  for (int k = 0; k < 4; ++k) {
    for (int c = 0; c < b.cores(); ++c) b.write(MVP_CORE_REG(c, MVP_CORE_REQ), core_req(h.plants().uniform(8, 63), 8, 1));
    if (b.wait_for(any_request, 4 * 1725, "a transition under the allocator")) {
      switched += any_request(h) ? 1 : 0;
      b.write_now(MVP_CTRL, 0);
    }
    b.run_periods(1);
    for (int c = 0; c < b.cores(); ++c)
      b.write_now(MVP_CORE_REG(c, MVP_CORE_REQ), core_req(h.plants().uniform(8, 63), 8, 1));
    if (b.wait_for(any_request, 2000, "a transition under software targets")) {
      switched += any_request(h) ? 1 : 0;
      b.write_now(MVP_CTRL, MVP_CTRL_AUTO_MODE_MASK);
    }
    b.run_periods(1);
  }
  h.info("%d mode switches written while a handshake was up", switched);

  // A new table adopted while the allocator runs
  VfGroup group = VfGroup::reset_values();
  for (int r = 0; r < kRatios; ++r) group.code[r] = std::min(255, 100 + 2 * r + (r > 30 ? r - 30 : 0));
  group.vmax      = 236;
  group.ratio_min = 6;
  b.commit_vf(group);
  b.run_periods(6);

  // Regulator fault while the allocator raises the targets from a low budget
  for (int c = 0; c < b.cores(); ++c) b.write(MVP_CORE_REG(c, MVP_CORE_REQ), core_req(63, 8, 1));
  words[MVP_LIM_SHORT_LIMIT] = 0x0800;
  b.commit_limits(words);
  b.run_periods(6);
  h.plants().set_activity_all(0.2);
  h.plants().regulator.mode = AckMode::kNever;
  words[MVP_LIM_SHORT_LIMIT] = kPowerMax;
  b.commit_limits(words);
  b.run_periods(8);
  uint32_t status = b.read(MVP_STATUS).data;
  if (!(status & MVP_ST_REG_FAULT)) h.fail("no STATUS.REG_FAULT with the regulator silent for eight periods");
  h.plants().regulator.mode = AckMode::kNormal;
  b.run_periods(1);
  b.write(MVP_STATUS, MVP_ST_REG_FAULT);
  b.run_periods(4);
  b.finish("control_mode_changes", 20);
}

// ============================================================================
// V/F tables of unusual shape: flat runs, a single step, one code for every
// ratio, VMAX on and just below a need, RATIO_MIN at the top of a flat run
// and the largest GUARD a commit accepts, each allocated at budgets that buy
// a ratio at the edge of a flat run or the ratio below it
// ============================================================================
MVP_TEST(control_table_shapes) {
  ControlBench b(h);
  steady_plants(h, 60.0);
  equal_cores(h);
  b.set_period_m1(2);
  start_auto(b, 16);
  h.plants().set_activity_all(0.7);
  b.run_periods(3);

  struct Shape {
    const char*           name;
    VfGroup               group;
    std::vector<unsigned> edges;  // ratios whose cost sets the budgets
    unsigned              rmax;   // R(VMAX), from the table by hand
  };
  // With per-core rails VMAX is raised by HEADROOM and GUARD kept within
  // VMAX less HEADROOM, so every shape keeps its RMAX
  auto table = [](const std::function<unsigned(int)>& code, unsigned guard, unsigned vmax, unsigned ratio_min) {
    VfGroup group;
    for (int r = 0; r < kRatios; ++r) group.code[r] = std::min(255u, code(r));
    group.guard     = kCoreRailEn ? std::min(guard, 240 - group.headroom) : guard;
    group.vmax      = kCoreRailEn ? std::min(240u, vmax + group.headroom) : vmax;
    group.ratio_min = ratio_min;
    return group;
  };

  // Each table passes the commit check against the one before it, ratio 0
  // included
  std::vector<Shape> shapes = {
      {"two flat runs of 16",
       table([](int r) { return r < 8 ? 80u : r < 24 ? 120u : r < 40 ? 150u : 170u + (r - 40); }, 4, 240, 8),
       {23, 24},
       63},
      {"one step at the top", table([](int r) { return r < 63 ? 150u : 200u; }, 4, 240, 8), {62, 63}, 63},
      {"RATIO_MIN at the top of a flat run",
       table([](int r) { return r < 10 ? 90u + r : r <= 20 ? 130u : 140u + 2 * (r - 21); }, 4, 240, 20),
       {20, 21},
       63},
      {"VMAX equal to the need of a flat run",
       table([](int r) { return r < 30 ? 100u + r : r <= 45 ? 150u : 152u + 2 * (r - 46); }, 4, 154, 8),
       {45},
       45},
      {"VMAX one below the need of a flat run",
       table([](int r) { return r < 30 ? 100u + r : r <= 45 ? 150u : 152u + 2 * (r - 46); }, 4, 153, 8),
       {29},
       29},
      {"one code for every ratio", table([](int) { return 140u; }, 4, 144, 8), {30, 63}, 63},
      {"rising table", table([](int r) { return 80u + 2 * r; }, 4, 240, 8), {}, 63},
      {"largest GUARD", table([](int r) { return r <= 40 ? 0u : static_cast<unsigned>(r - 40); }, 240, 240, 8),
       {20, 40},
       40},
  };

  for (const Shape& shape : shapes) {
    b.commit_vf(shape.group);
    b.wait_pending(MVP_COMMIT_VF_MASK);
    b.run_periods(2);

    // The active group reads back as committed
    uint32_t cfg = b.read(MVP_VF_CFG_ACTIVE).data;
    if (MVP_FIELD_GET(cfg, MVP_VF_CFG_GUARD) != shape.group.guard ||
        MVP_FIELD_GET(cfg, MVP_VF_CFG_VMAX) != shape.group.vmax ||
        MVP_FIELD_GET(cfg, MVP_VF_CFG_RATIO_MIN) != shape.group.ratio_min)
      h.fail("%s: VF_CFG_ACTIVE 0x%08x after the commit", shape.name, cfg);
    for (unsigned i = 0; i < MVP_VF_WORDS; ++i) {
      uint32_t word = b.read(MVP_VF_ACTIVE(i)).data, want = 0;
      for (unsigned k = 0; k < 4; ++k) want |= shape.group.code[4 * i + k] << (8 * k);
      if (word != want) h.fail("%s: VF_ACTIVE[%u] 0x%08x, committed 0x%08x", shape.name, i, word, want);
    }
    const auto& adopted = b.periods().back();
    if (rmax_of(adopted.in) != shape.rmax)
      h.fail("%s: model RMAX %u, the table gives %u", shape.name, rmax_of(adopted.in), shape.rmax);

    // Budgets at the cost of an edge ratio on every core, exact and with
    // the spare the split needs
    for (unsigned edge : shape.edges) {
      const auto& last  = b.periods().back();
      unsigned    code  = AllocModel::need(last.in, edge);
      uint32_t    cost  = b.cost_everywhere(last, edge, code);
      uint32_t    spare = cost / 16384 + 2 * static_cast<uint32_t>(b.cores()) + 1;
      for (uint32_t budget : {cost, cost + spare}) {
        b.commit_limits(quiet_limits(budget));
        b.run_periods(2);
        const auto& period = b.periods().back();
        std::string ratios;
        for (int c = 0; c < std::min(4, b.cores()); ++c) ratios += " " + std::to_string(period.want.alloc.ratio[c]);
        h.info("%s: ratio %u at code %u costs 0x%05x, BUDGET_MAX 0x%05x, MF 0x%05x, rail %u, model ratios%s ...",
               shape.name, edge, code, cost, budget, period.want.alloc.min_feasible, period.want.alloc.rail,
               ratios.c_str());
      }
    }
  }
  b.finish("control_table_shapes", 40);
}

// ============================================================================
// Reset in the middle of a control run
// ============================================================================
// Each round first lets the short loop set the budget between MF and
// BUDGET_MAX and then holds the budget at MF under a short limit of 1 W, so
// that the cap level rises in every run. The short loop has no proportional
// gain, so its budget is the limit plus its trim, and a trim that survived a
// reset would show in the first run under that loop. Floors at ratio 63 cost
// more than BUDGET_MAX, so every run has a floor conflict.
//
// The interface datasheet gives only the latest cycles of MF and of the
// publication, so the reset points are placed from the run before. The cap
// level change on throttle_o follows the budget, and irq_o rises one cycle
// after STATUS.FLOOR_CONFLICT shows the publication.
namespace {

enum class ResetPoint { kMinFeasible, kCapping, kTrims, kSearch, kFinalCheck, kPublication, kBoundary };

struct ResetCase {
  const char* name;
  ResetPoint  point;
};

constexpr unsigned kTopFloor   = 63;
constexpr unsigned kBootRatio  = 8;
constexpr uint32_t kTightLimit = 0x100;

}  // namespace

MVP_TEST(control_reset_mid_run) {
  ControlBench b(h);
  Plants&   p = h.plants();
  const int n = b.cores();
  steady_plants(h, 60.0);

  // throttle_o of core 0 and irq_o, cycles of change since the last reset
  std::vector<uint64_t> level_changes, irq_rises;
  unsigned last_level = 0;
  bool     last_irq   = false;
  h.add_cycle_observer([&](Harness& hh, const PortCycle&) {
    if (hh.in_reset()) return;
    uint64_t cycle = hh.cycles_since_reset();
    unsigned level = hh.throttle(0);
    bool     irq   = hh.irq();
    if (cycle > 0 && level != last_level) level_changes.push_back(cycle);
    if (cycle > 0 && irq && !last_irq) irq_rises.push_back(cycle);
    last_level = level;
    last_irq   = irq;
  });
  auto first_after = [](const std::vector<uint64_t>& cycles, uint64_t from, uint64_t to) -> int64_t {
    for (uint64_t cycle : cycles) {
      if (cycle > from && cycle <= to) return static_cast<int64_t>(cycle);
    }
    return -1;
  };

  // Short loop between MF and BUDGET_MAX, three runs checked
  std::array<uint32_t, MVP_LIMIT_WORDS> active{};
  auto arm_active = [&]() {
    p.set_activity_all(p.uniform_real(0.6, 1.0));
    b.set_period_m1(2);
    b.write(MVP_WINDOW_CFG, (MVP_WINDOW_CFG_RESET & ~MVP_WINDOW_CFG_SHORT_SHIFT_MASK) | 2);
    start_auto(b, 16);
    for (int c = 0; c < n; ++c) b.write(MVP_CORE_REG(c, MVP_CORE_REQ), core_req(63, kTopFloor, 1 + c % 4));
    b.write(MVP_IRQ_EN, kStFloor);
    b.run_periods(2);
    b.to_quiet();

    const auto& last       = b.periods().back();
    uint32_t    mf         = last.min_feasible;
    uint32_t    floors     = b.cost_everywhere(last, kTopFloor, AllocModel::need(last.in, kTopFloor));
    uint32_t    budget_max = mf + (floors - mf) / 2;
    uint32_t    limit      = mf + (budget_max - mf) / 2;
    active                       = quiet_limits(budget_max);
    active[MVP_LIM_SHORT_LIMIT]  = limit;
    active[MVP_LIM_SHORT_MARGIN] = limit / 64;
    active[MVP_LIM_SHORT_GAIN]   = gain(0, 0x4000);
    h.info("MF 0x%05x, floors at ratio %u cost 0x%05x, BUDGET_MAX 0x%05x, short limit 0x%05x", mf, kTopFloor, floors,
           budget_max, limit);
    b.commit_limits(active);
    for (int k = 0; k < 4; ++k) b.run_until(b.next_boundary());
  };

  // The same group at 1 W: two runs at MF checked, then to the next boundary
  auto arm_tight = [&]() {
    auto tight                  = active;
    tight[MVP_LIM_SHORT_LIMIT]  = kTightLimit;
    tight[MVP_LIM_SHORT_MARGIN] = 0x10;
    b.commit_limits(tight);
    for (int k = 0; k < 3; ++k) b.run_until(b.next_boundary());
  };

  // A block that kept its trims through the reset: the budget and the
  // limiting loop of every run since, with the trims the model had then
  int  visible_trims = 0;
  auto replay_kept   = [&](const char* what, CapModel kept, size_t from) {
    const auto& periods = b.periods();
    for (size_t k = from; k < periods.size(); ++k) {
      const auto& period = periods[k];
      CapResult   result = kept.run(period.held, period.limits, period.want.alloc.min_feasible);
      if (result.budget != period.want.cap.budget || result.limiting_loop != period.want.cap.limiting_loop) {
        h.info("%s: with the trims kept, the run at boundary %" PRIu64 " would read BUDGET 0x%05x LIMITING_LOOP %u, "
               "the model gives 0x%05x and %u",
               what, period.boundary, result.budget, result.limiting_loop, period.want.cap.budget,
               period.want.cap.limiting_loop);
        ++visible_trims;
        return;
      }
    }
    h.info("%s: trims kept through the reset would not have shown in %zu runs", what, periods.size() - from);
  };

  // Expected reset values
  auto expect = [&](const char* what, ApbResult result, uint32_t mask, uint32_t want, const char* name, int core) {
    uint32_t value = result.data & mask;
    if (result.slverr) h.fail("%s: %s read with PSLVERR", what, name);
    if (value == want) return;
    if (core < 0) {
      h.fail("%s: %s reads 0x%08x, reset value 0x%08x", what, name, value, want);
    } else {
      h.fail("%s: %s of core %d reads 0x%08x, reset value 0x%08x", what, name, core, value, want);
    }
  };

  // Ports in cycle 0, registers from the first cycle on, the first run
  auto after_reset = [&](const char* what) {
    if (b.now() != 0) h.fail("%s: checks start in cycle %" PRIu64 " after reset", what, b.now());
    for (int c = 0; c < n; ++c) {
      if (h.throttle(c) != 0 || h.ratio(c) != kBootRatio || h.ratio_req(c) || h.stretch(c))
        h.fail("%s: core %d in cycle 0 shows throttle_o %u, ratio_o %u, ratio_req_o %d, stretch_o %d", what, c,
               h.throttle(c), h.ratio(c), h.ratio_req(c), h.stretch(c));
    }
    if (h.rail_vcode() != kBootCode || h.rail_req() || h.irq())
      h.fail("%s: cycle 0 shows rail_vcode_o %u, rail_req_o %d, irq_o %d", what, h.rail_vcode(), h.rail_req(), h.irq());

    // The first run's budget appears in cycle 9 at the earliest, and its
    // target set after that
    expect(what, h.read(MVP_BUDGET), 0xFFFFFFFFu, 0, "BUDGET", -1);
    expect(what, h.read(MVP_CAP_STATUS), 0xFFFFFFFFu, MVP_CAP_STATUS_RESET, "CAP_STATUS", -1);
    for (int c = 0; c < n; ++c)
      expect(what, h.read(MVP_CORE_REG(c, MVP_ALLOC_STATUS)), 0xFFFFFFFFu, MVP_ALLOC_STATUS_RESET, "ALLOC_STATUS", c);
    uint64_t early = b.now();

    // The first run's MF and granted sum are zero too
    expect(what, h.read(MVP_GRANTED_SUM), 0xFFFFFFFFu, 0, "GRANTED_SUM", -1);
    expect(what, h.read(MVP_MIN_FEASIBLE), 0xFFFFFFFFu, 0, "MIN_FEASIBLE", -1);
    expect(what, h.read(MVP_STATUS), kStFloor | kStCap, 0, "STATUS.FLOOR_CONFLICT and CAP", -1);
    expect(what, h.read(MVP_TIME), 0xFFFFFFFFu, MVP_TIME_RESET, "TIME", -1);

    // First run against the model, which was reset with the block
    size_t before = b.periods().size();
    b.to_quiet();
    if (b.periods().size() != before + 1 || b.periods().back().boundary != 0) {
      h.fail("%s: the run of the boundary in cycle 0 was not checked", what);
      return;
    }
    const auto& first = b.periods().back();
    uint64_t    held  = 0;
    for (int c = 0; c < n; ++c) held |= first.in.act_sum[c] | first.in.leak[c];
    if (held != 0 || first.dyn_sum != 0) h.fail("%s: held set of the first boundary not zero", what);
    h.info("%s: reset values read up to cycle %" PRIu64 ", first run BUDGET 0x%05x CAP_STATUS 0x%03x, model 0x%05x "
           "with loop %u",
           what, early, first.budget, first.cap_status, first.want.cap.budget, first.want.cap.limiting_loop);

    // Settings written before the reset
    expect(what, b.read(MVP_CTRL), 0xFFFFFFFFu, MVP_CTRL_RESET, "CTRL", -1);
    expect(what, b.read(MVP_COMMIT), 0xFFFFFFFFu, MVP_COMMIT_RESET, "COMMIT", -1);
    expect(what, b.read(MVP_PERIOD), 0xFFFFFFFFu, MVP_PERIOD_RESET, "PERIOD", -1);
    expect(what, b.read(MVP_IRQ_EN), 0xFFFFFFFFu, MVP_IRQ_EN_RESET, "IRQ_EN", -1);
    expect(what, b.read(MVP_WINDOW_CFG), 0xFFFFFFFFu, MVP_WINDOW_CFG_RESET, "WINDOW_CFG", -1);
    const std::array<uint32_t, MVP_LIMIT_WORDS> resets = {
        MVP_LIM_SHORT_LIMIT_RESET, MVP_LIM_LONG_LIMIT_RESET,  MVP_LIM_THERMAL_LIMIT_RESET,
        MVP_LIM_PEAK_CURRENT_RESET, MVP_LIM_CURRENT_HYST_RESET, MVP_LIM_BUDGET_MAX_RESET,
        MVP_LIM_SHORT_GAIN_RESET,  MVP_LIM_LONG_GAIN_RESET,   MVP_LIM_THERMAL_GAIN_RESET,
        MVP_LIM_SHORT_MARGIN_RESET, MVP_LIM_LONG_MARGIN_RESET, MVP_LIM_THERMAL_MARGIN_RESET};
    for (unsigned w = 0; w < MVP_LIMIT_WORDS; ++w) {
      bool     removed = !h.build().current_limit_en && (w == MVP_LIM_PEAK_CURRENT || w == MVP_LIM_CURRENT_HYST);
      uint32_t reset   = removed ? 0 : resets[w];
      char     name[32];
      snprintf(name, sizeof(name), "LIMIT_SHADOW[%u]", w);
      expect(what, b.read(MVP_LIMIT_SHADOW(w)), 0xFFFFFFFFu, reset, name, -1);
      snprintf(name, sizeof(name), "LIMIT_ACTIVE[%u]", w);
      expect(what, b.read(MVP_LIMIT_ACTIVE(w)), 0xFFFFFFFFu, reset, name, -1);
    }
    for (int c = 0; c < n; ++c)
      expect(what, b.read(MVP_CORE_REG(c, MVP_CORE_REQ)), 0xFFFFFFFFu, kCoreReqReset, "CORE_REQ", c);

    // Software mode after reset, so every target is CORE_REQ.RATIO at reset
    const unsigned request = MVP_FIELD_GET(kCoreReqReset, MVP_CORE_REQ_RATIO);
    b.wait_for([](Harness& hh) { return hh.boot_done(); }, 20000, "boot");
    for (int c = 0; c < n; ++c) {
      unsigned target = MVP_FIELD_GET(b.read(MVP_CORE_REG(c, MVP_DVFS_STATUS)).data, MVP_DVFS_STATUS_TARGET);
      if (target != request)
        h.fail("%s: DVFS_STATUS.TARGET of core %d is %u after the resynchronization, %u in software mode", what, c,
               target, request);
    }
  };

  const std::vector<ResetCase> cases = {
      {"minimum feasible budget", ResetPoint::kMinFeasible},
      {"capping run", ResetPoint::kCapping},
      {"budget out, trims pending", ResetPoint::kTrims},
      {"rail code search", ResetPoint::kSearch},
      {"final check", ResetPoint::kFinalCheck},
      {"publication cycle", ResetPoint::kPublication},
      {"boundary with a limit commit pending", ResetPoint::kBoundary},
  };
  int         rounds = 0;
  CapModel    kept;
  size_t      kept_from = 0;
  std::string kept_what;
  for (size_t r = 0; r < cases.size(); ++r) {
    const ResetCase& item = cases[r];
    arm_active();
    if (r > 0) replay_kept(kept_what.c_str(), kept, kept_from);
    arm_tight();

    // Marks of the run before, which was checked against the model
    const uint64_t boundary = b.now();
    const uint64_t before   = b.periods().back().boundary;
    if (before + 3 * kInterval != boundary || b.cap_model().cap_level() == 0) {
      h.fail("%s: run before the reset not checked at boundary %" PRIu64 ", or no cap level to reset", item.name,
             boundary - 3 * kInterval);
      continue;
    }
    int64_t change = first_after(level_changes, before, before + kResultRead);
    int64_t rise   = first_after(irq_rises, before, before + kResultRead);
    if (change < 0 || rise < 0) {
      h.fail("%s: the run at boundary %" PRIu64 " showed no cap level change or no floor-conflict interrupt",
             item.name, before);
      continue;
    }
    uint64_t change_at = static_cast<uint64_t>(change) - before;
    uint64_t rise_at   = static_cast<uint64_t>(rise) - before;

    // Reset cycle after the boundary
    uint64_t offset = 0;
    switch (item.point) {
      case ResetPoint::kMinFeasible: offset = 2; break;
      case ResetPoint::kCapping: offset = change_at - 4; break;
      case ResetPoint::kTrims: offset = change_at + 1; break;
      case ResetPoint::kSearch: offset = (change_at + rise_at) / 2; break;
      case ResetPoint::kFinalCheck: offset = rise_at - 5; break;
      case ResetPoint::kPublication: offset = rise_at - 2; break;
      case ResetPoint::kBoundary: offset = 3 * kInterval; break;
    }
    if (item.point == ResetPoint::kBoundary) {
      b.commit_limits(active);
      b.run_until(b.next_boundary());
      if (b.now() != boundary + offset) h.fail("%s: next boundary in cycle %" PRIu64, item.name, b.now());
    } else {
      while (b.now() < boundary + offset) h.step();
    }

    // Where the reset fell, from the ports of this run
    uint64_t at        = b.now();
    bool     changed   = first_after(level_changes, boundary, at) >= 0;
    bool     published = first_after(irq_rises, boundary, at) >= 0 || h.irq();
    bool     placed    = true;
    switch (item.point) {
      case ResetPoint::kMinFeasible:
      case ResetPoint::kCapping: placed = !changed; break;
      case ResetPoint::kTrims:
      case ResetPoint::kSearch:
      case ResetPoint::kFinalCheck:
      case ResetPoint::kPublication: placed = changed && !published; break;
      case ResetPoint::kBoundary: placed = true; break;
    }
    if (!placed)
      h.fail("%s: reset in cycle %" PRIu64 " after the boundary found the cap level %s and the target set %s",
             item.name, offset, changed ? "changed" : "unchanged", published ? "published" : "not published");

    unsigned level  = h.throttle(0);
    int      length = r % 2 == 0 ? 1 : p.uniform(2, 6);
    kept            = b.cap_model();
    h.info("%s: run before changed the cap level in cycle %" PRIu64 " and raised irq_o in cycle %" PRIu64
           " after its boundary; reset of %d cycles in cycle %" PRIu64 " after the boundary, throttle_o %u, model "
           "trims %" PRId64 " %" PRId64 " %" PRId64,
           item.name, change_at, rise_at, length, offset, level, kept.trim(0), kept.trim(1), kept.trim(2));
    if (level == 0) h.fail("%s: throttle_o already 0 before the reset", item.name);

    b.reset(length);
    level_changes.clear();
    irq_rises.clear();
    last_level = 0;
    last_irq   = false;
    kept_from  = b.periods().size();
    kept_what  = std::string("reset in the ") + item.name;
    after_reset(kept_what.c_str());
    ++rounds;
  }

  // The runs after the last reset under the short loop
  arm_active();
  replay_kept(kept_what.c_str(), kept, kept_from);

  h.info("%d of %zu resets checked, %d of them with trims that would show in a later run if kept", rounds, cases.size(),
         visible_trims);
  if (visible_trims < rounds)
    h.fail("%d resets left trims that no checked run after them would show", rounds - visible_trims);
  b.finish("control_reset_mid_run", 8 * static_cast<int>(cases.size()));
}

// ============================================================================
// Cap throttle cycle with per-core rails
// ============================================================================
// Every run raises or lowers the cap level by one, in periods whose run
// builds the H table after a LEAK_COEF write and in periods whose run keeps
// it, with some CORE_REQ.WEIGHT above zero and with every weight zero. The
// droop, current and thermal sources stay at zero, so throttle_o of every
// core shows the cap level alone.
#if MVP_CORE_RAIL_EN
namespace {

// The run of boundary b starts in cycle b + 7N + 167 whether or not it
// builds the table, its cap request changes 8 cycles later, and a new
// level is on throttle_o in the cycle after that
uint64_t cap_change_cycle(uint64_t boundary, int cores) {
  return boundary + 7 * static_cast<uint64_t>(cores) + 167 + 8 + 1;
}

struct CapRound {
  bool build;
  bool zero_weights;
};

}  // namespace

MVP_TEST(control_cap_throttle_cycle) {
  ControlBench b(h);
  const int n = b.cores();
  steady_plants(h, 60.0);
  h.plants().set_activity_all(0.5);
  b.set_period_m1(2);

  // Every change of throttle_o, numbered as the throttle checker numbers it
  struct Change {
    uint64_t cycle;
    int      core;
    unsigned level;
  };
  std::vector<Change>   changes;
  std::vector<unsigned> shown(n, 0);
  h.add_checker([&](Harness& hh) {
    if (hh.in_reset()) return;
    for (int c = 0; c < n; ++c) {
      unsigned level = hh.throttle(c);
      if (level != shown[c]) changes.push_back({hh.cycles_since_reset(), c, level});
      shown[c] = level;
    }
  });

  // Limit groups: the budget at MF with SHORT_AVG above a zero limit raises
  // the level in every run, and BUDGET_MAX above MF lowers it
  auto raise = quiet_limits(0);
  raise[MVP_LIM_SHORT_LIMIT] = 0;
  const auto lower           = quiet_limits(MVP_LIM_BUDGET_MAX_RESET);

  // Two periods under the lowering group first, so the current throttle
  // has settled off and the cap level is 0 before the first round
  b.commit_limits(lower);
  b.run_until(b.next_boundary());
  b.run_until(b.next_boundary());

  const std::vector<CapRound> raises = {{true, false},  {false, false}, {true, true}, {false, true},
                                        {true, false},  {false, false}, {true, true}};
  const std::vector<CapRound> falls  = {{false, true},  {true, false},  {false, false}, {true, true},
                                        {false, true},  {true, false},  {false, false}};
  std::map<uint64_t, CapRound> rounds;  // by boundary
  std::map<uint64_t, int>      step;    // +1 raise, -1 lower, by boundary
  bool                         weights_zero = false;
  unsigned                     coef_v       = 0x0100;
  auto run_round = [&](const CapRound& round, int direction, bool commit) {
    b.to_quiet();
    const uint64_t boundary = b.next_boundary();
    if (commit) b.commit_limits(direction > 0 ? raise : lower);
    if (round.zero_weights != weights_zero) {
      for (int c = 0; c < n; ++c)
        b.write(MVP_CORE_REG(c, MVP_CORE_REQ), core_req(8, 8, round.zero_weights ? 0 : 1));
      weights_zero = round.zero_weights;
    }
    if (round.build) {
      coef_v += 0x0180;
      b.write(MVP_LEAK_COEF, MVP_FIELD_PUT(MVP_LEAK_COEF_COEF_V, coef_v));
    }
    if (b.next_boundary() != boundary)
      h.fail("writes before the boundary in cycle %" PRIu64 " ran past it", boundary);
    b.run_until(boundary);
    rounds[boundary] = round;
    step[boundary]   = direction;
  };
  for (size_t k = 0; k < raises.size(); ++k) run_round(raises[k], 1, k == 0);
  for (size_t k = 0; k < falls.size(); ++k) run_round(falls[k], -1, k == 0);
  b.run_periods(1);

  // Each round against the capping model and the datasheet cycle
  std::map<uint64_t, const ControlBench::Period*> by_boundary;
  for (const auto& period : b.periods()) by_boundary[period.boundary] = &period;
  const uint64_t period_cycles = 3 * kInterval;
  int            compared[2]   = {0, 0};  // changes without and with a table build
  int            zero_weight   = 0;
  for (const auto& [boundary, round] : rounds) {
    auto now    = by_boundary.find(boundary);
    auto before = by_boundary.find(boundary - period_cycles);
    if (now == by_boundary.end() || before == by_boundary.end()) {
      h.fail("run at boundary %" PRIu64 " or the run before not checked against the model", boundary);
      continue;
    }
    const int level_before = static_cast<int>(before->second->want.cap.cap_level);
    const int level_after  = static_cast<int>(now->second->want.cap.cap_level);
    const int planned      = std::min(7, std::max(0, level_before + step[boundary]));
    if (level_after != planned)
      h.fail("boundary %" PRIu64 ": the capping model gives cap level %d after %d, the round was set up for %d",
             boundary, level_after, level_before, planned);

    // Every core shows the model's level from the datasheet cycle, and no
    // other change of throttle_o in the period
    const uint64_t expected = cap_change_cycle(boundary, n);
    std::vector<int> seen(n, 0);
    for (const auto& change : changes) {
      if (change.cycle <= boundary || change.cycle > boundary + period_cycles) continue;
      ++seen[change.core];
      if (level_after == level_before || change.cycle != expected || static_cast<int>(change.level) != level_after)
        h.fail("boundary %" PRIu64 " (%s, %s): core %d throttle_o %u in cycle %" PRIu64 " (boundary + %" PRIu64
               "), expected cap level %d from boundary + %" PRIu64 " after %d",
               boundary, round.build ? "table build" : "no table build",
               round.zero_weights ? "every weight zero" : "weights above zero", change.core, change.level,
               change.cycle, change.cycle - boundary, level_after, expected - boundary, level_before);
    }
    for (int c = 0; c < n; ++c) {
      if (level_after != level_before && seen[c] == 0)
        h.fail("boundary %" PRIu64 ": core %d throttle_o never showed cap level %d, expected from boundary + %" PRIu64,
               boundary, c, level_after, expected - boundary);
    }
    if (level_after != level_before) {
      ++compared[round.build ? 1 : 0];
      zero_weight += round.zero_weights ? 1 : 0;
    }
  }
  h.info("cap throttle on throttle_o from boundary + %" PRIu64 " at %d cores: %d changes in runs with a table build "
         "and %d without, %d of them with every weight zero",
         cap_change_cycle(0, n), n, compared[1], compared[0], zero_weight);
  if (compared[0] < 7 || compared[1] < 7)
    h.fail("%d cap level changes compared in runs with a table build and %d without, the rounds make 7 each",
           compared[1], compared[0]);
  b.finish("control_cap_throttle_cycle", 16);
}
#endif

// ============================================================================
// Allocation with costs that fall as the ratio rises
// ============================================================================
// Staircase tables hold the core code over long runs of ratios and jump
// between them. With COEF_V at 0 or below the leakage current drops at every
// jump, so at low activity a core costs most at its lowest ratios. Every core
// asks for ratio 63 or near it with its floor at or near the request, and
// the budget sits at MF or a few steps above it. The fit then takes ratios
// at or below beta_i that cost more than t_i, and trials answer yes on the
// capped and base rules where the cost test alone says no.
//
// Two cases balance leakage against dynamic current over a short LEAK_L0
// sweep. With floors at the start of a run whose top ratios cost more than
// the run above, the bit search of the fit stops below the ratio a linear
// search takes. With a small jump under a large one and floors at ratio 24,
// a trial answers no where the linear-fit ratios of release 1.0 answer yes.
// The last cases raise LEAK_L0 until MF saturates, so that the final check
// steps down and the freed budget reaches its limit.
#if MVP_CORE_RAIL_EN
namespace {

// First ratio and core code of a flat run
struct Run {
  unsigned first;
  unsigned code;
};

// V/F table from its flat runs, the first at ratio 0
VfGroup staircase(std::initializer_list<Run> runs, unsigned ratio_min) {
  VfGroup group   = VfGroup::reset_values();
  group.ratio_min = ratio_min;
  for (int r = 0; r < kRatios; ++r) {
    for (const Run& run : runs) {
      if (run.first <= static_cast<unsigned>(r)) group.code[r] = run.code;
    }
  }
  return group;
}

struct FallingCase {
  const char*                  name;
  VfGroup                      group;
  int                          coef_v;
  std::vector<uint32_t>        l0;
  std::vector<double>          activity;
  std::function<uint32_t(int)> request;  // CORE_REQ by core
};

// Runs in which a rule of the allocation with per-core rails set the result
struct RuleCounts {
  int runs          = 0;
  int conflicts     = 0;
  int base_over     = 0;  // (a) the fit at c* took a base ratio costing above t_i
  int by_rule       = 0;  // (b) a trial said yes on the capped or base rule alone
  int stepped       = 0;  // (c) the final check stepped a core down
  int clamped       = 0;  // (d) A2 limited to 2^20 - 1
  int below_linear  = 0;  // the fit at c* below the linear fit
  int unlike_linear = 0;  // a trial answered otherwise on linear-fit ratios

  void add(const RuleCounts& other) {
    runs += other.runs;
    conflicts += other.conflicts;
    base_over += other.base_over;
    by_rule += other.by_rule;
    stepped += other.stepped;
    clamped += other.clamped;
    below_linear += other.below_linear;
    unlike_linear += other.unlike_linear;
  }
};

RuleCounts count_rules(const std::vector<ControlBench::Period>& periods, size_t from) {
  RuleCounts counts;
  for (size_t k = from; k < periods.size(); ++k) {
    const AllocResult& want = periods[k].want.alloc;
    ++counts.runs;
    counts.conflicts += (periods[k].status & kStFloor) ? 1 : 0;
    counts.base_over += want.base_over_target > 0 ? 1 : 0;
    counts.by_rule += want.trials_by_rule > 0 ? 1 : 0;
    counts.stepped += want.stepped_down ? 1 : 0;
    counts.clamped += want.freed_clamped > 0 ? 1 : 0;
    counts.below_linear += want.fit_below_linear > 0 ? 1 : 0;
    counts.unlike_linear += want.trials_unlike_linear > 0 ? 1 : 0;
  }
  return counts;
}

// base_i from the datasheet, from the sampled CORE_REQ, the active group and
// STATUS.FLOOR_CONFLICT of the run
std::vector<unsigned> datasheet_base(const ControlBench::Period& period) {
  const VfGroup& group = period.group;
  unsigned       rmax  = 0;
  for (unsigned r = 0; r < kRatios; ++r) {
    if (group.code[r] + group.guard + group.headroom <= group.vmax) rmax = r;
  }
  bool                  conflict = (period.status & kStFloor) != 0;
  std::vector<unsigned> base(period.ratio.size());
  for (size_t c = 0; c < base.size(); ++c) {
    unsigned request = std::min(std::max(period.in.request[c], group.ratio_min), rmax);
    unsigned floor   = std::min(std::max(period.in.floor[c], group.ratio_min), request);
    base[c]          = conflict ? group.ratio_min : floor;
  }
  return base;
}

}  // namespace

MVP_TEST(control_falling_cost) {
  ControlBench b(h);
  const int n = b.cores();
  steady_plants(h, 60.0);
  b.set_period_m1(2);
  start_auto(b, 1);

  // Requests at the top, floors at or below them
  auto floors_at_request = [](int c) { return core_req(63 - c % 3, 63 - c % 3, 0); };
  auto floors_below      = [](int c) { return core_req(63 - c % 4, 52 + 2 * (c % 3), c % 2); };
  auto mixed_weights     = [](int c) { return core_req(c % 5 ? 63 : 58, c % 5 ? 60 - c % 2 : 58, c % 3 == 0); };
  auto floors_at_40      = [](int) { return core_req(63, 40, 0); };
  auto floors_at_24      = [](int) { return core_req(63, 24, 0); };

  // Every table passes the commit check against the one before it
  const VfGroup four_runs   = staircase({{0, 100}, {8, 130}, {24, 160}, {40, 190}, {52, 214}}, 8);
  const VfGroup narrow_top  = staircase({{0, 96}, {1, 120}, {12, 150}, {30, 152}, {33, 175}, {48, 200}, {56, 202},
                                         {60, 226}}, 8);
  const VfGroup above_vmax  = staircase({{0, 110}, {16, 140}, {32, 180}, {46, 205}, {58, 232}}, 8);
  const VfGroup min_on_jump = staircase({{0, 104}, {12, 136}, {20, 170}, {44, 196}, {54, 220}}, 12);
  const VfGroup small_jump  = staircase({{0, 100}, {8, 130}, {24, 160}, {40, 166}, {52, 214}}, 8);
  const VfGroup min_high    = staircase({{0, 100}, {16, 140}, {28, 170}, {40, 190}, {52, 214}}, 40);
  const std::vector<double> low = {0.0, 0.1, 0.3};
  const std::vector<FallingCase> cases = {
      {"four runs", four_runs, 0, {0x200}, low, floors_at_request},
      {"four runs", four_runs, -700, {0x200}, low, floors_below},
      {"narrow top runs", narrow_top, -3000, {0x200}, low, floors_at_request},
      {"narrow top runs", narrow_top, 0, {0x200}, low, floors_below},
      {"top run above VMAX", above_vmax, -700, {0x200}, low, floors_at_request},
      {"RATIO_MIN on a jump", min_on_jump, -3000, {0x200}, low, mixed_weights},
      {"four runs, floors at 40", four_runs, -700, {0x60, 0x80, 0xA0, 0xC0}, {0.3}, floors_at_40},
      {"small jump, floors at 24", small_jump, -3000, {0x40, 0x4C, 0x58, 0x68, 0x7C}, {1.0}, floors_at_24},
      {"saturated MF, RATIO_MIN 40", min_high, 0, {0x40000}, low, floors_below},
      {"saturated MF, four runs", four_runs, -3000, {0xFFFFF}, low, mixed_weights},
  };

  // Every published ratio at or above base_i, from the registers alone. The
  // check runs after every budget step, so that a fault reaches it before the
  // harness's failure limit stops the test.
  size_t next = 0;
  int    checked = 0, conflicts = 0, at_base = 0, violations = 0;
  auto   check_base = [&]() {
    const auto& periods = b.periods();
    for (; next < periods.size(); ++next) {
      const auto& period   = periods[next];
      bool        conflict = (period.status & kStFloor) != 0;
      bool        above_mf = period.budget >= period.min_feasible && period.min_feasible < kPowerMax;
      if (conflict && !above_mf) continue;
      ++checked;
      conflicts += conflict ? 1 : 0;
      std::vector<unsigned> base = datasheet_base(period);
      for (int c = 0; c < n; ++c) {
        at_base += period.ratio[c] == base[c] ? 1 : 0;
        if (period.ratio[c] >= base[c]) continue;
        if (++violations <= kDetail)
          h.fail("boundary %" PRIu64 ": core %d ALLOC_STATUS.RATIO %u below base %u (FLOOR_CONFLICT %d, BUDGET "
                 "0x%05x, MIN_FEASIBLE 0x%05x)",
                 period.boundary, c, period.ratio[c], base[c], conflict, period.budget, period.min_feasible);
      }
    }
  };

  RuleCounts total;
  for (const FallingCase& item : cases) {
    b.commit_vf(item.group);
    b.wait_pending(MVP_COMMIT_VF_MASK);
    b.write(MVP_LEAK_COEF, MVP_FIELD_PUT(MVP_LEAK_COEF_COEF_V, static_cast<uint32_t>(item.coef_v) & 0xFFFFu));
    for (int c = 0; c < n; ++c) b.write(MVP_CORE_REG(c, MVP_CORE_REQ), item.request(c));
    const size_t first = b.periods().size();

    // Budget at MF, then 1, 7 and 40 steps above it
    uint32_t mf_low = kPowerMax, mf_high = 0;
    for (uint32_t l0 : item.l0) {
      b.write(MVP_LEAK_L0, l0);
      for (double activity : item.activity) {
        h.plants().set_activity_all(activity);
        b.commit_limits(quiet_limits(0x100));
        b.run_periods(3);
        check_base();
        uint32_t mf = b.periods().back().min_feasible;
        mf_low      = std::min(mf_low, mf);
        mf_high     = std::max(mf_high, mf);
        for (uint32_t extra : {1u, 7u, 40u}) {
          b.commit_limits(quiet_limits(std::min(kPowerMax, mf + extra)));
          b.run_periods(2);
          check_base();
        }
      }
    }
    RuleCounts counts = count_rules(b.periods(), first);
    h.info("%s, COEF_V %d, LEAK_L0 0x%05x to 0x%05x: MF 0x%05x to 0x%05x, %d runs, %d floor conflicts, (a) %d (b) %d "
           "(c) %d (d) %d, fit below linear %d, trial unlike linear %d",
           item.name, item.coef_v, item.l0.front(), item.l0.back(), mf_low, mf_high, counts.runs, counts.conflicts,
           counts.base_over, counts.by_rule, counts.stepped, counts.clamped, counts.below_linear,
           counts.unlike_linear);
    total.add(counts);
  }

  if (violations > kDetail) h.fail("%d published ratios below base_i in all", violations);
  h.info("base rule: %d runs checked, %d of them with a floor conflict, %d ratios exactly at base_i", checked,
         conflicts, at_base);

  // Runs in which the new rules set the result
  h.info("falling cost: of %d runs, (a) %d with the fit's base rule above t_i, (b) %d with a trial yes by rule "
         "alone, (c) %d stepped down by the final check, (d) %d with A2 limited to 2^20 - 1; %d with a fit below the "
         "linear fit and %d with a trial answered otherwise on linear-fit ratios",
         total.runs, total.base_over, total.by_rule, total.stepped, total.clamped, total.below_linear,
         total.unlike_linear);
  if (total.base_over == 0) h.fail("no run took a base ratio costing above its target in the fit");
  if (total.by_rule == 0) h.fail("no trial answered yes by the capped or base rule alone");
  if (total.below_linear == 0) h.fail("no fit at c* differed from the linear fit");
  if (total.unlike_linear == 0) h.fail("no trial answer differed from the one on linear-fit ratios");
  b.finish("control_falling_cost", 280);
}
#endif
