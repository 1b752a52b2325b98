// ============================================================================
// ref_model.cpp : transaction-level reference model of mvp_pcu
// ============================================================================
#include "ref_model.h"

#include <algorithm>
#include <cassert>
#include <deque>

#include "harness.h"
#include "rail_ports.h"
#include "snap_model.h"

namespace {

// ============================================================================
// Register map
// ============================================================================

// Global offsets
constexpr uint32_t kRegId           = MVP_ID;
constexpr uint32_t kRegCtrl         = MVP_CTRL;
constexpr uint32_t kRegCommit       = MVP_COMMIT;
constexpr uint32_t kRegPeriod       = MVP_PERIOD;
constexpr uint32_t kRegStatus       = MVP_STATUS;
constexpr uint32_t kRegIrqEn        = MVP_IRQ_EN;
constexpr uint32_t kRegCounterClear = MVP_COUNTER_CLEAR;
constexpr uint32_t kRegTime         = MVP_TIME;
constexpr uint32_t kRegRailStatus   = MVP_RAIL_STATUS;
constexpr uint32_t kRegThrottleCfg  = MVP_THROTTLE_CFG;
constexpr uint32_t kRegPkgPower     = MVP_PKG_POWER;
constexpr uint32_t kRegPkgCurrent   = MVP_PKG_CURRENT;
constexpr uint32_t kRegMaxTemp      = MVP_MAX_TEMP;
constexpr uint32_t kRegLastResult   = MVP_INTERVAL_STATUS;
constexpr uint32_t kRegLimitShadow  = MVP_LIMIT_SHADOW(0);
constexpr uint32_t kRegLimitActive  = MVP_LIMIT_ACTIVE(0);
constexpr uint32_t kRegVfShadow     = MVP_VF_SHADOW(0);
constexpr uint32_t kRegVfCfgShadow  = MVP_VF_CFG_SHADOW;
constexpr uint32_t kRegVfActive     = MVP_VF_ACTIVE(0);
constexpr uint32_t kRegVfCfgActive  = MVP_VF_CFG_ACTIVE;
constexpr uint32_t kRegWeightShadow = MVP_WEIGHT_SHADOW(0);
constexpr uint32_t kRegWeightActive = MVP_WEIGHT_ACTIVE(0);
constexpr uint32_t kRegCoreBase     = MVP_CORE_BASE;
constexpr uint32_t kCoreStride      = MVP_CORE_STRIDE;

// Per-core offsets
constexpr uint32_t kCoreDroopCfg       = MVP_DROOP_CFG;
constexpr uint32_t kCoreDroopCal       = MVP_DROOP_CAL;
constexpr uint32_t kCoreReq            = MVP_CORE_REQ;
constexpr uint32_t kCoreSensorStatus   = MVP_SENSOR_STATUS;
constexpr uint32_t kCoreSensorFlags    = MVP_SENSOR_FLAGS;
constexpr uint32_t kCoreDvfsStatus     = MVP_DVFS_STATUS;
constexpr uint32_t kCoreThrottleStatus = MVP_THROTTLE_STATUS;
constexpr uint32_t kCoreDroopCount1    = MVP_DROOP_COUNT1;
constexpr uint32_t kCoreDroopCount2    = MVP_DROOP_COUNT2;
constexpr uint32_t kCoreResDroop       = MVP_RES_DROOP;
constexpr uint32_t kCoreResCurrent     = MVP_RES_CURRENT;
constexpr uint32_t kCoreResThermal     = MVP_RES_THERMAL;
constexpr uint32_t kCoreResCap         = MVP_RES_CAP;
constexpr uint32_t kCoreTempStatus     = MVP_TEMP_STATUS;
constexpr uint32_t kCoreSnapStatus     = MVP_SNAP_STATUS;
constexpr uint32_t kCoreLastRo         = MVP_ALLOC_STATUS;
constexpr uint32_t kCoreVregStatus     = MVP_VREG_STATUS;
constexpr uint32_t kCoreCurrent        = MVP_CORE_CURRENT;

// Per-core rails
constexpr uint32_t kRegVregTimeout     = MVP_VREG_TIMEOUT;
constexpr uint32_t kRegVregFault       = MVP_VREG_FAULT;
constexpr uint32_t kVregTimeoutMask    = MVP_VREG_TIMEOUT_TIMEOUT_MASK;
constexpr uint32_t kVregTimeoutReset   = MVP_VREG_TIMEOUT_RESET;
constexpr uint32_t kIdCoreRailBit      = MVP_ID_CORE_RAIL_EN_MASK;
constexpr unsigned kStatusBits         = kCoreRailEn ? 12 : 11;

// Plain global RW registers: offset, field mask and reset value
struct PlainReg {
  uint32_t offset;
  uint32_t mask;
  uint32_t reset;
};
constexpr PlainReg kPlainRegs[] = {
    {MVP_PERIOD, MVP_PERIOD_PERIOD_M1_MASK, MVP_PERIOD_RESET},
    {MVP_IRQ_EN, MVP_ST_ALL_MASK, MVP_IRQ_EN_RESET},
    {MVP_DVFS_TIMEOUT, MVP_DVFS_TIMEOUT_REG_MASK | MVP_DVFS_TIMEOUT_CLK_MASK, MVP_DVFS_TIMEOUT_RESET},
    {MVP_THROTTLE_CFG, MVP_THROTTLE_CFG_DWELL_MASK | MVP_THROTTLE_CFG_CURRENT_LEVEL_MASK,
     MVP_THROTTLE_CFG_RESET},
    {MVP_TELEM_CFG,
     MVP_TELEM_CFG_FIRST_BEAT_TIMEOUT_MASK | MVP_TELEM_CFG_STALL_LIMIT_MASK |
         MVP_TELEM_CFG_TEMP_FILTER_SHIFT_MASK,
     MVP_TELEM_CFG_RESET},
    {MVP_THERMAL_CFG,
     MVP_THERMAL_CFG_HOT_MASK | MVP_THERMAL_CFG_CRITICAL_MASK | MVP_THERMAL_CFG_HOT_THROTTLE_MASK |
         MVP_THERMAL_CFG_HOT_HYST_MASK,
     MVP_THERMAL_CFG_RESET},
    {MVP_LEAK_L0, MVP_LEAK_L0_L0_MASK, MVP_LEAK_L0_RESET},
    {MVP_LEAK_COEF, MVP_LEAK_COEF_COEF_T_MASK | MVP_LEAK_COEF_COEF_V_MASK, MVP_LEAK_COEF_RESET},
    {MVP_LEAK_REF, MVP_LEAK_REF_T0_MASK | MVP_LEAK_REF_V0_MASK, MVP_LEAK_REF_RESET},
    {MVP_WINDOW_CFG,
     MVP_WINDOW_CFG_SHORT_SHIFT_MASK | MVP_WINDOW_CFG_LONG_SHIFT_MASK | MVP_WINDOW_CFG_POWER_SCALE_MASK,
     MVP_WINDOW_CFG_RESET},
};

// THROTTLE_CFG.CURRENT_LEVEL belongs to the current limit
uint32_t plain_mask(size_t slot, const BuildConfig& build) {
  uint32_t mask = kPlainRegs[slot].mask;
  if (kPlainRegs[slot].offset == MVP_THROTTLE_CFG && !build.current_limit_en)
    mask &= ~MVP_THROTTLE_CFG_CURRENT_LEVEL_MASK;
  if (kPlainRegs[slot].offset == MVP_IRQ_EN) mask = RefModel::kStatusMask;
  return mask;
}

// Limit group words
constexpr uint32_t kGainMask = MVP_LIM_GAIN_KP_MASK | MVP_LIM_GAIN_KI_MASK;
constexpr uint32_t kLimitMask[RefModel::kLimitWords] = {
    MVP_LIM_POWER_MASK, MVP_LIM_POWER_MASK, MVP_LIM_TEMP_MASK, MVP_LIM_POWER_MASK,
    MVP_LIM_POWER_MASK, MVP_LIM_POWER_MASK, kGainMask,         kGainMask,
    kGainMask,          MVP_LIM_POWER_MASK, MVP_LIM_POWER_MASK, MVP_LIM_TEMP_MASK,
};
constexpr uint32_t kLimitReset[RefModel::kLimitWords] = {
    MVP_LIM_SHORT_LIMIT_RESET,  MVP_LIM_LONG_LIMIT_RESET,    MVP_LIM_THERMAL_LIMIT_RESET,
    MVP_LIM_PEAK_CURRENT_RESET, MVP_LIM_CURRENT_HYST_RESET,  MVP_LIM_BUDGET_MAX_RESET,
    MVP_LIM_SHORT_GAIN_RESET,   MVP_LIM_LONG_GAIN_RESET,     MVP_LIM_THERMAL_GAIN_RESET,
    MVP_LIM_SHORT_MARGIN_RESET, MVP_LIM_LONG_MARGIN_RESET,   MVP_LIM_THERMAL_MARGIN_RESET,
};
// PEAK_CURRENT and CURRENT_HYST belong to the current-limit option
constexpr bool kLimitCurrentWord[RefModel::kLimitWords] = {
    false, false, false, true, true, false, false, false, false, false, false, false,
};

constexpr uint32_t kWeightMask    = MVP_WEIGHT_WEIGHT_MASK;
constexpr uint32_t kWeightReset   = MVP_WEIGHT_RESET;
constexpr uint32_t kDroopCfgMask  = MVP_DROOP_CFG_LEVEL1_MASK | MVP_DROOP_CFG_LEVEL2_MASK |
                                   MVP_DROOP_CFG_HYST_MASK | MVP_DROOP_CFG_THROTTLE_MASK |
                                   MVP_DROOP_CFG_L1_EN_MASK | MVP_DROOP_CFG_L2_EN_MASK;
constexpr uint32_t kDroopCalMask  = MVP_DROOP_CAL_OFFSET_MASK | MVP_DROOP_CAL_WINDOW_MASK |
                                   MVP_DROOP_CAL_RELEASE_MASK;
constexpr uint32_t kCoreReqMask   = MVP_CORE_REQ_RATIO_MASK | MVP_CORE_REQ_FLOOR_MASK |
                                   MVP_CORE_REQ_WEIGHT_MASK;
constexpr uint32_t kCoreReqReset  = MVP_CORE_REQ_RESET;
constexpr uint32_t kSensorStatusReset = MVP_SENSOR_STATUS_RESET;
constexpr uint32_t kDvfsStatusReset   = MVP_DVFS_STATUS_RESET;
constexpr uint32_t kRailStatusReset   = kCoreRailEn ? MVP_RAIL_STATUS_RESET_CORE_RAIL : MVP_RAIL_STATUS_RESET;

constexpr unsigned kGuardReset    = MVP_FIELD_GET(MVP_VF_CFG_RESET, MVP_VF_CFG_GUARD);
constexpr unsigned kVmaxReset     = MVP_FIELD_GET(MVP_VF_CFG_RESET, MVP_VF_CFG_VMAX);
constexpr unsigned kRatioMinReset = MVP_FIELD_GET(MVP_VF_CFG_RESET, MVP_VF_CFG_RATIO_MIN);

// STATUS bits set by the telemetry input
constexpr uint32_t kStatusTelemetry = MVP_ST_HOT | MVP_ST_CRITICAL | MVP_ST_STALE;

// Fields of the interval and control results; their reserved bits read zero
uint32_t result_fields(uint32_t addr) {
  if (addr >= MVP_CORE_BASE) {
    switch ((addr - MVP_CORE_BASE) % MVP_CORE_STRIDE) {
      case MVP_ACT_SUM_LO: return MVP_ACT_SUM_LO_MASK;
      case MVP_ACT_SUM_HI: return MVP_ACT_SUM_HI_MASK;
      case MVP_ALLOC_STATUS: return MVP_ALLOC_STATUS_RATIO_MASK;
      default: return MVP_POWER_MASK;
    }
  }
  switch (addr) {
    case MVP_ENERGY_LO:
    case MVP_ENERGY_HI: return MVP_ENERGY_MASK;
    case MVP_CAP_STATUS:
      return MVP_CAP_STATUS_CAP_LEVEL_MASK | MVP_CAP_STATUS_LIMITING_LOOP_MASK |
             MVP_CAP_STATUS_CURRENT_THROTTLE_MASK;
    case MVP_INTERVAL_STATUS: return MVP_INTERVAL_STATUS_BUSY_END_MASK;
    default: return MVP_POWER_MASK;
  }
}

// Cycles from a sample to the first read that shows it
constexpr int64_t kFlagDelay    = 2;  // SENSOR_FLAGS, STATUS.SENSOR
constexpr int64_t kOnsetDelay   = 3;  // DROOP_COUNT1/2, STATUS.DROOP
constexpr int64_t kCauseDelay   = 4;  // RES_* (the cause of cycle n+3 counts in that cycle)
constexpr int64_t kCodeDelay    = 3;  // SENSOR_STATUS.CODE
// Cycles after reset whose CODE values WINMIN leaves out
constexpr int64_t kCodeSkipped  = 3;
// WINMIN takes a finished window's minimum in cycle 1 of the next interval
constexpr int64_t kWindowShow   = 1;
// Samples that may stand behind L1_TRIP and L2_TRIP
constexpr int64_t kTripWindow   = 8;

enum class Access { Unmapped, Ro, Rw, W1c, W1s, Wo };

enum class Kind {
  Unmapped,
  Id,
  Ctrl,
  Commit,
  Status,
  CounterClear,
  Time,
  Plain,
  RailStatus,
  ZeroRo,
  MaxTemp,
  LimitShadow,
  LimitActive,
  VfShadow,
  VfCfgShadow,
  VfActive,
  VfCfgActive,
  WeightShadow,
  WeightActive,
  DroopCfg,
  DroopCal,
  CoreReq,
  SensorStatus,
  SensorFlags,
  DvfsStatus,
  ThrottleStatus,
  DroopCount1,
  DroopCount2,
  Residency,
  TempStatus,
  SnapStatus,
  CoreZeroRo,
  VregStatus,
  CoreCurrent,
  VregTimeout,
  VregFault,
};

struct Decoded {
  Kind     kind    = Kind::Unmapped;
  Access   access  = Access::Unmapped;
  int      index   = 0;  // word in an array, plain register slot or residency source
  int      core    = -1;
  bool     removed = false;  // feature left out by a build option
};

// ============================================================================
// Piecewise-constant record of a per-sample value
// ============================================================================
class Timeline {
 public:
  bool     empty() const { return start_.empty(); }
  uint64_t end() const { return end_; }  // first cycle not recorded

  // Cycles are pushed one by one and in order
  void push(uint64_t cycle, uint32_t value) {
    if (!start_.empty() && value_.back() == value) {
      end_ = cycle + 1;
      return;
    }
    uint64_t ones = 0;
    if (!start_.empty()) {
      ones = ones_before_.back() + ((value_.back() & 1u) ? end_ - start_.back() : 0);
    }
    start_.push_back(cycle);
    value_.push_back(value);
    ones_before_.push_back(ones);
    end_ = cycle + 1;
  }

  // Value at a recorded cycle
  uint32_t at(uint64_t cycle) const { return value_[find(cycle)]; }

  // Samples in [first, last] whose bit 0 is set
  uint64_t count_ones(int64_t first, int64_t last) const {
    if (start_.empty()) return 0;
    first = std::max<int64_t>(first, static_cast<int64_t>(start_.front()));
    last  = std::min<int64_t>(last, static_cast<int64_t>(end_) - 1);
    if (last < first) return 0;
    return ones_upto(static_cast<uint64_t>(last) + 1) - ones_upto(static_cast<uint64_t>(first));
  }
  bool any_ones(int64_t first, int64_t last) const { return count_ones(first, last) > 0; }

  // Smallest value over [first, last], clipped to the record
  uint32_t min_value(int64_t first, int64_t last) const {
    first    = std::max<int64_t>(first, static_cast<int64_t>(start_.front()));
    last     = std::min<int64_t>(last, static_cast<int64_t>(end_) - 1);
    size_t i = find(static_cast<uint64_t>(first));
    uint32_t result = value_[i];
    for (; i < start_.size() && static_cast<int64_t>(start_[i]) <= last; ++i) {
      result = std::min(result, value_[i]);
    }
    return result;
  }

  // Whether the value stayed constant over [first, last]
  bool constant(int64_t first, int64_t last) const {
    if (start_.empty()) return false;
    if (first < static_cast<int64_t>(start_.front())) return false;
    if (last >= static_cast<int64_t>(end_)) return false;
    return find(static_cast<uint64_t>(first)) == find(static_cast<uint64_t>(last));
  }

 private:
  size_t find(uint64_t cycle) const {
    auto it = std::upper_bound(start_.begin(), start_.end(), cycle);
    return static_cast<size_t>(it - start_.begin()) - 1;
  }
  // Ones over cycles below c
  uint64_t ones_upto(uint64_t c) const {
    if (start_.empty() || c <= start_.front()) return 0;
    size_t i = find(std::min(c, end_) - 1);
    return ones_before_[i] + ((value_[i] & 1u) ? std::min(c, end_) - start_[i] : 0);
  }

  std::vector<uint64_t> start_;
  std::vector<uint32_t> value_;
  std::vector<uint64_t> ones_before_;
  uint64_t              end_ = 0;
};

// Last software event at or before a cycle, -1 when none
int64_t last_at_or_before(const std::vector<int64_t>& events, int64_t cycle) {
  for (auto it = events.rbegin(); it != events.rend(); ++it) {
    if (*it <= cycle) return *it;
  }
  return -1;
}

// Sticky bit in read cycle t. Sample n sets it at the end of cycle
// n + delay - 1; a W1C in that same cycle loses to the set.
bool sticky_bit(const Timeline& events, const std::vector<int64_t>& clears, int64_t t,
                int64_t delay) {
  int64_t clear = last_at_or_before(clears, t - 1);
  int64_t first = clear >= 0 ? clear - (delay - 1) : 0;
  return events.any_ones(first, t - delay);
}

// Counter in read cycle t. Sample n counts at the end of cycle
// n + delay - 1; COUNTER_CLEAR written in cycle w clears in cycle w + 1, in
// which a count still lands.
uint64_t counter_value(const Timeline& events, const std::vector<int64_t>& clears, int64_t t,
                       int64_t delay) {
  int64_t clear = last_at_or_before(clears, t - 2);
  int64_t first = clear >= 0 ? clear + 1 - (delay - 1) : 0;
  return events.count_ones(first, t - delay);
}

// ============================================================================
// Droop configuration as the detector sees it
// ============================================================================
struct DroopCfg {
  unsigned level1   = 0;
  unsigned level2   = 0;
  unsigned hyst     = 0;
  unsigned throttle = 0;
  bool     l1_en    = false;
  bool     l2_en    = false;
  int      offset   = 0;
  unsigned window   = 0;
  unsigned release  = 0;
};

DroopCfg droop_cfg_from(uint32_t cfg, uint32_t cal) {
  DroopCfg c;
  c.level1   = MVP_FIELD_GET(cfg, MVP_DROOP_CFG_LEVEL1);
  c.level2   = MVP_FIELD_GET(cfg, MVP_DROOP_CFG_LEVEL2);
  c.hyst     = MVP_FIELD_GET(cfg, MVP_DROOP_CFG_HYST);
  c.throttle = MVP_FIELD_GET(cfg, MVP_DROOP_CFG_THROTTLE);
  c.l1_en    = MVP_FIELD_GET(cfg, MVP_DROOP_CFG_L1_EN);
  c.l2_en    = MVP_FIELD_GET(cfg, MVP_DROOP_CFG_L2_EN);
  int off    = static_cast<int>(MVP_FIELD_GET(cal, MVP_DROOP_CAL_OFFSET));
  c.offset   = off >= 32 ? off - 64 : off;
  c.window   = MVP_FIELD_GET(cal, MVP_DROOP_CAL_WINDOW);
  c.release  = MVP_FIELD_GET(cal, MVP_DROOP_CAL_RELEASE);
  return c;
}

unsigned saturate_code(int value) { return static_cast<unsigned>(std::clamp(value, 0, 63)); }

}  // namespace

// ============================================================================
// Model state
// ============================================================================
struct RefModel::State {
  struct VfGroup {
    std::array<uint8_t, kRatios> code{};
    unsigned guard     = kGuardReset;
    unsigned vmax      = kVmaxReset;
    unsigned ratio_min = kRatioMinReset;
    unsigned headroom  = kCoreRailEn ? kHeadroomReset : 0;
  };

  struct Core {
    uint32_t droop_cfg = 0;
    uint32_t droop_cal = 0;
    uint32_t core_req  = kCoreReqReset;
    bool     ever_enabled = false;  // a level enable was written since reset

    // Detector
    std::deque<std::pair<uint64_t, DroopCfg>> cfg_queue;  // effective sample cycle
    DroopCfg cfg;
    bool     trip[2]    = {false, false};
    unsigned release[2] = {0, 0};
    int64_t  last_fed   = -1;
    bool     tracking   = true;  // every sample since reset was fed

    // Records over sample cycles
    Timeline out;      // bit 0 active, bits 3:1 level, bit 4 l1, bit 5 l2
    Timeline onset1;   // bit 0 set at a level-one onset
    Timeline onset2;
    Timeline onset;    // either level
    Timeline tripped;  // bit 0 set when the sample trips an enabled level
    Timeline all_ones;
    Timeline all_zeros;
    Timeline shown;    // SENSOR_STATUS.CODE per cycle, from cycle 3 on

    // Side path: ones counts of the last samples and DROOP_CAL as a register
    std::deque<unsigned>                       recent_ones;
    std::vector<std::pair<uint64_t, uint32_t>> cal_history;  // value from a cycle on

    std::vector<int64_t> flag_clears[2];  // W1C of ALL_ONES, ALL_ZEROS
  };

  BuildConfig build;
  uint64_t    now = 0;
  bool        droop_records = true;

  // Timebase
  std::vector<uint8_t> period_index_history;  // settled intervals
  unsigned             period_m1 = 7;

  // Global registers
  bool     lock      = false;
  uint32_t vreg_timeout = kVregTimeoutReset;
  bool     auto_mode = false;
  unsigned pending   = 0;
  unsigned pending_at_boundary = 0;  // commits seen at the start of a boundary cycle
  bool     boundary_open = false;    // now is a boundary not yet applied
  bool     vf_due    = false;
  uint32_t status_tracked = 0;  // hardware bits the test reports
  uint32_t status_learned = 0;  // bits taken from STATUS reads
  std::vector<int64_t> status_clears[12];
  // VF_TABLE_ERR and tracked bits as (first cycle a read sees it, set, clear)
  struct StatusEvent {
    int64_t  from;
    uint32_t set;
    uint32_t clear;
  };
  std::vector<StatusEvent>                  status_events;
  std::vector<std::pair<int64_t, uint32_t>> status_reads;    // first access cycle, value
  std::vector<std::pair<int64_t, uint32_t>> irq_en_history;  // value from a cycle on
  uint32_t plain[sizeof(kPlainRegs) / sizeof(kPlainRegs[0])];
  std::vector<int64_t> droop_count_clears;
  std::vector<int64_t> residency_clears;

  // Shadow groups
  uint32_t                          limit_shadow[kLimitWords];
  uint32_t                          limit_active[kLimitWords];
  VfGroup                           vf_shadow;
  VfGroup                           vf_active;
  std::array<uint32_t, kEvents>     weight_shadow;
  std::array<uint32_t, kEvents>     weight_active;

  std::array<Core, kMaxCores> cores;

  // Units modelled elsewhere, kept through reset
  const TelemetryModel* telemetry = nullptr;
  ResultReader          result_reader;

  explicit State(const BuildConfig& b) : build(b) {}
};

namespace {

RefModel::State::VfGroup vf_reset_group() {
  RefModel::State::VfGroup g;
  for (int r = 0; r < RefModel::kRatios; ++r) {
    g.code[r] = static_cast<uint8_t>(MVP_VF_CODE_RESET(r));
  }
  return g;
}

uint32_t vf_word(const RefModel::State::VfGroup& g, int word) {
  uint32_t v = 0;
  for (int k = 0; k < 4; ++k) v |= static_cast<uint32_t>(g.code[4 * word + k]) << MVP_VF_CODE_SHIFT(k);
  return v;
}

uint32_t vf_cfg_word(const RefModel::State::VfGroup& g) {
  return MVP_FIELD_PUT(MVP_VF_CFG_GUARD, g.guard) | MVP_FIELD_PUT(MVP_VF_CFG_VMAX, g.vmax) |
         MVP_FIELD_PUT(MVP_VF_CFG_RATIO_MIN, g.ratio_min) | MVP_FIELD_PUT(MVP_VF_CFG_HEADROOM, g.headroom);
}

int plain_slot(uint32_t offset) {
  for (size_t i = 0; i < sizeof(kPlainRegs) / sizeof(kPlainRegs[0]); ++i) {
    if (kPlainRegs[i].offset == offset) return static_cast<int>(i);
  }
  return -1;
}

Decoded decode(uint32_t addr, const BuildConfig& build) {
  Decoded d;
  addr &= 0xFFFu;
  if (addr & 3u) return d;  // no register sits at an unaligned byte address

  if (addr >= kRegCoreBase) {
    int      core   = static_cast<int>((addr - kRegCoreBase) / kCoreStride);
    uint32_t offset = (addr - kRegCoreBase) % kCoreStride;
    if (core >= build.num_cores) return d;
    d.core = core;
    switch (offset) {
      case kCoreDroopCfg: d.kind = Kind::DroopCfg; d.access = Access::Rw; return d;
      case kCoreDroopCal: d.kind = Kind::DroopCal; d.access = Access::Rw; return d;
      case kCoreReq: d.kind = Kind::CoreReq; d.access = Access::Rw; return d;
      case kCoreSensorStatus: d.kind = Kind::SensorStatus; d.access = Access::Ro; return d;
      case kCoreSensorFlags: d.kind = Kind::SensorFlags; d.access = Access::W1c; return d;
      case kCoreDvfsStatus: d.kind = Kind::DvfsStatus; d.access = Access::Ro; return d;
      case kCoreThrottleStatus: d.kind = Kind::ThrottleStatus; d.access = Access::Ro; return d;
      case kCoreDroopCount1: d.kind = Kind::DroopCount1; d.access = Access::Ro; return d;
      case kCoreDroopCount2: d.kind = Kind::DroopCount2; d.access = Access::Ro; return d;
      case kCoreResDroop:
      case kCoreResCurrent:
      case kCoreResThermal:
      case kCoreResCap:
        d.kind    = Kind::Residency;
        d.access  = Access::Ro;
        d.index   = static_cast<int>((offset - kCoreResDroop) / 4);
        d.removed = !build.residency_en || (offset == kCoreResCurrent && !build.current_limit_en);
        return d;
      case kCoreTempStatus: d.kind = Kind::TempStatus; d.access = Access::Ro; return d;
      case kCoreSnapStatus: d.kind = Kind::SnapStatus; d.access = Access::Ro; return d;
      case kCoreVregStatus:
      case kCoreCurrent:
        d.kind    = offset == kCoreVregStatus ? Kind::VregStatus : Kind::CoreCurrent;
        d.access  = Access::Ro;
        d.removed = !kCoreRailEn;
        return d;
      default:
        if (offset > kCoreSnapStatus && offset <= kCoreLastRo) {
          d.kind   = Kind::CoreZeroRo;
          d.access = Access::Ro;
        }
        return d;
    }
  }

  if (addr >= kRegLimitShadow && addr < kRegLimitShadow + 4 * RefModel::kLimitWords) {
    d.kind    = Kind::LimitShadow;
    d.access  = Access::Rw;
    d.index   = static_cast<int>((addr - kRegLimitShadow) / 4);
    d.removed = kLimitCurrentWord[d.index] && !build.current_limit_en;
    return d;
  }
  if (addr >= kRegLimitActive && addr < kRegLimitActive + 4 * RefModel::kLimitWords) {
    d.kind    = Kind::LimitActive;
    d.access  = Access::Ro;
    d.index   = static_cast<int>((addr - kRegLimitActive) / 4);
    d.removed = kLimitCurrentWord[d.index] && !build.current_limit_en;
    return d;
  }
  if (addr >= kRegVfShadow && addr < kRegVfShadow + 4 * RefModel::kVfWords) {
    d.kind   = Kind::VfShadow;
    d.access = Access::Rw;
    d.index  = static_cast<int>((addr - kRegVfShadow) / 4);
    return d;
  }
  if (addr == kRegVfCfgShadow) {
    d.kind   = Kind::VfCfgShadow;
    d.access = Access::Rw;
    return d;
  }
  if (addr >= kRegVfActive && addr < kRegVfActive + 4 * RefModel::kVfWords) {
    d.kind   = Kind::VfActive;
    d.access = Access::Ro;
    d.index  = static_cast<int>((addr - kRegVfActive) / 4);
    return d;
  }
  if (addr == kRegVfCfgActive) {
    d.kind   = Kind::VfCfgActive;
    d.access = Access::Ro;
    return d;
  }
  if (addr >= kRegWeightShadow && addr < kRegWeightShadow + 4 * RefModel::kEvents) {
    d.kind   = Kind::WeightShadow;
    d.access = Access::Rw;
    d.index  = static_cast<int>((addr - kRegWeightShadow) / 4);
    return d;
  }
  if (addr >= kRegWeightActive && addr < kRegWeightActive + 4 * RefModel::kEvents) {
    d.kind   = Kind::WeightActive;
    d.access = Access::Ro;
    d.index  = static_cast<int>((addr - kRegWeightActive) / 4);
    return d;
  }
  if (addr == kRegMaxTemp) {
    d.kind   = Kind::MaxTemp;
    d.access = Access::Ro;
    return d;
  }
  if (addr >= kRegPkgPower && addr <= kRegLastResult) {
    d.kind    = Kind::ZeroRo;
    d.access  = Access::Ro;
    d.removed = addr == kRegPkgCurrent && !build.current_limit_en && !kCoreRailEn;
    return d;
  }

  switch (addr) {
    case kRegId: d.kind = Kind::Id; d.access = Access::Ro; return d;
    case kRegCtrl: d.kind = Kind::Ctrl; d.access = Access::Rw; return d;
    case kRegCommit: d.kind = Kind::Commit; d.access = Access::W1s; return d;
    case kRegStatus: d.kind = Kind::Status; d.access = Access::W1c; return d;
    case kRegCounterClear: d.kind = Kind::CounterClear; d.access = Access::Wo; return d;
    case kRegTime: d.kind = Kind::Time; d.access = Access::Ro; return d;
    case kRegRailStatus: d.kind = Kind::RailStatus; d.access = Access::Ro; return d;
    case kRegVregTimeout: d.kind = Kind::VregTimeout; d.access = Access::Rw; d.removed = !kCoreRailEn; return d;
    case kRegVregFault: d.kind = Kind::VregFault; d.access = Access::W1c; d.removed = !kCoreRailEn; return d;
    default: break;
  }
  int slot = plain_slot(addr);
  if (slot >= 0) {
    d.kind   = Kind::Plain;
    d.access = Access::Rw;
    d.index  = slot;
  }
  return d;
}

}  // namespace

// ============================================================================
// Construction and reset
// ============================================================================
RefModel::RefModel(const BuildConfig& build) : state_(std::make_unique<State>(build)) { reset(); }

RefModel::~RefModel() = default;

void RefModel::reset() {
  State& s = *state_;
  BuildConfig           build     = s.build;
  const TelemetryModel* telemetry = s.telemetry;
  ResultReader          reader    = s.result_reader;
  bool                  records   = s.droop_records;
  s                 = State(build);
  s.telemetry       = telemetry;
  s.result_reader   = reader;
  s.droop_records   = records;

  s.now = 0;
  s.period_index_history.assign(1, 0);
  s.period_m1 = 7;
  for (size_t i = 0; i < sizeof(kPlainRegs) / sizeof(kPlainRegs[0]); ++i) {
    s.plain[i] = kPlainRegs[i].reset & plain_mask(i, s.build);
  }
  for (int w = 0; w < kLimitWords; ++w) {
    s.limit_shadow[w] = kLimitReset[w];
    s.limit_active[w] = kLimitReset[w];
  }
  s.vf_shadow = vf_reset_group();
  s.vf_active = vf_reset_group();
  s.weight_shadow.fill(kWeightReset);
  s.weight_active.fill(kWeightReset);
  // Cycle 0 is a boundary with nothing pending
  s.boundary_open       = true;
  s.pending_at_boundary = 0;
}

// ============================================================================
// Timebase
// ============================================================================
namespace {

// Period index of interval k, from the settled history and PERIOD_M1 as now
unsigned period_index_of(const RefModel::State& s, uint64_t interval) {
  const auto& hist = s.period_index_history;
  if (interval < hist.size()) return hist[interval];
  unsigned index = hist.back();
  for (uint64_t k = hist.size(); k <= interval; ++k) {
    index = index >= s.period_m1 ? 0 : index + 1;
  }
  return index;
}

// Fixes the period index of every interval that starts at or before cycle
void settle_timebase(RefModel::State& s, uint64_t cycle) {
  uint64_t last = cycle / RefModel::kIntervalCycles;
  auto&    hist = s.period_index_history;
  while (hist.size() <= last) {
    unsigned index = hist.back();
    hist.push_back(static_cast<uint8_t>(index >= s.period_m1 ? 0 : index + 1));
  }
}

}  // namespace

uint64_t RefModel::now() const { return state_->now; }

unsigned RefModel::period_index(uint64_t cycle) const {
  return period_index_of(*state_, cycle / kIntervalCycles);
}

bool RefModel::is_boundary(uint64_t cycle) const {
  return cycle % kIntervalCycles == 0 && period_index(cycle) == 0;
}

uint64_t RefModel::next_boundary(uint64_t cycle) const {
  uint64_t interval = (cycle + kIntervalCycles - 1) / kIntervalCycles;
  while (period_index_of(*state_, interval) != 0) ++interval;
  return interval * kIntervalCycles;
}

void RefModel::advance_to(uint64_t cycle) {
  State& s = *state_;
  assert(cycle >= s.now);
  while (s.now < cycle) {
    if (s.boundary_open) {
      // Only commits that were pending when the boundary cycle began count
      unsigned keep = s.pending & ~s.pending_at_boundary;
      s.pending     = s.pending_at_boundary;
      boundary();
      s.pending |= keep;
      s.boundary_open = false;
    }
    uint64_t next = next_boundary(s.now + 1);
    uint64_t step = std::min(cycle, next);
    settle_timebase(s, step);
    s.now = step;
    if (s.now == next) {
      s.boundary_open       = true;
      s.pending_at_boundary = s.pending;
    }
  }
}

// ============================================================================
// Shadow groups
// ============================================================================
void RefModel::boundary() {
  State& s = *state_;
  if (s.pending & kGroupWeights) {
    s.weight_active = s.weight_shadow;
    s.pending &= ~kGroupWeights;
  }
  if (s.pending & kGroupLimits) {
    std::copy(std::begin(s.limit_shadow), std::end(s.limit_shadow), std::begin(s.limit_active));
    s.pending &= ~kGroupLimits;
  }
  if (s.pending & kGroupVf) s.vf_due = true;
}

void RefModel::vf_adopted() {
  State& s = *state_;
  s.vf_active = s.vf_shadow;
  s.pending &= ~kGroupVf;
  s.pending_at_boundary &= ~kGroupVf;
  s.vf_due = false;
}

bool RefModel::vf_adoption_due() const { return state_->vf_due; }

bool RefModel::vf_group_ok(const std::array<uint8_t, kRatios>& codes, unsigned guard, unsigned vmax,
                           unsigned ratio_min) {
  for (int r = 0; r + 1 < kRatios; ++r) {
    if (codes[r + 1] < codes[r]) return false;
  }
  if (vmax > kVmaxReset) return false;
  return static_cast<unsigned>(codes[ratio_min & 0x3Fu]) + guard <= vmax;
}

bool RefModel::vf_commit_ok(const std::array<uint8_t, kRatios>& codes, unsigned guard, unsigned vmax,
                            unsigned ratio_min, unsigned headroom) const {
  if (!vf_group_ok(codes, guard, vmax, ratio_min)) return false;
  const State::VfGroup& active = state_->vf_active;
  if (!kCoreRailEn) headroom = 0;

  // With per-core rails the core code of the second resynchronization step
  // must cover every ratio the group allows
  if (kCoreRailEn) {
    if (static_cast<unsigned>(codes[ratio_min & 0x3Fu]) + guard + headroom > vmax) return false;
    if (headroom > vmax || vmax - headroom > kVmaxReset - kHeadroomReset) return false;
  }

  // Ratio 0 must fit both groups under the lower VMAX, so an adoption never
  // has to raise the rail above either
  unsigned need = std::max<unsigned>(active.code[0] + active.guard, codes[0] + guard) +
                  std::max<unsigned>(active.headroom, headroom);
  return need <= std::min(active.vmax, vmax);
}

// ============================================================================
// Handshake timeouts
// ============================================================================
namespace {

unsigned field_in(uint64_t cycle, unsigned initial, const std::vector<RefModel::TimeoutWrite>& writes) {
  unsigned value = initial;
  for (const auto& write : writes) {
    if (write.cycle < cycle) value = write.value;
  }
  return value;
}

}  // namespace

unsigned RefModel::clk_tick(unsigned clk_timeout) {
  unsigned tick = 1;
  if (clk_timeout < 128) return tick;
  while (64u * tick * 2 <= clk_timeout) tick *= 2;
  return tick;
}

// The wait counts every cycle since the rise, also those with the field at
// zero, and a wait that has reached the field times out in that cycle
std::optional<RefModel::TimeoutWindow> RefModel::reg_timeout(uint64_t rise, unsigned initial,
                                                             const std::vector<TimeoutWrite>& writes,
                                                             uint64_t horizon) {
  for (uint64_t cycle = rise; cycle <= horizon; ++cycle) {
    unsigned limit = field_in(cycle, initial, writes);
    if (limit != 0 && cycle - rise + 1 >= limit) return TimeoutWindow{cycle, cycle};
  }
  return std::nullopt;
}

// Ticks are numbered from the first one at or after the rise, and the request
// times out at the first tick whose number has reached K for the field as it
// is at that tick. A segment of one field value keeps the tick phase of the
// segment before only when P is unchanged and the field was never 0 between.
// Otherwise the first tick of the segment may fall in any of its first P
// cycles, since the phase of the shared tick is not seen at the ports, and
// every such phase is followed.
std::optional<RefModel::TimeoutWindow> RefModel::clk_timeout(uint64_t rise, unsigned initial,
                                                             const std::vector<TimeoutWrite>& writes,
                                                             uint64_t horizon) {
  struct Segment {
    uint64_t first;
    uint64_t last;
    unsigned value;
  };
  std::vector<Segment> segments;
  uint64_t             first = rise;
  unsigned             value = initial;
  for (const auto& write : writes) {
    if (write.cycle < rise) {
      value = write.value;
      continue;
    }
    if (write.cycle >= horizon) break;
    segments.push_back({first, write.cycle, value});
    first = write.cycle + 1;
    value = write.value;
  }
  segments.push_back({first, horizon, value});

  // Number reached, and the next tick while the phase carries over
  struct Count {
    int64_t  number;
    uint64_t next_tick;
    unsigned tick;
  };
  std::vector<Count>           counts = {{-1, 0, 0}};
  std::optional<TimeoutWindow> window;
  auto record = [&window](uint64_t cycle) {
    if (!window) window = TimeoutWindow{cycle, cycle};
    window->earliest = std::min(window->earliest, cycle);
    window->latest   = std::max(window->latest, cycle);
  };

  for (const Segment& segment : segments) {
    std::vector<Count> next;
    if (segment.value == 0) {
      for (const Count& count : counts) next.push_back({count.number, 0, 0});
      counts = next;
      continue;
    }
    const unsigned tick  = clk_tick(segment.value);
    const int64_t  limit = (segment.value - 1 + tick - 1) / tick;
    for (const Count& count : counts) {
      std::vector<uint64_t> starts;
      if (count.tick == tick) {
        starts.push_back(count.next_tick);
      } else {
        for (unsigned phase = 0; phase < tick; ++phase) starts.push_back(segment.first + phase);
      }
      for (uint64_t start : starts) {
        const int64_t  wanted = std::max<int64_t>(0, limit - count.number - 1);
        const uint64_t cycle  = start + static_cast<uint64_t>(wanted) * tick;
        if (cycle <= segment.last) {
          record(cycle);
          continue;
        }
        const uint64_t ticks = start > segment.last ? 0 : (segment.last - start) / tick + 1;
        next.push_back({count.number + static_cast<int64_t>(ticks), start + ticks * tick, tick});
      }
    }
    counts = next;
  }

  // A phase that has not timed out by horizon leaves the window open
  if (!counts.empty()) return std::nullopt;
  return window;
}

// ============================================================================
// Status and interrupt
// ============================================================================
namespace {

// Events are kept in cycle order. A set and a clear seen from the same cycle
// leave the bit set, because the hardware set wins over a W1C in one cycle.
void add_status_event(RefModel::State& s, int64_t from, uint32_t set, uint32_t clear) {
  auto it = std::upper_bound(s.status_events.begin(), s.status_events.end(), from,
                             [](int64_t cycle, const RefModel::State::StatusEvent& event) {
                               return cycle < event.from;
                             });
  s.status_events.insert(it, {from, set & RefModel::kStatusMask, clear & RefModel::kStatusMask});
}

uint32_t status_events_at(const RefModel::State& s, int64_t t) {
  uint32_t value = 0;
  for (size_t i = 0; i < s.status_events.size() && s.status_events[i].from <= t;) {
    int64_t  from = s.status_events[i].from;
    uint32_t set = 0, clear = 0;
    for (; i < s.status_events.size() && s.status_events[i].from == from; ++i) {
      set |= s.status_events[i].set;
      clear |= s.status_events[i].clear;
    }
    value = (value & ~clear) | set;
  }
  return value;
}

// A learned bit in cycle t: set when a read at or before t saw it set with
// no W1C since, clear when a read at or after t saw it clear with no W1C
// in between
std::optional<bool> learned_bit(const RefModel::State& s, unsigned bit, int64_t t) {
  const auto& clears = s.status_clears[bit];
  auto        clear_in = [&](int64_t first, int64_t last) {
    for (int64_t w : clears) {
      if (w >= first && w <= last) return true;
    }
    return false;
  };
  for (const auto& [cycle, value] : s.status_reads) {
    bool set = (value >> bit) & 1u;
    if (set && cycle <= t && !clear_in(cycle, t - 1)) return true;
    if (!set && cycle >= t && !clear_in(t, cycle - 1)) return false;
  }
  return std::nullopt;
}

}  // namespace

void RefModel::status_set(unsigned bit) { status_set(bit, state_->now); }

void RefModel::status_set(unsigned bit, uint64_t from) {
  add_status_event(*state_, static_cast<int64_t>(from), 1u << bit, 0);
}

void RefModel::track_status(uint32_t bits) { state_->status_tracked |= bits & kStatusMask; }

void RefModel::learn_status(uint32_t bits) { state_->status_learned |= bits & kStatusMask; }

void RefModel::status_read(uint64_t cycle, uint32_t value) {
  state_->status_reads.emplace_back(static_cast<int64_t>(cycle), value & kStatusMask);
}

// Fault timing
std::optional<uint64_t> RefModel::reg_timeout_reached(uint64_t rise) const {
  const unsigned timeout = MVP_FIELD_GET(plain_reg(MVP_DVFS_TIMEOUT), MVP_DVFS_TIMEOUT_REG);
  if (timeout == 0) return std::nullopt;
  return rise + timeout - 1;
}

std::optional<uint64_t> RefModel::reg_fault_from(uint64_t rise) const {
  auto reached = reg_timeout_reached(rise);
  if (!reached) return std::nullopt;
  return *reached + 2;
}

std::optional<uint64_t> RefModel::timed_out_from(uint64_t rise) const {
  const unsigned timeout = MVP_FIELD_GET(plain_reg(MVP_DVFS_TIMEOUT), MVP_DVFS_TIMEOUT_CLK);
  if (timeout == 0 || timeout >= 128) return std::nullopt;
  return rise + timeout;
}

std::optional<uint64_t> RefModel::clk_fault_from(uint64_t rise) const {
  auto timed_out = timed_out_from(rise);
  if (!timed_out) return std::nullopt;
  return *timed_out + 1;
}

namespace {

// A thermal source has requested a level since reset, which the droop-only
// throttle and residency predictions leave out
bool thermal_active(const RefModel::State& s, int core) {
  (void)core;
  return s.telemetry && s.telemetry->built() && s.telemetry->thermal_seen();
}

bool droop_never_enabled(const RefModel::State& s) {
  for (int c = 0; c < s.build.num_cores; ++c) {
    if (s.cores[c].ever_enabled) return false;
  }
  return true;
}

// Whether every core's samples up to a cycle are on record
bool droop_fed_everywhere(const RefModel::State& s, int64_t last_sample) {
  for (int c = 0; c < s.build.num_cores; ++c) {
    const auto& core = s.cores[c];
    if (!core.tracking) return false;
    if (last_sample >= 0 && static_cast<int64_t>(core.out.end()) <= last_sample) return false;
  }
  return true;
}

// STATUS.DROOP and STATUS.SENSOR in read cycle t from the fed samples of every
// core. "A level tripped" reads either as a level's state becoming set or as
// any sample tripping an enabled level; the bit is left unpredicted where the
// two readings differ.
std::optional<bool> status_from_samples(const RefModel::State& s, unsigned bit, int64_t t) {
  const auto& clears = s.status_clears[bit];
  if (bit == RefModel::kStDroop) {
    if (!droop_fed_everywhere(s, t - kOnsetDelay)) return std::nullopt;
    bool onset = false, tripped = false;
    for (int c = 0; c < s.build.num_cores; ++c) {
      onset |= sticky_bit(s.cores[c].onset, clears, t, kOnsetDelay);
      tripped |= sticky_bit(s.cores[c].tripped, clears, t, kOnsetDelay);
    }
    if (onset != tripped) return std::nullopt;
    return onset;
  }
  if (!droop_fed_everywhere(s, t - kFlagDelay)) return std::nullopt;
  bool value = false;
  for (int c = 0; c < s.build.num_cores; ++c) {
    value |= sticky_bit(s.cores[c].all_ones, clears, t, kFlagDelay);
    value |= sticky_bit(s.cores[c].all_zeros, clears, t, kFlagDelay);
  }
  return value;
}

// STATUS in read cycle t and the bits of it that are predicted
std::pair<uint32_t, uint32_t> status_at(const RefModel::State& s, int64_t t) {
  uint32_t value = status_events_at(s, t);
  uint32_t known = (1u << RefModel::kStVfTableErr) | s.status_tracked;
  if (!s.build.current_limit_en) known |= MVP_ST_CURRENT;
  const TelemetryModel* tm = s.telemetry;
  if (tm && tm->decided() && !tm->built()) {
    known |= kStatusTelemetry;
  } else if (tm && tm->decided()) {
    const unsigned bits[3]    = {RefModel::kStHot, RefModel::kStCritical, RefModel::kStStale};
    const int      sources[3] = {TelemetryModel::kHot, TelemetryModel::kCritical, TelemetryModel::kStale};
    for (int i = 0; i < 3; ++i) {
      if (s.status_tracked & (1u << bits[i])) continue;
      int64_t clear = last_at_or_before(s.status_clears[bits[i]], t - 1);
      auto    bit   = tm->status_bit(sources[i], clear < 0 ? -1000 : clear, t);
      if (!bit) continue;
      known |= 1u << bits[i];
      if (*bit) value |= 1u << bits[i];
    }
  }
  for (unsigned bit : {RefModel::kStDroop, RefModel::kStSensor}) {
    if (s.status_tracked & (1u << bit)) continue;
    if (bit == RefModel::kStDroop && droop_never_enabled(s)) {
      known |= 1u << bit;
      continue;
    }
    auto b = status_from_samples(s, bit, t);
    if (!b) continue;
    known |= 1u << bit;
    if (*b) value |= 1u << bit;
  }
  for (unsigned bit = 0; bit < kStatusBits; ++bit) {
    uint32_t mask = 1u << bit;
    if (!(s.status_learned & mask) || (known & mask)) continue;
    auto b = learned_bit(s, bit, t);
    if (!b) continue;
    known |= mask;
    if (*b) value |= mask;
  }
  return {value & known, known};
}

// IRQ_EN as a register in cycle t
uint32_t irq_en_at(const RefModel::State& s, int64_t t) {
  uint32_t value = MVP_IRQ_EN_RESET;
  for (const auto& [from, written] : s.irq_en_history) {
    if (from > t) break;
    value = written;
  }
  return value;
}

}  // namespace

uint32_t RefModel::status() const {
  return status_at(*state_, static_cast<int64_t>(state_->now)).first;
}

uint32_t RefModel::status_known() const {
  return status_at(*state_, static_cast<int64_t>(state_->now)).second;
}

uint32_t RefModel::irq_en() const { return state_->plain[plain_slot(kRegIrqEn)]; }

std::optional<bool> RefModel::irq() const { return irq_at(state_->now); }

// irq_o in cycle t is the OR of STATUS and IRQ_EN of cycle t - 1
std::optional<bool> RefModel::irq_at(uint64_t cycle) const {
  const State& s = *state_;
  if (cycle == 0) return false;
  int64_t  t       = static_cast<int64_t>(cycle) - 1;
  uint32_t enabled = irq_en_at(s, t);
  auto     status  = status_at(s, t);
  if (enabled & ~status.second) return std::nullopt;
  return (status.first & enabled) != 0;
}

bool     RefModel::locked() const { return state_->lock; }
bool     RefModel::auto_mode() const { return state_->auto_mode; }
unsigned RefModel::pending() const { return state_->pending; }
unsigned RefModel::period_m1() const { return state_->period_m1; }
uint32_t RefModel::dwell() const {
  return MVP_FIELD_GET(state_->plain[plain_slot(kRegThrottleCfg)], MVP_THROTTLE_CFG_DWELL);
}
uint32_t RefModel::plain_reg(uint32_t offset) const {
  int slot = plain_slot(offset & 0xFFFu);
  return slot < 0 ? 0 : state_->plain[slot];
}
void RefModel::attach_telemetry(const TelemetryModel* telemetry) { state_->telemetry = telemetry; }
void RefModel::set_result_reader(ResultReader reader) { state_->result_reader = std::move(reader); }

// ============================================================================
// Register access
// ============================================================================
namespace {

bool shadow_blocked(const RefModel::State& s, const Decoded& d) {
  switch (d.kind) {
    case Kind::LimitShadow: return s.pending & RefModel::kGroupLimits;
    case Kind::VfShadow:
    case Kind::VfCfgShadow: return s.pending & RefModel::kGroupVf;
    case Kind::WeightShadow: return s.pending & RefModel::kGroupWeights;
    default: return false;
  }
}

uint32_t id_value(const BuildConfig& b) {
  return MVP_FIELD_PUT(MVP_ID_MAGIC, MVP_ID_MAGIC_VALUE) | MVP_FIELD_PUT(MVP_ID_VERSION, MVP_ID_VERSION_VALUE) |
         MVP_FIELD_PUT(MVP_ID_RESIDENCY_EN, b.residency_en ? 1u : 0u) |
         MVP_FIELD_PUT(MVP_ID_CURRENT_LIMIT_EN, b.current_limit_en ? 1u : 0u) |
         MVP_FIELD_PUT(MVP_ID_NUM_CORES, static_cast<uint32_t>(b.num_cores)) | (kCoreRailEn ? kIdCoreRailBit : 0u);
}

}  // namespace

bool RefModel::mapped(uint32_t addr) const {
  return decode(addr, state_->build).access != Access::Unmapped;
}

bool RefModel::writable(uint32_t addr) const {
  Access a = decode(addr, state_->build).access;
  return a != Access::Unmapped && a != Access::Ro;
}

bool RefModel::removed(uint32_t addr) const { return decode(addr, state_->build).removed; }

uint32_t RefModel::reset_value(uint32_t addr) const {
  const BuildConfig& b = state_->build;
  Decoded            d = decode(addr, b);
  if (d.removed) return 0;
  switch (d.kind) {
    case Kind::Id: return id_value(b);
    case Kind::Plain: return kPlainRegs[d.index].reset & plain_mask(static_cast<size_t>(d.index), b);
    case Kind::RailStatus: return kRailStatusReset;
    case Kind::LimitShadow:
    case Kind::LimitActive: return kLimitReset[d.index];
    case Kind::VfShadow:
    case Kind::VfActive: return vf_word(vf_reset_group(), d.index);
    case Kind::VfCfgShadow:
    case Kind::VfCfgActive: return vf_cfg_word(vf_reset_group());
    case Kind::WeightShadow:
    case Kind::WeightActive: return kWeightReset;
    case Kind::CoreReq: return kCoreReqReset;
    case Kind::SensorStatus: return kSensorStatusReset;
    case Kind::DvfsStatus: return kDvfsStatusReset;
    case Kind::VregStatus: return MVP_VREG_STATUS_RESET;
    case Kind::VregTimeout: return kVregTimeoutReset;
    default: return 0;
  }
}

ApbExpect RefModel::write(uint32_t addr, uint32_t data, uint8_t strb) {
  State&    s = *state_;
  Decoded   d = decode(addr, s.build);
  ApbExpect e;

  // A register of a removed feature takes any full-word write without error,
  // whatever its access type, lock or pending state
  if (d.removed && strb == 0xF) return e;

  // Errors, in which case nothing changes
  bool lockable = d.access == Access::Rw || d.kind == Kind::Commit;
  if (d.access == Access::Unmapped || d.access == Access::Ro || strb != 0xF ||
      (s.lock && lockable) || shadow_blocked(s, d)) {
    e.slverr = true;
    return e;
  }

  switch (d.kind) {
    case Kind::Ctrl:
      s.lock      = s.lock || (data & 1u);
      s.auto_mode = (data >> 1) & 1u;
      break;

    case Kind::Commit: {
      unsigned bits = data & 7u;
      if ((bits & kGroupVf) && !(s.pending & kGroupVf)) {
        if (vf_commit_ok(s.vf_shadow.code, s.vf_shadow.guard, s.vf_shadow.vmax,
                         s.vf_shadow.ratio_min, s.vf_shadow.headroom)) {
          s.pending |= kGroupVf;
        } else {
          add_status_event(s, static_cast<int64_t>(s.now) + 1, 1u << kStVfTableErr, 0);
        }
      }
      s.pending |= bits & (kGroupWeights | kGroupLimits);
      break;
    }

    case Kind::Status:
      for (unsigned bit = 0; bit < kStatusBits; ++bit) {
        if (data & (1u << bit)) s.status_clears[bit].push_back(static_cast<int64_t>(s.now));
      }
      add_status_event(s, static_cast<int64_t>(s.now) + 1, 0, data & kStatusMask);
      break;

    case Kind::CounterClear:
      if (data & 1u) s.droop_count_clears.push_back(static_cast<int64_t>(s.now));
      if ((data & 2u) && s.build.residency_en) s.residency_clears.push_back(static_cast<int64_t>(s.now));
      break;

    case Kind::Plain:
      if (kPlainRegs[d.index].offset == kRegPeriod) {
        // The interval that starts after this cycle was decided with the old value
        settle_timebase(s, s.now + 1);
        s.period_m1 = MVP_FIELD_GET(data, MVP_PERIOD_PERIOD_M1);
      }
      s.plain[d.index] = data & plain_mask(static_cast<size_t>(d.index), s.build);
      // IRQ_EN.CURRENT goes with the current limit
      if (kPlainRegs[d.index].offset == kRegIrqEn) {
        if (!s.build.current_limit_en) s.plain[d.index] &= ~(1u << kStCurrent);
        s.irq_en_history.emplace_back(static_cast<int64_t>(s.now) + 1, s.plain[d.index]);
      }
      break;

    case Kind::LimitShadow: s.limit_shadow[d.index] = data & kLimitMask[d.index]; break;

    case Kind::VfShadow:
      for (int k = 0; k < 4; ++k) {
        s.vf_shadow.code[4 * d.index + k] = static_cast<uint8_t>(data >> MVP_VF_CODE_SHIFT(k));
      }
      break;

    case Kind::VfCfgShadow:
      s.vf_shadow.guard     = MVP_FIELD_GET(data, MVP_VF_CFG_GUARD);
      s.vf_shadow.vmax      = MVP_FIELD_GET(data, MVP_VF_CFG_VMAX);
      s.vf_shadow.ratio_min = MVP_FIELD_GET(data, MVP_VF_CFG_RATIO_MIN);
      s.vf_shadow.headroom  = kCoreRailEn ? MVP_FIELD_GET(data, MVP_VF_CFG_HEADROOM) : 0;
      break;

    case Kind::VregTimeout: s.vreg_timeout = data & kVregTimeoutMask; break;
    case Kind::VregFault: break;

    case Kind::WeightShadow: s.weight_shadow[d.index] = data & kWeightMask; break;

    case Kind::DroopCfg:
    case Kind::DroopCal: {
      auto& core = s.cores[d.core];
      if (d.kind == Kind::DroopCfg) {
        core.droop_cfg = data & kDroopCfgMask;
        if (core.droop_cfg & (MVP_DROOP_CFG_L1_EN_MASK | MVP_DROOP_CFG_L2_EN_MASK)) core.ever_enabled = true;
      } else {
        core.droop_cal = data & kDroopCalMask;
        core.cal_history.emplace_back(s.now + 1, core.droop_cal);
      }
      core.cfg_queue.emplace_back(s.now + 2, droop_cfg_from(core.droop_cfg, core.droop_cal));
      break;
    }

    case Kind::CoreReq: s.cores[d.core].core_req = data & kCoreReqMask; break;

    case Kind::SensorFlags: {
      auto& core = s.cores[d.core];
      for (int bit = 0; bit < 2; ++bit) {
        if (data & (1u << bit)) core.flag_clears[bit].push_back(static_cast<int64_t>(s.now));
      }
      break;
    }

    default: break;
  }
  return e;
}

namespace {

ApbExpect known(uint32_t value, uint32_t mask = 0xFFFFFFFFu) {
  ApbExpect e;
  e.data = value & mask;
  e.mask = mask;
  return e;
}

ApbExpect live() {
  ApbExpect e;
  e.mask = 0;
  return e;
}

}  // namespace

namespace {

// DROOP_CAL as a register in a cycle (a write changes it at the end of its
// access cycle)
uint32_t cal_at(const RefModel::State::Core& core, int64_t cycle) {
  const auto& history = core.cal_history;
  auto        it      = std::upper_bound(
      history.begin(), history.end(), cycle,
      [](int64_t c, const std::pair<uint64_t, uint32_t>& entry) { return c < static_cast<int64_t>(entry.first); });
  if (it == history.begin()) return 0;
  return std::prev(it)->second;
}

int offset_of(uint32_t cal) {
  int off = static_cast<int>(MVP_FIELD_GET(cal, MVP_DROOP_CAL_OFFSET));
  return off >= 32 ? off - 64 : off;
}

// Whether interval k starts a window, with WINDOW as read at its first cycle
bool window_start(const RefModel::State::Core& core, int64_t interval) {
  if (interval == 0) return true;
  const int64_t cycle  = interval * static_cast<int64_t>(RefModel::kIntervalCycles);
  const int64_t length = int64_t{1} << MVP_FIELD_GET(cal_at(core, cycle), MVP_DROOP_CAL_WINDOW);
  return interval % length == 0;
}

// SENSOR_STATUS.WINMIN in read cycle t: the minimum of the CODE values shown
// over the last complete window, shown from cycle 1 of the next window
std::optional<uint32_t> window_minimum(const RefModel::State::Core& core, int64_t t) {
  const int64_t interval = static_cast<int64_t>(RefModel::kIntervalCycles);
  if (t < kWindowShow) return 0x3Fu;
  int64_t last = (t - kWindowShow) / interval;
  while (last > 0 && !window_start(core, last)) --last;
  if (last == 0) return 0x3Fu;
  int64_t first = last - 1;
  while (first > 0 && !window_start(core, first)) --first;
  if (!core.tracking || core.shown.empty()) return std::nullopt;
  if (static_cast<int64_t>(core.shown.end()) < last * interval) return std::nullopt;
  return core.shown.min_value(first * interval, last * interval - 1);
}

}  // namespace

ApbExpect RefModel::read(uint32_t addr) {
  State&  s    = *state_;
  Decoded d    = decode(addr, s.build);
  int64_t read = static_cast<int64_t>(s.now);

  if (d.access == Access::Unmapped) {
    ApbExpect e = known(0);
    e.slverr    = true;
    return e;
  }
  if (d.removed) return known(0);

  switch (d.kind) {
    case Kind::Id: return known(id_value(s.build));
    case Kind::Ctrl: return known((s.lock ? 1u : 0u) | (s.auto_mode ? 2u : 0u));
    case Kind::Commit: {
      uint32_t mask = 0xFFFFFFFFu;
      // The sequencer picks the adoption cycle once a boundary has passed
      if (s.vf_due) mask &= ~kGroupVf;
      return known(s.pending, mask);
    }
    case Kind::Status: {
      uint32_t mask = ~kStatusMask | status_known();
      return known(status(), mask);
    }
    case Kind::CounterClear: return known(0);
    case Kind::Time: {
      uint32_t interval = static_cast<uint32_t>(s.now / kIntervalCycles);
      return known(MVP_FIELD_PUT(MVP_TIME_INTERVAL_COUNT, interval) |
                   MVP_FIELD_PUT(MVP_TIME_PERIOD_INDEX, period_index(s.now)));
    }
    case Kind::Plain: return known(s.plain[d.index]);
    case Kind::RailStatus: return live();
    case Kind::ZeroRo:
      if (s.result_reader) {
        if (auto e = s.result_reader(addr & 0xFFFu, s.now)) return *e;
      }
      return known(0, ~result_fields(addr & 0xFFFu));
    case Kind::MaxTemp: {
      const TelemetryModel* tm = s.telemetry;
      if (!tm || !tm->decided()) return live();
      if (!tm->built()) return known(0);
      bool     sure  = false;
      uint32_t value = tm->max_temp(s.now, &sure);
      return known(value, sure ? 0xFFFFFFFFu : ~MVP_MAX_TEMP_TEMP_MASK);
    }
    case Kind::TempStatus: {
      const TelemetryModel* tm = s.telemetry;
      if (!tm || !tm->decided()) return live();
      if (!tm->built()) return known(0);
      uint32_t sure  = 0;
      uint32_t value = tm->temp_status(d.core, s.now, &sure);
      if (sure) sure = 0xFFFFFFFFu;
      return known(value, sure);
    }
    case Kind::SnapStatus: {
      const TelemetryModel* tm = s.telemetry;
      if (!tm || !tm->decided()) return live();
      if (!tm->built()) return known(0);
      uint32_t sure  = 0;
      uint32_t value = tm->snap_status(d.core, s.now, &sure);
      return known(value, sure | ~(MVP_SNAP_STATUS_STALE_MASK | MVP_SNAP_STATUS_STALE_COUNT_MASK));
    }
    case Kind::LimitShadow: return known(s.limit_shadow[d.index]);
    case Kind::LimitActive: return known(s.limit_active[d.index]);
    case Kind::VfShadow: return known(vf_word(s.vf_shadow, d.index));
    case Kind::VfCfgShadow: return known(vf_cfg_word(s.vf_shadow));
    case Kind::VfActive: return s.vf_due ? live() : known(vf_word(s.vf_active, d.index));
    case Kind::VfCfgActive: return s.vf_due ? live() : known(vf_cfg_word(s.vf_active));
    case Kind::WeightShadow: return known(s.weight_shadow[d.index]);
    case Kind::WeightActive: return known(s.weight_active[d.index]);
    case Kind::DroopCfg: return known(s.cores[d.core].droop_cfg);
    case Kind::DroopCal: return known(s.cores[d.core].droop_cal);
    case Kind::CoreReq: return known(s.cores[d.core].core_req);
    case Kind::DvfsStatus: return live();
    case Kind::VregStatus: return live();
    case Kind::VregFault: return live();
    case Kind::VregTimeout: return known(s.vreg_timeout);
    case Kind::CoreCurrent:
    case Kind::CoreZeroRo:
      if (s.result_reader) {
        if (auto e = s.result_reader(addr & 0xFFFu, s.now)) return *e;
      }
      return known(0, ~result_fields(addr & 0xFFFu));
    default: break;
  }

  // Registers fed by the droop path
  const auto& core = s.cores[d.core];
  const int64_t lat = kDroopLatency;
  bool quiet = !core.ever_enabled;  // no level was ever enabled
  bool fed = core.tracking && !core.out.empty() && core.out.end() > static_cast<uint64_t>(read);

  switch (d.kind) {
    case Kind::SensorStatus: {
      uint32_t value = 0;
      constexpr uint32_t kTrips = MVP_SENSOR_STATUS_L1_TRIP_MASK | MVP_SENSOR_STATUS_L2_TRIP_MASK;
      uint32_t mask = ~(MVP_SENSOR_STATUS_CODE_MASK | MVP_SENSOR_STATUS_WINMIN_MASK | kTrips);
      if (quiet) mask |= kTrips;
      if (fed && core.out.constant(read - kTripWindow, read)) {
        uint32_t out = core.out.at(static_cast<uint64_t>(read));
        value |= MVP_FIELD_PUT(MVP_SENSOR_STATUS_L1_TRIP, (out >> 4) & 1u) |
                 MVP_FIELD_PUT(MVP_SENSOR_STATUS_L2_TRIP, (out >> 5) & 1u);
        mask |= kTrips;
      }
      if (fed && read >= kCodeSkipped && core.shown.end() > static_cast<uint64_t>(read)) {
        value |= MVP_FIELD_PUT(MVP_SENSOR_STATUS_CODE, core.shown.at(static_cast<uint64_t>(read)));
        mask |= MVP_SENSOR_STATUS_CODE_MASK;
      }
      auto winmin = window_minimum(core, read);
      if (winmin) {
        value |= MVP_FIELD_PUT(MVP_SENSOR_STATUS_WINMIN, *winmin);
        mask |= MVP_SENSOR_STATUS_WINMIN_MASK;
      }
      return known(value, mask);
    }

    case Kind::SensorFlags: {
      constexpr uint32_t kFlags = MVP_SENSOR_FLAGS_ALL_ONES | MVP_SENSOR_FLAGS_ALL_ZEROS;
      if (!fed) return known(0, ~kFlags);
      uint32_t value = 0;
      if (sticky_bit(core.all_ones, core.flag_clears[0], read, kFlagDelay)) value |= MVP_SENSOR_FLAGS_ALL_ONES;
      if (sticky_bit(core.all_zeros, core.flag_clears[1], read, kFlagDelay)) value |= MVP_SENSOR_FLAGS_ALL_ZEROS;
      return known(value);
    }

    case Kind::ThrottleStatus: {
      // The droop source is modelled here; current, thermal and cap come
      // from other models, so the level is predicted only with the droop
      // request steady for longer than the dwell, and the cause only while
      // droop is active, since it comes first
      constexpr uint32_t kCauseDroop = 1;
      constexpr uint32_t kFields     = MVP_THROTTLE_STATUS_LEVEL_MASK | MVP_THROTTLE_STATUS_CAUSE_MASK |
                                   MVP_THROTTLE_STATUS_STRETCH_MASK;
      if (!fed && !quiet) return live();
      int64_t steady = static_cast<int64_t>(dwell()) + 16;
      int64_t last   = read - lat;
      if (!quiet && (last < 0 || !core.out.constant(last - steady, last))) return live();
      uint32_t out    = quiet ? 0u : core.out.at(static_cast<uint64_t>(last));
      bool     active = out & 1u;
      uint32_t mask   = ~kFields | MVP_THROTTLE_STATUS_STRETCH_MASK;
      if (active) mask |= MVP_THROTTLE_STATUS_CAUSE_MASK;
      return known(MVP_FIELD_PUT(MVP_THROTTLE_STATUS_CAUSE, active ? kCauseDroop : 0u) |
                       MVP_FIELD_PUT(MVP_THROTTLE_STATUS_STRETCH, active ? 1u : 0u),
                   mask);
    }

    case Kind::DroopCount1:
    case Kind::DroopCount2: {
      if (quiet) return known(0);
      if (!fed) return live();
      const Timeline& onsets = d.kind == Kind::DroopCount1 ? core.onset1 : core.onset2;
      return known(static_cast<uint32_t>(
          counter_value(onsets, s.droop_count_clears, read, kOnsetDelay)));
    }

    case Kind::Residency: {
      // RES_DROOP follows the droop model; current and cap belong to the
      // interval and control paths, and thermal to the telemetry model
      if (d.index == 2 && thermal_active(s, d.core)) return live();
      if (d.index == 1 || d.index == 3) return live();
      if (d.index != 0) return known(0);
      if (quiet) return known(0);
      if (!fed) return live();
      // Bit 0 of the output record is the droop state, which is the cause
      return known(static_cast<uint32_t>(
          counter_value(core.out, s.residency_clears, read, kCauseDelay)));
    }

    default: break;
  }
  return live();
}

// ============================================================================
// DVFS outcome
// ============================================================================
unsigned RefModel::table_code(unsigned ratio) const { return state_->vf_active.code[ratio & 0x3Fu]; }
unsigned RefModel::guard() const { return state_->vf_active.guard; }
unsigned RefModel::vmax() const { return state_->vf_active.vmax; }
unsigned RefModel::ratio_min() const { return state_->vf_active.ratio_min; }
bool     RefModel::vf_pending() const { return state_->pending & kGroupVf; }
unsigned RefModel::shadow_code(unsigned ratio) const { return state_->vf_shadow.code[ratio & 0x3Fu]; }
unsigned RefModel::shadow_guard() const { return state_->vf_shadow.guard; }
unsigned RefModel::shadow_vmax() const { return state_->vf_shadow.vmax; }
unsigned RefModel::shadow_ratio_min() const { return state_->vf_shadow.ratio_min; }
unsigned RefModel::headroom() const { return state_->vf_active.headroom; }
unsigned RefModel::shadow_headroom() const { return state_->vf_shadow.headroom; }

bool RefModel::legal(unsigned ratio, unsigned vcode) const {
  return table_code(ratio) + guard() <= vcode;
}

unsigned RefModel::rmax() const {
  unsigned top = vmax() >= headroom() ? vmax() - headroom() : 0;
  for (int r = kRatios - 1; r >= 0; --r) {
    if (table_code(static_cast<unsigned>(r)) + guard() <= top) return static_cast<unsigned>(r);
  }
  return 0;
}

unsigned RefModel::target(int core) const {
  // Without an allocator the automatic target set holds the boot ratio
  constexpr unsigned kBootRatio = 8;
  unsigned request =
      state_->auto_mode ? kBootRatio : MVP_FIELD_GET(state_->cores[core].core_req, MVP_CORE_REQ_RATIO);
  return std::min(std::max(request, ratio_min()), rmax());
}

unsigned RefModel::rail_target() const {
  unsigned code = 0;
  for (int c = 0; c < state_->build.num_cores; ++c) {
    code = std::max(code, table_code(target(c)) + guard());
  }
  return kCoreRailEn ? std::min(code + headroom(), vmax()) : code;
}

unsigned RefModel::adoption_need(unsigned ratio) const {
  const State& s = *state_;
  unsigned     r = ratio & 0x3Fu;
  return std::max<unsigned>(s.vf_active.code[r] + s.vf_active.guard,
                            s.vf_shadow.code[r] + s.vf_shadow.guard);
}

unsigned RefModel::adoption_cap(unsigned ack_ratio) const {
  const State& s    = *state_;
  unsigned     vcap = std::min(s.vf_active.vmax, s.vf_shadow.vmax);
  for (int r = static_cast<int>(ack_ratio & 0x3Fu); r >= 0; --r) {
    if (adoption_need(static_cast<unsigned>(r)) <= vcap) return static_cast<unsigned>(r);
  }
  return 0;
}

uint32_t RefModel::dvfs_status_settled(int core) const {
  uint32_t t = target(core);
  return t | (t << 8) | (t << 16);
}

uint32_t RefModel::rail_status_settled() const {
  uint32_t v = rail_target();
  return v | (v << 8) | (v << 16) | (1u << 25);
}

// ============================================================================
// Droop path
// ============================================================================
uint64_t RefModel::bubble_correct(uint64_t raw) {
  constexpr uint64_t kBits = (1ull << 63) - 1;
  raw &= kBits;
  uint64_t below = ((raw << 1) | 1ull) & kBits;  // neighbour under bit 0 is one
  uint64_t above = raw >> 1;                     // neighbour over bit 62 is zero
  return ((raw & below) | (raw & above) | (below & above)) & kBits;
}

unsigned RefModel::ones(uint64_t corrected) {
  return static_cast<unsigned>(__builtin_popcountll(corrected));
}

unsigned RefModel::calibrated_code(int core, uint64_t raw) const {
  DroopCfg cfg = droop_cfg_from(state_->cores[core].droop_cfg, state_->cores[core].droop_cal);
  return saturate_code(static_cast<int>(ones(bubble_correct(raw))) + cfg.offset);
}

void RefModel::set_droop_records(bool on) { state_->droop_records = on; }

RefModel::DroopOut RefModel::droop_sample(int core, const std::array<uint64_t, 1>& code63) {
  return droop_sample(core, code63, state_->now);
}

RefModel::DroopOut RefModel::droop_sample(int core_index, const std::array<uint64_t, 1>& code63,
                                          uint64_t cycle) {
  State& s    = *state_;
  auto&  core = s.cores[core_index];

  // Configuration written two cycles before this sample or earlier
  while (!core.cfg_queue.empty() && core.cfg_queue.front().first <= cycle) {
    core.cfg = core.cfg_queue.front().second;
    core.cfg_queue.pop_front();
  }
  const DroopCfg& cfg = core.cfg;

  uint64_t raw       = code63[0] & ((1ull << 63) - 1);
  uint64_t corrected = bubble_correct(raw);
  unsigned n         = ones(corrected);

  // Trip and release per level
  const unsigned levels[2]  = {cfg.level1, cfg.level2};
  const bool     enabled[2] = {cfg.l1_en, cfg.l2_en};
  bool           onset[2]   = {false, false};
  bool           tripped    = false;
  for (int l = 0; l < 2; ++l) {
    int  p        = std::min(static_cast<int>(levels[l]) - cfg.offset - 1, 62);
    int  q        = std::min(p + static_cast<int>(cfg.hyst), 62);
    bool trips    = p >= 0 && !((corrected >> p) & 1ull);
    bool at_point = q < 0 || ((corrected >> q) & 1ull);
    bool was      = core.trip[l];
    if (!enabled[l]) {
      core.trip[l]    = false;
      core.release[l] = 0;
    } else if (trips) {
      tripped         = true;
      core.trip[l]    = true;
      core.release[l] = 0;
    } else if (core.trip[l]) {
      if (at_point) {
        // RELEASE can drop below a count in progress, which then ends here
        if (++core.release[l] >= cfg.release + 1) {
          core.trip[l]    = false;
          core.release[l] = 0;
        }
      } else {
        core.release[l] = 0;
      }
    }
    onset[l] = core.trip[l] && !was;
  }

  DroopOut out;
  out.l1          = core.trip[0];
  out.l2          = core.trip[1];
  out.stretch     = out.l1 || out.l2;
  out.droop_level = out.l2 ? cfg.throttle : 0;

  // Records for the counters, flags and status
  if (core.last_fed >= 0 && static_cast<uint64_t>(core.last_fed) + 1 != cycle) core.tracking = false;
  if (core.last_fed < 0 && cycle != 0) core.tracking = false;
  core.last_fed = static_cast<int64_t>(cycle);
  if (!s.droop_records) core.tracking = false;
  if (core.tracking) {
    uint32_t packed = (out.stretch ? 1u : 0u) | (out.droop_level << 1) | (out.l1 ? 1u << 4 : 0u) |
                      (out.l2 ? 1u << 5 : 0u);
    core.out.push(cycle, packed);
    core.onset1.push(cycle, onset[0] ? 1u : 0u);
    core.onset2.push(cycle, onset[1] ? 1u : 0u);
    core.onset.push(cycle, (onset[0] || onset[1]) ? 1u : 0u);
    core.tripped.push(cycle, tripped ? 1u : 0u);
    core.all_ones.push(cycle, raw == ((1ull << 63) - 1) ? 1u : 0u);
    core.all_zeros.push(cycle, raw == 0 ? 1u : 0u);

    // CODE of the next cycle: the sample two cycles back with OFFSET as the
    // register holds it now
    core.recent_ones.push_back(n);
    if (core.recent_ones.size() > static_cast<size_t>(kCodeDelay)) core.recent_ones.pop_front();
    if (cycle + 1 >= static_cast<uint64_t>(kCodeSkipped)) {
      int offset = offset_of(cal_at(core, static_cast<int64_t>(cycle)));
      core.shown.push(cycle + 1,
                      saturate_code(static_cast<int>(core.recent_ones.front()) + offset));
    }
  }
  return out;
}

// ============================================================================
// Interval and control paths
// ============================================================================
// Snapshots, the estimator, leakage and current, the window averages, the
// energy counter, the capping controller and the allocator are not built
// yet. Until they are, their RO registers read zero and their status bits
// stay clear, which the register section above predicts. Their per-interval
// and per-control-period models belong here when the units land.

// ============================================================================
// Throttle arbiter
// ============================================================================
unsigned ThrottleArbiter::target(const ThrottleRequests& requests) {
  return std::max({requests.droop, requests.current, requests.thermal, requests.cap});
}

unsigned ThrottleArbiter::cause(const ThrottleRequests& requests) {
  if (requests.droop_active) return kDroop;
  if (requests.current != 0) return kCurrent;
  if (requests.thermal != 0) return kThermal;
  if (requests.cap != 0) return kCap;
  return kNone;
}

unsigned ThrottleArbiter::next_level(unsigned applied, uint64_t held, unsigned target, unsigned dwell) {
  if (target > applied) return target;
  if (target < applied && held >= static_cast<uint64_t>(dwell) + 1) return target;
  return applied;
}
