// ============================================================================
// throttle_check.cpp : droop outputs and throttle arbiter checker
// ============================================================================
#include "throttle_check.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <deque>
#include <map>
#include <optional>
#include <string>
#include <vector>

#include "harness.h"
#include "rail_ports.h"
#include "ref_control.h"
#include "ref_interval.h"
#include "ref_model.h"
#include "snap_model.h"

namespace {

// ----------------------------------------------------------------------------
// Timing of the sources at the arbiter
// ----------------------------------------------------------------------------
constexpr uint64_t kInterval      = RefModel::kIntervalCycles;
constexpr int      kLatency       = RefModel::kDroopLatency;
constexpr uint64_t kCurrentUpdate = 560;  // interval results and current throttle
constexpr uint64_t kCurrentStart  = 561;  // first cycle of a changed current request
constexpr uint64_t kCapSource     = 8;    // run start to the new cap request

// Capping run start D after its boundary on the shared rail, by core count
// from kMinCores, with some CORE_REQ.WEIGHT above zero (row 0) and with
// every weight zero (row 1)
constexpr int kMinCores = 2;
constexpr int kRunDelay[2][RefModel::kMaxCores - kMinCores + 1] = {
    {21, 21, 24, 25, 28, 29, 31, 34, 35, 38, 39, 42, 43, 46, 47},
    {20, 21, 23, 25, 27, 29, 31, 33, 35, 37, 39, 41, 43, 45, 47},
};

// With per-core rails the allocator hands MF over in cycle start + 7N + 166
// of every run, table build or not, and the run starts in cycle b + 1
constexpr int kRailDelayBase    = 167;
constexpr int kRailDelayPerCore = 7;

// ----------------------------------------------------------------------------
// Checker limits
// ----------------------------------------------------------------------------
constexpr uint64_t kEvalDelay   = 4;       // lets a THROTTLE_STATUS read reach its cycle
constexpr uint64_t kMaxLag      = 150000;  // cycles a check waits for a package source
constexpr uint64_t kDetail      = 8;
constexpr size_t   kHistory     = 40;
constexpr uint64_t kClaimWindow = 8;
constexpr int      kRing        = 8;
constexpr int      kMaxCores    = RefModel::kMaxCores;
constexpr int      kEvents      = RefModel::kEvents;

using Mask = uint8_t;  // bit v set: level v possible

Mask only(unsigned level) { return static_cast<Mask>(1u << (level & 7u)); }
int  lowest(Mask mask) { return __builtin_ctz(mask); }
bool single(Mask mask) { return mask != 0 && (mask & (mask - 1)) == 0; }

int32_t signed16(uint32_t value) { return static_cast<int16_t>(static_cast<uint16_t>(value)); }

// Levels possible as the largest of the requests
Mask target_mask(Mask droop, Mask current, Mask thermal, Mask cap) {
  if (single(droop) && single(current) && single(thermal) && single(cap)) {
    ThrottleRequests requests;
    requests.droop   = static_cast<unsigned>(lowest(droop));
    requests.current = static_cast<unsigned>(lowest(current));
    requests.thermal = static_cast<unsigned>(lowest(thermal));
    requests.cap     = static_cast<unsigned>(lowest(cap));
    return only(ThrottleArbiter::target(requests));
  }
  Mask any   = droop | current | thermal | cap;
  int  floor = std::max({lowest(droop), lowest(current), lowest(thermal), lowest(cap)});
  return static_cast<Mask>(any & (0xFFu << floor));
}

Mask next_mask(unsigned applied, uint64_t held, Mask targets, unsigned dwell) {
  Mask next = 0;
  for (unsigned target = 0; target < 8; ++target) {
    if (targets & only(target)) next |= only(ThrottleArbiter::next_level(applied, held, target, dwell));
  }
  return next;
}

// CAUSE values possible for the outputs after these requests, from a zero
// and a non-zero request of each source where its mask allows them
uint8_t cause_mask(bool droop_active, Mask current, Mask thermal, Mask cap) {
  auto choices = [](Mask mask) {
    std::vector<unsigned> picks;
    if (mask & 1u) picks.push_back(0);
    if (mask & 0xFEu) picks.push_back(static_cast<unsigned>(lowest(mask & 0xFEu)));
    return picks;
  };
  uint8_t          causes = 0;
  ThrottleRequests requests;
  requests.droop_active = droop_active;
  for (unsigned level_current : choices(current)) {
    for (unsigned level_thermal : choices(thermal)) {
      for (unsigned level_cap : choices(cap)) {
        requests.current = level_current;
        requests.thermal = level_thermal;
        requests.cap     = level_cap;
        causes |= 1u << ThrottleArbiter::cause(requests);
      }
    }
  }
  return causes;
}

std::string levels(Mask mask) {
  if (mask == 0xFFu) return "any";
  std::string text;
  for (unsigned v = 0; v < 8; ++v) {
    if (!(mask & only(v))) continue;
    text += text.empty() ? "" : "/";
    text += std::to_string(v);
  }
  return text.empty() ? "none" : text;
}

// Totals over every test of the run
struct Totals {
  uint64_t stretch_cycles = 0;
  uint64_t exact          = 0;
  uint64_t bounded        = 0;
  uint64_t trips          = 0;
  uint64_t runs           = 0;
  uint64_t runs_predicted = 0;
  uint64_t cap_changes    = 0;
  int      min            = INT_MAX;
  int      max            = 0;
};

Totals& totals() {
  static Totals sum;
  static bool   hooked = false;
  if (!hooked) {
    hooked = true;
    summary_hooks().push_back([] {
      printf("throttle checker over all tests: stretch_o in %" PRIu64 " core-cycles, throttle_o exact in %" PRIu64
             " and bounded in %" PRIu64 ", cap level predicted in %" PRIu64 " of %" PRIu64 " capping runs, %" PRIu64
             " cap level changes compared in their exact cycle, %" PRIu64 " droop trips",
             sum.stretch_cycles, sum.exact, sum.bounded, sum.runs_predicted, sum.runs, sum.cap_changes, sum.trips);
      if (sum.trips > 0) printf(", latency min %d max %d", sum.min, sum.max);
      printf("\n");
    });
  }
  return sum;
}

// ============================================================================
// Package sources
// ============================================================================
// The current throttle of every interval and the cap level of every capping
// run, from the interval and control models fed with the ports and the
// register writes. A result with an input that is not known stays unknown.
class PackageModel {
 public:
  struct Run {
    uint64_t start = 0;   // cycle t of the run
    int      level = -1;  // cap level it leaves, -1 unknown
  };

  explicit PackageModel(Harness& harness)
      : h(harness),
        n(harness.build().num_cores),
        current_en(harness.build().current_limit_en),
        interval(harness.build().num_cores, harness.build().current_limit_en, kCoreRailEn),
        core_codes(harness.build().num_cores),
        alloc([this](uint16_t arg) { return interval.evaluator().eval(FuncEvalModel::kExp2, arg); },
              [this](uint16_t arg) { return interval.evaluator().eval(FuncEvalModel::kRecip, arg); }) {}

  // Block reset: cycle 0 is a boundary with the reset values held
  void restart() {
    interval.reset();
    cap.reset();
    cap_known = true;
    weight_shadow.fill(MVP_WEIGHT_RESET);
    weight_active = weight_shadow;
    limit_shadow  = {MVP_LIM_SHORT_LIMIT_RESET,  MVP_LIM_LONG_LIMIT_RESET,   MVP_LIM_THERMAL_LIMIT_RESET,
                     MVP_LIM_PEAK_CURRENT_RESET, MVP_LIM_CURRENT_HYST_RESET, MVP_LIM_BUDGET_MAX_RESET,
                     MVP_LIM_SHORT_GAIN_RESET,   MVP_LIM_LONG_GAIN_RESET,    MVP_LIM_THERMAL_GAIN_RESET,
                     MVP_LIM_SHORT_MARGIN_RESET, MVP_LIM_LONG_MARGIN_RESET,  MVP_LIM_THERMAL_MARGIN_RESET};
    limit_active   = limit_shadow;
    pending_groups = 0;
    core_weight.assign(n, MVP_FIELD_GET(MVP_CORE_REQ_RESET, MVP_CORE_REQ_WEIGHT));

    ack_vcode = kBootRailVcode;
    ack_ratio.assign(n, RefModel::kBootRatio);
    rail_both = false;
    ratio_both.assign(n, false);
    core_codes.reset();
    core_codes.update(h);
    show_ports();

    intervals.clear();
    sum_known.assign(n, true);
    averages_known = true;
    last_known     = true;
    current_state  = 0;
    interval_start(0, true);
  }

  // Shadow groups, commits and CORE_REQ as written
  void on_apb(const ApbTransfer& t) {
    if (!t.write || t.result.slverr) return;
    uint32_t addr = t.addr & 0xFFFu;
    if (addr == MVP_COMMIT) {
      pending_groups |= t.data & (MVP_COMMIT_WEIGHTS_MASK | MVP_COMMIT_LIMITS_MASK);
    } else if (addr >= MVP_WEIGHT_SHADOW(0) && addr < MVP_WEIGHT_SHADOW(kEvents)) {
      weight_shadow[(addr - MVP_WEIGHT_SHADOW(0)) / 4] = MVP_FIELD_GET(t.data, MVP_WEIGHT_WEIGHT);
    } else if (addr >= MVP_LIMIT_SHADOW(0) && addr < MVP_LIMIT_SHADOW(MVP_LIMIT_WORDS)) {
      limit_shadow[(addr - MVP_LIMIT_SHADOW(0)) / 4] = t.data;
    } else if (addr >= MVP_CORE_BASE) {
      int core = static_cast<int>((addr - MVP_CORE_BASE) / MVP_CORE_STRIDE);
      if (core < n && (addr - MVP_CORE_BASE) % MVP_CORE_STRIDE == MVP_CORE_REQ)
        core_weight[core] = MVP_FIELD_GET(t.data, MVP_CORE_REQ_WEIGHT);
    }
  }

  void on_record(const SnapInterval& record) {
    auto it = intervals.find(record.interval);
    if (it != intervals.end()) it->second.record = record;
  }

  // Acknowledged codes: the code on the port in the first cycle with the
  // acknowledge and its request both high, read from the next cycle
  void handshakes() {
    bool both = rail_req_shown && h.rail_ack();
    if (both && !rail_both) ack_vcode = rail_code_shown;
    rail_both = both;
    for (int c = 0; c < n; ++c) {
      bool core_both = ratio_req_shown[c] && h.ratio_ack(c);
      if (core_both && !ratio_both[c]) ack_ratio[c] = ratio_shown[c];
      ratio_both[c] = core_both;
    }
    core_codes.update(h);
    show_ports();
  }

  // Cycle 0 of an interval: at a boundary the groups are adopted and the
  // held set copied, then the operating point and settings are taken
  void interval_start(uint64_t now, bool boundary) {
    if (boundary) {
      if (pending_groups & MVP_COMMIT_WEIGHTS_MASK) weight_active = weight_shadow;
      if (pending_groups & MVP_COMMIT_LIMITS_MASK) limit_active = limit_shadow;
      pending_groups = 0;
      interval.boundary(rail_floor());
      held_known          = last_known;
      held_averages_known = averages_known;
      held_max_temp       = 0;
      max_temp_known      = true;
      if (now != 0) held_max_temp = h.telemetry().max_temp(now, &max_temp_known);
    }

    Pending& next     = intervals[now / kInterval];
    next.sample.vcode      = ack_vcode;
    next.sample.ratio      = ack_ratio;
    next.sample.core_vcode = core_codes.acked();
    next.sample.temp.assign(n, 0);
    for (int c = 0; c < n; ++c) {
      uint32_t known = 0;
      uint32_t value = h.telemetry().temp_status(c, now, &known);
      next.sample.temp[c] = MVP_FIELD_GET(value, MVP_TEMP_STATUS_TEMP);
      if (!(known & MVP_TEMP_STATUS_TEMP_MASK)) next.temps_known = false;
    }
    next.config = config();
  }

  // Cycle 560: the results of interval k, and the current throttle from
  // cycle 561 (-1 unknown, 0 off, 1 on)
  int close(uint64_t k) {
    ++figures_intervals;
    auto it = intervals.find(k);
    if (it == intervals.end()) {
      sum_known.assign(n, false);
      last_known = averages_known = false;
      current_state = current_en ? -1 : 0;
      return current_state;
    }
    Pending&        p      = it->second;
    IntervalSample& sample = p.sample;
    bool            known  = p.record.has_value() && h.telemetry().built();
    if (p.record) {
      sample.complete = p.record->complete;
      sample.counts   = p.record->counts;
    } else {
      sample.complete.assign(n, false);
      sample.counts.assign(n, {});
      sum_known.assign(n, false);
    }
    for (int c = 0; c < n; ++c) known = known && (sample.complete[c] || sum_known[c]);
    if (p.config.coef_t != 0 && !p.temps_known) known = false;

    IntervalEstimate estimate = interval.estimate(sample, p.config);
    for (int c = 0; c < n; ++c) {
      if (!estimate.cores[c].stale) sum_known[c] = known;
    }
    interval.commit(estimate, estimate.pkg_power, estimate.current, p.config);
    last_known     = known;
    averages_known = averages_known && known;

    // Peak-current compare with hysteresis
    const IntervalConfig& config  = p.config;
    uint32_t              release = config.peak_current > config.current_hyst ? config.peak_current - config.current_hyst : 0;
    if (!current_en) {
      current_state = 0;
    } else if (!known) {
      current_state = -1;
    } else if (estimate.current > config.peak_current) {
      current_state = 1;
    } else if (estimate.current < release) {
      current_state = 0;
    }
    intervals.erase(intervals.begin(), std::next(it));
    figures_intervals_known += current_state >= 0 ? 1 : 0;
    return current_state;
  }

  // Cycle b + 1 of boundary b: the run starts after the delay of the build,
  // which on the shared rail depends on the CORE_REQ weights sampled now, and
  // its cap level follows the held set. The level before the run is passed
  // in as the checker knows it.
  Run run(uint64_t boundary, int level_before) {
    ++figures_runs;
    bool every_zero = std::all_of(core_weight.begin(), core_weight.end(), [](unsigned w) { return w == 0; });
    Run  result;
    result.start = boundary + cap_run_delay(n, every_zero);

    const HeldSet&          held   = interval.held();
    LimitGroup              limits = LimitGroup::from_words(limit_active);
    std::optional<uint32_t> mf;
    if (held_known) mf = min_feasible(held);
    if (cap_known && mf && held_averages_known && max_temp_known) {
      CapInputs inputs;
      inputs.short_avg = held.short_avg;
      inputs.long_avg  = held.long_avg;
      inputs.max_temp  = held_max_temp;
      result.level     = static_cast<int>(cap.run(inputs, limits, *mf).cap_level);
      ++figures_runs_predicted;
      return result;
    }

    // Without the trims a level known to be zero still stays zero while the
    // held SHORT_AVG is not above SHORT_LIMIT
    cap_known = false;
    if (level_before == 0 && held_averages_known && held.short_avg <= limits.short_limit) {
      result.level = 0;
      ++figures_runs_predicted;
    }
    return result;
  }

  uint64_t figures_intervals       = 0;
  uint64_t figures_intervals_known = 0;
  uint64_t figures_runs            = 0;
  uint64_t figures_runs_predicted  = 0;

 private:
  struct Pending {
    IntervalSample              sample;
    IntervalConfig              config;
    bool                        temps_known = true;
    std::optional<SnapInterval> record;
  };

  void show_ports() {
    rail_req_shown  = h.rail_req();
    rail_code_shown = h.rail_vcode();
    ratio_req_shown.resize(n);
    ratio_shown.resize(n);
    for (int c = 0; c < n; ++c) {
      ratio_req_shown[c] = h.ratio_req(c);
      ratio_shown[c]     = h.ratio(c);
    }
  }

  // Rail floor of a sequencer without faults, from the active group
  unsigned rail_floor() const {
    const RefModel& m = h.model();
    return m.table_code(m.ratio_min()) + m.guard() + m.headroom();
  }

  // Interval settings as they are now
  IntervalConfig config() const {
    const RefModel& m      = h.model();
    IntervalConfig  result = IntervalConfig::reset_values();
    uint32_t        window = m.plain_reg(MVP_WINDOW_CFG);
    uint32_t        coef   = m.plain_reg(MVP_LEAK_COEF);
    uint32_t        ref    = m.plain_reg(MVP_LEAK_REF);
    result.weights         = weight_active;
    result.power_scale     = MVP_FIELD_GET(window, MVP_WINDOW_CFG_POWER_SCALE);
    result.short_shift     = MVP_FIELD_GET(window, MVP_WINDOW_CFG_SHORT_SHIFT);
    result.long_shift      = MVP_FIELD_GET(window, MVP_WINDOW_CFG_LONG_SHIFT);
    result.l0              = MVP_FIELD_GET(m.plain_reg(MVP_LEAK_L0), MVP_LEAK_L0_L0);
    result.coef_t          = signed16(MVP_FIELD_GET(coef, MVP_LEAK_COEF_COEF_T));
    result.coef_v          = signed16(MVP_FIELD_GET(coef, MVP_LEAK_COEF_COEF_V));
    result.t0              = MVP_FIELD_GET(ref, MVP_LEAK_REF_T0);
    result.v0              = MVP_FIELD_GET(ref, MVP_LEAK_REF_V0);
    result.peak_current    = limit_active[MVP_LIM_PEAK_CURRENT] & MVP_LIM_POWER_MASK;
    result.current_hyst    = limit_active[MVP_LIM_CURRENT_HYST] & MVP_LIM_POWER_MASK;
    return result;
  }

  // MF under each V/F group the run can sample: the active one and, while a
  // commit is pending, the committed one. Empty when the two differ.
  std::optional<uint32_t> min_feasible(const HeldSet& held) const {
    const RefModel& m  = h.model();
    AllocInputs     in = AllocInputs::reset_values(n);
    for (int c = 0; c < n; ++c) {
      in.act_sum[c] = held.cores[c].act_sum;
      in.leak[c]    = held.cores[c].leak;
    }
    in.held_vcode  = held.vcode;
    in.power_scale = MVP_FIELD_GET(m.plain_reg(MVP_WINDOW_CFG), MVP_WINDOW_CFG_POWER_SCALE);
    in.coef_v      = signed16(MVP_FIELD_GET(m.plain_reg(MVP_LEAK_COEF), MVP_LEAK_COEF_COEF_V));
    in.v0          = MVP_FIELD_GET(m.plain_reg(MVP_LEAK_REF), MVP_LEAK_REF_V0);
    in.core_rail   = kCoreRailEn;
    for (int c = 0; c < n; ++c) in.temp_factor[c] = held.cores[c].temp_factor;

    // The rail floor is the one held at the boundary, under the active group
    for (int r = 0; r < AllocInputs::kRatios; ++r) in.code[r] = m.table_code(static_cast<unsigned>(r));
    in.guard       = m.guard();
    in.vmax        = m.vmax();
    in.ratio_min   = m.ratio_min();
    in.headroom    = m.headroom();
    in.rail_floor  = held.rail_floor;
    uint32_t value = alloc.min_feasible(in);
    if (!m.vf_pending()) return value;

    for (int r = 0; r < AllocInputs::kRatios; ++r) in.code[r] = m.shadow_code(static_cast<unsigned>(r));
    in.guard     = m.shadow_guard();
    in.vmax      = m.shadow_vmax();
    in.ratio_min = m.shadow_ratio_min();
    in.headroom  = m.shadow_headroom();
    if (alloc.min_feasible(in) != value) return std::nullopt;
    return value;
  }

  Harness&    h;
  int         n;
  bool        current_en;
  RefInterval     interval;
  CoreCodeTracker core_codes;
  AllocModel      alloc;
  CapModel    cap;
  bool        cap_known = true;

  // Registers
  std::array<uint32_t, kEvents>         weight_shadow{};
  std::array<uint32_t, kEvents>         weight_active{};
  std::array<uint32_t, MVP_LIMIT_WORDS> limit_shadow{};
  std::array<uint32_t, MVP_LIMIT_WORDS> limit_active{};
  uint32_t                              pending_groups = 0;
  std::vector<unsigned>                 core_weight;

  // Acknowledged operating point and the handshake ports of the last cycle
  unsigned              ack_vcode = kBootRailVcode;
  std::vector<unsigned> ack_ratio;
  bool                  rail_req_shown  = false;
  unsigned              rail_code_shown = kBootRailVcode;
  bool                  rail_both       = false;
  std::vector<bool>     ratio_req_shown;
  std::vector<unsigned> ratio_shown;
  std::vector<bool>     ratio_both;

  // Intervals and the held set
  std::map<uint64_t, Pending> intervals;
  std::vector<bool>           sum_known;
  bool                        averages_known      = true;
  bool                        last_known          = true;
  bool                        held_known          = true;
  bool                        held_averages_known = true;
  bool                        max_temp_known      = true;
  uint32_t                    held_max_temp       = 0;
  int                         current_state       = 0;
};

}  // namespace

// ============================================================================
// State
// ============================================================================
struct ThrottleChecker::Impl {
  // Requests and outputs of one cycle, waiting for the package sources
  struct Record {
    uint64_t                         cycle = 0;
    std::array<uint8_t, kMaxCores>   level{};    // throttle_o
    std::array<uint8_t, kMaxCores>   droop{};    // droop request at the arbiter
    std::array<uint8_t, kMaxCores>   thermal{};  // thermal request at the arbiter
    std::array<uint16_t, kMaxCores>  held{};     // cycles the level has been on throttle_o
    uint32_t                         droop_active = 0;
    unsigned                         current_level = 0;
    unsigned                         dwell         = 0;
  };

  // Cap level from the cycle in which a capping run changes the cap request
  // at the arbiters to the next such cycle
  struct CapSegment {
    uint64_t start     = 0;
    int      level     = -1;  // -1 until predicted or read
    bool     predicted = false;
    bool     run       = false;  // starts with a run's change cycle
    uint64_t boundary  = 0;
  };

  struct StatusRead {
    int      core;
    unsigned cause;
  };

  struct Event {
    uint64_t sample;
    bool     trip;
    unsigned level;
  };

  struct Trace {
    uint64_t sample;
    uint64_t raw;
    bool     l1;
    bool     l2;
  };

  struct Core {
    std::array<RefModel::DroopOut, 3> out{};  // samples O-1, O-2, O-3
    bool               prev_stretch  = false;
    bool               prev_l1       = false;
    bool               prev_l2       = false;
    unsigned           prev_level    = 0;
    bool               seen_stretch  = false;
    uint64_t           last_counted  = UINT64_MAX;
    std::deque<Event>  stretch_events;
    std::deque<Event>  level_events;
    uint64_t           onsets1 = 0;
    uint64_t           onsets2 = 0;
    bool               traced  = false;
    uint32_t           cfg     = 0;
    uint32_t           cal     = 0;
    std::deque<Trace>  history;
    std::deque<std::string> writes;
  };

  Impl(Harness& harness)
      : h(harness), model(harness.build()), n(harness.build().num_cores), cores(n), package(harness) {}

  Harness&          h;
  RefModel          model;
  int               n;
  bool              full          = false;
  bool              was_in_reset  = false;
  std::vector<Core> cores;
  PackageModel      package;

  // Outputs of the last cycles, for reads
  std::array<std::array<uint8_t, kMaxCores>, kRing> ring_level{};
  std::array<uint32_t, kRing>                       ring_stretch{};

  // Waiting checks and what is known of the package sources
  std::deque<Record>                  records;
  std::multimap<uint64_t, StatusRead> reads;  // by the cycle of the requests
  std::vector<int8_t>                 spans;  // current throttle per span: -1 unknown, 0 off, 1 on
  std::vector<bool>                   spans_predicted;
  std::vector<CapSegment>             segments;
  int64_t                             status_clear[2] = {-1, -1};  // CURRENT, CAP
  int64_t                             run_boundary    = -1;        // boundary whose run is not yet placed

  // Registers the arbiters decide with
  uint32_t throttle_cfg = 0, thermal_cfg = 0;
  uint64_t last_droop_write = UINT64_MAX / 2;

  DroopFigures    droop;
  ThrottleFigures figures;
  uint64_t        stretch_cycles = 0;
  uint64_t        mismatches     = 0;
  uint64_t        spurious       = 0;

  // --------------------------------------------------------------------------
  // Restart after reset
  // --------------------------------------------------------------------------
  void restart() {
    model.reset();
    package.restart();
    for (auto& core : cores) core = Core{};
    ring_level   = {};
    ring_stretch = {};
    records.clear();
    reads.clear();
    spans.clear();
    spans_predicted.clear();
    segments.clear();
    CapSegment first;
    first.level = 0;
    segments.push_back(first);
    run_boundary    = 0;
    status_clear[0] = status_clear[1] = -1;
    throttle_cfg     = h.model().plain_reg(MVP_THROTTLE_CFG);
    thermal_cfg      = h.model().plain_reg(MVP_THERMAL_CFG);
    last_droop_write = UINT64_MAX / 2;

    // Outputs of cycle 0 are the reset values
    Record zero;
    zero.cycle = 0;
    for (int c = 0; c < n; ++c) zero.held[c] = 1;
    zero.current_level = MVP_FIELD_GET(throttle_cfg, MVP_THROTTLE_CFG_CURRENT_LEVEL);
    zero.dwell         = MVP_FIELD_GET(throttle_cfg, MVP_THROTTLE_CFG_DWELL);
    records.push_back(zero);
  }

  // --------------------------------------------------------------------------
  // Package source knowledge
  // --------------------------------------------------------------------------
  // Span k of the current throttle runs from cycle 561 of interval k to
  // cycle 560 of interval k + 1; cycles before the first are span -1 (off)
  static int64_t span_of(uint64_t cycle) {
    return cycle < kCurrentStart ? -1 : static_cast<int64_t>((cycle - kCurrentStart) / kInterval);
  }

  int span_state(int64_t span) const {
    if (span < 0) return 0;
    return static_cast<size_t>(span) < spans.size() ? spans[span] : -1;
  }

  // From a register read, or from the interval model when source is null
  void set_span(int64_t span, bool on, uint64_t cycle, const char* source) {
    if (span < 0) {
      if (on) h.fail("%s read in cycle %" PRIu64 " shows the current throttle on before the first current update",
                     source, cycle);
      return;
    }
    if (static_cast<size_t>(span) >= spans.size()) {
      spans.resize(span + 1, -1);
      spans_predicted.resize(span + 1, false);
    }
    if (spans[span] >= 0 && spans[span] != (on ? 1 : 0) && source)
      h.fail("%s read in cycle %" PRIu64 " shows the current throttle %s, %s it %s from cycle %" PRIu64, source,
             cycle, on ? "on" : "off", spans_predicted[span] ? "the interval model has" : "another read showed",
             spans[span] ? "on" : "off", static_cast<uint64_t>(span) * kInterval + kCurrentStart);
    if (spans[span] < 0) spans_predicted[span] = source == nullptr;
    spans[span] = on ? 1 : 0;
  }

  Mask current_mask(const Record& record) const {
    if (!h.build().current_limit_en) return only(0);
    int state = span_state(span_of(record.cycle));
    if (state < 0) return 0xFFu;
    return state ? only(record.current_level) : only(0);
  }

  size_t segment_of(uint64_t cycle) const {
    auto it = std::upper_bound(segments.begin(), segments.end(), cycle,
                               [](uint64_t c, const CapSegment& s) { return c < s.start; });
    return static_cast<size_t>(it - segments.begin()) - 1;
  }

  Mask cap_mask(size_t index) const {
    const CapSegment& piece = segments[index];
    return piece.level < 0 ? 0xFFu : only(static_cast<unsigned>(piece.level));
  }

  bool decided(const Record& record) const {
    return current_mask(record) != 0xFFu && cap_mask(segment_of(record.cycle)) != 0xFFu;
  }

  // The run of a boundary changes the cap request in cycle t + 8 and in no
  // other cycle
  void place_run(uint64_t boundary) {
    const CapSegment&  last = segments.back();
    PackageModel::Run  run  = package.run(boundary, last.level);
    CapSegment         next;
    next.start     = run.start + kCapSource;
    next.level     = run.level;
    next.predicted = run.level >= 0;
    next.run       = true;
    next.boundary  = boundary;
    segments.push_back(next);
  }

  void learn_cap(uint64_t cycle, unsigned level) {
    if (segments.empty() || cycle < segments.front().start) return;
    CapSegment& piece = segments[segment_of(cycle)];
    if (piece.level >= 0 && piece.level != static_cast<int>(level))
      h.fail("CAP_STATUS.CAP_LEVEL %u in cycle %" PRIu64 ", %s %d from cycle %" PRIu64, level, cycle,
             piece.predicted ? "the capping model gives" : "another read showed", piece.level, piece.start);
    piece.level = static_cast<int>(level);
  }

  // STATUS read clear. A hardware set in the cycle of a W1C wins over it, so
  // CURRENT clear shows that the current throttle has not turned on in a
  // span from the one after the clear to the one of the read, and CAP clear
  // that no run changing the cap request from the clear cycle to the cycle
  // before the read raised it. Either then holds the source at zero when it
  // was known to be zero before the clear.
  void learn_status(uint64_t read, uint32_t data) {
    if (h.build().current_limit_en && !(data & MVP_ST_CURRENT)) {
      int64_t from = status_clear[0];
      int64_t base = from < 0 ? -1 : span_of(static_cast<uint64_t>(from));
      if (span_state(base) == 0) {
        for (int64_t k = std::max<int64_t>(0, base); k <= span_of(read); ++k) set_span(k, false, read, "STATUS");
      }
    }
    if (!(data & MVP_ST_CAP)) {
      int64_t from = status_clear[1];
      size_t  base = 0;
      if (from >= 0) {
        base = segment_of(static_cast<uint64_t>(from));
        if (base > 0 && segments[base].start == static_cast<uint64_t>(from)) --base;
      }
      if (segments[base].level == 0) {
        for (size_t i = base + 1; i < segments.size() && segments[i].start < read; ++i) {
          if (segments[i].level > 0)
            h.fail("STATUS read in cycle %" PRIu64 " shows no cap rise, %s cap level %d from cycle %" PRIu64, read,
                   segments[i].predicted ? "the capping model gives" : "CAP_STATUS showed", segments[i].level,
                   segments[i].start);
          segments[i].level = 0;
        }
      }
    }
  }

  // --------------------------------------------------------------------------
  // APB
  // --------------------------------------------------------------------------
  void on_apb(const ApbTransfer& t) {
    if (h.in_reset()) return;
    package.on_apb(t);
    uint32_t addr = t.addr & 0xFFFu;
    if (t.write) {
      model.advance_to(std::max(model.now(), t.cycle));
      ApbExpect expect = model.write(addr, t.data, t.strb);
      if (full && expect.slverr != t.result.slverr)
        h.fail("write 0x%03x: PSLVERR %d, model %d", addr, t.result.slverr, expect.slverr);
      if (t.result.slverr) return;
      if (addr == MVP_THROTTLE_CFG) throttle_cfg = h.model().plain_reg(MVP_THROTTLE_CFG);
      if (addr == MVP_THERMAL_CFG) thermal_cfg = h.model().plain_reg(MVP_THERMAL_CFG);
      if (addr == MVP_STATUS) {
        if (t.data & MVP_ST_CURRENT) status_clear[0] = static_cast<int64_t>(t.cycle);
        if (t.data & MVP_ST_CAP) status_clear[1] = static_cast<int64_t>(t.cycle);
      }
      if (addr >= MVP_CORE_BASE) {
        int      core   = static_cast<int>((addr - MVP_CORE_BASE) / MVP_CORE_STRIDE);
        uint32_t offset = (addr - MVP_CORE_BASE) % MVP_CORE_STRIDE;
        if (core < n && (offset == MVP_DROOP_CFG || offset == MVP_DROOP_CAL)) {
          last_droop_write = t.cycle;
          (offset == MVP_DROOP_CFG ? cores[core].cfg : cores[core].cal) = t.data;
          char line[96];
          snprintf(line, sizeof(line), "cycle %" PRIu64 ": %s <= 0x%08x", t.cycle,
                   offset == MVP_DROOP_CFG ? "DROOP_CFG" : "DROOP_CAL", t.data);
          cores[core].writes.push_back(line);
          if (cores[core].writes.size() > 6) cores[core].writes.pop_front();
        }
      }
      return;
    }

    uint64_t read = t.cycle == 0 ? 0 : t.cycle - 1;  // first access cycle
    if (full) {
      model.advance_to(std::max(model.now(), read));
      ApbExpect expect = model.read(addr);
      if (expect.slverr != t.result.slverr)
        h.fail("read 0x%03x: PSLVERR %d, model %d", addr, t.result.slverr, expect.slverr);
      if (expect.data && ((t.data ^ *expect.data) & expect.mask) != 0)
        h.fail("read 0x%03x: 0x%08x, model 0x%08x under mask 0x%08x", addr, t.data, *expect.data, expect.mask);
    }
    if (t.result.slverr) return;
    if (addr == MVP_CAP_STATUS) {
      learn_cap(read, MVP_FIELD_GET(t.data, MVP_CAP_STATUS_CAP_LEVEL));
      if (h.build().current_limit_en)
        set_span(span_of(read), MVP_FIELD_GET(t.data, MVP_CAP_STATUS_CURRENT_THROTTLE) != 0, read, "CAP_STATUS");
    }
    if (addr == MVP_STATUS) learn_status(read, t.data);
    if (addr >= MVP_CORE_BASE && (addr - MVP_CORE_BASE) % MVP_CORE_STRIDE == MVP_THROTTLE_STATUS) {
      int core = static_cast<int>((addr - MVP_CORE_BASE) / MVP_CORE_STRIDE);
      if (core < n) status_read(core, read, t.data);
    }
  }

  // LEVEL and STRETCH against the outputs of the read cycle at once, CAUSE
  // once the requests of the cycle before are judged
  void status_read(int core, uint64_t read, uint32_t data) {
    ++figures.reads;
    uint64_t now = h.cycles_since_reset();
    if (read + kRing <= now || read >= now) return;
    unsigned level   = MVP_FIELD_GET(data, MVP_THROTTLE_STATUS_LEVEL);
    bool     stretch = MVP_FIELD_GET(data, MVP_THROTTLE_STATUS_STRETCH) != 0;
    unsigned on_port = ring_level[read % kRing][core];
    bool     st_port = (ring_stretch[read % kRing] >> core) & 1u;
    if (level != on_port || stretch != st_port)
      h.fail("core %d THROTTLE_STATUS read in cycle %" PRIu64 ": LEVEL %u STRETCH %d, the ports show throttle_o %u "
             "stretch_o %d in that cycle",
             core, read, level, stretch, on_port, st_port);
    if (read == 0 || records.empty() || read - 1 < records.front().cycle) return;
    reads.insert({read - 1, {core, MVP_FIELD_GET(data, MVP_THROTTLE_STATUS_CAUSE)}});
  }

  // --------------------------------------------------------------------------
  // One cycle
  // --------------------------------------------------------------------------
  void on_edge() {
    if (h.in_reset()) {
      if (!was_in_reset) settle();
      was_in_reset = true;
      return;
    }
    if (was_in_reset) {
      was_in_reset = false;
      restart();
    }
    const uint64_t now    = h.cycles_since_reset();
    const uint64_t sample = now - 1;
    if (now == 0) return;

    // Package sources
    const uint64_t phase    = now % kInterval;
    const bool     boundary = phase == 0 && h.model().is_boundary(now);
    package.handshakes();
    if (phase == 0) package.interval_start(now, boundary);
    if (boundary) run_boundary = static_cast<int64_t>(now);
    if (phase == kCurrentUpdate) {
      int state = package.close(now / kInterval);
      if (state >= 0) set_span(static_cast<int64_t>(now / kInterval), state != 0, now, nullptr);
    }
    if (run_boundary >= 0 && now == static_cast<uint64_t>(run_boundary) + 1) {
      place_run(static_cast<uint64_t>(run_boundary));
      run_boundary = -1;
    }

    bool busy = h.rail_req() || h.rail_ack();
    for (int c = 0; c < n && !busy; ++c) busy = h.ratio_req(c) || h.ratio_ack(c);
    bool near_write = sample <= last_droop_write + kLatency && sample + kLatency >= last_droop_write;

    // Thermal requests of this cycle. THROTTLE_CFG and THERMAL_CFG hold every
    // write up to the last access cycle, which is what the arbiters use now.
    const TelemetryModel& tm = h.telemetry();
    bool critical = false;
    for (int c = 0; c < n; ++c) critical = critical || tm.critical(c);
    unsigned hot_throttle = MVP_FIELD_GET(thermal_cfg, MVP_THERMAL_CFG_HOT_THROTTLE);

    Record record;
    record.cycle         = now;
    record.dwell         = MVP_FIELD_GET(throttle_cfg, MVP_THROTTLE_CFG_DWELL);
    record.current_level = MVP_FIELD_GET(throttle_cfg, MVP_THROTTLE_CFG_CURRENT_LEVEL);
    const Record& before = records.back();
    uint32_t      stretch_now = 0;
    for (int c = 0; c < n; ++c) {
      // Droop state after the sample of the last cycle
      Core&                   core = cores[c];
      std::array<uint64_t, 1> code{h.droop_code(c)};
      RefModel::DroopOut      out = model.droop_sample(c, code, sample);
      core.out[2] = core.out[1];
      core.out[1] = core.out[0];
      core.out[0] = out;

      bool on1 = out.l1 && !core.prev_l1;
      bool on2 = out.l2 && !core.prev_l2;
      core.onsets1 += on1;
      core.onsets2 += on2;
      droop.onsets += on1 + on2;
      bool trip         = on1 || on2;
      bool rise_stretch = out.stretch && !core.prev_stretch;
      bool rise_level   = out.droop_level > core.prev_level;
      if (rise_stretch) core.stretch_events.push_back({sample, trip, 0});
      if (rise_level) core.level_events.push_back({sample, on2, out.droop_level});
      if (trip && rise_stretch) {
        if (busy) ++droop.busy_trips;
        if (near_write) ++droop.apb_trips;
      }
      if (trip && !rise_stretch && !rise_level) ++droop.masked;
      core.prev_stretch = out.stretch;
      core.prev_l1      = out.l1;
      core.prev_l2      = out.l2;
      core.prev_level   = out.droop_level;
      core.history.push_back({sample, code[0], out.l1, out.l2});
      if (core.history.size() > kHistory) core.history.pop_front();

      // stretch_o of this cycle follows the sample of three cycles ago
      bool expected = core.out[2].stretch;
      bool stretch  = h.stretch(c);
      ++stretch_cycles;
      if (stretch != expected) {
        ++mismatches;
        if (mismatches <= kDetail)
          h.fail("core %d cycle %" PRIu64 ": stretch_o %d, expected %d from the sample of cycle %" PRIu64, c, now,
                 stretch, expected, now - kLatency);
        trace(c);
      }
      if (stretch && !core.seen_stretch) claim(core, c, now);
      core.seen_stretch = stretch;
      expire(core, c, now);
      stretch_now |= stretch ? 1u << c : 0u;

      // Requests at the arbiter in this cycle
      unsigned level      = h.throttle(c);
      record.level[c]     = static_cast<uint8_t>(level);
      record.droop[c]     = static_cast<uint8_t>(core.out[1].droop_level);
      record.droop_active |= core.out[1].stretch ? 1u << c : 0u;
      record.thermal[c]   = static_cast<uint8_t>(critical ? 7u : tm.hot(c) ? hot_throttle : 0u);
      record.held[c]      = level == before.level[c] ? static_cast<uint16_t>(std::min(0xFFFF, before.held[c] + 1)) : 1;
      level_latency(core, now, level);
    }
    ring_level[now % kRing]   = record.level;
    ring_stretch[now % kRing] = stretch_now;
    records.push_back(record);
    evaluate(false);
  }

  // --------------------------------------------------------------------------
  // Latency figures
  // --------------------------------------------------------------------------
  // A rise of stretch_o claims the oldest trip waiting for one
  void claim(Core& core, int c, uint64_t cycle) {
    if (core.stretch_events.empty() || core.stretch_events.front().sample >= cycle) {
      if (++spurious <= kDetail) h.fail("core %d: stretch_o rose in cycle %" PRIu64 " with no trip to explain it", c, cycle);
      return;
    }
    Event event = core.stretch_events.front();
    core.stretch_events.pop_front();
    int latency = static_cast<int>(cycle - event.sample);
    if (latency != kLatency)
      h.fail("core %d: stretch_o for the sample of cycle %" PRIu64 " rose after %d cycles", c, event.sample, latency);
    if (event.trip && core.last_counted != event.sample) {
      ++droop.trips;
      core.last_counted = event.sample;
      droop.min         = std::min(droop.min, latency);
      droop.max         = std::max(droop.max, latency);
    }
  }

  void expire(Core& core, int c, uint64_t cycle) {
    while (!core.stretch_events.empty() && cycle - core.stretch_events.front().sample > kClaimWindow) {
      h.fail("core %d: sample of cycle %" PRIu64 " never raised stretch_o", c, core.stretch_events.front().sample);
      core.stretch_events.pop_front();
    }
  }

  // A rise of the droop request is met once throttle_o reaches it; a level
  // already there is masked, and a late one is reported by the arbiter check
  void level_latency(Core& core, uint64_t cycle, unsigned level) {
    while (!core.level_events.empty()) {
      Event event = core.level_events.front();
      if (cycle - event.sample > kClaimWindow) {
        core.level_events.pop_front();
        continue;
      }
      if (level < event.level) break;
      core.level_events.pop_front();
      int latency = static_cast<int>(cycle - event.sample);
      if (latency < kLatency) {
        if (event.trip) ++droop.masked;
        continue;
      }
      if (event.trip) {
        droop.min = std::min(droop.min, latency);
        droop.max = std::max(droop.max, latency);
      }
    }
  }

  void trace(int c) {
    Core& core = cores[c];
    if (core.traced || !full) return;
    core.traced = true;
    h.info("core %d trace: DROOP_CFG 0x%08x DROOP_CAL 0x%08x, last writes:", c, core.cfg, core.cal);
    for (const auto& line : core.writes) h.info("    %s", line.c_str());
    for (const auto& entry : core.history) {
      h.info("    sample %" PRIu64 " raw ones %2u corrected %2u raw 0x%016" PRIx64 "  l1 %d l2 %d", entry.sample,
             static_cast<unsigned>(__builtin_popcountll(entry.raw)),
             RefModel::ones(RefModel::bubble_correct(entry.raw)), entry.raw, entry.l1, entry.l2);
    }
  }

  // --------------------------------------------------------------------------
  // Arbiter check
  // --------------------------------------------------------------------------
  void evaluate(bool final) {
    const uint64_t now = records.back().cycle;
    while (records.size() >= 2) {
      const Record& record = records[0];
      uint64_t      age    = now - record.cycle;
      if (!final && age < kEvalDelay) break;
      bool known = decided(record);
      if (!final && !known && age <= kMaxLag) break;
      judge(record, records[1]);
      records.pop_front();
    }
    if (final && records.size() == 1) {
      reads.erase(reads.begin(), reads.lower_bound(records.front().cycle));
    }
  }


  void judge(const Record& record, const Record& next) {
    const uint64_t x       = record.cycle;
    const Mask     current = current_mask(record);
    const size_t   index   = segment_of(x);
    const Mask     cap     = cap_mask(index);
    const bool     exact   = current != 0xFFu && cap != 0xFFu;

    for (int c = 0; c < n; ++c) {
      unsigned applied = record.level[c];
      uint64_t held    = record.held[c];
      unsigned got     = next.level[c];
      Mask     droop   = only(record.droop[c]);
      Mask     thermal = only(record.thermal[c]);
      Mask     targets = target_mask(droop, current, thermal, cap);
      Mask     allowed = next_mask(applied, held, targets, record.dwell);
      if (!(allowed & only(got))) {
        ++mismatches;
        if (mismatches <= kDetail)
          h.fail("core %d cycle %" PRIu64 ": throttle_o %u, expected %s (throttle_o %u for %" PRIu64
                 " cycles in cycle %" PRIu64 ", requests droop %u%s current %s thermal %u cap %s, DWELL %u)",
                 c, x + 1, got, levels(allowed).c_str(), applied, held, x, record.droop[c],
                 (record.droop_active >> c) & 1u ? " active" : "", levels(current).c_str(), record.thermal[c],
                 levels(cap).c_str(), record.dwell);
        trace(c);
      }
      if (!exact) {
        ++figures.bounded;
        continue;
      }
      ++figures.exact;
      int sources = (record.droop[c] != 0) + (lowest(current) != 0) + (record.thermal[c] != 0) + (lowest(cap) != 0);
      figures.overlap2 += sources >= 2;
      figures.overlap3 += sources >= 3;
      figures.overlap4 += sources >= 4;
      unsigned target = static_cast<unsigned>(lowest(targets));
      if (target < applied) (got < applied ? figures.falls : figures.held_back) += 1;
      ThrottleRequests requests;
      requests.droop_active = (record.droop_active >> c) & 1u;
      requests.droop        = record.droop[c];
      requests.current      = static_cast<unsigned>(lowest(current));
      requests.thermal      = record.thermal[c];
      requests.cap          = static_cast<unsigned>(lowest(cap));
      ++figures.cause_cycles[ThrottleArbiter::cause(requests)];
    }

    // CAUSE of the reads whose outputs are those of the next cycle
    auto range = reads.equal_range(x);
    for (auto it = range.first; it != range.second; ++it) {
      int      c      = it->second.core;
      unsigned cause  = it->second.cause;
      bool     active = (record.droop_active >> c) & 1u;
      uint8_t  causes = cause_mask(active, current, only(record.thermal[c]), cap);
      if (single(causes)) ++figures.causes_predicted;
      if (!((causes >> cause) & 1u))
        h.fail("core %d THROTTLE_STATUS read in cycle %" PRIu64 ": CAUSE %u, expected %s (droop %s, current %s, thermal "
               "%u, cap %s in cycle %" PRIu64 ")",
               c, x + 1, cause, levels(causes).c_str(), active ? "active" : "idle", levels(current).c_str(),
               record.thermal[c], levels(cap).c_str(), x);
    }
    reads.erase(range.first, range.second);

    // A capping run's change, compared in its own cycle
    const CapSegment& piece = segments[index];
    if (piece.run && piece.start == x) {
      int before = segments[index - 1].level;
      int after  = piece.level;
      if (before < 0 || after < 0) {
        ++figures.cap_open;
      } else if (before != after) {
        ++figures.cap_changes;
        int offset           = static_cast<int>(x - piece.boundary);
        figures.change_first = std::min(figures.change_first, offset);
        figures.change_last  = std::max(figures.change_last, offset);
      }
    }
  }

  void settle() {
    if (!records.empty()) evaluate(true);
  }
};

// ============================================================================
// Interface
// ============================================================================
uint64_t cap_run_delay(int cores, bool every_weight_zero) {
  if (kCoreRailEn) return static_cast<uint64_t>(kRailDelayBase + kRailDelayPerCore * cores);
  int column = std::min(std::max(cores, kMinCores), kMaxCores) - kMinCores;
  return static_cast<uint64_t>(kRunDelay[every_weight_zero ? 1 : 0][column]);
}

ThrottleChecker::ThrottleChecker(Harness& h) : impl_(new Impl(h)) {
  Impl& s = *impl_;
  s.model.attach_telemetry(&h.telemetry());
  s.model.set_droop_records(false);
  s.model.reset();
  if (h.in_reset() || h.cycles_since_reset() != 0) h.fail("throttle checker attached after cycle 0");
  s.restart();
  h.add_apb_observer([this](Harness&, const ApbTransfer& t) { impl_->on_apb(t); });
  h.add_checker([this](Harness&) { impl_->on_edge(); });
  h.telemetry().add_interval_listener([this](const SnapInterval& record) { impl_->package.on_record(record); });
}

ThrottleChecker::~ThrottleChecker() = default;

void ThrottleChecker::check_registers() {
  Impl& s = *impl_;
  if (s.h.cycles_since_reset() != 0 || s.records.size() != 1)
    s.h.fail("register checks of the throttle checker turned on after cycle 0");
  s.full = true;
  s.model.set_droop_records(true);
  s.model.reset();
}

void ThrottleChecker::settle() { impl_->settle(); }

void ThrottleChecker::finish() {
  Impl& s = *impl_;
  s.settle();
  ThrottleFigures& f = s.figures;
  f.current_updates   = s.package.figures_intervals;
  f.current_predicted = s.package.figures_intervals_known;
  f.cap_runs          = s.package.figures_runs;
  f.cap_predicted     = s.package.figures_runs_predicted;
  const DroopFigures& d = s.droop;
  char latency[64]      = "";
  if (d.trips > 0) snprintf(latency, sizeof(latency), ", latency min %d max %d", d.min, d.max);
  s.h.info("droop: stretch_o in %" PRIu64 " core-cycles, %" PRIu64 " trips%s; throttle_o exact in %" PRIu64
           " core-cycles, bounded in %" PRIu64 "; THROTTLE_STATUS reads %" PRIu64 ", cause predicted in %" PRIu64
           "; current throttle predicted in %" PRIu64 " of %" PRIu64 " intervals, cap level in %" PRIu64 " of %" PRIu64
           " capping runs; cap level changes compared in their exact cycle %" PRIu64 ", runs with the level before "
           "or after unknown %" PRIu64,
           s.stretch_cycles, d.trips, latency, f.exact, f.bounded, f.reads, f.causes_predicted, f.current_predicted,
           f.current_updates, f.cap_predicted, f.cap_runs, f.cap_changes, f.cap_open);
  if (s.mismatches > kDetail) s.h.fail("%" PRIu64 " droop and throttle mismatches in all", s.mismatches);
  Totals& sum = totals();
  sum.stretch_cycles += s.stretch_cycles;
  sum.exact += f.exact;
  sum.bounded += f.bounded;
  sum.trips += d.trips;
  sum.runs += f.cap_runs;
  sum.runs_predicted += f.cap_predicted;
  sum.cap_changes += f.cap_changes;
  if (d.trips > 0) {
    sum.min = std::min(sum.min, d.min);
    sum.max = std::max(sum.max, d.max);
  }
}

const DroopFigures&    ThrottleChecker::droop() const { return impl_->droop; }
const ThrottleFigures& ThrottleChecker::throttle() const { return impl_->figures; }
uint64_t               ThrottleChecker::onsets1(int core) const { return impl_->cores[core].onsets1; }
uint64_t               ThrottleChecker::onsets2(int core) const { return impl_->cores[core].onsets2; }
uint64_t               ThrottleChecker::mismatches() const { return impl_->mismatches; }
