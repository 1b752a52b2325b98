// ============================================================================
// tests_power.cpp : interval power path tests
// ============================================================================
#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <optional>
#include <set>
#include <string>
#include <vector>

#include "Vmvp_pcu.h"
#include "harness.h"
#include "plants.h"
#include "rail_ports.h"
#include "ref_interval.h"
#include "ref_model.h"
#include "snap_model.h"
#include "verilated.h"
#include "verilated_syms.h"

namespace {

// ============================================================================
// Constants
// ============================================================================
constexpr uint64_t kInterval      = TelemetryModel::kInterval;
constexpr uint64_t kUpdateCycle   = 560;
constexpr uint64_t kFirstRead     = 2;
constexpr uint64_t kLastRead      = 500;
constexpr uint64_t kQuietPhase    = 563;  // configuration writes land after the update
constexpr int      kEvents        = SnapInterval::kEvents;
constexpr int      kDetailPerKind = 4;
constexpr unsigned kBootRatio     = 8;
constexpr unsigned kBootVcode     = kBootRailVcode;
constexpr uint64_t kBootTimeout   = 20000;
constexpr uint32_t kPowerMax      = RefInterval::kPowerMax;
constexpr unsigned kDwellReset    = MVP_FIELD_GET(MVP_THROTTLE_CFG_RESET, MVP_THROTTLE_CFG_DWELL);
constexpr unsigned kLevelReset    = MVP_FIELD_GET(MVP_THROTTLE_CFG_RESET, MVP_THROTTLE_CFG_CURRENT_LEVEL);

constexpr int kGroupWeights = 1;
constexpr int kGroupLimits  = 2;

// Fields the datasheet names that have no position in the C header
#ifdef MVP_THROTTLE_CFG_CURRENT_LEVEL_MASK
constexpr bool kCurrentLevelKnown = true;
#else
constexpr bool kCurrentLevelKnown = false;
#endif
#ifdef MVP_INTERVAL_STATUS_BUSY_END_MASK
constexpr bool kBusyEndKnown = true;
#else
constexpr bool kBusyEndKnown = false;
#endif

int32_t signed16(uint32_t value) { return static_cast<int16_t>(static_cast<uint16_t>(value)); }

// ============================================================================
// Operating point of cycle 0
// ============================================================================
// RAIL_STATUS.ACK_CODE and every DVFS_STATUS.ACK_RATIO as they read in cycle 0
struct OperatingPoint {
  unsigned              vcode = kBootVcode;
  std::vector<unsigned> ratio;
  std::vector<unsigned> core_vcode;  // VREG_STATUS.ACK_CODE, per-core rails only
};

// ============================================================================
// Bench: interval model fed from the ports, results read every interval
// ============================================================================
class PowerBench {
 public:
  struct Options {
    bool read_cores     = true;   // held-set registers after every boundary
    bool early_package  = false;  // package results read from cycle 562 of the same interval
    bool check_throttle = false;  // throttle_o against the current source every cycle
  };

  PowerBench(Harness& harness, Options options)
      : h(harness),
        options_(options),
        n_(harness.build().num_cores),
        current_en_(harness.build().current_limit_en),
        model_(harness.build().num_cores, harness.build().current_limit_en, kCoreRailEn),
        core_codes_(harness.build().num_cores) {
    check_evaluator();
    reset_tracking();
    h.add_cycle_observer([this](Harness& hh, const PortCycle& ports) { on_cycle(hh, ports); });
    h.add_apb_observer([this](Harness&, const ApbTransfer& t) { on_apb(t); });
    h.telemetry().add_interval_listener([this](const SnapInterval& record) { on_record(record); });
  }

  Harness& h;

  int       cores() const { return n_; }
  uint64_t  now() const { return h.cycles_since_reset(); }
  uint64_t  phase() const { return now() % kInterval; }
  uint64_t  interval() const { return now() / kInterval; }
  RefInterval&           model() { return model_; }
  uint64_t               throttle_unknown() const { return throttle_unknown_; }

  // Set by a test that needs a record of each interval's package results
  std::function<void(uint64_t interval, uint32_t pkg, uint32_t current)> on_close;

  // The snapshot input must answer before anything else is worth checking
  bool ready() {
    while (now() < 2) step();
    if (h.telemetry().built()) return true;
    h.fail("telemetry input not answering: snap_req_o low in cycle 1 after reset, so the interval "
           "path cannot be checked");
    return false;
  }

  void step() {
    h.step();
    service();
  }

  // Block reset in mid-run: the model and every record start again
  void reset(int cycles) {
    h.reset(cycles);
    model_.reset();
    reset_tracking();
  }

  uint64_t checked() const { return checked_; }
  uint64_t held_boundaries() const { return held_boundaries_; }

  // Sum of PKG_POWER restarted from a deposited ENERGY
  void energy_deposited(uint64_t value) { observed_energy_ = value; }

  // Operating point and estimate of an interval that has been predicted and
  // not yet dropped (dropped when the interval after it closes)
  struct IntervalView {
    OperatingPoint   point;
    IntervalEstimate estimate;
    bool             checkable = false;
  };
  std::optional<IntervalView> view(uint64_t n) const {
    auto it = pending_intervals_.find(n);
    if (it == pending_intervals_.end() || !it->second.estimated) return std::nullopt;
    return IntervalView{it->second.point, it->second.estimate, it->second.checkable};
  }
  // The same interval's results at another operating point, for tests that
  // must show that the point they aim at makes a difference
  std::optional<IntervalEstimate> estimate_at(uint64_t n, const OperatingPoint& point) const {
    auto it = pending_intervals_.find(n);
    if (it == pending_intervals_.end() || !it->second.estimated) return std::nullopt;
    IntervalSample sample = sample_of(it->second);
    sample.vcode          = point.vcode;
    sample.ratio          = point.ratio;
    sample.core_vcode     = point.core_vcode;
    return model_.estimate(sample, it->second.config_start);
  }

  // Until the given number of intervals have begun, then on to the quiet
  // phase after the update of the last one
  void run(int intervals) {
    uint64_t target = interval() + static_cast<uint64_t>(intervals);
    while (interval() < target || (interval() == target && phase() < kQuietPhase)) {
      service();
      h.step();
    }
    service();
  }

  // To the quiet phase of this interval or the next; with early package
  // reads, to the end of those reads
  void to_quiet() {
    for (;;) {
      uint64_t k = phase();
      bool quiet = options_.early_package
                       ? next_close_ == interval() + (k >= kQuietPhase ? 1 : 0) && (k >= kQuietPhase || k < 30)
                       : k >= kQuietPhase && k <= kQuietPhase + 5;
      if (quiet) return;
      step();
    }
  }

  ApbResult write(uint32_t addr, uint32_t data) {
    ApbResult result = h.write(addr, data);
    if (result.slverr) h.fail("write 0x%03x = 0x%08x refused with PSLVERR", addr, data);
    return result;
  }

  // Shadow groups, written in the quiet phase, adopted at the next boundary
  void commit_weights(const std::array<uint32_t, kEvents>& weights) {
    settle_commits();
    for (int e = 0; e < kEvents; ++e) write(MVP_WEIGHT_SHADOW(e), weights[e]);
    write(MVP_COMMIT, MVP_COMMIT_WEIGHTS_MASK);
  }
  void commit_limits(const std::array<uint32_t, MVP_LIMIT_WORDS>& words) {
    settle_commits();
    for (unsigned w = 0; w < MVP_LIMIT_WORDS; ++w) write(MVP_LIMIT_SHADOW(w), words[w]);
    write(MVP_COMMIT, MVP_COMMIT_LIMITS_MASK);
  }
  // Steps until no commit is pending in the bench's own tracking
  void settle_commits() {
    uint64_t limit = now() + 300 * kInterval;
    while (pending_ != 0 && now() < limit) step();
    if (pending_ != 0) h.fail("commit still pending after 300 intervals");
  }

  void mismatch(const char* kind, const char* fmt, ...) {
    char    text[768];
    va_list args;
    va_start(args, fmt);
    vsnprintf(text, sizeof(text), fmt, args);
    va_end(args);
    if (++mismatches_[kind] <= kDetailPerKind) h.fail("%s: %s", kind, text);
  }

  // Totals of the run; a run that compared nothing fails
  void finish(const char* what, uint64_t min_intervals) {
    for (const auto& [kind, count] : mismatches_) {
      if (count > kDetailPerKind) h.fail("%s: %" PRIu64 " mismatches in all", kind.c_str(), count);
    }
    h.info("%s: %" PRIu64 " intervals closed, %" PRIu64 " checked against the model, %" PRIu64
           " register values compared (%" PRIu64 " held-set values after %" PRIu64 " boundaries)",
           what, closed_count_, checked_, compared_, held_compared_, held_boundaries_);
    h.info("%s: %" PRIu64 " intervals left unchecked, their inputs not known", what, unchecked_);
    if (checked_ < min_intervals)
      h.fail("%s: %" PRIu64 " intervals checked, at least %" PRIu64 " needed", what, checked_, min_intervals);
  }

 private:
  // --------------------------------------------------------------------------
  // Per-interval records
  // --------------------------------------------------------------------------
  struct Pending {
    OperatingPoint               point;
    std::vector<unsigned>        temp;
    bool                         temp_known = true;
    std::optional<SnapInterval>  record;
    IntervalConfig               config_start;
    IntervalEstimate             estimate;
    bool                         estimated  = false;
    bool                         checkable  = false;
  };

  Options     options_;
  int         n_;
  bool        current_en_;
  RefInterval model_;

  // Registers as written, with the shadow groups
  IntervalConfig                 plain_;
  std::array<uint32_t, kEvents>  weight_shadow_{};
  uint32_t                       peak_shadow_   = 0x19000;
  uint32_t                       hyst_shadow_   = 0x00A00;
  unsigned                       pending_       = 0;
  unsigned                       period_m1_     = 7;
  unsigned                       period_before_ = 7;
  uint64_t                       period_write_  = UINT64_MAX;
  unsigned                       period_index_  = 0;
  unsigned                       dwell_         = kDwellReset;
  unsigned                       current_level_ = 0;
  std::set<uint64_t>             boundaries_;

  // Acknowledged state from the handshake ports, as the registers read it
  // in the cycle after the one the observer is given
  OperatingPoint        acked_;
  unsigned              rail_shown_     = kBootVcode;
  bool                  rail_req_shown_ = false;
  bool                  rail_both_prev_ = false;
  std::vector<unsigned> ratio_shown_;
  std::vector<bool>     ratio_req_shown_;
  std::vector<bool>     ratio_both_prev_;
  std::vector<bool>     sum_known_;
  CoreCodeTracker       core_codes_;

  // Intervals
  std::map<uint64_t, Pending> pending_intervals_;
  uint64_t                    next_close_   = 0;
  uint64_t                    held_checked_ = 0;  // next boundary interval to check
  std::optional<IntervalEstimate> held_estimate_;
  bool                            held_valid_   = false;
  uint64_t                    held_applied_ = 0;  // boundary interval of the held set
  uint64_t                    observed_energy_ = 0;

  // Current throttle at the ports
  bool     request_on_   = false;
  bool     request_sure_ = true;
  unsigned applied_      = 0;
  uint64_t held_cycles_  = 1;
  int      learned_level_ = -1;

  // Totals
  std::map<std::string, uint64_t> mismatches_;
  uint64_t compared_ = 0, held_compared_ = 0, held_boundaries_ = 0, checked_ = 0, unchecked_ = 0;
  uint64_t closed_count_ = 0, throttle_unknown_ = 0;

  // --------------------------------------------------------------------------
  // Start-up
  // --------------------------------------------------------------------------
  void check_evaluator() {
    static bool printed = false;
    const FuncEvalModel& evaluator = model_.evaluator();
    const char*          names[2]  = {"2^x", "1/x"};
    for (int f = 0; f < 2; ++f) {
      FuncEvalCheck check = evaluator.check(static_cast<FuncEvalModel::Function>(f));
      if (check.not_faithful != 0)
        h.fail("evaluator model: %u of %u %s results not faithful, first at argument 0x%04x",
               check.not_faithful, check.checked, names[f], check.first_bad);
      if (evaluator.overflows(static_cast<FuncEvalModel::Function>(f)) != 0)
        h.fail("evaluator model: %d %s table entries wider than the datasheet's fields", evaluator.overflows(static_cast<FuncEvalModel::Function>(f)), names[f]);
      if (!printed)
        h.info("evaluator model %s: offset %u, %u arguments faithful, %u next-nearest, maximum error %.4f ulp, "
               "%d entries that change in long double",
               names[f], evaluator.offset(static_cast<FuncEvalModel::Function>(f)), check.checked - check.not_faithful,
               check.next_nearest, check.max_error, evaluator.precision_sensitive(static_cast<FuncEvalModel::Function>(f)));
    }
    printed = true;
  }

  void reset_tracking() {
    plain_ = IntervalConfig::reset_values();
    weight_shadow_.fill(1);
    peak_shadow_     = plain_.peak_current;
    hyst_shadow_     = plain_.current_hyst;
    pending_         = 0;
    period_m1_       = 7;
    period_before_   = 7;
    period_write_    = UINT64_MAX;
    period_index_    = 0;
    dwell_           = kDwellReset;
    current_level_   = current_en_ ? kLevelReset : 0;
    boundaries_.clear();
    pending_intervals_.clear();
    next_close_      = 0;
    held_checked_    = 0;
    held_estimate_.reset();
    held_valid_      = false;
    held_applied_    = 0;
    observed_energy_ = 0;
    request_on_      = false;
    request_sure_    = true;
    applied_         = 0;
    held_cycles_     = 1;
    acked_.vcode = kBootVcode;
    acked_.ratio.assign(n_, kBootRatio);
    rail_both_prev_ = false;
    ratio_both_prev_.assign(n_, false);
    core_codes_.reset();
    core_codes_.update(h);
    acked_.core_vcode = core_codes_.acked();
    show_ports(h);
    sum_known_.assign(n_, true);
  }

  // --------------------------------------------------------------------------
  // Register writes the interval path works under
  // --------------------------------------------------------------------------
  void on_apb(const ApbTransfer& t) {
    if (!t.write || t.result.slverr || h.in_reset()) return;
    uint32_t       offset = t.addr & 0xFFFu;
    switch (offset) {
      case MVP_WINDOW_CFG:
        plain_.short_shift = MVP_FIELD_GET(t.data, MVP_WINDOW_CFG_SHORT_SHIFT);
        plain_.long_shift  = MVP_FIELD_GET(t.data, MVP_WINDOW_CFG_LONG_SHIFT);
        plain_.power_scale = MVP_FIELD_GET(t.data, MVP_WINDOW_CFG_POWER_SCALE);
        break;
      case MVP_LEAK_L0: plain_.l0 = MVP_FIELD_GET(t.data, MVP_LEAK_L0_L0); break;
      case MVP_LEAK_COEF:
        plain_.coef_t = signed16(MVP_FIELD_GET(t.data, MVP_LEAK_COEF_COEF_T));
        plain_.coef_v = signed16(MVP_FIELD_GET(t.data, MVP_LEAK_COEF_COEF_V));
        break;
      case MVP_LEAK_REF:
        plain_.t0 = MVP_FIELD_GET(t.data, MVP_LEAK_REF_T0);
        plain_.v0 = MVP_FIELD_GET(t.data, MVP_LEAK_REF_V0);
        break;
      case MVP_PERIOD:
        period_before_ = period_m1_;
        period_m1_     = MVP_FIELD_GET(t.data, MVP_PERIOD_PERIOD_M1);
        period_write_  = t.cycle;
        break;
      case MVP_THROTTLE_CFG:
        dwell_ = MVP_FIELD_GET(t.data, MVP_THROTTLE_CFG_DWELL);
#ifdef MVP_THROTTLE_CFG_CURRENT_LEVEL_MASK
        if (current_en_) current_level_ = MVP_FIELD_GET(t.data, MVP_THROTTLE_CFG_CURRENT_LEVEL);
#endif
        break;
      case MVP_COMMIT:
        for (int group : {kGroupWeights, kGroupLimits}) {
          if ((t.data >> group & 1u) && !(pending_ >> group & 1u)) pending_ |= 1u << group;
        }
        break;
      default:
        if (offset >= MVP_WEIGHT_SHADOW(0) && offset < MVP_WEIGHT_SHADOW(kEvents)) {
          weight_shadow_[(offset - MVP_WEIGHT_SHADOW(0)) / 4] = MVP_FIELD_GET(t.data, MVP_WEIGHT_WEIGHT);
        } else if (offset == MVP_LIMIT_SHADOW(MVP_LIM_PEAK_CURRENT)) {
          peak_shadow_ = t.data & MVP_LIM_POWER_MASK;
        } else if (offset == MVP_LIMIT_SHADOW(MVP_LIM_CURRENT_HYST)) {
          hyst_shadow_ = t.data & MVP_LIM_POWER_MASK;
        }
        break;
    }
  }

  // --------------------------------------------------------------------------
  // Every cycle
  // --------------------------------------------------------------------------
  void on_cycle(Harness& hh, const PortCycle& ports) {
    if (ports.in_reset) {
      acked_.vcode = kBootVcode;
      acked_.ratio.assign(n_, kBootRatio);
      rail_both_prev_ = false;
      ratio_both_prev_.assign(n_, false);
      core_codes_.update(hh);
      acked_.core_vcode = core_codes_.acked();
      show_ports(hh);
      return;
    }
    const uint64_t t = ports.cycle;
    const uint64_t k = t % kInterval;
    const uint64_t n = t / kInterval;

    // Cycle 0 reads the acknowledged state left by cycle 574 and earlier
    if (k == 0) start_interval(n, t);

    // Acknowledged codes: the code on the port in the first cycle with the
    // acknowledge and its request both high, read from the next cycle
    bool rail_both = rail_req_shown_ && hh.rail_ack();
    if (rail_both && !rail_both_prev_) acked_.vcode = rail_shown_;
    rail_both_prev_ = rail_both;
    for (int c = 0; c < n_; ++c) {
      bool both = ratio_req_shown_[c] && hh.ratio_ack(c);
      if (both && !ratio_both_prev_[c]) acked_.ratio[c] = ratio_shown_[c];
      ratio_both_prev_[c] = both;
    }
    core_codes_.update(hh);
    acked_.core_vcode = core_codes_.acked();
    show_ports(hh);

    if (k == kUpdateCycle + 1) predict(n);
    if (options_.check_throttle) throttle_cycle(hh, t);
  }

  // Requests and codes on the ports in the cycle after the edge
  void show_ports(const Harness& hh) {
    rail_shown_     = hh.rail_vcode();
    rail_req_shown_ = hh.rail_req();
    ratio_shown_.resize(n_);
    ratio_req_shown_.resize(n_);
    for (int c = 0; c < n_; ++c) {
      ratio_shown_[c]     = hh.ratio(c);
      ratio_req_shown_[c] = hh.ratio_req(c);
    }
  }

  void start_interval(uint64_t n, uint64_t t) {
    // Period index, with PERIOD_M1 as it was in the last cycle of the ending interval
    if (n == 0) {
      period_index_ = 0;
    } else {
      unsigned m1   = period_write_ == t - 1 ? period_before_ : period_m1_;
      period_index_ = period_index_ >= m1 ? 0 : period_index_ + 1;
    }
    if (period_index_ == 0) {
      boundaries_.insert(n);
      if (pending_ >> kGroupWeights & 1u) plain_.weights = weight_shadow_;
      if (pending_ >> kGroupLimits & 1u) {
        plain_.peak_current = peak_shadow_;
        plain_.current_hyst = hyst_shadow_;
      }
      pending_ = 0;
      if (n >= 1 && next_close_ == n) apply_boundary(n);
    }

    // A write completing in cycle 0 is seen after this, so it applies from
    // the next interval
    Pending& p     = pending_intervals_[n];
    p.config_start = plain_;
    p.point        = acked_;

    // Filtered temperatures as TEMP_STATUS shows them in cycle 0
    p.temp.resize(n_);
    for (int c = 0; c < n_; ++c) {
      uint32_t known = 0;
      uint32_t value = h.telemetry().temp_status(c, t, &known);
      p.temp[c]      = MVP_FIELD_GET(value, MVP_TEMP_STATUS_TEMP);
      if (!(known & MVP_TEMP_STATUS_TEMP_MASK)) p.temp_known = false;
    }
  }

  void on_record(const SnapInterval& record) { pending_intervals_[record.interval].record = record; }

  IntervalSample sample_of(const Pending& p) const {
    IntervalSample sample;
    sample.vcode = p.point.vcode;
    sample.ratio = p.point.ratio;
    sample.core_vcode = p.point.core_vcode;
    sample.temp  = p.temp;
    if (p.record) {
      sample.complete = p.record->complete;
      sample.counts   = p.record->counts;
    } else {
      sample.complete.assign(n_, false);
      sample.counts.assign(n_, {});
    }
    return sample;
  }

  // Estimate of the interval at its one operating point, with the settings
  // of cycle 0. An interval whose snapshots, stale sums or temperatures are
  // not known is closed unchecked, and the throttle then follows the port.
  void predict(uint64_t n) {
    Pending& p = pending_intervals_[n];
    IntervalSample sample = sample_of(p);
    p.checkable = p.record.has_value();
    for (int c = 0; c < n_; ++c) {
      if (!sample.complete[c] && !sum_known_[c]) p.checkable = false;
    }
    if (p.config_start.coef_t != 0 && !p.temp_known) p.checkable = false;
    p.estimate  = model_.estimate(sample, p.config_start);
    p.estimated = true;

    request_on_   = model_.throttle_after(p.estimate.current, p.config_start);
    request_sure_ = p.checkable;
    if (!p.checkable) ++throttle_unknown_;
  }

  // --------------------------------------------------------------------------
  // Current source through the arbiter, every cycle
  // --------------------------------------------------------------------------
  void throttle_cycle(Harness& hh, uint64_t t) {
    unsigned level = current_level_;
    if (!kCurrentLevelKnown) {
      // Level not placed in the C header: taken from the first throttle seen
      // so that the timing can still be checked; the test fails on the field
      if (learned_level_ < 0 && request_on_ && hh.throttle(0) != 0) learned_level_ = static_cast<int>(hh.throttle(0));
      level = learned_level_ < 0 ? 0 : static_cast<unsigned>(learned_level_);
    }
    unsigned target = request_on_ ? level : 0;
    unsigned next   = applied_;
    if (target > applied_ || (target < applied_ && held_cycles_ >= dwell_ + 1u)) next = target;
    held_cycles_ = next == applied_ ? held_cycles_ + 1 : 1;
    applied_     = next;
    if (!request_sure_) {
      // Interval not checkable: follow the port so later intervals are
      // still checked
      applied_     = hh.throttle(0);
      held_cycles_ = 1;
      return;
    }
    for (int c = 0; c < n_; ++c) {
      if (hh.throttle(c) != applied_) {
        mismatch("throttle_o", "core %d cycle %" PRIu64 " of interval %" PRIu64
                 ": throttle_o %u, expected %u (current throttle %s, level %u)",
                 c, (t + 1) % kInterval, (t + 1) / kInterval, hh.throttle(c), applied_,
                 request_on_ ? "on" : "off", level);
        break;
      }
    }
    compared_ += static_cast<uint64_t>(n_);
  }

  // --------------------------------------------------------------------------
  // Reads
  // --------------------------------------------------------------------------
  void service() {
    if (h.in_reset()) return;
    const uint64_t k = phase();
    const uint64_t n = interval();
    if (options_.early_package) {
      if (k >= kUpdateCycle + 2 && next_close_ == n && pending_intervals_[n].estimated) close(n);
    } else if (k >= kFirstRead && k <= kLastRead && n >= 1 && next_close_ < n) {
      if (next_close_ < n - 1) {
        mismatch("schedule", "intervals %" PRIu64 " to %" PRIu64 " passed without their results read",
                 next_close_, n - 2);
        next_close_ = n - 1;
      }
      close(n - 1);
    }
    if (k >= kFirstRead && k <= kLastRead && n >= 1 && n >= held_checked_ && held_applied_ == n) {
      held_checked_ = n + 1;
      if (options_.read_cores && held_valid_) check_held(n);
    }
  }

  uint32_t read(uint32_t addr) {
    ApbResult result = h.read(addr);
    if (result.slverr) mismatch("pslverr", "read 0x%03x returned PSLVERR", addr);
    return result.data;
  }

  void expect(const char* name, uint64_t n, uint32_t got, uint32_t want) {
    ++compared_;
    if (got != want)
      mismatch(name, "interval %" PRIu64 ": read 0x%08x, model 0x%08x", n, got, want);
  }

  void close(uint64_t n) {
    ++closed_count_;
    uint32_t pkg       = read(MVP_PKG_POWER);
    uint32_t current   = read(MVP_PKG_CURRENT);
    uint32_t short_avg = read(MVP_SHORT_AVG);
    uint32_t long_avg  = read(MVP_LONG_AVG);
    uint32_t energy_lo = read(MVP_ENERGY_LO);
    uint32_t energy_hi = read(MVP_ENERGY_HI);
    observed_energy_ += pkg & MVP_POWER_MASK;

    Pending& p = pending_intervals_[n];
    if (!p.estimated) predict(n);
    const IntervalEstimate& e = p.estimate;
    if (p.checkable) {
      ++checked_;
      compared_ += 2;
      uint32_t current_want = current_en_ || kCoreRailEn ? e.current : 0;
      if (pkg != e.pkg_power || current != current_want)
        mismatch("package", "interval %" PRIu64 ": PKG_POWER 0x%05x PKG_CURRENT 0x%05x, model 0x%05x and "
                 "0x%05x (rail code %u, dynamic sum 0x%" PRIx64 ", leakage sum 0x%" PRIx64 ")",
                 n, pkg, current, e.pkg_power, current_want, e.vcode, e.dyn_sum, e.leak_sum);
    } else {
      ++unchecked_;
    }

    // Close on the observed results so a disagreement does not repeat
    for (int c = 0; c < n_; ++c) {
      if (e.cores[c].stale) continue;
      sum_known_[c] = p.checkable;
    }
    uint32_t pkg_used = std::min(pkg & MVP_POWER_MASK, kPowerMax);
    model_.commit(e, pkg_used, current & MVP_POWER_MASK, p.config_start);
    next_close_ = n + 1;

    expect("SHORT_AVG", n, short_avg, model_.short_avg());
    expect("LONG_AVG", n, long_avg, model_.long_avg());
    uint64_t energy = static_cast<uint64_t>(energy_hi) << 32 | energy_lo;
    ++compared_;
    if (energy != observed_energy_)
      mismatch("ENERGY", "interval %" PRIu64 ": ENERGY 0x%016" PRIx64 ", sum of PKG_POWER 0x%016" PRIx64,
               n, energy, observed_energy_);
    if (!current_en_ && !kCoreRailEn) expect("PKG_CURRENT removed", n, current, 0);

    // Held set of the next boundary
    held_estimate_.reset();
    if (p.checkable) held_estimate_ = e;
    if (boundaries_.count(n + 1)) apply_boundary(n + 1);
    if (on_close) on_close(n, pkg, current);
    pending_intervals_.erase(pending_intervals_.begin(), pending_intervals_.lower_bound(n));
  }

  // Held set of boundary m from interval m - 1, once that interval is closed
  void apply_boundary(uint64_t m) {
    if (held_applied_ == m) return;
    held_applied_ = m;
    model_.boundary();
    held_valid_ = held_estimate_.has_value();
  }

  // ACT_SUM, DYN_POWER and LEAK_POWER of every core against the held set
  void check_held(uint64_t n) {
    ++held_boundaries_;
    std::vector<std::array<uint32_t, 5>> got(n_);
    for (int c = 0; c < n_; ++c) {
      got[c][0] = read(MVP_CORE_REG(c, MVP_ACT_SUM_LO));
      got[c][1] = read(MVP_CORE_REG(c, MVP_ACT_SUM_HI));
      got[c][2] = read(MVP_CORE_REG(c, MVP_DYN_POWER));
      got[c][3] = read(MVP_CORE_REG(c, MVP_LEAK_POWER));
      got[c][4] = kCoreRailEn ? read(MVP_CORE_REG(c, MVP_CORE_CURRENT)) : 0;
    }
    uint64_t observed_sum = 0;
    for (int c = 0; c < n_; ++c) {
      const CoreEstimate& core = held_estimate_->cores[c];
      bool matched = got[c][0] == static_cast<uint32_t>(core.act_sum) &&
                     got[c][1] == static_cast<uint32_t>(core.act_sum >> 32) && got[c][2] == core.dyn &&
                     got[c][3] == core.leak && got[c][4] == core.current;
      compared_ += kCoreRailEn ? 5 : 4;
      held_compared_ += kCoreRailEn ? 5 : 4;
      observed_sum += kCoreRailEn ? got[c][4] : static_cast<uint64_t>(got[c][2]) + got[c][3];
      if (!matched) {
        mismatch("held set", "boundary of interval %" PRIu64 ", core %d: ACT_SUM 0x%x_%08x DYN_POWER 0x%05x "
                 "LEAK_POWER 0x%05x CURRENT 0x%05x, model 0x%x_%08x 0x%05x 0x%05x 0x%05x (%s, ratio %u, code %u, "
                 "exponent %" PRId64 ")",
                 n, c, got[c][1], got[c][0], got[c][2], got[c][3], got[c][4], static_cast<unsigned>(core.act_sum >> 32),
                 static_cast<uint32_t>(core.act_sum), core.dyn, core.leak, core.current,
                 core.stale ? "stale" : "complete", core.ratio, core.vcode, core.exponent);
      }
    }

    // The package result the per-core registers add up to
    ++compared_;
    uint32_t package = kCoreRailEn ? held_estimate_->current : model_.held().pkg_power;
    if (RefInterval::sat20(observed_sum) != package)
      mismatch("held sum", "boundary of interval %" PRIu64 ": held per-core %s sum to 0x%05x, %s of the interval 0x%05x",
               n, kCoreRailEn ? "CURRENT" : "DYN_POWER and LEAK_POWER", RefInterval::sat20(observed_sum),
               kCoreRailEn ? "PKG_CURRENT" : "PKG_POWER", package);
  }
};

// ============================================================================
// Stimulus helpers
// ============================================================================
bool wait_boot(PowerBench& b) {
  uint64_t limit = b.now() + kBootTimeout;
  while (!b.h.boot_done() && b.now() < limit) b.step();
  if (b.h.boot_done()) return true;
  b.h.fail("resynchronization not complete after %" PRIu64 " cycles", kBootTimeout);
  return false;
}

void force_temps(Harness& h, double low, double high) {
  for (auto& thermal : h.plants().thermals) {
    thermal.forced         = true;
    thermal.forced_celsius = h.plants().uniform_real(low, high);
  }
}

std::array<uint32_t, kEvents> random_weights(Harness& h, uint32_t low, uint32_t high) {
  std::array<uint32_t, kEvents> weights{};
  for (auto& weight : weights) weight = static_cast<uint32_t>(h.plants().uniform(static_cast<int>(low), static_cast<int>(high)));
  return weights;
}

uint32_t window_cfg(unsigned short_shift, unsigned long_shift, uint32_t power_scale) {
  return MVP_FIELD_PUT(MVP_WINDOW_CFG_SHORT_SHIFT, short_shift) |
         MVP_FIELD_PUT(MVP_WINDOW_CFG_LONG_SHIFT, long_shift) |
         MVP_FIELD_PUT(MVP_WINDOW_CFG_POWER_SCALE, power_scale);
}

uint32_t leak_coef(int32_t coef_t, int32_t coef_v) {
  return MVP_FIELD_PUT(MVP_LEAK_COEF_COEF_T, static_cast<uint16_t>(coef_t)) |
         MVP_FIELD_PUT(MVP_LEAK_COEF_COEF_V, static_cast<uint16_t>(coef_v));
}

uint32_t leak_ref(unsigned t0, unsigned v0) {
  return MVP_FIELD_PUT(MVP_LEAK_REF_T0, t0) | MVP_FIELD_PUT(MVP_LEAK_REF_V0, v0);
}

// Limit group at reset, with the power and temperature limits opened so the
// capping loop stays idle
std::array<uint32_t, MVP_LIMIT_WORDS> open_limits() {
  std::array<uint32_t, MVP_LIMIT_WORDS> words = {0x0C800, 0x0AF00, 0x87,       0x19000, 0x00A00, 0x19000,
                                                 0x001F0000, 0x001F0000, 0x01000000, 0x00100, 0x00100, 0x02};
  words[MVP_LIM_SHORT_LIMIT]   = kPowerMax;
  words[MVP_LIM_LONG_LIMIT]    = kPowerMax;
  words[MVP_LIM_THERMAL_LIMIT] = 0xFF;
  words[MVP_LIM_BUDGET_MAX]    = kPowerMax;
  return words;
}

// Package current with leakage only, L0 on every core at the boot point.
// With per-core rails each core draws its own current at the boot core code.
uint32_t leakage_current(const RefInterval& m, uint32_t l0, int cores) {
  if (!kCoreRailEn) return m.current(RefInterval::sat20(static_cast<uint64_t>(l0) * cores), kBootVcode);
  return RefInterval::sat20(static_cast<uint64_t>(m.current_at(l0, kBootCoreVcode)) * cores);
}

void set_snap_mode(Harness& h, int core, SnapMode mode) {
  SnapResponder& snap = h.plants().snaps[core];
  snap.mode        = mode;
  snap.first_delay = -1;
}

// ============================================================================
// Estimator through the registers
// ============================================================================
// Every result register of every interval against the model, over activity
// steps, stale cores, saturated counts and 33-bit sums, first with a
// boundary every interval, then with the default period
MVP_TEST(power_estimator_exact) {
  PowerBench b(h, {});
  if (!b.ready()) return;
  Plants&   p = h.plants();
  const int n = b.cores();
  h.set_watchdog(4'000'000);
  force_temps(h, 35.0, 85.0);

  b.to_quiet();
  b.write(MVP_PERIOD, 0);
  b.write(MVP_LEAK_COEF, leak_coef(0x0900, 0x0180));
  b.write(MVP_LEAK_L0, 0x00300);
  b.write(MVP_WINDOW_CFG, window_cfg(3, 6, 0x0180));
  b.commit_limits(open_limits());
  b.commit_weights(random_weights(h, 1, 0xFFF));
  b.run(6);

  // Activity steps, POWER_SCALE and leakage reference moved in mid-interval
  for (int step = 0; step < 8; ++step) {
    p.set_activity_all(p.uniform_real(0.0, 1.0));
    if (step % 3 == 1) {
      b.run(0);
      while (b.phase() < 300) b.step();
      b.write(MVP_WINDOW_CFG, window_cfg(p.uniform(0, 22), p.uniform(0, 31), p.uniform(0, 0xFFFF)));
      b.write(MVP_LEAK_REF, leak_ref(p.uniform(0x30, 0x70), p.uniform(0x60, 0xC0)));
    }
    b.run(2);
  }

  // Stale cores keep their last complete sum; one never answers in time
  const int late = n > 2 ? n - 1 : 0;  // apart from the silent core
  set_snap_mode(h, 1, SnapMode::kSilent);
  set_snap_mode(h, late, SnapMode::kLate);
  b.run(4);
  p.set_activity_all(0.9);
  b.run(3);
  set_snap_mode(h, 1, SnapMode::kPrompt);
  set_snap_mode(h, late, SnapMode::kPrompt);
  b.run(3);

  // Saturated counts with full weights give sums past 32 bits
  std::array<uint32_t, kEvents> full{};
  full.fill(0xFFF);
  b.commit_weights(full);
  for (int c = 0; c < n; c += 2) set_snap_mode(h, c, SnapMode::kSaturated);
  b.write(MVP_WINDOW_CFG, window_cfg(2, 5, 0xFFFF));
  b.run(6);
  b.write(MVP_WINDOW_CFG, window_cfg(4, 9, 0x0040));
  b.run(3);

  // Window shifts at both ends and past the clamp at 20
  b.write(MVP_WINDOW_CFG, window_cfg(0, 31, 0x0100));
  b.run(3);
  p.set_activity_all(0.1);
  b.write(MVP_WINDOW_CFG, window_cfg(21, 20, 0x0100));
  b.run(3);
  for (int c = 0; c < n; c += 2) set_snap_mode(h, c, SnapMode::kPrompt);
  b.commit_weights(random_weights(h, 0, 0xFFF));
  b.run(3);

  // Default period: the held set changes at every eighth interval
  b.write(MVP_PERIOD, 7);
  for (int step = 0; step < 6; ++step) {
    p.set_activity_all(p.uniform_real(0.0, 1.0));
    if (step == 3) set_snap_mode(h, 0, SnapMode::kSilent);
    if (step == 4) set_snap_mode(h, 0, SnapMode::kPrompt);
    b.run(5);
  }
  b.write(MVP_PERIOD, 2);
  b.run(9);
  b.finish("estimator", 80);
}

// ============================================================================
// Energy counter across a carry into the high half
// ============================================================================
// deposit.vlt marks the window monitor's energy_q public_flat_rw, so it is
// listed in Verilator's scope table and can be written between two edges
uint64_t* energy_register(Harness& h) {
  std::vector<VerilatedVar*>   found;
  const VerilatedScopeNameMap* scopes = h.dut().contextp()->scopeNameMap();
  if (scopes) {
    for (const auto& entry : *scopes) {
      VerilatedVarNameMap* vars = entry.second->varsp();
      if (!vars) continue;
      auto it = vars->find("energy_q");
      if (it != vars->end()) found.push_back(&it->second);
    }
  }
  if (found.size() != 1) {
    h.fail("deposit: %zu energy_q registers found, expected 1; deposit.vlt must be in the build", found.size());
    return nullptr;
  }
  VerilatedVar* var = found.front();
  if (var->vltype() != VLVT_UINT64 || var->entBits() != 64 || var->udims() != 0) {
    h.fail("deposit: energy_q is %u bits of type %d, expected 64 packed bits", var->entBits(),
           static_cast<int>(var->vltype()));
    return nullptr;
  }
  return static_cast<uint64_t*>(var->datap());
}

// Package power with every core's leakage saturated at the boot point:
// 2^20 - 1 on a shared rail, the saturated package current at the boot rail
// code with per-core rails
uint64_t saturated_package() {
  if (!kCoreRailEn) return kPowerMax;
  return RefInterval::rail_power(kPowerMax, kBootRailVcode);
}

// Leakage is driven to saturation on every core (COEF_V at its maximum and
// V0 at zero), so the package power is 2^20 - 1, or its per-core-rail
// counterpart from saturated_package(). Counting from zero would
// take 4,097 intervals per carry, so each of the two carries is reached from
// a value deposited in cycle 100 of an interval. After 200 intervals the
// counter stands 0x1000 below the next high half at the first carry and
// 2^20 - 1 below it at the second, which carries to a low half of zero. A
// read takes three cycles, so at each carry ENERGY_LO and ENERGY_HI pairs
// start every six cycles from 548, offset by one cycle at the second carry,
// and the low-half reads cover cycles 560 and 561.
MVP_TEST(power_energy_carry) {
  PowerBench::Options options;
  options.read_cores = false;
  PowerBench b(h, options);
  if (!b.ready()) return;
  const int      kCarries         = 2;
  const uint64_t kRun             = 200;  // intervals from a deposit to its carry
  const uint64_t kDepositCycle    = 100;
  const uint64_t kStep            = saturated_package();
  const uint64_t kBelow[kCarries] = {0x1000, kStep};
  h.set_watchdog(static_cast<uint64_t>(kCarries * (kRun + 10) + 40) * kInterval);
  force_temps(h, 40.0, 60.0);
  uint64_t* energy_q = energy_register(h);
  if (!energy_q) return;
  // The step holds at the boot rail code only
  if (kCoreRailEn && !wait_boot(b)) return;

  b.to_quiet();
  b.commit_limits(open_limits());
  b.write(MVP_LEAK_REF, leak_ref(0x41, 0));
  b.write(MVP_LEAK_COEF, leak_coef(0, 0x7FFF));
  b.run(1);

  uint64_t                     sum       = 0;
  uint64_t                     offset    = 0;  // deposited value less the model's own sum
  uint64_t                     saturated = 0;
  std::map<uint64_t, uint64_t> energy_after;  // interval, energy after it
  std::set<uint64_t>           lo_cycles;
  auto energy = [&] { return b.model().energy() + offset; };
  b.on_close = [&](uint64_t interval, uint32_t pkg, uint32_t) {
    sum += pkg & MVP_POWER_MASK;
    energy_after[interval] = sum;
    if (pkg == kStep) ++saturated;
  };

  // Deposit after the last interval's results are read, then read it back.
  // The window monitor asserts that the counter holds between updates
  // (a_energy_hold), which a deposit breaks by design, so assertions are off
  // for the one edge that samples it.
  VerilatedContext* context  = h.dut().contextp();
  int               deposits = 0;
  auto deposit = [&](uint64_t value) {
    while (b.phase() != kDepositCycle) b.step();
    *energy_q = value;
    context->assertOn(false);
    h.step();
    context->assertOn(true);
    ++deposits;
    offset = value - b.model().energy();
    sum    = value;
    b.energy_deposited(value);

    ApbResult lo  = h.read(MVP_ENERGY_LO);
    ApbResult hi  = h.read(MVP_ENERGY_HI);
    uint64_t  got = static_cast<uint64_t>(hi.data) << 32 | lo.data;
    if (got != value) h.fail("deposit: ENERGY 0x%016" PRIx64 " right after it, expected 0x%016" PRIx64, got, value);
  };

  uint64_t pairs = 0, carries = 0;
  for (int carry = 0; carry < kCarries; ++carry) {
    uint64_t high = (energy() >> 32) + 1;
    deposit((high << 32) - kRun * kStep - kBelow[carry]);
    const uint64_t deposit_interval = b.interval();

    // Run to the interval whose update carries, predicted from the model
    uint64_t limit = b.interval() + kRun + 10;
    while (b.interval() < limit) {
      uint64_t remaining = (high << 32) - energy();
      if (remaining <= kStep && b.phase() < 540 && b.phase() > kLastRead) break;
      b.step();
    }
    uint64_t remaining = (high << 32) - energy();
    if (remaining > kStep) {
      h.fail("carry %d not reached within the run: 0x%016" PRIx64 " short", carry, remaining);
      break;
    }
    if (b.interval() != deposit_interval + kRun || remaining != kBelow[carry])
      h.fail("carry %d: interval %" PRIu64 " starts 0x%05" PRIx64 " below 0x%016" PRIx64 ", expected interval %" PRIu64
             " and 0x%05" PRIx64 " after %" PRIu64 " intervals at saturation",
             carry, b.interval(), remaining, high << 32, deposit_interval + kRun, kBelow[carry], kRun);

    // Pairs around the update of the carry interval, checked once the
    // interval is closed
    const uint64_t race_interval = b.interval();
    const uint64_t before        = energy();
    const uint64_t first_access  = 548 + static_cast<uint64_t>(carry % 6);
    std::vector<std::pair<uint64_t, uint64_t>> reads;  // cycle of the ENERGY_LO read, pair value
    for (uint64_t start = first_access; start <= 573; start += 6) {
      while (b.phase() + 1 < start) h.step();
      uint64_t  lo_cycle = b.phase() + 1;
      ApbResult lo       = h.read(MVP_ENERGY_LO);
      ApbResult hi       = h.read(MVP_ENERGY_HI);
      reads.emplace_back(lo_cycle, static_cast<uint64_t>(hi.data) << 32 | lo.data);
    }
    b.run(1);
    if (energy_after.count(race_interval) == 0) {
      h.fail("carry interval %" PRIu64 " not closed", race_interval);
      break;
    }
    const uint64_t after = energy_after[race_interval];
    if ((after >> 32) == (before >> 32)) h.fail("interval %" PRIu64 " did not carry", race_interval);
    else ++carries;
    for (const auto& [lo_cycle, got] : reads) {
      uint64_t want = lo_cycle <= kUpdateCycle ? before : after;
      ++pairs;
      lo_cycles.insert(lo_cycle);
      if (got != want)
        b.mismatch("ENERGY pair", "carry interval %" PRIu64 ", ENERGY_LO read in cycle %" PRIu64
                   ": pair 0x%016" PRIx64 ", expected 0x%016" PRIx64, race_interval, lo_cycle, got, want);
    }
  }

  b.run(2);
  h.info("energy: %" PRIu64 " intervals at saturation, %" PRIu64 " carries into ENERGY_HI, %" PRIu64
         " read pairs around the update, energy 0x%016" PRIx64,
         saturated, carries, pairs, energy());
  h.info("energy: %d deposits, assertions off for the edge after each", deposits);
  if (carries != static_cast<uint64_t>(kCarries)) h.fail("%" PRIu64 " carries reached, %d intended", carries, kCarries);
  if (!lo_cycles.count(kUpdateCycle) || !lo_cycles.count(kUpdateCycle + 1))
    h.fail("no ENERGY_LO read in cycle %" PRIu64 " or %" PRIu64 " of a carry interval", kUpdateCycle,
           kUpdateCycle + 1);
  b.finish("energy", kCarries * kRun);
}

// ============================================================================
// Peak-current throttle
// ============================================================================
// Leakage only (every weight zero, both coefficients zero), so the package
// power is NUM_CORES x L0 and the current follows L0 exactly. The limit
// sits on one L0 step and the release point on another, so the run shows
// the compare at the limit, above it, in the band, at the release point and
// below it.
MVP_TEST(power_current_throttle) {
  PowerBench::Options options;
  options.check_throttle = h.build().current_limit_en;
  PowerBench b(h, options);
  if (!b.ready()) return;
  const int n = b.cores();
  h.set_watchdog(2'000'000);
  force_temps(h, 40.0, 60.0);
  if (!wait_boot(b)) return;

  // Current of each L0 at the boot rail code
  RefInterval& m = b.model();
  auto current_of = [&](uint32_t l0) { return leakage_current(m, l0, n); };
  const bool     limit_en   = h.build().current_limit_en;
  const uint32_t l0_peak    = 0x3000 / static_cast<uint32_t>(n);
  const uint32_t l0_release = l0_peak - l0_peak / 8;
  const uint32_t l0_above   = l0_peak + 1;
  const uint32_t l0_band    = (l0_peak + l0_release) / 2;
  const uint32_t l0_under   = l0_release - 1;
  const uint32_t l0_below   = l0_release - l0_release / 8;
  const uint32_t peak       = limit_en ? current_of(l0_peak) : 0;
  const uint32_t release    = limit_en ? current_of(l0_release) : 0;
  if (limit_en) {
    uint32_t band = current_of(l0_band);
    if (!(current_of(l0_above) > peak && band > release && band < peak && current_of(l0_under) < release)) {
      h.fail("L0 steps do not bracket the limit 0x%05x and release point 0x%05x", peak, release);
      return;
    }
  }

  std::array<uint32_t, MVP_LIMIT_WORDS> limits = open_limits();
  limits[MVP_LIM_PEAK_CURRENT] = peak;
  limits[MVP_LIM_CURRENT_HYST] = peak - release;
  const unsigned level = 5;
  uint32_t throttle_cfg = MVP_FIELD_PUT(MVP_THROTTLE_CFG_DWELL, 0x10);
#ifdef MVP_THROTTLE_CFG_CURRENT_LEVEL_MASK
  throttle_cfg |= MVP_FIELD_PUT(MVP_THROTTLE_CFG_CURRENT_LEVEL, level);
#endif

  b.to_quiet();
  std::array<uint32_t, kEvents> zero{};
  b.commit_weights(zero);
  b.commit_limits(limits);
  b.write(MVP_THROTTLE_CFG, throttle_cfg);
  b.write(MVP_LEAK_COEF, 0);
  b.write(MVP_LEAK_L0, l0_below);
  b.settle_commits();
  b.run(2);
  if (!h.build().current_limit_en) {
    // Removed feature: writes ignored, reads zero, no current throttle
    b.to_quiet();
    h.write(MVP_IRQ_EN, MVP_ST_ALL_MASK);
    // With per-core rails the package current stays, because package power
    // is formed from it
    std::vector<uint32_t> removed = {MVP_LIMIT_SHADOW(MVP_LIM_PEAK_CURRENT), MVP_LIMIT_SHADOW(MVP_LIM_CURRENT_HYST),
                                     MVP_LIMIT_ACTIVE(MVP_LIM_PEAK_CURRENT), MVP_LIMIT_ACTIVE(MVP_LIM_CURRENT_HYST)};
    if (!kCoreRailEn) removed.push_back(MVP_PKG_CURRENT);
    for (int c = 0; c < n; ++c) removed.push_back(MVP_CORE_REG(c, MVP_RES_CURRENT));
    for (uint32_t l0 : {l0_above, kPowerMax, l0_band}) {
      b.to_quiet();
      b.write(MVP_LEAK_L0, l0);
      b.run(3);
      for (uint32_t addr : removed) {
        ApbResult r = h.read(addr);
        if (r.data != 0 || r.slverr) h.fail("0x%03x of the removed current limit reads 0x%08x (pslverr %d)", addr, r.data, r.slverr);
      }
      uint32_t status = h.read(MVP_STATUS).data;
      uint32_t irq_en = h.read(MVP_IRQ_EN).data;
      uint32_t config = h.read(MVP_THROTTLE_CFG).data;
      if (config != MVP_FIELD_PUT(MVP_THROTTLE_CFG_DWELL, 0x10))
        h.fail("THROTTLE_CFG reads 0x%08x after 0x%08x was written, CURRENT_LEVEL is removed", config, throttle_cfg);
      uint32_t cap    = h.read(MVP_CAP_STATUS).data;
      if (status & MVP_ST_CURRENT) h.fail("STATUS.CURRENT set without the current limit");
      if (irq_en & MVP_ST_CURRENT) h.fail("IRQ_EN.CURRENT holds a write without the current limit");
      if (cap & MVP_CAP_STATUS_CURRENT_THROTTLE_MASK) h.fail("CAP_STATUS.CURRENT_THROTTLE set without the current limit");
      for (int c = 0; c < n; ++c) {
        uint32_t cause = MVP_FIELD_GET(h.read(MVP_CORE_REG(c, MVP_THROTTLE_STATUS)).data, MVP_THROTTLE_STATUS_CAUSE);
        if (cause == 2) h.fail("core %d: THROTTLE_STATUS.CAUSE is current without the current limit", c);
      }
    }
    uint64_t end = b.now() + 4 * kInterval;
    while (b.now() < end) {
      b.step();
      for (int c = 0; c < n; ++c) {
        if (h.throttle(c) != 0) {
          h.fail("core %d: throttle_o %u without the current limit", c, h.throttle(c));
          end = 0;
          break;
        }
      }
    }
    b.finish("current throttle removed", 10);
    return;
  }

  if (!kCurrentLevelKnown)
    h.fail("THROTTLE_CFG.CURRENT_LEVEL has no position in sw/mvp_pcu_regs.h; level %u cannot be set, "
           "the timing is checked with the level seen", level);
  h.info("limit 0x%05x, release below 0x%05x, L0 steps: at limit 0x%x, above 0x%x, band 0x%x, at release "
         "0x%x, under 0x%x, below 0x%x", peak, release, l0_peak, l0_above, l0_band, l0_release, l0_under, l0_below);

  // Each step holds for three intervals; the expected state after it
  struct Step {
    uint32_t    l0;
    bool        on;
    const char* what;
  };
  const std::vector<Step> steps = {
      {l0_peak, false, "at the limit"},      {l0_above, true, "above the limit"},
      {l0_band, true, "in the band"},        {l0_release, true, "at the release point"},
      {l0_under, false, "just below release"}, {l0_band, false, "in the band from below"},
      {l0_above, true, "above again"},       {l0_below, false, "well below"},
  };
  uint32_t status_seen = 0;
  int      onsets      = 0;
  bool     was_on      = false;
  for (const Step& step : steps) {
    b.to_quiet();
    b.write(MVP_LEAK_L0, step.l0);
    b.run(3);
    if (m.throttle_on() != step.on)
      h.fail("step %s: model state %d, intended %d", step.what, m.throttle_on(), step.on);
    if (m.throttle_on() && !was_on) ++onsets;
    was_on = m.throttle_on();

    // Status in the quiet phase, after the update of the interval
    uint32_t cap    = h.read(MVP_CAP_STATUS).data;
    uint32_t status = h.read(MVP_STATUS).data;
    uint32_t cause  = MVP_FIELD_GET(h.read(MVP_CORE_REG(n - 1, MVP_THROTTLE_STATUS)).data, MVP_THROTTLE_STATUS_CAUSE);
    bool     cap_bit = (cap & MVP_CAP_STATUS_CURRENT_THROTTLE_MASK) != 0;
    if (cap_bit != m.throttle_on())
      h.fail("step %s: CAP_STATUS.CURRENT_THROTTLE %d, expected %d", step.what, cap_bit, m.throttle_on());
    if (MVP_FIELD_GET(cap, MVP_CAP_STATUS_CAP_LEVEL) != 0)
      h.fail("step %s: cap throttle level %u with every limit open", step.what,
             MVP_FIELD_GET(cap, MVP_CAP_STATUS_CAP_LEVEL));
    if ((cause == 2) != m.throttle_on())
      h.fail("step %s: THROTTLE_STATUS.CAUSE %u with the current throttle %s", step.what, cause,
             m.throttle_on() ? "on" : "off");
    bool expect_status = onsets > 0;
    if (((status & MVP_ST_CURRENT) != 0) != expect_status)
      h.fail("step %s: STATUS.CURRENT %d, expected %d", step.what, (status & MVP_ST_CURRENT) != 0, expect_status);
    if (status & MVP_ST_CURRENT) {
      status_seen |= MVP_ST_CURRENT;
      h.write(MVP_STATUS, MVP_ST_CURRENT);
      onsets = 0;
    }
  }
  if (!status_seen) h.fail("STATUS.CURRENT never set");
  if (b.throttle_unknown() != 0)
    h.fail("%" PRIu64 " intervals with the throttle state not predicted", b.throttle_unknown());
  b.finish("current throttle", 20);
}

// ============================================================================
// Package current at rail code 0
// ============================================================================
// A V/F group with GUARD 0 and CODE 0 up to RATIO_MIN lets the rail go to
// code 0 with every core at RATIO_MIN. The current of every interval sampled
// at code 0 must read 2^20 - 1, which also turns the peak-current throttle
// on. The minimal build reads zero and never throttles. With per-core rails
// the core codes go to 0 and the rail to HEADROOM, and every core's current
// reads 2^20 - 1.
MVP_TEST(power_current_rail_zero) {
  PowerBench::Options options;
  options.check_throttle = h.build().current_limit_en;
  PowerBench b(h, options);
  if (!b.ready()) return;
  Plants&        p        = h.plants();
  const int      n        = b.cores();
  const bool     limit_en = h.build().current_limit_en;
  const unsigned level    = 5;
  const unsigned ratio_min = kBootRatio;
  h.set_watchdog(2'000'000);
  force_temps(h, 40.0, 60.0);
  if (!wait_boot(b)) return;

  // Intervals whose cycle 0 has the rail acknowledged at code 0, from the
  // regulator plant, with five cycles of margin either side
  struct RailWatch {
    uint64_t           last_off = 0;
    std::set<uint64_t> zero;
    bool               throttled = false;
  };
  auto watch = std::make_shared<RailWatch>();
  h.add_cycle_observer([watch, n, limit_en](Harness& hh, const PortCycle& ports) {
    if (ports.in_reset) {
      watch->last_off = ports.cycle;
      return;
    }
    const Regulator& regulator = hh.plants().regulator;
    if (!kCoreRailEn && (regulator.present != 0 || !regulator.idle() || hh.rail_req())) watch->last_off = ports.cycle;
    for (int c = 0; kCoreRailEn && c < n; ++c) {
      const Regulator& own = hh.plants().core_regs[c];
      if (own.present != 0 || !own.idle() || rail_ports::vreq(hh, c)) watch->last_off = ports.cycle;
    }
    if (ports.cycle % kInterval == 5 && watch->last_off + 10 < ports.cycle) watch->zero.insert(ports.cycle / kInterval);
    if (!limit_en) {
      for (int c = 0; c < n; ++c) watch->throttled = watch->throttled || hh.throttle(c) != 0;
    }
  });

  // Package results of every closed interval
  std::map<uint64_t, std::pair<uint32_t, uint32_t>> closed;
  b.on_close = [&closed](uint64_t interval, uint32_t pkg, uint32_t current) { closed[interval] = {pkg, current}; };

  // Boundary every interval, voltage term, current throttle level
  b.to_quiet();
  b.write(MVP_PERIOD, 0);
  b.write(MVP_LEAK_COEF, leak_coef(0, 0x0200));
  uint32_t throttle_cfg = MVP_FIELD_PUT(MVP_THROTTLE_CFG_DWELL, 0x10);
#ifdef MVP_THROTTLE_CFG_CURRENT_LEVEL_MASK
  throttle_cfg |= MVP_FIELD_PUT(MVP_THROTTLE_CFG_CURRENT_LEVEL, level);
#endif
  b.write(MVP_THROTTLE_CFG, throttle_cfg);
  for (int c = 0; c < n; ++c)
    b.write(MVP_CORE_REG(c, MVP_CORE_REQ), MVP_FIELD_PUT(MVP_CORE_REQ_RATIO, ratio_min) |
                                               MVP_FIELD_PUT(MVP_CORE_REQ_FLOOR, ratio_min) |
                                               MVP_FIELD_PUT(MVP_CORE_REQ_WEIGHT, 1));

  // Code 0 up to RATIO_MIN, reset codes above it, GUARD 0. With per-core
  // rails the core codes go to 0 and the rail to HEADROOM.
  std::array<uint8_t, 64> codes{};
  for (unsigned r = 0; r < 64; ++r) codes[r] = r <= ratio_min ? 0 : static_cast<uint8_t>(100 + 2 * r);
  const unsigned headroom = kCoreRailEn ? kHeadroomReset : 0;
  const uint32_t cfg = MVP_FIELD_PUT(MVP_VF_CFG_GUARD, 0) | MVP_FIELD_PUT(MVP_VF_CFG_VMAX, 240) |
                       MVP_FIELD_PUT(MVP_VF_CFG_RATIO_MIN, ratio_min) | MVP_FIELD_PUT(MVP_VF_CFG_HEADROOM, headroom);
  if (!h.model().vf_commit_ok(codes, 0, 240, ratio_min, headroom))
    h.fail("model refuses the group with code 0 up to RATIO_MIN");
  b.to_quiet();
  for (unsigned w = 0; w < MVP_VF_WORDS; ++w) {
    uint32_t word = 0;
    for (unsigned k = 0; k < 4; ++k) word |= static_cast<uint32_t>(codes[4 * w + k]) << MVP_VF_CODE_SHIFT(k);
    b.write(MVP_VF_SHADOW(w), word);
  }
  b.write(MVP_VF_CFG_SHADOW, cfg);
  b.write(MVP_COMMIT, MVP_COMMIT_VF_MASK);
  uint32_t commit = h.read(MVP_COMMIT).data;
  uint32_t status = h.read(MVP_STATUS).data;
  if (!(commit & MVP_COMMIT_VF_MASK)) h.fail("commit of the group with code 0 up to RATIO_MIN not pending");
  if (status & MVP_ST_VF_TABLE_ERR) h.fail("STATUS.VF_TABLE_ERR set by the group with code 0 up to RATIO_MIN");

  // Adoption, then the rail goes down to code 0
  bool adopted = false;
  for (int k = 0; k < 8 && !adopted; ++k) {
    b.run(1);
    adopted = !(h.read(MVP_COMMIT).data & MVP_COMMIT_VF_MASK);
  }
  if (!adopted) return h.fail("V/F group not adopted within eight intervals");
  if (h.read(MVP_VF_CFG_ACTIVE).data != cfg) h.fail("VF_CFG_ACTIVE 0x%08x after adoption", h.read(MVP_VF_CFG_ACTIVE).data);
  b.run(6);

  // Rail and per-core results at code 0
  uint32_t rail = h.read(MVP_RAIL_STATUS).data;
  if (MVP_FIELD_GET(rail, MVP_RAIL_STATUS_ACK_CODE) != headroom ||
      MVP_FIELD_GET(rail, MVP_RAIL_STATUS_TARGET_CODE) != headroom || (rail & MVP_RAIL_STATUS_PENDING_MASK))
    h.fail("RAIL_STATUS 0x%08x, the rail was meant to rest at code %u", rail, headroom);
  for (int c = 0; c < n; ++c) {
    uint32_t dyn = h.read(MVP_CORE_REG(c, MVP_DYN_POWER)).data;
    if (dyn != 0) h.fail("core %d: DYN_POWER 0x%05x at code 0", c, dyn);
    if (!kCoreRailEn) continue;
    uint32_t vreg    = h.read(MVP_CORE_REG(c, MVP_VREG_STATUS)).data;
    uint32_t current = h.read(MVP_CORE_REG(c, MVP_CORE_CURRENT)).data;
    if (MVP_FIELD_GET(vreg, MVP_VREG_STATUS_ACK_CODE) != 0)
      h.fail("core %d: VREG_STATUS 0x%08x, the core code was meant to rest at 0", c, vreg);
    if (current != kPowerMax) h.fail("core %d: CURRENT 0x%05x at core code 0, expected 0x%05x", c, current, kPowerMax);
  }
  uint32_t cap = h.read(MVP_CAP_STATUS).data;
  status       = h.read(MVP_STATUS).data;
  bool cap_bit = (cap & MVP_CAP_STATUS_CURRENT_THROTTLE_MASK) != 0;
  if (cap_bit != limit_en) h.fail("CAP_STATUS.CURRENT_THROTTLE %d at code 0, expected %d", cap_bit, limit_en);
  if (((status & MVP_ST_CURRENT) != 0) != limit_en)
    h.fail("STATUS.CURRENT %d at code 0, expected %d", (status & MVP_ST_CURRENT) != 0, limit_en);
  for (int c = 0; c < n; ++c) {
    uint32_t cause = MVP_FIELD_GET(h.read(MVP_CORE_REG(c, MVP_THROTTLE_STATUS)).data, MVP_THROTTLE_STATUS_CAUSE);
    if ((cause == 2) != limit_en) h.fail("core %d: THROTTLE_STATUS.CAUSE %u at code 0", c, cause);
  }

  // Every interval closed at code 0 against the datasheet's current
  const uint32_t want_current = limit_en || kCoreRailEn ? kPowerMax : 0;
  int            at_zero      = 0;
  for (const auto& [interval, result] : closed) {
    if (!watch->zero.count(interval)) continue;
    ++at_zero;
    uint32_t model_current = kCoreRailEn ? b.model().current_at(result.first, 0) : b.model().current(result.first, 0);
    if (model_current != want_current)
      h.fail("interval %" PRIu64 ": model current 0x%05x at code 0, datasheet 0x%05x", interval, model_current,
             want_current);
    if (result.second != want_current)
      h.fail("interval %" PRIu64 ": PKG_CURRENT 0x%05x at code 0 (PKG_POWER 0x%05x), expected 0x%05x", interval,
             result.second, result.first, want_current);
  }
  h.info("%d intervals closed at code 0, PKG_CURRENT expected 0x%05x", at_zero, want_current);
  if (at_zero < 4) h.fail("%d intervals closed at code 0, at least 4 needed", at_zero);

  // Rail back above code 0
  for (int c = 0; c < n; ++c)
    b.write(MVP_CORE_REG(c, MVP_CORE_REQ), MVP_FIELD_PUT(MVP_CORE_REQ_RATIO, 20) |
                                               MVP_FIELD_PUT(MVP_CORE_REQ_FLOOR, ratio_min) |
                                               MVP_FIELD_PUT(MVP_CORE_REQ_WEIGHT, 1));
  p.set_activity_all(0.5);
  b.run(4);
  cap     = h.read(MVP_CAP_STATUS).data;
  cap_bit = (cap & MVP_CAP_STATUS_CURRENT_THROTTLE_MASK) != 0;
  if (cap_bit != b.model().throttle_on())
    h.fail("CAP_STATUS.CURRENT_THROTTLE %d after the rail left code 0, model %d", cap_bit, b.model().throttle_on());
  if (watch->throttled) h.fail("throttle_o raised without the current limit");
  b.finish("rail code zero", 10);
}

// ============================================================================
// Acknowledges next to cycle 0
// ============================================================================
uint32_t core_request(unsigned ratio) {
  return MVP_FIELD_PUT(MVP_CORE_REQ_RATIO, ratio) | MVP_FIELD_PUT(MVP_CORE_REQ_FLOOR, kBootRatio) |
         MVP_FIELD_PUT(MVP_CORE_REQ_WEIGHT, 1);
}

enum class AckPort { kRail, kRatio, kCore };

// Rising edges of the rail acknowledge and of core 0's ratio and core
// regulator acknowledges, each with the request as it was in the same cycle
struct AckEdges {
  bool     rail_req       = false;
  bool     rail_prev      = false;
  bool     ratio_req      = false;
  bool     ratio_prev     = false;
  bool     core_req       = false;
  bool     core_prev      = false;
  uint64_t rail_rise      = UINT64_MAX;
  bool     rail_with_req  = false;
  uint64_t ratio_rise     = UINT64_MAX;
  bool     ratio_with_req = false;
  uint64_t core_rise      = UINT64_MAX;
  bool     core_with_req  = false;
};

std::shared_ptr<AckEdges> watch_acks(Harness& h) {
  auto edges = std::make_shared<AckEdges>();
  h.add_cycle_observer([edges](Harness& hh, const PortCycle& ports) {
    bool rail_ack  = !ports.in_reset && hh.rail_ack();
    bool ratio_ack = !ports.in_reset && hh.ratio_ack(0);
    if (rail_ack && !edges->rail_prev) {
      edges->rail_rise     = ports.cycle;
      edges->rail_with_req = edges->rail_req;
    }
    if (ratio_ack && !edges->ratio_prev) {
      edges->ratio_rise     = ports.cycle;
      edges->ratio_with_req = edges->ratio_req;
    }
    edges->rail_prev  = rail_ack;
    edges->ratio_prev = ratio_ack;
    edges->rail_req   = hh.rail_req();
    edges->ratio_req  = hh.ratio_req(0);
    if (!kCoreRailEn) return;
    bool core_ack = !ports.in_reset && rail_ports::vack(hh, 0);
    if (core_ack && !edges->core_prev) {
      edges->core_rise     = ports.cycle;
      edges->core_with_req = edges->core_req;
    }
    edges->core_prev = core_ack;
    edges->core_req  = rail_ports::vreq(hh, 0);
  });
  return edges;
}

// Core 0 moves between two ratios with its rail, ratio or core regulator
// acknowledge held off, and the acknowledge comes in cycle 574, 0 or 1 next
// to the start of interval m. Interval m uses the new code only when the
// acknowledge came in cycle 574, and interval m + 1 always. The test fails
// when the other point would give the same package power, because the check
// would then show nothing. ACK_CODE or ACK_RATIO is read in the cycle of the
// acknowledge (old value) or in the cycle after (new value).
void ack_at_interval_start(Harness& h, AckPort port) {
  PowerBench b(h, {});
  if (!b.ready()) return;
  Plants&    p    = h.plants();
  const bool rail = port == AckPort::kRail;
  const bool core = port == AckPort::kCore;
  // Regulator whose acknowledge is placed: the rail's or core 0's own
  Regulator& regulator = core ? static_cast<Regulator&>(p.core_regs.at(0)) : p.regulator;
  h.set_watchdog(2'000'000);
  force_temps(h, 40.0, 70.0);
  if (!wait_boot(b)) return;
  auto edges = watch_acks(h);

  // Fast regulator slew so a held request is settled long before cycle 574
  p.regulator.slew_codes  = 4;
  p.regulator.slew_cycles = 1;
  regulator.slew_codes    = 4;
  regulator.slew_cycles   = 1;

  b.to_quiet();
  b.write(MVP_PERIOD, 0);
  b.write(MVP_LEAK_COEF, leak_coef(0x0400, 0x0C00));
  b.write(MVP_LEAK_L0, 0x00600);
  b.commit_limits(open_limits());
  b.commit_weights(random_weights(h, 0x100, 0xFFF));
  p.set_activity_all(0.6);

  // Rail test: core 0 alone moves the rail. Ratio test: core 1 holds the
  // rail at the need of ratio 40, so core 0 moves without a rail change.
  const unsigned low  = 12;
  const unsigned high = rail || core ? 40 : 30;
  if (!rail) b.write(MVP_CORE_REG(1, MVP_CORE_REQ), core_request(40));
  b.write(MVP_CORE_REG(0, MVP_CORE_REQ), core_request(high));
  b.run(3);

  struct Case {
    int      offset;
    unsigned target;
  };
  const std::vector<Case> cases = {{-1, low}, {-1, high}, {0, low}, {0, high}, {1, low}, {1, high}};
  const char* field = rail || core ? "ACK_CODE" : "ACK_RATIO";
  const char* what  = rail ? "rail" : core ? "core regulator" : "ratio";
  auto status_field = [&](uint32_t data) -> unsigned {
    if (rail) return MVP_FIELD_GET(data, MVP_RAIL_STATUS_ACK_CODE);
    if (core) return MVP_FIELD_GET(data, MVP_VREG_STATUS_ACK_CODE);
    return MVP_FIELD_GET(data, MVP_DVFS_STATUS_ACK_RATIO);
  };
  int         round = 0;
  for (const Case& one : cases) {
    const bool read_after = round++ % 2 == 1;

    // Request in mid-interval, after the bench's reads, with the acknowledge held off
    b.to_quiet();
    while (b.phase() < 260 || b.phase() > 500) b.step();
    const uint32_t status_addr = rail   ? MVP_RAIL_STATUS
                                 : core ? MVP_CORE_REG(0, MVP_VREG_STATUS)
                                        : MVP_CORE_REG(0, MVP_DVFS_STATUS);
    const unsigned old_value   = status_field(h.read(status_addr).data);
    if (rail || core) regulator.mode = AckMode::kNever;
    else p.clocks[0].mode = AckMode::kNever;
    b.write(MVP_CORE_REG(0, MVP_CORE_REQ), core_request(one.target));
    auto held = [&]() {
      if (rail) return h.rail_req() && regulator.busy && regulator.present == regulator.target;
      if (core) return rail_ports::vreq(h, 0) && regulator.busy && regulator.present == regulator.target;
      return h.ratio_req(0) && p.clocks[0].busy;
    };
    while (!held() && b.phase() < 540) b.step();
    if (!held()) {
      h.fail("offset %d: %s request for ratio %u not up and held by cycle 540", one.offset, what, one.target);
      regulator.mode   = AckMode::kNormal;
      p.clocks[0].mode = AckMode::kNormal;
      continue;
    }
    const unsigned new_value = rail ? h.rail_vcode() : core ? rail_ports::vcode(h, 0) : h.ratio(0);
    if (new_value == old_value) h.fail("offset %d: %s request at %u, already acknowledged", one.offset, field, new_value);

    // Acknowledge in cycle 574, 0 or 1 next to the start of interval m
    const uint64_t m         = b.interval() + 1;
    const uint64_t ack_cycle = m * kInterval + static_cast<uint64_t>(static_cast<int64_t>(one.offset));
    while (b.now() + 1 < ack_cycle) h.step();
    if (!read_after) h.apb_begin(false, status_addr, 0, 0);
    h.step();
    if (rail || core) {
      regulator.ack_delay_min = 0;
      regulator.ack_delay_max = 0;
      regulator.mode          = AckMode::kNormal;
    } else {
      p.clocks[0].latency_min = 0;
      p.clocks[0].latency_max = 0;
      p.clocks[0].mode        = AckMode::kNormal;
    }
    if (read_after) h.apb_begin(false, status_addr, 0, 0);
    while (h.apb_busy()) h.step();
    regulator.ack_delay_min = 1;
    regulator.ack_delay_max = 3;
    p.clocks[0].latency_min = 2;
    p.clocks[0].latency_max = 8;

    const uint64_t rise     = rail ? edges->rail_rise : core ? edges->core_rise : edges->ratio_rise;
    const bool     with_req = rail ? edges->rail_with_req : core ? edges->core_with_req : edges->ratio_with_req;
    if (rise != ack_cycle || !with_req)
      h.fail("offset %d: acknowledge first high in cycle %" PRIu64 " (request %s), aimed at %" PRIu64, one.offset,
             rise, with_req ? "high" : "low", ack_cycle);
    const unsigned read_value = status_field(h.apb_last().data);
    const unsigned want_read  = read_after ? new_value : old_value;
    if (read_value != want_read)
      h.fail("offset %d: %s reads %u in cycle %" PRIu64 ", the acknowledge first high in cycle %" PRIu64
             ", expected %u", one.offset, field, read_value, ack_cycle + (read_after ? 1 : 0), ack_cycle, want_read);

    // Intervals m and m + 1 closed and checked by the bench
    b.run(1);
    auto at_m    = b.view(m);
    auto after_m = b.view(m + 1);
    if (!at_m || !after_m || !at_m->checkable || !after_m->checkable) {
      h.fail("offset %d: intervals %" PRIu64 " and %" PRIu64 " not both predicted and checkable", one.offset, m, m + 1);
      continue;
    }
    auto value_of = [&](const OperatingPoint& point) {
      return rail ? point.vcode : core ? point.core_vcode[0] : point.ratio[0];
    };
    const unsigned want_m = one.offset < 0 ? new_value : old_value;
    if (value_of(at_m->point) != want_m || value_of(after_m->point) != new_value)
      h.fail("offset %d: model takes %s %u for interval %" PRIu64 " and %u for the next, the datasheet %u and %u",
             one.offset, field, value_of(at_m->point), m, value_of(after_m->point), want_m, new_value);

    // The other point must change the results the bench compared
    OperatingPoint other = at_m->point;
    unsigned       swap  = one.offset < 0 ? old_value : new_value;
    if (rail) other.vcode = swap;
    else if (core) other.core_vcode[0] = swap;
    else other.ratio[0] = swap;
    auto alternative = b.estimate_at(m, other);
    // With per-core rails the rail code reaches the package power only
    bool core_point = !rail || !kCoreRailEn;
    bool code_point = rail || core;
    bool differs    = alternative && alternative->pkg_power != at_m->estimate.pkg_power;
    if (differs && core_point) differs = alternative->cores[0].dyn != at_m->estimate.cores[0].dyn;
    if (differs && core_point && code_point) differs = alternative->cores[0].leak != at_m->estimate.cores[0].leak;
    if (!differs)
      h.fail("offset %d: interval %" PRIu64 " gives the same results at %s %u and %u, so the check shows nothing",
             one.offset, m, field, old_value, new_value);
    h.info("acknowledge in cycle %" PRIu64 " of interval %" PRIu64 ": %s %u to %u, interval %" PRIu64
           " at %u with PKG_POWER 0x%05x (0x%05x at %u)",
           ack_cycle % kInterval, ack_cycle / kInterval, field, old_value, new_value, m, value_of(at_m->point),
           at_m->estimate.pkg_power, alternative ? alternative->pkg_power : 0, value_of(other));
  }
  b.run(1);
  b.finish(rail ? "rail acknowledge at cycle 0" : core ? "core regulator acknowledge at cycle 0" : "ratio acknowledge at cycle 0",
           20);
}

MVP_TEST(power_rail_ack_cycle_zero) { ack_at_interval_start(h, AckPort::kRail); }

MVP_TEST(power_ratio_ack_cycle_zero) { ack_at_interval_start(h, AckPort::kRatio); }

#if MVP_CORE_RAIL_EN
MVP_TEST(power_core_ack_cycle_zero) { ack_at_interval_start(h, AckPort::kCore); }
#endif

// ============================================================================
// Current throttle level at reset
// ============================================================================
// THROTTLE_CFG is never written, so the current throttle requests its reset
// CURRENT_LEVEL of 4. Leakage alone sets the current, with L0 stepped above
// the limit and below the release point. The minimal build has no current
// throttle, and CURRENT_LEVEL reads zero there.
MVP_TEST(power_current_level_reset) {
  PowerBench::Options options;
  options.check_throttle = h.build().current_limit_en;
  PowerBench b(h, options);
  if (!b.ready()) return;
  const int  n        = b.cores();
  const bool limit_en = h.build().current_limit_en;
  h.set_watchdog(2'000'000);
  force_temps(h, 40.0, 60.0);
  if (!wait_boot(b)) return;

  // The test relies on THROTTLE_CFG keeping its reset value
  auto config_writes = std::make_shared<int>(0);
  h.add_apb_observer([config_writes](Harness&, const ApbTransfer& t) {
    if (t.write && (t.addr & 0xFFFu) == MVP_THROTTLE_CFG) ++*config_writes;
  });
  auto throttled = std::make_shared<uint64_t>(0);
  h.add_cycle_observer([throttled, n](Harness& hh, const PortCycle& ports) {
    if (ports.in_reset) return;
    for (int c = 0; c < n; ++c) {
      if (hh.throttle(c) != 0) ++*throttled;
    }
  });

  RefInterval& m = b.model();
  auto current_of = [&](uint32_t l0) { return leakage_current(m, l0, n); };
  const uint32_t l0_peak  = 0x3000 / static_cast<uint32_t>(n);
  const uint32_t l0_above = l0_peak + l0_peak / 4;
  const uint32_t l0_below = l0_peak - l0_peak / 4;
  const uint32_t peak     = limit_en ? current_of(l0_peak) : 0x19000;
  std::array<uint32_t, MVP_LIMIT_WORDS> limits = open_limits();
  limits[MVP_LIM_PEAK_CURRENT] = peak;
  limits[MVP_LIM_CURRENT_HYST] = peak / 8;
  if (limit_en && !(current_of(l0_above) > peak && current_of(l0_below) < peak - peak / 8))
    return h.fail("L0 steps do not bracket the limit 0x%05x and its release point", peak);

  b.to_quiet();
  std::array<uint32_t, kEvents> zero{};
  b.commit_weights(zero);
  b.commit_limits(limits);
  b.write(MVP_LEAK_COEF, 0);
  b.write(MVP_LEAK_L0, l0_below);
  b.settle_commits();
  b.run(2);

  const uint32_t want_config = limit_en ? MVP_THROTTLE_CFG_RESET : MVP_THROTTLE_CFG_RESET & MVP_THROTTLE_CFG_DWELL_MASK;
  const uint32_t config      = h.read(MVP_THROTTLE_CFG).data;
  if (config != want_config) h.fail("THROTTLE_CFG reads 0x%08x at reset, expected 0x%08x", config, want_config);

  int on_steps = 0;
  for (int step = 0; step < 4; ++step) {
    const bool above = step % 2 == 0;
    const bool on    = limit_en && above;
    b.to_quiet();
    b.write(MVP_LEAK_L0, above ? l0_above : l0_below);
    b.run(3);
    if (m.throttle_on() != on) h.fail("step %d: model throttle %d, intended %d", step, m.throttle_on(), on);
    on_steps += on ? 1 : 0;

    // Quiet phase after the third update of the step
    const unsigned want_level = on ? kLevelReset : 0;
    const unsigned want_cause = on ? 2 : 0;
    const uint32_t cap        = h.read(MVP_CAP_STATUS).data;
    const uint32_t status     = h.read(MVP_STATUS).data;
    if (((cap & MVP_CAP_STATUS_CURRENT_THROTTLE_MASK) != 0) != on)
      h.fail("step %d: CAP_STATUS 0x%08x, CURRENT_THROTTLE expected %d", step, cap, on);
    if (((status & MVP_ST_CURRENT) != 0) != on)
      h.fail("step %d: STATUS 0x%03x, CURRENT expected %d", step, status, on);
    if (status & MVP_ST_CURRENT) h.write(MVP_STATUS, MVP_ST_CURRENT);
    for (int c = 0; c < n; ++c) {
      const uint32_t value = h.read(MVP_CORE_REG(c, MVP_THROTTLE_STATUS)).data;
      const unsigned level = MVP_FIELD_GET(value, MVP_THROTTLE_STATUS_LEVEL);
      const unsigned cause = MVP_FIELD_GET(value, MVP_THROTTLE_STATUS_CAUSE);
      if (level != want_level || cause != want_cause)
        h.fail("step %d, core %d: THROTTLE_STATUS LEVEL %u CAUSE %u, expected %u and %u", step, c, level, cause,
               want_level, want_cause);
    }
  }

  if (*config_writes != 0) h.fail("THROTTLE_CFG written %d times in a test of its reset value", *config_writes);
  if (limit_en && on_steps != 2) h.fail("current throttle on in %d steps, 2 intended", on_steps);
  if (!limit_en && *throttled != 0) h.fail("throttle_o nonzero in %" PRIu64 " core-cycles without the current limit", *throttled);
  if (b.throttle_unknown() != 0)
    h.fail("%" PRIu64 " intervals with the throttle state not predicted", b.throttle_unknown());
  h.info("THROTTLE_CFG 0x%08x never written, %" PRIu64 " core-cycles throttled, level %u while on", config,
         *throttled, limit_en ? kLevelReset : 0);
  b.finish("current level at reset", 12);
}

// ============================================================================
// Worst-case schedule
// ============================================================================
// Every core presents its first beat in cycle 1 + FIRST_BEAT_TIMEOUT with
// the timeout at 63, and its stalls fill the drain up to the deadline; every
// result must be final from cycle 561
MVP_TEST(power_worst_schedule) {
  PowerBench::Options options;
  options.early_package = true;
  PowerBench b(h, options);
  if (!b.ready()) return;
  Plants&   p = h.plants();
  const int n = b.cores();
  h.set_watchdog(2'000'000);
  force_temps(h, 40.0, 80.0);

  const unsigned timeout = 63;
  const int      start   = static_cast<int>(timeout) + 2;
  const int      budget  = 519 - (start + 24 * n - 1);
  const unsigned limit   = static_cast<unsigned>(std::min(63, budget / n));

  b.to_quiet();
  b.write(MVP_PERIOD, 0);
  b.write(MVP_LEAK_COEF, leak_coef(0x0700, 0x0200));
  b.commit_limits(open_limits());
  b.commit_weights(random_weights(h, 1, 0xFFF));
  // Thermal codes held off around the TELEM_CFG write
  for (auto& thermal : p.thermals) thermal.enabled = false;
  while (b.phase() < 530) b.step();
  b.write(MVP_TELEM_CFG, MVP_FIELD_PUT(MVP_TELEM_CFG_FIRST_BEAT_TIMEOUT, timeout) |
                             MVP_FIELD_PUT(MVP_TELEM_CFG_STALL_LIMIT, limit) |
                             MVP_FIELD_PUT(MVP_TELEM_CFG_TEMP_FILTER_SHIFT, 2));
  for (int i = 0; i < 8; ++i) b.step();
  for (auto& thermal : p.thermals) thermal.enabled = true;
  for (auto& snap : p.snaps) {
    snap.mode         = SnapMode::kStalled;
    snap.first_delay  = static_cast<int>(timeout);
    snap.stall_total  = static_cast<int>(limit);
    snap.stall_pieces = 2;
  }
  b.run(2);

  int      worst_busy = -1;
  int      latest_beat = -1;
  uint64_t status_reads = 0;
  for (int k = 0; k < 24; ++k) {
    p.set_activity_all(p.uniform_real(0.2, 1.0));
    b.run(1);
    latest_beat = std::max(latest_beat, h.telemetry().last_beat_cycle());
    uint32_t status = h.read(MVP_INTERVAL_STATUS).data;
    ++status_reads;
    if (!kBusyEndKnown) {
      if (k == 0)
        h.fail("INTERVAL_STATUS.BUSY_END has no position in sw/mvp_pcu_regs.h; INTERVAL_STATUS reads 0x%08x", status);
      continue;
    }
#ifdef MVP_INTERVAL_STATUS_BUSY_END_MASK
    int busy = static_cast<int>(MVP_FIELD_GET(status, MVP_INTERVAL_STATUS_BUSY_END));
    worst_busy = std::max(worst_busy, busy);
    if (busy >= static_cast<int>(kUpdateCycle) || busy <= latest_beat)
      h.fail("interval %" PRIu64 ": BUSY_END %d with the last beat in cycle %d", b.interval(), busy,
             h.telemetry().last_beat_cycle());
#endif
  }
  h.info("FIRST_BEAT_TIMEOUT %u, STALL_LIMIT %u, latest last beat in cycle %d, largest BUSY_END %d over %" PRIu64
         " reads", timeout, limit, latest_beat, worst_busy, status_reads);

  // STALL_LIMIT stops at 63, so a few cores cannot fill the drain. Their
  // last beat is held to the end of the longest drain they allow instead.
  const int longest = start - 1 + n * (24 + static_cast<int>(limit));
  if (longest < 519 - 30)
    h.info("%d cores drain by cycle %d at most, short of the deadline", n, longest);
  if (latest_beat < std::min(519 - n * static_cast<int>(limit), longest) - 30)
    h.fail("drain ended in cycle %d, not near the deadline", latest_beat);
  b.finish("worst schedule", 20);
}

// ============================================================================
// Both evaluator clients
// ============================================================================
// The allocator shares the evaluator as client 1; with it running every
// period while the leakage unit runs every interval, their requests meet.
// Leakage and current must stay exact through the collisions.
MVP_TEST(power_eval_collision) {
  PowerBench b(h, {});
  if (!b.ready()) return;
  Plants& p = h.plants();
  h.set_watchdog(2'000'000);
  force_temps(h, 40.0, 80.0);
  if (!wait_boot(b)) return;

  b.to_quiet();
  b.write(MVP_LEAK_COEF, leak_coef(0x0A00, 0x0300));
  b.commit_limits(open_limits());
  b.write(MVP_PERIOD, 0);
  h.write(MVP_CTRL, MVP_CTRL_AUTO_MODE_MASK);
  b.run(6);
  // The allocator's own results; BUDGET belongs to the capping controller
  uint32_t granted  = h.read(MVP_GRANTED_SUM).data;
  uint32_t feasible = h.read(MVP_MIN_FEASIBLE).data;
  uint32_t ratios   = 0;
  for (int c = 0; c < b.cores(); ++c) ratios |= h.read(MVP_CORE_REG(c, MVP_ALLOC_STATUS)).data;
  bool allocator = granted != 0 || feasible != 0 || ratios != 0;
  h.info("automatic mode: GRANTED_SUM 0x%05x, MIN_FEASIBLE 0x%05x, ALLOC_STATUS ratios or-ed 0x%02x", granted,
         feasible, ratios);
  if (!allocator) {
    h.fail("allocator not built: BUDGET, GRANTED_SUM and ALLOC_STATUS read zero in automatic mode, so "
           "evaluator client 1 never requests and the collision cannot be run");
    return;
  }
  for (unsigned period : {0u, 1u, 2u, 3u, 0u}) {
    b.write(MVP_PERIOD, period);
    for (int k = 0; k < 4; ++k) {
      p.set_activity_all(p.uniform_real(0.1, 1.0));
      b.run(3);
    }
  }
  b.finish("evaluator collision", 50);
}

// ============================================================================
// Leakage extremes
// ============================================================================
// Coefficients at both ends, references at both ends, L0 at its maximum,
// exponents that saturate, floor to zero and go negative with a fraction
MVP_TEST(power_leak_extremes) {
  PowerBench b(h, {});
  if (!b.ready()) return;
  Plants&   p = h.plants();
  h.set_watchdog(2'000'000);
  for (size_t c = 0; c < p.thermals.size(); ++c) {
    p.thermals[c].forced         = true;
    p.thermals[c].forced_celsius = 20.0 + 80.0 * static_cast<double>(c) / static_cast<double>(p.thermals.size());
  }

  b.to_quiet();
  b.write(MVP_PERIOD, 0);
  b.commit_limits(open_limits());
  b.run(4);

  struct Setting {
    uint32_t    l0;
    int32_t     coef_t, coef_v;
    unsigned    t0, v0;
    const char* what;
  };
  const std::vector<Setting> settings = {
      {0x00200, 0x7FFF, 0, 0x00, 0xB4, "COEF_T maximum, T0 zero: saturates"},
      {0x00200, -0x8000, 0, 0x00, 0xB4, "COEF_T minimum, T0 zero: floors to zero"},
      {0x00200, 0, 0x7FFF, 0x41, 0x00, "COEF_V maximum, V0 zero: saturates"},
      {0x00200, 0, -0x8000, 0x41, 0x00, "COEF_V minimum, V0 zero: floors to zero"},
      {0x00200, 0x7FFF, 0x7FFF, 0xFF, 0xFF, "both maximum, references at the top: negative deltas"},
      {0x00200, -0x8000, -0x8000, 0xFF, 0xFF, "both minimum, references at the top: saturates"},
      {0xFFFFF, 0, 0, 0x41, 0xB4, "L0 maximum, zero exponent"},
      {0xFFFFF, 0x0010, 0x0010, 0x00, 0x00, "L0 maximum, small positive exponent"},
      {0xFFFFF, -0x0400, 0, 0x00, 0xB4, "L0 maximum, negative exponent with a fraction"},
      {0x00001, 0x0400, 0x0100, 0x00, 0x00, "L0 of one LSB"},
      {0x12345, -0x0155, 0x0AAA, 0x80, 0x7F, "mixed signs"},
      {0x00000, 0x7FFF, 0x7FFF, 0x00, 0x00, "L0 zero with a saturating exponent"},
      {0xFFFFF, -0x0001, 0, 0x00, 0xB4, "COEF_T of minus one: exponent floored, not truncated"},
      {0xFFFFF, -0x0007, 0x0003, 0x10, 0x90, "small negative COEF_T with a small COEF_V"},
  };
  uint64_t saturated = 0, zero = 0, negative = 0;
  // Temperatures moved at every setting, so the filter leaves fractions in T
  // and the exponent needs its floor
  for (const Setting& s : settings) {
    force_temps(h, 20.0, 100.0);
    b.write(MVP_LEAK_L0, s.l0);
    b.write(MVP_LEAK_COEF, leak_coef(s.coef_t, s.coef_v));
    b.write(MVP_LEAK_REF, leak_ref(s.t0, s.v0));
    b.run(3);
    for (const auto& core : b.model().held().cores) {
      if (core.leak == kPowerMax) ++saturated;
      if (core.leak == 0) ++zero;
      if (core.exponent < 0) ++negative;
    }
  }

  // Random settings every interval, extremes mixed in
  for (int k = 0; k < 24; ++k) {
    auto pick16 = [&]() -> int32_t {
      switch (p.uniform(0, 4)) {
        case 0: return 0x7FFF;
        case 1: return -0x8000;
        case 2: return 0;
        default: return p.uniform(-0x1000, 0x1000);
      }
    };
    auto pick8 = [&]() { return p.uniform(0, 3) == 0 ? (p.uniform(0, 1) ? 0xFF : 0x00) : p.uniform(0, 0xFF); };
    if (k % 4 == 0) force_temps(h, 20.0, 100.0);
    b.write(MVP_LEAK_L0, p.uniform(0, 1) ? static_cast<uint32_t>(p.uniform(0, 0xFFFFF)) : kPowerMax);
    b.write(MVP_LEAK_COEF, leak_coef(pick16(), pick16()));
    b.write(MVP_LEAK_REF, leak_ref(pick8(), pick8()));
    b.run(1);
  }
  h.info("leakage: %" PRIu64 " held core results saturated, %" PRIu64 " zero, %" PRIu64 " with a negative exponent",
         saturated, zero, negative);
  if (saturated == 0 || zero == 0 || negative == 0) h.fail("an extreme was not reached");
  b.finish("leakage extremes", 60);
}

// ============================================================================
// Thermal and activity steps on a moving rail
// ============================================================================
MVP_TEST(power_thermal_dvfs_steps) {
  PowerBench b(h, {});
  if (!b.ready()) return;
  Plants&   p = h.plants();
  const int n = b.cores();
  h.set_watchdog(3'000'000);
  force_temps(h, 30.0, 60.0);
  if (!wait_boot(b)) return;

  b.to_quiet();
  b.write(MVP_LEAK_COEF, leak_coef(0x0600, 0x0400));
  b.write(MVP_LEAK_L0, 0x00800);
  b.write(MVP_WINDOW_CFG, window_cfg(2, 7, 0x0200));
  b.commit_limits(open_limits());
  b.commit_weights(random_weights(h, 0x100, 0xFFF));
  b.write(MVP_PERIOD, 0);
  b.run(3);

  std::set<unsigned> rails;
  for (int step = 0; step < 30; ++step) {
    // Software requests in mid-interval, so acknowledges land anywhere
    while (b.phase() < static_cast<uint64_t>(p.uniform(40, 480))) b.step();
    int changes = p.uniform(1, n);
    for (int i = 0; i < changes; ++i) {
      int c = p.uniform(0, n - 1);
      b.write(MVP_CORE_REG(c, MVP_CORE_REQ), MVP_FIELD_PUT(MVP_CORE_REQ_RATIO, p.uniform(8, 48)) |
                                                 MVP_FIELD_PUT(MVP_CORE_REQ_FLOOR, 8) |
                                                 MVP_FIELD_PUT(MVP_CORE_REQ_WEIGHT, 1));
    }
    if (step % 3 == 0) force_temps(h, 25.0, 95.0);
    if (step % 2 == 0) p.set_activity_all(p.uniform_real(0.0, 1.0));
    if (step == 15) b.write(MVP_PERIOD, 3);
    b.run(1);
    rails.insert(b.model().held().vcode);
    b.run(1);
    rails.insert(b.model().held().vcode);
  }
  h.info("rail codes seen in the held set: %zu distinct", rails.size());
  if (rails.size() < 3) h.fail("the rail moved through %zu codes only", rails.size());
  b.finish("thermal and rail steps", 50);
}

// ============================================================================
// Settings written inside intervals
// ============================================================================
// WINDOW_CFG and the LEAK_* registers are written at random cycles, with
// writes aimed at the last cycle of an interval and at cycle 0. A write that
// completes in the last cycle is used by the next interval, one that
// completes in cycle 0 only by the interval after it.
MVP_TEST(power_config_in_interval) {
  PowerBench b(h, {});
  if (!b.ready()) return;
  Plants& p = h.plants();
  h.set_watchdog(2'000'000);
  force_temps(h, 30.0, 90.0);

  b.to_quiet();
  b.write(MVP_PERIOD, 0);
  b.commit_limits(open_limits());
  b.commit_weights(random_weights(h, 1, 0xFFF));
  b.run(2);

  // Write cycles seen at the port
  const std::set<uint32_t> settings = {MVP_WINDOW_CFG, MVP_LEAK_L0, MVP_LEAK_COEF, MVP_LEAK_REF};
  uint64_t at_end = 0, at_start = 0, inside = 0;
  std::set<uint32_t> written;
  h.add_apb_observer([&](Harness&, const ApbTransfer& t) {
    if (!t.write || t.result.slverr || !settings.count(t.addr & 0xFFFu)) return;
    uint64_t k = t.cycle % kInterval;
    if (k == kInterval - 1) ++at_end;
    else if (k == 0) ++at_start;
    else ++inside;
    written.insert(t.addr & 0xFFFu);
  });

  auto random_setting = [&]() {
    switch (p.uniform(0, 3)) {
      case 0:
        b.write(MVP_WINDOW_CFG, window_cfg(p.uniform(0, 22), p.uniform(0, 31), p.uniform(0x0040, 0x0400)));
        break;
      case 1: b.write(MVP_LEAK_L0, p.uniform(0, 0x3000)); break;
      case 2: b.write(MVP_LEAK_COEF, leak_coef(p.uniform(-0x0C00, 0x0C00), p.uniform(-0x0400, 0x0400))); break;
      default: b.write(MVP_LEAK_REF, leak_ref(p.uniform(0x30, 0x70), p.uniform(0x60, 0xC0))); break;
    }
  };

  // Steps to the cycle before a write that completes in the given cycle.
  // The bench reads the last interval's results from cycle 2, so it is held
  // off until after a write aimed early in the interval.
  auto advance_to = [&](uint64_t cycle) {
    while (b.now() + 1 < cycle) {
      bool hold_reads = b.interval() == cycle / kInterval && cycle % kInterval < 300;
      if (hold_reads) h.step();
      else b.step();
    }
  };

  for (int round = 0; round < 48; ++round) {
    if (round % 4 == 0) p.set_activity_all(p.uniform_real(0.1, 1.0));
    int writes = p.uniform(1, 3);
    for (int w = 0; w < writes; ++w) {
      uint64_t phase;
      switch (p.uniform(0, 7)) {
        case 0:
        case 1: phase = kInterval - 1; break;
        case 2:
        case 3: phase = 0; break;
        case 4: phase = 1; break;
        default: phase = static_cast<uint64_t>(p.uniform(2, static_cast<int>(kInterval) - 2)); break;
      }
      uint64_t cycle = b.interval() * kInterval + phase;
      while (cycle < b.now() + 1) cycle += kInterval;
      advance_to(cycle);
      random_setting();
    }
  }
  b.run(2);

  h.info("settings: %" PRIu64 " writes in the last cycle of an interval, %" PRIu64 " in cycle 0, %" PRIu64
         " elsewhere, %zu registers", at_end, at_start, inside, written.size());
  if (at_end == 0 || at_start == 0 || inside == 0 || written.size() != settings.size())
    h.fail("writes did not reach the last cycle, cycle 0 and the rest of the interval on every register");
  b.finish("settings inside intervals", 60);
}

// ============================================================================
// First intervals after a reset
// ============================================================================
// After the power-on reset and after resets in every stage of a busy
// interval, the reset values are read in interval 0 and the results of
// intervals 0 and 1 are checked. Interval 0 runs on the reset settings and
// interval 1 on settings written during interval 0.
MVP_TEST(power_reset_first_intervals) {
  PowerBench b(h, {});
  if (!b.ready()) return;
  Plants&   p = h.plants();
  const int n = b.cores();
  const int kRandomResets = 8;
  h.set_watchdog(6'000'000);
  force_temps(h, 35.0, 85.0);

  int rounds = 0;
  auto first_intervals = [&](const char* what) {
    const uint64_t checked = b.checked();
    const uint64_t held    = b.held_boundaries();
    b.write(MVP_PERIOD, 0);

    // Reset values before the first update
    auto expect_zero = [&](uint32_t addr, const char* name, int core) {
      uint32_t value = h.read(addr).data;
      if (value == 0) return;
      if (core < 0) h.fail("%s: %s reads 0x%08x in interval 0, reset value 0", what, name, value);
      else h.fail("%s: %s of core %d reads 0x%08x in interval 0, reset value 0", what, name, core, value);
    };
    expect_zero(MVP_ENERGY_LO, "ENERGY_LO", -1);
    expect_zero(MVP_ENERGY_HI, "ENERGY_HI", -1);
    expect_zero(MVP_SHORT_AVG, "SHORT_AVG", -1);
    expect_zero(MVP_LONG_AVG, "LONG_AVG", -1);
    for (int c = 0; c < n; ++c) {
      expect_zero(MVP_CORE_REG(c, MVP_ACT_SUM_LO), "ACT_SUM_LO", c);
      expect_zero(MVP_CORE_REG(c, MVP_ACT_SUM_HI), "ACT_SUM_HI", c);
      expect_zero(MVP_CORE_REG(c, MVP_DYN_POWER), "DYN_POWER", c);
      expect_zero(MVP_CORE_REG(c, MVP_LEAK_POWER), "LEAK_POWER", c);
    }
    if (b.interval() != 0) {
      h.fail("%s: reset values read past interval 0", what);
      return;
    }

    // Settings of interval 1
    b.commit_weights(random_weights(h, 1, 0xFFF));
    b.write(MVP_WINDOW_CFG, window_cfg(p.uniform(0, 12), p.uniform(0, 20), p.uniform(0x0080, 0x0300)));
    b.write(MVP_LEAK_L0, p.uniform(0x100, 0x2000));
    b.write(MVP_LEAK_COEF, leak_coef(p.uniform(-0x0800, 0x0800), p.uniform(-0x0300, 0x0300)));
    b.write(MVP_LEAK_REF, leak_ref(p.uniform(0x30, 0x70), p.uniform(0x60, 0xC0)));
    b.run(2);

    if (b.checked() != checked + 2 || b.held_boundaries() != held + 2)
      h.fail("%s: %" PRIu64 " of intervals 0 and 1 checked, %" PRIu64 " of their held sets", what,
             b.checked() - checked, b.held_boundaries() - held);
    ++rounds;
  };

  p.set_activity_all(0.8);
  first_intervals("power-on reset");

  // Reset cycles spread over the schedule of the interval (start, drain,
  // deadline, power slots, update and the cycles after it), then random ones
  std::vector<uint64_t> reset_phases = {0,   1,   2,   3,   4,   6,   12,  21,  200, 519, 521,
                                        530, 540, 550, 557, 559, 560, 561, 566, 573, 574};
  for (int r = 0; r < kRandomResets; ++r) reset_phases.push_back(static_cast<uint64_t>(p.uniform(0, kInterval - 1)));
  for (size_t r = 0; r < reset_phases.size(); ++r) {
    const uint64_t phase = reset_phases[r];
    p.set_activity_all(p.uniform_real(0.2, 1.0));
    b.write(MVP_WINDOW_CFG, window_cfg(p.uniform(0, 12), p.uniform(0, 20), p.uniform(0x0080, 0x0300)));
    b.write(MVP_LEAK_COEF, leak_coef(p.uniform(-0x0800, 0x0800), p.uniform(-0x0300, 0x0300)));
    b.run(p.uniform(0, 2));

    // Results of the interval before are left unread
    while (b.phase() != phase) h.step();
    // Every other reset spans a single clock edge
    const int length = r % 2 == 0 ? 1 : p.uniform(2, 8);
    p.set_activity_all(p.uniform_real(0.2, 1.0));
    b.reset(length);
    if (!b.ready()) return;
    char what[64];
    snprintf(what, sizeof(what), "reset of %d cycles in cycle %" PRIu64, length, phase);
    first_intervals(what);
  }
  h.info("reset: %d resets checked", rounds);
  b.finish("first intervals after reset", 2 * (reset_phases.size() + 1));
}

}  // namespace

#if MVP_CORE_RAIL_EN
// ============================================================================
// Per-core rails: every result with the cores at different core codes
// ============================================================================
// Software targets spread the cores over the ratio range, so each core runs
// at its own code. Every interval result, the per-core currents of the held
// set and the energy counter are checked against the model, and the energy
// counter against the sum of the model's package power estimates.
MVP_TEST(power_core_codes_exact) {
  PowerBench b(h, {});
  if (!b.ready()) return;
  Plants&   p = h.plants();
  const int n = b.cores();
  h.set_watchdog(3'000'000);
  force_temps(h, 40.0, 95.0);

  // Energy against the sum of the model's estimates, read when each
  // interval closes
  struct EnergyCheck {
    uint64_t model_sum  = 0;
    bool     all_known  = true;
    uint64_t compared   = 0;
    uint64_t mismatched = 0;
  };
  auto energy = std::make_shared<EnergyCheck>();
  std::set<unsigned> codes_seen;
  std::set<size_t>   spreads_seen;
  b.on_close = [&b, energy, &codes_seen, &spreads_seen](uint64_t interval, uint32_t, uint32_t) {
    auto view = b.view(interval);
    if (!view || !view->checkable) {
      energy->all_known = false;
      return;
    }
    energy->model_sum += view->estimate.pkg_power;
    std::set<unsigned> codes(view->point.core_vcode.begin(), view->point.core_vcode.end());
    codes_seen.insert(codes.begin(), codes.end());
    spreads_seen.insert(codes.size());
    if (!energy->all_known) return;
    uint64_t low  = b.h.read(MVP_ENERGY_LO).data;
    uint64_t high = b.h.read(MVP_ENERGY_HI).data;
    ++energy->compared;
    if ((high << 32 | low) != energy->model_sum) {
      if (++energy->mismatched <= 4)
        b.h.fail("interval %" PRIu64 ": ENERGY 0x%016" PRIx64 ", sum of the model's PKG_POWER 0x%016" PRIx64,
                 interval, high << 32 | low, energy->model_sum);
    }
  };

  if (!wait_boot(b)) return;
  b.to_quiet();
  b.write(MVP_PERIOD, 0);
  b.write(MVP_LEAK_COEF, leak_coef(0x0A00, 0x0300));
  b.write(MVP_LEAK_L0, 0x00280);
  b.write(MVP_WINDOW_CFG, window_cfg(3, 6, 0x0140));
  b.commit_limits(open_limits());
  b.commit_weights(random_weights(h, 0x100, 0xFFF));

  // Ratios spread over the range, then shuffled twice
  std::vector<unsigned> ratios(n);
  for (int c = 0; c < n; ++c) ratios[c] = 8 + static_cast<unsigned>(c * 55 / std::max(1, n - 1));
  for (int round = 0; round < 3; ++round) {
    for (int c = 0; c < n; ++c) b.write(MVP_CORE_REG(c, MVP_CORE_REQ), core_request(ratios[c]));
    for (int step = 0; step < 5; ++step) {
      for (auto& core : p.cores) core.activity = p.uniform_real(0.05, 1.0);
      b.run(3);
    }
    std::shuffle(ratios.begin(), ratios.end(), h.rng());
  }

  // Leakage reference moved in mid-interval, with one core stale
  b.run(0);
  while (b.phase() < 250) b.step();
  b.write(MVP_LEAK_REF, leak_ref(0x50, 0x90));
  set_snap_mode(h, n - 1, SnapMode::kSilent);
  b.run(4);
  set_snap_mode(h, n - 1, SnapMode::kPrompt);
  b.run(4);

  std::string codes;
  for (unsigned code : codes_seen) codes += " " + std::to_string(code);
  h.info("core codes acknowledged in checked intervals:%s; largest number of distinct codes in one interval %zu; "
         "ENERGY compared with the sum of the model's estimates in %" PRIu64 " intervals",
         codes.c_str(), spreads_seen.empty() ? size_t{0} : *spreads_seen.rbegin(), energy->compared);
  size_t wanted = static_cast<size_t>(std::min(n, 4));
  if (spreads_seen.empty() || *spreads_seen.rbegin() < wanted)
    h.fail("no checked interval had %zu or more distinct core codes, so the per-core factors were not exercised",
           wanted);
  if (energy->compared < 30) h.fail("ENERGY compared with the model's sum in %" PRIu64 " intervals, 30 needed",
                                    energy->compared);
  b.finish("core codes", 40);
}
#endif
